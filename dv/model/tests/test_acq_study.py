import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

import acq_study  # noqa: E402


def test_gain_steps_follow_the_ratio_words():
    assert acq_study.after_the_ratio(1.2) == 20 and acq_study.after_the_ratio(1.45) == 25


def test_noiseless_sectors_load_and_acquire():
    case = acq_study.Case(noise=False)
    rows = [acq_study.sector_error((case, ppm, acq_study.FIRST_SEED + n)) for ppm in acq_study.OFFSETS
            for n in range(6)]
    assert all(frequency is not None and abs(frequency) < 400 for _, frequency in rows)
    assert max(abs(phase) for phase, _ in rows) < 0.03
