from dataclasses import dataclass, field

from .fixed import sat, wrap

CLASSES = 8
WORDS_PER_WINDOW = 16
ESTIMATE_DELAY = 9       # cycles from a window's last word, or a load, to the first word that uses the new estimates
ACC_BITS = 24
TAPS = 4
KERNEL_W = 6
SHIFT_MIN = 11           # smallest stable step shift, the register clamps below it
SHIFT_MAX = 15
SHIFT_WORD = 80          # bank word that holds SHIFT in bits 3:0


def transition_class(bits, index):
    """(class, sign) of the transition into bits[index], or None when the bit repeats.

    bits is a list of the sector's decisions; the run is counted over
    bits[index-1] down to bits[index-4].
    """
    if index < 1 or bits[index] == bits[index - 1]:
        return None
    level = bits[index - 1]
    run = 0
    for back in range(index - 1, max(index - 5, -1), -1):
        if bits[back] != level:
            break
        run += 1
    polarity = 0 if bits[index] else 1
    return 4 * polarity + min(run, 4) - 1, 1 if bits[index] else -1


# KERNEL


def bank_kernel(bank):
    """Signed kernel correction k[0..3] of an unpacked bank."""
    return [wrap(int(v), KERNEL_W) for v in bank["lts"]["kernel"]]


def kernel_taps(g1, g2, kernel):
    """h[0..3] over the bits i-1 to i+2, LSB 1/256."""
    k0, k1, k2, k3 = kernel
    return [256 + 4 * k0, 256 + g1 + 4 * k1, g1 + g2 + 4 * k2, g2 + 4 * k3]


def kernel_table(kernel, est):
    """4 k[n] est[c] for the four taps and eight classes."""
    return [[4 * k * e for e in est] for k in kernel]


# REGISTER CLAMP


def clamp_shift(value):
    return max(int(value) & 0xF, SHIFT_MIN)


def shift_word_write(old, data, strb, mask=0xFFFFFFFF):
    """Bank word 80 after a write: a byte-0 write below SHIFT_MIN stores SHIFT_MIN."""
    lanes = sum(0xFF << (8 * byte) for byte in range(4) if (strb >> byte) & 1) & mask
    value = (old & ~lanes) | (data & lanes)
    if strb & 1 and (data & 0xF) < SHIFT_MIN:
        value = (value & ~0xF) | SHIFT_MIN
    return value


# ERROR


def expected_error(bits, samples, index, est, g1, g2, classes=None, kernel=(0, 0, 0, 0)):
    """err[index] = 4 y - floor((X + 512) / 1024), LSB 1/64, with the kernel term K.

    classes, when given, holds transition_class() of every bit.
    """
    def shift(i):
        if i < 1 or i >= len(bits):
            return 0
        found = classes[i] if classes is not None else transition_class(bits, i)
        return 0 if found is None else found[1] * est[found[0]]

    def level(i):
        if i < 0:
            return 0
        return 256 * (2 * bits[i] - 1) - shift(i) - shift(i + 1)

    k0, k1, k2, k3 = kernel
    correction = k0 * shift(index + 1) + k1 * shift(index) + k2 * shift(index - 1) + k3 * shift(index - 2)
    x = 256 * level(index) + g1 * level(index - 1) + g2 * level(index - 2) - 4 * correction
    return 4 * samples[index] - ((x + 512) >> 10)


@dataclass
class Update:
    cycle: int
    bank: int
    est: list


@dataclass
class LtsState:
    enable: int = 0
    shift: int = 0
    kernel: list = field(default_factory=lambda: [0] * TAPS)
    bank: int = 0
    parity: int = 0
    acc: list = field(default_factory=lambda: [0] * CLASSES)
    sums: list = field(default_factory=lambda: [0] * CLASSES)
    est: list = field(default_factory=lambda: [0] * CLASSES)


class LtsModel:
    """Transaction-level model of swr_lts on the decision stream.

    Call ctl() for every word on eq_det_ctl, target() for every eq_lts_tgt update
    and decision() for every word on det_dec_word, each with its cycle and in
    cycle order.
    """

    def __init__(self, banks):
        self.banks = banks
        self.targets = [(0, 0)] * len(banks)
        self.state = LtsState()
        self.target_in_use = (0, 0)
        self.est_in_use = [0] * CLASSES
        self.pending = []          # (first word cycle that uses them, estimates)
        self.updates = []
        self.snaps = []
        self.bits = []
        self.classes = []
        self.samples = []
        self.llrs = []
        self.word_cycles = []
        self.data_words_in_window = 0

    # INPUTS

    def ctl(self, cycle, ctl):
        if ctl.get("valid") and ctl.get("bank_load"):
            tgt = self.banks[ctl["bank"]]["eq"]["tgt"]
            self.targets[ctl["bank"]] = (wrap(tgt[0], 10), wrap(tgt[1], 10))

    def target(self, cycle, update):
        if update.get("valid"):
            self.targets[update["bank"]] = (wrap(update["tgt"][0], 10), wrap(update["tgt"][1], 10))

    def decision(self, cycle, word):
        ctl = word["ctl"]
        if not ctl.get("valid"):
            return
        self._settle(cycle)
        if ctl.get("bank_load"):
            self._load(cycle, int(ctl["bank"]))
        if ctl.get("sos"):
            self.bits, self.classes, self.samples, self.llrs, self.word_cycles = [], [], [], [], []
        if not ctl.get("empty"):
            hard = word["hard"]
            self.bits += [(int(hard) >> lane) & 1 if isinstance(hard, int) else int(hard[lane]) for lane in range(8)]
            for index in range(len(self.bits) - 8, len(self.bits)):
                self.classes.append(transition_class(self.bits, index))
            self.samples += [wrap(int(v), 8) for v in word["y"]]
            self.llrs += [wrap(int(v), 6) for v in word["llr"]]
            self.word_cycles.append(cycle)
            self._evaluate(len(self.word_cycles) - 2)
            self.data_words_in_window += 1
        if ctl.get("close") or self.data_words_in_window == WORDS_PER_WINDOW:
            self._window_end(cycle, ctl)

    # LOOP

    def _load(self, cycle, bank):
        state = self.state
        par = self.banks[bank]["lts"]
        state.enable = int(par["en"])
        state.shift = int(par["shift"])
        state.kernel = bank_kernel(self.banks[bank])
        state.bank = bank
        state.parity = 0
        state.est = [wrap(v, 8) for v in par["est"]]
        if state.enable:
            middle = 32768 * (state.est[1] + state.est[5])
            state.acc = [sat(65536 * v - middle, ACC_BITS) for v in state.est]
        else:
            state.acc = [65536 * v for v in state.est]
        state.sums = [0] * CLASSES
        self.target_in_use = self.targets[bank]
        self.est_in_use = list(state.est)
        self.pending = [(cycle + ESTIMATE_DELAY, [a >> 16 for a in state.acc])]

    def _settle(self, cycle):
        while self.pending and cycle >= self.pending[0][0]:
            self.est_in_use = self.pending.pop(0)[1]

    def _evaluate(self, word):
        """Transitions of data word `word` (from 1), now that word + 1 has arrived."""
        if word < 1:
            return
        est, (g1, g2), kernel = self.est_in_use, self.target_in_use, self.state.kernel
        taps = kernel_taps(g1, g2, kernel)
        bits, samples, llrs = self.bits, self.samples, self.llrs
        for index in range(8 * word, 8 * word + 8):
            found = self.classes[index]
            if found is None:
                continue
            if any(llrs[i] == 0 for i in range(index - 1, index + 3)):
                continue
            errors = [expected_error(bits, samples, index + offset, est, g1, g2, self.classes, kernel)
                      for offset in (-1, 0, 1, 2)]
            z = sum(h * e for h, e in zip(taps, errors))
            klass, sign = found
            self.state.sums[klass] = self.state.sums[klass] - sign * z

    def _window_end(self, cycle, ctl):
        state = self.state
        self.data_words_in_window = 0
        if state.enable:
            step = [(s * 1024) >> state.shift for s in state.sums]
            middle = (step[1] + step[5] + state.parity) >> 1
            state.acc = [sat(a + d - middle, ACC_BITS) for a, d in zip(state.acc, step)]
            state.est = [a >> 16 for a in state.acc]
            state.parity ^= (step[1] + step[5]) & 1
            self.updates.append(Update(cycle + ESTIMATE_DELAY, state.bank, list(state.est)))
            self.pending.append((cycle + ESTIMATE_DELAY, list(state.est)))
        state.sums = [0] * CLASSES

        # the target in use is copied in the cycle after the word, before the next word arrives
        self.target_in_use = self.targets[state.bank]
        if ctl.get("close") and ctl.get("snap_en"):
            self.snaps.append((ctl["seq"], ctl["bank"], list(state.est)))
