"""Top-level testbench entry points for pytest."""

import os
from pathlib import Path

import pytest

from common import sim

HERE = Path(__file__).parent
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


TOP_TESTS = {
    "top_regs": ["reset_and_first_access", "access_rules"],
    "top_esp": [
        "sa_add_checks",
        "sa_add_without_device_key",
        "outbound_modes",
        "inbound_modes",
        "sequence_limits",
        "lifetimes",
        "scatter_gather",
        "malformed_descriptors",
        "flush_and_delete",
    ],
    "top_traffic": [
        "random_traffic_64_rings",
        "sa_misses_and_evictions",
        "rekey_under_traffic",
        "interrupt_coalescing",
        "completion_queue_full",
        "ring_stop_and_reset_mid_pipeline",
    ],
    "top_errors": ["job_bus_errors", "slverr_last_beat_behind_earlier_job", "cq_write_error_then_ring_reset"],
    "top_resets": ["rst_n_mid_traffic", "soft_reset_mid_traffic"],
    "top_drbg": ["jobs_with_esp_traffic", "health_failure_and_recovery", "entropy_port_resets"],
}

TOP_CASES = [
    pytest.param(module, testcase, id=f"{module}.{testcase}")
    for module, testcases in TOP_TESTS.items()
    for testcase in testcases
]


@pytest.mark.parametrize("module,testcase", TOP_CASES)
def test_top(module, testcase):
    sim.run(
        toplevel="arr_top",
        file_lists=["rtl/top/top.f"],
        test_module=module,
        testcase=testcase,
        build_name="top",
        test_dir=HERE,
        seed=7,
        ports_only=True,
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
        ports_only=True,
    )
