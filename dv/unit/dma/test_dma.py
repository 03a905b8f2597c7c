import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import sim  # noqa: E402

SOURCES = ([sim.RTL / "onx_pkg.sv", sim.RTL / "lib" / "onx_ram_1r1w.sv", sim.RTL / "lib" / "onx_ram_2c.sv",
            sim.RTL / "lib" / "onx_clk_gate.sv", sim.RTL / "lib" / "onx_fifo.sv",
            sim.RTL / "lib" / "onx_skid.sv"]
           + sim.read_filelist(sim.RTL / "axi_mst" / "axi_mst.f")
           + sim.read_filelist(sim.RTL / "cpl" / "cpl.f")
           + [HERE / "tb_onx_dma.sv"])

BUILDS = {
    "default": ["test_reads_mps", "test_rcb_split_out_of_order", "test_writes", "test_strict",
                "test_abort_pads_burst", "test_flush", "test_stalled_port", "test_throughput",
                "test_ur_flush_and_read_errors", "test_ido_cpl_enable",
                "test_flush_drop_waits_for_payload"],
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_dma(build):
    results = sim.run("tb_onx_dma", "dma_tests", SOURCES, None, f"dma_{build}",
            parameters={"NUM_PORTS": 2, "MAX_PAYLOAD_BYTES": 512}, seed=7,
            extra_env={"COCOTB_TEST_FILTER": r"\.(%s)$" % "|".join(BUILDS[build])})
    cases = list(ElementTree.parse(results).iter("testcase"))
    names = sorted(case.get("name") for case in cases)
    assert names == sorted(BUILDS[build])
    for case in cases:
        assert not case.findall("failure") and not case.findall("error"), case.get("name")
