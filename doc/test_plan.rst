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
                            stop and reset with jobs in flight, halted ring, ``ERROR`` of a ring
                            halted after its ring and queue have wrapped at different sizes,
                            descriptor read error, a failed message write captured with its
                            address while other writes are open, slots held by the scheduler
                            kept in the ring's in-flight count until released, with the ring
                            reset waiting for the last release
``dv/unit/sched``           every opcode and every malformed rule, per-ring order and exactly once
                            under random completion order from four engines over 64 rings, slot
                            exhaustion, four-record bursts, halted rings and ring clear, job-table
                            SECDED (a double-bit error in the descriptor word of a batch's first
                            job halting the ring with no record and no address), reorder link
                            errors (a single-bit error corrected on the walk
                            and by a scrub, an injected double-bit error halting the ring at its
                            job with no record, the jobs behind it left in their slots), reset in
                            traffic, a stalled DRBG or PKA queue beside the
                            other classes, PKA job fields with the opcode class, engine
                            watchdog timeouts of slow ESP, PKA and DRBG jobs (one timeout
                            record in ring order, the late done dropped, the slot held until
                            then and reported to the host with its ring, reports with unit and
                            ring) beside slow SA commands that stay
                            under the longer SA limit, a 4-ring 8-job build
``dv/unit/dma``             SG layouts, lengths from 1 byte to 64 KB, every alignment, 4 KB
                            crossings, interleaved slots on one stream, SLVERR and DECERR on first,
                            middle and last beats, short SG lists, soft reset and ``rst_n`` in
                            mid-transfer, DESC, HDR and SA reads past their own slots beside
                            lane reads that fill the bulk share (and a DESC read granted in the
                            cycle one returns), throughput with 200-cycle read latency and 10%
                            drops (flat reads and 1,400-byte 3-segment SG reads at 0.85 beats
                            per cycle or more), a read burst and a B held past the watchdog
                            limit (one timeout for the owning job, the next job clean, the late
                            response dropped)
``dv/unit/aes``             GCM at every key size against ``AESGCM``, inbound tag compare, CBC
                            blocks, back-to-back keys, random back-pressure, throughput. CTR
                            blocks on the HMAC port, offered in every cycle that a GCM stream
                            with gaps leaves idle, against the cryptography AES with their
                            fixed latency, and the GCM stream taken in the same cycles as
                            without them
``dv/unit/esp``             outbound and inbound GCM in tunnel and transport mode against scapy,
                            ESN, lifetimes, sequence exhaustion, ICV and padding errors, malformed
                            packets, bus errors, throughput. ``replay_tests`` checks the inbound
                            commit against a sequential judge written from the specification:
                            the window edge, ESN rollover, copies in flight, replays, ICV and
                            padding failures, hard limits in flight, numbers 0, 2^32 - 1 and
                            2^64 - 1, the two commit findings of the replay model, anti-replay
                            off, and random traffic on six SAs, with the final top, bitmap and
                            counters compared. ``esp_hmac_tests`` runs the HMAC class against the
                            real hash cluster (``esp_hmac_tb``) and a model of the lanes' HMAC
                            port: NULL and AES-CTR (every key size) with each HMAC in both
                            directions and both modes, ESN on and off, payloads of 0 to 1,500
                            bytes, a one-bit error in every ICV byte of each HMAC (ICV mismatch,
                            packet not counted), CTR packets with a flipped ICV or ciphertext
                            bit, inbound CBC with each HMAC and key size, and CBC packets with a
                            flipped ICV or ciphertext bit, a wrong pad length under a good ICV
                            and a ciphertext of part blocks, CBC output held until the AES pass
                            is full, outbound CBC with each HMAC and key size at odd source and
                            destination offsets (and no SA key left in the AES pass's chains
                            after the last job), every pad length, 32 packets under held and
                            then 30% W ready, 40 packets taken faster than they are chained (all
                            28 chains must hold a packet at once), read and write errors in
                            mid-packet, and
                            ``IV_DRBG`` jobs with good and fault words beside jobs that must
                            take none, HMAC states with an uncorrectable error (nothing
                            written to the destination), the
                            refused ciphers and HMACs, an output that does not fit, and the
                            1,400-byte rate with the cores' busy fraction and their idle cycles
                            by cause, also under the 200-cycle memory model with 10% ready drops,
                            and there also for inbound and outbound AES-256-CBC. For NULL and
                            inbound CBC the rate from the eighth completion on must reach the
                            25 Gb/s of target 2, and no chunk may wait at the cluster port
``dv/unit/sa``              AES core against FIPS-197, fills, hits under misses, evictions and
                            write-back, victim buffer with a held write-back, open mark and poison,
                            open marks beside a held write-back, HMAC tail reads behind queued
                            fills, the thrash fill rate (``ARR_LONG=1``),
                            write-back SLVERR, ``sa_add`` with wrap, seal and tamper checks, a
                            ChaCha20-Poly1305 SA and its cipher in the hit, rekey,
                            zeroize with pins, zeroize written while a fill opens its keys
                            with two misses or three ``sa_add`` commands queued behind it,
                            SECDED in tags and keys, scrubbing and injection
                            of the tags and the poison bitmap (``sa_scrub_tests``: a corrected
                            word written back, an uncorrectable tag repaired, a lost poison word
                            reported and every SA of it poisoned until ``sa_add``, a damaged
                            entry found again after ``sa_add`` replaced its SA leaving the new
                            SA alone, and scrubs
                            beside misses and evictions), the replay window read
                            and written through the ESP port and carried by evictions and fills,
                            and the PKA unwrap port (``unwrap_tests``): records of 8 bytes to the
                            RSA-4096 record and a padded length against RFC 5649, a corrupted
                            blob, another key, no key, a two-word blob and a zeroize in
                            mid-unwrap, and an ``sa_add`` and a fill that finish while the
                            longest record is unwrapped
``dv/unit/hash``            plain SHA-1, SHA-256, SHA-384 and SHA-512 of every length from 0 to 300
                            bytes and random lengths to 1,500 against ``hashlib``, HMAC with random
                            keys and each ICV truncation against ``hmac``, a one-bit ICV error in
                            every byte with equal cycle counts for match and mismatch, 32 contexts
                            interleaved under result back-pressure, results held until the credits
                            run out, reset in traffic, one idle cycle per block and SHA-256
                            throughput with every core busy, jobs aborted before and while their
                            blocks run (no result, every context free again), and an inbound
                            context missing one or both ICV halves on a context whose previous
                            job left a matching ICV, and HMAC key blocks compressed on the SA port beside
                            packet traffic, checked against the model's compression function and
                            then used as the states of HMAC jobs. With ``arr_sa_hmac`` on the SA port
                            (``test_hash_sa``): HMAC states for keys of every algorithm against
                            the model beside packet traffic, on an idle cluster and with the
                            31 other contexts held by packets, the states then keying HMAC jobs
                            checked against ``hmac``
``dv/unit/chacha``          ChaCha20-Poly1305 lane against ``ChaCha20Poly1305``: RFC 8439 AEAD
                            example, keystream from block 1, every length from 0 to 64 bytes,
                            random lengths to 1,500, AAD with and without ESN, a one-bit ICV error
                            in each byte with equal tag latency, back-pressure, reset in traffic,
                            throughput at 1,400 bytes
``dv/unit/err``             engine watchdog limits and their reset values, the 1,024-cycle tick,
                            engine timeout and held counts, timeout and fault-check reports passed
                            to the capture with their ring, per-ring halt state and cause cleared
                            by that ring's reset,
                            status counts against random done events, saturation and clear,
                            injection arming for each memory, scrub pacing, order and hold under
                            back-pressure, scrub result counts (several corrected chunks in one
                            result) and location (memory and index) from the job table, SA cache
                            and victim buffer ports, reset in traffic
                            with an access in the first cycle after it, and ``arr_ecc_ram_1r1w``
                            against a flip-count model under random owner reads and writes,
                            scrubs and injections (repair, dropped repair on a rewrite, stale
                            results, corrected chunks counted one by one)
``dv/unit/pka``             Montgomery products at 256 to 2,048 bits and squarings at 256 to
                            4,096 bits with edge operands against Python integers, adder and
                            shifter, loop and call-stack corner cases, RSA-1024 CRT with
                            its check and the public operation against ``pow``, a wrong dp or
                            dq, an input not below n, inputs that are multiples of p or q,
                            timing independence of the exponent and of the check's outcome, the
                            RSA-2048 cycle count for e = 65,537, 2^31 - 1 and 2^61 - 1, and
                            whole jobs with the testbench as DMA and key store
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
                            short, both failing in the start-up samples and held for 5,000 cycles
                            until a new instantiate, a failure in mid-job, uninstantiate and
                            zeroize mid-job, a write error, malformed sizes, reset in a job,
                            random-port rate, an entropy port that runs dry in a reseed (fault
                            words exactly 4,095 cycles after the DRBG began to wait, the model's
                            words once it resumes). The word arbiter alone: fault words kept
                            while offered, dropped once they are not, good words dropped on a
                            failure
==========================  =========================================================================

Top-level tests
---------------

The top-level tests in ``dv/tb`` drive ``arr_top`` through its ports only, with the memory
model of ``dv/tb/axi_mem.py`` (200-cycle read latency, or a latency drawn per burst from a
range, 10% ready drops on AR, AW and W, SLVERR and DECERR injection, held write responses
and held reads). The scoreboard checks
per-ring order, exactly once, status, output bytes and length, and that no outbound
sequence number is ever used twice, across resets too.

The model of ``arr_top`` takes most of the run time, so the testbench keeps Python off the
clock edges it has no business on. The clock toggles in the simulator, the memory model
counts cycles from the simulation time and sleeps on a rising valid while a port is idle,
and ``ClockCycles`` sleeps on a timer up to half a period before the edge it returns at
(``dv/common/clocks.py``, loaded ahead of every test module, unit tests too). The ready
drops are drawn from one seeded generator, three draws an edge for AR, AW and W, and the
ready seen at an edge follows the draw of two edges before, which is where the pause
generators of cocotbext-axi put them, so a seed drops the same cycles as before. Ready is
only redrawn while valid is held, which is when a drop can be seen. The first beat of a
read never comes before 200 cycles after its AR. Before, a burst that fell due in the cycle
the previous burst's last beat was taken could start a cycle early, depending on the order
in which cocotb woke two tasks.

The unit testbenches of the DMA, DRBG, ESP engine and SA cache model several ports with
random ready drops, and most of their models draw from one generator shared by several
tasks. A task that sleeps rejoins the queue of the next edge at its end, so it would take
another task's draws. Only tasks that draw nothing sleep between edges (the DMA's read
command senders and write-response receivers, the DRBG's request monitor and idle wait, the
SA error and scrub monitors). The others keep their wake-up on every edge and were made
cheaper instead: handles are looked up once, an input is written only when its value
changes, and the ESP model reads each output vector once an edge. Every case of these
testbenches keeps the simulated time it had, which shows that the stimulus is the same.
The PKA testbench already sleeps on its done and valid signals through its long jobs.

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
``top_sa_fill``                    misses over 64 rings, 512 SAs eight to a set (4,096 over all sets
                                   with ``ARR_LONG=1``) cycling through the cache and a second pass
                                   over some of them, fill and packet rate, record reads of the miss
                                   entries overlapping, every record's state after a flush-all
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
                                   checked for success against the model. Each of the three runs
                                   in a pytest case of its own after the same set-up. Every run
                                   prints the rate from the first doorbell and the sustained rate,
                                   which counts the 896 packets whose records follow the 128th
                                   over the cycles from that record's write to the last. The
                                   sustained rate must reach 100 Gb/s with both outer headers, and
                                   one ring must reach one lane's rate over the whole run
``top_ecc``                        single- and double-bit errors injected into the job table's
                                   descriptor and result words and into the SA state word under
                                   traffic, found by the scrubber and by the retirement read or
                                   the dispatch lookup; status counts against the records; an
                                   uncorrectable dirty outbound SA refused until ``sa_add`` with
                                   no sequence number reused and none taken by the refused jobs,
                                   which write nothing; the lane 0 key copy corrected on
                                   the key read and by the scrubber, and a double-bit key error
                                   failing the job that read it, with nothing written to its
                                   destination, and poisoning the SA; a replay
                                   window corrected while it keeps judging replays, a double-bit
                                   window found by the next dispatch read (that job fails and
                                   later packets are refused) and another found by the scrubber
                                   (``ECC_LAST`` memory 7); a victim buffer beat corrected on its
                                   ``sa_flush`` write-back (the table record holds the model's
                                   sequence number) and by the scrubber, and a double-bit beat
                                   failing the flush with uncorrectable memory error, poisoning
                                   the dirty outbound SA and located by the scrubber; double-bit
                                   HMAC states written by the fill of an outbound and an inbound
                                   NULL SA, each job failing with nothing written and the SA
                                   refused until ``sa_add``; a single-bit reorder link error
                                   under traffic on two rings (every record in order, one
                                   correction by the scrubber) and a double-bit one halting its
                                   ring with ``RING_LOST``, no record for the job or those behind
                                   it, the other ring completing, ``ECC_LAST`` memory 8 at the
                                   job's slot, and the ring back after a soft reset
``top_watchdog``                   an outbound job's lane read, and then its data write's B response,
                                   held past a DMA watchdog limit of 2,048 cycles while rings 1
                                   and 2 keep completing: the job completes once with timeout in
                                   ring order after earlier and before later jobs of its ring,
                                   the limit is met within a tick, the late response is released
                                   after the timeout and dropped, and the count, capture (with
                                   the ring) and ``WDOG_TIMEOUTS`` registers agree with the
                                   records. A B response held past an ESP limit of 4 ticks with
                                   the DMA watchdog off, while ``sa_add`` jobs complete on two
                                   other rings, and a public RSA-1024 job past a PKA limit of one
                                   tick beside ESP traffic (default build only): one timeout
                                   record, the capture naming the engine and ring, ``WDOG_HELD``
                                   at 1 until the late done and 0 after it, and later jobs on the
                                   same ring and engine equal to the model. A ``drbg`` job before
                                   instantiate captured as fault-check failure with its ring. A
                                   ``drbg`` job whose reseed finds the entropy port empty, past a
                                   DRBG limit of one tick: timeout record, late done dropped once
                                   samples return, and the next job's bytes following the late
                                   job's in the CTR_DRBG model. An SA fill read held past an SA
                                   limit of four ticks with the DMA watchdog off: timeout record,
                                   the capture naming the SA cache, ring 1's jobs posted after
                                   it completing once the read is released, and the SA serving
                                   later jobs. A
                                   failed completion write on ring 3 and an uncorrectable
                                   descriptor word on ring 5 shown in ``RING_HALTED`` and
                                   ``RING_LOST`` while ring 0 runs, each cleared by its own ring
                                   reset, and all three rings running after
``top_pka``                        no device key and a zeroize (private jobs fail their unwrap,
                                   public ones run), and target 3 (RSA-2048 against 400,000
                                   cycles) for e = 65,537 and for e = 2^64 - 1, the longest
                                   exponent the key record holds. The check raises the result to
                                   e, so the second key gives the longest check the block
                                   accepts. Every other RSA job and the refusals run in
                                   ``top_spec_pka``
``top_pka_ecc``                    P-256 and P-384 jobs that end before the ladder, through the
                                   scheduler's PKA class, the unwrap server and the random-word
                                   buffer: shared secrets with off-curve points and coordinates not
                                   below p, scalars of 0, n and n + 1, verify with an off-curve key
                                   and with r or s of 0, n or n + 1, jobs refused for want of random
                                   words before the DRBG is instantiated, corrupted and foreign
                                   wraps, unknown curves and sizes, operation bytes of the other ECC
                                   opcode, and read errors (default build only). Whole ECC jobs are in
                                   ``top_spec_pka``
``top_drbg``                       ``drbg`` jobs of 1 byte to 64 KB on three rings between ESP jobs,
                                   every byte replayed through the CTR_DRBG model with a short reseed
                                   interval, a stuck entropy source and its captured error,
                                   reinstantiate, zeroize, the entropy port through ``rst_n`` and
                                   soft reset with a sample held from the first cycle. Two
                                   instantiates whose start-up samples fail a health test, with
                                   a sample offered every cycle: the adaptive-proportion test at
                                   a cutoff of 17 (every third sample from 0 to 48 equal, so
                                   sample 48 fails) and the repetition count at its reset
                                   cutoff (21 equal samples from sample 300). For 6,000 cycles
                                   after each, ``DRBG_STATUS`` must read 0x2, no sample may be
                                   taken, the capture must hold unit 9 with fault-check failure
                                   and one error interrupt must have gone out, and a ``drbg``
                                   job must complete with fault-check failure and write
                                   nothing. The specification does not say how soon
                                   ``entropy_ready`` falls after the failing sample, so any
                                   count from that sample to the last start-up sample is
                                   accepted and the count is logged. A new instantiate on good
                                   samples then clears the failure, and a job's bytes follow
                                   the CTR_DRBG model
``top_hmac``                       ``sa_add`` of every HMAC pair with its own wrapped key material
                                   (wrapped lengths checked against the register header), refused
                                   in this build, and of pairs outside the specification's table
                                   (AES-GCM with an HMAC, AES-CBC, AES-CTR or NULL without one,
                                   unknown codes), none of them reaching the table, and a GCM SA
                                   behind them carrying packets
``top_hmac_esp``                   NULL with each HMAC in both directions, tunnel (IPv4 and IPv6
                                   outer) and transport, ESN on and off, payloads of 0 to 1,500
                                   bytes over scatter-gather on both sides, a one-bit error in every
                                   ICV byte of each HMAC followed by the genuine packets of the same
                                   numbers, and NULL rings beside GCM rings, against the HMAC model
                                   of the specification tests. AES-CTR with each HMAC and key size
                                   in both directions and modes, ESN on and off, a one-bit ICV error
                                   on each inbound SA, beside a GCM ring, and the same for inbound
                                   AES-CBC
``top_spec_chacha``                ChaCha20-Poly1305 ESP from the specification alone: every payload
                                   length from 0 to 64 bytes and longer ones to 1,500 in both
                                   directions and modes over IPv4 and IPv6, ESN rollover, sequence
                                   exhaustion, scatter-gather, a bad ICV byte in each of the 16
                                   positions, the replay window and bad padding, lifetimes, and
                                   ChaCha rings beside GCM rings, and ten SAs with three jobs each
                                   in a row (both refused in the reduced build)
``top_spec_pka``                   RSA-1024 jobs from the specification alone: CRT signatures and
                                   decryption against the ``cryptography`` package, verify and
                                   encrypt, a wrong dp, inputs not below n, every descriptor rule,
                                   bus errors on the key, input and result, corrupted wraps, any
                                   buffer alignment, a soft reset in mid-job, PKA jobs beside ESP
                                   traffic with an ``sa_add`` during the key unwrap (the ESP rings
                                   must finish first), and the ``pk_*`` refusals of both builds.
                                   The long stage (``ARR_LONG=1``) adds RSA-2048 and RSA-4096
                                   signatures, verify and encrypt, ECC descriptor rules and bus
                                   errors, and whole ECDSA and ECDH jobs on P-256 and P-384 (below)
``top_spec_hmac``                  AES-CTR, NULL and AES-CBC with each HMAC from the specification
                                   alone: every pair in both directions and modes, CBC payloads of
                                   12 to 64 bytes over scatter-gather, a bad ICV byte in each
                                   position of the 32-byte and 12-byte ICVs, the ``sa_add`` rules,
                                   and HMAC rings beside GCM rings
``top_chacha``                     ChaCha20-Poly1305 ``sa_add`` (and refusal of short keys), outbound
                                   in tunnel (IPv4 and IPv6 outer) and transport mode with ESN on and
                                   off at lengths around the block edges, inbound from scapy with an
                                   ICV error, a body error, bad padding and a wrong SPI, ESN rollover
                                   in both directions with a replay, ChaCha on two rings beside GCM
                                   on two others in both directions, and the outbound rate at 1,400
                                   bytes on four rings (default build only). In the build with
                                   ``CHACHA_EN=0`` the same cases expect every ChaCha ``sa_add`` to
                                   fail with malformed descriptor and no ChaCha job to succeed, while
                                   the GCM jobs beside them still do
``top_spec_reset``                 each reset alone in mid-traffic on six rings: ``rst_n`` for eight
                                   edges and for one (outputs low before that edge), and the soft
                                   reset, each with a register read and a doorbell held from the
                                   first cycle after. Every output is low in ``rst_n``. In the
                                   soft reset no read starts, a write that starts stores no byte,
                                   write bursts lacking beats under 90% W drops end with their
                                   ``wlast``, the reset waits for a held read and a held write
                                   response (also past the watchdog limit it clears), and
                                   registers, captured errors and armed injections are back at
                                   reset. Afterwards the SAs used before are found open in the
                                   table and refused until ``sa_add``, and an unused one carries
                                   on. Ring stop and ring reset with packets in the pipeline: the
                                   fetched jobs complete once and in order, the rest write
                                   nothing, nothing of the ring lands after the reset is done
                                   (also with a record write or an SA fill held), sequence
                                   numbers and the inbound window carry on from the jobs that
                                   ran, queue geometry ignores writes while jobs are in flight,
                                   the phase, interrupt count and timer start again, and the
                                   other rings keep going. A record write held past the watchdog
                                   limit halts its ring with the first undelivered index, as a
                                   bus error does, until the ring is reset. The entropy port takes no sample in
                                   either reset, and an instantiate written in the first access
                                   after each uses the held sample first. ``rst_n`` from
                                   power-up runs from six random initial states per build
                                   (``test_top_power_up``)
``top_spec_status``                every completion status from directed jobs against the model:
                                   lifetimes and sequence limits, each inbound rule in commit
                                   order, key unwrap failure from a wrong wrap, a tampered blob and
                                   zeroize, bus errors on reads, writes, a short and a misaligned
                                   SG list and a descriptor read, malformed descriptors and
                                   packets, DMA timeouts (inbound ones leave the window), double-bit
                                   errors in a result word, the SA parameters and the keys, one in
                                   a descriptor word that halts its ring until a ring reset, the
                                   injection rules (armed writes ignored, bits past the word, two
                                   chunks counted as two corrections), and a
                                   ``drbg`` job before instantiate, with ``STATUS_COUNT``, the
                                   first-error capture and its interrupt checked.
                                   A double-bit error in a descriptor word, with the two bits
                                   spread over the whole 121-bit word, on a 64-entry ring, on
                                   an 8-entry ring past its second wrap and behind four jobs of
                                   the ring held in flight, halts the ring with ``ERROR``
                                   naming the first descriptor whose record was not written.
                                   Nothing is written for the job or those behind it (jobs
                                   ahead that share its completion-queue write may be lost with
                                   it), ``RING_HALTED``, ``RING_LOST`` and ``RING_HALTS`` show
                                   the halt, another ring runs on, and the ring reset clears
                                   the queue state before the ring runs again from index 0.
                                   A completion message answered with SLVERR or DECERR, below
                                   and above 4 GB and with four rings' messages open at once,
                                   is captured as unit host and bus error with ``ERR_ADDR``
                                   the message address. No ring halts, ``STATUS_COUNT``
                                   still matches the records, and the ring's next record sends
                                   its message again.
                                   The CBC with HMAC statuses are a strict expected failure until
                                   the HMAC pairs are accepted
``top_spec_errors``                double-bit errors in an SA's state word, parameters, lane 0 key
                                   copy, HMAC states and tag, each met first by a job under
                                   traffic on another ring and each met first by the scrubber
                                   (parameters and tag in a way cleared by ``sa_delete``),
                                   with the job's record (uncorrectable memory error, ``info``
                                   0), its output buffer left as a pattern written before, the
                                   first-error capture, ``ECC_LAST`` and ``STATUS_COUNT``
                                   checked. Later jobs of the SA get what the specification
                                   gives: poisoned at once when the state word still names the
                                   SA, and otherwise by the next fill when the host record is
                                   open (``dv/model/ecc_rules.py``). ``sa_add`` brings each SA
                                   back with fresh numbers, and two scrub passes between the
                                   ``sa_add`` and its jobs must count the damaged words again
                                   without poisoning the new SA. A poison bitmap word with
                                   two bad bits, met by a lookup and by the scrubber
                                   (``ECC_LAST`` index 1,024 plus the word), fails every SA of
                                   its 64 until each is added again. A single-bit error in each
                                   injectable memory but the reorder links is counted once in
                                   ``ECC_CORRECTED`` while jobs read it corrected, and two bits
                                   in different chunks of a key, window and HMAC word count two.
                                   A reorder link word with one bad bit is counted once, and
                                   with two, met first by the scrubber while its job's write is
                                   held, it is reported (memory 8, the slot), and the
                                   retirement then halts the ring with ``RING_LOST`` set and
                                   nothing written behind it, while another ring goes on, until
                                   a soft reset frees the stranded jobs
``top_spec_cbc``                   AES-CBC and AES-CTR with HMAC from the specification alone:
                                   every cipher, key size and HMAC in both directions, tunnel
                                   (IPv4 and IPv6 outer) and transport (IPv4 with and without
                                   options, IPv6), ESN on and off with low-word rollovers, payloads
                                   of 0 to 1,500 bytes at odd source and destination addresses over
                                   flat buffers and SG lists of up to 16 entries with empty entries.
                                   A one-bit error in every ICV byte of each HMAC, the whole digest
                                   or a short ICV in its place, and the outbound length of each
                                   truncation. Pad bytes out of order and pad lengths past the
                                   payload (bad padding), 255 pad bytes (success), and CBC
                                   ciphertext that is not whole blocks (malformed descriptor, its
                                   number left free). Scripted numbers through the commit with ESN
                                   off and on: window edge, copies, an ICV failure far ahead that
                                   leaves the window, a wrong high word, with the flushed window
                                   compared. 64 CBC encryptions
                                   on four SAs of one cache set with 60% W drops, at least 28 of
                                   them open at once at the memory port (DR-4, DR-6). GCM on two
                                   rings at 48 Gb/s offered, alone and beside CBC and CTR HMAC rings,
                                   within 5% (design review case D). CBC IVs with ``IV_DRBG``:
                                   fault-check failure before instantiate and after a health test
                                   failure, and otherwise distinct blocks of the CTR_DRBG model's
                                   output. 40 CBC encryptions on six SAs with every key size and
                                   HMAC piled up behind a held W channel (more than 28 started,
                                   counted by their payload reads), then written at 50% W ready
                                   with a read and a write error among them, a 33 KB packet
                                   longer than the AES pass window, and GCM, CBC and CTR jobs on
                                   one ring whose records must come in order although later GCM
                                   packets are written first. A ring reset while the ring's CBC
                                   packets hold chains, beside CBC traffic on another ring: the
                                   fetched jobs complete once, the rest write nothing, and the
                                   ring's next packets carry on from the numbers used. An entropy
                                   port that stops in a reseed under 24 ``IV_DRBG`` jobs on ring
                                   0 (DR-12): a NULL and a CTR job on rings 1 and 2 rung behind
                                   them complete within the entropy bound over their healthy
                                   latency, and within 1,000 cycles of it once the bound has
                                   passed, the
                                   ``IV_DRBG`` jobs give good IVs and then only fault-check
                                   failures, and good IVs follow once samples return
``top_spec_target2``               target 2 (``make perf``): 512 outbound and 256 inbound 1,400-byte
                                   AES-256-CBC HMAC-SHA-256 tunnel packets over 64 rings with
                                   200-cycle reads and 10% drops on AR, AW and W, from the first
                                   doorbell to the last record write, outbound against 25 Gb/s and
                                   inbound reported
``top_corners``                    five SAs of one cache set used in turn (four outbound, one
                                   inbound) and a fifth SA beside four kept busy, zeroize with
                                   jobs in flight and jobs rung in while it runs, SLVERR on two
                                   descriptor reads beside two other rings, a failed write-back
                                   of a dirty SA poisoning it until ``sa_add``, write errors on two
                                   ``drbg`` jobs and a health test failure in the middle of one.
                                   A zeroize written 100 to 600 cycles after the doorbell, with
                                   reads answered in 5 to 120 cycles, in ten trials: seven while
                                   the jobs of three unused SAs fill one after another, and
                                   three while two ``sa_add`` commands run on one ring, with a
                                   job behind each, and three misses wait on another. In each
                                   trial ``ZEROIZE_BUSY`` must clear within 20,000 cycles of the
                                   write (twice the time the seven jobs and commands, the
                                   write-backs and a pass over the cache take one after
                                   another), the device key must read unloaded, every job and
                                   command must complete once with key unwrap failure or with
                                   success and the model's bytes, and the rings must drain.
                                   Jobs then fail their unwrap until the device key is loaded
                                   and ``sa_add`` gives the SAs new keys, after which they
                                   succeed. A trial that hangs is reported and followed by a
                                   soft reset, so the later trials still run
``top_spec_sa``                    the SA cache's fill path from the specification alone: twelve
                                   SAs thrashing two sets on four rings with every write-back
                                   answered late and one held while its SA misses again, a
                                   write-back answered late with SLVERR while the rest of its set
                                   keeps filling, an open mark answered with SLVERR on a fresh SA
                                   and on a refill that waited for its held write-back (each SA
                                   poisoned until ``sa_add``), ``sa_delete`` and ``sa_add``
                                   between bursts of an SA's jobs while its write-back and then
                                   its open mark are held, ``sa_flush`` behind a refill waiting
                                   for its mark, and AES-GCM beside NULL with each HMAC in one set
                                   both ways, with one HMAC blob damaged where only the tail read
                                   fetches it. Each case watches the table writes on the port and
                                   requires the open-mark order (a mark after every earlier
                                   write-back of its SA is answered, a write-back after its mark,
                                   where the two use different AXI IDs), and reads every record
                                   back after a flush. The SAs share a set by the SA unit
                                   testbench's index hash, which the specification leaves open,
                                   so the thrash cases also require more fills than SAs
=================================  ================================================================

Builds and CI time
------------------

Every top-level case runs in the shipped default build. The reduced build (``PKA_EN=0
CHACHA_EN=0``) differs from it in the ``pk_*`` route of the scheduler, the PKA's DMA stream and
random-word port, the key unwrap server, the ChaCha class and key share of the ESP engine and
the ``CONFIG`` register, so it runs only the cases that reach those parts, listed in
``REDUCED_CASES`` in ``dv/tb/test_top.py``:

==================  ==========================================================================
Reason              Cases in the reduced build
==================  ==========================================================================
refusals            ``top_spec_pka.pk_opcodes_refused``,
                    ``top_chacha.chacha_sa_add``, ``top_spec_chacha.refused_sas_in_runs``
next to the gaps    ``top_spec_pka.pka_beside_esp``, ``top_spec_chacha.chacha_and_gcm_rings``
                    (the classes and streams beside the missing PKA and ChaCha lane)
resets, power-up    ``top_regs`` (both), ``top_spec_reset.rst_n_mid_traffic_rings``,
                    ``top_spec_reset.soft_reset_mid_traffic_rings``, ``test_top_power_up``
engines kept        ``top_esp.outbound_modes`` (AES-GCM, whose key port is not shared in this
                    build), ``top_hmac_esp.null_beside_gcm`` (hash cluster),
                    ``top_drbg.jobs_with_esp_traffic`` (DRBG)
==================  ==========================================================================

Where two modules hold the same kind of case, the reduced build runs one of them:
``top_chacha.chacha_mixed_with_gcm`` repeats
``top_spec_chacha.chacha_and_gcm_rings``, and ``top_resets`` repeats the two ``top_spec_reset``
cases. ``top_esp.inbound_modes`` runs the same AES-GCM lanes as ``outbound_modes``. All of
them still run in the default build.

The top-level models make only the ports of ``arr_top`` public (``dv/common/top_ports.vlt``).
Verilator treats a public net as one the testbench may write, so it cannot optimize the net
away and it evaluates every process that reads the net again in its input region, which runs
at every evaluation, at least twice a clock cycle. With every net of ``arr_top`` public that
region took about 12% of an idle run, and with the ports alone it takes under 1%. The unit
models still make every signal public, because their testbenches read RAMs and internal
signals by name.

Verilator evaluates every ``always_comb`` block on every cycle, busy or idle, so a loop over
the bits or entries of a large array costs simulation time in every cycle even where synthesis
makes a small decoder of it. Such logic is written with shifts or with one indexed access per
reader (the SECDED RAM's injection mask, the SA lookup's pin counts, the replay window's range
masks), and a wide datapath whose result is only captured under an enable is computed inside
the enabled flop block (the GHASH multiplier's products). With these changes an idle top-level
model runs about 3,200 cycles per CPU-second instead of 1,700 on the shared machine, and
target 1 over IPv4 takes 72 CPU-s instead of 111.

The whole of ``.ci/run`` must fit in 25 minutes on 8 cores and 75 minutes on 2, so a new
top-level case carries only the traffic its checks need. The target measurements keep their
full size. ``top_replay.replay_after_eviction_with_held_writeback`` evicts its inbound SA with
eight SAs of the same set by the SA unit testbench's hash, and falls back to the 1,100 SAs of
its first version only while the SA's write-back has not shown up, so it still checks the
eviction under a held write-back and the replays after it. ``top_sa_fill.fill_reads_overlap``
uses 32 sets of eight SAs and refills 64 of them, half its first size: every SA still
outnumbers the four ways of its set, the second pass still refills from written-back records,
and the record reads overlap six deep in the first 46,000 cycles, where two are required.
``top_traffic.sa_misses_and_evictions`` takes eight SAs in each of 40 sets by the same hash
instead of 1,100 SAs spread over the cache, so the last four rounds evict the first four. The
first SA is still written back twice under its held write-back and read again from the table,
and the tampered SA and the 120 repeated SAs are checked as before.

``make test`` starts the slowest cases first (``SLOW_CASES`` in ``dv/conftest.py``, the 40
longest of the last run on two CPUs, 245 s down to 39 s). Every other case keeps the
collection order, unit cases ahead of top-level ones, so a long top-level case missing from
the list starts near the end and holds the run open. Replayed on eight workers with the
measured times (the rest of the cases share the remaining time), the run ended at 829 s
with the old list, where the target 2 and target 1 runs and several PKA cases sorted last,
and at 808 s with the new one, against a mean load of 800 s. The longest case (target 4,
245 s) is far shorter than the run, so no case is split. A mutant row runs its fastest
killer first and stops at its first failing testcase (RTL mutants, Running).

Models are built once per source hash in ``build/`` and compiled through ccache. The sources
are named to Verilator relative to the model's folder, because Verilator writes each source's
path into the C++ of every assertion message. With absolute paths a mutant's copy of the tree
missed the cache for about a quarter of its files (29 of the DMA's 138, 11 of the ESP engine's
94) and compiled them again. A fresh clone builds 24 models: the two shipped top-level models
in the build stage, then 21 unit models and the memory model's loopback in ``make test``. Three
units are built at two
sizes (``arr_host`` and ``arr_sched`` with 4 rings and 8 jobs, ``arr_err`` with 8 jobs), and
each small build checks what only a small pool shows (slots that are never shared, the
job-table walk wrapping several times, the engine watchdog), so none is dropped.

The ``top_spec`` modules are written from the interface specification without reading the
RTL. Their models are ``dv/model/aead.py``, which builds each ChaCha packet itself and requires
scapy to give the same bytes, ``dv/model/pk.py``, which builds the key records from the
specification's layouts and takes every result from Python integers or the ``cryptography``
package, and ``dv/model/hmac_spec.py``, which builds HMAC packets itself and requires scapy to
agree in both directions. Inbound, scapy is followed only up to its ESP layer, because its
decryption then dissects the payload by protocol and rebuilds some payloads (an empty UDP
datagram gains a header). CBC IVs from the DRBG are matched against the CTR_DRBG model by
``dv/model/drbg_iv.py``. An ECDSA signature uses a random nonce, so it is checked by verifying
it with the package. Its nonce k is then recovered from the signature with d and must be
made of words of the CTR_DRBG model's output as the specification's ECC jobs section
says. The specification does not fix the random port's request size, and other jobs
take words in between, so ``pk.find_nonce`` tries the request sizes of ``drbg_iv`` and
any rising choice of the first 24 blocks, with each word read big-endian. Until an engine's sources are in the top level's file list, the default
build refuses its jobs and these cases are strict expected failures there.

The replay model (``dv/model/replay.py``) judges each SA's inbound jobs in dispatch order
by the rules of the interface specification. Where jobs of one SA come from several rings
the order is free, so after the run a search over the interleavings of the rings must
find one commit order that gives every status seen. Each committed window is also read
back after ``sa_flush`` and compared bit for bit.

Long-stage PKA cases
--------------------

Whole ECC jobs, RSA-2048 and RSA-4096 run at the top level only in the long stage
(``ARR_LONG=1``, or ``make pka-long`` for the PKA cases alone), because the top-level model
simulates only about 1,400 cycles a second on a shared machine (the P-256 case ran 5.55
million cycles in 3,958 s). A profile of that run puts 97% of the time in the Verilator
model, which evaluates the idle lanes and SA store every cycle, so a faster testbench
does not help. Each case runs its jobs one after another on ring 60, and the
PKA takes them in fetch order.

==================================  ==============================================================
Case                                Jobs and checks
==================================  ==============================================================
``ecdsa_and_ecdh_p256``             ECDSA sign (the signature verified by the ``cryptography``
                                    package and its nonce found in the DRBG's output), verify of a
                                    package signature and of one with a bit of s flipped, ECDH key
                                    generation and shared secret against the package, and an
                                    off-curve point as the shared-secret peer and as the verify key
``ecdsa_and_ecdh_p384``             the same on P-384 without the second verify and the key
                                    generation, whose paths the P-256 case takes (a P-384 verify
                                    is about 2.9 million cycles)
``ecc_rules_and_errors``            sign and key generation before the DRBG is instantiated
                                    (fault-check failure) beside a whole verify that needs no
                                    random word, the ECC descriptor rules, a corrupted wrap, bus
                                    errors on the key, input and result, and a key generation
                                    after them
``rsa_2048_and_4096``               RSA-2048 and RSA-4096 CRT signatures against the package, an
                                    RSA-2048 verify and an RSA-4096 encrypt
==================================  ==============================================================

The RSA-2048 signature also runs in ``top_pka.target3_rsa2048`` in ``make test``, which
checks it against the package. ``top_pka.target3_rsa2048_long_exponent`` checks its result
as well, but it is a strict expected failure while target 3 is missed for e = 2^64 - 1, so
it cannot show a wrong result.

Planned tests
-------------

These cases need parts that are not built yet, or were found by the protocol models or
by reading the plan, and are kept here until their test exists.

* RSA-3072 in the PKA unit testbench (the front end accepts it, but no test runs it yet).
* A memory that never answers one ID, timing out each of its bursts in turn, is not
  tested at the top level yet.
* A double-bit error in the SA parameters or an SA tag found first by the scrubber in a
  live entry. The block reads both while it serves the job whose fill wrote them, so
  ``top_spec_errors`` meets them first by the scrubber only in a way cleared by
  ``sa_delete``. Keys and HMAC states reach the scrubber first through a fill whose job is
  refused at dispatch for its output size, which reads neither.
* Whole P-256 ECDSA and ECDH jobs at the top level in ``make test``.
  ``top_spec_pka.ecdsa_and_ecdh_p256`` holds the fewest jobs its checks need (about 5.5
  million cycles), which would fit the per-landing budget of about 5 minutes only with a
  model that runs about 18,000 cycles a second.
* A computed point that fails its on-curve check inside a job (fault-check failure). The
  unit tests reach the check only through ``EC_TO_AFFINE`` with a point at infinity,
  because a correct core cannot produce an off-curve result.
