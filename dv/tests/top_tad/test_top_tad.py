import copy
import sys
from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, ReadWrite

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import STATUS, SectorPlan, make_bank, model_rows, port_sectors, sector_bits  # noqa: E402
from swr_model import chain, channel, ddnp, tad  # noqa: E402
from swr_model.fixed import PKG, wrap  # noqa: E402

IRQ_ENABLE = 0x0024
TAD_SECTOR = 0x0084
TAD_WORDS = 0x0088
IRQ_SECTOR_ERR = 1 << 1
IRQ_TAD_EVENT = 1 << 9

TAD_LOST = 1 << 25
SAVE_WORDS = 74
SAVE_DDNP = 8           # first word of the DDNP block in a save buffer
SAVE_LTS = 72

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
    sector |= report.get("lost", 0) << 25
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


def cycle_of_row(env):
    """Offset from an index of env.driven to the cycle in which that row was driven."""
    cycle, tag, word = env.adc_cycles[0]
    index = next(i for i, row in enumerate(env.driven) if row.get("tag") == tag and row.get("word") == word)
    return cycle - index


def model_dones(env, expected):
    """The sector dones as (cycle, seq) in the model's cycles, which count the rows as the detector sees them.

    A row is seen in the cycle after it is driven. The dones must follow the model's closes by one cycle, which
    checks the alignment that the record of a done depends on.
    """
    offset = cycle_of_row(env) + 1
    dones = [(cycle - offset, seq) for cycle, _, seq in env.dones]
    closes = [word["cycle"] for word in expected.decisions if word["ctl"]["close"]]
    assert [cycle for cycle, _ in dones] == [cycle + 1 for cycle in closes], \
        f"dones {dones} do not follow the model's closes {closes} by one cycle, so the cycles do not line up"
    return dones


def assert_records(env, records, expected):
    """Every sector's record against the model, then the record that TAD_SECTOR holds when each done is seen."""
    at_done, polled = records
    shown = expected.tad.records(model_dones(env, expected))
    want = {record["seq"]: tad_register_words(record) for record in shown}
    final = polled.pop("final")
    assert final == want[max(want)], f"last record {final}, model {want[max(want)]}"
    missed = {seq: want[seq] for seq in want if seq not in polled}
    wrong = {seq: (polled[seq], want[seq]) for seq in polled if polled[seq] != want.get(seq)}
    assert not wrong, f"records that differ from the model (seen, model): {wrong}"
    assert not missed, f"records never seen in TAD_SECTOR: {missed}"

    # the chapter has the record in place when the sector's done is seen
    late = [(seq, hex(seen[0]), seen[1], hex(want[seq][0]), want[seq][1])
            for (_, _, seq), seen in zip(env.dones, at_done) if seen != want[seq]]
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
    assert_records(env, records, expected)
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
    assert_records(env, records, expected)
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
    assert_records(env, records, expected)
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
    assert_records(env, records, expected)
    assert len(port[0]) == 1 and port[0][0].data == 0, f"sector over the sync mark carried {len(port[0])} beats"
    assert port[0][-1].status == STATUS["no_sync"], f"status {port[0][-1].status:#x}"
    assert port[1][-1].status == 0
    test_top.assert_decodes(port[1], plans[1].readback.data_bits, "sector after it")
    assert await env.read(topenv.CNT_NO_SYNC) == 1
    await test_top.finish(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_record_cut_at_early_done(dut):
    """Nine sectors with an asperity over the sync mark close with no_sync while read gate stays high, and a second
    asperity after each done is flagged but counted in no record. A sector with an asperity in its data follows,
    and its record still finds a place in the store."""
    env = await started(dut, 311)
    banks = tad_banks(words=128)
    await env.commit(0, banks[0])

    plans = []
    for index in range(9):
        hit = saturated(written(440 + index, bits=1024), 192 - 20, 60)
        saturated(hit, 192 + 16 + 700, 60)
        plans.append(plan_on(0, hit, lead=2, gap=8))
    plans.append(plan_on(0, saturated(written(449, bits=1024), 192 + 16 + 500, 60), lead=2))
    records = await run_sectors(env, plans)

    expected, port = assert_tad_chain(env, banks, starts([0] * len(plans)))
    statuses = [status for _, status, _ in env.dones]
    assert statuses == [STATUS["no_sync"]] * 9 + [STATUS["erasures"]], f"statuses {[hex(s) for s in statuses]}"
    shown = expected.tad.records(model_dones(env, expected))
    cut = [(record["ta"], report["ta"]) for record, report in zip(shown, expected.tad.reports())]
    assert cut == [(1, 2)] * 9 + [(1, 1)], f"events in the record and in the sector {cut}"
    assert_records(env, records, expected)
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
    assert_records(env, records, expected)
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
    assert_records(env, records, expected)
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


# ADAPTATION OVER ERASED BITS


def adapting_bank(head, zone, words, var_en=0, lts_en=1):
    """Error loops frozen, DDNP means and predictors adapting at every word, and the LTS loop on."""
    bank = topenv.frozen_bank(test_top.FIR, test_top.TARGET, head=head, zone=zone, data_words=words, llr_shift=1,
                              lts_est=[3, 253, 0, 2, 3, 253, 1, 255])
    bank["ddnp"]["ctl"].update(mean_en=1, pred_en=1, var_en=var_en, mean_shift=0, var_shift=0)
    bank["lts"].update(en=lts_en, shift=11)
    bank["tad"].update(TAD_FIELDS)
    return bank


def noiseless_written(seed, bits=SECTOR_BITS, data=None):
    return channel.readback(data, test_top.noiseless(0.05), np.random.default_rng(seed), data_len=bits)


def runs_at_most(rng, count, longest):
    """Random bits with no run longer than ``longest``."""
    bits = rng.integers(0, 2, count).astype(np.int8)
    run = 1
    for index in range(1, count):
        run = run + 1 if bits[index] == bits[index - 1] else 1
        if run > longest:
            bits[index] ^= 1
            run = 1
    return bits


async def read_snapshot(env, buffer, seq, limit=200):
    """A whole save buffer once it holds ``seq`` complete, read again if SEQCNT moved."""
    base = topenv.SAVE_BASE[buffer]
    for _ in range(limit):
        count = await env.read(base)
        sector = await env.read(base + 4)
        if count and count % 2 == 0 and sector & 0xFF == seq:
            words = [count, sector] + [await env.read(base + 4 * offset) for offset in range(2, SAVE_WORDS)]
            if await env.read(base) == count:
                return words
        await env.cycles(4)
    raise AssertionError(f"watchdog: save buffer {buffer} never held sector {seq} complete")


def saved_entries(words):
    table = words_value(words[SAVE_DDNP:SAVE_LTS])
    return [ddnp.ENTRY.unpack(word) for word in PKG["swr_ddnp_snap_t"].unpack(table)["table_bits"]]


def saved_estimates(words):
    return [wrap(v, 8) for v in PKG["swr_lts_snap_t"].unpack(words_value(words[SAVE_LTS:SAVE_WORDS]))["est"]]


def adapted_state(expected, banks, decisions, seq=0):
    """DDNP table and LTS estimates that the model's loops give for a sector from a stream of decision words."""
    copies, loop = chain.decision_stream(banks, expected.eq, decisions)
    table = {number: entries for number, _, entries in copies.snaps}[seq]
    estimates = {number: [wrap(v, 8) for v in est] for number, _, est in loop.snaps}[seq]
    return table, estimates


def erasures_taken(decisions):
    """The decision words of a design that took erased bits as decided: each gets an LLR of 1 with its bit's sign."""
    decisions = copy.deepcopy(decisions)
    for word in decisions:
        erase = int(word.get("erase", 0))
        for lane in range(8):
            if erase >> lane & 1:
                word["llr"][lane] = 1 if word["hard"][lane] else -1
    return decisions


def port_decisions(expected, beats, seq=0):
    """The model's decision words with the hard bits and LLRs of a sector replaced by those on the port."""
    hard, llr = sector_bits(beats)
    decisions = copy.deepcopy(expected.decisions)
    words = [word for word in decisions if word["ctl"]["seq"] == seq and not word["ctl"]["empty"]]
    assert len(words) * 8 == len(hard), f"{len(hard)} bits on the port, {len(words)} decision words in the model"
    for index, word in enumerate(words):
        word["hard"] = [int(bit) for bit in hard[8 * index:8 * index + 8]]
        word["llr"] = [int(value) for value in llr[8 * index:8 * index + 8]]
    return decisions


def same_decisions(beats, want, what):
    """The model's adaptation is exact only where its detector, which keeps the loaded table, decides as the design.

    Both loops read the hard bits and whether each LLR is zero, so those must agree.
    """
    hard, llr = sector_bits(beats)
    model_hard, model_llr = np.array(want.hard), np.array(want.llr)
    assert len(hard) == len(model_hard), f"{what}: {len(hard)} bits on the port, model {len(model_hard)}"
    differ = np.flatnonzero((hard != model_hard) | ((llr == 0) != (model_llr == 0)))
    assert not len(differ), f"{what}: {len(differ)} bits whose hard bit or zero LLR differs from the model's " \
                            f"detector, first at data bit {differ[0]}, so the model's adapted state does not apply"


def patterns_at(hard):
    """Pattern b[k-4..k] of every bit k, newest bit in bit 0; bits below 4 get -1."""
    hard = np.asarray(hard, np.int64)
    patterns = np.full(len(hard), -1)
    patterns[4:] = 0
    for age in range(5):
        patterns[4:] |= hard[4 - age:len(hard) - age] << age
    return patterns


def compare_held(saved, expected, banks, decisions):
    """Saved DDNP table and LTS estimates against the model's loops run on ``decisions``; also the patterns and
    estimates that adapting on the erased bits would have changed."""
    held_table, held_est = adapted_state(expected, banks, decisions)
    adapted_table, adapted_est = adapted_state(expected, banks, erasures_taken(decisions))
    seen_table, seen_est = saved_entries(saved), saved_estimates(saved)
    assert saved[1] & 0xFF == 0, f"save buffer holds SECTOR {saved[1]:#x}"
    assert held_table != ddnp.bank_entries(banks[0]), "the model's table did not adapt"

    visible = [p for p in range(ddnp.PATTERNS) if adapted_table[p] != held_table[p]]
    assert visible, "adapting on the erased bits moves no DDNP entry in the model, so the hold is not visible"
    problems = []
    for p in range(ddnp.PATTERNS):
        if seen_table[p] != held_table[p]:
            kind = "as if adapted on erased bits" if seen_table[p] == adapted_table[p] else "neither"
            problems.append(f"DDNP pattern {p}: saved {seen_table[p]}, model {held_table[p]} ({kind})")
    if seen_est != held_est:
        kind = "as if adapted on erased bits" if seen_est == adapted_est else "neither"
        problems.append(f"LTS estimates: saved {seen_est}, model {held_est} ({kind})")
    return problems, visible, held_est, adapted_est


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_adaptation_holds_over_saturation(dut):
    """200 saturated samples at data bit 1,500 and 60 at bits 600, 2,400 and 3,200 of a noiseless sector, with the DDNP
    means and predictors and the LTS loop adapting: the saved table and estimates equal the model's, which skips
    every erased bit, and differ from adapting on them.

    The decided bits of an erased stretch carry no transitions, so the LTS loop sees only the stretches' edges, and
    the three shorter stretches are there to make its hold visible."""
    env = await started(dut, 308)
    bank = adapting_bank(*BANK_IDS[0], SECTOR_BITS // 8)
    banks = [bank, copy.deepcopy(bank), copy.deepcopy(bank)]
    await env.commit(0, bank)

    clean = noiseless_written(380)
    hit = saturated(copy_of(clean), clean.data.start + 1500, 200)
    for first_bit in (600, 2400, 3200):
        saturated(hit, clean.data.start + first_bit, 60)
    records = await run_sectors(env, [plan_on(0, hit, gap=8)])
    saved = await read_snapshot(env, 0, 0)

    # the model's decision stream carries no DDNP or LTS feedback into the beats, so only the bits are compared
    decisions = starts((0,))
    expected = chain.run_with_tad(banks, model_rows(env.driven, decisions))
    port, partial = port_sectors(env.beats)
    assert len(port) == 1 and not partial, f"{len(port)} sectors on the port"
    assert port[0][-1].status == STATUS["erasures"], f"status {port[0][-1].status:#x}"
    assert_records(env, records, expected)
    want = expected.sectors[0]
    erased = np.array(want.erase, bool)
    _, llr = sector_bits(port[0])
    assert erased.any() and not np.any(llr[erased]), "no bit erased, or an erased bit with a nonzero LLR"
    hard, _ = sector_bits(port[0])
    outside = ~recovery_mask(want.erase)[:SECTOR_BITS]
    wrong = np.flatnonzero((hard[:SECTOR_BITS] != clean.data_bits) & outside)
    assert not len(wrong), f"{len(wrong)} bits outside the spans decided wrong, first at data bit {wrong[0]}"
    same_decisions(port[0], want, "asperity sector")

    problems, visible, held_est, adapted_est = compare_held(saved, expected, banks, expected.decisions)
    dut._log.info(f"{int(erased.sum())} bits erased; adapting on them would move DDNP patterns {visible} and "
                  f"give LTS estimates {adapted_est} instead of {held_est}")
    assert adapted_est != held_est, "adapting on the erased bits leaves the model's LTS estimates as they are"
    assert not problems, "\n".join(problems)
    await test_top.finish(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_adaptation_holds_over_dropout(dut):
    """Amplitude halved for 2,000 bits of a noiseless sector with the DDNP means and predictors and the LTS loop
    adapting: the saved table and estimates equal the model's, which skips every erased bit, and the table differs
    from adapting on them. The span is decided as one run, so the LTS loop would see no transition in it, and its
    hold is not visible here."""
    env = await started(dut, 312)
    bank = adapting_bank(*BANK_IDS[0], SECTOR_BITS // 8)
    banks = [bank, copy.deepcopy(bank), copy.deepcopy(bank)]
    await env.commit(0, bank)

    clean = noiseless_written(392)
    hit = faded(copy_of(clean), clean.data.start + 1000, 2000)
    records = await run_sectors(env, [plan_on(0, hit, gap=8)])
    saved = await read_snapshot(env, 0, 0)

    expected = chain.run_with_tad(banks, model_rows(env.driven, starts((0,))))
    port, partial = port_sectors(env.beats)
    assert len(port) == 1 and not partial, f"{len(port)} sectors on the port"
    assert port[0][-1].status == STATUS["erasures"], f"status {port[0][-1].status:#x}"
    assert_records(env, records, expected)

    # Next to the span the design decides with its adapted table and the model's detector with the loaded one, so
    # there the loops are fed the port's decisions. Elsewhere the two must agree.
    hard, llr = sector_bits(port[0])
    want = expected.sectors[0]
    differ = (hard != np.array(want.hard)) | ((llr == 0) != (np.array(want.llr) == 0))
    inside = recovery_mask(want.erase, 1000)
    assert not np.any(differ & ~inside), \
        f"decisions differ from the model's outside the spans, at data bits {np.flatnonzero(differ & ~inside)[:8]}"
    problems, visible, held_est, adapted_est = compare_held(saved, expected, banks, port_decisions(expected, port[0]))
    dut._log.info(f"{int(np.count_nonzero(differ))} bits decided unlike the model's detector, all next to the span; "
                  f"adapting on the erased bits would move DDNP patterns {visible} and give LTS estimates "
                  f"{adapted_est} instead of {held_est}")
    assert not problems, "\n".join(problems)
    await test_top.finish(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ddnp_entries_hold_over_dropout(dut):
    """Amplitude halved for 2,000 bits of a noiseless sector whose data has no run over four bits, with means,
    predictors and variances adapting: every entry of a pattern that the decisions show only next to a zero LLR
    keeps its loaded value, and at least one such pattern is decided inside the erased span."""
    env = await started(dut, 309)
    bank = adapting_bank(*BANK_IDS[0], SECTOR_BITS // 8, var_en=1, lts_en=0)
    banks = [bank, copy.deepcopy(bank), copy.deepcopy(bank)]
    await env.commit(0, bank)

    data = runs_at_most(np.random.default_rng(390), SECTOR_BITS, 4)
    clean = noiseless_written(391, data=data)
    hit = faded(copy_of(clean), clean.data.start + 1000, 2000)
    await run_sectors(env, [plan_on(0, hit, gap=8)])
    saved = await read_snapshot(env, 0, 0)

    expected = chain.run_with_tad(banks, model_rows(env.driven, starts((0,))))
    port, partial = port_sectors(env.beats)
    assert len(port) == 1 and not partial, f"{len(port)} sectors on the port"
    assert port[0][-1].status == STATUS["erasures"], f"status {port[0][-1].status:#x}"
    assert expected.tad.reports()[0]["md"] >= 1, f"the model found no defect in {expected.tad.reports()[0]}"
    hard, llr = sector_bits(port[0])
    erased = np.array(expected.sectors[0].erase, bool)
    assert erased.any() and not np.any(llr[erased]), "no bit erased, or an erased bit with a nonzero LLR"

    # a bit adapts its pattern only when the LLRs of bits k, k-1 and k-2 are all nonzero
    patterns = patterns_at(hard)
    nonzero = llr != 0
    usable = np.zeros(len(hard), bool)
    usable[4:] = nonzero[4:] & nonzero[3:-1] & nonzero[2:-2]
    adapted = set(int(p) for p in patterns[usable])
    held = sorted(set(range(ddnp.PATTERNS)) - adapted)

    # the bit of each word that every rule adapts, lane w mod 8 of word w
    bit = np.arange(len(hard))
    skipped = ~usable & (patterns >= 0) & (bit % 8 == (bit // 8) % 8)
    exposed = sorted(set(int(p) for p in patterns[skipped]) & set(held))
    assert exposed, f"no pattern is decided only next to a zero LLR (held {held}), so the check would be empty"

    loaded = ddnp.bank_entries(bank)
    seen = saved_entries(saved)
    moved = [p for p in held if seen[p] != loaded[p]]
    changed = [p for p in sorted(adapted) if seen[p] != loaded[p]]
    dut._log.info(f"{int(erased.sum())} bits erased; patterns decided only next to a zero LLR {held}, "
                  f"of them at adapted positions {exposed}; {len(changed)} other patterns adapted")
    assert changed, "no entry adapted in the sector"
    assert not moved, "entries of patterns decided only next to a zero LLR moved: " + \
                      "; ".join(f"pattern {p} saved {seen[p]}, loaded {loaded[p]}" for p in moved)
    await test_top.finish(env)


# RECORD STORE OVERFLOW


async def edge(env):
    """The falling edge after the environment has sampled and driven it."""
    await FallingEdge(env.dut.clk)
    await ReadWrite()
    return env.cycle


async def read_now(env, address):
    """APB read whose setup phase is the current cycle, so its first access cycle is the next.

    Returns in the cycle after the read completes, in which the next setup may be driven.
    """
    dut = env.dut
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = address
    await edge(env)
    dut.penable.value = 1
    await edge(env)
    await ReadOnly()
    ready, data = int(dut.pready.value), int(dut.prdata.value)
    await edge(env)
    dut.psel.value = 0
    dut.penable.value = 0
    assert ready, f"read of {address:#06x} not ready in its second access cycle"
    return data


async def records_at_dones(env, wanted, limit=3000):
    """TAD_SECTOR of each wanted sector, read with its first access cycle in the cycle after that sector's done.

    Each read takes three cycles, so the dones of wanted sectors must be three or more cycles apart.
    """
    seen, counted = {}, len(env.dones)
    now = await edge(env)
    for _ in range(limit):
        fresh, counted = env.dones[counted:], len(env.dones)
        done = [seq for cycle, _, seq in fresh if cycle == now and seq in wanted]
        if done:
            seen[done[0]] = await read_now(env, TAD_SECTOR)
            if len(seen) == len(wanted):
                return seen
            now = env.cycle
        else:
            now = await edge(env)
    raise AssertionError(f"watchdog: TAD_SECTOR read after the dones of {sorted(seen)} only, of {sorted(wanted)} "
                         f"(dones {[(seq, cycle) for cycle, _, seq in env.dones]})")


def short_start(seed, flagged, words=3, lead=0):
    """A sector whose read gate falls after its first ADC words, which are saturated when ``flagged`` is set."""
    readback = written(seed, bits=128)
    if flagged:
        readback.adc[:8 * words] = 31
    return plan_on(0, readback, lead=lead, gap=2, drop_at=words)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_record_lost_when_store_full(dut):
    """A sector with data and an asperity, then nine sectors of three words each, all but one saturated, that end
    before its done: the ninth sector with flagged words finds the store full, its done and that of the clean
    sector before it show LOST with zero counts, and a later sector is recorded again."""
    env = await started(dut, 310)
    banks = tad_banks(words=64)
    await env.commit(0, banks[0])

    first = written(400, bits=512)
    saturated(first, first.data.start + 200, 40)
    plans = [plan_on(0, first, gap=2)]
    plans += [short_start(401 + index, flagged=index != 6) for index in range(1, 10)]
    wanted = {0, 3, 6, 9}
    env.drained.clear()
    env.rows.extend(test_top.rows_of(plans))
    burst = await records_at_dones(env, wanted)
    await env.wait_dones(len(plans))
    last = await read_tad_record(env)

    later = [short_start(411, flagged=True), short_start(412, flagged=False, lead=2)]
    after = []
    for plan in later:
        count = len(env.dones)
        await env.send(test_top.rows_of([plan]))
        await env.wait_dones(count + 1, limit=3000)
        after.append(await read_tad_record(env))
    await env.wait_beats_for(len(plans) + len(later), limit=3000)
    await env.cycles(20)

    expected, port = assert_tad_chain(env, banks, starts([0] * (len(plans) + len(later))))
    statuses = [status for _, status, _ in env.dones]
    assert statuses == [STATUS["erasures"]] + [STATUS["abort_rg"]] * 11, f"statuses {[hex(s) for s in statuses]}"
    assert [seq for _, _, seq in env.dones] == list(range(12))
    dones = model_dones(env, expected)
    complete = [sector.end_cycle + tad.COMPLETE_DELAY for sector in expected.tad.sectors]
    near = [(done, seq) for done, seq in dones if any(abs(done - cycle) <= 2 for cycle in complete)]
    assert not near, f"dones {near} within two cycles of a sector's complete counts, too close to call"
    want = [tad_register_words(record) for record in expected.tad.records(dones)]
    assert want[9][0] & TAD_LOST and want[6][0] & TAD_LOST, "the stimulus did not overflow the store"

    problems = [f"sector {seq}: TAD_SECTOR {burst[seq]:#010x}, expected {want[seq][0]:#010x}"
                for seq in sorted(wanted) if burst[seq] != want[seq][0]]
    for seq, record in ((9, last), (10, after[0]), (11, after[1])):
        if record != want[seq]:
            problems.append(f"sector {seq}: TAD_SECTOR {record[0]:#010x} TAD_WORDS {record[1]}, expected "
                            f"{want[seq][0]:#010x} {want[seq][1]}")
    dut._log.info(f"dones {[cycle for cycle, _ in dones]}, counts complete {complete}, TAD_SECTOR read after the "
                  f"dones of {', '.join(f'{seq}: {value:#010x}' for seq, value in sorted(burst.items()))}")
    assert not problems, "\n".join(problems)
    await test_top.finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_record_fifo_full_keeps_defect_records(dut):
    """Sink stalled over eighteen saturated three-word sectors: the last two find the output's record FIFO full and
    close with overflow and record_lost, while every defect-detector record, read after its done, keeps its counts
    with LOST clear, because their dones do not wait for the sink."""
    env = await started(dut, 313)
    banks = tad_banks(words=16)
    await env.commit(0, banks[0])
    env.set_ready_rate(1.0, stall=10**9)

    count = 18
    plans = [short_start(420 + index, flagged=True, lead=2 if index == 0 else 0) for index in range(count)]
    env.drained.clear()
    env.rows.extend(test_top.rows_of(plans))
    seen = await records_at_dones(env, set(range(count)))
    await env.wait_dones(count, limit=3000)
    assert not env.beats, "beats passed a stalled sink"

    env.set_ready_rate(0.9)
    await env.wait_beats_for(16, limit=3000)
    await env.cycles(50)
    lost = STATUS["overflow"] | STATUS["record_lost"]
    statuses = [status for _, status, _ in env.dones]
    assert statuses == [STATUS["abort_rg"]] * 16 + [STATUS["abort_rg"] | lost] * 2, \
        f"statuses {[hex(s) for s in statuses]}"
    assert await env.read(topenv.CNT_REC_LOST) == 2

    expected = chain.run_with_tad(banks, model_rows(env.driven, starts([0] * count)))
    port, partial = port_sectors(env.beats)
    assert len(port) == 16 and not partial, f"{len(port)} sectors on the port"
    problems = []
    for index, beats in enumerate(port):
        problems += test_top.check_port_sector(beats, expected.sectors[index], f"sector {index}")
    want = [tad_register_words(record)[0] for record in expected.tad.records(model_dones(env, expected))]
    assert all(value & 0xFF == 1 and not value & TAD_LOST for value in want), "the model dropped a record"
    problems += [f"sector {seq}: TAD_SECTOR {seen[seq]:#010x}, expected {want[seq]:#010x}"
                 for seq in range(count) if seen[seq] != want[seq]]
    assert not problems, "\n".join(problems)
    await test_top.finish(env)
