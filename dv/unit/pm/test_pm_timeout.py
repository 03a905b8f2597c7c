import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import sim  # noqa: E402
from test_pm import SOURCES  # noqa: E402


def test_pm_timeout():
    sim.run("tb_pm", "pm_timeout_tests", SOURCES, None, "pm_tb", seed=5)
