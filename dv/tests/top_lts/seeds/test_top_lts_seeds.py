import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from test_top_lts import LOW_JITTER_CHANNEL, LtsChannel, track  # noqa: E402
from swr_model.lts_measure import TRACKING_CASES  # noqa: E402


def low_jitter(tau):
    """The low-jitter channel in a zone at another tau, with that zone's own calibration."""
    fields = dict(LOW_JITTER_CHANNEL.fields, tau=tau)
    return LtsChannel(LOW_JITTER_CHANNEL.snr_db, tuple(fields.items()), LOW_JITTER_CHANNEL.max_ppm)


async def run(dut, case, seed, tau):
    await track(dut, f"seeds_{case}_tau_{tau}_seed_{seed}", TRACKING_CASES[case], seed, lts_channel=low_jitter(tau))


# ONE RUN-1 CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_rise_run1_tau_105(dut):
    await run(dut, "single_rise_run1", 321, 1.05)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_rise_run1_tau_120(dut):
    await run(dut, "single_rise_run1", 322, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_rise_run1_tau_135(dut):
    await run(dut, "single_rise_run1", 323, 1.35)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_rise_run1_tau_150(dut):
    await run(dut, "single_rise_run1", 324, 1.5)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_rise_run1_tau_110(dut):
    await run(dut, "single_rise_run1", 325, 1.1)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_rise_run1_tau_125(dut):
    await run(dut, "single_rise_run1", 326, 1.25)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_rise_run1_tau_140(dut):
    await run(dut, "single_rise_run1", 327, 1.4)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_rise_run1_tau_145(dut):
    await run(dut, "single_rise_run1", 328, 1.45)


# ONE RUN-4+ CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_105(dut):
    await run(dut, "single_fall_run4", 331, 1.05)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_120(dut):
    await run(dut, "single_fall_run4", 332, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_135(dut):
    await run(dut, "single_fall_run4", 333, 1.35)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_150(dut):
    await run(dut, "single_fall_run4", 334, 1.5)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_1372(dut):
    await run(dut, "single_fall_run4", 335, 1.372)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_110(dut):
    await run(dut, "single_fall_run4", 336, 1.1)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_125(dut):
    await run(dut, "single_fall_run4", 337, 1.25)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_140(dut):
    await run(dut, "single_fall_run4", 338, 1.4)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_single_fall_run4_tau_145(dut):
    await run(dut, "single_fall_run4", 339, 1.45)


# EVERY CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_several_classes_tau_105(dut):
    await run(dut, "several_classes", 341, 1.05)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_several_classes_tau_120(dut):
    await run(dut, "several_classes", 342, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_several_classes_tau_135(dut):
    await run(dut, "several_classes", 343, 1.35)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_several_classes_tau_150(dut):
    await run(dut, "several_classes", 344, 1.5)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_several_classes_tau_110(dut):
    await run(dut, "several_classes", 345, 1.1)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_several_classes_tau_125(dut):
    await run(dut, "several_classes", 346, 1.25)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_several_classes_tau_140(dut):
    await run(dut, "several_classes", 347, 1.4)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_several_classes_tau_145(dut):
    await run(dut, "several_classes", 348, 1.45)


# COMMON OFFSET


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_common_offset_tau_105(dut):
    await run(dut, "common_offset", 351, 1.05)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_common_offset_tau_120(dut):
    await run(dut, "common_offset", 352, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_common_offset_tau_135(dut):
    await run(dut, "common_offset", 353, 1.35)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_common_offset_tau_150(dut):
    await run(dut, "common_offset", 354, 1.5)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_common_offset_tau_110(dut):
    await run(dut, "common_offset", 355, 1.1)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_common_offset_tau_125(dut):
    await run(dut, "common_offset", 356, 1.25)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_common_offset_tau_140(dut):
    await run(dut, "common_offset", 357, 1.4)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_common_offset_tau_145(dut):
    await run(dut, "common_offset", 358, 1.45)
