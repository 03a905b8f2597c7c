import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
TOP = Path(__file__).resolve().parent
for path in (ROOT / "dv" / "common", ROOT / "dv", ROOT / "dv" / "tb", TOP):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import sim  # noqa: E402
import test_top  # noqa: E402

BUILDS = test_top.BUILDS


def run(module, test, build="default", seed=1):
    run_dir = sim.BUILD / f"top_b_{build}" / f"run_{test}_{seed}"
    (run_dir / "perf.txt").unlink(missing_ok=True)
    test_top.simulate(module, build, run_dir, seed, [test])


def case(module, test, *marks):
    return pytest.param(module, test, marks=marks, id=test)


CASES = [
    case("tb_dma", "test_write_sizes"),
    case("tb_dma", "test_read_sizes"),
    case("tb_dma", "test_read_out_of_order"),
    case("tb_dma", "test_zero_length_read"),
    case("tb_dma", "test_unsupported_requests"),
    case("tb_dma", "test_read_error_completer_abort"),
    case("tb_dma", "test_tags_and_attributes"),
    case("tb_dma", "test_endpoint_function_dma"),
    case("tb_dma_order", "test_read_after_write"),
    case("tb_dma_order", "test_mmio_read_after_dma_write"),
    case("tb_dma_order", "test_msi_and_intx_after_data"),
    case("tb_dma_order", "test_write_id_and_strict_mode"),
    case("tb_dma_order", "test_both_ports_backpressure"),
    case("tb_dma_credit", "test_posted_credits_filled"),
    case("tb_dma_credit", "test_read_blocked_while_writes_pass"),
    case("tb_dma_reset", "test_link_reset_during_writes"),
]


@pytest.mark.parametrize("module, test", CASES)
def test_dma(module, test):
    run(module, test)


@pytest.mark.parametrize("seed", [1, 2])
def test_dma_random(seed):
    run("tb_dma_order", "test_random_traffic", seed=seed)


@pytest.mark.parametrize("test", ["test_write_throughput", "test_read_throughput",
                                  "test_read_throughput_neighbour_slow"])
def test_perf(test):
    try:
        run("tb_perf", test)
    finally:
        figures = sim.BUILD / "top_b_default" / f"run_{test}_1" / "perf.txt"
        if figures.exists():
            print(figures.read_text())
