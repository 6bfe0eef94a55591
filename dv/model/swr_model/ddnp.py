import numpy as np

from .fixed import CTL, PKG, round_shift, sat, wrap

PATTERNS = 32
ENTRY = PKG["swr_ddnp_entry_t"]
CONTROL = PKG["swr_ddnp_ctl_par_t"]
ERROR_MAX = 127
BM2_MAX = 1023
LOG_TABLE = (0, 60, 114, 163, 208, 249, 287, 322)
IVAR_MEDIAN = 14906
LFSR_TAPS = (32, 22, 2, 1)

# Weights in eighths over run classes 1, 2, 3, 4+ when the run reaches the oldest bit
OPEN_RUN_WEIGHTS = {1: (4, 2, 1, 1), 2: (0, 4, 2, 2), 3: (0, 0, 4, 4)}


# BANK FIELDS


def bank_entries(bank):
    """The 32 entries of a bank dict as dicts, pattern 0 first."""
    return [ENTRY.unpack(word) for word in bank["ddnp"]["table_bits"]]


def bank_target(bank):
    g1, g2 = bank["eq"]["tgt"]  # element 0 is the lower field
    return wrap(g1, 10), wrap(g2, 10)


def bank_estimates(bank):
    return [wrap(value, 8) for value in bank["lts"]["est"]]


def pattern_bit(pattern, age):
    return (pattern >> age) & 1


def log_variance(ivar):
    ivar = int(ivar)
    if ivar <= 0:
        raise ValueError("ivar must be positive")
    lead = ivar.bit_length() - 1
    fraction = (ivar >> (lead - 3)) & 7 if lead >= 3 else (ivar << (3 - lead)) & 7
    return ((8 - lead) * 355 - LOG_TABLE[fraction] + 16) >> 5


# TABLE CONSTRUCTION


def run_weights(pattern, q):
    """Class weights (eighths, run 1..4+) of the transition into bit k-q."""
    level = pattern_bit(pattern, q + 1)
    run = 0
    for age in range(q + 1, 5):
        if pattern_bit(pattern, age) != level:
            break
        run += 1
    else:
        if run < 4:
            return OPEN_RUN_WEIGHTS[run]
    weights = [0, 0, 0, 0]
    weights[min(run, 4) - 1] = 8
    return tuple(weights)


def shift_terms(pattern, est):
    """Signed shifts E[0..3] of the pattern's transitions, LSB 1/2048 T."""
    terms = []
    for q in range(4):
        if pattern_bit(pattern, q) == pattern_bit(pattern, q + 1):
            terms.append(0)
            continue
        sign = 2 * pattern_bit(pattern, q) - 1
        polarity = 1 - pattern_bit(pattern, q)
        weights = run_weights(pattern, q)
        terms.append(sign * sum(w * int(est[4 * polarity + r]) for r, w in enumerate(weights)))
    return terms


class Table:
    """Working table of one copy: the five lane fields and the effective means."""

    def __init__(self, entries, g1, g2, est):
        self.entries = [dict(entry) for entry in entries]
        self.g1, self.g2 = int(g1), int(g2)
        self.est = [int(value) for value in est]
        self.w1 = np.zeros(PATTERNS, np.int64)
        self.w2 = np.zeros(PATTERNS, np.int64)
        self.c = np.zeros(PATTERNS, np.int64)
        self.ivar = np.zeros(PATTERNS, np.int64)
        self.lvar = np.zeros(PATTERNS, np.int64)
        self.means = np.zeros((3, PATTERNS), np.int64)
        for pattern, entry in enumerate(self.entries):
            self._build(pattern, entry)

    def _build(self, pattern, entry):
        shifts = shift_terms(pattern, self.est) + [0]
        level = [2048 * (2 * pattern_bit(pattern, q) - 1) - shifts[q] - (shifts[q - 1] if q else 0) for q in range(5)]
        residual = (entry["m0"], entry["m1"], entry["m2"])
        for j in range(3):
            x = 256 * level[j] + self.g1 * level[j + 1] + self.g2 * level[j + 2]
            self.means[j, pattern] = sat(round_shift(x, 13) + residual[j], 10)
        w1, w2 = entry["w1"], entry["w2"]
        whitened = 128 * self.means[0, pattern] - w1 * self.means[1, pattern] - w2 * self.means[2, pattern]
        self.w1[pattern] = w1
        self.w2[pattern] = w2
        self.c[pattern] = round_shift(int(whitened), 7)
        self.ivar[pattern] = entry["ivar"]
        self.lvar[pattern] = entry["lvar"]

    @classmethod
    def from_bank(cls, bank):
        g1, g2 = bank_target(bank)
        return cls(bank_entries(bank), g1, g2, bank_estimates(bank))

    # BRANCH METRICS

    def bm2(self, y0, y1, y2):
        """Radix-2 metrics of all 32 patterns, or [..., 32] for sample arrays."""
        y0 = np.asarray(y0, np.int64)[..., None]
        y1 = np.asarray(y1, np.int64)[..., None]
        y2 = np.asarray(y2, np.int64)[..., None]
        error = 128 * y0 - self.w1 * y1 - self.w2 * y2 - 32 * self.c
        error = np.clip(round_shift(error, 7), -ERROR_MAX, ERROR_MAX)
        return np.minimum(BM2_MAX, round_shift(error * error * self.ivar, 7) + self.lvar)

    def bm4(self, y, zero_info=0):
        """The 64 radix-4 metrics of one request, index {state, bit k, bit k+1}."""
        first = self.bm2(y[2], y[1], y[0]) if not zero_info & 1 else np.zeros(PATTERNS, np.int64)
        second = self.bm2(y[3], y[2], y[1]) if not zero_info & 2 else np.zeros(PATTERNS, np.int64)
        index = np.arange(64)
        return first[index >> 1] + second[index & 31]


def default_entry(ivar=8, lvar=None):
    return {"rsvd": 0, "lvar": log_variance(ivar) if lvar is None else lvar, "ivar": ivar,
            "m2": 0, "m1": 0, "m0": 0, "w2": 0, "w1": 0}


def pack_entries(entries):
    return [ENTRY.pack(entry) for entry in entries]


# ADAPTATION

FRACTION_BITS = 3
LOAD_FRACTION = 4        # half an ivar LSB
IVAR_FINE_MIN = 8
IVAR_FINE_MAX = 2047


class Lfsr:
    """32-bit Fibonacci LFSR, taps 32, 22, 2 and 1, shifting toward the high bits."""

    def __init__(self, state=1):
        self.state = state

    def step(self):
        feedback = 0
        for tap in LFSR_TAPS:
            feedback ^= (self.state >> (tap - 1)) & 1
        self.state = ((self.state << 1) | feedback) & 0xFFFFFFFF

    def low_zero(self, count, first=0):
        return (self.state >> first) & ((1 << count) - 1) == 0


def _sign(value):
    return (value > 0) - (value < 0)


def whitened_error(entry, means, samples):
    """Noise n[0..2], e13 and the vote energy q of one bit, from M[0..2] and y[k], y[k-1], y[k-2]."""
    noise = [4 * int(samples[j]) - int(means[j]) for j in range(3)]
    e13 = 128 * noise[0] - entry["w1"] * noise[1] - entry["w2"] * noise[2]
    e6 = sat(round_shift(e13, 7), 12)
    return noise, e13, e6 * e6 * entry["ivar"]


def gates(control, lfsr):
    """Mean and variance gates of a word, from the LFSR before the word's own shift."""
    return lfsr.low_zero(control["mean_shift"]), lfsr.low_zero(control["var_shift"], 16)


def word_steps(entries, means, bits, llrs, samples, word_number, control, gate):
    """Steps of one data word as {pattern: {field: increment}}, from the inputs read for it.

    bits, llrs and samples hold 16 lanes, the previous data word first. means is
    [3, 32] from the working table, gate the (mean, variance) gates of the word.
    Every usable bit votes on its pattern's ivar under the variance gate, and the
    bit of lane word_number mod 8 also steps its means and taps under the mean gate.
    """
    mean_gate, var_gate = gate
    steps = {}
    for lane in range(8):
        here = 8 + lane
        if 8 * word_number + lane < 4 or any(llrs[here - age] == 0 for age in range(3)):
            continue
        pattern = sum(int(bits[here - age]) << age for age in range(5))
        entry = entries[pattern]
        noise, e13, energy = whitened_error(entry, [means[j][pattern] for j in range(3)],
                                            [samples[here - age] for age in range(3)])
        step = steps.setdefault(pattern, {})
        if control["var_en"] and var_gate:
            step["votes"] = step.get("votes", 0) + (energy < IVAR_MEDIAN) - (energy > IVAR_MEDIAN)
        if lane == word_number % 8 and mean_gate:
            if control["mean_en"]:
                for j, name in enumerate(("m0", "m1", "m2")):
                    step[name] = _sign(noise[j])
            if control["pred_en"]:
                step["w1"] = _sign(e13) * _sign(noise[1])
                step["w2"] = _sign(e13) * _sign(noise[2])
    return steps


def land_step(entry, fraction, step):
    """Add one pattern's step to an entry as it stands.

    Returns the new fraction and whether an integer field changed, which is what
    marks the copy for a build.
    """
    before = dict(entry)
    votes = step.get("votes", 0)
    if votes:
        fine = min(IVAR_FINE_MAX, max(IVAR_FINE_MIN, (entry["ivar"] << FRACTION_BITS) + fraction + votes))
        fraction = fine & ((1 << FRACTION_BITS) - 1)
        if fine >> FRACTION_BITS != entry["ivar"]:
            entry["ivar"] = fine >> FRACTION_BITS
            entry["lvar"] = log_variance(entry["ivar"])
    for name, change in step.items():
        if name != "votes":
            entry[name] = sat(entry[name] + change, 8)
    return fraction, entry != before


class Adapter:
    """Adaptation of one bank's entries from its sectors' data words, with no pipeline delay.

    The caller passes the effective means ([3, 32]) of the working table in force.
    The LFSR is shared by every bank, as in the unit.
    """

    def __init__(self, entries, control, lfsr):
        self.entries = [dict(entry) for entry in entries]
        self.fractions = [LOAD_FRACTION] * PATTERNS
        self.control = dict(control)
        self.lfsr = lfsr
        self.previous = None
        self.word_number = 0
        self.changed = False

    def word(self, hard, llr, y, means):
        """One data word: hard bits, LLRs and samples of lanes 0..7."""
        previous = self.previous or ([0] * 8, [0] * 8, [0] * 8)
        steps = word_steps(self.entries, means, list(previous[0]) + list(hard), list(previous[1]) + list(llr),
                           list(previous[2]) + list(y), self.word_number, self.control,
                           gates(self.control, self.lfsr))
        for pattern, step in steps.items():
            self.fractions[pattern], changed = land_step(self.entries[pattern], self.fractions[pattern], step)
            self.changed |= changed
        self.lfsr.step()
        self.previous = (list(hard), list(llr), list(y))
        self.word_number += 1

    def close(self):
        self.previous = None
        self.word_number = 0


# WORKING COPIES

BUILD_SWAP = 12          # cycles from a build start to the swap of w1, w2, the means and c
MEANS_VISIBLE = 13       # cycles from a build start to the first adaptation read of the new means
BUILD_VISIBLE = 12       # cycles from a build start to the first request on the port that sees the table
BUILD_SPACING = 17       # cycles between two build starts at the least
SWAP_CYCLES = 4
BOUNDARY_DELAY = 7       # cycles from the word that ends a window to its boundary
BUILD_DELAY = 9          # cycles from that word to the start of the build it queues
STEP_READ = 1            # cycles from a data word to the read of its step's inputs
STEP_LAND = 6            # cycles from a data word to the end of the cycle its step lands in
SNAP_READ = 6            # cycles from a close word to the end of the cycle whose entries are written
SNAP_DELAY = 8           # cycles from a close word to the save-buffer header


def _ctl_dict(ctl):
    return CTL.unpack(ctl) if isinstance(ctl, int) else ctl


class Copies:
    """The three working copies of swr_ddnp, cycle by cycle.

    Feed ctl() with every eq_det_ctl word, target() and estimates_update() with the
    tagged updates and decision() with every det_dec_word word, in cycle order, then
    call finish(). versions[bank] then lists (first request cycle, Table) of every
    table the lanes used, snaps the expected save-buffer writes as (seq, bank,
    entries) and snap_headers their (header cycle, seq, bank). A request cycle is
    the cycle in which the request is on the lane's port.
    """

    def __init__(self, banks):
        self.banks = banks
        self.lfsr = Lfsr()
        self.events = []
        self.order = 0

    def _event(self, cycle, rank, kind, *data):
        self.events.append((cycle, rank, self.order, kind, data))
        self.order += 1

    # INPUT EVENTS

    def ctl(self, cycle, ctl, bank=None):
        """A word on eq_det_ctl; bank, if given, is the bank's registers at that cycle."""
        if ctl.get("valid") and ctl.get("bank_load"):
            self._event(cycle, 0, "load", int(ctl["bank"]), bank)

    def target(self, cycle, update):
        if update.get("valid"):
            self._event(cycle, 1, "target", int(update["bank"]),
                        (wrap(update["tgt"][0], 10), wrap(update["tgt"][1], 10)))

    def estimates_update(self, cycle, update):
        if update.get("valid"):
            self._event(cycle, 1, "estimates", int(update["bank"]), [wrap(v, 8) for v in update["est"]])

    def decision(self, cycle, word):
        self._event(cycle, 2, "word", word)

    # SIMULATION

    def finish(self):
        banks = range(len(self.banks))
        self.entries = [None for _ in banks]
        self.fractions = [None for _ in banks]
        self.control = [None for _ in banks]
        self.targets = [(0, 0) for _ in banks]
        self.estimates = [[0] * 8 for _ in banks]
        self.pending_target = [None for _ in banks]
        self.pending_estimates = [None for _ in banks]
        self.changed = [False for _ in banks]
        self.versions = [[] for _ in banks]
        self.snaps = []
        self.snap_headers = []
        self.loads = [[] for _ in banks]  # load cycles of each bank
        self.dropped = 0                  # words whose steps a load dropped
        queue = []                        # (earliest start, bank) waiting for the builder
        build = None                      # (start, bank, entries read so far, target, estimates)
        last_start = -BUILD_SPACING
        history = None                    # previous data word of the sector, for the patterns
        word_number = 0
        window_words = 0
        reads = []                        # (read cycle, word cycle, bank, lanes, word number, control, gates)
        pending_steps = []                # (landing cycle, word cycle, bank, steps)
        boundaries = []                   # (boundary cycle, earliest build start)
        snap_at = []                      # (read cycle, seq, bank)

        events = sorted(self.events)
        cycle = events[0][0] if events else 0
        end = (events[-1][0] if events else 0) + 64
        index = 0
        while cycle <= end:
            # loads of this cycle; tagged updates wait until after the boundaries
            arrived = []
            while index < len(events) and events[index][0] == cycle and events[index][1] < 2:
                _, _, _, kind, data = events[index]
                index += 1
                if kind == "load":
                    bank = data[0]
                    par = data[1] if data[1] is not None else self.banks[bank]
                    self.entries[bank] = bank_entries(par)
                    self.fractions[bank] = [LOAD_FRACTION] * PATTERNS
                    self.control[bank] = CONTROL.unpack(CONTROL.pack(par["ddnp"]["ctl"]))
                    self.targets[bank] = bank_target(par)
                    self.estimates[bank] = bank_estimates(par)
                    self.pending_target[bank] = None
                    self.pending_estimates[bank] = None
                    self.loads[bank].append(cycle)
                    start = cycle + 1
                    if build is not None:
                        # A build whose swap falls in the cycle the load's build would start is aborted too,
                        # so a swap under way delays that start by 3 cycles at most.
                        if cycle + 1 <= build[0] + BUILD_SWAP:
                            queue.append((cycle + 1, build[1]))
                            build = None
                        else:
                            start = max(start, build[0] + BUILD_SWAP + SWAP_CYCLES)
                    queue = [(at, b) for at, b, *rest in queue if b != bank]
                    queue.insert(0, (start, bank, "load"))
                else:
                    arrived.append((kind, data))

            # decision words of this cycle; the LFSR and the control word are read here
            while index < len(events) and events[index][0] == cycle:
                _, _, _, _, (word,) = events[index]
                index += 1
                ctl = _ctl_dict(word["ctl"])
                if not ctl.get("valid"):
                    continue
                bank = int(ctl["bank"])
                if not ctl.get("empty"):
                    hard = word["hard"]
                    hard = [(hard >> lane) & 1 for lane in range(8)] if isinstance(hard, int) else list(hard)
                    current = (hard, [wrap(int(v), 6) for v in word["llr"]], [wrap(int(v), 8) for v in word["y"]])
                    previous = history or ([0] * 8, [0] * 8, [0] * 8)
                    lanes = tuple(previous[part] + current[part] for part in range(3))
                    if self.control[bank] is not None:
                        control = dict(self.control[bank])
                        reads.append((cycle + STEP_READ, cycle, bank, lanes, word_number, control,
                                      gates(control, self.lfsr)))
                    self.lfsr.step()
                    history = current
                    word_number += 1
                    window_words += 1
                if ctl.get("close"):
                    history = None
                    word_number = 0
                    if ctl.get("snap_en"):
                        snap_at.append((cycle + SNAP_READ, int(ctl["seq"]), bank))
                        self.snap_headers.append((cycle + SNAP_DELAY, int(ctl["seq"]), bank))
                if ctl.get("close") or window_words == 16:
                    window_words = 0
                    boundaries.append((cycle + BOUNDARY_DELAY, cycle + BUILD_DELAY))

            # builder
            # A load starts once any swap under way has finished; other builds keep their spacing.
            if build is None and queue:
                loads = [item for item in queue if len(item) == 3 and item[0] <= cycle]
                ready = [item for item in queue if item[0] <= cycle and cycle >= last_start + BUILD_SPACING]
                chosen = (loads or ready)[:1]
                if chosen:
                    queue.remove(chosen[0])
                    bank = chosen[0][1]
                    build = (cycle, bank, [None] * PATTERNS, self.targets[bank], list(self.estimates[bank]))
                    self.changed[bank] = False
                    last_start = cycle
            if build is not None:
                start, bank, read, target, estimates = build
                offset = cycle - start
                if offset < 8:
                    for pattern in range(4 * offset, 4 * offset + 4):
                        read[pattern] = dict(self.entries[bank][pattern])
                if offset == BUILD_SWAP:
                    table = Table(read, *target, estimates)
                    table.swap = start + MEANS_VISIBLE
                    self.versions[bank].append((start + BUILD_VISIBLE, table))
                if offset == BUILD_SWAP + SWAP_CYCLES - 1:
                    build = None

            # boundaries
            for at, build_at in [b for b in boundaries if b[0] == cycle]:
                for bank in banks:
                    if self.entries[bank] is None:
                        continue
                    if self.pending_target[bank] is not None:
                        self.targets[bank] = self.pending_target[bank]
                        self.pending_target[bank] = None
                        self.changed[bank] = True
                    if self.pending_estimates[bank] is not None:
                        self.estimates[bank] = self.pending_estimates[bank]
                        self.pending_estimates[bank] = None
                        self.changed[bank] = True
                    if self.changed[bank] and all(b != bank for _, b, *rest in queue):
                        queue.append((build_at, bank))
                queue.sort(key=lambda item: (len(item) == 2, item[1]))
            boundaries = [b for b in boundaries if b[0] != cycle]

            # updates that arrived in this cycle are taken by the next boundary
            for kind, data in arrived:
                if kind == "target":
                    self.pending_target[data[0]] = data[1]
                else:
                    self.pending_estimates[data[0]] = data[1]

            # step inputs read this cycle, as the entries and the working table stand
            for read in [r for r in reads if r[0] == cycle]:
                _, word_cycle, bank, (bits, llrs, samples), number, control, gate = read
                steps = word_steps(self.entries[bank], self._means_at(bank, cycle), bits, llrs, samples, number,
                                   control, gate)
                pending_steps.append((word_cycle + STEP_LAND, word_cycle, bank, steps))
            reads = [r for r in reads if r[0] != cycle]

            # steps that land at the end of this cycle, less those a load dropped
            for landing, word_cycle, bank, steps in [item for item in pending_steps if item[0] == cycle]:
                if any(word_cycle <= load <= landing for load in self.loads[bank]):
                    self.dropped += 1
                    continue
                for pattern, step in steps.items():
                    self.fractions[bank][pattern], changed = land_step(self.entries[bank][pattern],
                                                                       self.fractions[bank][pattern], step)
                    self.changed[bank] |= changed
            pending_steps = [item for item in pending_steps if item[0] != cycle]

            # snapshots take the entries as they stand at the end of the cycle
            for at, seq, bank in [item for item in snap_at if item[0] == cycle]:
                self.snaps.append((seq, bank, [dict(e) for e in self.entries[bank]]))
            snap_at = [item for item in snap_at if item[0] != cycle]
            cycle += 1
        return self

    def _means_at(self, bank, cycle):
        current = None
        for _, table in self.versions[bank]:
            if table.swap <= cycle:
                current = table
        if current is None:
            raise ValueError(f"bank {bank}: a step in cycle {cycle} reads a working table that was never built")
        return current.means

    def table_at(self, bank, cycle):
        """The working table that a request on the lane's port in cycle sees."""
        current = None
        for start, table in self.versions[bank]:
            if start <= cycle:
                current = table
        return current
