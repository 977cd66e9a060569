Test plan
=========

Every unit that is hard to check from the top level has a testbench of its own, and the
block as a whole is checked by one top-level testbench against the job-level model. Both
run under ``make test`` on Verilator from random initial state with assertions on and
fixed seeds. Expected values come from the ``cryptography`` package, from scapy's ESP
support or from a model written from the interface specification, never from the design.

Unit testbenches
----------------

==========================  ======================================================================
Testbench                   What it covers
==========================  ======================================================================
``dv/unit/common``          FIFO order and occupancy, SECDED correction of every single-bit error
                            and detection of double-bit errors, round-robin order, register slice
``dv/unit/host``            register map and reset values, access in the first cycle after
                            ``rst_n`` and after a soft reset, fetch order across ring wrap, burst
                            size, weighted fairness over 64 rings, in-flight limit, completion-queue
                            back-pressure, slot accounting, interrupts by count and by timer, ring
                            stop and reset with jobs in flight, halted ring, descriptor read error
``dv/unit/sched``           every opcode and every malformed rule, per-ring order and exactly once
                            under random completion order from four engines over 64 rings, slot
                            exhaustion, four-record bursts, halted rings and ring clear, job-table
                            SECDED, reset in traffic, a stalled DRBG queue beside the other
                            classes, a 4-ring 8-job build
``dv/unit/dma``             SG layouts, lengths from 1 byte to 64 KB, every alignment, 4 KB
                            crossings, interleaved slots on one stream, SLVERR and DECERR on first,
                            middle and last beats, short SG lists, soft reset and ``rst_n`` in
                            mid-transfer, throughput with 200-cycle read latency and 10% drops
``dv/unit/aes``             GCM at every key size against ``AESGCM``, inbound tag compare, CBC
                            blocks, back-to-back keys, random back-pressure, throughput
``dv/unit/esp``             outbound and inbound GCM in tunnel and transport mode against scapy,
                            ESN, lifetimes, sequence exhaustion, ICV and padding errors, malformed
                            packets, bus errors, throughput
``dv/unit/sa``              AES core against FIPS-197, fills, hits under misses, evictions and
                            write-back, victim buffer with a held write-back, open mark and poison,
                            write-back SLVERR, ``sa_add`` with wrap, seal and tamper checks, rekey,
                            zeroize with pins, SECDED in tags and keys
==========================  ======================================================================

Top-level tests
---------------

The top-level tests in ``dv/tb`` drive ``arr_top`` through its ports only, with the memory
model of ``dv/tb/axi_mem.py`` (200-cycle read latency, 10% ready drops on AR, AW and W,
SLVERR and DECERR injection, held write responses). The scoreboard checks per-ring
order, exactly once, status, output bytes and length, and that no outbound sequence
number is ever used twice, across resets too.

=================================  ================================================================
Module                             Tests
=================================  ================================================================
``top_regs``                       reset values, access held from the first cycle after reset,
                                   register access rules
``top_esp``                        ``sa_add`` and its sealed blob, no device key, outbound and inbound
                                   GCM for every key size and mode, sequence limits, lifetimes,
                                   scatter-gather, malformed descriptors, flush and delete
``top_traffic``                    64 rings of random traffic, SA misses and evictions, rekey under
                                   traffic, interrupt coalescing, full completion queues, ring stop
                                   and reset mid-pipeline
``top_errors``                     bus errors on job reads and writes, SLVERR on the last write beat
                                   of a job behind an earlier job, DECERR on a completion write
                                   followed by ``ring_reset``
``top_resets``                     ``rst_n`` and soft reset in mid-traffic, with the used SAs refused
                                   afterwards
``top_drbg``                       ``drbg`` jobs of 1 byte to 64 KB on three rings between ESP jobs,
                                   every byte replayed through the CTR_DRBG model with a short reseed
                                   interval, a stuck entropy source and its captured error,
                                   reinstantiate, zeroize, the entropy port through ``rst_n`` and
                                   soft reset with a sample held from the first cycle
``top_perf`` (``make perf``)       target 1 with IPv4 and IPv6 outer headers
=================================  ================================================================

Planned tests
-------------

These cases need parts that are not built yet, or were found by the protocol models or
by reading the plan, and are kept here until their test exists.

* The four cases of the protocol models (``doc/protocol_models.rst``, cases for the
  testbench): a halted ring with an uncommitted inbound job, a halted ring with a
  completion write in flight, a high word that changes between dispatch and commit, and
  a lifetime reached while the high word changes. The first two run on the current
  design once inbound commits exist; the last two need the replay window.
* ESN low-word rollover inside the replay window, and out-of-order packets of one SA
  straddling the window edge (the per-SA commit).
* Inbound CBC with HMAC-SHA-256 at 25 Gb/s with AES-GCM traffic on the same lanes,
  checking that the streaming HMAC jobs are interleaved per packet and that GCM jobs do
  not wait behind them (hash cluster and CBC slots).
* Target 4: inbound GCM at 95 Gb/s with one bus error per 500 jobs and ICV failures on
  1% of packets.
* Five SAs in one cache set with continuous traffic on four of them, checking that the
  fifth completes within a bound.
* An uncorrectable error in an SA entry during lookup, seen at the top level.
* Zeroize with jobs in flight at the top level.
