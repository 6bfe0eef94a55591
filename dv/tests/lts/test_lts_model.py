import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from swr_model.fixed import BANK, BANKS, CTL, DEC_WORD, PKG, wrap
from swr_model.lts import ESTIMATE_DELAY, LtsModel
from swr_model.lts_measure import shifted_samples

TGT_UPD = PKG["swr_tgt_upd_t"]
LTS_UPD = PKG["swr_lts_upd_t"]
SNAP_HDR = PKG["swr_snap_hdr_t"]
LTS_SNAP = PKG["swr_lts_snap_t"]
WINDOW_WORDS = 16


def lts_bank(g1, g2, est=(0,) * 8, en=1, shift=9, kernel=(0, 0, 0, 0)):
    bank = BANK.zero()
    bank["eq"]["tgt"] = [g1 & 0x3FF, g2 & 0x3FF]
    bank["lts"].update(est=[v & 0xFF for v in est], en=en, shift=shift, kernel=[k & 0x3F for k in kernel])
    return bank


class Bench:
    def __init__(self, dut, banks):
        self.dut = dut
        self.banks = banks
        self.model = LtsModel(self.banks)
        self.cycle = 0
        self.updates = []          # (cycle, bank, est) seen on lts_ddnp_est
        self.snaps = []            # (cycle, seq, bank, est) seen on the snapshot port
        self.snap_due = []         # cycles at which the model expects a snapshot
        self.faults = []
        self.window_words = 0
        self.settle = 0            # idle cycles after a window end or load, zero for back-to-back

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
        dut.rst_n.value = 0
        dut.eq_det_ctl.value = 0
        dut.det_dec_word.value = 0
        dut.eq_lts_tgt.value = 0
        dut.cfg_banks.value = BANKS.pack(self.banks)
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def set_bank(self, index, bank):
        self.banks[index] = bank
        self.dut.cfg_banks.value = BANKS.pack(self.banks)

    # ONE CYCLE
    # Inputs are driven at the falling edge and taken at the next rising edge.

    async def tick(self, ctl=None, word=None, target=None):
        dut, cycle = self.dut, self.cycle
        dut.eq_det_ctl.value = CTL.pack(ctl) if ctl else 0
        dut.eq_lts_tgt.value = TGT_UPD.pack(target) if target else 0
        if word:
            dut.det_dec_word.value = DEC_WORD.pack(dict(word, ctl=CTL.pack(word["ctl"])))
        else:
            dut.det_dec_word.value = 0
        if ctl:
            self.model.ctl(cycle, ctl)
        if target:
            self.model.target(cycle, target)
        if word:
            self.model.decision(cycle, word)
            control = word["ctl"]
            if control.get("close") and control.get("snap_en"):
                self.snap_due.append(cycle + ESTIMATE_DELAY)
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.sample()

    def sample(self):
        dut, cycle = self.dut, self.cycle
        if not int(dut.rst_n.value):
            return
        update = LTS_UPD.unpack(int(dut.lts_ddnp_est.value))
        if update["valid"]:
            self.updates.append((cycle, update["bank"], [wrap(v, 8) for v in update["est"]]))
        header = SNAP_HDR.unpack(int(dut.lts_cfg_snap_hdr.value))
        if header["valid"]:
            snap = LTS_SNAP.unpack(int(dut.lts_cfg_snap.value))
            self.snaps.append((cycle, header["seq"], header["bank"], [wrap(v, 8) for v in snap["est"]]))

        # the register view holds the last reported update
        reported = [u for u in self.model.updates if u.cycle <= cycle]
        held = LTS_UPD.unpack(int(dut.lts_cfg_est.value))
        seen = (held["valid"], held["bank"], [wrap(v, 8) for v in held["est"]])
        want = (1, reported[-1].bank, reported[-1].est) if reported else (0, 0, [0] * 8)
        if seen != want and len(self.faults) < 5:
            self.faults.append(f"cycle {cycle}: lts_cfg_est {seen}, expected {want}")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    # STREAM

    async def load_target(self, bank):
        await self.tick(ctl={"valid": 1, "bank_load": 1, "bank": bank})

    async def sector(self, rng, bank, words, shifts, seq, load=False, snap_en=1, noise=1.0, bubble=0.0,
                     zero_llr=0.02, empty=0.0, close_on_data=None, target_updates=(), ctl_lead=2):
        """One sector of decision words; target_updates holds (data word, g1, g2) for this bank."""
        load_ctl = {"valid": 1, "bank_load": 1, "bank": bank} if load else None
        if load_ctl and ctl_lead:
            await self.tick(ctl=load_ctl)
            await self.idle(ctl_lead - 1)
            load_ctl = None
        if close_on_data is None:
            close_on_data = rng.random() < 0.5
        g1, g2 = (wrap(v, 10) for v in self.model.targets[bank])
        bits = [rng.randint(0, 1) for _ in range(8 * words)]
        samples = shifted_samples(bits, g1, g2, shifts, noise, rng)
        llrs = [0 if rng.random() < zero_llr else rng.choice((-1, 1)) * rng.randint(1, 31) for _ in bits]
        updates = {index: (u1, u2) for index, u1, u2 in target_updates}
        base = {"valid": 1, "bank": bank, "seq": seq, "snap_en": snap_en}

        for index in range(words):
            while rng.random() < bubble:
                await self.tick()
            if index and rng.random() < empty:
                await self.word(dict(base, empty=1))
            ctl = dict(base)
            if index == 0:
                ctl.update(sos=1, bank_load=int(load))
            if close_on_data and index == words - 1:
                ctl["close"] = 1
            lanes = slice(8 * index, 8 * index + 8)
            target = None
            if index in updates:
                u1, u2 = updates[index]
                target = {"valid": 1, "bank": bank, "tgt": [u1 & 0x3FF, u2 & 0x3FF]}
            await self.word(ctl, bits[lanes], llrs[lanes], samples[lanes], target, load_ctl if index == 0 else None)
        if not close_on_data:
            await self.word(dict(base, close=1, empty=1))

    async def word(self, ctl, bits=(0,) * 8, llrs=(0,) * 8, samples=(0,) * 8, target=None, eq_ctl=None):
        data = not ctl.get("empty")
        word = {"ctl": ctl, "hard": sum(b << i for i, b in enumerate(bits)),
                "llr": [v & 0x3F for v in llrs], "y": [v & 0xFF for v in samples]}
        if data:
            self.window_words += 1
        ends = ctl.get("close") or self.window_words == WINDOW_WORDS
        await self.tick(ctl=eq_ctl, word=word, target=target)
        if ends:
            self.window_words = 0
        if (ends or ctl.get("bank_load")) and self.settle:
            await self.idle(self.settle)

    # CHECK

    def compare(self):
        want = [(u.cycle, u.bank, u.est) for u in self.model.updates]
        first = next((i for i, (a, b) in enumerate(zip(self.updates, want)) if a != b), None)
        assert self.updates == want, \
            f"{len(self.updates)} updates seen, {len(want)} expected, first difference at {first}: " \
            f"seen {self.updates[first] if first is not None else None}, " \
            f"expected {want[first] if first is not None else None}"
        want_snaps = [(cycle, seq, bank, est) for cycle, (seq, bank, est) in zip(self.snap_due, self.model.snaps)]
        assert self.snaps == want_snaps, f"snapshots seen {self.snaps}, expected {want_snaps}"
        assert not self.faults, "\n".join(self.faults)


def three_banks():
    return [lts_bank(205, 51, (0,) * 8, en=1, shift=9),
            lts_bank(180, 70, (6, -3, 2, 9, -5, 3, -1, -7), en=1, shift=8),
            lts_bank(230, 20, (-4, 1, 0, 3, 2, -1, 5, -2), en=1, shift=10)]


SHIFTS = ((20, 0, -10, 25, -15, 0, 10, -25), (12, 6, -8, 30, -18, -4, 4, -30), (-20, 3, 15, -10, 10, -3, -5, 20))


def kernel_banks():
    return [lts_bank(205, 51, (0,) * 8, en=1, shift=11, kernel=(-4, 6, 10, -5)),
            lts_bank(180, 70, (6, -3, 2, 9, -5, 3, -1, -7), en=1, shift=15, kernel=(31, -32, 31, -32)),
            lts_bank(230, 20, (-4, 1, 0, 3, 2, -1, 5, -2), en=1, shift=8, kernel=(-32, 31, -1, 1))]


async def run_stream(dut, seed, settle, bubble, sectors, banks=None):
    rng = random.Random(seed)
    bench = Bench(dut, banks or three_banks())
    bench.settle = settle
    await bench.start()
    for bank in range(3):
        await bench.load_target(bank)

    previous = None
    for seq in range(sectors):
        bank = rng.choice((0, 0, 1, 2)) if seq else 0
        words = rng.randint(12, 70)
        updates = []
        if rng.random() < 0.4:
            g1, g2 = (wrap(v, 10) for v in bench.model.targets[bank])
            updates.append((rng.randint(2, words - 1), g1 + rng.randint(-6, 6), g2 + rng.randint(-4, 4)))
        await bench.sector(rng, bank, words, SHIFTS[bank], seq & 0xFF, load=bank != previous,
                           snap_en=int(rng.random() < 0.7), noise=1.5, bubble=bubble, empty=0.02,
                           target_updates=updates)
        previous = bank
        if rng.random() < 0.3:
            await bench.idle(rng.randint(1, 12))
    await bench.idle(2 * ESTIMATE_DELAY)
    return bench


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_settled_stream_bit_exact(dut):
    """Random sectors on three banks with nine idle cycles after every window end and load."""
    bench = await run_stream(dut, 31, ESTIMATE_DELAY, 0.1, 14)
    bench.compare()
    dut._log.info(f"{len(bench.updates)} updates and {len(bench.snaps)} snapshots agree with the model")
    assert len(bench.updates) >= 40 and len(bench.snaps) >= 5


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_back_to_back_stream_bit_exact(dut):
    """The same kind of stream with no idle cycles kept, so words meet updates in flight."""
    bench = await run_stream(dut, 32, 0, 0.15, 16)
    bench.compare()
    dut._log.info(f"{len(bench.updates)} updates and {len(bench.snaps)} snapshots agree with the model")
    assert len(bench.updates) >= 40 and len(bench.snaps) >= 5


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_disabled_bank_and_held_view(dut):
    """A bank with the loop off reports nothing and snapshots its loaded estimates; the view keeps the last report."""
    rng = random.Random(33)
    banks = three_banks()
    banks[1] = lts_bank(180, 70, (1, 2, 3, 4, -5, -6, -7, -8), en=0, shift=8)
    bench = Bench(dut, banks)
    await bench.start()
    for bank in range(3):
        await bench.load_target(bank)
    await bench.sector(rng, 0, 40, SHIFTS[0], 1, load=True)
    await bench.sector(rng, 1, 40, SHIFTS[1], 2, load=True, snap_en=1)
    await bench.sector(rng, 1, 3, SHIFTS[1], 3, snap_en=1)
    await bench.idle(2 * ESTIMATE_DELAY)
    bench.compare()
    assert all(bank != 1 for _, bank, _ in bench.updates), "a bank with the loop off reported"
    assert [s[3] for s in bench.snaps[-2:]] == [[1, 2, 3, 4, -5, -6, -7, -8]] * 2


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_mid_traffic_then_load(dut):
    """Reset inside a window, then a load word in the first cycle after the reset."""
    rng = random.Random(34)
    bench = Bench(dut, three_banks())
    await bench.start()
    for bank in range(3):
        await bench.load_target(bank)
    await bench.sector(rng, 1, 30, SHIFTS[1], 5, load=True)

    # part of the next sector, stopped inside its second window
    bits = [rng.randint(0, 1) for _ in range(8 * 21)]
    samples = shifted_samples(bits, 180, 70, SHIFTS[1], 1.0, rng)
    for index in range(21):
        ctl = {"valid": 1, "bank": 1, "seq": 6, "snap_en": 1, "sos": int(index == 0)}
        lanes = slice(8 * index, 8 * index + 8)
        await bench.word(ctl, bits[lanes], [9] * 8, samples[lanes])
    landed = [(u.cycle, u.bank, u.est) for u in bench.model.updates if u.cycle <= bench.cycle]
    assert bench.updates == landed, f"updates before the reset: seen {bench.updates}, expected {landed}"

    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    held = LTS_UPD.unpack(int(dut.lts_cfg_est.value))
    assert held["valid"] == 0 and held["est"] == [0] * 8, f"lts_cfg_est after reset {held}"

    # the target registers survive the reset, the rest starts over
    targets = list(bench.model.targets)
    bench.model = LtsModel(bench.banks)
    bench.model.targets = targets
    bench.updates, bench.snaps, bench.snap_due, bench.window_words = [], [], [], 0
    bench.cycle += 2
    await bench.sector(rng, 2, 45, SHIFTS[2], 7, load=True, snap_en=1, close_on_data=True, ctl_lead=0)
    await bench.sector(rng, 0, 20, SHIFTS[0], 8, load=True, snap_en=1)
    await bench.idle(2 * ESTIMATE_DELAY)
    bench.compare()
    assert len(bench.updates) >= 5 and len(bench.snaps) == 2


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_integrator_follows_shift_model(dut):
    """Three 120-word sectors with the loop's own shift model; estimates move toward the shifts, model exact."""
    rng = random.Random(35)
    bench = Bench(dut, [lts_bank(205, 51, (0,) * 8, en=1, shift=8), lts_bank(0, 0), lts_bank(0, 0)])
    await bench.start()
    await bench.load_target(0)
    shifts = (30, 10, -15, 38, -20, -10, 15, -26)
    first_error = None
    for seq in range(3):
        await bench.sector(rng, 0, 120, shifts, seq, load=seq == 0, noise=1.0, bubble=0.05)
        run2 = (shifts[1] + shifts[5]) / 2
        error = max(abs(e - (s - run2)) for e, s in zip(bench.updates[-1][2], shifts))
        first_error = error if first_error is None else first_error
    await bench.idle(2 * ESTIMATE_DELAY)
    bench.compare()
    final = bench.updates[-1][2]
    dut._log.info(f"estimates {final}, worst class {error} LSB off after three sectors")
    assert abs(final[1] + final[5]) <= 1, "run-2 mean left zero"
    assert error < first_error, "the estimates did not move toward the injected shifts"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_saturation_bit_exact(dut):
    """Estimates loaded at the limits and a step of one per unit of gradient drive the accumulators into saturation."""
    rng = random.Random(36)
    banks = [lts_bank(205, 51, (127, -128, 127, -128, 127, -128, 127, -128), en=1, shift=0),
             lts_bank(-300, 200, (-128, 127, -128, 127, -128, 127, -128, 127), en=1, shift=1),
             lts_bank(511, -512, (0,) * 8, en=1, shift=15)]
    bench = Bench(dut, banks)
    await bench.start()
    for bank in range(3):
        await bench.load_target(bank)
    for seq, bank in enumerate((0, 1, 2, 0)):
        await bench.sector(rng, bank, 40, [rng.randint(-60, 60) for _ in range(8)], seq, load=True, noise=30.0,
                           bubble=0.05)
    await bench.idle(2 * ESTIMATE_DELAY)
    bench.compare()
    extremes = sum(v in (127, -128) for _, _, est in bench.updates for v in est)
    dut._log.info(f"{len(bench.updates)} updates, {extremes} estimates at a limit")
    assert extremes >= 20, "the accumulators never reached a limit"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_kernel_settled_stream_bit_exact(dut):
    """Kernel corrections at and near both ends of their field, nine idle cycles after window ends and loads."""
    bench = await run_stream(dut, 37, ESTIMATE_DELAY, 0.1, 12, kernel_banks())
    bench.compare()
    dut._log.info(f"{len(bench.updates)} updates and {len(bench.snaps)} snapshots agree with the model")
    assert len(bench.updates) >= 30 and len(bench.snaps) >= 4


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_kernel_back_to_back_bit_exact(dut):
    """The kernel table follows every change of the estimates in use when words meet updates in flight."""
    bench = await run_stream(dut, 38, 0, 0.0, 14, kernel_banks())
    bench.compare()
    dut._log.info(f"{len(bench.updates)} updates and {len(bench.snaps)} snapshots agree with the model")
    assert len(bench.updates) >= 30 and len(bench.snaps) >= 4
