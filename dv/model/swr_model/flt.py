from dataclasses import dataclass, field

import numpy as np

from . import channel

LANES = 8
INTERP_TAPS = 6
INTERP_PHASES = 64
INTERP_FIRST = -2  # tap 0 reads sample floor(t) - 2


# INTERPOLATOR PROTOTYPE


def interp_prototype(offset, beta=3.0):
    """Kaiser-windowed sinc over six samples, at offsets in samples from the instant."""
    offset = np.asarray(offset, dtype=np.float64)
    half = INTERP_TAPS / 2.0
    inside = np.abs(offset) < half
    window = np.where(inside, np.i0(beta * np.sqrt(np.clip(1.0 - (offset / half) ** 2, 0.0, 1.0))) / np.i0(beta), 0.0)
    return np.sinc(offset) * window


def interp_bank(phases=INTERP_PHASES, beta=3.0):
    """Float taps [phase, tap] for fractions phase / phases, each row summing to one."""
    fraction = np.arange(phases)[:, None] / phases
    offset = np.arange(INTERP_TAPS)[None, :] + INTERP_FIRST - fraction
    taps = interp_prototype(offset, beta)
    return taps / taps.sum(axis=1, keepdims=True)


# SETTINGS


@dataclass
class FltConfig:
    # front end
    gain: float = 1.0 / 20.0          # ADC codes to units of A
    asym_alpha: float = 0.0
    baseline: float = 0.0
    gain_step: float = 2.0**-12
    base_step: float = 2.0**-9
    gain_step_data: float = 0.0      # data-phase steps, zero holds
    base_step_data: float = 0.0
    gain_en: bool = True
    base_en: bool = True
    gain_regressor: str = "expected"  # or "decision", the sign of the tentative decision
    loop_select: str = "all"         # "quiet": data-phase gain and baseline only on bits no transition reaches
    quiet_reach: tuple = (-1, 2)     # bits before and after a transition that it reaches

    # equalizer and target
    fir: tuple = None
    fir_cursor: int = 3              # tap i multiplies z[k + cursor - i]
    fir_fixed: tuple = (3, 4)        # main tap and its later neighbour
    target: tuple = (1.0, 1.0, 0.3)
    lms_step: float = 2.0**-11
    tgt_step: float = 2.0**-13
    lms_en: bool = True
    tgt_en: bool = True
    lms_drift: float = 0.0           # added to every adapted tap per bit, as a floored fixed-point step would

    # timing recovery
    tau: float = 1.001
    phases: int = INTERP_PHASES
    acq_block_a: tuple = (16, 40)    # samples since the zero-phase start, end exclusive
    acq_block_b: tuple = None        # placed by bits from tau when None
    acq_load_bit: int = 160          # first instant after the load
    acq_freq_delay_words: int = 2    # the loaded frequency reaches the instants this many words later
    acq_delay_words: int = 7         # preamble loop, error to NCO
    acq_kp: float = 2.0**-3
    acq_ki: float = 2.0**-11
    trk_kp: float = 2.0**-9
    trk_ki: float = 2.0**-18
    trk_delay_words: int = 21        # error to NCO through the equalizer
    trk_screen: float = 1.0          # a term is dropped when an error of bits k-2 to k+1 is this large, None keeps all
    preamble_len: int = channel.PREAMBLE_BITS
    frozen: bool = False             # timing loop holds its phase and frequency
    trk_hold_bit: int = None         # tracking stops at this bit after the preamble
    trk_true_frequency: bool = False  # tracking starts from the channel's own bit period and holds it
    refine: bool = True              # frequency refinement over sample words 2 to U
    refine_bit: int = 168            # its D term counts the drift from this bit on
    refine_land_words: int = 12      # instants from sample word U + 12 on see it

    # transition-shift estimates per class, in T, in the expected sample
    lts_est: tuple = (0.0,) * 8
    lts_en: bool = False             # adapt them in the chain
    lts_shift: int = 11
    lts_class_offset: tuple = (0,) * 8  # added to the step shift of each class
    lts_window: int = 128
    lts_first: int = channel.PREAMBLE_BITS + channel.DEFAULT_SYNC_LEN + 8
    lts_decisions: str = "tentative"  # or "written", the channel's bits
    loop_decisions: str = "tentative"  # or "written" in the data, for the other loops' expected samples
    lts_kernel_delta: tuple = (0.0,) * 4  # added to the target's central difference over bits i-1 to i+2
    lts_correct: bool = True         # loop errors carry the shift correction

    def taps(self):
        if self.fir is None:
            taps = np.zeros(10)
            taps[self.fir_cursor] = 1.0
            return taps
        return np.array(self.fir, dtype=np.float64)


@dataclass
class FltResult:
    instants: np.ndarray     # bit instants, in Ts
    z: np.ndarray            # interpolated samples
    y: np.ndarray            # equalized samples, aligned with z
    ahat: np.ndarray         # tentative NRZ decisions
    error: np.ndarray        # y minus the target on ahat
    label: np.ndarray        # written bit nearest each instant
    phase_error: np.ndarray  # instant minus that bit's centre, in T
    gain: np.ndarray         # front-end gain per ADC word
    baseline: np.ndarray
    fir: np.ndarray
    target: np.ndarray
    events: dict = field(default_factory=dict)
    lts_est: np.ndarray = None
    gain_final: float = None
    base_final: float = None
    lts_trace: np.ndarray = None     # estimates after each window


# TRANSITION SHIFT


def shift_of(levels, i, estimates):
    """Signed class estimate of the transition into NRZ level i, or zero."""
    if i < 1 or i >= len(levels) or levels[i] == levels[i - 1]:
        return 0.0
    run = 1
    while run < 4 and i - 1 - run >= 0 and levels[i - 1 - run] == levels[i - 1]:
        run += 1
    rising = levels[i] > 0
    sign = 1.0 if rising else -1.0
    return sign * estimates[4 * (0 if rising else 1) + run - 1]


# PREAMBLE PHASE


def block_correlation(x, start, stop, tau):
    """Correlation of samples start to stop-1 with the 2T reference on the nominal bit grid."""
    n = np.arange(start, stop)
    return np.sum(x[n] * np.exp(-2j * np.pi * (n / (4.0 * tau) - 0.125)))


def block_b_samples(tau):
    """Block B, ending at the last word before the load, in samples since the zero-phase start, end exclusive."""
    last = (152 * int(np.floor(tau * 2**16))) // 2**19 - 1
    first = max(13, last - 9)
    return LANES * first, LANES * (last + 1)


def ratio_samples(block_b):
    """The amplitude ratio's four words, which end two words before block B does."""
    return block_b[1] - 6 * LANES, block_b[1] - 2 * LANES


def feed_forward(x, tau, block_a=(16, 40), block_b=None, load_bit=160):
    """Alignment q, phase of block A in T, drift in samples per bit and the phase of load_bit in samples.

    Block B's correlation is turned back by block A's. Its quadrature part over
    its in-phase part is the tangent of the blocks' phase difference, with the
    in-phase part taken from the four words that end two words before block B
    does and scaled to the whole block. A gain change between the blocks scales
    both parts and drops out.
    """
    block_b = block_b or block_b_samples(tau)
    ratio_words = ratio_samples(block_b)
    a = block_correlation(x, *block_a, tau)
    b = block_correlation(x, *block_b, tau)
    r = block_correlation(x, *ratio_words, tau)
    if a.real >= abs(a.imag):
        q = 0
    elif a.imag >= abs(a.real):
        q = 1
    elif -a.real >= abs(a.imag):
        q = 2
    else:
        q = 3
    theta = 2.0 / np.pi * np.angle(a * (-1j) ** q)
    centre_a = 0.5 * (block_a[0] + block_a[1] - 1)
    span = 0.5 * (block_b[0] + block_b[1] - 1) - centre_a
    length_a = block_a[1] - block_a[0]
    quadrature = (b * np.conj(a)).imag * length_a / (block_b[1] - block_b[0])
    ratio = (r * np.conj(a)).real * length_a / (ratio_words[1] - ratio_words[0]) / abs(a) ** 2

    # the ratio is held to 0.5 to 2, as in the fixed-point acquisition
    ratio = min(max(ratio, 0.5), 2.0)
    difference = 2.0 / np.pi * quadrature / abs(a) ** 2 / ratio
    drift = tau**2 * difference / span
    phase = tau * (theta + (load_bit * tau - centre_a) / span * difference)
    return q, theta, drift, phase


def refine_last_word(tau):
    """Last sample word of the refinement's window, whose samples end before preamble bit 184."""
    return int(np.floor(184.0 * tau / LANES)) - 1


def word_correlations(x, tau, first, last):
    """Correlation of each sample word first to last with the 2T reference of block A."""
    n = np.arange(LANES * first, LANES * (last + 1))
    terms = x[n] * np.exp(-2j * np.pi * (n / (4.0 * tau) - 0.125))
    return terms.reshape(-1, LANES).sum(axis=1)


def refined_frequency(x, tau, first=2, last=None):
    """Step change in samples per bit that matches the phases of sample words first to last.

    The slope of the word phases comes from the first moment of the word
    correlations about the window's centre over their sum, which a gain change
    scales alike. None when the sum is zero.
    """
    last = refine_last_word(tau) if last is None else last
    c = word_correlations(x, tau, first, last)
    words = len(c)
    total = np.sum(c)
    if abs(total) == 0.0:
        return None
    moment = np.sum(2.0 * (np.arange(words) - 0.5 * (words - 1)) * c)
    slope = 6.0 * (moment * np.conj(total)).imag / ((words * words - 1) * abs(total) ** 2)
    return -slope * tau**2 / (4.0 * np.pi)


def preamble_phase(z, first_label):
    """Phase of the 2T pattern in a block of samples, in T, in (-2, 2].

    With samples at instants t_k = b_k + eps * T on bits labelled first_label + k
    of the pattern 1, 1, 0, 0, the result is eps.
    """
    k = first_label + np.arange(len(z))
    rotation = np.exp(-0.5j * np.pi * k)
    angle = np.angle(np.sum(z * rotation))
    return 2.0 * angle / np.pi + 0.5


# FLOATING-POINT CHAIN


class FloatChain:
    def __init__(self, config=None):
        self.config = config or FltConfig()
        self.bank = interp_bank(self.config.phases)

    def interpolate(self, x, instants):
        base = np.floor(instants).astype(np.int64)
        fraction = instants - base
        phase = np.floor(fraction * self.config.phases + 0.5).astype(np.int64)
        carry = phase == self.config.phases
        base = base + carry
        phase = np.where(carry, 0, phase)
        index = base[:, None] + INTERP_FIRST + np.arange(INTERP_TAPS)[None, :]
        samples = x[np.clip(index, 0, len(x) - 1)] * (index >= 0)
        return np.sum(samples * self.bank[phase], axis=1)

    def run(self, readback, bits_limit=None):
        config = self.config
        adc = np.asarray(readback.adc, dtype=np.float64)
        words = len(adc) // LANES
        x = np.zeros(len(adc))
        filled = 0
        gain, baseline = config.gain, config.baseline
        gain_trace, base_trace = np.zeros(words), np.zeros(words)

        fir = config.taps()
        adapt_mask = np.ones(len(fir), dtype=bool)
        adapt_mask[list(config.fir_fixed)] = False
        target = np.array(config.target, dtype=np.float64)
        cursor = config.fir_cursor

        last_instant = (words - 3) * LANES - INTERP_TAPS
        capacity = int(last_instant / (config.tau * 0.99)) + LANES
        if bits_limit:
            capacity = min(capacity, bits_limit + LANES)
        instants = np.zeros(capacity)
        z = np.zeros(capacity)
        y = np.zeros(capacity)
        ahat = np.zeros(capacity)
        error = np.zeros(capacity)

        lts_est = np.array(config.lts_est, dtype=np.float64)
        gradient_lts = np.zeros(8)
        kernel_first, kernel_len = -1, 4
        lookahead = max(-kernel_first, -config.quiet_reach[0])
        sign = np.zeros(capacity)            # transition into each bit, tentative decisions
        klass = np.zeros(capacity, dtype=np.int64)
        written = config.lts_decisions == "written"
        if written:
            error_lts = np.zeros(capacity)
            written_sign = np.zeros(len(readback.bits))
            written_sign[1:] = np.where(readback.bits[1:] != readback.bits[:-1],
                                        2.0 * readback.bits[1:] - 1.0, 0.0)
            written_class = np.maximum(readback.classes, 0)
        windows = {}
        step = config.tau
        next_instant = 0.0
        label_offset = 0
        acq_pipe = []
        trk_pipe = []
        freq_pending = None
        refine_pending = None
        refine_last = refine_last_word(config.tau)
        events = {}
        count = 0
        equalized = 0
        preamble_end = config.preamble_len

        def kernel():
            central = np.array([1.0, 1.0 + target[1], target[1] + target[2], target[2]])
            return central + np.asarray(config.lts_kernel_delta, dtype=np.float64)

        def correction(j, signs, classes, offset=0):
            total = 0.0
            for n, weight in enumerate(taps_lts):
                t = j - kernel_first - n
                if 0 <= t + offset < len(signs) and signs[t + offset]:
                    total += weight * signs[t + offset] * lts_est[classes[t + offset]]
            return total

        taps_lts = kernel()
        lts_trace = []
        while count + LANES <= capacity:
            times = next_instant + step * np.arange(LANES)
            if times[-1] + 4 >= last_instant:
                break

            # front end up to the newest sample the interpolators read
            need = min(int(np.floor(times[-1])) + 4, len(adc) - 1)
            while filled <= need:
                word = filled // LANES
                raw = adc[filled:filled + LANES] - baseline
                x[filled:filled + LANES] = gain * (raw + config.asym_alpha * raw * raw)
                gain_trace[word], base_trace[word] = gain, baseline
                filled += LANES

            block = slice(count, count + LANES)
            instants[block] = times
            z[block] = self.interpolate(x, times)
            count += LANES
            next_instant = times[-1] + step

            # equalizer and slicer for every bit with its look-ahead in
            while equalized + cursor < count:
                k = equalized
                span = k + cursor - np.arange(len(fir))
                window = np.where(span >= 0, z[np.clip(span, 0, None)], 0.0)
                value = float(fir @ window)
                history = ahat[k - 1] if k >= 1 else 1.0, ahat[k - 2] if k >= 2 else 1.0
                decision = 1.0 if value - target[1] * history[0] - target[2] * history[1] >= 0 else -1.0
                if config.loop_decisions == "written" and "freq_load_bit" in events:
                    w = k + label_offset
                    if preamble_end <= w < len(readback.bits):
                        decision = 2.0 * readback.bits[w] - 1.0
                y[k], ahat[k] = value, decision
                windows[k] = window
                windows.pop(k - lookahead - 2, None)
                if k >= 1 and decision != ahat[k - 1]:
                    run = 1
                    while run < 4 and k - 1 - run >= 0 and ahat[k - 1 - run] == ahat[k - 1]:
                        run += 1
                    sign[k] = decision
                    klass[k] = 4 * (0 if decision > 0 else 1) + run - 1
                equalized += 1

                # a bit's expected sample waits for the transitions its kernel reaches
                j = k - lookahead
                if j < 0:
                    continue
                levels = [ahat[i] if i >= 0 else -1.0 for i in (j, j - 1, j - 2)]
                expected = levels[0] + target[1] * levels[1] + target[2] * levels[2]
                shifted = correction(j, sign, klass) if config.lts_correct else 0.0
                expected -= shifted
                error[j] = y[j] - expected
                if config.lms_en:
                    fir -= (config.lms_step * error[j] * windows[j] - config.lms_drift) * adapt_mask
                if config.tgt_en:
                    past = np.array([levels[1], levels[2]])
                    target[1:] += config.tgt_step * error[j] * past

                # front-end loops, with their own steps in the data
                preamble = j + label_offset < preamble_end
                quiet = True
                if config.loop_select == "quiet" and not preamble:
                    early, late = config.quiet_reach
                    quiet = not np.any(sign[max(j - late, 0):j - early + 1]) and j % LANES < LANES + early
                gain_step = config.gain_step if preamble else config.gain_step_data
                base_step = config.base_step if preamble else config.base_step_data
                regressor = expected if config.gain_regressor == "expected" else levels[0]
                if config.gain_en and quiet:
                    gain -= gain_step * error[j] * regressor * gain
                if config.base_en and quiet:
                    baseline += base_step * error[j] / max(gain, 1e-3)

                # the transition-shift loop's own error, on the written bits when asked
                if written:
                    w = j + label_offset
                    if 2 <= w < len(readback.bits):
                        bits_w = 2.0 * readback.bits[w - 2:w + 1] - 1.0
                        expected_w = bits_w[2] + target[1] * bits_w[1] + target[2] * bits_w[0]
                        expected_w -= correction(j, written_sign, written_class, label_offset)
                        error_lts[j] = y[j] - expected_w
                    else:
                        error_lts[j] = error[j]
                errors_lts = error_lts if written else error

                # transition-shift loop on the transition whose kernel errors are now known
                i = j - (kernel_first + kernel_len - 1)
                if config.lts_en and i + label_offset >= config.lts_first:
                    if written:
                        w = i + label_offset
                        edge = written_sign[w] if w < len(written_sign) else 0.0
                        edge_class = written_class[w] if edge else 0
                    else:
                        edge, edge_class = sign[i], klass[i]
                    if edge:
                        first = i + kernel_first
                        gradient_lts[edge_class] -= edge * float(taps_lts @ errors_lts[first:first + kernel_len])
                if config.lts_en and (j + 1) % config.lts_window == 0:
                    step_lts = gradient_lts * 2.0**-(config.lts_shift + np.asarray(config.lts_class_offset))
                    lts_est += step_lts - 0.5 * (step_lts[1] + step_lts[5])
                    gradient_lts[:] = 0.0
                    taps_lts = kernel()
                    lts_trace.append(lts_est.copy())

            if config.frozen:
                continue

            # feed-forward load from the two blocks on the front-end samples
            if "freq_load_bit" not in events and count >= config.acq_load_bit:
                block_b = config.acq_block_b or block_b_samples(config.tau)
                assert filled >= block_b[1], "block B is not complete at the load"
                q, _, drift, phase = feed_forward(x, config.tau, config.acq_block_a, block_b, config.acq_load_bit)
                label_offset = (q + 2) % 4 - 2
                next_instant -= phase
                freq_pending = (count + config.acq_freq_delay_words * LANES, drift)
                events["freq_load_bit"] = count
                events["freq_estimate"] = drift
            if freq_pending and count >= freq_pending[0]:
                step -= freq_pending[1]
                freq_pending = None

            # refinement, a frequency change against the loaded one and the drift it built up since refine_bit
            land = LANES * (refine_last + config.refine_land_words)
            if config.refine and "freq_load_bit" in events and "refine_bit" not in events and next_instant >= land:
                estimate = refined_frequency(x, config.tau, last=refine_last)
                events["refined_estimate"] = estimate
                events["refine_bit"] = int(np.searchsorted(instants[:count], land - LANES))
                if estimate is not None:
                    low, high = max(1.0, config.tau - 2.0**-7), config.tau + 2.0**-7
                    loaded = min(max(config.tau - events["freq_estimate"], low), high)
                    delta = min(max(config.tau + estimate, low), high) - loaded
                    next_instant += delta * max(events["refine_bit"] - config.refine_bit, 0)
                    refine_pending = (count + config.acq_freq_delay_words * LANES, delta)
            if refine_pending and count >= refine_pending[0]:
                step += refine_pending[1]
                refine_pending = None

            # loops: known-pattern acquisition from the load word on, then Mueller-Muller tracking
            first_label = label_offset + count - LANES
            if first_label < preamble_end and count - LANES >= events.get("freq_load_bit", count):
                eps = preamble_phase(z[count - LANES:count], first_label)
                acq_pipe.append(eps - np.round(eps))
                if len(acq_pipe) > config.acq_delay_words:
                    eps = acq_pipe.pop(0)
                    next_instant -= config.acq_kp * eps * step
                    step -= config.acq_ki * eps * step
            elif first_label >= preamble_end and equalized > LANES + lookahead:
                if config.trk_true_frequency:
                    step = readback.tau_true
                # the expected sample v = y - e carries the transition-shift correction
                k = np.arange(equalized - lookahead - LANES, equalized - lookahead)
                if config.trk_screen is not None:
                    # the screen reads error[k + 1], so the word's terms are those of its bits -1 to 6
                    k = k - 1
                expect = y[k] - error[k]
                terms = error[k - 1] * expect - error[k] * (y[k - 1] - error[k - 1])
                if config.trk_screen is not None:
                    window = np.abs(error[k[:, None] + np.arange(-2, 2)[None, :]])
                    terms = np.where(np.all(window < config.trk_screen, axis=1), terms, 0.0)
                timing = np.sum(terms)
                if config.trk_hold_bit is not None and first_label >= preamble_end + config.trk_hold_bit:
                    timing = 0.0
                trk_pipe.append(timing)
                if len(trk_pipe) > config.trk_delay_words:
                    delayed = trk_pipe.pop(0)
                    next_instant -= config.trk_kp * delayed
                    if not config.trk_true_frequency:
                        step -= config.trk_ki * delayed

            # the frequency floor keeps one sample per bit or more
            step = min(max(step, 1.0, config.tau - 2.0**-7), config.tau + 2.0**-7)

        instants = instants[:count]
        label = np.round(readback.bit_at(instants)).astype(np.int64)
        label = np.clip(label, 0, len(readback.bit_time) - 1)
        phase_error = (instants - readback.bit_time[label]) / readback.tau_true
        return FltResult(
            instants=instants,
            z=z[:count],
            y=y[:count],
            ahat=ahat[:count],
            error=error[:count],
            label=label,
            phase_error=phase_error,
            gain=gain_trace,
            baseline=base_trace,
            fir=fir,
            target=target,
            events=events,
            lts_est=lts_est,
            gain_final=gain,
            base_final=baseline,
            lts_trace=np.array(lts_trace),
        )


# TRAINING AND DETECTION


def ideal_samples(readback, config=None):
    """Front-end output interpolated at the true bit centres."""
    config = config or FltConfig()
    chain = FloatChain(config)
    raw = np.asarray(readback.adc, dtype=np.float64) - config.baseline
    x = config.gain * (raw + config.asym_alpha * raw * raw)
    return chain.interpolate(x, readback.bit_time)


def train_equalizer(z, bits, taps=10, cursor=3):
    """Least-squares FIR and monic target (1, g1, g2) from samples on known bits."""
    nrz = 2.0 * np.asarray(bits, dtype=np.float64) - 1.0
    rows = np.arange(taps + 2, len(z) - taps)
    span = rows[:, None] + cursor - np.arange(taps)[None, :]
    design = np.hstack([z[span], -nrz[rows - 1][:, None], -nrz[rows - 2][:, None]])
    solution, *_ = np.linalg.lstsq(design, nrz[rows], rcond=None)
    fir, target = solution[:taps], np.concatenate([[1.0], solution[taps:]])
    mse = np.mean((design @ solution - nrz[rows]) ** 2)
    return fir, target, mse


def start_state(bits):
    """Detector state after the given bits, newest bit in bit 0."""
    last = [int(b) for b in bits[-4:]]
    return sum(bit << (3 - index) for index, bit in enumerate(last))


def data_samples(result, readback, tail_bits=32):
    """Equalized samples from two bits before data bit 0 to the last tail bit.

    Instants are matched to written bits through the channel's true bit centres.
    Bits with no instant, or with two, read as zero-information samples (zero).
    """
    first = readback.data.start - 2
    count = readback.data.stop - readback.data.start + tail_bits + 2
    samples = np.zeros(count)
    hits = np.zeros(count, dtype=np.int64)
    place = result.label - first
    keep = (place >= 0) & (place < count) & (np.arange(len(place)) < len(result.y))
    np.add.at(hits, place[keep], 1)
    samples[place[keep]] = result.y[: len(place)][keep]
    slips = int(np.sum(hits != 1))
    return samples, slips


def detect(result, readback, target=None):
    from . import sova_float

    target = result.target if target is None else target
    samples, slips = data_samples(result, readback)
    data_bits = readback.data.stop - readback.data.start
    table = sova_float.DdnpTable.euclidean(target)
    state = start_state(readback.bits[: readback.data.start])
    hard, soft = sova_float.sova_sector(samples, table, data_bits, state)
    errors = int(np.sum(hard != readback.data_bits))
    return hard, soft, errors, slips


# OPERATING POINT


def shift_response(channel_config, settings, amplitude=1e-3, bits=4000, seed=11, offsets=range(-3, 5)):
    """Equalized change per T of late shift of a rising transition into bit i, over bits i + offsets.

    Every transition of a noiseless sector moves together at the true bit centres,
    and the response of one is found by least squares over its neighbours, so the
    offsets must span the whole response.
    """
    base = channel.ChannelConfig(**{**channel_config.__dict__, "ppm": 0.0, "phase": 0.0, "jitter_rms": 0.0,
                                    "noise": False, "quantize": False, "class_shift": (0.0,) * 8})
    data = np.random.default_rng(seed).integers(0, 2, bits, dtype=np.int8)
    samples = []
    for delta in (0.0, amplitude):
        config = channel.ChannelConfig(**{**base.__dict__, "class_shift": (delta,) * 8})
        sector = channel.readback(data, config, np.random.default_rng(seed))
        z = ideal_samples(sector, settings)
        samples.append(np.convolve(z, settings.fir)[settings.fir_cursor:settings.fir_cursor + len(z)])
    change = (samples[1] - samples[0]) / amplitude
    offsets = np.asarray(list(offsets))
    rows = np.arange(sector.data.start + 16, sector.data.stop - 16)
    signs = np.zeros(len(sector.bits))
    signs[1:] = np.where(sector.bits[1:] != sector.bits[:-1], 2.0 * sector.bits[1:] - 1.0, 0.0)
    design = np.stack([-signs[rows - o] for o in offsets], axis=1)
    response, *_ = np.linalg.lstsq(design, change[rows], rcond=None)
    return offsets, response


def calibrate(channel_config, seed=99, bits=20000, cursor=3):
    """Bank settings trained on known bits at the true phase, as a per-zone calibration.

    The transition-shift kernel is the equalized shift response over bits i-1 to
    i+2, given as its difference from the target's central difference.
    """
    config = channel.ChannelConfig(**{**channel_config.__dict__, "ppm": 0.0})
    trained = channel.readback(config=config, rng=np.random.default_rng(seed), data_len=bits)
    fir, target, _ = train_equalizer(ideal_samples(trained), trained.bits, cursor=cursor)
    settings = FltConfig(fir=tuple(fir), target=tuple(target), fir_cursor=cursor, tau=channel_config.tau)
    offsets, response = shift_response(channel_config, settings)
    central = np.array([1.0, 1.0 + target[1], target[1] + target[2], target[2]])
    settings.lts_kernel_delta = tuple(response[(offsets >= -1) & (offsets <= 2)] - central)
    return settings


def bit_error_rate(channel_config, total_bits=200000, sector_bits=40000, seed=1, flt_config=None):
    """Detector BER of the floating-point chain over whole sectors, with slips counted as read."""
    flt_config = flt_config or calibrate(channel_config)
    rng = np.random.default_rng(seed)
    errors = slips = bits = 0
    while bits < total_bits:
        sector = channel.readback(config=channel_config, rng=rng, data_len=min(sector_bits, total_bits - bits))
        result = FloatChain(flt_config).run(sector)
        _, _, sector_errors, sector_slips = detect(result, sector)
        errors += sector_errors
        slips += sector_slips
        bits += sector.data.stop - sector.data.start
    return errors / bits, errors, slips


def snr_for_ber(target_ber=1e-3, low=14.0, high=22.0, steps=6, **kwargs):
    """SNR in dB at which the BER crosses target_ber, by bisection on log BER."""
    base = kwargs.pop("channel_config", channel.ChannelConfig())
    points = []

    def measure(snr):
        config = channel.ChannelConfig(**{**base.__dict__, "snr_db": snr})
        ber = bit_error_rate(config, **kwargs)[0]
        points.append((snr, ber))
        return ber

    for _ in range(steps):
        middle = 0.5 * (low + high)
        if measure(middle) > target_ber:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high), sorted(points)


def acquisition_error(snr_db, ppm, trials=200, seed=100, bit=160, flt_config=None):
    """Phase error at a preamble bit over random initial phases, in T, one value per trial.

    The timing loop is the only loop running, and the sign of the offset
    alternates between trials when ``ppm`` is given as a single value.
    """
    flt_config = flt_config or FltConfig(lms_en=False, tgt_en=False, gain_en=False, base_en=False)
    errors = np.zeros(trials)
    for trial in range(trials):
        rng = np.random.default_rng(seed + trial)
        offset = ppm if trial % 2 else -ppm
        config = channel.ChannelConfig(snr_db=snr_db, ppm=offset)
        sector = channel.readback(config=config, rng=rng, data_len=64)
        result = FloatChain(flt_config).run(sector)
        errors[trial] = result.phase_error[np.argmin(np.abs(result.label - bit))]
    return errors


# TRANSITION-SHIFT LOOP


def lts_sector(y, levels, start, stop, target, estimates, shift=11, window=128, kernel_delta=(0.0,) * 4):
    """One sector of the floating-point LTS loop over data bits start to stop-1.

    ``y`` and ``levels`` (NRZ decisions) are indexed by written bit. Estimates are
    in T and come back relative to the mean of the run-2 classes.
    """
    estimates = np.array(estimates, dtype=np.float64)
    estimates -= 0.5 * (estimates[1] + estimates[5])
    g1, g2 = target[1], target[2]
    kernel = np.array([1.0, 1.0 + g1, g1 + g2, g2]) + np.asarray(kernel_delta, dtype=np.float64)
    first_used, last_used = start + 8, stop - 8
    for begin in range(start, stop, window):
        end = min(begin + window, stop)
        low, high = begin - 4, min(end + 4, len(levels) - 1)
        signed = np.array([shift_of(levels, i, estimates) for i in range(low - 2, high + 2)])
        expected = levels[low:high].copy()
        expected[2:] += g1 * levels[low + 1:high - 1] + g2 * levels[low:high - 2]
        for n, tap in enumerate(kernel):
            expected -= tap * signed[3 - n:3 - n + high - low]
        err = y[low:high] - expected

        gradient = np.zeros(8)
        for i in range(max(begin, first_used), min(end, last_used)):
            if levels[i] == levels[i - 1]:
                continue
            sign = shift_of(levels, i, np.arange(8) + 1.0)
            klass = int(abs(sign)) - 1
            n = i - low
            gradient[klass] += -np.sign(sign) * float(kernel @ err[n - 1:n + 3])
        step = gradient * 2.0**-shift
        estimates += step - 0.5 * (step[1] + step[5])
    return estimates


def lts_tracking(shifts, snr_db=channel.OPERATING_SNR_DB, sectors=3, data_bits=40000, seed=5, shift=11,
                 **overrides):
    """Class estimates after each sector for a channel with the given per-class shifts."""
    base = channel.ChannelConfig(snr_db=snr_db)
    settings = calibrate(base)
    for name, value in overrides.items():
        setattr(settings, name, value)
    config = channel.ChannelConfig(snr_db=snr_db, class_shift=tuple(shifts))
    rng = np.random.default_rng(seed)
    estimates = np.zeros(8)
    history = []
    for _ in range(sectors):
        settings.lts_est = tuple(estimates)
        sector = channel.readback(config=config, rng=rng, data_len=data_bits)
        result = FloatChain(settings).run(sector)
        if settings.lts_en:
            estimates = result.lts_est.copy()
            history.append(estimates.copy())
            continue
        hard, _, _, _ = detect(result, sector)
        y = np.zeros(len(sector.bits))
        keep = result.label < len(y)
        y[result.label[keep]] = result.y[keep]
        decided = sector.bits.astype(np.float64).copy()
        decided[sector.data] = hard
        levels = 2.0 * decided - 1.0
        estimates = lts_sector(y, levels, sector.data.start, sector.data.stop, result.target, estimates, shift)
        history.append(estimates.copy())
    return history
