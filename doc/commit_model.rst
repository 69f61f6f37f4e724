Commit protocol model
=====================

A commit becomes visible in a lane as a wave: ``W`` consecutive slots at the
head of the pipeline, one per in-place write, with write ``k`` landing on its
RAM in exactly the cycle in which a key in slot ``k`` would have read that RAM.
Before the wave is loaded the table memory waits until every earlier operation
of the lane has been performed, and the lane epoch moves on with the last wave
slot. These rules are easy to get wrong by one cycle or one register, so we
check them with two small Murphi models in ``model/``. ``make model`` runs both
with Rumur, outside CI.

Cycle model
-----------

``model/commit.m`` steps the whole block by one clock cycle per rule. In each
cycle a key may arrive at either lane, and the update engine may push one
operation into both lanes' operation queues. Each lane holds its slip FIFO (as
the set of waiting keys' ages), the slot pipeline up to the last table-reading
stage, the operation queue, one pending-operation register per RAM, the wave
buffer, the lane epoch and two RAMs. Nothing stalls or bypasses except what
the design states: the head-of-line dispatcher, the barrier, the admission
rule and the hold described under decisions below.

RAM 0 is read at stage 1 and holds an in-place pointer word and a spare word.
RAM 1 is read at stage 2 and holds two blocks, and the pointer selects one of
them. This is the smallest form of an LPM parent node and its child block. The
software side writes the free block in shadow and then commits one of four
shapes.

.. list-table:: Commit shapes
   :header-rows: 1
   :widths: 20 30 50

   * - Shape
     - Writes, in stage order
     - Effect
   * - Flip
     - pointer
     - Keys move to the block written in this batch
   * - Patch
     - live block
     - The live block is rewritten in place
   * - Flip and patch
     - pointer, new block
     - Both, in one wave of two slots
   * - Patch twice
     - live block, live block
     - Two wave writes to one RAM in consecutive slots

The software side also keeps the table contents of every epoch, which serve
as the reference for every key read, and it writes a block that a commit has
unlinked only after reading that commit's completion record.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 40 20 20 20

   * - Parameter
     - Cycle model
     - Message model
     - Design
   * - Lanes
     - 2
     - 2
     - 2
   * - RAMs per lane
     - 2, at stages 1 and 2
     - 2, untimed
     - every lookup RAM
   * - Slack ``B``
     - 3
     - not modelled
     - 16
   * - Slip FIFO entries
     - ``B + 1``
     - not modelled
     - 32
   * - Operation queue per lane
     - 2
     - 2
     - 128
   * - Writes per commit
     - 1 or 2
     - 1 or 2, none when aborted
     - 0 to 16
   * - Commits per run
     - 2
     - 3, then the run starts over
     - unbounded
   * - Shadow writes per batch
     - at most one per RAM
     - at most one
     - unbounded
   * - Completion FIFO
     - not modelled
     - 2
     - 16

The cycle model checks the following properties in every reachable state.

.. list-table:: Checks of the cycle model
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Data
     - A key reads, at each RAM, exactly the contents of the epoch stamped on
       it, compared with the reference contents of that epoch.
   * - Wave timing
     - Write ``k`` aimed at a RAM read at stage ``S`` is performed in cycle
       ``t + k + S``, while wave slot ``k`` is at that stage, and in no other
       cycle.
   * - Free cycles
     - No RAM performs an operation in a cycle in which a key reads it.
   * - Order and count
     - Every operation is performed once in each lane, in push order per RAM.
       Each operation carries a sequence number per RAM for this.
   * - Epochs
     - Waves take epochs in order, each wave moves the lane epoch on by exactly
       one, and no key of an older epoch leaves the last stage after its wave.
   * - Slack
     - No key waits more than ``B`` cycles in the slip FIFO, so ``B + 1``
       entries never overflow.
   * - Completion
     - A record is pushed only for a commit in flight, after both lanes have
       passed its wave, and when no key of an older epoch is left in either
       pipeline.
   * - Progress
     - Once keys and operations stop, every operation is performed and every
       commit completed within 13 cycles at these sizes. Because a quiet
       cycle is always possible, no state can deadlock.

Message model
-------------

``model/commit_msg.m`` has no clock. The update engine, each lane's
dispatcher, wave buffer and lane controller, the table memory and software
exchange messages, each delivered after any delay, and a state that receives a
message it does not expect raises an error.

.. list-table:: Messages
   :header-rows: 1
   :widths: 25 30 45

   * - Message
     - From, to
     - Error when
   * - Shadow or wave write
     - update engine, lane operation queue
     - A wave write reaches the wave buffer with no commit loading, or out of
       index order
   * - Wave load
     - dispatcher, wave buffer
     - The buffer still holds a wave
   * - Wave ready
     - wave buffer, lane controller
     - The controller already holds a wave, or the last ready is unread
   * - Wave slot
     - lane controller, table memory
     - The wave buffer is empty, or its next write belongs to another slot
   * - Key
     - lane controller, table memory
     - A RAM word differs from the key's epoch
   * - Wave passed
     - table memory, update engine
     - The epoch is not the next one in flight for that lane, or the channel
       is full
   * - Completion record
     - update engine, software
     - The epoch is not the next commit in flight, the outcome is wrong, a key
       of an older epoch is still in a lane, or the FIFO is full

Keys and wave slots reach the table memory through one ordered channel, as
they do in the pipeline, and a key reads both RAM words on arrival. One key
per lane and epoch is enough to see each epoch's contents. The lanes form a
scalarset, so Rumur folds states that differ only by a swap of lanes. After
the last completion record is read the model starts over, so any state without
a successor is a deadlock. The model also checks the operation order and count
as the cycle model does.

Results
-------

Both models report no error. Times are wall-clock on a shared development
machine.

.. list-table:: Runs
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Model
     - States
     - Rules fired
     - 8 threads
     - 2 threads
     - Memory
   * - ``commit``
     - 1,371,908
     - 9,108,448
     - 36 to 60 s
     - 62 s
     - 90 MB
   * - ``commit_msg``
     - 5,330,780
     - 24,553,034
     - 41 to 44 s
     - 48 s
     - 370 MB

To be sure that no check passes by construction, we broke each one on
purpose in a copy of the model and saw it fail. Examples are a wave write one
cycle early or late, a completion after one lane, a key stamped with the
newest epoch, an ordinary operation in a key's read cycle, an admission rule
one cycle too generous, a lost operation and a missing completion FIFO credit.

Decisions
---------

The protocol as first stated left these points open, and we settled them as
follows. Each of them belongs in the specification.

#. A commit's first write is loaded only when every pending register of the
   lane is empty and the wave buffer holds nothing, so the previous wave has
   been performed in full.
#. A wave write goes from the wave buffer straight to its RAM in its own cycle
   and never passes through the pending register.
#. An ordinary operation pending on a RAM waits while the wave buffer still
   holds a write for that RAM, from the wave's load until that write is
   performed, and operations on other RAMs go on.
#. The dispatcher keeps moving the next batch's operations while a wave waits
   or runs.
#. The wave buffer raises wave ready only when all ``W`` writes of the commit
   are in it.
#. A pending register takes its next operation in the cycle after it performs
   one, and the barrier looks at the registers as they stood at the start of
   the cycle.
#. A key accepted in cycle ``a`` and issued in cycle ``a + 1`` has waited zero
   cycles, and the admission rule uses the oldest key's wait at the start of
   the cycle.
#. The update engine pushes an operation only in a cycle in which both lanes'
   queues have room, so the two copies never part.
#. A lane reports a wave as passed in the cycle its last slot is at the last
   table-reading stage, and the completion record is pushed in the cycle after
   both lanes have reported.
#. An aborted commit still sends one wave slot with no write, so it takes its
   epoch and its completion record keeps its place.
#. A commit is accepted only while the completion FIFO has room for its record
   beside the records of every commit already in flight.
#. Software writes a block freed by a commit only after reading that commit's
   completion record.

Counterexamples
---------------

Both counterexamples came from the protocol as first stated, in which the
barrier looked at the pending registers alone and wave writes were delivered
through them. Each became a directed top-level test, the idle-lane round of
``top_upd_b2b`` and ``top_upd_behind_wave`` below, and both pass on the
design.

**Back-to-back commits.** Commit 1 with one write to RAM 1 is pushed in cycle
1, loaded in cycle 2, and its wave starts in cycle 3 with the write due in
cycle 5. Commit 2, pushed in cycle 2, is at the queue head in cycle 3. Both
pending registers are empty, so the barrier lets it into the wave buffer,
which still holds commit 1's write. Decision 1 fixes this. ``top_upd_b2b``
already sends single-write commits back to back under key bursts. It gets a
round on an otherwise idle lane, in which two commits of one write each to
adjacency entries follow each other directly and a key stream starts after
them. Every result must match its epoch, and both writes must land.

**A write of the next batch overtakes the wave.** Commit 1 with one write to
RAM 1 is loaded in cycle 2, and a shadow write to RAM 1 of the next batch is
pushed in the same cycle. The wave starts in cycle 3, and the shadow write
reaches RAM 1's pending register in that cycle. RAM 1 is free in cycle 4, so
the shadow write is performed there, one cycle before the wave write. Had the
wave write been delivered through the pending register, it would have found
the register busy. Decisions 2 and 3 fix this. An indirect read makes the
fault visible at the ports, because it must return the word as stored after
every earlier write. The new test is ``top_upd_behind_wave``. In each lane, at
a sparse key rate, it sends a commit with one in-place write to an adjacency
entry, then at once a shadow write to another adjacency entry and an indirect
read of the committed entry. The read must return the committed value, and
every result must match its epoch.

**A wave can wait for a whole key burst.** This is a property of the
admission rule rather than a fault. Once a gap-free run of keys has used the
slack, no wave starts until the first gap, and a run with keys in every cycle
holds a ready wave back for good. With ``B = 16`` a burst of 256
back-to-back keys can delay a commit by the whole burst. The progress check
above bounds the wait only once keys pause. Software sees this as commit
latency, because a commit can take effect as late as the end of the key burst
in progress. ``top_upd_b2b`` already runs commits under 256-key bursts.

What the models leave out
-------------------------

* Only two RAMs, one cycle apart. With so small a gap, no key can read a block
  that software has just reclaimed, so the completion record is checked by
  what it promises (no older key left in either pipeline). A run with RAM 1
  at stage 4 found no error either (18,842,315 states in 11 minutes on 8
  threads), and is too slow for ``make model``. At that size, software that
  rewrites a freed block before its completion record makes a key read the
  wrong block, so the data check does see a reclaim made too early.
* Two commits per run in the cycle model and three in the message model,
  waves of at most two writes, and ``B = 3``.
* Every key reads both RAMs. A key that skips a RAM frees its cycle just as an
  idle slot does, which the model covers.
* Single-word writes only. Fills, bursts, reads, exact-match quad operations,
  scrub and cuckoo moves are left out, as are SECDED and the stash.
* The result FIFO, credits and release timing. ``key_ready`` is always high.
* Aborted batches appear only in the message model, and reset in neither.
* Rumur's own liveness check, which was far too slow at these sizes. The
  cycle model uses the progress bound above instead.

Both models undefine every field that holds nothing (an idle slot, an empty
queue entry or wave buffer), so that equal states compare equal. ``make
model`` generates each checker with Rumur, compiles it with ``cc -O2
-mcx16``, runs it with a five-minute limit and fails on any error.
