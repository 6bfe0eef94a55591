from dataclasses import dataclass, field

LANES = 8
FLAG_DELAY = 4
EVENT_DELAY = 2
ALL_LANES = (1 << LANES) - 1
ADC_MAX = 31
ADC_MIN = -32
RUN_MAX = 15
COUNT_MAX = 255
WORDS_MAX = 65535
BEFORE_MAX = 2
COMPLETE_DELAY = 4       # cycles from the in-sector flag clearing to complete counts
SHOW_DELAY = 5           # a done in cycle D shows the words w with t(w) + SHOW_DELAY <= D
STORE_RECORDS = 8


# PARAMETERS


@dataclass
class TadParams:
    sat_count: int = 0
    sat_margin: int = 0
    jump_thresh: int = 0
    level_shift: int = 0
    md_shift: int = 0
    md_frac: int = 0
    md_len: int = 0
    ext_before: int = 0
    ext_after: int = 0

    @classmethod
    def from_bank(cls, bank):
        tad = bank["tad"]
        return cls(**{name: int(tad[name]) for name in cls.__dataclass_fields__})

    @property
    def before(self):
        return min(self.ext_before, BEFORE_MAX)

    @property
    def run_needed(self):
        return max(self.md_len, 1)


# PER-WORD TESTS


@dataclass
class WordTest:
    """Hits and levels of one sector word, as the chapter's detection rules give them."""
    cycle: int
    number: int
    near_full: int
    total: int
    peak: int
    sat: bool = False
    jump: bool = False
    low: bool = False
    run: int = 0
    defect: bool = False
    baseline: int = 0      # B after the word, s17 with 7 fraction bits
    envelope: int = 0      # L after the word, u13 with 7 fraction bits
    short: int = 0         # A after the word, u13 with 7 fraction bits

    @property
    def asperity(self):
        return self.sat or self.jump

    @property
    def event(self):
        return self.asperity or self.defect


def word_figures(samples, margin):
    samples = [int(a) for a in samples]
    near_full = sum(1 for a in samples if a >= ADC_MAX - margin or a <= margin + ADC_MIN)
    return near_full, sum(samples), max(abs(a) for a in samples)


@dataclass
class SectorRecord:
    seq: int
    bank: int
    params: TadParams
    start_cycle: int
    words: list = field(default_factory=list)    # WordTest per sector word
    end_cycle: int = None
    ta_events: int = 0
    md_events: int = 0
    event_cycles: list = field(default_factory=list)
    flagged: set = field(default_factory=set)     # numbers of flagged words

    @property
    def flagged_words(self):
        return min(len(self.flagged), WORDS_MAX)

    def report(self):
        return {"valid": 1, "seq": self.seq, "ta": min(self.ta_events, COUNT_MAX),
                "md": min(self.md_events, COUNT_MAX), "words": self.flagged_words}

    def running(self, done_cycle):
        """Counts of the words that a done in ``done_cycle`` sees, each event with the word it begins on."""
        ta = md = words = 0
        previous = None
        for test in self.words:
            if test.cycle + SHOW_DELAY > done_cycle:
                break
            ta += test.asperity and not (previous and previous.asperity)
            md += test.defect and not (previous and previous.defect)
            words += test.number in self.flagged
            previous = test
        return {"valid": 1, "seq": self.seq, "ta": min(ta, COUNT_MAX), "md": min(md, COUNT_MAX),
                "words": min(words, WORDS_MAX)}


# DETECTOR


class Tad:
    """Cycle model of the defect detector on the registered ADC and gate inputs.

    ``run`` takes one row a cycle (valid, adc, rg, sg and, on a sector start, the
    unpacked swr_sector_t in ``sector``) and returns the erase mask of every row.
    """

    def __init__(self, banks):
        self.banks = banks
        self.params = TadParams()
        self.in_sector = False
        self.sectors = []
        self.current = None

    def run(self, rows):
        erase = [0] * len(rows)
        for cycle, row in enumerate(rows):
            self._cycle(cycle, row)
        self._end(len(rows))
        for sector in self.sectors:
            for number in sector.flagged:
                erase[sector.words[number].cycle] = ALL_LANES
        return erase

    def _cycle(self, cycle, row):
        decision = row.get("sector")
        start = bool(decision and decision.get("start"))
        word = row["valid"] and not row["sg"] and (start or (self.in_sector and row["rg"]))
        if start:
            self._end(cycle)
            bank = int(decision["bank"])
            if decision.get("bank_load"):
                self.params = TadParams.from_bank(self.banks[0 if bank == 3 else bank])
            self.current = SectorRecord(int(decision["seq"]), bank, self.params, cycle)
            self.sectors.append(self.current)
            self.in_sector = True
        elif not row["rg"]:
            self.in_sector = False
            self._end(cycle)
        if word:
            self._word(cycle, row["adc"])

    def _word(self, cycle, samples):
        sector = self.current
        params = sector.params
        words = sector.words
        near_full, total, peak = word_figures(samples, params.sat_margin)
        test = WordTest(cycle, len(words), near_full, total, peak)
        if not words:
            pair_count, pair_sum = near_full, 2 * total
            test.sat = params.sat_count != 0 and pair_count >= params.sat_count
            test.baseline = pair_sum << 7
            test.envelope = test.short = peak << 7
        else:
            last = words[-1]
            pair_count, pair_sum = last.near_full + near_full, last.total + total
            test.short = last.short + (((peak << 7) - last.short) >> params.md_shift)
            test.sat = params.sat_count != 0 and pair_count >= params.sat_count
            test.jump = params.jump_thresh != 0 and abs(pair_sum - (last.baseline >> 7)) >= 16 * params.jump_thresh
            test.low = params.md_frac != 0 and 8 * test.short < params.md_frac * last.envelope
            test.run = min(last.run + 1, RUN_MAX) if test.low else 0
            test.defect = test.low and test.run >= params.run_needed
            test.baseline, test.envelope = last.baseline, last.envelope
            if not (test.sat or test.jump or test.low):
                test.baseline += ((pair_sum << 7) - last.baseline) >> params.level_shift
                rise = (peak << 7) > last.envelope
                test.envelope += ((peak << 7) - last.envelope) >> (params.md_shift if rise else params.level_shift)

        # event starts
        previous = words[-1] if words else None
        if test.asperity and not (previous and previous.asperity):
            sector.ta_events += 1
            sector.event_cycles.append(cycle + EVENT_DELAY)
        if test.defect and not (previous and previous.defect):
            sector.md_events += 1
            sector.event_cycles.append(cycle + EVENT_DELAY)
        words.append(test)

    def _end(self, cycle):
        sector = self.current
        if sector is None or sector.end_cycle is not None:
            return
        sector.end_cycle = cycle
        params = sector.params
        words = sector.words
        events = [w for w in words if w.event]
        for test in words:
            if test.event:
                sector.flagged.add(test.number)
                continue
            for event in events:
                ahead = test.cycle < event.cycle <= test.cycle + params.before
                behind = test.number - params.ext_after <= event.number < test.number
                if ahead or behind:
                    sector.flagged.add(test.number)
                    break

    # RESULTS

    def reports(self):
        return [sector.report() for sector in self.sectors if sector.end_cycle is not None]

    def event_cycles(self):
        return sorted(cycle for sector in self.sectors for cycle in sector.event_cycles)

    def records(self, dones):
        """The record shown after each done, with ``lost``, for dones given as (cycle, seq) in sector order.

        Complete counts wait for their done in a store of STORE_RECORDS. A sector with no flagged word, or whose
        done came before its counts were complete, takes no place in it, and one that completes while it is full
        is dropped. From the drop until the dropped sector's done, a done that finds no counts shows zeros with
        ``lost`` set. A completion in the cycle of a done is taken first.
        """
        pending = list(self.sectors)
        owners = []
        for cycle, seq in dones:
            index = next((i for i, sector in enumerate(pending) if sector.seq == seq), None)
            assert index is not None, f"done of sector {seq} in cycle {cycle} matches no sector"
            owners.append(pending.pop(index))
        events = [(sector.end_cycle + COMPLETE_DELAY, 0, id(sector), sector) for sector in self.sectors
                  if sector.end_cycle is not None]
        events += [(cycle, 1, index, owner) for index, ((cycle, _), owner) in enumerate(zip(dones, owners))]
        events.sort(key=lambda event: event[:3])

        stored, shown, dropped = [], [None] * len(dones), None
        finished = set()
        for cycle, kind, index, sector in events:
            if kind == 0:
                if id(sector) in finished or not sector.flagged:
                    continue
                if len(stored) == STORE_RECORDS:
                    dropped = sector
                else:
                    stored.append(sector)
                continue
            finished.add(id(sector))
            complete = sector.end_cycle is not None and sector.end_cycle + COMPLETE_DELAY <= cycle
            if any(record is sector for record in stored):
                stored = [record for record in stored if record is not sector]
                record = dict(sector.report(), lost=0)
            elif not complete:
                record = dict(sector.running(cycle), lost=0)
            else:
                record = dict(valid=1, seq=sector.seq, ta=0, md=0, words=0, lost=int(dropped is not None))
                if sector is dropped:
                    dropped = None
            shown[index] = record
        return shown


def erase_rows(banks, rows):
    """Rows with the erase mask that the defect detector puts on each, and the model that made them."""
    model = Tad(banks)
    masks = model.run(rows)
    out = []
    for row, mask in zip(rows, masks):
        row = dict(row)
        row["erase"] = mask
        out.append(row)
    return out, model
