import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_accuracy"))

# The accuracy tests, run on the build without the optional units.
from test_top_accuracy import *  # noqa: E402,F401,F403
