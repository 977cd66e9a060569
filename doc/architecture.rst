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
``PKA_EN``      1        no effect yet, because the PKA is not wired
``CHACHA_EN``   1        no effect yet, because the ChaCha20-Poly1305 lane is not wired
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

Round-robin arbiters pick one AR and one AW per cycle. The control streams SA, CQ and
MSG may have 2 bursts outstanding per direction, DESC and HDR 6 reads each, and each bulk
stream (the lanes, PKA, DRBG) 16. DESC and HDR need the extra reads because every ESP
job costs one read on each, and with many rings of weight 1 a DESC read often carries a
single descriptor. At 200 cycles of read latency, 2 reads in flight would hold fetch to
one descriptor per 100 cycles or so, which is half the rate of target 1. All bulk streams
together get what the control caps leave: 18 reads and 26 writes. That caps the total at
32 reads and 32 writes and keeps a slot free for every control stream.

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
``arr_sa_lookup``       tag and poison lookup, pin counts, miss table, parked requests
``arr_sa_engine``       sequencer for fills, SA commands, flush-all, zeroize, error repair
``arr_sa_fill_reads``   miss queue, record reads issued ahead of the engine
``arr_sa_evict``        eviction into the victim buffer, restore from it, repair reads
``arr_sa_table_write``  open mark, ``sa_delete`` and ``sa_add`` writes to the host table
``arr_sa_mark_wait``    installed fills waiting for their open mark's response
``arr_sa_store``        parameters, state, keys and replay windows behind the ESP ports
``arr_sa_victim``       victim buffer, state write-back and the SA stream's write port
``arr_sa_keys``         device key, table key, key unwrap, sealing and derived keys
``arr_sa_ecc_ram``      1R1W RAM with SECDED on each 64-bit chunk
``arr_sa_gf_mul``       GF(2^128) multiplier, 8 bits of one operand per cycle
======================  ==================================================================

The lookup reads the four tags of the set and one word of the poison bitmap (one bit per
table SA) in one cycle and decides in the next. One engine works the miss entries in
allocation order. A fill evicts the reserved way into the victim buffer, reads the first
344 bytes of the table record, checks it, opens the sealed keys, sends the open mark for
the record and installs the entry. Because the engine is the only writer of tags, entries
and the host table, SA commands, flush-all, zeroize and error repair run there as well.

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
returned. Until then the way counts as filling, so no job gets a hit on it. All SA writes
share one AXI ID, so a mark's response comes back after the response of every earlier
write-back. For example, an SA that is evicted and missed again while its write-back
response is held is restored at once, but its jobs start only when the held response and
then its own mark's response have returned. A mark never overtakes a queued write-back of
its own SA, because that write-back clears ``open``. A mark that fails poisons the SA in
the same way as a failed write-back.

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
``arr_esp_replay``       ESN inference, window bit lookup and range-mask update
``arr_esp_commit``       per-SA commit order of inbound results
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
table keeps one tail per SA entry (1,024) and one successor per job (256). Results from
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

Hash cluster
------------

``arr_hash`` runs the SHA-1, SHA-256, SHA-384 and SHA-512 hashes of up to 32 packets at once
on eight cores, in plain mode or as HMAC. It is built and tested as a unit and is not yet
connected in ``arr_top``. A packet's hash in progress is a context. The ESP engine opens a
context, the producer (a CBC slot or the ESP ingress) streams the packet's authenticated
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
``lane_hash_chunk``        in     ``hash_chunk_t``     context, kind, bytes, last, data
``hash_lane_room``         out    32 bits              context c has room for a full chunk
                                                       (flop)
``hash_esp_result_valid``  out    bit                  a result is offered
``esp_hash_result_ready``  in     bit                  the result is taken
``hash_esp_result``        out    ``hash_result_t``    context, digest or ICV, ICV match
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

The result comes back once per open, after the closing chunk, in any order between
contexts. Its ``digest`` holds the full digest in plain mode and the truncated ICV for HMAC
(12, 16, 24 or 32 bytes), left-aligned with zeros behind. ``icv_match`` is 1 when an
inbound ICV equals the expected one, and 0 otherwise and in the other modes. Every byte
of the ICV is compared and the compare takes the same cycles for a match and a mismatch.
The context is free again in the cycle after its result is taken.

=========================  ==================================================================
Module                     Contents
=========================  ==================================================================
``arr_hash``               wiring
``arr_hash_contexts``      context table, free-context pick, chunk intake, block buffers
``arr_hash_dispatch``      block grants, result credits, loader with padding, chaining and
                           outer state tables, write-back arbiter
``arr_hash_core``          one SHA core, eight instances
``arr_hash_result``        result queue, expected ICVs, truncation and compare
=========================  ==================================================================

Contexts and buffers
~~~~~~~~~~~~~~~~~~~~

The context table is kept in flops: algorithm, mode, message length, the bytes buffered
and not yet read by a core (``fill``), and the closed, owned, marker and tail flags. Each
context has a 256-byte ring in the block buffer, which holds two blocks (two 64-byte
halves for SHA-1 and SHA-256, two 128-byte halves for SHA-384 and SHA-512). The buffer is
16 byte-wide 1R1W banks, because the RAM macros have no write mask. A chunk is rotated by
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

The cluster has no abort. A job that fails in the ESP engine still closes its context and
drops the result. A chunk for a context with two blocks waiting blocks the chunks of every
other context behind it until a core takes one of the two, unless the producer follows
``hash_lane_room``.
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
multiprecision adder and a microcode sequencer. A routine in the microcode ROM runs RSA
from operands already in the operand memory and ends in a HALT with a status. The job
front end (``arr_pka_job``) loads a job's key record and input into the operand memory,
starts the routine and writes the result. ``arr_pka`` is not yet connected in ``arr_top``,
so the unit is tested on its own.

=====================  ============================================================
Module                 Contents
=====================  ============================================================
``arr_pka_pkg``        instruction format, operand memory map, stream types, ports
``arr_pka_ucode_pkg``  the microcode routines as named instruction constants
``arr_pka``            the unit: front end and core
``arr_pka_job``        job front end: clears, key record, input, result, completion
``arr_pka_core``       the core and its host access ports
``arr_pka_mem``        eight operand banks with read and write crossbars
``arr_pka_mont``       one Montgomery lane with two 64x64 multipliers
``arr_pka_mul64``      the pipelined 64x64 multiplier
``arr_pka_addsub``     modular add and subtract, compare, copy, shifts by one bit
``arr_pka_seq``        sequencer with loops, call stack and the exponent registers
=====================  ============================================================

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

Montgomery lanes
~~~~~~~~~~~~~~~~

A lane computes D = A B 2^(-64 rows) mod N word-serially (CIOS). Row i adds a_i B and
m_i N to the accumulator, one column per cycle, and shifts it down a word. The a_i b_j
products go to one multiplier and the m_i n_j products to the other. The accumulator
is an ``arr_ram_1r1w`` of the lane's own, read one column ahead and written with the
result of the previous column.

The quotient digit m_(i+1) of the next row is needed when that row starts, which is
before the current row has finished. We therefore form it as::

  m(i+1) = T0 n' + a(i+1) (b0 n')  mod 2^64

where T0 is the new low word, known after the current row's second column. Both products
go through the multipliers in one spare slot of the row, at position 8, and (b0 n') is
formed once in the prologue of each multiplication. A row therefore takes
max(issued columns + 1, 14) cycles and a multiplication 10 + rows × that.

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
column and the small word above it. In the last row the second word goes to memory one
cycle after the first. For a 1,024-bit half (17 words) a row takes 17 cycles instead of 18.

The lane reads the top words of B and N at prologue count 8 rather than with b0. B is
often the previous product's result, and its top word is written up to nine cycles after
that product's last issue, which is after the next product's early prologue. The checker
asserts that both top words are in range.

At 2,048 bits (33 words) one product takes 1,112 cycles from start to halt. The RSA-2048
CRT operation with its check takes 420,461 cycles (``ARR_LONG=1``,
``dv/unit/pka/test_pka.py::test_pka_rsa``, ``rsa_crt_2048_cycles``), against 400,000 for
target 3. The two halves take 1,299 products each at 17 rows of 17 cycles plus the prologue (about
388,400 cycles, side by side on the two lanes), the check about 22,800 and the rest about
9,300. A squaring still costs a full product, and a squaring path that drops the repeated
a_i a_j products is what is left to reach the target.

The 64x64 multiplier has four stages: operand registers, sixteen 16x16 partial products,
a four-level carry-save tree that packs the products into seven rows and compresses them
to two, and a carry-select adder in 32-bit blocks. Each stage has at most one 16x16
multiply or one 32-bit add with a short carry-select chain, which fits the 2,083 ps cycle
at the slow corner. In the lane, the column stage compresses five words to two, and the
carry stage adds them with the three-bit carry of the previous column, a 67-bit carry-select
add. Beside it the carry stage sums the two high words of the column for the top stage. The
top stage adds that sum, the column carry and a base register (previous top word plus the
a_i select), which is formed when the last column is issued, so it stays a two-word add as
before.

Adder and shifter
~~~~~~~~~~~~~~~~~

``arr_pka_addsub`` reads X, Y and N for each word in three cycles. The first pass keeps two
candidates per word in its own scratch RAM (for example X+Y and X+Y-N) and the second pass
copies the one chosen by the final carry and borrow to D. Both passes always run, so the
time depends only on the word count. Compare sets the equal and less flags for branches.
Copy zero-extends a value to a longer size, and constant writes a small value with zeros
above it.

Sequencer and instruction format
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer issues one instruction a cycle and holds it until its unit can take it. A
multiplication waits for its lanes to accept (a lane accepts the next command as soon as
it has issued every read of the current one), an adder operation waits for both lanes to
drain, and a branch or HALT waits for everything to finish.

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

The operations are ``MUL``, ``MULW`` (multiply by the table entry that the exponent window
selects, then shift the window out), the adder operations ``MODADD``, ``MODSUB``, ``CMP``,
``COPY``, ``CONST``, ``SHL1`` and ``SHR1``, the exponent operations ``EXPINIT``,
``EXPLOAD``, ``EXPNORM`` and ``EXPSHIFT``, and ``LOOP``, ``CALL``, ``RET``, ``BRANCH`` and
``HALT``.

A ``LOOP`` pushes its body onto a two-entry loop stack. The instruction at the body's end
jumps back while the count lasts, with no cycle spent on the loop. Two nested loops may end
on the same instruction, and a count of zero skips the body. The last instruction of a
body must not be a branch, call or return. ``CALL`` and ``RET`` use a four-entry stack. A
third nested loop, a fifth call or a return with an empty stack stop the routine with
fault status and an error flag, which the microcode never does.

Routines
~~~~~~~~

=================  =============================================================================
Routine            Work
=================  =============================================================================
``RSA_CRT``        checks c < n, reduces c mod p and mod q, builds the 16-entry tables, raises to
                   dp and dq with fixed 4-bit windows on both lanes, recombines
                   m = m2 + q (qInv (m1 - m2) mod p), then checks m^e mod n = c
``RSA_PUBLIC``     checks c < n and computes c^e mod n
``POWER_PUBLIC``   subroutine, square and multiply over the public exponent after its leading one
``MODMUL``         one dual Montgomery product, for the lane tests
=================  =============================================================================

The private exponentiation does the same operations for every exponent of a size, four
squarings and one table multiplication per window over every bit of dp and dq, so its
instruction sequence and its time do not depend on the key. Only ``POWER_PUBLIC``
branches on exponent bits, and those are the public exponent's. A failed check ends with
fault status, an input not below n with malformed status. The result slot is only copied
out by the job front end when the status is success.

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

Every port is a valid/ready stream. The random port's ready stays low in this build,
because only ECC uses random words.

Job front end
~~~~~~~~~~~~~

The front end takes one job at a time. It decodes the operation byte (``0x00`` RSA public
operation, ``0x01`` RSA private operation by CRT, other values malformed) and the size,
which must be a multiple of 128 bits from 1,024 to 4,096. It then clears every bank (1,024
cycles, all banks at once), reads the key record from ``key_addr`` and the input from
``src_addr`` on the PKA stream, and starts the routine. On success it writes the result
to ``dst_addr``. It clears the banks again before the completion, whatever the outcome, so
no key material outlives the job.

A private key record (interface specification, RSA jobs) is wrapped with AES Key Wrap
under the device key. Its blob goes word by word to the key store's AES core on the
unwrap port, and the plaintext words come back in order and are written straight to
their slots. An integrity failure on the last word ends the job with key unwrap failure.
A public key record is read in the clear.

The input and the result are big-endian byte strings, so the front end reverses the word
order and swaps the bytes of each word. The operation byte is ``pk_rsa``'s. The ECC
classes will use bits 7:6 of it, which the scheduler sets from the opcode.

PKA testbench
~~~~~~~~~~~~~

The PKA has its own cocotb testbench (``dv/unit/pka``). The core tests load operands
through the host write port, and the unit tests play the DMA and the key store (with the
cryptography package's AES Key Wrap) under random backpressure. Results are compared with
Python integers and with keys from the cryptography package.

==================================  ==================================================================
Test                                Checks
==================================  ==================================================================
``montgomery_random``               dual products at 256, 512, 1,024 and 2,048 bits, random and
                                    extreme operands, result below 2N, time independent of the data
``montgomery_top_word_extremes``    dual products at 256, 640, 1,024 and 2,048 bits with top words
                                    of A and B of 0 and 1 and the largest and smallest moduli
``sequencer_loops_and_calls``       loop counts 0, 1 and 3, shared and separate loop ends, calls
                                    from loops, a loop in a called routine, calls four deep, branches
``sequencer_stack_limits``          loop and call stack overflow and return underflow stop with error
``adder_operations``                modular add and subtract, shifts, compare flags
``rsa_crt_1024``                    RSA-1024 CRT with check against pow(c, d, n), edge messages
``rsa_crt_timing_independent``      same cycle count for very different dp of one size
``rsa_crt_fault_and_malformed``     a wrong dp gives fault, c = n gives malformed
``rsa_public_1024``                 c^e mod n for e = 65537, 3 and 1
``rsa_crt_2048_cycles``             RSA-2048 CRT with check, result and cycle count (``ARR_LONG=1``)
``rsa_crt_2048_target``             the cycle count against 400,000, an expected failure (see README,
                                    ``ARR_LONG=1``)
``rsa_crt_4096``                    RSA-4096 CRT with check (``ARR_LONG=1``)
``rsa_private_and_public_jobs``     jobs from job port to completion, results written big-endian
``rsa_job_failures``                corrupted wrap, wrong dp, c = n, bad size and operation, read
                                    error, each with its status and no result written
``key_material_cleared``            every operand bank reads zero after a private job
==================================  ==================================================================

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
will be mapped. ``arr_sa_ecc_ram`` and ``arr_ecc_ram_1r1w`` add SECDED around the 1R1W
wrapper. ``arr_ecc_ram_1r1w`` also has the scrub port and the error injection of the
error manager, and holds the job table words and the SA state, parameters and keys.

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
Replay windows                    ``arr_sa``        4 banks of 1,024 x 256    yes
Inbound results awaiting commit   ``arr_esp``       256                       no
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
software must not use it. Only an instantiate clears the failure.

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
malformed descriptor        scheduler validation, unparsable packet, output too large,
                            invalid staged SA record, SPI mismatch
uncorrectable memory error  SECDED in the job table or the SA cache, poisoned SA
fault-check failure         DRBG, a ``drbg`` job while it is not instantiated or has failed
==========================  ===============================================================

Timeout is not produced yet, because the watchdogs that raise it are not built. A
fault-check failure needs no path of its own: the PKA and the DRBG report it on their done
ports like any other status, and the error manager counts it there.

Units also report errors as ``err_event_t`` to ``arr_host_global``, which keeps the first
one in ``ERR_STATUS``, ``ERR_INFO`` and ``ERR_ADDR``. On a tie the lower source wins
(scheduler, DMA, SA cache, ESP engine, error manager, DRBG, then descriptor fetch, CQ
write and message write), and any event that loses or finds the capture taken sets the overflow
bit. ``STATUS.FATAL`` follows a captured timeout or uncorrectable memory error.

An SA entry whose state or parameters fail their SECDED check when the ESP dispatch
reads them raises ``sa_esp_state_error`` beside ``sa_esp_state_rd_valid``. Dispatch then
completes the job with uncorrectable memory error ahead of every other check, writes no
state and assigns no sequence number, and the SA cache repairs the entry as below.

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
message writer. ``arr_err`` is one more error source on the capture instead, and it
reports what only it sees, uncorrectable job-table words found by the scrubber.

The counters count ``sched_err_done_status`` whenever ``sched_err_done_valid`` is high.
That is the scheduler's result write, which every job passes exactly once.

The scrubber asks each protected memory for one word at a time over a valid and ready
port (``err_sched_scrub_*``, ``err_sa_scrub_*``) and gets a ``scrub_result_t`` back. The
owner holds the request in a flop and issues it to its ``arr_ecc_ram_1r1w`` instances in
a cycle in which none of them has a read of its own, so the port never costs the owner a
cycle. Each RAM decodes the word one cycle later and, for a single-bit error, keeps the
corrected word in a one-entry write-back register. That word is written in the next
cycle in which the owner does not write, and it is dropped if the owner writes the same
address first, either in the read cycle, the decode cycle or while it waits. The RAM
takes no new scrub while a write-back waits. The job table fills both RAMs with zero
words after reset, and the SA store scrubs only once the SA engine has finished its
initialization, so the scrubber never reads a word that was never written.

In the SA store an uncorrectable scrub result joins ``store_error_valid``, so the SA
engine's existing repair reads the state word, poisons the SA when that word is still
valid and readable, and clears the tag. Injection requests (``err_sched_inject_*``,
``err_sa_inject_*``) arm one RAM, which inverts the chosen code bits of the owner's next
write and pulses ``inject_applied``.

==========================  ============  ==============================================
Port                        Direction     Meaning
==========================  ============  ==============================================
``host_err_reg_req_*``      host to err   register address entering the host pipeline
``err_host_reg_read_data``  err to host   read data, one cycle later
``host_err_reg_write_*``    host to err   register write with merged data
``sched_err_done_*``        sched to err  every job's status, once
``*_scrub_valid/ready``     err to unit   scrub request and index
``*_scrub_result*``         unit to err   corrected or uncorrectable, with the index
``*_inject*``               err to unit   arm an injection, and its ``inject_applied``
``err_host_err*``           err to host   uncorrectable job-table word, for the capture
==========================  ============  ==============================================

A bus error is contained in its job. The DMA keeps the stream in step with poisoned
beats, the ESP engine marks the job when a poisoned beat reaches its ingress and completes
it with bus error, and the other jobs of the stream continue.
A CQ write error halts only its ring, as the completion writer table shows.

Not built yet
-------------

These parts of the architecture are not in this build:

* the PKA in ``arr_top`` (the unit runs RSA and has its own testbench, but no scheduler
  class, DMA stream or key-store unwrap port drives it yet), and ECC with ECDSA and ECDH,
  so ``pk_*`` opcodes complete with malformed descriptor,
* a consumer of the DRBG's random-word port, so CBC IVs cannot come from the DRBG,
* the ChaCha20-Poly1305 lane in ``arr_top`` (the lane is built and has its own
  testbench, but no framer, DMA stream or SA path drives it yet),
* AES-CBC, AES-CTR and NULL encryption with HMAC (staged SA records with a cipher other
  than AES-GCM are rejected as malformed). The hash cluster they need is built and tested
  as a unit but not yet connected, and the CBC slots of the lanes are not built,
* the unit watchdogs of the error manager, with the timeout status and ring quiesce
  under its control. The plan is a start and an end event per engine class and job into
  ``arr_err``, a programmable limit per class, and a timeout back to the unit, which
  drops the job, completes it once with timeout and only then frees its slot, and
  discards any response that arrives for it later,
* scrubbing of the SA tags, the poison bitmap, the replay windows, the victim buffer and
  the reorder memories,
* the third lane stream (LANE2), which is tied off.
