import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

import loop_study  # noqa: E402


@pytest.fixture(scope="module")
def low_noise_fit():
    return loop_study.fitted(loop_study.LOW_NOISE_SNR_DB)


def test_early_sampling_pushes_the_wrong_way_without_the_screen(low_noise_fit):
    _, plain, screened, _ = loop_study.s_curve(low_noise_fit, -0.2, bits=3000)
    assert plain > 0.2
    assert screened < -0.1


def test_late_sampling_is_corrected_either_way(low_noise_fit):
    _, plain, screened, kept = loop_study.s_curve(low_noise_fit, 0.2, bits=3000)
    assert plain > 0.2 and screened > 0.2
    assert kept > 0.7


def test_screen_holds_lock_on_a_short_sector():
    case = (1.3, -1000.0)
    plain = loop_study.lock_case((*case, None, 1, 6000, 603))
    screened = loop_study.lock_case((*case, loop_study.SCREEN, 1, 6000, 603))
    assert plain[0][0] > 0
    assert screened[0][0] == 0



def test_refinement_error_at_high_tau():
    errors = np.array([loop_study.frequency_errors((1.45, ppm, 700 + n)) for ppm in (1000.0, -1000.0) for n in range(8)])
    feed_forward, refined = np.sqrt(np.mean(errors**2, axis=0))
    assert refined < 0.6 * feed_forward and refined < 500
