import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from fe_ref import Cycle, FeParams, fe_model
from swr_model import fe as fe_model_pkg
from swr_model.fixed import BANK, CTL, FB_WORD, PKG, SECTOR, floor_shift, pack_lanes, unpack_lanes

FE_PAR = PKG["swr_fe_par_t"]
SNAP_HDR = PKG["swr_snap_hdr_t"]
FE_SNAP = PKG["swr_fe_snap_t"]
LANES = 8


# DRIVER


def pack_par(par):
    return FE_PAR.pack(base_en=par.base_en, gain_en=par.gain_en, base_shift=par.base_shift,
                       gain_shift=par.gain_shift, asym_alpha=par.asym_alpha,
                       base_init=par.base_init, gain_init=par.gain_init,
                       base_shift_data=par.base_shift_data, gain_shift_data=par.gain_shift_data)


def pack_fb(fb):
    if fb is None:
        return 0
    return FB_WORD.pack(ctl=CTL.pack(fb["ctl"]), ahat=fb["ahat"], y=[0] * LANES, err=list(fb["err"]))


def drive(dut, inp):
    dut.adc_valid.value = inp.adc_valid
    dut.adc_data.value = pack_lanes(inp.adc, 6)
    dut.read_gate.value = inp.read_gate
    dut.servo_gate.value = inp.servo_gate
    dut.sector.value = SECTOR.pack(start=inp.start, bank=inp.bank, bank_load=inp.bank_load,
                                   bank_miss=inp.bank_miss, seq=inp.seq, snap_en=inp.snap_en)
    dut.tad_erase.value = inp.erase
    dut.fb_word.value = pack_fb(inp.fb)


async def reset(dut, params):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    drive(dut, Cycle())
    dut.fe_par0.value = pack_par(params[0])
    dut.fe_par1.value = pack_par(params[1])
    dut.fe_par2.value = pack_par(params[2])
    for name in ("eq_par0", "eq_par1", "eq_par2", "lts_par0", "lts_par1", "lts_par2", "eq_in", "eq_lts"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run(dut, cycles):
    """Drive one Cycle per clock from the falling edge after reset and collect the outputs."""
    words, snaps = [], []
    for t, inp in enumerate(cycles + [Cycle()]):
        ctl = CTL.unpack(int(dut.out_ctl.value))
        if ctl["valid"]:
            words.append((t, ctl, tuple(unpack_lanes(int(dut.out_smp.value), 8, LANES))))
        hdr = SNAP_HDR.unpack(int(dut.snap_hdr.value))
        if hdr["valid"]:
            snap = FE_SNAP.unpack(int(dut.snap.value))
            snaps.append((t, hdr["seq"], hdr["bank"], snap["base"], snap["gain"]))
        if t < len(cycles):
            drive(dut, inp)
        await FallingEdge(dut.clk)
    return words, snaps


def compare(seen, expected, what):
    assert len(seen) == len(expected), f"{what}: {len(seen)} seen, {len(expected)} expected"
    for got, want in zip(seen, expected):
        assert got == want, f"{what}: seen {got}, expected {want}"


async def check(dut, cycles, params):
    words, snaps = await run(dut, cycles)
    model = fe_model(cycles, params)
    compare(words, [w for w in model.words if w[0] <= len(cycles)], "words")
    compare(snaps, [s for s in model.snaps if s[0] <= len(cycles)], "snapshots")
    return words, snaps, model


def package_model(cycles, params):
    """The same run through the reference model package, for a second opinion."""
    banks = []
    for par in params:
        bank = BANK.zero()
        bank["fe"].update(base_en=par.base_en, gain_en=par.gain_en, base_shift=par.base_shift,
                          gain_shift=par.gain_shift, asym_alpha=par.asym_alpha,
                          base_init=par.base_init, gain_init=par.gain_init,
                          base_shift_data=par.base_shift_data, gain_shift_data=par.gain_shift_data)
        banks.append(bank)
    model = fe_model_pkg.FrontEnd(banks)
    words = []
    for t, inp in enumerate(cycles):
        if inp.fb is not None:
            model.feedback(t, dict(inp.fb, y=[0] * LANES))
        sector = dict(start=inp.start, bank=inp.bank, bank_load=inp.bank_load,
                      bank_miss=inp.bank_miss, seq=inp.seq, snap_en=inp.snap_en)
        erase = cycles[t + 4].erase if t + 4 < len(cycles) else 0
        word = model.cycle(t, inp.adc_valid, list(inp.adc), inp.read_gate, inp.servo_gate, sector, erase)
        if word is not None and t + 5 <= len(cycles):
            words.append((t + 5, word[0], tuple(word[1])))
    snaps = [(s["cycle"], s["seq"], s["bank"], s["base"], s["gain"]) for s in model.snapshots
             if s["cycle"] <= len(cycles)]
    return words, snaps


# STIMULUS


class Formatter:
    """Gates and the commit controller's start decision, one cycle at a time."""

    def __init__(self, rng, params):
        self.rng = rng
        self.params = params
        self.read_gate = 0
        self.armed = 0
        self.seq = 0
        self.last_bank = None
        self.sector = None
        self.previous = None

    def cycle(self, read_gate, servo_gate, adc_valid, adc, fb=None, erase=0, bank=None, snap_en=None):
        inp = Cycle(adc_valid=adc_valid, adc=adc, read_gate=read_gate, servo_gate=servo_gate,
                    erase=erase, fb=fb)
        if read_gate and not self.read_gate:
            self.armed = 1
        if not read_gate:
            self.armed = 0
        self.read_gate = read_gate
        if self.armed and read_gate and not servo_gate:
            self.armed = 0
            bank = self.rng.randrange(3) if bank is None else bank
            inp.start = 1
            inp.bank = bank
            inp.bank_load = int(bank != self.last_bank)
            inp.bank_miss = int(self.rng.random() < 0.2)
            inp.seq = self.seq
            inp.snap_en = int(self.rng.random() < 0.7) if snap_en is None else snap_en
            self.previous = self.sector
            self.sector = dict(seq=self.seq, bank=bank, snap_en=inp.snap_en)
            self.last_bank = bank
            self.seq = (self.seq + 1) & 0xFF
        return inp


def random_params(rng):
    return [FeParams(base_en=rng.randrange(2), gain_en=rng.randrange(2),
                     base_shift=rng.randrange(2, 12), gain_shift=rng.randrange(2, 12),
                     asym_alpha=rng.randrange(-128, 128), base_init=rng.randrange(-300, 300),
                     gain_init=rng.randrange(500, 2500)) for _ in range(3)]


def random_fb(rng, formatter, close_rate=0.02):
    sector = formatter.sector
    if sector is None or rng.random() < 0.2:
        return None
    if formatter.previous is not None and rng.random() < 0.1:
        sector = formatter.previous
    ctl = CTL.zero()
    ctl.update(valid=1, preamble=int(rng.random() < 0.7), seq=sector["seq"],
               bank=sector["bank"], snap_en=sector["snap_en"],
               empty=int(rng.random() < 0.05), servo=int(rng.random() < 0.05),
               erase=rng.randrange(256) if rng.random() < 0.05 else 0,
               close=int(rng.random() < close_rate))
    err = [rng.randrange(-40, 40) for _ in range(LANES)]
    if rng.random() < 0.02:
        err = [rng.choice((-256, 255)) for _ in range(LANES)]
    return dict(ctl=ctl, ahat=rng.randrange(256), err=err)


def random_traffic(rng, formatter, length):
    cycles = []
    read_gate, servo_gate = 0, 0
    while len(cycles) < length:
        if read_gate:
            if rng.random() < 0.02:
                read_gate = 0
        elif rng.random() < 0.3:
            read_gate = 1
        if rng.random() < 0.03:
            servo_gate ^= 1
        valid = int(rng.random() < 0.85)
        adc = tuple(rng.randrange(-32, 32) for _ in range(LANES))
        erase = rng.randrange(256) if rng.random() < 0.1 else 0
        cycles.append(formatter.cycle(read_gate, servo_gate, valid, adc, random_fb(rng, formatter), erase))
    return cycles


# TESTS


@cocotb.test()
async def words_and_gate_edges(dut):
    """Sector start under servo, edges with adc_valid low, abort word, nothing outside the sector."""
    rng = random.Random(1)
    params = [FeParams(gain_init=1024) for _ in range(3)]
    await reset(dut, params)
    fmt = Formatter(rng, params)
    adc = tuple(range(-4, 4))
    script = [
        (0, 0, 1), (1, 1, 1), (1, 1, 0), (1, 0, 0),   # read gate under servo, start on servo fall
        (1, 0, 1), (1, 0, 1), (1, 1, 0), (1, 1, 1),   # servo rises with adc_valid low
        (1, 0, 0), (1, 0, 1), (0, 0, 0), (0, 0, 1),   # servo falls, read gate falls
        (0, 0, 1), (1, 0, 1), (1, 0, 1), (0, 0, 1),
    ] + [(0, 0, 0)] * 8
    cycles = [fmt.cycle(rg, sg, v, adc, bank=1) for rg, sg, v in script]
    words, _, _ = await check(dut, cycles, params)

    kinds = [("sos" if c["sos"] else "abort" if c["abort"] else "word", c["empty"], c["servo"])
             for _, c, _ in words]
    assert kinds == [
        ("sos", 1, 0), ("word", 0, 0), ("word", 0, 0), ("word", 1, 1), ("word", 0, 1),
        ("word", 1, 0), ("word", 0, 0), ("abort", 1, 0),
        ("sos", 0, 0), ("word", 0, 0), ("abort", 1, 0),
    ], kinds
    assert words[0][0] == 3 + 5, "start word is not five cycles behind its input"
    assert words[0][1]["bank_load"] == 1 and words[8][1]["bank_load"] == 0


@cocotb.test()
async def static_arithmetic(dut):
    """Hand-computed corrections with the loops off."""
    params = [FeParams(gain_init=1024), FeParams(gain_init=2048, base_init=64),
              FeParams(gain_init=1024, asym_alpha=127)]
    await reset(dut, params)
    fmt = Formatter(random.Random(2), params)
    adc = (31, -32, 5, 16, 0, 1, -1, -16)
    cycles = []
    for bank in (0, 1, 2):
        cycles += [fmt.cycle(1, 0, 1, adc, bank=bank) for _ in range(4)]
        cycles += [fmt.cycle(0, 0, 0, adc) for _ in range(2)]
    cycles += [Cycle() for _ in range(6)]
    words, _, _ = await check(dut, cycles, params)
    by_bank = {}
    for _, ctl, smp in words:
        if not ctl["empty"]:
            by_bank.setdefault(ctl["bank"], smp)
    assert by_bank[0] == (124, -128, 20, 64, 0, 4, -4, -64)
    assert by_bank[1] == (127, -128, 32, 120, -8, 0, -16, -127 - 1)
    # alpha = 127/4096 per LSB: 16 LSB gives 16 + 7.94, 96 quarter LSB
    assert by_bank[2][3] == 96 and by_bank[2][7] == -64 + 32


@cocotb.test()
async def loops_follow_error(dut):
    """A steady positive error lowers the gain and raises the baseline, and snapshots report it."""
    params = [FeParams(base_en=1, gain_en=1, base_shift=6, gain_shift=6, gain_init=1024)] * 3
    await reset(dut, params)
    rng = random.Random(3)
    fmt = Formatter(rng, params)
    adc = (10,) * LANES
    cycles = []
    for t in range(300):
        fb = None
        if fmt.sector is not None and t > 10:
            ctl = CTL.zero()
            ctl.update(valid=1, preamble=1, seq=fmt.sector["seq"], bank=fmt.sector["bank"], snap_en=1,
                       close=int(t == 200))
            fb = dict(ctl=ctl, ahat=0xFF, err=[8] * LANES)
        cycles.append(fmt.cycle(int(t < 250), 0, 1, adc, fb=fb, bank=0))
    words, snaps, model = await check(dut, cycles, params)
    assert model.gain[-1] < 1024 and model.base[-1] > 0, "loops did not move"
    assert len(snaps) == 1 and snaps[0][0] == 203


@cocotb.test()
async def snapshot_after_next_start(dut):
    """A close that returns after the next sector started reports the older sector's state."""
    params = [FeParams(base_en=1, gain_en=1, base_shift=4, gain_shift=4, gain_init=1024,
                       base_init=b) for b in (0, 100, -100)]
    await reset(dut, params)
    fmt = Formatter(random.Random(4), params)
    cycles = []
    first = None
    for t in range(120):
        read_gate = int(not 60 <= t < 62)
        fb = None
        if fmt.sector is not None and t > 5:
            sector = first if (first and t >= 62) else fmt.sector
            first = first or (fmt.sector if t >= 55 else None)
            ctl = CTL.zero()
            ctl.update(valid=1, preamble=1, seq=sector["seq"], bank=sector["bank"], snap_en=1,
                       close=int(t == 70))
            fb = dict(ctl=ctl, ahat=0x0F, err=[-12] * LANES)
            if t > 70:
                fb = None
        cycles.append(fmt.cycle(read_gate, 0, 1, (3,) * LANES, fb=fb, bank=0 if t < 60 else 1))
    _, snaps, _ = await check(dut, cycles, params)
    assert len(snaps) == 1 and snaps[0][1] == 0, snaps


@cocotb.test()
async def snapshot_every_gap(dut):
    """Read gate low for 1 to 25 cycles before a short sector and again before the next, with every
    word returning 18 cycles later: each snapshot holds its own sector's state at its close."""
    delay = 18
    rng = random.Random(7)
    params = [FeParams(base_en=1, gain_en=1, base_shift=3, gain_shift=3, gain_init=1000 + 40 * b,
                       base_init=60 * b - 60) for b in range(3)]
    await reset(dut, params)
    fmt = Formatter(rng, params)
    cycles = []
    for gap in range(25):
        # the third sector shares the first one's buffer, which is still busy
        plan = [(1, 30, 0), (0, gap + 1, 0), (1, 3, 1), (0, gap + 1, 0), (1, 12, 2), (0, 30, 0)]
        for read_gate, length, bank in plan:
            for _ in range(length):
                adc = tuple(rng.randrange(-32, 32) for _ in range(LANES))
                cycles.append(fmt.cycle(read_gate, 0, 1, adc, bank=bank, snap_en=int(bank != 2)))

    # every word comes back as feedback, the abort word as the close
    for t, ctl, _ in fe_model(cycles, params).words:
        if t + delay < len(cycles):
            back = dict(ctl, close=ctl["abort"], preamble=int(not ctl["abort"]), abort=0)
            cycles[t + delay].fb = dict(ctl=back, ahat=rng.randrange(256),
                                        err=[rng.randrange(-30, 30) for _ in range(LANES)])
    _, snaps, _ = await check(dut, cycles, params)
    assert len(snaps) == 2 * 25, f"{len(snaps)} snapshots"


@cocotb.test()
async def random_traffic_against_model(dut):
    rng = random.Random(20261220)
    params = random_params(rng)
    await reset(dut, params)
    fmt = Formatter(rng, params)
    cycles = random_traffic(rng, fmt, 6000)
    words, snaps, _ = await check(dut, cycles, params)
    assert len(words) > 2000 and len(snaps) > 5
    package_words, package_snaps = package_model(cycles, params)
    compare(words, package_words, "words against the model package")
    compare(snaps, package_snaps, "snapshots against the model package")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-sector, then a first access right after it ends."""
    rng = random.Random(7)
    params = random_params(rng)
    await reset(dut, params)
    fmt = Formatter(rng, params)
    await run(dut, random_traffic(rng, fmt, 300))

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    for name in ("out_ctl", "snap_hdr"):
        assert int(getattr(dut, name).value) == 0, f"{name} not cleared by reset"
    dut.rst_n.value = 1
    fmt = Formatter(rng, params)
    fmt.read_gate = 0
    cycles = [fmt.cycle(1, 0, 1, (5,) * LANES, bank=2)] + random_traffic(rng, fmt, 600)
    words, _, _ = await check(dut, cycles, params)
    assert words[0][0] == 5 and words[0][1]["sos"] == 1


@cocotb.test()
async def extreme_errors(dut):
    """Full-scale errors of one sign on every lane reach the widest loop sums."""
    params = [FeParams(base_en=1, gain_en=1, base_shift=0, gain_shift=0, gain_init=4095,
                       base_init=2047)] * 3
    await reset(dut, params)
    fmt = Formatter(random.Random(8), params)
    cycles = []
    for t in range(80):
        fb = None
        if fmt.sector is not None:
            ctl = CTL.zero()
            ctl.update(valid=1, preamble=1, seq=fmt.sector["seq"], bank=0)
            err, ahat = ([-256] * LANES, 0x00) if t < 40 else ([255] * LANES, 0xFF)
            fb = dict(ctl=ctl, ahat=ahat, err=err)
        cycles.append(fmt.cycle(1, 0, 1, (31,) * LANES, fb=fb, bank=0))
    _, _, model = await check(dut, cycles, params)
    assert min(model.gain) == 0 and min(model.base) == -2048


# DATA-PHASE LOOPS


class RunBits:
    """Decisions in runs of 1 to 12 bits, so that quiet lanes are common."""

    def __init__(self, rng):
        self.rng = rng
        self.bit = 0
        self.left = 0

    def word(self):
        value = 0
        for lane in range(LANES):
            if not self.left:
                self.bit ^= 1
                self.left = self.rng.randint(1, 12)
            value |= self.bit << lane
            self.left -= 1
        return value


def data_traffic(rng, fmt, length, preamble_rate=0.2):
    runs = RunBits(rng)
    cycles = []
    read_gate = 0
    for _ in range(length):
        if read_gate and rng.random() < 0.01:
            read_gate = 0
        elif not read_gate and rng.random() < 0.3:
            read_gate = 1
        fb = random_fb(rng, fmt)
        if fb is not None:
            fb["ctl"]["preamble"] = int(rng.random() < preamble_rate)
            fb["ahat"] = runs.word()
        adc = tuple(rng.randrange(-32, 32) for _ in range(LANES))
        cycles.append(fmt.cycle(read_gate, int(rng.random() < 0.02), int(rng.random() < 0.9), adc, fb))
    return cycles


@cocotb.test()
async def data_loops_on_quiet_lanes(dut):
    """Gain and baseline adapt on the quiet lanes of data words with their own shifts, zero included."""
    rng = random.Random(21)
    params = [FeParams(base_en=1, gain_en=1, base_shift=5, gain_shift=6, base_shift_data=3, gain_shift_data=3,
                       base_init=10, gain_init=1100),
              FeParams(base_en=1, gain_en=1, base_shift=4, gain_shift=4, base_shift_data=0, gain_shift_data=7,
                       gain_init=900),
              FeParams(base_en=1, gain_en=0, base_shift=6, gain_shift=2, base_shift_data=15, gain_shift_data=1,
                       base_init=-40, gain_init=1024)]
    await reset(dut, params)
    fmt = Formatter(rng, params)
    cycles = data_traffic(rng, fmt, 5000)
    words, snaps, model = await check(dut, cycles, params)
    package_words, package_snaps = package_model(cycles, params)
    compare(words, package_words, "words against the model package")
    compare(snaps, package_snaps, "snapshots against the model package")
    quiet = sum(1 for inp in cycles if inp.fb and not inp.fb["ctl"]["preamble"])
    assert quiet > 2000 and len(set(model.gain)) > 20 and len(set(model.base)) > 20


@cocotb.test()
async def zero_data_shift_holds(dut):
    """With both data shifts zero, data words move nothing and preamble words still do."""
    rng = random.Random(22)
    params = [FeParams(base_en=1, gain_en=1, base_shift=4, gain_shift=5, base_shift_data=0, gain_shift_data=0,
                       gain_init=1024)] * 3
    await reset(dut, params)
    fmt = Formatter(rng, params)
    cycles = data_traffic(rng, fmt, 1500, preamble_rate=0.0)
    cycles += data_traffic(rng, fmt, 1500, preamble_rate=0.5)
    _, _, model = await check(dut, cycles, params)
    held = slice(0, 1500 + 3)
    assert len(set(model.gain[held])) == 1 and len(set(model.base[held])) == 1, "a data word moved a held loop"
    assert len(set(model.gain)) > 5, "the preamble words did not move the gain"


@cocotb.test()
async def quiet_lane_edges(dut):
    """Directed words: lane 0 takes its history from the last word with samples, lanes 6 and 7 never count."""
    params = [FeParams(base_en=1, gain_en=1, base_shift=2, gain_shift=2, base_shift_data=1, gain_shift_data=1,
                       gain_init=1024)] * 3
    await reset(dut, params)
    fmt = Formatter(random.Random(23), params)
    cycles = [fmt.cycle(1, 0, 1, (0,) * LANES, bank=0)]
    ahats = (0x00, 0xFF, 0x07, 0x00, 0xE0, 0xF8, 0x3F, 0x81, 0x00, 0x00)
    for index, ahat in enumerate(ahats * 4):
        ctl = CTL.zero()
        ctl.update(valid=1, seq=fmt.sector["seq"], bank=0, empty=int(index % 5 == 3), servo=int(index % 7 == 6))
        err = [(11 * index + 3 * lane) % 31 - 15 for lane in range(LANES)]
        cycles.append(fmt.cycle(1, 0, 1, (1,) * LANES, fb=dict(ctl=ctl, ahat=ahat, err=err)))
        cycles.append(fmt.cycle(1, 0, 1, (1,) * LANES))
    cycles += [fmt.cycle(1, 0, 1, (1,) * LANES) for _ in range(8)]
    _, _, model = await check(dut, cycles, params)
    assert len(set(model.base)) > 5


@cocotb.test()
async def reset_in_data_traffic(dut):
    """Reset in mid-sector with the data loops on; the first data word after it has lane 0 quiet only on a zero history."""
    rng = random.Random(24)
    params = [FeParams(base_en=1, gain_en=1, base_shift=4, gain_shift=4, base_shift_data=3, gain_shift_data=3,
                       gain_init=1024)] * 3
    await reset(dut, params)
    fmt = Formatter(rng, params)
    await run(dut, data_traffic(rng, fmt, 400))

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    fmt = Formatter(rng, params)
    fmt.read_gate = 0
    cycles = [fmt.cycle(1, 0, 1, (5,) * LANES, bank=1)]
    ctl = CTL.zero()
    ctl.update(valid=1, seq=fmt.sector["seq"], bank=1)
    cycles.append(fmt.cycle(1, 0, 1, (5,) * LANES, fb=dict(ctl=ctl, ahat=0x00, err=[7] * LANES)))
    cycles += [fmt.cycle(1, 0, 1, (5,) * LANES) for _ in range(8)]
    _, _, model = await check(dut, cycles, params)
    assert model.base[-1] == floor_shift(6 * 7 << 8, 3) >> 8
