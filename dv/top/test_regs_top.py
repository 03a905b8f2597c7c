import sys
from pathlib import Path

import pytest

TOP = Path(__file__).resolve().parent
if str(TOP) not in sys.path:
    sys.path.insert(0, str(TOP))

from test_top import run  # noqa: E402

FOUR_PORTS = "ports4_mps256"

APBMAP = ["test_reset_values", "test_access_types", "test_host_reset_alone", "test_port_ctrl_effects",
          "test_timer_registers", "test_msi_registers",
          "test_containment_and_error_irq", "test_dll_timer_registers", "test_decode_registers"]
CFGSPACE = ["test_fields_against_bridge", "test_writes_against_bridge", "test_extended_space",
            "test_l1ss_control_coupling", "test_link_fields"]
INTX = ["test_swizzle", "test_intx_after_dma"]

XFAIL = {}


def case(module, name):
    reason = XFAIL.get((module, name))
    marks = [pytest.mark.xfail(strict=False, reason=reason)] if reason else []
    return pytest.param(module, name, marks=marks, id=f"{module}-{name}")


@pytest.mark.parametrize("module, name", [case("tb_apbmap", name) for name in APBMAP]
                         + [case("tb_cfgspace", name) for name in CFGSPACE])
def test_registers(module, name):
    run(module, tests=[name])


@pytest.mark.parametrize("module, name", [case("tb_intx", name) for name in INTX])
def test_intx(module, name):
    run(module, tests=[name])


@pytest.mark.parametrize("module, name", [case("tb_intx", "test_swizzle"),
                                          case("tb_cfgspace", "test_fields_against_bridge")])
def test_four_ports(module, name):
    run(module, build=FOUR_PORTS, tests=[name])
