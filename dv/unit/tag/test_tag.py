import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import sim  # noqa: E402

SOURCES = ([sim.RTL / "onx_pkg.sv", sim.RTL / "lib" / "onx_ram_1r1w.sv",
            sim.RTL / "lib" / "onx_ram_2c.sv", sim.RTL / "lib" / "onx_clk_gate.sv",
            sim.RTL / "lib" / "onx_fifo.sv", sim.RTL / "lib" / "onx_skid.sv"] +
           sim.read_filelist(sim.RTL / "tag" / "tag.f"))

BUILDS = {
    256: ["test_latency", "test_random", "test_random_8bit", "test_err_okay", "test_crs",
          "test_timeout", "test_late_completion", "test_timeout_race", "test_containment",
          "test_large_reads", "test_unexpected", "test_reset_mid_traffic", "test_abort",
          "test_timeout_bound", "test_abort_contained", "test_whole_burst", "test_crs_keeps_intake",
          "test_random_5bit", "test_tag_widths", "test_width_change", "test_retire_at_containment",
          "test_dropped_completion"],
    32: ["test_large_reads", "test_random", "test_late_completion", "test_timeout",
         "test_containment", "test_unexpected", "test_timeout_bound", "test_abort_contained",
         "test_whole_burst", "test_tag_widths", "test_width_change", "test_retire_at_containment",
         "test_dropped_completion"],
}


@pytest.mark.parametrize("num_tags", sorted(BUILDS))
def test_tag(num_tags):
    results = sim.run("onx_tag", "tag_cocotb", SOURCES, None, f"tag_{num_tags}",
            parameters={"NUM_TAGS": num_tags}, seed=11,
            extra_env={"TAG_NUM_TAGS": str(num_tags),
                       "COCOTB_TEST_FILTER": r"\.(%s)$" % "|".join(BUILDS[num_tags])})
    # every selected test must have run and passed
    cases = list(ElementTree.parse(results).iter("testcase"))
    names = sorted(case.get("name") for case in cases)
    assert names == sorted(BUILDS[num_tags])
    for case in cases:
        assert not case.findall("failure") and not case.findall("error"), case.get("name")
