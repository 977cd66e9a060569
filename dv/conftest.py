import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

# The slowest cases of the last full make test, in the order they are started: target 3 (RSA-2048
# at the top level, the longest single case), the P-256 jobs on the PKA's own testbench (0.8 to
# 1.6 million cycles each), the HMAC rate runs on the ESP testbench, and the other top-level runs
# of the default build that take minutes
SLOW_CASES = [
    # long stage only (ARR_LONG=1): 3 to 6 million cycles each at the top level
    "test_top.py::test_top[top-top_spec_pka.ecdsa_and_ecdh_p384]",
    "test_top.py::test_top[top-top_spec_pka.ecdsa_and_ecdh_p256]",
    "test_top.py::test_top[top-top_spec_pka.rsa_2048_and_4096]",
    "test_top.py::test_top[top-top_spec_pka.ecc_rules_and_errors]",
    "test_top.py::test_top[top-top_pka.target3_rsa2048]",
    "test_pka.py::test_pka_ecc_jobs[ecdh_keygen_timing]",
    "test_pka.py::test_pka_ecc_jobs[ecdsa_verify_p256_changed]",
    "test_pka.py::test_pka_ecc_jobs[ecdsa_verify_p256]",
    "test_perf.py::test_perf_target1[ipv4]",
    "test_perf.py::test_perf_target1[ipv6]",
    "test_perf.py::test_perf_target1[one_ring_ipv4]",
    "test_top.py::test_top[top-top_target4.target4_inbound_gcm]",
    "test_esp.py::test_esp_hmac[null_rate_memory_model]",
    "test_esp.py::test_esp_hmac[null_rate]",
    "test_pka.py::test_pka_ecc_jobs[ecdh_shared_held_random]",
    "test_pka.py::test_pka_ecc_jobs[ecdsa_sign_p256]",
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
