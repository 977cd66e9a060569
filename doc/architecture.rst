Arrowroot-CAE architecture
==========================

Arrowroot-CAE is a lookaside IPsec ESP offload block for a 100G SmartNIC. Software posts
64-byte descriptors on up to 64 rings in host memory and rings one doorbell per ring. The
block fetches the descriptors, looks up each job's security association (SA), runs the
packet through an AES-GCM lane and writes one 16-byte completion record per job into the
ring's completion queue (CQ), in submission order. Everything that is visible at the
ports, in the registers and in host memory is defined in the interface specification.
This document describes how the build in this repository does it.

The whole block runs on one clock (``clk``, 480 MHz) and one active-low asynchronous
reset (``rst_n``). All units talk over valid/ready streams whose types live in
``arr_pkg``, and all memory traffic goes through one DMA unit that owns the AXI4 manager
port. All unit outputs come from flops, which lets us synthesize and time each unit
alone with the same constraints.

How a job flows
---------------

Take an ``esp_out`` job on ring 3 for SA 4097: a 1,400-byte IPv4 packet in a flat buffer,
tunnel mode with an IPv4 outer header.

1. Software writes the ring's ``TAIL`` register. The host unit picks ring 3 in its
   weighted round robin, reserves a job slot, a CQ entry and in-flight count for up to
   four descriptors, and reads them on the DESC stream.
2. Each descriptor arrives as two beats. The scheduler takes a slot number from its free
   list, validates the descriptor, stores it in the job table, links the slot at the tail
   of ring 3's list and pushes an SA lookup request into the lookup queue. The ESP engine
   gets the job parameters at the same time.
3. The SA cache hashes SA 4097 into one of 256 sets. On a hit it pins the entry and passes
   the hit to the ESP engine. On a miss the fill engine reads the table record, opens the
   sealed key blob, derives the GHASH powers and installs the entry first.
4. The ESP engine reads the first 64 bytes of the packet on the HDR stream and parses the
   IP header. Its dispatch stage reads the SA state, checks the lifetimes, assigns the
   next sequence number and writes the state back.
5. The job goes to the AES lane with fewer bytes queued. The lane ingress reads the
   payload on that lane's stream (44 beats for 1,400 bytes) and feeds the lane one block
   per cycle. The lane encrypts and computes the GHASH tag, and the egress writes the
   1,456-byte ESP packet (20 + 8 + 8 + 1,400 + 2 + 2 + 16 bytes) as one write command.
6. When the last write response is back, the ESP engine unpins the SA entry and reports
   the result (success, ``out_len`` 1,456, the low sequence word) to the scheduler.
7. The scheduler's reorder logic waits until the older jobs of ring 3 are done, then
   writes up to four consecutive records in one CQ write. When that write is
   acknowledged the slots are freed and the host advances ``CQ_TAIL`` and counts the
   records toward the ring's interrupt.

Inbound jobs take the same path. They read 96 header bytes, the dispatch stage checks the
SPI and the lane checks the ICV, and the egress checks the padding and writes the
decrypted packet. The result then passes through dispatch again so that the bytes and
packets of a successful job count against the SA.

Top level
---------

``arr_top`` instantiates the units and the five AXI register slices of the memory port.
Its ports are listed in the interface specification (Ports). The parameters are:

==============  =======  ================================================================
Parameter       Default  Effect
==============  =======  ================================================================
``NUM_RINGS``   64       ring count, reduced for small simulations and proofs
``NUM_JOBS``    256      job slots, reduced together with ``NUM_RINGS``
``PKA_EN``      1        0 leaves out the PKA, its scheduler queue and the unwrap server
``CHACHA_EN``   1        0 leaves out the ChaCha20-Poly1305 lane and its framer pair
==============  =======  ================================================================

``CONFIG`` bit 0 follows ``PKA_EN`` and bit 1 follows ``CHACHA_EN``.
With ``CHACHA_EN=0`` the generate blocks in ``arr_top`` and ``arr_esp`` drop the lane, the
ChaCha framer pair and the key port arbiter, the LANE2 stream stays idle, and the SA
engine's record check refuses ChaCha20-Poly1305 records, so ``sa_add`` completes with
malformed descriptor. The ESP engine keeps its ChaCha class queues, which stay empty.

The units in this build are:

==================  ===================  ====================================================
Unit                Module               Contents
==================  ===================  ====================================================
Host and rings      ``arr_host``         registers, ring and CQ state, descriptor fetch,
                                         interrupt messages, first-error capture, soft reset
Job scheduler       ``arr_sched``        slots, validation, job table, per-ring reorder,
                                         CQ writes
DMA                 ``arr_dma``          the AXI4 manager, ten streams with SG and
                                         realignment
SA cache            ``arr_sa``           1,024-entry SA cache, victim buffer, key store and
                                         key engine, SA commands, zeroize, PKA key unwrap
PKA                 ``arr_pka``          RSA jobs with the public-exponent check
                                         (``PKA_EN``)
DRBG                ``arr_drbg``         CTR_DRBG, health tests, ``drbg`` jobs, random words
ESP engine          ``arr_esp``          class queues, header fetch and parse, per-SA
                                         dispatch, lane ingress and egress
AES lanes           ``arr_aes_lane``     two 28-stage AES pipelines with GHASH
ChaCha lane         ``arr_chacha_lane``  ChaCha20 ring and Poly1305 (``CHACHA_EN=1``)
==================  ===================  ====================================================

Shared modules live in ``rtl/common``: the package ``arr_pkg``, the RAM wrapper
``arr_ram_1r1w`` with its macro tiling, ``arr_fifo``, ``arr_reg_slice``, the arbiters
``arr_rr_arb`` and ``arr_wrr_arb``, the SECDED encoder and decoder, ``arr_reset_sync``
and the iterative AES core ``arr_aes_iter`` used by the key engine.

Assertions sit in checker modules (files ending in ``_checker.sv``) that are bound to the
RTL, so synthesis and ``make elab`` never read them. The valid/ready rules that every port
shares are written once, in ``arr_handshake_checker``: an offered item stays offered and
unchanged until it is taken, and a port can also require its valid or its ready to stay
low in reset. One instance watches any number of channels of one payload width, so a unit
binds it once per channel type (the DMA, for example, binds one instance for the read and
write commands of all its streams). The unit's own checker keeps only the rules that
belong to that unit, such as beat shapes, bounds, ordering and latencies.

Unit links
~~~~~~~~~~

The signals between units follow the ``source_destination_meaning`` naming, so each name
below also says which way it goes.

=================================  ================  ============================================
Link                               Type              Carries
=================================  ================  ============================================
``host_sched_desc``                ``fetch_desc_t``  one fetched descriptor with its ring, index,
                                                     CQ address and phase, or a failed fetch
``sched_host_retire``              ``retire_t``      1 to 4 records retired for one ring, with
                                                     CQ error and dropped flags
``host_sched_ring_clear``          ring number       clears the halted state of a reset ring
``sched_sa_req``                   ``sa_req_t``      lookups and SA commands in arrival order
``sched_esp_job``                  ``esp_job_t``     ESP job parameters, once per ESP job
``sa_esp_hit``                     ``sa_hit_t``      a pinned hit with its cache entry and the
                                                     SA's cipher
``esp_sa_state_rd``/``_wr``        ``sa_state_t``    SA parameters and state, three-cycle read
``esp_sa_key_rd``                  ``sa_keys_t``     keys and GHASH powers, one port per AES lane
                                                     (the ChaCha framer shares lane 1's)
``esp_sa_unpin``                   entry number      releases a pin when a job has finished
``sched_pka_job``                  ``pka_job_t``     PKA jobs in arrival order, class in the
                                                     operation byte
``pka_sa_unwrap_req``              ``unwrap_in_t``   wrapped key record, 64 bits a transfer
``sa_pka_unwrap_rsp``              ``unwrap_out_t``  plaintext key words, the check result on
                                                     the last
``rand_consumer_word``             ``rand_word_t``   one buffered random word per consumer (PKA,
                                                     CBC IV)
``engine_sched_done``              ``job_done_t``    job results of the SA cache, ESP, PKA, DRBG
``esp_lane_block``                 ``lane_in_t``     one AES block with its key and operation
``lane_esp_block``                 ``lane_out_t``    one output block, or a tag beat with the
                                                     ICV match
``esp_chacha_block``               struct            the ChaCha lane's block stream
                                                     (``chacha_lane_in_t``), built from the
                                                     framer's ``lane_in_t``
``chacha_esp_block``               ``lane_out_t``    as ``lane_esp_block``
``unit_host_err``                  ``err_event_t``   error events for first-error capture
``esp_host_sa_irq``                SA index          soft lifetime reached, for the SA interrupt
``host_sa_*``, ``sa_host_*``       bits              SA table base, key load, zeroize and status
=================================  ================  ============================================

Host and ring interface
-----------------------

``arr_host`` holds the global registers, the state of all rings and the descriptor
fetch. The AXI4-Lite front end (``arr_host_axil``) takes one access at a time. It answers
``CTRL`` and ``STATUS`` itself and passes all other accesses to a three-stage core
register pipeline (decode, read, write-back), so a write with partial strobes merges with
the current value. A register access held from the first cycle after ``rst_n`` rises is
accepted on the third clock edge.

Ring state sits in ``arr_host_rings``. What the eligibility check, the slot accounting and
the interrupt timers look at in every cycle is kept in flops: the ring pointers, the CQ
head and allocation pointer, sizes, in-flight counts and limits, the command state, the
interrupt enable and timer countdown, and a flag per ring for a zero record count. This
state is one ``arr_host_ring`` instance per ring, and each event is decoded for its ring
from the ring number, so there is no search over rings. Synthesis keeps each instance as
a small module of its own, which it maps far faster than one flat module of 64 rings.
The ring state also tracks the CQ entries reserved by jobs in flight and the slot
accounting (two slots owned by each ring, the rest shared).

Everything that is read one ring at a time is kept in RAMs of 64 words:

==================  ======================================  ====================================
RAM                 Contents                                Read by
==================  ======================================  ====================================
``addr_ram``        ring and CQ base, weight (124 bits)     CQ write error, fetch snapshot,
                                                            register accesses
``irq_ram``         interrupt address and data, threshold,  message writer, register accesses
                    timer (136 bits)
``coalesce_ram``    copy of the threshold and timer         the retire path
``retire_ram``      CQ tail, descriptor index and record    the retire path
                    count
``cq_tail_ram``     copy of the CQ tail                     register accesses
``error_ram``       index of the first undelivered          register accesses
                    descriptor
==================  ======================================  ====================================

The base RAM is read, in this order of priority, by a CQ write error (for the error
address), by the fetch snapshot and by register accesses. A snapshot that loses waits one
cycle. The interrupt RAM is read by the message writer ahead of register accesses. A
register access reads its word while the request enters the decode stage, and if the RAM
is taken in that cycle, the decode stage holds until the read is done. A register write
merges its field into the word that its own read returned, and only one access is in
flight at a time, so the word cannot change in between. A RAM word reads as its reset
value until its ring first writes it, which saves clearing the RAM. The small RAMs are
built from macros as well (``MACRO``), because their flop versions cost more
cells than the macro.

The weight reaches the fetch with the snapshot, so the weighted round-robin arbiter
only tells the fetch whether the current holder goes on. The coalescing threshold and
timer of a ring are read when the scheduler reports a retire for it, one cycle ahead of
the count update. The retire path reads the CQ tail, the descriptor index and the record
count of its ring in the same cycle, adds the delivered records to each and writes them
back. The descriptor index wraps at the ring size and the tail at the queue size, so the
two differ when ``SIZE`` and ``CQ_SIZE`` do. A word written in the cycle of the read is
taken from the write register instead. A ring reset clears the tail and the index, and a
ring reset, an interrupt or a disabled interrupt clears the count, each through a
per-ring flag that makes the stale field read as zero until the ring's next retire writes
it. A ring's timer is loaded from ``IRQ_TIMER`` when its first record is
counted and counts down from there, so a new ``IRQ_TIMER`` value takes effect from the
next counted record, and a new threshold from the next retire. The first CQ write error
of a ring writes the descriptor index it read into the error RAM. We count the index here
rather than take it from the scheduler, because the scheduler's copy sits in a job table
word that can be uncorrectable, and that is one of the errors that halts the ring. The
ring's error flag is sampled with the register read, so a read that meets the write sees
neither.

``arr_host_fetch`` picks a ring with ``arr_wrr_arb``, takes a snapshot of its
state, sizes the burst (1 to 4 descriptors) and commits it. The commit reserves in-flight
count, CQ entries and slots and sends one DESC read. A fetch decision takes 5 cycles and
only one is in progress at a time, while up to 8 reads can be outstanding. Descriptors
come back in command order, two beats each, so the DESC stream limits fetch to 0.50
descriptors per cycle. A read that fails still delivers each of its descriptors, flagged
as a fetch error, and the scheduler completes them with bus error.

``arr_host_msg`` writes interrupt messages on the MSG stream. Error and SA interrupts go
ahead of ring interrupts, the rings take turns, and up to 4 message writes are open at
once. The writer keeps the address of each open write, which goes into the error report
when the write fails. ``arr_host_global`` keeps the first-error capture described under
Errors.

The DRBG registers sit in ``arr_host_drbg``, which decodes its own 16-word window at
0x0400 from the write-back stage and ORs its read data into the global read path. A
command write leaves as a one-cycle pulse with the 32 extra bytes beside it, and the
extra words are cleared in the cycle after, once the DRBG has sampled them.

Job scheduler
-------------

``arr_sched`` gives each fetched descriptor a job slot, checks it and sends it to the
class that runs it. When the engines report results it writes each ring's completion
records in fetch order, up to four records in one CQ write, and tells the host which
records have retired.

==========================  ============================================================
Module                      Contents
==========================  ============================================================
``arr_sched``               intake, class queues, done arbitration
``arr_sched_free_list``     free slot list in a RAM, filled after reset
``arr_sched_decode``        validation, dispatch class, expected CQ address per ring
``arr_sched_queue``         RAM-backed class queue deep enough for all slots
``arr_sched_job_table``     descriptor, result and reorder link words, each with SECDED
``arr_sched_reorder``       per-ring list heads and tails, ring wake and resume queues,
                            walker
``arr_sched_cq_writer``     record assembly, CQ writes, responses, retirement, halt
==========================  ============================================================

Intake and dispatch
~~~~~~~~~~~~~~~~~~~

After reset the free list writes all ``NUM_JOBS`` slot numbers into its RAM, one per
cycle, and ``sched_host_desc_ready`` stays low until that is done. From then on the
scheduler accepts one descriptor every other cycle, which matches the rate at which the
host delivers them. The slot comes from the head of the free list.

Decode takes one cycle and the job is written in the next. In that cycle the slot is
linked at the tail of its ring, the descriptor word is written into the job table and the
job is pushed into its class queue. ESP jobs also drive ``sched_esp_job_valid`` in the
next cycle, which is at least three cycles before their lookup request can leave the
queue.

Each class queue holds ``NUM_JOBS`` entries in a RAM, so no queue can fill and a blocked
class never holds up another. There are three classes in this build:

* the SA lookup stream, which carries ``esp_out``, ``esp_in``, ``sa_add``, ``sa_delete``
  and ``sa_flush`` in arrival order across all rings,
* the DRBG queue, which hands each ``drbg`` job to the DRBG as a ``drbg_job_t`` with
  valid/ready, through a register slice, in arrival order across all rings,
* the immediate path, which completes malformed descriptors and failed fetches through
  the done arbiter like any engine result.

The DRBG returns its results on the ``DONE_SRC_DRBG`` done port. A DRBG that stops
taking jobs (a 64 KB job in progress, for example) only fills its own queue, so ESP and
SA jobs keep flowing past it.

The PKA class works the same way. ``pk_rsa``, ``pk_ecdsa`` and ``pk_ecdh`` go to a PKA
queue that can hold every slot, in front of a register slice to ``arr_pka``, and the
results come back on ``DONE_SRC_PKA``. The scheduler writes the opcode's class into bits
7:6 of ``pka_job_t.operation`` (0 RSA, 1 ECDSA, 2 ECDH) and the descriptor's operation
into bits 5:0, which is why an operation byte of 64 or more is malformed at decode. The
operation, size and curve rules are left to ``arr_pka``, which completes such jobs
itself. With ``PKA_EN`` = 0 the queue is not built, decode sends the PK opcodes to the
immediate path as malformed, and a checker assertion fails if decode ever picks the PKA
class.

Validation follows the interface specification (Descriptors). Three points are our
reading of it. The ``IV_DRBG`` and ``FLUSH_ALL`` flags are accepted on all opcodes and
ignored where they mean nothing. The alignment of ``record_addr`` in ``sa_add`` is not
checked, because it is not one of the malformed cases. A ``dst_len`` above 131,071 is
passed to the ESP engine as 131,071, the largest value ``esp_job_t`` can carry, which is
still more than any ESP output.

Results and per-ring order
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each engine done port goes through a register slice, and the immediate queue is a fifth
requester. A round-robin arbiter takes one result per cycle, and in the next cycle the
result word is written to the job table and the slot is marked done.

Each ring keeps its jobs in a singly linked list through the slots (head and tail per
ring, a next pointer per slot). A ring is woken when the job at its head turns done,
which puts it in the wake queue. The walker then takes the head job and follows the list
one job per cycle, as long as the next job is done, its CQ entry directly follows the
previous one and fewer than four jobs are taken. The jobs taken form one batch.

A ring stays active from its wake until the walker finds its head not done, and active
an active ring is not woken again. So a ring sits in at most one queue and has at most one
batch or CQ write in flight. When a write response retires a batch, the ring goes into
the resume queue and is walked again. A done report that arrives in the cycle in which
the walker looks at that job is counted as done, because otherwise the ring would be
released and its wake lost.

Whether a job's CQ entry follows its predecessor's is decided at decode, where we keep
the expected next CQ address of each ring. For example, ring 3 with an 8-entry CQ and
done jobs at entries 6, 7, 0 and 1 gives two writes of two records each.

Completion writer
~~~~~~~~~~~~~~~~~

The writer reads the two job table words of each job in the batch, one job per cycle, and
builds the records. The batch leaves as one CQ write (``addr`` is the first record's CQ
address, ``length`` 16 times the record count, ``job`` the first slot) or, for a halted
ring, is retired without a write. Up to eight writes can wait for their responses, from
different rings.

=============================  ==========  ============  ===========  ===============
Case                           CQ write    ``cq_error``  ``dropped``  Ring afterwards
=============================  ==========  ============  ===========  ===============
OKAY response                  yes         0             0            unchanged
SLVERR or DECERR response      yes         1             0            halted
Ring halted                    no          0             1            halted
Descriptor word uncorrectable  no          1             0            halted
=============================  ==========  ============  ===========  ===============

A retirement frees the batch's slots, one per cycle, and ``sched_host_retire`` is
asserted for one cycle after the last slot is back in the free list.
``host_sched_ring_clear_valid`` clears the halted state of one ring, and the host sends it
only once the ring has no jobs left.

An uncorrectable result word is written as a record with status uncorrectable memory
error, ``out_len`` 0 and ``info`` 0. Either kind of uncorrectable word is reported on
``sched_host_err`` (unit SCHED, the ring and slot, and the CQ address when the descriptor
word is intact). Single-bit errors are corrected and not reported.

Scheduler testbench
~~~~~~~~~~~~~~~~~~~

The testbench in ``dv/unit/sched`` drives the unit with Python models of the host, the
SA cache, the engines and the CQ memory. Expected records, lookup requests and ESP jobs
come from a model of the descriptor rules written from the interface specification.
``python3 -m pytest -q dv/unit/sched`` runs all tests on the default build and on a
build with 4 rings and 8 slots, in about two minutes including both builds.
``ARR_LONG=1`` raises the descriptor counts of the random tests, and ``SCHED_SEED=n``
shifts all test seeds by n.

=======================  =================================================================
Test                     Checks
=======================  =================================================================
``random_traffic``       every opcode and fault, random ready, delays and done sources,
                         records in order and exactly once, lookup order, ESP job timing,
                         DRBG and PKA job fields with the opcode class
``malformed_rules``      one descriptor per validation rule and no lookup for any of them
``slot_exhaustion``      all slots busy keeps intake closed, then all jobs drain
``cq_errors_and_clear``  SLVERR on CQ writes, halted rings dropping records, ring clear
``ring_independence``    a head job held for 3,000 cycles stops only its own ring
``retire_throughput``    intake rate and records per cycle with all jobs already done
``reset_mid_traffic``    all outputs low in reset, a descriptor held from the first cycle
``job_table_errors``     single-bit errors corrected, double-bit errors reported
``head_desc_error``      a double-bit error in the descriptor word of a batch's first
                         job: no record, a halt with the order lost, no address
``reorder_link_errors``  link word errors: single corrected on the walk and by a scrub,
                         an injected double halts the ring at its job with no record
``pka_blocked``          a PKA that takes no job holds up no other class
=======================  =================================================================

With all jobs already done, retirement measured 0.723 records per cycle over 64 rings with
4 jobs each (0.856 before the walker read its links from a RAM), and 0.471 with 2 rings in
the 4-ring build. Both runs use a CQ port that is
always ready and answers 4 cycles after the last beat. With one write in flight per ring, a single ring retires at
most four records per round trip of its CQ write.

DMA
---

``arr_dma`` is the one AXI4 manager of the block (256-bit data, 64-bit addresses). Each
stream has a separate AXI ID, command queues, walkers and buffers, so the bursts of one
stream come back in order and one stream cannot block another.

=========================  ===============================================================
Module                     Contents
=========================  ===============================================================
``arr_dma``                AR and AW arbitration, outstanding caps, error reports
``arr_dma_axi``            AXI front end on ``rst_n`` only: slices, W order queue,
                           soft-reset drain
``arr_dma_stream``         one stream: R routing, read side, write side
``arr_dma_burst_gen``      command walker with four SG tables, 4 KB and 16-beat splits
``arr_dma_rd_align``       read realigner (rotator and merge register)
``arr_dma_wr_side``        write walker, packer, write buffer, AW and B bookkeeping
``arr_dma_wr_pack``        cuts dense engine beats into burst byte lanes with strobes
``arr_axi_checker``        AXI protocol assertions on the manager port
=========================  ===============================================================

A command names a byte range of a flat buffer or of the logical buffer behind an SG list
(``dma_cmd_t``). The walker fetches the SG lists of the next commands into four tables
while the current command runs, then cuts the command into bursts that stay inside one
4 KB page and 16 beats. A read burst reserves its whole space in the stream's read
buffer before it goes to the AR arbiter, so R is not held off. The realigner rotates
each raw beat so that its useful bytes follow the bytes already held and sends a dense
beat whenever 32 bytes are collected. Its merge register is flushed at the end of each
command, so each command starts clean.

On the write side the packer places dense engine beats into the byte lanes of each burst,
with strobes on partial first and last beats and at SG segment edges. A burst goes to the
AW arbiter only when all its beats are buffered, so W does not stall inside a burst. The
last burst of each command leaves an entry that becomes the command's write response
once all its B responses have returned.

Round-robin arbiters pick one AR and one AW per cycle. MSG may have 2 bursts outstanding,
CQ 8 writes, DESC and HDR 6 reads each, the SA stream 8 reads and 8 writes, the PKA 4, and
the other bulk streams (the lanes, DRBG) 16. Each control stream owns part of the port's 32
reads and 32 writes: DESC, HDR and SA 2 reads each, SA (shared with MARK) and MSG 2 writes
each, and CQ 8 writes. The bulk streams share the rest, 26 reads and 20 writes, and a
control stream's bursts past its own borrow from that share. So the port never exceeds 32
reads and 32 writes, every control stream always finds a slot, and the lanes lose nothing
while the control streams are quiet. One register counts the reads that hold a slot of the
share, so the AR request only compares a flop with a constant.

The SA stream's 8 reads let the record reads of all eight miss entries overlap. DESC and
HDR need several reads because every ESP job costs one read on each, and with many rings
of weight 1 a DESC read often carries a single descriptor. At 200 cycles of read latency,
2 reads in flight would hold fetch to one descriptor per 100 cycles or so, which is half
the rate of target 1. Their extra reads are borrowed rather than reserved because the lanes
need nearly the whole share for scatter-gather. A 1,400-byte packet in three segments
costs the lanes about 5.75 reads of 8.5 beats (the SG list, and bursts cut at the segment
edges). At about 220 cycles from AR to the last R beat, one beat per cycle then takes
26 reads in flight, and with 18 the lanes get about 0.67 beats per cycle. The PKA's cap
matches its 64-beat read buffer, so a key record read leaves the lanes at least 22 of
their 26 reads, and at target 1, with no PKA jobs, it costs them nothing.

CQ needs more writes than the other control streams. Once AW has run ahead, a CQ write
waits in the W order behind up to eight lane bursts, about 140 cycles at target 1, so with
2 writes in flight the records fell behind the jobs (one write per 65 cycles against one
job per 54) and 60 of them were still queued when the last packet had been written. With
8, as many as the completion writer keeps in flight, each record leaves as soon as its job
is done.

The SA read buffer holds 128 beats, because a read burst reserves its space before it is
issued. Eight fill reads of 11 beats need 88.

A read that returns SLVERR or DECERR, an SG list that runs out, or a misaligned SG list
turns the rest of the command into phantom bursts. These issue nothing on the bus but
still deliver the command's remaining beats with ``error`` set, so the consumer stays in
step and drops the job's output. A write command with an error response has its
remaining bursts discarded and answers with ``error``. SG lists must be 16-byte aligned.

Streams
~~~~~~~

======  ==  ===========  ===========  ============  =============================
Stream  ID  Direction    Read buffer  Write buffer  Used by
======  ==  ===========  ===========  ============  =============================
DESC    0   read         32 beats                   host, descriptor bursts
HDR     1   read         32 beats                   ESP engine, packet headers
SA      2   read, write  128 beats    32 beats      SA cache, fills, write-backs,
                                                    table copies
LANE0   3   read, write  256 beats    64 beats      ESP engine, lane 0 payload
LANE1   4   read, write  256 beats    64 beats      ESP engine, lane 1 payload
LANE2   5   read, write  256 beats    64 beats      ESP engine, ChaCha20-Poly1305 payload
PKA     6   read, write  64 beats     32 beats      PKA, key records, inputs and
                                                    results
CQ      7   write                     32 beats      scheduler, completion records
MSG     8   write                     32 beats      host, interrupt messages
DRBG    9   write                     32 beats      DRBG, ``drbg`` job output
LANE3   10  read, write  256 beats    64 beats      ESP engine, NULL, CTR and CBC
                                                    with HMAC payload
MARK    11  write                     32 beats      SA cache, open marks
======  ==  ===========  ===========  ============  =============================

The PKA stream is tied off in ``arr_top`` when ``PKA_EN`` is 0, and LANE2 stays idle when
``CHACHA_EN`` is 0. Only HDR and the lane streams accept SG commands, and the PKA front end
names flat buffers (``sg_count`` 0).

SA cache and key store
----------------------

``arr_sa`` caches 1,024 SA entries (4 ways, 256 sets, hashed index) over the 65,536-entry
table in host memory. Lookups run in request order. A hit pins its entry and goes to the
ESP engine. A miss takes one of 8 miss entries and reserves an unpinned victim way at
once. A request whose SA already has a miss or command in flight is parked on that entry
and replayed through the pipeline ahead of new requests when the entry completes, so each
SA keeps request order while other SAs pass. Requests that fail complete straight to the
scheduler.

A replayed request that misses again (because the entry's fill failed and installed
nothing) does not take a new miss entry. It re-arms the entry it was parked on, the
requests still parked there wait for that entry's next completion, and the entry goes to
the back of the replay order. We do it this way because all 8 entries can belong to SAs
waiting for their replay turn, and a replay that needed a free entry would then wait
forever. The re-armed entry's own way is always a victim candidate once its pins drain.
For the same reason a command on an SA that is not cached reserves a victim way of its
set, which the engine never touches, so the jobs parked behind the command have a way to
fill into when they replay.

======================  ==================================================================
Module                  Contents
======================  ==================================================================
``arr_sa``              port registers, wiring, error reports
``arr_sa_lookup``       lookup decision, pin counts, miss table, parked requests, scrub
                        requests of the tags and the poison bitmap
``arr_sa_tags``         four tag RAMs with SECDED, scrub read and write-back, injection
``arr_sa_poison``       poison bitmap RAM, its update queue and read-modify-write
``arr_sa_fill``         the fill path below (engine, victim buffer, events) and the SA
                        and MARK stream ports
``arr_sa_engine``       sequencer for fills, SA commands, flush-all, zeroize, error repair
``arr_sa_fill_reads``   miss queue, record reads issued ahead of the engine
``arr_sa_evict``        eviction into the victim buffer, restore from it, repair reads
``arr_sa_table_write``  open mark, ``sa_delete`` and ``sa_add`` writes to the host table
``arr_sa_mark_wait``    installed fills waiting for their open mark's response
``arr_sa_store``        parameters, state, keys, HMAC states and replay windows behind the
                        ESP ports
``arr_sa_victim``       victim buffer, state write-back and the SA and MARK write ports
``arr_sa_keys``         device key, table key, key unwrap, sealing and derived keys
``arr_sa_hmac``         HMAC states of an ``sa_add`` on the hash cluster's SA port
``arr_sa_unwrap``       key unwrap server for the PKA, on the key engine's AES core
``arr_sa_ecc_ram``      1R1W RAM with SECDED on each 64-bit chunk
``arr_sa_gf_mul``       GF(2^128) multiplier, 8 bits of one operand per cycle
======================  ==================================================================

Requests from the scheduler wait in a two-entry queue in front of the lookup. The
lookup's ready depends on its decision in the same cycle, so it only moves the queue's
read pointer and count, while the queue entries load on the scheduler's valid and the
ready towards the scheduler comes from the count flop. The lookup reads the four tags of
the set and one word of the poison bitmap (one bit per table SA) in one cycle and decides
in the next. Each tag word holds the valid bit, the SA
index and the entry's cipher, so a hit leaves with its dispatch class from the same read. One engine works the miss entries in
allocation order. A fill evicts the reserved way into the victim buffer, reads the table
record, checks it and asks the key engine to open the sealed keys. The fill then moves to
a second context in the engine, which waits for the keys, sends the open mark and installs
the entry, while the first context evicts, restores and checks the next fill. So the next
opening can start as soon as the key engine has returned the last one, and openings follow
one another with only the mark and the install between them (about 5 cycles). In the unit
thrash run (24 AES-GCM SAs over 4 sets, 120 jobs, 200-cycle reads) the key engine is busy
92.3% of the run at 150.3 cycles per opening, which is 2.95 million fills a second. At the
top level (``top_sa_fill``, 512 AES-GCM SAs eight to a set, 640 jobs over 64 rings) the
cache refills 3.06 million SAs a second and the block completes 3.40 million packets a
second. There the lookups arrive only as fast as the descriptors are fetched, and up to 6
record reads were seen within one read latency. Because the
engine is the only writer of tags, entries and the host table, SA commands, flush-all,
zeroize and error repair run there as well. They start only when no opening is in flight.

A zeroize stops the lookup from taking new requests, and the engine goes on serving the
misses and commands already in the miss table, and the misses of the jobs parked behind
them as they replay, with the keys still loaded. What it waits for is therefore bounded
by what the lookup had taken when the zeroize was written (at most 8 miss entries, the 64
jobs that can be parked on them and the request being decided), however many requests
arrive meanwhile. Once the lookup is idle and no entry is pinned, the engine writes back
and drops every entry and clears the keys, and only then does the lookup take the waiting
requests.

A fill first reads 352 bytes (11 beats), which cover the header, the lifetimes, the state,
the template and a whole AES-GCM or ChaCha20-Poly1305 blob. The engine learns the SA's
algorithms from the first beat. For an HMAC SA it then asks for the other 120 bytes of the
blob (4 beats, from byte 352). Records come back in issue order, so the reads of fills
further back that left before this tail read are dropped as they arrive and sent again
behind it. For example, with fills A (HMAC), B and C queued and all three read, the stream
returns A, B, C and then A's tail, so B and C are dropped and read again. Only HMAC fills
pay for this. An AES-GCM fill reads 8 bytes past its blob, which end its last beat.

Record reads run ahead of the engine. ``arr_sa_fill_reads`` holds the queued misses and
issues their reads in queue order. A fill further back is read as soon as nothing in
front of it can change its record, which means its SA has no write-back in the victim
buffer and no miss in front of it evicts that SA. Records return in issue order on the
SA stream, so the engine finds each record waiting when it reaches the miss. Commands are
read only when they reach the head of the queue, and a command without a read stops the
read-ahead until it is done.

An evicted dirty entry stays in the 8-entry victim buffer until its write-back is
acknowledged. AXI does not order a read behind a write, so a miss on that SA must not
take its state from the host record. The fill still reads the record for the parameters,
template and sealed keys, which a write-back never changes, and then copies the held
state beat and the four window beats into the entry (the restore step of
``arr_sa_evict``). Only the newest held copy of an SA is restored. A write-back that fails
poisons its SA.

The open mark must be in host memory before the SA's state first changes. The engine
installs the entry as soon as the mark is sent and goes on with the next miss, and
``arr_sa_mark_wait`` releases the miss entry to the lookup when the mark's response has
returned. Until then the way counts as filling, so no job gets a hit on it. Marks go out on
the MARK stream, an AXI ID of their own, so a mark's response never waits behind the
write-backs of other SAs. A write-back of the same SA clears ``open``, so a mark is sent
only when no write-back of its SA is left in the victim buffer unacknowledged. For
example, an SA that is evicted and missed again while its write-back response is held is
restored at once, and its mark goes out when the held response returns. A later
write-back of an SA always follows its mark's response, because the entry is not released
before it. A mark that fails poisons the SA in the same way as a failed write-back.

The ESP ports into ``arr_sa_store`` run the same three-stage pipe (input register, RAM
read, SECDED decode into the output register), so they do not stall, and a state read
issued after a state write sees the new value. Each lane has a separate copy of the key RAM
so that both lanes can read keys in the same cycle. The HMAC states of an entry sit in a
RAM of their own, read on the auth port below.

An engine install is registered in the store before it reaches the parameter, index, key
and HMAC state RAMs, so those four RAMs are written one cycle after the engine hands the
install over. This keeps the engine's sequencer off the write ports of about 560 macros.
The state word is still written in the handover cycle, because its write port is shared
with the ESP. The delay is safe because nothing reads a newly installed entry that early.
The ESP reaches it only through a tag hit, which passes two queues on its way and comes
several cycles after the tag write, and a scrub read in the write cycle is marked stale by
each RAM as usual.

The key engine runs one iterative AES core (``arr_aes_iter``, one round per cycle) and
the GF multiplier through a fixed sequence per request. Loading the device key derives
the AES-SIV table key. ``sa_add`` unwraps the RFC 5649 blob under the device key and
seals the key material under the table key. A fill opens the sealed blob. Both end by
deriving the AES decryption key, and for AES-GCM also H to H^4. The blob formats are in
the interface specification (SA records). The material is held as up to ten AES blocks
(160 bytes), and the unwrap, the CMAC and the CTR steps walk it with a block or
semiblock counter, so a longer blob only adds steps. For example, an HMAC-SHA-512 SA's
``sa_add`` unwraps 12 semiblocks in 72 AES operations and seals 10 blocks in 21, and its
fill opens them in 21, against 24, 5 and 5 for an AES-GCM SA. Zeroize clears the engine's
copy of the last key material along with the device and table keys.

Lookup timing
~~~~~~~~~~~~~

The decision stage runs from the tag and poison RAM outputs to the read address of the
next cycle, because a request that cannot be decided reads its set again and the next
request reads only when it is. On that loop sit the tag decode (a 26-bit SECDED code,
about 8 gate levels to the corrected tag), the 16-bit SA compare, the choice between
park, command, hit and miss, and the stage A take, about 25 levels in all. The miss
table search works on flops and runs beside the decode. Whether each of the set's four
ways is unpinned comes from a 256-way mux of per-entry zero flags, steered by stage B's
own register, and the victim choice behind it is about as deep as the tag path. The
synthesis run up to floorplan meets the 2,083 ps cycle on this loop with 76 ps to spare
at the slow corner, so we kept the decision in one stage.

The poison bit is deeper, because its 72-bit code is decoded and one of 64 bits is then
picked (about 17 levels). We keep it off the loop. A job completes only when the done
queue and its hit or miss path can both take it, and the poison bit then picks which of
them does, so it reaches only the pin counts, the miss table and the queues, which all
end in flops. The cost is that a job can wait a cycle for the queue it does not use. A
replayed miss that turns out poisoned also holds back its entry's next replay for one
cycle, because stage A holds back any entry that might be re-armed.

The engine's pin query (``pin_query_entry`` to ``pin_query_zero``) is answered from a
flop a cycle later. The engine asks only about a way that its own miss entry has
reserved, and such a way takes no new pin, so a zero that is a cycle old is still true.

Tag and poison bitmap errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tags sit in four RAMs, one per way, because a tag write changes one way and the
macros have no write mask. ``arr_sa_tags`` encodes the one write of a cycle once and
steers it to its way, which is also where an armed injection flips its code bits. The
poison bitmap holds one SECDED word per 64 SAs in ``arr_sa_poison``. An update takes the
read port for one cycle, merges its bit in the next and writes the word in the third.

A scrub request from the error manager goes to the store and to the lookup together, and
each takes it when it is free. The lookup reads the tag of the requested entry and the
poison word with the same number in one cycle in which it has no request of its own to
read for, so a scrub never delays a lookup. A single-bit error is written back in the
next cycle without a tag write or bitmap update, and it is dropped if the engine writes
the same word first. The lookup reports only words with an error, and its results join
the store's on the scrub result port, the store's first when both arrive together.

An uncorrectable tag found by the scrubber takes the same repair as one found by a lookup.
The engine reads the entry's state word, poisons the SA that word names when it is still
readable and valid, and clears the tag. If the engine writes that tag before it gets to
the repair (a fill installing into the way, or a command dropping it), the repair is
dropped, because the new tag is good and the state word now belongs to the new SA.

An uncorrectable poison word is reported with the table address of its first SA and
rewritten with all 64 bits set. We cannot tell which of its SAs were poisoned, and
treating all of them as poisoned is the only choice that never hands out a lost state.
Software gets each SA back with ``sa_add``. An update that reads a lost word merges its
bit into all ones for the same reason, so the rewrite is dropped when such an update
writes the word first.

HMAC key states
~~~~~~~~~~~~~~~

An HMAC SA needs two SHA compressions at ``sa_add``, one of the key block XOR ipad and one
XOR opad, and none afterwards, because the sealed blob keeps the two states instead of the
key (the layout is in the interface specification, SA records). We run these compressions
on the hash cluster through its SA port as state contexts, rather than on a SHA core of
the SA unit's own. Two blocks of 65 or 81 cycles per ``sa_add`` would leave a ninth core
(about 34,000 cells, the size of one synthesized cluster core) idle nearly all the time.
Going through the ESP engine instead would put ``sa_add`` behind packet jobs in its
dispatch queues. The cost is small. The SA engine waits for a free context, which the
cluster hands out as soon as any packet's result is taken, and each SA open or chunk takes
the cluster's port from the ESP side for at most one cycle. A fill is not affected, since
it only opens the sealed states (13 AES operations for a 96-byte SHA-1 or SHA-256 blob
and 21 for a 160-byte SHA-384 or SHA-512 blob, against 5 for AES-GCM).

``arr_sa_hmac`` is the requester. It takes the HMAC key left-aligned in 64 bytes, opens
the inner context, sends the ipad block, opens the outer context, sends the opad block,
clears the key and returns both states once both results are in. It takes a result as
soon as it is offered. The inner result can come before the outer context opens, and if
it waited in the cluster's output register, the packets' results would queue behind it
and no context would ever be freed for the outer open. The outer context may then get
the inner one's id, so a result counts as the inner one only while the inner result is
still due. On an idle cluster the requester takes 101 cycles for SHA-256 and 117 to 137
for the others. Beside full packet traffic it took up to about 850 cycles in the unit
test, because it waits for free contexts.

Note that the key XOR pad bytes stay in the context's block buffer until that context's
next job overwrites them. No port reads the buffer, but zeroize does not clear it.

In the key engine the request for the states sits between the unwrap and the seal. Once
the unwrapped material passes its RFC 5649 check, the engine hands the bytes behind the
32-byte AES field to ``arr_sa_hmac`` (masked to the key length) and waits. The two states
then overwrite the key in the engine's material, so the sealed blob holds the AES field
and the two state fields, and the key itself goes nowhere else. ``arr_sa`` takes the
requester's result at once, and the requester takes a new request only when it is idle.
So if the key engine ever abandons a request (its zeroize input does that), the late
result is dropped and can never be taken as the states of a later request. The AES core is free while the engine waits, so the
PKA's unwrap server can use it.

A fill installs the states with the rest of the entry into the HMAC state RAM of
``arr_sa_store`` (1,024 words of 1,024 bits, SECDED in 64-bit chunks, scrubbed and
injectable as memory 10). The ESP engine reads them on the auth port, which has the same
three-cycle latency as the key port.

=========================  =====  ===============  ======================================
Port (``arr_sa``)          Dir    Type             Meaning
=========================  =====  ===============  ======================================
``esp_sa_auth_rd_valid``   in     bit              read the states of a pinned entry
``esp_sa_auth_rd_entry``   in     10 bits          the entry
``sa_esp_auth_valid``      out    bit              the read's result, three cycles later
``sa_esp_auth``            out    ``sa_auth_t``    inner and outer state, 512 bits each,
                                                   digest byte order, left-aligned
``sa_esp_auth_error``      out    bit              the states had an uncorrectable error
=========================  =====  ===============  ======================================

An uncorrectable word is also reported to the engine's repair, as for the key RAM, so the
entry is dropped and its SA poisoned. Zeroize clears every word with the rest of the
entry.

The unit testbench measured these key engine times, from request to result, with a model
of the cluster's SA port that answers after 5 to 120 cycles:

=====================================  ==========================  ===============
Auth                                   ``sa_add`` (cycles)         fill (cycles)
=====================================  ==========================  ===============
HMAC-SHA1-96                           964 to 1,027                222 to 226
HMAC-SHA-256-128                       1,025 to 1,112              222 to 226
HMAC-SHA-384-192                       1,392 to 1,450              350 to 354
HMAC-SHA-512-256                       1,592 to 1,638              350 to 354
=====================================  ==========================  ===============

These are from ``dv/unit/sa`` (``hmac_tests.sa_add_every_hmac_pair``). An HMAC fill skips
the three GF multiplications of an AES-GCM fill, because the H powers are not used.

PKA key unwrap
~~~~~~~~~~~~~~

``arr_sa_unwrap`` serves the PKA's unwrap port. A private key record arrives 64 bits at a
time and goes into a 512-word RAM (``arr_ram_1r1w``), which holds the RSA-4096 record of
357 wrapped words. The server then runs the six passes of RFC 5649 in place, one AES
decryption under the device key per semiblock and pass, checks the integrity value (the
RFC 5649 constant, the length and the zero padding), and reads the words back out in
order. Each word is cleared in the RAM as it is read, and a failed unwrap sends zeros.
The last word carries the check result. A blob shorter than 3 words, longer than 512, an
unloaded device key, or a key load or zeroize during the passes fails the unwrap.

An unwrap is serial, because each AES block needs the integrity half of the one before.
At about 17 cycles per block, the RSA-1024 record (93 words, 552 blocks) takes about
9,400 cycles and the RSA-2048 record (181 words, 1,080 blocks) about 18,400.

The server does not own an AES core. It borrows ``arr_sa_keys``' core one block at a
time. The key engine's sequencer holds its request while the server's block is in the
core, and when both ask in the same cycle the side that did not go last wins. A fill or
``sa_add`` therefore waits at most one server block (about 15 cycles) per AES step, and
the server waits at most one key-engine step per block, so neither side starves. During
an RSA unwrap a fill takes roughly twice its usual time. The device key never leaves
``arr_sa_keys``. The server hands in a block and gets the decrypted block back.

ESP engine
----------

``arr_esp`` runs AES-GCM, ChaCha20-Poly1305, and NULL, AES-CTR and AES-CBC encryption with
HMAC in both directions, in tunnel and transport mode, with IPv4 and IPv6 headers.

=======================  =================================================================
Module                   Contents
=======================  =================================================================
``arr_esp``              lane selection, key port sharing, completion merge, unpins,
                         errors
``arr_esp_classes``      hit queue and credits per dispatch class
``arr_esp_hdr_fetch``    job parameter RAM and HDR reads, up to 16 jobs waiting at once
``arr_esp_parse``        IP and ESP header parse, output lengths for all modes
``arr_esp_dispatch``     per-SA state pipeline with forwarding of the last four writes
``arr_esp_replay``       ESN inference, window bit lookup and range-mask update
``arr_esp_commit``       per-SA commit order of inbound results
``arr_esp_ip_fixup``     length, protocol and IPv4 checksum, three cycles, no stall
``arr_esp_ingress``      payload reads up to 4 jobs ahead, keys one job ahead
``arr_esp_hmac_aes``     AES pass of the HMAC framer: CTR and CBC blocks to the lanes' HMAC
                         port, 2,048-block window
``arr_esp_hmac_chains``  28 outbound CBC chains of the AES pass, round-robin pick
``arr_esp_hmac``         HMAC stage of the NULL and CTR framer: slots, hash contexts,
                         chunk queues, output order
``arr_esp_egress``       write commands, padding check, write response tracking
``arr_esp_packer``       joins byte chunks into dense 32-byte write beats
=======================  =================================================================

Every pinned hit first waits in the queue of its dispatch class (``esp_class_e`` in
``arr_esp_pkg``: ``CLASS_GCM``, ``CLASS_CHACHA`` or ``CLASS_HMAC``), picked by the cipher that the SA
cache puts in the hit. The class queues are RAM FIFOs with a place for every job, so the
hit stream never stops on a busy class. A class is let into the shared header fetch,
parse and dispatch only while it holds one of its 24 credits, and every credit stands for
a place in that class's queue at the dispatch output. A credit comes back when the job
leaves that queue for a framer, or when it leaves dispatch without going to a lane
(failures and pre-rejects). So nothing ever stops in a shared stage for want of room, and
a busy ChaCha lane holds up only ChaCha jobs. Admission is round-robin between classes
that have a credit and a waiting hit. Adding a class means one more enum value, one more
output of the class queues in dispatch and one more framer connection in ``arr_esp``.

Each admitted hit reads its job parameters and issues one read of the packet's first bytes
on the HDR stream, 64 bytes outbound and 96 inbound. Up to 16 jobs wait for their header
beats at once, in an ``arr_ram_fifo``, so the 200-cycle read latency overlaps. The parser reads the IP version
and header length, finds the ESP header behind it and works out the output length of
all modes, because the SA parameters only arrive at dispatch.

Dispatch reads the SA state and the replay window through the state port, checks them
over two cycles and writes them back. A read does not see a write issued in the same or a
later cycle, so the results of the last four writes (state and window) are forwarded. The
same entry is not issued in two consecutive cycles, so the two-cycle check always sees
the previous result for its SA. Outbound jobs get their lifetime and exhaustion checks
and a sequence number here.

Inbound jobs get the replay pre-check here. ``arr_esp_replay`` infers the ESN high word
from the wrapped distance between the packet's low word and the window top: a distance
within 1,023 below the top puts the number behind it, anything else ahead. The high word
is then one of three candidates (the top's high word, one more or one less), picked by
that position and by the borrow of the same subtraction, so no second 64-bit compare
follows it. The packet's bit is bit ``seq mod 1024`` of the circular bitmap. A packet that
is a replay or over a hard limit against the committed state skips the lane and goes to
the commit as a pre-rejected result. Every other inbound job goes to a lane with the
inferred 64-bit number, whose high word the lane puts in the GCM associated data.

Each inbound job that reaches a lane or is pre-rejected is linked in ``arr_esp_commit``
behind the last inbound job of its SA entry that has not yet gone to the commit. The
table keeps one tail per SA entry (1,024, in a RAM) and one successor and one SA entry per
job (256, in flops). The tail is read in the cycle the link arrives and the link is written
in the next, with the previous link forwarded when both name one entry. Tails are never
cleared: a tail counts only while its job is pending and was linked for the same entry,
because a job that has left may already be linked again for another SA. Results from
both lanes and the pre-rejects arrive in any order, one per cycle, and wait in a RAM
indexed by job. A job is ready when its result is in and its predecessor has left, and a
round-robin pick over the 256 ready bits sends ready jobs back into the dispatch pipeline
as commit ops. Leaving releases the successor at once, because the pipeline keeps the
order of its ops and forwards the window. So a job waits only for the earlier jobs of its
own SA, and a second copy of a packet in flight is judged after the first.

The commit op judges the job again against the window as committed so far, in the order
of the interface specification: hard lifetime, replay with the number inferred at the
commit, agreement with the high word used by the lane, the lane's ICV and padding result.
Bus errors and other lane failures pass unchanged. A success sets the packet's bit, and
when the number is above the top it moves the top and clears the bits of the numbers it
skipped. The first check stage builds that range mask from two 1,024-bit thermometer
codes (bits up to the old top and bits up to the new number) and the second stage only
applies it, so a move of any distance, including 1,024 or more, costs one read-modify-
write. The per-SA commit rate is one packet every two cycles, which is the state
pipeline's spacing for one entry.

The window lives in ``arr_sa_store`` in four 256-bit banks, one per record beat, so the
ESP port reads and writes all 1,024 bits with the state while the SA engine moves one beat
at a time on fills and evictions. The ESP port comes first, and the engine waits on a
ready when both want the same port.

GCM jobs go to the AES lane with fewer bytes queued, and ChaCha20-Poly1305 jobs to the
ChaCha framer pair on the LANE2 stream. That pair is the same ``arr_esp_ingress`` and
``arr_esp_egress`` as for the AES lanes, because the ChaCha lane takes the same block
sequence. The ChaCha block is built from the ingress output with the nonce taken from the
top 96 bits of the counter field (salt and IV), and the GHASH powers are dropped. The ChaCha
ingress shares lane 1's key port: the two ask for a key once per packet, a round-robin
arbiter grants one of them per cycle, and a small FIFO of owner bits routes each answer
back. A third copy of the key RAM would cost far more than the odd cycle of waiting.

The ingress of each lane issues the payload
reads up to 4 jobs ahead and feeds the lane one block per cycle: J0, AAD, the data blocks
(two per 32-byte read beat) and the length block. Outbound it merges the ESP trailer into
the last blocks. Inbound it cuts the ICV from the end of the stream and sends it with the
length block. A job's whole record is read only by the feeder, so each record is written
into an ``arr_ram_fifo`` of 8 entries when the job arrives and leaves it at the feeder. The
read command and key stages ahead of it queue only the fields they use (addresses and
lengths, then the SA entry).

The egress writes each job's output with one write command. Inbound transport mode is the
exception, with the payload written first and the fixed-up IP header written last. Its
jobs wait in an ``arr_ram_fifo`` (8 jobs, 32 in the HMAC framer), with a count of its own
for the ingress ready, because only the head job is read.
Header bytes, lane output and the ICV go through the byte packer, so the write stream
carries dense beats only. Inbound the egress checks the padding and takes the next header
as the plaintext passes. A job finishes when all its write responses are back.

HMAC framer
~~~~~~~~~~~

NULL, AES-CTR and AES-CBC jobs with an HMAC form ``CLASS_HMAC`` and go to one framer on
their own DMA stream, LANE3. It is the same ``arr_esp_ingress`` and ``arr_esp_egress`` pair
as for the lanes, built with ``HMAC`` set, with ``arr_esp_hmac_aes`` and ``arr_esp_hmac`` in
the place of the lane. The ingress sends a setup block in place of J0 (SA entry, HMAC,
cipher and text length), the ESP header as associated data (SPI and low sequence word, and
the IV for CTR), the data blocks, and a length block that carries the ESN high word when ESN is on. Outbound the data blocks have
the trailer merged as for GCM. Inbound the ICV bytes follow the ciphertext as ordinary
data, and ``arr_esp_hmac`` splits them off by the text length.

``arr_esp_hmac`` gives each packet one of 16 slots, in packet order. The setup block reads
the SA's HMAC states on the auth port and opens a hash context with them. The packet's
chunks then go into the slot's own 128-entry queue, and its output beats into one queue
of 1,024 beats shared by all slots, so the intake goes on to the next packet while the
hash is still running. A pump takes one chunk per cycle, round-robin over the slots whose
head chunk's context has room in the cluster (``hash_lane_room``). Without that check a
chunk of a full context would wait in the cluster's port and hold up the chunks of every
other packet behind it. The room bit only counts chunks that the cluster has taken, and a
chunk takes three cycles from the pump to the bit, so each slot keeps at most one chunk on
the way. The slot may send again two cycles after the port has taken its chunk, and the
pump serves other slots in between. A context is then fed 16 bytes every three cycles,
against the 64 bytes per 65 cycles that a core takes. Without this rule the pump sent up
to three chunks past the room, and in the rate tests a chunk waited at the port in about
half of all cycles.

Inbound the ICV bytes are collected in a 32-byte register and queued as one or two ICV
chunks in front of the closing chunk. The closing chunk carries the ESN high word, so the
cluster hashes it after the ciphertext without it being sent.

``arr_esp_hmac_aes`` sits between the ingress and ``arr_esp_hmac``. Every block waits in a
window of 2,048 entries in stream order and leaves in that order once it is done. The window
is three RAMs indexed by the entry (the block's fields, the block as taken, and the lane
result) and a done bit per entry. The data blocks of a CTR packet go to the HMAC port of an
AES lane (lane 0 if its block stream is idle, else lane 1) as they are taken, with the
counter block of RFC 3686. The port returns each result a fixed 30 cycles later with no
handshake, and at most one block is sent per cycle, so results come back in the order they
were sent. A 32-entry tag queue holds the window entry of every block in the lanes, and each
result is written to its entry and marks it done. Outbound the ciphertext from the lane is
hashed and written. Inbound the ciphertext as read is hashed and the plaintext from the lane
is written, so ``arr_esp_hmac`` gets the hashed block and the written text side by side. The
ICV bytes of an inbound packet are taken from the block as read. NULL blocks and every block
that is not data are done as soon as they are taken.

Inbound CBC takes the same path with ``LANE_OP_CBC_DEC`` blocks and the SA's decrypt key
schedule. The parse keeps only 8 IV bytes, so dispatch starts the payload read at the IV
and the ingress sends the first 16 stream bytes as associated data, which is also where
the HMAC needs them. The AES pass keeps the last block it took, so each ciphertext block
goes to the lane with the block before it (the IV for the first) as its chaining value.
The egress checks the padding over the decrypted trailer as for NULL, after the ICV.

Outbound CBC cannot stream, because each block needs the ciphertext of the one before. The
ingress sends the IV as a second associated-data block behind the ESP header, and the
dispatch frame carries the IV behind SPI and sequence number (the frame is 96 bytes, enough
for a 60-byte IPv4 header, 8 header bytes and 16 IV bytes). Dispatch pads the text to 16
bytes and adds the difference to the GCM-sized output length.

The chains are kept in ``arr_esp_hmac_chains``, 28 of them, so that up to 28 packets
interleave as the 28 round stages of a lane allow. When the first data block of a packet is
taken, the packet gets the lowest free chain, which holds the window entry of its next
block, the blocks left, the chaining value (the IV at first) and the key, all in flops. The
intake waits while no chain is free. A chain is ready when it has blocks left, its next
block is in the window (its entry is not the tail) and none of its blocks is in a lane. The
ready bits are registered, and the chains that were ready in the cycle before are picked
round-robin, except the one picked in that cycle. This keeps the tail compare off the
window's read address, and it is safe because every other change of a chain's state can
only make it ready later. The picked block is read from the window in the pick cycle and
sent in the next, ahead of any CTR block. It goes as a counter block of zero data
whose counter is the plaintext XOR the chaining value, so the port returns the ciphertext as
it is. The result becomes the chain's chaining value and is written to the block's entry. A
chain is free again when the result of its last block is back, and it then clears its key,
so no AES key stays in the chains after a zeroize. The window's block RAM has one read port,
so the pick and the output take turns when both want it.

A block goes around a chain in 33 cycles (the registered ready bit, pick, send and 30 in the
lane), so each chain sends at most one block every 33 cycles and the 28 chains together at
most 0.85 blocks per cycle, spread over both lanes. A 1,400-byte packet (88 data blocks)
therefore stays in its chain for at least 2,904 cycles. At the target 2 rate of one packet
every 215 cycles about 14 chains are busy, and the others take up bursts and shorter
packets.

The window holds every block from the oldest one not yet passed to the HMAC stage up to the
newest one taken, in stream order. A 1,400-byte packet takes 92 entries (setup, two
associated-data blocks, 88 data blocks and the length block), so 2,048 entries hold about 22
such packets, and the intake stops when the window is full. Only the chain of the newest
packet can wait for a block that has not been taken yet, and the blocks it already has in
the window still complete, so a full window always drains, even behind one packet longer
than the window. The HMAC egress bounds the packets in the framer to 32
(see below), so with 28 packets in chains four more can be hashed or written.

A job with ``IV_DRBG`` takes its IV from the DRBG's random port (consumer 1 of
``arr_drbg_rand_arb``) when the ingress starts it, in job order. The ingress writes the word
into the frame that it hands to the egress and sends it as the IV block. A fault word fails
the job as a key that failed its check does: the packet runs through the AES pass and the
hash to keep the stream in step, the egress writes nothing, and the job completes with
fault-check failure. The job waits at the ingress until a word is there, and the arbiter
offers a fault word whenever the DRBG cannot serve, so a failed or uninstantiated DRBG never
holds the framer. A reseed whose entropy source has stopped holds it for at most 4,095
cycles (see DRBG).

The chains live in the framer rather than in the lanes. An earlier design gave each lane
28 CBC slots with their own 128-byte windows, which would have needed per-slot read and
write commands of 128 bytes on the LANE3 stream, each with its own realignment state, and
a hash feed from the slots' output windows, in effect a second framer. The HMAC port needs
only the chains and a window deep enough to hold the text of every packet that a chain is
working on, and it keeps the egress, the hash feed and the write order of the other HMAC
ciphers. The cost is the window RAMs (2,048 x 128 twice and 2,048 x 14).

The target 2 budget at 480 MHz, for 1,400-byte tunnel packets with AES-256-CBC and
HMAC-SHA-256:

==========================  ===================================================================
Resource                    Need for 25 Gb/s (one packet every 215 cycles)
==========================  ===================================================================
AES lanes' HMAC port        88 blocks a packet (1,400 payload, 6 pad and 2 trailer bytes), 0.41
                            blocks a cycle, which needs 14 of the 28 chains busy. Both lanes
                            have every input cycle free when no GCM traffic runs.
Window                      92 entries a packet (setup, two associated-data blocks, 88 data
                            blocks, length block), so the 2,048 entries hold about 22 packets
Hash cluster                1,432 hashed bytes, 23 SHA-256 blocks for the inner hash and 1 for
                            the outer, 65 cycles each on one of 8 cores, 195 cycles of the 8
                            cores a packet, so the cores must be 91% busy
Packets in the framer       about 2,800 cycles of encryption, the hash of the blocks that
                            waited in the window behind earlier packets, and the write, about
                            4,000 cycles, so about 19 packets between ingress and egress, where
                            the egress takes 32
DMA (LANE3)                 1,400 bytes read and 1,468 written a packet, 7 bytes a cycle each
                            way
DRBG                        one 16-byte word a packet with ``IV_DRBG``, against one block
                            every 16 cycles that a generate gives
==========================  ===================================================================

The packets in the framer and the hash cluster are the tightest. The cores are 77% to 79%
busy in the NULL and inbound CBC rate runs of ``dv/unit/esp``, which is about 22 Gb/s. The
outbound CBC rate run there (32 packets) reaches 15.3 Gb/s overall and 24.9 Gb/s from the
eighth completion on with 28 chains and the registered pick (15.5 and 25.4 Gb/s with 24
chains and a pick in the ready cycle), with the hash cores busy in 55% of the whole run. The target 2 run (512 packets over 64 rings) reaches 26.04 Gb/s outbound and 26.75 Gb/s
inbound with 28 chains, the same as with 24, so the chains are not what limits it there.

Results come back in any order and are filed by context into their slot. The output side
sends the oldest slot's data beats and then, once its result is in, one tag beat inbound
(the compare result) or one or two tag beats outbound (12 to 32 ICV bytes), and frees the
slot. The egress writes the ICV as the end of the packet's final burst. Inbound it takes
the compare result into the same status order as GCM, so an ICV mismatch reaches the
per-SA commit as a failed job and leaves the window alone.

Dispatch works out the HMAC lengths from the GCM ones that the parse has already made,
moved by the difference in overhead (8 header bytes, the IV and the ICV against GCM's 32).
The sums are formed in the first check stage and compared with ``dst_len`` in the second,
because the SA's HMAC is only known there. An SA whose ``auth`` is not one of the four
HMACs is refused with malformed descriptor. The ingress shares the first lane's key port
through an arbiter, as the ChaCha ingress does with the second, so CTR and CBC can read
their AES keys.

The HMAC egress queues up to 32 jobs (8 for the lane framers), one for every value of the
5-bit lane packet number. A job enters it when the ingress starts the packet and leaves when
its last beat has gone to the write stream, so this depth bounds the packets in the framer.
It then waits for its write responses in a queue of 8, and the ingress reads the payload of
up to 4 more jobs ahead, so up to 44 jobs of the class can have been read with none of them
finished. At 8 every core
that finished a packet waited for the oldest packet to be written and a new one to be
opened. At 16 the chains held most of the packets, and the hash cores were 46% busy in the
outbound CBC rate run of ``dv/unit/esp``. The HMAC stage keeps 16 slots, because a packet
takes its slot only when its first block leaves the window, after most of its chaining.

The class has its own stream because its writes wait on the hash. A stream completes its
write commands in order, so a packet whose ICV is late would hold up every write queued
behind it. On a shared lane stream that would be GCM or ChaCha output, which the class
split is meant to protect. The cost is one more pair of stream buffers (256 read beats,
64 write beats) in the DMA.

Known limits of this build:

* The egress writes the packets in order, so while the oldest packet's hash finishes the
  later packets' output waits in the 1,024-beat queue (about 11 packets of 1,400 bytes).
  With packets of one length the hashes finish nearly in order and the queue never held up
  the intake in the rate tests. A long packet among short ones would hold the short ones'
  output for up to its whole hash.
* A packet whose HMAC states fail their SECDED check (``sa_esp_auth_error``) runs on and
  completes with uncorrectable memory error, but its output is still written, because the
  egress has started the packet's write before the states arrive.
* ``arr_esp_hmac_aes`` synthesized alone misses 480 MHz. The worst internal path (−682 ps
  at the end of synthesis, −548 ps after the floorplan repair) runs from ``head`` through
  the done bit of the head entry and the pick to the text RAM's read address, and about
  1.9 ns of it is two nets with no buffering: ``head`` into the 2,048-entry done-bit
  select and the read address into 32 macros. ``tail`` into the registered ready bits
  misses by 457 ps the same way. Registering the read address (the pick and the output
  decided a cycle ahead, with the head entry's done bit in a flop) has not been done.

HMAC cycle budget
~~~~~~~~~~~~~~~~~

A 1,400-byte tunnel packet with HMAC-SHA-256 hashes 1,412 bytes for NULL (ESP header,
payload, two pad bytes and the trailer) and 1,432 bytes for AES-CBC (with the IV and 16-byte
padding). Behind the inner state that already covers the key block, both take 23 inner
blocks with the padding and one outer block, so 24 blocks of 65 cycles, or 1,560 core
cycles per packet. The eight cores then finish one packet every 195 cycles, which is
27.6 Gb/s at 480 MHz. Target 2 (25 Gb/s) allows 215 cycles per packet, so the cores must
run blocks in at least 90.7% of all cycles, and every idle cycle beyond the one at the end
of each block costs rate. A packet's blocks run one after the other, so a packet takes at
least 1,560 cycles, and eight packets must be hashing at any time.

The rate tests of ``esp_hmac_tests`` sort every idle core cycle by its cause. The run is
split into a ramp (until eight packets have left the intake), a steady part and a tail
(after the last packet has left the intake). The table gives the figures for 32 outbound
NULL packets under the 200-cycle memory model with 10% ready drops, in core cycles.

===========================  ============  ===========  ===========  ===========
Cause                        Before, ramp  Before,      After, ramp  After,
                                           steady                    steady
===========================  ============  ===========  ===========  ===========
block end (one per block)    41            580          44           528
loading the next block       59            143          56           0
no grant yet                 42            38           36           0
open context short of data   3,223         1,508        2,165        0
egress job queue full        1             237          0            0
HMAC states read and open    150           150          180          0
nothing from the ingress     3,183         763          3,957        0
===========================  ============  ===========  ===========  ===========

The steady part went from 91.6% to 98.5% busy, which is the most a core can reach. The
two causes were the chunks stuck at the port (see HMAC framer) and the 8-job egress queue.
The tail (about 3,200 core cycles) and the ramp remain. In the ramp the first packet needs
two 200-cycle reads before its first block, and the packets arrive one per 90 cycles
because the intake takes one 16-byte block per cycle. In the tail the last packets' hashes
run alone. A run of 32 packets therefore stays near 23 Gb/s, while a long run such as the
512 packets of the target 2 test spends a few percent of its time in these two parts.

AES lanes
---------

Each ``arr_aes_lane`` is a 28-stage AES pipeline with on-the-fly key expansion, a GHASH
unit and a 64-entry output FIFO. The key travels with each block and each round position
has a key step (``arr_aes_key_step``), so consecutive blocks may use different keys
and key sizes.

``arr_aes_round`` is one round in two stages (SubBytes, ShiftRows and the key step, then
MixColumns and AddRoundKey). Rounds are aligned to the end of the pipeline, so AES-128
and AES-192 blocks pass the first four or two round positions unchanged. A block that
produces output is accepted only when an output FIFO entry is reserved for it, so the
pipeline never stalls.

The GHASH unit spreads block i of a packet over accumulator i mod 4, each computing
(acc ^ X) * H^4 on one shared three-stage Karatsuba multiplier (``arr_aes_ghash_mul``).
When the length block arrives a separate fold multiplier combines the four accumulators
with H, H^2 and H^3 while the next packet streams in. Data beats are delayed by the fold
latency, so each tag leaves right after its packet's last data beat. The powers of H
come with a packet's first block and wait in a 16-entry queue until that block leaves
the last round.

Only one GCM packet can be open in a lane at a time.

The HMAC port takes the CTR blocks (``LANE_OP_DATA``, with the counter block) and the CBC
decrypt blocks (``LANE_OP_CBC_DEC``, with the chaining value) of the HMAC framer. The framer
offers one only in a cycle in which it drives no block on the lane's stream
(``esp_lane_valid`` low), and the lane always takes it. Both units decide this from the
framer's stream flops, so neither has a path from an input port to an output port. A stream
block that waits for ``lane_esp_ready`` holds the HMAC port off as well. The block bypasses
GHASH and the output FIFO and leaves on ``lane_esp_hmac_block`` exactly 30 cycles
(``HMAC_PORT_LATENCY``) after it was taken. It uses no output credit, so the port never
changes which cycles the block stream is taken in, and a GCM job never waits behind an HMAC
job.

=========================  =====  ==============  =========================================
Port                       Dir    Type            Meaning
=========================  =====  ==============  =========================================
``esp_lane_hmac_valid``    in     bit             a CTR or CBC decrypt block (never with ``esp_lane_valid``)
``esp_lane_hmac_block``    in     ``lane_in_t``   op, bytes, data, counter, key, key size
``lane_esp_hmac_valid``    out    bit             result of the block taken 30 cycles ago
``lane_esp_hmac_block``    out    ``lane_out_t``  bytes, data (the CTR or CBC result), packet
=========================  =====  ==============  =========================================

CBC in the lane
~~~~~~~~~~~~~~~

CBC decrypt streams like GCM. Every ciphertext block is known up front, so the blocks
enter back to back on the block stream (``LANE_OP_CBC_DEC``, the decrypt key schedule from
``sa_keys_t.decrypt_key``) with the previous ciphertext block, or the IV for the first
block, in ``counter``. The lane XORs it into the decrypted block on the way out, and the
plaintext leaves through the output FIFO in order with the GCM beats.

A CBC encrypt block on the stream (``LANE_OP_CBC_ENC``) carries its chaining value in
``counter``, so the sender must already hold the previous ciphertext. The lane keeps no
chaining state of its own. Outbound CBC packets are chained in the HMAC framer's AES pass,
which sends every block on the HMAC port (see HMAC framer).

Hash cluster
------------

``arr_hash`` runs the SHA-1, SHA-256, SHA-384 and SHA-512 hashes of up to 32 packets at once
on eight cores, in plain mode or as HMAC. Its ESP side serves the HMAC framer and its
SA side the key engine. A packet's hash in progress is a context. The ESP engine opens a
context, the producer (the ESP engine's HMAC framer) streams the packet's authenticated
bytes into it in chunks of up to 16 bytes, and the cluster returns one result per context.
The producer never pads. The cluster appends the SHA padding from the total length when
the closing chunk arrives, and for HMAC it runs the outer hash over the inner digest by
itself.

=========================  =====  ===================  =====================================
Port                       Dir    Type                 Meaning
=========================  =====  ===================  =====================================
``esp_hash_open_valid``    in     bit                  open a context
``hash_esp_open_ready``    out    bit                  a context is free (flop)
``hash_esp_open_context``  out    5 bits               the context an open in this cycle
                                                       gets (flop)
``esp_hash_open``          in     ``hash_open_t``      mode, algorithm, HMAC inner and
                                                       outer states
``lane_hash_chunk_valid``  in     bit                  a chunk is offered
``hash_lane_chunk_ready``  out    bit                  the chunk is taken (flop)
``lane_hash_chunk``        in     ``hash_chunk_t``     context, kind (data, ICV or abort),
                                                       bytes, last, data
``hash_lane_room``         out    32 bits              context c has room for a full chunk
                                                       (flop)
``hash_esp_result_valid``  out    bit                  a result is offered
``esp_hash_result_ready``  in     bit                  the result is taken
``hash_esp_result``        out    ``hash_result_t``    context, digest or ICV, ICV match
``sa_hash_open_valid``     in     bit                  the SA engine opens a state context
``hash_sa_open_ready``     out    bit                  a context is free for the SA engine
``hash_sa_open_context``   out    5 bits               the context an SA open gets (flop)
``sa_hash_open_alg``       in     ``hash_alg_e``       algorithm of the state context
``sa_hash_chunk_valid``    in     bit                  the SA engine offers a chunk
``hash_sa_chunk_ready``    out    bit                  the SA chunk is taken
``sa_hash_chunk``          in     ``hash_chunk_t``     as for the lane
``hash_sa_result_valid``   out    bit                  a state context's result is offered
``sa_hash_result_ready``   in     bit                  the SA engine takes it
``hash_sa_result``         out    ``hash_result_t``    context and chaining value
``hash_core_busy``         out    8 bits               core k is running a round (flop)
=========================  =====  ===================  =====================================

All three streams are valid/ready, and an offered item is held unchanged until it is
taken. The modes are plain hash, outbound HMAC (the ICV is returned) and inbound HMAC
(the ICV is compared). For HMAC the open carries the chaining values after one block of
the key XOR ipad and after one block of the key XOR opad. ``sa_add`` computes them from
the HMAC key, so the cluster never sees the key. The states are written in digest byte
order and left-aligned: 20 bytes for SHA-1, 32 for SHA-256 and 64 for SHA-384 and
SHA-512, whose chaining value has eight 64-bit words.

A data chunk carries 0 to 16 message bytes from the top of ``data``, and only the closing
chunk (``last`` set) may carry 0 bytes. Chunks of different contexts may interleave in any
order. An inbound context also gets the expected ICV as one or two ICV chunks of 16 bytes
(``icv_half`` 0 for bytes 0 to 15, 1 for bytes 16 to 31), before its closing chunk. A
context's message may hold up to 2^32 − 1 bytes. Each context buffers two blocks. A chunk
whose context already holds two blocks that no core has taken waits at the port, and the
chunks behind it wait too. A producer can avoid that wait by offering a chunk of context c
only while ``hash_lane_room[c]`` is 1. The bit does not count the chunks still in the
port's register slice (up to two), so it is a hint and not a credit. A context takes
chunks from the cycle after its open.

A job that fails before its closing chunk (a read bus error, for example) sends an abort
chunk in place of the closing chunk, and nothing more for that context. Because the abort
travels in the chunk stream, it lands behind every chunk the producer sent before it. The
cluster grants no further block of an aborted context and returns no result for it. The
context is free again as soon as no core holds one of its blocks, which is at most one
block time later. A job that fails after its closing chunk simply drops its result.

The result comes back once per open, after the closing chunk, in any order between
contexts. Its ``digest`` holds the full digest in plain mode and the truncated ICV for HMAC
(12, 16, 24 or 32 bytes), left-aligned with zeros behind. ``icv_match`` is 1 when an
inbound ICV equals the expected one, and 0 otherwise and in the other modes. Every byte
of the ICV is compared and the compare takes the same cycles for a match and a mismatch.
An inbound context that did not receive every ICV half its algorithm needs (half 0 for
SHA-1 and SHA-256, both halves for SHA-384 and SHA-512) reports a mismatch. We keep a
received flag per half and context for this, because the ICV table still holds the halves
of the context's previous job. The context is free again in the cycle after its result is
taken.

State contexts serve ``sa_add``, which needs the chaining values after one block of the
HMAC key XOR ipad and one block of the key XOR opad. The SA engine opens a context on its
own port with only an algorithm, sends exactly one block (64 bytes for SHA-1 and SHA-256,
128 for SHA-384 and SHA-512) as 16-byte chunks with ``last`` on the final one, and gets
the chaining value back on its own result port, 20, 32 or 64 bytes left-aligned (SHA-384
returns all eight words, because that is what an HMAC inner state needs). A state context
adds no padding and no length, so its message must be a whole number of blocks. The ESP
side never sees these contexts. The readies of the two requesters are exclusive. A
requester that has been waiting gets the open or chunk port in the next cycle from a turn
flop, which costs the other side at most a cycle per SA open or chunk. The contexts take
one bit more (who opened them), and each result goes back to its opener.

=========================  ==================================================================
Module                     Contents
=========================  ==================================================================
``arr_hash``               wiring
``arr_hash_requests``      open and chunk turns between the ESP side and the SA engine,
                           result routing
``arr_hash_contexts``      context table, free-context pick, chunk intake, block buffers
``arr_hash_dispatch``      block grants, result credits, loader with padding, chaining and
                           outer state tables, write-back arbiter
``arr_hash_core``          one SHA core, eight instances
``arr_hash_result``        result queue, expected ICVs, truncation and compare
=========================  ==================================================================

Contexts and buffers
~~~~~~~~~~~~~~~~~~~~

The context table is kept in flops: algorithm, mode, message length, the bytes buffered
and not yet read by a core (``fill``), and the closed, owned, marker, tail, aborted and
ICV-received flags. Each
context has a 256-byte ring in the block buffer, which holds two blocks (two 64-byte
halves for SHA-1 and SHA-256, two 128-byte halves for SHA-384 and SHA-512). The buffer is
16 byte-wide 1R1W banks, because the RAM macros have no write mask. A bank of 512 bytes is
exactly the wrapper's macro threshold, so each bank word is padded to 16 bits to put the
bank on macros. As flops the 16 banks were 65,536 bits with a 512-way read mux each, all
in one module, which kept synthesis in ABC mapping for most of an hour. A chunk is rotated by
the byte offset of the message length and each bank writes at most one byte, into the
current 16-byte word or the next one. A chunk is taken when ``fill`` plus its bytes fits
in the two halves. Otherwise it waits in the input register slice.

A context is ready when it holds a full block, or when it is closed and its last block
has not been granted yet. The padding is never written. The loader reads the block and
replaces every byte past ``fill`` with the marker byte (0x80) or zero, and puts the
message length in bits into the last 8 bytes of the final block. For HMAC that length
includes the key block that the inner state already covers. When the marker and length
do not fit behind the data, the final block is followed by one more with only the length.

Dispatch and loading
~~~~~~~~~~~~~~~~~~~~

A core asks for its next block as soon as it starts one. The dispatcher serves one core
per cycle in round-robin order and picks in this order:

1. a core whose block ends an HMAC inner hash gets the outer block of the same context,
2. a core with at least three rounds left whose context has its next block ready keeps
   the context (a continuation, which needs no chaining value from the table),
3. any other core gets the next ready context that no core holds, in round-robin order
   over the 32 contexts.

A grant that ends a hash takes one of 8 result credits, so the result queue always has
room and a core never stalls on a full queue. The loader serves grants in order. It reads
the chaining value (or, for an outer block, the outer state) and 4 or 8 buffer words, one
per cycle, pads them and writes them into the core's shadow registers. The context's
half is freed when its last word is read. At 8 loader cycles per SHA-512 grant the
loader is at most 80% busy with all cores on SHA-512.

When a block ends, its sum either goes back to the chaining table (and the context is
released for any core), stays in the core for a continuation or an outer block, or goes
to the result queue. The cores' sums leave one per cycle through a round-robin arbiter.
An open writes the chaining table in the same cycle it is accepted, so a write-back
waits for it.

SHA core
~~~~~~~~

A core has one 64-bit datapath for all four algorithms. SHA-256 and SHA-1 use the low
32 bits of every word, the carry-propagate adders drop the carry into bit 32, and the
sigma functions are selected by width. SHA-1 maps its five words onto ``a`` to ``e``, its
round function takes the place of Maj, ``rotl5(a)`` the place of Σ0 and its ``e + K + W``
the place of ``h + K + W``. SHA-384 is SHA-512 with its own initial value and a 48-byte
result, so all three SHA-2 variants differ only in constants. Separate SHA-1 cores would
have saved the width muxes but would have left the SHA-2 cores idle on SHA-1 traffic.

A round takes one cycle. ``h + K + W`` for round t + 1 is added during round t from
``g`` (``d`` for SHA-1), the registered constant and the window word, and is registered
as ``hkw``. In the round, ``hkw``, Σ1(e) and Ch are reduced in carry-save form, then the
new ``e`` adds ``d`` and the new ``a`` adds Σ0(a) and Maj through two more carry-save
levels. Each ends in one carry-propagate add, which is split at bit 32 with the upper
half computed for both carries and selected. The longest path is therefore the sigma
XORs, three carry-save levels and one 32-bit add with a select, against the 1.1 ns of a
32-bit add at the slow corner. The message schedule keeps a 16-word window. The sum
``W[t] + W[t+9]`` is added one cycle ahead, so the new word needs one carry-save level
over σ0, σ1 and that sum, and one split add.

Between blocks there is one extra cycle. In it the core adds the chaining value to the
working state (the feed-forward) and loads the next block from its shadow registers. The
next block's first ``h + K + W`` is formed in the same cycle through a carry-save tree,
because for a continuation its ``h`` and for an outer block its ``W0`` are still the two
addends of the feed-forward. A core therefore runs one block of SHA-256 every 65 cycles
and one block of SHA-1, SHA-384 or SHA-512 every 81 cycles when its next block is loaded
in time. When it is not, the core holds the sum and waits.

One core synthesized alone (``make synth UNIT=arr_hash_core UNIT_F=rtl/hash/hash_core.f``)
has 33,906 cells and a worst slack of +213 ps at the slow corner after floorplan, with the
60% port budget of the shared constraints. The cluster as a whole has not been synthesized.

Results
~~~~~~~

Results leave the queue one at a time. The expected ICV is read in two halves and the
result is written to the output register exactly three cycles after it leaves the queue,
whatever the compare finds. The compare ORs the XOR of every ICV byte under a mask for
the ICV length, so no byte is skipped and nothing depends on the data.

Known limits
~~~~~~~~~~~~

A chunk for a context with two blocks waiting blocks the chunks of every other context
behind it until a core takes one of the two, unless the producer follows
``hash_lane_room`` and keeps at most one chunk per context on the way, as the HMAC stage
of the ESP engine does.

ChaCha20-Poly1305 lane
----------------------

``arr_chacha_lane`` runs the RFC 7634 AEAD (ChaCha20 with Poly1305, RFC 8439) in both
directions. It takes the same block stream as an AES lane, so the framer drives either
lane with the same sequence per packet: a setup beat, the ESP AAD, the data blocks and
the length block. The lane answers with the data beats and then one tag beat. Its stream
types are ``chacha_lane_in_t`` and ``chacha_lane_out_t`` in ``arr_chacha_pkg``, and the
ports carry the AES lane's names (``esp_lane_block``, ``lane_esp_block`` with their
valid and ready). Byte order is also the AES lane's, with the first byte of a block,
key, nonce, ICV or tag in the top bits.

===========  ==========  ========================================================
Beat         ``op``      Fields used
===========  ==========  ========================================================
setup        ``J0``      ``first``, ``inbound``, ``key`` (32 bytes), ``nonce``
                         (salt then the 8-byte IV), ``packet``
AAD          ``AAD``     ``data``, ``bytes`` 8 (SPI, sequence number) or 12 with ESN
                         (SPI, high and low sequence number words)
data         ``DATA``    ``data``, ``bytes`` 16 except on the last data beat (1 to
                         16), ``last`` on the last data beat
length       ``LEN``     ``data`` as for GCM (AAD and text lengths in bits, 64 bits
                         each), ``icv`` when inbound, ``last``
===========  ==========  ========================================================

A packet without text has no data beat. Outbound, the data beats carry plaintext and the
lane returns ciphertext. Inbound it is the other way round, and the 16-byte ICV cut from
the packet comes with the length beat. Every output beat carries the packet's
``packet`` number. The data beats return with their ``bytes`` and ``last`` and with the
unused bytes zero. The tag beat follows the packet's last data beat with ``tag_beat``,
``last`` and ``bytes`` 16, the computed tag in ``data`` and, inbound, ``icv_match`` set
when all 16 bytes equal the ICV. The compare takes the same cycles whether it matches or
not. The egress uses ``icv_match`` exactly as for GCM.

The lane counts the ChaCha20 blocks itself. Block 0 of each packet gives the Poly1305
key and the payload starts at block 1, so the framer sends no counter. The framer's
``{salt, IV, counter}`` field of the AES lane becomes ``nonce``, its top 96 bits.

Inside, the lane is built like this:

=============================  =========================================================
Module                         Contents
=============================  =========================================================
``arr_chacha_lane``            intake, beat FIFO, key contexts, consumer, ICV compare,
                               output merge
``arr_chacha_core``            ten-stage ChaCha20 ring and the feed-forward add
``arr_chacha_step``            one ring stage
``arr_chacha_poly``            Poly1305 sequencing: accumulators, powers of r, folds
``arr_chacha_poly_mul``        six-stage multiply-add mod 2^130 - 5
``arr_chacha_poly_final``      final reduction and the add of s
``arr_chacha_wide_add``        pipelined adder, 32 or 33 bits per stage
``arr_ram_fifo``               FIFO on the 1R1W RAM wrapper with a registered head, shared
                               with the AES lanes (``rtl/common``)
=============================  =========================================================

At intake every beat goes into a 64-entry beat FIFO. The setup beat takes one of 8 key
contexts (key and nonce) and asks the ring for block 0. Every fourth data beat asks for
the next keystream block, so a request names a context and a block counter. Requests
wait in a 16-entry FIFO and enter the ring through a register stage that reads the
context. A request is taken only while the 16-entry keystream FIFO has room reserved for
its block, so the ring never has to stop.

A consumer walks the beat FIFO in order. The setup beat takes block 0 and sends r
(clamped) and s to Poly1305. A data beat XORs its quarter of the current keystream block,
goes to the 64-entry output FIFO and sends its ciphertext to Poly1305. The AAD goes to
Poly1305 as it is, and the length beat becomes the RFC 8439 length block (the byte counts
of the AAD and the text, little-endian). The length beat also releases the packet's
context and writes a tag slot into the output FIFO. When the tag comes out of Poly1305,
it is compared with the ICV that was queued at intake and waits in an 8-entry tag FIFO.
The output merge sends data beats as they come and holds at a tag slot until its tag is
there. A packet moves through the lane in several pieces at once, so up to 8 packets can
hold a context and up to 8 tags can be outstanding.

ChaCha20 ring
~~~~~~~~~~~~~

Each ring stage does one add-xor-rotate step on all four columns. A block enters at
stage 0 in an empty slot, goes round the ring eight times and leaves after stage 9 of
pass 7, so it sees steps 0 to 79 (20 rounds of four steps). Step ``10 * pass + stage`` has
type ``step mod 4``, which alternates between two values per stage from pass to pass.
Even stages always do ``a += b; d ^= a`` and rotate by 16 or 8, odd stages always do
``c += d; b ^= c`` and rotate by 12 or 7. At the last step of a round an odd stage also
rotates rows b, c and d, into diagonal order after a column round and back after a
diagonal round. For example, stage 3 in pass 2 runs step 23, the last step of round 5 (a
diagonal round), so it rotates by 7 and puts the columns back.

With ten blocks in flight one block leaves every 8 cycles on average, which is 640 bits
of keystream per 10 cycles. The exit stage adds the input words back (key and nonce come
from the context table, the counter travels with the block) and writes the 64 bytes into
the keystream FIFO.

Poly1305
~~~~~~~~

Numbers are held as ten limbs of 13 bits, so 2^130 falls on a limb edge and the fold by 5
needs no shifts. ``arr_chacha_poly_mul`` computes ``a * b + m`` in six stages: the
registered operands, the 100 products of 14 by 14 bits, the column sums in two halves,
the columns, the fold of the upper columns times 5 with ``m`` added, and the first of two
carry passes. The second pass is combinational into the result register. Results have
limbs below 2^14 and stay partly reduced, which is what the multiplier takes as input.

Block i of a packet goes to accumulator i mod 5, which computes ``h * r^5 + m``. An
accumulator's result is back 7 cycles after it was issued, so the five accumulators
take up to five blocks every 7 cycles. The first block in each accumulator skips the
multiply. After the length block five fold operations multiply the accumulators by r^5
down to r (in issue order from the accumulator after the last block) and their sum goes to
``arr_chacha_poly_final``. That stage does two carry passes, forms the 131-bit value
and sums six candidates in parallel (h, h + 5 and h + 10, each with and without s), then
picks the reduced tag by the carries at bits 130 and 131. The tag leaves 8 cycles after the
last fold result.

The powers r^2 to r^5 of a packet are made on the same multiplier when its key arrives,
as r^2 = r * r, r^3 = r^2 * r, r^4 = r^2 * r^2 and r^5 = r^4 * r, and take precedence over
blocks. There are two power sets, so the next packet's powers are made while the current
packet runs. Only a block that finds its accumulator already used waits for r^5.

Buffers
~~~~~~~

=======================  =========  ===========  ==================================
Buffer                   Entries    Bits         Storage
=======================  =========  ===========  ==================================
Beat FIFO                64         147          ``arr_ram_1r1w`` and head registers
Keystream FIFO           16         512          ``arr_ram_1r1w`` and head registers
Output FIFO              64         141          ``arr_ram_1r1w`` and head registers
Keystream requests       16         35           flops
Key contexts             8          352          flops
ICV FIFO                 16         133          flops
Tag FIFO                 8          140          flops
Poly1305 operations      8          258          flops
=======================  =========  ===========  ==================================

Lane testbench
~~~~~~~~~~~~~~

``dv/unit/chacha`` drives the lane with the framer's block sequence and checks every
output beat against the ``cryptography`` package's ``ChaCha20Poly1305`` (and its
``ChaCha20`` for the keystream). All cases run in one model from random initial state
with the bound checkers on (``python3 -m pytest -q dv/unit/chacha``).

===============================  ============================================================
Case                             Checks
===============================  ============================================================
``rfc8439_aead_vector``          the RFC 8439 AEAD example (12-byte AAD), sealed and opened
``keystream_from_block_1``       zero plaintext gives the ChaCha20 keystream from block 1
``lengths_0_to_64``              every length from 0 to 64 bytes, both directions, ESN on
                                 and off
``random_lengths``               40 packets of 0 to 1,500 bytes, both directions, bad ICVs,
                                 input gaps and 50% output ready
``icv_error_each_byte``          a one-bit ICV error in each of the 16 bytes and a match,
                                 with the same tag latency for all 17
``back_to_back_backpressure``    60 short packets with 30% input gaps and 30% output ready,
                                 then 30 packets at 5% output ready
``reset_in_traffic``             reset mid-packet, then a packet offered in the first cycle
                                 after reset
``throughput_1400``              24 outbound 1,400-byte packets back to back
===============================  ============================================================

``throughput_1400`` measures 608.7 bits of payload per 10 cycles (20 packets in 3,680
cycles after four packets of warm-up), which is the ring's own limit of 23 blocks in 184
cycles per packet. Inbound, a 100-byte packet on its own gets its tag beat 128 cycles after
its length beat is taken, whether the ICV matches or not.

The two largest pieces were taken through the project's synthesis flow alone, up to
floorplan timing at the WC corner with the 60% port budget. The ring (``arr_chacha_core``)
has 41,471 cells and +184 ps of worst slack, on the path from the context port through
the entry mux into stage 0. The Poly1305 multiplier (``arr_chacha_poly_mul``) has 146,187
cells and +110 ps, on the second carry pass into its output port. The rest of the lane has
not been synthesized.
Public-key accelerator
----------------------

The PKA does modular arithmetic on operands of 256 to 4,096 bits in 64-bit words. Its
arithmetic core (``arr_pka_core``) holds an operand memory, two Montgomery lanes, a
multiprecision adder and a microcode sequencer. A routine in the microcode ROM runs RSA,
ECDSA or ECDH from operands already in the operand memory and ends in a HALT with a
status. The job front end (``arr_pka_job``) loads a job's key record and input into the
operand memory, starts the routine and writes the result. ``arr_top`` connects it to the
scheduler's PKA queue, the PKA stream, the key store's unwrap server and a random-word
buffer, and leaves it out when ``PKA_EN`` is 0. The unit also has its own testbench.

========================  ============================================================
Module                    Contents
========================  ============================================================
``arr_pka_pkg``           instruction format, operand memory map, stream types, ports
``arr_pka_ucode_pkg``     the microcode routines as named instruction constants
``arr_pka_curve_pkg``     P-256 and P-384 constants and their load order
``arr_pka``               the unit: front end, ECC loads and core
``arr_pka_job``           job front end: clears, key record, input, result, completion
``arr_pka_job_decode``    job decode (routine, sizes, lengths) and key record layouts
``arr_pka_ecc_load``      curve constants and random words into operand memory
``arr_pka_core``          the core and its host access ports
``arr_pka_mem``           eight operand banks with read and write crossbars
``arr_pka_mont``          one Montgomery lane with two 64x64 multipliers: slot issue and
                          operands
``arr_pka_mont_column``   the lane's column, carry and top stages and its accumulator
``arr_pka_mul64``         the pipelined 64x64 multiplier
``arr_pka_addsub``        modular add and subtract, compare, copy, shifts by one bit
``arr_pka_seq``           sequencer with loops, call stack and the exponent registers
========================  ============================================================

Operand memory
~~~~~~~~~~~~~~

The memory is eight ``arr_ram_1r1w`` banks of 1,024 64-bit words (512 Kbit), in two sides
of four. A side has a table bank, a modulus bank, a work bank and a factor bank. An
instruction names an operand by side, bank kind and slot. A slot is ``2^slot_shift`` words
in the modulus, work and factor banks and ``2^table_shift`` words in the table bank, both
set per job. A dual instruction names side 0, and lane 1 runs it on the same slots of
side 1, which is how the two CRT halves run side by side.

Every requester (the A, B and N reads of each lane, the adder, the sequencer or host) gets
one read of one bank per cycle, with the word back a cycle later. There is no arbitration.
The microcode places operands so that no two requesters meet on a bank, and the memory's
checker asserts it. A multiplication reads B and N every cycle, so they must sit in
different banks. A is read once a row in a slot with no other read and can share a bank
with either.

The writes of the job front end and the ECC loads reach the memory through a register in
``arr_pka``, because their valids follow the unwrap and random-word handshakes at the
ports in the same cycle, and the crossbar and macro address decode behind them did not fit
in the cycle (−177 ps from ``keys_pka_unwrap_req_ready`` at the end of synthesis). The
front end starts a routine or a clear at least two cycles after its last word, so the
later write is never overtaken.

For an RSA-CRT job the memory holds:

===========  ====================================  ===================================
Bank kind    Side 0                                Side 1
===========  ====================================  ===================================
modulus      p, dp, c, n                           q, dq, c, e
factor       R² mod p, 1, qInv, R_f² mod n         R² mod q, 1
work         X0, X1, m1, temporaries, result       X0, X1, m2
table        c^k R mod p for k = 0 to 15           c^k R mod q
===========  ====================================  ===================================

Here R = 2^(64(h+1)) for halves of h words and R_f = 2^(64(2h+1)). A modulus slot keeps
-N^-1 mod 2^64 in its last word, and every slot is zero above its value. The slot shift
is 5 for RSA-1024, 6 for RSA-2048 and 7 for RSA-4096.

An ECC job has h the curve size in words (4 for P-256, 6 for P-384), R = 2^(64(h+1)) and
both shifts 5. Every value is h+1 words. The point formulas run their products two at a
time, one on each lane (see Routines), so the banks are filled with that in mind. Lane 1
reduces by its own copy of p in modulus slot 3 of side 1, the ladder points keep their y
coordinates in the side 1 table bank, and the formula temporaries are spread over three
banks.

===========  ===========================================  ===================================
Bank kind    Side 0                                       Side 1
===========  ===========================================  ===================================
modulus      p, n                                         input values, p for lane 1 (slot 3),
                                                          blinding word, nonce
factor       R² mod p, R² mod n, b, G, then derived       d or Q, signature and verify values,
             constants (1, Montgomery forms, p - 2)       temporaries T10-T12 (slots 12-14)
work         temporaries T0-T5, X3, Y3, Z3, lane 0        base point, scalar, inversion values,
             scratch, the two result slots                lane 1 scratch, T6-T9 (slots 11-15)
table        x and z of R0 (slots 0, 2) and R1 (8, 10)    y of R0 (slot 1) and R1 (slot 9)
===========  ===========================================  ===================================

Montgomery lanes
~~~~~~~~~~~~~~~~

A lane computes D = A B 2^(-64 rows) mod N word-serially (CIOS). Row i adds a_i B and
m_i N to the accumulator, one column per slot, and shifts it down a word. The a_i b_j
products go to one multiplier and the m_i n_j products to the other. ``arr_pka_mont``
issues the slots and feeds the multipliers, and ``arr_pka_mont_column`` sums the columns
into the accumulator, which is a pair of ``arr_ram_1r1w`` (even and odd words) of the
lane's own, read one column ahead and written with the result of the previous column.

The quotient digit m_(i+1) of the next row is needed when that row starts, which is
before the current row has finished. We therefore form it as::

  m(i+1) = T0 n' + a(i+1) (b0 n')  mod 2^64

where T0 is the new low word, known after the current row's second column. Both products
go through the multipliers in one spare slot of the row, at position 8, and (b0 n') is
formed once in the prologue of each multiplication. A row therefore takes
max(issued columns + 1, 14) cycles and a multiplication 10 + rows × that.

The prologue forms (b0 n') and then m0 = a0 (b0 n') before row 0. In an exponentiation
the B of each product is the previous result of the same lane, and the spare slot of that
product's last row forms T0 n' = d0 n', which is the next (b0 n'). The sequencer marks such
a product as chained: its B is the lane's last result, with the same modulus and size, and
no adder operation or lone lane 1 product has run since. The lane then takes (b0 n') from
that spare slot, and the prologue only forms m0, in 5 cycles instead of 10. A chained
product must have at least 4 issued columns, because it takes the top word of B and bit 63
of the word below it from the top stage at row 0 position 2 (its prologue ends before the
previous product has written them to memory).

Squaring
~~~~~~~~

``SQR`` squares a value (A and B name the same slot). Row i then adds a_i² in column i and
2 a_i a_j in column j for every j > i, and nothing in the columns below i, whose products
earlier rows have already added. The doubled word is formed as B is read, by shifting it
left one bit and taking in bit 63 of the word below, so every product stays 64 x 64.
Column 0 of every row after the first has no a_i term, so the spare slot forms
m(i+1) = T0 n' alone.

The columns below i still carry m_i n_j, and the lane issues them two to a slot: the even
column's n_j comes from the N bank, and the odd column's from a copy of the odd words of
N that the lane takes while row 0 reads every column. The column stage sums the lower
column as before and the upper one (accumulator word, its m_i n_(j+1) product and the
lower column's high word) beside it. The carry stage adds the upper column three times,
for each carry the lower column can pass up (at most 2, because it holds at most three
words), and picks one. From row 2 on, column 1 lands in the first slot, so the spare slot
moves to position 7 and the row may end a cycle earlier, at 13. The last row writes its
words to operand memory, one a cycle, so it issues its columns singly.

For a squaring of h+1 words (h issued columns) row i takes::

  row 0 and 1           max(h + 1, 14)
  row i, 2 <= i < h     max(h + 1 - floor(i/2), 13)
  row h (last)          max(h + 1, 14)

At 1,024 bits (h = 16) the rows take 245 cycles instead of 289, and a squaring 268 cycles
from start to halt instead of 312. At 2,048 bits (33 words) a squaring takes 872 cycles.

The top column of a squaring takes 2 a_top plus bit 63 of the word below it, which is 0 to
3 times a_i, so the lane keeps 3 a_i beside a_i. The top stage grows to 67 bits and the top
word to three bits, because a squaring row can leave up to 6N in the accumulator. The
final result is the same as that of a product, below 2N.

The operation order never depends on a key bit. The microcode names a squaring by its
place in the fixed-window schedule (``SQR`` instead of ``MUL``), and a squaring's time
depends only on its size.

Lazy reduction
~~~~~~~~~~~~~~

The lanes keep results lazily reduced. With operands below 2N and R > 4N the result is
below 2N, so no final subtraction is needed. This is why a half of h words runs with
h+1 words of operand (the top word holds at most one bit). A multiplication by 1 gives a
result of at most N, which is how the routines bring values out of the Montgomery domain.

Every multiplication of the microcode runs at a lazy size (cols is h+1 or 2h+1), where the
top word of N is zero and the top word of B is 0 or 1. For these sizes the sequencer sets
the command's ``narrow`` bit, and the lane issues only cols - 1 columns to the
multipliers. The top column is formed without them: its a_i b_top term is a_i or zero and
its m_i n_top term is zero. The top stage adds a_i (when b_top is 1) and the previous
row's top word to the carries of the last issued column, and gives two words, the top
column and the small word above it. The top column's word is kept in a register for the
next row rather than in the accumulator. In the last row the second word goes to memory
one cycle after the first. For a 1,024-bit half (17 words) a row takes 17 cycles instead
of 18.

Without a chain, the lane reads the top words of B and N at prologue count 8 rather than
with b0, and for a squaring bit 63 of the word below the top at count 9. B is often the previous product's
result, and its top word is written up to nine cycles after that product's last issue,
which is after the next product's early prologue. The checker asserts that both top words
are in range.

At 2,048 bits (33 words) one product takes 1,112 cycles from start to halt. The RSA-2048
CRT operation with its check takes 351,102 cycles with e = 65,537 (``ARR_LONG=1``,
``dv/unit/pka/test_pka.py::test_pka_rsa``, ``rsa_crt_2048_cycles``), against 400,000 for
target 3. Each half takes 1,024 squarings and 274 other products, side by side on the two
lanes, and the check 16 squarings and 5 products at 1,024 bits on both lanes. The check
grows with the one bits of e, which the key record allows up to 64 bits long: the operation
takes 362,370 cycles for e = 2^31 - 1 and 379,380 for e = 2^61 - 1
(``rsa_crt_2048_long_public_exponent``). With the check at 2,048 bits on one lane, the
operation took 361,494 cycles for e = 65,537. At the top level, from the doorbell write to
the completion record, the operation takes 371,805 cycles (``dv/tb/test_top.py``,
``top_pka.target3_rsa2048``), of which the key record's unwrap takes most of the 20,700
cycles outside the core.

The 64x64 multiplier has four stages: operand registers, sixteen 16x16 partial products,
a four-level carry-save tree that packs the products into seven rows and compresses them
to two, and a carry-select adder in 32-bit blocks. Each stage has at most one 16x16
multiply or one 32-bit add with a short carry-select chain, which fits the 2,083 ps cycle
at the slow corner. In the lane, the column stage compresses five words to two, and the
carry stage adds them with the three-bit carry of the previous column, a 67-bit carry-select
add. The upper column of a pair is compressed from three words to two beside it, and its
three sums are formed in parallel with the lower column's add, so the pair adds only a
three-way select after that add. Beside it the carry stage sums the two high words of the
column for the top stage. The top stage adds that sum, the column carry and a base register
(previous top word plus the a_i select), which is formed when the last column is issued, so
it stays a two-word add as before. The 3 a_i of a squaring's top select is formed a cycle
after a_i is read, well before the last column.

Adder and shifter
~~~~~~~~~~~~~~~~~

``arr_pka_addsub`` keeps two candidates per word in its own scratch RAM (for example X+Y
and X+Y-N) in a first pass, and the second pass copies the one chosen by the final carry
and borrow to D. The adder has three read ports. For a modular add, subtract or compare
whose X, Y and N sit in three different banks (or X is Y and N sits apart), the first pass
reads a word of each every cycle, forms X+Y as the words land and the corrected word a
cycle later. Otherwise it reads X, Y and N of a word in turn over three cycles, as the
shifts always do. A copy or a constant reads only X, one word a cycle, so a copy of w words
takes about 2w cycles. Both passes always run, so the time depends only on the word count
and the operand placement, never on the data.

Compare sets the equal and less flags for branches. Copy zero-extends a value to a longer
size, and constant writes a small value with zeros above it.

Sequencer and instruction format
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer issues one instruction a cycle and holds it until its unit can take it. A
multiplication waits for its lanes to accept (a lane accepts the next command as soon as
it has issued every read of the current one), an adder operation waits for both lanes to
drain, and a branch or HALT waits for everything to finish.

``MULB`` runs a product on lane 1 alone with its operands as named, beside the lane 0
product just before it. A product on lane 0 alone waits until lane 1 has drained, and
``MULB`` waits for an idle lane 1, so a ``MULB`` always starts exactly one cycle after its
partner and any later product can read its result. With that fixed offset the two lanes
never read a bank in the same cycle if the pair's B and N operands sit in four different
banks and the two results in two. The A reads fall into cycles where the other lane reads
nothing. The microcode must also keep a ``MULB`` from reading its partner's result. The
sequencer's checker asserts the pairing, and the memory's checker the banks.

==================  ======================================================================
Field               Meaning
==================  ======================================================================
``opcode``          operation (see below)
``dual``            run a multiplication on both lanes, lane 1 on side 1
``a``, ``b``,       operands as side, bank kind and slot. For ``MULW`` the slot of ``a`` is
``n``, ``d``        the top four bits of the lane's exponent register
``rows``, ``cols``  sizes in words: h, h+1, 2h, 2h+1, 2h+2 or 1
``cond``            branch condition: always, equal, not equal, less, not less, exponent
                    bit set or clear
``count_source``    loop count from ``imm``, from the size ``cols``, or from the exponent
                    bit count
``target``          branch or call target, or the last instruction of a loop body
``imm``             loop count, constant value or HALT status
==================  ======================================================================

The operations are ``MUL``, ``SQR`` (square, see Squaring), ``MULW`` (multiply by the table
entry that the exponent window selects, then shift the window out), ``MULB``, the adder operations ``MODADD``,
``MODSUB``, ``CMP``, ``COPY``, ``CONST``, ``SHL1`` and ``SHR1``, the exponent operations
``EXPINIT``, ``EXPLOAD``, ``EXPNORM`` and ``EXPSHIFT``, ``LADDER``, and ``LOOP``,
``CALL``, ``RET``, ``BRANCH`` and ``HALT``.

``LADDER`` with ``imm`` 1 moves the top bit of the exponent register into the swap bit and
shifts the register, and with ``imm`` 0 clears the swap bit. While the swap bit is set,
slot bit 3 of every table-bank operand is inverted. The ECC ladder keeps R0 in table slots
0-2 and R1 in slots 8-10, so a scalar bit of 1 makes the same add and double instructions
work on the two points the other way round. No data moves and no instruction depends on
the bit, only the addresses do. The ROM has 512 entries (9-bit program counter).

A ``LOOP`` pushes its body onto a two-entry loop stack. The instruction at the body's end
jumps back while the count lasts, with no cycle spent on the loop. Two nested loops may end
on the same instruction, and a count of zero skips the body. The last instruction of a
body must not be a branch, call or return. ``CALL`` and ``RET`` use a four-entry stack. A
third nested loop, a fifth call or a return with an empty stack stop the routine with
fault status and an error flag, which the microcode never does.

Routines
~~~~~~~~

=====================  =============================================================================
Routine                Work
=====================  =============================================================================
``RSA_CRT``            checks c < n, reduces c mod p and mod q, builds the 16-entry tables, raises to
                       dp and dq with fixed 4-bit windows on both lanes, recombines
                       m = m2 + q (qInv (m1 - m2) mod p), then checks m^e = c mod p and mod q
``RSA_PUBLIC``         checks c < n and computes c^e mod n
``POWER_PUBLIC``       subroutine of ``RSA_PUBLIC``, square and multiply over the public exponent
                       after its leading one
``MODMUL``             one dual Montgomery product, for the lane tests
``EC_SIGN``            ECDSA sign: k = c mod n, blinding, k G, r, then s by Fermat inversion of k mod n
``EC_VERIFY``          ECDSA verify: Q and r, s range checks, w = s^-1, two ladders and one addition
``EC_KEYGEN``          d G with blinding, to affine coordinates
``EC_SHARED``          input point check, d P with blinding, x of the result
``EC_LADDER``          subroutine, Montgomery ladder over h+1 scalar words, one add and one double a bit
``EC_POINT_ADD``,      subroutines, complete projective formulas for a = -3 (Renes, Costello and Batina
``EC_POINT_DOUBLE``    2016, algorithms 4 and 6), so the point at infinity and equal inputs need no branch
``EC_BLINDING``        subroutine, SCALAR + b n by 64 rounds of shift and add with b selected by the
                       swap bit, so the rounds do not depend on b
``EC_INVERT_P``,       subroutines, Fermat inversion, square and multiply over the bits of p - 2 or n - 2
``EC_INVERT_N``
``EC_TO_AFFINE``       subroutine, Z^-1 and the on-curve check of the result
=====================  =============================================================================

The private exponentiation does the same operations for every exponent of a size, four
squarings and one table multiplication per window over every bit of dp and dq, so its
instruction sequence and its time do not depend on the key. The ECC routines only branch on
public values (input checks, the bits of p - 2 and n - 2) and to a failing HALT, so an ECC
job takes the same time for every scalar and random word.

The check of ``RSA_CRT`` runs at the half size on both lanes rather than as m^e mod n at
the full size on lane 0, because a half-size product is about four times faster and the two
sides run together. A copy of m, zero-extended to 2h+2 words, goes to each side and a wide
product reduces it mod p and mod q. The power follows the bits of e as in ``POWER_PUBLIC``,
and its product with the base names the previous squaring as B, so it chains. c mod p and c
mod q are formed again from the input the same way. Both residues are at most p (or q), so
they agree when their difference mod p is 0 or p, and a second subtraction of p turns both
cases into 0. Together the two sides give m^e = c mod n, because p and q are coprime. The
time of the check depends only on e, because a fault found on side 0 still runs the compare
of side 1 in as many steps. The sequencer's ROM had no room left after the RSA routines, so
the check sits after ``EC_SHARED`` at the end of the ROM and in spare entries among the
test routines.

ECC values are kept in the Montgomery domain and below the modulus. A product lands in a
scratch slot below 2p and a ``MODADD`` with zero brings it below p on its way to its
destination. The adder's modular operations need inputs below the modulus, and a lane must
not write a slot that it is still reading, so this costs an adder pass per product. The
pass is in the wide form, because scratch, zero and p sit in three banks. Only the
inversions, whose products feed nothing but other products, keep their values lazily
reduced.

The complete formulas take 14 products and 29 additions for an addition and 13 and 21 for
a doubling. We order them so that the products come in independent pairs: the addition
first forms the six sums of its inputs, and then its products run as seven pairs (X1X2
with Y1Y2, Z1Z2 with the product of the first sums, and so on). The doubling forms all six
products of its inputs in three pairs, the two products by b in a fourth, and ends with
two pairs and one lone product. The pairs are placed as ``MULB`` requires, and the
temporaries are chosen so that every addition except X+Z of each input point has its
operands in different banks.

=============================  ===========  ===========  ==============  ===============
P-256 (cycles)                 point add    doubling     add + double    ECDSA sign job
=============================  ===========  ===========  ==============  ===============
one lane, narrow adder         2,159        1,861        4,020           1,380,012
paired products, wide adder    1,233        1,078        2,311           826,288
one-word-a-cycle copies        1,233        1,078        2,311           824,182
=============================  ===========  ===========  ==============  ===============

All rows come from ``dv/unit/pka`` (``point_add_and_double`` and ``ecdsa_sign_p256``).
A product pair takes about 92 cycles, because the 14-cycle row of the quotient loop, not
the five issued columns, sets the row time at h+1 = 5 words. Two products interleaved on
one lane, or a shorter quotient loop, are what would shorten it further.

Only ``POWER_PUBLIC`` branches on exponent bits, and those are the public exponent's. A
failed check ends with fault status, an input not below n with malformed status. The
result slot is only copied out by the job front end when the status is success.

Ports
~~~~~

``arr_pka`` has these ports, with types from ``arr_pka_pkg`` and ``arr_pkg``.

==================================  ===================  =============================================
Port                                Type                 Carries
==================================  ===================  =============================================
``sched_pka_job``                   ``pka_job_t``        one job in dispatch order
``pka_sched_done``                  ``job_done_t``       the job's status
``pka_dma_rd_cmd``,                 ``dma_cmd_t``,       key record and input reads on the PKA stream
``dma_pka_rd_data``                 ``dma_rd_beat_t``
``pka_dma_wr_cmd``,                 ``dma_cmd_t``,       result writes and their responses
``pka_dma_wr_data``,                ``dma_wr_beat_t``,
``dma_pka_wr_resp``                 ``dma_wr_resp_t``
``drbg_pka_rand``                   ``rand_word_t``      random words for blinding and nonces
``pka_keys_unwrap_req``             ``unwrap_req_t``     wrapped key blob, 64 bits a transfer
``keys_pka_unwrap_rsp``             ``unwrap_rsp_t``     key words in order, integrity result with
                                                         the last word
==================================  ===================  =============================================

Every port is a valid/ready stream. In ``arr_top`` the unwrap port goes to
``arr_sa_unwrap`` inside ``arr_sa``, and the random port to the PKA's word buffer in
front of the DRBG.

Job front end
~~~~~~~~~~~~~

The front end takes one job at a time. It decodes the operation byte (``0x00`` RSA public
operation, ``0x01`` RSA private operation by CRT, ``0x40`` and ``0x41`` ECDSA sign and
verify, ``0x80`` and ``0x81`` ECDH key generation and shared secret, other values
malformed), the curve and the size. An RSA size must be a multiple of 128 bits from 1,024
to 4,096, and an ECC size must be the curve's own. It then clears every bank (1,024
cycles, all banks at once), reads the key record from ``key_addr`` and the input from
``src_addr`` on the PKA stream, and starts the routine. On success it writes the result
to ``dst_addr``. It clears the banks again before the completion, whatever the outcome, so
no key material outlives the job. For an RSA job the key read goes out when the first clear
starts, and the front end holds back the key words (the unwrap port's responses, or the
read beats of a public record) until the clear has finished. The clear then hides behind
the read latency and the unwrap. An ECC job clears first and then loads its curve.

A private key record (interface specification, RSA jobs) is wrapped with AES Key Wrap
under the device key. Its blob goes word by word to the key store's AES core on the
unwrap port, and the plaintext words come back in order and are written straight to
their slots. An integrity failure on the last word ends the job with key unwrap failure.
A public key record is read in the clear.

The input and the result are big-endian byte strings, so the front end reverses the word
order and swaps the bytes of each word. An RSA input goes to both sides. Each ECC input
value goes to a slot of its own, and a two-value ECC result (r and s, or x and y) is read
from two slots. The front end relies on the scheduler to refuse an operation byte whose
bits 7:6 are not the opcode's class.

For an ECC job the front end first has ``arr_pka_ecc_load`` write the curve constants
(about 40 cycles) after the clear. After the input it takes the job's random words from
the DRBG port, two cycles per 128-bit word, and waits for as long as the port has none. A
word with its fault flag set ends the job with fault-check failure. Verify writes no
result, and ``HALT_INVALID`` (a signature that does not verify) completes the job with ICV
mismatch.

PKA testbench
~~~~~~~~~~~~~

The PKA has its own cocotb testbench (``dv/unit/pka``). The core tests load operands
through the host write port, and the unit tests play the DMA, the key store (with the
cryptography package's AES Key Wrap) and the DRBG's random port under random
backpressure. An ECC subroutine is tested by starting the core at its entry; its RET then
finds the call stack empty and stops the run with the stack error, which the test takes
as the return. Results are compared with
Python integers and with keys from the cryptography package.

======================================  ==================================================================
Test                                    Checks
======================================  ==================================================================
``montgomery_random``                   dual products at 256, 512, 1,024 and 2,048 bits, random and
                                        extreme operands, result below 2N, time independent of the data
``montgomery_top_word_extremes``        dual products at 256, 640, 1,024 and 2,048 bits with top words
                                        of A and B of 0 and 1 and the largest and smallest moduli
``montgomery_squaring``                 dual squarings at 256 to 4,096 bits, odd word counts among them,
                                        of 0, 1, N - 1, N, values up to 2N - 1, all-ones top words, bit
                                        63 set in every word, the largest and smallest moduli, time
                                        independent of the data
``sequencer_loops_and_calls``           loop counts 0, 1 and 3, shared and separate loop ends, calls
                                        from loops, a loop in a called routine, calls four deep, branches
``sequencer_stack_limits``              loop and call stack overflow and return underflow stop with error
``adder_operations``                    modular add and subtract, shifts, compare flags
``adder_copy_and_constant``             copies that zero-extend or stop short of the slot, a constant,
                                        nothing written past the size, one read a word
``rsa_crt_1024``                        RSA-1024 CRT with check against pow(c, d, n), edge messages
``rsa_crt_timing_independent``          same cycle count for very different dp of one size, and for a
                                        check that fails on either side
``rsa_crt_fault_and_malformed``         a wrong dp or dq gives fault, c = n gives malformed
``rsa_crt_multiple_of_prime``           inputs p, q, k p, k q, n - p and n - q give pow(c, d, n) and
                                        pass the check
``rsa_public_1024``                     c^e mod n for e = 65537, 3 and 1
``rsa_public_chained_products``         c^e mod n with e of all ones at 128 to 4,096 bits, whose squarings
                                        take b0 n' and the top words from the product before them
``rsa_crt_2048_cycles``                 RSA-2048 CRT with check, result and cycle count (``ARR_LONG=1``)
``rsa_crt_2048_target``                 the cycle count against 400,000 (``ARR_LONG=1``)
``rsa_crt_2048_long_public_exponent``   RSA-2048 CRT with check for e = 2^31 - 1 and 2^61 - 1
                                        (``ARR_LONG=1``)
``rsa_crt_2048_long_exponent_target``   both cycle counts against 400,000 (``ARR_LONG=1``)
``rsa_crt_4096``                        RSA-4096 CRT with check (``ARR_LONG=1``)
``rsa_private_and_public_jobs``         jobs from job port to completion, results written big-endian
``rsa_job_failures``                    corrupted wrap, wrong dp, c = n, bad size and operation, read
                                        error, each with its status and no result written
``key_material_cleared``                every operand bank reads zero after a private job
``curve_setup``                         Montgomery forms of 1, b and G, p - 2, n - 2, the all-ones word
``scalar_and_point_checks``             d of 0, n and n + 5 refused, 1 and n - 1 taken, points off the
                                        curve or with a coordinate not below p refused
``inversions``                          both Fermat inversions of 1, the largest value and a random one
``blinding``                            k + b n for the largest and smallest k and b
``point_add_and_double``                complete formulas with random Z, the point at infinity, P + P
                                        and P + (-P)
``ladder_and_affine``                   k G for a blinded k, affine result, infinity fails its check
``p384_ladder``                         the P-384 ladder (``ARR_LONG=1``)
``ecdsa_sign_p256``                     (r, s) as FIPS 186-5 gives it for the nonce of the random words,
                                        and the ``cryptography`` verifier accepts it
``ecdsa_verify_p256``,                  the package's signature accepted, and refused with ICV mismatch
``ecdsa_verify_p256_changed``           when one bit of s is changed
``ecdh_keygen_timing``                  d G equal to the package's public key, the same cycle count for
                                        two scalars with the same random words
``ecdh_shared_held_random``             the package's shared secret, the job waiting on a held random
                                        port, operand memory clear afterwards
``ecc_job_failures``                    each early ECC failure with its status and nothing written
``ecc_p384_jobs``                       P-384 sign, verify and shared secret (``ARR_LONG=1``)
======================================  ==================================================================

Reset and soft reset
--------------------

``rst_n`` is synchronized once at the top (``rst_n_sync``). The register front end, the
soft-reset sequencer, the DMA's AXI front end and the five port slices run on it. The
rest of the block runs on ``core_rst_n``. It is asserted while ``rst_n_sync`` is low or
``host_core_reset`` is high, and a second synchronizer releases it.

A write of 1 to ``CTRL.SOFT_RESET`` starts the sequencer in ``arr_host_axil``:

==============  ========================================================================
State           Action
==============  ========================================================================
``SOFT_ENTER``  asserts ``host_core_reset`` and waits until ``core_rst_n`` is low
``SOFT_DRAIN``  waits until the DMA front end reports idle for 4 cycles in a row, then
                releases ``host_core_reset``
``SOFT_LEAVE``  waits until the core is out of reset
==============  ========================================================================

While the core is held, ``arr_dma_axi`` finishes each write burst whose address was
accepted (the missing beats carry no strobes), drops R and B as they return and issues
nothing new. The front end keeps the memory port legal, because the memory system is not
reset with the core. While the sequencer runs, register accesses other than ``CTRL`` and
``STATUS`` are answered with 0 and writes are dropped. ``STATUS.SOFT_RESET_BUSY`` reads
1 until the sequencer is back in ``SOFT_IDLE``.

``arr_top`` passes ``host_core_reset`` through one flop before the core reset
synchronizer, so a soft reset clears the core a cycle after ``host_core_reset`` rises.
``arr_dma_axi`` takes ``host_core_reset`` straight into its ``drain`` flop, so ``drain`` is
already high in the cycle in which the core's flops clear. The clear reaches those flops
partway through the cycle on an arc that is not timed, and the front end may sample their
outputs half cleared. ``drain`` masks the valids into the AR and AW slices and the W order
queue, stops the write buffer reads and raises the R and B readies. The slices may still
load a half-cleared ``ar_in`` or ``aw_in`` into an empty output register, but only with
the valid low, and the W beats come from the write buffer RAM, which has no reset. A
burst length therefore never enters the AW slice without its W order entry, or the other
way round. ``arr_dma_checker`` asserts that ``core_rst_n`` falls only after a cycle of
``host_core_reset``, except in a reset by ``rst_n``.

In two-state simulation from a random initial state, an asynchronous reset whose net
powers up low has no falling edge, so the flops behind it keep their random values until
the first clock edge in reset. ``arr_top_checker`` holds every assertion off until a clock
edge has been seen with ``rst_n`` low and turns them on at the next falling edge. A
testbench must therefore clock the block in reset before the checkers watch it.

The per-ring reset is a register command handled in ``arr_host_rings``. It stops fetch,
waits until the ring has no job in flight, then clears the ring's pointers and sends
``host_sched_ring_clear`` so that the scheduler drops the ring's halted state. The rules
that software sees are in the interface specification (Ring commands).

Memories
--------

All RAMs go through ``arr_ram_1r1w``. It has a one-cycle read, and a
read of the address being written returns the old word. ``arr_sa_ecc_ram`` and
``arr_ecc_ram_1r1w`` add SECDED around the 1R1W wrapper. ``arr_ecc_ram_1r1w`` also has the
scrub port and the error injection of the error manager, and holds the job table words and
the SA state, parameters, keys and HMAC states.

A 1R1W wrapper of up to 4,096 bits is a flop array unless its instance sets ``MACRO``, as
the small ring RAMs of ``arr_host`` and the accumulators of the PKA's Montgomery lanes do. A
larger one is built in ``arr_ram_1r1w_tiled`` from the ASAP7 fakeregfile macros, which are
1R1W with separate read and write clocks (both tied to ``clk``). The depth picks the macro:
up to 32 words gives ``fakeregfile_32x46``, up to 64 gives ``fakeregfile_64x64``, and
anything deeper uses ``fakeregfile_128x64`` banks. The width is split into columns of the
macro width, with the top column padded. A write enables only the bank its address falls
in, and so does a read. The bank of the last read is registered and steers a mux after the
macros, so read data holds between reads as it does in the flop array. For example the SA
key RAM (1,024 words of 1,152 bits with SECDED) is 8 banks of 18 columns, 144 macros per
lane.

Before placement the flow buffers no net, so a row address shared by all 144 macros of
such a RAM took about 4.6 ns to switch. When a tiling has more than one bank and more
than eight macros, each bank therefore gets its own copy of the row, ANDed with its bank
match, and a row net reaches only the columns of one bank. A macro ignores its row while
its enable is low, so the gated rows do not change what is read or written.

The tiling is selected by ``SYNTHESIS``, which the flow defines. Simulation keeps the
flop array in every wrapper, because the scheduler, SA and PKA testbenches inject errors
and check key clearing through its ``memory`` array. The tiling itself is simulated in the
common unit testbench, which drives ``arr_ram_1r1w_tiled`` directly in four shapes, one
per macro and one (300 x 250) whose rows are gated per bank. Each macro there has a
simulation model of our own in ``rtl/common/macros``, because the platform ships only
black boxes and a register file model with a different port list. The models hold read
data while ``ren_in`` is low and return the old word when one row is read and written in
the same cycle, which the wrapper relies on. Synthesis leaves the models out and takes the
macros from the platform libraries.

================================  ================  ========================  ======  ============================
Memory                            Owner             Entries                   SECDED  Built from
================================  ================  ========================  ======  ============================
Free slot list                    ``arr_sched``     256 slot numbers          no      flops
Job table, descriptor word        ``arr_sched``     256                       yes     2 x 2 of 128x64
Job table, result word            ``arr_sched``     256                       yes     2 x 2 of 128x64
Job table, reorder link word      ``arr_sched``     256                       yes     flops (3,584 bits)
Lookup queue                      ``arr_sched``     256                       no      2 x 2 of 128x64
Immediate queue                   ``arr_sched``     256                       no      flops
DRBG job queue                    ``arr_sched``     256                       no      2 x 2 of 128x64
Expected next CQ address          ``arr_sched``     64, one per ring          no      flops
Ring and CQ bases, weight         ``arr_host``      64 x 124                  no      1 x 2 of 64x64
Ring interrupt address, data,     ``arr_host``      64 x 136                  no      1 x 3 of 64x64
threshold and timer
Ring threshold and timer copy     ``arr_host``      64 x 40                   no      1 of 64x64
Ring CQ tail, descriptor index    ``arr_host``      64 x 41                   no      1 of 64x64
and record count
Ring CQ tail copy                 ``arr_host``      64 x 16                   no      1 of 64x64
Ring first error index            ``arr_host``      64 x 16                   no      1 of 64x64
DMA read buffers                  ``arr_dma``       per stream, see Streams   no      1 x 6 of 32x46, 1 x 5 of
                                                                                      64x64 or 2 x 5 of 128x64
DMA write buffers                 ``arr_dma``       per stream, see Streams   no      1 x 7 of 32x46 or
                                                                                      1 x 5 of 64x64
SG tables                         ``arr_dma``       4 x 16 entries per        no      flops
                                                    stream direction
SA tags                           ``arr_sa``        4 ways x 256 sets         yes     2 x 1 of 128x64 per way
Poison bitmap                     ``arr_sa``        1,024 x 64 bits           yes     8 x 2 of 128x64
SA parameters                     ``arr_sa``        1,024                     yes     8 x 16 of 128x64
SA state                          ``arr_sa``        1,024                     yes     8 x 5 of 128x64
SA index copy                     ``arr_sa``        1,024                     yes     8 x 2 of 128x64
SA keys and GHASH powers          ``arr_sa``        1,024, one copy per lane  yes     8 x 18 of 128x64 per lane
SA HMAC states                    ``arr_sa``        1,024                     yes     8 x 18 of 128x64
Replay windows                    ``arr_sa``        4 banks of 1,024 x 256    yes     8 x 5 of 128x64 per bank
Victim buffer                     ``arr_sa``        8 entries x 8 beats       yes     1 x 5 of 64x64
Staged SA record                  ``arr_sa``        16 beats                  yes     1 x 7 of 32x46
Inbound results awaiting commit   ``arr_esp``       256                       no      2 x 3 of 128x64
ESP job parameters                ``arr_esp``       256                       no      2 x 5 of 128x64
ESP hit queues                    ``arr_esp``       256 per class             no      2 x 1 of 128x64 per class
ESP dispatch class FIFOs          ``arr_esp``       32 per class              no      1 x 30 of 32x46 per class
ESP header fetch jobs             ``arr_esp``       16 x 350                  no      1 x 8 of 32x46
ESP ingress job records           ``arr_esp``       8 per framer              no      1 x 30 of 32x46 per framer
ESP egress jobs                   ``arr_esp``       8 per framer, 32 in HMAC  no      1 x 30 of 32x46 per framer
ESP commit tails                  ``arr_esp``       1,024 x 8                 no      8 x 1 of 128x64
Lane output FIFO                  ``arr_aes_lane``  64                        no      1 x 3 of 64x64
GHASH powers queue                ``arr_aes_lane``  16                        no      1 x 12 of 32x46
CBC input windows                 ``arr_aes_lane``  2 banks of 112 x 129      no      1 x 3 of 128x64 per bank
CBC output windows                ``arr_aes_lane``  112 x 128 and 112 x 130   no      1 x 2 and 1 x 3 of 128x64
HMAC AES pass window, fields      ``arr_esp``       2,048 x 14                no      16 x 1 of 128x64
HMAC AES pass window, blocks      ``arr_esp``       2,048 x 128               no      16 x 2 of 128x64
HMAC AES pass window, results     ``arr_esp``       2,048 x 128               no      16 x 2 of 128x64
CBC keys and IVs                  ``arr_aes_lane``  28 x 386                  no      1 x 9 of 32x46
CBC chaining values               ``arr_aes_lane``  28 x 128                  no      flops (3,584 bits)
================================  ================  ========================  ======  ============================

The last column gives banks x columns of the fakeregfile macro. The units built on their
own map the same way: the hash cluster's chain and outer tables are 1 x 12 of 32x46 each,
its ICV table 1 x 2 of 64x64 and each of its 16 block buffer banks 4 x 1 of 128x64, the ChaCha lane's beat and output FIFOs are 1 x 3 of
64x64 and its keystream FIFO 1 x 12 of 32x46, and the PKA operand memory is eight banks of
8 x 1 of 128x64, with two for the adder's scratch RAM. Each Montgomery lane has three
64 x 64 memories (the even and odd accumulator words and the copy of the odd words of N).
At exactly 4,096 bits they are under the macro threshold, but each has one read and one
write a cycle, so the lane sets the wrapper's ``MACRO`` parameter and each is one 64x64
macro. In flops they were about 60,000 cells per lane.

The rest of the ring state (about 15k bits) and the scheduler's per-slot next pointers are flops.

DRBG
----

The DRBG is CTR_DRBG with AES-256 and the derivation function, as NIST SP 800-90A
(sections 10.2.1 and 10.3.2) defines it, without prediction resistance. It sits in
``rtl/drbg`` and runs on ``core_rst_n``. In ``arr_top`` it takes jobs from the
scheduler's DRBG queue, writes on the DRBG stream, answers on ``DONE_SRC_DRBG``, reports
a health failure as error source ``ERR_SRC_DRBG`` and is controlled from
``arr_host_drbg``. Zeroize reaches it on the same pulse as the SA cache, and the DRBG
registers the pulse before acting on it, so that its entropy and random-word ports do
not depend on that input within the cycle.

The random-word port feeds ``arr_drbg_rand_arb`` in ``arr_top``, which keeps a one-word
buffer per consumer and fills the empty ones in round-robin order. Buffer 0 is the PKA's
and buffer 1 feeds the CBC IVs of the ESP engine's HMAC framer. Every
output is a flop, and a consumer that is slow to take its word never holds up another
one. A buffered word that no longer matches the DRBG's state is dropped: a good word as
soon as the DRBG fails or is uninstantiated, and a fault word once the DRBG offers no more
fault words (it is usable again, or a starved reseed has taken a sample).
Each consumer therefore sees a fault word while the DRBG cannot serve it, and a fresh
good word afterwards. With both consumers idle, the two buffers take two words after each
instantiate and the 16-word buffer still fills with two refills.

====================  ===============================================================
Module                Contents
====================  ===============================================================
``arr_drbg``          commands, start-up samples, random-word buffer, jobs on the
                      DRBG stream, fault handling
``arr_drbg_core``     instantiate, reseed and generate on one ``arr_aes_iter``
``arr_drbg_health``   repetition-count and adaptive-proportion tests
====================  ===============================================================

We use our own ``arr_aes_iter`` rather than the key store's. The random-word consumers
need about 0.08 bytes a cycle for CBC IVs at the target 2 rate, and a generate gives
about one block every 16 cycles, so one iterative core has room to spare. Sharing the
key store's core would put fills and DRBG requests in one queue, and a long ``drbg`` job
would then delay SA fills.

The derivation function runs its three BCC chains side by side. Every 16-byte block of
the seed string (lengths, entropy samples, the optional 32 extra bytes, then 0x80 and
zeros) goes through three AES operations, one per chain, so the seed string is never
stored and entropy is drawn only as fast as the chains take it. The entropy source is
assumed to carry 1 bit of min-entropy per 8-bit sample. An instantiate takes 384 samples
(security strength plus nonce) and a reseed 256, after 1,024 start-up samples that only
go through the health tests. The health-test cutoffs follow NIST SP 800-90B section 4.4
at that entropy and alpha = 2^-20 (21 for the repetition count, 311 in a window of 512
for the adaptive proportion), and both are programmable.

Generate requests come from two places. When the 16-word random buffer has room for
eight more words it asks for a refill of eight blocks, and a pending ``drbg`` job asks for
its next chunk of up to 64 blocks. When both wait they take turns, so a consumer that
drains the buffer as fast as it fills cannot starve a job, and a 64 KB job cannot starve
the IV and PKA consumers either. Each request is one generate call with its own update. A
request past the reseed interval reseeds from the entropy port first.

A health failure, an uninstantiate command or zeroize clears the key, V and the random
buffer at once. From then on the random port answers every request with a fault word
(``rand_word_t.fault`` set and data zero), and a ``drbg`` job completes with fault-check
failure. A job that was already writing sends zeros for the rest of its bytes, so the
destination holds the random bytes generated before the failure followed by zeros, and
software must not use it. The failure also drops a pending command, an instantiate still
in its start-up samples included, so only an instantiate written after the failure clears
it.

A source that stops sending fails no health test, and a reseed would then wait for it
forever while the IV consumer holds the HMAC framer's ingress. So a 12-bit counter in
``arr_drbg`` counts the cycles with ``entropy_ready`` high since the last accepted sample,
and once it saturates (4,095 cycles) the random port gives fault words and stops popping the
buffer. The next sample clears it. The state is kept and ``drbg`` jobs keep waiting for
their reseed under ``WDOG_DRBG``, because only the random-word consumers hold other jobs.

Errors
------

Each job completes once, with one of the status codes of the interface specification.
In this build the codes come from these places:

==========================  ===============================================================
Status                      Raised by
==========================  ===============================================================
ICV mismatch                lane tag compare on an inbound job, or the commit when the
                            inferred high word changed since dispatch
replay reject               ESP dispatch pre-check or commit
bad padding                 ESP egress, inbound trailer check
sequence exhausted          ESP dispatch, outbound
lifetime expired            ESP dispatch, hard byte or packet limit, and the inbound
                            commit
key unwrap failure          SA engine, unwrap or seal check, or no device key
bus error                   DMA read or write error, failed descriptor fetch, short or
                            misaligned SG list
timeout                     DMA watchdog, a job's read or write burst with no response,
                            or an engine watchdog, a job held by its engine past the
                            class limit
malformed descriptor        scheduler validation, unparsable packet, output too large,
                            invalid staged SA record, SPI mismatch
uncorrectable memory error  SECDED in the job table or the SA cache, poisoned SA
fault-check failure         DRBG, a ``drbg`` job while it is not instantiated or has failed
==========================  ===============================================================

A fault-check failure reaches the scheduler on the engine's done port like any other
status, and the error manager counts it there. The scheduler's result write also sends it
to the first-error capture: it reads the job's ring from a small RAM written at
allocation (``fault_ring_ram``) and reports the engine that sent the done, the ring and
the job one cycle later.

Units also report errors as ``err_event_t`` to ``arr_host_global``, which keeps the first
one in ``ERR_STATUS``, ``ERR_INFO`` and ``ERR_ADDR``. On a tie the lower source wins
(scheduler, DMA, SA cache, ESP engine, error manager, DRBG, then descriptor fetch, CQ
write and message write), and any event that loses or finds the capture taken sets the overflow
bit. ``STATUS.FATAL`` follows a captured timeout or uncorrectable memory error.

An SA entry whose state, parameters or replay window fail their SECDED check when the
ESP dispatch reads them raises ``sa_esp_state_error`` beside ``sa_esp_state_rd_valid``.
Dispatch then completes the job with uncorrectable memory error ahead of every other
check, writes no state and assigns no sequence number, and the SA cache repairs the entry
as below.

The key port has the same kind of flag. ``sa_esp_key_error`` comes with
``sa_esp_key_valid`` for each lane and is set when that lane's key copy fails its check.
The key is read one job ahead of the lane, long after dispatch, so the job cannot be
dropped there. The ingress keeps the flag with the keys in its key FIFO, feeds the lane a
zero key, zero GHASH powers and zero text for the whole job, and marks the packet like a
read error. The egress then writes the job's output as usual and completes it with
uncorrectable memory error and ``out_len`` 0. We feed zeros rather than skip the writes
because the egress already keeps its command and beat counts in step with the lane, and
an output computed from zeros reveals neither the key nor the payload. The SA store
reports the bad copy on ``store_error_valid`` as for any other read, so the entry is
repaired and the SA poisoned. The ChaCha framer shares the last lane's key port and its
flag.

Error manager
~~~~~~~~~~~~~

``arr_err`` sits beside the host and runs on the core reset. It owns the registers at
0x0100 to 0x01FF, which the host's register pipeline forwards to it: the host passes the
request address as it enters the pipeline, and ``arr_err`` returns the read data from a
flop one cycle later, in time for the read stage. Writes arrive with the merged data of
the write-back stage.

We kept first-error capture in ``arr_host_global``. The capture, ``STATUS.FATAL``, the
error interrupt and its message write already sit there, next to the soft reset that must
clear them, and moving them would only add a register hop between the capture and the
message writer. ``arr_err`` is one more error source on the capture instead. It reports
uncorrectable job-table words found by the scrubber, and it passes on the scheduler's
timeout and fault-check reports, which carry the job's ring. When two come in one cycle
the timeout goes first, then the fault-check failure, then the scrub result, and the
others are lost to the capture (the counts still see them).

The counters count ``sched_err_done_status`` whenever ``sched_err_done_valid`` is high.
That is the scheduler's result write, which every job passes exactly once.

The scrubber asks each protected memory for one word at a time over a valid and ready
port (``err_sched_scrub_*``, ``err_sa_scrub_*``) and gets a ``scrub_result_t`` back, which
counts the corrected chunks and names the memory of an uncorrectable word for
``ECC_LAST``. Each ``arr_ecc_ram_1r1w`` counts the chunks it corrected
(``scrub_result_count``), the owner adds up the counts of the RAMs read by one scrub, and
``arr_err`` adds the three results of a cycle to ``ECC_CORRECTED`` with saturation. A
window bank with errors in two chunks therefore counts two. The
owner holds the request in a flop and issues it to its ``arr_ecc_ram_1r1w`` instances in
a cycle in which none of them has a read of its own, so the port never costs the owner a
cycle. Each RAM decodes the word one cycle later and, for a single-bit error, keeps the
corrected word in a one-entry write-back register. That word is written in the next
cycle in which the owner does not write, and it is dropped if the owner writes the same
address first, either in the read cycle, the decode cycle or while it waits. The RAM
takes no new scrub while a write-back waits. The job table fills its three RAMs with zero
words after reset, the SA store fills its window banks (1,024 cycles) and the victim
buffer its 64 words the same way, and the SA store scrubs only once the SA engine has
finished its initialization, so the scrubber never reads a word that was never written.

In the SA store one scrub reads the entry's state, parameters, key copies and its four
window banks together, and an uncorrectable result joins ``store_error_valid``, so the SA
engine's existing repair reads the state word, poisons the SA when that word is still
valid and readable, and clears the tag. After a poison it also writes the state word back
with the valid bit clear (``install_state_only``), so that the next pass, which finds the
same damaged word, poisons nothing. The damaged words themselves are not cleared, because
jobs that passed their lookup may still read the entry, and a zeroed state word would
hand them sequence number 1. The store drops that write when the ESP has written the word
since the repair read it.

``arr_sa`` also passes every accepted SA scrub request to the victim buffer as word
``n`` mod 64, and the victim buffer answers on its own result port
(``sa_err_victim_*``), so the two results never compete for one port. The buffer
issues the read only while neither a write-back nor a restore is running, because both
leave a beat waiting on the RAM output. An uncorrectable word is only counted and
located. Its slot, if it is held, fails its own write-back when that reads the beat, and
the write-back error poisons the SA. The victim buffer tells the SA engine whether a
write-back failed on the bus or on a bad beat (``wb_ecc_error``), so that an
``sa_flush`` reports uncorrectable memory error for the latter. Injection requests (``err_sched_inject_*``,
``err_sa_inject_*``) arm one RAM, which inverts the chosen code bits of the owner's next
write and pulses ``inject_applied``.

=============================  ============  ==============================================
Port                           Direction     Meaning
=============================  ============  ==============================================
``host_err_reg_req_*``         host to err   register address entering the host pipeline
``err_host_reg_read_data``     err to host   read data, one cycle later
``host_err_reg_write_*``       host to err   register write with merged data
``sched_err_done_*``           sched to err  every job's status, once
``*_scrub_valid/ready``        err to unit   scrub request and index
``*_scrub_result*``            unit to err   corrected or uncorrectable, with the index
                                             and memory
``*_inject*``                  err to unit   arm an injection, and its ``inject_applied``
``err_dma_wdog_*``             err to dma    watchdog tick every 64 cycles and the limit
``dma_err_timeout_*``          dma to err    job whose burst timed out
``err_sched_timeout_*``        err to sched  the same job, one cycle later
``err_sched_wdog_*``           err to sched  engine watchdog tick every 1,024 cycles and the
                                             five class limits
``sched_err_*timeout*``        sched to err  an engine timeout taken, and timeout reports
                                             (DMA or engine) with the job's ring
``sched_err_wdog_held``        sched to err  timed-out jobs still held by their engine
``sched_err_fault_report*``    sched to err  fault-check failure with unit, ring and job
``sched_err_halt_*``           sched to err  a ring halted, and whether its descriptor or
                                             link word was lost
``host_err_ring_clear_*``      host to err   a ring reset completing
``err_host_err*``              err to host   uncorrectable job-table word, a timeout or a
                                             fault-check failure, for the capture
=============================  ============  ==============================================

A bus error is contained in its job. The DMA keeps the stream in step with poisoned
beats, the ESP engine marks the job when a poisoned beat reaches its ingress and completes
it with bus error, and the other jobs of the stream continue.
A CQ write error halts only its ring, as the completion writer table shows.

DMA watchdog
~~~~~~~~~~~~

A lost AXI response is turned into a bus error that only the job owning the burst sees,
and the scheduler then stores timeout in place of that bus error. We chose this over a
start and end event per engine and job because the engines already know how to drop a
job whose beats are poisoned, and the DMA is the one place where every lost response
shows up.

``arr_dma_watchdog`` sits between the AXI front end and the streams. Because every stream
has its own ID, a stream's responses return in issue order, so per stream it needs only
a few counters and a FIFO of the lengths of its outstanding read bursts:

* ``rd_live``/``wr_live``, bursts still waiting for their real response,
* ``rd_real``/``wr_real``, every burst on the bus, answered here or not, which together
  with the stream's cap blocks its next AR or AW, so that the manager port keeps its
  limits of 32 reads and 32 writes,
* ``rd_discard``/``wr_discard``, beats and B responses still owed for bursts answered
  here, which are dropped as they arrive,
* a timer of 64-cycle ticks, cleared by any response of the ID.

When a timer reaches the limit, the oldest live burst of that stream is answered here.
For a read, a small sequencer first reports the job at the head of the stream's R route
(``route_job``) to the error manager, waits 8 cycles and then sends the burst's missing
beats as SLVERR in cycles with no passed beat. For a write, the stand-in B carries a
``b_timeout`` flag into the stream's B FIFO, and the write side reports the job at the
head of its expected-response FIFO and holds that entry for 8 cycles before it turns into
the command's response. The report goes through one register in ``arr_dma`` and one in
``arr_err`` to a per-slot ``timed_out`` bit in the scheduler, which is therefore set before
the engine can see the error. At the scheduler's result write a bus error of a marked job
becomes timeout and the bit clears, and every job passes that write exactly once.

Two hazards shaped the timing. A response of a newer burst must never reach the stream
ahead of a stand-in, so from the firing cycle on the front end's ``rready`` (or
``bready``) is held low until every stand-in has gone, and the stream issues nothing in
the last tick before the limit, so no burst joins the cycle that fires. With ``rready``
held, the timers stop, so other streams do not time out because of the pause.

Only the head burst is answered. The bursts behind it get a new limit, so a memory that
holds one response a little too long costs one job, and one that never answers costs one
job per limit on that ID. A stand-in for the descriptor, completion, message or SA
streams is not reported as a timeout, because those bursts have no job of their own, and
the units handle it as the bus error they already expect.

Engine watchdogs
~~~~~~~~~~~~~~~~

The DMA watchdog only sees lost responses, so an engine that stops on its own needs a
watchdog of its own. We put it in the scheduler's job table (``arr_sched_wdog``), because
the scheduler already sees every job leave for its engine class and come back, and the
done arbiter is the one place where a timeout and a late done can be ordered.

Each slot keeps an armed bit, its class and the 16-bit tick count at which it was
stamped. The stamp is taken at the handshake that hands the job to its class: the SA
lookup stream, and the PKA and DRBG job ports. The hash hook stays tied off, because
HMAC jobs run in the ESP engine's HMAC class and are timed with the ESP jobs. An ESP job is stamped again, with class ESP, when the SA cache's
hit for it is taken by the ESP engine, so SA time and lane time have separate limits.
Hits leave the SA cache in lookup order, so a late fill keeps every ESP job behind it in
the SA class too, and with a small ``WDOG_SA`` those jobs time out as well.
The stamps and bits are flops (about 5,600 bits for 256 slots), because up to four
dispatches can land in one cycle and a RAM would need as many write ports.

A scan pointer visits one slot per cycle. The slot's stamp and class are registered,
then the age (``now`` − stamp, modulo 2^16) is compared with the class limit, and an
expired slot becomes a request on a sixth input of the done arbiter. A pass takes 256
cycles, well inside one tick of 1,024, so every age is seen and the modular compare never
skips the limit. While one request waits for the arbiter, further expiries are left for
the next pass, so the request needs no queue.

The done stage decides. A timeout whose slot is still armed is kept: the slot is marked
abandoned and the job is stored as timeout, so it retires in ring order as usual. A
timeout whose slot was disarmed by a real done in the meantime is dropped. A real done of
an abandoned slot is the engine letting go: it is dropped, the mark clears and
``WDOG_HELD`` drops. Because both drops happen at the done stage, the job table, the
reorder and the status counts see exactly one result per job.

The slot must not be reused while the engine may still write into it, so when the
completion writer frees an abandoned slot the watchdog keeps it (``held_q``). The scan
frees it after the late done, in a cycle the completion writer leaves the free port
unused. A hit for an abandoned job does not rearm it, so a job times out at most once.

The watchdog also looks up the ring of every timed-out job, for its own timeouts and for
the DMA watchdog's, which until now reached the capture with ring 0. Two 256 x 6 RAMs are
written at allocation: the scan reads one every cycle alongside the stamps, and DMA
timeouts read the other.

Ring quiesce
~~~~~~~~~~~~

The completion writer still makes the halt decision, because it must act on the very
next batch of the ring, and a hop through the error manager would let that batch's
record out. It sends each halt to ``arr_err_quiesce`` with the ring and the cause (the
retire item now carries ``lost_info`` for a batch dropped on an uncorrectable
descriptor word). The error manager keeps a halted and a cause bit per ring until the
ring's reset completes, which is the software view of quiesce.

A timed-out job whose slot is held must also hold back its ring's reset, since its engine
can still write the job's buffers and the reset promises that nothing of the ring lands
after it. The watchdog therefore tells the host of every hold and release
(``sched_host_slot_*``, with the ring from the scan's copy of the ring RAM). The host adds a held job back to its ring's in-flight count and
takes it off again at the release, so the reset, the ring's in-flight limit and the
shared slot pool all see the slot as taken. A hold comes only with a retire and a release
only in a cycle without one, so one port carries both.

Reorder links
~~~~~~~~~~~~~

The job results themselves wait for retirement in the job table's result RAM, which had
SECDED from the start, so no separate record memory needed protecting. What the reorder
kept in flops was the order: per slot, the next job of the ring, whether that job's CQ
entry follows, and the slot's ring. A flipped bit there would retire another ring's job or
skip one, so these now sit in a third SECDED RAM of the job table, ``link_ram`` (256 x 9
data bits, 14 code bits), scrubbed and injected with the other two.

Only the link word is stored. A done no longer reads the slot's ring; instead the done
job is compared with the 64 ring heads, since the heads of listed rings are distinct
slots and at most one matches. The link of the ring's old tail is written when a job joins
a ring that has jobs in flight.

The RAM reads one cycle after the request, so the walker reads the link of every job it
takes that has a successor, and in the next cycle takes its head from the RAM output
instead of ``ring_head``, which is written from the same output. A walk therefore ends
one cycle after its last take rather than on it, which costs one cycle per batch of four
(``retire_throughput`` in the scheduler's results). When the walker takes the tail while the ring appends, the
new head's contiguity is not known yet, and the batch ends there.

An uncorrectable link means the order behind that job is gone. The walker ends the batch
with ``lost`` set, marks the ring lost and never walks it again, and the completion writer
retires the batch like one with a lost descriptor word: no record, ``cq_error`` with
``lost_info``, so the ring halts with ``RING_LOST``, and an error report for the job. The
jobs behind it keep their slots until a soft reset, because nothing else knows their order.

Synthesis and timing
--------------------

Each unit is synthesized and timed alone with ``make synth UNIT=<unit>``, which runs the
OpenROAD flow on ASAP7 with ``syn/config.mk`` and ``syn/constraint.sdc`` and prints the
worst setup slack at the slow corner for five path groups: internal paths, paths from
inputs, paths to outputs, port-to-port paths and data uses of the resets
(``reset_data``). The clock is 2,083 ps. Every data port has a maximum delay of 60% of
the period outside the unit, because unit outputs come from flops, so a port-to-port path
cannot pass and an input or output path has 833 ps inside. ``FLOW_TARGET=1_synth`` stops
after synthesis, and ``NUM_CORES`` limits the flow's threads. Memories over 4,096 bits
are built from macros as described under Memories.

A unit's ``rst_n`` and ``core_rst_n`` come from the flops of the reset synchronizers in
``arr_top``, so they get the same input delays as the data inputs. This times recovery and
removal at every flop with an asynchronous reset, and also the places where a reset is
read as data (the ``drain`` flop of ``arr_dma_axi``, ``core_up`` in ``arr_host_axil`` and
the AND of the two resets in ``arr_dma``). The one exception is a false path from the
``rst_n`` pad of ``arr_top``, which is asynchronous. Through the AND at the output of
``arr_reset_sync`` the pad asserts every reset at once, while the release comes from the
synchronizer's last flop and is timed. ``syn/slack.tcl`` prints recovery and removal on
lines of their own. The flow first buffers the reset nets in the placement resize step
(``3_4_place_resized``), so at earlier stages those two lines come from unbuffered nets
and are marked as not meaningful. A reset that reaches an output port makes a port-to-port
path, which cannot pass, so the DRBG's ``entropy_ready`` is gated with ``core_rst_n`` in
``arr_top`` and not inside the unit.

Iterative AES core
~~~~~~~~~~~~~~~~~~

``arr_aes_iter`` (the key engine's and the DRBG's core) does one round per cycle, and its
key schedule runs one round ahead of the data. The next round key is computed from the
key window during the current round and registered, so a round is the S-box, MixColumns
(or the inverse order for decryption) and an XOR with a flop. The first key step is taken
from the ports in the start cycle by a second copy of the step logic, and ``start`` only
selects between the two finished results. A key step substitutes at most one word, so it
has one substitution unit, fed from the plain XOR chain of the words ahead of that word.
Before this change the round key was expanded inside the round, and the round missed by
about 450 ps. A block still takes Nr + 1 cycles from ``start`` to ``done`` at every key
size, so the fill and DRBG rates did not change.

DMA
~~~

The flow keeps the hierarchy and the front end gives every instance a module of its own,
so ``arr_dma`` reaches technology mapping as about 270 design modules (138 FIFOs, 17 burst
generators, 11 stream units), and ABC maps each one in turn. The burst generators are the
largest of them. Every one of them held two 32 x 96 SG table banks in flops (3,072 bits
each, under the macro threshold), and 8 of the 17 stream directions never take an SG list.
Those tables are now left out where the stream has no SG lists, which removes 49,152 flop
bits and 16 table read muxes. The packer's input ready no longer depends on the input
valid, so ``wr_data_ready`` does not follow ``wr_data_valid`` through the packer.

Two port paths of ``arr_dma`` missed their budget at the end of synthesis. The watchdog
compared every stream's timer with ``err_dma_wdog_limit`` in the cycle the limit arrived
(−771 ps), so it now registers the limit first, and a new limit takes effect one cycle
later. The write packer's input ready is worked out from the head of the meta FIFO through
the byte count compares (``take``, ``need_input``), which left too little of the cycle for
the output budget (−230 ps). Beats now pass straight to the packer, and a beat that the
packer does not take waits in a skid register, so ``wr_data_ready`` comes from a flop
(low while the skid register is full) and no cycle is added. A full register slice there
added a cycle to every beat, and target 1 then took 54,999 cycles for 1,024 packets.

The realigner and the packer took one to six minutes each in ABC on a busy machine,
because every byte rotation of a beat was written as a right and a left shift ORed
together, which synthesis builds as two barrel shifters. The rotations now go through
``rotate_bytes_up`` and ``rotate_bytes_down`` in the DMA package, one 2:1 mux level per
bit of the amount. The floorplan step also no longer writes the flow's metrics report
(``SKIP_REPORT_METRICS``), which took 17 of the 19 minutes of that step on ``arr_sched``.

Results
~~~~~~~

The figures below are after the floorplan repair (``make synth UNIT=<unit>``) unless
noted, with the slack of each path group from ``syn/slack.tcl``. They are the runs that
led to the current design. The README gives the latest full-size figure of every unit
from ``make synth``, and the layouts of ``make pnr``.

=============  =========  ======  ========  ========  ========  ================================
Unit           Cells      Macros  Internal  Inputs    Outputs   Worst path
=============  =========  ======  ========  ========  ========  ================================
``arr_sched``  211,261    24      +290 ps   +181 ps   +39 ps    ``done_job_d1`` to the link
                                                                RAM read data (internal)
``arr_err``    7,850      0       +1271 ps  +157 ps   +693 ps   ``sched_err_done_status`` to
                                                                the status counts (input)
``arr_dma``    930,974    124     +321 ps   +116 ps   +538 ps   ``wr_data`` to a write buffer
                                                                macro (input)
``arr_host``   176,752    9       +130 ps   +393 ps   +313 ps   ``retire_s1`` to a ring's
                                                                interrupt countdown (internal)
``arr_drbg``   62,840     0       +803 ps   +361 ps   +319 ps   ``entropy_data`` to the health
                                                                test's failure flag (input)
=============  =========  ======  ========  ========  ========  ================================

Before the error manager registered its scrub results ahead of the counts, its worst
input path ran from ``sched_err_scrub_result_valid`` through three chained saturating
increments of the uncorrectable count and missed by 56 ps (8,112 cells). The ``arr_dma``, ``arr_host`` and
``arr_drbg`` rows have the resets timed as data, and the ``arr_dma`` row is from before
DESC and HDR reads moved into the bulk share's one count.

``arr_hash`` (``make synth UNIT=arr_hash UNIT_F=syn/hash.f FLOW_TARGET=1_synth``) now gets
through the front end in about 20 minutes on a machine at a load of 30 to 40, with the block
buffer on 64 macros and no memory over the flow's limit. ABC then maps every module on its
own: the context table took about 4 minutes and each of the eight SHA cores 7 to 9, and the
whole run took 76 minutes. At the end of synthesis it has 352,129 cells with 90 macros, +120 ps
internal (chunk slice to a block buffer macro's write address), −2 ps on an input
(``esp_hash_open_valid`` to the write enable of the dispatcher's chain table macro), +161 ps
on an output and no port-to-port path. ``arr_esp`` from before the RAM FIFOs
(``make synth UNIT=arr_esp FLOW_TARGET=1_synth``) spent 44 minutes in the front end and then
more than 90 minutes in ABC on ``arr_esp_commit`` alone, whose 1,024-entry tail table was
still in flops, and ``arr_esp`` has not been run since the change.

About 290,000 of the ``arr_dma`` cells are the 18 SG table banks of 32 x 96 bits, which
are under the macro threshold and are built from flops with their read muxes (about
16,000 cells each). The write packers take another 16,000 cells each before the rotation
change. None of the three has a port-to-port path. In ``arr_drbg`` the worst internal path is the key schedule of
``arr_aes_iter`` (``key_size_q`` to ``round_key_q``), so the round, which missed by 440 ps
when its key was expanded inside it, now meets with at least 803 ps to spare, and the
registered zeroize ends the 774 ps port-to-port miss from ``host_drbg_zeroize`` to
``entropy_ready``. Before the ring state moved into the
RAMs and into ``arr_host_ring``, the same run gave 187,226 cells with 4 macros, of which
145,419 were in ``arr_host_rings``, and +241 / +347 / +589 ps. Each ring now maps to
1,491 cells, so the 64 rings still take about 95,000 cells, and the one-ring muxes in
``arr_host_rings`` another 36,652. Technology mapping (ABC) of the whole unit took
2,272 s with the flat ring module and 1,296 s with the ring modules, both on a machine at
a load of about 35. The other units have not
been run from this tree. The reorder walker of ``arr_sched``
(link RAM read, SECDED decode, job-done lookup and the next read enable) is inside the
internal figure and meets with at least 290 ps to spare.

Not built yet
-------------

These parts of the architecture are not in this build:

* a way to tell a unit to drop a timed-out job. The slot waits for the unit's own done,
  so a unit that never answers keeps its slot until a soft reset,
* SECDED on the per-ring list heads and tails of ``arr_sched_reorder`` (64 of each, in
  flops). The per-slot links are protected, see Reorder links.
