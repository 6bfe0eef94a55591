from dataclasses import dataclass, field

from swr_model.fixed import CTL, floor_shift, round_shift, sat, satu

LANES = 8


@dataclass
class Cycle:
    adc_valid: int = 0
    adc: tuple = (0,) * LANES
    read_gate: int = 0
    servo_gate: int = 0
    start: int = 0
    bank: int = 0
    bank_load: int = 0
    bank_miss: int = 0
    seq: int = 0
    snap_en: int = 0
    erase: int = 0                  # tad flags on the input in this cycle
    fb: dict = None                 # returned word, None when idle


@dataclass
class FeParams:
    base_en: int = 0
    gain_en: int = 0
    base_shift: int = 0
    gain_shift: int = 0
    base_shift_data: int = 0
    gain_shift_data: int = 0
    asym_alpha: int = 0
    base_init: int = 0
    gain_init: int = 1024


@dataclass
class FeResult:
    words: list = field(default_factory=list)       # (cycle, ctl dict, samples)
    snaps: list = field(default_factory=list)       # (cycle, seq, bank, base, gain)
    base: list = field(default_factory=list)        # B per cycle
    gain: list = field(default_factory=list)        # G per cycle


def fe_model(cycles, params):
    """Run the front end over a list of Cycle inputs; params is a list of three FeParams."""
    result = FeResult()
    in_sector = seen = servo_prev = 0
    bank = seq = snap_en = bank_miss = 0
    alpha = base_en = gain_en = base_shift = gain_shift = base_shift_data = gain_shift_data = 0
    tail = (0, 0, 0)                # decisions of lanes 5 to 7 of the last returned word with samples
    acc_b, acc_g = 0, 1024 << 12
    after = {}                      # sector number: state at the start of the next sector
    alpha_at = []
    pending = {}
    built = []

    for t, inp in enumerate(cycles):
        result.base.append(floor_shift(acc_b, 8))
        result.gain.append(acc_g >> 12)
        alpha_at.append(alpha)

        # word written in this cycle
        start = inp.start
        abort = (not start) and in_sector and not inp.read_gate
        write = start or abort or (in_sector and inp.read_gate and
                                   (inp.adc_valid or inp.servo_gate != servo_prev))
        if write:
            ctl = CTL.zero()
            status = dict(ctl["status"])
            ctl.update(valid=1, empty=int((not inp.adc_valid) or abort), sos=int(start),
                       bank=inp.bank if start else bank, bank_load=int(start and inp.bank_load),
                       servo=inp.servo_gate, abort=int(abort),
                       seq=inp.seq if start else seq, snap_en=inp.snap_en if start else snap_en)
            status["bank_miss"] = inp.bank_miss if start else bank_miss
            ctl["status"] = status
            built.append((t, ctl, tuple(inp.adc)))

        # returned word: sums in t and t+1, update at the end of t+2
        fb = inp.fb
        if fb is not None and fb["ctl"]["valid"]:
            c = fb["ctl"]
            use = (not c["empty"]) and (not c["servo"]) and c["erase"] == 0
            err = fb["err"]
            ahat = fb["ahat"]
            bits = [(ahat >> i) & 1 for i in range(LANES)]
            if c["preamble"]:
                counted = [1] * LANES
            else:
                window = [*tail, *bits]
                counted = [int(i < 6 and min(window[i:i + 6]) == max(window[i:i + 6])) for i in range(LANES)]
            if not c["empty"]:
                tail = tuple(bits[5:])
            pending[t + 2] = dict(
                use=use, data=not c["preamble"], snap=bool(c["close"] and c["snap_en"]), seq=c["seq"],
                bank=c["bank"], se=sum(q * e for q, e in zip(counted, err)),
                sa=sum(q * (e if b else -e) for q, b, e in zip(counted, bits, err)))

        upd_b, upd_g = acc_b, acc_g
        job = pending.pop(t, None)
        if job is not None:
            current = seen and job["seq"] == seq
            if job["data"]:
                b_shift, g_shift, g_scale = base_shift_data, gain_shift_data, 12
                b_on, g_on = base_en and base_shift_data, gain_en and gain_shift_data
            else:
                b_shift, g_shift, g_scale = base_shift, gain_shift, 8
                b_on, g_on = base_en, gain_en
            if job["use"] and current and b_on:
                upd_b = sat(acc_b + floor_shift(job["se"] << 8, b_shift), 20)
            if job["use"] and current and g_on:
                upd_g = satu(acc_g - floor_shift(job["sa"] << g_scale, g_shift), 24)
            if job["snap"]:
                state = (floor_shift(upd_b, 8), upd_g >> 12) if current else after[job["seq"]]
                result.snaps.append((t + 1, job["seq"], job["bank"], state[0], state[1]))

        # end of cycle
        if start and seen:
            after[seq] = (floor_shift(upd_b, 8), upd_g >> 12)
        if start and inp.bank_load:
            par = params[inp.bank]
            alpha, base_en, gain_en = par.asym_alpha, par.base_en, par.gain_en
            base_shift, gain_shift = par.base_shift, par.gain_shift
            base_shift_data, gain_shift_data = par.base_shift_data, par.gain_shift_data
            acc_b = par.base_init << 8
            acc_g = par.gain_init << 12
        else:
            acc_b, acc_g = upd_b, upd_g
        servo_prev = inp.servo_gate
        if start:
            in_sector = seen = 1
            bank, seq, snap_en, bank_miss = inp.bank, inp.seq, inp.snap_en, inp.bank_miss
        elif abort:
            in_sector = 0

    # datapath over the recorded register values
    horizon = len(cycles)
    for t, ctl, adc in built:
        if t + 5 > horizon:
            continue
        gain = result.gain[t + 1]
        weight = round_shift(gain * alpha_at[t + 1], 8)
        samples = []
        for a in adc:
            if ctl["empty"]:
                samples.append(0)
                continue
            d = sat(round_shift(64 * a - result.base[t + 1], 4), 8)
            x = sat(round_shift(64 * gain * d + weight * d * d, 16), 8)
            samples.append(x)
        if ctl["empty"]:
            ctl = dict(ctl, erase=0)
        else:
            ctl = dict(ctl, erase=cycles[t + 4].erase if t + 4 < horizon else 0)
        result.words.append((t + 5, ctl, tuple(samples)))
    return result
