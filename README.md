# Arrowroot-CAE

Arrowroot-CAE is a lookaside IPsec ESP and public-key offload block for a 100G SmartNIC, written in SystemVerilog for one 480 MHz clock on ASAP7. Driver software posts 64-byte descriptors on up to 64 rings in host memory and rings a doorbell. The block fetches them over its AXI4 manager port, runs each job and writes one 16-byte completion record per job back to the ring's completion queue, in submission order. This build runs AES-GCM ESP in both directions with inbound anti-replay, the SA commands and `drbg` jobs from descriptor to completion record. The hash cluster, the ChaCha20-Poly1305 lane and the PKA (RSA) are built and tested as units but are not yet connected in `arr_top` (see Known issues).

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
        |      +------------+                        |                 |
     +--v---------------+             SA             |                 |
     |      arr_sa      |<-------------------------->|                 |
     +--+----------^----+                            |                 |
        | hit      | state, window, keys, unpin      |                 |
     +--v----------+----+     HDR, LANE0, LANE1      |                 |
     |     arr_esp      |<-------------------------->|                 |
     +--+----------+----+                            +-----------------+
        |          |
  +-----v-----+  +-v---------+      units built alone, not yet in arr_top:
  | aes_lane 0|  | aes_lane 1|      arr_hash, arr_chacha_lane, arr_pka
  +-----------+  +-----------+
```

The ESP engine and the DRBG also take job parameters from the scheduler and return their results to it. The scheduler, DMA, SA cache, ESP engine, error manager and DRBG report errors to the host unit, which captures the first one. The design is described in the architecture document in `doc/`, and everything visible at the ports and in memory is specified in the interface specification there.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys and Python 3 with the packages in `dv/requirements.txt` (cocotb 2.1.0, cocotbext-axi 0.1.28, cryptography, scapy 2.8.0, pytest, pytest-xdist).

```
pip install -r dv/requirements.txt
make -j4 lint elab models
make test mutants
```

These are the CI commands, and `.ci/run` runs them on a fresh machine in a virtual environment. `lint` runs Verilator `-Wall` and slang on the default build, on the build with `PKA_EN=0 CHACHA_EN=0`, and on the three units that are not yet in `arr_top` (`arr_hash`, `arr_chacha_lane`, `arr_pka`). `elab` reads the design into Yosys and checks for latches, loops and undriven nets (checker modules are left out, because the Yosys reader does not take concurrent assertions). `models` builds the two shipped top-level models (`top`, and `top_reduced` with `PKA_EN=0 CHACHA_EN=0`) with only their ports public, because the stock runner makes every signal public and that slows the model down. `test` runs every unit test and every top-level test from random initial state with assertions on, with one pytest worker per core. The reduced build runs every top-level case except the target 4 measurement and the two eviction soaks, which exercise nothing the build parameters change. `mutants` plants each deliberate one-line fault of `dv/mutants/mutants.tsv` in its own copy of the tree and fails unless every one is caught by its test, proved equivalent or waived with a reason (see `dv/mutants/README.md`). Set `ARR_LONG=1` for the longer unit runs (RSA-2048 and RSA-4096, the SA fill rate, the ESP engine with real lanes).

A model is built once and then reused until its sources, parameters or build settings change. `dv/common/sim.py` keeps a hash of them in `model.sha256` in the model's build folder and builds under a file lock, so the pytest workers that need the same model wait for one build. C++ is compiled through ccache when it is installed (`.ci/run` installs it), with the cache in `build/ccache`.

These targets run outside CI:

| Command | What it does |
|---|---|
| `make model` | builds and runs the Murphi protocol models with rumur |
| `make synth UNIT=arr_aes_round` | one unit through the OpenROAD flow on ASAP7 up to floorplan timing (`FLOW_HOME` must point to the flow, `UNIT_F` names the file list) |
| `make perf` | the target 1 and target 4 measurements alone, with each figure printed (they also run in `make test`) |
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
- 256 job slots with descriptor validation, per-ring in-order completion and up to four records per completion-queue write, with SECDED on the job table, and dispatch classes that never wait on each other
- a ring halted by a failed completion write, with its later records dropped and the other rings unaffected
- one AXI4 manager with 32 outstanding reads and 32 outstanding writes, byte-aligned scatter-gather of up to 16 segments, 4 KB splits, and a bus error confined to the command that got it
- two AES lanes (128, 192 and 256-bit keys) running GCM at one block per cycle, with a four-way interleaved GHASH
- AES-GCM ESP in both directions, tunnel and transport mode, IPv4 and IPv6, with sequence numbers (ESN on and off), soft and hard lifetimes and the padding check
- inbound anti-replay with the 1,024-packet window kept in the SA entry, the dispatch pre-check with RFC 4303 Appendix A high-word inference, and the per-SA commit in dispatch order, which judges every inbound result again and moves the window only for authenticated packets
- a 1,024-entry SA cache over the 65,536-record host table with misses, hits under misses, evictions with write-back through a victim buffer, SECDED on every word, `sa_add` with AES Key Wrap unwrap and AES-SIV sealing, `sa_delete`, `sa_flush`, zeroize, and SAs marked open in host memory and poisoned on a later fill, so no sequence number is reused after a reset
- an error manager with per-status completion counts, bit-error injection into the job table and the SA state, parameters and keys, and SECDED scrubbing of those memories, and an SA state error flag that fails the job that read a bad entry
- a CTR_DRBG (AES-256 with the derivation function) behind the entropy port, with repetition-count and adaptive-proportion health tests, start-up samples, programmable cutoffs and reseed interval, and `drbg` jobs of 1 to 65,536 bytes
- as units with their own testbenches: the hash cluster (eight SHA-1/256/384/512 cores, 32 contexts, HMAC with truncation and constant-time compare), the ChaCha20-Poly1305 lane (ten-stage ring, pipelined Poly1305), and the PKA (two Montgomery lanes on pipelined 64x64 multipliers, microcode sequencer with loops and calls, RSA from 1,024 to 4,096 bits by CRT with the public-exponent check)

## Measured results

The throughput runs use a memory model with 200-cycle read latency and 10% ready drops on AR, AW and W.

| Figure | Result | Measured by |
|---|---|---|
| Target 1 at the top level (outbound AES-256-GCM tunnel, 1,400 bytes, 64 rings), IPv4 outer header | 100.1 Gb/s (54,997 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Same with IPv6 outer headers | 99.0 Gb/s (55,605 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Same IPv4 packets on one ring fed alone | 101.0 Gb/s (54,505 cycles for 1,024 packets) | `make test` (`dv/tb/test_perf.py`), `make perf` |
| Target 1 run, W-ready cycles that carry a beat (including the pipeline fill at the start) | 97.7% | `ARR_PROBE=1 make perf` |
| Target 4 at the top level (inbound AES-256-GCM tunnel, 1,400 bytes, 64 rings, 4 bus errors in 2,048 jobs, 1% forgeries) | 103.5 Gb/s of inner payload (107.6 Gb/s counting ESP packets), every record equal to the model's | `make test` (`top_target4.target4_inbound_gcm`), `make perf` |
| ESP engine with lane model, 1,400-byte outbound tunnel packets | 46.6 cycles per packet (115.5 Gb/s) | `make test` (`dv/unit/esp`) |
| Same with 10% backpressure on each DMA stream | 49.4 cycles per packet (108.8 Gb/s) | `make test` (`dv/unit/esp`) |
| ESP engine with lane model, 1,400-byte inbound tunnel packets with ESN and anti-replay, every one through the pre-check and the commit | 45.6 cycles per packet (117.9 Gb/s) | `make test` (`dv/unit/esp`, `replay_tests.inbound_throughput`) |
| Same with 10% backpressure on each DMA stream | 48.4 cycles per packet (111.1 Gb/s) | `make test` (`dv/unit/esp`, `replay_tests.inbound_throughput`) |
| AES lane, back-to-back 1,400-byte AES-256-GCM packets | 1.0000 block per cycle (91 cycles per packet) | `make test` (`dv/unit/aes`) |
| SHA-256 blocks per cycle, eight cores, every context with data waiting | 0.1230 (cores 98.5% busy, one idle cycle per block) | `make test` (`dv/unit/hash`, `core_switch_and_throughput`) |
| ChaCha20-Poly1305 lane alone, back-to-back outbound 1,400-byte packets (requirement 512) | 608.7 bits per 10 cycles (20 packets in 3,680 cycles) | `make test` (`dv/unit/chacha`, `throughput_1400`) |
| PKA Montgomery product at 2,048 bits (33 words, both lanes) | 1,112 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_datapath`, `montgomery_random`) |
| PKA core, RSA-1024 CRT with its check | 100,019 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_1024`) |
| PKA core, RSA-2048 CRT with its check | 420,461 cycles | `ARR_LONG=1 make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_2048_cycles`) |
| PKA core, RSA-4096 CRT with its check | 2,948,333 cycles | `ARR_LONG=1 make test` (`dv/unit/pka/test_pka.py::test_pka_rsa`, `rsa_crt_4096`) |
| PKA unit, RSA-1024 private job from job port to completion, random backpressure | 102,370 cycles | `make test` (`dv/unit/pka/test_pka.py::test_pka_jobs`) |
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
| SA fills, 24 SAs thrashing 4 sets, 200-cycle read latency | 2.18 million fills per second at 480 MHz (55 fills in 12,134 cycles, key engine busy 68.1%) | `ARR_LONG=1 make test` (`dv/unit/sa`, `thrash_fill_rate`) |
| SA record reads of 8 queued misses, 200-cycle read latency | all 8 issued within 200 cycles of the first | `make test` (`dv/unit/sa`, `fill_reads_overlap`) |
| `arr_aes_round` at the WC corner, 2,083 ps clock, 60% port budget, up to floorplan | 16,506 cells, worst setup slack +68 ps | `make synth UNIT=arr_aes_round` |
| `arr_sched`, same conditions | 132,589 cells, worst slack +317 ps (register to register +810 ps) | `make synth UNIT=arr_sched` |
| `arr_host`, same conditions | 257,254 cells, worst slack +307 ps | `make synth UNIT=arr_host` |
| `arr_esp`, same conditions | 268,009 cells, worst slack +219 ps | `make synth UNIT=arr_esp` |
| `arr_aes_ghash`, same conditions | 136,769 cells, worst slack −4 ps on an input path (register to register +1,060 ps before repair) | `make synth UNIT=arr_aes_ghash` |
| `arr_hash_core` (one SHA core), same conditions | 33,906 cells, worst slack +213 ps | `make synth UNIT=arr_hash_core UNIT_F=rtl/hash/hash_core.f` |
| `arr_chacha_core` (ChaCha20 ring), same conditions | 41,471 cells, worst slack +184 ps on an input path | `make synth UNIT=arr_chacha_core UNIT_F=rtl/chacha/chacha_syn.f` |
| `arr_chacha_poly_mul` (Poly1305 multiplier), same conditions | 146,187 cells, worst slack +110 ps on an output path | `make synth UNIT=arr_chacha_poly_mul UNIT_F=rtl/chacha/chacha_syn.f` |
| `arr_pka_mul64`, same conditions | 28,601 cells, worst slack +464 ps | `make synth UNIT=arr_pka_mul64 UNIT_F=rtl/pka/mul64.f` |
| `arr_sa_lookup`, same conditions | 117,626 cells, worst slack −1,006.6 ps on the port-to-port pin query path (see Known issues) | `make synth UNIT=arr_sa_lookup` |
| `arr_pka_mont` (one Montgomery lane), same conditions | 67,581 cells, worst slack +54 ps on the operand read address leaving the lane (its accumulator RAM is cut to one row, as the flow does for large memories) | `make synth UNIT=arr_pka_mont UNIT_F=rtl/pka/mont.f` |
| Job flow protocol model | 2,468,178 states, no error | `make model` |
| Inbound commit pipeline model | 9,732,412 states, no error | `make model` |

The target 1 figures were printed by `make perf` on the final tree. The target 4 figure was printed on the top-level model of the anti-replay merge, before the error manager, the DRBG and the CI build changes joined it, and `make test` on the final tree checks the same threshold.

## Requirement targets

| Target | Requirement | Status |
|---|---|---|
| 1 | AES-256-GCM tunnel encapsulation of 1,400-byte packets over 64 rings at 100 Gb/s or more | met: 100.1 Gb/s with IPv4 outer headers, 99.0 Gb/s with IPv6 (`make test`, `dv/tb/test_perf.py`) |
| 2 | AES-256-CBC with HMAC-SHA-256 at 25 Gb/s or more | not measured: the hash cluster is built as a unit, but the CBC slots and the ESP integration are not |
| 3 | RSA-2048 CRT private operation with its check in at most 400,000 cycles | missed after two attempts: 420,461 cycles on the PKA core (`ARR_LONG=1`, `rsa_crt_2048_target` is a strict expected failure). Not yet measured at the top level, because the PKA is not connected |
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

## Known issues

Features not built or not connected:

- Target 3 is missed after two attempts. The RSA-2048 CRT operation with its check takes 420,461 cycles on the PKA core (443,400 before the lane's narrow mode, which takes the top column off the multipliers). The two 1,024-bit halves take 1,299 Montgomery products each at 17 rows of 17 cycles plus a 10-cycle prologue (about 388,400 cycles, both halves at once), the check about 22,800 and the rest about 9,300. Squarings still use the full product path, and a squaring path that skips the repeated a_i a_j products is the remaining fix.
- The PKA is not connected in `arr_top`, so the `pk_rsa`, `pk_ecdsa` and `pk_ecdh` opcodes complete with malformed descriptor and `PKA_EN` has no effect. ECC is not built: no P-256 or P-384 scalar multiplication, ECDSA or ECDH, and nothing uses the PKA's random port. Private keys are unwrapped through a port of the unit that the testbench drives, because the key store side is not built.
- AES-CBC, AES-CTR and NULL encryption with HMAC are missing, and only AES-GCM SAs are accepted. The hash cluster they need is built and tested as a unit, but the CBC slots in the lanes, the ESP integration and `sa_add` of the HMAC states are not. The hash cluster has no abort for a failed job, and an inbound context that never gets its ICV chunks is compared with whatever the previous context left.
- The ChaCha20-Poly1305 lane is built and tested as a unit but not wired into `arr_top`, so `CHACHA_EN` has no effect and ChaCha20-Poly1305 SAs are not accepted. The third lane stream (LANE2) is tied off. Each packet's sixth Poly1305 block waits about 15 cycles for its r^5, which is hidden at 1,400 bytes but not measured at other lengths.
- The DRBG's random-word port has no consumer, so CBC IVs cannot come from the DRBG and the PKA gets no random words.
- The error manager has no unit watchdogs, so the timeout status is not produced, a lost AXI response still blocks its stream, and ring quiesce is not under the error manager's control. The SA tags, poison bitmap, replay windows, victim buffer and reorder memories are not scrubbed, and the SA parameters and keys are not reached by injection from the top-level tests.
- The sign-off stages that come once every unit runs at the top level are not in CI yet: line and branch coverage, SymbiYosys proofs of the ordering invariants with 4 rings and 8 jobs, and place and route (`make pnr`).

Weaknesses found and left:

- Target 1 is met with only 0.1% to spare, and the IPv6 figure (99.0 Gb/s) is below 100 Gb/s. The run is bound by the W channel, where each packet writes 47.4 beats on average: 46.5 packet beats (the test places outputs at random byte offsets, which adds a beat to about half the packets) and close to one completion beat, since records of 64 rings with one job each per round seldom share a write (1,024 records took 908 writes). W carries a beat on 97.7% of the cycles it may, and most of the rest is the pipeline fill before the first output. Coalescing completion records across rings would save about 1.9% of W.
- A double-bit error in the lane 0 key copy is found by the key read and the SA is poisoned, but the job that read the key is not failed: it runs with the corrupted key and can complete with success. The key port has no error flag yet.
- The SA repair poisons any entry whose state word is still readable and valid, clean or dirty, and an uncorrectable word found by the scrubber in an entry that is refilled before the SA engine repairs it poisons the new SA.
- An uncorrectable job-table word stays in its slot until the slot is written again, so the scrubber reports it on every pass until then. A job whose result word later fails its check is recorded as uncorrectable but stays counted under its engine's status.
- The inbound commit takes one job of an SA every two cycles, because the state pipeline never issues one SA entry in consecutive cycles. Commits of different SAs go one per cycle.
- The commit's job table keeps one tail per SA entry in flops (1,024 x 9 bits) and picks ready jobs with a 256-wide round-robin arbiter, and neither has been timed. A fill's window beats wait whenever the ESP writes the window in the same cycle, and no bound on that wait has been shown.
- Mutant row m40 (a stray write to the successor field of an SA's current tail, which is never read before a real link overwrites it) is waived on that argument. Its eqy run did not finish in 15 minutes.
- SIV openings do not yet follow one another without idle cycles. The engine keeps one fill's record at a time, so the next fill's eviction, restore and record checks run after the previous opening instead of during it, and a fill whose SA is still in the victim buffer, or is evicted by a miss in front of it, is not read ahead. In the thrash test the key engine is busy 68.1% of the time (150.3 cycles per opening, 221 cycles per fill), and the cache refills 2.18 million SAs a second rather than the few million the plan assumes.
- The DMA lets the SA stream have two reads and two writes outstanding (its control-stream cap), so at the top level only two record reads overlap, and a held write-back response leaves room for one more SA write behind it.
- A refilled SA's jobs start only when its open mark is acknowledged, and on the SA stream's one AXI ID that response comes after every earlier write-back response. A miss on an SA whose write-back response is held is restored from the victim buffer and has its keys opened at once, but its jobs still wait for the held response.
- `arr_sa_lookup` misses timing up to floorplan by 1,006.6 ps (TNS −1,647 ps). The worst path is the engine's pin query, which runs combinationally from `pin_query_entry` through the 1,024-entry pin-count mux to `pin_query_zero`, so with 60% of the cycle given to each port it cannot close. It must be registered on one side. The report lists only that path, so the slack of the register-to-register lookup decision (tag compare, miss-table search, pin counts and victim choice in one cycle) was not read out, and the decision has not been split. Synthesis took about 70 minutes on a shared machine, most of it in ABC, and the tag and poison RAMs are cut to one row as the flow does. The new record-read path (`arr_sa_fill_reads`, a queue entry mux, the read-ahead checks and a 64-bit table address add in one cycle) has not been timed.
- Host fetch makes one decision at a time and each takes 5 cycles, so fetch is limited to one burst per 5 cycles (0.2 descriptors per cycle when every burst holds one descriptor). Target 1 needs about 0.02.
- At most one completion-queue write is in flight per ring, so a single ring retires at most four records per write round trip. One ring fed alone with the target 1 packets still runs at 101.0 Gb/s.
- After a read bus error the DMA still issues up to 2 bursts that were already queued for that command. Their data is returned poisoned.
- Each outbound job reads its first 64 bytes on the HDR stream, which costs 2 extra read beats per packet and a read latency before the job reaches its lane.
- Only one GCM packet can be open in a lane at a time.
- A reset in the middle of a PKA job leaves key material in the operand RAM until the next job's opening clear. The PKA operand memory is 512 Kbit, four times the plan's figure, because RSA-4096 needs a 16-entry window table of 64-word entries. For an RSA input that is a multiple of p or q, the half results may come out as p or q instead of 0, and whether the result or the check then fails has not been tested.
- The RAM wrappers hold behavioural models and are not yet mapped to the ASAP7 memory macros, so large memories cannot go through the flow yet, and they are cut to one row in synthesis (`SYNTH_MOCK_LARGE_MEMORIES`), so RAM address decode and the read muxes of large flop FIFOs are not timed.
- The whole block has not been synthesized. `arr_sa`, `arr_dma`, `arr_err`, `arr_drbg`, the hash cluster as a whole, the ChaCha lane as a whole and the PKA sequencer, adder and front end have not been timed. Up to floorplan, `arr_aes_ghash` misses by 4 ps on an input path, the DMA's realigner and packer fail only on paths through their combinational ready outputs, and `arr_hash_dispatch` alone fails by about 1.1 ns on a port-to-port path that is internal to `arr_hash`. The DRBG's 128-bit counter increment feeds the AES core's start state in one cycle and has not been timed.
- The top-level tests do not yet cover five SAs in one cache set, zeroize with jobs in flight, a descriptor-fetch bus error, SA write-back errors, double-bit errors in the SA tags, parameters and keys seen from the ports, a DRBG fault in the middle of a job or a write error on a `drbg` job. The unit testbenches cover these.
- `.ci/run` took 17 min 39 s on a fresh clone with an empty HOME on 8 cores (6,924 CPU-seconds). The 2-core time was not measured. From the CPU-seconds it should be about an hour, inside the 90-minute bound, but that is an estimate.
