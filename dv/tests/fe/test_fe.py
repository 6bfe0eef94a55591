import numpy as np
import cocotb

import chain
from swr_model import channel, fixed, itr

TAPS = chain.calibrated_taps(channel.ChannelConfig(snr_db=chain.ACCURACY_SNR_DB))
NORMAL_END = ("no_sync", "abort_rg", "abort_sg", "itr_overrun")


# CHECKS


def within(words, end):
    return [word for word in words if word[0] < end]


def check_units(banks, plan, record):
    """Each unit against its model, fed with the inputs that the unit saw."""
    end = len(plan)
    lts_updates = chain.lts_updates(plan)
    problems = []
    fe_words, fe_model = chain.fe_expected(banks, plan, record.fb)
    problems.append(chain.compare("front end", record.fe, within(fe_words, end)))

    itr_words, itr_model = chain.itr_expected(banks, record.fe, record.fb)
    problems.append(chain.compare("timing recovery", record.itr, within(itr_words, end)))
    syncs = [event for event in itr_model.sync_events if event["cycle"] < end]
    if record.sync != syncs:
        problems.append(f"sync position: seen {record.sync}, expected {syncs}")
    if record.found != [event["cycle"] for event in syncs]:
        problems.append(f"sync found pulses at {record.found}, expected {[e['cycle'] for e in syncs]}")

    det, fb, eq_model = chain.eq_expected(banks, record.itr, lts_updates)
    problems.append(chain.compare("equalizer samples", record.det, within(det, end)))
    problems.append(chain.compare("equalizer feedback", fb_rows(record.fb), fb_rows(within(fb, end))))

    # snapshots and target updates
    seen = [(c, h["seq"], h["bank"], chain.signed([v["base"]], 12)[0], v["gain"]) for c, h, v in record.snaps["fe"]]
    want = [(x["cycle"], x["seq"], x["bank"], x["base"], x["gain"]) for x in fe_model.snapshots if x["cycle"] < end]
    seen += [(c, h["seq"], h["bank"], chain.signed([v["freq"]], 32)[0]) for c, h, v in record.snaps["itr"]]
    want += [(x["cycle"], x["seq"], x["bank"], x["freq"]) for x in itr_model.snapshots if x["cycle"] < end]
    seen += [(c, h["seq"], h["bank"], chain.signed(v["fir"], 10), chain.signed(v["tgt"], 10))
             for c, h, v in record.snaps["eq"]]
    want += [(x["cycle"], x["seq"], x["bank"], x["fir"], x["tgt"]) for x in eq_model.snapshots if x["cycle"] < end]
    seen += [(c, u["bank"], chain.signed(u["tgt"], 10)) for c, u in record.tgt]
    want += [(x["cycle"], x["bank"], x["tgt"]) for x in eq_model.tgt_updates if x["cycle"] < end]
    if sorted(map(repr, seen)) != sorted(map(repr, want)):
        missing = sorted(set(map(repr, want)) - set(map(repr, seen)))[:3]
        extra = sorted(set(map(repr, seen)) - set(map(repr, want)))[:3]
        problems.append(f"snapshots or target updates differ: expected but not seen {missing}, seen only {extra}")
    return [problem for problem in problems if problem], itr_model, eq_model


def fb_rows(words):
    return [(cycle, word["ctl"], [word["ahat"]] + list(word["y"]) + list(word["err"])) for cycle, word in words]


def assert_clean(problems):
    assert not problems, "\n".join(problems)


def closes_of(record):
    return [word for word in record.itr if word[1]["close"]]


def data_start_bit(readback, itr_model, sync):
    """Written bit at the instant that the design names as data bit 0."""
    k0 = 8 * sync["word"] + sync["lane"]
    instant = next(i for i in itr_model.instants if i.bit == k0)
    return int(round(readback.bit_at(itr.effective_position(instant))))


def make_sector(config, seed, data_len=None, fields=None, data=None, **plan_options):
    rng = np.random.default_rng(seed)
    readback = channel.readback(data, config, rng, data_len=data_len or 128)
    plan = chain.sector_plan(readback.words, fields or chain.sector_fields(), **plan_options)
    return readback, plan


# SCENARIOS
# Each scenario builds its banks and plan and checks a record, and the cocotb tests below run them.


def frozen_build():
    """Two sectors on two banks with ADC bubbles, erased words, class estimates and an estimate update."""
    fir, target = TAPS
    frozen = dict(acq=(0, 0), trk=(0, 0))
    banks = [chain.make_bank(fir, target, data_words=64, lts=[12, 0, -9, 20, -15, 0, 7, -25], **frozen),
             chain.make_bank(fir, target, tau=1.003, data_words=32, sync_window=48, **frozen),
             chain.make_bank(fir, target, **frozen)]
    first_readback, first = make_sector(channel.ChannelConfig(snr_db=24.0, phase=0.05), 1, 512,
                                        bubbles=(7, 20, 21, 40))
    for index, flags in ((50, 0x81), (51, 0xFF), (70, 0x10)):
        first[index]["erase"] = flags
    first[60]["lts"] = (0, [30, -4, 0, 0, 9, 0, 0, -30])
    first[61]["lts"] = (2, [50] * 8)
    second_readback, second = make_sector(channel.ChannelConfig(snr_db=24.0, phase=0.1, tau=1.003), 2, 256,
                                          chain.sector_fields(seq=2, bank=1), lead=2)
    return banks, first + second, dict(readbacks=[first_readback, second_readback])


def kernel_build():
    """Frozen loops with class estimates and a kernel correction on two banks, and estimate updates."""
    fir, target = TAPS
    frozen = dict(acq=(0, 0), trk=(0, 0))
    banks = [chain.make_bank(fir, target, data_words=64, lts=[12, 0, -9, 20, -15, 0, 7, -25], kernel=(-4, 6, 10, -5),
                             **frozen),
             chain.make_bank(fir, target, tau=1.003, data_words=32, sync_window=48,
                             lts=[-20, 3, 15, -10, 10, -3, -5, 20], kernel=(31, -32, 31, -32), **frozen),
             chain.make_bank(fir, target, **frozen)]
    first_readback, first = make_sector(channel.ChannelConfig(snr_db=24.0, phase=0.05), 3, 512, bubbles=(9, 30))
    first[60]["lts"] = (0, [30, -4, 0, 0, 9, 0, 0, -30])
    first[64]["lts"] = (1, [127, -128, 127, -128, 127, -128, 127, -128])
    second_readback, second = make_sector(channel.ChannelConfig(snr_db=24.0, phase=0.1, tau=1.003), 4, 256,
                                          chain.sector_fields(seq=2, bank=1), lead=2)
    second[40]["lts"] = (1, [-128, 127, -128, 127, -128, 127, -128, 127])
    return banks, first + second, dict(readbacks=[first_readback, second_readback])


def data_loops_build(sectors=3, data_shifts=(3, 3)):
    """The loop ranges scenario with gain and baseline adapting on the quiet data bits."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=512, fe_loops=True, lms=True, gain_init=922,
                             data_shifts=data_shifts)] * 3
    config = channel.ChannelConfig(snr_db=20.0, ppm=600.0, asymmetry=0.05, offset=0.03)
    plan = []
    for index in range(sectors):
        fields = chain.sector_fields(seq=index + 1, bank_load=int(index == 0))
        plan += make_sector(config, 60 + index, 4096, fields)[1]
    return banks, plan, dict(sectors=sectors)


def frozen_check(banks, plan, record, context):
    problems, itr_model, _ = check_units(banks, plan, record)
    assert_clean(problems)
    assert [event["seq"] for event in record.sync] == [1, 2]
    assert all(8 * event["word"] + event["lane"] == 208 for event in record.sync)
    closes = closes_of(record)
    assert [word[1]["seq"] for word in closes] == [1, 2]
    assert not any(any(word[1]["status"][bit] for bit in NORMAL_END) for word in closes)

    # the whole chain model, closed through its own feedback, agrees as well
    expected = chain.chain_expected(banks, plan)
    assert_clean([p for p in (chain.compare("chain front end", record.fe, within(expected["fe"], len(plan))),
                              chain.compare("chain timing recovery", record.itr,
                                            within(expected["itr"], len(plan))),
                              chain.compare("chain equalizer", record.det, within(expected["det"], len(plan))))
                  if p])


# The channel that the acquisition tests first passed on, before the default
# channel took 0.08 T of jitter. They keep it, and the default channel runs beside.
EARLIER_CHANNEL = dict(snr_db=18.5, jitter_rms=0.02)
DEFAULT_CHANNEL = dict(snr_db=chain.ACCURACY_SNR_DB)


def acquisition_build(ppm, seed, sectors=16, setting=EARLIER_CHANNEL, tau=1.001):
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, tau=tau, data_words=16)] * 3
    config = channel.ChannelConfig(ppm=ppm, tau=tau, **setting)
    plan, readbacks = [], []
    for index in range(sectors):
        readback, part = make_sector(config, seed + index, 128, chain.sector_fields(seq=index + 1), lead=3)
        readbacks.append(readback)
        plan += part
    return banks, plan, dict(readbacks=readbacks,
                             label=f"tau {tau}, {ppm:+.0f} ppm at {config.snr_db} dB, jitter {config.jitter_rms} T")


def gain_step_build(ppm, gain, seed, sectors=16, step_word=10, setting=EARLIER_CHANNEL):
    """The analog gain changes by a factor before the ADC from word step_word on, between the blocks."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=16)] * 3
    config = channel.ChannelConfig(ppm=ppm, quantize=False, **setting)
    plan, readbacks = [], []
    for index in range(sectors):
        rng = np.random.default_rng(seed + index)
        readback = channel.readback(None, config, rng, data_len=128)
        analog = readback.adc.reshape(-1, 8).copy()
        analog[step_word:] *= gain
        words = fixed.sat(np.floor(analog + 0.5).astype(np.int64), config.adc_width)
        readbacks.append(readback)
        plan += chain.sector_plan(words, chain.sector_fields(seq=index + 1), lead=3)
    return banks, plan, dict(readbacks=readbacks,
                             label=f"{ppm:+.0f} ppm at {config.snr_db} dB, jitter {config.jitter_rms} T, "
                                   f"gain {gain} from word {step_word}")


def zone_build(seed=300, sectors=6):
    """Another zone's tau, offsets of both signs, and ADC bubbles inside both blocks and between them."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, tau=1.37, data_words=16)] * 3
    plan, readbacks = [], []
    for index in range(sectors):
        config = channel.ChannelConfig(snr_db=24.0, tau=1.37, ppm=1000.0 if index % 2 else -1000.0)
        fields = chain.sector_fields(seq=index + 1, bank_load=int(index == 0))
        readback, part = make_sector(config, seed + index, 128, fields, lead=3, bubbles=(3, 9, 15, 19))
        readbacks.append(readback)
        plan += part
    return banks, plan, dict(readbacks=readbacks, label="tau 1.37 at +/-1000 ppm and 24 dB with bubbles")


def acquisition_check(banks, plan, record, context, log=print):
    problems, _, _ = check_units(banks, plan, record)

    # positions found from the observed samples alone, sector by sector
    errors = []
    for seq, readback in enumerate(context["readbacks"], start=1):
        x = [s for _, ctl, samples in record.fe if ctl["seq"] == seq and not ctl["empty"] for s in samples]
        z = [s for _, ctl, samples in record.itr if ctl["seq"] == seq and not ctl["empty"] for s in samples]
        assert len(z) >= 168, f"sector {seq}: only {len(z)} bits left timing recovery"
        found = chain.identify_positions(x, z[:168], 0.5 / itr.PHASES, readback.config.tau)
        assert None not in found[160:168], f"sector {seq}: a bit from 160 on matches no interpolation of the input"

        # bits 160 to 167 share one decision and so one spacing, which averages out the phase bins
        spacing = (found[167] - found[160]) / 7
        position = float(np.median([found[k] - (k - 160) * spacing for k in range(160, 168)]))
        errors.append(chain.phase_at(readback, position))
    rms = float(np.sqrt(np.mean(np.square(errors))))
    log(f"{context['label']}: RMS phase error at preamble bit 160 "
        f"{rms:.4f} T over {len(errors)} sectors, largest {np.max(np.abs(errors)):.3f} T")
    assert_clean(problems)
    assert rms < 0.05, f"RMS phase error {rms:.4f} T at bit 160 is not below 0.05 T"


def weak_build():
    """Front-end gains that put block A's |A|^2 just above the feed-forward limit and just below it."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=16, gain_init=gain) for gain in (240, 180, 1024)]
    config = channel.ChannelConfig(snr_db=24.0, ppm=500.0)
    plan = []
    for index in range(2):
        plan += make_sector(config, 400 + index, 128, chain.sector_fields(seq=index + 1, bank=index))[1]
    return banks, plan, {}


def weak_check(banks, plan, record, context):
    problems, itr_model, _ = check_units(banks, plan, record)
    assert_clean(problems)
    limits = [(result["m2"] >= itr.MIN_M2, result.get("lead"), "fest" in result) for result in itr_model.acq]
    assert limits == [(True, 13, True), (False, None, False)], f"block A results {limits}"


def tau_one_build():
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=128)] * 3
    readback, plan = make_sector(channel.ChannelConfig(snr_db=20.0, ppm=1000.0, phase=0.0), 6, 1024)
    return banks, plan, dict(readback=readback)


def tau_one_check(banks, plan, record, context):
    problems, itr_model, _ = check_units(banks, plan, record)
    assert_clean(problems)
    words = [8 * instant.word + (instant.position >> 24) >> 3 for instant in itr_model.instants]
    per_word = [words.count(word) for word in range(1, max(words))]
    assert 9 in per_word, "no sample word held nine instants, so the stimulus missed the backward case"
    assert 7 in per_word, "no sample word held seven instants, so the stimulus missed the forward case"
    closes = closes_of(record)
    assert len(closes) == 1 and not any(closes[0][1]["status"][bit] for bit in NORMAL_END)


def corner_build(kind, ppm, seed):
    """A run of 384 zeros, or 384 bits of 1T pattern, once the loops have had 2,048 bits of data."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=384)] * 3
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 2, 3072)
    if kind == "run":
        data[2048:2432] = 0
    else:
        data[2048:2432] = np.resize([0, 1], 384)
    readback, plan = make_sector(channel.ChannelConfig(snr_db=22.0, ppm=ppm), seed, data=data)
    return banks, plan, dict(readback=readback, kind=kind, ppm=ppm)


def corner_check(banks, plan, record, context, log=print):
    problems, itr_model, _ = check_units(banks, plan, record)
    assert_clean(problems)
    readback = context["readback"]

    # the design's samples equal the model's, so the model's instants are the design's
    positions = [itr.effective_position(i) for i in itr_model.instants]
    bits = [int(round(readback.bit_at(p))) for p in positions]
    errors = [chain.phase_at(readback, p) for p, b in zip(positions, bits)
              if readback.data.start <= b < readback.data.stop]
    worst = float(np.max(np.abs(errors)))
    corner = [chain.phase_at(readback, p) for p, b in zip(positions, bits)
              if readback.data.start + 2048 <= b < readback.data.start + 2560]
    log(f"{context['kind']} at {context['ppm']:+.0f} ppm: worst phase error {worst:.3f} T over the data, "
        f"{float(np.max(np.abs(corner))):.3f} T over the pattern and the 128 bits after it")
    assert len(record.sync) == 1
    assert data_start_bit(readback, itr_model, record.sync[0]) == readback.data.start
    assert len(closes_of(record)) == 1
    assert worst < 0.35, f"phase error reached {worst:.3f} T in the data, so a slip is likely"


def servo_build():
    """A servo wedge splits the preamble, and a whole preamble follows it."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=32)] * 3
    config = channel.ChannelConfig(snr_db=22.0, ppm=500.0)
    rng = np.random.default_rng(41)
    before = channel.readback(config=config, rng=rng, bits=channel.preamble_bits(48))
    readback = channel.readback(data_bits=rng.integers(0, 2, 256), config=config, rng=rng)
    head = list(before.words[:6])
    wedge = [np.zeros(8, dtype=int)] * 4
    words = head + wedge + list(readback.words)
    plan = chain.sector_plan(words, chain.sector_fields(), servo=range(6, 10))
    return banks, plan, dict(readback=readback)


def servo_check(banks, plan, record, context):
    problems, itr_model, _ = check_units(banks, plan, record)
    assert_clean(problems)
    starts = [instant.bit for instant in itr_model.instants if instant.acq_bit == 0]
    assert len(starts) == 2, f"zero-phase starts at bits {starts}"
    assert len(record.sync) == 1
    assert data_start_bit(context["readback"], itr_model, record.sync[0]) == context["readback"].data.start
    closes = closes_of(record)
    assert len(closes) == 1 and not any(closes[0][1]["status"][bit] for bit in NORMAL_END)


def sync_build(wrong_bits):
    """A programmed mark with wrong bits, each costing exactly one mismatch.

    The mark is sliced with its own bits as the feedback, so a wrong bit can also
    flip the bits after it. Bits 0, 15 and 12 of the default mark do not on this
    channel and target, where every slice keeps at least 0.44 target units of margin.
    """
    fir, target = TAPS
    programmed = channel.DEFAULT_SYNC
    for bit in (0, 15, 12)[:wrong_bits]:
        programmed ^= 1 << bit
    banks = [chain.make_bank(fir, target, data_words=16, sync_pattern=programmed, sync_max_err=2,
                             sync_window=24)] * 3
    readback, plan = make_sector(channel.ChannelConfig(snr_db=24.0, ppm=300.0, phase=0.1), 51, 128)
    return banks, plan, dict(readback=readback, wrong_bits=wrong_bits)


def sync_check(banks, plan, record, context):
    problems, itr_model, _ = check_units(banks, plan, record)
    assert_clean(problems)
    closes = closes_of(record)
    assert len(closes) == 1
    if context["wrong_bits"] <= 2:
        assert len(record.sync) == 1 and len(record.found) == 1
        assert data_start_bit(context["readback"], itr_model, record.sync[0]) == context["readback"].data.start
        assert not closes[0][1]["status"]["no_sync"]
    else:
        assert not record.sync and not record.found
        assert closes[0][1]["status"]["no_sync"] and closes[0][1]["empty"]


def gate_build(kind):
    """Read gate falling in the data, or servo gate rising in the data, then a sector that must read."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=64)] * 3
    config = channel.ChannelConfig(snr_db=22.0, ppm=-400.0)
    cut, first = make_sector(config, 71, 512)
    if kind == "abort_rg":
        first = chain.sector_plan(cut.words[:60], chain.sector_fields(seq=1))
    else:
        first = chain.sector_plan(cut.words, chain.sector_fields(seq=1), servo=range(50, 53))
    readback, second = make_sector(config, 72, 512, chain.sector_fields(seq=2, bank_load=0))
    return banks, first + second, dict(kind=kind, readback=readback)


def gate_check(banks, plan, record, context):
    problems, itr_model, _ = check_units(banks, plan, record)
    assert_clean(problems)
    ends = [(w[1]["seq"], [bit for bit in NORMAL_END if w[1]["status"][bit]]) for w in closes_of(record)]
    assert ends == [(1, [context["kind"]]), (2, [])], f"sector closes {ends}"
    assert [event["seq"] for event in record.sync] == [1, 2]


def restart_build():
    """Read gate drops in the data and the next sector starts two cycles later, with loop updates in flight."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=64)] * 3
    config = channel.ChannelConfig(snr_db=22.0, ppm=-400.0)
    cut, _ = make_sector(config, 71, 512)
    first = chain.sector_plan(cut.words[:60], chain.sector_fields(seq=1), tail=1)
    readback, second = make_sector(config, 72, 512, chain.sector_fields(seq=2, bank_load=0), lead=1)
    return banks, first + second, dict(kind="abort_rg", readback=readback)


def restart_check(banks, plan, record, context):
    gate_check(banks, plan, record, context)
    _, itr_model, _ = check_units(banks, plan, record)
    assert any(update["seq"] == 1 for update in itr_model.updates if update["edge"] in itr_model.dropped), (
        "no loop update of the aborted sector was in flight at the next sector start")


def short_wedge_build():
    """A one-word servo wedge while the preamble loop runs, then a whole sector."""
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=32)] * 3
    config = channel.ChannelConfig(snr_db=22.0, ppm=-700.0)
    rng = np.random.default_rng(43)
    before = channel.readback(config=config, rng=rng, bits=channel.preamble_bits(200))
    readback = channel.readback(data_bits=rng.integers(0, 2, 256), config=config, rng=rng)
    words = list(before.words[:22]) + [np.zeros(8, dtype=int)] + list(readback.words)
    plan = chain.sector_plan(words, chain.sector_fields(), servo=range(22, 23))
    return banks, plan, dict(readback=readback)


def short_wedge_check(banks, plan, record, context):
    servo_check(banks, plan, record, context)
    _, itr_model, _ = check_units(banks, plan, record)
    assert itr_model.dropped, "no preamble loop update was in flight at the restart"


def ranges_build(sectors=6):
    fir, target = TAPS
    banks = [chain.make_bank(fir, target, data_words=512, fe_loops=True, lms=True, gain_init=922)] * 3
    config = channel.ChannelConfig(snr_db=20.0, ppm=600.0, asymmetry=0.05, offset=0.03)
    plan = []
    for index in range(sectors):
        fields = chain.sector_fields(seq=index + 1, bank_load=int(index == 0))
        part = make_sector(config, 60 + index, 4096, fields)[1]
        if index == 1:
            # erased words in the data freeze every loop for their bits
            for word in range(100, 140):
                part[word]["erase"] = 0xFF if word % 3 else 0x0F
        plan += part
    return banks, plan, dict(sectors=sectors)


def ranges_check(banks, plan, record, context, log=print):
    problems, _, _ = check_units(banks, plan, record)
    assert_clean(problems)
    count = context["sectors"]
    closes = closes_of(record)
    ends = [(w[1]["seq"], [bit for bit in NORMAL_END if w[1]["status"][bit]]) for w in closes]
    assert len(closes) == count and not any(bits for _, bits in ends), f"sector closes {ends}"
    assert [len(record.snaps[unit]) for unit in ("fe", "itr", "eq")] == [count] * 3
    for cycle, _, snap in record.snaps["fe"]:
        base = chain.signed([snap["base"]], 12)[0]
        assert 512 <= snap["gain"] <= 2047, f"gain {snap['gain']} left its range at cycle {cycle}"
        assert abs(base) < 2000, f"baseline {base} at its limit at cycle {cycle}"
    for cycle, _, snap in record.snaps["eq"]:
        taps = chain.signed(snap["fir"], 10)
        gains = chain.signed(snap["tgt"], 10)
        assert max(abs(t) for t in taps) < 500, f"FIR taps {taps} at their limit at cycle {cycle}"
        assert all(-256 < g < 512 for g in gains), f"target {gains} out of range at cycle {cycle}"
    for cycle, _, snap in record.snaps["itr"]:
        freq = chain.signed([snap["freq"]], 32)[0]
        assert abs(freq) < (1 << 23) - 1, f"frequency integrator at its limit at cycle {cycle}"
    log(f"after {count} sectors: gain {record.snaps['fe'][-1][2]['gain']}, "
        f"taps {chain.signed(record.snaps['eq'][-1][2]['fir'], 10)}")


# TESTS


WATCHDOG_CYCLES = 64


async def run(dut, scenario):
    """Drive a scenario; every sector must close within the watchdog after its read gate falls."""
    banks, plan, context = scenario
    await chain.reset(dut, banks)
    record = chain.Record()
    await chain.drive(dut, plan, record)
    for seq, last in chain.sector_ends(plan):
        closes = [cycle for cycle, ctl, _ in record.itr if ctl["close"] and ctl["seq"] == seq]
        assert closes and closes[0] <= last + WATCHDOG_CYCLES, (
            f"watchdog: sector {seq} has no close within {WATCHDOG_CYCLES} cycles of its last read-gate cycle {last}")
    return banks, plan, record, context


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_frozen_loops_bit_exact(dut):
    """Random data with every loop frozen."""
    banks, plan, record, context = await run(dut, frozen_build())
    frozen_check(banks, plan, record, context)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_plus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, acquisition_build(1000.0, 100))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_minus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, acquisition_build(-1000.0, 200))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_gain_step_plus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, gain_step_build(1000.0, 0.8, 500))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_gain_step_minus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, gain_step_build(-1000.0, 1.2, 600))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_plus_1000_ppm_default_channel(dut):
    banks, plan, record, context = await run(dut, acquisition_build(1000.0, 100, setting=DEFAULT_CHANNEL))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_minus_1000_ppm_default_channel(dut):
    banks, plan, record, context = await run(dut, acquisition_build(-1000.0, 200, setting=DEFAULT_CHANNEL))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_gain_step_plus_1000_ppm_default_channel(dut):
    banks, plan, record, context = await run(dut, gain_step_build(1000.0, 0.8, 500, setting=DEFAULT_CHANNEL))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_gain_step_minus_1000_ppm_default_channel(dut):
    banks, plan, record, context = await run(dut, gain_step_build(-1000.0, 1.2, 600, setting=DEFAULT_CHANNEL))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_tau_1_2_plus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, acquisition_build(1000.0, 700, tau=1.2))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_tau_1_2_minus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, acquisition_build(-1000.0, 720, tau=1.2))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_tau_1_45_plus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, acquisition_build(1000.0, 740, tau=1.45))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_tau_1_45_minus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, acquisition_build(-1000.0, 760, tau=1.45))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_tau_1_99_plus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, acquisition_build(1000.0, 780, tau=1.99))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_tau_1_99_minus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, acquisition_build(-1000.0, 800, tau=1.99))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_tau_1_45_plus_1000_ppm_default_channel(dut):
    banks, plan, record, context = await run(dut, acquisition_build(1000.0, 820, setting=DEFAULT_CHANNEL,
                                                                    tau=1.45))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_acquisition_tau_1_45_minus_1000_ppm_default_channel(dut):
    banks, plan, record, context = await run(dut, acquisition_build(-1000.0, 840, setting=DEFAULT_CHANNEL,
                                                                    tau=1.45))
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_acquisition_other_zone_with_bubbles(dut):
    banks, plan, record, context = await run(dut, zone_build())
    acquisition_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_acquisition_at_the_amplitude_limit(dut):
    banks, plan, record, context = await run(dut, weak_build())
    weak_check(banks, plan, record, context)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_tau_one_with_steps_both_ways(dut):
    """Nominal 1.001 with +1,000 ppm puts the bits on the sample grid, so corrections cross sample edges."""
    banks, plan, record, context = await run(dut, tau_one_build())
    tau_one_check(banks, plan, record, context)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_longest_run_at_plus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, corner_build("run", 1000.0, 31))
    corner_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_longest_run_at_minus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, corner_build("run", -1000.0, 32))
    corner_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_densest_pattern_at_plus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, corner_build("dense", 1000.0, 33))
    corner_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_densest_pattern_at_minus_1000_ppm(dut):
    banks, plan, record, context = await run(dut, corner_build("dense", -1000.0, 34))
    corner_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_servo_gate_in_preamble(dut):
    banks, plan, record, context = await run(dut, servo_build())
    servo_check(banks, plan, record, context)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_sync_found_at_error_limit(dut):
    banks, plan, record, context = await run(dut, sync_build(2))
    sync_check(banks, plan, record, context)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_sync_missed_one_error_beyond(dut):
    banks, plan, record, context = await run(dut, sync_build(3))
    sync_check(banks, plan, record, context)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_read_gate_drop_in_data(dut):
    banks, plan, record, context = await run(dut, gate_build("abort_rg"))
    gate_check(banks, plan, record, context)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_servo_gate_in_data(dut):
    banks, plan, record, context = await run(dut, gate_build("abort_sg"))
    gate_check(banks, plan, record, context)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_read_gate_drop_then_next_sector_at_once(dut):
    banks, plan, record, context = await run(dut, restart_build())
    restart_check(banks, plan, record, context)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_short_servo_wedge_in_preamble_loop(dut):
    banks, plan, record, context = await run(dut, short_wedge_build())
    short_wedge_check(banks, plan, record, context)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_loops_stay_in_range_over_sectors(dut):
    banks, plan, record, context = await run(dut, ranges_build())
    ranges_check(banks, plan, record, context, log=dut._log.info)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_kernel_correction_bit_exact(dut):
    """Frozen loops with the kernel correction in the expected sample, estimates at their limits included."""
    banks, plan, record, context = await run(dut, kernel_build())
    frozen_check(banks, plan, record, context)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_data_phase_loops_bit_exact(dut):
    """Gain and baseline with the data steps of the LTS settings, every unit against its model."""
    banks, plan, record, context = await run(dut, data_loops_build())
    ranges_check(banks, plan, record, context, log=dut._log.info)
