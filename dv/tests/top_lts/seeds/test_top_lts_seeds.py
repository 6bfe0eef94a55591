import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from test_top_lts import DEFAULT_CHANNEL, LOW_JITTER_CHANNEL, SHIPPED_DDNP, LtsChannel, track  # noqa: E402
from swr_model.lts_measure import TRACKING_CASES  # noqa: E402

CASES = dict(TRACKING_CASES, no_shift=(0.0,) * 8)


def low_jitter(tau):
    """The low-jitter channel in a zone at another tau, with that zone's own calibration."""
    fields = dict(LOW_JITTER_CHANNEL.fields, tau=tau)
    return LtsChannel(LOW_JITTER_CHANNEL.snr_db, tuple(fields.items()), LOW_JITTER_CHANNEL.max_ppm)


async def run(dut, case, seed, tau):
    await track(dut, f"seeds_low_jitter_{case}_tau_{tau}_seed_{seed}", CASES[case], seed,
                lts_channel=low_jitter(tau))


async def run_default(dut, case, seed, tau=None):
    """The default channel at its own tau, or in a zone at another tau with that zone's own calibration."""
    lts_channel = DEFAULT_CHANNEL if tau is None else LtsChannel(DEFAULT_CHANNEL.snr_db, (("tau", tau),))
    name = f"seeds_default_{case}_tau_{lts_channel.config().tau}_seed_{seed}"
    await track(dut, name, CASES[case], seed, lts_channel=lts_channel)


async def run_shipped(dut, case, seed, tau):
    """The low-jitter channel at a zone tau, in the shipped DDNP configuration."""
    await track(dut, f"seeds_low_jitter_shipped_{case}_tau_{tau}_seed_{seed}", CASES[case], seed,
                lts_channel=low_jitter(tau), ddnp_control=SHIPPED_DDNP)


async def run_default_shipped(dut, case, seed):
    """The default channel at its own tau, in the shipped DDNP configuration."""
    name = f"seeds_default_shipped_{case}_tau_{DEFAULT_CHANNEL.config().tau}_seed_{seed}"
    await track(dut, name, CASES[case], seed, ddnp_control=SHIPPED_DDNP)


# LOW-JITTER CHANNEL, ONE RUN-1 CLASS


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


# LOW-JITTER CHANNEL, ONE RUN-4+ CLASS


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


# LOW-JITTER CHANNEL, EVERY CLASS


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


# LOW-JITTER CHANNEL, COMMON OFFSET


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


# LOW-JITTER CHANNEL, REPEATS AT THE WORST TAUS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_single_rise_run1_tau_1334_seed_981(dut):
    await run(dut, "single_rise_run1", 981, 1.334)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_single_rise_run1_tau_1334_seed_982(dut):
    await run(dut, "single_rise_run1", 982, 1.334)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_single_rise_run1_tau_1334_seed_983(dut):
    await run(dut, "single_rise_run1", 983, 1.334)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_single_rise_run1_tau_1334_seed_984(dut):
    await run(dut, "single_rise_run1", 984, 1.334)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_single_fall_run4_tau_1372_seed_985(dut):
    await run(dut, "single_fall_run4", 985, 1.372)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_single_fall_run4_tau_1372_seed_986(dut):
    await run(dut, "single_fall_run4", 986, 1.372)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_single_fall_run4_tau_1372_seed_987(dut):
    await run(dut, "single_fall_run4", 987, 1.372)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_single_fall_run4_tau_1372_seed_988(dut):
    await run(dut, "single_fall_run4", 988, 1.372)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_several_classes_tau_120_seed_911(dut):
    await run(dut, "several_classes", 911, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_several_classes_tau_120_seed_912(dut):
    await run(dut, "several_classes", 912, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_several_classes_tau_120_seed_913(dut):
    await run(dut, "several_classes", 913, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_several_classes_tau_120_seed_914(dut):
    await run(dut, "several_classes", 914, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_common_offset_tau_145_seed_916(dut):
    await run(dut, "common_offset", 916, 1.45)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_common_offset_tau_145_seed_917(dut):
    await run(dut, "common_offset", 917, 1.45)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_common_offset_tau_145_seed_918(dut):
    await run(dut, "common_offset", 918, 1.45)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_common_offset_tau_145_seed_919(dut):
    await run(dut, "common_offset", 919, 1.45)


# DEFAULT CHANNEL, ONE RUN-1 CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_rise_run1_seed_931(dut):
    await run_default(dut, "single_rise_run1", 931)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_rise_run1_seed_932(dut):
    await run_default(dut, "single_rise_run1", 932)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_rise_run1_seed_933(dut):
    await run_default(dut, "single_rise_run1", 933)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_rise_run1_seed_934(dut):
    await run_default(dut, "single_rise_run1", 934)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_rise_run1_seed_935(dut):
    await run_default(dut, "single_rise_run1", 935)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_rise_run1_seed_936(dut):
    await run_default(dut, "single_rise_run1", 936)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_rise_run1_seed_937(dut):
    await run_default(dut, "single_rise_run1", 937)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_rise_run1_seed_938(dut):
    await run_default(dut, "single_rise_run1", 938)


# DEFAULT CHANNEL, ONE RUN-4+ CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_fall_run4_seed_941(dut):
    await run_default(dut, "single_fall_run4", 941)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_fall_run4_seed_942(dut):
    await run_default(dut, "single_fall_run4", 942)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_fall_run4_seed_943(dut):
    await run_default(dut, "single_fall_run4", 943)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_fall_run4_seed_944(dut):
    await run_default(dut, "single_fall_run4", 944)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_fall_run4_seed_945(dut):
    await run_default(dut, "single_fall_run4", 945)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_fall_run4_seed_946(dut):
    await run_default(dut, "single_fall_run4", 946)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_fall_run4_seed_947(dut):
    await run_default(dut, "single_fall_run4", 947)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_single_fall_run4_seed_948(dut):
    await run_default(dut, "single_fall_run4", 948)


# DEFAULT CHANNEL, EVERY CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_several_classes_seed_951(dut):
    await run_default(dut, "several_classes", 951)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_several_classes_seed_952(dut):
    await run_default(dut, "several_classes", 952)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_several_classes_seed_953(dut):
    await run_default(dut, "several_classes", 953)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_several_classes_seed_954(dut):
    await run_default(dut, "several_classes", 954)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_several_classes_seed_955(dut):
    await run_default(dut, "several_classes", 955)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_several_classes_seed_956(dut):
    await run_default(dut, "several_classes", 956)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_several_classes_seed_957(dut):
    await run_default(dut, "several_classes", 957)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_several_classes_seed_958(dut):
    await run_default(dut, "several_classes", 958)


# DEFAULT CHANNEL, COMMON OFFSET


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_common_offset_seed_971(dut):
    await run_default(dut, "common_offset", 971)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_common_offset_seed_972(dut):
    await run_default(dut, "common_offset", 972)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_common_offset_seed_973(dut):
    await run_default(dut, "common_offset", 973)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_common_offset_seed_974(dut):
    await run_default(dut, "common_offset", 974)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_common_offset_seed_975(dut):
    await run_default(dut, "common_offset", 975)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_common_offset_seed_976(dut):
    await run_default(dut, "common_offset", 976)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_common_offset_seed_977(dut):
    await run_default(dut, "common_offset", 977)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_common_offset_seed_978(dut):
    await run_default(dut, "common_offset", 978)


# DEFAULT CHANNEL, NO SHIFT


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_no_shift_seed_881(dut):
    await run_default(dut, "no_shift", 881)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_no_shift_seed_882(dut):
    await run_default(dut, "no_shift", 882)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_no_shift_seed_883(dut):
    await run_default(dut, "no_shift", 883)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_no_shift_seed_884(dut):
    await run_default(dut, "no_shift", 884)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_no_shift_seed_885(dut):
    await run_default(dut, "no_shift", 885)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_no_shift_seed_886(dut):
    await run_default(dut, "no_shift", 886)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_no_shift_seed_887(dut):
    await run_default(dut, "no_shift", 887)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_no_shift_seed_888(dut):
    await run_default(dut, "no_shift", 888)


# DEFAULT CHANNEL AT TAU 1.3


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_single_rise_run1_seed_891(dut):
    await run_default(dut, "single_rise_run1", 891, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_single_rise_run1_seed_892(dut):
    await run_default(dut, "single_rise_run1", 892, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_single_rise_run1_seed_893(dut):
    await run_default(dut, "single_rise_run1", 893, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_single_rise_run1_seed_894(dut):
    await run_default(dut, "single_rise_run1", 894, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_single_fall_run4_seed_895(dut):
    await run_default(dut, "single_fall_run4", 895, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_single_fall_run4_seed_896(dut):
    await run_default(dut, "single_fall_run4", 896, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_single_fall_run4_seed_897(dut):
    await run_default(dut, "single_fall_run4", 897, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_single_fall_run4_seed_898(dut):
    await run_default(dut, "single_fall_run4", 898, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_several_classes_seed_901(dut):
    await run_default(dut, "several_classes", 901, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_several_classes_seed_902(dut):
    await run_default(dut, "several_classes", 902, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_several_classes_seed_903(dut):
    await run_default(dut, "several_classes", 903, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_several_classes_seed_904(dut):
    await run_default(dut, "several_classes", 904, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_common_offset_seed_905(dut):
    await run_default(dut, "common_offset", 905, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_common_offset_seed_906(dut):
    await run_default(dut, "common_offset", 906, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_common_offset_seed_907(dut):
    await run_default(dut, "common_offset", 907, 1.3)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_tau_130_common_offset_seed_908(dut):
    await run_default(dut, "common_offset", 908, 1.3)


# DEFAULT CHANNEL, SHIPPED DDNP, ONE RUN-1 CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_rise_run1_seed_3101(dut):
    await run_default_shipped(dut, "single_rise_run1", 3101)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_rise_run1_seed_3102(dut):
    await run_default_shipped(dut, "single_rise_run1", 3102)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_rise_run1_seed_3103(dut):
    await run_default_shipped(dut, "single_rise_run1", 3103)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_rise_run1_seed_3104(dut):
    await run_default_shipped(dut, "single_rise_run1", 3104)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_rise_run1_seed_3105(dut):
    await run_default_shipped(dut, "single_rise_run1", 3105)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_rise_run1_seed_3106(dut):
    await run_default_shipped(dut, "single_rise_run1", 3106)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_rise_run1_seed_3107(dut):
    await run_default_shipped(dut, "single_rise_run1", 3107)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_rise_run1_seed_3108(dut):
    await run_default_shipped(dut, "single_rise_run1", 3108)


# DEFAULT CHANNEL, SHIPPED DDNP, ONE RUN-4+ CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_fall_run4_seed_3111(dut):
    await run_default_shipped(dut, "single_fall_run4", 3111)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_fall_run4_seed_3112(dut):
    await run_default_shipped(dut, "single_fall_run4", 3112)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_fall_run4_seed_3113(dut):
    await run_default_shipped(dut, "single_fall_run4", 3113)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_fall_run4_seed_3114(dut):
    await run_default_shipped(dut, "single_fall_run4", 3114)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_fall_run4_seed_3115(dut):
    await run_default_shipped(dut, "single_fall_run4", 3115)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_fall_run4_seed_3116(dut):
    await run_default_shipped(dut, "single_fall_run4", 3116)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_fall_run4_seed_3117(dut):
    await run_default_shipped(dut, "single_fall_run4", 3117)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_single_fall_run4_seed_3118(dut):
    await run_default_shipped(dut, "single_fall_run4", 3118)


# DEFAULT CHANNEL, SHIPPED DDNP, EVERY CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_several_classes_seed_3121(dut):
    await run_default_shipped(dut, "several_classes", 3121)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_several_classes_seed_3122(dut):
    await run_default_shipped(dut, "several_classes", 3122)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_several_classes_seed_3123(dut):
    await run_default_shipped(dut, "several_classes", 3123)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_several_classes_seed_3124(dut):
    await run_default_shipped(dut, "several_classes", 3124)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_several_classes_seed_3125(dut):
    await run_default_shipped(dut, "several_classes", 3125)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_several_classes_seed_3126(dut):
    await run_default_shipped(dut, "several_classes", 3126)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_several_classes_seed_3127(dut):
    await run_default_shipped(dut, "several_classes", 3127)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_several_classes_seed_3128(dut):
    await run_default_shipped(dut, "several_classes", 3128)


# DEFAULT CHANNEL, SHIPPED DDNP, COMMON OFFSET


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_common_offset_seed_3131(dut):
    await run_default_shipped(dut, "common_offset", 3131)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_common_offset_seed_3132(dut):
    await run_default_shipped(dut, "common_offset", 3132)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_common_offset_seed_3133(dut):
    await run_default_shipped(dut, "common_offset", 3133)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_common_offset_seed_3134(dut):
    await run_default_shipped(dut, "common_offset", 3134)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_common_offset_seed_3135(dut):
    await run_default_shipped(dut, "common_offset", 3135)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_common_offset_seed_3136(dut):
    await run_default_shipped(dut, "common_offset", 3136)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_common_offset_seed_3137(dut):
    await run_default_shipped(dut, "common_offset", 3137)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_common_offset_seed_3138(dut):
    await run_default_shipped(dut, "common_offset", 3138)


# DEFAULT CHANNEL, SHIPPED DDNP, NO SHIFT


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_no_shift_seed_3141(dut):
    await run_default_shipped(dut, "no_shift", 3141)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_no_shift_seed_3142(dut):
    await run_default_shipped(dut, "no_shift", 3142)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_no_shift_seed_3143(dut):
    await run_default_shipped(dut, "no_shift", 3143)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_no_shift_seed_3144(dut):
    await run_default_shipped(dut, "no_shift", 3144)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_no_shift_seed_3145(dut):
    await run_default_shipped(dut, "no_shift", 3145)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_no_shift_seed_3146(dut):
    await run_default_shipped(dut, "no_shift", 3146)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_no_shift_seed_3147(dut):
    await run_default_shipped(dut, "no_shift", 3147)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_default_shipped_no_shift_seed_3148(dut):
    await run_default_shipped(dut, "no_shift", 3148)


# LOW-JITTER CHANNEL, SHIPPED DDNP, ONE RUN-1 CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_single_rise_run1_tau_1334_seed_3151(dut):
    await run_shipped(dut, "single_rise_run1", 3151, 1.334)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_single_rise_run1_tau_1334_seed_3152(dut):
    await run_shipped(dut, "single_rise_run1", 3152, 1.334)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_single_rise_run1_tau_1334_seed_3153(dut):
    await run_shipped(dut, "single_rise_run1", 3153, 1.334)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_single_rise_run1_tau_1334_seed_3154(dut):
    await run_shipped(dut, "single_rise_run1", 3154, 1.334)


# LOW-JITTER CHANNEL, SHIPPED DDNP, ONE RUN-4+ CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_single_fall_run4_tau_1372_seed_3155(dut):
    await run_shipped(dut, "single_fall_run4", 3155, 1.372)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_single_fall_run4_tau_1372_seed_3156(dut):
    await run_shipped(dut, "single_fall_run4", 3156, 1.372)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_single_fall_run4_tau_1372_seed_3157(dut):
    await run_shipped(dut, "single_fall_run4", 3157, 1.372)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_single_fall_run4_tau_1372_seed_3158(dut):
    await run_shipped(dut, "single_fall_run4", 3158, 1.372)


# LOW-JITTER CHANNEL, SHIPPED DDNP, EVERY CLASS


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_several_classes_tau_120_seed_3161(dut):
    await run_shipped(dut, "several_classes", 3161, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_several_classes_tau_120_seed_3162(dut):
    await run_shipped(dut, "several_classes", 3162, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_several_classes_tau_120_seed_3163(dut):
    await run_shipped(dut, "several_classes", 3163, 1.2)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_several_classes_tau_120_seed_3164(dut):
    await run_shipped(dut, "several_classes", 3164, 1.2)


# LOW-JITTER CHANNEL, SHIPPED DDNP, COMMON OFFSET


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_common_offset_tau_145_seed_3165(dut):
    await run_shipped(dut, "common_offset", 3165, 1.45)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_common_offset_tau_145_seed_3166(dut):
    await run_shipped(dut, "common_offset", 3166, 1.45)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_common_offset_tau_145_seed_3167(dut):
    await run_shipped(dut, "common_offset", 3167, 1.45)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_low_jitter_shipped_common_offset_tau_145_seed_3168(dut):
    await run_shipped(dut, "common_offset", 3168, 1.45)
