# Arrowroot-CAE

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

The ESP engine also takes job parameters from the scheduler and returns its results to it, and the scheduler, DMA, SA cache and ESP engine report errors to the host unit. The design is described in the architecture document in `doc/`, and everything visible at the ports and in memory is specified in the interface specification there.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys and Python 3 with the packages in `dv/requirements.txt` (cocotb 2.1.0, cocotbext-axi 0.1.28, cryptography, scapy 2.8.0, pytest).

```
pip install -r dv/requirements.txt
make lint elab test mutants
```

This is the CI command, and `.ci/run` runs it on a fresh machine in a virtual environment. `lint` runs Verilator `-Wall` and slang on the default build and on the build with `PKA_EN=0 CHACHA_EN=0`. `elab` reads the design into Yosys and checks for latches, loops and undriven nets (checker modules are left out, because the Yosys reader does not take concurrent assertions). `test` runs every unit and top-level cocotb test from random initial state with assertions on, four files at a time. The top-level model is built once, with only its ports public, because the stock runner makes every signal public and that slows the model down. `mutants` plants each of the 30 deliberate one-line faults of `dv/mutants/mutants.tsv` in its own copy of the tree and fails unless every one is caught by its test, proved equivalent or waived with a reason (see `dv/mutants/README.md`). Set `ARR_LONG=1` for the longer unit runs.

These targets run outside CI:

| Command | What it does |
|---|---|
| `make model` | builds and runs the Murphi protocol models with rumur |
| `make synth UNIT=arr_aes_round` | one unit through the OpenROAD flow on ASAP7 up to floorplan timing (`FLOW_HOME` must point to the flow) |
| `make perf` | the top-level throughput measurements (`ARR_PERF=1`) |

## Repository layout

| Path | Contents |
|---|---|
| `rtl/` | one folder per unit (`common`, `host`, `sched`, `dma`, `sa`, `esp`, `aes`, `top`), each with its `.f` file list. `rtl/top/top.f` lists the whole design. `rtl/lint_waivers.vlt` holds the Verilator waivers |
| `dv/` | `common/sim.py` (Verilator runner), `unit/` (one testbench per unit), `tb/` (top-level testbench), `model/` (job-level Python model), `murphi/` (protocol models) |
| `doc/` | interface specification, architecture, design review, protocol models (reStructuredText) |
| `syn/` | OpenROAD config, SDC, Yosys elaboration script, unit synthesis script |
| `include/arr_regs.h` | register map and memory layouts for software |

## Features in this build

Each of these is shown by the unit tests under `make test`, and the ESP path, SA commands, ring control, errors and resets also by the 23 top-level tests (`dv/tb`), which check every job's record and output bytes against the job-level model, scapy and the `cryptography` package:

- AXI4-Lite register port with 64 rings, weighted round-robin descriptor fetch, completion-queue and job-slot reservation, interrupt coalescing with message writes, first-error capture and soft reset
- 256 job slots with descriptor validation, per-ring in-order completion and up to four records per completion-queue write, with SECDED on the job table
- a ring halted by a failed completion write, with its later records dropped and the other rings unaffected
- one AXI4 manager with 32 outstanding reads and 32 outstanding writes, byte-aligned scatter-gather of up to 16 segments, 4 KB splits, and a bus error confined to the command that got it
- two AES lanes (128, 192 and 256-bit keys) running GCM at one block per cycle, with a four-way interleaved GHASH
- AES-GCM ESP in both directions, tunnel and transport mode, IPv4 and IPv6, with sequence numbers (ESN on and off outbound), soft and hard lifetimes and the padding check
- a 1,024-entry SA cache over the 65,536-record host table with misses, hits under misses, evictions with write-back through a victim buffer, SECDED on every word, `sa_add` with AES Key Wrap unwrap and AES-SIV sealing, `sa_delete`, `sa_flush`, zeroize, and SAs marked open in host memory and poisoned on a later fill, so no sequence number is reused after a reset

## Measured results

| Figure | Result | Measured by |
|---|---|---|
| Target 1 at the top level (outbound AES-256-GCM tunnel, 1,400 bytes, 64 rings, 200-cycle read latency, 10% drops), IPv4 outer header | 51.8 Gb/s (106,234 cycles for 1,024 packets) | `make perf` |
| Same with IPv6 outer headers | 51.8 Gb/s (106,234 cycles for 1,024 packets) | `make perf` |
| ESP engine with lane model, 1,400-byte tunnel packets | 46.6 cycles per packet (115.5 Gb/s) | `make test` (`dv/unit/esp`) |
| Same with 10% backpressure on each DMA stream | 49.4 cycles per packet (108.8 Gb/s) | `make test` (`dv/unit/esp`) |
| AES lane, back-to-back 1,400-byte AES-256-GCM packets | 1.0000 block per cycle (91 cycles per packet) | `make test` (`dv/unit/aes`) |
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
| SA fills, 24 SAs thrashing 4 sets, 200-cycle read latency | 1.14 million fills per second at 480 MHz | `ARR_LONG=1 make test` (`dv/unit/sa`, `thrash_fill_rate`) |
| Job flow protocol model | 2,468,178 states, no error | `make model` |
| Inbound commit pipeline model | 9,732,412 states, no error | `make model` |

The throughput runs use a memory model with 200-cycle read latency.

## Requirement targets

| Target | Requirement | Status |
|---|---|---|
| 1 | AES-256-GCM tunnel encapsulation of 1,400-byte packets over 64 rings at 100 Gb/s or more | missed: best 51.8 Gb/s at the top level after two attempts (`make perf`), although the ESP engine alone reaches 108.8 Gb/s with 10% backpressure |
| 2 | AES-256-CBC with HMAC-SHA-256 at 25 Gb/s or more | not measured, the hash cluster and the CBC path are not built |
| 3 | RSA-2048 CRT private operation with its check in at most 400,000 cycles | not measured, the PKA is not built |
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

- Target 1 is missed at the top level after two attempts: the best figure is 51.8 Gb/s with IPv4 and with IPv6 outer headers (`make perf`), about one packet per 104 cycles. The first attempt measured 50.8 Gb/s. The second raised the header stream to eight reads in flight, because every outbound job reads its first bytes there and two reads of 200 cycles each matched the rate seen, but it gained only 1 Gb/s, so the limit lies elsewhere in how the top level feeds the ESP engine (which alone sustains 46.6 to 49.4 cycles per packet) and has not been found.
- The `make perf` test also fails its own check that every job succeeds: 64 of its 2,304 jobs complete without success. The scoreboard found each of their records equal to the model's, so the model expects those statuses too, and the test's assumption has not been looked at.
- PKA not built. The `pk_rsa`, `pk_ecdsa` and `pk_ecdh` opcodes complete with malformed descriptor, and `PKA_EN` has no effect.
- The DRBG's random-word port has no consumer, so CBC IVs cannot come from the DRBG.
- ChaCha20-Poly1305 lane not built, so `CHACHA_EN` has no effect.
- Hash cluster not built, so AES-CBC, AES-CTR and NULL encryption with HMAC are missing. Only AES-GCM SAs are accepted.
- Per-SA inbound commit not built. Inbound SAs get no anti-replay check and no ESN high-word inference, because both belong to the commit.
- Error manager not built. There are no unit watchdogs, so the timeout status is not produced, and no SECDED scrubbing of the SA cache or job table.
- Third lane stream (LANE2) is tied off, because the third lane is later work.
- SA fills run one at a time, so the cache refills about 1.1 million SAs a second rather than the few million the plan assumes.
- A miss on an SA whose write-back is still waiting for its response waits for that response instead of being served from the victim buffer, and a held write-back delays the open-mark writes of later fills.
- A job that reads SA state with a double-bit error is still given that state, because the state port has no error flag. The entry is invalidated and the SA is refused from then on.
- `arr_sa_engine.sv` is about 730 lines of logic, above the house limit of about 600.
- The SA lookup decision (tag compare, miss-table search, pin counts and victim choice in one cycle) has not been timed.
- Host fetch makes one decision at a time and each takes 5 cycles, so fetch is limited to one burst per 5 cycles (0.2 descriptors per cycle when every burst holds one descriptor).
- At most one completion-queue write is in flight per ring, so a single ring retires at most four records per write round trip.
- After a read bus error the DMA still issues up to 2 bursts that were already queued for that command. Their data is returned poisoned.
- Inbound results are counted against their SA in lane completion order rather than per-SA order, because the per-SA commit is missing.
- Each outbound job reads its first 64 bytes on the HDR stream, which costs 2 extra read beats per packet.
- Only one GCM packet can be open in a lane at a time.
- Single-bit errors in the job table are corrected but not reported, and the scheduler has no scrub port.
- The RAM wrappers hold behavioural models and are not yet mapped to the ASAP7 memory macros, so large memories cannot go through the flow yet.
- The whole block has not been synthesized, and neither `arr_sa` nor `arr_dma` as a whole has been timed. Up to floorplan, `arr_sched`, `arr_host` and `arr_esp` meet 480 MHz, `arr_aes_ghash` misses by 4 ps on an input path, and the DMA's realigner and packer fail only on paths through their combinational ready outputs, which have to be timed inside `arr_dma`.
- Large memories are cut to one row in synthesis (`SYNTH_MOCK_LARGE_MEMORIES`) until the RAM wrappers map to the macros, so RAM address decode and the read muxes of large flop FIFOs are not timed.

- The sign-off stages that come once every unit runs at the top level are not in CI yet: line and branch coverage, SymbiYosys proofs of the ordering invariants with 4 rings and 8 jobs, and place and route (`make pnr`).
- The top-level tests do not yet cover five SAs in one cache set, zeroize with jobs in flight, a descriptor-fetch bus error, SA write-back errors or double-bit SA errors seen from the ports. The unit testbenches cover these.
- The top-level model simulates at about 2,000 to 4,000 cycles per second, so the top-level tests are short directed and random runs rather than long soaks.

No top-level test fails on this build: all 23 top-level tests pass under `make test`, with assertions on.
