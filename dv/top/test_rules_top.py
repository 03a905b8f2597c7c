import sys
from pathlib import Path

import pytest

TOP = Path(__file__).resolve().parent
if str(TOP) not in sys.path:
    sys.path.insert(0, str(TOP))

from test_top import case_params, run  # noqa: E402

CASES = {
    "tb_outbound_rules": ["test_config_write_inside_read_burst", "test_window_base_low_bits_ignored",
                          "test_read_after_release_while_discarding",
                          "test_contain_while_reads_wait_for_np_credits", "test_stall_limit_lowered"],
    "tb_inbound_rules": ["test_unnamed_messages_logged", "test_completion_ido_follows_enable"],
}

# cases that need four ports, on a seed whose reset meets a posted header in flight
FOUR_PORTS_SEED = 4
FOUR_PORTS = {
    "tb_outbound_rules": ["test_link_reset_in_write_traffic"],
}

# open design faults, each with its reason
XFAIL = {}


@pytest.mark.parametrize("module, name", list(case_params(CASES, XFAIL)))
def test_rules(module, name):
    run(module, tests=[name])


@pytest.mark.parametrize("module, name", list(case_params(FOUR_PORTS, XFAIL)))
def test_rules_four_ports(module, name):
    run(module, build="ports4_mps256", tests=[name], seed=FOUR_PORTS_SEED)
