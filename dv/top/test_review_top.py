import sys
from pathlib import Path

import pytest

TOP = Path(__file__).resolve().parent
if str(TOP) not in sys.path:
    sys.path.insert(0, str(TOP))

from test_top import sim, simulate  # noqa: E402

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
    run_dir = sim.BUILD / f"top_b_{build}" / f"run_{module}_{name}_{seed}"
    simulate(module, build, run_dir, seed, [name])


def cases():
    for module, names in CASES.items():
        for name in names:
            reason = XFAIL.get((module, name))
            marks = [pytest.mark.xfail(strict=False, reason=reason)] if reason else []
            yield pytest.param(module, name, marks=marks, id=f"{module}-{name}")


@pytest.mark.parametrize("module, name", list(cases()))
def test_review(module, name):
    run(module, name)
