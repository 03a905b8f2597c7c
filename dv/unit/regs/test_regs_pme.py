import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE))

import sim  # noqa: E402
from test_regs import IDENT, SOURCES  # noqa: E402


def test_regs_pme():
    params = {"NUM_PORTS": 2, "NUM_TAGS": 256, "REPLAY_BYTES": 8192, "MAX_PAYLOAD_BYTES": 512, **IDENT}
    env = {f"ONX_{k}": str(v) for k, v in params.items()}
    sim.run("onx_regs", "pme_tests", SOURCES, None, "regs_p2", parameters=params, seed=11, extra_env=env)
