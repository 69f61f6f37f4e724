Araucaria-FIB formal proofs
===========================

The proofs cover the places where simulation is weakest: the lane
controller's ordering and timing under arbitrary traffic and backpressure, the
commit wave, whose writes must land in one exact cycle each, the failover bound
and log, and the insert engine's moves. Every proof except the insert engine's
is an unbounded k-induction at the sizes that ``ar_pkg`` gives, so no depth
limits what it says. The insert engine proof is bounded, and its depth is
given with it. Each property also exists as a concurrent assertion in a bound
checker, which every simulation runs. The exceptions are the inductive
invariants, which are lemmas of the proofs, and the insert engine's
``f_idle_drained`` and ``f_write_fits``, as the tables below say. The twins
are in ``rtl/check`` and in the ``formal/ar_*_sva.sv`` modules, which
``rtl/ar_top_chk.f`` lists.

A harness (``formal/ar_*_fv.sv``) instantiates one unit, drives its inputs from
free values under the interface contract, and states each property as a
clocked assertion of one expression, with helper registers where the property
spans cycles. The ``.sby`` files read the harness with Yosys and prove it with
SymbiYosys. RAM wrappers are read with ``SYNTHESIS`` undefined, so the proofs
see their behavioural arrays and not the PDK macros.

Lane controller
---------------

``ar_lane_ctrl_fv`` watches one key, picked by the solver among unconstrained
traffic. The watched key carries a tag and a VRF that no other key carries, so
it can be recognised in the slot register and at the result port. The harness
counts how many keys are ahead of it at acceptance, and from then on it knows
when the key must be issued and when its result must be presented. Because the
solver picks the key and the traffic around it, the properties hold for every
key.

The rest of the lane is modelled as the contract describes it. The table
memory offers waves of 1 to 16 slots at any time. The pipeline returns every
key slot as a result ``ST_RESULT`` (51) cycles later. The harness counts this
time in its copy of the context FIFO, and ``f_context_push`` ties every entry
there to a key slot. ``init_done``, ``key_valid`` and ``res_ready`` are free in
every cycle.

.. list-table:: Lane controller properties
   :header-rows: 1
   :widths: 24 50 26

   * - Property
     - Statement
     - Simulation twin
   * - ``f_key_slack``
     - The watched key is shown in the slot register at most 17 cycles after
       acceptance, so it waits at most ``SLACK_B`` (16) cycles.
     - ``a_key_slack``
   * - ``f_key_order``
     - The watched key is issued exactly when every key accepted before it has
       been issued, and only once.
     - ``a_issue_order``
   * - ``f_key_exists``, ``f_no_idle_while_waiting``
     - A key slot has a waiting key, and no slot is idle while one waits.
     - ``a_key_exists``, ``a_no_idle_while_waiting``
   * - ``f_wave_start``
     - A wave starts only on an offer, and never in the cycle after a wave
       slot.
     - ``a_wave_first``, ``a_wave_gap``
   * - ``f_wave_contiguous``, ``f_wave_length``, ``f_wave_kind``,
       ``f_last_in_wave``
     - Wave slots follow each other with no key between them, their number is
       the offered size, and the last one is marked.
     - ``a_wave_contiguous``, ``a_wave_length``, ``a_wave_kind``,
       ``a_last_in_wave``
   * - ``f_epoch_reset``, ``f_epoch_step``
     - The epoch is zero after reset and moves by exactly one in the cycle that
       shows a wave's last slot, and in no other cycle.
     - ``a_epoch_reset``, ``a_epoch_step``, ``a_epoch_at_last``
   * - ``f_retire``
     - ``wave.retire`` follows the last slot by ``ST_LAST_READ`` + 1 cycles.
     - ``a_retire``
   * - ``f_result_order``
     - The watched result is presented exactly when every earlier result has
       been taken, and only once.
     - ``a_res_order``
   * - ``f_release_early``, ``f_release_due``
     - The watched result is never presented before acceptance + 72, and it is
       presented from then on once the previous result has been taken.
     - ``a_res_release``
   * - ``f_result_epoch``, ``f_result_stable``
     - The result carries the epoch of its issue cycle, and holds still while
       it waits for ``res_ready``.
     - ``a_res_epoch``, ``a_res_stable``
   * - ``f_credit``
     - At most 128 keys are outstanding, and ``key_ready`` drops at 128.
     - ``a_ready_rule``
   * - ``f_slip_use``, ``f_context_use``, ``f_result_use``
     - No FIFO is popped empty or pushed full, and a key passes the slip FIFO
       only while it is empty.
     - ``a_slip_*``, ``a_context_*``, ``a_result_*``, ``a_slip_pass``
   * - ``f_context_push``
     - A key slot is shown exactly one cycle after its context was pushed.
     - ``a_context_push``

The proof runs in four tasks, each of which takes the properties and
invariants of the tasks before it as assumptions: ``issue`` (slots, slack,
waves and epochs), ``context`` (the context FIFO's contents and timing),
``mark`` (where the watched key sits in it) and ``release`` (results, credits
and release). No task assumes anything that a later one proves, so the chain
is sound, and the split keeps each induction small enough for the solver.

The three lane FIFOs are cut out of this proof. Their head, count and valid
outputs become free values, and the harness assumes that they match plain
reference queues fed with the same pushes and pops. ``ar_lane_fifo.sby``
proves exactly that for the FIFO on its own, at each depth the lane uses, under
the same use rules that the lane proof then asserts (``f_*_use``). The two
proofs together cover the lane, and the solver never has to reason about RAM
pointers and head stages at the same time as about slack and release. Each
reference queue keeps only what the properties need, which is whether an entry
is the watched key and its acceptance stamp.

Lane FIFO
---------

``ar_lane_fifo_fv`` feeds the FIFO and a reference queue with free pushes, pops
and data. A word is popped only when the queue holds one, pushed only when it
has room, and passed only while it is empty, as the lane controller does. The
FIFO must then show the queue's head word, count and valid flag in every cycle
(``f_fifo_valid``, ``f_fifo_data``, ``f_fifo_count``). The data is two bits
wide, which is enough because the FIFO never looks at its data. The twin is
``ar_lane_fifo_sva``, bound into every ``ar_lane_fifo``.

Commit wave
-----------

The wave path is proved on ``ar_tmem_wave``, the wave buffer that books and
delivers every wave write. We leave the full ``ar_table_mem`` out of the solver
because its VRF binding and root tables keep 4,096 words each at any
``TABLE_SHIFT``. Around the buffer, the table memory routes the ``deliver``
vector to each RAM's port, where a key read would win over a wave write in the
same cycle. ``f_wave_free`` below shows that this never happens.

``ar_tmem_wave_fv`` picks a RAM, its read stage ``S``, one wave and one write
of that wave, all free. Groups are loaded behind the barrier (a load only
while the buffer is loading or idle), hold at most 16 operations, have their
writes sorted by stage, and always write a RAM at its own stage. The lane side
issues a wave of exactly the offered size after an offer, and a key or an idle
slot in every other cycle. A key issued in cycle ``c`` reads the RAM in cycle
``c + S``, which is how the search units use the stage map.

For example, with ``S`` = 35 (the path list) and the watched wave's slots in
cycles 1000 and 1001, a key slot in cycle 999 reads in cycle 1034, the two
writes land in cycles 1035 and 1036, and a key slot in cycle 1002 reads in
cycle 1037.

.. list-table:: Wave properties
   :header-rows: 1
   :widths: 24 50 26

   * - Property
     - Statement
     - Simulation twin
   * - ``f_wave_exact``
     - Every write to the RAM is performed in exactly cycle ``t_k + S``, where
       ``t_k`` is its slot's cycle, never earlier or later, and no other write
       is performed on it.
     - ``a_wave_exact``
   * - ``f_wave_free``
     - No wave write is performed on the RAM in a cycle in which a key reads
       it.
     - ``a_wave_free``
   * - ``f_older_keys_first``
     - Every key issued before the watched wave's first slot reads the RAM
       strictly before each of the wave's writes to it.
     - ``a_wave_older_first``
   * - ``f_newer_keys_last``
     - Every key issued after the wave's last slot reads the RAM strictly after
       all of the wave's writes to it.
     - ``a_wave_newer_last``
   * - ``f_wave_address``
     - The watched write is delivered with its own address.
     - ``a_wave_address``
   * - ``f_wave_size``, ``f_idle_clean``
     - The offered size is the group's length, and the buffer reports idle
       only when every slot is issued and every write to the RAM is done.
     - ``a_wave_size``, ``a_wave_ready_clear``

The twins of the two ordering properties and of the address check are in
``ar_wave_sva``, bound into every ``ar_table_mem``. They use the real key
reads (``key_busy``) and check every RAM, and ``a_key_read_stage`` there checks
the stage-map assumption of the proof: every key read of a RAM at stage ``S``
comes from a key slot ``S`` cycles earlier.

The watched RAM is any of the lane's targets, so the proof covers waves that
write the reverse-path tables without a harness of their own: the RPF roots
at stage 0, the RPF map at stage 30, the RPF sets at stage 33, and the column
banks whatever their owner in the carve map. ``ar_tmem_wave-prove`` passed on
commit ee328bb, the first tree with those targets, in 1,042 s. The twins in
``ar_wave_sva`` map each RPF target to its own stage and run in every
top-level test, among them ``top_rpf_repoint`` and ``top_rpf_mix``, whose
commits write the RPF map and sets in place.

Failover bound
--------------

``ar_frr_live_fv`` drives ``ar_live_map`` with free events and free read
indices on both lanes, at the package sizes (4,096 map bits, 16 reads per
lane). It watches one map bit, picked by the solver, and keeps its reference
state after every accepted event, the state as every read must see it (events
up to two cycles back), and the age of the last event to it. Each read also
carries a free key age, the number of cycles since its key was accepted, which
is assumed to be at least ``ST_LIVE`` + 1 (44). That is where the proof meets
the lane. The resolver reads the map in the cycle its key's member rows
arrive, which its elaboration check pins to ``ST_LIVE``, and a key is issued
at least one cycle after it is accepted. Neither is part of this proof.

For example, an event to bit 7 accepted in cycle 1000 is seen by every read of
bit 7 from cycle 1002 on. A key accepted in cycle 958 reads bit 7 in cycle
1002 at the earliest, so it sees the event, and so does every later key.

.. list-table:: Failover bound properties
   :header-rows: 1
   :widths: 24 50 26

   * - Property
     - Statement
     - Simulation twin
   * - ``f_live_window``
     - A read in cycle ``t`` returns the bit as left by every event accepted
       up to ``t - 2`` and by none after.
     - ``a_window``
   * - ``f_live_seen``
     - An event accepted in cycle ``e`` is seen by every read from ``e + 2``
       on, until the next event to its bit.
     - ``a_seen``
   * - ``f_live_key``
     - A key accepted in cycle ``e - 42`` or later reads the state of the last
       event to its bit accepted in cycle ``e``. This includes every key
       accepted 8 or more cycles after the event.
     - ``a_eight_cycles``
   * - ``f_live_change``, ``f_live_push_event``
     - The log is pushed for an event exactly when it changes its bit against
       every earlier event, once, in the cycle after acceptance, and never
       without an event.
     - ``a_change``
   * - ``f_live_entry``
     - The pushed entry carries the event's index, state and acceptance
       cycle.
     - ``a_entry``
   * - ``f_live_word``
     - The map word read by the register block holds the watched bit as the
       lanes see it.
     - ``a_word``

Failover log
------------

``ar_frr_log_fv`` drives ``ar_fo_log`` with free pushes, pops and clears in
every cycle, at the package depth of 64 entries. A reference queue takes a
push while it has room, drops its head on a pop while it holds an entry, and
empties on a clear. The log never looks at the data it keeps, so the queue
holds one bit position of the 45-bit entries, picked by the solver, which
stands for every position. With the whole entry in the queue the induction
had not finished after ten minutes. It counts the pushes that found it
full, saturating like the register. Since the log keeps pushes in order and
the map pushes each bit-changing event once, the two proofs together show that
every such event reaches the CPU exactly once and in order, unless it is
counted as overflow or dropped by a clear.

.. list-table:: Failover log properties
   :header-rows: 1
   :widths: 24 50 26

   * - Property
     - Statement
     - Simulation twin
   * - ``f_log_valid``, ``f_log_count``
     - ``valid`` and ``count`` follow the reference queue.
     - ``a_count``
   * - ``f_log_head``
     - The head entry is the oldest entry not yet popped, so entries leave in
       push order and each leaves once.
     - ``a_head``
   * - ``f_log_overflow``
     - ``overflow`` counts exactly the pushes that found the log full since
       the last clear.
     - ``a_overflow``

The log's FIFO is the lane FIFO, and the invariants are those of its own
proof, read one level down.

Make-before-break moves
-----------------------

``ar_cuckoo_move_fv`` runs ``ar_cuckoo_insert`` at ``TABLE_SHIFT`` = 10, so
each exact-match table has 16 slots. ``KEY_BITS`` = 4 leaves only the low 4
bits of a single-width key's 160 compared bits free, and ``WIDE_KEYS`` = 0
keeps double-width keys out of the messages. The messages are inserts of free
single-width keys and classes in one batch that never ends, so no commit,
abort or landing takes place. The four slot indices of the hash unit are cut
to free values. The moves must be safe whatever slots the hashes name, and
the CRCs over 296-bit keys had held the run below 15 cycles after ten minutes.

The harness keeps a shadow of two slots, both picked by the solver: the
watched slot and the slot that its entry is copied to. The shadow follows the
operation stream as the lanes perform it, in acceptance order. The first copy
of the watched entry is assumed to land in the second shadowed slot. This
loses no trace, because a copy to any other slot is the same trace with the
other pick, and it keeps the engine from being told that its own copy has
gone.

Quad reads are answered in one of two ways, and the ECC flags of the answers
are free in both.

* With free slots (``single``, ``moves`` and ``bmc``), a quad read returns
  each shadowed slot as it was when the read was accepted, and every other
  slot as a free entry. The slot indices are free in every cycle, and the
  stash valid bits are free with entries that read as zero. A walk meets
  double-width halves as well, and the engine moves a half when its partner
  read names it back. A free answer only adds behaviour, so a pass covers
  every trace in which the lanes answer consistently.
* With a filled table (``FILLED`` = 1, ``replace`` and ``replace_cover``),
  a quad read returns all four slots from a model of the 64 slots, which
  takes every slot write as the lanes perform it. The model is loaded in the
  first cycle with a free content, the stash starts empty, and the slot
  indices become a free function of the key's 4 bits that stays the same for
  the run (``a_hash``). The content is constrained only by the table's own
  invariants, listed below, so the first insert can start a walk of two
  moves without earlier messages that fill the table.

The invariants of the first content are these (``a_fill_placed`` and
``a_fill_unique``):

* Every valid single sits at its key's slot in its table, and so does every
  valid half, at the slot of its pair's key.
* A half's partner is a valid double-width half in another table, of the same
  class, with the other ``half`` value, and its link names the half back.
* No key is held twice. A single or a pair has no copy of the same width,
  class and key at its key's slot in another table.

The model keeps 4 key bits and 4 index bits of a slot, and ``f_write_fits``
checks that every slot write fits in them. A pair's key is hashed by the bits
of its half 0 alone, which is narrower than the real hash of the joined key.
This does not touch single-width moves, and the half moves are covered by
``moves`` with free slots.

All tasks run with idle lanes (``IDLE_LANES`` = 1), except ``bmc``. Idle
lanes take every operation at once and answer every quad read in the cycle
after it was accepted. This is a legal environment, because a lane without
key traffic and with nothing queued performs a quad read in its first free
cycle (see Waits of an insert in the interface specification), and the
engine may not count on a longer wait. With ``op_ready`` free and reads
answered at any time, the cover run had not reached a completed move after
16 minutes, so the deeper tasks take idle lanes. ``single`` and ``moves`` run
at a kick-out bound of 1 (``KICK_MAX`` = 1), where every walk moves one
entry, a single or a half with its partner's relink. ``replace`` takes any
bound up to 2, so a walk moves one or two entries.

A publish is only listed by the engine. It reaches the lanes in the commit
wave, and the update parser starts a commit only while the engine reports
``req.idle``, which needs the operation register to be empty. A publish may
therefore be listed while the move that copies the old entry away still waits
in that register, and ``f_move_one_owner`` accepts that case. In a path of
one move the old slot is overwritten only by that publish, so
``f_move_one_owner`` is the make-before-break rule for it. In a path of two
moves the first move's old slot is overwritten by the second move, and
``f_move_before_break`` is the rule for that write.

.. list-table:: Insert engine properties
   :header-rows: 1
   :widths: 24 50 26

   * - Property
     - Statement
     - Simulation twin
   * - ``f_move_before_break``
     - A write that replaces a valid entry in the watched slot is accepted only
       after the same entry was written to another slot that still holds it.
       The exception is the relink of a moved half's partner, which keeps the
       key, class, half and result and changes only the link.
     - ``a_move_before_break``, ``a_move_chain``
   * - ``f_move_one_owner``
     - A publish of another key into the watched slot is listed only after
       the slot's valid entry was written elsewhere, or while that write
       waits in the operation register.
     - ``a_move_dest_unlocked``
   * - ``f_idle_drained``
     - ``req.idle`` is never reported while an operation waits to be
       accepted.
     - None, because ``req.idle`` is built from the same register
   * - ``f_move_locked_kept``
     - Once a publish or clear of the watched slot is listed, no write to the
       slot is sent.
     - ``a_move_dest_unlocked``
   * - ``f_move_locked_unmoved``
     - Once the watched slot is listed, no move that takes its entry from it
       is loaded into the operation register. It is checked at the load
       because the move that empties the slot may still wait there when the
       publish is listed.
     - ``a_move_source_unlocked``
   * - ``f_write_fits``
     - With a filled table, every slot write fits in the model's slot.
     - None, a check of the harness
   * - ``c_move_publish``
     - Cover: a publish is listed for the watched slot while it holds another
       valid key.
     - None
   * - ``c_move_complete``
     - Cover: a completed single-width move. The watched slot has been listed
       and its entry accepted at the other shadowed slot, in either order.
     - None
   * - ``c_move_half``
     - Cover: a completed half move. The watched slot holds a double-width
       half, which has been accepted at the other shadowed slot, its partner
       has been relinked to that slot, and the watched slot has been listed.
     - None
   * - ``c_move_two``
     - Cover: a move of a path of two entries is accepted.
     - None
   * - ``c_move_replace``
     - Cover: a move replaces the valid entry of the watched slot after that
       entry was copied to the other shadowed slot. A partner relink does not
       count.
     - None

A bounded run checks every property in steps 0 to its depth less one, and a
cover run stops at the first step that reaches each cover. The covers show
how far a bounded run reaches. At bound 1, ``moves_cover`` reaches
``c_move_publish`` in step 20, ``c_move_complete`` in step 21 and
``c_move_half`` in step 29, so ``moves`` at depth 30 includes the shortest
completed single-width move and the shortest completed half move, and every
other trace of that length. ``single`` is the same proof at depth 22, which
still includes the shortest completed single-width move and is short enough
for CI. The list room check before a move takes a cycle, which is why these
depths are one more than the walk alone needs. At bound 1
``f_move_before_break`` meets only partner relinks.

With the filled table, ``replace_cover`` reaches ``c_move_two`` in step 28
and ``c_move_replace`` in step 29, so ``replace`` at depth 30 includes the
shortest walk of two moves, and ``f_move_before_break`` is proved on the move
that replaces the entry that the previous move copied, for every trace of
that length. The trace below was found at depth 29 before the list room
check, so its cycles are one earlier than those of this tree.

For example, in the trace of ``c_move_replace`` the table holds key 0 at
index 8 of table 3, key 1 at index 7 of table 1, key 10 at index 0 of table 2
and a pair at index 0 of tables 3 and 0. Key 11, whose slots are index 0 in
tables 0 to 2 and index 8 in table 3, is taken in cycle 1 at bound 2. Its home
read returns uncorrectable errors in tables 0 to 2, so only key 0 can move.
The first walk step reads key 0's slots and finds key 1 at its slot in table
1, and the second reads key 1's slots and finds index 6 of table 3 free. Key 1
is written there in cycle 26 (the second shadowed slot), and key 0 is written
over key 1's old slot in cycle 27 (the watched slot), which is the replace. A
clocked property samples the cycle before its step, so the run reports the
cover in step 28. The solver uses the free ECC flags to keep each walk step to
one member, which is legal and keeps the walk short.

``bmc`` runs with free lanes (free ``op_ready`` and quad read answers up to
four deep) at kick-out bounds up to 2 and free slots, at depth 22. Its
environment is wider, but with free lanes the covers reached only
``c_move_publish`` (step 19) within that depth and no completed move.

The simulation twins check the engine's own view of the same rules in every
test (each move writes the slot that the previous move emptied, and no move
reads from or writes to a slot that has a pending or landing write), so they
also cover commits, aborts and deletes, which the proof leaves out.
``a_move_before_break`` is the twin of ``f_move_before_break``. The checker
keeps what the lanes hold in every slot that the current message has read or
written, and a write that replaces a valid entry must find the same entry
already written to another slot that still holds it, unless it only relinks a
partner half. We checked that it fires on a planted fault in a scratch copy of
the tree: the move in ``S_MOVE`` was made to clear the entry's old slot
instead of writing the entry to its new one. The cuckoo unit test then failed
at seed 1. ``a_move_before_break`` fired on the first such clear, which the
testbench's own check of the lanes reported in cycle 9,733 as a lost key, and
no other assertion of the checker fired.

Faults in the moves
~~~~~~~~~~~~~~~~~~~

To show that ``replace`` can fail, we ran it against two deliberate test bugs
in the moves of ``ar_cuckoo_frontier.sv``. Each is applied to a copy of the
tree under the build folder and never to ``rtl/``. ``make
formal-cuckoo-replace-fault`` takes the rows of ``formal/faults.tsv`` one at a
time, copies the tree, replaces the one line that holds the row's old text and
runs ``replace`` on the copy (``formal/fault.sh``). A row is caught only when
the proof fails with a counterexample. A pass, an error or a run past
``FAULT_TIMEOUT`` (5,400 s) fails the target.

Both rows were run on commit dda030b, one after the other, on the shared
machine at a load average of about 20 to 30, and the target took 2,877 s.
Without a fault, ``replace`` then passed on the same commit in 1,736 s (1,752)
at a load average of about 12.

.. list-table:: Deliberate test bugs of ``replace`` on commit dda030b
   :header-rows: 1
   :widths: 8 26 36 30

   * - Row
     - Old text
     - New text
     - Result and time (s)
   * - ``f01``
     - ``move_entry = path_entry;``
     - ``move_entry = move_last ? path_entry : '0;``
     - FAIL, ``f_move_one_owner`` in step 27, 1,370 (1,351)
   * - ``f02``
     - ``move_entry = path_entry;``
     - ``move_entry = move_ptr_q == '0 ? path_entry : '0;``
     - FAIL, ``f_move_before_break`` in step 28, 1,482 (1,485)

``f01`` sends an empty entry in place of every move write but the last of a
walk. We meant it for the walk of two moves, but the solver found a shorter
trace through a half move, whose own write comes before its partner's relink.
In that counterexample a half at index 6 of table 0 is written empty to index
3 of table 2 in cycle 25, its partner is relinked to that slot in cycle 26,
and the new key is listed for index 6 of table 0 in the same cycle while the
half is held in no other slot.

``f02`` sends an empty entry only for the path entries after the first. Every
walk of one move, half moves included, is left intact, and only the move that
replaces an entry that the previous move should have copied is broken. Its
counterexample is the walk of two moves of the ``c_move_replace`` trace. Key 4
at index 5 of table 3 is copied to index 5 of table 1 as an empty entry in
cycle 26, and key 10 is written over key 4 in cycle 27, while key 4 is held in
no other slot.

The bounded tasks write a counterexample's VCD by simulating its witness
(``vcd_sim``). When the solver was asked for every signal instead, a first run
of ``f01`` had written less than half of its trace 25 minutes after the
failure was found, and we stopped it.

Walk phase
----------

The frontier's walk phase (``phase_q``) tells a walk step whether its reads
are partner reads. Every decision step loads it, and only the walk states, the
next-step state and the walk's evaluation register act on it, so its reset
value is never used. ``ar_cuckoo_phase_fv`` proves the first half of that by
k-induction on the whole engine at ``TABLE_SHIFT`` = 10, with every input free
(the batch handshake, aborts and landings included) and a reset in the first
cycle. The second half can be read from the RTL, because every other use of
the phase is gated by one of those states.

.. list-table:: Walk phase properties
   :header-rows: 1
   :widths: 24 50 26

   * - Property
     - Statement
     - Simulation twin
   * - ``f_phase_loaded``
     - The engine is in a walk state or the next-step state only after a
       decision step since reset.
     - None
   * - ``f_evaluation_loaded``
     - The walk's evaluation register is valid only after a decision step
       since reset.
     - None

Inductive invariants
--------------------

The deep state of these units (long delay lines, 128 waiting results, 16 booked
writes) rules out plain bounded proofs from reset, which stalled below 20
cycles. Each harness therefore also asserts invariants (``f_inv_*``,
``f_context_inv_*``, ``f_context_mark_*`` and ``f_release_inv_*``) that tie its
own counters to the design's registers. For example, every slip FIFO entry is
between 1 and 16 cycles old and older than the one behind it, and every issued
wave entry is booked for its slot's cycle plus its stage. They are checked like
any other property, so a wrong invariant fails the proof rather than weakening
it. They read the design's internal registers by name, and packed copies of its
arrays through the bound ``*_view_fv`` modules. A renamed register or a changed
pipeline in ``ar_lane_ctrl``, ``ar_lane_fifo`` or ``ar_tmem_wave`` therefore
needs the invariants updated, and the failing induction step shows which. The
invariants are lemmas of the proofs, so they have no simulation twins.

Runs
----

Every run uses the ``smtbmc`` engine with Bitwuzla, which closed the
inductions where Yices and ABC's ``pdr`` had not finished after ten minutes.
The depth of each run is stated in its ``.sby`` file. For a k-induction it is
the length of the induction step and bounds nothing.

The results below are from commit 1306a10, on a machine of 8 cores shared
with layout, synthesis and coverage runs at a load average of 15 to 30. Each
time is the wall clock of one run as its result line gives it, with the CPU
time of its processes, as SymbiYosys reports it, in parentheses. ``make
formal-ci`` ran its eleven runs eight at a time (make's default on this
machine) and took 1,506 s of wall clock.
The other runs were made one at a time with ``make -j 1`` and their result
targets (``build/formal/RUN.result``), which are the targets that ``make
formal`` and ``make formal-cuckoo-replace`` are built from.

.. list-table:: Proof runs on commit 1306a10
   :header-rows: 1
   :widths: 26 26 14 34

   * - Run
     - Sizes
     - Depth
     - Result and time (s)
   * - ``ar_lane_ctrl-issue``
     - Package sizes
     - 3
     - PASS, 145 (30), ``formal-ci``
   * - ``ar_lane_ctrl-context``
     - Package sizes
     - 3
     - PASS, 1,366 (596), ``formal-ci``
   * - ``ar_lane_ctrl-mark``
     - Package sizes
     - 3
     - PASS, 536 (116), ``formal-ci``
   * - ``ar_lane_ctrl-release``
     - Package sizes
     - 3
     - PASS, 1,497 (720), ``formal-ci``
   * - ``ar_lane_fifo-depth4``, ``-depth32``
     - Depth 4 and 32, two data bits
     - 3
     - PASS, 9 and 53 (1 and 8), ``formal-ci``
   * - ``ar_lane_fifo-depth64``, ``-depth128``
     - Depth 64 and 128, two data bits
     - 3
     - PASS, 44 and 282 (42 and 280), own result targets
   * - ``ar_tmem_wave-prove``
     - Package sizes, any stage up to 63
     - 4
     - PASS, 1,396 (621), ``formal-ci``
   * - ``ar_frr_live-prove``
     - Package sizes (4,096 map bits, 16 reads per lane)
     - 2
     - PASS, 701 (220), ``formal-ci``
   * - ``ar_frr_log-prove``
     - Depth 64, one picked bit of the 45-bit entry
     - 3
     - PASS, 383 (79), ``formal-ci``
   * - ``ar_cuckoo_phase-prove``
     - ``TABLE_SHIFT`` = 10, package sizes otherwise
     - 4
     - PASS, 39 (37), own result target
   * - ``ar_cuckoo_move-single``
     - ``TABLE_SHIFT`` = 10, 4 key bits, kick-out bound 1, idle lanes, free
       slots
     - Bounded at 22
     - PASS, 127 s on commit 5e5d3fc, ``formal-ci``
   * - ``ar_cuckoo_move-single_cover``
     - As ``-single``
     - Cover to 22
     - PASS, 115 s on commit 5e5d3fc, ``formal-ci``. ``c_move_publish`` in
       step 20, ``c_move_complete`` in step 21
   * - ``ar_cuckoo_move-moves``
     - As ``-single``
     - Bounded at 30
     - PASS, 637 s on commit 82c7f27, own result target
   * - ``ar_cuckoo_move-moves_cover``
     - As ``-single``
     - Cover to 30
     - PASS, 259 s on commit 82c7f27, own result target. ``c_move_publish``
       in step 20, ``c_move_complete`` in step 21, ``c_move_half`` in step 29
   * - ``ar_cuckoo_move-bmc``
     - As ``-single``, kick-out bound up to 2, free lanes
     - Bounded at 22
     - PASS, 416 (423), own result target
   * - ``ar_cuckoo_move-replace``
     - As ``-single``, kick-out bound up to 2, filled table
     - Bounded at 30
     - PASS, 675 s on commit 82c7f27, ``formal-cuckoo-replace``
   * - ``ar_cuckoo_move-replace_cover``
     - As ``-replace``
     - Cover to 30
     - PASS, 312 s on commit 82c7f27, ``formal-cuckoo-replace``.
       ``c_move_two`` in step 28, ``c_move_replace`` in step 29

We checked each induction harness against planted faults (a stage-0 write
left undelivered, a write booked one cycle late, a slack limit one cycle
loose, the epoch stepped at the first slot, a result ripening a cycle early,
a FIFO stage overfilled, a failover log that reports full one entry early, a
log push for every event whether or not it changes its bit), and every one
failed its proof.

CI set
~~~~~~

``make formal-ci`` runs nine of the twelve k-inductions, longest first, then
the insert engine's ``single`` and ``single_cover`` tasks, and it is part of
the test command that CI runs. The lane FIFO runs at depths 64 and 128 repeat
the proof of depths 4 and 32 on a larger FIFO and stay in ``make formal`` to
keep CI within its time on two cores. So do the insert engine's ``moves``,
``bmc`` and ``replace`` tasks with their covers, which took 4,846 s together,
and the walk phase proof.

The limit of 1,800 s per run assumes that each proof gets a core of its own,
as make's job slots give it. On this tree, with eight runs at a time on a
shared machine, the longest took 1,497 s. An earlier run under a load average
of 35 to 70 left three proofs at the then limit of 3,600 s without an answer.
A proof that runs out of time is unproved and fails the target.

``make formal`` was not run as one command on this tree, but each of its 19
runs passed above. The eight runs outside the CI set took 5,211 s one at a
time, 2,601 s of it in the two replace runs, so ``make formal`` run as here
(the CI set eight at a time, then the rest one by one) takes about 6,700 s on
this machine under this load. With make's default of one run per core the
deep insert engine runs go side by side, and the solver of ``replace_cover``
alone held about 4 GB.

What is left out
----------------

The failover bound is proved on the liveness map. That the resolver reads the
map at ``ST_LIVE`` after issue is an assumption of the proof, covered by the
resolver's elaboration check and the FIB unit tests.

The insert engine proof is bounded, runs at small sizes and covers
single-width inserts within one open batch. Commits, aborts, deletes,
repairs, double-width messages and the landing locks are left to the
simulation twins, the insert engine unit test and the cuckoo move models
(``doc/cuckoo_model.rst``). Sixteen distinct keys are an assumption of every
task (``a_key_small``, ``a_wide_keys``). The kick-out bound is at most 1 in
``single`` and ``moves`` and at most 2 in ``replace`` and ``bmc``
(``a_kick_small``), so walks of three moves or more, and a second walk after
the first, are checked only by the simulation twins. The shortest replace
needs the first message of the run, taken in cycle 1, so ``replace`` does not
see a walk of two moves that starts from slots that an earlier message of the
batch moved or listed.

Idle lanes are a narrower environment than free ones. A lane that is slow to
take an operation or to answer a read only delays the engine in the proof's
terms, but such traces are checked only up to depth 22 by ``bmc`` and
otherwise by the simulation twins. Two facts that the proof leans on are
outside it: the update parser starts a commit only on ``req.idle``, and a lane
performs the commit wave after the ordinary operations queued before it.

Reset is applied in the first cycle only. A reset in the middle of traffic is
covered by the reset tests in simulation.

The table memory's dispatcher is not in the wave proof. Its barrier rule and
the stage at which keys read each RAM are assumptions there, and the
simulation checks both (``a_wave_ready_clear``, ``a_key_read_stage``). The
configuration registers, which waves also write, are not covered by the
ordering properties, because the bound checker sees no key read for them.

Payload is tracked only as far as the properties need it: tags, epochs and
stamps in the lane controller, the address of the watched wave write, and two
bits of FIFO data. The result fields from the pipeline and the wave write data
are not compared.

Running
-------

``make formal`` runs every task of every ``formal/*.sby`` file, 19 runs,
each in its own folder under ``build/formal``, and prints one line per run.
The target fails unless every run ends in PASS, so a failed, undecided or
timed-out proof (``FORMAL_TIMEOUT``, 3600 s by default) fails it. ``make
formal-ci`` runs the CI set (see Runs) with a limit of 1,800 s per run
(``FORMAL_CI_TIMEOUT``) and fails in the same way. ``make
formal-cuckoo-replace`` runs the insert engine's ``replace`` and
``replace_cover`` tasks alone, which ``make formal`` also includes.
``make formal-cuckoo-replace-fault`` runs ``replace`` against each
deliberate test bug of ``formal/faults.tsv`` (see Faults in the moves) and
fails unless every one of them fails the proof.

make runs as many proofs at a time as the machine has cores, unless ``-j``
says otherwise. The solver of a deep insert engine run holds up to 4 GB, so
on a shared machine ``make -j 1`` keeps those runs from going side by side.
