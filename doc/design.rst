Araucaria-FIB design
====================

Each lane is a pipeline that never stalls once a key has been issued into
it. A key enters the lane controller, waits at most 16 cycles in the slip
FIFO, and is issued as one slot at the head of the pipeline. From there it
passes the key builder, the LPM search columns, the result builder and the FIB
resolver at fixed stages, and its result waits in the result FIFO until it is
released 72 cycles after the key was accepted. Every lane holds its own copy
of every lookup table, so the two lanes never compete for a RAM port.

Table writes use the RAM cycles that keys leave free. A commit is the one
exception: its in-place writes ride a short run of empty slots (the wave)
through the pipeline, so each write reaches its RAM in exactly the cycle in
which the first key of the new epoch would have read it. That is what makes a
commit atomic in a lane without stopping lookups.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Module
     - Instances
     - Job
   * - ``ar_lane_ctrl``
     - per lane
     - Slip FIFO with acceptance stamps, slot issue, wave admission, epoch
       stamping, credits, result FIFO and fixed-latency release
   * - ``ar_key_builder``
     - per lane
     - Profile choice, byte select and masks over the header vector, CRC
       hashes
   * - ``ar_lpm_pipe``
     - per lane
     - Root node compare and eight search columns
   * - ``ar_result_builder``
     - per lane
     - Precedence merge and the default unit
   * - ``ar_fib_resolver``
     - per lane
     - Path list, ECMP group, both member rows, the chosen pair, adjacency
   * - ``ar_frr_selector``
     - per lane
     - Candidate order, liveness reads, scores and the fast-reroute choice
   * - ``ar_table_mem``
     - per lane
     - Every lookup RAM and configuration register of the lane, SECDED,
       per-RAM operation service, the wave path, carve map and clearing
   * - ``ar_update_engine``
     - shared
     - Update stream parser, per-lane operation queues, commit sorting and
       completion records
   * - ``ar_live_map``
     - shared
     - Liveness bitmap, its read ports for both lanes and the change
       detection for the failover log
   * - ``ar_fo_log``
     - shared
     - Failover log FIFO and overflow count
   * - ``ar_csr``
     - shared
     - AXI4-Lite registers, counters, interrupts and indirect reads

Units talk through SystemVerilog interfaces (``rtl/if``). The package
``ar_pkg`` holds every width, table identifier, word format and stage offset,
so the search units and the table memory agree on where each RAM is read.

Stage map
---------

Stage 0 is the cycle in which the lane controller's slot register shows the
slot. A RAM read "at stage S" presents its address from a register in cycle
S, the RAM wrapper registers the macro output in cycle S + 1, and the table
memory corrects the word in cycle S + 2, where the reader also compares and
registers the next address. A search column therefore costs three cycles.

.. list-table::
   :header-rows: 1

   * - Stage
     - Read or event
   * - 0
     - VRF binding, port binding, both root tables
   * - 2
     - Profile registers, after the binding data returns
   * - 4
     - LPM key and ACL key ready, root node compare
   * - 5
     - Hashes ready, search column 1
   * - 8 to 26
     - Search columns 2 to 8, three cycles apart
   * - 29
     - LPM result of column 8 ready
   * - 29 to 33
     - Reserved for the ACL rule read and check
   * - 34
     - Source results meet, result configuration
   * - 35, 38, 41
     - Path list, ECMP group, both member rows
   * - 43
     - Liveness bits of the eight candidates, scores
   * - 44
     - Fast-reroute choice, both-down policy
   * - 45
     - The chosen pair
   * - 48
     - Adjacency
   * - 51
     - Result into the result FIFO

A key is accepted in cycle ``a``, issued between ``a + 1`` and ``a + 17``,
and its result reaches the result FIFO one cycle after stage 51, so no later
than ``a + 69``. The release at ``a + 72`` leaves three cycles of margin in
the budget for later timing repairs without a change of the specification.

We read both root tables at stage 0 because the family is only known once the
profile has been read. That moves the root compare to stage 4 and saves three
cycles against reading the family first.

Fast reroute
------------

The member table is kept in two read copies, so the hashed row and the
partner row of a key are read in the same cycle at stage 41. Their words come
back corrected in cycle 43. In that cycle the selector puts the eight slots in
candidate order, sends the 16 liveness indices to the map and computes the
eight scores, and registers all of it. Cycle 44 decides: the alive flags, the
hashed member, the highest score among the alive candidates (a three-level
tree, earlier candidate on a tie) and the both-down policy. Only the chosen
pair is read, at stage 45, and its primary or backup adjacency index is
registered in cycle 47 for the adjacency read at stage 48.

We keep the liveness indices in the member slot rather than in the pair for
this reason. With the indices in the pair, liveness could only be
known after every candidate's pair had been read, which needs eight pair
copies. The price is the software rule that a slot and the pair it names
agree on their links.

The score is a highest-random-weight choice. A flow whose hashed member dies
moves to the alive candidate with the highest score for that flow and pair,
so the flows of one dead member spread over the others, and no other flow
moves. The mix is a CRC, which is linear, followed by two 8-bit additions,
which break the linearity. A pure CRC score gives a winner that depends on
the highest differing bit of the candidates' scores, and a few candidates
then take most of the flows.

The liveness map sits in ``ar_live_map`` between the lanes as 4,096
registers. An event is registered in the cycle it is accepted and written one
cycle later, so a read in cycle ``t`` sees every event accepted up to
``t - 2``. Each lane reads 16 bits combinationally in cycle 43, straight from
the corrected member words. That path is the ECC correction, a 4:1 slot
rotation and a 4,096:1 multiplexer, and it ends at the selector's registers.

The failover log compares each registered event with the map bit in the
cycle after acceptance. By then the map holds every earlier event, so two
events to one bit in consecutive cycles are judged in order. Entries go into
a 64-entry FIFO on a 1R1W RAM. A clear resets the FIFO's pointers, which is
why an entry due in that cycle is lost. The map words are readable by the
register block so software can rebuild its copy after an overflow.

Commit wave
-----------

The update engine buffers a commit's in-place writes, sorts them by stage
(keeping message order for equal stages) and sends them to each lane's
operation queue as one group behind the batch's shadow writes. The table
memory treats the group as a barrier. It waits until every pending operation
of the lane has been performed, loads the group, and asks the lane controller
for ``W`` wave slots.

The lane controller starts the wave only when the oldest waiting key can
still be issued within its 16-cycle slack after the wave (design review
finding R1). It then issues ``W`` consecutive wave slots and advances the lane
epoch with the last one. Write ``k`` of the wave, aimed at a RAM read at stage
``S``, is performed in cycle ``t + k + S``, where ``t`` is the first wave
slot's cycle. Every key issued before the wave reads that RAM earlier, and
every key issued after it reads it later. Because both ``k`` and ``S`` rise
through the sorted group, the deliveries fall in distinct cycles and one
delivery path per lane suffices.

Wave writes do not use the pending-operation registers. They go straight to
their RAM in their own cycle, and an ordinary operation on a RAM waits while
the wave buffer still holds a write for that RAM, so a shadow write of the
next batch can never overtake the wave. The barrier of a commit also waits
until the previous wave has left the buffer. Both rules came out of the
commit protocol model (``doc/commit_model.rst``). Note that a ready wave can
wait for the whole of a key burst without gaps, because keys have priority
within their slack, so under a long burst a commit takes effect late but
never stops a key.

For example, a commit that rewrites an IPv4 root word (stage 0) and a
path-list entry (stage 35) becomes a two-slot wave. If the first wave slot is
issued in cycle 1000, the root write lands in cycle 1000 and the path-list
write in cycle 1036. A key issued in cycle 999 reads the old root in cycle 999
and the old path list in cycle 1034. A key issued in cycle 1002 reads the new
root in cycle 1002 and the new path list in cycle 1037.

Table memory
------------

Every RAM of a lane, and each bank of a search column, has its own
pending-operation register. The dispatcher moves the head of the lane's
operation queue into the register of its target, and the RAM performs it in
any cycle in which no key reads it. Operations on one RAM therefore stay in
order, while banks written together each get all of their own free cycles
(design review finding R6). A fill holds its run length in the pending
register and writes one word per free cycle.

Words are stored with SECDED check bits over segments of at most 64 data
bits. The check bits are generated on every write and checked on every read,
so no other unit sees them. A corrected error is counted, and an
uncorrectable one turns the key's result into an error punt and is logged.

The carve map gives each bank of a search column to the LPM or the ACL. A read
by the other owner returns a zero word, which is an empty node.

After reset the table memory writes every word of every RAM to zero with
valid check bits, all RAMs in parallel, before any port accepts a transfer.

Sizes
-----

At full size a lane holds search columns of 512, 512, 1K, 1K, 2K, 4K, 16K and
16K rows per bank, four banks each, which is 167,936 node words. Columns 7 and
8 are twice the depth of the original plan so that two full IPv4 trees fit at
once: adding or removing a covering prefix in a full table changes intervals
in nearly every leaf, and the only atomic way to do it is to build the second
tree in shadow and switch the root word in the commit. With one bank per
column given to the ACL, 125,952 words remain for the LPM, against about
83,000 for two IPv4 trees with leaves 90% full.

The ``TABLE_SHIFT`` parameter shrinks the big tables by a power of two for
simulation. The formats and the address fields do not change.
