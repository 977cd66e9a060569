from pathlib import Path

from common import sim


def test_hash():
    here = Path(__file__).parent
    sim.run(
        toplevel="arr_hash",
        file_lists=["rtl/common/common.f", "rtl/hash/hash.f"],
        test_module="hash_tests",
        build_name="unit_hash",
        test_dir=here,
    )


def test_hash_sa():
    here = Path(__file__).parent
    sim.run(
        toplevel="arr_hash_sa_tb",
        file_lists=["rtl/common/common.f", "rtl/hash/hash.f"],
        extra_sources=[
            sim.REPO / "rtl/sa/arr_sa_hmac.sv",
            sim.REPO / "rtl/sa/arr_sa_hmac_checker.sv",
            here / "arr_hash_sa_tb.sv",
        ],
        test_module="hash_sa_tests",
        build_name="unit_hash_sa",
        test_dir=here,
    )
