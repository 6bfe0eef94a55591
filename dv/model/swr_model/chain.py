from dataclasses import dataclass, field

from . import ddnp, det, eq, fe, itr, lts, tad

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


# DECISION STREAM


def decision_stream(banks, eq_words, decisions, tgt_updates=()):
    """DDNP working copies and the LTS loop run on the decision words.

    Returns the two models after their runs, so ``copies.snaps`` and
    ``loop.snaps`` hold the save-buffer entries of each sector with ``snap_en``.
    The decisions come from the detector model, whose tables stay as loaded, so
    a sector whose table adapts must keep every hard decision and every nonzero
    LLR of the design. The LTS updates reach the DDNP copies but not the
    equalizer model, so a bank whose LTS loop runs must have the loops that use
    the equalizer error off (timing tracking, LMS and target adaptation).
    """
    events = [(cycle, 0, order, "ctl", ctl) for order, (cycle, ctl, _) in enumerate(eq_words)]
    events += [(update["cycle"], 1, order, "target", update) for order, update in enumerate(tgt_updates)]
    for order, word in enumerate(decisions):
        assert word["cycle"] is not None, "the detector model has no cycle for a decision word"
        events.append((word["cycle"], 2, order, "word", word))
    events.sort(key=lambda event: event[:3])

    # the loop first, because its updates go into the copies
    loop = lts.LtsModel(banks)
    copies = ddnp.Copies(banks)
    for model in (loop, copies):
        for cycle, _, _, kind, item in events:
            if kind == "ctl":
                model.ctl(cycle, item)
            elif kind == "target":
                model.target(cycle, {"valid": 1, "bank": item["bank"], "tgt": [int(v) & 0x3FF for v in item["tgt"]]})
            else:
                model.decision(cycle, item)
        if model is loop:
            for update in loop.updates:
                copies.estimates_update(update.cycle, {"valid": 1, "bank": update.bank, "est": list(update.est)})
    for update in loop.updates:
        used = banks[update.bank]
        assert not (used["itr"]["trk_kp_shift"] or used["itr"]["trk_ki_shift"] or used["eq"]["lms_en"]
                    or used["eq"]["tgt_en"]), f"bank {update.bank} runs the LTS loop with loops on the error"
    copies.finish()
    return copies, loop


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
    snapshots: dict = field(default_factory=dict)  # per unit, keyed by sector number
    tad: object = None


def run_with_tad(banks, rows, rounds=64):
    """The chain with the erase masks of the defect detector model on the rows."""
    erased, model = tad.erase_rows(banks, rows)
    result = run(banks, erased, rounds)
    result.tad = model
    return result


def run(banks, rows, rounds=64):
    """Whole read channel from the ADC rows to the output beats and the save-buffer entries.

    ``rows`` holds one dict a cycle with the inputs that the front end sees
    (valid, adc, rg, sg) and, on a sector start, the commit decision as an
    unpacked swr_sector_t in ``sector``. The beats are exact only with DDNP and
    LTS adaptation off, because the detector model builds its tables at each bank
    load; see decision_stream for the entries of a sector whose table adapts.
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
    copies, loop = decision_stream(banks, eq_words, decisions, settled.eq_model.tgt_updates)
    snapshots = {
        "fe": {snap["seq"]: snap for snap in settled.fe_model.snapshots},
        "itr": {snap["seq"]: snap for snap in itr_model.snapshots},
        "eq": {snap["seq"]: snap for snap in settled.eq_model.snapshots},
        "ddnp": {seq: {"bank": bank, "entries": entries} for seq, bank, entries in copies.snaps},
        "lts": {seq: {"bank": bank, "est": est} for seq, bank, est in loop.snaps},
    }
    return ChainResult(fe_out, itr_words, eq_words, list(itr_model.sync_events), decisions,
                       sector_beats(decisions), settled.feedback, snapshots)


def sector_start(seq, bank, bank_load, bank_miss=0, snap_en=0):
    return {"start": 1, "bank": bank, "bank_load": bank_load, "bank_miss": bank_miss, "seq": seq,
            "snap_en": snap_en}
