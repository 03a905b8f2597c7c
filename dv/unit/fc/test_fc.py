import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parent / "ord"))

import sim  # noqa: E402
from ord_sources import lib_sources  # noqa: E402

SOURCES = ([sim.RTL / "onx_pkg.sv"] + lib_sources() + sim.read_filelist(sim.RTL / "fc" / "fc.f") +
           [HERE / "onx_fc_tb.sv"])


def test_fc():
    sim.run("onx_fc_tb", "fc_tests", SOURCES, None, "fc_tb", seed=11)
