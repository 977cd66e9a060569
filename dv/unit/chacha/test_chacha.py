from pathlib import Path

from common import sim


def test_chacha_lane():
    here = Path(__file__).parent
    sim.run(
        toplevel="arr_chacha_lane",
        file_lists=["rtl/common/common.f", "rtl/chacha/chacha.f"],
        test_module="chacha_tests",
        build_name="unit_chacha",
        test_dir=here,
    )
