# Arrowroot-CAE

Arrowroot-CAE is a lookaside IPsec ESP and public-key offload block for a 100G SmartNIC, written in SystemVerilog for one 480 MHz clock on ASAP7. Driver software posts 64-byte descriptors on up to 64 rings in host memory and rings a doorbell. The block fetches them over its AXI4 manager port, runs each job and writes one 16-byte completion record per job back to the ring's completion queue, in submission order. This build runs AES-GCM, ChaCha20-Poly1305 and NULL with HMAC ESP in both directions with inbound anti-replay, the SA commands, `drbg` jobs and `pk_rsa` jobs from descriptor to completion record, and the PKA also runs ECDSA and ECDH on P-256 and P-384. `sa_add` also accepts AES-CBC and AES-CTR SAs with HMAC, but jobs on them are refused (see Known issues).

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
make -j4 lint elab models
make test mutants
```

These are the CI commands, and `.ci/run` runs them on a fresh machine in a virtual environment. `lint` runs Verilator `-Wall` and slang on the default build and on the build with `PKA_EN=0 CHACHA_EN=0`. `elab` reads the design into Yosys and checks for latches, loops and undriven nets (checker modules are left out, because the Yosys reader does not take concurrent assertions). `models` builds the two shipped top-level models (`top`, and `top_reduced` with `PKA_EN=0 CHACHA_EN=0`) with only their ports public, because the stock runner makes every signal public and that slows the model down. `test` runs every unit test and every top-level test from random initial state with assertions on, with one pytest worker per core. The reduced build runs every top-level case except the target 3 and target 4 measurements and the two eviction soaks, which exercise nothing the build parameters change. There every `pk_*` job must complete with malformed descriptor. `mutants` plants each deliberate one-line fault of `dv/mutants/mutants.tsv` in its own copy of the tree and fails unless every one is caught by its test, proved equivalent or waived with a reason (see `dv/mutants/README.md`). Set `ARR_LONG=1` for the longer runs (RSA-2048 and RSA-4096 in the PKA unit and at the top level, the SA fill rate, the ESP engine with real lanes).

A model is built once and then reused until its sources, parameters or build settings change. `dv/common/sim.py` keeps a hash of them in `model.sha256` in the model's build folder and builds under a file lock, so the pytest workers that need the same model wait for one build. C++ is compiled through ccache when it is installed (`.ci/run` installs it), with the cache in `build/ccache`.

These targets run outside CI:

| Command | What it does |
|---|---|
| `make model` | builds and runs the Murphi protocol models with rumur |
| `make synth UNIT=arr_aes_round` | one unit through the OpenROAD flow on ASAP7 up to floorplan timing (`FLOW_HOME` must point to the flow, `UNIT_F` names the file list) |
| `make flops UNIT=arr_host` | flop bits of one unit by instance group, read with Yosys |
| `make perf` | the target 1, target 3 and target 4 measurements alone, with each figure printed (they also run in `make test`) |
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
- NULL encryption with HMAC-SHA1-96, HMAC-SHA-256-128, HMAC-SHA-384-192 and HMAC-SHA-512-256 in both directions, on an ESP dispatch class and DMA stream (LANE3) of its own, with up to 16 packets hashing at once on the hash cluster
- inbound anti-replay with the 1,024-packet window kept in the SA entry, the dispatch pre-check with RFC 4303 Appendix A high-word inference, and the per-SA commit in dispatch order, which judges every inbound result again and moves the window only for authenticated packets
- a 1,024-entry SA cache over the 65,536-record host table with misses, hits under misses, evictions with write-back through a victim buffer, SECDED on every word, `sa_add` with AES Key Wrap unwrap and AES-SIV sealing, `sa_delete`, `sa_flush`, zeroize, and SAs marked open in host memory and poisoned on a later fill, so no sequence number is reused after a reset
- SA records for AES-CBC, AES-CTR and NULL encryption with HMAC-SHA1-96, HMAC-SHA-256-128, HMAC-SHA-384-192 or HMAC-SHA-512-256: `sa_add` unwraps the longer key material, has the hash cluster compute the HMAC inner and outer states, and seals the AES field and the states; a fill opens them into the SA's own SECDED state RAM, read by the ESP engine on the auth port
- an error manager with per-status completion counts, bit-error injection into the job table, the SA state, parameters, keys, HMAC states, tags, poison bitmap and replay windows and the victim buffer, SECDED scrubbing of those memories with the memory of the last uncorrectable word in `ECC_LAST`, and error flags on the SA state and key ports that fail the job that read a bad entry or key
- a DMA response watchdog with a programmable limit, which answers a read or write burst that got no response in time with error responses, completes its job once with timeout in ring order, drops the late response and leaves the other jobs and rings running
- engine watchdogs in the scheduler's job table with a limit per class (SA lookups and commands, ESP lanes from the SA hit on, PKA, DRBG, and the hash cluster once it is connected), which complete an overdue job once with timeout in ring order, drop the engine's late done and keep the slot until then, and report the engine, ring and job to the first-error capture, as DMA timeouts and fault-check failures now also do
- ring halts (a failed completion write or an uncorrectable descriptor word) shown per ring with their cause in the error manager until the ring's reset, and timed-out jobs kept in their ring's in-flight count until their engine lets go, so a ring reset waits for them
- `pk_rsa` jobs on the PKA from 1,024 to 4,096 bits (public operation, and private by CRT with the public-exponent check), private key records unwrapped with AES Key Wrap with Padding on the key store's AES core while SA fills take turns with it, on their own scheduler class and DMA stream, and refused as malformed in the build with `PKA_EN=0`
- ECDSA sign and verify and ECDH key generation and shared secret on P-256 and P-384 in the PKA, with a Montgomery ladder whose sequence does not depend on the scalar, scalar blinding and ECDSA nonces from the DRBG's random words, on-curve checks of every input and result, and the products of the point formulas paired on the two Montgomery lanes (shown by the PKA's own testbench, and at the top level by jobs that end before the ladder in `make test` and by whole jobs in the long stage, see Known issues)
- a CTR_DRBG (AES-256 with the derivation function) behind the entropy port, with repetition-count and adaptive-proportion health tests, start-up samples, programmable cutoffs and reseed interval, and `drbg` jobs of 1 to 65,536 bytes
- the hash cluster (eight SHA-1/256/384/512 cores, 32 contexts, HMAC with truncation and constant-time compare, abort of a failed job, state contexts for `sa_add` on a second requester port), connected in `arr_top` to the SA engine's HMAC state requester and to the ESP engine's HMAC class

## Measured results

The throughput runs use a memory model with 200-cycle read latency and 10% ready drops on AR, AW and W.

| Figure | Result | Measured by |
|---|---|---|
| Target 1 at the top level (outbound AES-256-GCM tunnel, 1,400 bytes, 64 rings), IPv4 outer header | 100.13 Gb/s (54,978 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Same with IPv6 outer headers | 99.26 Gb/s (55,458 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Same IPv4 packets on one ring fed alone | 101.00 Gb/s (54,503 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Target 1 run, W-ready cycles that carry a beat (over the probe's window, which includes the pipeline fill and about 250 cycles of polling after the last record) | 98.1% (48,600 beats, 958 ready cycles without one) | `ARR_PROBE=1 make perf` |
| Target 4 at the top level (inbound AES-256-GCM tunnel, 1,400 bytes, 64 rings, 4 bus errors in 2,048 jobs, 1% forgeries) | 103.5 Gb/s of inner payload (107.6 Gb/s counting ESP packets), every record equal to the model's | `make test` (`top_target4.target4_inbound_gcm`), `make perf` |
| ESP engine with lane model, 1,400-byte outbound tunnel packets | 46.6 cycles per packet (115.5 Gb/s) | `make test` (`dv/unit/esp`) |
| Same with 10% backpressure on each DMA stream | 49.4 cycles per packet (108.8 Gb/s) | `make test` (`dv/unit/esp`) |
| ESP engine with lane model, 1,400-byte inbound tunnel packets with ESN and anti-replay, every one through the pre-check and the commit | 45.6 cycles per packet (117.9 Gb/s) | `make test` (`dv/unit/esp`, `replay_tests.inbound_throughput`) |
| Same with 10% backpressure on each DMA stream | 48.4 cycles per packet (111.1 Gb/s) | `make test` (`dv/unit/esp`, `replay_tests.inbound_throughput`) |
| AES lane, back-to-back 1,400-byte AES-256-GCM packets | 1.0000 block per cycle (91 cycles per packet) | `make test` (`dv/unit/aes`) |
| AES lane, CBC decrypt packets back to back on the block stream | 1.0000 block per cycle (343 blocks in 343 cycles) | `make test` (`dv/unit/aes`, `cbc_decrypt_stream`) |
| AES lane, one CBC encrypt packet in a slot (1,504 bytes), each output beat read when announced / only whole 4-beat reads | 29.00 / 29.35 cycles per block | `make test` (`dv/unit/aes`, `cbc_rate_one_packet`) |
| AES lane, 28 CBC encrypt slots open with 1,504-byte packets, nothing else on the lane | 0.9225 blocks per cycle (2,632 blocks in 2,853 cycles, ceiling 28/29) | `make test` (`dv/unit/aes`, `cbc_rate_28_open`) |
| SHA-256 blocks per cycle, eight cores, every context with data waiting | 0.1230 (cores 98.5% busy, one idle cycle per block) | `make test` (`dv/unit/hash`, `core_switch_and_throughput`) |
| ESP engine with the hash cluster, 32 outbound 1,400-byte NULL HMAC-SHA-256 tunnel packets on one SA, 20-cycle reads without ready drops | 22.99 Gb/s (7,483 cycles), hash cores 82.1% busy | `make test` (`dv/unit/esp`, `esp_hmac_tests.null_rate`) |
| Same, inbound | 23.24 Gb/s (7,402 cycles), hash cores 83.0% busy | `make test` (`dv/unit/esp`, `esp_hmac_tests.null_rate`) |
| Same with 200-cycle reads and 10% ready drops on every DMA stream, outbound / inbound | 22.02 Gb/s (7,812 cycles, cores 78.6% busy) / 22.04 Gb/s (7,804 cycles, cores 78.7% busy) | `make test` (`dv/unit/esp`, `esp_hmac_tests.null_rate_memory_model`) |
| HMAC inner and outer states of one `sa_add` on the hash cluster's SA port, idle cluster | 101 cycles for HMAC-SHA-256, 117 for HMAC-SHA1, 137 for HMAC-SHA-384 and HMAC-SHA-512 | `make test` (`dv/unit/hash/test_hash.py::test_hash_sa`, `sa_add_states_idle_cluster`) |
| SA key engine, request to result, HMAC SAs, with a model of the cluster's SA port answering in 5 to 120 cycles | `sa_add` 964 to 1,027 cycles (HMAC-SHA1-96), 1,025 to 1,112 (HMAC-SHA-256-128), 1,392 to 1,450 (HMAC-SHA-384-192), 1,592 to 1,638 (HMAC-SHA-512-256); fill 222 to 226 cycles with SHA-1 or SHA-256 states, 350 to 354 with SHA-384 or SHA-512 states | `make test` (`dv/unit/sa/test_sa.py::test_sa_hmac`, `sa_add_every_hmac_pair`) |
| ChaCha20-Poly1305 lane alone, back-to-back outbound 1,400-byte packets (requirement 512) | 608.7 bits per 10 cycles (20 packets in 3,680 cycles) | `make test` (`dv/unit/chacha`, `throughput_1400`) |
| ChaCha20-Poly1305 at the top level, outbound tunnel, 1,400 bytes, four rings (requirement 512) | 587.7 bits per 10 cycles (128 packets in 24,395 cycles, 28.2 Gb/s) | `make test` (`dv/tb/test_top.py::test_top[top-top_chacha.chacha_outbound_rate]`) |
| PKA Montgomery product at 2,048 bits (33 words, both lanes) | 1,112 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_datapath`, `montgomery_random`) |
| PKA core, RSA-1024 CRT with its check | 100,022 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_1024`) |
| PKA core, RSA-2048 CRT with its check | 420,470 cycles | `ARR_LONG=1 make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_2048_cycles`) |
| PKA core, RSA-4096 CRT with its check | 2,948,342 cycles | `ARR_LONG=1 make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_4096`) |
| Target 3 at the top level, RSA-2048 CRT private with its check, doorbell write to completion record (200-cycle reads, 10% ready drops) | 442,197 cycles (target 400,000) | `make test`, `make perf` (`dv/tb/test_top.py::test_top[top-top_pka.target3_rsa2048]`, strict expected failure) |
| PKA unit, RSA-1024 private job from job port to completion, random backpressure | 102,369 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_jobs`) |
| PKA core, P-256 complete point addition / doubling | 1,233 / 1,078 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_ecc_routines`, `point_add_and_double`) |
| PKA core, P-256 inversion mod p / mod n (Fermat) | 34,860 / 37,238 cycles | `make test` (`test_pka_ecc_routines`, `inversions`) |
| PKA core, P-256 Montgomery ladder over 320 scalar bits | 747,050 cycles | `make test` (`test_pka_ecc_routines`, `ladder_and_affine`) |
| PKA unit, P-256 jobs from job port to completion: ECDSA sign / verify / ECDH key generation / shared secret | 826,288 / 1,572,724 / 788,154 / 792,631 cycles (the shared secret with the random port held for its first 5,000 cycles) | `make test` (`dv/unit/pka/test_pka.py::test_pka_ecc_jobs`) |
| PKA core, P-384 Montgomery ladder over 448 scalar bits | 1,369,316 cycles | `ARR_LONG=1 make test` (`test_pka_ecc_routines`, `p384_ladder`) |
| PKA unit, P-384 jobs: ECDSA sign / verify / ECDH shared secret | 1,536,685 / 2,905,216 / 1,458,127 cycles | `ARR_LONG=1 make test` (`test_pka_ecc_jobs[ecc_p384_jobs]`) |
| DRBG random-word port, one consumer taking every word | above 0.5 bytes per cycle (the unit test's bound; CBC IVs at the target 2 rate need about 0.08) | `make test` (`dv/unit/drbg`, `random_port_rate`) |
| DMA read, LANE0 and LANE1, flat 32 KB commands, 0% and 10% drops | 0.997 beats per cycle | `make test` (`dv/unit/dma`) |
| DMA read, 1,400-byte 3-segment SG, 0% / 10% drops | 0.905 / 0.899 beats per cycle | `make test` (`dv/unit/dma`) |
| DMA write, 0% / 10% drops | 0.993 / 0.893 beats per cycle | `make test` (`dv/unit/dma`) |
| DMA write, W-ready cycles that carry a beat | 99.3% | `make test` (`dv/unit/dma`) |
| Descriptor fetch | 0.50 descriptors per cycle | `make test` (`dv/unit/host`) |
| Fetch fairness, weights 1 to 8 over 8 rounds | exact | `make test` (`dv/unit/host`) |
| Scheduler intake | 2.00 cycles per descriptor | `make test` (`dv/unit/sched`) |
| Retirement, all jobs done, 64 rings x 4 jobs | 0.856 records per cycle | `make test` (`dv/unit/sched`) |
| Retirement, 4-ring build, 2 rings x 4 jobs | 0.471 records per cycle | `make test` (`dv/unit/sched`) |
| SA fills, 24 AES-GCM SAs thrashing 4 sets, 200-cycle read latency | 2.13 million fills per second at 480 MHz (55 fills in 12,366 cycles, key engine busy 66.9%, 150.3 cycles per opening) | `ARR_LONG=1 make test` (`dv/unit/sa`, `thrash_fill_rate`) |
| SA record reads of 8 queued misses, 200-cycle read latency | all 8 issued within 200 cycles of the first | `make test` (`dv/unit/sa`, `fill_reads_overlap`) |
| Job flow protocol model | 2,468,178 states, no error | `make model` |
| Inbound commit pipeline model | 9,732,412 states, no error | `make model` |

The target 1 figures were printed by `dv/tb/test_perf.py` (the test `make test` and `make perf` run) on the final tree. The target 4 figure was printed on the top-level model of the anti-replay merge, before the error manager, the DRBG and the CI build changes joined it, and `make test` on the final tree checks the same threshold.

## Requirement targets

| Target | Requirement | Status |
|---|---|---|
| 1 | AES-256-GCM tunnel encapsulation of 1,400-byte packets over 64 rings at 100 Gb/s or more | met by 0.13%: 100.13 Gb/s with IPv4 outer headers (54,978 cycles for 1,024 packets), 99.26 Gb/s with IPv6 (`make test`, `dv/tb/test_perf.py`), see Known issues |
| 2 | AES-256-CBC with HMAC-SHA-256 at 25 Gb/s or more | not measured: the ESP engine's HMAC class runs NULL only, so the target 2 test (`make test`, `dv/tb/test_perf.py::test_perf_target2`) is a strict expected failure. NULL with HMAC-SHA-256 gives 22.02 Gb/s outbound and 22.04 Gb/s inbound in `dv/unit/esp` with 200-cycle reads and 10% ready drops (32 packets on one SA, not measured at the top level over 64 rings) |
| 3 | RSA-2048 CRT private operation with its check in at most 400,000 cycles | missed: 442,197 cycles at the top level from doorbell to completion record (`make test`, `top_pka.target3_rsa2048`, a strict expected failure), of which the PKA core takes 420,470 (`ARR_LONG=1`, `rsa_crt_2048_target`, also a strict expected failure) |
| 4 | inbound GCM at 95 Gb/s or more with injected bus errors and ICV failures | met: 103.5 Gb/s at the top level, every job completed once with the model's status (`make test`, `top_target4.target4_inbound_gcm`) |

## Units for place and route

Place and route runs unit by unit from `syn/config.mk` and `syn/constraint.sdc`. Units too large to route whole are placed and routed as their repeated blocks. Place and route has not been run in this build.

| Unit | Placed and routed as |
|---|---|
| `arr_host` | whole unit |
| `arr_sched` | whole unit |
| `arr_dma` | whole unit |
| `arr_esp` | whole unit |
| `arr_err` | whole unit |
| `arr_drbg` | whole unit |
| `arr_sa` | SA cache bank (the unit is not yet split into bank modules) |
| `arr_aes_lane` | AES round pair (`arr_aes_round`) and GHASH multiplier (`arr_aes_ghash_mul`) |
| `arr_hash` | SHA core (`arr_hash_core`) |
| `arr_chacha_lane` | ChaCha20 ring (`arr_chacha_core`) and Poly1305 multiplier (`arr_chacha_poly_mul`) |
| `arr_pka` | 64x64 multiplier (`arr_pka_mul64`) and Montgomery lane (`arr_pka_mont`) |

## Synthesis and timing

`make synth UNIT=<unit>` takes one unit through the OpenROAD flow on ASAP7 and stops after the floorplan step's timing repair (`2_1_floorplan`). It then prints the worst setup slack at the slow corner (WC) from `syn/slack.tcl`, split into internal paths (`core_clock`, register to register and through the macros), paths from input ports, paths to output ports, and port-to-port paths. The clock is 480 MHz (2,083 ps). Every data port has a maximum input or output delay of 60% of the period and a minimum of 0, because units drive their outputs from flops. A unit whose combinational path runs from an input port to an output port therefore cannot meet this budget alone, and such a path is judged at the level that contains both ends. Only data pins are timed before placement, because resets are not yet buffered.

### RAM macros

Every `arr_ram_1r1w` instance over 4,096 bits is built from the ASAP7 fakeregfile macros (`ADDITIONAL_LEFS` and `ADDITIONAL_LIBS` in `syn/config.mk`), tiled by depth and width inside the wrapper. The tiling and the macro chosen for each memory are given in the architecture document (Memories). The tiling is selected by the `SYNTHESIS` define, which the flow sets. Simulation keeps the flop array, because the scheduler, SA and PKA testbenches inject errors and check clearing through the wrapper's `memory` array. So the unit and top-level tests do not run the macros. `dv/unit/common` (`test_ram_wrapper`) drives `arr_ram_1r1w_tiled` with our own macro models in `rtl/common/macros`, in three shapes (one per macro), against a dictionary, including reads of the row being written and read data held between reads. Before the define was added, `dv/tb/test_top.py -k "top_esp or top_drbg"` passed in both builds (24 cases) with every large memory on the macro models. The flow no longer cuts large memories to one row, so RAM address decode and the bank read muxes are timed. Flop FIFOs (`arr_fifo`) hold their entries in a packed array, which the flow builds from flops at any size.

### Results

| Unit | Cells | Worst internal path | Worst port path | Printed by |
|---|---|---|---|---|
| `arr_drbg`, at the end of synthesis | 67,074, no memory over 4,096 bits | −440 ps, `arr_aes_iter` round (`key_size_q` to `block_out`) | −774 ps, port to port (`host_drbg_zeroize` to `entropy_ready`) | `make synth UNIT=arr_drbg FLOW_TARGET=slack SLACK_STAGE=1_synth` |
| `arr_drbg` before the write-beat slice, at the end of synthesis | 65,222 | −469 ps, `arr_aes_iter` round (`decrypt_q` to `block_out`) | −892 ps, port to port (`host_drbg_zeroize` to `drbg_dma_wr_data_valid`), 320 failing endpoints | same command, run before the change |
| `arr_err`, after the floorplan repair | 4,881, no memory over 4,096 bits | +1,302 ps | +178 ps on an input (`sched_err_scrub_ready`), +694 ps on an output | `make synth UNIT=arr_err` |
| `arr_dma` | not finished | | | `make synth UNIT=arr_dma` was stopped by a 40-minute time-out in the ABC mapping step, after 32 modules |
| `arr_sa_lookup` with the registered pin query, the cipher in the tag words, tag and poison scrubbing, and the decision that does not wait for the poison bit, after the floorplan repair | 122,584 (24 fakeregfile macros) | +76 ps, the decision loop (tag RAM `rdata_out` to the poison RAM's `raddr_in`) | −588 ps to the output `req_ready`, −559 ps port to port (`stop` to `req_ready`) | `make synth UNIT=arr_sa_lookup` (about 70 minutes on a machine with a load average of 15 to 60) |

The port groups overlap, so a port-to-port path is reported as the worst input path and the worst output path as well. A port-to-port path cannot meet the 60% budgets at both ends, so in `arr_drbg` the zeroize input must be registered, or the outputs it reaches (`entropy_ready` among them) must come from flops. The internal figure is the real failure. The iterative AES core (`arr_aes_iter`, shared with the SA key engine) does a whole round in one cycle and misses by about 450 ps at the slow corner before any repair. The floorplan step's repair of the fixed `arr_drbg` was stopped before it finished, so no figure after repair is given.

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

### What makes arr_host and arr_esp large

`make flops UNIT=<unit>` reads a unit with Yosys, and sums flop bits by the first three levels of instance path (array indices folded, so `[]` stands for every ring or lane). Memories in the RAM wrappers are not counted. These are bit counts at elaboration, not cells after synthesis. As a rough guide, a flop with its enable mux is two or three ASAP7 cells.

| Unit | Group | Flop bits |
|---|---|---|
| `arr_host` | whole unit | 36,876 |
| `arr_host` | ring state in `arr_host_rings` (64 rings), of which: | 28,391 |
| | interrupt address `irq_addr` | 4,096 |
| | SQ and CQ base addresses `base`, `cq_base` | 7,424 |
| | interrupt timer and elapsed count `irq_timer`, `irq_elapsed` | 4,096 |
| | interrupt data `irq_data` | 2,048 |
| | six 16-bit ring indices | 6,144 |
| `arr_host` | fetch descriptor and metadata FIFOs | 4,528 |
| `arr_esp` | whole unit | 109,833 |
| `arr_esp` | egress job FIFO, 8 jobs x 1,164 bits per lane | 18,644 |
| `arr_esp` | ingress read-wait FIFO, 4 jobs x 1,160 bits per lane | 9,294 |
| `arr_esp` | commit tail job per SA entry (1,024 x 8) | 8,192 |
| `arr_esp` | header fetch pending FIFO, 16 x 350 | 5,600 |
| `arr_esp` | ingress lane slice, feed and queue FIFOs | 13,978 |
| `arr_esp` | dispatch history window | 4,096 |
| `arr_esp` | egress transport fixup | 4,054 |

In `arr_host`, the interrupt address and data and the two base addresses (13,568 bits) are read for one ring at a time, by the fetch for the ring it has picked, by the interrupt message for one ring and by register reads. They would fit four columns of `fakeregfile_64x64`. They were not moved, because today those three readers see the values in the same cycle, and a RAM needs a read arbiter and an extra cycle in each of them. The timer and elapsed count are compared for every ring in every cycle and must stay in flops unless the timer becomes one shared counter with a deadline per ring.

In `arr_esp`, the egress job FIFO and the read-wait FIFO carry the whole 1,160-bit job and header template of every job and are read one job at a time. They are the natural candidates for `arr_ram_fifo`, which would put each on 26 columns of `fakeregfile_32x46`. They were not moved, because `arr_ram_fifo` has no input ready (the writer must hold a credit) and its registered head adds a cycle, so both the ingress queue logic and the egress pop logic would change.

## Known issues

Features not built or not connected:

- Target 3 is missed after two attempts: 442,197 cycles at the top level. The RSA-2048 CRT operation with its check takes 420,470 cycles on the PKA core (443,400 before the lane's narrow mode, which takes the top column off the multipliers). The two 1,024-bit halves take 1,299 Montgomery products each at 17 rows of 17 cycles plus a 10-cycle prologue (about 388,400 cycles, both halves at once), the check about 22,800 and the rest about 9,300. Squarings still use the full product path, and a squaring path that skips the repeated a_i a_j products is the remaining fix. The other 21,700 cycles at the top level are mostly the key record's unwrap (1,080 serial AES blocks of about 17 cycles) and the two clears of the operand memory.
- AES-CBC and AES-CTR with HMAC do not run. `sa_add` accepts every HMAC pair of the interface specification, the hash cluster computes the SA's HMAC states through `arr_sa_hmac`, and a fill installs the AES key and the states, which the auth port serves to the ESP engine. The engine's HMAC class runs NULL and refuses AES-CTR and AES-CBC jobs with malformed descriptor. CTR needs a keystream from an AES lane's block port, which has no plain counter mode outside a GCM packet, and CBC needs the framer to drive the lanes' CBC slots, whose ports are tied off in `arr_top`. For the same reason five of the six `top_spec_hmac` cases (`outbound_every_pair`, `inbound_every_pair`, `cbc_lengths_and_scatter_gather`, `icv_error_in_each_byte`, `hmac_beside_gcm`) are strict expected failures in `dv/tb/test_top.py`, and `top_hmac.sa_add_algorithm_pairs` expects malformed descriptor for its jobs on CTR and CBC SAs. `sa_add_rules` passes.
- The HMAC egress writes packets in order, so while the oldest packet's hash finishes the output of the later ones waits in a 1,024-beat queue in `arr_esp_hmac`. Writing each packet's final burst separately when its ICV returns would let the egress go on. A packet whose HMAC states fail their SECDED check completes with uncorrectable memory error, but its output bytes are still written, against the specification's rule that such a job writes nothing.
- The HMAC key XOR pad bytes of an `sa_add` stay in one hash context's block buffer until that context's next job overwrites them, and zeroize does not clear the buffer. No port reads it.
- A CBC slot yields a 64-byte hash block about every 117 cycles when its output window is read in whole 4-beat bursts, not every 112 cycles as the target 2 budget in the architecture assumes (a 29-cycle slot loop, and 3 cycles per window waiting for the first read). Target 2 is not measured yet, so its effect is unknown.
- The DRBG's random words reach a buffer for the PKA and one for CBC IVs, but the CBC IV path is not built, so CBC IVs cannot come from the DRBG.
- The reorder lists in `arr_sched_reorder` are flops without SECDED, so injection memory 8 stays armed. The SA parameters are not reached by injection from the top-level tests.
- No unit can be told to drop a timed-out job. Its slot is freed only when the unit's own done arrives, so a unit that never answers keeps the slot, and the reset of its ring waits, until a soft reset.
- The halt decision stays in the completion writer, which must act on the ring's very next batch. The error manager mirrors it for software and does not stop or reset rings itself.
- The SA cache hands hits to the ESP engine in lookup order, so a fill that is late holds up the ESP jobs of every ring behind it, and those can time out under the SA limit too. The top-level SA test therefore posts the other ring's jobs only after the timeout.
- The sign-off stages that come once every unit runs at the top level are not in CI yet: line and branch coverage, SymbiYosys proofs of the ordering invariants with 4 rings and 8 jobs, and place and route (`make pnr`).

Weaknesses found and left:

- `ECC_CORRECTED` counts corrected words, while the interface specification counts corrected errors, so two single-bit errors in different chunks of one SA word count once. The specification test `top_spec_status.injection_rules` fails on this and is a strict expected failure.
- Target 1 is met with 72 cycles to spare (54,978 cycles, where 100 Gb/s allows 55,050), so a change that costs a beat in every 700 packet beats loses it again. The run is bound by the W channel, which carries 47.5 beats per packet: 46.5 packet beats (the test places outputs at random byte offsets, which adds a beat to about half the packets) and one completion beat, because records of 64 rings with one job each per round never share a write (1,024 records in 1,024 writes). In the memory model's write log of that run the first packet beat leaves 767 cycles after the first doorbell, behind the descriptor, header and payload reads of 200 cycles each, the last record follows the last packet beat by 30 cycles, and in between W misses a beat only when the memory drops its ready. Until the CQ stream was allowed 8 writes in flight it had 2, its writes waited behind the lane bursts in the W order, and records fell behind the jobs, so 296 cycles of queued records were left after the last packet beat (99.89 Gb/s, 55,109 cycles). Dropping the outbound header read would shorten the pipeline fill by about one read latency.
- The target 1 result depends on where its window falls in the memory model's ready drops, which are drawn once per cycle from a seeded generator. The 88 cycles that the run lost when the SA read-ahead joined (55,021 cycles before, 55,109 after) came from there and not from the design. The read-ahead shortened the warm-up by about 29,700 cycles, so the window met 5,560 W-ready drops instead of 5,476 (recomputed from the generator), while the beats, the fill (766 and 767 cycles) and the queued records at the end (60 in both) stayed the same. So a change that moves the start of the window by many thousand cycles can move the result by about a hundred cycles either way.
- A job whose key read is uncorrectable still writes an output buffer of the job's length, computed from a zero key over zero text, before it completes with uncorrectable memory error. An outbound job of that kind has already taken its sequence number and byte count at dispatch, so the SA's numbers have a gap (the SA is poisoned anyway).
- A victim buffer write-back that reads an uncorrectable beat still writes that beat to the table record, and the SA is poisoned. The scrubber only counts and locates a bad victim buffer word, and the top-level test does not force the scrubber to find one before a write-back reads it.
- The SA repair poisons any entry whose state word is still readable and valid, clean or dirty, so an uncorrectable tag of a clean entry poisons its SA as well (the brief of the scrubber asks only for dirty ones). An uncorrectable state, parameter or key word found by the scrubber in an entry that is refilled before the SA engine repairs it poisons the new SA. A damaged tag's repair is dropped when the tag is rewritten first.
- The scrubber reads an SA tag and poison word only in a cycle in which the lookup has no request, so under lookup traffic without a pause (a request waiting on every cycle, or one stalled in the decision stage) that read waits, and with it the SA cache's scrub port and the job table's scrubbing, which takes turns with it. At the target 1 rate the lookup sees one request about every 54 cycles. The unit test `scrub_under_traffic` took 469 requests during 200 jobs, and no bound has been shown.
- An uncorrectable job-table word stays in its slot until the slot is written again, so the scrubber reports it on every pass until then. A job whose result word later fails its check is recorded as uncorrectable but stays counted under its engine's status.
- The inbound commit takes one job of an SA every two cycles, because the state pipeline never issues one SA entry in consecutive cycles. Commits of different SAs go one per cycle.
- The commit's job table keeps one tail per SA entry in flops (1,024 x 9 bits) and picks ready jobs with a 256-wide round-robin arbiter, and neither has been timed. A fill's window beats wait whenever the ESP writes the window in the same cycle, and no bound on that wait has been shown.
- Mutant row m39 (a stray write to the successor field of an SA's current tail, which is never read before a real link overwrites it) is waived on that argument. Its eqy run did not finish in 15 minutes.
- Each ChaCha20-Poly1305 packet's sixth Poly1305 block waits about 15 cycles for its r^5, which is hidden at 1,400 bytes but not measured at other lengths.
- The ESP unit testbench has no ChaCha20-Poly1305 lane model, so the ChaCha framer pair, the class queues under ChaCha load and the shared key port are exercised only by the top-level tests (`top_chacha`).
- The build with `CHACHA_EN=0` keeps the DMA's 256-beat LANE2 read buffer and the ESP engine's ChaCha class queues, which stay empty.
- ECC jobs are still long. A P-256 sign job takes 826,288 cycles (1.7 ms at 480 MHz) and a verify 1,572,724 (`make test`, `dv/unit/pka/test_pka.py::test_pka_ecc_jobs`), down from 1,380,012 and 2,679,817 when every product ran on lane 0 and every adder operation read one word a cycle. A ladder step is now 2,311 cycles, about half of it in seven product pairs and half in adder passes. A pair takes about 92 cycles, because the lane's 14-cycle minimum row (the quotient loop through two multiplier latencies) is far longer than the five columns of a P-256 row, and every product is still followed by an adder pass that brings it below p, since the adder's modular operations need reduced inputs. Interleaving two products on one lane, and an adder that takes one lazily reduced input, are the next steps. The specification sets no ECC figure.
- The on-curve check of a computed point is reached in the unit tests only through `EC_TO_AFFINE` with the point at infinity, because a correct core never computes an off-curve point and no test injects a fault into the operand memory during a job.
- Each P-256 ECC job test simulates 0.8 to 1.6 million cycles (3.5 to 7 minutes each with six workers while the shared machine ran at a load of about 50), and they run as separate pytest cases so that they spread over the workers.
- SIV openings do not yet follow one another without idle cycles. The engine keeps one fill's record at a time, so the next fill's eviction, restore and record checks run after the previous opening instead of during it, and a fill whose SA is still in the victim buffer, or is evicted by a miss in front of it, is not read ahead. In the thrash test the key engine is busy 66.9% of the time (150.3 cycles per opening, 225 cycles per fill), and the cache refills 2.13 million SAs a second rather than the few million the plan assumes.
- Every fill reads 472 bytes of its table record (15 beats), the length an HMAC SA needs, because the engine learns the SA's algorithms from the record itself. An AES-GCM fill therefore reads 4 beats it does not use and waits for them before its key request. In the thrash test this costs about 4 cycles per fill (12,366 cycles for 55 fills, against 12,134 when fills read 344 bytes), while the key engine's time per opening is unchanged.
- `arr_sa.sv` is about 650 lines past its port list, nearly all of it instance connections and port slices, above the house limit of about 600 lines of logic.
- The DMA lets the SA stream have two reads and two writes outstanding (its control-stream cap), so at the top level only two record reads overlap, and a held write-back response leaves room for one more SA write behind it.
- A refilled SA's jobs start only when its open mark is acknowledged, and on the SA stream's one AXI ID that response comes after every earlier write-back response. A miss on an SA whose write-back response is held is restored from the victim buffer and has its keys opened at once, but its jobs still wait for the held response.
- `arr_sa_lookup` meets 480 MHz inside by only 76 ps up to floorplan, before placement and wires. The worst internal path is the decision loop, from a tag RAM's read data through the 26-bit SECDED decode, the SA compare and the choice of action to the next read address, as the logic depth predicted (about 25 gate levels). Its ports fail the 60% budgets only through `req_ready`, which is combinational from that decision (−588 ps from the tag RAM, −559 ps from `stop`). In `arr_sa` it ends in the request slice's flops, so it is judged there, and `arr_sa` has not been synthesized. The pin query, which failed by 1,006.6 ps in the earlier run, now ends in a flop. If placement takes the 76 ps, the tag compare can be done on the raw code with the SECDED check beside it, which takes about six levels off the loop. The record-read path (`arr_sa_fill_reads`, a queue entry mux, the read-ahead checks and a 64-bit table address add in one cycle) has not been timed.
- Host fetch makes one decision at a time and each takes 5 cycles, so fetch is limited to one burst per 5 cycles (0.2 descriptors per cycle when every burst holds one descriptor). Target 1 needs about 0.02.
- At most one completion-queue write is in flight per ring, so a single ring retires at most four records per write round trip. One ring fed alone with the target 1 packets still runs at 101.00 Gb/s.
- After a read bus error the DMA still issues up to 2 bursts that were already queued for that command. Their data is returned poisoned.
- The DMA watchdog answers one burst per limit, so a memory that never answers one AXI ID times out that stream's bursts one at a time, one limit apart, and the stream's cap shrinks by one for each burst whose real response never comes. A soft reset waits for every owed response, so it does not finish while one is lost. A timeout on the descriptor, completion, message or SA streams is reported as the bus error those paths produce. The first-error capture of a timeout names the job but not its ring. `arr_dma_watchdog` has not been timed, nor has the scheduler's 256-way read of its timeout marks in front of the job table's result write.
- Each outbound job reads its first 64 bytes on the HDR stream, which costs 2 extra read beats per packet and a read latency before the job reaches its lane.
- Only one GCM packet can be open in a lane at a time.
- A reset in the middle of a PKA job leaves key material in the operand RAM until the next job's opening clear, and a reset during a key unwrap leaves the partly unwrapped record in the unwrap server's RAM until a later unwrap overwrites it.
- The key unwrap runs one AES block at a time on the key store's core, so an RSA-2048 private job spends about 18,000 cycles in it, and SA fills take about twice as long while it runs. Only blobs of 3 to 512 words are taken (the RFC 5649 single-block case is refused).
- The random-word buffers withdraw a buffered word without a handshake when the DRBG fails or becomes usable again, so a consumer must not assume a word stays offered until it takes it. The PKA operand memory is 512 Kbit, four times the plan's figure, because RSA-4096 needs a 16-entry window table of 64-word entries. For an RSA input that is a multiple of p or q, a half result may come out as p or q instead of 0. The result and the check still come out right, which `rsa_crt_multiple_of_prime` shows for RSA-1024 (`make test`, `dv/unit/pka/test_pka.py::test_pka_rsa`), and the larger sizes were not run with such inputs.
- Unit and top-level simulations keep the flop array in `arr_ram_1r1w`, so they do not exercise the macro tiling that synthesis maps. Only the common unit testbench runs it.
- `arr_ram_1rw` has no macro tiling, because no instance is over 4,096 bits. A larger instance stops at elaboration. The fakeregfile models are our own, and the platform defines no read-enable or same-row behaviour for these macros, so the models' choices (read data held while `ren_in` is low, old word on a same-row read and write) are assumptions the wrapper relies on.
- The whole block has not been synthesized at full size. The unit runs on this shared machine took longer than the session allowed (`arr_dma` alone did not finish its mapping in 40 minutes), so there was no time for it.
- Of the units to be timed in this round, only `arr_drbg` and `arr_err` have been run, and neither has a memory over 4,096 bits. `arr_dma`, `arr_sa`, `arr_hash`, `arr_chacha_lane` and `arr_pka` have not, and `arr_host`, `arr_esp` and the units in the second table have not been repeated with the macros. `arr_pka` holds a 256 x 62 microcode ROM that Yosys infers as a memory, which the flow refuses over 4,096 bits, so its run needs `SYNTH_MEMORY_MAX_BITS=16384` on the make command line.
- `arr_aes_iter` (the iterative AES core of the DRBG and the SA key engine) misses 480 MHz by about 450 ps at the slow corner on its round path, and in `arr_drbg` the zeroize input reaches `entropy_ready` combinationally (−774 ps against the port budgets). Neither is fixed.
- `arr_aes_ghash` missed by 4 ps on an input path before its accumulator read muxes were steered by the registered index. The change passes `dv/unit/aes`, but the unit has not been synthesized again. The DMA's realigner and packer fail alone only on paths through their combinational ready outputs, and `arr_hash_dispatch` alone fails by about 1.1 ns on a port-to-port path that is internal to `arr_hash`. These are to be judged in the `arr_dma` and `arr_hash` runs, which have not been done. The DRBG's 128-bit counter increment into the AES core's start state is an internal path of `arr_drbg`, so it is no worse than the internal figure in the synthesis table, which fails.
- Whole ECDSA and ECDH jobs run at the top level only in the long stage (`ARR_LONG=1`, `top_spec_pka`), because a P-256 job still takes 0.8 to 1.6 million cycles and the top-level model runs about 1,600 cycles a second. In `make test` the whole P-256 jobs run on the PKA's own testbench, and at the top level `top_pka_ecc` reaches the ECC path through the scheduler's PKA class, the unwrap server and the random-word buffer with jobs that end before the ladder (off-curve points, scalars and signature values out of range, failed unwraps, jobs without random words, refused curves and sizes, read errors). The long-stage ECC cases were started once on this build (`ARR_LONG=1`, two workers at `nice -n 10`, the shared machine at a load of 15 to 55). `ecc_rules_and_errors` failed after 67 minutes at the stall check of its second run, which waited with the RSA limit of 400,000 cycles between records while two P-256 key generations (788,154 cycles each on the unit) were still in flight. That run now allows `ECC_STALL`, but the case has not been repeated, and because it stopped before `env.finish()` its records were not all compared with the model. `ecdsa_p256`, `ecdh_p256`, `ecdsa_p384` and `ecdh_p384` had not finished when the session ended and were stopped, so those five cases have no result on this build. One whole P-256 key generation at the top level, `top_pka_ecc.ecdh_p256_keygen_whole` (`ARR_LONG=1`), passed on the final tree with its public key equal to the cryptography package's: 1,584,791 ns simulated (about 760,000 cycles) in 664 s of wall time. It stays out of `make test` because the 2-core CI budget cannot take 11 more minutes.
- The top-level tests do not yet cover double-bit errors in the SA tags and parameters seen from the ports. The unit testbenches cover these.
- `ARR_LONG=1` `dv/unit/esp` `test_esp_with_lanes` (the ESP engine with real lanes, outside `make test`) runs again now that its testbench passes the state and key error flags through: 9 of its 10 cases pass, and `reset_mid_traffic` fails because it expects every ready output low in reset, while this testbench builds the engine with `CHACHA_EN=0`, where the absent ChaCha framer's `esp_dma_rd_data_ready` is tied high so that its stream drains.
- `.ci/run` took 32 min 55 s on a fresh clone with an empty HOME on 8 cores (13,510 CPU-seconds: 18 min of `make test` with 329 passed and 10 strict expected failures after the model builds, and 10.6 min for the 83 mutant rows, of which 80 were killed, 1 is the known equivalent and 2 are waived), so it is about 3 minutes over the 30-minute aim. The 2-core time has not been measured. From the CPU-seconds it would be close to 115 minutes, which leaves almost nothing of the 120-minute limit, and that is an estimate. Running the reduced build's top-level cases only where the build parameters matter, and trimming the longest top-level cases, are the obvious ways to win time back. `make test` hands out cases one at a time with the slowest first (`dv/conftest.py`), and the mutant runner starts the rows of slow nodes first.
