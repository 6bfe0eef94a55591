import sys
from pathlib import Path

import numpy as np
import cocotb

for folder in ("top", "top_accuracy"):
    sys.path.insert(0, str(Path(__file__).resolve().parent.parent / folder))

import results  # noqa: E402
import test_top  # noqa: E402
import test_top_accuracy  # noqa: E402
import topenv  # noqa: E402
from topenv import STATUS, TopEnv, port_sectors, sector_bits  # noqa: E402
from swr_model import chain  # noqa: E402

VERSION = 0x0004
MON_MSE = 0x0060
MON_HIST = 0x0064
VERSION_REDUCED = 0x00000100
TAD_WORD = 81
MON_WORD = 82


# SUITE-WIDE CHECKS
# The top-level tests run here unchanged. Their figures are filed under names of
# this build, and every one of them fails on a sector that reports erasures.

_record = results.record


def _record_reduced(name, **figures):
    _record(f"reduced_{name}", **figures)


results.record = _record_reduced

_check_clean = TopEnv.check_clean


def _check_clean_reduced(self):
    erased = [(seq, status) for _, status, seq in self.dones if status & STATUS["erasures"]]
    erased += [(beat.seq, beat.status) for beat in self.beats if beat.last and beat.status & STATUS["erasures"]]
    assert not erased, f"erasures status in the reduced build (seq, status): {erased[:8]}"
    _check_clean(self)


TopEnv.check_clean = _check_clean_reduced


# STIMULUS


def saturate(plan, first_bit, samples, level=31):
    """Drive ``samples`` ADC samples to one rail from the sample of a data bit on."""
    readback = plan.readback
    start = int(np.floor(readback.bit_time[readback.data.start + first_bit] + 0.5))
    readback.adc[start:start + samples] = level
    return start


def dropout(plan, first_bit, bits, gain=0.5):
    readback = plan.readback
    start = int(np.floor(readback.bit_time[readback.data.start + first_bit] + 0.5))
    stop = int(np.floor(readback.bit_time[readback.data.start + first_bit + bits] + 0.5))
    readback.adc[start:stop] = np.floor(readback.adc[start:stop] * gain + 0.5).astype(np.int64)
    return start, stop


def defect_banks():
    """Three banks with every defect-detector and monitor field set, which this build must ignore."""
    banks = test_top.three_banks()
    for index, bank in enumerate(banks):
        bank["tad"].update(ta_thresh=28 + index, md_thresh=6, hold_samples=16)
        bank["mon"].update(mse_shift=4, hist_shift=1)
    return banks


# TESTS


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reduced_registers_after_reset(dut):
    """VERSION shows neither unit, the monitor registers read zero, and the tad and mon bank words are stored."""
    env = await test_top.started(dut, 201, ready_rate=1.0)
    version = await env.read(VERSION)
    assert version == VERSION_REDUCED, f"VERSION {version:#010x}, expected {VERSION_REDUCED:#010x}"
    assert await env.read(MON_MSE) == 0, "MON_MSE after reset"
    assert await env.read(MON_HIST) == 0, "MON_HIST after reset"

    for bank in range(3):
        base = topenv.BANK_BASE[bank]
        tad = 0x00A5C31E + bank
        mon = 0x0000005A + 0x10 * bank
        await env.write(base + 4 * TAD_WORD, 0xFF000000 | tad)
        await env.write(base + 4 * MON_WORD, 0xFFFFFF00 | mon)
        seen = (await env.read(base + 4 * TAD_WORD), await env.read(base + 4 * MON_WORD))
        assert seen == (tad & 0x00FFFFFF, mon & 0xFF), \
            f"bank {bank}: tad word {seen[0]:#010x}, mon word {seen[1]:#010x}"
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_reduced_ignores_asperity_and_dropout(dut):
    """200 saturated samples, a 50 % dropout and a preamble asperity with the detector's thresholds set: no erasure, bit-exact to the model without one."""
    env = await test_top.started(dut, 202)
    banks = defect_banks()
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    plans = [test_top.on_bank(banks, 0, seed=210, snr=24.0, gap=8),
             test_top.on_bank(banks, 1, seed=211, snr=24.0, lead=2, gap=8),
             test_top.on_bank(banks, 2, seed=212, snr=24.0, lead=2)]
    saturate(plans[0], 300, 200)
    dropout(plans[1], 100, 500)
    plans[2].readback.adc[40:80] = -32
    await env.send(test_top.rows_of(plans))
    await env.wait_beats_for(3, limit=4000)
    await env.wait_dones(3)

    expected, port = test_top.assert_chain(env, banks, test_top.decisions_for((0, 1, 2)))
    for index, (beats, want) in enumerate(zip(port, expected.sectors)):
        assert not beats[-1].status & STATUS["erasures"], f"sector {index}: status {beats[-1].status:#x}"
        _, llr = sector_bits(beats)
        zeros = np.flatnonzero(llr == 0)
        model_zeros = np.flatnonzero(np.array(want.llr) == 0)
        assert np.array_equal(zeros, model_zeros), \
            f"sector {index}: {len(zeros)} zero LLRs on the port, {len(model_zeros)} in the model"
    assert await env.read(MON_MSE) == 0 and await env.read(MON_HIST) == 0, "monitor registers after sectors"
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_reduced_monitor_reads_zero_under_traffic(dut):
    """MON_MSE and MON_HIST read zero before, during and after noisy sectors with the monitor's bank fields set."""
    env = await test_top.started(dut, 203, ready_rate=0.9)
    banks = defect_banks()
    await env.commit(0, banks[0])
    plans = [test_top.on_bank(banks, 0, seed=220 + k, snr=20.0, lead=1, gap=4) for k in range(3)]
    env.drained.clear()
    env.rows.extend(test_top.rows_of(plans))

    readings = []
    while len(env.dones) < 3:
        readings.append((len(env.dones), await env.read(MON_MSE), await env.read(MON_HIST)))
    await env.wait_beats_for(3, limit=3000)
    readings.append((3, await env.read(MON_MSE), await env.read(MON_HIST)))
    nonzero = [r for r in readings if r[1] or r[2]]
    assert not nonzero, f"monitor registers not zero (dones, MSE, HIST): {nonzero[:4]}"
    assert {r[0] for r in readings} >= {0, 3}, "no reading before the first sector done"
    port, _ = port_sectors(env.beats)
    assert [beats[-1].status for beats in port] == [0, 0, 0]
    await test_top.finish(env)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_reduced_accuracy_plain_viterbi(dut):
    """The plain Viterbi accuracy test of the default build, run on this one."""
    await test_top_accuracy.test_accuracy_plain_viterbi.func(dut)
