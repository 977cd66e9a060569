import os
from pathlib import Path

from common import sim

HERE = Path(__file__).parent


def test_aes_iter():
    sim.run(
        toplevel="arr_aes_iter",
        file_lists=["rtl/common/common.f"],
        test_module="aes_iter_tests",
        build_name="unit_sa/aes_iter",
        test_dir=HERE,
    )


def test_sa():
    sim.run(
        toplevel="arr_sa",
        file_lists=["rtl/common/common.f", "rtl/hash/hash.f", "rtl/sa/sa.f"],
        test_module="sa_tests",
        build_name="unit_sa/sa",
        test_dir=HERE,
        testcase=os.environ.get("ARR_SA_TEST"),
    )


def test_sa_recovery():
    sim.run(
        toplevel="arr_sa",
        file_lists=["rtl/common/common.f", "rtl/hash/hash.f", "rtl/sa/sa.f"],
        test_module="sa_recovery_tests",
        build_name="unit_sa/sa",
        test_dir=HERE,
        testcase=os.environ.get("ARR_SA_TEST"),
    )


def test_sa_hmac():
    sim.run(
        toplevel="arr_sa",
        file_lists=["rtl/common/common.f", "rtl/hash/hash.f", "rtl/sa/sa.f"],
        test_module="hmac_tests",
        build_name="unit_sa/sa",
        test_dir=HERE,
        testcase=os.environ.get("ARR_SA_TEST"),
    )


def test_sa_unwrap():
    sim.run(
        toplevel="arr_sa",
        file_lists=["rtl/common/common.f", "rtl/hash/hash.f", "rtl/sa/sa.f"],
        test_module="unwrap_tests",
        build_name="unit_sa/sa",
        test_dir=HERE,
    )


def test_sa_scrub():
    sim.run(
        toplevel="arr_sa",
        file_lists=["rtl/common/common.f", "rtl/hash/hash.f", "rtl/sa/sa.f"],
        test_module="sa_scrub_tests",
        build_name="unit_sa/sa",
        test_dir=HERE,
        testcase=os.environ.get("ARR_SA_TEST"),
    )
