# Arrowroot-CAE

Arrowroot-CAE is a lookaside IPsec ESP and public-key offload block for a 100G SmartNIC, written in SystemVerilog for one 480 MHz clock on ASAP7. Driver software posts 64-byte descriptors on up to 64 rings in host memory and rings a doorbell. The block fetches them over its AXI4 manager port, runs each job and writes one 16-byte completion record per job back to the ring's completion queue, in submission order. This build runs AES-GCM and ChaCha20-Poly1305 ESP and AES-CBC, AES-CTR and NULL with HMAC in both directions with inbound anti-replay, the SA commands, `drbg` jobs, `pk_rsa` jobs, and ECDSA and ECDH on P-256 and P-384, each from descriptor to completion record.

```
       s_axil (AXI4-Lite)                            m_axi (AXI4, 256-bit)
              |                                               |
     +--------v---------+         DESC, MSG          +--------+--------+
     |     arr_host     |<-------------------------->|                 |
     +--+-------------+-+                            |                 |
        |   regs      |  regs, counts, scrub         |                 |
        |      +------v-----+                        |                 |
        |      |  arr_err   |                        |                 |
        |      +------------+                        |                 |
     +--v---------------+             CQ             |                 |
     |    arr_sched     |--------------------------->|                 |
     +--+-----------+---+                            |     arr_dma     |
        | lookup    | drbg jobs         DRBG         |                 |
        |      +----v-------+<---------------------->|                 |
        |      |  arr_drbg  |<-- entropy port        |                 |
        |      +----+-------+                        |                 |
        |           | random words                   |                 |
        |      +----v-------+       PKA              |                 |
        |      |  arr_pka   |<---------------------->|                 |
        |      +----^-------+                        |                 |
        |           | unwrap (pk jobs from sched)    |                 |
     +--v---------------+             SA             |                 |
     |      arr_sa      |<-------------------------->|                 |
     +--+----------^----+                            |                 |
        | hit      | state, window, keys, unpin      |                 |
     +--v----------+----+  HDR, LANE0 to LANE3       |                 |
     |     arr_esp      |<-------------------------->|                 |
     +--+-------+-----+-+-------+                    +-----------------+
        |       |     |         |
  +-----v----+ +v---------+ +v------------+ +v-------+
  |aes_lane 0| |aes_lane 1| | chacha_lane | |arr_hash|
  +----------+ +----------+ +-------------+ +--------+
```

The ESP engine, the DRBG and the PKA also take job parameters from the scheduler and return their results to it. The PKA's private key records are unwrapped by a server in `arr_sa` on the key store's AES core. The scheduler, DMA, SA cache, ESP engine, error manager and DRBG report errors to the host unit, which captures the first one. The design is described in the architecture document in `doc/`, and everything visible at the ports and in memory is specified in the interface specification there.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys and Python 3 with the packages in `dv/requirements.txt` (cocotb 2.1.0, cocotbext-axi 0.1.28, cryptography, scapy 2.8.0, pytest, pytest-xdist).

```
pip install -r dv/requirements.txt
make -j4 models lint elab
make test
make mutants
```

These are the CI commands, and `.ci/run` runs them on a fresh machine in a virtual environment, with pytest workers and C++ jobs sized from the CPUs the process may use (`os.sched_getaffinity`), and prints the wall and CPU seconds of each stage. `lint` runs Verilator `-Wall` and slang on the default build and on the build with `PKA_EN=0 CHACHA_EN=0`. `elab` reads the design into Yosys and checks for latches, loops and undriven nets (checker modules are left out, because the Yosys reader does not take concurrent assertions). `models` builds the two shipped top-level models (`top`, and `top_reduced` with `PKA_EN=0 CHACHA_EN=0`) with only their ports public, because the stock runner makes every signal public and that slows the model down. `test` runs every unit test and every top-level test from random initial state with assertions on, one pytest worker per CPU, slowest cases first. Every top-level case runs in the default build. The reduced build runs the cases that reach what its parameters change (the `pk_*` and ChaCha refusals, the classes and streams beside the missing engines, resets and power-up) and one case of each engine it keeps, as listed in the test plan. `mutants` plants each deliberate one-line fault of `dv/mutants/mutants.tsv` in its own copy of the tree and fails unless every one is caught by its test, proved equivalent or waived with a reason (see `dv/mutants/README.md`). Set `ARR_LONG=1` for the longer runs (RSA-2048 and RSA-4096 in the PKA unit and at the top level, whole ECC jobs at the top level, the SA fill rate, the ESP engine with real lanes).

`.ci/run` on fresh clones of this tree with an empty HOME took 884 s on eight CPUs (a synthesis run used two more at a lower priority): build 155 s (826 CPU-s), `make test` 430 s (3,129 CPU-s, 320 passed and 1 strict expected failure) and mutants 288 s (1,355 CPU-s, 91 rows: 87 killed, 2 equivalent, 2 waived). On two CPUs (`taskset -c 0,1`) it took 2,426 s: build 381 s, `make test` 1,465 s (2,911 CPU-s) and mutants 571 s (1,106 CPU-s).

A model is built once and then reused until its sources, parameters or build settings change. `dv/common/sim.py` keeps a hash of them in `model.sha256` in the model's build folder and builds under a file lock, so the pytest workers that need the same model wait for one build. C++ is compiled through ccache when it is installed (`.ci/run` installs it), with the cache in `build/ccache`.

These targets run outside CI:

| Command | What it does |
|---|---|
| `make model` | builds and runs the Murphi protocol models with rumur |
| `make synth` | every unit at full size through the OpenROAD flow on ASAP7 up to the floorplan repair, `SYNTH_JOBS` (4) at a time, failing if any path group of any unit has negative setup slack or is not reported (`FLOW_HOME` must point to the flow; the rows are in `syn/units.tsv`, and `arr_dma` and `arr_sa` take over two hours each) |
| `make synth UNIT=arr_aes_round` | one unit or module the same way (`UNIT_F` names the file list, `FLOW_TARGET` the last step) |
| `make pnr` | every layout of `syn/units.tsv` through routing and its sign-off checks, `PNR_JOBS` (2) at a time, then `gate-reset` and `gate-test` on the netlists of the last `make synth`, failing if any of them fails (`PIECES` names some layouts) |
| `make gate-reset SYN_BUILD=<build>` | each unit's synthesized netlist in Icarus from X through reset, with every control output checked for 300 cycles after release |
| `make gate-test SYN_BUILD=<build>` | one top-level case (`top_hmac_esp.null_beside_gcm`, or `GATE_CASE`) on `arr_top` with every unit from its synthesized netlist, each verilated on its own |
| `make flops UNIT=arr_host` | flop bits of one unit by instance group, read with Yosys |
| `make perf` | the four target measurements alone, with each figure printed (they also run in `make test`) |
| `ARR_PROBE=1 make perf` | the target 1 run on a model of its own with `dv/tb/arr_top_probe.sv` bound in, which prints transfer, stall and starve counts of every unit interface and AXI channel (`dv/tb/probe_report.py` turns the log into tables) |

## Repository layout

| Path | Contents |
|---|---|
| `rtl/` | one folder per unit (`common`, `host`, `sched`, `dma`, `sa`, `esp`, `aes`, `err`, `drbg`, `hash`, `chacha`, `pka`, `top`), each with its `.f` file list. `rtl/top/top.f` lists the connected design. `rtl/lint_waivers.vlt` holds the Verilator waivers |
| `dv/` | `common/sim.py` (Verilator runner), `unit/` (one testbench per unit), `tb/` (top-level testbench), `model/` (job-level Python model with the replay window and CTR_DRBG), `murphi/` (protocol models), `mutants/` (fault table and runner) |
| `doc/` | interface specification, architecture, design review, protocol models, test plan (reStructuredText) |
| `syn/` | OpenROAD config, SDC, Yosys elaboration script, unit synthesis script |
| `include/arr_regs.h` | register map and memory layouts for software |

## Features in this build

Each of these is shown by the unit tests under `make test`, and everything connected in `arr_top` also by the top-level tests (`dv/tb`), which check every job's record and output bytes against the job-level model, scapy and the `cryptography` package:

- AXI4-Lite register port with 64 rings, weighted round-robin descriptor fetch, completion-queue and job-slot reservation, interrupt coalescing with message writes, first-error capture and soft reset
- 256 job slots with descriptor validation, per-ring in-order completion and up to four records per completion-queue write, with SECDED on the job table, and dispatch classes that never wait on each other (also in the ESP engine, where AES-GCM and ChaCha20-Poly1305 jobs have their own queues)
- a ring halted by a failed completion write, with its later records dropped and the other rings unaffected
- one AXI4 manager with 32 outstanding reads and 32 outstanding writes, byte-aligned scatter-gather of up to 16 segments, 4 KB splits, and a bus error confined to the command that got it
- two AES lanes (128, 192 and 256-bit keys) running GCM at one block per cycle, with a four-way interleaved GHASH
- AES-GCM ESP in both directions, tunnel and transport mode, IPv4 and IPv6, with sequence numbers (ESN on and off), soft and hard lifetimes and the padding check
- ChaCha20-Poly1305 ESP (RFC 7634) the same way, on one lane (ten-stage ChaCha20 ring, pipelined Poly1305) with its own framer pair on the LANE2 stream, left out by `CHACHA_EN=0`
- NULL encryption, AES-CTR (RFC 3686) and AES-CBC (RFC 3602) with HMAC-SHA1-96, HMAC-SHA-256-128, HMAC-SHA-384-192 and HMAC-SHA-512-256 in both directions, on an ESP dispatch class and DMA stream (LANE3) of their own, with up to 16 packets hashing at once on the hash cluster. The CTR and CBC blocks go through an HMAC port of the AES lanes that takes a block only in an input cycle the GCM stream leaves free and returns it a fixed 30 cycles later, so GCM traffic never waits for them. Outbound CBC packets are chained through the same port, up to 28 side by side in the HMAC framer's AES pass (`arr_esp_hmac_chains`) with 32 packets in the framer, with the IV from the descriptor or from the DRBG (`IV_DRBG`)
- inbound anti-replay with the 1,024-packet window kept in the SA entry, the dispatch pre-check with RFC 4303 Appendix A high-word inference, and the per-SA commit in dispatch order, which judges every inbound result again and moves the window only for authenticated packets
- a 1,024-entry SA cache over the 65,536-record host table with misses, hits under misses, evictions with write-back through a victim buffer, fills whose eviction, restore and record checks run while the key engine opens the previous fill, record reads sized by the SA's algorithm, open marks on an AXI ID of their own, SECDED on every word, `sa_add` with AES Key Wrap unwrap and AES-SIV sealing, `sa_delete`, `sa_flush`, zeroize, and SAs marked open in host memory and poisoned on a later fill, so no sequence number is reused after a reset
- SA records for AES-CBC, AES-CTR and NULL encryption with HMAC-SHA1-96, HMAC-SHA-256-128, HMAC-SHA-384-192 or HMAC-SHA-512-256: `sa_add` unwraps the longer key material, has the hash cluster compute the HMAC inner and outer states, and seals the AES field and the states; a fill opens them into the SA's own SECDED state RAM, read by the ESP engine on the auth port
- an error manager with per-status completion counts, bit-error injection into the job table and its reorder links, the SA state, parameters, keys, HMAC states, tags, poison bitmap and replay windows and the victim buffer, SECDED scrubbing of those memories with every corrected error counted in `ECC_CORRECTED` and the memory of the last uncorrectable word in `ECC_LAST`, and error flags on the SA state, key and HMAC state reads that fail the job that read a bad entry, key or state, which then writes nothing to its destination
- a DMA response watchdog with a programmable limit, which answers a read or write burst that got no response in time with error responses, completes its job once with timeout in ring order, drops the late response and leaves the other jobs and rings running
- engine watchdogs in the scheduler's job table with a limit per class (SA lookups and commands, ESP lanes from the SA hit on, PKA, DRBG, and the hash cluster once it is connected), which complete an overdue job once with timeout in ring order, drop the engine's late done and keep the slot until then, and report the engine, ring and job to the first-error capture, as DMA timeouts and fault-check failures now also do
- ring halts (a failed completion write or an uncorrectable descriptor word) shown per ring with their cause in the error manager until the ring's reset, and timed-out jobs kept in their ring's in-flight count until their engine lets go, so a ring reset waits for them
- `pk_rsa` jobs on the PKA from 1,024 to 4,096 bits (public operation, and private by CRT with the public-exponent check made mod p and mod q on the two Montgomery lanes, with a squaring path in the Montgomery lanes that issues each cross product once), private key records unwrapped with AES Key Wrap with Padding on the key store's AES core while SA fills take turns with it, on their own scheduler class and DMA stream, and refused as malformed in the build with `PKA_EN=0`
- ECDSA sign and verify and ECDH key generation and shared secret on P-256 and P-384 in the PKA, with a Montgomery ladder whose sequence does not depend on the scalar, scalar blinding and ECDSA nonces from the DRBG's random words, on-curve checks of every input and result, and the products of the point formulas paired on the two Montgomery lanes (shown by the PKA's own testbench, and at the top level by jobs that end before the ladder in `make test` and by whole P-256 and P-384 jobs in the long stage, `make pka-long`, see Known issues)
- a CTR_DRBG (AES-256 with the derivation function) behind the entropy port, with repetition-count and adaptive-proportion health tests, start-up samples, programmable cutoffs and reseed interval, `drbg` jobs of 1 to 65,536 bytes, and a random-word port that gives fault words once it has waited 4,095 cycles for an entropy sample, so an `IV_DRBG` or ECC job fails with fault-check failure instead of holding the jobs behind it
- the hash cluster (eight SHA-1/256/384/512 cores, 32 contexts, HMAC with truncation and constant-time compare, abort of a failed job, state contexts for `sa_add` on a second requester port), connected in `arr_top` to the SA engine's HMAC state requester and to the ESP engine's HMAC class

## Measured results

The throughput runs use a memory model with 200-cycle read latency and 10% ready drops on AR, AW and W.

| Figure | Result | Measured by |
|---|---|---|
| Target 1 at the top level (outbound AES-256-GCM tunnel, 1,400 bytes, 64 rings), IPv4 outer header | 101.80 Gb/s sustained from the 128th completion record to the last (47,316 cycles for 896 packets), 100.09 Gb/s over the whole run from the first doorbell (54,998 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py::test_perf_target1[ipv4]`), `make perf` |
| Same with IPv6 outer headers | 100.49 Gb/s sustained (47,933 cycles for 896 packets), 98.83 Gb/s over the whole run (55,703 cycles) | `make test` (`dv/tb/test_perf.py::test_perf_target1[ipv6]`), `make perf` |
| Same IPv4 packets on one ring fed alone | 100.62 Gb/s (54,710 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py::test_perf_target1[one_ring_ipv4]`), `make perf` |
| Target 2 at the top level (AES-256-CBC with HMAC-SHA-256 tunnel, 1,400 bytes, 64 rings), outbound / inbound | 26.04 Gb/s (105,711 cycles for 512 packets) / 26.75 Gb/s (51,442 cycles for 256 packets) | `make test` (`dv/tb/test_perf.py::test_perf_target2`) |
| Target 1 run, W-ready cycles that carry a beat (over the probe's window, which includes the pipeline fill and about 250 cycles of polling after the last record) | 98.1% (48,600 beats, 958 ready cycles without one) | `ARR_PROBE=1 make perf` |
| Target 4 at the top level (inbound AES-256-GCM tunnel, 1,400 bytes, 64 rings, 4 bus errors in 2,048 jobs, 1% forgeries) | 103.60 Gb/s of inner payload (107.74 Gb/s counting ESP packets, 106,276 cycles), every record equal to the model's | `make test` (`top_target4.target4_inbound_gcm`), `make perf` |
| ESP engine with lane model, 1,400-byte outbound tunnel packets | 46.6 cycles per packet (115.5 Gb/s) | `make test` (`dv/unit/esp`) |
| Same with 10% backpressure on each DMA stream | 49.4 cycles per packet (108.8 Gb/s) | `make test` (`dv/unit/esp`) |
| ESP engine with lane model, 1,400-byte inbound tunnel packets with ESN and anti-replay, every one through the pre-check and the commit | 45.6 cycles per packet (117.9 Gb/s) | `make test` (`dv/unit/esp`, `replay_tests.inbound_throughput`) |
| Same with 10% backpressure on each DMA stream | 48.4 cycles per packet (111.1 Gb/s) | `make test` (`dv/unit/esp`, `replay_tests.inbound_throughput`) |
| AES lane, back-to-back 1,400-byte AES-256-GCM packets | 1.0000 block per cycle (91 cycles per packet) | `make test` (`dv/unit/aes`) |
| AES lane, CBC decrypt packets back to back on the block stream | 1.0000 block per cycle (343 blocks in 343 cycles) | `make test` (`dv/unit/aes`, `cbc_decrypt_stream`) |
| SHA-256 blocks per cycle, eight cores, every context with data waiting | 0.1230 (cores 98.5% busy, one idle cycle per block) | `make test` (`dv/unit/hash`, `core_switch_and_throughput`) |
| ESP engine with the hash cluster, 32 outbound 1,400-byte NULL HMAC-SHA-256 tunnel packets on one SA, 20-cycle reads without ready drops, whole run / from the eighth completion on | 24.42 / 27.57 Gb/s, hash cores 87.2% busy | `make test` (`dv/unit/esp`, `esp_hmac_tests.null_rate`, which asserts 25 Gb/s from the eighth completion on) |
| Same, inbound | 24.35 / 27.57 Gb/s, hash cores 87.0% busy | `make test` (`dv/unit/esp`, `esp_hmac_tests.null_rate`) |
| Same with 200-cycle reads and 10% ready drops on every DMA stream, outbound / inbound | 23.20 / 27.58 Gb/s (cores 82.9% busy) and 23.14 / 27.53 Gb/s (cores 82.6% busy) | `make test` (`dv/unit/esp`, `esp_hmac_tests.null_rate_memory_model`) |
| Same conditions, inbound AES-256-CBC with HMAC-SHA-256 | 23.03 / 27.58 Gb/s, hash cores 82.2% busy | `make test` (`dv/unit/esp`, `esp_hmac_tests.cbc_inbound_rate_memory_model`) |
| Same conditions, outbound AES-256-CBC with HMAC-SHA-256 (reported, not checked here, target 2 checks it at the top level) | 15.30 / 24.93 Gb/s | `make test` (`dv/unit/esp`, `esp_hmac_tests.cbc_outbound_rate_memory_model`) |
| AES lane HMAC port, CTR and CBC decrypt blocks offered in every cycle that a GCM stream with gaps leaves idle | every block returned exactly 30 cycles after it was taken, GCM blocks taken in the same cycles as without the port traffic | `make test` (`dv/unit/aes`, `aes_tests.hmac_port_beside_gcm`) |
| HMAC inner and outer states of one `sa_add` on the hash cluster's SA port, idle cluster | 101 cycles for HMAC-SHA-256, 117 for HMAC-SHA1, 137 for HMAC-SHA-384 and HMAC-SHA-512 | `make test` (`dv/unit/hash/test_hash.py::test_hash_sa`, `sa_add_states_idle_cluster`) |
| SA key engine, request to result, HMAC SAs, with a model of the cluster's SA port answering in 5 to 120 cycles | `sa_add` 964 to 1,027 cycles (HMAC-SHA1-96), 1,025 to 1,112 (HMAC-SHA-256-128), 1,392 to 1,450 (HMAC-SHA-384-192), 1,592 to 1,638 (HMAC-SHA-512-256); fill 222 to 226 cycles with SHA-1 or SHA-256 states, 350 to 354 with SHA-384 or SHA-512 states | `make test` (`dv/unit/sa/test_sa.py::test_sa_hmac`, `sa_add_every_hmac_pair`) |
| ChaCha20-Poly1305 lane alone, back-to-back outbound 1,400-byte packets (requirement 512) | 608.7 bits per 10 cycles (20 packets in 3,680 cycles) | `make test` (`dv/unit/chacha`, `throughput_1400`) |
| ChaCha20-Poly1305 at the top level, outbound tunnel, 1,400 bytes, four rings (requirement 512) | 587.7 bits per 10 cycles (128 packets in 24,395 cycles, 28.2 Gb/s) | `make test` (`dv/tb/test_top.py::test_top[top-top_chacha.chacha_outbound_rate]`) |
| PKA Montgomery product at 1,024 / 2,048 bits | 312 / 1,112 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_datapath`, `montgomery_random`) |
| PKA Montgomery squaring at 1,024 / 2,048 / 4,096 bits, unchained | 268 / 872 / 3,256 cycles | `make test` (`test_pka_datapath`, `montgomery_squaring`) |
| PKA core, RSA-1024 CRT with its check | 89,968 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_1024`) |
| PKA core, RSA-2048 CRT with its check | 351,102 cycles | `ARR_LONG=1 make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_2048_cycles`) |
| PKA core, RSA-2048 CRT with its check, e = 2^31 − 1 / e = 2^61 − 1 | 362,370 / 379,380 cycles | `ARR_LONG=1 make test` (`test_pka_rsa`, `rsa_crt_2048_long_public_exponent`) |
| PKA core, RSA-4096 CRT with its check | 2,373,854 cycles | `ARR_LONG=1 make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_4096`) |
| Target 3 at the top level, RSA-2048 CRT private with its check, doorbell write to completion record (200-cycle reads, 10% ready drops) | 371,806 cycles (target 400,000) | `make test`, `make perf` (`dv/tb/test_top.py::test_top[top-top_pka.target3_rsa2048]`) |
| Same with e = 2^64 − 1 | 401,787 cycles (target 400,000, a strict expected failure) | `make test`, `make perf` (`dv/tb/test_top.py::test_top[top-top_pka.target3_rsa2048_long_exponent]`) |
| PKA unit, RSA-1024 private job from job port to completion, random backpressure | 93,918 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_jobs`) |
| PKA core, P-256 complete point addition / doubling | 1,233 / 1,078 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_ecc_routines`, `point_add_and_double`) |
| PKA core, P-256 inversion mod p / mod n (Fermat) | 33,699 / 36,446 cycles | `make test` (`test_pka_ecc_routines`, `inversions`) |
| PKA core, P-256 Montgomery ladder over 320 scalar bits | 746,996 cycles | `make test` (`test_pka_ecc_routines`, `ladder_and_affine`) |
| PKA unit, P-256 jobs from job port to completion: ECDSA sign / verify / ECDH key generation / shared secret | 822,702 / 1,568,985 cycles, and 786,858 / 791,317 cycles before the squaring path (the shared secret with the random port held for its first 5,000 cycles) | `make test` (`dv/unit/pka/test_pka.py::test_pka_ecc_jobs`) |
| Whole P-256 jobs at the top level: ECDSA sign (nonce traced to the DRBG model's words), verify of a good and a corrupted signature, key generation, shared secret, off-curve peer and key | passed, 5,554,124 cycles simulated (3,966 s) | `make pka-long` (`top_spec_pka.ecdsa_and_ecdh_p256`) |
| Whole P-384 jobs at the top level: sign, verify, shared secret, off-curve peer and key | passed, 5,909,196 cycles (3,745 s) | `make pka-long` (`top_spec_pka.ecdsa_and_ecdh_p384`) |
| ECC rule and error cases with whole jobs at the top level | passed, 3,164,116 cycles (2,238 s) | `make pka-long` (`top_spec_pka.ecc_rules_and_errors`) |
| RSA-2048 and RSA-4096 sign, verify and encrypt at the top level | passed, 3,524,652 cycles (1,992 s) | `make pka-long` (`top_spec_pka.rsa_2048_and_4096`) |
| PKA core, P-384 Montgomery ladder over 448 scalar bits | 1,369,316 cycles | `ARR_LONG=1 make test` (`test_pka_ecc_routines`, `p384_ladder`) |
| PKA unit, P-384 jobs: ECDSA sign / verify / ECDH shared secret | 1,536,685 / 2,905,216 / 1,458,127 cycles | `ARR_LONG=1 make test` (`test_pka_ecc_jobs[ecc_p384_jobs]`) |
| DRBG random-word port with the entropy port dry during a reseed | first fault word exactly 4,095 cycles after the wait began, good words again once samples return | `make test` (`dv/unit/drbg`, `random_port_on_stalled_entropy`) |
| NULL and CTR jobs on two rings behind 24 `IV_DRBG` jobs whose reseed gets no entropy | all complete with success within the entropy bound plus their usual latency (2,040 cycles for the pair with a working source) | `make test` (`top_spec_cbc.iv_drbg_entropy_stall`) |
| DRBG random-word port, one consumer taking every word | 0.702 bytes per cycle (877 words in 20,000 cycles; the unit test asserts above 0.5) | `make test` (`dv/unit/drbg`, `random_port_rate`) |
| DMA read, LANE0 and LANE1, flat 32 KB commands, 0% and 10% drops | 0.997 beats per cycle | `make test` (`dv/unit/dma`) |
| DMA read, 1,400-byte 3-segment SG, 0% / 10% drops | 0.905 / 0.899 beats per cycle (the unit test asserts 0.85) | `make test` (`dv/unit/dma`) |
| DMA write, 0% / 10% drops | 0.993 / 0.893 beats per cycle | `make test` (`dv/unit/dma`) |
| DMA write, W-ready cycles that carry a beat | 99.3% | `make test` (`dv/unit/dma`) |
| Descriptor fetch | 0.50 descriptors per cycle | `make test` (`dv/unit/host`) |
| Fetch fairness, weights 1 to 8 over 8 rounds | exact | `make test` (`dv/unit/host`) |
| Scheduler intake | 2.00 cycles per descriptor | `make test` (`dv/unit/sched`) |
| Retirement, all jobs done, 64 rings x 4 jobs | 0.723 records per cycle | `make test` (`dv/unit/sched`) |
| Retirement, 4-ring build, 2 rings x 4 jobs | 0.471 records per cycle | `make test` (`dv/unit/sched`) |
| SA fills, 24 AES-GCM SAs thrashing 4 sets, 200-cycle read latency, measured from the end of the power-up walk | 2.95 million fills per second at 480 MHz (59 fills in 9,606 cycles, key engine busy 92.3%, 150.3 cycles per opening) | `ARR_LONG=1 make test` (`dv/unit/sa`, `thrash_fill_rate`) |
| SA misses at the top level, 640 jobs over 64 rings with SAs cycling through the cache (the case now runs 320 jobs in `make test` and was not measured again) | 3.06 million fills and 3.40 million packets per second (576 record reads in 90,306 cycles, at most 6 record reads in flight) | `make test` (`top_sa_fill.fill_reads_overlap`) |
| SA record reads of 8 queued misses, 200-cycle read latency | all 8 issued within 200 cycles of the first | `make test` (`dv/unit/sa`, `fill_reads_overlap`) |
| Job flow protocol model | 2,468,178 states, no error | `make model` |
| Inbound commit pipeline model | 9,732,412 states, no error | `make model` |

Target 1 printed 54,998 cycles again after the Verilator port change, and again with the DMA's write skid register and the ESP engine's RAM FIFOs (`dv/tb/test_perf.py -s`). The target 4 figure was printed on an earlier tree, and `make test` on the final tree checks the same thresholds. The long-stage PKA cases ran at a machine load of 18 to 28, before the squaring path and the half-size check were merged, and were not run again. The PKA figures above are from the half-size check (the RSA-1024 and top-level target 3 runs passed on the tree before the check left the end of the EC_SHARED routine, which the ECC job cases then passed).

## Requirement targets

| Target | Requirement | Status |
|---|---|---|
| 1 | AES-256-GCM tunnel encapsulation of 1,400-byte packets over 64 rings at 100 Gb/s or more | met, judged at the rate sustained once the pipeline has filled (from the 128th of 1,024 completion records to the last): 101.80 Gb/s with IPv4 outer headers and 100.49 Gb/s with IPv6, both asserted. Over the whole run from the first doorbell the same runs give 100.09 and 98.83 Gb/s (`make test`, `make perf`, `dv/tb/test_perf.py::test_perf_target1[ipv4]` and `[ipv6]`), see Known issues |
| 2 | AES-256-CBC with HMAC-SHA-256 at 25 Gb/s or more | met: 26.04 Gb/s outbound (512 packets over 64 rings in 105,711 cycles, 206.5 cycles per packet), and 26.75 Gb/s inbound (`make test`, `dv/tb/test_perf.py::test_perf_target2`) |
| 3 | RSA-2048 CRT private operation with its check in at most 400,000 cycles | met for e = 65,537: 371,806 cycles at the top level from doorbell to completion record (`make test`, `top_pka.target3_rsa2048`), of which the PKA core takes 351,102 (`ARR_LONG=1`, `rsa_crt_2048_target`). Missed for e = 2^64 − 1, the longest exponent the key record holds: 401,787 cycles (`make test`, `top_pka.target3_rsa2048_long_exponent`, a strict expected failure), see Known issues |
| 4 | inbound GCM at 95 Gb/s or more with injected bus errors and ICV failures | met: 103.60 Gb/s at the top level, every job completed once with the model's status (`make test`, `top_target4.target4_inbound_gcm`) |

## Units for place and route

`make pnr` takes every `pnr` row of `syn/units.tsv` through the stock OpenROAD flow on ASAP7 with `syn/config.mk` and `syn/constraint.sdc` (the same clock and port delays as `make synth`), up to the final report with OpenRCX parasitics, and `syn/pnr_check.tcl` then fails a layout with an unrouted signal net, a violation in the detailed router's last report, or negative setup or hold slack (recovery and removal included) at the slow (WC) or fast (BC) corner. The whole block is about 4.5 million cells and every unit but `arr_err` is past 40,000, so the block is laid out unit by unit. `arr_err` is laid out whole at full size. The other units have no size parameter that brings them near 40,000 cells (`arr_sched` at 4 rings and 8 jobs still came to 84,129 cells after its clock tree), so each is represented by one of its blocks, laid out with the units' port budget. A unit's remaining logic is timed only at full size by `make synth`. Hold repair may add as many buffers as it needs (`syn/repair_hold.tcl`), because every input that reaches a flop directly needs delay at the fast corner. A few layouts set their own core utilization in `syn/config.mk`, because their pins or their routing need a larger die.

Each layout below ran once (`make pnr PIECES=<name>`, 2 flow threads each on a machine shared with other runs), from trees before the RAM wrapper's per-bank rows and the HMAC port change, and none was run again after them. Detailed routing took 40 to 90 minutes for 10,000 to 43,000 cells. A run marked as stopped was ended once its failure was certain, to free the machine, so its figure is the flow's own at that step.

| Unit | Laid out as | Cells after layout | Result |
|---|---|---|---|
| `arr_err` | whole unit, full size | 19,376 (1,708 hold buffers) | pass: 0 unrouted nets, 0 DRC, setup WC +8 ps, BC +466 ps, hold WC +57 ps, BC +14 ps |
| `arr_aes_lane` | one round (`arr_aes_round`) | 39,373 | pass: 0 unrouted nets, 0 DRC, setup WC +49 ps, BC +474 ps, hold WC +57 ps, BC +16 ps |
| `arr_chacha_lane` | one ChaCha20 step (`arr_chacha_step`) | 9,962 | pass: 0 unrouted nets, 0 DRC, setup WC +125 ps, BC +516 ps, hold WC +12 ps, BC +4 ps |
| `arr_dma` | read realigner (`arr_dma_rd_align`) | 13,969 | fail: routed with 0 DRC and hold met, setup WC −756 ps, BC −576 ps on `meta` to `meta_ready`, a combinational path between two of the block's ports inside `arr_dma` |
| `arr_pka` | sequencer (`arr_pka_seq`) | not finished | fail: −758 ps setup after the clock tree repair on `lane_cmd_valid[0]`, an output decoded from the instruction and the lanes' readies (stopped) |
| `arr_hash` | dispatcher (`arr_hash_dispatch`) | not finished | fail: −1,555 ps setup after the clock tree repair on `dispatch_result` (stopped) |
| `arr_sa` | record data path (`arr_sa_record`) | not finished | fail: −952 ps setup after the clock tree repair on `table_beat_data` (stopped) |
| `arr_esp` | anti-replay check (`arr_esp_replay`) | not finished | fail: global routing congestion at the default density (461 overflows), then at 30% utilization −819 ps setup after the clock tree repair on `result_window` (stopped) |
| `arr_drbg` | DRBG core (`arr_drbg_core`) | not finished | fail: −567 ps setup after global routing on the output `sample_ready` (stopped) |
| `arr_host` | ring state at 4 rings (`arr_host_rings`, `NUM_RINGS=4 NUM_JOBS=8`) | 43,069, 4 macros | fail: routed with 0 DRC and hold met (WC +63 ps, BC +19 ps), setup WC −887 ps, BC −646 ps on `reg_read_ring` to `reg_read_data`, the register read mux between two of the block's ports |
| `arr_sched` | reorder walker (`arr_sched_reorder`) | 36,668 | fail: routed with 0 DRC and hold met (0 ps at both corners), setup WC −944 ps, BC −668 ps on `link_read_data` to `link_read_valid`, the walker's loop through the link RAM outside the block |

`make pnr` therefore fails. Each failing block has a combinational path to or from its ports that stays inside its unit, where the unit-level budget of 60% of the cycle outside each port does not apply, so these layouts do not show whether the unit meets timing when laid out whole, and a whole-unit layout of the units past 40,000 cells was not attempted. In every run the clock tree adds its latency to output paths, and inputs that reach flops directly need hold buffers. No layout has been run of the units' top levels or of `arr_top`.

The two gate-level checks of `make pnr` read the unit netlists of `make synth`. `gate-reset` (`syn/gate_reset.py`) simulates each unit's netlist in Icarus with the ASAP7 cell models from X, holds reset 16 cycles, and fails on any unknown control output (valid, ready, error, busy and other strobes, but not a flag that goes with its own valid) in the 300 cycles after release. `gate-test` (`syn/gate_test.py`) runs `top_hmac_esp.null_beside_gcm` on `arr_top` with the unit netlists in place of their RTL, each unit verilated on its own, with the cells rewritten from their Liberty functions because Verilator does not run the platform's cell models.

| Check | Netlists | Result |
|---|---|---|
| `gate-reset` | every unit's netlist from the full-size runs above (`arr_esp` from a run on the HMAC port branch, `arr_sa` after the store change, `arr_aes_lane` from this tree, the rest from the trees named there) | passed for all eleven, `arr_dma` (982,459 cells in the netlist) in 138 s of compile with 9.6 GiB and 191 s of simulation, `arr_esp` in 213 s with 7.5 GiB and 141 s |
| `gate-test` | `arr_sched`, `arr_hash`, `arr_pka` and `arr_err` from their netlists, the other units in RTL (757,072 cells in gates, 31 minutes to build, 5.5 GiB) | passed, about 12,000 cycles in 48 s |
| `gate-test` at full size | every unit from its netlist | not run: the per-unit Verilator build of the large units was never tried in this session (one build of the whole design would need about 30 GB) |

## Synthesis and timing

`make synth` takes every unit at full size through the OpenROAD flow on ASAP7 and `make synth UNIT=<unit>` one unit or module. Each run stops after the floorplan step's timing repair (`2_1_floorplan`), prints the worst setup slack at the slow corner (WC) from `syn/slack.tcl`, split into internal paths (`core_clock`, register to register and through the macros), paths from input ports, paths to output ports, and port-to-port paths. The clock is 480 MHz (2,083 ps). Every data port has a maximum input or output delay of 60% of the period and a minimum of 0, because units drive their outputs from flops. A unit whose combinational path runs from an input port to an output port therefore cannot meet this budget, and only `arr_esp` still has one (see Known issues). A run fails when any of these groups is negative or missing. A unit's `rst_n` and `core_rst_n` carry the outputs of the reset synchronizers in `arr_top`, so they get the same input delays as the other inputs, and recovery, removal and every path that reads a reset as data are timed. The SDC's one exception is a false path from the `rst_n` pad, applied only when the design is `arr_top`, because the pad asserts every reset at once through the AND at the output of `arr_reset_sync`, while the release comes from the synchronizer's last flop, which stays timed. `syn/slack.tcl` reports the data uses of the two resets as a group of their own (`reset_data`, paths from `rst_n` and `core_rst_n` to data pins and outputs) and prints recovery and removal on separate lines. The flow first buffers the reset nets in the placement resize step (`3_4_place_resized`), so before it those two lines are marked as not meaningful.

### RAM macros

Every `arr_ram_1r1w` instance over 4,096 bits is built from the ASAP7 fakeregfile macros (`ADDITIONAL_LEFS` and `ADDITIONAL_LIBS` in `syn/config.mk`), tiled by depth and width inside the wrapper. The tiling and the macro chosen for each memory are given in the architecture document (Memories). The tiling is selected by the `SYNTHESIS` define, which the flow sets. Simulation keeps the flop array, because the scheduler, SA and PKA testbenches inject errors and check clearing through the wrapper's `memory` array. So the unit and top-level tests do not run the macros. `dv/unit/common` (`test_ram_wrapper`) drives `arr_ram_1r1w_tiled` with our own macro models in `rtl/common/macros`, in four shapes (one per macro, and one of 300 words of 250 bits whose rows are gated per bank), against a dictionary, including reads of the row being written and read data held between reads. Before the define was added, `dv/tb/test_top.py -k "top_esp or top_drbg"` passed in both builds (24 cases) with every large memory on the macro models. The flow no longer cuts large memories to one row, so RAM address decode and the bank read muxes are timed. Flop FIFOs (`arr_fifo`) hold their entries in a packed array, which the flow builds from flops at any size.

### Full-size results

Every unit of `syn/units.tsv` at full size, after the floorplan repair, at the slow corner. `arr_dma`, `arr_sched`, `arr_hash`, `arr_pka`, `arr_host`, `arr_drbg`, `arr_err` and `arr_chacha_lane` ran from trees before the RAM wrapper's per-bank rows (which change the row nets of tilings with more than one bank and more than eight macros) and the HMAC port change, and were not run again after them.

| Unit | Cells | Macros | Internal | Inputs | Outputs | `reset_data` | Result (`make synth UNIT=<unit>`) |
|---|---|---|---|---|---|---|---|
| `arr_dma` | 934,328 | 124 | +408 ps | +101 ps | +538 ps | +757 ps | pass (2 h 8 min) |
| `arr_esp` | 763,278 | 520 | −15 ps (`commit/done` to `commit/waiting`) | −608 ps | −608 ps | none | fail (from this tree): port-to-port −608 ps from `drbg_esp_rand_valid` to `esp_drbg_rand_ready`, because the HMAC ingress takes a random word (`ingress_drbg_rand_ready = start && iv_random`) with a `start` that depends on the word's valid |
| `arr_sa` | 572,638 | 816 | −11 ps (a tag RAM's `rdata_out` through the SECDED decode and compare to the poison RAM's `raddr_in`) | +110 ps | +430 ps | +532 ps | fail (2 h 26 min) |
| `arr_aes_lane` | 439,135 | 15 | +1,115 ps | +83 ps | +438 ps | none | pass (from this tree; the −731 ps port-to-port path of the run before the HMAC port change is gone) |
| `arr_hash` | 361,947 | 90 | +120 ps | +126 ps | +161 ps | none | pass |
| `arr_pka` | 196,842 | 72 | +434 ps | +123 ps | +471 ps | none | pass |
| `arr_chacha_lane` | 290,977 | 18 | +491 ps | +278 ps | +715 ps | none | pass |
| `arr_sched` | 210,147 | 24 | +379 ps | +181 ps | +115 ps | none | pass |
| `arr_host` | 179,854 | 9 | +364 ps | +393 ps | +313 ps | +742 ps | pass |
| `arr_drbg` | 63,055 | 0 | +809 ps | +282 ps | +373 ps | none | pass |
| `arr_err` | 7,798 | 0 | +1,179 ps | +101 ps | +688 ps | none | pass |

No unit but `arr_esp` has a port-to-port path. `arr_esp_hmac_aes`'s −709 ps at the end of synthesis is repaired at the floorplan in the whole-unit run. `arr_sa`'s old miss of 3,599 ps came from RAM row nets that reached up to 144 macros from one gate, which the flow does not buffer before placement, so deep tilings now gate the row per bank, and the SA store writes its entry installs into the parameter, index, key and HMAC state RAMs one cycle after the engine hands them over. `arr_hash`'s −2 ps at the end of synthesis is repaired at the floorplan, and `arr_pka`'s earlier −177 ps input path now ends at the front end's write register. `arr_top`'s own logic (reset synchronizers, register slices and the entropy gating) is not synthesized alone.

### Results

Every run below is at the slow corner and 480 MHz, with memories over 4,096 bits on macros. "End of synthesis" is `FLOW_TARGET=1_synth`, where the slack comes from the synthesized netlist before any repair.

| Unit and tree | Cells | Macros | Worst internal path | Worst port path | Printed by |
|---|---|---|---|---|---|
| `arr_host`, after the floorplan repair, resets timed | 176,752 | 9 | +130 ps (`retire_s1` to a ring's `irq_left`) | +393 ps on inputs, +313 ps on outputs, `reset_data` +761 ps (`core_rst_n` to the register port's `soft_state`), no port-to-port path | `make synth UNIT=arr_host` (5 minutes) |
| `arr_host`, placement resize step | 175,379 | 9 | −19 ps (fetch `size_meta` to the rings' `shared_delta_slot`, before the post-placement repair) | +23 ps on inputs, +307 ps on outputs, `reset_data` +426 ps, recovery +232 ps, removal +9 ps | `make synth UNIT=arr_host FLOW_TARGET=3_4_place_resized` |
| `arr_drbg`, after the floorplan repair, resets timed | 62,840 | 0 | +803 ps (`arr_aes_iter` `key_size_q` to `round_key_q`) | +361 ps on inputs, +319 ps on outputs, no `reset_data` path, no port-to-port path | `make synth UNIT=arr_drbg` (6 minutes) |
| `arr_drbg`, placement resize step | 60,619 | 0 | +304 ps | +222 ps on inputs, +113 ps on outputs, recovery +524 ps, removal +8 ps | `make synth UNIT=arr_drbg FLOW_TARGET=3_4_place_resized` |
| `arr_dma`, after the floorplan repair, resets timed, before DESC and HDR reads moved into the bulk share's one count | 930,974 | 124 | +321 ps (a read generator's address to its credit count) | +116 ps on inputs (`wr_data` to a write buffer macro), +538 ps on outputs, `reset_data` +757 ps (`core_rst_n` to the front end's `drain`), no port-to-port path | `make synth UNIT=arr_dma` (30 minutes) |
| `arr_host`, end of synthesis, with the ring RAMs and a module per ring | 173,562 | 9 | +130 ps (`retire_s1` to a ring's `irq_left`) | +393 ps on inputs, +313 ps on outputs, no port-to-port path | `make synth UNIT=arr_host FLOW_TARGET=1_synth` |
| `arr_host`, same, before the ring RAMs (1,296 s of ABC became 2,272 s with one flat ring module) | 187,226 | 4 | +241 ps | +347 ps on inputs, +589 ps on outputs | same command, earlier tree |
| `arr_esp`, end of synthesis, with the job records in RAM FIFOs, the commit tail table in a RAM and the 28 CBC chains | 761,920 | 520 | −709 ps (the AES pass's window `head` through the done-bit select and the chain pick to the text RAM's `raddr_in`, as in `arr_esp_hmac_aes` below) | −846 ps port to port (`lane_esp_hmac_ready` to `esp_lane_hmac_valid`, the lanes' HMAC port handshake, which closes only at `arr_top`) | `make synth UNIT=arr_esp FLOW_TARGET=1_synth` (35 minutes) |
| `arr_drbg`, end of synthesis, before the entropy bound counter | 63,495 | 0 | +768 ps (`arr_aes_iter` `phase_q` to `key_last`) | +362 ps on inputs, +285 ps on outputs (`cmd_q` to `entropy_ready`), no port-to-port path | `make synth UNIT=arr_drbg FLOW_TARGET=1_synth` |
| `arr_hash`, end of synthesis, block buffers on macros and the round constants in two 4,096-bit ROMs | 352,129 | 90 | +120 ps (chunk slice to a block buffer macro's write address) | −2 ps on an input (`esp_hash_open_valid` to the write enable of the dispatcher's chain-table macro), +161 ps on outputs | `make synth UNIT=arr_hash UNIT_F=syn/hash.f FLOW_TARGET=1_synth` (76 minutes) |
| `arr_pka`, end of synthesis, before the Montgomery lanes' 64x64 memories moved onto macros and before the front end's write register | 317,956 | 66 | +469 ps (sequencer `pc` to an operand bank's `raddr_in`) | −177 ps on an input (`keys_pka_unwrap_req_ready` to an operand bank's `waddr_in`), +470 ps on outputs | `make synth UNIT=arr_pka UNIT_F=syn/pka.f FLOW_TARGET=1_synth SYNTH_MEMORY_MAX_BITS=32768` (73 minutes; the 26,624-bit microcode ROM needs the larger limit) |
| `arr_esp_hmac_aes` (the HMAC framer's AES pass with its 28 chains), end of synthesis | 118,734 | 80 | −682 ps (`head` through the 2,048-entry done-bit select and the pick to the text RAM's `raddr_in`) | −917 ps port to port (`ingress_aes_block` op bits to `esp_lane_hmac_valid`) | `make synth UNIT=arr_esp_hmac_aes FLOW_TARGET=1_synth` |
| `arr_esp_hmac_aes`, after the floorplan repair | 125,860 | 80 | −548 ps, same path | −827 ps, same path | `make synth UNIT=arr_esp_hmac_aes` |
| `arr_sched`, after the floorplan repair | 211,261 | 24 | +290 ps | +181 ps on inputs, +39 ps on outputs | `make synth UNIT=arr_sched` |
| `arr_err`, after the floorplan repair | 7,850 | 0 | +1,271 ps | +157 ps on inputs, +693 ps on outputs | `make synth UNIT=arr_err` |
| `arr_dma`, end of synthesis, before its byte rotations were rewritten and before the two port fixes below | 1,008,382 | 124 | +297 ps | −771 ps (`err_dma_wdog_limit` to the watchdog's `wr_live`), −230 ps (write packer meta FIFO head to `wr_data_ready`) | `make synth UNIT=arr_dma FLOW_TARGET=slack SLACK_STAGE=1_synth` (about two hours) |
| `arr_aes_lane`, end of synthesis, with the reset false path that the SDC had then | 449,791 | 15 | +1,038 ps (`ghash` accumulator index to the fold multiplier's middle stage) | −731 ps port to port (`esp_lane_valid` to `lane_esp_hmac_ready`, the HMAC port handshake, as in `arr_esp`) | `make synth UNIT=arr_aes_lane FLOW_TARGET=1_synth` (17 minutes) |
| `arr_chacha_lane`, end of synthesis, with the reset false path that the SDC had then | 293,960 | 18 | +491 ps (a Poly1305 multiplier operand to its product register) | +277 ps on inputs, +715 ps on outputs, no port-to-port path | `make synth UNIT=arr_chacha_lane FLOW_TARGET=1_synth` (11 minutes) |
| `arr_sa`, end of synthesis, with the reset false path that the SDC had then | 498,523 | 816 | −3,599 ps (the SA engine's `step_q` to the write address of an HMAC state RAM macro, `store/auth_ram`) | +63 ps on inputs, +430 ps on outputs, no port-to-port path | `make synth UNIT=arr_sa FLOW_TARGET=1_synth` (86 minutes, most of it in ABC on `arr_sa_lookup`) |
| `arr_aes_iter` with the round key from a register, end of synthesis | 35,005 | 0 | +830 ps (`key_size_q` to `round_key_q`) | −277 ps on an input (`decrypt` to the key window, from flops through one mux inside `arr_drbg` and the SA key engine), +495 ps on an output | `make synth UNIT=arr_aes_iter UNIT_F=rtl/common/common.f FLOW_TARGET=1_synth` |
| `arr_sa_lookup` alone, after the floorplan repair, before the request queue ahead of it | 122,584 | 24 | +76 ps (tag RAM `rdata_out` to the poison RAM's `raddr_in`) | −588 ps to `req_ready`, −559 ps port to port (`stop` to `req_ready`) | `make synth UNIT=arr_sa_lookup` |

The port groups overlap, so a port-to-port path is reported as the worst input path and the worst output path as well. The older `arr_dma` run's two failing port paths are gone in the new one, because the watchdog registers the limit port before any timer compares with it and a skid register in front of the write packer drives `wr_data_ready` from a flop. Since the `arr_pka` run, the three 64x64 memories of each Montgomery lane are on `fakeregfile_64x64` macros (each was 21,323 cells in flops, so the unit should come to about 190,000 cells and 72 macros, worked out from the run's per-module statistics) and the front end's operand-memory writes pass a register, which takes `keys_pka_unwrap_req_ready` off the macro's write address. The `arr_sa` request queue now loads on the scheduler's valid alone and the lookup's decision moves only its read pointer and count, so `req_ready` comes from a flop, and the whole-unit run below has no port-to-port path. The `arr_pka` changes have not been confirmed by a run, and `arr_top` has not been synthesized.

The runs below came before the macro mapping, with memories over 4,096 bits cut to one row (`SYNTH_MOCK_LARGE_MEMORIES`), and each gives one worst slack over all path groups. They have not been repeated.

| Unit and conditions | Result | Printed by |
|---|---|---|
| `arr_aes_round` at the WC corner, 2,083 ps clock, 60% port budget, up to floorplan | 16,506 cells, worst setup slack +68 ps | `make synth UNIT=arr_aes_round` |
| `arr_sched`, same conditions | 132,589 cells, worst slack +317 ps (register to register +810 ps) | `make synth UNIT=arr_sched` |
| `arr_host`, same conditions | 257,254 cells, worst slack +307 ps | `make synth UNIT=arr_host` |
| `arr_esp`, same conditions | 268,009 cells, worst slack +219 ps | `make synth UNIT=arr_esp` |
| `arr_aes_ghash`, same conditions | 136,769 cells, worst slack −4 ps on an input path (register to register +1,060 ps before repair) | `make synth UNIT=arr_aes_ghash` |
| `arr_hash_core` (one SHA core), same conditions | 33,906 cells, worst slack +213 ps | `make synth UNIT=arr_hash_core UNIT_F=rtl/hash/hash_core.f` |
| `arr_chacha_core` (ChaCha20 ring), same conditions | 41,471 cells, worst slack +184 ps on an input path | `make synth UNIT=arr_chacha_core UNIT_F=rtl/chacha/chacha_syn.f` |
| `arr_chacha_poly_mul` (Poly1305 multiplier), same conditions | 146,187 cells, worst slack +110 ps on an output path | `make synth UNIT=arr_chacha_poly_mul UNIT_F=rtl/chacha/chacha_syn.f` |
| `arr_pka_mul64`, same conditions | 28,601 cells, worst slack +464 ps | `make synth UNIT=arr_pka_mul64 UNIT_F=rtl/pka/mul64.f` |
| `arr_pka_mont` (one Montgomery lane), same conditions | 67,581 cells, worst slack +54 ps on the operand read address leaving the lane (its accumulator RAM is cut to one row, as the flow does for large memories) | `make synth UNIT=arr_pka_mont UNIT_F=rtl/pka/mont.f` |
| `arr_sa_lookup`, same conditions, before its pin query was registered | 117,626 cells, worst slack −1,006.6 ps on the port-to-port pin query path (see Known issues) | `make synth UNIT=arr_sa_lookup` |

### Flop bits of arr_host and arr_esp

`make flops UNIT=<unit>` reads a unit with Yosys, and sums flop bits by the first three levels of instance path (array indices folded, so `[]` stands for every ring or lane). These are bit counts at elaboration, not cells after synthesis, and they include the read registers of our fakeregfile models (about 1,380 bits for each 30-column RAM FIFO). As a rough guide, a flop with its enable mux is two or three ASAP7 cells.

| Unit | Before | Now | What moved |
|---|---|---|---|
| `arr_host` | 23,865 | 18,778 | ring weights, interrupt thresholds and timers, first error indices, completion-queue tails and record counts into 64-word RAMs, the ring state into one `arr_host_ring` per ring |
| `arr_esp` | 263,506 | 166,736 | job records of the lane ingress queues and of the lane, ChaCha and HMAC egress FIFOs and the header fetch's pending jobs into `arr_ram_fifo`, the commit's tail table into a 1,024 x 8 RAM |

In `arr_esp` the largest groups were the HMAC egress job FIFO (43,792 bits, now 4,136), the lane egress job FIFOs (21,908, now 8,260), the lane ingress queue, read-wait and feed FIFOs (21,838, now 8,240 in record FIFOs) and the commit tail table (9,216, now 2,560 for the per-job SA entry). The host's ring pointers, sizes, limits, in-flight counts and timer countdowns stay in flops, because the fetch eligibility check and the timers read every ring in every cycle.

## Known issues

Features not built, targets missed and checks not run:

- Outbound AES-CBC with HMAC is bound by the hash cores, which are 98% busy in the steady part of the `dv/unit/esp` rate run. Target 2 is met with 4% to spare, and the same 32 packets alone give 15.30 Gb/s over the whole unit run because of its first reads and last hashes.
- Outbound AES-CBC is chained in the HMAC framer's AES pass and sent through the lanes' HMAC port, and the lanes' 28 CBC slots per lane that the architecture first planned are deleted. The design review of this change (DR-12 to DR-15) found an entropy stall that held every HMAC-class job, keys left in the chains after zeroize, and an open point on when an `IV_DRBG` job samples the DRBG, all fixed or specified. `arr_esp_hmac_aes` misses 480 MHz when synthesized alone: −682 ps at the end of synthesis and −548 ps after the floorplan repair, from the window head through the 2,048-entry done-bit select and the chain pick to the text RAM's read address, and `tail` to the registered ready bits misses by 457 ps. Registering the read address with the pick and deciding the output a cycle ahead is the planned fix, not done. The HMAC port has no ready now: the AES pass offers a block to a lane only in a cycle in which the ESP engine's own lane-stream valid flop is low, and the lane takes every block offered, so neither side has a port-to-port path. A stream block held by the lane's backpressure also holds the HMAC port off in that cycle. Raising the chains from 24 to 28 left target 2 where it was, because the hash cores bound it. The job-level model still judges an `IV_DRBG` job's DRBG state at submission, while the specification now leaves the outcome free for a job in flight across a DRBG command, and no test reaches that window. AES keys that ride through the lanes' round-stage flops are not cleared by zeroize.
- The HMAC class reaches 27.5 Gb/s from the eighth completion on for NULL and inbound AES-256-CBC with HMAC-SHA-256 (hash cores 98.5% busy in that part), but 23.0 to 23.2 Gb/s over a whole 32-packet run under the memory model, where the first reads and the last packets' hashes weigh in (`dv/unit/esp`). The HMAC egress still writes packets in order, so a long packet among short ones holds their output in the 1,024-beat queue, which has not been measured.
- The public-exponent check's time grows with the one bits of e. With the check at half size on both lanes, RSA-2048 takes 351,102 core cycles for e = 65,537, 362,370 for e = 2^31 − 1 and 379,380 for e = 2^61 − 1 (`rsa_crt_2048_long_public_exponent`, which asserts 400,000 on the core). Target 3 is therefore missed for the longest one-word exponents: at the top level under the target's memory conditions an RSA-2048 private operation takes 401,787 cycles with e = 2^64 − 1 (`top_pka.target3_rsa2048_long_exponent`, a strict expected failure in `make test`), against 371,806 for e = 65,537. The prologue between products is cut from 10 to 5 cycles only for chained products, and the operand memory's clears are not overlapped with the key unwrap. The ECC, RSA-2048 and RSA-4096 long-stage cases at the top level (`make pka-long`) ran before the squaring path and the half-size check, and not since.
- `make synth` fails: `arr_sa` misses inside by 11 ps (a tag RAM's read data through the SECDED decode and the compare to the poison RAM's read address, the lookup's decision loop, not yet changed), and `arr_esp` misses inside by 15 ps (the inbound commit's `done` to `waiting`) and has a −608 ps port-to-port path from the DRBG's random-word valid to the HMAC ingress's ready, which needs the ingress to take a word without looking at its valid in the same cycle. Nine units pass, eight of them from runs before the RAM wrapper's per-bank rows that were not repeated. The flow maps every instance of a module separately, so `arr_dma` and `arr_sa` each take over two hours. `arr_top`'s own logic is not synthesized alone, so there is no full-size cell count of the block (the units sum to about 4.5 million cells at the floorplan, counting both AES lanes).
- `make pnr` fails (see Units for place and route). Only `arr_err` is laid out whole. Eight of the ten other units are represented by blocks whose ports carry combinational paths inside their unit, and those layouts fail the units' port budget by 567 to 1,555 ps, so they say nothing about the unit laid out whole. Every layout that reached the end of routing (those three passes, `arr_dma_rd_align`, `arr_host_rings` and `arr_sched_reorder`) had every net routed, no DRC violation and hold met at both corners. The blocks that pass (`arr_aes_round`, `arr_chacha_step`) are small parts of their lanes. No unit past 40,000 cells has been laid out whole or by all of its blocks, and no layout covers the units' top levels. The layouts and the gate checks ran before the RAM wrapper's per-bank rows and the HMAC port change.
- `gate-reset` passed on every unit's netlist, but the netlists come from several trees, and `gate-test` has not been run at full size (see Units for place and route). Its first run flagged `arr_sa`'s `sa_esp_state_error`, which is payload of the state read response, so the check now takes a flag beside a read response's valid as payload.
- Recovery and removal have been timed only on `arr_drbg` and `arr_host`, at the placement resize step with ideal clocks, where removal passes by 8 ps and 9 ps. They have not been timed after clock tree synthesis, nor on `arr_dma` (its floorplan run shows −10,932 ps of recovery on the unbuffered core reset net, and its placement run was stopped after 40 minutes of global placement) or on any other unit. `syn/slack.tcl` prints setup alone for the `reset_data` group, not hold. `arr_host` misses by 19 ps inside at the placement resize step (fetch `size_meta` to the rings' `shared_delta_slot`), before the flow's post-placement repair, which was not run.
- The sign-off stages that come once every unit runs at the top level are not in CI yet: line and branch coverage and SymbiYosys proofs of the ordering invariants with 4 rings and 8 jobs. `make pnr` runs outside CI and fails, as above.
- Whole ECDSA and ECDH jobs run at the top level only in the long stage (`make pka-long`), because the top-level model runs only a few thousand cycles a CPU-second (about 3,240 idle, after its ports alone were made public), nearly all of it in the Verilator model itself (the per-ring logic of `arr_host_rings`, the AES lanes, Verilator's assertion-control calls and the DMA write sides lead an idle `perf` profile), and the P-256 case `top_spec_pka.ecdsa_and_ecdh_p256` needs 5.55 million cycles, which took 3,966 s. In `make test` whole P-256 jobs run on the PKA's own testbench, and at the top level `top_pka_ecc` reaches the ECC path with jobs that end before the ladder. The P-384 case leaves out the second verify and the key generation, which only the P-256 case runs. The RSA-2048 signature runs twice, in target 3 and in `rsa_2048_and_4096`. `top_spec_pka` draws its RSA keys from the cryptography package's own random source, so they change from run to run.
- No unit can be told to drop a timed-out job. Its slot is freed only when the unit's own done arrives, so a unit that never answers keeps the slot, and the reset of its ring waits, until a soft reset. The halt decision stays in the completion writer, and the error manager mirrors it for software.
- A job whose key or HMAC state read is uncorrectable writes nothing, but it still reads its payload, because that read is issued before the key read. An outbound one keeps the sequence number and counts it took at dispatch, so the SA's numbers have a gap (the SA is poisoned) and its record's `info` is that number.
- An uncorrectable reorder link halts its ring with `RING_LOST`. The jobs behind it keep their slots and stay in the ring's in-flight count, so the ring reset never finishes and only a soft reset recovers the ring. The reorder's 64 list heads and tails are flops without SECDED.
- An SA entry dropped for an uncorrectable word keeps the word until a fill reuses it, so the scrubber counts, reports and repairs it on every pass, `ECC_UNCORRECTABLE` grows by one per pass and `ERR_STATUS` overflows. A job past its lookup that writes the state word sets its valid bit again, and the next pass then poisons the SA once more. An uncorrectable job-table word likewise stays in its slot, and is reported on every pass, until the slot is written again.

Weaknesses found and left:

- Target 1 is met with little to spare, least with IPv6 outer headers (100.49 Gb/s sustained), and a rate timed from the first doorbell, which includes the pipeline fill, stays below 100 Gb/s with IPv6 (98.83 Gb/s, see Requirement targets). The run is bound by the W channel, which carries 47.5 beats per packet (46.5 packet beats, because outputs at random byte offsets add a beat to about half the packets, and one completion beat, because records of 64 rings with one job each per round never share a write). The result also depends on where its window falls in the memory model's ready drops, which are drawn once per cycle from a seeded generator, so a change that moves the start of the window by many thousand cycles can move the result by about a hundred cycles either way. Dropping the outbound header read would shorten the pipeline fill by about one read latency.
- Retirement with every job done fell from 0.856 to 0.723 records per cycle in the scheduler unit test, because the reorder walker now reads each link from its SECDED RAM and ends a batch one cycle after its last take.
- Fills whose SA still has a write-back in the victim buffer, or is evicted by a miss in front of it, are not read ahead, so their record read shows between openings (4 gaps, 288 cycles in all, in 59 fills of the thrash run). An HMAC fill's 120-byte tail read drops and sends again the fill reads already issued behind it (16 extra reads for 8 alternating HMAC and GCM fills). At the top level misses arrive only as fast as descriptors are fetched, so `top_sa_fill` saw at most 6 record reads in flight. While the SA cache misses, its reads and writes beyond 2 each come out of the lanes' bulk share. The second fill context, the MARK stream and the 128-beat SA read buffer have not been synthesized or reviewed.
- `arr_sa_engine.sv` is 767 lines past its port list, above the house limit of about 600 lines of logic.
- The SA cache hands hits to the ESP engine in lookup order, so a fill that is late holds up the ESP jobs of every ring behind it, and those can time out under the SA limit too.
- A victim buffer write-back that reads an uncorrectable beat still writes that beat to the table record, and the SA is poisoned. The scrubber only counts and locates a bad victim buffer word.
- The SA repair poisons any entry whose state word is still readable and valid, clean or dirty, so an uncorrectable tag of a clean entry poisons its SA as well. A damaged tag's repair is dropped when the tag is rewritten first.
- The scrubber reads an SA tag and poison word only in a cycle in which the lookup has no request, so under lookup traffic without a pause that read waits, and with it the job table's scrubbing, which takes turns with it. No bound has been shown.
- A job whose result word fails its check is recorded as uncorrectable but stays counted under its engine's status.
- The inbound commit takes one job of an SA every two cycles. Its tail table is a 1,024 x 8 RAM read when a link arrives and written a cycle later, with a 256 x 10 flop SA entry per job telling a live tail from a stale one, and it picks ready jobs with a 256-wide round-robin arbiter. None of it has been timed.
- Mutant rows m21 (a neighbour-signal swap that closes a combinational loop) and m101 (the reset value of the host core's register response valid, which the register port reads only with an access pending, and none can be pending then) are waived with their reasons in the table. m101 is not proven: `dv/mutants/equiv.py m101 -G NUM_RINGS=4` timed out in eqy's partition step and `--engine induct` left 2 unproven cells. Row m39, waived before, left with its line when the commit's tail table moved into a RAM. Rows m104 and m106 stop the AES pass's intake, and their kill comes from the ESP testbench's hang guard of 40,000 cycles. Row m06 left the table because its line went, when the completion writer stopped carrying a descriptor index, which the host unit now counts itself. Row m88 left the table because its line went: it moved the HMAC AES pass's result-queue limit, which never stopped a block that the pass queue's own room check let through, so that check was removed and the checker now asserts that the result queue never overfills.
- Each ChaCha20-Poly1305 packet's sixth Poly1305 block waits about 15 cycles for its r^5, which is hidden at 1,400 bytes but not measured at other lengths. The ESP unit testbench has no ChaCha20-Poly1305 lane model, so the ChaCha framer pair is exercised only at the top level. The build with `CHACHA_EN=0` keeps the DMA's 256-beat LANE2 read buffer and the ESP engine's ChaCha class queues.
- ECC jobs are long: a P-256 sign job takes 824,182 cycles and a verify 1,570,465 on the PKA unit. A ladder step is about 2,300 cycles, half of it in seven product pairs and half in adder passes, because every product is followed by an adder pass that brings it below p. The specification sets no ECC figure.
- The on-curve check of a computed point is reached in the unit tests only through `EC_TO_AFFINE` with the point at infinity, because a correct core never computes an off-curve point and no test injects a fault into the operand memory during a job.
- `arr_sa_lookup` meets 480 MHz inside by only 76 ps up to floorplan (decision loop from a tag RAM's read data through the SECDED decode and the compare to the next read address). The record-read path of the fill has not been timed.
- Host fetch makes one decision every 5 cycles, so fetch is limited to one burst per 5 cycles (target 1 needs about 0.02 descriptors per cycle). At most one completion-queue write is in flight per ring.
- After a read bus error the DMA still issues up to 2 bursts that were already queued for that command, and their data is returned poisoned. The DMA watchdog answers one burst per limit, so a memory that never answers one AXI ID times out that stream's bursts one limit apart, and a soft reset waits for every owed response. A timeout on the descriptor, completion, message or SA streams is reported as the bus error those paths produce.
- Each outbound job reads its first 64 bytes on the HDR stream, which costs 2 read beats and a read latency per packet. Only one GCM packet can be open in a lane at a time.
- A reset in the middle of a PKA job leaves key material in the operand RAM until the next job's opening clear, and a reset during a key unwrap leaves the partly unwrapped record in the unwrap server's RAM until a later unwrap overwrites it. The HMAC key XOR pad bytes of an `sa_add` stay in one hash context's block buffer until that context's next job, and zeroize does not clear it. No port reads either.
- The key unwrap runs one AES block at a time on the key store's core, so an RSA-2048 private job spends about 18,000 cycles in it, and SA fills take about twice as long while it runs. Only blobs of 3 to 512 words are taken.
- The random-word buffers withdraw a buffered word without a handshake when the DRBG fails, or when it stops offering fault words. An entropy source slower than one sample per 4,095 cycles makes `IV_DRBG` and random-word PKA jobs fail with fault-check failure during its reseeds, and while the DRBG waits past that bound the good words still in its 16-word buffer are held back. The PKA operand memory is 512 Kbit, four times the plan's figure, because RSA-4096 needs a 16-entry window table of 64-word entries. For an RSA input that is a multiple of p or q, a half result may come out as p or q instead of 0; the result and the check still come out right (`rsa_crt_multiple_of_prime`, RSA-1024 only).
- Unit models are still built with every signal public, because their testbenches read RAMs and internal signals by name, so their logic runs twice a cycle in Verilator's input region (about half of the SA unit model's time). The DMA, DRBG, ESP and SA unit testbenches still wake on every clock edge in the tasks that draw from a shared random generator, because sleeping them would change the stimulus.
- Unit and top-level simulations keep the flop array in `arr_ram_1r1w`, so only the common unit testbench runs the macro tiling. The fakeregfile models are our own, and their read-enable and same-row behaviour are assumptions the wrapper relies on.
- The specification leaves open the SA cache's index hash (`top_spec_sa` takes its sets from the SA unit testbench's hash, and its thrash cases fail their fill-count check if that changes), when a tag written by a fill is next read, and the size of the random port's generate requests (the ECDSA nonce check accepts any size, and the runs found 8-block requests). The tests accept what they cannot derive and say so.
- On a soft reset the core's flops clear asynchronously, and the clear to their outputs is not a timed arc. The DMA front end, which stays out of that reset, masks every intake from a flop set a cycle before the clear (`host_core_reset` reaches it a cycle ahead of `core_rst_n`). The other logic on the block reset that reads core outputs (the register port's front end in `arr_host`, `arr_err` and the port slices) has not been analysed for the same cycle.
- A job whose descriptor word is uncorrectable also drops the records of the done jobs ahead of it in the same completion-queue write, as a failed write does, so software that resubmits from the ring's `ERROR` index runs those jobs again (an outbound packet goes out twice, under new sequence numbers).
- The memory model writes data when the W beats arrive, not when the B response is released, so a reordering between AXI IDs never shows in memory, and `top_spec_sa` checks the open-mark order from the port's issue and answer cycles instead.
- The RTL is about 39,300 lines, well above the requirements' guide of 16,000 to 22,000. One shared handshake checker (`arr_handshake_checker`) now carries the valid, payload and reset rules that most units' checkers repeated, which saved only about 50 lines, because each binding costs about as many lines as the assertions it replaced.
