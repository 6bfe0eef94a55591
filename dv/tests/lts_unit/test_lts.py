import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from lts_ref import LtsRef, expected_levels, kernel_terms
from swr_model.fixed import BANK, BANKS, CTL, DEC_WORD, PKG, wrap

TGT_UPD = PKG["swr_tgt_upd_t"]
LTS_UPD = PKG["swr_lts_upd_t"]
SNAP_HDR = PKG["swr_snap_hdr_t"]
LTS_SNAP = PKG["swr_lts_snap_t"]
SETTLE = 12   # idle cycles after a word that ends a window or loads a bank


def make_bank(g1, g2, est, en=1, shift=8, kernel=(0, 0, 0, 0)):
    bank = BANK.zero()
    bank["lts"]["kernel"] = [k & 0x3F for k in kernel]
    bank["eq"]["tgt"] = [g1 & 0x3FF, g2 & 0x3FF]
    bank["lts"]["est"] = [v & 0xFF for v in est]
    bank["lts"]["en"] = en
    bank["lts"]["shift"] = shift
    return bank


def bank_par(bank):
    return (bank["lts"]["en"], bank["lts"]["shift"], [wrap(v, 8) for v in bank["lts"]["est"]],
            [wrap(k, 6) for k in bank["lts"]["kernel"]])


def signed_est(values):
    return [wrap(v, 8) for v in values]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.banks = [BANK.zero() for _ in range(3)]
        self.ref = LtsRef()
        self.reports = []
        self.snaps = []
        self.held = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.eq_det_ctl.value = 0
        self.dut.dec_word.value = 0
        self.dut.tgt_upd.value = 0
        self.dut.cfg_banks.value = BANKS.pack(self.banks)
        await ClockCycles(self.dut.clk, 3)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def set_bank(self, index, bank):
        self.banks[index] = bank
        self.dut.cfg_banks.value = BANKS.pack(self.banks)

    async def tick(self, ctl=None, dec=None, tgt=None):
        self.dut.eq_det_ctl.value = CTL.pack(ctl) if ctl else 0
        self.dut.dec_word.value = DEC_WORD.pack(dec) if dec else 0
        self.dut.tgt_upd.value = TGT_UPD.pack(tgt) if tgt else 0
        await FallingEdge(self.dut.clk)
        self.collect()

    def collect(self):
        update = LTS_UPD.unpack(int(self.dut.est_upd.value))
        if update["valid"]:
            self.reports.append((update["bank"], signed_est(update["est"])))
        header = SNAP_HDR.unpack(int(self.dut.snap_hdr.value))
        if header["valid"]:
            snap = LTS_SNAP.unpack(int(self.dut.snap.value))
            self.snaps.append((header["seq"], header["bank"], signed_est(snap["est"])))
        held = LTS_UPD.unpack(int(self.dut.cfg_est.value))
        if held["valid"]:
            self.held = (held["bank"], signed_est(held["est"]))

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def load_targets(self, bank):
        g1, g2 = (wrap(v, 10) for v in self.banks[bank]["eq"]["tgt"])
        self.ref.ctl_load(bank, g1, g2)
        await self.tick(ctl={"valid": 1, "sos": 1, "bank_load": 1, "bank": bank})

    async def target_update(self, bank, g1, g2):
        self.ref.target_update(bank, g1, g2)
        await self.tick(tgt={"valid": 1, "bank": bank, "tgt": [g1 & 0x3FF, g2 & 0x3FF]})

    async def word(self, ctl, bits=(0,) * 8, llr=(0,) * 8, y=(0,) * 8):
        full = dict(ctl)
        full.setdefault("valid", 1)
        bank = full.get("bank", 0)
        self.ref.word(full, list(bits), list(llr), list(y), bank_par(self.banks[bank]))
        dec = {"ctl": CTL.pack(full), "hard": sum(b << i for i, b in enumerate(bits)),
               "llr": [v & 0x3F for v in llr], "y": [v & 0xFF for v in y]}
        await self.tick(dec=dec)

    def compare(self):
        for index, (seen, wanted) in enumerate(zip(self.reports, self.ref.reports)):
            if seen != wanted:
                cocotb.log.error(f"report {index}: seen {seen}, expected {wanted}")
                break
        assert self.reports == self.ref.reports, \
            f"reports differ: first seen {self.reports[:2]}, expected {self.ref.reports[:2]}, " \
            f"{len(self.reports)} seen, {len(self.ref.reports)} expected"
        assert self.snaps == self.ref.snaps, f"snapshots differ: seen {self.snaps}, expected {self.ref.snaps}"


def channel(rng, bits, history, g1, g2, shifts, noise, kernel=(0, 0, 0, 0)):
    """Equalized samples of bits with per-class shifts (1/256 T), in 1/16 target units."""
    stream = [*history, *bits, 0, 0]
    levels = expected_levels(stream, shifts, 5, len(stream) - 2)
    correction = kernel_terms(stream, [[4 * k * e for e in shifts] for k in kernel], 5, len(stream) - 3)
    samples = []
    for j in range(len(history), len(history) + len(bits)):
        x = 256 * levels[j] + g1 * levels[j - 1] + g2 * levels[j - 2] - correction[j]
        samples.append(max(-128, min(127, round(x / 4096 + rng.gauss(0, noise)))))
    return samples


async def run_sector(bench, rng, bank, words, g1, g2, shifts, load=False, seq=0, snap_en=0, noise=1.0,
                     zero_llr=0.0, close_on_data=False, kernel=(0, 0, 0, 0), bits=None):
    history = [rng.randint(0, 1) for _ in range(8)]
    bits = bits or [rng.randint(0, 1) for _ in range(8 * words)]
    y = channel(rng, bits, history, g1, g2, shifts, noise, kernel)
    llr = [0 if rng.random() < zero_llr else rng.randint(1, 31) for _ in bits]
    for w in range(words):
        ctl = {"bank": bank, "seq": seq, "snap_en": snap_en}
        if w == 0:
            ctl["sos"] = 1
            ctl["bank_load"] = int(load)
        last = w == words - 1
        if last and close_on_data:
            ctl["close"] = 1
        lanes = slice(8 * w, 8 * w + 8)
        await bench.word(ctl, bits[lanes], llr[lanes], y[lanes])
        if (w == 0 and load) or w % 16 == 15 or (last and close_on_data):
            await bench.idle(SETTLE)
    if not close_on_data:
        await bench.word({"bank": bank, "seq": seq, "snap_en": snap_en, "close": 1, "empty": 1})
        await bench.idle(SETTLE)


@cocotb.test()
async def reports_match_reference(dut):
    """Every report and snapshot equals the reference, over three sectors with shifts."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 200, 48
    bench.set_bank(1, make_bank(g1, g2, [0] * 8, en=1, shift=9))
    await bench.load_targets(1)
    shifts = [20, 0, -10, 25, -15, 0, 10, -25]
    for sector in range(3):
        await run_sector(bench, rng, 1, 80, g1, g2, shifts, load=sector == 0, seq=sector, snap_en=1)
    bench.compare()
    assert len(bench.reports) >= 15
    assert bench.held == bench.ref.reports[-1]

    # estimates relative to the run-2 mean move toward the injected shifts
    final = bench.reports[-1][1]
    run2 = (shifts[1] + shifts[5]) / 2
    cocotb.log.info(f"final estimates {final}, injected relative {[s - run2 for s in shifts]}")
    assert abs(final[1] + final[5]) <= 1


@cocotb.test()
async def zero_llr_and_close_on_data(dut):
    """Bits with LLR zero are skipped, and a close on a data word ends the last window."""
    rng = random.Random(12)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 180, 30
    bench.set_bank(0, make_bank(g1, g2, [5, -3, 8, 0, -6, 3, 2, 1], en=1, shift=8))
    await bench.load_targets(0)
    shifts = [10, 5, 0, 20, -10, -5, 0, 15]
    await run_sector(bench, rng, 0, 40, g1, g2, shifts, load=True, seq=3, snap_en=1, zero_llr=0.05,
                     close_on_data=True)
    await run_sector(bench, rng, 0, 21, g1, g2, shifts, seq=4, snap_en=0, close_on_data=True)
    bench.compare()


@cocotb.test()
async def banks_and_target_updates(dut):
    """A bank switch loads the estimates and target of the new bank, tagged updates follow."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    bench.set_bank(0, make_bank(200, 48, [0] * 8, en=1, shift=8))
    bench.set_bank(2, make_bank(150, 80, [10, -4, 3, 7, -2, 4, 0, -9], en=1, shift=10))
    bench.set_bank(1, make_bank(220, 20, [1, 2, 3, 4, 5, 6, 7, 8], en=0, shift=8))
    for bank in range(3):
        await bench.load_targets(bank)
    shifts = [15, 0, 0, 10, -15, 0, 0, -10]
    await run_sector(bench, rng, 0, 34, 200, 48, shifts, load=True, seq=0, snap_en=1)
    await bench.target_update(0, 190, 56)
    await bench.target_update(2, 160, 70)
    await run_sector(bench, rng, 0, 34, 190, 56, shifts, seq=1, snap_en=1)
    await run_sector(bench, rng, 2, 34, 160, 70, shifts, load=True, seq=2, snap_en=1)
    await run_sector(bench, rng, 1, 20, 220, 20, shifts, load=True, seq=3, snap_en=1)
    await bench.word({"bank": 2, "seq": 4, "snap_en": 1, "close": 1, "empty": 1, "sos": 1, "bank_load": 1})
    await bench.idle(SETTLE)
    bench.compare()
    assert [bank for bank, _ in bench.reports].count(2) >= 3
    assert all(bank != 1 for bank, _ in bench.reports), "a bank with the loop disabled reported"
    assert bench.snaps[3][2] == [1, 2, 3, 4, 5, 6, 7, 8]
    assert bench.held == bench.ref.reports[-1], "the register view left the last report"


@cocotb.test()
async def tracks_shifts_over_three_sectors(dut):
    """The integrator brings shifts of up to 0.15 T within 0.02 T over three 40,960-bit sectors of its own shift model.

    The samples come from the loop's own shift model (levels next to a transition
    moved by the shift, then the target) with white noise of 0.3 target units, so
    this checks the integrator and its gain, not how well that model fits a real
    head.
    """
    rng = random.Random(14)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 200, 48
    bench.set_bank(0, make_bank(g1, g2, [0] * 8, en=1, shift=11))
    await bench.load_targets(0)
    shifts = [30, 10, -15, 38, -20, -10, 15, -26]
    for sector in range(3):
        await run_sector(bench, rng, 0, 5120, g1, g2, shifts, load=sector == 0, seq=sector, snap_en=1,
                         noise=4.8)
    bench.compare()
    run2 = (shifts[1] + shifts[5]) / 2
    final = bench.snaps[-1][2]
    error = [abs(e - (s - run2)) / 256 for e, s in zip(final, shifts)]
    cocotb.log.info(f"final estimates {final}, errors in T {[round(e, 4) for e in error]}")
    assert max(error) <= 0.02, f"worst class is {max(error):.4f} T off"


@cocotb.test()
async def odd_run2_steps_alternate(dut):
    """Odd run-2 step sums round down and up in turn, and large errors saturate the step."""
    rng = random.Random(15)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 201, 47
    bench.set_bank(2, make_bank(g1, g2, [3, -2, 0, 5, -1, 2, 0, -4], en=1, shift=14))
    await bench.load_targets(2)
    shifts = [20, 5, -10, 25, -15, -5, 10, -20]
    await run_sector(bench, rng, 2, 96, g1, g2, shifts, load=True, seq=1, snap_en=1)
    assert bench.ref.odd_updates >= 2, "no odd run-2 sum in the stimulus"

    bench.set_bank(0, make_bank(g1, g2, [127, -128, 127, -128, 127, -128, 127, -128], en=1, shift=0))
    await bench.load_targets(0)
    await run_sector(bench, rng, 0, 40, g1, g2, [0] * 8, load=True, seq=2, snap_en=1, noise=40.0)
    bench.compare()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in the middle of a sector, then a sector whose load word comes in the first cycle after it."""
    rng = random.Random(16)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 190, 40
    bench.set_bank(1, make_bank(g1, g2, [4, -2, 1, 6, -3, 2, 0, -5], en=1, shift=9))
    await bench.load_targets(1)
    shifts = [12, 3, -6, 20, -12, -3, 6, -18]
    for w in range(37):
        bits = [rng.randint(0, 1) for _ in range(8)]
        await bench.tick(dec={"ctl": CTL.pack(valid=1, bank=1, sos=int(w == 0), bank_load=int(w == 0)),
                              "hard": sum(b << i for i, b in enumerate(bits)),
                              "llr": [rng.randint(1, 31) for _ in range(8)],
                              "y": [rng.randint(-60, 60) & 0xFF for _ in range(8)]})
    dut.rst_n.value = 0
    await bench.tick()
    await bench.tick()
    dut.rst_n.value = 1
    assert int(dut.cfg_est.value) == 0, "the register view is not cleared by reset"

    bench.ref = LtsRef()
    bench.reports, bench.snaps = [], []
    bench.ref.ctl_load(1, g1, g2)
    await run_sector(bench, rng, 1, 40, g1, g2, shifts, load=True, seq=7, snap_en=1)
    bench.compare()
    assert len(bench.reports) == 3


# KERNEL CORRECTION AND STEP RANGE


@cocotb.test()
async def kernel_correction_matches_reference(dut):
    """Banks with kernel corrections up to both ends of the field, on samples that carry the same kernel."""
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.start()
    kernels = ((-4, 6, 10, -5), (31, -32, 31, -32), (-32, 31, -32, 31))
    targets = ((208, 48), (180, 70), (230, 20))
    for bank, (kernel, (g1, g2)) in enumerate(zip(kernels, targets)):
        bench.set_bank(bank, make_bank(g1, g2, [6, -3, 2, 9, -5, 3, -1, -7], en=1, shift=8, kernel=kernel))
        await bench.load_targets(bank)
    shifts = [24, 4, -12, 30, -18, -4, 10, -22]
    for seq, bank in enumerate((0, 0, 1, 2, 0)):
        g1, g2 = targets[bank]
        await run_sector(bench, rng, bank, 48, g1, g2, shifts, load=seq == 0 or bank != 0 or seq == 4, seq=seq,
                         snap_en=1, noise=1.5, zero_llr=0.02, kernel=kernels[bank])
    bench.compare()
    assert len(bench.reports) >= 15 and len(bench.snaps) == 5


@cocotb.test()
async def kernel_tracks_its_own_channel(dut):
    """With the channel's kernel loaded the estimates settle on the injected shifts relative to run 2."""
    rng = random.Random(18)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 208, 48
    kernel = (-4, 6, 10, -5)
    bench.set_bank(0, make_bank(g1, g2, [0] * 8, en=1, shift=9, kernel=kernel))
    await bench.load_targets(0)
    shifts = [30, 10, -15, 38, -20, -10, 15, -26]
    for sector in range(3):
        await run_sector(bench, rng, 0, 400, g1, g2, shifts, load=sector == 0, seq=sector, snap_en=1, noise=1.0,
                         kernel=kernel)
    bench.compare()
    run2 = (shifts[1] + shifts[5]) / 2
    final = bench.snaps[-1][2]
    error = [abs(e - (s - run2)) for e, s in zip(final, shifts)]
    cocotb.log.info(f"final estimates {final}, errors in LSB {error}")
    assert max(error) <= 4, f"worst class is {max(error)} LSB off"


@cocotb.test()
async def step_shift_range_ends(dut):
    """SHIFT 11 and 15, the ends of the stable range, and 10 and 0 below it, which the unit takes as given."""
    rng = random.Random(19)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 200, 48
    shifts = [20, 0, -10, 25, -15, 0, 10, -25]
    for seq, shift in enumerate((11, 15, 10, 0)):
        bank = seq % 3
        bench.set_bank(bank, make_bank(g1, g2, [3, -2, 0, 5, -1, 2, 0, -4], en=1, shift=shift, kernel=(2, -3, 5, -1)))
        await bench.load_targets(bank)
        await run_sector(bench, rng, bank, 40, g1, g2, shifts, load=True, seq=seq, snap_en=1, noise=6.0)
    bench.compare()
    moved = [max(abs(a - b) for a, b in zip(bench.reports[3 * n + 2][1], bench.reports[3 * n][1])) for n in range(4)]
    cocotb.log.info(f"largest move over a sector at SHIFT 11, 15, 10 and 0: {moved}")
    assert len(bench.reports) == 12 and moved[3] > moved[2] >= moved[0] >= moved[1]


@cocotb.test()
async def dense_data_at_the_clamp(dut):
    """Alternating data, the densest run-1 pattern: SHIFT 11 settles, SHIFT 9 swings between the limits.

    With g1, g2 = 265, 104 the kernel sum H is about 4.9, so the rise-minus-fall mode
    needs 2^SHIFT above 32 H^2 (about 770) and the register's floor of 11 keeps it.
    """
    rng = random.Random(20)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 265, 104
    kernel = (0, 4, 0, 0)
    shifts = [20, 0, 0, 0, -20, 0, 0, 0]
    alternating = [index & 1 for index in range(8 * 200)]
    finals = {}
    for seq, shift in enumerate((11, 9)):
        bench.set_bank(seq, make_bank(g1, g2, [0] * 8, en=1, shift=shift, kernel=kernel))
        await bench.load_targets(seq)
        await run_sector(bench, rng, seq, 200, g1, g2, shifts, load=True, seq=seq, snap_en=1, kernel=kernel,
                         bits=alternating)
        finals[shift] = [est for bank, est in bench.reports if bank == seq][-5:-1]
    bench.compare()
    cocotb.log.info(f"estimates of the last full windows: {finals}")
    assert all(abs(est[0] - 20) <= 2 and abs(est[4] + 20) <= 2 for est in finals[11])
    assert all(est[0] in (-128, 127) for est in finals[9]), "SHIFT 9 did not diverge on alternating data"
