"""Target 1 at full size on the shared top-level model."""

import os
from pathlib import Path

import pytest

from common import sim

HERE = Path(__file__).parent

# ARR_PROBE=1 adds the handshake counters of arr_top_probe.sv, in a model of its own, and
# ARR_PERF_BUILD names another model folder under build/
PROBE = os.environ.get("ARR_PROBE") == "1"
BUILD_NAME = os.environ.get("ARR_PERF_BUILD", "top_probe" if PROBE else "top")


# Each measurement of 1,024 packets runs in a case of its own after the same set-up, so the
# three spread over the workers. Every case checks that each job succeeds. Over 64 rings the
# sustained rate must reach the target with IPv4 and with IPv6 outer headers, and one ring fed
# alone must run at least at one lane's rate over the whole run. The probe build keeps the
# three in one run, whose windows dv/tb/probe_report.py numbers in order.
TARGET1_RUNS = {
    "ipv4": ["target1_gcm_tunnel", "target1_rate"],
    "ipv6": ["target1_gcm_tunnel", "target1_rate"],
    "one_ring_ipv4": ["target1_gcm_tunnel", "one_ring_rate"],
}
if PROBE:
    TARGET1_RUNS = {"ipv4,ipv6,one_ring_ipv4": None}


@pytest.mark.parametrize("measure", list(TARGET1_RUNS))
def test_perf_target1(measure):
    sim.run(
        toplevel="arr_top",
        file_lists=["rtl/top/top.f"],
        extra_sources=[HERE / "arr_top_probe.sv"] if PROBE else [],
        test_module="top_perf",
        build_name=BUILD_NAME,
        test_dir=HERE,
        testcase=TARGET1_RUNS[measure],
        seed=3,
        extra_env={"ARR_PERF_MEASURE": measure},
        ports_only=True,
    )


# Target 2 on the same model
def test_perf_target2():
    sim.run(
        toplevel="arr_top",
        file_lists=["rtl/top/top.f"],
        extra_sources=[HERE / "arr_top_probe.sv"] if PROBE else [],
        test_module="top_spec_target2",
        build_name=BUILD_NAME,
        test_dir=HERE,
        seed=3,
        ports_only=True,
    )
