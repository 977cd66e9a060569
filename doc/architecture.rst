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
``PKA_EN``      1        no effect yet, because the PKA is not in this build
``CHACHA_EN``   1        no effect yet, because the ChaCha20-Poly1305 lane is not built
==============  =======  ================================================================

``CONFIG`` reports neither optional engine, whatever the two switches say.

The units in this build are:

==================  =================  ====================================================
Unit                Module             Contents
==================  =================  ====================================================
Host and rings      ``arr_host``       registers, ring and CQ state, descriptor fetch,
                                       interrupt messages, first-error capture, soft reset
Job scheduler       ``arr_sched``      slots, validation, job table, per-ring reorder,
                                       CQ writes
DMA                 ``arr_dma``        the AXI4 manager, ten streams with SG and
                                       realignment
SA cache            ``arr_sa``         1,024-entry SA cache, victim buffer, key store and
                                       key engine, SA commands, zeroize
ESP engine          ``arr_esp``        header fetch and parse, per-SA dispatch, lane
                                       ingress and egress for AES-GCM
AES lanes           ``arr_aes_lane``   two 28-stage AES pipelines with GHASH
==================  =================  ====================================================

Shared modules live in ``rtl/common``: the package ``arr_pkg``, the RAM wrappers
``arr_ram_1rw`` and ``arr_ram_1r1w``, ``arr_fifo``, ``arr_reg_slice``, the arbiters
``arr_rr_arb`` and ``arr_wrr_arb``, the SECDED encoder and decoder, ``arr_reset_sync``
and the iterative AES core ``arr_aes_iter`` used by the key engine.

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
``sa_esp_hit``                     ``sa_hit_t``      a pinned hit with its cache entry
``esp_sa_state_rd``/``_wr``        ``sa_state_t``    SA parameters and state, three-cycle read
``esp_sa_key_rd``                  ``sa_keys_t``     keys and GHASH powers, one port per lane
``esp_sa_unpin``                   entry number      releases a pin when a job has finished
``engine_sched_done``              ``job_done_t``    job results from the SA cache and the ESP
``esp_lane_block``                 ``lane_in_t``     one AES block with its key and operation
``lane_esp_block``                 ``lane_out_t``    one output block, or a tag beat with the
                                                     ICV match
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

All ring state is kept in flops (about 32k bits for 64 rings) in ``arr_host_rings``.
Each update is decoded locally from the ring number of its event, so there is no search
over rings. The ring state also tracks the in-flight count, the CQ entries reserved by
jobs in flight and the slot accounting (two slots owned by each ring, the rest shared).

``arr_host_fetch`` picks a ring with ``arr_wrr_arb``, takes a registered snapshot of its
state, sizes the burst (1 to 4 descriptors) and commits it. The commit reserves in-flight
count, CQ entries and slots and sends one DESC read. A fetch decision takes 5 cycles and
only one is in progress at a time, while up to 8 reads can be outstanding. Descriptors
come back in command order, two beats each, so the DESC stream limits fetch to 0.50
descriptors per cycle. A read that fails still delivers each of its descriptors, flagged
as a fetch error, and the scheduler completes them with bus error.

``arr_host_msg`` writes interrupt messages on the MSG stream. Error and SA interrupts go
ahead of ring interrupts, the rings take turns, and up to 4 message writes are open at
once. ``arr_host_global`` keeps the first-error capture described under Errors.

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
``arr_sched_job_table``     descriptor and result words, each with SECDED
``arr_sched_reorder``       per-ring linked lists, ring wake and resume queues, walker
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

The PKA class is listed in ``route_e`` but has no queue yet. ``PKA_PRESENT`` in
``arr_sched_decode`` is 0, so the PK opcodes complete with malformed descriptor. A checker
assertion fails if decode ever picks a class without a queue.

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
asserted for one cycle after the last slot is back in the free list. Its ``desc_index``
is that of the first record. ``host_sched_ring_clear_valid`` clears the halted state of
one ring, and the host sends it only once the ring has no jobs left.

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
                         records in order and exactly once, lookup order, ESP job timing
``malformed_rules``      one descriptor per validation rule and no lookup for any of them
``slot_exhaustion``      all slots busy keeps intake closed, then all jobs drain
``cq_errors_and_clear``  SLVERR on CQ writes, halted rings dropping records, ring clear
``ring_independence``    a head job held for 3,000 cycles stops only its own ring
``retire_throughput``    intake rate and records per cycle with all jobs already done
``reset_mid_traffic``    all outputs low in reset, a descriptor held from the first cycle
``job_table_errors``     single-bit errors corrected, double-bit errors reported
=======================  =================================================================

With all jobs already done, retirement measured 0.856 records per cycle over 64 rings with
4 jobs each, and 0.471 with 2 rings in the 4-ring build. Both runs use a CQ port that is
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

Round-robin arbiters pick one AR and one AW per cycle. The control streams DESC, SA, CQ
and MSG may have 2 bursts outstanding per direction, HDR may have 8 reads, because every
ESP job reads its packet's first bytes there, and each bulk stream (the lanes, PKA, DRBG)
16. All bulk streams together get what the control caps leave: 20 reads and 26 writes.
That caps the total at 32 reads and 32 writes and keeps a slot free for every control
stream.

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
SA      2   read, write  32 beats     32 beats      SA cache, fills, write-backs,
                                                    table copies
LANE0   3   read, write  256 beats    64 beats      ESP engine, lane 0 payload
LANE1   4   read, write  256 beats    64 beats      ESP engine, lane 1 payload
LANE2   5   read, write  64 beats     32 beats      idle in this build
PKA     6   read, write  64 beats     32 beats      idle in this build
CQ      7   write                     32 beats      scheduler, completion records
MSG     8   write                     32 beats      host, interrupt messages
DRBG    9   write                     32 beats      DRBG, ``drbg`` job output
======  ==  ===========  ===========  ============  =============================

The two idle streams are tied off in ``arr_top``. Only HDR and the lane streams accept
SG commands.

SA cache and key store
----------------------

``arr_sa`` caches 1,024 SA entries (4 ways, 256 sets, hashed index) over the 65,536-entry
table in host memory. Lookups run in request order. A hit pins its entry and goes to the
ESP engine. A miss takes one of 8 miss entries and reserves an unpinned victim way at
once. A request whose SA already has a miss or command in flight is parked on that entry
and replayed through the pipeline ahead of new requests when the entry completes, so each
SA keeps request order while other SAs pass. Requests that fail complete straight to the
scheduler.

==================  ==================================================================
Module              Contents
==================  ==================================================================
``arr_sa``          port registers, wiring, error reports
``arr_sa_lookup``   tag and poison lookup, pin counts, miss table, parked requests
``arr_sa_engine``   fills, evictions, SA commands, flush-all, zeroize, error repair
``arr_sa_store``    parameters, state, keys and replay windows behind the ESP ports
``arr_sa_victim``   victim buffer, state write-back and the SA stream's write port
``arr_sa_keys``     device key, table key, key unwrap, sealing and derived keys
``arr_sa_ecc_ram``  1R1W RAM with SECDED on each 64-bit chunk
``arr_sa_gf_mul``   GF(2^128) multiplier, 8 bits of one operand per cycle
==================  ==================================================================

The lookup reads the four tags of the set and one word of the poison bitmap (one bit per
table SA) in one cycle and decides in the next. One engine works the miss entries in
allocation order. A fill evicts the reserved way into the victim buffer, waits for any
write-back of the same SA, reads the first 344 bytes of the table record, checks it, opens
the sealed keys, marks the record open in host memory and installs the entry. Because
the engine is the only writer of tags, entries and the host table, SA commands, flush-all,
zeroize and error repair run there as well.

An evicted dirty entry stays in the 8-entry victim buffer until its write-back is
acknowledged. AXI does not order a read behind a write, so a miss on that SA waits for
the write-back instead of reading a stale record. A write-back that fails poisons its
SA.

The ESP ports into ``arr_sa_store`` run the same three-stage pipe (input register, RAM
read, SECDED decode into the output register), so they do not stall, and a state read
issued after a state write sees the new value. Each lane has a separate copy of the key RAM
so that both lanes can read keys in the same cycle.

The key engine runs one iterative AES core (``arr_aes_iter``, one round per cycle) and
the GF multiplier through a fixed sequence per request. Loading the device key derives
the AES-SIV table key. ``sa_add`` unwraps the RFC 5649 blob under the device key and
seals the key material under the table key. A fill opens the sealed blob. Both end by
deriving H to H^4 and the AES decryption key. The blob formats are in the interface
specification (SA records). Only AES-GCM SAs are accepted in this build.

ESP engine
----------

``arr_esp`` runs the AES-GCM ESP path in both directions, in tunnel and transport mode,
with IPv4 and IPv6 headers.

=======================  =================================================================
Module                   Contents
=======================  =================================================================
``arr_esp``              lane selection, completion merge, unpins, errors
``arr_esp_hdr_fetch``    job parameter RAM and HDR reads, up to 16 jobs waiting at once
``arr_esp_parse``        IP and ESP header parse, output lengths for all modes
``arr_esp_dispatch``     per-SA state pipeline with forwarding of the last four writes
``arr_esp_ip_fixup``     length, protocol and IPv4 checksum, three cycles, no stall
``arr_esp_ingress``      payload reads up to 4 jobs ahead, keys one job ahead
``arr_esp_egress``       write commands, padding check, write response tracking
``arr_esp_packer``       joins byte chunks into dense 32-byte write beats
=======================  =================================================================

Each pinned hit reads its job parameters and issues one read of the packet's first bytes
on the HDR stream, 64 bytes outbound and 96 inbound. Up to 16 jobs wait for their header
beats at once, so the 200-cycle read latency overlaps. The parser reads the IP version
and header length, finds the ESP header behind it and works out the output length of
all modes, because the SA parameters only arrive at dispatch.

Dispatch reads the SA state through the state port, checks it over two cycles and writes
it back. A read does not see a write issued in the same or a later cycle, so the results
of the last four writes are forwarded. The same entry is not issued in two consecutive
cycles, so the two-cycle check always sees the previous result for its SA. Outbound jobs
get their lifetime and exhaustion checks and a sequence number here. Inbound results come
back through the same pipeline to add their bytes and packets to the SA.

Jobs go to the lane with fewer bytes queued. The ingress of that lane issues the payload
reads up to 4 jobs ahead and feeds the lane one block per cycle: J0, AAD, the data blocks
(two per 32-byte read beat) and the length block. Outbound it merges the ESP trailer into
the last blocks. Inbound it cuts the ICV from the end of the stream and sends it with the
length block.

The egress writes each job's output with one write command. Inbound transport mode is the
exception, with the payload written first and the fixed-up IP header written last.
Header bytes, lane output and the ICV go through the byte packer, so the write stream
carries dense beats only. Inbound the egress checks the padding and takes the next header
as the plaintext passes. A job finishes when all its write responses are back.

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

The lane also has CBC encrypt and decrypt block operations (``LANE_OP_CBC_ENC`` and
``LANE_OP_CBC_DEC``), which the ESP engine does not use yet. Only one GCM packet can be
open in a lane at a time.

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

The per-ring reset is a register command handled in ``arr_host_rings``. It stops fetch,
waits until the ring has no job in flight, then clears the ring's pointers and sends
``host_sched_ring_clear`` so that the scheduler drops the ring's halted state. The rules
that software sees are in the interface specification (Ring commands).

Memories
--------

All RAMs go through ``arr_ram_1rw`` or ``arr_ram_1r1w``. In this build both wrappers
hold a behavioural model with a one-cycle read, and a read of the address being written
returns the old word. The wrappers are where the ASAP7 fakeram and fakeregfile macros
will be mapped. ``arr_sa_ecc_ram`` and the scheduler's job table add SECDED around the
1R1W wrapper.

================================  ================  ========================  ======
Memory                            Owner             Entries                   SECDED
================================  ================  ========================  ======
Free slot list                    ``arr_sched``     256 slot numbers          no
Job table, descriptor word        ``arr_sched``     256                       yes
Job table, result word            ``arr_sched``     256                       yes
Lookup queue and immediate queue  ``arr_sched``     256 each                  no
Expected next CQ address          ``arr_sched``     64, one per ring          no
DMA read and write buffers        ``arr_dma``       per stream, see Streams   no
SG tables                         ``arr_dma``       4 x 16 entries per        no
                                                    stream direction
SA tags                           ``arr_sa``        4 ways x 256 sets         yes
Poison bitmap                     ``arr_sa``        1,024 x 64 bits           yes
SA parameters, state, index copy  ``arr_sa``        1,024 each                yes
SA keys and GHASH powers          ``arr_sa``        1,024, one copy per lane  yes
Replay windows                    ``arr_sa``        1,024 x 4 beats           yes
Victim buffer                     ``arr_sa``        8 entries x 8 beats       yes
Staged SA record                  ``arr_sa``        16 beats                  yes
ESP job parameters                ``arr_esp``       256                       no
Lane output FIFO                  ``arr_aes_lane``  64                        no
GHASH powers queue                ``arr_aes_lane``  16                        no
================================  ================  ========================  ======

Ring state (about 32k bits) and the scheduler's per-slot next pointers are flops.

DRBG
----

The DRBG is CTR_DRBG with AES-256 and the derivation function, as NIST SP 800-90A
(sections 10.2.1 and 10.3.2) defines it, without prediction resistance. It sits in
``rtl/drbg`` and runs on ``core_rst_n``. In ``arr_top`` it takes jobs from the
scheduler's DRBG queue, writes on the DRBG stream, answers on ``DONE_SRC_DRBG``, reports
a health failure as error source ``ERR_SRC_DRBG`` and is controlled from
``arr_host_drbg``. Zeroize reaches it on the same pulse as the SA cache.

The random-word port has no consumer yet. Its ready input is tied low in ``arr_top``
with a waiver until the CBC IV path and the PKA use it, so the 16-word buffer fills with
two refills after each instantiate and stays full.

==================  ===============================================================
Module              Contents
==================  ===============================================================
``arr_drbg``        commands, start-up samples, random-word buffer, jobs on the
                    DRBG stream, fault handling
``arr_drbg_core``   instantiate, reseed and generate on one ``arr_aes_iter``
``arr_drbg_health`` repetition-count and adaptive-proportion tests
==================  ===============================================================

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
eight more words, the core generates eight blocks into it, and otherwise a pending
``drbg`` job gets its next chunk of up to 64 blocks. Each request is one generate call
with its own update, so a 64 KB job cannot starve the IV and PKA consumers. A request
past the reseed interval reseeds from the entropy port first.

A health failure, an uninstantiate command or zeroize clears the key, V and the random
buffer at once. From then on the random port answers every request with a fault word
(``rand_word_t.fault`` set and data zero), and a ``drbg`` job completes with fault-check
failure. A job that was already writing sends zeros for the rest of its bytes, so the
destination holds the random bytes generated before the failure followed by zeros, and
software must not use it. Only an instantiate clears the failure.

Errors
------

Each job completes once, with one of the status codes of the interface specification.
In this build the codes come from these places:

==========================  ===============================================================
Status                      Raised by
==========================  ===============================================================
ICV mismatch                lane tag compare on an inbound job
bad padding                 ESP egress, inbound trailer check
sequence exhausted          ESP dispatch, outbound
lifetime expired            ESP dispatch, hard byte or packet limit
key unwrap failure          SA engine, unwrap or seal check, or no device key
bus error                   DMA read or write error, failed descriptor fetch, short or
                            misaligned SG list
malformed descriptor        scheduler validation, unparsable packet, output too large,
                            invalid staged SA record, SPI mismatch
uncorrectable memory error  SECDED in the job table or the SA cache, poisoned SA
fault-check failure         DRBG, a ``drbg`` job while it is not instantiated or has failed
==========================  ===============================================================

Replay reject and timeout are not produced yet, because the engines and checks that
raise them are not built.

Units also report errors as ``err_event_t`` to ``arr_host_global``, which keeps the first
one in ``ERR_STATUS``, ``ERR_INFO`` and ``ERR_ADDR``. On a tie the lower source wins
(scheduler, DMA, SA cache, ESP engine, DRBG, then descriptor fetch, CQ write and message
write), and any event that loses or finds the capture taken sets the overflow bit.
``STATUS.FATAL`` follows a captured timeout or uncorrectable memory error.

A bus error is contained in its job. The DMA keeps the stream in step with poisoned
beats, the ESP engine marks the job when a poisoned beat reaches its ingress and completes
it with bus error, and the other jobs of the stream continue.
A CQ write error halts only its ring, as the completion writer table shows.

Not built yet
-------------

These parts of the architecture are not in this build:

* the PKA (RSA-CRT, ECDSA and ECDH with the microcoded sequencer), so ``pk_*`` opcodes
  complete with malformed descriptor,
* a consumer of the DRBG's random-word port, so CBC IVs cannot come from the DRBG,
* the ChaCha20-Poly1305 lane,
* the hash cluster, and with it AES-CBC, AES-CTR and NULL encryption with HMAC (staged
  SA records with a cipher other than AES-GCM are rejected as malformed),
* the per-SA inbound commit with the 1,024-packet replay window and ESN high-word
  inference (inbound ``ESN`` and anti-replay flags are ignored),
* the error manager with unit watchdogs and SECDED scrubbing,
* the third lane stream (LANE2), which is tied off.
