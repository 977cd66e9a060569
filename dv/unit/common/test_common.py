from pathlib import Path

from common import sim


def test_common():
    here = Path(__file__).parent
    sim.run(
        toplevel="common_tb",
        file_lists=["rtl/common/common.f"],
        extra_sources=[here / "common_tb.sv"],
        test_module="common_tests",
        build_name="unit_common",
        test_dir=here,
    )


def test_ram_wrapper():
    here = Path(__file__).parent
    sim.run(
        toplevel="ram_tb",
        file_lists=["rtl/common/common.f"],
        extra_sources=[here / "ram_tb.sv"],
        test_module="ram_tests",
        build_name="unit_ram",
        test_dir=here,
    )
