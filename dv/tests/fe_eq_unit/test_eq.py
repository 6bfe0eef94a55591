import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from swr_model import eq as eq_model
from swr_model.fixed import BANK, CTL, FB_WORD, PKG, Y_WORD, Z_WORD

EQ_PAR = PKG["swr_eq_par_t"]
LTS_PAR = PKG["swr_lts_par_t"]
LTS_UPD = PKG["swr_lts_upd_t"]
TGT_UPD = PKG["swr_tgt_upd_t"]
SNAP_HDR = PKG["swr_snap_hdr_t"]
EQ_SNAP = PKG["swr_eq_snap_t"]
LANES = 8


def value_of(signal):
    """The signal as an integer, with unknown bits read as zero (only idle fields hold them)."""
    text = str(signal.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# BANKS


def make_bank(fir, tgt, est, lms_en=1, tgt_en=1, lms_shift=6, tgt_shift=6, kernel=(0, 0, 0, 0)):
    bank = BANK.zero()
    bank["lts"]["kernel"] = [k & 0x3F for k in kernel]
    bank["eq"].update(fir=[t & 0x3FF for t in fir], tgt=[g & 0x3FF for g in tgt], lms_en=lms_en,
                      tgt_en=tgt_en, lms_shift=lms_shift, tgt_shift=tgt_shift)
    bank["lts"]["est"] = [e & 0xFF for e in est]
    return bank


def random_bank(rng, **fields):
    fir = [rng.randrange(-40, 41) for _ in range(10)]
    fir[3] = rng.randrange(200, 300)
    fir[4] = rng.randrange(-60, 60)
    tgt = (rng.randrange(100, 300), rng.randrange(-50, 120))
    est = [rng.randrange(-30, 31) for _ in range(8)]
    fields.setdefault("lms_shift", rng.randrange(4, 10))
    fields.setdefault("tgt_shift", rng.randrange(4, 10))
    return make_bank(fir, tgt, est, **fields)


# DRIVER


async def reset(dut, banks):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("adc_valid", "adc_data", "read_gate", "servo_gate", "sector", "tad_erase", "fb_word",
                 "fe_par0", "fe_par1", "fe_par2", "eq_in", "eq_lts"):
        getattr(dut, name).value = 0
    for index, bank in enumerate(banks):
        getattr(dut, f"eq_par{index}").value = EQ_PAR.pack(bank["eq"])
        getattr(dut, f"lts_par{index}").value = LTS_PAR.pack(bank["lts"])
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run(dut, words, lts_updates=(), tail=40):
    """Drive (cycle, ctl, samples) words and (cycle, bank, est) updates; collect every output."""
    by_cycle = {cycle: (ctl, samples) for cycle, ctl, samples in words}
    lts_by_cycle = {cycle: (bank, est) for cycle, bank, est in lts_updates}
    horizon = max([w[0] for w in words] + [u[0] for u in lts_updates] + [0]) + tail
    seen = dict(det=[], fb=[], tgt=[], snap=[])
    for t in range(horizon):
        det = Y_WORD.unpack(value_of(dut.eq_det))
        if det["ctl"]["valid"]:
            seen["det"].append((t, det["ctl"], [signed(v, 8) for v in det["smp"]]))
        fb = FB_WORD.unpack(value_of(dut.eq_fb))
        if fb["ctl"]["valid"]:
            seen["fb"].append((t, fb["ctl"], fb["ahat"], [signed(v, 8) for v in fb["y"]],
                               [signed(v, 9) for v in fb["err"]]))
        tgt = TGT_UPD.unpack(value_of(dut.eq_tgt))
        if tgt["valid"]:
            seen["tgt"].append((t, tgt["bank"], [signed(v, 10) for v in tgt["tgt"]]))
        hdr = SNAP_HDR.unpack(value_of(dut.eq_snap_hdr))
        if hdr["valid"]:
            snap = EQ_SNAP.unpack(value_of(dut.eq_snap))
            seen["snap"].append((t, hdr["seq"], hdr["bank"], [signed(v, 10) for v in snap["fir"]],
                                 [signed(v, 10) for v in snap["tgt"]]))
        if t in by_cycle:
            ctl, samples = by_cycle[t]
            dut.eq_in.value = Z_WORD.pack(ctl=CTL.pack(ctl), smp=[s & 0xFF for s in samples])
        else:
            dut.eq_in.value = 0
        if t in lts_by_cycle:
            bank, est = lts_by_cycle[t]
            dut.eq_lts.value = LTS_UPD.pack(valid=1, bank=bank, est=[e & 0xFF for e in est])
        else:
            dut.eq_lts.value = 0
        await FallingEdge(dut.clk)
    return seen, horizon


def expected(banks, words, lts_updates, horizon):
    model = eq_model.Equalizer(banks)
    emitted = model.run(words, [(c, b, [e & 0xFF for e in est]) for c, b, est in lts_updates])
    det = [(w.det_cycle, w.ctl, list(w.y)) for w in emitted if w.det_cycle < horizon]
    fb = [(w.fb_cycle, w.ctl, w.ahat if not w.ctl["empty"] else 0, list(w.y), list(w.err))
          for w in emitted if w.release is not None and w.fb_cycle < horizon]
    tgt = [(u["cycle"], u["bank"], list(u["tgt"])) for u in model.tgt_updates if u["cycle"] < horizon]
    snap = [(s["cycle"], s["seq"], s["bank"], list(s["fir"]), list(s["tgt"])) for s in model.snapshots]
    return dict(det=det, fb=fb, tgt=tgt, snap=snap), model


def compare(seen, want):
    for key in ("det", "fb", "tgt", "snap"):
        assert len(seen[key]) == len(want[key]), f"{key}: {len(seen[key])} seen, {len(want[key])} expected"
        for got, exp in zip(seen[key], want[key]):
            assert tuple(got) == tuple(exp), f"{key}: seen {got}, expected {exp}"


async def check(dut, banks, words, lts_updates=()):
    seen, horizon = await run(dut, words, lts_updates)
    want, model = expected(banks, words, lts_updates, horizon)
    compare(seen, want)
    return seen, model


# STIMULUS


def ctl(**fields):
    value = CTL.zero()
    value.update(valid=1)
    value.update(fields)
    return value


def target_samples(rng, bits, g1, g2, noise):
    """Bit-grid samples of the target at 16 codes per unit, with a little noise."""
    levels = [1 if b else -1 for b in bits]
    out = []
    for k in range(len(bits)):
        value = 16 * levels[k] + g1 * levels[k - 1] / 16 + g2 * levels[k - 2] / 16
        out.append(max(-128, min(127, round(value + rng.gauss(0, noise)))))
    return out


def sector_words(rng, start, seq, bank, bank_load, words_in_sector, gap_rate=0.3, extra=True,
                 snap_en=1, close_empty=False, g=(200, 60), noise=2.0):
    """One sector as timing recovery would deliver it."""
    bits = [rng.randrange(2) for _ in range(8 * words_in_sector)]
    samples = target_samples(rng, bits, g[0], g[1], noise)
    words, t = [], start
    common = dict(seq=seq, bank=bank, snap_en=snap_en)
    for index in range(words_in_sector):
        fields = dict(common)
        if index == 0:
            fields.update(sos=1, bank_load=bank_load)
        if index < 3:
            fields["preamble"] = 1
        if extra and rng.random() < 0.05:
            fields["erase"] = rng.randrange(1, 256)
        if extra and rng.random() < 0.04:
            words.append((t, ctl(empty=1, servo=1, **common), [0] * LANES))
            t += 1
        if index == words_in_sector - 1 and not close_empty:
            fields["close"] = 1
        words.append((t, ctl(**fields), samples[8 * index:8 * index + 8]))
        t += 1
        while rng.random() < gap_rate:
            t += 1
    if close_empty:
        words.append((t, ctl(empty=1, close=1, **common), [0] * LANES))
        t += 1
    return words, t


# TESTS


@cocotb.test()
async def identity_filter(dut):
    """A unit main tap and a zero target pass the samples and slice on sign."""
    bank = make_bank([0, 0, 0, 256, 0, 0, 0, 0, 0, 0], (0, 0), [0] * 8, lms_en=0, tgt_en=0)
    banks = [bank] * 3
    await reset(dut, banks)
    samples = [[16, -16, 5, -5, 0, 127, -128, 1], [-1, 2, -3, 4, -5, 6, -7, 8], [0] * LANES]
    words = [(2, ctl(sos=1, bank_load=1), samples[0]), (3, ctl(), samples[1]),
             (4, ctl(close=1), samples[2])]
    seen, _ = await check(dut, banks, words)
    assert [w[0] for w in seen["det"]] == [7, 8, 9], "latency is not 5 cycles at full rate"
    assert seen["det"][0][2] == samples[0]
    fb = seen["fb"][0]
    assert fb[2] == 0b10110101
    assert fb[4] == [0, 0, 5 - 16, -5 + 16, -16, 127 - 16, -128 + 16, 1 - 16]


@cocotb.test()
async def shifted_levels(dut):
    """A late rising run-2 transition lowers the level before it and raises the one after it."""
    est = [0] * 8
    est[1] = 64                           # class 1, a quarter bit late
    bank = make_bank([0, 0, 0, 256, 0, 0, 0, 0, 0, 0], (0, 0), est, lms_en=0, tgt_en=0)
    banks = [bank] * 3
    await reset(dut, banks)
    pattern = [-16, -16, 16, 16, -16, -16, 16, 16]
    words = [(2, ctl(sos=1, bank_load=1), pattern), (3, ctl(), pattern),
             (4, ctl(empty=1, close=1), [0] * LANES)]
    seen, _ = await check(dut, banks, words)
    # v = 256 s - 64 next to each class-1 transition, expected = 256 v / 4096
    assert seen["fb"][0][4] == [0, 0, 0, 0, 0, 4, 4, 0]
    assert seen["fb"][1][2] == 0b11001100
    assert seen["fb"][1][4] == [0, 4, 4, 0, 0, 4, 4, 0]


@cocotb.test()
async def random_sectors_against_model(dut):
    rng = random.Random(20261220)
    banks = [random_bank(rng) for _ in range(3)]
    await reset(dut, banks)
    words, lts_updates, t, seq, last_bank = [], [], 2, 0, None
    for _ in range(12):
        bank = rng.randrange(3)
        sector, t = sector_words(rng, t, seq, bank, int(bank != last_bank), rng.randrange(4, 40),
                                 close_empty=rng.random() < 0.3, snap_en=rng.randrange(2))
        words += sector
        last_bank = bank
        seq += 1
        t += rng.randrange(0, 6)
        if rng.random() < 0.5:
            lts_updates.append((t - rng.randrange(1, 20), rng.randrange(3),
                                [rng.randrange(-40, 41) for _ in range(8)]))
    lts_updates.sort()
    seen, model = await check(dut, banks, words, lts_updates)
    assert len(seen["fb"]) > 100 and len(seen["snap"]) > 2


@cocotb.test()
async def full_rate_adaptation(dut):
    """Long sectors at one word per cycle with every loop enabled."""
    rng = random.Random(11)
    banks = [random_bank(rng, lms_shift=3, tgt_shift=3) for _ in range(3)]
    await reset(dut, banks)
    words, t = [], 2
    for seq, bank in enumerate((0, 0, 1)):
        sector, t = sector_words(rng, t, seq, bank, int(seq != 1), 120, gap_rate=0.0, extra=False,
                                 noise=6.0)
        words += sector
        t += 3
    seen, model = await check(dut, banks, words)
    assert seen["tgt"], "the target never moved"
    assert model.fir() != [eq_model.signed_field(f, 10) for f in banks[1]["eq"]["fir"]]


@cocotb.test()
async def reset_in_traffic(dut):
    rng = random.Random(5)
    banks = [random_bank(rng) for _ in range(3)]
    await reset(dut, banks)
    words, _ = sector_words(rng, 0, 0, 0, 1, 20)
    await run(dut, words[:10], tail=1)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    assert Y_WORD.unpack(value_of(dut.eq_det))["ctl"]["valid"] == 0, "eq_det valid in reset"
    assert FB_WORD.unpack(value_of(dut.eq_fb))["ctl"]["valid"] == 0, "eq_fb valid in reset"
    assert TGT_UPD.unpack(value_of(dut.eq_tgt))["valid"] == 0, "eq_tgt valid in reset"
    assert SNAP_HDR.unpack(value_of(dut.eq_snap_hdr))["valid"] == 0, "snapshot valid in reset"
    dut.rst_n.value = 1
    words, _ = sector_words(rng, 0, 1, 2, 1, 30)
    await check(dut, banks, words)


@cocotb.test()
async def saturation_and_empty_sos(dut):
    """Taps and target at their limits with full steps, and a sector that opens with a control-only word."""
    rng = random.Random(13)
    fir = [511, -512, 511, 256, 0, -512, 511, -512, 511, -512]
    banks = [make_bank(fir, (511, 511), [127, -128] * 4, lms_shift=0, tgt_shift=0) for _ in range(3)]
    await reset(dut, banks)
    words, t = [(1, ctl(sos=1, bank_load=1, empty=1, seq=4), [0] * LANES)], 2
    for index in range(60):
        samples = [rng.choice((-128, 127, rng.randrange(-128, 128))) for _ in range(LANES)]
        words.append((t, ctl(seq=4, close=int(index == 59)), samples))
        t += 1
    seen, model = await check(dut, banks, words)
    assert len(seen["fb"]) == 61


# KERNEL CORRECTION


@cocotb.test()
async def kernel_terms_directed(dut):
    """The kernel taps of a late class-1 transition reach bits i-1 to i+2, across a word edge too."""
    est = [0] * 8
    est[1] = 64
    bank = make_bank([0, 0, 0, 256, 0, 0, 0, 0, 0, 0], (0, 0), est, lms_en=0, tgt_en=0, kernel=(16, 31, -16, 16))
    banks = [bank] * 3
    await reset(dut, banks)
    pattern = [-16, -16, 16, 16, -16, -16, 16, 16]
    words = [(2, ctl(sos=1, bank_load=1), pattern), (3, ctl(), pattern), (4, ctl(), pattern),
             (5, ctl(empty=1, close=1), [0] * LANES)]
    seen, _ = await check(dut, banks, words)
    # 4 k[n] E / 4096 is 1, 2 (1.94), -1 and 1 on bits i-1 to i+2 of every class-1 transition, and lane 0
    # takes its +1 from the transition into lane 6 of the word before
    assert seen["fb"][1][4] == [1, 4 + 1, 4 + 2, -1, 1, 4 + 1, 4 + 2, -1]
    assert seen["fb"][0][4] == [0, 0, 0, 0, 0, 4 + 1, 4 + 2, -1]


@cocotb.test()
async def kernel_random_sectors_against_model(dut):
    """Random sectors and estimate updates on banks with kernel corrections at and inside the field's ends."""
    rng = random.Random(20261221)
    kernels = ((31, -32, 31, -32), (-32, 31, -32, 31), (-4, 6, 10, -5))
    banks = []
    for kernel in kernels:
        bank = random_bank(rng)
        bank["lts"]["kernel"] = [k & 0x3F for k in kernel]
        banks.append(bank)
    await reset(dut, banks)
    words, lts_updates, t, seq, last_bank = [], [], 2, 0, None
    for _ in range(12):
        bank = rng.randrange(3)
        sector, t = sector_words(rng, t, seq, bank, int(bank != last_bank), rng.randrange(4, 40),
                                 close_empty=rng.random() < 0.3, snap_en=rng.randrange(2))
        words += sector
        last_bank = bank
        seq += 1
        t += rng.randrange(0, 6)
        for _ in range(rng.randrange(3)):
            est = [rng.choice((-128, 127, rng.randrange(-60, 61))) for _ in range(8)]
            lts_updates.append((t - rng.randrange(1, 20), rng.randrange(3), est))
    lts_updates = sorted({cycle: (cycle, bank, est) for cycle, bank, est in lts_updates}.values())
    seen, model = await check(dut, banks, words, lts_updates)
    assert len(seen["fb"]) > 100 and any(any(row[4]) for row in seen["fb"])
