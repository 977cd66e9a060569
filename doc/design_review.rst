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

These cases were found by reading the revised plan. Cases A, B and C have been fixed in
the design and are covered by the tests named. Case D is fixed for AES-CTR and inbound
AES-CBC, and its outbound CBC part is written into the specification and the test plan.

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
       AES-CTR and inbound AES-CBC. Its CTR and CBC decrypt blocks enter a lane only in
       input cycles that GCM does not use and only when their results have room, so the lane
       never stalls on them. Outbound CBC is not built yet.
     - fixed for CTR and inbound CBC, specified for outbound CBC
     - ``hmac_port_beside_gcm`` in ``dv/unit/aes`` (the GCM stream is taken in the same
       cycles with and without CTR blocks offered every cycle),
       ``top_hmac_esp.ctr_every_hmac`` and ``cbc_inbound_every_hmac`` (beside GCM).
       Target 2 waits for outbound CBC (planned)
