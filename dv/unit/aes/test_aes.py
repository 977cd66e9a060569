from pathlib import Path

import pytest

from common import sim

HERE = Path(__file__).parent
CBC_TESTS = ["cbc_encrypt_key_sizes", "cbc_interleaved_28_backpressure", "cbc_decrypt_stream",
             "gcm_and_cbc_share_lane", "cbc_rate_28_open", "cbc_rate_one_packet",
             "cbc_reset_in_traffic"]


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


@pytest.mark.parametrize("testcase", CBC_TESTS)
def test_cbc_slots(testcase):
    run("cbc_slot_tests", testcase)
