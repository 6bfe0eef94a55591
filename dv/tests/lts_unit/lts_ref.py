CLASSES = 8
ACC_MAX = (1 << 23) - 1
ACC_MIN = -(1 << 23)


def sat(value, low, high):
    return max(low, min(high, value))


def transition(bits, j):
    """(class, rising) of the transition into bits[j], or None."""
    if bits[j] == bits[j - 1]:
        return None
    run = 1
    for back in range(2, 5):
        if bits[j - back] != bits[j - 1]:
            break
        run += 1
    polarity = 0 if bits[j] else 1
    return 4 * polarity + run - 1, bool(bits[j])


def kernel_terms(bits, table, first, last):
    """4 K[j] for j in first..last, read from the table of 4 k[n] est[c] with the sign of each transition."""
    def entry(tap, j):
        found = transition(bits, j)
        if found is None:
            return 0
        return table[tap][found[0]] if found[1] else -table[tap][found[0]]

    return {j: entry(0, j + 1) + entry(1, j) + entry(2, j - 1) + entry(3, j - 2) for j in range(first, last + 1)}


def expected_levels(bits, est, first, last):
    """v[j] for j in first..last, LSB 1/256, from the signed shifts of the estimates."""
    def shift(j):
        found = transition(bits, j)
        if found is None:
            return 0
        cls, rising = found
        return est[cls] if rising else -est[cls]

    return {j: (256 if bits[j] else -256) - shift(j) - shift(j + 1) for j in range(first, last + 1)}


class LtsRef:
    """The LTS loop word by word, from its chapter of the specification.

    It matches the unit when at least 9 idle cycles follow every word that ends a
    window or loads a bank, so that every update is in force before the next word.
    """

    def __init__(self):
        self.target = [(0, 0)] * 3
        self.bank = 0
        self.en = False
        self.shift = 0
        self.kernel = [0] * 4
        self.acc = [0] * CLASSES
        self.use_est = [0] * CLASSES
        self.use_g = (0, 0)
        self.sums = [0] * CLASSES
        self.words = []
        self.reports = []
        self.snaps = []
        self.window = 0
        self.round_up = 0
        self.odd_updates = 0

    # TARGET REGISTERS
    def ctl_load(self, bank, g1, g2):
        self.target[bank] = (g1, g2)

    def target_update(self, bank, g1, g2):
        self.target[bank] = (g1, g2)

    # DECISION WORDS
    def word(self, ctl, bits, llr, y, par):
        """ctl: dict of markers; bits, llr, y: 8 lanes each; par: (en, shift, est[, kernel]) of the word's bank."""
        if ctl.get("bank_load"):
            en, shift, est = par[:3]
            self.kernel = list(par[3]) if len(par) > 3 else [0] * 4
            self.bank = ctl["bank"]
            self.en, self.shift = bool(en), shift
            self.sums = [0] * CLASSES
            self.use_g = self.target[self.bank]
            self.round_up = 0
            if self.en:
                run2 = est[1] + est[5]
                self.acc = [sat(65536 * e - 32768 * run2, ACC_MIN, ACC_MAX) for e in est]
                self.use_est = [a >> 16 for a in self.acc]
            else:
                self.acc = [65536 * e for e in est]
                self.use_est = list(est)
        data = not ctl.get("empty")
        if data:
            self.words.append((bits, llr, y))
            if len(self.words) >= 3:
                self._evaluate(*self.words[-3:])
        end = ctl.get("close") or (data and self.window == 15)
        if data:
            self.window = (self.window + 1) % 16
        if end:
            self._update()
        if ctl.get("close"):
            if ctl.get("snap_en"):
                self.snaps.append((ctl.get("seq", 0), self.bank, [a >> 16 for a in self.acc]))
            self.words = []
            self.window = 0

    def _evaluate(self, previous, current, arriving):
        bits = [*previous[0], *current[0], *arriving[0]]
        live = [v != 0 for v in (*previous[1], *current[1], *arriving[1])]
        y = [*previous[2], *current[2], *arriving[2]]
        g1, g2 = self.use_g
        level = expected_levels(bits, self.use_est, 5, 17)
        table = [[4 * k * e for e in self.use_est] for k in self.kernel]
        correction = kernel_terms(bits, table, 7, 17)
        h = [256 + 4 * self.kernel[0], 256 + g1 + 4 * self.kernel[1], g1 + g2 + 4 * self.kernel[2],
             g2 + 4 * self.kernel[3]]
        err = {}
        for j in range(7, 18):
            x = 256 * level[j] + g1 * level[j - 1] + g2 * level[j - 2] - correction[j]
            err[j] = 4 * y[j] - ((x + 512) >> 10)
        for lane in range(8):
            j = 8 + lane
            found = transition(bits, j)
            if found is None or not all(live[j - 1:j + 3]):
                continue
            cls, rising = found
            z = h[0] * err[j - 1] + h[1] * err[j] + h[2] * err[j + 1] + h[3] * err[j + 2]
            self.sums[cls] += -z if rising else z

    def _update(self):
        if self.en:
            delta = [(s * 1024) >> self.shift for s in self.sums]
            run2 = delta[1] + delta[5]
            mean = (run2 + self.round_up) >> 1
            if run2 & 1:
                self.round_up ^= 1
                self.odd_updates += 1
            self.acc = [sat(a + d - mean, ACC_MIN, ACC_MAX) for a, d in zip(self.acc, delta)]
            est = [a >> 16 for a in self.acc]
            self.use_est = est
            self.reports.append((self.bank, est))
        self.sums = [0] * CLASSES
        self.use_g = self.target[self.bank]
