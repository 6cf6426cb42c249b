"""Gate-level run of the synthesized rqc_top: the reset check, then the Bell-state test."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from test_gate import outputs_known_after_reset  # noqa: E402,F401
from test_top import bell_state  # noqa: E402,F401
