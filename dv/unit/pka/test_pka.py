import os
from pathlib import Path

from common import sim

HERE = Path(__file__).parent


def run(module):
    sim.run(
        toplevel="arr_pka_core",
        file_lists=["rtl/common/common.f", "rtl/pka/pka.f"],
        test_module=module,
        build_name="unit_pka/core",
        test_dir=HERE,
        testcase=os.environ.get("ARR_PKA_TEST"),
    )


def test_pka_datapath():
    run("pka_tests")


def test_pka_rsa():
    run("rsa_tests")


def test_pka_jobs():
    sim.run(
        toplevel="arr_pka",
        file_lists=["rtl/common/common.f", "rtl/pka/pka.f"],
        test_module="pka_job_tests",
        build_name="unit_pka/unit",
        test_dir=HERE,
        testcase=os.environ.get("ARR_PKA_TEST"),
    )


def test_pka_ecc_routines():
    run("ecc_tests")
