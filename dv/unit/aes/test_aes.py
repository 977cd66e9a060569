from pathlib import Path

from common import sim


def test_aes_lane():
    here = Path(__file__).parent
    sim.run(
        toplevel="arr_aes_lane",
        file_lists=["rtl/common/common.f", "rtl/aes/aes.f"],
        test_module="aes_tests",
        build_name="unit_aes",
        test_dir=here,
    )
