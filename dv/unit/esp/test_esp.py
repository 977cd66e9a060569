import os
from pathlib import Path

import pytest

from common import sim

HERE = Path(__file__).parent
TESTS = ["outbound_modes", "inbound_modes", "inbound_errors", "inbound_lifetimes",
         "outbound_limits", "bus_errors", "reset_mid_traffic", "random_traffic",
         "outbound_throughput", "state_write_per_packet"]


@pytest.mark.parametrize("testcase", TESTS)
def test_esp(testcase):
    sim.run(
        toplevel="arr_esp",
        file_lists=["rtl/common/common.f", "rtl/chacha/chacha.f", "rtl/hash/hash.f", "rtl/esp/esp.f"],
        test_module="esp_tests",
        build_name="unit_esp",
        test_dir=HERE,
        testcase=testcase,
    )


# One run of every anti-replay test; ARR_REPLAY_TEST picks one
def test_replay():
    sim.run(
        toplevel="arr_esp",
        file_lists=["rtl/common/common.f", "rtl/chacha/chacha.f", "rtl/hash/hash.f", "rtl/esp/esp.f"],
        test_module="replay_tests",
        build_name="unit_esp",
        test_dir=HERE,
        testcase=os.environ.get("ARR_REPLAY_TEST"),
    )


HMAC_TESTS = ["null_outbound", "null_inbound", "null_icv_errors", "refused_combinations", "auth_state_error",
              "null_rate", "null_rate_memory_model", "ctr_outbound", "ctr_inbound", "ctr_icv_errors", "cbc_inbound",
              "cbc_inbound_errors", "cbc_inbound_held_output", "cbc_inbound_rate_memory_model",
              "cbc_outbound", "cbc_outbound_lengths", "cbc_outbound_w_backpressure", "cbc_outbound_28_chains",
              "cbc_outbound_bus_errors", "cbc_outbound_iv_drbg", "cbc_outbound_rate_memory_model"]


# The HMAC class runs with the real hash cluster behind it
@pytest.mark.parametrize("testcase", HMAC_TESTS)
def test_esp_hmac(testcase):
    sim.run(
        toplevel="esp_hmac_tb",
        file_lists=["rtl/common/common.f", "rtl/chacha/chacha.f", "rtl/hash/hash.f", "rtl/esp/esp.f"],
        extra_sources=[HERE / "esp_hmac_tb.sv"],
        test_module="esp_hmac_tests",
        build_name="unit_esp_hmac",
        test_dir=HERE,
        testcase=testcase,
    )


# The lane RTL takes minutes to build, so these runs join only the long stage (ARR_LONG=1)
if os.environ.get("ARR_LONG") == "1":

    @pytest.mark.parametrize("testcase", TESTS)
    def test_esp_with_lanes(testcase):
        sim.run(
            toplevel="esp_lane_tb",
            file_lists=["rtl/common/common.f", "rtl/aes/aes.f", "rtl/chacha/chacha.f", "rtl/hash/hash.f", "rtl/esp/esp.f"],
            extra_sources=[HERE / "esp_lane_tb.sv"],
            test_module="esp_tests",
            build_name="unit_esp_lanes",
            test_dir=HERE,
            testcase=testcase,
            extra_env={"ESP_LANE_RTL": "1"},
        )
