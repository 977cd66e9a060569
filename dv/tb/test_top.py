"""Top-level testbench entry points for pytest."""

import os
from pathlib import Path

import pytest

from common import sim

HERE = Path(__file__).parent
LONG = os.environ.get("ARR_LONG") == "1"
PERF = os.environ.get("ARR_PERF") == "1"


def test_memory_model():
    sim.run(
        toplevel="arr_tb_axi_loop",
        file_lists=[],
        extra_sources=[HERE / "arr_tb_axi_loop.sv"],
        test_module="mem_tests",
        build_name="top_small",
        test_dir=HERE,
    )


TOP_MODULES = ["top_regs", "top_esp", "top_traffic", "top_errors", "top_resets"]


@pytest.mark.parametrize("module", TOP_MODULES)
def test_top(module):
    sim.run(
        toplevel="arr_top",
        file_lists=["rtl/top/top.f"],
        test_module=module,
        build_name="top",
        test_dir=HERE,
        seed=7,
        extra_env={"ARR_LONG": "1" if LONG else "0"},
    )


@pytest.mark.skipif(not PERF, reason="throughput run, set ARR_PERF=1")
def test_perf():
    sim.run(
        toplevel="arr_top",
        file_lists=["rtl/top/top.f"],
        test_module="top_perf",
        build_name="top_perf",
        test_dir=HERE,
        seed=3,
    )
