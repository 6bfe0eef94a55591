import random

import numpy as np

from .lts import transition_class

# Shifts per class (T) of the four tracking cases: one run-1 class, one run-4+ class, every class, and
# every class with a common offset of 0.05 T, which the loop must not see
TRACKING_CASES = {
    "single_rise_run1": (0.15, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0),
    "single_fall_run4": (0.0, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0, -0.15),
    "several_classes": (0.12, 0.03, -0.10, 0.15, -0.08, -0.03, 0.06, -0.15),
    "common_offset": tuple(v + 0.05 for v in (0.10, 0.0, -0.05, 0.10, -0.05, 0.0, 0.05, -0.10)),
}


def shifted_samples(bits, g1, g2, shifts, noise=0.0, rng=None):
    """Equalized samples (1/16 target unit) of bits whose transitions are moved by shifts (1/256 T).

    This is the loop's own shift model, the levels next to a transition moved by
    -s shift and then the target (256, g1, g2), so a loop with est = shifts sees
    only the rounding and the noise (in 1/16 target units).
    """
    rng = rng or random.Random(0)
    classes = [transition_class(bits, i) for i in range(len(bits))]

    def moved(i):
        if i < 1 or i >= len(bits) or classes[i] is None:
            return 0
        klass, sign = classes[i]
        return sign * shifts[klass]

    def level(i):
        return 256 * (2 * bits[i] - 1) - moved(i) - moved(i + 1) if i >= 0 else -256

    samples = []
    for i in range(len(bits)):
        x = 256 * level(i) + g1 * level(i - 1) + g2 * level(i - 2)
        samples.append(max(-128, min(127, round(x / 4096 + (rng.gauss(0.0, noise) if noise else 0.0)))))
    return samples


def relative_to_run2(shifts):
    """Shifts against the mean of the two run-2 classes (1 and 5), the loop's zero."""
    shifts = np.asarray(shifts, dtype=np.float64)
    return shifts - 0.5 * (shifts[1] + shifts[5])


def tracking_error(estimates, shifts):
    """Per-class estimate minus the injected shift, both relative to the run-2 mean."""
    return np.asarray(estimates, dtype=np.float64) - relative_to_run2(shifts)
