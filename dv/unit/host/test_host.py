"""pytest entry for the arr_host unit tests."""

from pathlib import Path

from common import sim

HERE = Path(__file__).parent


def test_host():
    sim.run(
        toplevel="host_tb",
        file_lists=["rtl/common/common.f", "rtl/drbg/drbg.f", "rtl/host/host.f"],
        extra_sources=[HERE / "host_tb.sv"],
        test_module="host_tests",
        build_name="unit_host",
        test_dir=HERE,
    )


def test_host_small_slot_pool():
    """Four rings and eight jobs leave no shared slots."""
    sim.run(
        toplevel="host_tb",
        file_lists=["rtl/common/common.f", "rtl/drbg/drbg.f", "rtl/host/host.f"],
        extra_sources=[HERE / "host_tb.sv"],
        test_module="host_tests",
        build_name="unit_host_small",
        test_dir=HERE,
        parameters={"NUM_RINGS": 4, "NUM_JOBS": 8},
        testcase="slot_accounting",
    )
