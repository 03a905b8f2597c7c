import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE))

import sim  # noqa: E402

LIB = sim.read_filelist(sim.RTL / "lib" / "lib.f")
DISPATCH = ([sim.RTL / "onx_pkg.sv"] + LIB + sim.read_filelist(sim.RTL / "ord" / "ib_dispatch.f") +
            [HERE / "tb_dispatch.sv"])
MSG = [sim.RTL / "onx_pkg.sv"] + LIB + sim.read_filelist(sim.RTL / "msg" / "msg.f") + [HERE / "tb_msg.sv"]


def test_dispatch():
    sim.run("tb_dispatch", "dispatch_tests", DISPATCH, None, "dispatch_port", seed=3)


def test_msg():
    sim.run("tb_msg", "msg_tests", MSG, None, "dispatch_msg", parameters={"NUM_PORTS": 4}, seed=4)


def test_msg_two_ports():
    sim.run("tb_msg", "msg_tests", MSG, None, "dispatch_msg2", parameters={"NUM_PORTS": 2}, seed=5)
