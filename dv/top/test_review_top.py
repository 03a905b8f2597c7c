import sys
from pathlib import Path

import pytest

TOP = Path(__file__).resolve().parent
if str(TOP) not in sys.path:
    sys.path.insert(0, str(TOP))

from test_top import BUILDS, RANDOM_OPS, sim, sources, top_live, toplevel  # noqa: E402

CASES = {
    "tb_review": ["test_pme_turn_off_behind_withheld_credits", "test_completion_flood_late_and_crs",
                  "test_rx_nullified_then_good", "test_turn_off_with_nak_owed",
                  "test_pme_turn_off_in_request_stream"],
    "tb_review_pm": ["test_l12_exit_at_stay_boundary", "test_l12_exit_times", "test_pme_to_ack_timeout"],
}

# open design faults, each with its reason
XFAIL = {}


def run(module, name, build="default", seed=1):
    # one folder per case, so cases of one module can run in parallel workers
    assert top_live(), "rtl/onx.f does not list port/onx_port.sv: the top level is not integrated yet"
    params = BUILDS[build]
    env = {"ONX_PARAMS": ",".join(f"{key}={value}" for key, value in params.items()),
           "ONX_RANDOM_OPS": str(RANDOM_OPS), "COCOTB_TEST_FILTER": rf"\.{name}$"}
    run_dir = sim.BUILD / f"top_b_{build}" / f"run_{module}_{name}_{seed}"
    sim.run(toplevel(), module, sources(), run_dir, f"top_b_{build}", parameters=params, seed=seed,
            extra_env=env)


def cases():
    for module, names in CASES.items():
        for name in names:
            reason = XFAIL.get((module, name))
            marks = [pytest.mark.xfail(strict=False, reason=reason)] if reason else []
            yield pytest.param(module, name, marks=marks, id=f"{module}-{name}")


@pytest.mark.parametrize("module, name", list(cases()))
def test_review(module, name):
    run(module, name)
