import numpy as np

STATES = 16
PATTERNS = 32
WINDOW_BITS = 128
WARM_BITS = 32
TAIL_BITS = 32

# A pattern holds bits a[k-4..k] with a[k] in bit 0, a state holds a[k-3..k].
# A radix-4 step from state s0 over bits (b0, b1) reaches s2 = (s0 & 3) << 2 | b0 << 1 | b1.
# The predecessor index of s0 as seen from s2 is s0 >> 2: bit 1 is the older dropped bit.
NO_PATH = 1.0e30


# TRELLIS TABLES


def _trellis():
    target = np.arange(STATES)
    index = np.arange(4)
    before = (index[None, :] << 2) | (target[:, None] >> 2)
    first = ((before << 1) | ((target[:, None] >> 1) & 1)) & 31
    second = ((before << 2) | target[:, None]) & 31
    metric_index = before * 4 + (target[:, None] & 3)
    return before, first, second, metric_index


PRED, PATTERN_FIRST, PATTERN_SECOND, BM4_INDEX = _trellis()
STATE_BITS = (np.arange(STATES)[:, None] >> np.arange(3, -1, -1)[None, :]) & 1  # [state, age]


def symbols(pattern_bits, polarity="bipolar"):
    if polarity == "bipolar":
        return 2.0 * pattern_bits - 1.0
    return pattern_bits.astype(float)


def ideal_means(target, polarity="bipolar"):
    """Means m0, m1, m2 of every pattern for a monic target (1, g1, g2)."""
    gains = np.asarray(target, dtype=float)
    pattern = np.arange(PATTERNS)
    bit = [(pattern >> age) & 1 for age in range(5)]  # bit[age] is a[k-age]
    x = [symbols(b, polarity) for b in bit]
    means = np.zeros((3, PATTERNS))
    for delay in range(3):
        means[delay] = sum(gains[tap] * x[delay + tap] for tap in range(3))
    return means


class DdnpTable:
    """Floating-point DDNP parameters per 5-bit pattern."""

    def __init__(self, means, predictors=None, inverse_variance=None, log_variance=None):
        self.means = np.asarray(means, dtype=float).reshape(3, PATTERNS)
        self.predictors = (
            np.zeros((2, PATTERNS)) if predictors is None else np.asarray(predictors, float).reshape(2, PATTERNS)
        )
        self.inverse_variance = (
            np.ones(PATTERNS) if inverse_variance is None else np.asarray(inverse_variance, float)
        )
        self.log_variance = np.zeros(PATTERNS) if log_variance is None else np.asarray(log_variance, float)

    @classmethod
    def euclidean(cls, target, polarity="bipolar"):
        return cls(ideal_means(target, polarity))

    def branch_metrics(self, y, zero_info=None):
        """Radix-2 metrics [bit, pattern] for y[2:], using y[0] and y[1] as history."""
        y = np.asarray(y, dtype=float)
        now = y[2:, None] - self.means[0][None, :]
        one = y[1:-1, None] - self.means[1][None, :]
        two = y[:-2, None] - self.means[2][None, :]
        error = now - self.predictors[0] * one - self.predictors[1] * two
        metric = error * error * self.inverse_variance + self.log_variance
        if zero_info is not None:
            metric[np.asarray(zero_info, bool)] = 0.0
        return metric


# WINDOWED RADIX-4 SOVA


def window_plan(data_bits, window_bits=WINDOW_BITS, warm_bits=WARM_BITS, tail_bits=TAIL_BITS):
    """(first bit of the forward pass, first data bit, data bit count) per window."""
    plan = []
    for start in range(0, data_bits, window_bits):
        count = min(window_bits, data_bits - start)
        begin = start - warm_bits if start else 0
        plan.append((begin, start, count))
    return plan


def _forward(bm2, first_bit, steps, start_state):
    """Forward radix-4 ACS for a batch of windows over the same step count."""
    batch = len(first_bit)
    metric = np.zeros((batch, STATES))
    known = start_state >= 0
    metric[known] = NO_PATH
    metric[known, start_state[known]] = 0.0
    rows = []
    rows_index = np.arange(batch)[:, None, None]
    for step in range(steps):
        k = first_bit + 2 * step
        first = bm2[k][:, PATTERN_FIRST.ravel()].reshape(batch, STATES, 4)
        second = bm2[k + 1][:, PATTERN_SECOND.ravel()].reshape(batch, STATES, 4)
        candidate = metric[rows_index, PRED[None, :, :]] + first + second
        winner = np.argmin(candidate, axis=2)
        best = np.take_along_axis(candidate, winner[:, :, None], 2)[:, :, 0]
        difference = candidate - best[:, :, None]
        rows.append((winner, difference))
        metric = np.minimum(best, NO_PATH)
    return metric, rows


def _losers(winner, difference, mode):
    """Competing predecessor indices and metric differences injected per state."""
    index = np.arange(4)
    if mode == "single":
        masked = np.where(index[None, None, :] == winner[:, :, None], np.inf, difference)
        loser = np.argmin(masked, axis=2)
        return [(loser, np.take_along_axis(masked, loser[:, :, None], 2)[:, :, 0])]
    out = []
    for bit in (2, 1):
        differs = ((index[None, None, :] ^ winner[:, :, None]) & bit) != 0
        masked = np.where(differs, difference, np.inf)
        loser = np.argmin(masked, axis=2)
        out.append((loser, np.take_along_axis(masked, loser[:, :, None], 2)[:, :, 0]))
    return out


def _backward(metric, rows, mode, saturation):
    """Trace back from the best end state and update the per-state reliabilities."""
    batch = metric.shape[0]
    batch_index = np.arange(batch)
    state = np.argmin(metric, axis=1)
    reliability = np.full((batch, STATES), np.inf)
    hard = []
    soft = []
    for winner, difference in reversed(rows):
        if saturation is not None:
            difference = np.minimum(difference, saturation)
        moved = np.full((batch, STATES), np.inf)
        source = PRED[np.arange(STATES)[None, :], winner]
        np.minimum.at(moved, (np.repeat(batch_index, STATES), source.ravel()), reliability.ravel())
        for loser, delta in _losers(winner, difference, mode):
            target = PRED[state, loser[batch_index, state]]
            moved[batch_index, target] = np.minimum(moved[batch_index, target], delta[batch_index, state])
        state = PRED[state, winner[batch_index, state]]
        moved[batch_index, state] = np.inf
        reliability = moved
        bits = STATE_BITS[state]  # [batch, age] with age 0 the oldest bit
        step_hard = []
        step_soft = []
        for age in (0, 1):
            differs = STATE_BITS[None, :, age] != bits[:, age][:, None]
            step_hard.append(bits[:, age])
            step_soft.append(np.min(np.where(differs, reliability, np.inf), axis=1))
        hard.append(step_hard)
        soft.append(step_soft)
    hard = np.array(hard[::-1])  # [step, 2, batch]
    soft = np.array(soft[::-1])
    return hard.transpose(2, 0, 1).reshape(batch, -1), soft.transpose(2, 0, 1).reshape(batch, -1)


def sova_block(bm2, start_state=-1, mode="two", saturation=None):
    """One unwindowed block: bm2[bit, pattern] for an even number of bits.

    Returns hard bits and reliabilities for every bit except the last four, which
    stay in the end state. The first four outputs belong to the start state.
    """
    steps = bm2.shape[0] // 2
    metric, rows = _forward(bm2, np.array([0]), steps, np.array([start_state]))
    hard, soft = _backward(metric, rows, mode, saturation)
    return hard[0][4:], soft[0][4:]


def sova_sector(y, table, data_bits, start_state, zero_info=None, mode="two", saturation=None,
                window_bits=WINDOW_BITS, warm_bits=WARM_BITS, tail_bits=TAIL_BITS):
    """Windowed SOVA of one sector.

    y holds the samples from two bits before data bit 0 on, through the last tail bit
    (data_bits + tail_bits of them after the history). Missing samples and bits
    flagged in zero_info get zero branch metrics. Returns hard bits and signed
    reliabilities (positive for 1) of the data bits.
    """
    total = data_bits + tail_bits
    y = np.asarray(y, dtype=float)
    samples = np.zeros(total + 2)
    samples[: min(len(y), total + 2)] = y[: total + 2]
    blank = np.zeros(total, bool)
    blank[max(len(y) - 2, 0):] = True
    if zero_info is not None:
        blank[: len(zero_info)] |= np.asarray(zero_info, bool)[:total]
    bm2 = table.branch_metrics(samples, blank)
    return sova_windows(bm2, data_bits, start_state, mode, saturation, window_bits, warm_bits, tail_bits)


def sova_windows(bm2, data_bits, start_state, mode="two", saturation=None,
                 window_bits=WINDOW_BITS, warm_bits=WARM_BITS, tail_bits=TAIL_BITS):
    """Windowed SOVA on radix-2 metrics bm2[data bit, pattern]; missing rows count as zero."""
    plan = window_plan(data_bits, window_bits, warm_bits, tail_bits)
    need = (len(plan) - 1) * window_bits + window_bits + tail_bits
    padded = np.zeros((max(need, bm2.shape[0]), PATTERNS))
    padded[: bm2.shape[0]] = bm2
    bm2 = padded
    hard = np.zeros(data_bits, np.uint8)
    soft = np.zeros(data_bits)
    groups = {}
    for begin, start, count in plan:
        steps = (start - begin + window_bits + tail_bits) // 2
        groups.setdefault(steps, []).append((begin, start, count))
    for steps, windows in groups.items():
        first_bit = np.array([w[0] for w in windows])
        start_states = np.array([start_state if w[1] == 0 else -1 for w in windows])
        metric, rows = _forward(bm2, first_bit, steps, start_states)
        window_hard, window_soft = _backward(metric, rows, mode, saturation)
        for row, (begin, start, count) in enumerate(windows):
            first = start - begin + 4
            hard[start:start + count] = window_hard[row, first:first + count]
            soft[start:start + count] = window_soft[row, first:first + count]
    return hard, np.where(hard == 1, soft, -soft)
