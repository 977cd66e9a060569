from pathlib import Path

import pytest

from common import sim

HERE = Path(__file__).parent
TESTS = [
    "reset_and_first_cycle",
    "jobs_of_every_size",
    "personalization_reseed_and_interval",
    "random_port_interleaved_with_jobs",
    "repetition_count_cutoff",
    "adaptive_proportion_cutoff",
    "startup_adaptive_proportion_failure",
    "startup_repetition_count_failure",
    "failure_in_mid_job",
    "uninstantiate_and_zeroize",
    "bus_error_and_malformed",
    "random_port_rate",
    "random_port_on_stalled_entropy",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_drbg(testcase):
    sim.run(
        toplevel="arr_drbg",
        file_lists=["rtl/common/common.f", "rtl/drbg/drbg.f"],
        test_module="drbg_tests",
        build_name="unit_drbg",
        test_dir=HERE,
        testcase=testcase,
    )


def test_rand_arb():
    sim.run(
        toplevel="arr_drbg_rand_arb",
        file_lists=["rtl/common/common.f", "rtl/drbg/drbg.f"],
        test_module="rand_arb_tests",
        build_name="unit_drbg_rand_arb",
        test_dir=HERE,
    )
