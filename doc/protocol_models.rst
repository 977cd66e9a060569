Protocol models
===============

Two parts of the block decide ordering and replay for many requests at once, and we
model-checked their protocols on their own. Both models are written in Murphi and
checked with Rumur, which generates a C verifier that explores every reachable state.
``make model`` runs them with ``dv/murphi/run build/murphi``. The script generates each
verifier, compiles it with ``cc -O2 -mcx16`` and fails unless the verifier finishes with
no error. The models are small on purpose: they use the smallest sizes at which requests
collide, and every field of a free entry is undefined so that idle entries do not
multiply the states.

The job flow model (``dv/murphi/ring_commit.m``) follows jobs at message level from
descriptor fetch to the completion record. The replay model
(``dv/murphi/replay_pipeline.m``) follows the inbound commit pipeline cycle by cycle and
compares every result with a sequential judge.

Results
-------

Both runs were measured with ``dv/murphi/run build/murphi`` on an 8-core machine that
other jobs were using at the same time (load average about 15), so the times vary from
run to run. Under heavier load we saw 79 seconds for ring_commit and 119 seconds for
replay_pipeline.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ring_commit
     - 2,468,178
     - 14,105,478
     - 53 s
     - no error
   * - replay_pipeline
     - 9,732,412
     - 13,052,083
     - 49 s
     - no error

Job flow model
--------------

Two rings share three job slots. Slot 0 belongs to ring 0, slot 1 to ring 1, and slot 2
is shared. Ring 0 has a one-entry completion queue, so its reservation limits its
fetch, and ring 1 has two entries, so it can keep two jobs in flight for the reorder.
The host posts two descriptors per ring over the whole run. Every descriptor is either
outbound or inbound on one of two SAs. The host can also issue ``ring_start``,
``ring_stop`` and ``ring_reset`` at any time and reads records from the completion
queues whenever it likes, or never.

A ring can fetch when it is started, has a descriptor pending, can reserve a
completion-queue entry and has a free slot that it may use (its own or the shared one).
The fetch response says whether the job is outbound or inbound and on which SA. Jobs of
one ring dispatch in descriptor order. At dispatch an inbound job is linked to the last
uncommitted inbound job of its SA, whichever ring that job came from. Engines finish in
any order, with success or bus error. An inbound job then waits for its predecessor's
commit and for nothing else, and a bus-error job passes the commit like any other. The
ring's reorder stage retires the oldest done job, the completion write goes to memory,
and the memory acknowledges it with OKAY or with an error. The slot is freed at the
acknowledgement. The first failed completion write halts the ring. The completion-queue
tail then stays where it was and later acknowledgements deliver nothing.

Every unit talks through a one-entry channel (fetch response, engine done, commit,
completion write, completion acknowledgement), and a message that reaches a slot in the
wrong state stops the run with an error. The model checks these properties:

* records reach the host in descriptor order (checked at every acknowledgement that
  advances the tail),
* every fetched descriptor is either acknowledged or holds exactly one slot, and no two
  slots hold the same descriptor of a ring,
* the completion-queue reservation of a ring equals its number of jobs, and reserved
  plus unread entries never exceed the queue size,
* a ring's own slot is never held by a job of the other ring,
* a job waits only on an older uncommitted inbound job of its own SA, and commits never
  overtake an older job of their SA,
* a halted ring keeps exactly the index of its first undelivered record,
* no message for a ring's job arrives after the ring's reset is done, because the reset
  frees every slot of the ring and a late message then finds a free slot,
* some step other than a host command is enabled unless every remaining job belongs to a
  halted ring and waits for its reset, and the Rumur deadlock check (a state with no
  successor other than itself) finds nothing.

The model leaves these parts of the job flow out:

* one descriptor per fetch instead of bursts of up to four, and one record per
  completion write instead of four,
* the in-flight limit, the weighted round-robin (any eligible ring may fetch) and
  interrupts,
* SA lookup, misses, SA commands and the window contents, which the replay model covers,
* statuses other than success and bus error, and timeouts,
* more than one job in flight on ring 0, and more than two descriptors per ring. An
  earlier version with three per ring and two-entry queues on both rings (which
  also kept a reset epoch in every job) had explored 31 million states after five
  minutes without finishing, so it was cut to two.
* Rumur's liveness check (from every state, a state with all slots free is reachable).
  We tried it on six million states, and its second pass proved about ten thousand
  states a second, far past the five-minute limit. The progress invariant above stands
  in for it.

Replay model
------------

The window has 4 bits. Sequence numbers are 4 bits wide, split into a 3-bit low word
carried in the packet and a 1-bit high word inferred as in RFC 4303 Appendix A, so the
low word rolls over inside the window. The inference places a number in
[top - 3, top + 4].

Dispatch infers the high word against the committed window and pre-checks the replay
window and the hard packet limit. A pre-rejected job skips the crypto. The crypto of the
other jobs finishes in any order and computes the ICV with the high word from dispatch,
so the ICV is good only for a genuine packet whose number was inferred correctly.

The commit takes each SA's jobs in dispatch order. The arbiter picks any SA whose oldest
job has its crypto result. Stage one reads the SA's window from the table RAM, which
returns the old word when it is written in the same cycle. Stage two infers the high
word again, judges the packet and writes the window back. When the job in stage one
belongs to the same SA as the one in stage two, it takes stage two's result instead of
the RAM word (the forwarding path). A success clears the bits of the numbers that the
new top skips with a range mask, sets the packet's bit and adds one to the packet count.

A sequential judge runs beside the pipeline with its own window, kept as a shift
register. At every commit the model checks that:

* the status equals the sequential judgment,
* a success is only given to a genuine packet at its true number,
* a failed packet leaves the window unchanged, and the top never moves back,
* the committed window equals the sequential one, bit for bit,
* a pre-rejected packet is never one that the sequential judge accepts.

SA 0 takes any two packets: forged (any low word), genuine (any number from 1 to 15),
or genuine with bad padding. It starts from any committed window with its top at 0, 3
or 6, any history below the top, and a packet count of 0 or 1 against a hard limit of 2.
SA 1 starts empty and takes one genuine packet, which is enough to check that the
forwarding path compares the SA. Each SA holds at most two jobs between dispatch and
commit.

The model leaves these parts out:

* more than two packets on SA 0. With three, the run had explored 10 million states
  after 100 seconds and was still growing.
* byte lifetimes and soft limits, and statuses raised outside the commit (bus error,
  timeout),
* high words beyond 1. A number inferred below zero (high word minus one at high word 0)
  is never in the window, so it reaches the ICV check and fails there.

Seeded faults
-------------

To make sure the checks can fail, we ran each model again with one fault put in by
hand. Every fault was caught.

.. list-table::
   :header-rows: 1

   * - Model
     - Fault
     - Caught by
     - States explored
   * - ring_commit
     - a commit does not wait for its predecessor
     - commit overtakes an older job of its SA
     - 6,525
   * - ring_commit
     - the reorder retires any done job
     - record delivered out of order
     - 97,750
   * - ring_commit
     - fetch reserves no completion-queue entry
     - completion queue never overfills
     - 534
   * - ring_commit
     - a ring may take the other ring's slot
     - owned slot used only by its ring
     - 35
   * - replay_pipeline
     - no forwarding (stage two uses the RAM word)
     - committed window differs from the sequential window
     - 8,739,381
   * - replay_pipeline
     - forwarding without the SA compare
     - committed window differs from the sequential window
     - 8,665,808
   * - replay_pipeline
     - no range-mask clear when the top advances
     - committed window differs from the sequential window
     - 6,450,138

Findings
--------

Each finding below is a counterexample that Rumur printed, followed by the decision that
went into the model and that the specification must state. Undoing a decision in the
model brings its counterexample back. With the final model sizes the four were found
after 357,783, 122,631, 8,413,170 and 8,655,116 states.

**Reset of a halted ring frees a job that has not committed.** The plan lets the reset
of a halted ring wait only for the data writes of its jobs. Ring 1 fetched descriptor 0
(outbound) and descriptor 1 (inbound on SA 0). Both engines finished. The completion
write of descriptor 0 failed, the ring halted, and a ``ring_reset`` that was already
pending completed while descriptor 1 still waited for its commit. Its slot was freed
while it was still the SA's last inbound job, so the next inbound job of SA 0 would have
waited on a free slot, or on a later job once the slot was reused. Decision: the reset
of a halted ring also waits until each of its inbound jobs has passed the commit. The
commit waits only on older jobs of the SA, so this wait is bounded.

**Reset of a halted ring finishes with a completion write in flight.** Ring 1 fetched
two outbound descriptors. The completion write of descriptor 0 was sent, and the write
of descriptor 1 followed before the first was acknowledged. The first acknowledgement
carried an error, the ring halted and its reset completed. The write of descriptor 1
then reached memory after the reset was reported done. Decision: the reset of a halted
ring also waits for the responses of completion writes already issued. It issues no new
ones, and a write acknowledged after the halt delivers nothing because the tail no
longer moves.

**The high word differs between dispatch and commit.** The SA's top was 3 with number 2
received. Packet 4 and a genuine packet 8 (low word 0) were dispatched together.
Dispatch inferred 0 for the second packet, and its ICV was computed with that high word.
Packet 4 committed and moved the top to 4, and the commit then inferred 8. The plan gives
ICV mismatch, while sequential processing accepts packet 8. The ICV computed with the
other high word is the only one we have, so the commit cannot do better without running
the crypto again. This happens only for a genuine packet that lies outside the inference
range at dispatch, which with 32-bit low words and a 1,024-packet window means more than
2^32 - 1,024 numbers ahead of the committed top. Decision: we keep ICV mismatch and the
specification states the exception. The packet is dropped, never accepted, so no replay
or forgery passes. The sequential judge of the model applies the same exception.

**The high-word check hides the lifetime and replay statuses.** The plan checks the high
word first and then hard lifetime, replay, ICV and padding. The SA's top was 3 with one
of two allowed packets counted. Packet 4 and a forged packet with low word 0 were
dispatched together. Packet 4 committed, which reached the hard limit and moved the top
to 4. At the forged packet's commit the high word differed, so the plan gives ICV
mismatch where sequential processing gives lifetime expired. With the hard limit out of
reach, the plan's order gave no difference in this model, because with two packets the
number inferred at commit always lies above the top and cannot be a replay. Decision:
the commit checks hard lifetime, then replay with the number it inferred itself, then
the agreement of the two high words (ICV mismatch), then the ICV and the padding.

Cases for the testbench
-----------------------

Each finding becomes a top-level test. Inbound SAs below use ESN with a 1,024-packet
window and start fresh (top 0), and the memory model's error injection names the write
that fails.

1. Halted ring with an uncommitted inbound job. Ring 0 submits an ``esp_in`` on SA S
   with a 1,400-byte packet. Ring 1 then submits an ``esp_out`` (descriptor 0) and an
   ``esp_in`` on SA S with a 64-byte packet (descriptor 1), so that descriptor 1 waits
   for ring 0's commit. The memory model returns DECERR for ring 1's first
   completion-queue write, and ``ring_reset`` is written to ring 1 as soon as the halted
   bit of its ``STATUS`` reads 1. Expected: ring 0's record is delivered, ring 1's
   ``ERROR`` holds index 0, ``STATUS.RESET_BUSY`` clears only after descriptor 1 has
   passed the commit (with a genuine packet, a second copy sent on ring 0 afterwards
   gets replay reject), and a further ``esp_in`` on SA S from ring 0 completes. After
   ``ring_start``, ring 1 runs normal traffic.
2. Halted ring with a completion write in flight. Ring 1 submits two ``esp_out`` jobs
   with a gap, so that their records leave in two separate completion writes. The
   memory model answers the first with SLVERR and holds that response for 200 cycles,
   long enough for the second write to be issued, and ``ring_reset`` is written to
   ring 1 while the response is held. Expected: ``CQ_TAIL`` stays
   at 0, ``ERROR`` holds index 0, ``STATUS.RESET_BUSY`` clears only after both write
   responses have returned, and no write reaches ring 1's completion queue after it
   clears.
3. High word changes between dispatch and commit. One ring submits, in one doorbell, an
   ``esp_in`` with sequence number 1 (1,400 bytes) and a genuine ``esp_in`` whose full
   sequence number is 0x0000_0000_FFFF_FC01 (64 bytes). Expected: the first succeeds,
   the second completes with ICV mismatch and the window top stays 1. Sent again after
   both records are in, the second packet succeeds and the top becomes 0xFFFF_FC01.
4. Lifetime reached while the high word changes. The SA has a hard packet limit of 2.
   Sequence number 1 is sent alone and completes. Then one doorbell submits sequence
   number 2 (1,400 bytes) and a packet with low word 0xFFFF_FC02 (64 bytes, genuine or
   not). Expected:
   number 2 succeeds and the other packet completes with lifetime expired. The plan's
   order would give ICV mismatch.
