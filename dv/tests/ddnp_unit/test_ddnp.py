import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from swr_model import ddnp
from swr_model.fixed import BANK, BANKS, BM_REQ, BM_SET, CTL, DEC_WORD, PKG, wrap

ENGINES = 6
LATENCY = 5
ENTRY = PKG["swr_ddnp_entry_t"]
DDNP_CTL = PKG["swr_ddnp_ctl_par_t"]
TGT_UPD = PKG["swr_tgt_upd_t"]
LTS_UPD = PKG["swr_lts_upd_t"]
SNAP_HDR = PKG["swr_snap_hdr_t"]
DDNP_SNAP = PKG["swr_ddnp_snap_t"]
REQ_ARRAY_W = BM_REQ.width
SET_W = BM_SET.width

LOAD_TO_USE = 14       # request cycles after the load word that see the loaded table
BOUNDARY_TO_START = 9  # build start after the decision word that ends a window
BUILD_TO_USE = 13
BUILD_SPACING = 17


# TABLES AND BANKS


def make_bank(entries, g1, g2, est, control=None):
    bank = BANK.zero()
    bank["ddnp"]["table_bits"] = ddnp.pack_entries(entries)
    bank["ddnp"]["ctl"] = dict(bank["ddnp"]["ctl"], **(control or {}))
    bank["eq"]["tgt"] = [g1 & 0x3FF, g2 & 0x3FF]
    bank["lts"]["est"] = [value & 0xFF for value in est]
    return bank


def random_entries(rng):
    return [{"rsvd": 0, "w1": rng.randint(-128, 127), "w2": rng.randint(-128, 127),
             "m0": rng.randint(-128, 127), "m1": rng.randint(-128, 127), "m2": rng.randint(-128, 127),
             "ivar": rng.randint(0, 255), "lvar": rng.randint(0, 255)} for _ in range(32)]


def plausible_entries(rng):
    return [{"rsvd": 0, "w1": rng.randint(-60, 60), "w2": rng.randint(-30, 30),
             "m0": rng.randint(-20, 20), "m1": rng.randint(-20, 20), "m2": rng.randint(-20, 20),
             "ivar": rng.randint(4, 40), "lvar": rng.randint(0, 90)} for _ in range(32)]


def random_bank(rng, plausible=False):
    entries = plausible_entries(rng) if plausible else random_entries(rng)
    if plausible:
        g1, g2 = rng.randint(100, 250), rng.randint(0, 80)
        est = [rng.randint(-40, 40) for _ in range(8)]
    else:
        g1, g2 = rng.randint(-512, 511), rng.randint(-512, 511)
        est = [rng.randint(-128, 127) for _ in range(8)]
    return make_bank(entries, g1, g2, est)


def euclid_bm4(y, zero_info, g1, g2):
    """Plain squared distance to the ideal target output, for a target in 1/64 steps."""
    def bm2(y0, pattern):
        level = [2 * ((pattern >> q) & 1) - 1 for q in range(3)]
        mean = 64 * level[0] + (g1 // 4) * level[1] + (g2 // 4) * level[2]
        error = max(-127, min(127, (4 * y0 - mean + 2) >> 2))
        return min(1023, (error * error + 8) >> 4)

    result = []
    for index in range(64):
        older = 0 if zero_info & 1 else bm2(y[2], index >> 1)
        newer = 0 if zero_info & 2 else bm2(y[3], index & 31)
        result.append(older + newer)
    return result


# BENCH


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.banks = [BANK.zero() for _ in range(3)]
        self.pending = {}   # cycle of a request -> list of (engine, request dict)
        self.checks = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rst_n.value = 0
        self.idle_inputs()
        self.dut.cfg_banks.value = BANKS.pack(self.banks)
        await ClockCycles(self.dut.clk, 3)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        self.dut.eq_det_ctl.value = 0
        self.dut.bm_req.value = 0
        self.dut.dec_word.value = 0
        self.dut.tgt_upd.value = 0
        self.dut.est_upd.value = 0

    def set_bank(self, index, bank):
        self.banks[index] = bank
        self.dut.cfg_banks.value = BANKS.pack(self.banks)

    async def tick(self, ctl=None, requests=None, dec=None, tgt=None, est=None):
        """Drive one cycle's inputs, then move to the next cycle's falling edge."""
        self.dut.eq_det_ctl.value = CTL.pack(ctl) if ctl else 0
        word = 0
        for engine, request in (requests or {}).items():
            word |= BM_REQ.pack(request) << (engine * REQ_ARRAY_W)
        self.dut.bm_req.value = word
        self.dut.dec_word.value = DEC_WORD.pack(dec) if dec else 0
        self.dut.tgt_upd.value = TGT_UPD.pack(tgt) if tgt else 0
        self.dut.est_upd.value = LTS_UPD.pack(est) if est else 0
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        return self.cycle - 1

    def metrics(self, engine):
        # Only this engine's slice is converted, because idle lanes hold X after reset.
        bits = str(self.dut.bm_set.value)
        low = len(bits) - (engine + 1) * SET_W
        return BM_SET.unpack(int(bits[low:low + SET_W], 2))

    def snapshot(self):
        """The header, and the table once the header is valid (it is X before the first write)."""
        header = SNAP_HDR.unpack(int(self.dut.snap_hdr.value))
        if not header["valid"]:
            return header, None
        return header, DDNP_SNAP.unpack(int(self.dut.snap.value))


def random_request(rng, bank, g1=200, g2=48):
    if rng.random() < 0.5:
        y = [rng.randint(-128, 127) for _ in range(4)]
    else:
        bits = [rng.randint(0, 1) for _ in range(6)]
        y = []
        for k in range(2, 6):
            level = [2 * bits[k - q] - 1 for q in range(3)]
            ideal = level[0] + g1 / 256 * level[1] + g2 / 256 * level[2]
            y.append(max(-128, min(127, round(16 * ideal + rng.gauss(0, 5)))))
    zero_info = rng.choice([0, 0, 0, 0, 1, 2, 3])
    return {"valid": 1, "bank": bank, "y": [v & 0xFF for v in y], "zero_info": zero_info}


def signed_samples(request):
    return [wrap(v, 8) for v in request["y"]]


async def run_requests(bench, rng, cycles, banks, expect, extra=None, make=random_request):
    """Issue random requests on every engine, and compare each metric set with expect(cycle, request)."""
    issued = {}
    failures = []
    for _ in range(cycles + LATENCY + 1):
        now = bench.cycle
        if now - LATENCY in issued:
            for engine, request in issued.pop(now - LATENCY).items():
                wanted = expect(now - LATENCY, request)
                if wanted is None:
                    continue
                seen = bench.metrics(engine)
                bench.checks += 1
                if list(seen) != list(wanted):
                    bad = [i for i in range(64) if seen[i] != wanted[i]]
                    failures.append((now - LATENCY, engine, request, bad[:4], [seen[i] for i in bad[:4]],
                                     [int(wanted[i]) for i in bad[:4]]))
        requests = {}
        if cycles > 0:
            for engine in range(ENGINES):
                if rng.random() < 0.9:
                    requests[engine] = make(rng, rng.choice(banks))
            cycles -= 1
        inputs = extra(now) if extra else {}
        stamp = await bench.tick(requests=requests, **inputs)
        if requests:
            issued[stamp] = requests
    return failures


def report(failures):
    for failure in failures[:5]:
        cycle, engine, request, index, seen, wanted = failure
        cocotb.log.error(f"cycle {cycle} engine {engine} bank {request['bank']} y {signed_samples(request)} "
                         f"zero {request['zero_info']} metric {index}: seen {seen}, expected {wanted}")
    assert not failures, f"{len(failures)} metric sets differ"


async def load(bench, bank_index):
    return await bench.tick(ctl={"valid": 1, "sos": 1, "bank_load": 1, "bank": bank_index})


# TESTS


@cocotb.test()
async def euclidean_metric(dut):
    """Zero predictors, unit variance and ideal means give the squared distance."""
    rng = random.Random(1)
    bench = Bench(dut)
    await bench.start()
    g1, g2 = 200, 48
    entry = ddnp.default_entry(ivar=8, lvar=0)
    bench.set_bank(0, make_bank([entry] * 32, g1, g2, [0] * 8))
    await load(bench, 0)
    for _ in range(LOAD_TO_USE):
        await bench.tick()
    model = ddnp.Table.from_bank(bench.banks[0])

    def expect(cycle, request):
        y = signed_samples(request)
        plain = euclid_bm4(y, request["zero_info"], g1, g2)
        assert list(model.bm4(y, request["zero_info"])) == plain, "model and plain metric disagree"
        return plain

    failures = await run_requests(bench, rng, 400, [0], expect)
    report(failures)
    assert bench.checks > 2000


@cocotb.test()
async def random_tables(dut):
    """Three copies with random tables, requests on every bank from every engine."""
    rng = random.Random(2)
    bench = Bench(dut)
    await bench.start()
    for index in range(3):
        bench.set_bank(index, random_bank(rng, plausible=index == 1))
        await load(bench, index)
        for _ in range(20):
            await bench.tick()
    models = [ddnp.Table.from_bank(bank) for bank in bench.banks]

    def expect(cycle, request):
        return models[request["bank"]].bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, 600, [0, 1, 2], expect)
    report(failures)


@cocotb.test()
async def edge_values(dut):
    """Saturated samples, taps, means and variances reach the clamp and the metric limit."""
    rng = random.Random(3)
    bench = Bench(dut)
    await bench.start()
    entries = [{"rsvd": 0, "w1": rng.choice([-128, 127, 0]), "w2": rng.choice([-128, 127, 0]),
                "m0": rng.choice([-128, 127]), "m1": rng.choice([-128, 127]),
                "m2": rng.choice([-128, 127]), "ivar": rng.choice([0, 1, 255]),
                "lvar": rng.choice([0, 255])} for _ in range(32)]
    bench.set_bank(2, make_bank(entries, -512, 511, [-128, 127] * 4))
    bench.set_bank(0, make_bank(entries, 511, -512, [rng.choice([-128, 127]) for _ in range(8)]))
    await load(bench, 2)
    await load(bench, 0)
    for _ in range(LOAD_TO_USE + 20):
        await bench.tick()
    models = {bank: ddnp.Table.from_bank(bench.banks[bank]) for bank in (0, 2)}

    def extreme(rng, bank):
        return {"valid": 1, "bank": bank, "y": [rng.choice([0x80, 0x7F, 0x00, 0x01]) for _ in range(4)],
                "zero_info": rng.choice([0, 0, 1, 2])}

    def expect(cycle, request):
        return models[request["bank"]].bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, 300, [0, 2], expect, make=extreme)
    report(failures)


def data_word(bank, bits=0, llr=None, y=None, sos=0):
    return {"ctl": CTL.pack(valid=1, bank=bank, sos=sos), "hard": bits,
            "llr": llr or [0] * 8, "y": [v & 0xFF for v in (y or [0] * 8)]}


def close_word(bank, seq=0, snap_en=0):
    return {"ctl": CTL.pack(valid=1, empty=1, close=1, bank=bank, seq=seq, snap_en=snap_en),
            "hard": 0, "llr": [0] * 8, "y": [0] * 8}


async def settle(bench, cycles=40):
    for _ in range(cycles):
        await bench.tick()


@cocotb.test()
async def tagged_updates_at_boundaries(dut):
    """Target and estimate updates change only their bank's copy, whole, from a fixed request cycle."""
    rng = random.Random(4)
    bench = Bench(dut)
    await bench.start()
    for index in range(3):
        bench.set_bank(index, random_bank(rng, plausible=True))
        await load(bench, index)
        await settle(bench, 20)
    old = [ddnp.Table.from_bank(bank) for bank in bench.banks]
    new_g = (rng.randint(100, 250), rng.randint(-60, 60))
    new_est = [rng.randint(-60, 60) for _ in range(8)]
    new1 = ddnp.Table(ddnp.bank_entries(bench.banks[1]), *new_g, ddnp.bank_estimates(bench.banks[1]))
    g1, g2 = ddnp.bank_target(bench.banks[2])
    new2 = ddnp.Table(ddnp.bank_entries(bench.banks[2]), g1, g2, new_est)

    start = bench.cycle
    update_at = start + 10
    words = {start + 40 + i: data_word(0) for i in range(16)}
    last_word = start + 55
    build1 = last_word + BOUNDARY_TO_START
    build2 = build1 + BUILD_SPACING

    def extra(now):
        inputs = {}
        if now == update_at:
            inputs["tgt"] = {"valid": 1, "bank": 1, "tgt": [new_g[0] & 0x3FF, new_g[1] & 0x3FF]}
            inputs["est"] = {"valid": 1, "bank": 2, "est": [v & 0xFF for v in new_est]}
        if now in words:
            inputs["dec"] = words[now]
        return inputs

    def expect(cycle, request):
        bank = request["bank"]
        table = old[bank]
        if bank == 1 and cycle >= build1 + BUILD_TO_USE:
            table = new1
        if bank == 2 and cycle >= build2 + BUILD_TO_USE:
            table = new2
        return table.bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, build2 + 40 - bench.cycle, [0, 1, 2], expect, extra)
    report(failures)

    # a close is a boundary too
    old = [old[0], new1, new2]
    est0 = [rng.randint(-60, 60) for _ in range(8)]
    g1, g2 = ddnp.bank_target(bench.banks[0])
    new0 = ddnp.Table(ddnp.bank_entries(bench.banks[0]), g1, g2, est0)
    start = bench.cycle
    close_at = start + 12

    def extra_close(now):
        inputs = {}
        if now == start + 3:
            inputs["est"] = {"valid": 1, "bank": 0, "est": [v & 0xFF for v in est0]}
        if now == close_at:
            inputs["dec"] = close_word(0)
        return inputs

    def expect_close(cycle, request):
        bank = request["bank"]
        if bank == 0 and cycle >= close_at + BOUNDARY_TO_START + BUILD_TO_USE:
            return new0.bm4(signed_samples(request), request["zero_info"])
        return old[bank].bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, 60, [0, 1, 2], expect_close, extra_close)
    report(failures)


@cocotb.test()
async def load_aborts_build(dut):
    """A load starts at once, aborts a running build, and waits only for a swap under way."""
    rng = random.Random(5)
    bench = Bench(dut)
    await bench.start()
    first = [random_bank(rng, plausible=True) for _ in range(3)]
    for index in range(3):
        bench.set_bank(index, first[index])
        await load(bench, index)
        await settle(bench, 20)
    old = [ddnp.Table.from_bank(bank) for bank in first]
    second = [random_bank(rng, plausible=True) for _ in range(3)]
    new = [ddnp.Table.from_bank(bank) for bank in second]
    for index in range(3):
        bench.set_bank(index, second[index])

    start = bench.cycle
    load0 = start + 5
    load1 = load0 + 5                       # aborts the build of bank 0
    build1 = load1 + 1
    build0 = build1 + BUILD_SPACING         # bank 0 is built again after bank 1
    load2 = build0 + 13                     # lands in the swap of bank 0
    build2 = build0 + 16

    def extra(now):
        for bank, cycle in ((0, load0), (1, load1), (2, load2)):
            if now == cycle:
                return {"ctl": {"valid": 1, "sos": 1, "bank_load": 1, "bank": bank}}
        return {}

    def expect(cycle, request):
        bank = request["bank"]
        switch = {0: build0 + BUILD_TO_USE, 1: load1 + LOAD_TO_USE, 2: build2 + BUILD_TO_USE}[bank]
        table = new[bank] if cycle >= switch else old[bank]
        return table.bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, build2 + 30 - bench.cycle, [0, 1, 2], expect, extra)
    report(failures)


@cocotb.test()
async def adaptation_and_snapshot(dut):
    """Sign-sign adaptation from the decision stream, the rebuilt table and the snapshot."""
    rng = random.Random(6)
    bench = Bench(dut)
    await bench.start()
    control = {"mean_shift": 1, "var_shift": 2, "mean_en": 1, "pred_en": 1, "var_en": 1}
    entries = []
    for _ in range(32):
        ivar = rng.randint(6, 24)
        entries.append({"rsvd": 0, "w1": rng.randint(-20, 20), "w2": rng.randint(-10, 10),
                        "m0": rng.randint(-8, 8), "m1": rng.randint(-8, 8), "m2": rng.randint(-8, 8),
                        "ivar": ivar, "lvar": ddnp.log_variance(ivar)})
    g1, g2 = 200, 48
    est = [rng.randint(-20, 20) for _ in range(8)]
    bench.set_bank(1, make_bank(entries, g1, g2, est, control))
    await load(bench, 1)
    await settle(bench, 20)

    model_entries = [dict(entry) for entry in entries]
    table = ddnp.Table(model_entries, g1, g2, est)
    lfsr = ddnp.Lfsr(1)
    bits_all = [rng.randint(0, 1) for _ in range(8 * 40 + 2)]
    history = bits_all[:2]
    bits_all = bits_all[2:]
    samples = []
    for k, bit in enumerate(bits_all):
        recent = ([*history, *bits_all][k:k + 3])[::-1]
        level = [2 * b - 1 for b in recent]
        ideal = level[0] + g1 / 256 * level[1] + g2 / 256 * level[2]
        samples.append(max(-128, min(127, round(16 * ideal + rng.gauss(0, 3)))))
    llrs = [rng.randint(1, 31) if rng.random() > 0.03 else 0 for _ in bits_all]

    for w in range(40):
        lane_bits = bits_all[8 * w:8 * w + 8]
        word = data_word(1, sum(b << i for i, b in enumerate(lane_bits)), llrs[8 * w:8 * w + 8],
                         samples[8 * w:8 * w + 8], sos=int(w == 0))
        await bench.tick(dec=word)

        lane = w % 8
        k = 8 * w + lane
        if w >= 1 and all(llrs[k - j] for j in range(3)):
            pattern = sum(bits_all[k - 4 + b] << (4 - b) for b in range(5))
            means = table.means[:, pattern]
            ddnp.adapt_bit(model_entries[pattern], means, pattern, [samples[k - j] for j in range(3)],
                           control, lfsr)
        lfsr.step()

        await settle(bench, 7)
        if w % 16 == 15:
            table = ddnp.Table(model_entries, g1, g2, est)
            await settle(bench, 30)

    await bench.tick(dec=close_word(1, seq=5, snap_en=1))
    table = ddnp.Table(model_entries, g1, g2, est)
    header = None
    for _ in range(12):
        hdr, snap = bench.snapshot()
        if hdr["valid"]:
            header = (hdr, snap)
            break
        await bench.tick()
    assert header is not None, "no snapshot after the close"
    hdr, snap = header
    assert hdr["seq"] == 5 and hdr["bank"] == 1
    seen = [ENTRY.unpack(word) for word in snap["table_bits"]]
    wanted = [dict(entry, rsvd=0) for entry in model_entries]
    changed = sum(1 for a, b in zip(wanted, entries) if a != b)
    for pattern in range(32):
        assert seen[pattern] == wanted[pattern], f"pattern {pattern}: seen {seen[pattern]}, expected {wanted[pattern]}"
    assert changed >= 10, f"only {changed} entries adapted"

    await settle(bench, 30)

    def expect(cycle, request):
        return table.bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, 100, [1], expect)
    report(failures)


@cocotb.test()
async def adaptation_limits(dut):
    """Steps at the limits of every field saturate, and a zero inverse variance steps to 1."""
    rng = random.Random(7)
    bench = Bench(dut)
    await bench.start()
    control = {"mean_shift": 0, "var_shift": 0, "mean_en": 1, "pred_en": 1, "var_en": 1}
    entries = [{"rsvd": 0, "w1": rng.choice([-128, 127, 0]), "w2": rng.choice([-128, 127, 0]),
                "m0": rng.choice([-128, 127]), "m1": rng.choice([-128, 127]), "m2": rng.choice([-128, 127]),
                "ivar": rng.choice([0, 1, 255]), "lvar": 0} for _ in range(32)]
    g1, g2 = 511, -512
    est = [rng.choice([-128, 127]) for _ in range(8)]
    bench.set_bank(2, make_bank(entries, g1, g2, est, control))
    bench.set_bank(0, make_bank(plausible_entries(rng), 200, 48, [0] * 8))
    await load(bench, 2)
    await load(bench, 0)
    await settle(bench, 40)

    model_entries = [dict(entry) for entry in entries]
    table = ddnp.Table(model_entries, g1, g2, est)
    lfsr = ddnp.Lfsr(1)
    words = 16
    bits_all = [rng.randint(0, 1) for _ in range(8 * words)]
    samples = [rng.choice([-128, 127, 0, 1, -1]) for _ in bits_all]
    llrs = [rng.randint(1, 31) for _ in bits_all]
    for w in range(words):
        lanes = slice(8 * w, 8 * w + 8)
        word = data_word(2, sum(b << i for i, b in enumerate(bits_all[lanes])), llrs[lanes], samples[lanes],
                         sos=int(w == 0))
        await bench.tick(dec=word)
        lane = w % 8
        k = 8 * w + lane
        if w >= 1:
            pattern = sum(bits_all[k - 4 + b] << (4 - b) for b in range(5))
            ddnp.adapt_bit(model_entries[pattern], table.means[:, pattern], pattern,
                           [samples[k - j] for j in range(3)], control, lfsr)
        lfsr.step()
        await settle(bench, 7)
    await settle(bench, 30)

    snaps = []
    for bank, seq in ((2, 9), (0, 10)):
        await bench.tick(dec=close_word(bank, seq=seq, snap_en=1))
        for _ in range(12):
            hdr, snap = bench.snapshot()
            if hdr["valid"]:
                snaps.append((hdr, snap))
                break
            await bench.tick()
        await settle(bench, 30)
    assert len(snaps) == 2, "a snapshot is missing"
    for (hdr, snap), (bank, seq, wanted) in zip(snaps, ((2, 9, model_entries),
                                                        (0, 10, ddnp.bank_entries(bench.banks[0])))):
        assert hdr["bank"] == bank and hdr["seq"] == seq
        seen = [ENTRY.unpack(word) for word in snap["table_bits"]]
        for pattern in range(32):
            expected = dict(wanted[pattern], rsvd=0)
            assert seen[pattern] == expected, f"bank {bank} pattern {pattern}: seen {seen[pattern]}, expected {expected}"

    table = ddnp.Table(model_entries, g1, g2, est)

    def expect(cycle, request):
        return table.bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, 100, [2], expect)
    report(failures)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in the middle of requests, builds and adaptation, then a load in the first cycle after it."""
    rng = random.Random(8)
    bench = Bench(dut)
    await bench.start()
    control = {"mean_shift": 0, "var_shift": 0, "mean_en": 1, "pred_en": 1, "var_en": 1}
    for index in range(3):
        bank = random_bank(rng, plausible=True)
        bank["ddnp"]["ctl"] = dict(bank["ddnp"]["ctl"], **control)
        bench.set_bank(index, bank)
        await load(bench, index)
        await settle(bench, 20)

    # traffic: requests, a target update, a window of decision words and a reload
    def extra(now):
        inputs = {"dec": data_word(1, rng.randint(0, 255), [rng.randint(1, 31) for _ in range(8)],
                                   [rng.randint(-40, 40) for _ in range(8)])}
        if now % 7 == 0:
            inputs["tgt"] = {"valid": 1, "bank": 1, "tgt": [rng.randint(100, 250), rng.randint(0, 60)]}
        if now % 11 == 0:
            inputs["ctl"] = {"valid": 1, "sos": 1, "bank_load": 1, "bank": 0}
        return inputs

    await run_requests(bench, rng, 25, [0, 1, 2], lambda cycle, request: None, extra)
    dut.rst_n.value = 0
    await bench.tick(requests={0: random_request(rng, 1)})
    await bench.tick()
    dut.rst_n.value = 1

    # first cycle after reset: a load, then every bank is checked against its table
    fresh = random_bank(rng, plausible=True)
    bench.set_bank(2, fresh)
    await load(bench, 2)
    await load(bench, 0)
    await load(bench, 1)
    await settle(bench, 60)
    models = [ddnp.Table.from_bank(bank) for bank in bench.banks]

    def expect(cycle, request):
        return models[request["bank"]].bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, 150, [0, 1, 2], expect)
    report(failures)
    hdr, _ = bench.snapshot()
    assert not hdr["valid"]


@cocotb.test()
async def adaptation_converges(dut):
    """On first-order coloured noise the predictors, variances and means settle where they should.

    The noise is n[k] = 0.5 n[k-1] + u[k] with u white at 0.25 target units, so the
    best taps are w1 = 0.5 (64) and w2 = 0, the whitened error is u, and the inverse
    variance is 16 (128). The residual means should stay near zero.
    """
    rng = random.Random(9)
    bench = Bench(dut)
    await bench.start()
    control = {"mean_shift": 0, "var_shift": 0, "mean_en": 1, "pred_en": 1, "var_en": 1}
    entries = [ddnp.default_entry(ivar=8)] * 32
    g1, g2 = 200, 48
    bench.set_bank(1, make_bank(entries, g1, g2, [0] * 8, control))
    await load(bench, 1)
    await settle(bench, 20)

    words = 24000
    history = [0, 0]
    noise = 0.0
    for w in range(words):
        bits = [rng.randint(0, 1) for _ in range(8)]
        samples = []
        for bit in bits:
            history = [history[-2], history[-1], bit][-3:]
            level = [2 * b - 1 for b in reversed(history)]
            noise = 0.5 * noise + rng.gauss(0, 0.25)
            ideal = level[0] + g1 / 256 * level[1] + g2 / 256 * level[2]
            samples.append(max(-128, min(127, round(16 * (ideal + noise)))))
        await bench.tick(dec=data_word(1, sum(b << i for i, b in enumerate(bits)), [20] * 8, samples,
                                       sos=int(w == 0)))
    await settle(bench, 10)
    await bench.tick(dec=close_word(1, seq=2, snap_en=1))
    snap = None
    for _ in range(12):
        hdr, table = bench.snapshot()
        if hdr["valid"]:
            snap = table
            break
        await bench.tick()
    assert snap is not None, "no snapshot after the close"
    seen = [ENTRY.unpack(word) for word in snap["table_bits"]]
    average = {name: sum(entry[name] for entry in seen) / 32 for name in ("w1", "w2", "ivar", "m0", "m1", "m2")}
    cocotb.log.info(f"averages over the patterns: {average}")
    assert 48 <= average["w1"] <= 80, f"w1 settled at {average['w1']}, expected about 64"
    assert -16 <= average["w2"] <= 16, f"w2 settled at {average['w2']}, expected about 0"
    assert 96 <= average["ivar"] <= 160, f"ivar settled at {average['ivar']}, expected about 128"
    for name in ("m0", "m1", "m2"):
        assert abs(average[name]) <= 6, f"{name} settled at {average[name]}, expected about 0"
    for entry in seen:
        assert entry["lvar"] == ddnp.log_variance(entry["ivar"])
