import sys
from pathlib import Path

import pytest

TOP = Path(__file__).resolve().parent
if str(TOP) not in sys.path:
    sys.path.insert(0, str(TOP))

from test_top import case_params, run  # noqa: E402

CASES = {
    "tb_contain_release": ["test_release_before_link_down", "test_contain_with_writes_on_m_axi",
                           "test_quick_release_discards_waiting_writes", "test_release_while_b_owed"],
    "tb_link_events": ["test_host_reset_during_slow_tlp", "test_host_reset_mid_traffic",
                       "test_turn_off_link_down"],
    "tb_release_completions": ["test_read_as_data_link_returns", "test_read_after_release_with_traffic",
                               "test_read_after_link_restart"],
    "tb_contain_retire": ["test_trigger_while_payload_handed_over",
                          "test_trigger_while_payload_handed_over_late_release"],
    "tb_contain_clear": ["test_clear_after_link_trigger"],
    "tb_contain_second": ["test_second_software_trigger_while_link_down", "test_link_down_while_link_down"],
    "tb_release_sweep": ["test_release_offsets_dead_link", "test_release_link_returns"],
    "tb_release_link_disable": ["test_link_disable_during_release_hold"],
}

# open design faults, each with its reason
XFAIL = {}


@pytest.mark.parametrize("module, name", list(case_params(CASES, XFAIL)))
def test_release(module, name):
    run(module, tests=[name])


@pytest.mark.parametrize("build", ["default", "ports1_tags32_mps128"])
def test_release_dead_link(build):
    run("tb_release_dead_link", build=build, tests=["test_quick_release_dead_link"])
