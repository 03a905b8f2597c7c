import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import sim  # noqa: E402

SOURCES = ([sim.RTL / "onx_pkg.sv"] + sim.read_filelist(sim.RTL / "lib" / "lib.f") +
           sim.read_filelist(sim.RTL / "dll" / "dll.f") + [HERE / "onx_dll_tb.sv"])


@pytest.mark.parametrize("replay_bytes, tests", [
    (8192, None),
    (2048, "test_basic_traffic|test_faults|test_replay_buffer_full|test_abort_random"),
    (16384, "test_faults|test_replay_buffer_full"),
])
def test_dll(replay_bytes, tests):
    env = {"DLL_REPLAY_BYTES": str(replay_bytes)}
    if tests:
        env["COCOTB_TEST_FILTER"] = tests
    sim.run("onx_dll_tb", "dll_tests", SOURCES, None, f"dll_{replay_bytes}",
            parameters={"REPLAY_BYTES": replay_bytes}, seed=1, extra_env=env)
