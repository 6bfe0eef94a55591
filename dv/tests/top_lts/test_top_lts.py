import sys
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
from topenv import SectorPlan, make_bank, port_sectors, sector_rows  # noqa: E402
from swr_model import channel  # noqa: E402
from swr_model.fixed import wrap  # noqa: E402
from swr_model.lts_measure import relative_to_run2, tracking_error  # noqa: E402

LTS_EST_LO = 0x0050
LTS_EST_HI = 0x0054
LTS_BANK = 0x0058

SECTOR_BITS = 40000
SECTORS = 3
LTS_SHIFT = 11
LIMIT_T = 0.02
MAX_SHIFT_T = 0.15
HEAD, ZONE = 6, 21


def lts_bank():
    bank = make_bank(test_top.FIR, test_top.TARGET, head=HEAD, zone=ZONE, data_words=SECTOR_BITS // 8)
    bank["fe"].update(gain_en=1, base_en=1)
    bank["eq"].update(lms_en=1)
    bank["itr"]["sync_max_err"] = 2
    bank["lts"].update(en=1, shift=LTS_SHIFT)
    return bank


async def read_estimates(env):
    low, high, bank = (await env.read(LTS_EST_LO), await env.read(LTS_EST_HI), await env.read(LTS_BANK))
    codes = [wrap((word >> (8 * k)) & 0xFF, 8) for word in (low, high) for k in range(4)]
    return np.array(codes) / 256.0, bank & 3, (bank >> 8) & 1


async def track(dut, name, shifts, seed):
    """Three 40,000-bit sectors on one bank with per-class shifts; estimates read after each sector done."""
    assert max(abs(s) for s in shifts) <= MAX_SHIFT_T + 1e-12
    env = await test_top.started(dut, seed)
    await env.commit(0, lts_bank())

    snr_db = test_top.ACCURACY_SNR_DB
    rng = np.random.default_rng(seed)
    history = []
    for sector in range(SECTORS):
        config = channel.ChannelConfig(snr_db=snr_db, class_shift=tuple(shifts),
                                       phase=float(rng.uniform()))
        plan = SectorPlan(channel.readback(None, config, rng, data_len=SECTOR_BITS), head=HEAD, zone=ZONE, gap=8)
        await env.send(sector_rows(plan, sector))
        await env.wait_dones(sector + 1, limit=8000)
        await env.cycles(20)
        estimates, bank, valid = await read_estimates(env)
        assert valid and bank == 0, f"LTS_BANK reads bank {bank}, valid {valid} after sector {sector}"
        history.append(estimates)
        dut._log.info(f"{name}: after sector {sector} estimates (T) {np.round(estimates, 4).tolist()}")

    await env.wait_beats_for(SECTORS, limit=12000)
    port, _ = port_sectors(env.beats)
    statuses = [beats[-1].status for beats in port]

    # figure against the injected shifts, both relative to the run-2 mean
    want = relative_to_run2(shifts)
    error = tracking_error(history[-1], shifts)
    worst = int(np.argmax(np.abs(error)))
    results.record(f"lts_{name}", injected_t=list(map(float, shifts)), expected_relative_t=want.round(4).tolist(),
                   estimates_t=[h.round(4).tolist() for h in history], error_t=error.round(4).tolist(),
                   max_error_t=float(abs(error[worst])), worst_class=worst, limit_t=LIMIT_T,
                   sector_bits=SECTOR_BITS, sectors=SECTORS, snr_db=snr_db,
                   sector_status=statuses)
    dut._log.info(f"{name}: error per class (T) {error.round(4).tolist()}, worst {error[worst]:+.4f} "
                  f"on class {worst}, limit {LIMIT_T}")
    # a sector that lost its data also leaves the loop a sector short, so both are reported together
    misses = []
    if abs(error[worst]) > LIMIT_T:
        misses.append(f"class {worst} estimate {history[-1][worst]:+.4f} T, injected {want[worst]:+.4f} T "
                      f"relative to run 2, {abs(error[worst]):.4f} T off, limit {LIMIT_T} T")
    if statuses != [0] * SECTORS:
        misses.append(f"sector statuses {[hex(s) for s in statuses]}")
    try:
        await test_top.finish(env)
    except AssertionError as error:
        misses.append(str(error))
    assert not misses, "; ".join(misses)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_single_class_rise_run1(dut):
    """+0.15 T on class 0 (rising after a run of 1) alone."""
    await track(dut, "single_rise_run1", (0.15, 0, 0, 0, 0, 0, 0, 0), 301)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_single_class_fall_run4(dut):
    """-0.15 T on class 7 (falling after a run of 4 or more), the rarest class."""
    await track(dut, "single_fall_run4", (0, 0, 0, 0, 0, 0, 0, -0.15), 302)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_several_classes(dut):
    """A different shift on every class, run-2 classes included, up to 0.15 T."""
    await track(dut, "several_classes", (0.12, 0.03, -0.10, 0.15, -0.08, -0.03, 0.06, -0.15), 303)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_common_offset(dut):
    """Several classes with +0.05 T added to every class, which the loop must not see."""
    base = np.array((0.10, 0.0, -0.05, 0.10, -0.05, 0.0, 0.05, -0.10))
    await track(dut, "common_offset", tuple(float(v) for v in base + 0.05), 304)

