Arrowroot-CAE interface specification
=====================================

Arrowroot-CAE is a lookaside IPsec ESP and public-key offload block. Software posts
64-byte descriptors on up to 64 rings in host memory and writes one doorbell per ring.
The block fetches the descriptors, runs each job and writes one 16-byte completion
record per job into the ring's completion queue, in submission order. This document
gives everything that can be seen at the ports, in the registers and in host memory.

All multi-byte integers in host memory and in registers are little-endian. Byte strings
(keys, IVs, salts, templates, packets) are stored in wire order, first byte at the lowest
address. The include file ``include/arr_regs.h`` carries the same offsets and fields for
software, and the testbench reads its offsets from that file.

Ports
-----

The block has one clock and one active-low asynchronous reset.

==================================  =========  ===========================================
Port                                Direction  Function
==================================  =========  ===========================================
``clk``                             in         480 MHz clock for the whole block
``rst_n``                           in         asynchronous reset, released synchronously
``s_axil_*``                        sub        AXI4-Lite register port, 16-bit address,
                                               32-bit data
``m_axi_*``                         man        AXI4 memory port, 256-bit data, 64-bit
                                               address, 4-bit ID, INCR bursts of at most
                                               16 beats of 32 bytes, never crossing 4 KB
``entropy_valid/ready/data[7:0]``   in/out     raw noise samples for the DRBG
``device_key[255:0]``,              in         device key from OTP, latched by a register
``device_key_valid``                           command, never readable
==================================  =========  ===========================================

``device_key[255:248]`` carries the first byte of the AES-256 device key, in the
FIPS-197 order used for every AES key inside the block. ``s_axil_awprot`` and
``s_axil_arprot`` are accepted and ignored. The memory port drives
``AWSIZE``/``ARSIZE`` to 5 (32 bytes), ``AWBURST``/``ARBURST`` to INCR, ``AWCACHE`` and
``ARCACHE`` to 0011 and ``AWPROT``/``ARPROT`` to 000.

Reset
~~~~~

While ``rst_n`` is low no port accepts or offers a transfer: every ready and valid output
is low. ``rst_n`` must stay low for at least two rising edges of ``clk``. The release of
``rst_n`` passes a two-stage synchronizer, so the register port and the memory port stay
idle for the first two rising edges after ``rst_n`` rises and the ready outputs of the
register port rise on the third edge. A register request held from the first cycle after
reset is accepted then and completes normally. Every register then holds its reset value,
every ring is stopped and empty, and no device key is loaded.

The entropy port takes a sample only while the DRBG is drawing entropy (the start-up
samples, an instantiate or a reseed), so ``entropy_ready`` stays low after either reset
until software writes an instantiate command. A sample held on the port from the first
cycle after a reset simply waits until then, and it is the first sample used.

``rst_n`` resets the memory path too: it must be asserted only together with a reset of
the memory system (interconnect and memory controller), because the block forgets any
burst it had in flight. To recover from a fatal error without resetting the memory
system, software uses the soft reset (``CTRL.SOFT_RESET``). The soft reset holds every
unit except the register port and the AXI front end of the DMA in reset. The front end
completes every write burst whose address was accepted, sending the missing beats with
all strobes low, and waits for and discards every outstanding read and write response.
Its address registers are not cleared, so up to two write bursts and two read bursts
that it had taken from the units before the reset can still start on AW and AR after
the ``SOFT_RESET`` write is answered, in their original order. Every beat of such a write
burst has all strobes low, and the responses of all of them are discarded. No other
burst starts until the soft reset is done.
``STATUS.SOFT_RESET_BUSY`` reads 1 until then. When it clears, all registers other than
``CTRL`` and ``STATUS`` hold their reset values, and a new ring may be set up.

A reset (either kind) loses the SA state cached on chip. Because every SA that can
change state is marked open in its host record before its state first changes (see SA
records), a later fill of such an SA finds the mark and the SA is poisoned: its jobs
complete with uncorrectable memory error until ``sa_add`` replaces it. No outbound
sequence number is ever reused across a reset.

Registers
---------

Global registers
~~~~~~~~~~~~~~~~

=======  ===================  ======  ==========================================================
Offset   Name                 Access  Contents
=======  ===================  ======  ==========================================================
0x0000   ``ID``               RO      0x41525243
0x0004   ``CONFIG``           RO      bit 0 PKA present, bit 1 ChaCha present, bits 15:8 ring
                                      count, bits 24:16 job count
0x0008   ``CTRL``             RW      bit 0 ``SOFT_RESET``: write 1 to start a soft reset;
                                      reads 1 while it is busy
0x000C   ``STATUS``           RO      bit 0 soft reset busy, bit 1 fatal error captured
0x0010   ``SA_BASE_LO/HI``    RW      host address of the SA table (65,536 records of 512 bytes,
0x0014                                512-byte aligned)
0x0018   ``KEY_CMD``          WO      bit 0 load the device key from ``device_key`` (taken when
                                      ``device_key_valid`` is high), bit 1 zeroize
0x001C   ``KEY_STATUS``       RO      bit 0 device key loaded, bit 1 zeroize busy
0x0020   ``ERR_STATUS``       RW1C    bit 0 valid, bit 1 overflow (a second error arrived),
                                      bits 7:4 unit, bits 15:8 status code; writing 1 to bit 0
                                      clears the capture, writing 1 to bit 1 clears overflow
0x0024   ``ERR_INFO``         RO      bits 7:0 job slot, bits 13:8 ring (0 for errors on a
                                      job's data streams, whose reporter does not know it)
0x0028   ``ERR_ADDR_LO/HI``   RO      memory address involved, where there is one
0x002C
0x0030   ``ERR_IRQ_ADDR_LO``  RW      error interrupt message address (0 disables)
0x0034   ``ERR_IRQ_ADDR_HI``  RW
0x0038   ``ERR_IRQ_DATA``     RW      error interrupt message data
0x0040   ``SA_IRQ_ADDR_LO``   RW      SA interrupt message address (0 disables)
0x0044   ``SA_IRQ_ADDR_HI``   RW
0x0048   ``SA_IRQ_DATA``      RW      SA interrupt data, bits 31:16 (bits 15:0 carry the SA
                                      index in the message); bits 15:0 read 0
0x004C   ``SCRATCH``          RW      no function
=======  ===================  ======  ==========================================================

Reads of unmapped offsets return 0 with OKAY. Writes to read-only registers are ignored.

The first error reported by any unit is captured in ``ERR_STATUS``, ``ERR_INFO`` and
``ERR_ADDR``. When two arrive in one cycle the lower source wins: scheduler, DMA, SA
cache, ESP engine, error manager, DRBG, then the descriptor fetch (unit DMA, address of the
descriptor), a completion-record write (unit scheduler) and an interrupt message write
(unit host). The unit field uses these numbers: 0 host, 1 scheduler, 2 DMA, 3 SA cache,
4 ESP engine, 7 hash cluster, 8 PKA, 9 DRBG, 10 error manager. Timeouts and fault-check
failures are reported by the error manager on behalf of the unit named in the field, with
the job's slot and ring.
For a completion-record write ``ERR_ADDR`` is the queue entry of the first record that
was not delivered. For an interrupt message write it is the message address, and
``ERR_INFO`` is 0. ``STATUS.FATAL`` is set when the captured error is a timeout or an uncorrectable memory
error, and clears with the capture or a soft reset. The error interrupt is sent on each
capture when ``ERR_IRQ_ADDR`` is not 0. An SA interrupt is dropped while
``SA_IRQ_ADDR`` is 0.

Error manager registers
~~~~~~~~~~~~~~~~~~~~~~~

The error manager counts the jobs of each status, scrubs the SECDED-protected memories
and lets software inject bit errors into them, so that a driver can test its error
paths. Its registers sit at 0x0100 to 0x01FF. Offsets in that window that are not
listed read 0.

=============  =========================  ======  =================================================
Offset         Name                       Access  Contents
=============  =========================  ======  =================================================
0x0100 + 4c    ``STATUS_COUNT[c]``        RW      jobs completed with status code ``c`` (0 to 11),
                                                  saturating at 2^32 − 1; any write clears it
0x0140         ``ECC_INJECT``             RW      bits 10:0 first code bit, bits 22:12 second code
                                                  bit, bit 24 second bit enable, bits 30:27
                                                  memory, bit 31 ``ARM``
0x0144         ``SCRUB_CFG``              RW      bit 0 enable (reset 1), bits 31:16 interval in
                                                  cycles (reset 256)
0x0148         ``ECC_CORRECTED``          RW      single-bit errors the scrubber corrected,
                                                  one per chunk, saturating; any write
                                                  clears it
0x014C         ``ECC_UNCORRECTABLE``      RW      uncorrectable words the scrubber found,
                                                  saturating; any write clears it
0x0150         ``ECC_LAST``               RW      last uncorrectable word the scrubber found:
                                                  bits 15:0 index, bit 16 set for the SA cache and
                                                  clear for the job table, bits 30:27 memory (as
                                                  in ``ECC_INJECT``), bit 31 valid; any write
                                                  clears valid
0x0154         ``SCRUB_PASSES``           RO      bits 15:0 completed passes over the job table,
                                                  bits 31:16 over the SA cache, both wrapping
0x0160         ``WDOG_DMA``               RW      bits 15:0 DMA response limit in ticks of 64
                                                  cycles (reset 1024), 0 turns the watchdog off
0x0164         ``WDOG_TIMEOUTS``          RW      jobs marked timed out by the DMA watchdog, one
                                                  per answered burst, saturating; any write
                                                  clears it
0x0168         ``WDOG_ESP``               RW      bits 15:0 ESP lane limit in ticks of 1,024
                                                  cycles (reset 1024), 0 turns it off
0x016C         ``WDOG_SA``                RW      SA fill and command limit, as ``WDOG_ESP``
                                                  (reset 1024)
0x0170         ``WDOG_PKA``               RW      PKA limit, as ``WDOG_ESP`` (reset 8192)
0x0174         ``WDOG_DRBG``              RW      DRBG limit, as ``WDOG_ESP`` (reset 1024)
0x0178         ``WDOG_HASH``              RW      hash cluster limit, as ``WDOG_ESP`` (reset
                                                  1024)
0x017C         ``WDOG_ENGINE_TIMEOUTS``   RW      jobs completed with timeout by an engine
                                                  watchdog, saturating; any write clears it
0x0180         ``WDOG_HELD``              RO      timed-out jobs whose unit has not yet let
                                                  go of them
0x0184         ``RING_HALTED_LO/HI``      RO      bit r set while ring r is halted by a fatal
0x0188                                            error and not yet reset
0x018C         ``RING_LOST_LO/HI``        RO      bit r set when ring r halted on an
0x0190                                            uncorrectable descriptor or reorder link
                                                  word, clear when it halted on a failed
                                                  completion write
0x0194         ``RING_HALTS``             RW      ring halts, saturating; any write clears it
=============  =========================  ======  =================================================

A job is counted when its engine reports its status to the scheduler, which happens
exactly once per job. A job whose job-table result word then fails its SECDED check is
recorded as uncorrectable memory error but stays counted under its engine's status.

Error injection
^^^^^^^^^^^^^^^

Writing ``ECC_INJECT`` with ``ARM`` set arms one injection: the next write to the chosen
memory stores its word with the chosen code bit (and the second one, if enabled)
inverted. ``ARM`` reads 1 until that write happens. Writes to ``ECC_INJECT`` while it is
armed are ignored, and an armed injection stays armed until the write or a reset.
Writes of the scrubber's own corrections are not injected.

======  ===================  =================================================================
Memory  Name                 Next write
======  ===================  =================================================================
0       job descriptor word  the next descriptor taking a job slot
1       job result word      the next job whose engine reports its status
2       SA state word        the next ESP state update, cache fill, cleared entry or repair
3       SA parameters        the next cache fill or cleared entry
4       SA keys (lane 0)     the next cache fill or cleared entry
5       SA tag               the next tag write of any way (cache fill, a way cleared by an SA
                             command, zeroize or a repair)
6       SA poison bitmap     the next poison bitmap word written (an SA poisoned, or cleared
                             by ``sa_add``)
7       replay window        the next write of the first 256 window bits (bank 0), by an
                             inbound commit or a cache fill
8       reorder link word    the next link write: a job taking a slot on a ring that already
                             has jobs in flight, which writes the link word of the ring's
                             previous job
9       victim buffer        the next write-back beat entering the victim buffer, from an
                             eviction or ``sa_flush``
10      HMAC states          the next write of an entry: a fill, or the clearing of an entry
                             by an eviction (before the fill that evicts), by ``sa_add`` or
                             ``sa_delete`` of a cached SA, by zeroize or by the
                             initialization after a reset
======  ===================  =================================================================

``sa_add`` writes the table record and not the cache, so an injection for memories 2, 3,
4 or 7 armed before an ``sa_add`` is taken by the fill of the SA's first job. An entry is
cleared, and its state, parameters and keys written, when ``sa_delete`` or zeroize drops
it, and for every entry during the SA cache's initialization after a reset (one entry per
cycle). A repair writes only the tag and the state word (see Scrubbing). The window banks and the victim buffer are written with zeros in
the first 1,024 and 64 cycles after a reset, and the SA cache clears its tags and its
poison bitmap in about 1,024 cycles after every reset. An injection armed during these
writes is taken by one of them, so tests arm it after initialization.

Code bits count from bit 0 of the stored word. The job words are one SECDED code each
(121 bits for the descriptor word, 81 for the result word, 14 for the reorder link word),
and so are the SA tag (26
bits, of which bits 0 to 19 are data) and the poison bitmap word (72 bits, bits 0 to 63
data). The other SA words are coded in
64-bit chunks of 72 code bits, so bit ``72k + j`` is bit ``j`` of chunk ``k``, and bits
0 to 63 of a chunk are data. A window bank and a victim buffer beat are 256-bit words of
four chunks (288 code bits). Two bits in one chunk make an uncorrectable word, while
two bits in different chunks make two corrected ones. A bit number past the end of the
word flips nothing.

Scrubbing
^^^^^^^^^

With ``SCRUB_CFG.ENABLE`` set the scrubber reads one word every ``INTERVAL`` + 1 cycles
or more, taking the job table and the SA cache in turn and each in index order from 0.
A read waits for a cycle in which the memory has no other read. For the job table one
scrub reads the slot's descriptor, result and reorder link words. For the SA cache one
scrub reads entry ``n``'s state, parameters, both key copies, HMAC states and four window banks, the
tag of the same entry, the poison bitmap word of the same index (word ``i`` holds the bits
of SAs 64i to 64i + 63), and word ``n`` mod 64 of the victim buffer (slot ``n`` / 8 mod 8,
beat ``n`` mod 8). The victim buffer is therefore read 16 times in each pass over the SA
cache, and it reads no word while a write-back or a restore is using the buffer. The tag
and the poison word are read in a cycle without a lookup, so under steady lookup traffic
their read can wait until the traffic pauses.

A single-bit error is corrected in place and counted in ``ECC_CORRECTED``, once per chunk,
so a scrub that corrects two chunks of one word counts two. The
corrected word is written in the next cycle without another write, and it is dropped
if the block writes the same word first, because that word is newer. An error in a
word the block rewrites between the scrub read and the check is not reported.

An uncorrectable word is counted in ``ECC_UNCORRECTABLE`` and located in ``ECC_LAST``.
In the job table the index is the slot, and the memory is that of the descriptor, link
or result word, in this order when more than one is bad. In the SA cache the index is
the entry for the state, parameters, keys and tag, and 1024 plus the word number for the
poison bitmap.
One in the job table is also reported to the first-error capture (unit error manager,
``ERR_INFO`` job and ``ERR_ADDR`` the slot). The word is left as it is, and each later
pass reports it again until the slot is next written. A job whose result word is
uncorrectable completes with uncorrectable memory error. A job whose descriptor word is
uncorrectable has no trustworthy completion-queue address, so its record is not written,
nor those of the done jobs ahead of it in the same completion-queue write, and its ring
halts as for a failed completion-record write. The retirement reports it with unit
scheduler, uncorrectable memory error, the job and its ring, and ``ERR_ADDR`` 0.

A slot's reorder link word holds the slot of the next job of its ring and whether that
job's completion-queue entry follows. It is written when the next job arrives, and it is
read when the slot's job retires. One found uncorrectable by the scrubber is only
reported, because the slot may be free or the last of its ring. When the retirement
reads an uncorrectable one, the order of the ring behind that job is lost. The records
of the job and of the done jobs ahead of it in the same completion-queue write are not
written, the ring halts with ``RING_LOST`` set, and the capture gets unit scheduler,
uncorrectable memory error, the job and its ring, with ``ERR_ADDR`` 0. The jobs behind it
keep their slots and stay in the ring's in-flight count, so a reset of the ring does not
finish and only a soft reset recovers it. The other rings go on.

One in the SA cache is handed
to the SA cache, which reports it (unit SA cache, ``ERR_ADDR`` the entry), invalidates
the entry, and poisons its SA when the entry's state word is still readable and valid.
This covers a replay window, so no inbound packet is judged against a lost window. The
repair clears the entry's tag and, when it poisoned an SA, the valid bit of the state
word, and writes nothing else. The damaged word therefore stays in its RAM until a fill
writes the entry again, and each later pass counts, reports and repairs it again, as in
the job table, but these repairs poison nothing, so an SA that ``sa_add`` has replaced in
the meantime keeps working. A job's read that finds the word poisons that job's SA. A
job of the SA that had passed its lookup before the repair can still write the state
word and set the valid bit again, and the next pass then poisons the SA once more. An
uncorrectable victim buffer word is counted and located (``ECC_LAST`` index the word,
memory 9) but not reported to the capture by the scrubber, because the slot may be free.
A held write-back that reads it fails as for a bus error on the write, so its SA is
poisoned, and an ``sa_flush`` whose write-back failed this way completes with
uncorrectable memory error instead of bus error. The damaged beat is still written to
the table record, which the poisoning makes harmless.
Because every SA whose state has changed since its fill has ``open`` set in its host
record, an entry lost with an unreadable state word is poisoned at its next fill (see
SA records), so no outbound sequence number is reused. An uncorrectable tag is handled
the same way.

An uncorrectable poison bitmap word has lost the poison bits of its 64 SAs. The SA cache
reports it (unit SA cache, ``ERR_ADDR`` the table record of the word's first SA) and
rewrites the word with every bit set, so every SA of the word fails its jobs with
uncorrectable memory error until ``sa_add`` replaces it. A lookup that reads such a word
before the scrubber does treats the SA as poisoned in the same way, and reports it with
``ERR_ADDR`` the table record of the SA it looked up.

After a reset the job table is filled with valid zero words in the first 256 cycles,
the replay windows, the victim buffer and the rest of the SA cache during their
initialization (see Error injection), and scrubbing of each memory starts after that.

DMA watchdog
^^^^^^^^^^^^

Each DMA stream has its own AXI ID, so the memory returns a stream's R beats and B
responses in the order its bursts were issued. The watchdog keeps one read timer and one
write timer per stream. A timer counts ticks of 64 cycles while the stream has a burst
outstanding, and it restarts whenever any response of the stream's ID arrives. When it
reaches ``WDOG_DMA`` ticks the oldest outstanding burst of the stream has timed out. The
ticks are shared by all timers, so the limit passes between (``WDOG_DMA`` − 1) × 64 + 1
and ``WDOG_DMA`` × 64 + 1 cycles after the later of the burst's issue and the last
response of the stream.

For a timed-out burst the block does the following, in this order:

#. The job that owns the burst is marked timed out and counted in ``WDOG_TIMEOUTS``, and
   the first-error capture gets unit DMA, code timeout, the job and its ring.
   ``ERR_ADDR`` is 0.
#. The stream receives the burst's missing R beats, or its B, as SLVERR. The engine
   handles them as a bus error, dropping the job and draining the rest of its transfer.
#. The job completes exactly once, in its ring's order, with status timeout in place of
   bus error. Its slot and buffers are freed at that completion, as for any job.
#. The real response is discarded when it arrives, however late. The stream keeps a count
   of such bursts, and no stream has more real bursts outstanding than its cap, so the
   manager port never exceeds 32 reads and 32 writes outstanding.

Only the timed-out burst is answered. The bursts behind it on the same ID get a fresh
limit from that point, so a response held a little past the limit times out one job and
the others of the stream complete normally once it arrives. A memory that never answers
an ID times out that ID's bursts one by one, one limit apart. While stand-in responses
are being sent the manager port's ``rready`` or ``bready`` is held low for a few cycles,
and the timers do not count.

Bursts of the descriptor fetch, the completion-record and interrupt-message writes and
the SA cache's fills, write-backs and open marks are answered in the same way, but the job is not
marked, so their failure is reported as the bus error those paths already produce (a
failed fetch, a halted ring, a failed fill or a poisoned SA). A soft reset returns
``WDOG_DMA`` to its reset value and clears the watchdog. The responses still owed for
bursts issued before it are then drained by the AXI front end as described under Reset,
which waits for every one of them, late or not.

Engine watchdogs
^^^^^^^^^^^^^^^^

The engine watchdogs time a job from the moment its engine class takes it until the
engine reports its result. Each class has its own limit.

=========  ================================================  ====================
Class      Timed from                                        Limit register
=========  ================================================  ====================
SA         the SA cache taking the job's lookup or command   ``WDOG_SA``
ESP        the SA cache handing the job's hit to the ESP     ``WDOG_ESP``
           engine, from then on instead of ``WDOG_SA``
PKA        the PKA taking the job                            ``WDOG_PKA``
DRBG       the DRBG taking the job                           ``WDOG_DRBG``
hash       the hash cluster taking the job (no job reaches   ``WDOG_HASH``
           it in this build)
=========  ================================================  ====================

The ticks are shared, so a limit of ``L`` passes between (``L`` − 1) × 1,024 + 1 and
``L`` × 1,024 cycles after the job was taken. The timeout is acted on within 272 cycles
after that, and each other timeout waiting at the same time can add 256 cycles. The
PKA's reset value (8,388,608 cycles) covers its longest job, a P-384 verify of about 5.1
million cycles, and so also an RSA-4096 private operation of about 3 million. A job that has not been taken yet (one waiting in a class queue) is not
timed. Writing a limit applies it to jobs already running.

When a job's limit passes, the block does the following, in this order:

#. The job completes exactly once, in its ring's order, with status timeout,
   ``out_len`` 0 and ``info`` 0. It is counted in ``WDOG_ENGINE_TIMEOUTS`` and
   ``WDOG_HELD``, and the first-error capture gets the engine's unit, code timeout, the
   job and its ring.
#. The engine keeps the job until it finishes it. Its result is then discarded, and
   ``WDOG_HELD`` drops by one. Until then the engine can still write the job's output
   buffer and, for an outbound job, the SA state.
#. The slot is freed once both have happened, the record written and the result
   discarded. Until then the job also stays in its ring's in-flight count
   (``STATUS`` bits 24:16), so it counts against the ring's in-flight limit and its
   slot share, and a reset of the ring waits for it.

Other rings are not held up by a timed-out job. Jobs behind it on its own ring complete
in order, and a later job of the same engine waits for the engine as before. Software
should not reuse the buffers of a timed-out job until ``WDOG_HELD`` reads 0. A job that
the DMA watchdog also times out completes once, with the first timeout. A soft reset
returns every limit to its reset value and drops every held job.

Ring quiesce
^^^^^^^^^^^^

A ring whose job hits a fatal condition is halted: a bus error on a completion-record
write, a descriptor word of the job table that is uncorrectable when its record is
built (see Ring commands), or an uncorrectable reorder link word (see Scrubbing). The halt
stops the ring's fetch, and the jobs already fetched drain. They run to the end and their
records are dropped. The error manager shows every halted ring in ``RING_HALTED`` and its
cause in ``RING_LOST`` until the ring's reset completes, and counts halts in
``RING_HALTS``. The ring's ``STATUS.HALTED``, ``ERROR`` and in-flight count give the rest.
Software recovers the ring with the ring reset, except after a lost link, whose stranded
jobs only a soft reset frees.

DRBG registers
~~~~~~~~~~~~~~

=======  ========================  ======  =====================================================
Offset   Name                      Access  Contents
=======  ========================  ======  =====================================================
0x0400   ``DRBG_CMD``              WO      bit 0 instantiate, bit 1 reseed, bit 2
                                           uninstantiate, bit 8 ``EXTRA`` (use the 32 bytes
                                           of ``DRBG_EXTRA``); reads 0
0x0404   ``DRBG_STATUS``           RO      bit 0 instantiated, bit 1 health test failed,
                                           bit 2 busy
0x0408   ``DRBG_RCT_CUTOFF``       RW      bits 7:0 repetition-count cutoff, reset 21
0x040C   ``DRBG_APT_CUTOFF``       RW      bits 9:0 adaptive-proportion cutoff in a window
                                           of 512 samples, reset 311
0x0410   ``DRBG_RESEED_INTERVAL``  RW      generate requests between reseeds, reset 1,024
0x0420   ``DRBG_EXTRA0-7``         WO      personalization string or additional input,
0x043C                                     32 bytes; word ``i`` holds bytes 4i to 4i+3 with
                                           byte 4i in bits 7:0; reads 0
=======  ========================  ======  =====================================================

The DRBG is CTR_DRBG with AES-256 and the derivation function (NIST SP 800-90A), without
prediction resistance. The entropy source is taken to carry 1 bit of min-entropy per
8-bit sample. An instantiate first runs 1,024 start-up samples through the health tests
and then uses 384 samples, and a reseed uses 256. With ``EXTRA`` set, the 32 bytes of
``DRBG_EXTRA`` are the personalization string of an instantiate or the additional input
of a reseed. Without it the string is empty. ``DRBG_EXTRA`` is cleared once a command has
taken it, and by zeroize. A generate request past ``DRBG_RESEED_INTERVAL`` reseeds from
the entropy port first.

If more than one command bit is set, uninstantiate wins over instantiate and instantiate
over reseed. A command written while another is still pending replaces it. A reseed of a
DRBG that is not instantiated is dropped. For example, software brings the DRBG up by
writing the personalization string to ``DRBG_EXTRA0-7``, writing 0x101 to ``DRBG_CMD``
and polling ``DRBG_STATUS`` until it reads 1, or until bit 1 shows a health-test failure,
after which it must write the instantiate again.

The repetition-count and adaptive-proportion tests (NIST SP 800-90B section 4.4) see
every accepted sample. The 512-sample windows of the adaptive-proportion test run back to
back over the accepted samples, across commands, and an instantiate that clears a failure
starts both tests afresh. The cutoffs are used as written, so they should be changed only
while the DRBG is idle. A failure sets ``DRBG_STATUS.HEALTH_FAILED``, clears the working
state, lowers ``entropy_ready`` at once, so the failing sample is the last one taken, and
is captured in ``ERR_STATUS`` as unit 9 (DRBG) with
status fault-check failure. Only an instantiate clears the failure. A failure also drops
a command still pending, an instantiate in its start-up samples included, so only an
instantiate written after the failure clears it. Uninstantiate,
zeroize (``KEY_CMD`` bit 1) and either reset also clear the working state.

A source that simply stops sending fails no health test, so the DRBG also bounds how long
its consumers wait for it. While ``entropy_ready`` is high, it counts the cycles since it
last took a sample. After 4,095 cycles without one (about 8.5 µs), the random port gives
only fault words until the next sample is taken. An outbound AES-CBC job with ``IV_DRBG``
or a PKA job that needs a random word then completes at once with fault-check failure,
and the jobs queued behind it go on. When samples come again, the reseed or instantiate
that was waiting completes, and good words follow. The working state is kept, so
``DRBG_STATUS`` reads 0x5 (instantiated and busy) throughout and the DRBG itself reports
nothing to ``ERR_STATUS``. A ``drbg`` job is not affected: it waits for its reseed and is
ended by its ``WDOG_DRBG`` limit. The bound is fixed rather than taken from ``WDOG_DRBG``,
whose reset value (about 2.2 ms) is sized for long ``drbg`` jobs. It is far above the gap
between samples of a working source, and it is also the longest time that a job of the
ESP engine's HMAC class waits behind an ``IV_DRBG`` job once the source has stopped.

Ring registers
~~~~~~~~~~~~~~

Ring ``r`` occupies 0x2000 + 0x80 × r to 0x2000 + 0x80 × r + 0x7F.

======  ===================  ======  ===========================================================
Offset  Name                 Access  Contents
======  ===================  ======  ===========================================================
0x00    ``BASE_LO``          RW      descriptor ring address (64-byte aligned)
0x04    ``BASE_HI``          RW
0x08    ``SIZE``             RW      bits 4:0, log2 of the ring's entry count; values
                                     outside 2 to 16 are used as the nearest of the two
0x0C    ``HEAD``             RO      index of the next descriptor the block will fetch
0x10    ``TAIL``             RW      doorbell: index one past the last posted descriptor
0x14    ``CQ_BASE_LO``       RW      completion queue address (64-byte aligned)
0x18    ``CQ_BASE_HI``       RW
0x1C    ``CQ_SIZE``          RW      bits 4:0, log2 of the completion queue's entry count,
                                     used as ``SIZE``
0x20    ``CQ_HEAD``          RW      index of the next record software will consume
0x24    ``CQ_TAIL``          RO      index one past the last record written and acknowledged
0x28    ``CMD``              WO      bit 0 start, bit 1 stop, bit 2 reset
0x2C    ``STATUS``           RO      bit 0 started, bit 1 reset busy, bit 2 halted,
                                     bits 24:16 jobs in flight
0x30    ``CFG``              RW      bits 7:0 weight (0 counts as 1), bits 24:16 in-flight limit
                                     (reset value 32, 0 counts as 1, at most 256)
0x34    ``IRQ_ADDR_LO``      RW      completion interrupt message address
0x38    ``IRQ_ADDR_HI``      RW
0x3C    ``IRQ_DATA``         RW      completion interrupt message data
0x40    ``IRQ_CFG``          RW      bits 7:0 record count threshold (reset value 32, 0 counts
                                     as 1), bit 31 enable
0x44    ``IRQ_TIMER``        RW      cycles from the first unsignalled record to the interrupt
                                     (0 disables the timer)
0x48    ``ERROR``            RO      bit 0 valid, bits 31:16 index of the first undelivered
                                     descriptor
======  ===================  ======  ===========================================================

``BASE``, ``SIZE``, ``CQ_BASE`` and ``CQ_SIZE`` can be written only while the ring is
stopped and has no job in flight; other writes to them are ignored. A ring is empty when
``HEAD`` equals ``TAIL``. Software keeps at least one entry free, so a ring of 2^n entries
holds at most 2^n − 1 descriptors. Indices wrap at the ring size, and writes to ``TAIL``
and ``CQ_HEAD`` keep only the index bits.

Descriptor fetch
~~~~~~~~~~~~~~~~

A started ring is eligible for fetch when it has descriptors posted, has fewer jobs in
flight than its limit, has a free completion-queue entry for each job it fetches, and a
job slot is available. The block keeps 256 job slots. Each ring owns two, and the rest
are shared among the rings. A completion-queue entry is free when it is neither holding
an unconsumed record nor reserved by a job in flight. The arbiter serves eligible rings
in weighted round robin: a ring with weight ``w`` may take up to ``w`` descriptors per
round. It reads up to four consecutive descriptors of one ring in one burst. A
descriptor whose fetch gets a bus error still completes, with status bus error and
cookie 0.

Completion queue and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each job writes one record to the entry its fetch reserved, and records of a ring are
written in descriptor order. ``CQ_TAIL`` advances when a record's write is acknowledged,
up to four records at a time. Each record carries a phase flag, which is 1 for records
written during odd passes through the queue since the ring was last reset (the first
pass is pass 1) and 0 during even passes, so software can poll memory instead of
``CQ_TAIL``.

With ``IRQ_CFG.ENABLE`` set, the ring counts records written since its last interrupt.
When the count reaches the threshold, or ``IRQ_TIMER`` cycles after the first counted
record, the block writes the 4-byte ``IRQ_DATA`` to ``IRQ_ADDR`` on the memory port and
clears the count. Under continuous load a ring sends at most one interrupt per threshold
records. A new threshold is compared from the next record counted. A new ``IRQ_TIMER``
value applies from the next first counted record, so a timer that is already running
keeps the value it started with. A message write that fails is not sent again and is
captured as described under Global registers.

Ring commands
~~~~~~~~~~~~~

``start`` resumes fetch. ``stop`` ends fetch. Jobs already fetched run to completion and
write their records. ``reset`` stops the ring, waits until it has no job in flight and
every record of its jobs is written, then clears ``HEAD``, ``TAIL``, ``CQ_HEAD``,
``CQ_TAIL``, the phase, the interrupt count and timer, ``ERROR`` and the halted state.
A job timed out by an engine watchdog stays in its ring's in-flight count until its
engine lets go of it (see Engine watchdogs), so the reset waits for that engine too.
Configuration registers keep their values. ``STATUS.RESET_BUSY`` is 1 until the reset is
done, and no write of the ring's jobs reaches memory after it clears. Commands written
while a reset is busy are ignored.

A bus error on a completion-record write halts the ring. Its later records are dropped
and ``CQ_TAIL`` stays where it was. ``ERROR`` holds the index of the first descriptor
whose record was not delivered, ``ERR_STATUS`` captures the error, and the error
interrupt is sent. A reset of a halted ring waits until every job of the ring has
finished (its data writes acknowledged and, for inbound jobs, its commit passed) and any
completion write already issued has been answered, then drops the undelivered records.
No write of the ring lands after the reset is reported done.

Descriptors
-----------

Every descriptor is 64 bytes.

=====  ======  ==============================================================
Bytes  Field   Meaning
=====  ======  ==============================================================
0      opcode  see the table below
1      flags   bit 0 ``IV_DRBG``, bit 1 ``FLUSH_ALL``, other bits must be 0; the two
               defined bits are accepted on every opcode and ignored where they
               have no meaning
2-3    —       must be 0
4-7    cookie  copied into the completion record
8-63   body    per opcode
=====  ======  ==============================================================

======  =============  ==========================================================
Opcode  Name           Body
======  =============  ==========================================================
0x01    ``esp_out``    ESP body
0x02    ``esp_in``     ESP body
0x10    ``sa_add``     SA body, ``record_addr`` is the staged record
0x11    ``sa_delete``  SA body, ``record_addr`` must be 0
0x12    ``sa_flush``   SA body, ``record_addr`` must be 0; ``FLUSH_ALL`` ignores
                       ``sa_index``
0x20    ``pk_rsa``     PK body
0x21    ``pk_ecdsa``   PK body
0x22    ``pk_ecdh``    PK body
0x30    ``drbg``       DRBG body
======  =============  ==========================================================

ESP body:

=====  ================  ==========================================================
Bytes  Field             Meaning
=====  ================  ==========================================================
8-11   ``sa_index``      SA table index, below 65,536
12-15  ``src_len``       input bytes, 1 to 65,535
16-23  ``src_addr``      input buffer, or its SG list when ``src_sg_count`` is not 0
24-31  ``dst_addr``      output buffer, or its SG list when ``dst_sg_count`` is not 0
32-35  ``dst_len``       output capacity in bytes, at least 1
36     ``src_sg_count``  0 for a flat buffer, else 1 to 16 SG entries
37     ``dst_sg_count``  0 for a flat buffer, else 1 to 16 SG entries
38-39  —                 must be 0
40-55  ``iv``            CBC IV, used when the SA is CBC and ``IV_DRBG`` is clear
56-63  —                 must be 0
=====  ================  ==========================================================

SA body: bytes 8-11 ``sa_index``, bytes 12-15 must be 0, bytes 16-23 ``record_addr``
(any alignment), bytes 24-63 must be 0.

PK body: byte 8 ``operation`` (bits 7:6 the opcode's class), byte 9 ``curve``, bytes 10-11 ``size_bits``,
bytes 12-15 must be 0, bytes 16-23 ``key_addr``, bytes 24-31 ``src_addr``, bytes 32-39 ``dst_addr``,
bytes 40-63 must be 0.

DRBG body: bytes 8-11 ``byte_count`` (1 to 65,536), bytes 12-15 must be 0, bytes 16-23
``dst_addr`` (any alignment), bytes 24-63 must be 0.

SG entries are 16 bytes: bytes 0-7 address, bytes 8-11 length, bytes 12-15 must be 0.
The list itself must be 16-byte aligned. Entries are used in order and may start and
end at any byte. Entries of length 0 are skipped. If the list is misaligned or its
entries hold fewer bytes than the transfer needs, the job completes with bus error.
An outbound job whose source list is misaligned fails on its header read, before it
takes a sequence number. One whose source list covers the leading bytes but not
``src_len`` fails on its payload read, after it has taken one.

A descriptor is malformed, and completes at once with malformed descriptor without
touching anything else, when any of these holds: an unknown opcode, a reserved bit or
byte not 0, ``sa_index`` of 65,536 or more, ``src_len`` 0 or above 65,535, ``dst_len``
0, an SG count above 16, a ``byte_count`` of 0 or above 65,536, a PK ``operation`` whose
bits 7:6 are not the opcode's class (0 for ``pk_rsa``, 1 for ``pk_ecdsa``, 2 for ``pk_ecdh``). In a build without the PKA (``CONFIG`` bit 0 clear) the opcodes ``pk_rsa``,
``pk_ecdsa`` and ``pk_ecdh`` also complete with malformed descriptor, without touching
memory.

Completion record
-----------------

=====  ==============  =================================================================
Bytes  Field           Meaning
=====  ==============  =================================================================
0-3    ``cookie``      from the descriptor
4-5    ``desc_index``  ring index of the descriptor
6      ``status``      status code
7      ``flags``       bit 0 phase, bit 1 soft lifetime reached, other bits 0
8-11   ``out_len``     bytes written to the output buffer (0 on failure)
12-15  ``info``        ESP: low 32 bits of the packet's sequence number; otherwise 0
=====  ==============  =================================================================

Status codes
~~~~~~~~~~~~

====  ==========================  =====================================================
Code  Status                      Raised by
====  ==========================  =====================================================
0     success
1     ICV mismatch                inbound tag or ICV compare; inbound commit when the
                                  inferred high word changed
2     replay reject               inbound replay check
3     bad padding                 inbound trailer: a pad byte is not its position (1, 2,
                                  3, …) or the pad length exceeds the payload
4     sequence exhausted          outbound: the next number would pass 2^32 − 1 (ESN
                                  off) or 2^64 − 1 (ESN on); no number is assigned
5     lifetime expired            a hard byte or packet limit would be passed
6     key unwrap failure          ``sa_add`` key wrap integrity check, a fill whose
                                  sealed blob fails its check, a private PK key
                                  record's wrap check, or no device key loaded
7     bus error                   SLVERR or DECERR on any read or write of the job or
                                  on the fill read of its SA, or an SG list shorter
                                  than the transfer
8     malformed descriptor        descriptor validation, a packet that cannot be
                                  parsed, an output larger than ``dst_len``, a staged
                                  SA record with an unsupported or invalid field
9     timeout                     the DMA watchdog answered one of the job's read
                                  or write bursts (see DMA watchdog), or the job's
                                  engine passed its limit (see Engine watchdogs)
10    uncorrectable memory error  double-bit error in the SA entry (state, parameters
                                  or replay window, read at dispatch, or the key read
                                  for the lane) or in the job slot, or a poisoned SA
11    fault-check failure         PKA result check; a ``drbg`` job, or an outbound
                                  AES-CBC job with ``IV_DRBG``, while the DRBG is
                                  not instantiated or has failed its health test;
                                  a job that takes a random word while the DRBG
                                  has waited past its entropy bound
====  ==========================  =====================================================

A job that fails at dispatch (sequence exhausted, lifetime expired, an output that
would not fit, an SA entry whose state, parameters or replay window fail their SECDED
check) writes nothing and has ``info`` 0. It reads nothing past the packet header that
was read before dispatch, takes no sequence number and counts nothing against the SA.
An SA entry that failed its check is neither used nor updated, and it is invalidated as
for a scrubbed uncorrectable entry.

The keys and the HMAC states are read after dispatch, when the job has already taken its
number and its counts. The table gives what a job does when one of its SA reads fails
its SECDED check.

=====================  =============================  ========================================
Read that fails        Where                          Effect
=====================  =============================  ========================================
state word,            dispatch, before any number    nothing read past the header, nothing
parameters or window   is assigned                    written, no sequence number, no count
                                                      and no window change
cipher key (either     the lane's framer, one job     payload read, nothing written to the
lane's copy)           ahead of the lane              destination, outbound sequence number
                                                      and counts kept, inbound window and
                                                      counts unchanged by the commit
HMAC states            the HMAC stage, before the     as for the cipher key
                       packet's first output beat
=====================  =============================  ========================================

In every case the job completes with uncorrectable memory error and ``out_len`` 0, and the
SA is poisoned, so every later job of the SA fails until ``sa_add`` replaces it. An
outbound job that fails on its key or HMAC states leaves a gap in the SA's numbers, never
a reuse. Its payload runs through the lane as zeros under a zero key, and nothing of it
reaches memory.

Inbound jobs write their output while
the ICV is being checked, so a failed inbound job, or any job with a bus error, can leave
undefined bytes in its output buffer, and its ``out_len`` is 0. An inbound job may also
write the bytes past ``out_len`` up to the ciphertext length (the decrypted trailer).

DRBG jobs
---------

A ``drbg`` job writes ``byte_count`` random bytes to ``dst_addr`` and completes with
``out_len`` equal to ``byte_count`` and ``info`` 0. The DRBG serves its jobs one at a
time in the order the scheduler received them across all rings, and its records keep the
order of their rings like any other job. A ``drbg`` job never waits for an ESP or SA job,
nor they for it.

Each job is generated in requests of up to 64 blocks (1,024 bytes), each one generate
call of SP 800-90A with its own update, and the job's bytes are the generated blocks in
order, cut to ``byte_count``. A job that arrives while the DRBG is not instantiated or has
failed completes with fault-check failure and writes nothing. If the DRBG fails, or is
uninstantiated or zeroized, while a job is writing, the job completes with fault-check
failure and its destination holds the bytes generated before the failure followed by
zeros up to ``byte_count``. Software must not use those bytes. A write error completes
the job with bus error, and its destination is undefined.

SA records
----------

The SA table holds 65,536 records of 512 bytes at ``SA_BASE``. Record ``i`` is at
``SA_BASE + 512 × i``. The table belongs to the block: software changes it only with SA
commands. A staged record for ``sa_add`` has the same layout with a wrapped key blob.

=======  ==================  ==============================================================
Bytes    Field               Meaning
=======  ==================  ==============================================================
0-1      ``flags``           bit 0 valid, bit 1 inbound, bit 2 tunnel, bit 3 ESN, bit 4
                             anti-replay, bit 5 IPv6 outer header
2        ``cipher``          0 NULL, 1 AES-GCM, 2 AES-CBC, 3 AES-CTR, 4 ChaCha20-Poly1305
3        ``auth``            0 none, 1 HMAC-SHA1-96, 2 HMAC-SHA-256-128, 3 HMAC-SHA-384-192,
                             4 HMAC-SHA-512-256
4        ``key_size``        0 AES-128, 1 AES-192, 2 AES-256 (ChaCha20-Poly1305: always 2)
5-7      —                   0
8-11     ``spi``             SPI as an integer (sent big-endian on the wire)
12-15    ``salt``            4 salt bytes of the GCM, CTR or ChaCha nonce, in wire order
16-19    ``sa_index``        the record's own index
20-31    —                   0
32-39    ``soft_bytes``      soft byte limit (0 none)
40-47    ``hard_bytes``      hard byte limit (0 none)
48-55    ``soft_packets``    soft packet limit (0 none)
56-63    ``hard_packets``    hard packet limit (0 none)
64-71    ``seq``             outbound: last sequence number assigned (0 for a new SA);
                             inbound: highest authenticated sequence number (window top)
72-79    ``bytes``           bytes counted against the lifetime
80-87    ``packets``         packets counted against the lifetime
88-91    ``state_flags``     bit 0 open, bit 1 poisoned, bit 2 soft limit reached
92-95    ``state_index``     copy of the record's index
96-223   ``window``          1,024-bit replay window, bit ``k`` in byte 96 + k/8, bit k mod 8
224-287  ``template``        outer header template in wire order: IPv4 (20 bytes) or IPv6
                             (40 bytes), rest 0
288-289  ``blob_length``     key blob length in bytes
290-291  ``blob_format``     1 wrapped (staged records only), 2 sealed (table records only)
292-295  —                   0
296-511  ``blob``            key blob
=======  ==================  ==============================================================

Bytes 64-223 are the state. The block writes them back to the table when a dirty entry
is evicted and on ``sa_flush``. Before an SA's cached state may first change after a
fill, the block writes bytes 64-95 with ``open`` set and waits for the write to be
acknowledged. The write-back of an evicted entry clears ``open``. Open marks use AXI ID 11
and write-backs ID 2, so the block keeps their order itself: a mark is written only after
every earlier write-back of its SA has been acknowledged, and a write-back of the SA only
after its mark has been acknowledged. ``sa_flush`` writes
the state back with ``open`` still set, because the entry stays cached and may change
again. A fill that finds ``open`` or ``poisoned`` set poisons the SA. A mark that fails
poisons the SA, and the job whose fill sent it completes with uncorrectable memory error.

Key material begins with a 32-byte AES field: the AES key left-aligned (16, 24 or 32
bytes by ``key_size``) and zero padding, all zero for NULL encryption, or the 32-byte
ChaCha20 key for ChaCha20-Poly1305. For an HMAC SA the
staged key material goes on with the HMAC key, whose length RFC 2404 and RFC 4868 fix at
the digest size (20, 32, 48 or 64 bytes). The staged record carries the key material
wrapped with AES Key Wrap with Padding (RFC 5649) under the device key as an AES-256 key,
with ``blob_format`` 1.

``sa_add`` unwraps it. For an HMAC SA it then computes the HMAC inner and outer states,
the chaining values after one compression of the key, padded with zeros to the block size
and XORed with 0x36 bytes (inner) or 0x5C bytes (outer). The states replace the key,
which is never stored. They are kept in digest byte order, each in a 32-byte field
(SHA-1's 20 bytes and zeros, or SHA-256's 32 bytes) or a 64-byte field (the eight 64-bit
words of SHA-384 or SHA-512, so SHA-384 keeps all eight). The sealed key material is the
AES field, the inner state field and the outer state field, in that order, or the AES
field alone for AES-GCM and ChaCha20-Poly1305.

The table record holds the key material sealed by AES-SIV (RFC 5297) under the table key,
with one associated-data string, the record's index as 4 bytes little-endian: ``blob`` is
the 16-byte synthetic IV followed by the ciphertext, with ``blob_format`` 2.

======================================  ========  ================  =================
``cipher`` and ``auth``                 key size  staged material,  sealed material,
                                                  wrapped blob      sealed blob
======================================  ========  ================  =================
AES-GCM, none                           0 to 2    32, 40            32, 48
ChaCha20-Poly1305, none                 2         32, 40            32, 48
AES-CBC or AES-CTR, HMAC-SHA1-96        0 to 2    52, 64            96, 112
AES-CBC or AES-CTR, HMAC-SHA-256-128    0 to 2    64, 72            96, 112
AES-CBC or AES-CTR, HMAC-SHA-384-192    0 to 2    80, 88            160, 176
AES-CBC or AES-CTR, HMAC-SHA-512-256    0 to 2    96, 104           160, 176
NULL, any of the four HMACs             0         as for AES-CBC    as for AES-CBC
======================================  ========  ================  =================

All lengths are in bytes, and the blob lengths are the ``blob_length`` values. For example,
an AES-128-CBC SA with HMAC-SHA-256-128 stages 64 bytes (16 key bytes, 16 zeros and the
32-byte HMAC key), wrapped to 72, and its table record holds a 112-byte sealed blob. The
table key is 64 bytes, the AES-256 encryption
under the device key of the four 16-byte blocks whose values as big-endian integers are
1, 2, 3 and 4, concatenated in that order. The first 32 bytes are the S2V (CMAC) key and
the last 32 the CTR key, as the AES-SIV definition orders them.

``sa_add`` copies bytes 0-287 of the staged record to the table, with ``state_index``
set to the index, ``state_flags`` cleared and the new blob. Its write ends with byte 343
for AES-GCM and ChaCha20-Poly1305 and with byte 471 for an HMAC SA, and the bytes between
the end of the sealed blob and the end of the write are zero. ``sa_delete`` clears
``flags.valid`` in the table record and drops the cached entry. ``sa_delete`` leaves a
poisoned SA poisoned until ``sa_add``. ``sa_flush`` writes back the SA's state if it is
dirty (or every dirty SA with ``FLUSH_ALL``). A job whose SA record is not valid
completes with malformed descriptor.

A staged record is rejected with malformed descriptor when ``flags.valid`` is clear,
``blob_format`` is not 1, its ``cipher`` and ``auth`` pair is not in the table above, its
key size is not one the table allows, or ``blob_length`` is not the pair's wrapped length.
AES-CBC, AES-CTR or NULL without an HMAC, and AES-GCM or ChaCha20-Poly1305 with one, are
therefore malformed. It fails with key unwrap failure when the unwrap integrity check
fails, the unwrapped length differs from the staged material's (the length indicator
must equal it, and the padding bytes behind the 52 bytes of an HMAC-SHA1-96 SA must be
zero), or no device key is loaded. A refused ``sa_add``, or one that fails before its
table write, writes nothing to the table. One whose table write gets SLVERR or DECERR
completes with bus error and may leave the record partly written. The build with ``CHACHA_EN=0`` (``CONFIG`` bit 1 clear) has no ChaCha20-Poly1305
lane and refuses ChaCha20-Poly1305 records with malformed descriptor, so its jobs on
such an SA find no valid record. A fill applies the same check to the table record.

RSA jobs
--------

A ``pk_rsa`` descriptor names its operation in byte 8: 0 is the public operation (verify
or encrypt, c^e mod n) and 1 the private operation by CRT (sign or decrypt, c^d mod n),
which always checks its result by raising it to e. ``size_bits`` is the modulus size, a
multiple of 128 from 1,024 to 4,096, and ``curve`` must be 0. The input at ``src_addr``
and the result at ``dst_addr`` are big-endian byte strings of ``size_bits``/8 bytes, as in
PKCS #1, so padding is the caller's. The key record at ``key_addr`` is a sequence of
little-endian 64-bit words, each value least significant word first, with
h = ``size_bits``/128, R = 2^(64(h+1)) and R_f = 2^(64(2h+1)):

===========  ================================================================================
Operation    Key record
===========  ================================================================================
public       n (2h words), e (1), R_f² mod n (2h), -n^-1 mod 2^64 (1): 4h + 2 words in the
             clear
private      p, q, dp, dq, qInv = q^-1 mod p (h words each), n (2h), e (1), R² mod p,
             R² mod q (h each), R_f² mod n (2h), -p^-1, -q^-1, -n^-1 mod 2^64 (1 each):
             11h + 4 words, wrapped with AES Key Wrap with Padding (RFC 5649) under the
             device key as an AES-256 key (11h + 5 words)
===========  ================================================================================

p and q must both be exactly ``size_bits``/2 bits long. The block does not check this, and
a key that breaks it gives an unspecified result or fault-check failure, but the job still
completes once. ``key_addr``, ``src_addr`` and ``dst_addr`` may have any byte alignment.
The job completes with:

==========================  ==========================================================
Status                      When
==========================  ==========================================================
success                     the result is written, ``out_len`` is ``size_bits``/8
malformed descriptor        another operation, size or curve, or an input not below n
bus error                   a read of the key record or the input, or the result write
key unwrap failure          the key record's wrap integrity check fails, or no device key
                            is loaded (private operation only)
fault-check failure         the private result raised to e does not give the input
==========================  ==========================================================

When several apply, the first in this order is reported: a descriptor rule, a bus error,
key unwrap failure, then the input check and the result check. Only a successful job
writes ``dst_addr``. The PKA's operand memory is cleared before every job completes.

For example, an RSA-2048 private job (h = 16) reads 1,448 bytes of wrapped key record and
256 bytes of input, and writes 256 bytes of result. The PKA runs one job at a time, in the
order in which the block fetched the ``pk_*`` descriptors of all rings. A long job
therefore delays the PKA jobs behind it on any ring, but never a job of another opcode.
A build without the PKA refuses all three opcodes at descriptor validation.

ECC jobs
--------

``pk_ecdsa`` and ``pk_ecdh`` work on the NIST curves P-256 and P-384 of FIPS 186-5. Byte 9
``curve`` names the curve, and ``size_bits`` must match it. Below, h is the curve size in
64-bit words and L = 8h its size in bytes, n is the group order, p the field prime and G
the base point.

=====  =====  =============  ===  ===
curve  Curve  ``size_bits``  h    L
=====  =====  =============  ===  ===
1      P-256  256            4    32
2      P-384  384            6    48
=====  =====  =============  ===  ===

The operation byte carries its opcode's class in bits 7:6 (0 for ``pk_rsa``, 1 for
``pk_ecdsa``, 2 for ``pk_ecdh``). Descriptor validation completes a PK descriptor whose
operation byte belongs to another opcode's class with malformed descriptor.

=============  ======  ==============  ===========  ===================  ==================
Opcode         Byte 8  Operation       Key record   Input (bytes)        Output (``out_len``)
=============  ======  ==============  ===========  ===================  ==================
``pk_ecdsa``   0x40    sign            private      e (L)                r, s (2L)
``pk_ecdsa``   0x41    verify          public       e, r, s (3L)         none (0)
``pk_ecdh``    0x80    key generation  private      none                 Qx, Qy (2L)
``pk_ecdh``    0x81    shared secret   private      Px, Py (2L)          x of d·P (L)
=============  ======  ==============  ===========  ===================  ==================

Any other operation byte, a curve other than 1 or 2, or a ``size_bits`` that does not
match the curve is malformed descriptor. The input at ``src_addr`` and the result at
``dst_addr`` are L-byte big-endian integers placed one after another in the order of the
table, so a point is its SEC 1 uncompressed encoding without the leading 0x04 byte. Key
generation does not read ``src_addr``, and verify writes nothing. For example, a P-256
sign job reads 40 bytes at ``key_addr`` and 32 at ``src_addr``, and writes r in bytes 0-31
and s in bytes 32-63 of ``dst_addr``.

e is the message hash as an L-byte integer. The caller cuts a longer hash to its
leftmost L bytes and pads a shorter one with leading zero bytes, which gives the e of FIPS
186-5. The block reduces e mod n, so any L-byte value is accepted.

The key record at ``key_addr`` is a sequence of little-endian 64-bit words, each value
least significant word first, as for RSA:

=======  ======================================================================
Record   Layout
=======  ======================================================================
private  d (h words), wrapped with AES Key Wrap with Padding (RFC 5649)
         under the device key: h + 1 words (40 bytes for P-256, 56 for P-384)
public   Qx, Qy (h words each): 2h words in the clear (64 or 96 bytes)
=======  ======================================================================

Sign computes the nonce point k·G and gives r = x(k·G) mod n and s = k^-1 (e + r·d) mod n.
Verify computes u1·G + u2·Q with w = s^-1 mod n, u1 = e·w mod n and u2 = r·w mod n, and
accepts when the point's x mod n equals r. Key generation writes Q = d·G, and the shared
secret is the x coordinate of d·P.

Every job that uses d multiplies by the blinded scalar d + b·n (sign uses k + b·n), with b
the low 64 bits of a random word. A random word's value is its 16 bytes of DRBG output
read big-endian, the first byte most significant. Sign, key generation and shared secret
take random words of 128 bits from the DRBG's random port once the key record and the
input have been read, and a job that has already failed takes none. Word 0 is the
blinding word, and sign takes
(h + 2)/2 more, rounded down (3 for P-256, 4 for P-384). Their values, least
significant word first, form c, whose low 64(h + 1) bits give the nonce k = c mod n.
Verify takes no random word. A job waits for as long as the port has no word. A word
flagged as faulty (the DRBG not instantiated, failed, or past its entropy bound, see DRBG
registers) ends the job with fault-check failure. The cycle count of a job does not depend on d, k or the random words, apart from
stalls on the DMA, the key store and the random port.

==========================  ==============================================================
Status                      When
==========================  ==============================================================
success                     the result is written (verify: the signature is valid), with
                            ``out_len`` as in the operation table
ICV mismatch                verify: r or s is 0 or not below n, u1·G + u2·Q is the point
                            at infinity, or its x mod n differs from r
malformed descriptor        a descriptor rule above, d is 0 or not below n, or an input
                            point (Q of verify, P of shared secret) has a coordinate not
                            below p or is not on the curve
bus error                   a read of the key record or the input, or the result write
key unwrap failure          the wrap integrity check of a private key record fails
fault-check failure         a faulty random word, a computed point (k·G, d·G, d·P or
                            u1·G + u2·Q) not on the curve, the point at infinity as the
                            result of sign, key generation or shared secret, or a nonce k,
                            r or s of a signature equal to 0
==========================  ==============================================================

When several apply, the first in this order is reported: a descriptor rule, a bus error on
a read, key unwrap failure, a faulty random word, the check of d, the check of the input
point, the range of r and s, and then the checks of the computed point. Verify checks the
point at infinity first, then the curve, then x mod n against r. Sign checks k = 0 before
the ladder, and then the curve (which also catches infinity) before r = 0 and s = 0. A bus
error on the result write is reported only for a job that would otherwise succeed. Only a
successful job writes ``dst_addr``, and the operand memory is cleared before every job
completes.

ESP processing
--------------

Outbound (``esp_out``) takes an IP packet (``src``) and writes an ESP packet (``dst``).
In tunnel mode the whole input packet is the ESP payload and the outer header comes from
the template, with total length (IPv4) or payload length (IPv6), protocol or next header
50 and the IPv4 header checksum filled in. In transport mode the input must be IPv4
(options allowed) or IPv6 without extension headers. Its IP header is kept, with the
protocol or next header set to 50, the lengths and the IPv4 checksum updated, and the
rest becomes the ESP payload. The next header field of the trailer is 4 or 41 in tunnel
mode (inner IPv4 or IPv6) and the original protocol in transport mode.

The packet is the header followed by SPI (4 bytes), sequence number (low 32 bits, 4
bytes), IV (8 bytes, the 64-bit sequence number big-endian), the encrypted payload,
padding bytes 1, 2, 3, … so that payload, padding and the two trailer bytes fill a
multiple of 4 bytes, the pad length byte, the next header byte, and the 16-byte ICV.
For AES-GCM (RFC 4106) the nonce is the salt followed by the IV, and the associated data
is SPI and low sequence word (8 bytes) or, with ESN, SPI, high word and low word (12
bytes). ChaCha20-Poly1305 (RFC 7634) uses the same nonce (salt and IV, 12 bytes), the same
associated data and padding, and its 16-byte Poly1305 tag is the ICV. The record's ``out_len`` is the packet length and ``info`` the low sequence word.

An SA with an HMAC changes three things. The IV is 16 bytes
for AES-CBC (the descriptor's ``iv``, or 16 bytes from the DRBG when ``IV_DRBG`` is set),
8 bytes for AES-CTR (the 64-bit sequence number big-endian, with the counter block made
of the salt, the IV and a 32-bit block counter starting at 1, as in RFC 3686) and absent
for NULL. For AES-CBC the padding fills payload, padding and the two trailer bytes to a
multiple of 16 bytes. The ICV is the HMAC over SPI, low sequence word, IV and ciphertext,
with the high word appended after the ciphertext when ESN is on (it is hashed but not
sent, RFC 4303 section 2.2.1), truncated to 12, 16, 24 or 32 bytes. For example, an
outbound AES-256-CBC tunnel packet with HMAC-SHA-256-128 and a 1,400-byte inner packet
has 8 header bytes, a 16-byte IV, 1,408 bytes of ciphertext and a 16-byte ICV behind its
outer header. Inbound HMAC jobs go through the same commit and the same check order as
AES-GCM jobs, so an ICV mismatch leaves the window and the inbound counters unchanged. An
inbound AES-CBC packet whose ciphertext is not a whole number of 16-byte blocks is malformed
descriptor. An outbound AES-CBC job with ``IV_DRBG`` takes the next 16-byte block of the
DRBG's output that no other job or unit has taken, so no two jobs get the same IV. While the
DRBG is not instantiated, has failed its health test, has been zeroized or has waited
past its entropy bound (see DRBG registers), such a job completes with fault-check failure
and writes nothing, but it has taken its sequence number
and counts against its SA like a job that fails on a bus error.

An output larger than ``dst_len``, or of 64 KB or more, is malformed descriptor.
For an inbound job the output is counted with its decrypted trailer: the ciphertext
length, plus the IP header in transport mode.
Each outbound job gets the next sequence number of its SA, in per-SA dispatch order.
Before it does, the lifetimes are checked: a job fails with lifetime expired if its
packet count or byte count (``src_len``) would pass a nonzero hard limit. Inbound jobs
count ``src_len`` (the whole ESP packet with its outer header) and one packet when they
succeed, and are checked against the hard limits again at that point. It fails with
sequence exhausted if the next number would pass the limit. A job that reaches or passes
a nonzero soft limit sets flag bit 1 in its record, and the first such job after the
SA's ``sa_add`` raises the SA interrupt. Jobs failing at dispatch take no number and count
nothing. Each outbound job first reads its packet's leading bytes, and a bus error there
also fails the job before dispatch. A job that fails later (a bus error on its payload
read or its output write) has used its number, which is never given out again.

Inbound (``esp_in``) takes an ESP packet with its outer IP header. The outer IPv4
header may carry options. The block checks the SPI against the SA (a mismatch is
malformed descriptor), decrypts and checks the ICV in
constant time, then the padding. In tunnel mode it writes the inner packet. In transport
mode it writes the IP header, with protocol or next header taken from the trailer and
the lengths and checksum updated, followed by the payload, and the header is written
last. ``out_len`` is the output length and ``info`` the low sequence word. With ESN the
associated data carries the high word inferred as described below.

Inbound anti-replay and ESN
---------------------------

Each SA's inbound packets are judged one at a time in dispatch order, as if processed
sequentially, with the high word of an ESN sequence number inferred as in RFC 4303
Appendix A from the window's top. The window holds 1,024 packets: a number more than
1,023 below the top is a replay, as is a number whose window bit is set.

1. At dispatch the high word is inferred and the packet pre-checked against the committed
   window. A packet rejected there (replay reject, or lifetime expired against the
   committed counters) skips its payload read and its decryption but still passes the
   commit in order.
2. The commit runs per SA in dispatch order. A job waits only for the commit of the
   previous inbound job of its SA. It infers the high word again from the committed
   window and checks, in this order: hard lifetime (lifetime expired), replay with the
   number it inferred (replay reject), agreement of the two inferred high words (ICV
   mismatch), the ICV (ICV mismatch), the padding (bad padding).
3. Success sets the window bit, may advance the top (clearing the bits it skips) and adds
   one packet and ``src_len`` bytes to the counters. No failure changes the window or
   the counters. Jobs failing for bus error or timeout pass the commit without changing
   anything.

The one departure from sequential processing is rule 2's high-word agreement: a genuine
packet more than 2^32 − 1,024 numbers ahead of the committed top when it is dispatched,
and within range by its commit, completes with ICV mismatch, because its ICV was checked
with the other high word. It is dropped, never accepted.

The window is kept in the SA record as the top (``seq``) and the 1,024-bit ``window``
field, in which the bit of number n is bit n mod 1,024. Only the bits of accepted numbers
from top − 1,023 to top are set. A new SA has top 0 and no bit set.

Without ESN the low word is the whole number. A number more than 1,023 below the top is
a replay, and a number above the top is new. With ESN, RFC 4303 Appendix A places the
number in the range from top − 1,023 to top + 2^32 − 1,024, so every low word has
exactly one place and no number is ever too old. The block settles the edges of the
number space as follows:

* Number 0 is an ordinary number. On a new SA it is accepted once and then replayed.
* A low word that the inference places above 2^64 − 1 (only possible once the top's high
  word is 2^32 − 1) is a replay reject, because the number space is used up.
* A low word that the inference places below 0 (the top below 1,023 and the low word
  within 1,023 below it, modulo 2^32) gets high word 2^32 − 1. Its bit is never set, so it
  is not a replay, and its ICV is checked with that high word, so a genuine packet fails
  with ICV mismatch.

When the ``anti-replay`` flag of an inbound SA is clear, no job gets replay reject. The
top and the window still move on success, because the ESN inference needs them, so a copy
of a packet is accepted again.

An inbound job that fails at dispatch with malformed descriptor or bus error (on its
header read) never enters the commit and has ``info`` 0. The SPI check and the AES-CBC
whole-block check are made at dispatch. Every other inbound job, pre-rejected or not,
passes the commit, and its record carries the low sequence word in ``info`` whatever its
status. For example, with a hard packet limit of 10 and 9 packets counted, packets 20,
21 and 20 again dispatched together complete with success, lifetime expired and
lifetime expired, and the top becomes 20.

Jobs of different engine classes never wait for each other. AES-GCM jobs never wait
behind ChaCha20-Poly1305 jobs or the reverse, and neither waits behind CBC, CTR or NULL
jobs with HMAC, whose hashes are interleaved per packet. Jobs of one class share that class's lanes, and the
order between classes is free.

Ordering
--------

* Records of one ring are written in descriptor order, exactly once each, whatever
  order the engines finish in. A job never waits for a later job.
* A record is written only after every write of its job is acknowledged, and its status
  includes any write error.
* Jobs of one SA from one ring dispatch in descriptor order. Between rings that share
  an SA the order is free: each ring's jobs get increasing sequence numbers, the
  numbers are unique, but which ring gets which is timing dependent.
* An SA command is a barrier for its SA in the scheduler's lookup order (the order in
  which descriptors arrive from fetch, across all rings). Jobs of that SA ahead of it
  use the old entry and jobs behind it the new one. Jobs of other SAs are not held.
* A ring reset with jobs in flight completes every fetched job exactly once before the
  reset is reported done.
* Zeroize waits for jobs that hold an SA entry to finish, writes back dirty state with
  ``open`` cleared, as for an eviction, then clears the cached keys, the device key and
  the table key and invalidates the cache.
  It also clears the DRBG's working state at once, as an uninstantiate does.
  Jobs and SA commands that had reached the SA lookup when the zeroize was written are
  served first, with the old keys, and new lookups wait until the zeroize ends.
  Jobs looked up after the zeroize started miss and complete with key unwrap failure
  until the device key is loaded again. A private ``pk_rsa`` job whose key record is
  being unwrapped when the zeroize clears the device key, or when a new device key is
  loaded, completes with key unwrap failure.
* The ESP engine starts the jobs of its HMAC class (NULL, AES-CTR and AES-CBC, both
  directions, every ring) in order, and an outbound AES-CBC job with ``IV_DRBG`` starts
  only with a random word. A job of that class can therefore wait behind an ``IV_DRBG``
  job for as long as the DRBG takes to give a good word or a fault word. That is at most
  the DRBG's entropy bound (4,095 cycles) after its reseed stops receiving samples, plus
  the time a working reseed takes.
* An outbound AES-CBC job with ``IV_DRBG`` takes its DRBG block when the ESP engine starts
  its payload, which is some time after the job was fetched. For such a job in flight while
  the DRBG is instantiated, fails its health test, is zeroized or is uninstantiated, the
  outcome is free: fault-check failure, or success with a fresh block of the DRBG output.
* SA fills, ``sa_add`` and the unwrap of a private PK key record share one AES core and
  take turns one AES block at a time. All of them make progress, and the order in which
  they finish is free.
* The host SA table and the completion queues are written only by the block. Software
  writes ``TAIL`` and ``CQ_HEAD`` and reads everything else.
