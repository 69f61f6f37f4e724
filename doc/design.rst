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
     - two per lane
     - Root node compare and eight search columns, once for the destination
       and once for the reverse-path check
   * - ``ar_rpf_check``
     - per lane
     - RPF map and set reads, the verdict and its delay to the result format
   * - ``ar_em_engine``
     - per lane
     - Exact-match table reads, single and pair compares, stash compare,
       priority
   * - ``ar_em_stash``
     - shared
     - The 64 stash entries and each lane's valid bits
   * - ``ar_acl_pipe``
     - per lane
     - Rule-set root, ACL walk through the ACL banks of the eight search
       columns, rule check
   * - ``ar_acl_count``
     - per lane
     - ACL hit counters and their read-modify-write pipeline
   * - ``ar_result_builder``
     - per lane
     - Precedence merge and the default unit
   * - ``ar_fib_resolver``
     - per lane
     - Path list, ECMP group, both member rows, the chosen pair, adjacency,
       and the result format, where the RPF verdict is applied
   * - ``ar_frr_selector``
     - per lane
     - Candidate order, liveness reads, scores and the fast-reroute choice
   * - ``ar_table_mem``
     - per lane
     - Every lookup RAM and configuration register of the lane, SECDED,
       per-RAM operation service, the wave path, carve map, clearing, the
       exact-match quad read, hit-counter reads and the scrubber. The RPF
       roots, map and sets sit in ``ar_tmem_rpf``
   * - ``ar_update_engine``
     - shared
     - Update stream parser, per-lane operation queues, commit sorting and
       completion records
   * - ``ar_cuckoo_insert``
     - shared
     - Exact-match insert, delete and repair: the walk, moves, locks, stash
       allocation and the batch's exact-match commit writes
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
     - VRF binding, port binding, both root tables, both RPF root tables
   * - 2
     - Profile registers, after the binding data returns
   * - 3
     - ACL rule-set root registers
   * - 4
     - LPM key and ACL key ready, LPM root node compare, ACL root
       instruction
   * - 5
     - Hashes ready, search column 1, the four exact-match tables
   * - 7
     - Exact-match entries return, stash compare
   * - 8, 9
     - Exact-match table compares, then priority
   * - 8 to 26
     - Search columns 2 to 8, three cycles apart, each read by the LPM, ACL
       and RPF walks
   * - 29
     - LPM result of column 8 ready, the four ACL rule copies
   * - 30
     - RPF leaf registered, RPF map
   * - 33
     - RPF set, for strict checks with a usable map entry
   * - 36
     - RPF verdict registered, checked and failed counts
   * - 32, 33
     - ACL rule check, then the pick of the lowest matching rule
   * - 34
     - Source results meet, result configuration, ACL hit counters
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
   * - 50
     - Result format: the walk's result and the RPF verdict meet
   * - 51
     - Result into the result FIFO

A key is accepted in cycle ``a``, issued between ``a + 1`` and ``a + 17``,
and its result reaches the result FIFO one cycle after stage 51, so no later
than ``a + 69``. The release at ``a + 72`` leaves three cycles of margin in
the budget for later timing repairs without a change of the specification.

We read both root tables at stage 0 because the family is only known once the
profile has been read. That moves the root compare to stage 4 and saves three
cycles against reading the family first.

Reverse-path check
------------------

The reverse-path check is a second LPM walk on the source address, run in
the same lane and the same cycles as the destination walk, followed by two
reads that turn the source's route into a verdict. The lane therefore still
takes one key per cycle and answers in 72 cycles, with the check on or off.

The key builder cuts the RPF address from the header at ``rpf_offset`` in
the same stage as the LPM address and hands the profile's RPF settings and
the ingress port along with it. A second ``ar_lpm_pipe``, built with its RPF
parameter, walks the RPF roots and the RPF banks of the columns. It is the
destination pipeline unchanged, except that it takes the RPF address and
enable and hands its leaf over at stage 30 instead of waiting for the merge
at stage 34. Both RPF root words are read at stage 0 for every key, like the
destination roots, because the profile is not known yet. Their errors are
counted and logged like any other, but they turn only a key whose check is on
into an error punt (design review U3).

Each search column now has three read ports. The carve map gives every bank
one owner (destination, ACL, RPF or none), decoded per port and per bank in
the address cycle, so the address of a bank is an AND-OR of the three port
rows and every bank still sees at most one key read per cycle. A port that
addresses a bank it does not own gets the zero word of an empty node, as the
ACL and LPM ports did before. The two-bit owner per bank lets the large last
columns be split between the destination and RPF trees while the ACL program
uses the earlier columns (design review U1).

``ar_rpf_check`` reads the RPF map at stage 30 for a path leaf of a key with
the check on, registers the entry when it returns, and reads the port set at
stage 33 only for a strict check whose entry is valid and allowed. The
verdict is registered at stage 36 and then waits in a short delay line to
stage 50, where the FIB resolver formats the result. The order there is
fixed by the specification: an error punt, from any read including the
check's own, wins; a drop keeps its reason; and only then does a failed
check drop, punt or mark the result. Putting the verdict at the very end
means the merge, the default unit and the walk need no change, and the
check never reads a FIB table. The price is that the default unit's
round-robin count advances at the merge for a key whose only error is an RPF
error, which the specification states.

Capacity with the check on
~~~~~~~~~~~~~~~~~~~~~~~~~~

With the check on, the destination tree and its RPF replica need the same
nodes when nothing merges, so the last columns are split between them and the
ACL program takes the banks that are left. The harness's table builder keeps
internal nodes full, so a tree of ``n`` intervals needs, level by level from
the root, the word counts below (the root itself is in the root table).

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Tree
     - Node words below the root, per level
     - Leaves
   * - IPv4, up to 262,144 intervals
     - 8, 64, 512, 4,096, 32,768 (37,448)
     - two 16K-row banks
   * - IPv4, 262,145 intervals
     - 8, 16, 72, 520, 4,104, 32,776 (37,496, one level more)
     - more than two 16K-row banks
   * - IPv6, up to 65,537 intervals
     - 4, 8, 20, 68, 260, 1,028, 4,100, 16,388 (21,876)
     - column 8, two banks

``make capacity`` loads these carvings, with owners of banks 0 to 3 given as
D (destination), R (RPF) and A (ACL):

* IPv4: columns 1 and 2 AAAA, columns 3 to 6 DRAA, column 7 RRAA, column 8
  DDAA. The ACL gets 86,016 words, of which the 8K rules in 16 sets used
  48,225.
* IPv6: columns 1 to 7 DRAA, column 8 DDRR. The ACL gets 51,200 words, of
  which the run used 43,135, with columns 6 and 7 at 98% and 94%.

128K random IPv4 prefixes give about 225K intervals and fit, but 128K
prefixes that touch nowhere give 262,145 intervals, one more than two banks of
leaves hold, and their tree needs a sixth level. No carving tried holds both
trees of that size beside the 16 rule sets (README, known issues).

Repointing
~~~~~~~~~~

The map is indexed by the path list, not by the set, so software repoints
both the forwarding and the check of every prefix behind a path list with
two in-place writes in one commit (design review U2). The RPF tables are
written at their read stages like every other table, so commit waves need no
new rule: the map at stage 30 and the sets at stage 33 sit between the ACL
rules (29) and the result configuration (34) in the wave's stage order.

Fast reroute
------------

The member table is kept in two read copies, so the hashed row and the
partner row of a key are read in the same cycle at stage 41. Their words come
back corrected in cycle 43. In that cycle the selector sends the 16 liveness
indices to the map and computes the eight scores with the slots where they
sit in the rows, then rotates the results into candidate order and registers
them. The rotation comes last because its select, the hashed slot, is
registered a cycle ahead from the hash of the key at stage 42, while the
member words come late. The two score additions fill most of that cycle,
so the compares wait for cycle 44. It compares all 28 pairs of registered
scores side by side and then decides: the alive flags, the hashed member, the
highest score among the alive candidates (earlier candidate on a tie) and the
both-down policy. Each compare merges bit pairs from the top, because
synthesis builds ``>`` as a chain. Only the chosen pair is read, at stage 45, and its primary
or backup adjacency index is registered in cycle 47 for the adjacency read at
stage 48.

We keep the liveness indices in the member slot rather than in the pair for
this reason. With the indices in the pair, liveness could only be
known after every candidate's pair had been read, which needs eight pair
copies. The price is the software rule that a slot and the pair it names
agree on their links.

The score is a highest-random-weight choice. A flow whose hashed member dies
moves to the alive candidate with the highest score for that flow and pair,
so the flows of one dead member spread over the others, and no other flow
moves. The mix is a CRC, which is linear, followed by two 8-bit additions,
which break the linearity. Because the CRC is linear, we split it into the
CRC of ``{h, 0}``, formed and registered a cycle ahead from the hash, and
the CRC of the pair alone, so only a 14-bit XOR tree follows the corrector. The additions
are written with prefix carries, because synthesis builds ``+`` as a ripple,
but synthesis still maps them to full-adder chains (``doc/timing.rst``), and
the scores are registered before they are compared. A pure CRC score gives a winner that depends on
the highest differing bit of the candidates' scores, and a few candidates
then take most of the flows.

The liveness map sits in ``ar_live_map`` between the lanes as 4,096
registers. An event is registered in the cycle it is accepted and written one
cycle later, so a read in cycle ``t`` sees every event accepted up to
``t - 2``. Each lane reads 16 bits combinationally in cycle 43, straight from
the corrected member words. That path is the ECC correction, a 4,096:1
multiplexer and the 4:1 rotation into candidate order, and it ends at the
selector's registers.

The failover log compares each event with its map bit in the cycle it is
accepted. The map then still lacks the event accepted one cycle earlier,
which sits in the event register, so we take that event's state when it names
the same bit. Two events to one bit in consecutive cycles are therefore
judged in order. The change is registered and pushed in the next cycle. We
compare at acceptance rather than at the push, because the 4,096:1 read of
the map in front of the log's write enables made the push cycle too long for
the clock. Entries go into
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

Exact-match lookup
------------------

The key builder's hashes are registers at stage 5, so the engine sends their
low bits straight to the four table read ports. Nothing is compared in stage
7, when the corrected entries arrive late from the SECDED decoders. The
entries are registered and compared in stage 8, four 160-bit compares beside
the class, width, half and partner checks. Stage 9 forms the pairs, picks the
lowest table and merges the stash answer, and the result then rides a shift
register to stage 34.

The stash has no read port to wait for. Its entries and valid bits are
registers, so stage 7 compares the key with all 64 entries at once and stage
8 picks the lowest hit and its result. The 296-bit compare and the 64-way pick
each get a cycle of their own, because the key fans out to all 64 comparators
before the compare can start.

The stash is one register array shared by both lanes. A lane's table memory
reports each valid-bit operation it performs, and ``ar_em_stash`` applies it
in that cycle, so a key at stage 7 in the next cycle sees it. The insert
engine writes entry data only while the entry is invalid in both lanes, which
is why no key can see an entry change under it. A key that hit entry ``i`` at
stage 7 reads its result at stage 8, and a valid bit cleared in stage 7 lets
a new write land at the end of stage 8 at the earliest.

For a double-width key the partner check is split over the two stages. Stage
8 checks, for each table, that the entry's ``partner_index`` matches the
key's own index in the table it names. Stage 9 then only needs the 2-bit
table links to confirm that two halves name each other.

ACL pipeline
------------

The ACL walks a compiled program in the same columns as the LPM, in the
banks that the carve map gives it, and in lockstep with the LPM levels, so
column ``c`` is read at the same stage by both. The mechanism is the n-ary
comparison search over sorted boundaries and the pipelined instruction
program with skip from the thesis "Packet filtration in 100G networks"
(sections 5.1 and 5.2). A key whose next instruction is in a later column
rides through the columns in between without a read.

The root needs the rule set at stage 3, one stage before the keys, so the
key builder passes the profile's ``acl_set`` on its own signal
(``acl_root_set``). We mux the 16 root registers with it at stage 3, decode
the root's field offset to one-hot and register both. At stage 4 the field
is cut from the ACL key with a flat AND-OR, and the boundary compare (the
same digit tree as the LPM root) and the CRC run side by side. The column 1
address is registered at the end of stage 4.

Each column keeps the LPM's three cycles, and we fill the two cycles that
wait for the RAM (design review finding R8). In the address cycle the field
named by the parent's ``child_field`` is selected from the key, in the wait
cycle its CRC-16 is computed, and in the third cycle the corrected word
arrives and only the compare, the one-count and the OR into ``base`` are
left. Both field widths are compared side by side and the width picks the
index afterwards, as in the LPM. The ACL key (296 bits) travels with the
walk from stage 4 to stage 32.

A leaf's four candidates go to the four rule copies at stage 29, one copy
each, so the rules of a leaf cost a single read slot. The words are
registered when they arrive at stage 31, each candidate is checked in full at
stage 32 (the prefix masks, the two 16-bit range compares and the masked
byte), and stage 33 picks the matching candidate with the lowest rule number.
The result register feeds the source merge at stage 34.

Hit counters
~~~~~~~~~~~~

Each lane keeps 8K counters in a 1R1W RAM behind ``ar_ram_1r1w``, each word
SECDED-coded like the table words (50 data bits, 7 check bits). A hit and a
counter read go through one pipeline: the RAM is read in the entry cycle,
the word is registered in the next, checked and corrected in the third, the
add runs in the fourth and the new value is written in the fifth. Up to four
updates are therefore in flight when an operation reads the RAM, so we
compare its rule with the four operations ahead of it one cycle early and
take the youngest matching value instead of the RAM word (design review
finding R9).

The loop from the update register through the mux and the incrementer back
into that register is one cycle, which lets the same rule hit in every
cycle. To keep a 48-bit carry out of that loop, the counter is kept as a
24-bit low half, a 24-bit high half and a carry bit. A hit increments the low
half, stores the low half's carry out as the carry bit, and adds the carry
bit it found to the high half, so both halves are 24-bit increments side by
side and the carry lands one hit later. The value of a word is ``{high, low}
+ carry * 2^24``, which the read answer forms off the loop. For example, a
low half of 0xFFFFFF and a high half of 5 become low 0, carry 1 and high 5,
and the next hit makes them low 1, carry 0 and high 6. The carry bit is
stored in the RAM with the word, because the next hit on the rule can come
much later. The increments look the carry ahead in 8-bit groups
(``ar_acl_increment``). The unit test runs a second counter block with an
8-bit low half next to the real one, so the kept carry is taken often, and
the bound checker compares every hit's result with a plain 48-bit count.

Every operation writes its word back, so a corrected error is repaired by the
next operation on that counter. An uncorrectable word is replaced by a zero
count with the ``restarted`` bit set, which is the fiftieth data bit. A hit
keeps the bit, and the next read reports it as an uncorrectable error and
writes the word back without it. The read answer carries ``sbe`` and ``dbe``
to the table memory, which reports them like the flags of any indirect
read, so the counter errors reach ``ECC_LOG`` and the error counters without
a new path.

A read from the table memory (``ar_count_if``) waits in a four-entry queue
and takes the first cycle in which no hit enters. It writes back the value
it read, or zero for a read and clear, and answers on ``ret`` four cycles
after it entered. A hit is never held back, because keys do not stall. We did
not bound the read's wait. Taking a cycle from an unbroken stream of hits
means holding that cycle's hit, and under the same stream the held hit never
finds a free cycle of its own, so every such read would need one more held
hit. The wait is therefore bounded by the traffic (see the interface
specification, Hit counters). The table memory must keep at most four
requests outstanding, which the bound checker asserts.

After reset the counters write zero to every word, one per cycle, and hold
their ``init_done`` low meanwhile. The top level waits for it together with
the table memory before it opens the ports.

Exact-match insert engine
-------------------------

The insert engine is the only writer of the exact-match tables and the stash.
The parser hands it each insert, delete, repair and class limit write in
stream order, and it works on one message at a time. It reads the tables with
quad reads (``OP_EMQUAD``) that are queued in both lanes, so they only use
cycles that keys leave free, and it takes each answer from the lane that gives
it first, or from both lanes when that copy has an uncorrectable table
(``ar_emq_merge``, see Table memory). Moves are
ordinary ``OP_WRITE TBL_EM`` operations pushed into both lane queues, and
everything a lookup can see change (publishes, clears and stash valid bits)
is kept in the engine's pending list until the commit, when the list is
copied into the commit buffer ahead of the commit's own writes.

An insert first reads the key's four slots. When none is free it walks:
every occupant found in the previous step gets one quad read of its own four
slots, issued back to back, and the walk ends at the first free alternative
slot. If there is none, one occupant picked by a rotating pointer becomes the
next parent, and its three alternative occupants are the next step. A walk
step fails only when about nine slots are full (design review finding R10).
The walk never goes back to a step it has left, so a path through another
occupant of that step is not searched, and a key can go to the stash while a
longer path within the bound exists (see the interface specification, Insert
placement).
Nothing is written while the walk searches. The path is then executed from
its free end back to the key's slot, one move per cycle, so each entry is
written at its new slot before the write that overwrites its old slot. The
key itself is published by the commit.

A walk moves halves of double-width entries as well as single-width entries
(design review finding R3). A half holds only 160 key bits, and its other
slots are hashes of the whole key, so a step whose frontier holds halves first
reads each half's partner through the link in its side word, one quad read
per half, issued back to back like the step's other reads. The partner must
name the half back, have its class, read clean, and be neither listed, locked
nor on the path, or the half is not moved. Only then does the rotating pointer
pick the step's member, among the members that passed, and the step's reads
hash the whole key from both halves. A half may go only to a table other than
its own and its partner's, at the key's index there, and the path keeps the
partner's word beside it. Every moved half counts as one entry against the
kick-out bound.

When the path is executed, a moved half is written at its new slot with its
link unchanged, and the next operation rewrites the partner in place, in both
lanes, with its link naming the new slot. Only after that is the half's old
slot overwritten, by the next move or by the commit's publish. In each lane
the key hits through the old pair until the partner's write and through the
new pair from that write on, with the same result. The partner's write is one
write to one table in a cycle in which no key reads the tables, so each lane
switches between two keys, and the orphaned old half names a partner that no
longer names it, so it never hits. Make-before-break holds as for single
moves, because the lane performs the half, the partner and the overwrite of
the old slot in queue order.

We rewrite the partner with an ordinary write and not in the commit. A link
rewritten by the commit would leave the old half needed until the commit, so
every move between the new key and the half would have to wait for the commit
too, as a publish of its own. That costs an in-place write for each such move
and each partner, so walks that the bound allows would overflow the 16
in-place writes of a commit, and an insert would no longer cost the one
in-place write per half that software counts on to keep its commits within
16 writes. With the ordinary rewrite a half's move is complete before the
commit, like a single's: an abort leaves it in place, and the old slot, which
then holds a half that no partner names, is zeroed with the other vacated
publish slots.

A double-width key whose four slots hold no free pair walks to free the
slots it needs. With one slot free it keeps that slot and walks once from its
other three. With none free it walks twice: the first walk may use the bound
less one move, and the second starts from the key's slots in the three tables
other than the one where the first began and continues the same path with the
rest of the bound. The path query answers for the path's entries, the
partner slots of its halves and the first walk's free end, so the second walk
never touches a slot that the first walk's moves will write, and both are
searched before anything is written. The moves then run chain by chain, each
from its free end, and the commit publishes the key's halves in the two slots
where the chains began, half 0 in the lower table. If the second walk finds
no path, nothing has been written and the key goes to the stash.

Make-before-break only holds in a lane if the lane performs the four
exact-match tables' ordinary writes in queue order. We rely on the table
memory giving the four tables and their side RAMs one pending-operation
register, which is natural because every key reads all four in the same
cycle. The same goes for a commit write that is waiting for its slot: it
holds ordinary operations on all four tables (``SHARED_FREE`` in
``ar_tmem_copies``). If it held only its own table, a move into a held table
could be overtaken by a later move that overwrites the moved entry's old
slot, and the key would miss in that lane until the commit landed.

The walk treats a slot that is on its path, among the key's own slots or in
the step being expanded as neither free nor movable (``ar_cuckoo_walk``).
Locks are sampled as each quad read returns, and a lock that goes mid-walk
would otherwise let the walk re-expand an entry already on the path and plan
two entries into one slot. Presence, rewrites and deletes look at the slots
through the pending list (``ar_cuckoo_home``), so a slot with a pending
publish shows the new key and not the copy a move left there. Only the open
batch is in the pending list, so a delete still clears a slot published by an
earlier batch whose commit has not completed. A stash rewrite takes a fresh
entry unless the old one was set in the open batch.

The pending list holds at most 16 slot writes and doubles as the lock table
for the batch being parsed. Its registers are cleared in the cycle after a
commit is published, and in that cycle the engine already reports the list
as empty to the parser, so the parser's commit decision does not reach the
list registers. At the commit each entry is tagged with the
commit, and it stays in the lock table until that commit's completion record
is pushed. Up to 32 landing entries are held, and the engine stops taking
messages while the next batch could not fit. A stash reservation is released
the same way. When a batch is aborted, the publish writes are dropped and the
engine writes zero, with ordinary writes in both lanes, into every publish
slot that a move had vacated, because that slot still holds the old copy of
the moved entry.

Two searches are kept out of the cycles that use their answers. The list and
the locks answer for the key's own slots from registers that are loaded while
the quad read is out. That is exact, because nothing is listed or locked
during the home step and a lock released in the loading cycle is already left
out. The stash lookup registers its 64 hits in the cycle after the key and the
lowest hit's index a cycle later, well before the decision reads it, and the
pending list keeps its stash bits decoded in registers of their own. The
class limit check is a register as well, because the class, the counts and the
limits stay put between a message's intake and its decision. A partner read is
checked from the registered return against the list, the locks and the path
with the same slot match as the step's other reads, and the whole key of the
member to be read next is registered a cycle before its read, so the hash
starts from a register.

The engine is split into the main sequence and the operation register
(``ar_cuckoo_insert``), the message side (``ar_cuckoo_intake``: the message
registers, the hashes, the key's own slots with their view through
``ar_cuckoo_home``, the stash view, and the class limits and outcome counts
of ``ar_cuckoo_counts``), the message decision with its list writes
(``ar_cuckoo_plan``), the walk with its frontier, issue order, path and moves
(``ar_cuckoo_frontier`` around ``ar_cuckoo_walk`` and ``ar_cuckoo_path``), and
the batch bookkeeping with the pending list, the landing locks and the commit
parts (``ar_cuckoo_batch``). The list, the locks and the path share one slot
match (``ar_cuckoo_slot_query``).

A repair lists one write, to the slot it names. When the batch view
shows a clean, valid entry there, we write that entry back unchanged, so the
commit heals a copy damaged in one lane and never drops a key that a lookup
could still find. A damaged slot and an empty one are written empty. For a
clean half we first make a second quad read of the slot that its link names,
with that index in the partner's table. The intake then hashes the key that
the two halves join into, through the same hash unit, and the half is kept
when the partner names it back and both halves sit at that key's slots. When
the partner read is uncorrectable the pair cannot be judged, and the half is
kept as well (``repair_unjudged``). Any other failed check marks an orphan,
which the plan clears and takes off its class count. Single-width entries and
halves of double-width entries move alike, each half with its partner's link
rewritten, and a double-width key takes up to two walks, one for each half
that has no free slot. At the top level the parser still
counts exact-match messages as unsupported (``EM_UPDATES`` in ``ar_top``)
until the table memory performs quad reads, because an insert waits for its
quad read.

For example, with key ``K`` whose four slots hold ``A``, ``B``, ``C`` and
``D``, and ``A`` whose alternative slot in table 2 is free, the engine writes
``A`` into table 2 with an ordinary write, then keeps a publish of ``K`` in
``A``'s old slot in the pending list. Until the commit both copies of ``A``
answer with ``A``'s result. If the batch aborts, ``A``'s old slot is zeroed
after the aborted commit.

Likewise, with a double-width ``B`` held as half 0 in table 1 at index ``i``
and half 1 in table 3 at index ``j``, and ``B``'s slot in table 2 free, a walk
that moves ``B``'s half 0 writes it into table 2 with its link to table 3 and
``j``, then rewrites the half 1 at table 3 and ``j`` with its link to table 2.
Until that second write both lanes find ``B`` through table 1, and from it on
through table 2. The half left in table 1 is overwritten by the next move or
by the commit, or zeroed after an abort.

Table memory
------------

Every RAM of a lane, and each bank of a search column, has its own
pending-operation register. The dispatcher moves the head of the lane's
operation queue into the register of its target, and the RAM performs it in
any cycle in which no key reads it. Operations on one RAM therefore stay in
order, while banks written together each get all of their own free cycles
(design review finding R6). A fill holds its run length in the pending
register and writes one word per free cycle.

An empty pending register copies whatever the dispatcher offers in every
cycle, and the dispatch decision only sets its valid bit. We do it this way
because the decision depends on every target's busy bit, and as an enable of
the whole register it fanned out to thousands of flip-flops, which made it
the slowest path of the table memory. For the same reason the length of a
fill's first run (cut at its bank's last row) is worked out when the
operation becomes the head, and that of the rest when a fill is split, so
the pending registers take it from a register.

Words are stored with SECDED check bits over segments of at most 64 data
bits. The check bits are generated on every write and checked on every read,
so no other unit sees them. A corrected error is counted, and an
uncorrectable one turns the key's result into an error punt and is logged.
The error report of a lane counts the flags of all of its read ports in one
cycle (51 sources), so several errors found together are all counted. The
table and address of the first are picked with a one-hot word over the
sources, uncorrectable ones first, and the register block logs that one.

The carve map gives each bank of a search column to the destination LPM, the
ACL or the reverse-path check, or to none of them, with two bits per bank. A
column has a read port for each of the three, and only the owner's read
reaches the bank, so a bank still sees one key read per cycle. A port reading
a bank it does not own gets a zero word without error flags, which is an empty
node. Every port that addresses a bank keeps it busy for operations in that
cycle, owner or not, so the busy bit that gates the pending registers does
not wait for the owner compare.

The reverse-path check has RAMs of its own beside the column nodes: the RPF
IPv4 and IPv6 roots (4,096 words of 512 bits, read at stage 0 with the
destination roots), the RPF map (one 14-bit entry per path-list index, read
at stage 30) and the RPF sets (4,096 masks of 256 ports, read at stage 33).
They are ordinary table RAMs with their own pending registers, wave writes,
clearing, scrubbing and error reports.

After reset the table memory writes every word of every RAM to zero with
valid check bits, all RAMs in parallel, before any port accepts a transfer.

The table memory is split into these modules:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Job
   * - ``ar_tmem_dispatch``
     - Operation input, decode of the head to its targets, check bits, fill
       splitting at bank boundaries, hand-over of wave groups
   * - ``ar_tmem_wave``
     - Wave buffer and delivery at each slot's stage
   * - ``ar_tmem_ram``, ``ar_tmem_pend``
     - One RAM with its port arbitration (initialisation, key read, wave
       write, pending operation, scrub read in that order) and its pending
       register
   * - ``ar_tmem_table``, ``ar_tmem_copies``, ``ar_tmem_column``
     - A RAM with its key port, a table kept in several RAMs, a search column
       of four banks
   * - ``ar_tmem_fib``
     - Path list, ECMP groups, member and pair copies, adjacencies
   * - ``ar_tmem_rpf``
     - RPF roots, RPF map and RPF sets
   * - ``ar_tmem_init``
     - Clearing of every RAM after reset
   * - ``ar_tmem_cfg``, ``ar_tmem_cfg_regs``, ``ar_tmem_cfg_small``
     - Configuration registers in groups (port bindings, profiles, rule-set
       roots, and the carve map, result and fast-reroute words and stash
       valid bits together), each group with its own pending register
   * - ``ar_tmem_quad``, ``ar_tmem_read``
     - Exact-match quad reads, indirect and hit-counter reads
   * - ``ar_tmem_scrub``, ``ar_tmem_report``
     - Scrubber and the per-lane error report

The four exact-match tables share one free condition: a cycle is free for
any of them only when no key reads any of them and no wave write for any of
them is waiting. A quad read loads all four pending registers at once, and
the shared condition makes the four reads land in the same cycle, so one
small pipeline beside the read path can pick up the four words, correct them
and hand them to the insert engine without a state machine.

Both lanes get every quad read, and each answers its own in queue order. At
the top level ``ar_emq_merge`` passes answer ``n`` on from the lane that gives
it first (lane 0 on a tie) and drops the other lane's answer ``n`` when it
comes. It keeps a count of answers per lane and a count of answers passed on,
and a lane's answer is the next one to pass when its count equals the passed
count. The counts never differ by more than 136, because the engine pushes
nothing while either queue is full: a lane holds at most the queue's 128
operations plus 8 past it (two in the queue's output buffer, two at the
dispatcher, one quad read in the pending registers and three being read and
corrected), so 136 is the most it can trail. Nine-bit counts are enough.

A first copy with any ``dbe`` flag set is not passed on. We keep it until the
other lane's copy of the same answer comes, and then pass each table from the
copy whose flag is clear, flagged only when both are. Passing the flagged copy
on would let damage in one lane change what the other lane finds. Take key
``K`` in slot ``i`` of table 1, damaged in lane 0 only, while lane 1 is busy
with keys. Lane 0 answers the insert of ``K``, so ``K`` looks absent and is
published a second time in free table 2. After the commit lane 1 hits both
copies and the lower table wins, so lane 1 keeps answering with the old result.

While we keep a copy, the same lane goes on answering the later reads of the
walk step, and those answers wait behind it in a small queue, in the order
they came. The kept copy is the head of the queue, and the state register
says what the head is waiting for:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - ``MERGE_PASS``
     - Nothing is kept. A lane's copy of the next answer goes straight
       through, merged with the other lane's copy when both come in one
       cycle. A flagged copy that comes alone is pushed.
   * - ``MERGE_HOLD``
     - The head is flagged and waits for the other lane's copy of the same
       answer, which it is merged with.
   * - ``MERGE_DRAIN``
     - The head is clean and goes on in this cycle. The other lane's copy of
       it is dropped when it comes, as usual.

The state register tells in advance whether the head is clean, so the output
valid does not wait for a read of the queue. The other lane never gets ahead
of the queue, because its copies of the kept answers come in order and each
one meets the head. For example, a walk step issues reads 7 to 10. Lane 0 answers 7 with
table 2 flagged and then 8, 9 and 10 clean, while lane 1 is busy with keys and
its copies of 8 and 9 are damaged in table 1. We hold 7 and queue 8 to 10.
When lane 1's copy of 7 comes, answer 7 goes on with table 2 from lane 1 and
the other tables from lane 0, and 8 to 10 follow from the queue in the next
three cycles, clean. Without the queue, 8 to 10 would be taken from lane 1
alone, the walk would see the damaged slots of 8 and 9 as taken, and the
batch would set bit 29.

Four entries are enough because the insert engine has at most four quad reads
open. It issues the reads of one walk step back to back (one per frontier
member, and the partner reads of a step are a round of their own), and issues
nothing more, not even the next message's home read, until every answer of the
step has gone on. The queue costs four answers of 800 bits, about 3,200
flip-flops. The merge checker asserts that no lane gives more than four
answers past the last one passed, that the queue never overflows, and that it
holds exactly the keeping lane's answers that have not gone on, oldest first.
The insert engine's checker asserts the same bound of four open reads on the
engine's side, and the random unit test of the engine reaches it.

Both lanes get the same exact-match writes in the same order, so the two
copies of answer ``n`` agree in every table that neither flags, and
make-before-break holds in each lane as before. The checker of the merge
compares the copies table by table and skips a table flagged in either,
because a flagged entry is undefined. Note that the copy left in the slower
lane is still performed there in a free cycle, and the wave of the next
commit waits behind it.

The configuration registers are kept in flip-flops, in groups that each have
their own pending register, write mux and read mux (``ar_tmem_cfg_regs``). The
groups are the port bindings (256 x 5 bits), the profiles (16 x 3 x 512), the
rule-set roots (16 x 512), and the small ones together with the line of key
stages that tells each group when a key reads it (``ar_tmem_cfg_small``).
The dispatcher sends one register read at a time, so at most one group reads
in a cycle and the read data of the groups are simply ORed. The groups are
modules of their own so that the layout can take each one as a part and its
proof covers one group of registers with its muxes (``doc/layout.rst``).

These tables are shallow and wide, and a key reads one entry of each in the
cycle after its index is known: the binding by the ingress port at
stage 0, the profile at stage 2 and the rule-set root at stage 3. With
flip-flops that read is one mux, and a wave write lands at the end of its due
cycle while the key at that stage still reads the old value. A RAM macro
would need its own read cycle in front of each of these stages, could not be
read and written in one cycle, and would be used badly. The ASAP7 macros
have 32 rows or more, so the 16 profiles would fill at most half of each, for
example six ``fakeram7_64x256`` at a quarter of their depth.

The stash valid bits are written at stage 7 and the 16 ACL rule-set roots at
stage 3. A stash valid-bit operation is a write to that register group, and its one-cycle report on ``stash_op`` is
simply the register's write enable, so the shared stash unit sees the change
in the same cycle as our own copy.

Hit-counter reads use the indirect read path without a RAM. The read sends
one request to the lane's counters and waits for their answer, which may come
at any time, and returns it as read data. Because reads go one at a time,
no tag is needed on the counter interface.

Scrubbing
~~~~~~~~~

The scrubber sits beside the dispatcher and uses the same per-RAM service.
A cycle counter makes a scrub read due every ``SCRUB_INTERVAL`` cycles. The
read goes to the RAM at the walk position in the first cycle in which that
RAM would otherwise idle, that is no key read, no pending operation and no
wave write held. Two cycles later the word is checked by the scrubber's own
decoders. A corrected word is re-encoded and offered to the RAM's pending
register as an ordinary write.

The write-back is the one place where we could overwrite newer data, so it
carries a guard. The walk stays on a word from its scrub read until the word
is finished, so the scrub address doubles as the watched address. Each RAM
sets a stale bit when its own pending register or a wave writes that
address after the scrub read, and clears it on its next scrub read. A
corrected word reserves its RAM from the cycle after the check. The
dispatcher treats a reserved RAM as busy, so no operation is loaded for it
and no wave passes the barrier, and the write-back is offered once the
pending register is empty and the wave buffer is idle. The reserve is a
register, because an offer worked out from the pending bits in the same cycle
put the scrubber on the dispatch path. The RAM loads the write-back
unless the stale bit is set, and the walk moves on either way, because a
stale word was rewritten with fresh check bits. Writes to other words of the
RAM only delay the write-back, so a pass repairs every correctable word it
reads. An uncorrectable word is never written back, so its check bits stay
wrong and every key that reads it is punted until software rewrites it.

Holding the walk costs little. A word takes at least five cycles from its
read to the next read, which only matters for ``SCRUB_INTERVAL`` below five.

For example, a full-size lane holds about 475,000 words with check bits (with
four pair copies), so with ``SCRUB_INTERVAL`` at 256 a pass takes about 120
million cycles, or 0.3 s at 425 MHz.

Register block
--------------

The register block answers one AXI4-Lite read and one write at a time. A read
takes two cycles inside the block: the first registers the wide selections
(the counter snapshots and the liveness map word, whose index is the held
read address), and the second picks the final word and registers it onto
``rdata``. The extra cycle keeps the 74-word snapshot mux off the path to the
output register.

Each 48-bit counter is split into a low and a high half. Events are
registered once before they reach the counters, so the lanes see no load from
the incrementers, and the carry out of the low half reaches the high half a
cycle later. A snapshot adds a carry that is still on its way, so it always
equals the whole-width count. Snapshot and clear commands are delayed by the
same cycle as the events to stay in step with them. A counter steps by up to
39 in one cycle (the table error counters), so the carry is as wide as the
step, and a unit test with a 3-bit low half sees carries of several units.

The update and table error registers sit in their own module,
``ar_csr_errors``. It adds the error numbers of both lanes, logs the first
uncorrectable error of lane 0, else of lane 1, and counts every other
uncorrectable error of the cycle and every later one in ``ECC_LOST`` until
the log is cleared. Its inputs are registered once on the way in, commands
included, so the sum of the lane numbers starts at a register.

Reads of ``COMP_HI`` and ``FO_HI`` pop their FIFO in the cycle after the data
is registered, once the answer can no longer change. A pop of the failover log
is dropped when a log clear was written in the cycle of the read, to avoid
removing an entry added after the clear.
