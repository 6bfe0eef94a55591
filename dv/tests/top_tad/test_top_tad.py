import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import Event

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import STATUS, SectorPlan, make_bank, model_rows, port_sectors, sector_bits  # noqa: E402
from swr_model import chain, channel  # noqa: E402
from swr_model.fixed import PKG  # noqa: E402

IRQ_ENABLE = 0x0024
TAD_SECTOR = 0x0084
TAD_WORDS = 0x0088
IRQ_SECTOR_ERR = 1 << 1
IRQ_TAD_EVENT = 1 << 9

SECTOR_BITS = 4096
SNR_DB = 22.0
PPM = 300.0
JITTER_RMS = 0.02  # the sectors around an event must decode error-free, so less jitter than the default channel
RECOVERY_BEFORE = 8
RECOVERY_AFTER = 32

# The settings of the defect detector chapter for data peaks near 20 codes
TAD_FIELDS = dict(sat_count=6, sat_margin=1, jump_thresh=24, level_shift=6, md_shift=3, md_frac=5, md_len=4,
                  ext_before=2, ext_after=4)
BANK_IDS = ((3, 5), (7, 12), (11, 40))


# BANKS AND SECTORS


def tad_banks(words=SECTOR_BITS // 8, **tad_fields):
    """Three banks alike but for their IDs, with the gain, baseline, timing, LMS and target loops running."""
    banks = []
    for head, zone in BANK_IDS:
        bank = make_bank(test_top.FIR, test_top.TARGET, head=head, zone=zone, data_words=words)
        bank["fe"].update(gain_en=1, base_en=1)
        bank["eq"].update(lms_en=1, tgt_en=1)
        bank["itr"]["sync_max_err"] = 2
        bank["tad"].update(TAD_FIELDS)
        bank["tad"].update(tad_fields)
        banks.append(bank)
    return banks


def written(seed, bits=SECTOR_BITS, snr=SNR_DB, ppm=PPM, phase=0.3):
    config = channel.ChannelConfig(snr_db=snr, ppm=ppm, phase=phase, jitter_rms=JITTER_RMS)
    return channel.readback(None, config, np.random.default_rng(seed), data_len=bits)


def plan_on(bank, readback, **options):
    head, zone = BANK_IDS[bank]
    return SectorPlan(readback, head=head, zone=zone, **options)


def sample_of(readback, bit):
    """ADC sample nearest to the centre of a bit of the sector (preamble bit 0 is bit 0)."""
    return int(np.floor(readback.bit_time[bit] + 0.5))


def saturated(readback, first_bit, samples, level=31):
    start = sample_of(readback, first_bit)
    readback.adc[start:start + samples] = level
    return readback


def faded(readback, first_bit, bits, gain=0.5):
    start, stop = sample_of(readback, first_bit), sample_of(readback, first_bit + bits)
    readback.adc[start:stop] = np.floor(readback.adc[start:stop] * gain + 0.5).astype(np.int64)
    return readback


def copy_of(readback):
    return channel.Readback(**{**readback.__dict__, "adc": readback.adc.copy()})


def starts(order, first_seq=0):
    decisions, previous = [], None
    for index, bank in enumerate(order):
        decisions.append(chain.sector_start(first_seq + index, bank, int(bank != previous), snap_en=1))
        previous = bank
    return decisions


# EXPECTED AND SEEN


def assert_tad_chain(env, banks, decisions):
    """Port sectors bit-exact against the chain model with the defect detector's erasures."""
    expected = chain.run_with_tad(banks, model_rows(env.driven, decisions))
    port, partial = port_sectors(env.beats)
    problems = [] if not partial else [f"{len(partial)} beats after the last tlast"]
    if len(port) != len(expected.sectors):
        problems.append(f"{len(port)} sectors on the port, model expects {len(expected.sectors)}")
    for index, (beats, want) in enumerate(zip(port, expected.sectors)):
        problems += test_top.check_port_sector(beats, want, f"sector {index} (seq {want.seq})")
    assert not problems, "\n".join(problems)
    return expected, port


def recovery_mask(erase, defect_start=None):
    """Bits in a flagged span or its recovery span: 8 bits before and 32 after, and for a defect every bit from its start."""
    erase = np.asarray(erase, bool)
    mask = erase.copy()
    edges = np.flatnonzero(np.diff(np.concatenate([[0], erase.astype(int), [0]])))
    runs = list(zip(edges[::2], edges[1::2]))
    for first, end in runs:
        mask[max(0, first - RECOVERY_BEFORE):end + RECOVERY_AFTER] = True
    if defect_start is not None:
        following = [first for first, _ in runs if first >= defect_start]
        if following:
            mask[defect_start:following[0]] = True
    return mask


def assert_same_outside_span(beats, reference, want, defect_start, what):
    hard, _ = sector_bits(beats)
    reference_hard, _ = sector_bits(reference)
    inside = recovery_mask(want.erase, defect_start)
    assert inside.any(), f"{what}: no bit was erased"
    differ = np.flatnonzero((hard != reference_hard) & ~inside)
    assert not len(differ), f"{what}: {len(differ)} bits outside the flagged and recovery spans differ from the " \
                            f"sector without the event, first at data bit {differ[0]}"
    return inside


def tad_register_words(report):
    sector = report["ta"] | report["md"] << 8 | report["seq"] << 16 | report["valid"] << 24
    return sector, report["words"]


async def read_tad_record(env):
    """TAD_SECTOR and TAD_WORDS, read again until TAD_SECTOR has not moved across the pair."""
    for _ in range(4):
        sector = await env.read(TAD_SECTOR)
        words = await env.read(TAD_WORDS)
        if await env.read(TAD_SECTOR) == sector:
            return sector, words
    raise AssertionError("TAD_SECTOR moved across four read pairs")


async def poll_records(env, polled, stop):
    """Every record that TAD_SECTOR shows, by sequence number."""
    while not stop.is_set():
        sector, words = await read_tad_record(env)
        if sector >> 24 & 1:
            polled.setdefault(sector >> 16 & 0xFF, (sector, words))


async def run_sectors(env, plans, limit=6000):
    """Send the sectors back to back; the record after every sector done, and every record seen on the way."""
    polled, stop = {}, Event()
    poller = cocotb.start_soon(poll_records(env, polled, stop))
    env.drained.clear()
    env.rows.extend(test_top.rows_of(plans))
    at_done = []
    for count in range(1, len(plans) + 1):
        await env.wait_dones(count, limit=limit)
        at_done.append(await read_tad_record(env))
    await env.drained.wait()
    await env.wait_beats_for(len(plans), limit=limit)
    await env.cycles(20)
    stop.set()
    await poller
    polled.setdefault("final", await read_tad_record(env))
    return at_done, polled


def assert_records(records, expected, dones):
    """Every sector's record against the model, then the record that TAD_SECTOR holds when each done is seen."""
    at_done, polled = records
    want = {report["seq"]: tad_register_words(report) for report in expected.tad.reports()}
    final = polled.pop("final")
    assert final == want[max(want)], f"last record {final}, model {want[max(want)]}"
    missed = {seq: want[seq] for seq in want if seq not in polled}
    wrong = {seq: (polled[seq], want[seq]) for seq in polled if polled[seq] != want.get(seq)}
    assert not wrong, f"records that differ from the model (seen, model): {wrong}"
    assert not missed, f"records never seen in TAD_SECTOR: {missed}"

    # the chapter has the record in place when the sector's done is seen
    late = [(seq, hex(seen[0]), seen[1], hex(want[seq][0]), want[seq][1])
            for (_, _, seq), seen in zip(dones, at_done) if seen != want[seq]]
    assert not late, f"sector done seen before its record (seq, TAD_SECTOR, TAD_WORDS, model's two): {late}"


async def save_buffer(env, buffer):
    base = topenv.SAVE_BASE[buffer]
    return [await env.read(base + 4 * offset) for offset in range(8)]


def words_value(words):
    return sum(int(w) << (32 * i) for i, w in enumerate(words))


def assert_loops_in_range(save, expected, seq, bank):
    """A sector's snapshot against the model's, and every loop state inside its limits."""
    assert save[0] and save[0] % 2 == 0, f"save buffer count {save[0]}"
    assert save[1] == seq | bank << 8, f"save buffer holds {save[1]:#x}"
    fe_snap = PKG["swr_fe_snap_t"].unpack(save[2])
    freq = PKG["swr_itr_snap_t"].unpack(save[3])["freq"]
    eq_snap = PKG["swr_eq_snap_t"].unpack(words_value(save[4:8]))
    model = {kind: expected.snapshots[kind][seq] for kind in ("fe", "itr", "eq")}
    fir = [fixed_signed(t, 10) for t in eq_snap["fir"]]
    tgt = [fixed_signed(g, 10) for g in eq_snap["tgt"]]
    seen = {"gain": fe_snap["gain"], "base": fe_snap["base"], "freq": freq, "fir": fir, "tgt": tgt}
    want = {"gain": model["fe"]["gain"], "base": model["fe"]["base"], "freq": model["itr"]["freq"],
            "fir": [int(t) for t in model["eq"]["fir"]], "tgt": [fixed_signed(g, 10) for g in model["eq"]["tgt"]]}
    assert seen == want, f"sector {seq}: loop state {seen}, model {want}"
    assert 0 < fe_snap["gain"] < 4095, f"sector {seq}: gain {fe_snap['gain']} at a limit"
    assert -2048 < fe_snap["base"] < 2047, f"sector {seq}: baseline {fe_snap['base']} at a limit"
    assert -(1 << 23) < freq < (1 << 23) - 1, f"sector {seq}: timing frequency {freq} at a limit"
    assert all(-512 < t < 511 for t in fir + tgt), f"sector {seq}: equalizer taps {fir + tgt} at a limit"
    return seen


def fixed_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


async def started(dut, seed):
    env = await test_top.started(dut, seed, ready_rate=0.9)
    await env.write(IRQ_ENABLE, IRQ_TAD_EVENT)
    return env


# THERMAL ASPERITY IN THE DATA


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_saturation_200_samples_in_data(dut):
    """ADC saturated for 200 samples from data bit 1,500: the sector closes with erasures, loops stay in range, bits outside the spans match the sector without it, and the next sector is clean."""
    env = await started(dut, 301)
    banks = tad_banks()
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    clean = written(310)
    hit = saturated(copy_of(clean), clean.data.start + 1500, 200)
    plans = [plan_on(0, clean, gap=8), plan_on(1, hit, lead=2, gap=8), plan_on(2, written(311), lead=2)]
    records = await run_sectors(env, plans)

    expected, port = assert_tad_chain(env, banks, starts((0, 1, 2)))
    statuses = [beats[-1].status for beats in port]
    assert statuses == [0, STATUS["erasures"], 0], f"statuses {[hex(s) for s in statuses]}"
    assert [status for _, status, _ in env.dones] == statuses
    assert_records(records, expected, env.dones)
    assert expected.tad.reports()[1]["ta"] == 1, "the model found no single asperity event"

    inside = assert_same_outside_span(port[1], port[0], expected.sectors[1], None, "asperity sector")
    _, llr = sector_bits(port[1])
    assert not np.any(llr[np.array(expected.sectors[1].erase, bool)]), "an erased bit has a nonzero LLR"
    test_top.assert_decodes(port[0], clean.data_bits, "sector without the asperity")
    test_top.assert_decodes(port[2], plans[2].readback.data_bits, "sector after the asperity")
    dut._log.info(f"asperity: {int(np.sum(expected.sectors[1].erase))} bits erased, "
                  f"{int(inside.sum())} in the flagged and recovery spans")

    irq_status = await env.read(topenv.IRQ_STATUS)
    assert irq_status & IRQ_TAD_EVENT, f"IRQ_STATUS {irq_status:#x} without TAD_EVENT"
    assert not irq_status & IRQ_SECTOR_ERR, f"IRQ_STATUS {irq_status:#x}: erasures alone raised SECTOR_ERR"
    assert int(dut.irq.value) == 1, "irq low with TAD_EVENT set and enabled"
    await env.write(topenv.IRQ_STATUS, IRQ_TAD_EVENT)

    save = await save_buffer(env, 1)
    loops = assert_loops_in_range(save, expected, 1, 1)
    dut._log.info(f"loop state after the asperity sector {loops}")
    results.record("tad_saturation", erased_bits=int(np.sum(expected.sectors[1].erase)),
                   flagged_words=expected.tad.reports()[1]["words"], loops=loops)
    await test_top.finish(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_baseline_jump_in_data(dut):
    """The baseline steps up by 28 codes for 240 samples: jump hits, and the rest of the sector as without it."""
    env = await started(dut, 302)
    banks = tad_banks()
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    clean = written(320)
    hit = copy_of(clean)
    start = sample_of(hit, hit.data.start + 2200)
    hit.adc[start:start + 240] = np.clip(hit.adc[start:start + 240] + 28, -32, 31)
    plans = [plan_on(0, clean, gap=8), plan_on(1, hit, lead=2, gap=8), plan_on(2, written(321), lead=2)]
    records = await run_sectors(env, plans)

    expected, port = assert_tad_chain(env, banks, starts((0, 1, 2)))
    assert_records(records, expected, env.dones)
    report = expected.tad.reports()[1]
    assert report["ta"] >= 1 and any(w.jump for w in expected.tad.sectors[1].words), f"no jump hit in {report}"
    assert [beats[-1].status for beats in port] == [0, STATUS["erasures"], 0]
    assert_same_outside_span(port[1], port[0], expected.sectors[1], None, "jump sector")
    test_top.assert_decodes(port[2], plans[2].readback.data_bits, "sector after the jump")
    await test_top.finish(env)


# ASPERITY IN THE PREAMBLE AND OVER THE SYNC MARK


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_asperity_in_preamble(dut):
    """40 saturated samples over acquisition block A: the feed-forward load is skipped, the sector still finds its sync mark and decodes."""
    env = await started(dut, 303)
    banks = tad_banks(words=128)
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    hit = saturated(written(330, bits=1024), 20, 40)
    plans = [plan_on(0, hit, gap=8), plan_on(1, written(331, bits=1024), lead=2)]
    records = await run_sectors(env, plans)

    expected, port = assert_tad_chain(env, banks, starts((0, 1)))
    assert_records(records, expected, env.dones)
    assert expected.tad.reports()[0]["ta"] == 1, "the model found no asperity in the preamble"
    assert [beats[-1].status for beats in port] == [0, 0], \
        f"statuses {[hex(beats[-1].status) for beats in port]}, a preamble erasure erases no data bit"
    test_top.assert_decodes(port[0], hit.data_bits, "sector with the preamble asperity")
    test_top.assert_decodes(port[1], plans[1].readback.data_bits, "sector after it")
    assert await env.read(topenv.IRQ_STATUS) & IRQ_TAD_EVENT
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_asperity_over_sync_mark(dut):
    """60 saturated samples over the sync mark: the sector closes with no_sync and no data, never a false sync, and the next sector decodes."""
    env = await started(dut, 304)
    banks = tad_banks(words=128)
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    hit = saturated(written(340, bits=1024), 192 - 20, 60)
    plans = [plan_on(0, hit, gap=8), plan_on(1, written(341, bits=1024), lead=2)]
    records = await run_sectors(env, plans)

    expected, port = assert_tad_chain(env, banks, starts((0, 1)))
    assert_records(records, expected, env.dones)
    assert len(port[0]) == 1 and port[0][0].data == 0, f"sector over the sync mark carried {len(port[0])} beats"
    assert port[0][-1].status == STATUS["no_sync"], f"status {port[0][-1].status:#x}"
    assert port[1][-1].status == 0
    test_top.assert_decodes(port[1], plans[1].readback.data_bits, "sector after it")
    assert await env.read(topenv.CNT_NO_SYNC) == 1
    await test_top.finish(env)


# MEDIA DEFECT


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_dropout_2000_bits_half_amplitude(dut):
    """Amplitude halved for 2,000 data bits: a defect event, and bits outside the spans as in the sector without it."""
    env = await started(dut, 305)
    banks = tad_banks()
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    clean = written(350)
    hit = faded(copy_of(clean), clean.data.start + 1000, 2000)
    plans = [plan_on(0, clean, gap=8), plan_on(1, hit, lead=2, gap=8), plan_on(2, written(351), lead=2)]
    records = await run_sectors(env, plans)

    expected, port = assert_tad_chain(env, banks, starts((0, 1, 2)))
    assert_records(records, expected, env.dones)
    report = expected.tad.reports()[1]
    assert report["md"] >= 1 and report["ta"] == 0, f"model report {report}"
    assert [beats[-1].status for beats in port] == [0, STATUS["erasures"], 0]
    erased = np.array(expected.sectors[1].erase, bool)
    covered = np.count_nonzero(erased[1000:3000])
    dut._log.info(f"dropout: {covered} of its 2,000 bits erased, {report['md']} defect events")
    assert_same_outside_span(port[1], port[0], expected.sectors[1], 1000, "dropout sector")
    test_top.assert_decodes(port[2], plans[2].readback.data_bits, "sector after the dropout")
    results.record("tad_dropout", erased_in_dropout=int(covered), md_events=report["md"])
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_saturation_with_adc_bubbles(dut):
    """ADC bubbles just ahead of and inside a saturated stretch: the extension before the event shrinks with them, as the model says."""
    env = await started(dut, 306)
    banks = tad_banks(words=256)
    for index, bank in enumerate(banks):
        await env.commit(index, bank)

    hit = saturated(written(360, bits=2048), 192 + 16 + 900, 120)
    first_word = sample_of(hit, 192 + 16 + 900) // 8
    bubbles = (first_word - 1, first_word, first_word + 5, first_word + 6)
    plans = [plan_on(0, hit, gap=8, bubbles=bubbles), plan_on(1, written(361, bits=2048), lead=2)]
    records = await run_sectors(env, plans)

    expected, port = assert_tad_chain(env, banks, starts((0, 1)))
    assert [beats[-1].status for beats in port] == [STATUS["erasures"], 0]
    test_top.assert_decodes(port[1], plans[1].readback.data_bits, "sector after the asperity")
    results.cover_detector("adc_bubble")
    assert_records(records, expected, env.dones)
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_reset_inside_asperity(dut):
    """Reset while a saturated stretch is being flagged: the record and TAD_EVENT clear, and the next sector carries no erasure."""
    env = await started(dut, 307)
    banks = tad_banks(words=256)
    await env.commit(0, banks[0])
    hit = saturated(written(370, bits=2048), 192 + 16 + 400, 400)
    plan = plan_on(0, hit, gap=8)
    start = env.rows_driven
    env.drained.clear()
    env.rows.extend(test_top.rows_of([plan]))
    inside = plan.lead + sample_of(hit, 192 + 16 + 400) // 8 + 20
    await env.wait_for(lambda: env.rows_driven - start >= inside, 3000, "the saturated stretch")
    assert await env.read(topenv.IRQ_STATUS) & IRQ_TAD_EVENT, "no event before the reset"

    await env.reset(3)
    beats_at_reset = len(env.beats)
    await env.cycles(4)
    assert (await env.read(TAD_SECTOR), await env.read(TAD_WORDS)) == (0, 0), "record survived the reset"
    assert not await env.read(topenv.IRQ_STATUS) & IRQ_TAD_EVENT, "TAD_EVENT survived the reset"

    env.driven.clear()
    await env.write(IRQ_ENABLE, IRQ_TAD_EVENT)
    await env.commit(0, banks[0])
    after = plan_on(0, written(371, bits=2048), lead=2)
    dones = len(env.dones)
    await env.send(test_top.rows_of([after]))
    await env.wait_dones(dones + 1, limit=3000)
    record = await read_tad_record(env)
    await env.wait_beats_for(1, limit=3000)

    expected = chain.run_with_tad(banks, model_rows(env.driven, starts((0,))))
    port, partial = port_sectors(env.beats[beats_at_reset:])
    assert len(port) == 1 and not partial, f"{len(port)} sectors after the reset"
    problems = test_top.check_port_sector(port[0], expected.sectors[0], "sector after the reset")
    assert not problems, "\n".join(problems)
    assert port[0][-1].status == 0 and not any(expected.sectors[0].erase)
    assert record == tad_register_words(expected.tad.reports()[0]) == (1 << 24, 0), f"record {record}"
    assert not await env.read(topenv.IRQ_STATUS) & IRQ_TAD_EVENT
    test_top.assert_decodes(port[0], after.readback.data_bits, "sector after the reset")
    await test_top.finish(env)
