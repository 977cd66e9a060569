import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

# The slowest cases of the last full make test, in the order they are started. A unit
# testbench's figure includes the build of its model. A long case left to the end of the
# queue holds the run open after the other workers have finished: the perf and PKA cases of
# dv/tb, which sort last, did so before they joined this list.
SLOW_CASES = [
    # long stage only (ARR_LONG=1): 3 to 6 million cycles each at the top level
    "test_top.py::test_top[top-top_spec_pka.ecdsa_and_ecdh_p384]",
    "test_top.py::test_top[top-top_spec_pka.ecdsa_and_ecdh_p256]",
    "test_top.py::test_top[top-top_spec_pka.rsa_2048_and_4096]",
    "test_top.py::test_top[top-top_spec_pka.ecc_rules_and_errors]",
    # the 40 longest of make test on two CPUs, 245 s down to 39 s
    "test_top.py::test_top[top-top_target4.target4_inbound_gcm]",
    "test_dma.py::test_dma",
    "test_top.py::test_top[top-top_pka.target3_rsa2048]",
    # added after that run, about as long as the case above
    "test_top.py::test_top[top-top_pka.target3_rsa2048_long_exponent]",
    "test_esp.py::test_esp_hmac[null_rate_memory_model]",
    "test_sa.py::test_sa_recovery",
    "test_esp.py::test_esp[outbound_modes]",
    "test_perf.py::test_perf_target2",
    "test_top.py::test_top[top-top_spec_cbc.gcm_rate_beside_hmac]",
    "test_top.py::test_top[top-top_spec_cbc.cbc_chains_full_mixed_ring]",
    "test_top.py::test_top[top-top_replay.replay_after_eviction_with_held_writeback]",
    "test_top.py::test_top[top-top_spec_errors.single_errors_each_memory]",
    "test_top.py::test_top[top-top_spec_pka.private_by_crt]",
    "test_pka.py::test_pka_rsa",
    "test_sa.py::test_sa_unwrap",
    "test_perf.py::test_perf_target1[ipv4]",
    "test_sched.py::test_sched_small",
    "test_perf.py::test_perf_target1[ipv6]",
    "test_top.py::test_top[top-top_drbg.jobs_with_esp_traffic]",
    "test_aes.py::test_aes_lane",
    "test_hash.py::test_hash",
    "test_sched.py::test_sched_full",
    "test_hash.py::test_hash_sa",
    "test_host.py::test_host",
    "test_perf.py::test_perf_target1[one_ring_ipv4]",
    "test_pka.py::test_pka_ecc_jobs[ecdsa_verify_p256]",
    "test_top.py::test_top[top-top_spec_pka.pka_beside_esp]",
    "test_pka.py::test_pka_jobs",
    "test_top.py::test_top[top-top_pka.rsa_without_device_key]",
    "test_top.py::test_top[top-top_spec_pka.inconsistent_crt_key]",
    "test_top.py::test_top[top_reduced-top_drbg.jobs_with_esp_traffic]",
    "test_top.py::test_top[top-top_spec_pka.bus_errors]",
    "test_sa.py::test_sa_hmac",
    "test_chacha.py::test_chacha_lane",
    "test_pka.py::test_pka_ecc_jobs[ecdsa_verify_p256_changed]",
    "test_pka.py::test_pka_datapath",
    "test_pka.py::test_pka_ecc_jobs[ecdh_keygen_timing]",
    "test_top.py::test_top[top-top_traffic.sa_misses_and_evictions]",
    "test_sa.py::test_sa",
    "test_top.py::test_top[top-top_spec_pka.soft_reset_mid_rsa]",
    "test_host.py::test_host_small_slot_pool",
    "test_top.py::test_top_power_up[top]",
    "test_top.py::test_top[top-top_replay.random_inbound_traffic]",
]


def slow_rank(name):
    """Place of a case (test file and name) among the slow ones, or None."""
    return SLOW_CASES.index(name) if name in SLOW_CASES else None


def pytest_collection_modifyitems(config, items):
    # Slow cases first, so that none of them starts late and holds the run open. The rest keep
    # unit tests ahead of top-level ones, so unit model builds overlap the top-level runs.
    def order(item):
        rank = slow_rank(f"{item.path.name}::{item.name}")
        return (rank is None, rank or 0, "/dv/tb/" in str(item.path))

    items.sort(key=order)

    # xdist starts each worker on two consecutive cases. Pair the slowest with the last of the
    # first batch, so that the two slowest cases never share a worker.
    workers = getattr(config, "workerinput", {}).get("workercount", 1)
    if workers > 1 and len(items) >= 2 * workers:
        first = items[: 2 * workers]
        items[: 2 * workers] = [case for index in range(workers) for case in (first[index], first[-1 - index])]
