import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from test_cd import cd_phase_wraps  # noqa: F401
from test_netlist import outputs_known_after_reset  # noqa: F401
