import os
from pathlib import Path

import pytest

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


def run_jobs(module, testcase=None):
    sim.run(
        toplevel="arr_pka",
        file_lists=["rtl/common/common.f", "rtl/pka/pka.f"],
        test_module=module,
        build_name="unit_pka/unit",
        test_dir=HERE,
        testcase=os.environ.get("ARR_PKA_TEST", testcase),
    )


# One case per test so that the long ECC jobs spread over the workers. A case named in the
# filter runs even when marked skip, so the P-384 case is only listed under ARR_LONG=1.
ECC_JOB_CASES = ["ecdsa_sign_p256", "ecdsa_verify_p256", "ecdsa_verify_p256_changed", "ecdh_keygen_timing",
                 "ecdh_shared_held_random", "ecc_job_failures"]
if os.environ.get("ARR_LONG") == "1":
    ECC_JOB_CASES.append("ecc_p384_jobs")


@pytest.mark.parametrize("case", ECC_JOB_CASES)
def test_pka_ecc_jobs(case):
    run_jobs("ecc_job_tests", case)
