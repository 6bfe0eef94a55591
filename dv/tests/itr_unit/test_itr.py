import itertools
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from itr_ref import Itr, block_b_ends
from swr_model import channel
from swr_model.fixed import CTL, FB_WORD, PKG, SYNC_POS, X_WORD, Z_WORD

ITR_PAR = PKG["swr_itr_par_t"]
DET_PAR = PKG["swr_det_par_t"]
EQ_PAR = PKG["swr_eq_par_t"]
SNAP_HDR = PKG["swr_snap_hdr_t"]
ITR_SNAP = PKG["swr_itr_snap_t"]
LANES = 8
ONE = 1 << 24
TAU_ONE = 1 << 30
SEQ = 0x35
SYNC_PATTERN = 0xE35A
SYNC_LEN = 16


def signed8(value):
    return value - 256 if value & 0x80 else value


# DRIVER


def x_word(samples=None, **ctl):
    fields = {"valid": 1, "seq": SEQ, "bank": 0}
    fields.update(ctl)
    if samples is None:
        fields["empty"] = 1
        samples = [0] * LANES
    return X_WORD.pack(ctl=CTL.pack(fields), smp=[int(s) & 0xFF for s in samples])


def fb_word(ahat=0, y=None, err=None, **ctl):
    fields = {"valid": 1, "seq": SEQ, "bank": 0}
    fields.update(ctl)
    y = y or [0] * LANES
    err = err or [0] * LANES
    return FB_WORD.pack(ctl=CTL.pack(fields), ahat=ahat, y=[v & 0xFF for v in y],
                        err=[v & 0x1FF for v in err])


def decided_word(bits, w, seq=SEQ):
    """Returned word of bits 8w to 8w+7, with samples that a zero target slices to the same bits."""
    lanes = bits[8 * w:8 * w + 8] if 8 * w + 7 < len(bits) else [0] * LANES
    return fb_word(ahat=sum(b << lane for lane, b in enumerate(lanes)), y=[40 if b else -40 for b in lanes], seq=seq)


def itr_par(tau=TAU_ONE, acq_kp=0, acq_ki=0, trk_kp=0, trk_ki=0, window=60000, max_err=0,
            pattern=SYNC_PATTERN, length=SYNC_LEN):
    return ITR_PAR.pack(tau=tau, acq_kp_shift=acq_kp, acq_ki_shift=acq_ki, trk_kp_shift=trk_kp,
                        trk_ki_shift=trk_ki, sync_pattern=pattern, sync_len=length,
                        sync_max_err=max_err, sync_window=window)


async def reset(dut, par, data_words=16):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_word.value = 0
    dut.fb_word.value = 0
    dut.eq_par.value = 0
    for bank in range(3):
        getattr(dut, f"itr_par{bank}").value = par
        getattr(dut, f"det_par{bank}").value = DET_PAR.pack(data_words=data_words)
    # the acquisition's reference step trails a bank's tau by five cycles
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


class Run:
    """Drives one input word and one returned word per cycle and records the outputs."""

    def __init__(self, dut):
        self.dut = dut
        self.words = []
        self.syncs = []
        self.snaps = []
        self.cycle = 0

    def sample(self):
        word = Z_WORD.unpack(int(self.dut.out_word.value))
        if word["ctl"]["valid"]:
            self.words.append((self.cycle, word["ctl"], [signed8(v) for v in word["smp"]]))
        pos = SYNC_POS.unpack(int(self.dut.sync_pos.value))
        if pos["valid"]:
            assert int(self.dut.sync_found.value) == 1, "sync pulse without the formatter pulse"
            self.syncs.append((self.cycle, pos))
        hdr = SNAP_HDR.unpack(int(self.dut.snap_hdr.value))
        if hdr["valid"]:
            self.snaps.append((self.cycle, hdr, ITR_SNAP.unpack(int(self.dut.snap.value))))

    async def step(self, word=0, fb=0):
        self.sample()
        self.dut.in_word.value = word
        self.dut.fb_word.value = fb
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()


def expected_words(bits, close=None, status=None):
    """Words formed from a bit list; close 'flush' pads and closes the last word."""
    words = [bits[i:i + LANES] for i in range(0, len(bits) - len(bits) % LANES, LANES)]
    rest = bits[len(words) * LANES:]
    if close == "flush" and rest:
        words.append(rest + [0] * (LANES - len(rest)))
    return words


def check_stream(run, bits, close_status):
    words = [w for w in run.words if not w[1]["sos"]]
    sos = [w for w in run.words if w[1]["sos"]]
    assert len(sos) == 1 and sos[0][1]["empty"] == 1, "expected one control-only sos word"
    assert run.words[0][1]["sos"], "the sos word must come first"
    want = expected_words(bits, "flush")
    data = [w for w in words if not w[1]["empty"]]
    assert len(data) == len(want), f"{len(data)} words seen, {len(want)} expected"
    for index, ((_, ctl, smp), exp) in enumerate(zip(data, want)):
        assert smp == exp, f"word {index}: seen {smp}, expected {exp}"
        assert ctl["preamble"] == 1, f"word {index} should be marked preamble"
    closes = [w for w in words if w[1]["close"]]
    assert len(closes) == 1, f"{len(closes)} close words"
    assert closes[0] is words[-1], "the close must be the sector's last word"
    for name, value in close_status.items():
        assert closes[0][1]["status"][name] == value, f"close status {name}"


def random_words(rng, count, low=-100, high=100):
    return [[rng.randint(low, high) for _ in range(LANES)] for _ in range(count)]


# TESTS


@cocotb.test()
async def frozen_tau_one_abort(dut):
    """Loops frozen at tau 1.0: every sample is interpolated from phase zero; abort flushes."""
    await reset(dut, itr_par())
    rng = random.Random(1)
    model = Itr(TAU_ONE)
    run = Run(dut)
    samples = random_words(rng, 30)
    await run.step(x_word(sos=1, bank_load=1))
    for smp in samples:
        model.push(smp)
        await run.step(x_word(smp))
    model.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    check_stream(run, model.z, {"abort_rg": 1, "itr_overrun": 0, "no_sync": 0})
    # the sos word is on the input in cycle 0 and the first sample word in cycle 1
    sos_cycle = run.words[0][0]
    first_data = [w[0] for w in run.words if not w[1]["empty"]][0]
    assert sos_cycle == 7, f"sos word out in cycle {sos_cycle}"
    assert first_data - 1 == 8, f"latency {first_data - 1} cycles"


@cocotb.test()
async def frozen_tau_fraction(dut):
    """Loops frozen at tau 1.37: fewer instants than samples, packed across words."""
    tau = int(1.37 * TAU_ONE)
    await reset(dut, itr_par(tau=tau))
    rng = random.Random(2)
    model = Itr(tau)
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1))
    for smp in random_words(rng, 40):
        model.push(smp)
        await run.step(x_word(smp))
    model.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    check_stream(run, model.z, {"abort_rg": 1})


def screened_sums(fb_words, words, first_bit=193):
    """Returned-error sum of each returned word, written from the chapter's rule.

    Returned word w follows the control-only sos word and holds bits 8(w-1) to
    8(w-1)+7. It carries the terms of the bits one before those to one before its
    last, from bit PB+1 on, and a term is zero when an error of bits k-2 to k+1 lies
    outside -16 to 15.
    """
    err = np.zeros(8 * words, dtype=np.int64)
    y = np.zeros(8 * words, dtype=np.int64)
    for w, (word_err, word_y) in fb_words.items():
        err[8 * (w - 1):8 * w] = word_err
        y[8 * (w - 1):8 * w] = word_y
    sums = {}
    for w in range(2, words):
        total = 0
        first = 8 * (w - 1)
        for k in range(first - 1, first + 7):
            if k >= first_bit and all(-16 <= e <= 15 for e in err[k - 2:k + 2]):
                total += int(err[k - 1] * y[k] - err[k] * y[k - 1])
        if total:
            sums[w] = total
    return sums


async def returned_steps(dut, kp, fb_words):
    """tau 1.0 with phase steps from the errors of chosen returned words; the count of nine-instant words."""
    await reset(dut, itr_par(trk_kp=kp))
    rng = random.Random(3)
    model = Itr(TAU_ONE)
    run = Run(dut)
    samples = random_words(rng, 60)
    updates = {w: -((m << 14) >> kp) for w, m in screened_sums(fb_words, 40).items()}
    # returned word w goes out in cycle 2 + w; its update lands before the decision in cycle w + 7
    fb_cycle = {1: fb_word(sos=1, empty=1)}
    for w in range(1, 40):
        word_err, word_y = fb_words.get(w, ([0] * LANES, [0] * LANES))
        fb_cycle[1 + w] = fb_word(y=list(word_y), err=list(word_err))
    await run.step(x_word(sos=1, bank_load=1), fb_cycle.get(0, 0))
    nines = 0
    for n, smp in enumerate(samples):
        cycle = n + 1
        for w, delta in updates.items():
            if cycle == (1 + w) + 4:
                model.adjust(d_delta=delta)
        if model.push(smp) == 8 and model.p < 0:
            nines += 1
        await run.step(x_word(smp), fb_cycle.get(cycle, 0))
    model.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    check_stream(run, model.z, {"abort_rg": 1, "itr_overrun": 0})
    return nines


async def phase_steps(dut, steps):
    """Steps from one term each: err in lane 3 and y in lanes 3 and 4 of the chosen words.

    The tracking screen drops a term beside an error of one target unit or more, so
    the errors stay small and kp is 1, which makes each step about half a sample.
    """
    fb_words = {}
    for w, (e, v) in steps.items():
        err = [0] * LANES
        y = [0] * LANES
        err[3], y[3], y[4] = e, e, v
        fb_words[w] = (err, y)
    return await returned_steps(dut, 1, fb_words)


@cocotb.test()
async def tau_one_phase_steps(dut):
    """Backward then forward phase step at tau 1.0: nine instants fall in one word and carry."""
    nines = await phase_steps(dut, {26: (8, 127), 32: (8, -127)})
    assert nines > 0, "the backward step never produced a carried instant"


def screen_word(edge):
    """A step term in lane 4 with an error of the given size in lane 5, which its screen reads."""
    return [0, 0, 0, 8, 0, edge, 0, 0], [0, 0, 0, 8, 127, 0, 0, 0]


@cocotb.test()
async def tracking_screen_keeps_errors_inside_the_range(dut):
    """Errors of 15 and -16 beside a step term leave every term in."""
    fb_words = {26: screen_word(15), 32: screen_word(-16)}
    assert sorted(screened_sums(fb_words, 40)) == [26, 32]
    await returned_steps(dut, 3, fb_words)


@cocotb.test()
async def tracking_screen_drops_terms_near_a_large_error(dut):
    """Errors of 16 and -17 beside a step term drop every term that reads them, so nothing moves."""
    fb_words = {26: screen_word(16), 32: screen_word(-17)}
    assert screened_sums(fb_words, 40) == {}
    await returned_steps(dut, 3, fb_words)


def late_run_on(words, g1=351, g2=141):
    """Returned words of a 2T preamble that runs on past PB, read by a slicer one bit late.

    The samples are the target (1, g1/256, g2/256) on the written bits at 16 per
    target unit. The decisions follow the written bits one bit late, a state that
    the slicer holds on the 2T pattern when g2 is above one half.
    """
    def level(k):
        return 1 if k % 4 < 2 else -1

    def sample(levels, k):
        return int(np.floor((256 * levels(k) + g1 * levels(k - 1) + g2 * levels(k - 2)) / 16 + 0.5))

    y = [sample(level, k) for k in range(8 * words)]
    err = [y[k] - sample(lambda j: level(j - 1), k) for k in range(8 * words)]
    return {w: (err[8 * (w - 1):8 * w], y[8 * (w - 1):8 * w]) for w in range(1, words + 1)}


@cocotb.test()
async def tracking_screen_holds_on_a_late_run_on(dut):
    """A preamble read one bit late from PB on: every term is screened, although each word's sum would be large."""
    fb_words = late_run_on(39)
    assert screened_sums(fb_words, 40) == {}
    err = [e for w in range(1, 40) for e in fb_words[w][0]]
    y = [v for w in range(1, 40) for v in fb_words[w][1]]
    unscreened = [sum(err[k - 1] * y[k] - err[k] * y[k - 1] for k in range(8 * w - 9, 8 * w - 1)) for w in range(26, 40)]
    assert min(abs(m) for m in unscreened) > 2000, f"word sums without the screen {unscreened}"
    await returned_steps(dut, 2, fb_words)


@cocotb.test()
async def overrun_closes(dut):
    """Backward phase steps on every word at tau 1.0 make the carry grow until the sector closes."""
    kp = 1
    await reset(dut, itr_par(trk_kp=kp))
    rng = random.Random(4)
    model = Itr(TAU_ONE)
    run = Run(dut)
    samples = random_words(rng, 60)
    e, v = 8, 127
    y = [0] * LANES
    err = [0] * LANES
    err[3], y[3], y[4] = e, e, v
    d_delta = -(((e * v) << 14) >> kp)
    await run.step(x_word(sos=1, bank_load=1))
    first, last = 26, 32
    overrun_at = None
    for n, smp in enumerate(samples):
        cycle = n + 1
        if cycle == 1:
            fb = fb_word(sos=1, empty=1)
        elif first + 1 <= cycle <= last + 1:
            fb = fb_word(y=y, err=err)
        else:
            fb = fb_word()
        if first + 1 + 4 <= cycle <= last + 1 + 4:
            model.adjust(d_delta=d_delta)
        if overrun_at is None:
            model.push(smp)
            if model.overrun:
                overrun_at = n
        await run.step(x_word(smp), fb)
    await run.step(x_word(abort=1))
    await run.idle(16)
    assert overrun_at is not None, "the reference never overran"
    check_stream(run, model.z, {"itr_overrun": 1, "abort_rg": 0})


async def sync_case(dut, errors, max_err):
    await reset(dut, itr_par(max_err=max_err, window=120), data_words=16)
    rng = random.Random(5)
    run = Run(dut)
    mark_end = 192 + 37  # bit index of the mark's last bit
    mark = [(SYNC_PATTERN >> (SYNC_LEN - 1 - i)) & 1 for i in range(SYNC_LEN)]
    for _ in range(1000):
        # random bits in which only the planted mark lies within the tolerance
        bits = [rng.randint(0, 1) for _ in range(400)]
        for i, b in enumerate(mark):
            bits[mark_end - SYNC_LEN + 1 + i] = b
        for i in rng.sample(range(SYNC_LEN), errors):
            bits[mark_end - SYNC_LEN + 1 + i] ^= 1
        if first_match(bits, 192, len(bits), max_err) == (mark_end if errors <= max_err else None):
            break
    else:
        raise AssertionError("no clean bit sequence found")
    await run.step(x_word(sos=1, bank_load=1))
    samples = random_words(rng, 110)
    for n, smp in enumerate(samples):
        w = n - 1
        if w < 0:
            fb = fb_word(sos=1, empty=1)
        else:
            fb = decided_word(bits, w)
        await run.step(x_word(smp), fb)
    await run.step(x_word(abort=1))
    await run.idle(16)
    return run, mark_end, bits


def first_match(bits, start, stop, max_err):
    mark = [(SYNC_PATTERN >> (SYNC_LEN - 1 - i)) & 1 for i in range(SYNC_LEN)]
    for k in range(max(start + SYNC_LEN - 1, SYNC_LEN - 1), stop):
        window = bits[k - SYNC_LEN + 1:k + 1]
        if sum(a != b for a, b in zip(window, mark)) <= max_err:
            return k
    return None


@cocotb.test()
async def sync_at_max_errors(dut):
    """A mark with the largest tolerated number of bit errors is found; markers follow it."""
    run, mark_end, bits = await sync_case(dut, errors=3, max_err=3)
    k = first_match(bits, 192, 192 + 120, 3)
    assert k is not None
    assert len(run.syncs) == 1, f"{len(run.syncs)} sync pulses"
    start = k + 1
    pos = run.syncs[0][1]
    assert (pos["word"], pos["lane"], pos["seq"]) == (start >> 3, start & 7, SEQ)
    data = [w for w in run.words if not w[1]["empty"]]
    last_data = start + 16 * 8 - 1
    dend = [i for i, w in enumerate(data) if w[1]["dend"]]
    assert dend == [last_data >> 3], f"dend on words {dend}"
    assert data[last_data >> 3][1]["lane"] == last_data & 7
    closes = [i for i, w in enumerate(run.words) if w[1]["close"]]
    close_index = [i for i, w in enumerate(data) if w[1]["close"]]
    assert close_index == [(last_data + 32) >> 3], f"close on words {close_index}"
    assert len(closes) == 1 and run.words[closes[0]][1]["status"]["abort_rg"] == 0
    sync_cycle = run.syncs[0][0]
    for cycle, ctl, _ in run.words:
        if not ctl["empty"]:
            assert ctl["preamble"] == (1 if cycle <= sync_cycle else 0), f"preamble at cycle {cycle}"


@cocotb.test()
async def sync_one_error_too_many(dut):
    """One error more than tolerated: no sync, and the window end closes with no_sync."""
    run, mark_end, bits = await sync_case(dut, errors=4, max_err=3)
    assert first_match(bits, 192, 192 + 120, 3) is None
    assert run.syncs == [], "unexpected sync"
    closes = [w for w in run.words if w[1]["close"]]
    assert len(closes) == 1
    ctl = closes[0][1]
    assert ctl["empty"] == 1 and ctl["status"]["no_sync"] == 1 and ctl["status"]["abort_rg"] == 0


async def sliced_mark_case(dut, g1, g2, wrong, max_err):
    """The mark's samples sit one LSB from the thresholds its own bits set, on the wrong side at ``wrong``."""
    await reset(dut, itr_par(max_err=max_err, window=120), data_words=16)
    dut.eq_par.value = EQ_PAR.pack(tgt=[g1 & 0x3FF, g2 & 0x3FF])
    await FallingEdge(dut.clk)
    rng = random.Random(6)
    run = Run(dut)
    mark_end = 192 + 29
    mark = [(SYNC_PATTERN >> (SYNC_LEN - 1 - i)) & 1 for i in range(SYNC_LEN)]
    bits = [rng.randint(0, 1) for _ in range(400)]
    bits[mark_end - SYNC_LEN - 1:mark_end - SYNC_LEN + 1] = [0, 0]
    bits[mark_end - SYNC_LEN + 1:mark_end + 1] = mark
    levels = [2 * b - 1 for b in bits]
    samples = [max(-128, min(127, (256 * levels[i] + g1 * levels[i - 1] + g2 * levels[i - 2]) // 16))
               for i in range(len(bits))]
    earlier = [0, 0] + mark
    for i, bit in enumerate(mark):
        threshold = g1 * (2 * earlier[i + 1] - 1) + g2 * (2 * earlier[i] - 1)
        above = -(-threshold // 16)
        samples[mark_end - SYNC_LEN + 1 + i] = above if bit != (i in wrong) else above - 1
    await run.step(x_word(sos=1, bank_load=1))
    for n, smp in enumerate(random_words(rng, 110)):
        w = n - 1
        if w < 0:
            fb = fb_word(sos=1, empty=1)
        else:
            lanes = samples[8 * w:8 * w + 8] if 8 * w + 7 < len(samples) else [0] * LANES
            fb = fb_word(ahat=0, y=lanes)
        await run.step(x_word(smp), fb)
    await run.step(x_word(abort=1))
    await run.idle(16)
    return run, mark_end


@cocotb.test()
async def sync_sliced_with_the_target(dut):
    """Mark samples one LSB inside their own thresholds are found, the decisions carried are ignored."""
    run, mark_end = await sliced_mark_case(dut, 265, 104, wrong=(), max_err=0)
    start = mark_end + 1
    assert [(p["word"], p["lane"]) for _, p in run.syncs] == [(start >> 3, start & 7)], f"sync {run.syncs}"


@cocotb.test()
async def sync_sliced_errors_at_the_limit(dut):
    """Two mark samples one LSB on the wrong side of their thresholds are found with sync_max_err 2."""
    run, mark_end = await sliced_mark_case(dut, 208, -40, wrong=(3, 11), max_err=2)
    start = mark_end + 1
    assert [(p["word"], p["lane"]) for _, p in run.syncs] == [(start >> 3, start & 7)], f"sync {run.syncs}"


@cocotb.test()
async def sync_sliced_errors_beyond_the_limit(dut):
    """The same two wrong samples with sync_max_err 1 close the sector with no_sync."""
    run, _ = await sliced_mark_case(dut, 208, -40, wrong=(3, 11), max_err=1)
    closes = [w for w in run.words if w[1]["close"]]
    assert run.syncs == [] and closes and closes[0][1]["status"]["no_sync"] == 1, f"sync {run.syncs}"


@cocotb.test()
async def servo_in_preamble(dut):
    """A servo gate in the preamble suspends the sector; the first word after it restarts at phase zero."""
    tau = int(1.05 * TAU_ONE)
    await reset(dut, itr_par(tau=tau))
    rng = random.Random(6)
    run = Run(dut)
    first = Itr(tau)
    second = Itr(tau)
    await run.step(x_word(sos=1, bank_load=1))
    for smp in random_words(rng, 9):
        first.push(smp)
        await run.step(x_word(smp))
    await run.step(x_word(servo=1))
    for smp in random_words(rng, 4):
        await run.step(x_word(smp, servo=1))
    await run.step(x_word(servo=0))
    for smp in random_words(rng, 20):
        second.push(smp)
        await run.step(x_word(smp))
    second.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    check_stream(run, first.z + second.z, {"abort_rg": 1, "abort_sg": 0})


@cocotb.test()
async def acquisition_bit_exact(dut):
    """Feed-forward load at 1,000 ppm: the samples match the reference through the preamble loop."""
    tau = round(1.001 * TAU_ONE)
    await reset(dut, itr_par(tau=tau, acq_kp=3))
    rng = np.random.default_rng(7)
    config = channel.ChannelConfig(ppm=1000.0, snr_db=24.0, tau=1.001)
    readback = channel.readback(config=config, rng=rng, data_len=512)
    model = Itr(tau, acq_kp=3)
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1))
    for word in readback.adc.reshape(-1, LANES)[:40]:
        smp = [int(v) for v in np.clip(word * 4, -128, 127)]
        model.push(smp)
        await run.step(x_word(smp))
    model.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    assert model.loaded and model.load is not None
    check_stream(run, model.z, {"abort_rg": 1})
    positions = np.array(model.positions, dtype=float) / ONE
    instant = np.floor(positions * 64) / 64 + 1 / 128
    label = np.round(readback.bit_at(instant)).astype(int)
    error = (instant - readback.bit_time[label]) / readback.tau_true
    dut._log.info("phase error at bit 160: %.4f T", error[160])


async def gain_step(dut, gain, seed):
    """One sector whose samples from word 10 on are scaled by gain; returns the model."""
    tau = round(1.001 * TAU_ONE)
    await reset(dut, itr_par(tau=tau, acq_kp=3))
    rng = np.random.default_rng(seed)
    config = channel.ChannelConfig(ppm=-1000.0, snr_db=24.0, tau=1.001)
    readback = channel.readback(config=config, rng=rng, data_len=512)
    model = Itr(tau, acq_kp=3)
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1))
    for index, word in enumerate(readback.adc.reshape(-1, LANES)[:40]):
        scaled = np.floor(word * 4 * (gain if index >= 10 else 1.0) + 0.5)
        smp = [int(v) for v in np.clip(scaled, -128, 127)]
        model.push(smp)
        await run.step(x_word(smp))
    model.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    assert model.loaded and model.load is not None and model.coef["ok"]
    check_stream(run, model.z, {"abort_rg": 1})
    return model


@cocotb.test()
async def acquisition_gain_step_between_blocks(dut):
    """Gain 0.8 from word 10 on: the load stays bit-exact and its ratio entry is inside the table."""
    model = await gain_step(dut, 0.8, 31)
    ratio = model.ratio >> 21
    dut._log.info("amplitude ratio index %d, loaded frequency %d", ratio, model.load[0])
    assert 21 < ratio < 85, f"ratio index {ratio} is at a clip, so the step missed the normal case"


@cocotb.test()
async def acquisition_ratio_clipped(dut):
    """Gain 0.25 from word 10 on puts the amplitude ratio below the table, which clips it."""
    model = await gain_step(dut, 0.25, 32)
    assert model.ratio >> 21 < 21, "the ratio stayed inside the table, so the clip was not reached"


@cocotb.test()
async def acquisition_other_bank_with_gaps(dut):
    """Bank 2 at tau 1.37 and -1,000 ppm with input gaps up to block B: the load stays bit-exact."""
    tau = round(1.37 * TAU_ONE)
    await reset(dut, itr_par(tau=round(1.001 * TAU_ONE), acq_kp=3))
    dut.itr_par2.value = itr_par(tau=tau, acq_kp=3)
    # a bank's tau must be stable for five cycles before its sector starts
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    rng = np.random.default_rng(21)
    gaps = random.Random(21)
    config = channel.ChannelConfig(ppm=-1000.0, snr_db=24.0, tau=1.37)
    readback = channel.readback(config=config, rng=rng, data_len=512)
    model = Itr(tau, acq_kp=3)
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1, bank=2))
    for index, word in enumerate(readback.adc.reshape(-1, LANES)[:48]):
        # gaps only before the load, because the model counts loop delays in words
        if index < 19:
            for _ in range(gaps.choice((0, 0, 1, 2))):
                await run.step(x_word(bank=2) if gaps.random() < 0.5 else 0)
        smp = [int(v) for v in np.clip(word * 4, -128, 127)]
        model.push(smp)
        await run.step(x_word(smp, bank=2))
    model.flush()
    await run.step(x_word(abort=1, bank=2))
    await run.idle(16)
    assert model.loaded and model.load is not None and model.coef["ok"]
    check_stream(run, model.z, {"abort_rg": 1})


@cocotb.test()
async def acquisition_after_servo_gate(dut):
    """The first sample word after a servo gate in the preamble restarts both blocks from itself."""
    tau = round(1.001 * TAU_ONE)
    await reset(dut, itr_par(tau=tau, acq_kp=3))
    rng = np.random.default_rng(23)
    config = channel.ChannelConfig(ppm=1000.0, snr_db=24.0, tau=1.001)
    words = [[int(v) for v in np.clip(word * 4, -128, 127)]
             for word in channel.readback(config=config, rng=rng, data_len=512).adc.reshape(-1, LANES)]
    first, second = Itr(tau, acq_kp=3), Itr(tau, acq_kp=3)
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1))
    for smp in words[:10]:
        first.push(smp)
        await run.step(x_word(smp))
    for smp in words[10:13]:
        await run.step(x_word(smp, servo=1))
    for smp in words[13:53]:
        second.push(smp)
        await run.step(x_word(smp))
    second.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    assert second.loaded and second.load is not None and second.coef["ok"]
    check_stream(run, first.z + second.z, {"abort_rg": 1, "abort_sg": 0})


@cocotb.test()
async def acquisition_skipped_when_weak(dut):
    """A preamble too weak for block A (M2 below 2^13) loads nothing, and the preamble loop still runs."""
    tau = round(1.001 * TAU_ONE)
    await reset(dut, itr_par(tau=tau, acq_kp=3))
    rng = np.random.default_rng(22)
    config = channel.ChannelConfig(ppm=1000.0, snr_db=24.0, tau=1.001)
    readback = channel.readback(config=config, rng=rng, data_len=512)
    model = Itr(tau, acq_kp=3)
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1))
    for word in readback.adc.reshape(-1, LANES)[:40]:
        smp = [int(v) for v in word // 4]
        model.push(smp)
        await run.step(x_word(smp))
    model.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    assert model.loaded and not model.coef["ok"]
    check_stream(run, model.z, {"abort_rg": 1})


@cocotb.test()
async def bubbles_and_erasures(dut):
    """Input gaps and control-only words leave the frozen output unchanged; erasures follow the instants."""
    tau = int(1.13 * TAU_ONE)
    await reset(dut, itr_par(tau=tau))
    rng = random.Random(8)
    model = Itr(tau)
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1))
    for smp in random_words(rng, 40):
        for _ in range(rng.choice((0, 0, 1, 3))):
            await run.step(x_word() if rng.random() < 0.5 else 0)
        erase = rng.getrandbits(8) if rng.random() < 0.3 else 0
        model.push(smp, erase)
        await run.step(x_word(smp, erase=erase))
    model.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    check_stream(run, model.z, {"abort_rg": 1})
    data = [w for w in run.words if not w[1]["empty"]]
    flags = model.erase + [0] * (LANES * len(data) - len(model.erase))
    for index, (_, ctl, _) in enumerate(data):
        want = sum(flags[LANES * index + lane] << lane for lane in range(LANES))
        assert ctl["erase"] == want, f"word {index}: erase {ctl['erase']:02x}, expected {want:02x}"


@cocotb.test()
async def erased_bits_held_at_an_abort(dut):
    """Every sample erased and aborts at several held counts: the flush word flags its held bits only."""
    tau = int(1.13 * TAU_ONE)
    await reset(dut, itr_par(tau=tau))
    rng = random.Random(21)
    held_counts = set()
    for length in range(3, 14):
        if length > 3:
            dut.rst_n.value = 0
            await ClockCycles(dut.clk, 2)
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            await FallingEdge(dut.clk)
        model = Itr(tau)
        run = Run(dut)
        await run.step(x_word(sos=1, bank_load=1))
        for smp in random_words(rng, length):
            model.push(smp, 0xFF)
            await run.step(x_word(smp, erase=0xFF))
        model.flush()
        await run.step(x_word(abort=1))
        await run.idle(16)
        check_stream(run, model.z, {"abort_rg": 1})

        # pad lanes of the flush word carry no erasure
        data = [w for w in run.words if not w[1]["empty"]]
        flags = model.erase + [0] * (LANES * len(data) - len(model.erase))
        for index, (_, ctl, _) in enumerate(data):
            want = sum(flags[LANES * index + lane] << lane for lane in range(LANES))
            assert ctl["erase"] == want, \
                f"{length} words, word {index}: erase {ctl['erase']:02x}, expected {want:02x}"
        held_counts.add(len(model.z) % LANES)
    assert len(held_counts - {0}) >= 5, f"held counts {sorted(held_counts)} at the aborts"


@cocotb.test()
async def bank_switch_and_snapshot(dut):
    """A second sector on another bank reloads tau; the first sector's close writes its snapshot."""
    tau0, tau1 = int(1.02 * TAU_ONE), int(1.41 * TAU_ONE)
    await reset(dut, itr_par(tau=tau0))
    dut.itr_par1.value = itr_par(tau=tau1)
    rng = random.Random(9)
    run = Run(dut)
    first, second = Itr(tau0), Itr(tau1)
    await run.step(x_word(sos=1, bank_load=1, snap_en=1))
    for smp in random_words(rng, 20):
        first.push(smp)
        await run.step(x_word(smp, snap_en=1))
    first.flush()
    await run.step(x_word(abort=1, snap_en=1))
    await run.idle(2)
    await run.step(x_word(sos=1, bank_load=1, bank=1, seq=SEQ + 1))
    for smp in random_words(rng, 20):
        second.push(smp)
        await run.step(x_word(smp, bank=1, seq=SEQ + 1))
    second.flush()
    await run.step(x_word(abort=1, bank=1, seq=SEQ + 1))
    await run.idle(16)
    sectors = {}
    for word in run.words:
        sectors.setdefault(word[1]["seq"], []).append(word)
    assert sorted(sectors) == [SEQ, SEQ + 1]
    for seq, model in ((SEQ, first), (SEQ + 1, second)):
        part = Run(dut)
        part.words = sectors[seq]
        check_stream(part, model.z, {"abort_rg": 1})
    assert [w[1]["bank"] for w in sectors[SEQ + 1]] == [1] * len(sectors[SEQ + 1])
    assert len(run.snaps) == 1, f"{len(run.snaps)} snapshots"
    cycle, hdr, snap = run.snaps[0]
    close_cycle = [w[0] for w in sectors[SEQ] if w[1]["close"]][0]
    assert (hdr["seq"], hdr["bank"], snap["freq"]) == (SEQ, 0, 0)
    assert cycle == close_cycle + 1, f"snapshot in cycle {cycle}, close in {close_cycle}"


@cocotb.test()
async def snapshot_every_gap(dut):
    """Two acquired sectors and a third one, read gate low 0 to 24 cycles between them: each
    snapshot holds the frequency its own sector had at its close, a refinement that lands after
    the abort included."""
    taus = (round(1.001 * TAU_ONE), round(1.37 * TAU_ONE), round(1.2 * TAU_ONE))
    await reset(dut, itr_par(tau=taus[0], acq_kp=3))
    dut.itr_par1.value = itr_par(tau=taus[1], acq_kp=3)
    dut.itr_par2.value = itr_par(tau=taus[2], acq_kp=3)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    rng = np.random.default_rng(23)
    inputs = []
    for tau, ppm in zip(taus[:2], (1000.0, -1000.0)):
        config = channel.ChannelConfig(ppm=ppm, snr_db=24.0, tau=tau / TAU_ONE)
        adc = channel.readback(config=config, rng=rng, data_len=512).adc.reshape(-1, LANES)[:40]
        inputs.append([[int(v) for v in np.clip(word * 4, -128, 127)] for word in adc])

    # freq after the edges up to the abort's cycle - 1, the abort's cycle and each cycle after it
    expected = []
    for bank, words in enumerate(inputs):
        model = Itr(taus[bank], acq_kp=3)
        for smp in words:
            model.push(smp)
        held = len(model.z) % LANES
        trace = [model.freq]
        count = model.flush()
        trace.append(model.freq)
        for _ in range(6):
            model.wait()
            trace.append(model.freq)
        assert model.loaded, f"bank {bank}: acquisition did not load"
        expected.append((trace, 5 + int(held + count > LANES)))

    run = Run(dut)
    seq, wanted = 0, {}
    for gap in range(25):
        for bank in range(3):
            words = inputs[bank] if bank < 2 else inputs[0][:6]
            snap = int(bank < 2)
            await run.step(x_word(sos=1, bank_load=1, bank=bank, seq=seq, snap_en=snap))
            for smp in words:
                await run.step(x_word(smp, bank=bank, seq=seq, snap_en=snap))
            await run.step(x_word(abort=1, bank=bank, seq=seq, snap_en=snap))
            # the freq of the close word's cycle, or of the next sos when that comes first
            if snap:
                trace, close = expected[bank]
                wanted[seq] = (bank, trace[1 + min(close, gap - 1)])
            seq = (seq + 1) & 0xFF
            await run.idle(gap)
    await run.idle(30)
    seen = {hdr["seq"]: (hdr["bank"], snap["freq"]) for _, hdr, snap in run.snaps}
    wrong = [(s, seen.get(s), want) for s, want in wanted.items() if seen.get(s) != want]
    assert len(run.snaps) == len(wanted) and not wrong, f"{len(wrong)} wrong snapshots, first {wrong[:3]}"


@cocotb.test()
async def reset_mid_sector(dut):
    """A reset in mid-sector drops the sector; the next sector after reset starts clean."""
    tau = int(1.09 * TAU_ONE)
    await reset(dut, itr_par(tau=tau))
    rng = random.Random(10)
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1))
    for smp in random_words(rng, 12):
        await run.step(x_word(smp))
    dut.rst_n.value = 0
    await run.step(x_word(random_words(rng, 1)[0]))
    dut.rst_n.value = 1
    assert Z_WORD.unpack(int(dut.out_word.value))["ctl"]["valid"] == 0, "output word during reset"
    run.words = []
    model = Itr(tau)
    await run.step(x_word(sos=1, bank_load=1, seq=SEQ + 2))
    for smp in random_words(rng, 20):
        model.push(smp)
        await run.step(x_word(smp, seq=SEQ + 2))
    model.flush()
    await run.step(x_word(abort=1, seq=SEQ + 2))
    await run.idle(16)
    assert all(w[1]["seq"] == SEQ + 2 for w in run.words), "a word of the reset sector survived"
    check_stream(run, model.z, {"abort_rg": 1})


@cocotb.test()
async def freq_floor_at_tau_one(dut):
    """A large negative frequency update at tau 1.0 stops at tau + freq = 1.0, so nothing overruns."""
    ki = 1
    await reset(dut, itr_par(trk_ki=ki))
    rng = random.Random(11)
    model = Itr(TAU_ONE)
    run = Run(dut)
    e, v = 8, 127
    y = [0] * LANES
    err = [0] * LANES
    err[3], y[3], y[4] = e, e, v
    f_delta = -(((e * v) << 16) >> ki)
    await run.step(x_word(sos=1, bank_load=1))
    for n, smp in enumerate(random_words(rng, 60)):
        cycle = n + 1
        if cycle == 1:
            fb = fb_word(sos=1, empty=1)
        elif cycle == 27:
            fb = fb_word(y=y, err=err)
        else:
            fb = fb_word()
        if cycle == 27 + 4:
            model.adjust(f_delta=f_delta)
        model.push(smp)
        await run.step(x_word(smp), fb)
    model.flush()
    await run.step(x_word(abort=1))
    await run.idle(16)
    assert not model.overrun and model.freq == 0
    check_stream(run, model.z, {"abort_rg": 1, "itr_overrun": 0})
    assert int(dut.u_dut.u_nco.freq_q.value.to_signed()) == 0, "freq left its floor"


@cocotb.test()
async def sync_search_random(dut):
    """Random patterns, lengths, tolerances and windows against a search written from the rules."""
    rng = random.Random(12)
    for trial in range(12):
        length = rng.randint(4, 32)
        pattern = rng.getrandbits(length)
        max_err = rng.randint(0, 3)
        window = rng.randint(length - 2, 90)
        par = itr_par(pattern=pattern, length=length, max_err=max_err, window=window)
        if trial == 0:
            await reset(dut, par)
        else:
            dut.itr_par0.value = par
            await FallingEdge(dut.clk)
        run = Run(dut)
        bits = [rng.randint(0, 1) for _ in range(8 * 60)]
        if rng.random() < 0.6:
            end = 192 + rng.randint(length - 1, window + 4)
            mark = [(pattern >> (length - 1 - i)) & 1 for i in range(length)]
            for i, b in enumerate(mark):
                bits[end - length + 1 + i] = b
            for i in rng.sample(range(length), rng.randint(0, max_err + 1)):
                bits[end - length + 1 + i] ^= 1
        seq = (SEQ + trial) & 0xFF
        await run.step(x_word(sos=1, bank_load=1, seq=seq))
        for n in range(70):
            w = n - 1
            if w < 0:
                fb = fb_word(sos=1, empty=1, seq=seq)
            else:
                fb = decided_word(bits, w, seq)
            await run.step(x_word(random_words(rng, 1)[0], seq=seq), fb)
        await run.step(x_word(abort=1, seq=seq))
        await run.idle(12)
        # expected: first k in the window whose last `length` bits match within max_err
        mark = [(pattern >> (length - 1 - i)) & 1 for i in range(length)]
        found = None
        for k in range(192 + length - 1, 192 + window):
            if sum(a != b for a, b in zip(bits[k - length + 1:k + 1], mark)) <= max_err:
                found = k
                break
        closes = [w for w in run.words if w[1]["close"]]
        assert len(closes) == 1, f"trial {trial}: {len(closes)} closes"
        if found is None:
            assert run.syncs == [], f"trial {trial}: unexpected sync {run.syncs}"
            assert closes[0][1]["status"]["no_sync"] == 1, f"trial {trial}: close without no_sync"
        else:
            start = found + 1
            got = [(p["word"], p["lane"]) for _, p in run.syncs]
            assert got == [(start >> 3, start & 7)], f"trial {trial}: sync {got}, expected {start}"
            assert closes[0][1]["status"]["no_sync"] == 0


@cocotb.test()
async def abort_with_nothing_held(dut):
    """An abort right after the sector start closes with a control-only word."""
    await reset(dut, itr_par())
    run = Run(dut)
    await run.step(x_word(sos=1, bank_load=1))
    await run.step(x_word(abort=1))
    await run.step(x_word(abort=1))
    await run.idle(12)
    assert [w[1]["sos"] for w in run.words] == [1, 0]
    close = run.words[1][1]
    assert close["close"] == 1 and close["empty"] == 1 and close["status"]["abort_rg"] == 1


@cocotb.test()
async def servo_after_sync_and_saturation(dut):
    """Full-scale samples saturate z; a servo word after the sync decision closes with abort_sg."""
    await reset(dut, itr_par(window=120), data_words=64)
    rng = random.Random(13)
    run = Run(dut)
    model = Itr(TAU_ONE)
    mark = [(SYNC_PATTERN >> (SYNC_LEN - 1 - i)) & 1 for i in range(SYNC_LEN)]
    bits = [0] * 400
    for i, b in enumerate(mark):
        bits[200 + i] = b
    await run.step(x_word(sos=1, bank_load=1))
    servo_sent = False
    for n in range(80):
        w = n - 1
        fb = fb_word(sos=1, empty=1) if w < 0 else decided_word(bits, w)
        if run.syncs and not servo_sent:
            servo_sent = True
            model.flush()
            await run.step(x_word(servo=1), fb)
            break
        smp = [rng.choice((-128, 127, rng.randint(-128, 127))) for _ in range(LANES)]
        model.push(smp)
        await run.step(x_word(smp), fb)
    await run.idle(16)
    assert servo_sent, "the sync was never found"
    words = [w for w in run.words if not w[1]["sos"]]
    closes = [w for w in words if w[1]["close"]]
    assert len(closes) == 1 and closes[0][1]["status"]["abort_sg"] == 1
    data = [w for w in words if not w[1]["empty"]]
    want = expected_words(model.z, "flush")
    assert [w[2] for w in data] == want, "samples differ from the reference"
    assert max(max(w) for w in want) == 127 and min(min(w) for w in want) == -128


# CLOSES THAT MEET A FLUSH OR THE SYNC DECISION


def planted_bits(rng, mark_end, errors, max_err, stop):
    """Random bits whose first match within ``max_err`` ends at ``mark_end``, or that have none when ``mark_end`` is None."""
    mark = [(SYNC_PATTERN >> (SYNC_LEN - 1 - i)) & 1 for i in range(SYNC_LEN)]
    for _ in range(1000):
        bits = [rng.randint(0, 1) for _ in range(600)]
        if mark_end is not None:
            bits[mark_end - SYNC_LEN + 1:mark_end + 1] = mark
            for i in rng.sample(range(SYNC_LEN), errors):
                bits[mark_end - SYNC_LEN + 1 + i] ^= 1
        if first_match(bits, 192, stop, max_err) == mark_end:
            return bits
    raise AssertionError("no clean bit sequence found")


async def pulse_reset(dut):
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


@cocotb.test()
async def tail_bit_in_the_flush_word(dut):
    """Read gate or servo gate ends the sector around the last tail bit at several tau: the close is
    normal whenever the word that holds the tail bit is formed, padded or full."""
    rng = random.Random(31)
    cases = {"padded": 0, "full": 0, "held": 0, "short": 0}
    problems = []
    first = True
    for tau, mark_end in itertools.product((1.02, 1.13, 1.37, 1.55, 1.71, 1.92), (229, 234, 239)):
        tau30 = int(tau * TAU_ONE)
        tail = mark_end + 1 + 16 * 8 + 31
        if first:
            await reset(dut, itr_par(tau=tau30, window=120), data_words=16)
            first = False
        else:
            for bank in range(3):
                getattr(dut, f"itr_par{bank}").value = itr_par(tau=tau30, window=120)
            await pulse_reset(dut)
        bits = planted_bits(rng, mark_end, 0, 0, 192 + 120)
        samples = random_words(rng, int(tail * tau / LANES) + 8)
        model = Itr(tau30)
        decided = []
        for smp in samples:
            model.push(smp)
            decided.append(len(model.z))
        # the flush decides the pending word with a zero look-ahead
        after_flush = []
        for length in range(len(samples)):
            trial = Itr(tau30)
            for smp in samples[:length]:
                trial.push(smp)
            trial.flush()
            after_flush.append(len(trial.z))
        lengths = [m for m in range(1, len(samples)) if tail - 8 <= after_flush[m] and decided[m - 1] < tail + 8]
        for length in lengths:
            for gate in ("abort", "servo"):
                await pulse_reset(dut)
                run = Run(dut)
                reference = Itr(tau30)
                await run.step(x_word(sos=1, bank_load=1))
                for n, smp in enumerate(samples[:length]):
                    reference.push(smp)
                    fb = fb_word(sos=1, empty=1) if n == 0 else decided_word(bits, n - 1)
                    await run.step(x_word(smp), fb)
                reference.flush()
                await run.step(x_word(**{gate: 1}), decided_word(bits, length - 1))
                await run.idle(16)

                # expected from the bits of the reference and the close rules
                before, total = decided[length - 1], len(reference.z)
                want = expected_words(reference.z, "flush")
                kind = "earlier"
                if tail >= total:
                    kind = "short"
                elif tail // LANES == total // LANES:
                    kind = "held" if tail < before else "padded"
                elif tail // LANES >= before // LANES:
                    kind = "full"
                if tail < total:
                    want = want[:tail // LANES + 1]
                cases[kind] = cases.get(kind, 0) + 1
                what = f"tau {tau}, tail bit {tail}, {length} words, {gate}, tail {kind}"
                data = [w for w in run.words if not w[1]["empty"]]
                closes = [w for w in run.words if w[1]["close"]]
                flag = "abort_rg" if gate == "abort" else "abort_sg"
                if [w[2] for w in data] != want:
                    problems.append(f"{what}: words differ from the reference")
                elif len(closes) != 1 or closes[0] is not run.words[-1]:
                    problems.append(f"{what}: {len(closes)} closes")
                elif closes[0][1]["status"][flag] != int(tail >= total) or len(run.syncs) != 1:
                    problems.append(f"{what}: {total} bits decided, {flag} "
                                    f"{closes[0][1]['status'][flag]}, {len(run.syncs)} sync pulses")
    dut._log.info("cases: %s", cases)
    assert not problems, f"{len(problems)} wrong closes:\n" + "\n".join(problems)
    assert cases["padded"] >= 8 and cases["full"] >= 8 and cases["short"] >= 8, f"cases {cases}"


async def late_gate_case(dut, delta, match):
    """The sector's sync search ends on the returned word of cycle f, read gate falls in cycle
    f + delta and a sector on bank 1 starts in the next cycle."""
    mark_end = 192 + 37
    window = 120 if match else mark_end - 192 + 1
    await reset(dut, itr_par(window=window, max_err=2), data_words=16)
    dut.itr_par1.value = itr_par(window=120, max_err=0)
    rng = random.Random(40 + delta)
    bits = planted_bits(rng, mark_end if match else None, 2, 2, 192 + window)
    bits_next = planted_bits(rng, mark_end, 0, 0, 192 + 120)
    run = Run(dut)
    other = SEQ + 1

    # returned word w comes back in cycle w + 2
    f = mark_end // LANES + 2
    await run.step(x_word(sos=1, bank_load=1))
    for cycle in range(1, f + delta):
        fb = fb_word(sos=1, empty=1) if cycle == 1 else decided_word(bits, cycle - 2)
        await run.step(x_word(random_words(rng, 1)[0]), fb)
    await run.step(x_word(abort=1), decided_word(bits, f + delta - 2))

    start = run.cycle
    await run.step(x_word(sos=1, bank_load=1, bank=1, seq=other))
    for n in range(40):
        fb = fb_word(sos=1, empty=1, seq=other) if n == 0 else decided_word(bits_next, n - 1, other)
        await run.step(x_word(random_words(rng, 1)[0], bank=1, seq=other), fb)
    await run.step(x_word(abort=1, bank=1, seq=other))
    await run.idle(16)

    what = f"gate in f+{delta}, {'match' if match else 'no match'}"
    problems = []
    ours = [w for w in run.words if w[1]["seq"] == SEQ]
    closes = [w for w in ours if w[1]["close"]]
    syncs = [(c, p["word"], p["lane"]) for c, p in run.syncs if p["seq"] == SEQ]
    if len(closes) != 1 or closes[0] is not ours[-1]:
        problems.append(f"{what}: {len(closes)} closes")
    status = {name: value for name, value in closes[0][1]["status"].items() if value} if closes else {}
    if match:
        k0 = first_match(bits, 192, 192 + window, 2) + 1
        if syncs != [(f + 3, k0 >> 3, k0 & 7)]:
            problems.append(f"{what}: sync pulses {syncs}, expected one in cycle {f + 3}")
        if closes and (status != {"abort_rg": 1} or closes[0][1]["preamble"]):
            problems.append(f"{what}: close status {status}, preamble {closes[0][1]['preamble']}")
    else:
        if syncs:
            problems.append(f"{what}: sync pulses {syncs}")
        if closes and (status != {"no_sync": 1} or not closes[0][1]["empty"]):
            problems.append(f"{what}: close status {status}, empty {closes[0][1]['empty']}")

    # the next sector runs on its own bank and decision
    theirs = [w for w in run.words if w[1]["seq"] == other]
    closes = [w for w in theirs if w[1]["close"]]
    syncs = [(c, p["word"], p["lane"]) for c, p in run.syncs if p["seq"] == other]
    k0 = mark_end + 1
    if not theirs or not theirs[0][1]["sos"] or theirs[0][1]["bank"] != 1:
        problems.append(f"{what}: the next sector did not start")
    if [s[1:] for s in syncs] != [(k0 >> 3, k0 & 7)] or any(c <= start for c, _, _ in syncs):
        problems.append(f"{what}: next sector's sync pulses {syncs}")
    statuses = [{name: value for name, value in w[1]["status"].items() if value} for w in closes]
    if statuses != [{"abort_rg": 1}]:
        problems.append(f"{what}: next sector's closes {statuses}")
    return problems


@cocotb.test()
async def sync_decided_as_read_gate_falls(dut):
    """Read gate falls zero to two cycles after the returned word that ends the sync search: the
    word keeps its decision, and the sector started next is not touched by it."""
    problems = []
    for match in (True, False):
        for delta in (0, 1, 2):
            problems += await late_gate_case(dut, delta, match)
    assert not problems, "\n".join(problems)


# FREQUENCY REFINEMENT

REFINE_ACQ = (2, 8)


def window_end(tau30):
    return ((184 * (tau30 >> 14)) >> 19) - 1


def channel_words(tau30, ppm, seed, count, preamble_len=192):
    """Front-end words of a sector at random phase on the default channel, ADC codes times four."""
    config = channel.ChannelConfig(ppm=ppm, snr_db=channel.OPERATING_SNR_DB, tau=tau30 / TAU_ONE,
                                   preamble_len=preamble_len)
    readback = channel.readback(config=config, rng=np.random.default_rng(seed), data_len=512)
    return [[int(v) for v in np.clip(word * 4, -128, 127)] for word in readback.adc.reshape(-1, LANES)[:count]]


def plain(words, erased=None):
    """Plan steps for sample words, with an erasure flag on lane 4 of the words listed."""
    return [("word", smp, 0x10 if index in (erased or ()) else 0) for index, smp in enumerate(words)]


async def refined_sector(run, tau30, plan, seq, acq=REFINE_ACQ):
    """Drives one sector with snap_en from a plan and returns what differs from the reference.

    A plan holds ("word", samples, erase) and ("servo", samples) steps and ends with ("abort",). The
    first sample word after a servo gate starts a new reference, as the zero-phase start does. The
    snapshot must hold the reference's freq in the cycle of the close word, which comes one cycle
    later when the flush forms two words.
    """
    models = [Itr(tau30, acq_kp=acq[0], acq_ki=acq[1])]
    suspended = False
    await run.step(x_word(sos=1, bank_load=1, seq=seq, snap_en=1))
    for step in plan:
        if step[0] == "word":
            if suspended:
                models.append(Itr(tau30, acq_kp=acq[0], acq_ki=acq[1]))
                suspended = False
            models[-1].push(step[1], step[2])
            await run.step(x_word(step[1], seq=seq, snap_en=1, erase=step[2]))
        elif step[0] == "servo":
            suspended = True
            await run.step(x_word(step[1], seq=seq, snap_en=1, servo=1))
        else:
            model = models[-1]
            held = len(model.z) % LANES
            count = model.flush()
            model.wait(5 + int(held + count > LANES))
            await run.step(x_word(abort=1, seq=seq, snap_en=1))
    await run.idle(20)

    problems = []
    bits = [z for model in models for z in model.z]
    flags = [e for model in models for e in model.erase]
    try:
        check_stream(run, bits, {"abort_rg": 1, "abort_sg": 0, "itr_overrun": 0})
    except AssertionError as error:
        problems.append(str(error))
    data = [w for w in run.words if not w[1]["empty"]]
    flags += [0] * (LANES * len(data) - len(flags))
    for index, (_, ctl, _) in enumerate(data):
        want = sum(flags[LANES * index + lane] << lane for lane in range(LANES))
        if ctl["erase"] != want:
            problems.append(f"word {index}: erase {ctl['erase']:02x}, expected {want:02x}")
            break
    snaps = [(hdr["seq"], snap["freq"]) for _, hdr, snap in run.snaps]
    if snaps != [(seq, models[-1].freq)]:
        problems.append(f"snapshot {snaps}, expected freq {models[-1].freq}")
    return problems, models


def describe(models):
    """The reference's refinement of each epoch: f2, dF, B and the D term, or skipped."""
    parts = []
    for model in models:
        refinement = model.refinement
        if refinement and "delta" in refinement:
            parts.append(f"f2 {refinement['f2']}, dF {refinement['delta']}, B {refinement['first_bit']}, "
                         f"D term {refinement['step']}")
        else:
            parts.append("no refinement")
    return "; ".join(parts)


async def both_offsets(dut, tau, acq, seed, missing):
    """Random phase at +1,000 and -1,000 ppm: every output word and the integrator at the close.

    ``missing`` names what the reference's first epoch lacks, or returns None.
    """
    tau30 = round(tau * TAU_ONE)
    await reset(dut, itr_par(tau=tau30, acq_kp=acq[0], acq_ki=acq[1]))
    problems = []
    for index, ppm in enumerate((1000.0, -1000.0)):
        words = channel_words(tau30, ppm, seed + int(100 * tau) + index, window_end(tau30) + 20)
        found, models = await refined_sector(Run(dut), tau30, plain(words) + [("abort",)], SEQ + index, acq)
        dut._log.info("tau %.2f, %+.0f ppm: block B words %d to %d, loaded freq %s, %s", tau, ppm,
                      *block_b_ends(tau30), models[0].loaded_freq, describe(models))
        lack = missing(models[0])
        if lack:
            found.append(f"the reference {lack}")
        problems += [f"tau {tau}, {ppm:+.0f} ppm, {len(words)} words: {p}" for p in found]
    assert not problems, "\n".join(problems)


async def refinement_at(dut, tau):
    def missing(model):
        return None if model.refinement and "delta" in model.refinement else "did not refine"

    await both_offsets(dut, tau, REFINE_ACQ, 40, missing)


@cocotb.test()
async def refinement_tau_1_00(dut):
    """At tau 1.0 the lower bound of freq holds f2 at +1,000 ppm."""
    await refinement_at(dut, 1.0)


@cocotb.test()
async def refinement_tau_1_20(dut):
    await refinement_at(dut, 1.2)


@cocotb.test()
async def refinement_tau_1_45(dut):
    await refinement_at(dut, 1.45)


@cocotb.test()
async def refinement_tau_1_99(dut):
    """The window runs to word 44, the longest."""
    await refinement_at(dut, 1.99)


@cocotb.test()
async def refinement_skipped_on_an_erasure(dut):
    """An erased sample in words 2 to U skips the refinement, one in block B skips the load as well, and one in
    word U + 1 leaves it alone."""
    tau30 = round(1.2 * TAU_ONE)
    await reset(dut, itr_par(tau=tau30, acq_kp=REFINE_ACQ[0], acq_ki=REFINE_ACQ[1]))
    last = window_end(tau30)
    words = channel_words(tau30, -1000.0, 51, last + 20)
    problems = []
    for index, (word, lands) in enumerate(((15, False), (20, False), (last, False), (last + 1, True))):
        found, models = await refined_sector(Run(dut), tau30, plain(words, [word]) + [("abort",)], SEQ + index)
        landed = bool(models[0].refinement and "delta" in models[0].refinement)
        if landed != lands:
            found.append(f"the reference {'refined' if landed else 'did not refine'}")
        problems += [f"erasure in word {word}: {p}" for p in found]
    assert not problems, "\n".join(problems)


@cocotb.test()
async def refinement_skipped_when_the_window_is_weak(dut):
    """The pattern turns by half a cycle in word 12 at tau 1.0, so the window's halves cancel (m below 2^14)
    while the load still runs."""
    await reset(dut, itr_par(acq_kp=REFINE_ACQ[0], acq_ki=REFINE_ACQ[1]))
    n = np.arange(8 * 44)
    sign = np.where(n < 96, 1, -1) * (n // 8 != 12)
    samples = np.round(60 * sign * np.cos(2 * np.pi * (n / 4 - 0.125) + 0.4)).astype(int)
    words = [list(map(int, row)) for row in samples.reshape(-1, LANES)]
    problems, models = await refined_sector(Run(dut), TAU_ONE, plain(words) + [("abort",)], SEQ)
    assert models[0].loaded_freq is not None and models[0].refinement is None, "the case does not hold"
    assert not problems, "\n".join(problems)


async def gated_sector(dut, tau, gate_from, gate_words, seq):
    """A servo gate over words gate_from to gate_from + gate_words - 1, then a whole new preamble."""
    tau30 = round(tau * TAU_ONE)
    last = window_end(tau30)
    words = channel_words(tau30, 1000.0, 60 + gate_from, gate_from + gate_words + last + 20, 3 * 192)
    plan = plain(words[:gate_from])
    plan += [("servo", smp) for smp in words[gate_from:gate_from + gate_words]]
    plan += plain(words[gate_from + gate_words:]) + [("abort",)]
    found, models = await refined_sector(Run(dut), tau30, plan, seq)
    return [f"tau {tau}, servo over words {gate_from} to {gate_from + gate_words - 1}: {p}" for p in found], models


@cocotb.test()
async def refinement_servo_before_word_u(dut):
    """A servo gate after the load that ends the window early: no refinement in the first epoch."""
    tau = 1.45
    await reset(dut, itr_par(tau=round(tau * TAU_ONE), acq_kp=REFINE_ACQ[0], acq_ki=REFINE_ACQ[1]))
    last = window_end(round(tau * TAU_ONE))
    problems = []
    for index, (gate_from, gate_words) in enumerate(((last - 2, 2), (last, 3))):
        found, models = await gated_sector(dut, tau, gate_from, gate_words, SEQ + index)
        if len(models) != 2 or models[0].loaded_freq is None or models[0].refinement is not None:
            found.append("the case does not hold")
        problems += found
    assert not problems, "\n".join(problems)


@cocotb.test()
async def refinement_servo_after_word_u(dut):
    """A servo gate after word U: the zero-phase start drops the refinement in flight, or it lands during a long
    gate and is cleared. Either way the new epoch runs as a sector of its own."""
    tau = 1.2
    await reset(dut, itr_par(tau=round(tau * TAU_ONE), acq_kp=REFINE_ACQ[0], acq_ki=REFINE_ACQ[1]))
    last = window_end(round(tau * TAU_ONE))
    problems = []
    for index, (gate_from, gate_words) in enumerate(((last + 1, 2), (last + 5, 1), (last + 3, 12))):
        found, models = await gated_sector(dut, tau, gate_from, gate_words, SEQ + index)
        if len(models) != 2 or models[0].refinement is None or not models[1].refinement:
            found.append("the case does not hold")
        problems += found
    assert not problems, "\n".join(problems)


@cocotb.test()
async def refinement_close_before_landing(dut):
    """Read gate falls 0 to 11 cycles after word U: the refinement lands like any update in flight, and the
    snapshot holds it once its edge is before the close word's cycle."""
    problems = []
    for tau in (1.2, 1.99):
        tau30 = round(tau * TAU_ONE)
        await reset(dut, itr_par(tau=tau30, acq_kp=REFINE_ACQ[0], acq_ki=REFINE_ACQ[1]))
        last = window_end(tau30)
        words = channel_words(tau30, 1000.0, 70 + int(100 * tau), last + 12)
        for delay in range(12):
            found, _ = await refined_sector(Run(dut), tau30, plain(words[:last + delay]) + [("abort",)],
                                            SEQ + delay)
            problems += [f"tau {tau}, read gate falls {delay} cycles after word U: {p}" for p in found]
    assert not problems, "\n".join(problems)


# BLOCK B PLACED BY BITS

PLACED_ACQ = (3, 0)


def scaled(words, first, gain):
    """The words from ``first`` on scaled by ``gain`` after the ADC, as a front-end gain change would."""
    return words[:first] + [[int(np.clip(np.floor(v * gain + 0.5), -128, 127)) for v in smp] for smp in words[first:]]


async def acquisition_placed_at(dut, tau):
    def missing(model):
        return None if model.loaded_freq is not None else "did not load"

    await both_offsets(dut, tau, PLACED_ACQ, 80, missing)


@cocotb.test()
async def acquisition_placed_tau_1_10(dut):
    """Block B of words 13 to 19, ratio words 14 to 17."""
    await acquisition_placed_at(dut, 1.1)


@cocotb.test()
async def acquisition_placed_tau_1_20(dut):
    """Block B of words 13 to 21, ratio words 16 to 19."""
    await acquisition_placed_at(dut, 1.2)


@cocotb.test()
async def acquisition_placed_tau_1_45(dut):
    """Block B of words 17 to 26, ten words."""
    await acquisition_placed_at(dut, 1.45)


@cocotb.test()
async def acquisition_placed_tau_1_99(dut):
    """Block B of words 27 to 36, the latest."""
    await acquisition_placed_at(dut, 1.99)


@cocotb.test()
async def acquisition_gain_step_after_the_ratio_words(dut):
    """Gain 1.2 from word 20 at tau 1.2, inside block B but after its ratio words: the ratio keeps its value
    and the step stays in SF and SS, bit-exact at both offsets."""
    tau30 = round(1.2 * TAU_ONE)
    await reset(dut, itr_par(tau=tau30, acq_kp=PLACED_ACQ[0], acq_ki=PLACED_ACQ[1]))
    first, last = block_b_ends(tau30)
    assert (first, last) == (13, 21)
    problems = []
    for index, ppm in enumerate((1000.0, -1000.0)):
        words = channel_words(tau30, ppm, 90 + index, window_end(tau30) + 20)
        flat = Itr(tau30, acq_kp=PLACED_ACQ[0])
        for smp in words[:last + 1]:
            flat.push(smp)
        stepped = scaled(words, last - 1, 1.2)
        found, models = await refined_sector(Run(dut), tau30, plain(stepped) + [("abort",)], SEQ + index,
                                              PLACED_ACQ)
        model = models[0]
        if model.ratio != flat.ratio or model.load == flat.load:
            found.append("the case does not hold: the ratio moved or the load did not")
        problems += [f"{ppm:+.0f} ppm: {p}" for p in found]
    assert not problems, "\n".join(problems)


@cocotb.test()
async def acquisition_erasure_in_the_longer_block_b(dut):
    """At tau 1.99 block B holds words 27 to 36. An erasure in its first or last word skips the load and the
    refinement, one in word 26 or 37 skips only the refinement."""
    tau30 = round(1.99 * TAU_ONE)
    await reset(dut, itr_par(tau=tau30, acq_kp=PLACED_ACQ[0], acq_ki=PLACED_ACQ[1]))
    assert block_b_ends(tau30) == (27, 36)
    words = channel_words(tau30, -1000.0, 95, window_end(tau30) + 20)
    problems = []
    for index, (word, loads) in enumerate(((27, False), (36, False), (26, True), (37, True))):
        found, models = await refined_sector(Run(dut), tau30, plain(words, [word]) + [("abort",)], SEQ + index,
                                              PLACED_ACQ)
        model = models[0]
        if (model.loaded_freq is not None) != loads or "delta" in (model.refinement or {}):
            found.append("the case does not hold")
        problems += [f"erasure in word {word}: {p}" for p in found]
    assert not problems, "\n".join(problems)


# SECTORS WITH NO ACTIVE BANK
# Such a sector runs on bank 0 with bank_miss, and bank 0 stays writable, so its tau can be
# any 32-bit value and can change while the sector runs. Its data is not used, so only its
# framing is checked, and the sector on a legal bank after it is checked in full.

NO_BANK_ACQ = (2, 8)


def no_bank_par(tau30):
    return itr_par(tau=tau30, acq_kp=NO_BANK_ACQ[0], acq_ki=NO_BANK_ACQ[1])


async def reset_banks_zero(dut, first_word=0):
    """Reset with every bank at zero. ``first_word`` is on the input in the first cycle out of reset."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_word.value = 0
    dut.fb_word.value = 0
    dut.eq_par.value = 0
    for bank in range(3):
        getattr(dut, f"itr_par{bank}").value = 0
        getattr(dut, f"det_par{bank}").value = DET_PAR.pack(data_words=16)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.in_word.value = first_word
    await FallingEdge(dut.clk)


def no_bank_word(samples=None, seq=SEQ, **ctl):
    return x_word(samples, seq=seq, bank=0, status={"bank_miss": 1}, **ctl)


async def no_bank_sector(run, words, seq, started=False, taus=None):
    """sos, then one sample word a cycle, then read gate falls. ``taus`` maps a word index to the
    tau that firmware writes into bank 0 as that word enters."""
    if not started:
        await run.step(no_bank_word(sos=1, bank_load=1, seq=seq))
    for index, smp in enumerate(words):
        if taus and index in taus:
            run.dut.itr_par0.value = no_bank_par(taus[index])
        await run.step(no_bank_word(smp, seq=seq))
    await run.step(no_bank_word(abort=1, seq=seq))


def no_bank_problems(run, seqs):
    """Each sector has one sos first and one close last, and the close carries bank_miss."""
    problems = []
    for seq in seqs:
        words = [w for w in run.words if w[1]["seq"] == seq]
        if not words:
            problems.append(f"sector {seq:#x}: no output word")
            continue
        closes = [w for w in words if w[1]["close"]]
        if not words[0][1]["sos"] or sum(w[1]["sos"] for w in words) != 1:
            problems.append(f"sector {seq:#x}: the sos word is not the single first word")
        if len(closes) != 1 or closes[0] is not words[-1]:
            problems.append(f"sector {seq:#x}: {len(closes)} close words, or a word after the close")
        elif closes[0][1]["status"]["bank_miss"] != 1:
            problems.append(f"sector {seq:#x}: close without bank_miss")
    return problems


async def bank_one_sector(dut, run, seq, tau=1.2, bank_miss=0):
    """Firmware programs bank 1 and its sector follows: bit-exact, with the load and the refinement."""
    tau30 = round(tau * TAU_ONE)
    dut.itr_par1.value = itr_par(tau=tau30, acq_kp=REFINE_ACQ[0], acq_ki=REFINE_ACQ[1])
    # the reference step trails a bank's tau by five cycles
    await run.idle(6)
    model = Itr(tau30, acq_kp=REFINE_ACQ[0], acq_ki=REFINE_ACQ[1])
    ctl = dict(bank=1, seq=seq, status={"bank_miss": bank_miss})
    await run.step(x_word(sos=1, bank_load=1, **ctl))
    for smp in channel_words(tau30, 1000.0, 110 + seq, window_end(tau30) + 20):
        model.push(smp)
        await run.step(x_word(smp, **ctl))
    model.flush()
    await run.step(x_word(abort=1, **ctl))
    await run.idle(20)
    part = Run(dut)
    part.words = [w for w in run.words if w[1]["seq"] == seq]
    problems = []
    try:
        check_stream(part, model.z, {"abort_rg": 1, "itr_overrun": 0, "bank_miss": bank_miss})
    except AssertionError as error:
        problems.append(f"bank 1 sector: {error}")
    if model.loaded_freq is None or "delta" not in (model.refinement or {}):
        problems.append("bank 1 sector: the case does not hold, the reference did not load and refine")
    return problems


async def no_bank_then_bank_one(dut, run, sectors, seq=0x40, gaps=(2, 5, 3, 4)):
    """Short sectors with no active bank, a few idle cycles apart, then a sector on bank 1."""
    for index, words in enumerate(sectors):
        await no_bank_sector(run, words, seq + index)
        await run.idle(gaps[index % len(gaps)])
    problems = await bank_one_sector(dut, run, seq + len(sectors))
    return no_bank_problems(run, range(seq, seq + len(sectors))) + problems


async def one_no_bank_sector_at(dut, tau, seed, seq):
    """One 40-word bank-miss sector with bank 0 at ``tau``, then the bank-1 sector."""
    await reset_banks_zero(dut)
    run = Run(dut)
    dut.itr_par0.value = no_bank_par(round(tau * TAU_ONE))
    await run.idle(6)
    problems = await no_bank_then_bank_one(dut, run, [channel_words(TAU_ONE, 0.0, seed, 40)], seq)
    assert not problems, "\n".join(problems)


@cocotb.test()
async def no_bank_at_reset_tau_zero(dut):
    """Bank 0 at its reset value (tau 0): four short bank-miss sectors close, and bank 1 reads exactly."""
    await reset_banks_zero(dut)
    rng = random.Random(41)
    run = Run(dut)
    sectors = [random_words(rng, length) for length in (3, 7, 12, 20)]
    problems = await no_bank_then_bank_one(dut, run, sectors)
    assert not problems, "\n".join(problems)


@cocotb.test()
async def no_bank_from_the_first_cycle_out_of_reset(dut):
    """Read gate is already high in the cycle that reset ends, with bank 0 at tau 0."""
    seq = 0x50
    await reset_banks_zero(dut, no_bank_word(sos=1, bank_load=1, seq=seq))
    rng = random.Random(42)
    run = Run(dut)
    await no_bank_sector(run, random_words(rng, 5), seq, started=True)
    await run.idle(3)
    sectors = [random_words(rng, length) for length in (4, 9, 20)]
    problems = await no_bank_then_bank_one(dut, run, sectors, seq + 1)
    assert not problems, "\n".join(no_bank_problems(run, [seq]) + problems)


@cocotb.test()
async def no_bank_after_a_reset_in_traffic(dut):
    """Reset in the middle of a bank-1 sector, then bank-miss sectors on a zeroed bank 0 from the first
    cycle out of reset, then bank 1 again."""
    tau30 = round(1.2 * TAU_ONE)
    await reset_banks_zero(dut)
    dut.itr_par1.value = itr_par(tau=tau30, acq_kp=REFINE_ACQ[0], acq_ki=REFINE_ACQ[1])
    rng = random.Random(43)
    run = Run(dut)
    await run.idle(6)
    await run.step(x_word(sos=1, bank_load=1, bank=1, seq=0x5F))
    for smp in channel_words(tau30, -1000.0, 143, 30):
        await run.step(x_word(smp, bank=1, seq=0x5F))
    dut.rst_n.value = 0
    await run.step(x_word(random_words(rng, 1)[0], bank=1, seq=0x5F))
    dut.rst_n.value = 1
    run.words = []
    sectors = [random_words(rng, length) for length in (3, 11, 16, 20)]
    problems = await no_bank_then_bank_one(dut, run, sectors, 0x60)
    assert not problems, "\n".join(problems)


@cocotb.test()
async def no_bank_tau_half(dut):
    """Bank 0 at tau 0.5: short bank-miss sectors close once with bank_miss, and bank 1 reads exactly after them."""
    await reset_banks_zero(dut)
    rng = random.Random(44)
    run = Run(dut)
    dut.itr_par0.value = no_bank_par(round(0.5 * TAU_ONE))
    await run.idle(6)
    sectors = [random_words(rng, length) for length in (3, 10, 20)]
    problems = await no_bank_then_bank_one(dut, run, sectors, 0x70)
    assert not problems, "\n".join(problems)


@cocotb.test()
async def no_bank_tau_just_below_one(dut):
    """Bank 0 at tau 0.995 with the acquisition on a 40-word preamble, long enough for block A, block B
    (words 13 to 17) and the load. The bank-1 sector after it must still be exact."""
    await one_no_bank_sector_at(dut, 0.995, 144, 0x78)


@cocotb.test()
async def no_bank_tau_changing(dut):
    """Firmware writes bank 0's tau while bank-miss sectors run: within five cycles before a start, and
    in mid-sector, between 0, values below 1.0 and legal values."""
    await reset_banks_zero(dut)
    run = Run(dut)
    preamble = channel_words(round(1.2 * TAU_ONE), 0.0, 145, 60)
    plans = (
        (3, {1: round(1.2 * TAU_ONE)}),
        (20, {0: 0, 6: round(0.5 * TAU_ONE), 13: round(1.45 * TAU_ONE)}),
        (60, {2: round(0.995 * TAU_ONE), 30: 0}),
        (12, {4: round(1.99 * TAU_ONE)}),
        (60, {40: round(1.001 * TAU_ONE)}),
    )
    for index, (length, taus) in enumerate(plans):
        await no_bank_sector(run, preamble[:length], 0x80 + index, taus=taus)
        # the next start comes within the five cycles of the reference step
        dut.itr_par0.value = no_bank_par(round((1.0 + 0.2 * index) * TAU_ONE) if index % 2 else 0)
        await run.idle(2)
    problems = await bank_one_sector(dut, run, 0x80 + len(plans))
    assert not problems, "\n".join(no_bank_problems(run, range(0x80, 0x80 + len(plans))) + problems)


@cocotb.test()
async def no_bank_tau_two_and_above(dut):
    """Bank 0 holds tau 2.0, 2.1, 2.3 and 3.5, which the register takes, on bank-miss sectors with the
    acquisition on. The acquisition reads tau modulo 2, so it places its words for 0, 0.1, 0.3 and 1.5."""
    await reset_banks_zero(dut)
    run = Run(dut)
    sectors = (
        (2.0, channel_words(TAU_ONE, 0.0, 146, 200, 8 * 200)),
        (2.1, channel_words(TAU_ONE, 0.0, 147, 30)),
        (2.3, channel_words(TAU_ONE, 0.0, 148, 60)),
        (3.5, channel_words(round(1.5 * TAU_ONE), 0.0, 149, 200, 8 * 200)),
    )
    for index, (tau, words) in enumerate(sectors):
        dut.itr_par0.value = no_bank_par(round(tau * TAU_ONE))
        await run.idle(6)
        await no_bank_sector(run, words, 0x90 + index)
        await run.idle(4)
    problems = await bank_one_sector(dut, run, 0x90 + len(sectors))
    assert not problems, "\n".join(no_bank_problems(run, range(0x90, 0x90 + len(sectors))) + problems)


@cocotb.test()
async def no_bank_ratio_words_low(dut):
    """Bank 0 at tau 2.45 puts the acquisition's ratio words at 2 to 5. The bank-1 sector after it must
    still be exact."""
    await one_no_bank_sector_at(dut, 2.45, 150, 0xA0)


@cocotb.test()
async def bank_miss_on_an_active_bank(dut):
    """A bank-miss sector on an active bank (its ID differs from the head and zone) runs on a legal,
    write-protected tau, so it is checked like any other sector, here at tau 1.2 and 1.99."""
    await reset_banks_zero(dut)
    run = Run(dut)
    problems = []
    for index, tau in enumerate((1.2, 1.99)):
        problems += await bank_one_sector(dut, run, 0xB0 + index, tau, bank_miss=1)
    assert not problems, "\n".join(problems)
