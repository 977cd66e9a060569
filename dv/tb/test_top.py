"""Top-level testbench entry points for pytest."""

import os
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
    "top_ecc": [
        "job_table_ecc_under_traffic",
        "sa_state_ecc_dirty_outbound",
        "sa_key_ecc_fails_job",
        "replay_window_ecc",
        "victim_buffer_ecc",
        "hmac_state_ecc_writes_nothing",
        "reorder_link_ecc_under_traffic",
    ],
    "top_watchdog": ["read_held_past_limit", "write_response_held_past_limit", "esp_lane_timeout",
                     "pka_timeout_and_late_done", "fault_check_capture", "quiesce_on_fatal_errors",
                     "drbg_timeout_on_stalled_entropy", "sa_fill_timeout"],
    "top_drbg": ["jobs_with_esp_traffic", "health_failure_and_recovery", "entropy_port_resets",
                 "health_failure_in_startup"],
    "top_target4": ["target4_inbound_gcm"],
    "top_sa_fill": ["fill_reads_overlap"],
    "top_hmac": ["sa_add_algorithm_pairs"],
    "top_hmac_esp": ["null_every_hmac", "null_icv_error_each_byte", "null_beside_gcm", "ctr_every_hmac",
                     "cbc_inbound_every_hmac"],
    "top_spec_chacha": [
        "outbound_lengths",
        "inbound_lengths",
        "esn_rollover",
        "scatter_gather",
        "icv_error_in_each_byte",
        "replay_window",
        "lifetimes",
        "chacha_and_gcm_rings",
        "refused_sas_in_runs",
    ],
    "top_spec_pka": [
        "private_by_crt",
        "public_verify_and_encrypt",
        "inconsistent_crt_key",
        "input_not_below_n",
        "malformed_rules",
        "bus_errors",
        "corrupted_wrapped_key",
        "unaligned_buffers",
        "soft_reset_mid_rsa",
        "pka_beside_esp",
        "pk_opcodes_refused",
    ],
    "top_spec_hmac": [
        "outbound_every_pair",
        "inbound_every_pair",
        "cbc_lengths_and_scatter_gather",
        "icv_error_in_each_byte",
        "sa_add_rules",
        "hmac_beside_gcm",
    ],
    # the other RSA jobs, the refusals and the PKA beside ESP run in top_spec_pka
    "top_pka": ["rsa_without_device_key", "target3_rsa2048", "target3_rsa2048_long_exponent"],
    "top_pka_ecc": ["ecc_checks_with_random_words", "ecc_p384_checks", "ecc_unwrap_and_decode"],
    "top_chacha": [
        "chacha_sa_add",
        "chacha_outbound_modes",
        "chacha_inbound_modes",
        "chacha_esn_rollover",
        "chacha_mixed_with_gcm",
        "chacha_outbound_rate",
    ],
    "top_spec_reset": [
        "rst_n_mid_traffic_rings",
        "rst_n_one_edge_mid_traffic",
        "soft_reset_mid_traffic_rings",
        "soft_reset_with_read_past_watchdog_limit",
        "ring_stop_and_reset_mid_traffic",
        "ring_reset_clears_queue_state",
        "ring_reset_behind_a_held_fill",
        "ring_reset_after_record_write_timeout",
        "entropy_port_first_cycle",
    ],
    "top_spec_status": [
        "esp_statuses",
        "error_manager_statuses",
        "inbound_timeouts_keep_the_window",
        "descriptor_word_error_halts_ring",
        "injection_rules",
        "parameters_error_at_sa_add",
        "key_error_at_fill",
        "cbc_hmac_statuses",
        "descriptor_word_error_index",
        "message_write_error_address",
    ],
    "top_spec_errors": [
        "sa_state_double_errors",
        "sa_parameters_double_errors",
        "sa_key_double_errors",
        "hmac_state_double_errors",
        "sa_tag_double_errors",
        "single_errors_each_memory",
        "two_chunks_count_two",
        "poison_bitmap_double_errors",
        "reorder_link_errors",
    ],
    "top_spec_cbc": [
        "outbound_every_algorithm",
        "inbound_every_algorithm",
        "icv_errors_and_truncation",
        "cbc_bad_padding",
        "replay_window_esn",
        "cbc_28_in_flight_w_backpressure",
        "gcm_rate_beside_hmac",
        "cbc_iv_from_drbg",
        "cbc_chains_full_mixed_ring",
        "cbc_ring_reset_holding_chains",
        "iv_drbg_entropy_stall",
    ],
    "top_corners": [
        "five_sas_one_set",
        "fifth_sa_beside_busy_set",
        "zeroize_with_jobs_in_flight",
        "zeroize_behind_queued_misses",
        "descriptor_fetch_bus_error",
        "sa_writeback_error",
        "drbg_write_error",
        "drbg_fault_mid_job",
    ],
    "top_spec_sa": [
        "thrash_with_held_writebacks",
        "writeback_error_beside_fills",
        "rekey_behind_held_writes",
        "gcm_and_hmac_thrash",
        "flush_behind_held_mark",
    ],
}

# RSA-2048 beyond the target 3 case, RSA-4096 and every ECC job that runs its ladder join only the
# long stage. An ECC job takes 0.8 to 2.9 million cycles and the top-level model runs about 1,400
# cycles a second. In make test the whole P-256 jobs run on the PKA's own testbench, and at the top
# level top_pka_ecc takes the ECC jobs that end before the ladder.
if os.environ.get("ARR_LONG") == "1":
    TOP_TESTS["top_spec_pka"] += [
        "rsa_2048_and_4096",
        "ecdsa_and_ecdh_p256",
        "ecc_rules_and_errors",
        "ecdsa_and_ecdh_p384",
    ]

# The reduced build (PKA_EN=0 CHACHA_EN=0) differs from the default one in the pk_* route of the
# scheduler, the PKA stream and random-word port, the key unwrap server, the ChaCha class and
# its key share, and the CONFIG register. It runs the cases that reach those parts (the refusals,
# the classes and streams beside the missing engines, resets and power-up) and one case of each
# engine it keeps. Where two modules hold the same kind of case, the reduced build runs one.
# Every other case runs in the default build only.
REDUCED_CASES = {
    "top_regs.reset_and_first_access",
    "top_regs.access_rules",
    "top_spec_reset.rst_n_mid_traffic_rings",
    "top_spec_reset.soft_reset_mid_traffic_rings",
    "top_spec_pka.pk_opcodes_refused",
    "top_spec_pka.pka_beside_esp",
    "top_chacha.chacha_sa_add",
    "top_spec_chacha.chacha_and_gcm_rings",
    "top_spec_chacha.refused_sas_in_runs",
    # one case per engine kept: AES-GCM, HMAC beside GCM, the DRBG beside ESP
    "top_esp.outbound_modes",
    "top_hmac_esp.null_beside_gcm",
    "top_drbg.jobs_with_esp_traffic",
}

# These modules test an engine from the specification. Until the engine's sources are in the top
# level's file list, the block refuses its jobs, so its cases are strict expected failures in the
# builds that should run them (the reduced build leaves out the ChaCha lane and the PKA anyway).
ENGINE_SOURCES = {"top_spec_chacha": "/rtl/chacha/", "top_spec_pka": "/rtl/pka/", "top_spec_hmac": "/rtl/hash/",
                  "top_hmac_esp": "/rtl/hash/"}
LEFT_OUT_OF_REDUCED = {"top_spec_chacha", "top_spec_pka"}
TOP_SOURCES = sim.expand_file_list("rtl/top/top.f")


# Cases that fail on a known missing feature or bug, by build, as strict expected failures
KNOWN_FAILURES = {
    ("top", "top_pka.target3_rsa2048_long_exponent"):
        "target 3 missed for e = 2^64 - 1: 401,787 cycles from doorbell to record, against 400,000",
}


def case_marks(build_name, module, testcase):
    folder = ENGINE_SOURCES.get(module)
    engine_expected = build_name == "top" or module not in LEFT_OUT_OF_REDUCED
    if engine_expected and folder is not None and not any(folder in source for source in TOP_SOURCES):
        return (pytest.mark.xfail(strict=True, reason=f"{folder.strip('/')} is not in rtl/top/top.f yet"),)
    reason = KNOWN_FAILURES.get((build_name, f"{module}.{testcase}"))
    return (pytest.mark.xfail(strict=True, reason=reason),) if reason else ()


TOP_CASES = [
    pytest.param(build_name, module, testcase, id=f"{build_name}-{module}.{testcase}", marks=case_marks(build_name, module, testcase))
    for build_name in sim.TOP_BUILDS
    for module, testcases in TOP_TESTS.items()
    for testcase in testcases
    if build_name == "top" or f"{module}.{testcase}" in REDUCED_CASES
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


# rst_n from power-up over several random initial states, where every case above starts from
# seed 7. Seeds 1, 5, 9, 10 and 11 power up with checked signals away from their reset
# values.
POWER_UP_SEEDS = (1, 2, 5, 9, 10, 11)


@pytest.mark.parametrize("build_name", list(sim.TOP_BUILDS))
def test_top_power_up(build_name):
    failed = []
    for seed in POWER_UP_SEEDS:
        try:
            sim.run(
                toplevel="arr_top",
                file_lists=["rtl/top/top.f"],
                test_module="top_spec_reset",
                testcase="rst_n_from_power_up",
                build_name=build_name,
                test_dir=HERE,
                seed=seed,
                parameters=sim.TOP_BUILDS[build_name],
                extra_env={"ARR_TOP_BUILD": build_name},
                ports_only=True,
            )
        except (Exception, SystemExit) as problem:
            failed.append(f"seed {seed}: {problem}")
    assert not failed, "power-up failed from random initial states:\n" + "\n".join(failed)
