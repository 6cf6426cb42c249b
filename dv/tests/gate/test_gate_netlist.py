"""Gate-level runs of a synthesized rqc_top: the reset check, the Bell-state test and the short pulse test."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from test_gate import outputs_known_after_reset  # noqa: E402,F401
from test_gate_pulses import pulse_flux_window  # noqa: E402,F401
from test_top import bell_state  # noqa: E402,F401
