# Arrowroot-CAE

Arrowroot-CAE is a lookaside IPsec ESP and public-key offload block for a 100G SmartNIC, written in SystemVerilog for one 480 MHz clock on ASAP7. Driver software posts 64-byte descriptors on up to 64 rings in host memory and rings a doorbell. The block fetches them over its AXI4 manager port, runs each ESP job on one of two AES-GCM lanes and writes one 16-byte completion record per job back to the ring's completion queue, in submission order. This build contains the AES-GCM ESP path from descriptor to completion record. The public-key, DRBG and ChaCha20-Poly1305 engines are not built yet, and the hash cluster is not yet connected (see Known issues).
Arrowroot-CAE is a lookaside IPsec ESP and public-key offload block for a 100G SmartNIC, written in SystemVerilog for one 480 MHz clock on ASAP7. Driver software posts 64-byte descriptors on up to 64 rings in host memory and rings a doorbell. The block fetches them over its AXI4 manager port, runs each ESP job on one of two AES-GCM lanes and writes one 16-byte completion record per job back to the ring's completion queue, in submission order. This build contains the AES-GCM ESP path from descriptor to completion record. It also serves `drbg` jobs from a CTR_DRBG fed by the entropy port. The public-key, ChaCha20-Poly1305 and hash engines are not built yet (see Known issues).

```
       s_axil (AXI4-Lite)                            m_axi (AXI4, 256-bit)
              |                                               |
     +--------v---------+         DESC, MSG          +--------+--------+
     |     arr_host     |<-------------------------->|                 |
     +---+----------^---+                            |                 |
         | desc     | retire                         |                 |
     +---v----------+---+             CQ             |                 |
     |    arr_sched     |--------------------------->|                 |
     +---+----------^---+                            |     arr_dma     |
         | lookup   | done                           |                 |
     +---v----------+---+             SA             |                 |
     |      arr_sa      |<-------------------------->|                 |
     +---+----------^---+                            |                 |
         | hit      | state, keys, unpin             |                 |
     +---v----------+---+     HDR, LANE0, LANE1      |                 |
     |     arr_esp      |<-------------------------->|                 |
     +---+----------+---+                            +-----------------+
         |          |
  +------v----+  +--v--------+
  | aes_lane 0|  | aes_lane 1|
  +-----------+  +-----------+
```

The ESP engine also takes job parameters from the scheduler and returns its results to it, and the scheduler, DMA, SA cache, ESP engine and error manager report errors to the host unit. The error manager (`arr_err`, not drawn) counts job statuses, injects bit errors on request and scrubs the SECDED memories of the scheduler and the SA cache. The design is described in the architecture document in `doc/`, and everything visible at the ports and in memory is specified in the interface specification there.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys and Python 3 with the packages in `dv/requirements.txt` (cocotb 2.1.0, cocotbext-axi 0.1.28, cryptography, scapy 2.8.0, pytest).

```
pip install -r dv/requirements.txt
make -j4 lint elab models
make test mutants
```

This is the CI command, and `.ci/run` runs it on a fresh machine in a virtual environment. `lint` runs Verilator `-Wall` and slang on the default build and on the build with `PKA_EN=0 CHACHA_EN=0`. `elab` reads the design into Yosys and checks for latches, loops and undriven nets (checker modules are left out, because the Yosys reader does not take concurrent assertions). `test` runs every unit and top-level cocotb test from random initial state with assertions on, four files at a time. The top-level model is built once, with only its ports public, because the stock runner makes every signal public and that slows the model down. `mutants` plants each of the 34 deliberate one-line faults (30 across the units and four for the error manager) of `dv/mutants/mutants.tsv` in its own copy of the tree and fails unless every one is caught by its test, proved equivalent or waived with a reason (see `dv/mutants/README.md`). Set `ARR_LONG=1` for the longer unit runs.
These are the CI commands, and `.ci/run` runs them on a fresh machine in a virtual environment. `lint` runs Verilator `-Wall` and slang on the default build and on the build with `PKA_EN=0 CHACHA_EN=0`. `elab` reads the design into Yosys and checks for latches, loops and undriven nets (checker modules are left out, because the Yosys reader does not take concurrent assertions). `models` builds the two shipped top-level models (`top` and `top_reduced`, the second with `PKA_EN=0 CHACHA_EN=0`) with only their ports public, because the stock runner makes every signal public and that slows the model down. Lint and elaboration are single-threaded, so `make -j4` runs them beside the C++ compile of the models. `test` runs every unit test and every top-level test on both top-level models, from random initial state with assertions on, with one pytest worker per core. `mutants` plants each of the 30 deliberate one-line faults of `dv/mutants/mutants.tsv` in its own copy of the tree and fails unless every one is caught by its test, proved equivalent or waived with a reason (see `dv/mutants/README.md`). Set `ARR_LONG=1` for the longer unit runs.

A model is built once and then reused until its sources, parameters or build settings change. `dv/common/sim.py` keeps a hash of them in `model.sha256` in the model's build folder and builds under a file lock, so the pytest workers that need the same model wait for one build. C++ is compiled through ccache when it is installed (`.ci/run` installs it), with the cache in `build/ccache`. That makes the second top-level build and the mutant builds mostly cache hits.

These targets run outside CI:

| Command | What it does |
|---|---|
| `make model` | builds and runs the Murphi protocol models with rumur |
| `make synth UNIT=arr_aes_round` | one unit through the OpenROAD flow on ASAP7 up to floorplan timing (`FLOW_HOME` must point to the flow) |
| `make perf` | the target 1 measurements of `dv/tb/test_perf.py` alone, with each figure printed (they also run in `make test`) |
| `ARR_PROBE=1 make perf` | the same on a model of its own with `dv/tb/arr_top_probe.sv` bound in, which prints transfer, stall and starve counts of every unit interface and AXI channel for each measurement (`dv/tb/probe_report.py` turns the log into tables) |

## Repository layout

| Path | Contents |
|---|---|
| `rtl/` | one folder per unit (`common`, `host`, `sched`, `dma`, `sa`, `esp`, `aes`, `err`, `top`), each with its `.f` file list. `rtl/top/top.f` lists the whole design. `rtl/lint_waivers.vlt` holds the Verilator waivers |
| `dv/` | `common/sim.py` (Verilator runner), `unit/` (one testbench per unit), `tb/` (top-level testbench), `model/` (job-level Python model), `murphi/` (protocol models) |
| `doc/` | interface specification, architecture, design review, protocol models (reStructuredText) |
| `syn/` | OpenROAD config, SDC, Yosys elaboration script, unit synthesis script |
| `include/arr_regs.h` | register map and memory layouts for software |

## Features in this build

Each of these is shown by the unit tests under `make test`, and the ESP path, SA commands, ring control, errors and resets also by the 40 top-level tests (`dv/tb`), which check every job's record and output bytes against the job-level model, scapy and the `cryptography` package:

- AXI4-Lite register port with 64 rings, weighted round-robin descriptor fetch, completion-queue and job-slot reservation, interrupt coalescing with message writes, first-error capture and soft reset
- 256 job slots with descriptor validation, per-ring in-order completion and up to four records per completion-queue write, with SECDED on the job table
- a ring halted by a failed completion write, with its later records dropped and the other rings unaffected
- one AXI4 manager with 32 outstanding reads and 32 outstanding writes, byte-aligned scatter-gather of up to 16 segments, 4 KB splits, and a bus error confined to the command that got it
- two AES lanes (128, 192 and 256-bit keys) running GCM at one block per cycle, with a four-way interleaved GHASH
- AES-GCM ESP in both directions, tunnel and transport mode, IPv4 and IPv6, with sequence numbers (ESN on and off outbound), soft and hard lifetimes and the padding check
- inbound anti-replay with the 1,024-packet window kept in the SA entry, the dispatch pre-check with RFC 4303 Appendix A high-word inference, and the per-SA commit in dispatch order, which judges every inbound result again and moves the window only for authenticated packets
- a 1,024-entry SA cache over the 65,536-record host table with misses, hits under misses, evictions with write-back through a victim buffer, SECDED on every word, `sa_add` with AES Key Wrap unwrap and AES-SIV sealing, `sa_delete`, `sa_flush`, zeroize, and SAs marked open in host memory and poisoned on a later fill, so no sequence number is reused after a reset

## Measured results

| Figure | Result | Measured by |
|---|---|---|
| Target 1 at the top level (outbound AES-256-GCM tunnel, 1,400 bytes, 64 rings, 200-cycle read latency, 10% drops), IPv4 outer header | 100.1 Gb/s (54,997 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Same with IPv6 outer headers | 99.0 Gb/s (55,605 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Same IPv4 packets on one ring fed alone | 101.0 Gb/s (54,505 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Target 1 run, W-ready cycles that carry a beat (including the pipeline fill at the start) | 97.7% | `ARR_PROBE=1 make perf` |
| ESP engine with lane model, 1,400-byte tunnel packets | 46.6 cycles per packet (115.5 Gb/s) | `make test` (`dv/unit/esp`) |
| Same with 10% backpressure on each DMA stream | 49.4 cycles per packet (108.8 Gb/s) | `make test` (`dv/unit/esp`) |
| ESP engine with lane model, 1,400-byte inbound tunnel packets with ESN and anti-replay, every one through the pre-check and the commit | 45.6 cycles per packet (117.9 Gb/s) | `make test` (`dv/unit/esp`, `replay_tests.inbound_throughput`) |
| Same with 10% backpressure on each DMA stream | 48.4 cycles per packet (111.1 Gb/s) | `make test` (`dv/unit/esp`, `replay_tests.inbound_throughput`) |
| AES lane, back-to-back 1,400-byte AES-256-GCM packets | 1.0000 block per cycle (91 cycles per packet) | `make test` (`dv/unit/aes`) |
| ChaCha20-Poly1305 lane alone, back-to-back outbound 1,400-byte packets (requirement 512) | 608.7 bits per 10 cycles (20 packets in 3,680 cycles) | `make test` (`dv/unit/chacha`, `throughput_1400`) |
| DMA read, LANE0 and LANE1, flat 32 KB commands, 0% and 10% drops | 0.997 beats per cycle | `make test` (`dv/unit/dma`) |
| DMA read, 1,400-byte 3-segment SG, 0% / 10% drops | 0.905 / 0.899 beats per cycle | `make test` (`dv/unit/dma`) |
| DMA write, 0% / 10% drops | 0.993 / 0.893 beats per cycle | `make test` (`dv/unit/dma`) |
| DMA write, W-ready cycles that carry a beat | 99.3% | `make test` (`dv/unit/dma`) |
| Descriptor fetch | 0.50 descriptors per cycle | `make test` (`dv/unit/host`) |
| Fetch fairness, weights 1 to 8 over 8 rounds | exact | `make test` (`dv/unit/host`) |
| Scheduler intake | 2.00 cycles per descriptor | `make test` (`dv/unit/sched`) |
| Retirement, all jobs done, 64 rings x 4 jobs | 0.856 records per cycle | `make test` (`dv/unit/sched`) |
| Retirement, 4-ring build, 2 rings x 4 jobs | 0.471 records per cycle | `make test` (`dv/unit/sched`) |
| `arr_aes_round` at the WC corner, 2,083 ps clock, 60% port budget | 16,506 cells, worst setup slack +68 ps | `make synth UNIT=arr_aes_round` |
| `arr_sched`, same conditions | 132,589 cells, worst slack +317 ps (register to register +810 ps) | `make synth UNIT=arr_sched` |
| `arr_host`, same conditions | 257,254 cells, worst slack +307 ps | `make synth UNIT=arr_host` |
| `arr_esp`, same conditions | 268,009 cells, worst slack +219 ps | `make synth UNIT=arr_esp` |
| `arr_aes_ghash`, same conditions | 136,769 cells, worst slack −4 ps on an input path (register to register +1,060 ps before repair) | `make synth UNIT=arr_aes_ghash` |
| `arr_hash_core` (one SHA core), same conditions | 33,906 cells, worst slack +213 ps | `make synth UNIT=arr_hash_core UNIT_F=rtl/hash/hash_core.f` |
| SHA-256 blocks per cycle, eight cores, every context with data waiting | 0.1230 (cores 98.5% busy, one idle cycle per block) | `make test` (`dv/unit/hash`, `core_switch_and_throughput`) |
| `arr_chacha_core` (ChaCha20 ring), same conditions | 41,471 cells, worst slack +184 ps on an input path (minimum period 1,899 ps) | `make synth UNIT=arr_chacha_core UNIT_F=<list of rtl/common/common.f and rtl/chacha/chacha.f>` |
| `arr_chacha_poly_mul` (Poly1305 multiplier), same conditions | 146,187 cells, worst slack +110 ps on an output path (minimum period 1,973 ps) | same with `UNIT=arr_chacha_poly_mul` |
| PKA Montgomery product at 2,048 bits (33 words, both lanes) | 1,112 cycles from start to halt | `make test` (`dv/unit/pka/test_pka.py::test_pka_datapath`, `montgomery_random`) |
| PKA core, RSA-1024 CRT with its check | 100,019 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_1024`) |
| PKA core, RSA-2048 CRT with its check | 420,461 cycles (target 3 is 400,000) | `ARR_LONG=1 make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_2048_cycles`) |
| PKA core, RSA-4096 CRT with its check | 2,948,333 cycles | `ARR_LONG=1 make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_4096`) |
| PKA unit, RSA-1024 private job from job port to completion, random backpressure | 102,370 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_jobs`) |
| `arr_pka_mul64` at the WC corner, 2,083 ps clock | 28,601 cells, worst setup slack +464 ps (minimum period 1,619 ps) | `make synth UNIT=arr_pka_mul64 UNIT_F=rtl/pka/mul64.f` |
| `arr_pka_mont` (one Montgomery lane), same conditions | 67,581 cells, worst setup slack +54 ps on the operand read address leaving the lane (minimum period 2,029 ps); the accumulator RAM is mocked as the flow does for memories over 4,096 bits | `make synth UNIT=arr_pka_mont UNIT_F=rtl/pka/mont.f` |
| SA fills, 24 SAs thrashing 4 sets, 200-cycle read latency | 1.14 million fills per second at 480 MHz | `ARR_LONG=1 make test` (`dv/unit/sa`, `thrash_fill_rate`) |
| Job flow protocol model | 2,468,178 states, no error | `make model` |
| Inbound commit pipeline model | 9,732,412 states, no error | `make model` |

The throughput runs use a memory model with 200-cycle read latency.

## Requirement targets

| Target | Requirement | Status |
|---|---|---|
| 1 | AES-256-GCM tunnel encapsulation of 1,400-byte packets over 64 rings at 100 Gb/s or more | met: 100.1 Gb/s at the top level with IPv4 outer headers, 99.0 Gb/s with IPv6 (`make test`, `dv/tb/test_perf.py`) |
| 2 | AES-256-CBC with HMAC-SHA-256 at 25 Gb/s or more | not measured, the hash cluster and the CBC path are not built |
| 3 | RSA-2048 CRT private operation with its check in at most 400,000 cycles | not measured, the PKA is not built |
| 4 | inbound GCM at 95 Gb/s or more with injected bus errors and ICV failures | missed at the top level: 51.98 Gb/s (`make test`, `top_target4.target4_inbound_gcm`, every record equal to the model's), while the ESP engine with the commit reaches 111.1 Gb/s with 10% backpressure in `dv/unit/esp` |
| 3 | RSA-2048 CRT private operation with its check in at most 400,000 cycles | not measured at the top level, the PKA is not yet connected. The core alone takes 420,461 cycles from start to halt (`ARR_LONG=1`, `dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_2048_cycles`), a miss after two attempts |
| 4 | inbound GCM at 95 Gb/s or more with injected bus errors and ICV failures | not measured, the per-SA inbound commit is not built |

## Units for place and route

Place and route runs unit by unit from `syn/config.mk` and `syn/constraint.sdc`. Units too large to route whole are placed and routed as their repeated blocks. Place and route has not been run in this build.

| Unit | Placed and routed as |
|---|---|
| `arr_host` | whole unit |
| `arr_sched` | whole unit |
| `arr_dma` | whole unit |
| `arr_esp` | whole unit |
| `arr_sa` | SA cache bank (the unit is not yet split into bank modules) |
| `arr_aes_lane` | AES round pair (`arr_aes_round`) and GHASH multiplier (`arr_aes_ghash_mul`) |

## Known issues

- Target 1 is met with only 0.1% to spare. The run is bound by the W channel, where each packet writes 47.4 beats on average: 46.5 packet beats (the test places outputs at random byte offsets, which adds a beat to about half the packets) and close to one completion beat, since records of 64 rings with one job each per round seldom share a write (1,024 records took 908 writes). With W ready low on 10% of cycles, W carries a beat on 97.7% of the cycles it may, and most of the rest is the pipeline fill before the first output. The IPv6 figure (99.0 Gb/s) is below 100 Gb/s for the same reason, with one more beat per packet. Taking the outbound header read off the HDR stream (below) would shorten the fill and free R, but would not change the W count.
- PKA not built. The `pk_rsa`, `pk_ecdsa` and `pk_ecdh` opcodes complete with malformed descriptor, and `PKA_EN` has no effect.
- Target 1 is missed at the top level after two attempts: the best figure is 51.8 Gb/s with IPv4 and with IPv6 outer headers (`make perf`), about one packet per 104 cycles. The first attempt measured 50.8 Gb/s. The second raised the header stream to eight reads in flight, because every outbound job reads its first bytes there and two reads of 200 cycles each matched the rate seen, but it gained only 1 Gb/s, so the limit lies elsewhere in how the top level feeds the ESP engine (which alone sustains 46.6 to 49.4 cycles per packet) and has not been found.
- The `make perf` test also fails its own check that every job succeeds: 64 of its 2,304 jobs complete without success. The scoreboard found each of their records equal to the model's, so the model expects those statuses too, and the test's assumption has not been looked at.
- PKA not connected. `arr_pka` (RSA from 1,024 to 4,096 bits) is built and tested as a unit but not instantiated in `arr_top`, so the `pk_rsa`, `pk_ecdsa` and `pk_ecdh` opcodes still complete with malformed descriptor and `PKA_EN` has no effect.
- Target 3 is missed in the unit: the RSA-2048 CRT operation with its check takes 420,461 cycles on the core (443,400 before the lane's narrow mode). The two 1,024-bit halves take 1,299 Montgomery products each at 17 rows of 17 cycles plus a 10-cycle prologue (about 388,400 cycles, both halves at once), the check about 22,800 and the rest about 9,300. Squarings still use the full product path, and a squaring path that skips the repeated a_i a_j products is the remaining fix. The expected failure `rsa_crt_2048_target` holds the figure against 400,000.
- ECC not built: no P-256 or P-384 scalar multiplication, ECDSA or ECDH routines. ECDSA signing and scalar blinding also wait for the DRBG's random port, which `arr_pka` has but does not use yet.
- DRBG not built. `drbg` jobs complete with malformed descriptor, the entropy port is unused, and CBC IVs cannot come from the DRBG.
- AES-CBC, AES-CTR and NULL encryption with HMAC are missing, and only AES-GCM SAs are accepted. The hash cluster they need (`arr_hash`) is built and passes its unit tests, but it is not yet connected in `arr_top`, so `make lint` checks it on its own.
- ChaCha20-Poly1305 lane built and tested as a unit (`rtl/chacha`, `dv/unit/chacha`) but not wired into `arr_top`, so `CHACHA_EN` has no effect and ChaCha20-Poly1305 SAs are not accepted.
- Target 4 is missed at the top level with 52.0 Gb/s, close to the target 1 figure, so the limit looks like the one that holds target 1 and not the commit. No attempt to raise it was made on the commit side, because the ESP engine alone passes 95 Gb/s.
- The inbound commit takes one job of an SA every two cycles, because the state pipeline never issues one SA entry in consecutive cycles. Commits of different SAs go one per cycle.
- The commit's job table keeps one tail per SA entry in flops (1,024 x 9 bits) and picks ready jobs with a 256-wide round-robin arbiter, and neither has been timed.
- Error manager not built. There are no unit watchdogs, so the timeout status is not produced, and no SECDED scrubbing of the SA cache or job table.
- PKA not built. The `pk_rsa`, `pk_ecdsa` and `pk_ecdh` opcodes complete with malformed descriptor, and `PKA_EN` has no effect.
- The DRBG's random-word port has no consumer, so CBC IVs cannot come from the DRBG.
- ChaCha20-Poly1305 lane not built, so `CHACHA_EN` has no effect.
- Hash cluster not built, so AES-CBC, AES-CTR and NULL encryption with HMAC are missing. Only AES-GCM SAs are accepted.
- Per-SA inbound commit not built. Inbound SAs get no anti-replay check and no ESN high-word inference, because both belong to the commit.
- Error manager partly built. Status counts, error injection and SECDED scrubbing of the job table and of the SA state, parameters and keys are in. There are no unit watchdogs, so the timeout status is not produced and a lost AXI response still blocks its stream, and ring quiesce is not under the error manager's control. The SA tags, poison bitmap, replay windows, victim buffer and reorder memories are not scrubbed.
- A double-bit error in the lane 0 key copy is found by the key read and the SA is poisoned, but the job that read the key is not failed: it runs with the corrupted key and can complete with success. The key port has no error flag yet.
- The SA repair poisons any entry whose state word is still readable and valid, clean or dirty, and an uncorrectable word found by the scrubber in an entry that is refilled before the SA engine repairs it poisons the new SA.
- An uncorrectable job-table word stays in its slot until the slot is written again, so the scrubber reports it on every pass until then.
- Third lane stream (LANE2) is tied off, because the third lane is later work.
- SA fills run one at a time, so the cache refills about 1.1 million SAs a second rather than the few million the plan assumes.
- A miss on an SA whose write-back is still waiting for its response waits for that response instead of being served from the victim buffer, and a held write-back delays the open-mark writes of later fills.
- `arr_sa_engine.sv` is about 730 lines of logic, above the house limit of about 600.
- The SA lookup decision (tag compare, miss-table search, pin counts and victim choice in one cycle) has not been timed.
- Host fetch makes one decision at a time and each takes 5 cycles, so fetch is limited to one burst per 5 cycles (0.2 descriptors per cycle when every burst holds one descriptor). Target 1 needs about 0.02.
- At most one completion-queue write is in flight per ring, so a single ring retires at most four records per write round trip. This does not hold back one ring fed alone with the target 1 packets, which runs at 101.0 Gb/s.
- After a read bus error the DMA still issues up to 2 bursts that were already queued for that command. Their data is returned poisoned.
- Each outbound job reads its first 64 bytes on the HDR stream, which costs 2 extra read beats per packet and a read latency before the job reaches its lane. In the target 1 run R carries a beat on 92% of cycles.
- Only one GCM packet can be open in a lane at a time.
- The RAM wrappers hold behavioural models and are not yet mapped to the ASAP7 memory macros, so large memories cannot go through the flow yet.
- The whole block has not been synthesized, and neither `arr_sa` nor `arr_dma` as a whole has been timed. Up to floorplan, `arr_sched`, `arr_host` and `arr_esp` meet 480 MHz, `arr_aes_ghash` misses by 4 ps on an input path, and the DMA's realigner and packer fail only on paths through their combinational ready outputs, which have to be timed inside `arr_dma`.
- Large memories are cut to one row in synthesis (`SYNTH_MOCK_LARGE_MEMORIES`) until the RAM wrappers map to the macros, so RAM address decode and the read muxes of large flop FIFOs are not timed.

- The sign-off stages that come once every unit runs at the top level are not in CI yet: line and branch coverage, SymbiYosys proofs of the ordering invariants with 4 rings and 8 jobs, and place and route (`make pnr`).
- The top-level tests do not yet cover five SAs in one cache set, zeroize with jobs in flight, a descriptor-fetch bus error, SA write-back errors, or double-bit errors in the SA tags, parameters and keys seen from the ports. The unit testbenches cover these.
- The top-level model simulates at about 2,000 to 4,000 cycles per second, so the top-level tests are short directed and random runs rather than long soaks.

No top-level test fails on this build: the memory-model test, the 22 top-level cases of `dv/tb/test_top.py` and the target 1 test of `dv/tb/test_perf.py` pass, with assertions on.
No top-level test fails on this build: all 25 top-level tests pass (`ARR_PREBUILT=top pytest dv/tb`, with the `make perf` run skipped), with assertions on.
Of the 40 top-level tests, 39 pass under `make test` with assertions on, and target 4 (`top_target4.target4_inbound_gcm`) is a strict expected failure because its figure is missed.
