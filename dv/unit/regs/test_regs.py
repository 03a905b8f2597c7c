import re
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE))

import sim  # noqa: E402
import regs_map as rm  # noqa: E402

HEADER = sim.ROOT / "onx_regs.h"

SOURCES = ([sim.RTL / "onx_pkg.sv"] + sim.read_filelist(sim.RTL / "lib" / "lib.f") +
           sim.read_filelist(sim.RTL / "regs" / "regs.f"))

# port count, tags, replay buffer, largest payload
BUILDS = [(1, 32, 2048, 128), (2, 256, 8192, 512), (4, 64, 16384, 256)]

IDENT = {"VENDOR_ID": 0x1E5C, "DEVICE_ID": 0x0A17, "REVISION_ID": 0x03, "CLASS_CODE": 0x060400}


@pytest.mark.parametrize("ports,tags,replay,payload", BUILDS)
def test_regs(ports, tags, replay, payload):
    params = {"NUM_PORTS": ports, "NUM_TAGS": tags, "REPLAY_BYTES": replay,
              "MAX_PAYLOAD_BYTES": payload, **IDENT}
    env = {f"ONX_{k}": str(v) for k, v in params.items()}
    sim.run("onx_regs", ["regs_tests", "cap_tests", "log_tests"], SOURCES, None, f"regs_p{ports}",
            parameters=params, seed=11, extra_env=env)


def header_defines():
    defines = {}
    pattern = re.compile(r"^#define\s+(ONX_\w+)\s+(0x[0-9a-fA-F]+|\d+)u?\s*$")
    for line in HEADER.read_text().splitlines():
        m = pattern.match(line)
        if m:
            defines[m.group(1)] = int(m.group(2), 0)
    return defines


def test_header_matches_map():
    d = header_defines()
    assert d["ONX_GLOBAL_BASE"] == 0
    assert d["ONX_WIN_BASE0"] == rm.WIN_BASE
    assert d["ONX_WIN_STRIDE"] == rm.WIN_STRIDE
    assert d["ONX_NUM_WINDOWS"] == rm.NUM_WINDOWS
    assert d["ONX_PORT_BASE0"] == rm.PORT_BASE
    assert d["ONX_PORT_STRIDE"] == rm.PORT_STRIDE

    checked = 0
    for reg in rm.GLOBAL_REGS + rm.WINDOW_REGS + rm.PORT_REGS:
        name = f"ONX_{reg.name}"
        assert d.get(name) == reg.offset, f"{name}: {d.get(name)} != {reg.offset:#x}"
        if reg.name == "BUILD":
            continue
        reset = d.get(f"{name}_RESET", d.get(f"{name.rstrip('0123')}_RESET"))
        assert reset == reg.reset, f"{name} reset {reset} != {reg.reset:#x}"
        checked += 1
    assert checked == len(rm.GLOBAL_REGS + rm.WINDOW_REGS + rm.PORT_REGS) - 1

    for name, code in rm.ERR_CODES.items():
        assert d[f"ONX_ERR_{name}"] == code
    assert d["ONX_ERR_ALL_MASK"] == rm.ERR_MASK

    # configuration space offsets and the reset values of constant and read/write registers
    assert d["ONX_CFG_PM_CAP_OFFSET"] == 0x40
    assert d["ONX_CFG_PCIE_CAP_OFFSET"] == 0x48
    params = {"MAX_PAYLOAD_BYTES": 512, **IDENT}
    table = rm.cfg_table(params, 0)
    for offset, reg in table.items():
        name = f"ONX_{reg.name}"
        assert d.get(name) == offset, f"{name}: {d.get(name)} != {offset:#x}"
        if f"{name}_RESET" in d:
            assert d[f"{name}_RESET"] == rm.cfg_reset_value(reg), name
    assert d["ONX_CFG_LINK_CAP_RESET"] == rm.link_cap(0)
    assert d["ONX_CFG_STATUS_W1C_MASK"] == table[0x04].w1c
    assert d["ONX_CFG_MEM_MASK"] == table[0x20].rw
