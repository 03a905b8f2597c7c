import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import sim  # noqa: E402

SOURCES = ([sim.RTL / "onx_pkg.sv"] + sim.read_filelist(sim.RTL / "lib" / "lib.f") +
           sim.read_filelist(sim.RTL / "pm" / "pm.f") + [HERE / "tb_pm.sv"])


def test_pm():
    sim.run("tb_pm", "pm_tests", SOURCES, None, "pm_tb", seed=5)
