import random

import numpy as np

from swr_model.lts import expected_error, transition_class
from swr_model.lts_measure import relative_to_run2, shifted_samples, tracking_error
from swr_model import channel

G1, G2 = 205, 51
SHIFTS = (20, 3, -10, 25, -15, -3, 10, -25)


def random_bits(seed, count=4000):
    rng = random.Random(seed)
    return [rng.randint(0, 1) for _ in range(count)]


def test_classes_agree_with_the_channel():
    bits = random_bits(1)
    ours = [transition_class(bits, i) for i in range(len(bits))]
    theirs = channel.transition_classes(bits)
    for index in range(5, len(bits)):
        want = None if theirs[index] < 0 else int(theirs[index])
        assert (ours[index] or (None,))[0] == want, f"bit {index}"


def test_noiseless_errors_vanish_at_the_true_shifts():
    bits = random_bits(2)
    samples = shifted_samples(bits, G1, G2, SHIFTS)
    errors = [expected_error(bits, samples, i, list(SHIFTS), G1, G2) for i in range(8, len(bits) - 2)]
    assert max(abs(e) for e in errors) <= 2, "error beyond the rounding of y"


def test_gradient_sign_follows_the_shift():
    """A late class gives a positive correlation sum when the estimate is zero."""
    bits = random_bits(3)
    for klass in (0, 3, 4, 7):
        shifts = [0] * 8
        shifts[klass] = 30
        samples = shifted_samples(bits, G1, G2, shifts)
        total = 0
        for i in range(8, len(bits) - 3):
            found = transition_class(bits, i)
            if found is None or found[0] != klass:
                continue
            errors = [expected_error(bits, samples, i + k, [0] * 8, G1, G2) for k in (-1, 0, 1, 2)]
            z = 256 * errors[0] + (256 + G1) * errors[1] + (G1 + G2) * errors[2] + G2 * errors[3]
            total -= found[1] * z
        assert total > 0, f"class {klass}"


def test_relative_figure():
    shifts = np.array((0.12, 0.03, -0.10, 0.15, -0.08, -0.03, 0.06, -0.15))
    assert np.allclose(relative_to_run2(shifts + 0.05), relative_to_run2(shifts))
    assert np.allclose(tracking_error(relative_to_run2(shifts), shifts), 0.0)
