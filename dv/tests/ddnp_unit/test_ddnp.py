import copy
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from swr_model import ddnp, det
from swr_model.fixed import BANK, BANKS, BM_REQ, BM_SET, CTL, DEC_WORD, PKG, wrap

ENGINES = 6
LATENCY = det.BM_LATENCY
ENTRY = PKG["swr_ddnp_entry_t"]
DDNP_CTL = PKG["swr_ddnp_ctl_par_t"]
TGT_UPD = PKG["swr_tgt_upd_t"]
LTS_UPD = PKG["swr_lts_upd_t"]
SNAP_HDR = PKG["swr_snap_hdr_t"]
DDNP_SNAP = PKG["swr_ddnp_snap_t"]
REQ_ARRAY_W = BM_REQ.width
SET_W = BM_SET.width

LOAD_TO_USE = 13       # request cycles after the load word that see the loaded table
BOUNDARY_TO_START = 9  # build start after the decision word that ends a window
BUILD_TO_USE = 12
BUILD_SPACING = 17
SNAP_DELAY = 8         # save-buffer header after the close word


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
    """Drives the unit one cycle at a time and logs every input into the copy model.

    Metric sets are sampled LATENCY cycles after their request, and every valid
    save-buffer header with its table.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.banks = [BANK.zero() for _ in range(3)]
        self.checks = 0
        self.restart_model()

    def restart_model(self):
        self.model = ddnp.Copies(self.banks)
        self.issued = {}     # request cycle -> {engine: request}
        self.sets = []       # (request cycle, engine, request, seen)
        self.snaps = []      # (header cycle, header, entries)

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

    def sample(self, now):
        for engine, request in self.issued.pop(now - LATENCY, {}).items():
            self.sets.append((now - LATENCY, engine, request, self.metrics(engine)))
        header, snap = self.snapshot()
        if header["valid"]:
            self.snaps.append((now, header, [ENTRY.unpack(word) for word in snap["table_bits"]]))

    async def tick(self, ctl=None, requests=None, dec=None, tgt=None, est=None):
        """Drive one cycle's inputs, then move to the next cycle's falling edge."""
        now = self.cycle
        self.sample(now)
        self.dut.eq_det_ctl.value = CTL.pack(ctl) if ctl else 0
        word = 0
        for engine, request in (requests or {}).items():
            word |= BM_REQ.pack(request) << (engine * REQ_ARRAY_W)
        self.dut.bm_req.value = word
        self.dut.dec_word.value = DEC_WORD.pack(dec) if dec else 0
        self.dut.tgt_upd.value = TGT_UPD.pack(tgt) if tgt else 0
        self.dut.est_upd.value = LTS_UPD.pack(est) if est else 0
        if ctl:
            self.model.ctl(now, ctl, copy.deepcopy(self.banks[ctl["bank"]]))
        if dec:
            self.model.decision(now, dec)
        if tgt:
            self.model.target(now, tgt)
        if est:
            self.model.estimates_update(now, est)
        if requests:
            self.issued[now] = requests
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        return now

    def metrics(self, engine):
        # Only this engine's slice is converted, because idle lanes hold X after reset.
        bits = str(self.dut.bm_set.value)
        low = len(bits) - (engine + 1) * SET_W
        text = bits[low:low + SET_W]
        if any(c not in "01" for c in text):
            return None
        return BM_SET.unpack(int(text, 2))

    def snapshot(self):
        """The header, and the table once the header is valid (it is X before the first write)."""
        header = SNAP_HDR.unpack(int(self.dut.snap_hdr.value))
        if not header["valid"]:
            return header, None
        return header, DDNP_SNAP.unpack(int(self.dut.snap.value))

    def finish_model(self):
        return self.model.finish()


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


async def run_requests(bench, rng, cycles, banks, expect, extra=None, make=random_request, rate=0.9):
    """Issue random requests on every engine, and compare each metric set with expect(cycle, request)."""
    first = len(bench.sets)
    for _ in range(cycles + LATENCY + 1):
        now = bench.cycle
        requests = {}
        if cycles > 0:
            for engine in range(ENGINES):
                if rng.random() < rate:
                    requests[engine] = make(rng, rng.choice(banks))
            cycles -= 1
        inputs = extra(now) if extra else {}
        await bench.tick(requests=requests, **inputs)
    await bench.tick()
    return compare_sets(bench, bench.sets[first:], expect)


def compare_sets(bench, sets, expect):
    failures = []
    for cycle, engine, request, seen in sets:
        wanted = expect(cycle, request)
        if wanted is None:
            continue
        bench.checks += 1
        if seen is None:
            failures.append((cycle, engine, request, [], ["X"], []))
        elif list(seen) != [int(v) for v in wanted]:
            bad = [i for i in range(64) if seen[i] != wanted[i]]
            failures.append((cycle, engine, request, bad[:4], [seen[i] for i in bad[:4]],
                             [int(wanted[i]) for i in bad[:4]]))
    return failures


def model_expect(bench):
    """Metric sets from the tables that the copy model has in force at each request."""
    def expect(cycle, request):
        table = bench.model.table_at(request["bank"], cycle)
        assert table is not None, f"request on bank {request['bank']} in cycle {cycle} before any build"
        return table.bm4(signed_samples(request), request["zero_info"])
    return expect


def report(failures):
    for failure in failures[:5]:
        cycle, engine, request, index, seen, wanted = failure
        cocotb.log.error(f"cycle {cycle} engine {engine} bank {request['bank']} y {signed_samples(request)} "
                         f"zero {request['zero_info']} metric {index}: seen {seen}, expected {wanted}")
    assert not failures, f"{len(failures)} metric sets differ"


def snapshot_problems(bench):
    """Every save-buffer write against the model: cycle, header and entries."""
    problems = []
    seen = [(cycle, header["seq"], header["bank"]) for cycle, header, _ in bench.snaps]
    if seen != bench.model.snap_headers:
        problems.append(f"headers (cycle, seq, bank) {seen}, expected {bench.model.snap_headers}")
    for (_, header, entries), (seq, bank, wanted) in zip(bench.snaps, bench.model.snaps):
        for pattern in range(32):
            expected = dict(wanted[pattern], rsvd=0)
            if entries[pattern] != expected:
                problems.append(f"sector {seq} bank {bank} pattern {pattern}: seen {entries[pattern]}, "
                                f"expected {expected}")
    return problems


async def load(bench, bank_index, **inputs):
    return await bench.tick(ctl={"valid": 1, "sos": 1, "bank_load": 1, "bank": bank_index}, **inputs)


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


def data_word(bank, bits=0, llr=None, y=None, sos=0, erase=0):
    return {"ctl": dict(CTL.zero(), valid=1, bank=bank, sos=sos, erase=erase), "hard": bits,
            "llr": [v & 0x3F for v in (llr or [0] * 8)], "y": [v & 0xFF for v in (y or [0] * 8)]}


def close_word(bank, seq=0, snap_en=0):
    return {"ctl": dict(CTL.zero(), valid=1, empty=1, close=1, bank=bank, seq=seq, snap_en=snap_en),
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


def noisy_words(rng, bank, count, g1, g2, sigma=3.0, zero_rate=0.03, erase_rate=0.0, history=(0, 0)):
    """Data words of a sector: random bits on the target with noise, some LLRs zero and some bits erased."""
    bits = list(history)
    words = []
    for number in range(count):
        lanes, llr, y, erase = [], [], [], 0
        for lane in range(8):
            bit = rng.randint(0, 1)
            bits.append(bit)
            level = [2 * b - 1 for b in bits[-1:-4:-1]]
            ideal = level[0] + g1 / 256 * level[1] + g2 / 256 * level[2]
            erased = rng.random() < erase_rate
            erase |= int(erased) << lane
            lanes.append(bit)
            y.append(max(-128, min(127, round(16 * ideal + rng.gauss(0, sigma)))))
            llr.append(0 if erased or rng.random() < zero_rate else rng.choice([-1, 1]) * rng.randint(1, 31))
        words.append(data_word(bank, sum(b << i for i, b in enumerate(lanes)), llr, y, sos=int(number == 0),
                               erase=erase))
    return words


def ones_word(bank, table, offset=0, llr=None, sos=0):
    """Eight 1 bits, every one in pattern 31, with samples off the pattern's mean by offset."""
    ideal = int(round(int(table.means[0, 31]) / 4))
    return data_word(bank, 0xFF, llr or [9] * 8, [ideal + offset] * 8, sos=sos)


async def feed(bench, rng, schedule, banks, cycles=None, rate=0.5):
    """Drive the decision words and other inputs of schedule ({cycle: inputs}) with requests beside them."""
    start = bench.cycle
    last = max(schedule) if schedule else start
    cycles = cycles if cycles is not None else last - start + 40
    return await run_requests(bench, rng, cycles, banks, lambda cycle, request: None,
                              lambda now: schedule.get(now, {}), rate=rate)


def matching_versions(bench, cycle, request, seen):
    """First request cycles of the model's tables of the bank that give the seen metric set."""
    y = signed_samples(request)
    return [first for first, table in bench.model.versions[request["bank"]]
            if seen is not None and list(table.bm4(y, request["zero_info"])) == list(seen)]


def check_model(bench):
    """Finish the copy model and compare every metric set and save-buffer write with it."""
    bench.finish_model()
    problems = snapshot_problems(bench)
    for problem in problems[:8]:
        cocotb.log.error(problem)
    failures = compare_sets(bench, bench.sets, model_expect(bench))
    for cycle, engine, request, *_ in failures[:3]:
        seen = next(set_ for c, e, _, set_ in bench.sets if c == cycle and e == engine)
        versions = [first for first, _ in bench.model.versions[request["bank"]]]
        cocotb.log.error(f"cycle {cycle} bank {request['bank']}: the model's tables start at {versions}, "
                         f"the seen set matches those from {matching_versions(bench, cycle, request, seen)}, "
                         f"loads of the bank in {bench.model.loads[request['bank']]}")
    report(failures)
    assert not problems, f"{len(problems)} snapshot differences"


def adapting_bank(entries, g1=200, g2=48, est=None, **control):
    settings = {"mean_shift": 0, "var_shift": 0, "mean_en": 0, "pred_en": 0, "var_en": 0}
    settings.update(control)
    return make_bank(entries, g1, g2, est or [0] * 8, settings)


@cocotb.test()
async def adaptation_and_snapshot(dut):
    """Every adaptation on, words back to back with requests beside them, then the snapshot at the close.

    The expected entries, tables and save-buffer write come from the copy model with
    variance votes on every bit (the earlier form of this test stepped one bit per word).
    """
    rng = random.Random(6)
    bench = Bench(dut)
    await bench.start()
    entries = []
    for _ in range(32):
        ivar = rng.randint(6, 24)
        entries.append({"rsvd": 0, "w1": rng.randint(-20, 20), "w2": rng.randint(-10, 10),
                        "m0": rng.randint(-8, 8), "m1": rng.randint(-8, 8), "m2": rng.randint(-8, 8),
                        "ivar": ivar, "lvar": ddnp.log_variance(ivar)})
    est = [rng.randint(-20, 20) for _ in range(8)]
    bench.set_bank(1, adapting_bank(entries, est=est, mean_shift=1, var_shift=2, mean_en=1, pred_en=1, var_en=1))
    await load(bench, 1)
    await settle(bench, 20)

    words = noisy_words(rng, 1, 40, 200, 48)
    start = bench.cycle + 2
    schedule = {start + number: {"dec": word} for number, word in enumerate(words)}
    schedule[start + len(words)] = {"dec": close_word(1, seq=5, snap_en=1)}
    await feed(bench, rng, schedule, [1], cycles=len(words) + 80)
    check_model(bench)
    assert len(bench.snaps) == 1, "no snapshot after the close"
    changed = sum(1 for seen, loaded in zip(bench.snaps[0][2], entries) if dict(seen, rsvd=0) != loaded)
    assert changed >= 10, f"only {changed} entries adapted"


@cocotb.test()
async def adaptation_limits(dut):
    """Steps at the limits of every field saturate, and ivar 0 moves to 1 at its first step.

    The earlier form of this test stepped ivar by one LSB a bit; it now steps ivar_fine by the
    sum of the word's votes, and the copy model gives the expected entries.
    """
    rng = random.Random(7)
    bench = Bench(dut)
    await bench.start()
    entries = [{"rsvd": 0, "w1": rng.choice([-128, 127, 0]), "w2": rng.choice([-128, 127, 0]),
                "m0": rng.choice([-128, 127]), "m1": rng.choice([-128, 127]), "m2": rng.choice([-128, 127]),
                "ivar": rng.choice([0, 1, 255]), "lvar": 0} for _ in range(32)]
    bench.set_bank(2, adapting_bank(entries, 511, -512, [rng.choice([-128, 127]) for _ in range(8)],
                                    mean_en=1, pred_en=1, var_en=1))
    bench.set_bank(0, make_bank(plausible_entries(rng), 200, 48, [0] * 8))
    await load(bench, 2)
    await load(bench, 0)
    await settle(bench, 40)

    schedule = {}
    start = bench.cycle + 2
    for number in range(16):
        bits = [rng.randint(0, 1) for _ in range(8)]
        word = data_word(2, sum(b << i for i, b in enumerate(bits)), [rng.randint(1, 31) for _ in range(8)],
                         [rng.choice([-128, 127, 0, 1, -1]) for _ in range(8)], sos=int(number == 0))
        schedule[start + number] = {"dec": word}
    schedule[start + 40] = {"dec": close_word(2, seq=9, snap_en=1)}
    schedule[start + 70] = {"dec": close_word(0, seq=10, snap_en=1)}
    await feed(bench, rng, schedule, [0, 2])
    check_model(bench)
    assert [header["bank"] for _, header, _ in bench.snaps] == [2, 0]


@cocotb.test()
async def every_bit_votes(dut):
    """Several bits of one pattern in one word: their votes are summed onto ivar with its fraction."""
    rng = random.Random(10)
    bench = Bench(dut)
    await bench.start()
    entries = [ddnp.default_entry() for _ in range(32)]
    bench.set_bank(0, adapting_bank(entries, var_en=1))
    await load(bench, 0)
    await settle(bench, 20)
    table = ddnp.Table.from_bank(bench.banks[0])

    # four words of pattern 31 near its mean: 4, 8, 8 and 8 votes up from ivar_fine 68
    start = bench.cycle + 2
    schedule = {start + number: {"dec": ones_word(0, table, sos=int(number == 0))} for number in range(4)}
    schedule[start + 4] = {"dec": close_word(0, seq=1, snap_en=1)}

    # then runs and alternations, which put two to eight bits of a pattern in a word
    second = start + 30
    patterns = [0x00, 0xFF, 0x55, 0xAA, 0x33, 0xCC, 0x0F, 0xF0, 0x77, 0x88, 0x5A, 0xA5]
    for number in range(48):
        bits = patterns[number % len(patterns)]
        word = noisy_words(rng, 0, 1, 200, 48, sigma=rng.choice([1.0, 4.0, 9.0]), zero_rate=0.0)[0]
        word.update(hard=bits)
        word["ctl"]["sos"] = int(number == 0)
        schedule[second + number] = {"dec": word}
    schedule[second + 48] = {"dec": close_word(0, seq=2, snap_en=1)}
    await feed(bench, rng, schedule, [0], rate=0.6)
    check_model(bench)
    first = bench.snaps[0][2][31]
    assert (first["ivar"], first["lvar"]) == (12, ddnp.log_variance(12)), f"pattern 31 after 28 votes: {first}"


@cocotb.test()
async def saturation_with_eight_votes(dut):
    """ivar 255 with eight votes up and ivar 1 with eight down hold, and keep their loaded lvar."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    high = [ddnp.default_entry(ivar=255, lvar=0) for _ in range(32)]
    low = [ddnp.default_entry(ivar=1, lvar=7) for _ in range(32)]
    bench.set_bank(0, adapting_bank(high, var_en=1))
    bench.set_bank(1, adapting_bank(low, var_en=1))
    await load(bench, 0)
    await load(bench, 1)
    await settle(bench, 60)
    tables = [ddnp.Table.from_bank(bench.banks[bank]) for bank in (0, 1)]

    start = bench.cycle + 2
    schedule = {}
    for number in range(6):
        schedule[start + 2 * number] = {"dec": ones_word(0, tables[0], sos=int(number == 0))}
    schedule[start + 12] = {"dec": close_word(0, seq=3, snap_en=1)}
    for number in range(6):
        schedule[start + 13 + number] = {"dec": ones_word(1, tables[1], offset=-60, sos=int(number == 0))}
    schedule[start + 19] = {"dec": close_word(1, seq=4, snap_en=1)}
    await feed(bench, rng, schedule, [0, 1])
    check_model(bench)
    assert bench.snaps[0][2][31]["ivar"] == 255 and bench.snaps[0][2][31]["lvar"] == 0
    assert bench.snaps[1][2][31]["ivar"] == 1 and bench.snaps[1][2][31]["lvar"] == 7
    assert [len(versions) for versions in bench.model.versions[:2]] == [1, 1], "a held entry queued a build"


@cocotb.test()
async def loaded_ivar_zero(dut):
    """A loaded ivar of 0 gives metrics of lvar alone, holds while the gate is closed, and steps to 1."""
    rng = random.Random(12)
    bench = Bench(dut)
    await bench.start()
    zero = [ddnp.default_entry(ivar=0, lvar=30) for _ in range(32)]
    bench.set_bank(0, adapting_bank(zero, var_en=1))
    bench.set_bank(1, adapting_bank(zero, var_en=1, var_shift=15))
    bench.set_bank(2, make_bank(plausible_entries(rng), 200, 48, [0] * 8))
    for bank in range(3):
        await load(bench, bank)
    await settle(bench, 80)
    table = ddnp.Table.from_bank(bench.banks[0])

    def lvar_only(cycle, request):
        return [0 if request["zero_info"] == 3 else 30 * (2 - bin(request["zero_info"]).count("1"))] * 64

    failures = await run_requests(bench, rng, 30, [0, 1], lvar_only)
    report(failures)

    # 20 words on bank 2 move the LFSR past bit 16, so the gate of bank 1 then stays closed
    start = bench.cycle + 2
    schedule = {start + number: {"dec": word} for number, word in enumerate(noisy_words(rng, 2, 20, 200, 48))}
    schedule[start + 20] = {"dec": close_word(2)}
    for number in range(8):
        schedule[start + 21 + number] = {"dec": ones_word(1, table, sos=int(number == 0))}
    schedule[start + 29] = {"dec": close_word(1, seq=6, snap_en=1)}
    schedule[start + 30] = {"dec": ones_word(0, table, sos=1)}
    schedule[start + 31] = {"dec": close_word(0, seq=7, snap_en=1)}
    await feed(bench, rng, schedule, [0, 1])
    check_model(bench)
    held, stepped = bench.snaps[0][2][31], bench.snaps[1][2][31]
    assert (held["ivar"], held["lvar"]) == (0, 30), f"bank 1 with its gate closed: {held}"
    assert (stepped["ivar"], stepped["lvar"]) == (1, ddnp.log_variance(1)), f"bank 0 after four votes: {stepped}"


@cocotb.test()
async def gate_closed(dut):
    """With both gates closed nothing moves, and no build is queued."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    entries = plausible_entries(rng)
    for entry in entries:
        entry["lvar"] = ddnp.log_variance(max(entry["ivar"], 1))
    bench.set_bank(0, adapting_bank(entries, mean_en=1, pred_en=1, var_en=1, mean_shift=15, var_shift=15))
    bench.set_bank(2, make_bank(plausible_entries(rng), 200, 48, [0] * 8))
    await load(bench, 0)
    await load(bench, 2)
    await settle(bench, 60)

    start = bench.cycle + 2
    schedule = {start + number: {"dec": word} for number, word in enumerate(noisy_words(rng, 2, 20, 200, 48))}
    schedule[start + 20] = {"dec": close_word(2)}
    for number, word in enumerate(noisy_words(rng, 0, 32, 200, 48, sigma=8.0)):
        schedule[start + 21 + number] = {"dec": word}
    schedule[start + 53] = {"dec": close_word(0, seq=8, snap_en=1)}
    await feed(bench, rng, schedule, [0])
    check_model(bench)
    assert [dict(entry, rsvd=0) for entry in bench.snaps[0][2]] == [dict(entry, rsvd=0) for entry in entries]
    assert len(bench.model.versions[0]) == 1


@cocotb.test()
async def erased_bits_and_zero_llrs(dut):
    """Erased bits and zero LLRs take their bit and the two after it out of the votes and the mean steps."""
    rng = random.Random(14)
    bench = Bench(dut)
    await bench.start()
    entries = [ddnp.default_entry() for _ in range(32)]
    bench.set_bank(1, adapting_bank(entries, mean_en=1, pred_en=1, var_en=1))
    await load(bench, 1)
    await settle(bench, 20)
    start = bench.cycle + 2
    words = noisy_words(rng, 1, 64, 200, 48, sigma=5.0, zero_rate=0.08, erase_rate=0.08)
    schedule = {start + number: {"dec": word} for number, word in enumerate(words)}
    schedule[start + len(words)] = {"dec": close_word(1, seq=11, snap_en=1)}
    await feed(bench, rng, schedule, [1])
    check_model(bench)


@cocotb.test()
async def next_sector_after_close(dut):
    """The next sector's word 0 on the same bank in the cycle after the close stays out of the snapshot."""
    rng = random.Random(15)
    bench = Bench(dut)
    await bench.start()
    entries = [ddnp.default_entry() for _ in range(32)]
    bench.set_bank(0, adapting_bank(entries, mean_en=1, var_en=1))
    await load(bench, 0)
    await settle(bench, 20)
    table = ddnp.Table.from_bank(bench.banks[0])
    start = bench.cycle + 2
    schedule = {start + number: {"dec": word} for number, word in enumerate(noisy_words(rng, 0, 12, 200, 48))}
    close_at = start + 12
    schedule[close_at] = {"dec": close_word(0, seq=12, snap_en=1)}
    schedule[close_at + 1] = {"dec": ones_word(0, table, offset=-20, sos=1)}
    schedule[close_at + 2] = {"dec": ones_word(0, table, offset=-20)}
    schedule[close_at + 3] = {"dec": close_word(0, seq=13, snap_en=1)}
    await feed(bench, rng, schedule, [0])
    check_model(bench)
    assert bench.snaps[0][0] == close_at + SNAP_DELAY
    assert bench.snaps[0][2][31] != bench.snaps[1][2][31], "the next sector's words did not step pattern 31"


@cocotb.test()
async def load_with_steps_in_flight(dut):
    """A load of a bank drops its steps still in flight; later words step the loaded copy."""
    rng = random.Random(16)
    bench = Bench(dut)
    await bench.start()
    entries = [ddnp.default_entry() for _ in range(32)]
    bench.set_bank(0, adapting_bank(entries, mean_en=1, pred_en=1, var_en=1))
    await load(bench, 0)
    await settle(bench, 20)
    fresh = [ddnp.default_entry(ivar=rng.randint(6, 12)) for _ in range(32)]
    start = bench.cycle + 2
    load_at = start + 12
    schedule = {start + number: {"dec": word} for number, word in enumerate(noisy_words(rng, 0, 20, 200, 48))}
    schedule[load_at]["ctl"] = {"valid": 1, "sos": 1, "bank_load": 1, "bank": 0}
    schedule[start + 20] = {"dec": close_word(0, seq=14, snap_en=1)}

    def extra(now):
        if now == load_at - 1:
            bench.set_bank(0, adapting_bank(fresh, mean_en=1, pred_en=1, var_en=1))
        return schedule.get(now, {})

    report(await run_requests(bench, rng, 80, [0], lambda cycle, request: None, extra, rate=0.5))
    check_model(bench)
    assert bench.model.dropped == 7, f"{bench.model.dropped} words dropped in the model"


@cocotb.test()
async def fraction_only_change(dut):
    """A step that moves only a fraction queues no build, so the next bank's build is not delayed."""
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.start()
    entries = [ddnp.default_entry() for _ in range(32)]
    bench.set_bank(0, adapting_bank(entries, var_en=1))
    bench.set_bank(1, random_bank(rng, plausible=True))
    await load(bench, 0)
    await load(bench, 1)
    await settle(bench, 30)
    table = ddnp.Table.from_bank(bench.banks[0])
    old1 = ddnp.Table.from_bank(bench.banks[1])
    new_g = (rng.randint(100, 250), rng.randint(-60, 60))
    new1 = ddnp.Table(ddnp.bank_entries(bench.banks[1]), *new_g, ddnp.bank_estimates(bench.banks[1]))

    start = bench.cycle + 2
    word_at = start + 6
    schedule = {
        start: {"tgt": {"valid": 1, "bank": 1, "tgt": [new_g[0] & 0x3FF, new_g[1] & 0x3FF]}},
        word_at: {"dec": ones_word(0, table, llr=[9, 9, 9, 9, 0, 9, 9, 9], sos=1)},   # one vote, lane 7
        word_at + 1: {"dec": close_word(0, seq=15, snap_en=1)},
    }
    switch = word_at + 1 + BOUNDARY_TO_START + BUILD_TO_USE

    def expect(cycle, request):
        if request["bank"] == 1:
            return (new1 if cycle >= switch else old1).bm4(signed_samples(request), request["zero_info"])
        return None

    failures = await run_requests(bench, rng, 60, [0, 1], expect, lambda now: schedule.get(now, {}), rate=1.0)
    report(failures)
    check_model(bench)
    assert bench.snaps[0][2][31]["ivar"] == 8 and len(bench.model.versions[0]) == 1


@cocotb.test()
async def request_around_table_swap(dut):
    """Requests in every cycle around the swap of a load build and of a boundary build see one table whole."""
    rng = random.Random(18)
    bench = Bench(dut)
    await bench.start()
    bench.set_bank(0, adapting_bank(plausible_entries(rng), var_en=1))
    await load(bench, 0)
    await settle(bench, 30)
    old = ddnp.Table.from_bank(bench.banks[0])
    second = random_bank(rng, plausible=True)
    new = ddnp.Table.from_bank(second)
    bench.set_bank(0, second)
    load_at = bench.cycle + 3
    switch = load_at + LOAD_TO_USE

    def expect_load(cycle, request):
        table = new if cycle >= switch else old
        return table.bm4(signed_samples(request), request["zero_info"])

    failures = await run_requests(bench, rng, 30, [0], expect_load,
                                  lambda now: {"ctl": {"valid": 1, "sos": 1, "bank_load": 1, "bank": 0}}
                                  if now == load_at else {}, rate=1.0)
    report(failures)

    # a boundary build after a window whose votes change ivar, with a target update beside it
    bench.set_bank(0, adapting_bank(ddnp.bank_entries(second), *ddnp.bank_target(second),
                                    ddnp.bank_estimates(second), var_en=1))
    await load(bench, 0)
    await settle(bench, 30)
    start = bench.cycle + 2
    words = noisy_words(rng, 0, 16, 200, 48, sigma=6.0, zero_rate=0.0)
    schedule = {start + number: {"dec": word} for number, word in enumerate(words)}
    schedule[start]["tgt"] = {"valid": 1, "bank": 0, "tgt": [180, 30]}
    await feed(bench, rng, schedule, [0], cycles=60, rate=1.0)
    check_model(bench)
    builds = [first for first, _ in bench.model.versions[0]]
    assert builds[-1] == start + 15 + BOUNDARY_TO_START + BUILD_TO_USE, f"build cycles {builds}"
    before, after = bench.model.versions[0][-2][1], bench.model.versions[0][-1][1]
    assert list(before.ivar) != list(after.ivar) and list(before.c) != list(after.c)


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
    bench.restart_model()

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
async def load_around_a_swap(dut):
    """A load of another bank in each cycle around the swap of a running build, with requests every cycle."""
    rng = random.Random(20)
    bench = Bench(dut)
    await bench.start()
    for bank in (0, 1):
        bench.set_bank(bank, random_bank(rng, plausible=True))
        await load(bench, bank)
        await settle(bench, 40)
    for offset in range(8, 16):
        bench.set_bank(0, random_bank(rng, plausible=True))
        bench.set_bank(1, random_bank(rng, plausible=True))
        first = bench.cycle + 2
        schedule = {first: {"ctl": {"valid": 1, "sos": 1, "bank_load": 1, "bank": 0}},
                    first + 1 + offset: {"ctl": {"valid": 1, "sos": 1, "bank_load": 1, "bank": 1}}}
        await feed(bench, rng, schedule, [0, 1], cycles=70, rate=1.0)
    check_model(bench)


@cocotb.test()
async def reset_with_steps_in_flight(dut):
    """A reset in the middle of adapting words and a load in the first cycle after it.

    The snapshot must hold the loaded entries with the steps of the words after the
    reset alone, taken with the LFSR and the word count as reset leaves them.
    """
    rng = random.Random(19)
    bench = Bench(dut)
    await bench.start()
    entries = [ddnp.default_entry() for _ in range(32)]
    bench.set_bank(1, adapting_bank(entries, mean_en=1, pred_en=1, var_en=1))
    await load(bench, 1)
    await settle(bench, 30)
    table = ddnp.Table.from_bank(bench.banks[1])
    for number in range(6):
        await bench.tick(dec=ones_word(1, table, offset=-20, sos=int(number == 0)))
    dut.rst_n.value = 0
    await bench.tick()
    await bench.tick()
    dut.rst_n.value = 1
    bench.restart_model()

    await load(bench, 1)
    await settle(bench, 30)
    start = bench.cycle + 2
    schedule = {start + number: {"dec": word} for number, word in enumerate(noisy_words(rng, 1, 24, 200, 48))}
    schedule[start + 24] = {"dec": close_word(1, seq=16, snap_en=1)}
    await feed(bench, rng, schedule, [1])
    check_model(bench)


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
