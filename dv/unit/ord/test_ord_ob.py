import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE))

import sim  # noqa: E402
from ord_sources import ord_sources  # noqa: E402

SOURCES = ord_sources() + [HERE / "onx_ord_ob_tb.sv"]

# stamps of four bits wrap after 16 entries, so the ordering tests pass far more traffic than the
# counters can count
SMALL = {"STAMP_W": 4, "P_BURSTS": 8, "NP_ENTRIES": 8, "CPL_HDRS": 8, "STALL_UNIT": 4}


def test_ord_ob():
    sim.run("onx_ord_ob_tb", "ob_tests", SOURCES, None, "ord_ob", parameters=SMALL, seed=3)


def test_ord_ob_default():
    """The shipped depths and stamp width, random traffic only."""
    sim.run("onx_ord_ob_tb", "ob_tests", SOURCES, None, "ord_ob_default", seed=4,
            extra_env={"COCOTB_TEST_FILTER": "test_random_mix"})
