Design review
=============

Each row is a case that broke the architecture when worked through step by
step, with the fix the design now carries and the test or run that covers it.
Rows R1 to R10 come from the first review of the architecture, rows S1 to
S5 from the second, rows F1 to F8 from the review of the fast-reroute
plan, and rows E1 to E6 from the review of the walk that moves double-width
halves and of quad reads answered by either lane. Row E7 is a fault of the
quad answer merge found after that review, and rows E8 to E12 come from the
review of the checked repair. Rows E18 and E19 are faults of batches with
more than 16 exact-match writes. Rows E20 to E22 come from a review of the
abort clean-up, the batch view and the scrubber against the requirements,
which found no fault. Row C1 comes from the review of the
configuration registers after their split into groups. Rows U1 to U5 come
from the review of the reverse-path check plan, and rows V1 to V9 from the
review of its specification. Row T1 comes from the review of the reset's
timing, and rows T2 to T5 from the review of the reset change that
followed it. Row T6 is a fault of the checkers that the same change
brought.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - R1
     - Wave admission looked at slip FIFO occupancy instead of wait. A key
       accepted during a 16-slot wave and followed by an 8-slot wave, with 8
       keys still waiting, waits 23 cycles against a slack of 16 and misses
       its release cycle. Back-to-back single-write commits do the same.
     - high
     - Every slip FIFO entry keeps its acceptance cycle. A wave of ``W``
       slots starts only when the oldest key's wait so far plus ``W`` is at
       most ``B``, and the lane checker asserts that no key is issued more
       than ``B`` cycles after acceptance.
     - ``top_upd_adjacent`` (two and three adjacent waves on a sparse key
       stream), ``top_upd_b2b`` (back-to-back single-write commits under
       256-key bursts), ``lane_ctrl``, and the wait assertion in every test.
       ``make model`` checks the rule at small size.
   * - R2
     - Clears of exact-match slots were not locked. When a batch deletes A
       and then inserts X, the insert's walk can move A to an empty slot while
       the commit clears only A's old slot, so the deleted A still hits. With
       the insert first, the delete clears one copy of A and the other
       survives. An aborted batch left moved entries in two slots for good.
     - high
     - Every slot with a pending publish or clear is locked until its commit
       lands. An entry with a pending delete is never moved, and a delete
       clears every live copy. On abort, ordinary writes clear the stale
       copies that executed moves left behind.
     - ``top_em_batch`` (delete then insert and insert then delete of one
       key in one batch at 85 to 95% fill with both lanes looking up the
       keys, an aborted batch after moves), ``cuckoo`` (the same cases with
       every settled key looked up in both lanes in every cycle), and
       ``make model`` (``model/cuckoo.m``).
   * - R3
     - A double-width entry had two placements (tables 0 and 1, or 2 and 3, at
       one index) and could not displace singles. Random IPv6 5-tuples stop
       near 50% fill, and a mixed table fails once singles pass about 50%.
     - high
     - The two halves sit in any two of the four tables, each at its own
       table's hash index, which gives six placements with one read per
       table. Each half names its partner's table and index. A double may
       displace singles, and each displaced entry counts against the bound.
       A walk also moves one half of a double: it reads the partner through
       the link for the whole key, writes the half at its new slot and then
       rewrites the partner's link in place with an ordinary write in both
       lanes, so each lane switches from the old pair to the new one between
       two keys before the old slot is overwritten. Each moved half counts
       against the bound. A double with no free slot walks twice within the
       one bound, both walks searched before anything moves.
     - ``make em-fill`` (single, double and mixed random keys at the
       default bound, the single run against the 90% target),
       ``top_em_batch`` (two double keys that share one half),
       ``cuckoo_double`` and ``cuckoo_mixed`` (fill to the first failure at
       a reduced depth, then churn, aborts and uncorrectable halves, with
       every key that reads a slot looked up before and after each ordinary
       write), ``cuckoo_half_walk``, ``cuckoo_half_batch`` and
       ``cuckoo_half_locks`` (moved halves with lane 1 held, rewrites,
       deletes and aborts in the same batch, partners locked, listed or
       uncorrectable).
   * - R4
     - LPM capacity is set by tree depth. At 70% node fill, six IPv4 levels
       hold about 30K to 42K intervals and eight IPv6 levels about 4K to 8K,
       far below the 256K and 64K intervals that 128K IPv4 and 32K IPv6
       disjoint prefixes need.
     - high
     - The root table word is itself a node, which adds a level of fan-out
       without a column. The table builder keeps internal nodes full with
       slack only in leaves, and splits a leaf block in shadow with a single
       parent rewrite in the commit.
     - ``make capacity``: 128K random IPv4 prefixes in one VRF, then 32K
       random IPv6 prefixes, every interval checked against the model.
   * - R5
     - The scrubber wrote back a word whose read had a double-bit error with
       fresh check bits, so later keys got a wrong result with no punt. A
       cuckoo move could copy such an entry in the same way.
     - high
     - Data flagged uncorrectable is never written back or moved. The word
       stays flagged and logged until software rewrites it, and the walk
       treats its slot as occupied.
     - ``table_mem`` (a double-bit error that two scrub passes report and
       never write back, and the write-back race), ``top_em_ecc`` (an
       uncorrectable exact-match slot punts its keys until the repair
       message), ``cuckoo`` (an uncorrectable slot on the walk path is never
       moved).
   * - R6
     - One operation slot served any bank, so two banks written together got
       0.15 writes per cycle each, and cuckoo, scrub and indirect reads shared
       the remaining 0.05.
     - medium
     - Each RAM has its own pending-operation register and performs it in any
       cycle in which no key reads that RAM, so every bank gets all of its own
       free cycles. Waves are barriers, with their writes delivered in stage
       order. A fill expands at the RAM.
     - ``top_rate`` (fills on several banks at once, each bank landing a write
       at least every four cycles with no key stall), ``table_mem``, and the
       table memory checker's free-cycle assertion in every test. ``make
       model`` checks free cycles and per-RAM order at small size.
   * - R7
     - The 64-bit update channel delivers an IPv6 node only every seven to
       eight beats, and an IPv4 node burst needs four beats per node plus a
       header, so stream-fed node writes cannot reach one every four cycles
       for wide nodes.
     - medium
     - None is possible within the channel width that the requirements set.
       The documents state the conflict, and burst writes carry each word only
       to its used length, zero-extended.
     - ``top_rate`` reports the stream-fed rate for IPv4 and IPv6 node bursts
       beside the per-bank figure, and the known-issues list carries the IPv6
       figure.
   * - R8
     - The third cycle of a search column (128-bit compare, field select, base
       add, macro decode and drive) needs about 2.85 ns against 2.35 ns, and a
       fourth cycle per column would push the latency to 76 cycles.
     - high
     - Children sit in aligned blocks, so the next address is the base with
       the child index appended. The parent carries the child's field
       selector, so operand muxing and hashing run during the read cycles.
     - ``make synth`` of the full design, reporting the column's worst path.
   * - R9
     - Hit counters at one hit per cycle per lane. A read-modify-write whose
       write lands several cycles later reads a stale count when the same rule
       hits again within that window.
     - medium
     - The counter RAM is 1R1W, and the read-modify-write pipeline forwards
       from every write still in flight.
     - ``acl`` (the same rule hit in every cycle of a 256-key burst, hits
       one to five cycles apart, reads and read-and-clears racing hits) and
       ``top_acl_count`` (the same at the top level on both lanes, against
       the model's counts).
   * - R10
     - A single-width walk that follows one victim at a time fails with a
       probability near 0.9\ :sup:`34` at 90% fill, which means about 47
       stash entries in expectation, too close to 64.
     - medium
     - Each walk step reads the alternative slots of every occupant found in
       the step before, so a step fails only when about nine slots are full.
     - ``make em-fill`` (the single-width run against the 90% target,
       reporting stash use at the first failure) and ``cuckoo`` (fill to the
       first failure at a reduced depth).
   * - S1
     - A 64-member ECMP group spans 16 rows. With the four members of the
       hashed row all dead, the selector sees only that row and applies the
       both-down policy, and traffic is dropped while 60 members are alive.
     - high
     - The candidates are the hashed row and its partner row (the hashed row
       XOR half the group's row count), read from a second copy of the member
       table in the same cycle, eight in all. The both-down policy applies
       only when all eight are dead. Eight dead candidates across two rows
       still fall to the policy, so software spreads the members of one line
       card over rows.
     - ``top_frr_spread`` and ``fib_frr`` (row 0's four members dead and 60
       alive, every flow of row 0 moves to a live member and the flows
       spread). The partner row is now chosen per flow (F1).
   * - S2
     - A 296-bit key does not fit in two 160-bit entries once each half also
       carries its partner link.
     - high
     - The 160-bit entries hold key data only. The partner link, key class,
       valid bits and result sit in a side RAM at the same index, protected by
       SECDED and read and written in the same quad operation.
     - ``em`` (doubles in all six table pairs, a half without its partner, a
       wrong partner index) and ``top_em``.
   * - S3
     - Adding or removing a covering prefix in a full IPv4 table changes
       nearly every leaf, so it needs a second full tree in shadow, which the
       planned column depths cannot hold.
     - high
     - Search columns 7 and 8 have 16K rows per bank (512, 512, 1K, 1K, 2K,
       4K, 16K and 16K rows per bank for columns 1 to 8). Two full IPv4 trees,
       with leaves in columns 7 and 8, then fit beside one ACL bank per
       column.
     - ``make capacity`` with the covering-prefix rebuild.
   * - S4
     - An insert moves entry A and will publish the new key in A's old slot.
       A delete of A in the same batch then clears that slot and erases the
       new key.
     - high
     - A delete never queues a clear for a slot with a pending publish.
     - ``top_em_batch`` and ``cuckoo`` (delete and insert of one key in one
       batch), and ``make model``, whose third counterexample narrowed the
       rule to the open batch (``doc/cuckoo_model.rst``).
   * - S5
     - An exact-match slot with a double-bit error stays locked and cannot be
       repaired without a reset.
     - medium
     - A repair update message names a table and a slot. The insert engine
       clears the slot, and its partner half, in both lanes through the
       commit.
     - ``top_em_ecc`` (a double-bit error in a slot, then its repair and a
       re-insert) and ``cuckoo``.
   * - F1
     - The partner row was the hashed row XOR half the row count. With one
       row dead, all of its flows landed on one partner row and overloaded
       its four members while the other rows stayed idle.
     - high
     - The partner distance is taken per flow from ``h[15:9]`` under the row
       mask, and falls back to the top bit of the mask when that is zero, so
       the flows of a dead row spread over every other row.
     - ``fib_frr`` (a 16-row group with row 0 dead, every flow of row 0 on a
       live member and more than one partner row used), ``fib`` against the
       model.
   * - F2
     - In a group of one row the partner is the hashed row itself, and its
       slots would count twice in the choice.
     - medium
     - A group of one row has four candidates, and the second member copy is
       not read for it.
     - ``fib`` (random groups of one to 128 rows against the model).
   * - F3
     - Taking the first alive candidate moves every flow of a dead member to
       the next slot, and a member that comes back pulls flows away from
       members that never failed.
     - high
     - The replacement is the alive candidate with the highest 8-bit score
       of the flow hash and the pair index, so only flows of a dead member
       move and they spread. No divide or multiply is used.
     - ``fib_frr`` (one member killed and revived, no flow of another member
       moves, and the moved flows reach at least two members).
   * - F4
     - An invalid slot was skipped when looking for the hashed member but its
       liveness was undefined.
     - medium
     - An invalid slot is a dead candidate. The hashed member is the first
       valid candidate, and the walk drops with reason bad member only when
       no candidate is valid.
     - ``fib`` (rows with random invalid slots against the model).
   * - F5
     - With the liveness indices in the pair, liveness is known only after
       every candidate's pair is read, which needs eight pair copies.
     - high
     - The indices sit in the member slot and the pair is read once, for the
       chosen member. Software that changes a pair's links rewrites every
       slot that names the pair in the same commit, or uses a new pair.
     - ``fib`` (slots of one pair naming different links, so the result
       follows the slot).
   * - F6
     - The log compared an event with the map, which did not yet hold an
       event accepted one cycle earlier, so a bit set and cleared in
       consecutive cycles logged the wrong changes.
     - medium
     - Change detection runs one cycle after acceptance, when the map holds
       every earlier event.
     - ``fib_live`` (events to one bit in consecutive cycles, repeated
       states, against the testbench's own bitmap).
   * - F7
     - After an overflow or a reset software could not know the state of the
       map.
     - medium
     - The map is readable word by word through the log interface, and the
       log documents which events a clear keeps.
     - ``fib_live`` (overflow, then clear and a map read that matches the
       testbench's bitmap).
   * - F8
     - The liveness window was not stated, so a link going down had no bound
       on when traffic leaves it.
     - high
     - A key sees the map as it stood in one cycle between 42 and 58 cycles
       after its acceptance, and the live map checker asserts that a key
       accepted 8 or more cycles after an event reads its new state.
     - ``fib_live`` (an event in every cycle while the lanes read) and the
       checker in every top-level test.
   * - E1
     - When quad reads are answered by whichever lane performs them first, an
       uncorrectable error in one lane's copy of a slot becomes a wrong
       result in the other lane. Key ``K`` sits in table 1 and lane 0's copy
       of its slot is damaged. Lane 1 is busy, so lane 0 answers an insert of
       ``K``, which looks absent and is published again in table 2. Lane 1
       then hits both copies and the lower table answers with the old result.
       A delete of ``K`` in that state finds nothing.
     - high
     - When the first answer flags a table, the merge waits for the other
       lane's answer of the same read and takes each table from the copy
       that is not flagged. A slot counts as uncorrectable only when both
       copies are.
     - ``emq_merge`` (flagged first answers from either lane, in one or
       several tables, with later answers arriving while one is held) and
       ``top_em_ecc`` (a slot damaged in one lane alone, then in both)
   * - E2
     - A repair follows a partner link without checking that the slot still
       holds what was damaged. Double-width ``B`` has halves in table 0 and
       table 2. The table 0 half reads uncorrectable, so its repair clears
       that slot alone. A single-width key is then published there, and the
       repair of the table 2 half follows its link and clears the new key.
     - high
     - A repair reads the slot that its half's link names with a second quad
       read and clears it only when that slot, in the batch view, holds a
       clean valid half of the same class with the other ``half`` value that
       names the repaired slot back, and the two halves' joined key hashes
       to both slots. Otherwise the repair clears its own slot alone and sets
       bit 30 of the completion record. Since E8 a repair no longer clears
       the partner at all, and the same checks decide whether the named half
       is kept.
     - ``cuckoo_repair_order`` and ``cuckoo_repair_reverse`` (both orders,
       with the new key's publish in the same batch and in a batch that one
       lane still holds), ``cuckoo_repair_moved``, ``cuckoo_repair_locked``,
       ``top_em_repair_stale``, ``top_em_repair_order``,
       ``top_em_repair_moved``, ``top_em_repair_locked``, and ``make model``
   * - E3
     - The cuckoo move model sent quad reads through lane 0 only, forbade any
       write to a flagged slot, and left out double-width keys and repairs,
       so neither change was checked by it.
     - medium
     - A second model (``model/cuckoo_wide.m``) has double-width halves,
       the partner's link rewrite, repairs and one damaged word in either
       lane (``doc/cuckoo_model.rst``). It still sends quad reads through one
       lane, so the merge of both lanes' answers is checked by ``emq_merge``
       and not by a model.
     - ``make model``
   * - E4
     - The completion bound of an exact-match batch ignored the batch's own
       shadow writes and a full completion FIFO. A fill of 4,096 words in
       the same batch delays the wave by about 4,000 cycles.
     - low
     - The bound is stated only for batches without shadow writes or
       uncorrectable quad reads whose completion FIFO has room.
     - ``top_em_insert_wait``
   * - E5
     - The merge checker compared both lanes' answers in every table,
       although a flagged table's entry is undefined.
     - low
     - Tables flagged in either answer are left out of the comparison.
     - ``emq_merge``, ``top_em_ecc``
   * - E6
     - A write of ``KICK_BOUND`` during a double-width insert that walks
       twice could leave the second walk a negative share of the bound.
     - low
     - The engine takes the bound with each message, so a write applies from
       the next message on.
     - ``cuckoo`` (the bound is written while one message in eight is in
       the engine, and the moves are checked against the bound taken)
   * - E7
     - While the merge held a flagged first answer for the other lane's copy,
       the holding lane's answers to the later reads of the same walk step
       were dropped, and the other lane answered them alone. A walk step
       reads 7 to 10, lane 0's copy of 7 is flagged and lane 1 is in a key
       burst. Lane 1's copy of 9 is damaged in table 1 and lane 0's is clean,
       but the walk sees only lane 1's, so that slot is neither moved nor
       free and bit 29 of the completion record is set.
     - medium
     - The holding lane's later answers wait in read order in a queue behind
       the held one, so every table comes from a clean copy when either lane
       has one. The engine has at most four quad reads open, so four entries
       suffice. The merge checker asserts the bound, that the queue never
       overflows, and that it holds exactly the keeping lane's answers not
       yet passed, in order.
     - ``emq_merge`` (a held answer from lane 0 with lane 1's copies of the
       later reads damaged, the same with the lanes swapped, the queue full
       from either lane, and random reads with at most four open), and
       ``top_em_ecc_walk``
   * - E8
     - A repair cleared a slot that read clean, so it removed a key that a
       lookup could still find. Lane 0's copy of table 1 slot 7 (single
       ``A``) is damaged and logged. An insert of ``K`` walks, moves ``A``
       to table 2 slot 9 and publishes ``K`` at table 1 slot 7 with fresh
       check bits. Software then repairs table 1 slot 7, as the log invites.
       The read is clean and shows ``K``, so ``K`` is cleared and counted off
       without a delete. A single damaged in one lane alone was lost the same
       way.
     - high
     - A repair writes one slot, the one it names. A clean, valid single is
       written back unchanged, and so is a half whose partner passes the pair
       checks or reads uncorrectable (bit 29). An empty slot is written
       empty, a slot that reads uncorrectable is cleared alone (bits 29 and
       30), and only an orphan half is cleared and counted off (bit 30). The
       write gives both lanes fresh check bits. The insert engine's checker
       redoes the pair check with its own hash and asserts that a clean,
       valid, consistent entry is written back unchanged, that a damaged
       slot is cleared, and that a repair writes its own slot alone.
     - ``cuckoo_repair_keep`` (the walk into the damaged slot, then its
       repair, then repairs of singles damaged in lane 0), which fails on
       the engine before the fix, ``cuckoo_repair_pair``,
       ``cuckoo_repair_orphan``, ``cuckoo_repair_moved``,
       ``top_em_repair_keep``, and ``make model``
   * - E9
     - A repair of a slot that an earlier insert of the same batch publishes
       could remove the new key, because the later list write to a slot
       replaces the earlier one.
     - high
     - The repair judges the slot by the batch view, which shows the pending
       publish, and writes that word back. Its write merges with the
       publish and carries the same word, so the key stays. A repair of an
       empty slot followed by an insert that takes it ends with the publish,
       which replaces the pending clear. Before E8 the repair's clear won and
       the new key was absent at the commit.
     - ``cuckoo_repair_keep`` (both orders in one batch) and
       ``cuckoo_repair_moved`` (a walk's pending publish)
   * - E10
     - Two repairs in one batch might count one key off its class twice.
     - medium
     - This does not happen. A repair counts off only an orphan half that it
       clears, and a second repair of that slot in the batch finds the
       pending clear, an empty slot, in the batch view. A pair that a lookup
       can hit has no orphan, and a slot that reads uncorrectable is cleared
       without a count. A key whose half was cleared unread still counts
       until its orphan is repaired, also when it is inserted again, so a
       class limit can refuse an insert in between. The specification states
       this under Repairs.
     - ``cuckoo_repair_orphan`` (the engine's class count against the
       testbench's after each step, with two repairs of the orphan in one
       batch)
   * - E11
     - A reset in the middle of a walk might leave a moved half without its
       partner's rewrite, an orphan that no repair was asked for.
     - medium
     - This does not happen. After reset the block writes every word of
       every table RAM to zero before init done, the stash valid bits reset,
       and the engine's pending list and locks reset, so nothing of the walk
       survives.
     - ``top_reset_busy`` (resets while inserts are in the engine at high
       fill, doubles in the last round). The test does not check that a
       reset falls inside a walk.
   * - E12
     - A full completion FIFO might hold locks and stash reservations, so
       that inserts go to the stash or fail depending on when software
       drains it.
     - low
     - This does not happen. The record's place is taken with the commit
       message, and the record is pushed once the commit has taken effect in
       both lanes, whether or not earlier records were read, so locks and
       stash entries are released then. A full FIFO only holds back the next
       commit message, and a pop delays a push by one cycle. The
       specification now states this under Commit writes and locks.
     - Reasoned from the completion ring, not run
   * - E13
     - The queue behind a held answer could overflow, or a slower lane's
       late copy of an earlier read could be paired with a later one. A walk
       step issues up to four reads back to back while lane 1 is in a burst.
     - medium
     - The queue holds four answers, the most reads the engine leaves open,
       because it issues one walk step's reads and nothing more until every
       answer is back. Both bounds are asserted. Each lane's answers are
       counted, so a copy is always paired with the same read of the other
       lane.
     - ``emq_merge`` (full queue led by either lane, overlapping reads), the
       checkers of the merge and the insert engine in every test
   * - E14
     - The specification still said that a walk read held back behind a
       flagged answer is answered by one lane alone, and that bit 29 can come
       from such a read, which the queue makes untrue.
     - low
     - Both statements were removed. Bit 29 now means only that both copies
       of a slot were uncorrectable.
     - ``top_em_ecc_walk``
   * - E15
     - The partner check of a repair and the meaning of its record flag were
       not stated precisely, so software could not tell which repair had
       cleared its slot alone.
     - low
     - The check is the walk's pair test, stated bit by bit under Repairs,
       and bit 30 of the completion record is set exactly when a repair
       cleared its slot alone. Software finds the slots with indirect reads
       of the exact-match tables.
     - ``cuckoo_repair_order``, ``cuckoo_repair_reverse``,
       ``top_em_repair_order``
   * - E16
     - The completion bound counted 24 cycles per message, although a repair
       of a half now makes two quad reads one after the other, and a bound of
       the same form cannot hold for walks, whose steps each wait for the
       answers of the step before.
     - low
     - A repair with a partner read counts as two messages, and batches
       whose inserts walk have a bound of their own with a term per walk
       step and per move (Waits of an insert).
     - ``top_em_insert_wait`` (walks of one step). No test measures the
       second read of a repair.
   * - E17
     - No completion bound was given for a batch whose inserts walk while
       both lanes carry key bursts. A lane still performs its copy of a quad
       read that the other lane answered, so each lane's own idle cycles pace
       the batch.
     - medium
     - No change of the design. The bound counts, for each lane, the keyless
       cycles that the engine's messages need, and is stated once under
       Waits of an insert. Skipping the answered copies would shorten it
       only in part, because most of the bound is engine time spent in the
       short gaps between bursts.
     - ``top_em_burst_both`` (overlapping and alternating bursts on both
       lanes, several walking inserts per batch, every record checked
       against the bound)
   * - E18
     - A batch with more than 16 exact-match writes went on after its
       pending list was full. The list is also the batch's lock table and
       its abort clean-up list, so later walks moved entries out of slots
       with unlisted pending writes, and their publishes were not cleared
       after the abort. With four tables of 256 slots about 60% full, a
       batch of 20 to 70 walking inserts and a commit with no writes left
       old keys in two slots of both lanes, and 69 inserts into an empty
       table ran the checker's own slot list out.
     - high
     - Before a message moves or changes anything, the engine checks that
       its writes fit in the list. When they do not, the batch is doomed,
       that message and every later one of the batch are not performed,
       and the commit is malformed with code 7 (Commit writes and locks).
       The checker's slot list now has the depth of the lock ring, and it
       asserts that nothing is listed past 16 and nothing is read, moved or
       listed once the batch is doomed.
     - ``cuckoo_long_batch`` (100 inserts into an empty table, 8 inserts
       and 66 deletes, then 17 to 70 inserts into a table 80% full, each
       aborted batch followed by one-placement checks), and
       ``cuckoo_stash_overflow``
   * - E19
     - A stash insert had its list room checked in ``S_ROOM`` with the free
       flag that the stash view registered in the cycle before, while
       ``S_STASH`` took its entry with the flag of its own cycle. When the
       completion that frees the last stash entry arrived in the decision
       cycle, the check counted no writes. A rewrite of a stash key at 15
       listed writes then listed its new entry as the 16th, the clear of the
       old entry was dropped, and the batch committed with the key in two
       stash entries. A new stash key at 16 listed writes was counted as
       inserted, and its entry was never listed.
     - high
     - The stash view holds its free flag and lowest free entry through
       ``S_ROOM``, so the stash step, the stash data write and the planned
       list writes use exactly the values the check counted. An entry freed
       during the check goes to a later message. The other inputs of the
       check (stash match, list count, listed home slots, planned slots and
       the walk's tables) are registers that do not change between the check
       and the last list write of the message.
     - ``cuckoo_stash_race`` and ``cuckoo_stash_race_new`` (full stash, one
       entry freed by a completion held back until the decision cycle, 15 or
       16 writes listed; the insert must fail or doom the batch, and every
       key keeps one placement)
   * - E20
     - An aborted batch moved ``V`` from slot ``s1`` to ``s2``, and the old
       copy stays in ``s1`` until the clean-up write that follows the
       aborted commit. A next batch that read ``s1`` before that write
       could move the old copy to a free slot and leave ``V`` in two slots
       after the clean-up, or list its own key over a key just written.
     - medium
     - This does not happen. The engine takes no message until it has
       offered the last clean-up write, and the update engine pushes every
       such write into both lane queues in one cycle. The next batch's quad
       reads and moves are queued behind them, so each lane performs them
       after the clean-up,
       and the answer that the engine uses comes from a lane that has
       already cleared ``s1``. A commit that is flushed and then aborted
       also keeps ``s1`` in the lock ring until it lands. The locks of an
       applied commit are released only when its record is pushed, after
       the commit has taken effect in both lanes.
     - ``cuckoo_abort_reuse`` (lane 1 held with the clean-up write still
       queued while the next batch publishes a key in ``s1`` or walks an
       occupant into it, after a flushed abort and after a commit with too
       many writes), and the testbench's lock check on every ordinary write
       in every ``cuckoo`` test
   * - E21
     - Insert ``X`` walks, moves ``V`` from ``s1`` to ``s2`` and lists the
       publish of ``X`` in ``s1`` with its abort clean-up. A later delete of
       ``V`` in the batch might find the old copy in ``s1`` and turn the
       publish into a clear, so ``X`` is lost while ``V`` stays in ``s2``.
       A later rewrite or delete of ``X`` that merges into the listed write
       might drop the clean-up, so an abort leaves ``V`` in both slots.
     - medium
     - This does not happen. A message judges its own slots on the batch
       view, where a listed write takes the place of the table word, so
       the delete of ``V`` finds ``X`` in ``s1`` and clears only ``s2``. A
       merge into a listed write keeps the abort clean-up flag that the
       first write set.
     - ``cuckoo_view_merge`` (a delete of the moved key, committed and
       aborted, then a rewrite of ``X``, a delete of ``X``, and a delete and
       insert of ``X``, each aborted), and ``cuckoo_batch_view`` for the
       committed cases
   * - E22
     - The scrubber reads an exact-match word with a corrected error, then a
       move, an abort clean-up or a commit writes that word, and the
       write-back puts the older corrected word back.
     - medium
     - This does not happen. Each RAM marks the scrubbed word stale when its
       pending operation or a wave writes it after the scrub read, and then
       drops the write-back. The insert engine's moves and clean-up writes
       are ordinary operations of their table's RAM, so they are included.
       A wave that arrives after the check waits behind the write-back and
       overwrites the word afterwards.
     - ``table_mem`` (ordinary writes to exact-match words between their
       scrub read and write-back, every word read back with the newest
       data) and ``table_mem_scrub_wave`` (a wave write to each of 48
       exact-match words queued at its scrub read, every write-back
       cancelled and every word read back with the wave's data)
   * - C1
     - An indirect read beyond the depth of a register table was not
       specified. The register groups take only the address bits they need,
       so address 300 of the port bindings reads port 44, and the
       single-word tables ignore the address.
     - low
     - The wrap is specified for the register tables under Indirect reads,
       and software must keep reads of the other tables within their depth.
     - ``table_mem`` (reads beyond the depth of each register table, words
       of the single-word tables at other addresses, profile word 3)
   * - U1
     - 128K disjoint IPv4 prefixes with alternating next hops, the strict
       check on and 8K ACL rules: nothing merges, so the RPF tree needs as
       many intervals as the destination tree. With one owner bit per bank
       index for all columns, one bank over all columns holds the tree only
       at over 91% leaf fill, and two banks starve the destination tree.
     - high
     - The carve map gives a two-bit owner to every bank of every column, so
       the last columns are split between the two trees and the ACL program
       sits in the earlier ones. The check-on capacity is the release
       destination capacity with its unmerged RPF view beside 8K rules in 16
       sets.
     - ``make capacity`` with the check on (128K IPv4 and, separately, 32K
       IPv6 prefixes with an unmerged RPF view beside 8K rules), see the
       README for its result
   * - U2
     - Path lists P and Q share RPF set S. Software rewrites P to a group on
       other ports in one write, but the RPF leaves behind P still name S, so
       sources arriving on the new ports fail the strict check until every
       dependent RPF leaf is rebuilt.
     - high
     - The RPF leaf names the path list, and the RPF map (one entry per path
       list) names the set, so a path-list write and its map write in one
       commit repoint the forwarding and the check together.
     - ``top_rpf_repoint``
   * - U3
     - The RPF root is read at stage 0, before the profile is known, so an
       uncorrectable RPF root word would punt keys that never use the check.
     - low
     - RPF column, map and set reads are made only for keys with the check
       on, and the RPF root's error flags count only for them. An error in a
       root word read for a key with the check off is still counted and
       logged.
     - ``top_rpf_ecc`` (errors in every RPF table under keys with the check
       on and off)
   * - U4
     - A dropped key with an uncorrectable RPF error had two answers, and
       the leaf kinds drop and receive had no verdict.
     - low
     - An error punt wins over everything, drop and receive leaves fail both
       modes, and the verdict has an error value.
     - ``top_rpf_cases`` (each leaf kind in both modes), ``top_rpf_ecc`` (an
       RPF error under an ACL deny)
   * - U5
     - A set with the default flag, shared with a specific route, would fail
       that route's loose check.
     - low
     - The default flag sits in the map entry of the path list, and software
       gives the default route a path list of its own.
     - ``top_rpf_cases`` (a default route and a specific route on the same
       group, with the default allowed and not)
   * - V1
     - The table builder may merge adjacent RPF intervals whose path lists
       map to the same set. After a commit that rewrites the map entry of
       one of them, a source in the other's prefix is checked against the
       new set, which the model, answering from the route's own path list,
       does not do.
     - high
     - Merging is allowed only for path lists with equal map entries, and
       software splits a merged interval before the entries differ
       (Reverse-path check). The tests that rewrite map entries build their
       RPF trees unmerged.
     - ``top_rpf_repoint`` (merged trees split and joined by the repoints at
       seed 1, unmerged trees at seed 2), ``top_rpf_mix`` (intervals merged
       only for path lists with equal map entries)
   * - V2
     - The default unit's round-robin count is decided at the merge, before
       an RPF set error is known, while the specification said that an error
       punt never advances the count.
     - medium
     - The specification now says that an error punt caused only by the
       check's reads still advances the count.
     - ``top_rpf_ecc`` (the default unit in round-robin mode under RPF
       errors)
   * - V3
     - A key whose VRF binding read is uncorrectable has no reliable profile,
       and its verdict, its RPF reads and its counts were not stated.
     - medium
     - Such a key is treated as having the check off: verdict not checked,
       no RPF column, map or set read, and no count.
     - ``top_rpf_ecc`` (an unreadable binding under keys with the check on)
   * - V4
     - A forward result that used a backup and then failed the check with
       action drop still counted as a failover.
     - low
     - The failover statistic counts forward results only, and the counter's
       description says so.
     - ``fib`` (unit test, with an assertion in the resolver's checker). No
       top-level test reads the failover counter after a failed check.
   * - V5
     - The queue of a CPU result that failed the check with action drop was
       not stated.
     - low
     - A drop sets the queue to zero and a punt to the profile's
       ``rpf_queue``.
     - ``top_rpf_cases``, ``fib``
   * - V6
     - The list of reads that make a key an error punt took in the RPF root
       words of a key with the check off.
     - low
     - The check's reads count only when the check is on.
     - ``top_rpf_ecc``
   * - V7
     - The specification did not state a carving that holds the check-on
       capacity. 262,145 IPv4 intervals need more leaves than two banks of
       column 8 hold, so each tree needs banks of column 7 as well.
     - medium
     - The carving and its word count are given in the design notes
       (Reverse-path check), and ``make capacity`` loads it.
     - ``make capacity``
   * - V8
     - A release 1.0 carve word now has another meaning, and software could
       not tell the versions apart.
     - low
     - ``VERSION`` reads 0x00010100.
     - ``top_smoke`` (register values after reset)
   * - V9
     - A host route kept in the exact-match table is not in the RPF tree, so
       its sources fail a strict check.
     - low
     - The specification states that the check sees only the RPF trees, so
       software puts such prefixes into the RPF tree as well.
     - None needed beyond the specification text
   * - T1
     - ``rst_n`` went from the port of ``ar_top``, unregistered, to the reset
       logic of every unit, and no run timed that net. Synthesis left the
       port without input delays, and each unit layout assumed the reset at
       its border within 470 ps. At full size the net spans both lanes and
       the shared units, so a unit could leave reset late or in another cycle
       than its neighbours.
     - high
     - ``ar_top`` registers ``rst_n`` once per unit instance, all at the same
       depth, and each unit takes its reset from its own register. The
       registers are kept apart in synthesis, and ``syn/ar_top.sdc`` gives
       ``rst_n`` the delays of the data inputs. The reset takes effect one
       cycle later than before, as the interface specification states.
     - ``make synth`` (port to the reset registers), ``make pnr`` (each
       register to its unit's flops, through the unit's ``rst_n`` port), and
       ``top_reset``
   * - T2
     - After a reset of one cycle, the units' ready outputs still held their
       values from before the reset, so a transfer could be accepted that
       the unit's reset then dropped.
     - high
     - ``ar_top`` ANDs every handshake output and ``irq`` with the reset
       register of the unit behind it, so no transfer is made while that
       unit is in reset.
     - ``top_reset`` (a reset of one cycle)
   * - T3
     - Synthesis could join reset registers that have the same input and
       leave one register driving the reset of several units.
     - medium
     - The reset registers are kept registers and are not merged.
     - ``make synth``, whose gate-level netlist keeps 28 reset registers
   * - T4
     - Checkers bound with the port ``rst_n`` of ``ar_top`` would leave
       reset one cycle before the unit they check.
     - low
     - None needed. Every unit checker in ``rtl/check`` and every cover
       module in ``dv/cover`` connects its ``rst_n`` to the ``rst_n`` port
       of the module it is bound into, which carries the reset register of
       that unit. The top-level cover points bind ``top_rst_n``, the
       register of ``ar_top`` itself, and the port ``rst_n`` drives only
       the reset registers. The hold checks of the input ports
       (``ar_port_chk.sv``) bind the port ``rst_n`` on purpose, because they
       judge the sources, which drop valid as soon as their reset is low. A
       unit testbench binds the same checks into its unit, whose ``rst_n``
       is then the source's reset.
     - Reading the bind statements of the 18 unit checkers, the port checks
       and the 7 cover modules, not run
   * - T5
     - A clock gate whose enable comes from state before the reset could
       keep a register's old value through a reset of one cycle.
     - low
     - None needed. The RTL has no clock gate wrapper and no instance of
       one, and the synthesis run excludes the library's clock gate cells,
       so every flop is clocked in every cycle of the reset.
     - Reading ``rtl`` for clock gate modules and instances, and the
       synthesis run's list of excluded cells
   * - T6
     - A source that waits for ready drops its valid in the first cycle with
       the port ``rst_n`` low, as AXI requires. The hold properties of the
       update engine and register block checkers took the unit's reset
       register, still high in that cycle, and failed on this legal input
       where ``disable iff`` reads the value before the edge (Verilator).
     - low
     - The hold rule of the update stream and the AW, W and AR channels is
       judged at the ports of ``ar_top`` against the port ``rst_n``
       (``ar_port_chk.sv``). The unit testbenches bind the same checker
       into their unit.
     - ``top_reset_wait``, whose four cases each failed in Verilator before
       the change
