Design review
=============

The architecture plan was reviewed before design work started. Each case below was
worked through the plan step by step and shows a fault that the plan had at the time.
The plan has since been changed as the fix column says. A test marked "planned" has not
been written yet, and its name goes into the table when it lands.

Faults found in the plan
------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 32 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Inbound dispatch infers the ESN high word and pre-checks the replay window, but the
       sequence number sits in the packet in host memory and nothing has read it by
       dispatch time, so every inbound job stalls.
     - high
     - After SA lookup each inbound job reads its packet's first beats (up to 96 bytes)
       on the HDR stream. A parser finds the ESP header, checks the SPI against the SA
       and extracts the sequence number.
     - ``top_esp.inbound_modes`` (tunnel and transport, IPv4 with options, IPv6) and the
       SPI mismatch of ``inbound_errors`` in ``dv/unit/esp``. The sequence number read
       there drives the pre-check in ``window_edge``, ``esn_rollover`` and
       ``duplicates_and_failures`` (``replay_tests`` in ``dv/unit/esp``)
   * - DR-2
     - A dirty outbound SA is evicted and its write-back waits on a busy W channel. A new
       miss on the same SA reads the stale host record, because AXI does not order a
       read behind a write, and sequence numbers (the GCM IVs) are reused. Inbound, an
       old window comes back and a replay succeeds. A write-back that gets SLVERR, or a
       tag error that hides which SA was dirty, has the same effect.
     - high
     - An 8-entry victim buffer holds each evicted entry until its write-back is
       acknowledged. A miss on an SA held there reads the host record for its
       parameters and keys and restores the state and window from the newest held copy.
       The open mark of the refill never overtakes that write-back, and the SA's jobs
       start once the mark is acknowledged. A write-back or mark error poisons the SA.
       Every SA state word carries a copy of the SA index and the valid and dirty bits.
       Inbound SAs whose window is lost are poisoned too.
     - ``victim_restore_on_held_writeback``, ``open_mark_beside_held_writeback``,
       ``open_mark_slverr_poisons``, ``writeback_slverr_poisons`` and
       ``ecc_tag_and_keys`` in ``dv/unit/sa``. The replay half is
       ``inbound_window_after_held_writeback`` in ``dv/unit/sa`` (the window written by
       the ESP port comes back from the victim buffer while the write-back is held), and
       ``top_replay.replay_after_eviction_with_held_writeback`` at the top level
   * - DR-3
     - ``sa_delete`` and ``sa_add`` for SA 4097 run in the SA command queue while an
       earlier ``esp_out`` fill for 4097 is outstanding and a later ``esp_out`` looks up
       the old entry. Packets leave under the old key with success, and a later
       write-back overwrites the new host record.
     - high
     - SA commands pass the lookup in order as a barrier for their SA. They wait for
       misses and pins on the SA, cancel the old entry's pending write-back, update the
       cache entry and the host record together, and then release the jobs behind them.
     - ``top_traffic.rekey_under_traffic`` (one ring and two rings), and
       ``rekey_under_traffic``, ``add_behind_delete`` and ``add_clears_poison`` in
       ``dv/unit/sa``
   * - DR-4
     - Two CBC jobs interleave bursts on one lane stream. Job A's source starts at byte
       5, so 27 bytes of A are still in the stream's merge register when a burst of job
       B arrives and is merged with them. Both jobs complete with success over the wrong
       data.
     - high
     - Realignment state is kept per job context, that is per stream. CBC encrypt is
       chained in the HMAC framer's AES pass, so its jobs are read and written whole on
       the framer's own stream like every other job.
     - ``interleaved_slots`` in ``dv/unit/dma`` (six jobs on their own slots cut into
       128-byte commands on one stream), ``cbc_outbound`` in ``dv/unit/esp`` (CBC
       packets at odd source and destination offsets), and
       ``top_spec_cbc.cbc_28_in_flight_w_backpressure`` (64 CBC encryptions with their
       own byte offsets and SG layouts)
   * - DR-5
     - Eight tenants stop draining their completion queues. Their done jobs hold
       8 x 32 = 256 slots and fetch stops on all 64 rings. A ring halted by a bus error
       on its completion queue never finishes ``ring_reset``.
     - high
     - Fetch reserves a completion-queue entry for every job. Each ring owns two job
       slots and the rest are shared. The reset of a halted ring waits only for the data
       writes of its jobs, drops the undelivered records and keeps the first undelivered
       descriptor index.
     - ``make model`` (ring_commit), ``top_traffic.completion_queue_full``,
       ``top_errors.cq_write_error_then_ring_reset``
   * - DR-6
     - Target 2 keeps 6 to 8 CBC packets per lane in flight, each holding up to a
       512-byte partial write burst. The 2 KB egress buffer fills with no burst complete
       and the lane deadlocks, for certain with all 28 slots active. The 4 KB ingress
       buffer has the same problem.
     - high
     - CBC encrypt runs in the HMAC framer, whose egress writes one packet at a time in
       order from its 1,024-beat output queue, so no partial burst of one packet waits
       behind another's.
     - ``cbc_outbound_w_backpressure`` in ``dv/unit/esp`` (32 packets with the W ready
       held low and then in 70% of the cycles) and
       ``top_spec_cbc.cbc_28_in_flight_w_backpressure`` (at least 28 jobs open at once,
       60% of W beats held off)
   * - DR-7
     - Every miss ran an AES Key Wrap unwrap (6n serial AES operations, 450 to 1,800
       cycles) on the one iterative core, so fills were limited to about one per 400
       cycles. With many SAs the cache thrashes and target 1 falls to about 69 Gb/s.
     - high
     - ``sa_add`` unwraps once and seals the key material with AES-SIV under a table key
       derived from the device key, with the SA index as associated data. A fill opens
       it in 2n+1 AES operations.
     - ``thrash_fill_rate`` (``ARR_LONG=1``) and ``sa_add_delete_and_key_failures``
       (corrupted wrap, tampered sealed blob) in ``dv/unit/sa``
   * - DR-8
     - An inbound SA has 999,999 of its 1,000,000-packet hard limit committed. Twenty
       packets pass the dispatch check together and all commit with success, past the
       limit.
     - medium
     - Hard limits are checked again at commit against the committed counters. The
       dispatch check is only an early reject.
     - ``make model`` (replay_pipeline), ``inbound_lifetimes`` in ``dv/unit/esp`` (hard
       limit of 4 with 8 packets in flight), ``lifetime_in_flight`` (this case, and a byte
       limit) and ``lifetime_hides_high_word`` in ``replay_tests``, and
       ``top_replay.hard_lifetime_in_flight`` at the top level
   * - DR-9
     - Job A misses into a set whose four ways carry steady traffic. Each new hit pins a
       way before the last pin drops, so A waits on later jobs without bound.
     - medium
     - The victim way is reserved when the miss is taken, and new hits on it wait behind
       the miss.
     - Five SAs in one set, continuous traffic on four, the fifth checked to complete
       within a bound (planned)
   * - DR-10
     - Target 1 has only about 3% margin on the W channel with an IPv4 outer header. An
       IPv6 outer header, or an ICV written in a separate late burst, adds a beat and
       leaves almost none.
     - medium
     - The ICV or tag always leaves in the packet's final burst. Completion records go
       four to a burst, interrupt messages at most one per 32 records, AW runs ahead of
       W, and W has no idle cycle between bursts. The target is measured with IPv4 outer
       headers and the IPv6 figure is reported.
     - ``dv/tb/test_perf.py::test_perf_target1`` in ``make test`` (IPv4 100.1 Gb/s, IPv6
       99.0 Gb/s, W carrying a beat on 97.7% of the cycles it may)
   * - DR-11
     - An eight-stage ChaCha20 ring gives exactly 512 bits of keystream per 10 cycles, so
       with the Poly1305 key block a 1,400-byte packet moves only 487 bits per 10 cycles.
     - medium
     - A ten-stage ring holding ten blocks (640 bits per 10 cycles raw, 610 at 1,400
       bytes), with Poly1305 sized for five blocks per 10 cycles.
     - ``test_chacha.py::test_chacha_lane`` (``throughput_1400``, lane alone: 608.7 bits
       per 10 cycles) and ``test_top.py::test_top`` (``top_chacha.chacha_outbound_rate``,
       top level, four rings: 587.7 bits per 10 cycles)

The same review found no fault in these cases: a bus error on a read or write with other
jobs of the stream in flight, SLVERR on a job's last write response (the record waits for
it), ESN low-word rollover and out-of-order packets at the window edge, a ring reset with
packets mid-pipeline, sequence exhaustion, the RSA-2048 budget (about 280,000 cycles at
full occupancy), and the SHA, AES, GHASH and DMA timing at 480 MHz. Zeroize with jobs in
flight was not worked through, because the plan did not yet describe it in enough detail.

The protocol models later found two faults in the DR-5 fix (the reset of a halted ring)
and two in the plan's commit rules for inbound packets. They are described in the
protocol models document, section "Findings". The two commit findings are directed
tests in ``dv/unit/esp`` (``replay_tests``): ``high_word_changes`` and
``lifetime_hides_high_word``. All four run at the top level in ``top_replay`` (the
tests whose names begin with ``finding_``).

Further cases from the plan
---------------------------

These cases were found by reading the revised plan. All four have been fixed in the design
and are exercised by the tests named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 12 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - State
     - Test or run
   * - A
     - ``rst_n`` is asserted while SAs are dirty in the cache. Their sequence counters are
       lost, and the next fill of such an SA loads the older host record, so outbound
       sequence numbers are reused.
     - high
     - Before an SA's state can first become dirty, its host record is marked open, and
       the SA waits for that write to be acknowledged. A write-back clears the mark. A
       fill that finds the mark set loads the SA as poisoned.
     - fixed
     - ``top_resets.rst_n_mid_traffic``, ``top_resets.soft_reset_mid_traffic``, and
       ``reset_mid_traffic`` and ``open_mark_poisons`` in ``dv/unit/sa``
   * - B
     - Eight write-backs fail and their poisoned entries fill the victim buffer, so every
       later eviction waits and every ring stalls. Four poisoned SAs resident in one set
       block every miss to that set.
     - high
     - Poison is kept in an on-chip bitmap with SECDED, one bit per SA index, checked at
       lookup and cleared by a successful ``sa_add``. The poisoned way or victim entry is
       freed.
     - fixed
     - ``failing_page_does_not_stall`` (eight failing write-backs in one 4 KB page) and
       ``writeback_slverr_poisons`` in ``dv/unit/sa``
   * - C
     - ``rst_n`` is asserted in the middle of a write burst. The memory still expects the
       old burst's beats, so the first new write data lands at the old address, and read
       beats of the old bursts come back under an ID that is in use again.
     - high
     - A block soft reset is added as a register command. It keeps the AXI front end
       running, completes accepted writes with all strobes low and discards responses to
       requests issued before the reset. ``rst_n`` may be asserted only together with a
       reset of the memory path.
     - fixed
     - ``soft_reset_mid_transfer`` in ``dv/unit/dma`` (memory not reset, no stray write,
       no stale read data) and ``top_resets.soft_reset_mid_traffic``
   * - D
     - Inbound AES-CBC with HMAC reaches about 7 Gb/s instead of 25. CBC decrypt runs as a
       streaming job with one context per lane stream, HMAC is serial within a packet,
       and GCM jobs wait behind these jobs in the same dispatch class.
     - high
     - Streaming HMAC jobs get interleaved per-packet slots with their own windows and
       realignment state, and a dispatch class of their own, apart from GCM. The hash side
       is built: 32 interleaved contexts with their own block buffers, tested in
       ``dv/unit/hash`` (``interleaved_contexts_backpressure``). The HMAC class runs NULL,
       AES-CTR and AES-CBC in both directions. Its CTR and CBC decrypt blocks enter a lane
       only in input cycles that the GCM stream leaves idle, and the lane takes every one,
       so the lane never stalls on them. Outbound CBC is chained in the HMAC framer's AES
       pass and uses the same port (next section).
     - fixed
     - ``hmac_port_beside_gcm`` in ``dv/unit/aes`` (the GCM stream is taken in the same
       cycles with and without CTR and CBC decrypt blocks offered in every cycle that it
       leaves idle), ``top_hmac_esp.ctr_every_hmac`` and ``cbc_inbound_every_hmac``
       (beside GCM), ``top_spec_cbc.gcm_rate_beside_hmac``, and target 2 in both
       directions in ``dv/tb/test_perf.py`` (``test_perf_target2``)

Outbound CBC through the HMAC port and the squaring path
---------------------------------------------------------

Two later changes of the architecture were reviewed in the same way, from the requirements,
the architecture, the interface specification and the README, without the RTL. The first
runs outbound AES-CBC through the lanes' HMAC port in the HMAC framer's AES pass, with 24
chains (28 since the review) taking turns on a 2,048-block window, instead of through the
lanes' CBC slots. The second adds a squaring path to the Montgomery lanes, the ``SQR``
opcode and chained products whose (b0 n') comes from the previous product's last row.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 32 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-12
     - The DRBG is instantiated with ``DRBG_RESEED_INTERVAL`` 2, and once its buffers are
       full the entropy port stops delivering, which no health test sees. Of 24 outbound
       CBC jobs with ``IV_DRBG`` 15 complete, and the next one waits at the HMAC ingress
       for a word that needs a reseed. A NULL job and a CTR job on two other rings wait
       behind it, because the ingress starts jobs in order, until ``WDOG_ESP`` passes or
       the entropy port delivers again.
     - medium
     - Once ``entropy_ready`` has been high for 4,095 cycles without a sample, the random
       port gives fault words until the next sample, so the waiting ``IV_DRBG`` job fails
       with fault-check failure and the jobs behind it go on. ``DRBG_STATUS`` stays 0x5 and
       ``drbg`` jobs still wait for their reseed. The rule is in the interface specification
       (DRBG registers, Ordering), the counter in ``arr_drbg``, and ``arr_esp`` is unchanged.
     - ``top_spec_cbc.iv_drbg_entropy_stall``, and ``random_port_on_stalled_entropy`` in
       ``dv/unit/drbg``
   * - DR-13
     - Outbound CBC jobs run on 24 SAs and complete, then zeroize is written. Each chain
       still holds its last packet's AES key in flops, because nothing clears a chain when
       it is freed or on zeroize. No port reads them.
     - low
     - A chain clears its key when the result of its last block is back. The keys that ride
       through the lanes' round stages are older than this change and are not cleared.
     - ``test_esp_hmac[cbc_outbound]`` in ``dv/unit/esp`` reads the chain key flops after
       the last job
   * - DR-14
     - An RSA-2048 private job whose key has e = 2^31 - 1. The check raises the result to
       e on lane 0 alone at 2,048 bits, 30 squarings and 30 products instead of 16 and 1
       for e = 65,537, about 43,700 cycles more. The PKA core took 404,668 cycles (361,494
       for e = 65,537), so the job misses target 3 by about 25,000 cycles at the top level.
       The target does not restrict e, and any e with about 17 or more ones after its
       leading one misses.
     - medium
     - The check reduces m mod p and mod q and raises both to e side by side on the two lanes
       at 1,024 bits, against c mod p and c mod q. The core then takes 351,102 cycles for
       e = 65,537, 362,370 for e = 2^31 - 1 and 379,380 for e = 2^61 - 1. With the
       20,700 cycles outside the core, e = 2^64 - 1 would come to about 401,800 at the
       top level (worked from these figures, not measured), so the largest exponents
       remain open.
     - ``rsa_crt_2048_long_public_exponent`` and ``rsa_crt_2048_long_exponent_target``
       (``ARR_LONG=1``) in ``dv/unit/pka``, and before the fix a one-off run on the
       ``arr_pka_core`` model with ``make_key(rng, 2048, e=2**31 - 1)``
   * - DR-15
     - The DRBG is not instantiated and the HMAC framer is kept full by a held W channel.
       An outbound CBC job with ``IV_DRBG`` on another ring is fetched, then the DRBG is
       instantiated and W released. The job completes with success, where the model,
       judging at submission, expects fault-check failure. A health failure or zeroize in
       between does the reverse. The specification did not say at which point the job
       meets the DRBG state.
     - low
     - The interface specification (Ordering) states that the block is taken when the
       ESP engine starts the payload, and that the outcome of a job in flight across an
       instantiate, health failure, zeroize or uninstantiate is free. The job-level model
       still judges at submission, which no test of the suite reaches.
     - a one-off top-level run, not in the suite: the job, fetched before the
       instantiate, completed with success and ``out_len`` 404

The review found no fault in these cases of the HMAC port design. Two outbound packets of
one SA on two rings get their numbers in dispatch order, which is also the framer's order,
and each has its own chain and IV. A chain holder other than the youngest has all its
remaining blocks in the window, so a full window always has at its head a block that a chain
can take, and a packet longer than the window streams through it because done entries leave
one at a time. With every chain busy the intake waits at the next first data block, and each
chain holder can still finish. The egress (32 jobs), the 1,024-beat output queue, the window
and the intake fill in turn under write backpressure, and nothing waits the other way. A
read or write bus error, a DMA timeout, a ring reset or an ICV failure lets the packet run
through the pass and free its chain, and the egress drops the output. A fault word fails the
job with its number kept, as specified. DR-4 and DR-6 no longer apply to outbound CBC,
because the LANE3 egress writes one packet at a time and realigns per command. Whether a
chain freed by a returning result can be taken in the same cycle is not stated, and it is
exercised by the top-level cases below. The target 2 budget holds: 24 chains at one block
per 32 cycles give 0.75 blocks per cycle (one 88-block packet every 117 cycles, 45.8 Gb/s,
and 28 chains 53.4 Gb/s), and the hash cluster gives one packet every 195 cycles (27.6 Gb/s)
against the 215 cycles of 25 Gb/s, with about 13 chains busy. The window holds about 22
packets of 1,400 bytes, so the chains beyond 22 add rate only for shorter packets, and the
hash stays the limit. The IV supply (8 words per refill of about 180 cycles, or about one
word per 156 cycles beside a 64 KB ``drbg`` job) covers one word per 215 cycles.

For the squaring path the review found no fault in these cases. ``SQR`` is chosen by the
position in the fixed-window schedule, and whether a product is chained depends only on its
B, its modulus, its size and the instructions before it, never on the window value that
selects A. In the ECC ladder every product is followed by an adder pass, so none is chained
and the swap bit never decides a chain. The inversions chain their products over the bits of
p - 2 or n - 2, which are public. The row sums of the squaring (245, 849 and 3,233 cycles at
17, 33 and 65 words) agree with the 268, 872 and 3,256 cycles given, the squaring bound of
6N in the accumulator still leaves a result below 2N for R > 4N, and every private result is
checked before the job front end copies it out. For e = 65,537 target 3 holds: about 1,024
chained squarings of 250 cycles and 274 products of 294 cycles per half, both halves side by
side, and the check's 16 squarings and 3 products at 2,048 bits (before the DR-14 fix), come
to about 353,500 cycles before the adder passes, against 361,494 measured on the core and
382,197 at the top level.

Top-level cases for these outbound CBC situations are in ``top_spec_cbc``, and both pass.
``cbc_chains_full_mixed_ring`` piles 40 outbound CBC packets on six SAs of every key size
and HMAC behind a held W channel (39 had their payload read while no job could finish,
against 28 chains) and writes them at 50% W ready with a read and a write error among them.
A 33 KB packet then fills the window while its chain waits, and GCM, CBC and CTR jobs are
mixed on one ring, where GCM packets were written before earlier CBC packets (ten such
pairs) and every record still came in order. ``cbc_ring_reset_holding_chains`` resets a ring
with 12 CBC jobs in flight beside another ring's CBC traffic. Both run in the default build
in ``make test``, and a one-off run of each on the reduced build (``PKA_EN=0 CHACHA_EN=0``)
passed as well.
