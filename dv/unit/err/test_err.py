import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import sim  # noqa: E402

LIB = ["onx_sync.sv", "onx_reset_sync.sv", "onx_ram_2c.sv", "onx_pulse_sync.sv", "onx_word_sync.sv",
       "onx_fifo.sv", "onx_cdc_restart.sv", "onx_async_fifo.sv"]
SOURCES = ([sim.RTL / "onx_pkg.sv"] + [sim.RTL / "lib" / name for name in LIB] +
           sim.read_filelist(sim.RTL / "err" / "err.f") + [HERE / "tb_onx_err.sv"])


def test_err():
    sim.run("tb_onx_err", "err_tests", SOURCES, None, "err", seed=3)


DELIVER = ([sim.RTL / "onx_pkg.sv", sim.RTL / "ord" / "onx_ord_pkg.sv",
            sim.RTL / "lib" / "onx_fifo.sv", sim.RTL / "lib" / "onx_ram_1r1w.sv",
            sim.RTL / "lib" / "onx_ram_2c.sv", sim.RTL / "lib" / "onx_clk_gate.sv",
            sim.RTL / "ord" / "onx_ord_cpl_deliver.sv", HERE / "tb_cpl_deliver.sv"])


def test_cpl_deliver():
    sim.run("tb_cpl_deliver", "deliver_tests", DELIVER, None, "cpl_deliver", seed=4)


R_BOUND = ([sim.RTL / "onx_pkg.sv"] + sim.read_filelist(sim.RTL / "lib" / "lib.f") +
           sim.read_filelist(sim.RTL / "tag" / "tag.f") +
           sim.read_filelist(sim.RTL / "axi_slv" / "axi_slv.f") + [HERE / "tb_r_bound.sv"])


def test_r_bound():
    sim.run("tb_r_bound", "rbound_tests", R_BOUND, None, "r_bound", seed=5)
