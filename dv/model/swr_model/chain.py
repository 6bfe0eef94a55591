from dataclasses import dataclass, field

from . import det, eq, fe, itr, tad

LANES = 8
LLR_MASK = (1 << 6) - 1
STATUS_BITS = ("no_sync", "abort_rg", "abort_sg", "overflow", "itr_overrun", "bank_miss", "erasures",
               "record_lost")


# BEATS


def status_code(status):
    if isinstance(status, int):
        return status
    return sum(int(status.get(name, 0)) << bit for bit, name in enumerate(STATUS_BITS))


def beat_data(hard, llr):
    data = 0
    for lane in range(LANES):
        data |= (int(llr[lane]) & LLR_MASK) << (6 * lane)
        data |= (int(hard[lane]) & 1) << (48 + lane)
    return data


@dataclass
class SectorBeats:
    seq: int
    bank: int
    status: int
    data: list = field(default_factory=list)   # tdata of each data beat, in order
    hard: list = field(default_factory=list)   # decided bits, 8 a beat
    llr: list = field(default_factory=list)    # signed LLRs, 8 a beat
    erase: list = field(default_factory=list)  # erasure flag of each bit

    def beats(self):
        """(tdata, tuser, tlast) as the port carries them when nothing is discarded."""
        data = self.data or [0]
        out = []
        for index, word in enumerate(data):
            last = index == len(data) - 1
            tuser = int(index == 0) | ((self.status if last else 0) << 1) | (self.seq << 9)
            out.append((word, tuser, int(last)))
        return out


def sector_beats(words):
    """Group detector output words into sectors, as the output unit sends them."""
    sectors = []
    current = None
    for word in words:
        ctl = word["ctl"]
        if current is None:
            current = SectorBeats(int(ctl["seq"]), int(ctl["bank"]), 0)
        if not ctl.get("empty", 0):
            current.data.append(beat_data(word["hard"], word["llr"]))
            current.hard.extend(int(bit) for bit in word["hard"])
            current.llr.extend(int(value) for value in word["llr"])
            current.erase.extend((int(word.get("erase", 0)) >> lane) & 1 for lane in range(LANES))
        if ctl.get("close", 0):
            current.status = status_code(ctl["status"])
            if any(current.erase):
                current.status |= 1 << STATUS_BITS.index("erasures")
            sectors.append(current)
            current = None
    return sectors


# FRONT END TO EQUALIZER


def _fe_words(banks, rows, feedback):
    model = fe.FrontEnd(banks)
    for cycle, word in feedback:
        model.feedback(cycle, word)
    out = []
    for cycle, row in enumerate(rows):
        word = model.cycle(cycle, row["valid"], row["adc"], row["rg"], row["sg"], row.get("sector"),
                           row.get("erase", 0))
        if word is not None:
            out.append((cycle + fe.LATENCY, word[0], word[1]))
    return out, model


@dataclass
class SampleChain:
    fe_out: list
    itr_words: list
    emitted: list
    feedback: list
    fe_model: object
    itr_model: object
    eq_model: object


def _settle(banks, rows, rounds):
    """Front end, timing recovery and equalizer closed through the loop feedback.

    The models take the feedback as an input, so the run is repeated with the
    feedback of the previous run until it no longer changes.
    """
    feedback = []
    for _ in range(rounds):
        fe_out, fe_model = _fe_words(banks, rows, feedback)
        itr_model = itr.Itr(banks)
        itr_out = itr_model.run(fe_out, feedback)
        itr_words = [(word["cycle"], word["ctl"], word["samples"]) for word in itr_out]
        eq_model = eq.Equalizer(banks)
        emitted = eq_model.run(itr_words)
        new_feedback = [(word.fb_cycle, {"ctl": word.ctl, "ahat": word.ahat, "y": word.y, "err": word.err})
                        for word in emitted if word.release is not None]
        if new_feedback == feedback:
            return SampleChain(fe_out, itr_words, emitted, feedback, fe_model, itr_model, eq_model)
        feedback = new_feedback
    raise AssertionError(f"loop feedback did not settle in {rounds} rounds")


def _sample_chain(banks, rows, rounds):
    settled = _settle(banks, rows, rounds)
    return settled.fe_out, settled.itr_words, settled.itr_model, settled.emitted


# WHOLE CHAIN


@dataclass
class ChainResult:
    fe: list
    itr: list
    eq: list
    syncs: list
    decisions: list
    sectors: list
    feedback: list = field(default_factory=list)   # (cycle, swr_fb_word_t dict) of eq_loop_fb
    snapshots: dict = field(default_factory=dict)  # fe, itr and eq snapshot records
    tad: object = None


def run_with_tad(banks, rows, rounds=64):
    """The chain with the erase masks of the defect detector model on the rows."""
    erased, model = tad.erase_rows(banks, rows)
    result = run(banks, erased, rounds)
    result.tad = model
    return result


def run(banks, rows, rounds=64):
    """Whole read channel from the ADC rows to the output beats, loops frozen.

    ``rows`` holds one dict a cycle with the inputs that the front end sees
    (valid, adc, rg, sg) and, on a sector start, the commit decision as an
    unpacked swr_sector_t in ``sector``. DDNP and LTS adaptation must be off in
    the banks, because the detector model builds its tables at each bank load.
    """
    settled = _settle(banks, rows, rounds)
    fe_out, itr_words, itr_model, emitted = settled.fe_out, settled.itr_words, settled.itr_model, settled.emitted
    detector = det.DetModel(banks)
    words = {}
    for word in emitted:
        ctl = dict(word.ctl, status=status_code(word.ctl["status"]))
        words.setdefault(word.det_cycle, []).append({"ctl": ctl, "smp": word.y})
    syncs = {}
    for event in itr_model.sync_events:
        syncs.setdefault(event["cycle"], []).append(dict(event, valid=1))
    cycles = sorted(set(words) | set(syncs))
    for cycle in range(cycles[0] if cycles else 0, (cycles[-1] if cycles else 0) + 1):
        sync = (syncs.get(cycle) or [None])[0]
        batch = words.get(cycle) or [None]
        for index, word in enumerate(batch):
            detector.step(cycle, word, sync if index == 0 else None)
    decisions, _, _, _ = detector.finish()
    eq_words = [(word.det_cycle, word.ctl, word.y) for word in emitted]
    snapshots = {"fe": settled.fe_model.snapshots, "itr": itr_model.snapshots, "eq": settled.eq_model.snapshots}
    return ChainResult(fe_out, itr_words, eq_words, list(itr_model.sync_events), decisions,
                       sector_beats(decisions), settled.feedback, snapshots)


def sector_start(seq, bank, bank_load, bank_miss=0, snap_en=0):
    return {"start": 1, "bank": bank, "bank_load": bank_load, "bank_miss": bank_miss, "seq": seq,
            "snap_en": snap_en}
