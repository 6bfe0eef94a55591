import dataclasses
import sys
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import test_top  # noqa: E402
from test_top import FIR, TARGET, finish, noiseless, readback, rows_of, started  # noqa: E402
from topenv import IRQ_STATUS, SAVE_BASE, STATUS, SectorPlan, make_bank, port_sectors, sector_bits  # noqa: E402
from swr_model import fixed  # noqa: E402

VERSION = 0x0004
TAD_SECTOR = 0x0084
TAD_WORDS = 0x0088
TAD_EVENT = 1 << 9
HEAD, ZONE = 3, 5
DATA_BITS = 4096
RECOVERY_BEFORE = 8
RECOVERY_AFTER = 32

TAD = dict(sat_count=6, sat_margin=1, jump_thresh=24, level_shift=6, md_shift=3, md_frac=5, md_len=4,
           ext_before=2, ext_after=4)


def live_bank(tad=None):
    bank = make_bank(FIR, TARGET, head=HEAD, zone=ZONE, data_words=DATA_BITS // 8)
    bank["fe"].update(gain_en=1, base_en=1)
    bank["eq"].update(lms_en=1)
    bank["tad"].update(tad or TAD)
    return bank


def with_samples(clean, first_bit, count, change, base=None):
    """A copy of a readback with ``count`` ADC samples changed, from the sample of bit ``first_bit``.

    Bits count from the first data bit, or from written bit ``base`` when it is given.
    """
    adc = clean.adc.copy()
    origin = clean.data.start if base is None else base
    start = int(np.floor(clean.bit_time[origin + first_bit] + 0.5))
    adc[start:start + count] = change(adc[start:start + count])
    return dataclasses.replace(clean, adc=adc)


def saturate(samples):
    return np.full_like(samples, 31)


def plan_of(source):
    return SectorPlan(source, head=HEAD, zone=ZONE)


def zero_run(llr, inside):
    """First and last bit of the run of zero LLRs that holds bit ``inside``."""
    assert llr[inside] == 0, f"bit {inside} has LLR {llr[inside]}, expected an erasure"
    first = inside
    while first > 0 and llr[first - 1] == 0:
        first -= 1
    last = inside
    while last + 1 < len(llr) and llr[last + 1] == 0:
        last += 1
    return first, last


def errors_outside(beats, data_bits, first, last):
    hard, _ = sector_bits(beats)
    hard = hard[: len(data_bits)]
    keep = np.ones(len(data_bits), bool)
    keep[max(first, 0):last + 1] = False
    return int(np.count_nonzero((hard != data_bits) & keep))


async def loop_state(env, buffer):
    """Gain, baseline, frequency and FIR taps from a save buffer."""
    base = SAVE_BASE[buffer]
    fe = await env.read(base + 0x008)
    freq = await env.read(base + 0x00C)
    eq = 0
    for index in range(4):
        eq |= (await env.read(base + 0x010 + 4 * index)) << (32 * index)
    taps = [fixed.wrap((eq >> (10 * tap)) & 0x3FF, 10) for tap in range(10)]
    return dict(gain=fe & 0xFFF, base=fixed.wrap((fe >> 12) & 0xFFF, 12), freq=fixed.wrap(freq, 32), taps=taps)


async def record(env):
    value = await env.read(TAD_SECTOR)
    words = await env.read(TAD_WORDS)
    return dict(ta=value & 0xFF, md=(value >> 8) & 0xFF, seq=(value >> 16) & 0xFF, valid=(value >> 24) & 1,
                words=words & 0xFFFF)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_saturation_200_samples_in_data(dut):
    """200 samples at code 31 in the data: erased span, normal close, same decisions elsewhere, next sector clean."""
    env = await started(dut, 31, ready_rate=1.0)
    assert (await env.read(VERSION)) & (1 << 16), "VERSION.TAD clear in the default build"
    await env.commit(0, live_bank())
    await env.write(IRQ_STATUS, 0xFFFFFFFF)

    clean = readback(noiseless(phase=0.3), DATA_BITS, 5)
    hit = with_samples(clean, 2000, 200, saturate)
    await env.send(rows_of([plan_of(clean), plan_of(hit)]))
    await env.wait_dones(2)
    report = await record(env)
    irq = await env.read(IRQ_STATUS)
    before = await loop_state(env, 0)
    after = await loop_state(env, 1)
    await env.send(rows_of([plan_of(clean)]))
    await env.wait_beats_for(3, limit=4000)

    # The loops hold over the flagged words, so the sector with the asperity moves
    # them about as little as the clean sector before it did.
    dut._log.info("loops after the clean sector %s, after the asperity %s", before, after)
    assert abs(after["gain"] - before["gain"]) <= 16 and abs(after["base"] - before["base"]) <= 64
    assert abs(after["freq"] - before["freq"]) <= 2**30 // 10000
    assert max(abs(a - b) for a, b in zip(after["taps"], before["taps"])) <= 4

    statuses = [status for _, status, _ in env.dones]
    assert statuses == [0, STATUS["erasures"], 0], f"statuses {[hex(s) for s in statuses]}"
    assert report["valid"] and report["seq"] == env.dones[1][2], f"record {report}"
    assert report["ta"] == 1 and report["md"] == 0, f"record {report}"
    assert 28 <= report["words"] <= 40, f"record {report}"
    assert irq & TAD_EVENT, f"IRQ_STATUS {irq:#x}"

    port, _ = port_sectors(env.beats)
    test_top.assert_decodes(port[0], clean.data_bits, "sector before the asperity")
    test_top.assert_decodes(port[2], clean.data_bits, "sector after the asperity")
    _, llr = sector_bits(port[1])
    first, last = zero_run(llr, 2100)
    assert first <= 2000 and last >= 2199, f"erased bits {first} to {last}"
    assert last - first < 280, f"erased bits {first} to {last}"
    wrong = errors_outside(port[1], clean.data_bits, first - RECOVERY_BEFORE, last + RECOVERY_AFTER)
    assert wrong == 0, f"{wrong} bit errors outside the erased and recovery spans"
    dut._log.info("record %s, erased bits %d to %d", report, first, last)
    await finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_dropout_2000_bits_half_amplitude(dut):
    """A 2,000-bit dropout to half amplitude: one defect event, decisions kept outside the spans."""
    env = await started(dut, 32, ready_rate=1.0)
    await env.commit(0, live_bank())

    clean = readback(noiseless(phase=0.7), DATA_BITS, 6)
    dropped = with_samples(clean, 1000, 2000, lambda samples: samples // 2)
    await env.send(rows_of([plan_of(dropped)]))
    await env.wait_dones(1)
    report = await record(env)
    await env.send(rows_of([plan_of(clean)]))
    await env.wait_beats_for(2, limit=4000)

    statuses = [status for _, status, _ in env.dones]
    assert statuses == [STATUS["erasures"], 0], f"statuses {[hex(s) for s in statuses]}"
    assert report["ta"] == 0 and report["md"] >= 1, f"record {report}"

    port, _ = port_sectors(env.beats)
    test_top.assert_decodes(port[1], clean.data_bits, "sector after the dropout")
    _, llr = sector_bits(port[0])
    first, last = zero_run(llr, 2000)
    assert 1000 <= first <= 1160 and last >= 2999, f"erased bits {first} to {last}"
    wrong = errors_outside(port[0], clean.data_bits, 1000 - RECOVERY_BEFORE, last + RECOVERY_AFTER)
    assert wrong == 0, f"{wrong} bit errors outside the erased and recovery spans"
    dut._log.info("record %s, erased bits %d to %d", report, first, last)
    await finish(env)


async def one_then_clean(env, first):
    """Send a changed sector and a clean one; the record and IRQ_STATUS as they stand after the first."""
    await env.write(IRQ_STATUS, 0xFFFFFFFF)
    await env.send(rows_of([plan_of(first)]))
    await env.wait_dones(1)
    report = await record(env)
    irq = await env.read(IRQ_STATUS)
    return report, irq


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_asperity_between_acquisition_blocks(dut):
    """A short saturation between blocks A and B: the loops hold, the load stays, and the sector decodes."""
    env = await started(dut, 36, ready_rate=1.0)
    await env.commit(0, live_bank())
    clean = readback(noiseless(phase=0.3), DATA_BITS, 9)
    hit = with_samples(clean, 64, 6, saturate, base=clean.preamble.start)
    report, irq = await one_then_clean(env, hit)
    await env.send(rows_of([plan_of(clean)]))
    await env.wait_beats_for(2, limit=4000)

    statuses = [status for _, status, _ in env.dones]
    assert statuses == [0, 0], f"statuses {[hex(s) for s in statuses]}"
    assert report["ta"] == 1 and irq & TAD_EVENT, f"record {report}, IRQ_STATUS {irq:#x}"
    port, _ = port_sectors(env.beats)
    test_top.assert_decodes(port[0], clean.data_bits, "sector with the asperity in its preamble")
    test_top.assert_decodes(port[1], clean.data_bits, "sector after it")
    await finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_asperity_over_acquisition_block(dut):
    """Saturation over acquisition block B: the sector closes, decodes if it synced, and the next is clean."""
    env = await started(dut, 34, ready_rate=1.0)
    await env.commit(0, live_bank())
    clean = readback(noiseless(phase=0.3), DATA_BITS, 7)
    hit = with_samples(clean, 100, 80, saturate, base=clean.preamble.start)
    report, irq = await one_then_clean(env, hit)
    await env.send(rows_of([plan_of(clean)]))
    await env.wait_beats_for(2, limit=4000)

    statuses = [status for _, status, _ in env.dones]
    assert statuses[0] in (0, STATUS["no_sync"]) and statuses[1] == 0, f"statuses {[hex(s) for s in statuses]}"
    assert report["ta"] == 1 and irq & TAD_EVENT, f"record {report}, IRQ_STATUS {irq:#x}"
    port, _ = port_sectors(env.beats)
    if statuses[0] == 0:
        test_top.assert_decodes(port[0], clean.data_bits, "sector with the asperity in its preamble")
    test_top.assert_decodes(port[1], clean.data_bits, "sector after it")
    dut._log.info("status %#x, record %s", statuses[0], report)
    await finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_asperity_over_sync_mark(dut):
    """Saturation over the whole sync mark: no false sync, a no-sync close, and the next sector is clean."""
    env = await started(dut, 35, ready_rate=1.0)
    await env.commit(0, live_bank())
    clean = readback(noiseless(phase=0.3), DATA_BITS, 8)
    length = clean.sync.stop - clean.sync.start
    hit = with_samples(clean, -4, length + 8, saturate, base=clean.sync.start)
    report, irq = await one_then_clean(env, hit)
    await env.send(rows_of([plan_of(clean)]))
    await env.wait_beats_for(2, limit=4000)

    statuses = [status for _, status, _ in env.dones]
    assert statuses == [STATUS["no_sync"], 0], f"statuses {[hex(s) for s in statuses]}"
    assert report["ta"] == 1 and irq & TAD_EVENT, f"record {report}, IRQ_STATUS {irq:#x}"
    port, _ = port_sectors(env.beats)
    assert len(port[0]) == 1, f"{len(port[0])} beats in the no-sync sector"
    test_top.assert_decodes(port[1], clean.data_bits, "sector after it")
    await finish(env)
