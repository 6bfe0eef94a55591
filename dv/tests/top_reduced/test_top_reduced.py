import sys
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import STATUS, TopEnv, port_sectors, sector_bits  # noqa: E402
from swr_model import fixed  # noqa: E402

VERSION = 0x0004
VERSION_REDUCED = 0x00000100
UNIT_REGISTERS = range(0x0060, 0x008C, 4)    # the monitor's and the defect detector's result registers
IRQ_TAD_EVENT = 1 << 9
TAD_WORD = 81
MON_WORD = 82
TAD_FIELDS = dict(sat_count=10, sat_margin=1, jump_thresh=28, level_shift=6, md_frac=6, md_len=8, ext_before=2,
                  ext_after=4)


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
        bank["tad"].update(TAD_FIELDS, sat_count=10 + index)
        for name in bank["mon"]:
            if not name.startswith("rsvd"):
                bank["mon"][name] = 5 + index
    return banks


def writable(value):
    """A bank block with every field at its largest value and the reserved fields zero."""
    if isinstance(value, dict):
        return {name: 0 if name.startswith("rsvd") else writable(field) for name, field in value.items()}
    return [writable(item) for item in value] if isinstance(value, list) else -1


async def unit_registers(env):
    return {address: await env.read(address) for address in UNIT_REGISTERS}


# TESTS


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reduced_registers_after_reset(dut):
    """VERSION shows neither unit, the monitor registers read zero, and the tad and mon bank words are stored."""
    env = await test_top.started(dut, 201, ready_rate=1.0)
    version = await env.read(VERSION)
    assert version == VERSION_REDUCED, f"VERSION {version:#010x}, expected {VERSION_REDUCED:#010x}"
    nonzero = {hex(a): hex(v) for a, v in (await unit_registers(env)).items() if v}
    assert not nonzero, f"unit registers after reset {nonzero}"

    # the tad and mon words keep every field and read zero in reserved bits
    full = fixed.BANK.zero()
    full["tad"], full["mon"] = writable(full["tad"]), writable(full["mon"])
    masks = fixed.bank_words(full)
    for bank in range(3):
        base = topenv.BANK_BASE[bank]
        for word, pattern in ((TAD_WORD, 0xA5C31E69 ^ bank), (MON_WORD, 0x5A3CE196 ^ bank)):
            await env.write(base + 4 * word, pattern)
            seen = await env.read(base + 4 * word)
            assert seen == pattern & masks[word], \
                f"bank {bank} word {word}: reads {seen:#010x}, wrote {pattern:#010x}, fields {masks[word]:#010x}"

    # a MON_SEQ read freezes nothing here and is not refused
    assert await env.read(0x0060) == 0
    assert not any((await unit_registers(env)).values())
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
    nonzero = {hex(a): hex(v) for a, v in (await unit_registers(env)).items() if v}
    assert not nonzero, f"unit registers after the sectors {nonzero}"
    irq_status = await env.read(topenv.IRQ_STATUS)
    assert not irq_status & IRQ_TAD_EVENT, f"IRQ_STATUS {irq_status:#x} has TAD_EVENT"
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_reduced_monitor_reads_zero_under_traffic(dut):
    """The unit registers read zero before, during and after noisy sectors with the monitor's bank fields set."""
    env = await test_top.started(dut, 203, ready_rate=0.9)
    banks = defect_banks()
    await env.commit(0, banks[0])
    plans = [test_top.on_bank(banks, 0, seed=220 + k, snr=20.0, lead=1, gap=4) for k in range(3)]
    env.drained.clear()
    env.rows.extend(test_top.rows_of(plans))

    readings = []
    while len(env.dones) < 3:
        readings.append((len(env.dones), await env.read(0x0060), await env.read(0x0064), await env.read(0x0084)))
    await env.wait_beats_for(3, limit=3000)
    readings.append((3, *(await unit_registers(env)).values()))
    nonzero = [r for r in readings if any(r[1:])]
    assert not nonzero, f"unit registers not zero (dones, values): {nonzero[:4]}"
    assert {r[0] for r in readings} >= {0, 3}, "no reading before the first sector done"
    port, _ = port_sectors(env.beats)
    assert [beats[-1].status for beats in port] == [0, 0, 0]
    await test_top.finish(env)
