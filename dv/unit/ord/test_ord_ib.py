import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE))

import sim  # noqa: E402
from ord_sources import ord_sources  # noqa: E402

SOURCES = ord_sources() + [HERE / "onx_ord_ib_tb.sv"]

# eight-bit counters wrap after 256 TLPs; the ordering test passes 300 writes by a held read
SMALL = {"CNT_W": 8, "WAIT_DEPTH": 16, "NP_PASS": 16, "UPDATE_PERIOD": 1024}


def test_ord_ib():
    sim.run("onx_ord_ib_tb", "ib_tests", SOURCES, None, "ord_ib", parameters=SMALL, seed=5,
            extra_env={"ORD_WAIT_DEPTH": str(SMALL["WAIT_DEPTH"]),
                       "ORD_CNT_W": str(SMALL["CNT_W"])})


def test_ord_ib_default():
    """The shipped counter width and waiting depth, random traffic and ordering."""
    sim.run("onx_ord_ib_tb", "ib_tests", SOURCES, None, "ord_ib_default", seed=6,
            extra_env={"COCOTB_TEST_FILTER": "test_rx_traffic|test_rx_ordering",
                       "ORD_WAIT_DEPTH": "256"})
