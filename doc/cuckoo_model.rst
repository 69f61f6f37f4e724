Cuckoo move model
=================

``ar_cuckoo_insert`` is the only writer of the exact-match tables and the
stash. It moves entries with ordinary writes while both lanes keep looking
keys up, and it publishes new keys with the in-place writes of a commit. The
lanes take the moves through their own queues and apply the commit at
different times. Whether a key can be missed, seen twice with two results, or
lost along the way depends on the order of these writes, so we check the
protocol with two Murphi models. ``model/cuckoo.m`` covers single-width keys,
deletes, the stash and aborts. ``model/cuckoo_wide.m`` (see Double-width
entries) adds halves of double-width keys, repairs and an uncorrectable word
in either lane. ``make model`` runs both with Rumur beside the two commit
models (``doc/commit_model.rst``).

The model
---------

The model has no clock. It takes one step per operation, and a lookup is an
invariant: in every state, each lane reads the four slots and the stash for
every key at once and compares the result with the key set of that lane's
epoch. This is what a key sees in the design, where it reads all four tables
and the stash in one cycle at one stage and where the commit models check
that a wave lands between two keys.

The insert engine takes the messages of a batch one at a time. For each
message it sends one quad read through lane 0's queue and waits for its data.
An insert whose four slots are all taken then walks, one read per step. A walk
that finds a path pushes its moves into both lanes' queues, from the empty end
back to the new key's slot, and buffers the publish for the commit. Deletes
and rewrites buffer clears and rewrites the same way. The commit pushes a
marker into both queues. A commit may be aborted, and its moves have then
been performed already.

Each lane serves its queue in order through one pending register per table,
as ``ar_table_mem`` does. The four tables are read at one stage, so they share
their free cycles, and of the writes in the registers the oldest one that no
wave holds is performed first. A commit marker waits at the head until every
register is empty. The wave is then loaded, and it lands later in one step, at
a time of the lane's own. Between load and landing the hold rule applies,
so ordinary writes can pile up behind a loaded wave. A write at the head with
no wave loaded and no register busy is performed at once, since nothing could
pass it.

The stash data is one shared copy, written by the engine while the entry is
invalid in both lanes. The valid bits are per lane and are set and cleared by
the in-place writes of a commit.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 45 25 30

   * - Parameter
     - Model
     - Design
   * - Tables, rows per table
     - 4, 2
     - 4, 16K
   * - Keys
     - 8 (6 at the start)
     - unbounded
   * - Stash entries
     - 2
     - 64
   * - Lanes
     - 2
     - 2
   * - Operation queue per lane
     - 2
     - 128
   * - Kick-out bound
     - 5
     - programmable, 10 by default
   * - Batches per run
     - 2, then the run starts over
     - unbounded
   * - Messages
     - at most 3 a batch and 4 a run
     - unbounded
   * - Double-bit errors
     - none, or lane 0's copy of table 2 row 0
     - any word

Keys have fixed hashes, chosen with a small script so that walks of one to
five moves, walks that run into their own path, bound hits and stash inserts
all occur. Key ``k`` can sit in table ``t`` only at row ``h_t(k)``.

.. list-table:: Hashes and start layout
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Key
     - h0
     - h1
     - h2
     - h3
     - Start slot
   * - 0
     - 0
     - 1
     - 1
     - 1
     - table 1 row 1
   * - 1
     - 1
     - 1
     - 0
     - 0
     - table 0 row 1
   * - 2
     - 1
     - 0
     - 1
     - 1
     - table 3 row 1
   * - 3
     - 1
     - 0
     - 0
     - 1
     - table 1 row 0
   * - 4
     - 1
     - 1
     - 0
     - 0
     - table 3 row 0
   * - 5
     - 1
     - 0
     - 0
     - 0
     - table 2 row 0
   * - X
     - 1
     - 1
     - 0
     - 0
     - absent
   * - Y
     - 1
     - 0
     - 0
     - 0
     - absent

Table 0 row 0 and table 2 row 1 start empty. Every message is chosen freely
from five: insert X, insert Y, insert 0 (a rewrite, or a new insert after a
delete of 0), delete 0 and delete X. An insert gives its key a result other
than its current one, so that a lost or early rewrite shows. Each commit may
be aborted. The start state also chooses the walk's pointer and whether lane
0's copy of table 2 row 0 (key 5) reads with a double-bit error. Then the
walk must treat that slot as taken and locked, and a lane-0 lookup of a key
with that slot among its four is a punt and is not checked.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Lookups
     - In every state, each lane finds exactly the keys of its epoch, each
       with its result, and no hit has another result. This covers every key
       that is in the key set before and after a move, in both lanes during
       the move.
   * - One owner per slot
     - The walk never plans two entries into one slot and never ends on its
       own path (checked when the path is planned).
   * - Overwrites
     - An ordinary write or a publish replaces only an empty slot, the same
       key, or an entry that still has another copy in that lane (make before
       break). No write of any kind touches a slot flagged with a double-bit
       error (R5).
   * - S4
     - A clear removes only a key that is absent at the new epoch, a spare
       copy, or a key that a later write of the same wave puts back.
   * - Stale copies (R2)
     - Once a lane has performed everything of the closed batches, no key has
       two copies in its tables and stash.
   * - Stash reuse
     - An entry is written only while it is invalid in both lanes.
   * - Progress
     - After the second commit has landed in both lanes the run starts over,
       so any other state without a successor is a deadlock, which Rumur
       reports. The engine, the queues and both waves must always move on.
   * - Messages
     - A read result the engine does not expect, a queue overflow, a read in
       lane 1 and waves out of order are errors.

To see that no check passes by construction, we broke the model on purpose
in copies of it, and each one failed. With no stale clears after an abort,
the stale-copy check failed. With clears not locking their slots, a lookup
found a deleted key that a walk had moved. A walk that ignores the double-bit
flag wrote the flagged slot. Stash entries taken without the in-use flag gave
a lane the wrong key. A lane that never lands its second wave deadlocked. A
delete that ignores the batch view made a lookup fail. We also made sure, with
an ``error`` put in each branch, that the model reaches a stash rewrite by
swap, a rewrite that fails for want of a free stash entry, a stash delete, a
stash entry freed after both lanes cleared it, two writes held behind a wave,
a bound hit and walks of four and five moves.

Counterexamples
---------------

Each fix is a switch at the top of ``model/cuckoo.m``. Set to ``false`` with
the others left on, each switch gives back the trace below. With every switch
off, which is the protocol as first stated, Rumur stopped on the first one
after 7,051 states. Each trace is a candidate directed test for the insert
engine once it is built.

**A rewrite overwrites a publish** (``FIX_BATCH_VIEW``). Insert X finds its
four slots full. Key 0, in table 1 row 1, has its table 0 slot free, so the
walk writes 0 there and will publish X in table 1 row 1. Insert 0 of the same
batch then reads lane 0 and finds 0 twice, in table 1 row 1 (the copy the
move left) and in table 0 row 0, and queues a rewrite of both. The wave
writes X into table 1 row 1 and then 0 over it, so X is gone at the new
epoch. With insert 0 taken out of the messages, the same switch gives two more
traces. Insert X then delete X in one batch: the delete reads no X in lane 0,
and X survives. Insert X twice: the second insert sees no X either and
publishes it again, so the new epoch holds two copies with different results.
The fix is decision 6.

**A walk runs into its own path** (``FIX_WALK_PATH``). Lane 0's table 2
row 0 is flagged and the pointer starts at 1. Batch 1 deletes 0, which locks
table 1 row 1 until both lanes have applied the clear. Batch 2 inserts X while
lane 1 still holds batch 1. X's slots are table 0 row 1 (key 1), table 1 row 1
(locked), table 2 row 0 (flagged) and table 3 row 0 (key 4). No alternative of
1 or 4 is free, so the walk follows 4, and then 1, whose alternatives are the
locked and the flagged slot and table 3 row 0, where the path began. Lane 1
now applies batch 1 and the lock goes. The next step finds table 1 row 1 free
as an alternative of 4, the occupant of table 3 row 0, and the path is X to
table 3 row 0, 4 to table 0 row 1, 1 to table 3 row 0 and 4 to table 1 row 1.
Table 3 row 0 is planned for both X and 1, and the publish of X would
overwrite 1. A script that runs the walk as stated on random layouts of two
and three rows per table, at the default bound of 10, found such paths in
layouts with one locked slot or more, and none in a million walks without
locks. The fix is decision 3.

**S4 across batches** (``FIX_S4_BATCH``). Batch 1 deletes 0 and inserts it
again. The clear locks table 1 row 1, so 0 is published in its table 0 slot.
Lane 0 applies batch 1 and lane 1 does not yet. Batch 2 deletes 0. Its read
finds 0 in table 0 row 0, which holds a publish of batch 1 that is not yet in
lane 1, so the delete as stated skips it. Lane 0 applies batch 2 and still
finds 0 at epoch 2. The fix is decision 7.

**A stash rewrite reaches the older epoch** (``FIX_STASH_REWRITE``). Lane
0's table 2 row 0 is flagged. Batch 1 rewrites 0, which locks table 1 row 1,
and inserts X. The walk follows 4 and then 1, finds nothing free or movable,
and X goes to stash entry 0 with result 1. Batch 2 inserts X again, which is a
rewrite of the stash entry in place. The stash data has one copy for both
lanes, so the rewrite lands with the first lane to apply batch 2. Lane 0
applies batch 2 before lane 1 applies batch 1, and lane 1 at epoch 1 then
finds X with the result of epoch 2. The fix is decision 8.

**A move overtakes a held move** (``FIX_EM_HOLD``). Batch 1 rewrites 0 in
table 1 row 1. Both lanes load the wave, lane 0 applies it, and lane 1 holds
it, as under a key burst. Batch 2 inserts X with table 1 row 1 still locked,
and the walk finds a path of five moves: X to table 3 row 0, 4 to table 0
row 1, 1 to table 2 row 0, 5 to table 1 row 0, 3 to table 3 row 1 and 2 to
table 2 row 1. Lane 1 performs the writes of 2 and 3. The write of 5 to table
1 row 0 waits in table 1's register, because the loaded wave holds a write
for table 1. The write of 1 to table 2 row 0 sits in table 2's register, is
not held, and is performed, which overwrites 5 before its new copy exists.
Every lookup of 5 in lane 1 misses until the wave lands. This follows from
decision 3 of the commit model, which holds ordinary operations per RAM, and
from the per-RAM registers of R6. The fix is decision 10. The insert
engine's side of it is the directed case ``cuckoo_em_hold``, and the table
memory's side is ``table_mem_em_hold``.

Decisions
---------

The protocol as stated left these points open. We settled them as follows,
and each belongs in the specification of the insert engine.

#. A walk step reads the four slots of every movable occupant of its
   frontier. The first frontier is the new key's four slots, and each later
   one is the three other slots of the occupant followed. A step ends the walk
   at the first usable empty slot, taking occupants in table order and then
   their slots in table order. Otherwise it follows the first movable
   occupant whose table is at or after the pointer, counting round, and the
   pointer then moves on by one table.
#. A path of ``n`` moves is allowed when ``n`` is at most the bound. The walk
   follows one more occupant only if the next step could still end within
   the bound. When it cannot, or no occupant of the frontier is movable, the
   key goes to the stash, and with no free stash entry the insert fails and
   is counted as failed in the completion record.
#. A walk never follows or expands a slot already on its own path.
#. A slot is movable when it is occupied, not locked, not flagged with a
   double-bit error and not on the path. An empty slot is usable when it is
   neither locked nor flagged. A new key takes the first usable empty slot of
   its four in table order.
#. A rewrite locks its slot as a publish or a clear does. Locks last until
   the commit has landed in both lanes, and a walk sees them as they stand at
   each read, so a lock can go in the middle of a walk.
#. Presence, rewrites and deletes use the batch view: lane 0's data as read,
   with the in-place writes of the open batch applied on top in message
   order. An insert of a key with a pending publish rewrites that slot by a
   later in-place write of the same commit, and a delete of such a key clears
   the publish slot in the same commit, which also removes the copy that the
   moves left there. S4 then follows from the view, since a slot with a
   pending publish shows the new key, not the one being deleted. The rule of
   S4 should therefore say that a delete clears the slots where the batch view
   shows its key.
#. The S4 skip concerns the open batch only. A publish of an earlier batch
   is ahead of the delete in each lane's queue, so the clear is safe even
   while that publish is not yet in both lanes.
#. A stash result is never rewritten in place once the entry may be valid in
   a lane. The engine writes the key with its new result into a free entry
   and the commit sets the new entry's valid bit and clears the old one. An
   entry set in the open batch is still invalid in both lanes, and its data
   may change at once. With no free entry the rewrite fails.
#. A stash entry is in use from the moment it is taken until its clear has
   landed in both lanes, or until an abort drops the commit that would have
   set it. Valid bits alone do not tell this, because a set that has landed
   in neither lane leaves the entry invalid in both.
#. A wave write to any exact-match table holds ordinary operations on all
   four tables and the quad reads, so in each lane the moves are performed in
   queue order.
#. A quad read is one operation on all four tables. It waits until every
   earlier operation of lane 0 is performed and no loaded wave holds its
   tables, so the walk sees the previous commit in lane 0.
#. An abort becomes known at the commit, after the moves were performed. The
   stale copies are exactly the slots of the dropped publishes whose walk
   moved an entry out, also where a delete of the same batch turned the
   publish into a clear. The engine clears them with ordinary writes in both
   lanes, behind the aborted commit and ahead of the next read. Stash entries
   whose set is dropped are free again at once.
#. A slot flagged with a double-bit error is taken and locked for the walk,
   and the engine never moves, clears or rewrites it. Its key stays
   unreachable in that lane (lookups punt) until software repairs the slot
   (S5).
#. A delete and then an insert of the same key in one batch leave the cleared
   slot locked, so the insert places the key elsewhere or walks.
#. Each message waits for its own reads. The engine pushes an ordinary write
   only when both lanes' queues have room, and a read when lane 0's has.

What the model leaves out
-------------------------

* Double-width keys, repair messages and a double-bit error in lane 1. The
  second model covers them.
* A double-bit error that appears during a run, and inserts or deletes of
  the key in a flagged slot. What a delete does when one of its key's slots
  reads uncorrectable is left open: the engine cannot tell whether the key
  is there.
* Wave timing, admission and completion records. A wave lands in one step,
  which the commit models justify.
* Malformed messages other than an aborted commit, and an abort known in the
  middle of a batch.
* The quad reads of one walk step are one read. Nothing else writes the
  tables between them, so this changes no outcome.
* A walk does not use a frontier slot that became free when a lock went
  during the walk. It may then go to the stash where a path existed, which
  costs capacity but no correctness.
* A walk needs at most seven moves in eight slots, so the bound is 5, not 10,
  to keep bound hits reachable at this size.
* No liveness check beyond deadlock freedom.

Result
------

``make model`` reports no error for ``model/cuckoo.m``: 1,253,807 states and
3,541,240 rules fired in 61 s wall-clock on 8 threads, with about 150 MB of
memory. The machine was shared, at a load average near 26 on 8 cores, so on an
idle machine the run should be well within the five-minute limit. The lanes
are not a scalarset, because only lane 0 takes reads and carries the
double-bit error. Every field that holds nothing (an empty slot, a free queue
entry or register, the walk of an idle engine, the in-place writes of a
landed commit) is undefined, so that equal states compare equal.

Double-width entries
--------------------

``model/cuckoo_wide.m`` keeps the lanes, queues, pending registers, waves,
stash and aborts of the first model, with the fixes of its decisions built in
rather than behind switches. An entry may now be a half of a double-width key.
A half carries its half number and the slot of its partner, and a lookup of a
double-width key hits only on two halves that name each other, as
``doc/interface.rst`` requires. The engine follows the design of double-width
moves in ``doc/design.rst`` (Exact-match insert engine):

* A walk may move a half anywhere in its path. The half's new copy is an
  ordinary write to both lanes that keeps its old link, and the next
  operation is an ordinary write of the partner, unchanged but for a link
  that names the new slot. Only then is the old slot overwritten, by the next
  move or by the commit's publish. A half moves only when its partner names
  it back, reads clean and is neither locked nor on the path, and a walk
  never takes the partner slot of a half on its path.
* A double-width insert takes the two lowest free slots. With one free slot
  it walks once, and with none it finds two paths, the first within the bound
  less one move and the second with the rest, before it moves anything. The
  second path takes no slot that the first one writes. If it finds none, the
  key goes to the stash and nothing has been written. The model moves the
  second path first and then the first, since the two share no slot.
* An abort leaves the moves in place and clears the slots that the new key
  would have taken with ordinary writes, as for single-width moves. A slot
  that a half left then holds a half that no partner names.
* A repair message clears its slot in both lanes. When the read is clean and
  shows a half, it also clears the slot that the half's link names, but only
  when that slot, in the batch view and not flagged in lane 0, holds a half
  of the same key with the other half number that names the repaired slot
  back, and both halves sit at that key's rows. Keys are numbers in the
  model, so one key number stands for the class, the key bits and the hash
  check of the interface. Otherwise only the repaired slot is cleared.

The start state also picks at most one uncorrectable word, in lane 0's copy
of ``B``'s slot or in either lane's copy of ``D``'s half in table 1.

.. list-table:: Sizes of the second model
   :header-rows: 1
   :widths: 45 55

   * - Parameter
     - Model
   * - Tables, rows per table
     - 4, 2
   * - Keys
     - 5 single-width (4 at the start), 2 double-width (1 at the start)
   * - Stash entries
     - 1
   * - Operation queue per lane
     - 2
   * - Kick-out bound
     - 5
   * - Batches per run
     - 2, then the run starts over
   * - Messages
     - at most 2 a batch and 3 a run
   * - Uncorrectable words
     - none, lane 0's table 1 row 1, or either lane's table 1 row 0
   * - Walk pointer at the start
     - 0 or 3

.. list-table:: Hashes and start layout of the second model
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Key
     - h0
     - h1
     - h2
     - h3
     - Start slot
   * - A
     - 1
     - 1
     - 0
     - 1
     - table 0 row 1
   * - B
     - 1
     - 1
     - 1
     - 0
     - table 1 row 1
   * - C
     - 1
     - 0
     - 0
     - 0
     - table 2 row 0
   * - E
     - 0
     - 0
     - 0
     - 0
     - table 3 row 0
   * - X
     - 0
     - 0
     - 0
     - 0
     - absent
   * - D (double)
     - 0
     - 0
     - 1
     - 1
     - half 0 in table 0 row 0, half 1 in table 1 row 0
   * - W (double)
     - 0
     - 1
     - 0
     - 0
     - absent

Table 2 row 1 and table 3 row 1 start empty. Each message is one of seven:
insert X, insert W, insert D (a rewrite while D is present), delete D, repair
table 1 row 0 (half 1 of D at the start), repair table 0 row 0 (half 0 of D)
and repair table 1 row 1 (B). With
this layout, insert X finds its four slots full and moves half 0 of D, insert
W needs both of its slots freed, and after insert X a walk of W can reach a
half of D in the second step. Which walks reach a half depends on the pointer
and on the locks. The start state picks the pointer 0 or 3, which between
them give every trace of the counterexamples below. Pointers 1 and 2 are left
out at the start (the pointer still moves on during walks) because with all
four the run went past five minutes on 2 threads.

The checks are those of the first model, with a placement of a double-width
key counted as one pair. A write may replace a half only when that half no
longer forms a pair. Once a lane is drained at the engine's epoch, every half
in it must form a pair, except a half in a slot that a repair's link named
and did not clear. A lookup of a key with an uncorrectable word among its
slots punts in that lane and is not checked. Rumur ``cover`` statements make
sure that the run reaches a half moved out of the new key's slot and one moved
deeper in a path, a double-width insert that frees one slot and one that frees
two, a second path that is not found, an abort that clears a slot a half has
left, a repair of an uncorrectable word, a write that replaces one, and a
repair whose link names a slot that does not name it back. A cover that is
not reached is an error.

Partner link in the commit
~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the design settled on the ordinary rewrite, we modelled the other
choice, in which the commit rewrites the partner's link. The model keeps it
behind ``LINK_IN_COMMIT``. That choice needs three rules of its own, and with
the first version of the model, which had only this choice, each of the three
switches below it, set to ``false`` alone, gave back one of the traces that
follow, while with all three on Rumur found no error in 510,095 states. The
model has since changed (both paths of a double-width key are found first,
and the stash view of W6), and we have not rerun it with ``LINK_IN_COMMIT``
set. The traces show that the commit choice is harder to get right, besides
costing in-place writes.

**A half moved from the middle of a path** (``FIX_HALF_HEAD``). Lane 0 reads
B's slot as uncorrectable and the pointer starts at 3. Batch 1 rewrites D,
which locks both halves. Batch 2 inserts W, whose slots hold half 0 of D
(locked), B (flagged), C and E. No occupant has a free alternative, so the
walk follows E. Lane 1 then applies batch 1 and the locks go. E's slot in
table 1 holds half 1 of D, whose slot in table 2 is free, so the path is W to
table 3 row 0, E to table 1 row 0 and half 1 of D to table 2 row 1. The moves
write the half at its new slot and then E over its old one, while half 0 still
names table 1 row 0 until the commit. D misses in both lanes until then. With
links in the commit, a half may only be the first move of a path.

**An abort clears the live half** (``FIX_HALF_ABORT``). Insert X moves half 0
of D from table 0 row 0 to table 2 row 1, and the batch is aborted. The slot
that the move left still holds the half that its partner names, so clearing it
loses D for good. The stale copy is the new one.

**A rewrite undoes a link** (``FIX_HALF_VIEW``). Insert X moves half 0 of D to
table 2 row 1 and lists a link rewrite of half 1. Insert D in the same batch
then rewrites both halves. If the rewrite of half 1 starts from lane 0's word,
it still names table 0 row 0, and since the later write to a slot wins, the
commit leaves half 1 naming X's slot. Rewrites and repairs must start from the
batch view.

An earlier version of the model moved the first path of a double-width key
before it searched for the second. When the second walk failed, the first
walk's moves had left the old copy of a moved single in the won slot, or an
unnamed copy of a moved half, in both lanes, and the stale-copy check failed.
The design finds both paths before it moves anything, which the model now
does.

Decisions of the second model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the points where the model had to choose, and each belongs in the
specification of the insert engine.

W1. The partner of a moved half is written with the word that the walk read
    for it, with only the link changed, so the walk must not move or take the
    partner slot. A half whose partner is locked, flagged, on the path or
    among the slots a double-width key has won is not moved.
    With ``FIX_PARTNER_PATH`` off, a run of five minutes on 2 threads found
    no error before it was stopped, so the model has no trace that shows this
    rule to be needed at this size.
W2. A double-width insert counts the moves of both paths against one bound,
    and its first path leaves at least one move for the second.
W3. The slots a double-width key has won (a free one or the start of its
    first path) are neither free nor movable for its second path, and neither
    are the first path's slots, free end and partner slots.
W4. A repair clears its slot in both lanes and removes the key the slot holds
    from the next epoch. When lane 0's read is uncorrectable, only that slot
    is cleared, and the repair is the one write that may go to a word flagged
    in lane 0. A clean repair clears the slot that the half's link names only
    as W7 states.
W5. The engine cannot see lane 1's uncorrectable words. A write of any kind
    to such a slot replaces the bad word with a whole good one, taken from
    lane 0 or from the batch view, and lookups of keys that read the slot
    punt in lane 1 until then. The rule that the engine never writes a
    flagged word (R5) is therefore about words flagged in lane 0's reads only.
W6. The engine tells whether a key is in the stash from the valid bits that
    its applied commits leave (with the open batch on top), not from lane 0's
    bits. A quad read is held only by a loaded wave that writes the four
    tables, so it can pass a wave that sets nothing but a stash valid bit.
    Lane 0's bit is then still clear, and an insert of the key that the
    previous batch put in the stash would place it a second time. The first
    run of this model, which read lane 0's bits, failed this way: insert W
    went to the stash in batch 1, and insert W in batch 2 published W in two
    table slots while lane 0 had loaded but not applied batch 1. Lane 1 then
    found W both in the stash and in the tables with two results. The insert
    engine keeps such bits of its own (``ar_cuckoo_stash``).

W7. A repair takes a half's link at its word only when the slot it names
    still holds the other half of the same key, which names the repaired
    slot back. With ``FIX_REPAIR_CHECK`` off, lane 0's copy of D's half 1
    in table 1 row 0 reads uncorrectable and the pointer starts at 0. Batch 1
    repairs table 1 row 0, which is cleared alone. Batch 2 inserts X, whose
    lowest free slot is now table 1 row 0, and then repairs table 0 row 0,
    where D's half 0 still names table 1 row 0. The repair clears that slot
    too, and the wave removes X, which the new epoch holds. Rumur stopped on
    it after 1 s. The first round of ``cuckoo_repair_reverse`` replays this
    trace on the RTL with D's halves in tables 0 and 2, and
    ``cuckoo_repair_order`` replays it with the damaged half in table 0.

What the second model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Deletes and inserts of single-width keys other than X, stash rewrites and
  more than two messages a batch. The first model covers them.
* The partner read of a walk step is part of the step's one read, as the
  quad reads of a step are in the first model. Nothing else writes the tables
  between them.
* Class counts and bit 30 of the completion record. Which slots a repair
  clears is checked, and the testbench checks the record bit.
* A delete or rewrite of a double-width key while one of its halves reads
  uncorrectable in lane 0.
* Lane-1 errors other than one word of D, and errors that appear during a
  run.

Result of the second model
~~~~~~~~~~~~~~~~~~~~~~~~~~

The model finds no error for ``model/cuckoo_wide.m`` with the design's
settings (``LINK_IN_COMMIT`` off, every switch on): 404,670 states and
1,218,407 rules fired in 140 s on 2 threads, with every cover reached. This
was measured with the commands of ``make model`` and Rumur's ``--threads 2``
on a shared machine at a load average between 13 and 40 on 8 cores. Compiling
the generated C took 638 s under that load, which the five-minute limit does
not count. The uncorrectable word in lane 0's copy of D's half and the repair
of D's half 0 raised the count from the 246,850 states of the model before
the checked repair. With that word in place, a delete of D clears half 0 and
leaves the flagged half 1 without a partner, which the drained-lane check
rejects, so deletes and rewrites of D are not sent while lane 0 reads that
word as uncorrectable (see What the second model leaves out). The directed cases ``cuckoo_half_abort``, ``cuckoo_half_view`` and
``cuckoo_wide_walks`` of the insert engine testbench replay the traces of
this model on the RTL (a half moved and the batch aborted, a half moved and
its key rewritten or deleted in the same batch, and a double-width key that
needs two slots freed), and pass.
