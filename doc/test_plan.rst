Test plan
=========

Every unit that is hard to check from the top level has a testbench of its own, and the
block as a whole is checked by one top-level testbench against the job-level model. Both
run under ``make test`` on Verilator from random initial state with assertions on and
fixed seeds. Expected values come from the ``cryptography`` package, from scapy's ESP
support or from a model written from the interface specification, never from the design.

Unit testbenches
----------------

==========================  =========================================================================
Testbench                   What it covers
==========================  =========================================================================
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
                            packets, bus errors, throughput. ``replay_tests`` checks the inbound
                            commit against a sequential judge written from the specification:
                            the window edge, ESN rollover, copies in flight, replays, ICV and
                            padding failures, hard limits in flight, numbers 0, 2^32 - 1 and
                            2^64 - 1, the two commit findings of the replay model, anti-replay
                            off, and random traffic on six SAs, with the final top, bitmap and
                            counters compared
``dv/unit/sa``              AES core against FIPS-197, fills, hits under misses, evictions and
                            write-back, victim buffer with a held write-back, open mark and poison,
                            write-back SLVERR, ``sa_add`` with wrap, seal and tamper checks, rekey,
                            zeroize with pins, SECDED in tags and keys, the replay window read
                            and written through the ESP port and carried by evictions and fills
``dv/unit/hash``            plain SHA-1, SHA-256, SHA-384 and SHA-512 of every length from 0 to 300
                            bytes and random lengths to 1,500 against ``hashlib``, HMAC with random
                            keys and each ICV truncation against ``hmac``, a one-bit ICV error in
                            every byte with equal cycle counts for match and mismatch, 32 contexts
                            interleaved under result back-pressure, results held until the credits
                            run out, reset in traffic, one idle cycle per block and SHA-256
                            throughput with every core busy
``dv/unit/chacha``          ChaCha20-Poly1305 lane against ``ChaCha20Poly1305``: RFC 8439 AEAD
                            example, keystream from block 1, every length from 0 to 64 bytes,
                            random lengths to 1,500, AAD with and without ESN, a one-bit ICV error
                            in each byte with equal tag latency, back-pressure, reset in traffic,
                            throughput at 1,400 bytes
``dv/unit/err``             status counts against random done events, saturation and clear,
                            injection arming for each memory, scrub pacing, order and hold under
                            back-pressure, scrub result counts and location, reset in traffic
                            with an access in the first cycle after it, and ``arr_ecc_ram_1r1w``
                            against a flip-count model under random owner reads and writes,
                            scrubs and injections (repair, dropped repair on a rewrite, stale
                            results)
``dv/unit/pka``             Montgomery products at 256 to 2,048 bits against Python integers,
                            adder and shifter, loop and call-stack corner cases, RSA-1024 CRT with
                            its check and the public operation against ``pow``, a wrong dp, an
                            input not below n, timing independence of the exponent, the RSA-2048
                            cycle count, and whole jobs with the testbench as DMA and key store
                            (AES Key Wrap, corrupted wraps, read errors, memory cleared after).
                            ECC on P-256: each routine against Python integers (curve setup,
                            scalar and point checks, both Fermat inversions, blinding, complete
                            addition and doubling with the point at infinity and equal and
                            opposite inputs, the ladder and the affine conversion), and whole
                            jobs with the testbench as DRBG random port: the sign job's (r, s)
                            against FIPS 186-5 for the nonce its random words give and against
                            the ``cryptography`` verifier, verify of the package's signatures,
                            valid and with one bit of s changed, key generation and shared
                            secret against the package, equal cycle counts for two scalars with
                            the same random words, a held random port, off-curve points,
                            coordinates not below p, scalars of 0 and n, r or s out of range,
                            a corrupted wrap, a faulty random word, a key read error and the
                            descriptor rules. P-384 jobs and ladder run with ``ARR_LONG=1``
``dv/unit/drbg``            CTR_DRBG against the model from SP 800-90A with the ``cryptography``
                            AES: instantiate with and without a personalization string, jobs of
                            1 byte to 4 KB, reseed by command and by interval, the random port
                            interleaved with jobs, both health tests at the cutoff and one sample
                            short, a failure in mid-job, uninstantiate and zeroize mid-job, a
                            write error, malformed sizes, reset in a job, random-port rate
==========================  =========================================================================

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
                                   afterwards, and the error manager's registers at their reset
                                   values after each
``top_replay``                     inbound anti-replay against the replay model: ESN rollover inside
                                   the window, the window edge with packets out of order, copies in
                                   flight on one ring and on three, replays, forgeries and bad padding
                                   that must not move the window, hard lifetimes with packets in
                                   flight, numbers 0, 2^32 - 1 and 2^64 - 1, anti-replay off, a
                                   replay on an SA refetched behind a held write-back, random inbound
                                   traffic on 12 rings, and the four protocol-model findings
``top_target4``                    target 4: 2,048 inbound 1,400-byte packets on 64 rings with four
                                   bus errors and 1% forgeries
``top_perf``                       target 1 with IPv4 and IPv6 outer headers over 64 rings and
                                   the same packets on one ring, 1,024 packets each, every job
                                   checked for success against the model
``top_ecc``                        single- and double-bit errors injected into the job table's
                                   descriptor and result words and into the SA state word under
                                   traffic, found by the scrubber and by the retirement read or
                                   the dispatch lookup; status counts against the records; an
                                   uncorrectable dirty outbound SA refused until ``sa_add`` with
                                   no sequence number reused
``top_drbg``                       ``drbg`` jobs of 1 byte to 64 KB on three rings between ESP jobs,
                                   every byte replayed through the CTR_DRBG model with a short reseed
                                   interval, a stuck entropy source and its captured error,
                                   reinstantiate, zeroize, the entropy port through ``rst_n`` and
                                   soft reset with a sample held from the first cycle
=================================  ================================================================

The replay model (``dv/model/replay.py``) judges each SA's inbound jobs in dispatch order
by the rules of the interface specification. Where jobs of one SA come from several rings
the order is free, so after the run a search over the interleavings of the rings must
find one commit order that gives every status seen. Each committed window is also read
back after ``sa_flush`` and compared bit for bit.

Planned tests
-------------

These cases need parts that are not built yet, or were found by the protocol models or
by reading the plan, and are kept here until their test exists.

* Inbound CBC with HMAC-SHA-256 at 25 Gb/s with AES-GCM traffic on the same lanes,
  checking that the streaming HMAC jobs are interleaved per packet and that GCM jobs do
  not wait behind them (hash cluster and CBC slots).
* Five SAs in one cache set with continuous traffic on four of them, checking that the
  fifth completes within a bound.
* Unit watchdogs: a B response held past the ESP watchdog and a read that never
  returns, with other rings completing and the late response discarded (timeout status).
* Fault-check failure from the PKA at the top level, waiting for the PKA to be connected
  (the DRBG's is covered by ``top_drbg.health_failure_and_recovery``).
* Single- and double-bit errors in the SA parameters and keys at the top level, and in
  the memories that are not scrubbed yet.
* Zeroize with jobs in flight at the top level.
* PKA jobs at the top level against the job-level model: RSA signatures compared with the
  cryptography package's PKCS #1 v1.5 signatures, verify and encrypt with its keys, a
  wrong dp and inputs not below n, RSA-1024 in ``make test`` and RSA-2048 and RSA-4096 in
  the longer run (``arr_pka`` connected in ``arr_top``).
* Target 3 at the top level, from doorbell to completion record with 200-cycle read
  latency and 10% ready drops.
* RSA-4096 and RSA-3072 in the PKA unit testbench (the front end accepts them, but no test
  runs them yet).
* ECDSA and ECDH jobs at the top level against the job-level model, with the DRBG's
  random port connected (P-256 in ``make test``, P-384 in the longer run).
* A computed point that fails its on-curve check inside a job (fault-check failure). The
  unit tests reach the check only through ``EC_TO_AFFINE`` with a point at infinity,
  because a correct core cannot produce an off-curve result.
