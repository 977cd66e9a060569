import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

# The slowest cases of the last full make test, in the order they are started. A unit
# testbench's figure includes the build of its model.
SLOW_CASES = [
    # long stage only (ARR_LONG=1): 3 to 6 million cycles each at the top level
    "test_top.py::test_top[top-top_spec_pka.ecdsa_and_ecdh_p384]",
    "test_top.py::test_top[top-top_spec_pka.ecdsa_and_ecdh_p256]",
    "test_top.py::test_top[top-top_spec_pka.rsa_2048_and_4096]",
    "test_top.py::test_top[top-top_spec_pka.ecc_rules_and_errors]",
    "test_dma.py::test_dma",
    "test_top.py::test_top[top-top_target4.target4_inbound_gcm]",
    "test_top.py::test_top[top-top_pka.target3_rsa2048]",
    "test_top.py::test_top[top-top_traffic.sa_misses_and_evictions]",
    "test_sa.py::test_sa_recovery",
    "test_esp.py::test_esp[outbound_modes]",
    "test_esp.py::test_esp_hmac[null_rate_memory_model]",
    "test_top.py::test_top[top-top_replay.replay_after_eviction_with_held_writeback]",
    "test_top.py::test_top[top-top_spec_pka.private_by_crt]",
    "test_top.py::test_top[top-top_spec_cbc.gcm_rate_beside_hmac]",
    "test_top.py::test_top[top-top_spec_cbc.cbc_chains_full_mixed_ring]",
    "test_top.py::test_top[top-top_spec_errors.single_errors_each_memory]",
    "test_hash.py::test_hash",
    "test_host.py::test_host",
    "test_top.py::test_top[top-top_drbg.jobs_with_esp_traffic]",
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
