import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import sim  # noqa: E402

SOURCES = ([sim.RTL / "onx_pkg.sv"] + sim.read_filelist(sim.RTL / "lib" / "lib.f") +
           sim.read_filelist(sim.RTL / "axi_slv" / "axi_slv.f") + [HERE / "tb_onx_axi_slv.sv"])


@pytest.mark.parametrize("num_ports", [4, 1])
def test_axi_slv(num_ports):
    sim.run("tb_onx_axi_slv", ["axi_slv_tests", "axi_slv_ecam_tests", "axi_slv_held_tests"],
            SOURCES, None, f"axi_slv_p{num_ports}", parameters={"NUM_PORTS": num_ports}, seed=7,
            extra_env={"ONX_AXI_SLV_PORTS": str(num_ports)})
