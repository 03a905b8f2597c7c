import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
TOP = Path(__file__).resolve().parent
TB = ROOT / "dv" / "tb"
for path in (ROOT / "dv" / "common", ROOT / "dv", TB, TOP):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import sim  # noqa: E402

from test_top import simulate  # noqa: E402


def run(module, build="default", tests=None, seed=1):
    name = "_".join([module] + list(tests or []))
    run_dir = sim.BUILD / f"top_b_{build}" / f"run_{name}_{seed}"
    (run_dir / "bounds.txt").unlink(missing_ok=True)
    return simulate(module, build, run_dir, seed, tests)


# open design faults, each handed to its owner with the test name and seed
OPEN = {}


def cases(names):
    return [pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=OPEN[name])) if name in OPEN
            else name for name in names]


CONTAIN = ["test_software", "test_link_down", "test_malformed", "test_malformed_log", "test_err_fatal",
           "test_err_nonfatal_enabled", "test_messages_without_enables", "test_stall_timer",
           "test_link_down_w_half_starved", "test_same_id_slow_port"]
RESET = ["test_host_reset", "test_link_reset", "test_aon_reset"]
FAULTS = ["test_flood_then_link_down", "test_slow_4k_read_while_contained",
          "test_small_completions_inbound_write_held", "test_crs_with_np_credits_withheld"]
HELD = ["test_held_for_posted_space", "test_held_for_id"]


@pytest.mark.parametrize("test", cases(CONTAIN))
def test_contain(test):
    run("tb_contain", tests=[test])


@pytest.mark.parametrize("test", cases(RESET))
def test_reset(test):
    run("tb_reset", tests=[test])


@pytest.mark.parametrize("test", cases(FAULTS))
def test_fault(test):
    run("tb_contain_faults", tests=[test])


@pytest.mark.parametrize("test", cases(HELD))
def test_held(test):
    run("tb_contain_held", tests=[test])


@pytest.mark.parametrize("test", cases(["test_three_busy_one_contained"]))
def test_four_ports(test):
    run("tb_contain4", build="ports4_mps256", tests=[test])
