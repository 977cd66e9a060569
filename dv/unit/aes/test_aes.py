from pathlib import Path

from common import sim

HERE = Path(__file__).parent


def run(test_module, testcase=None):
    sim.run(
        toplevel="arr_aes_lane",
        file_lists=["rtl/common/common.f", "rtl/aes/aes.f"],
        test_module=test_module,
        build_name="unit_aes",
        test_dir=HERE,
        testcase=testcase,
    )


def test_aes_lane():
    run("aes_tests")

