import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from swr_model import channel, eq, fe, fixed, flt, itr
from swr_model.fixed import BANK, FB_WORD, PKG, SYNC_POS, X_WORD, Y_WORD, Z_WORD

LANES = 8
UNITS = ("fe", "itr", "eq", "det", "lts")
PARS = {unit: PKG[f"swr_{unit}_par_t"] for unit in UNITS}
SNAP_HDR = PKG["swr_snap_hdr_t"]
SNAPS = {unit: PKG[f"swr_{unit}_snap_t"] for unit in ("fe", "itr", "eq")}
SECTOR = PKG["swr_sector_t"]
LTS_UPD = PKG["swr_lts_upd_t"]
ERASE_DELAY = 4

ACCURACY_SNR_DB = channel.OPERATING_SNR_DB
ACQ_SHIFTS = (2, 8)
TRK_SHIFTS = (7, 12)


# BANKS


def make_bank(fir, target, tau=1.001, data_words=64, acq=ACQ_SHIFTS, trk=TRK_SHIFTS, sync_pattern=channel.DEFAULT_SYNC,
              sync_len=channel.DEFAULT_SYNC_LEN, sync_max_err=0, sync_window=64, fe_loops=False, lms=False,
              gain_init=1024, base_init=0, asym_alpha=0, lms_shift=8, tgt_shift=10, lts=None, kernel=None,
              data_shifts=(0, 0)):
    bank = BANK.zero()
    if lts is not None:
        bank["lts"]["est"] = [int(e) & 0xFF for e in lts]
    if kernel is not None:
        bank["lts"]["kernel"] = [int(k) & 0x3F for k in kernel]
    bank["fe"].update(gain_shift_data=data_shifts[0], base_shift_data=data_shifts[1])
    bank["fe"].update(gain_init=gain_init, base_init=base_init & 0xFFF, asym_alpha=asym_alpha & 0xFF,
                      gain_en=int(fe_loops), base_en=int(fe_loops), gain_shift=6, base_shift=4)
    bank["itr"].update(tau=int(round(tau * 2**30)), acq_kp_shift=acq[0], acq_ki_shift=acq[1],
                       trk_kp_shift=trk[0], trk_ki_shift=trk[1], sync_pattern=sync_pattern,
                       sync_len=sync_len, sync_max_err=sync_max_err, sync_window=sync_window)
    bank["eq"].update(fir=[int(t) & 0x3FF for t in fir], tgt=[int(g) & 0x3FF for g in target[1:]],
                      lms_en=int(lms), tgt_en=int(lms), lms_shift=lms_shift, tgt_shift=tgt_shift)
    bank["det"]["data_words"] = data_words
    return bank


def calibrated_taps(config):
    """FIR and target codes from the floating-point calibration of the channel.

    The float model works on samples in units of A, which the front end delivers
    at 4 * adc_peak codes, and y is coded at 16 per target unit, so a tap scales
    by 256 * 16 / (4 * adc_peak).
    """
    settings = flt.calibrate(config)
    scale = 256.0 * 16.0 / (4.0 * config.adc_peak)
    fir = np.clip(np.round(np.array(settings.fir) * scale), -512, 511).astype(int)
    target = [256] + [int(round(256 * g)) for g in settings.target[1:]]
    return list(fir), target


# SIGNED VIEWS OF PACKED WORDS


def signed(values, width):
    return [fixed.wrap(int(v), width) for v in values]


def fb_signed(word):
    return {"ctl": word["ctl"], "ahat": word["ahat"], "y": signed(word["y"], 8), "err": signed(word["err"], 9)}


# STIMULUS


def idle(count, read_gate=0, servo_gate=0):
    return [dict(valid=0, adc=[0] * LANES, rg=read_gate, sg=servo_gate, sector=None) for _ in range(count)]


def sector_plan(words, sector_fields, lead=4, tail=60, servo=(), bubbles=()):
    """Per-cycle inputs for one sector, one ADC word a cycle.

    ``servo`` lists word indices read with the servo gate high, and a bubble
    (adc_valid low) is inserted before each word index in ``bubbles``.
    """
    plan = idle(lead)
    for index, row in enumerate(words):
        if index in bubbles:
            plan += idle(1, read_gate=1, servo_gate=int(index - 1 in servo))
        step = dict(valid=1, adc=[int(v) for v in row], rg=1, sg=int(index in servo), sector=None)
        if index == 0:
            step["sector"] = dict(start=1, **sector_fields)
        plan.append(step)
    return plan + idle(tail)


def sector_fields(seq=1, bank=0, bank_load=1, snap_en=1):
    return dict(bank=bank, bank_load=bank_load, bank_miss=0, seq=seq, snap_en=snap_en)


# DRIVER


def value_of(handle):
    text = str(handle.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2)


class Record:
    def __init__(self):
        self.fe, self.itr, self.det, self.fb, self.sync, self.found = [], [], [], [], [], []
        self.snaps = {"fe": [], "itr": [], "eq": []}
        self.tgt = []


async def reset(dut, banks):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("adc_valid", "adc_data", "read_gate", "servo_gate", "sector", "tad_erase", "lts_est"):
        getattr(dut, name).value = 0
    load_banks(dut, banks)
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def load_banks(dut, banks):
    for index, bank in enumerate(banks):
        for unit in UNITS:
            getattr(dut, f"{unit}_par{index}").value = PARS[unit].pack(bank[unit])


async def drive(dut, plan, record, first_cycle=0):
    """One plan entry a cycle, with the outputs read in the cycle whose inputs are set.

    A step's ``erase`` flags belong to its ADC word and reach the front end four
    cycles later, and its ``lts`` (bank, estimates) drives lts_eq_est for one cycle.
    """
    for offset, step in enumerate(plan):
        cycle = first_cycle + offset
        sample(dut, cycle, record)
        dut.adc_valid.value = step["valid"]
        dut.adc_data.value = fixed.pack_adc(step["adc"])
        dut.read_gate.value = step["rg"]
        dut.servo_gate.value = step["sg"]
        dut.sector.value = SECTOR.pack(step["sector"]) if step["sector"] else 0
        dut.tad_erase.value = plan[offset - ERASE_DELAY].get("erase", 0) if offset >= ERASE_DELAY else 0
        update = step.get("lts")
        dut.lts_est.value = LTS_UPD.pack(valid=1, bank=update[0], est=update[1]) if update else 0
        await FallingEdge(dut.clk)
    return first_cycle + len(plan)


def sector_ends(plan):
    """Sequence number and last cycle with read gate high, for every sector of a plan."""
    ends, current = [], None
    for cycle, step in enumerate(plan):
        if step["sector"]:
            current = step["sector"]["seq"]
            ends.append([current, cycle])
        elif step["rg"] and current is not None:
            ends[-1][1] = cycle
    return [tuple(end) for end in ends]


def lts_updates(plan, first_cycle=0):
    return [(first_cycle + offset, step["lts"][0], step["lts"][1]) for offset, step in enumerate(plan)
            if step.get("lts")]


def sample(dut, cycle, record):
    word = X_WORD.unpack(value_of(dut.fe_word))
    if word["ctl"]["valid"]:
        record.fe.append((cycle, word["ctl"], signed(word["smp"], 8)))
    word = Z_WORD.unpack(value_of(dut.itr_word))
    if word["ctl"]["valid"]:
        record.itr.append((cycle, word["ctl"], signed(word["smp"], 8)))
    word = Y_WORD.unpack(value_of(dut.eq_word))
    if word["ctl"]["valid"]:
        record.det.append((cycle, word["ctl"], signed(word["smp"], 8)))
    word = FB_WORD.unpack(value_of(dut.fb_word))
    if word["ctl"]["valid"]:
        record.fb.append((cycle, fb_signed(word)))
    sync = SYNC_POS.unpack(value_of(dut.sync_pos))
    if sync["valid"]:
        record.sync.append({"cycle": cycle, "seq": sync["seq"], "word": sync["word"], "lane": sync["lane"]})
    if value_of(dut.sync_found):
        record.found.append(cycle)
    for unit in ("fe", "itr", "eq"):
        header = SNAP_HDR.unpack(value_of(getattr(dut, f"{unit}_snap_hdr")))
        if header["valid"]:
            record.snaps[unit].append((cycle, header, SNAPS[unit].unpack(value_of(getattr(dut, f"{unit}_snap")))))
    update = PKG["swr_tgt_upd_t"].unpack(value_of(dut.tgt_upd))
    if update["valid"]:
        record.tgt.append((cycle, update))


# MODELS ON OBSERVED INPUTS


def fe_expected(banks, plan, feedback, first_cycle=0):
    model = fe.FrontEnd(banks)
    for cycle, word in feedback:
        model.feedback(cycle, word)
    out = []
    for offset, step in enumerate(plan):
        cycle = first_cycle + offset
        word = model.cycle(cycle, step["valid"], step["adc"], step["rg"], step["sg"], step["sector"],
                           step.get("erase", 0))
        if word is not None:
            out.append((cycle + fe.LATENCY, word[0], word[1]))
    return out, model


def itr_expected(banks, fe_words, feedback):
    model = itr.Itr(banks)
    out = model.run(fe_words, feedback)
    return [(word["cycle"], word["ctl"], word["samples"]) for word in out], model


def eq_expected(banks, itr_words, lts_updates=()):
    model = eq.Equalizer(banks)
    emitted = model.run(itr_words, lts_updates)
    det = [(word.det_cycle, word.ctl, word.y) for word in emitted]
    fb = [(word.fb_cycle, {"ctl": word.ctl, "ahat": word.ahat, "y": word.y, "err": word.err})
          for word in emitted if word.release is not None]
    return det, fb, model


def chain_expected(banks, plan, first_cycle=0, rounds=400):
    """Front end, timing recovery and equalizer models closed through the loop feedback.

    The feedback is iterated to its fixed point. Every round fixes at least one
    loop delay more of the run, so a sector converges in a bounded number of rounds.
    """
    feedback = []
    for _ in range(rounds):
        fe_words, fe_model = fe_expected(banks, plan, feedback, first_cycle)
        itr_words, itr_model = itr_expected(banks, fe_words, feedback)
        det, new_feedback, eq_model = eq_expected(banks, itr_words, lts_updates(plan, first_cycle))
        if new_feedback == feedback:
            return dict(fe=fe_words, itr=itr_words, det=det, fb=feedback, models=(fe_model, itr_model, eq_model))
        feedback = new_feedback
    raise AssertionError("chain model did not converge")


# COMPARISON


def compare(name, seen, expected, mask=None):
    """Words in order, with cycle, control and samples. Returns the first mismatch as text, or None."""
    for index in range(min(len(seen), len(expected))):
        got = (seen[index][0], seen[index][1], list(seen[index][2]))
        want = (expected[index][0], expected[index][1], list(expected[index][2]))
        got_ctl, want_ctl = dict(got[1]), dict(want[1])
        if mask:
            mask(got_ctl, want_ctl, got, want)
        if got[0] != want[0] or got_ctl != want_ctl or got[2] != want[2]:
            changed = sorted(key for key in want_ctl if got_ctl.get(key) != want_ctl[key])
            return (f"{name}: word {index} differs (fields {changed})\n  seen     {seen[index]}\n"
                    f"  expected {expected[index]}")
    if len(seen) != len(expected):
        extra = seen[len(expected)] if len(seen) > len(expected) else expected[len(seen)]
        return f"{name}: {len(seen)} words seen, {len(expected)} expected; first unmatched {extra}"
    return None


# PHASE THROUGH THE OUTPUTS


def interpolations(x, base):
    """All 64 interpolated values around one base sample, as the specification's table gives them."""
    window = np.array([x[base - 2 + i] if 0 <= base - 2 + i < len(x) else 0 for i in range(6)], dtype=np.int64)
    acc = itr.TABLE @ window
    return np.clip((acc + 512) >> 10, -128, 127)


def identify_positions(x, z, guess, step):
    """Interpolation positions that reproduce the observed samples z from x.

    Each bit's position is searched within two samples of the prediction from
    the previous one. Returns one position per bit, in samples, with the phase
    bin's centre, or None where no position reproduces the sample.
    """
    positions = []
    for value in z:
        candidates = []
        for base in range(int(np.floor(guess)) - 2, int(np.floor(guess)) + 3):
            hits = np.flatnonzero(interpolations(x, base) == value)
            candidates += [base + (p + 0.5) / itr.PHASES for p in hits]
        if not candidates:
            positions.append(None)
            guess += step
            continue
        best = min(candidates, key=lambda c: abs(c - guess))
        positions.append(best)
        guess = best + step
    return positions


def phase_at(readback, position):
    nearest = int(np.argmin(np.abs(readback.bit_time - position)))
    return (position - readback.bit_time[nearest]) / readback.tau_true
