"""Top-level testbench entry points for pytest."""

from pathlib import Path

import pytest

from common import sim

HERE = Path(__file__).parent


def test_memory_model():
    sim.run(
        toplevel="arr_tb_axi_loop",
        file_lists=[],
        extra_sources=[HERE / "arr_tb_axi_loop.sv"],
        test_module="mem_tests",
        build_name="top_small",
        test_dir=HERE,
    )


TOP_TESTS = {
    "top_regs": ["reset_and_first_access", "access_rules"],
    "top_esp": [
        "sa_add_checks",
        "sa_add_without_device_key",
        "outbound_modes",
        "inbound_modes",
        "sequence_limits",
        "lifetimes",
        "scatter_gather",
        "malformed_descriptors",
        "flush_and_delete",
    ],
    "top_traffic": [
        "random_traffic_64_rings",
        "sa_misses_and_evictions",
        "rekey_under_traffic",
        "interrupt_coalescing",
        "completion_queue_full",
        "ring_stop_and_reset_mid_pipeline",
    ],
    "top_errors": ["job_bus_errors", "slverr_last_beat_behind_earlier_job", "cq_write_error_then_ring_reset"],
    "top_resets": ["rst_n_mid_traffic", "soft_reset_mid_traffic"],
    "top_replay": [
        "esn_rollover_in_window",
        "window_edge_out_of_order",
        "duplicates_in_flight",
        "replays_of_committed_packets",
        "icv_failures_keep_the_window",
        "bad_padding_keeps_the_window",
        "hard_lifetime_in_flight",
        "sequence_number_extremes",
        "sequence_zero_on_new_sa",
        "anti_replay_flag_clear",
        "replay_after_eviction_with_held_writeback",
        "random_inbound_traffic",
        "finding_halted_ring_with_uncommitted_inbound",
        "finding_halted_ring_with_record_write_in_flight",
        "finding_high_word_changes_in_flight",
        "finding_lifetime_before_high_word",
    ],
    "top_ecc": ["job_table_ecc_under_traffic", "sa_state_ecc_dirty_outbound"],
    "top_drbg": ["jobs_with_esp_traffic", "health_failure_and_recovery", "entropy_port_resets"],
    "top_target4": ["target4_inbound_gcm"],
    "top_hmac": ["sa_add_algorithm_pairs"],
    "top_corners": [
        "five_sas_one_set",
        "fifth_sa_beside_busy_set",
        "zeroize_with_jobs_in_flight",
        "descriptor_fetch_bus_error",
        "sa_writeback_error",
        "drbg_write_error",
        "drbg_fault_mid_job",
    ],
}

# The throughput targets are figures of the shipped default build, and the two eviction soaks
# exercise nothing that the build parameters change, so the reduced build leaves them to the
# default one to keep CI within its time
DEFAULT_ONLY = {
    "top_target4.target4_inbound_gcm",
    "top_replay.replay_after_eviction_with_held_writeback",
    "top_traffic.sa_misses_and_evictions",
}

TOP_CASES = [
    pytest.param(build_name, module, testcase, id=f"{build_name}-{module}.{testcase}")
    for build_name in sim.TOP_BUILDS
    for module, testcases in TOP_TESTS.items()
    for testcase in testcases
    if build_name == "top" or f"{module}.{testcase}" not in DEFAULT_ONLY
]


@pytest.mark.parametrize("build_name,module,testcase", TOP_CASES)
def test_top(build_name, module, testcase):
    sim.run(
        toplevel="arr_top",
        file_lists=["rtl/top/top.f"],
        test_module=module,
        testcase=testcase,
        build_name=build_name,
        test_dir=HERE,
        seed=7,
        parameters=sim.TOP_BUILDS[build_name],
        extra_env={"ARR_TOP_BUILD": build_name},
        ports_only=True,
    )
