Araucaria-FIB verification
==========================

The top-level testbench drives both lanes, the update stream, the liveness
port and AXI4-Lite from a C++ harness through DPI-C, and checks every result
against a C++ transaction-level reference model. The model and the tests are
written from the interface specification alone. The model answers by brute
force: longest match by a scan of each VRF's prefix list, the merge and the
default unit as specified, and the FIB walk over the words written. It keeps
one table state per epoch still in flight and answers each result at the
epoch stamped on it.

The table builder is control-plane code in the harness. It turns prefix
changes into range trees, allocates aligned child blocks per column and bank,
writes a changed VRF's new tree in shadow with bursts and switches its root
word in the commit. Old blocks are freed once the commit's completion record
has been read. The model never sees node images. The builder keeps the image
of each committed tree instead, so the harness can walk it and tell which
column words a key reads, and whether the walk runs into a carved bank.

The reverse-path check is modelled the same way. The model keeps each VRF's
source routes per family apart from the destination's, answers the source
address by a scan for the longest match, and applies the map entry, the set
and the profile's mode, action and default flag as specified, after the merge,
the default unit and the FIB walk. It also predicts the checked and failed
counters of each lane. The builder builds the RPF trees into the banks that
it gives to RPF and writes their roots into tables 27 and 28. A test either
declares source routes of its own or mirrors every destination route into the
RPF view, and it can let the builder merge adjacent intervals whose map
entries are equal. A merged interval then names another path list than the
model's scan finds, but with an equal map entry, so the verdict is the same.
Such a test rebuilds the merged trees in the commit that changes a map entry
they name.

The harness also mirrors every word written through the update stream, which
gives the expected data of indirect reads.

The model keeps each ACL rule set as an ordered list of rules and answers by a
sequential first match over it, counting every hit per lane and rule. The
harness holds the ACL compiler, which the model never uses. For each region of
the key space it keeps the rules that can match there, up to the first one
that covers the region, and drops a rule that an earlier valid rule matches
wherever it does. A region of four rules or fewer becomes a leaf. Any other
region is cut on the field its block shares, either by a compare or by a hash
into up to 128 children when many rules fix the field. A compare takes one to
seven boundaries spread over the rule edges, and the count whose largest child
is smallest. It works on a 32-bit window once the bytes above it are fixed in
the region, on a 128-bit prefix field, on the ports, or on the protocol once
the port beside it is fixed. A cut that copies the rules of the region more
than twice over is a last resort. The block's field is the one whose cuts
leave the smallest children, with a penalty when a child is past what the
columns still left can split. A small region whose subtree runs out of columns
tries the other fields for its block. Each block then goes to the deepest
column that leaves room for the levels below it, so skip counts save the small
columns, in the banks the carve map gives to the ACL. For every key the
harness walks the committed program as the specification decodes it and checks
that the leaf holds the model's first match, so a compiler fault is not
reported as a design fault. A rule set that does not compile is drawn again,
and the test logs how often. How often sets of each size compile is given
under `ACL compiler figures`_.

Every top-level test checks, for every result, all fields against the model
at the result's epoch, that epochs never decrease in a lane, that no result is
lost, duplicated or reordered, that the latency follows the specification's
release rule, and that ``key_ready`` is high exactly when fewer than 128 keys
are outstanding. Every result's RPF verdict is compared too, which is "not
checked" in every test whose profiles leave the check off, and every test
that reads the counters checks the RPF checked and failed counters of lane
counters B. Completion records are read and checked in order. A cycle
watchdog fails a test that stops making progress, and a test passes only after
a stated minimum of results has been checked.

Tests run in the simulator with the DUT's registers started from random
values and every bound checker on (``make test``), and in Verilator
(``make test-verilator``), which ``make coverage`` uses to measure coverage.

The bound checkers of ``rtl/check`` take the reset of the unit they are
bound into, which is a register of ``rst_n`` in ``ar_top``. The rule that a
source holds its valid and payload until ready is the one exception. It is
checked at the ports of ``ar_top`` against the port ``rst_n``
(``ar_port_chk.sv``), because a source drops its valid in the first cycle of
its reset, a cycle before the units enter theirs. The unit testbenches of the
update engine and the register block bind the same check into their unit.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it drives
   * - ``top_smoke``
     - A few prefixes and FIB entries, both lanes
   * - ``top_random``
     - Random profiles, IPv4 and IPv6, VRFs across the 4,096 range, prefix
       lengths 0 to 128 with a /0 and a host route in one VRF, deletion of a
       more specific prefix, ECMP groups of 1 to 64 members, each default
       mode, bursts and backpressure, batches and commits during traffic,
       liveness events at 0.05, 0.5 or 1 per cycle
   * - ``top_reset``
     - Reset in mid-traffic for one cycle and for two to six, each with a key,
       an update beat and a register read offered in the first cycle with
       ``rst_n`` low, then in the middle of a batch and in the middle of a
       commit. After each reset a register read offered in the first cycle
       must be taken in the third, and a key, an update beat and a liveness
       event wait for the first cycle the ports open. In every cycle after the
       first edge that samples ``rst_n`` low, up to the first with ``rst_n``
       high, the handshake outputs, the five AXI4-Lite readies and valids and
       ``irq`` must be low (this runs at every reset of every test)
   * - ``top_reset_wait``
     - Four resets whose first cycle withdraws a valid that waits for its
       ready, as AXI asks of a source in reset: an insert beat held by the
       busy insert engine, a second read address behind a read whose
       ``rvalid`` is held by ``rready`` low, a second write address behind an
       address taken without data, and the next write's data behind a write
       whose ``bvalid`` is held. The test fails unless the valid was high with
       its ready low in the cycle before the reset and low in the first cycle
       with ``rst_n`` low. After each reset the registers read their reset
       values, a write reads back, and inserts and lookups are checked.
       ``+case=N`` runs case N alone
   * - ``top_upd_commit16``
     - A commit of 16 in-place writes to one RAM under traffic
   * - ``top_upd_adjacent``
     - Two and three adjacent commits on a sparse key stream (review finding
       R1)
   * - ``top_upd_b2b``
     - Back-to-back one-write commits under a burst (R1), then two to four
       such commits to distinct adjacencies on lanes that carry no key, and
       again under a sparse key stream. Every written adjacency is read back
       in both lanes once its completion record is in (commit protocol
       model, first counterexample).
   * - ``top_upd_behind_wave``
     - 40 commits of one in-place adjacency write under sparse keys, each
       followed at once by a shadow write to an adjacency that no pair names
       and an indirect read of the committed entry, first in one lane and
       then in the other. The first read must be written while the wave is
       in flight (within 40 cycles of the commit's last beat, as the
       adjacency is read at stage 48) in at least 30 of the 40 commits, and
       every read must return the committed word (commit protocol model,
       second counterexample).
   * - ``top_upd_repoint``
     - A path-list entry repointed while both lanes look up every prefix that
       uses it
   * - ``top_upd_shrink``
     - An ECMP group shrinking from 64 members to 4 and 1 under traffic, each
       member block written by fill
   * - ``top_upd_malformed``
     - One batch per error code, each with an in-place write that must stay
       invisible, checking the error registers and the aborted record
   * - ``top_rate``
     - Both lanes at 0.7 keys per cycle in bursts of up to 256, fills on four
       banks at once, and IPv4 and IPv6 node bursts fed by the stream (R6,
       R7)
   * - ``top_ecc``
     - Corrected and uncorrectable errors in a VRF binding, both roots, a leaf
       and an internal node of IPv4 and IPv6 trees, a path-list entry, a
       group, a member row, a pair in every copy and an adjacency, one lane
       at a time. Each word is then rewritten in place, in shadow or by a
       tree rebuild. Checks the punts, ``ECC_SBE_COUNT``, ``ECC_DBE_COUNT``,
       ``ECC_LOG``, ``IRQ_STATUS`` bits 2 and 3, indirect reads of the
       damaged words, and that pair copy 0 alone answers an indirect read
       (R5 as far as it can be tested without the scrubber)
   * - ``top_indirect``
     - Indirect reads of every table in both lanes under traffic, including
       the register-backed ones and profile word 3, reads right after a
       shadow write, burst or fill, reads after in-place writes, and a second
       request written while the first waits behind a long fill
   * - ``top_live``
     - A liveness event on every cycle from init done, half of them on bits
       the pairs name, with each both-down policy and table changes under
       traffic. No result may change.
   * - ``top_carve``
     - A bank without nodes given to no owner, then a bank with nodes of one
       VRF given to RPF, whose walks must miss until the bank is given back
   * - ``top_acl``
     - The whole rule table in set 0 (512 rules at ``TABLE_SHIFT`` 4), then
       sets 1 to 15 of up to 32 rules each, with prefixes, ranges, exact and
       masked protocol bytes, invalid rules and a catch-all, profiles that
       clear some key bits or select bytes past the header, and 24 batches of
       rule removals, additions and in-place rewrites, some with route changes
   * - ``top_acl_batch``
     - An ACL rule change and one or two route changes in every one of 20
       batches, keys aimed at both, four sets of overlapping rules
   * - ``top_acl_count``
     - One rule hit in every cycle of a 256-key burst on both lanes, then two
       rules hit one to five cycles apart among other keys and idle cycles.
       Every counter of the set is read, read and cleared, and read again
       through ``IND_CTRL``, then counts restart from zero. Last, one counter
       is read and cleared again and again under traffic, and the values
       returned must add up to every hit
   * - ``top_acl_carve``
     - Profiles moved to other rule sets and one disabled in place, a
       column-8 bank handed from the ACL to the LPM once the programs have
       moved out, and another from the LPM to the ACL once the trees have
       been rebuilt elsewhere, each under traffic and checked by walk counts
   * - ``top_acl_8k``
     - Full size: 8K rules in set 0 for every profile, keys aimed at the
       rules, two batches that change a few rules and write the whole
       program again beside the old one, then 160 hit counters per lane
       (hit and not hit) read back against the model. Outside CI
       (``make test TESTS=top_acl_8k``)
   * - ``top_acl_spread``
     - The same with 8K rules spread as 512 in each of the 16 sets, one
       profile per set. Outside CI
   * - ``top_rpf_mix``
     - Random profiles with the check off (both codes), loose and strict,
       every action and both default settings, 256-key bursts at 0.7 keys
       per cycle on both lanes, RPF trees mirrored from the destination's
       with merged intervals, source routes of their own, and 40 batches
       under traffic: map entries rewritten in place with the merged trees
       that name them, sets rewritten in place, a free set written in shadow
       and a map entry moved onto it, a new path list and map entry written
       in shadow for a new route, RPF profile fields rewritten in place. Each
       verdict, mode and action must be reached, and no walk may leave its
       owner's banks. Traffic goes on after the batches until 30,000
       results are checked
   * - ``top_rpf_cases``
     - Directed sources in two VRFs: /0 and /32 IPv4 and /0 and /128 IPv6
       sources, the default route on a path list of its own on the group of
       a specific route with the default flag allowed and not (U5), one host
       address with other answers in the two VRFs, path, miss, drop and
       receive leaves in both modes (U4), an invalid map entry, an empty set,
       an IPv6 check with LPM disabled, and each action (drop, punt with its
       queue, mark) against forward, route drop, receive, default unit, ACL
       deny, ACL redirect and ACL CPU results, in four phases of default-unit
       mode. Also checks the five CPU counters of lane counters B
   * - ``top_rpf_repoint``
     - Path lists P and Q on one RPF set with many prefixes behind P. One
       commit moves P to a group on other ports and P's map entry to a new
       set, and every key of that epoch or later must pass on the new ports
       and fail on the old, and every earlier key the reverse (U2). Also a
       route and its RPF route added in one commit, and a set rewritten in
       place, in a commit, and by a shadow write of a free set followed by a
       map repoint. Seed 1 builds merged RPF trees and splits and joins them
       with the repoints, seed 2 builds them unmerged
   * - ``top_rpf_shrink``
     - An ECMP group shrinking from 64 members to 1, back to 64 and to 1
       again under traffic with the strict check on, its set following in
       place, by shadow write and repoint, or staying
   * - ``top_rpf_carve``
     - A bank of column 8 moved from the destination to RPF, to the ACL and
       back, and RPF's own bank given to no owner and back, each move made
       once its old owner no longer reaches the bank, under traffic with the
       check on
   * - ``top_rpf_rate``
     - Fills and one-beat bursts to RPF banks under 0.7 keys per cycle per
       lane in bursts of up to 256 on both lanes, with ``key_ready`` checked
       every cycle. Fills must reach one write every four cycles per bank,
       and the IPv4 and IPv6 node bursts fed by the stream are reported
   * - ``top_rpf_reset``
     - Resets in mid-traffic with the check on and in the middle of an RPF
       batch, a key on both lanes in the first cycle of init done, results
       against the cleared tables (verdict not checked), counters, registers
       and the RPF tables read back as zero, then the tables rebuilt
   * - ``top_em``
     - Random exact-match inserts, rewrites, deletes of present and absent
       keys beside in-place writes, both lanes with backpressure, and the
       completion record's counts and write range
   * - ``top_em_moves``
     - Fill to 88 to 92% at ``TABLE_SHIFT`` 6, then inserts at kick-out
       bounds 10, 2, 1 and 0 with both lanes aimed at the keys a walk can
       move, checking where keys sit before and after
   * - ``top_em_batch``
     - Delete then insert and insert then delete of one key in one batch at
       85 to 95% fill, an aborted batch after moves, two double-width keys
       sharing a half, a class limit set and lifted, the stash filled to the
       first failed insert, re-inserts after deletes (R2, R3, S4)
   * - ``top_em_ecc``
     - A double-bit error in an exact-match slot of a single or double key,
       in lane 0, lane 1 or both. Keys of a damaged lane that read it punt,
       and ``ECC_LOG`` names that lane. The repair runs with keys stopped or
       in the other lane alone. Damage in one lane reads clean, so bit 29
       stays clear and the repair writes the entry back, which keeps the key
       and a double's partner. Damage in both lanes sets bits 29 and 30,
       clears the slot alone and leaves the partner for a second repair,
       which clears it as an orphan.
       Each repair is followed by the slots in both lanes, the class count
       (a limit one above the model's count admits exactly one key) and a
       re-insert (R5, S5)
   * - ``top_em_repair_stale``
     - A double key with halves in tables 0 and 2 whose table 0 half is
       damaged in both lanes. A repair of the table 2 half keeps it and sets
       bit 29 alone, and the table 0 half is then repaired alone. A single
       key is published in that slot, and the clean repair of the table 2
       half, whose link names that slot, must clear only the orphan half,
       leave the single in place and set bit 30
   * - ``top_ecc_tables``
     - Corrected and uncorrectable errors in ACL rule words, damaged in all
       four copies alike: the one candidate of a rule set, a valid candidate
       that never wins, a rule that only an invalid candidate names, and the
       last segment of a rule word, in one lane or both. Checks the punts,
       the hit counters (a key punted for its own rule words is not
       counted), the error counters, ``ECC_LOG``, ``ECC_LOST``,
       ``IRQ_STATUS`` bits 2 and 3, and that an indirect read returns copy 0
       with its flags
   * - ``top_fib_copy``
     - One member copy damaged at a time, corrected or uncorrectable, in
       groups of four rows and in a group of one row, and both copies of one
       row damaged differently. Walks whose hashed row is damaged only in
       copy 1, or whose partner row is damaged only in copy 0, must answer
       normally and report nothing, and at least 10 of them must read the
       row in each such phase. Also checks the counters, ``ECC_LOG``, the
       interrupt bits and that an indirect read returns copy 0
   * - ``top_irq``
     - Each of the seven interrupt causes (the failed insert at a class
       limit of zero), first masked, then enabled alone, then cleared by
       writing 1, with ``irq`` compared in every settled cycle against
       ``IRQ_STATUS`` and ``IRQ_ENABLE`` as the test knows them. Also a clear of bit 4 while the failover log holds
       an entry, an overflow, and a reset with an enabled interrupt pending,
       in mid-traffic and with a commit on the stream, followed by a write
       of ``IRQ_ENABLE`` offered in the first cycle after reset, taken in the
       third, that must hold
   * - ``top_em_repair_order``
     - The same in both orders, on a pair whose slots are checked in both
       lanes after every step. A repair of the clean half comes first and
       must keep it with bit 29, because its partner reads uncorrectable.
       With the table 0 half damaged, a single then takes its slot. With the
       table 2 half damaged, a double takes that slot as its half 1, so its
       link names table 1 and not the repaired half. The last repair must
       clear the orphan alone with bit 30, and the class counts are checked
       at the end
   * - ``top_em_repair_moved``
     - A walk at kick-out bound 1 moves a pair's table 2 half to table 3 and
       publishes a single in the vacated slot. A repair in the same batch
       names either the pair's table 0 half, which follows the rewritten
       link and keeps the pair, or the vacated slot, whose pending single is
       kept. The moved half is then damaged in both lanes and repaired
       alone, and a repair of the table 0 half, which now names an empty
       slot, must clear it as an orphan with bit 30
   * - ``top_em_repair_locked``
     - The same two repairs in the next batch, queued behind the walk's
       commit while its publish still locks the old partner slot. Both must
       keep their entries
   * - ``top_em_repair_keep``
     - Repairs that must keep a readable entry (E8). Single ``A`` is damaged
       in lane 0, a walk at kick-out bound 1 moves it to its one free slot
       and publishes ``K`` there, and a repair of that slot in the next batch
       must keep ``K`` with bits 29 and 30 clear. Then a single damaged in
       one lane and both halves of a clean pair are repaired. The slots are
       read in both lanes after each step, the keys are looked up in both
       lanes against the model, and the class counts are checked at the end
   * - ``top_em_ecc_walk``
     - Walks under a 256-key burst on lane 1, with lane 0 idle so that it
       answers every quad read first. A slot read by the first quad read of
       a walk step is damaged in lane 0 alone, and slots read later in the
       same step are damaged in lane 1 alone: the free end of a one-move
       path, and the entry and free end of a two-move path. The walk must
       use and move those slots, bit 29 must stay clear, and the slot
       damaged in lane 0 is then repaired and must keep its entry
   * - ``top_em_insert_wait``
     - Batches of 1, 4 and 8 inserts that move nothing at half fill, then
       batches of one and two inserts whose slots hold singles and whose
       first walk step finds a free slot (one step and one move each). Each
       batch goes in early in a 256-key burst on lane 0 or lane 1, or with no
       key load, and its completion record must come within the bound of the
       interface specification (Waits of an insert) for its counts of
       messages, walk steps and moves
   * - ``top_em_burst_both``
     - Batches of one new key, or of two to four, beside deletes and a
       rewrite, at 90% fill with single and double-width keys, while both
       lanes carry bursts of 64 to 256 keys with at least 16 idle cycles
       after each, about 0.7 keys per cycle, first overlapping and then
       alternating. Each new key is taken to walk ten steps and move twenty
       entries, and each record must come within the bound for bursts on
       both lanes (Waits of an insert), counted from the lanes' own idle
       cycles when the batch fits in the operation queue. The test fails
       when a lane breaks the burst rule or strays from 0.7 keys per cycle
   * - ``top_em_batch_over``
     - 600 single-width keys of one class at ``TABLE_SHIFT`` 6 (about 60%
       fill) in batches of 16, then batches of 40 and 70 new keys, most of
       which walk, followed by deletes of two of them and of an old key and
       a commit of no writes. The batch goes past 16 writes, so its record
       must be aborted with code 7 and count only the messages before the
       cut, as the model predicts. Every slot is then read in both lanes,
       and each present key must sit in exactly one slot of one table, the
       same in both lanes, or in the stash, with no copy left by the moves.
       A last batch of four rewrites and four deletes of keys in the tables,
       those seen in two slots first, must apply exactly 8 writes
   * - ``top_em_batch_empty``
     - 100 inserts of new keys into an empty table, which all find a free
       slot, aborted with code 7 after the 16th, then 100 deletes of the same
       absent keys, which write nothing and are applied. The keys' slots
       and the stash must be empty in both lanes after each batch
   * - ``top_em_half_walk``, ``top_em_half_abort``, ``top_em_half_delete``,
       ``top_em_half_shared``
     - A single whose cheapest path moves a single and then a double-width
       half. At kick-out bound 1 it goes to the stash, and so do its first
       two inserts at bound 2, while the walk pointer leads to the other
       double on its slots. The third insert at bound 2 must move the half in
       table 2, with every moving key looked up in both lanes. The variants
       abort that batch, delete the moved double in it, or add two doubles
       that share a half with it
   * - ``top_reset_busy``
     - Reset three times while the insert engine walks at 85 to 90% fill,
       then the tables rebuilt from zero
   * - ``top_frr_bound``
     - 2,048 prefixes behind one pair and its primary link cleared four
       times: every key accepted from 42 cycles before each event uses the
       backup, checked apart from the model, with the keys accepted 7 and 8
       cycles after the event counted
   * - ``top_frr_spread``
     - A 64-member group with the four members of row 0 dead: every flow of
       row 0 moves to a live member, and the distribution is printed and
       bounded (S1, F1 to F3)
   * - ``top_frr_policy``
     - Both links down under each both-down policy, and down, up and down
       flaps queued beside in-place commits
   * - ``top_frr_shrink``
     - An ECMP group shrinking from 64 members to 1 in one commit and by
       halves, back to 64, with random link events
   * - ``top_frr_events``
     - A liveness event in every cycle and in the first ready cycle after
       each reset, the failover log overflowed and read through the
       registers, the liveness words and the failover counters
   * - ``capacity``
     - Full size: 128K random IPv4 prefixes in one VRF, then 0.0.0.0/0
       added in one commit and removed in another (second-review case S3),
       then 32K IPv6, every interval checked after each step, and the peak
       node words per column logged (R4, outside CI, ``make capacity``)
   * - ``acl_capacity``
     - Full size, the second run of ``make capacity``: 128K random IPv4
       prefixes in one VRF beside 8K rules in 16 sets of 512, keys on both
       ends of every interval in turn with keys aimed at the rules, then
       160 hit counters per lane read back
   * - ``top_rpf_ecc``
     - Corrected and uncorrectable errors in the RPF roots, in RPF nodes of
       IPv4 and IPv6 trees, in the RPF map and in the RPF sets, one lane at a
       time, under keys with the check on (loose and strict), with it off and
       under an ACL deny. A key with the check off is never punted for an RPF
       error, but an error in its RPF root is still counted and logged. Every
       map entry in use is damaged at once, so keys whose source leaf is not
       a path must fail without a punt, and every set likewise for loose
       keys. ``ECC_LOG`` must name the destination roots before the RPF
       roots and a destination node before its RPF replica in the same
       column. Pairs of keys whose damaged reads meet in one cycle check the
       path list before the RPF map, the RPF map before the RPF set, the
       adjacency before the RPF set and an RPF root before a search column.
       A VRF binding error turns the check off
   * - ``top_rpf_scrub``
     - Single errors in RPF nodes of two columns, in RPF roots, map entries
       and sets, and one double error in each of these RAMs, both lanes,
       words that no key reads. The scrubber, at an interval of one, must
       report and rewrite every single error once and report every double
       error in each of two passes. Indirect reads, the error counters of
       both lanes, ``ECC_LOG`` (the double error first in the walk) and
       ``ECC_LOST`` are checked
   * - ``rpf_capacity4``, ``rpf_capacity6``
     - Full size, runs of ``make capacity`` with the check on: 128K random
       IPv4 or 32K random IPv6 prefixes in one VRF with an unmerged RPF view,
       beside 8K rules in 16 sets of 512, at the carving given in the design
       notes. Keys on both ends of every interval as destination and as
       source, strict in even profiles and loose in odd ones, with keys aimed
       at the rules, then 160 hit counters per lane read back
   * - ``top_rpf_disjoint4``
     - Full size, outside ``make capacity``: as ``rpf_capacity4`` with 128K
       disjoint IPv4 prefixes that touch nowhere, one in each /17 block. The
       262,145 intervals of each tree need a sixth level, which no carving
       holds beside the 8K rules, so the run fails at its load and is in
       ``KNOWN_FAIL``

ACL compiler figures
--------------------

``make acl-compile-stats`` draws rule sets of the shapes the top-level tests
use (as ``ar_acl_gen`` makes them, with a catch-all only as the last rule)
for seeds 1 to 20 at full size, compiles each, and walks 20,000 keys aimed
at the rules through every program, which must give the sequential first
match. Sets of 16 are compiled into one set of banks, one after another.
The banks are either every bank of every column or the banks the full-size
tests leave to the ACL beside the 128K-prefix IPv4 table (all four in
columns 1 to 3, three in columns 4 to 6, two in columns 7 and 8). Words and
replication (rule slots in leaves per rule) are averages over the sets that
compiled, and banks is the most banks that held ACL words.

.. list-table::
   :header-rows: 1
   :widths: 14 16 14 14 12 10 20

   * - Banks
     - Rules
     - Compiled
     - Words
     - Banks
     - Height
     - Replication
   * - Every
     - 2K in one set
     - 1 of 20
     - 27,068
     - 29
     - 8
     - 20.9
   * - Every
     - 4K in one set
     - 0 of 20
     - --
     - --
     - --
     - --
   * - Every
     - 8K in one set
     - 0 of 20
     - --
     - --
     - --
     - --
   * - Every
     - 16 sets of 512
     - 17 of 20
     - 46,635
     - 31
     - 8
     - 9.3
   * - Beside IPv4
     - 8K in one set
     - 0 of 20
     - --
     - --
     - --
     - --
   * - Beside IPv4
     - 16 sets of 512
     - 15 of 20
     - 46,085
     - 24
     - 8
     - 9.2

No set of 4K or 8K rules in one set compiles, so ``top_acl_8k`` fails at
its load and is in ``KNOWN_FAIL``. Every failure of a single set is a region
that still holds five to thirteen rules after the eighth column. Words are
not the limit, since the 2K program that compiled used 27K of the 168K words.
The regions left over are tangles of rules that overlap at one point, with
prefixes around the same pool address in fields A and B, and a cut on one
field per level frees one or two of them at a time. Whether the instruction
format can hold these sets is still open, because the compiler is greedy. In
a trial with the protocol cut at the root, the destination port below it and
four times as many copies allowed per cut, five of six 2K sets compiled, but
still no 4K or 8K set.

Beside the IPv4 table, two of the five 16-set draws that failed ran out of
room in the banks, and the other three left a region of five to eleven rules.
The tests draw a rule set again when it does not compile, up to 40 times, so
``top_acl_spread`` and ``acl_capacity`` load all 16 sets even where a draw of
all 16 in the table fails.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Scope
   * - ``lane_ctrl``
     - Waves of 1 to 16 slots against sparse and bursty keys, adjacent waves,
       long result backpressure, credits at their limit, reset in mid-traffic
   * - ``table_mem``
     - Operation order per RAM, free-cycle service, fills, reads, wave writes
       never early or late, carve map, clearing after reset, single and double
       errors injected on the stored word, profile word 3, reads past the depth
       of the register tables and the single-word groups at any address
   * - ``secded``, ``ram_map``
     - The SECDED codec at every width in use, and the RAM wrappers' macro
       tiling against the behavioural array
   * - ``lpm``
     - Key builder and LPM pipeline against a brute-force longest match and a
       bit-serial CRC, with hand-built trees that skip columns or run past
       column 8, and the RPF instance of the pipeline with its key, enable
       and earlier result stage
   * - ``rpf``
     - The reverse-path check unit against a reference of the verdict rules:
       each leaf kind, mode, map entry and set, errors on every read, and
       which reads are made
   * - ``fib``, ``fib_merge``
     - FIB walk outcomes, errors on every table, precedence lists and every
       default mode against a C++ model, with the liveness map changing under
       the keys and each both-down policy
   * - ``fib_frr``
     - A 64-member group with row 0 dead, revived, and then one member dead.
       Flows on live members must stay, and moved flows must spread over
       members and rows
   * - ``fib_live``
     - Liveness map and failover log against a cycle-level model: an event in
       every cycle, repeats and changes to one bit in consecutive cycles,
       overflow, clears, reset, and a map rebuilt from the word reads and
       the log
   * - ``update``, ``update_full``
     - Every message type and error code, stable sorting of commits, full
       queues and completion FIFO, reset in mid-batch and mid-commit, and
       the RPF tables in writes, bursts, fills, commits and malformed
       messages
   * - ``csr``
     - Every register, W1C, snapshots, the completion FIFO read path, reset,
       the RPF counters and indirect reads of tables 27 to 30
   * - ``csr_errors``
     - The error counts of ``ar_csr_errors`` driven at 51 errors per lane and
       cycle into saturation, then cleared, with ECC_LOG naming tables 27 to
       30. ``UPD_ERR_COUNT`` steps by one at most per cycle, so the
       testbench forces it to 700 below its top and releases it, and it then
       counts into saturation
   * - ``em``, ``em_small``
     - Exact-match engines of both lanes and the stash, at full depth and at
       64 slots, against a reference lookup: single hits in each table,
       copies, doubles in all six table pairs, near misses, stash hits per
       lane, uncorrectable reads, reset in mid-traffic
   * - ``cuckoo``
     - Insert engine with behavioural lanes and queues against a key-set
       model: fill to the first failure, delete and insert in one batch,
       aborts after moves, doubles sharing a half, uncorrectable slots on the
       walk and their repair, class limits, bounds 0 and 1, stash full
   * - ``cuckoo_batch_view``, ``cuckoo_walk_path``, ``cuckoo_s4_batch``,
       ``cuckoo_stash_rewrite``, ``cuckoo_em_hold``
     - The five counterexamples of the cuckoo move model, one directed case
       each (``doc/cuckoo_model.rst``)
   * - ``cuckoo_limit_lift``
     - A class limit reached, two failed inserts, the limit lifted, then
       stash inserts of that class
   * - ``cuckoo_double``, ``cuckoo_mixed``
     - The ``cuckoo`` run with double-width or mixed keys: fill to the first
       failure, churn, aborts and uncorrectable slots, with walks that move
       halves and every key that reads a written slot looked up before and
       after each ordinary write
   * - ``cuckoo_half_walk``, ``cuckoo_half_batch``, ``cuckoo_half_locks``,
       ``cuckoo_half_abort``, ``cuckoo_half_view``, ``cuckoo_wide_walks``
     - Directed walks that move halves: lane 1 held, rewrites, deletes and
       aborts in the batch, locked, listed or uncorrectable partners, and a
       double-width key that walks twice (the last three from the
       double-width model, ``doc/cuckoo_model.rst``)
   * - ``cuckoo_repair_order``, ``cuckoo_repair_reverse``,
       ``cuckoo_repair_moved``, ``cuckoo_repair_locked``
     - Repairs of double-width halves (E2): a half repaired unread, a new
       key in its slot and the other half repaired, with the table 0 half
       first or the table 2 half first and the new key's publish in the
       same batch or in one that lane 1 holds; a repair whose partner a walk
       has just moved, and one of the slot the half left; a repair whose
       partner slot holds a walk's publish still locked. Each batch's bit 30
       is checked against the testbench's rule
   * - ``cuckoo_repair_keep``, ``cuckoo_repair_pair``,
       ``cuckoo_repair_orphan``
     - Repairs that keep a readable entry (E8 to E10): a walk moves a single
       out of a slot damaged in lane 0 and publishes a new key there, whose
       repair in the next batch must keep it, then repairs of singles damaged
       in lane 0 alone, and repairs beside publishes of their own batch. A
       clean pair is repaired from both halves and one half damaged in lane 1.
       A half whose partner reads uncorrectable is kept, the partner is
       cleared alone, and the orphan is then repaired twice in one batch.
       Lane damage is modelled in the check bits only, so the quad read
       passes on the other lane's copy. The engine's class counts are
       compared with the testbench's after each step
   * - ``cuckoo_home_wait``
     - A walk's last move held at the operation port for 40 cycles while
       the next insert is taken, so its home read waits behind the move. The
       move lands in one of the next key's slots and its other slots are
       taken. The wait (cycles in ``S_HOME_READ`` with the port busy) must be
       above zero, the move must be taken before the home read, and both
       inserts must succeed and commit. Two planted faults in a scratch copy
       failed it at both seeds: a home read loaded over the waiting move, and
       messages refused while an operation waits, which leaves the wait at
       zero
   * - ``cuckoo_long_batch``
     - Batches past 16 in-place writes: 100 inserts into an empty table
       (the first 16 performed), 8 inserts and 66 deletes in one applied
       batch, then 17, 20, 32, 40 and 70 inserts into a table 80% full, each
       aborted batch followed by a check of one placement per key and a
       batch of 8 rewrites and deletes that must report 8 writes. The
       checker's ``a_doomed_quiet`` and ``a_list_room`` are on throughout
   * - ``cuckoo_stash_race``, ``cuckoo_stash_race_new``
     - A full stash whose last entry is freed by a completion held back
       until the decision cycle of a stash rewrite at 15 listed writes, or
       of a new stash key at 16. The message must fail or doom the batch,
       and every key keeps one placement
   * - ``cuckoo_abort_reuse``, ``cuckoo_view_merge``
     - The next batch behind an abort clean-up that lane 1 has not yet
       performed, publishing a key in the stale slot or walking an occupant
       into it, and later messages of a batch that delete the moved key or
       rewrite the walking key, each aborted (design review rows E20 and
       E21)
   * - ``table_mem_scrub_wave``
     - A wave write to each of 48 exact-match words queued at its scrub
       read. Every write-back must be cancelled and every word read back
       with the wave's data
   * - ``emq_merge``
     - The merge of both lanes' quad answers against the testbench's own
       rule: answers from either lane first, ties, a flagged copy held for
       the other lane's with the same lane's later answers queued behind it,
       the queue full at four open reads, directed walk steps led by either
       lane whose later reads are damaged only in the trailing lane, and the
       lag at its bound of 136
   * - ``table_mem_em_hold``
     - A commit write waiting on one exact-match table while moves into it
       and into two other tables queue behind it, with a lookup that must
       find the moving entry (the fifth cuckoo model counterexample on the
       table memory side)
   * - ``table_mem_scrub_pass``
     - One whole scrub pass at interval 1 and the start of the next, with
       single errors in nine RAMs up to the last word of the walk (the last
       RPF set) and a double error in the first RAM. The pass is stopped
       halfway for 70,000 cycles and must then resume at once at interval
       65,535. Each single error is reported once, in walk order, and reads
       clean afterwards, the double error is reported in both passes and
       stays, and the pass holds exactly one read per word of the scrubbed
       RAMs (28,096 at ``TABLE_SHIFT`` 6), counted from the table sizes of the
       specification. A read made in the cycle of the pass pulse belongs to
       the next pass
   * - ``cuckoo_half_after_single``
     - A single-width key whose cheapest path moves a single and then a
       double-width half, at bounds 1, 2 and 3. At bound 2 it goes to the
       stash while the walk pointer (table 0 after reset) leads to an
       occupant whose paths move three entries, and takes the two-move path
       once the pointer has reached the half's table
   * - ``update_em``
     - The update engine with the insert engine on: records, aborts and the
       key set in both lanes
   * - ``acl``
     - ACL pipeline and counters with behavioural banks and rule copies:
       compares of both widths, hashes, skips, leaves at every column, empty
       and carved-away words, uncorrectable reads, against a first-match
       reference and a program walk, and the counters under bursts, spaced
       hits and racing reads and clears (R9)
   * - ``ram_map_macros``, ``table_mem_macros``
     - The same as ``ram_map`` and ``table_mem`` on the macro models that
       synthesis uses

Coverage
--------

``make coverage`` runs every test of ``make test-verilator`` with line,
branch and user coverage on, merges the data files of all runs and writes the
summary of ``scripts/coverage_summary.py`` to ``build/coverage/summary.txt``.
A line or branch point counts once per source place and is hit when any
instance hit it. The summary gives lines and branches for the whole RTL and
for each unit, the cover points below, the points of each exclusion, and
every point that was never hit.

The target fails when a test fails, when a cover point below has a count of
zero, or when any unit stays below 90% of its lines or of its branches
(``COVERAGE_MIN``). The summary is still written in each case.
``COVERAGE_SEEDS=first`` runs only the first seed of each test.
``make coverage-summary`` merges the data files already in
``build/coverage`` without running anything, for instance after a run was
stopped or after a single test was run again.

A unit is named after its top module and holds these files. A file goes to
the first unit in the list that matches it.

.. list-table:: Units of the coverage summary
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - RTL files
   * - packages
     - ``rtl/*/*_pkg.sv`` and the interfaces in ``rtl/if``
   * - ``ar_top``, ``ar_csr``, ``ar_update_engine``
     - ``rtl/top``, ``rtl/csr``, ``rtl/update``
   * - ``ar_lane_ctrl``
     - ``ar_lane_ctrl.sv``, ``ar_lane_fifo.sv``
   * - ``ar_live_map``
     - ``ar_live_map.sv``, ``ar_fo_log.sv``
   * - ``ar_key_builder``
     - ``ar_key_builder.sv``, ``ar_byte_select.sv``, ``ar_crc16.sv``
   * - ``ar_lpm_pipe``
     - the rest of ``rtl/search``
   * - ``ar_result_builder``, ``ar_fib_resolver``, ``ar_frr_selector``
     - one file each in ``rtl/result``
   * - ``ar_rpf_check``
     - ``rtl/rpf``
   * - ``ar_acl_count``
     - ``ar_acl_count.sv``, ``ar_acl_increment.sv``
   * - ``ar_acl_pipe``
     - the rest of ``rtl/acl``
   * - ``ar_em_engine``, ``ar_em_stash``, ``ar_emq_merge``
     - one file each in ``rtl/em``
   * - ``ar_cuckoo_insert``
     - ``rtl/em/ar_cuckoo_*``
   * - ``ar_tmem_scrub``, ``ar_tmem_quad``
     - one file each in ``rtl/mem``
   * - RAM models
     - the RAM wrappers and the macro models (``ar_ram_*``, ``ar_fakeram*``,
       ``ar_fakeregfile*``)
   * - ``ar_table_mem``
     - the rest of ``rtl/mem``

.. list-table:: Coverage exclusions (``dv/coverage_exclusions.txt``)
   :header-rows: 1
   :widths: 30 70

   * - Pattern
     - Reason
   * - ``rtl/check/*``
     - The bound checkers are simulation code outside the design, and their
       failure branches never run in a passing test. The summary still
       reports their points.
   * - ``rtl/search/ar_crc16.sv:*``
     - The tap matrix is a constant function evaluated at elaboration, and
       the rest of the file is continuous assignments.
   * - ``rtl/pkg/ar_pkg.sv:*``
     - Constants, types and ``scaled_log2``, which sizes each table from
       ``TABLE_SHIFT`` while the design elaborates. Which of its branches
       run depends on the build's table sizes, not on a test.

Builds and runs
~~~~~~~~~~~~~~~

Tests that share sources, top, C++ and optimisation level share one
Verilator build, which gives 22 coverage builds. The top-level tests need two
of them (``dv/top/tb.f`` and ``dv/top/tb_em.f``). The runs are listed build by
build, so make starts the runs of a finished build before the builds further
down the list. ``COVERAGE_BUILDS`` bounds the builds at a time, because build
*i* of the list waits for build *i* - ``COVERAGE_BUILDS`` to end. By default
it allows one build per 4 GB (``COVERAGE_BUILD_GB``) of the memory available
when make starts. Without this order make started every build before any
run, and a run on a shared machine had finished 17 of its 95 runs when it was
stopped after 56 minutes.

A coverage build differs from a ``make test-verilator`` build in four ways,
none of which changes what a test checks:

* The generated C++ is compiled at ``-O0`` (``VERILATOR_OPT``). On a loaded
  machine a top-level build at the default ``-Os``, and again at ``-O1``, was
  still compiling after an hour, because Verilator puts the whole top into
  three very large files. A test can name another level for its build
  (``T_VERILATOR_OPT``). The two ``table_mem`` builds take ``-O1``, because
  their runs are long beside the build.
* A build has its own time limit (``VERILATOR_BUILD_TIMEOUT``, 3,600 s),
  apart from the runs, and a run gets three times its test's limit
  (``COVERAGE_TIMEOUT_FACTOR``).
* The top-level builds add the cover modules (``dv/cover/cover.f``).
* The data files of the runs to come are removed first, so that no figure
  comes from an earlier run.

``make test-verilator-ci`` keeps the Verilator build working in CI. It runs
``top_smoke`` and every unit test, first seed each, without coverage and at
``-O0``, in ``build/verilator-ci``.

Two testbench choices come from Verilator 5.052. The ``acl`` testbench takes
the width of a counter word from the package's code width, because Verilator
sizes ``$bits`` of a port reached by a path into a RAM instance from the
module's default parameters (64 bits where the word has 57), and flips drawn
above bit 56 were lost. The ``csr`` testbench finds a counter from its
register block and offset, because a loop over every lane and counter was
unrolled at each inlined read and took the front end past 6 GB.

Results
~~~~~~~

``make coverage COVERAGE_SEEDS=first JOBS=6`` ran to its end on commit
``7fd340a`` in 44 min, on a machine shared with synthesis and simulator
runs. That commit differs from this tree only in documents and in a harness
branch for fixed key bursts at rates that no test draws. All 121 runs passed
and wrote data, and the target passed: every unit reached 90% of its lines
and of its branches, and all 31 cover points were hit. The figures of
commit ``e538bb1``, before the check, were 98.3% of lines (709 of 721) and
99.0% of branches (1,026 of 1,036).

.. list-table:: Coverage of ``make coverage COVERAGE_SEEDS=first`` on commit ``7fd340a``
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Lines
     - Branches
   * - All units
     - 754 of 765, 98.6%
     - 1,053 of 1,062, 99.2%
   * - ``ar_top``
     - 3 of 3, 100%
     - 2 of 2, 100%
   * - ``ar_csr``
     - 56 of 56, 100%
     - 86 of 86, 100%
   * - ``ar_update_engine``
     - 86 of 87, 98.9%
     - 158 of 166, 95.2%
   * - ``ar_lane_ctrl``
     - 15 of 15, 100%
     - 44 of 44, 100%
   * - ``ar_live_map``
     - 9 of 9, 100%
     - 10 of 10, 100%
   * - ``ar_key_builder``
     - 9 of 9, 100%
     - 20 of 20, 100%
   * - ``ar_lpm_pipe``
     - 19 of 19, 100%
     - 34 of 34, 100%
   * - ``ar_result_builder``
     - 33 of 33, 100%
     - 18 of 18, 100%
   * - ``ar_fib_resolver``
     - 15 of 15, 100%
     - 32 of 32, 100%
   * - ``ar_frr_selector``
     - 33 of 33, 100%
     - 10 of 10, 100%
   * - ``ar_rpf_check``
     - 16 of 16, 100%
     - 8 of 8, 100%
   * - ``ar_acl_pipe``
     - 33 of 33, 100%
     - 30 of 30, 100%
   * - ``ar_acl_count``
     - 18 of 18, 100%
     - 28 of 28, 100%
   * - ``ar_em_engine``
     - 25 of 25, 100%
     - 20 of 20, 100%
   * - ``ar_em_stash``
     - 4 of 4, 100%
     - 6 of 6, 100%
   * - ``ar_emq_merge``
     - 11 of 11, 100%
     - 36 of 36, 100%
   * - ``ar_cuckoo_insert``
     - 192 of 194, 99.0%
     - 265 of 266, 99.6%
   * - ``ar_table_mem``
     - 144 of 152, 94.7%
     - 156 of 156, 100%
   * - ``ar_tmem_scrub``
     - 11 of 11, 100%
     - 20 of 20, 100%
   * - ``ar_tmem_quad``
     - 5 of 5, 100%
     - 14 of 14, 100%
   * - RAM models
     - 17 of 17, 100%
     - 56 of 56, 100%
   * - Excluded
     - 354 checker points (312 hit), 3 of ``ar_crc16`` (none hit), 4 of
       ``ar_pkg`` (3 hit)
     -

No point of the packages is left outside the ``ar_pkg`` exclusion, so they
have no row. These are the 20 points that no run hit:

* Eight lines of the constant functions that build the Hsiao matrices in
  ``ar_secded_enc`` and ``ar_secded_dec``, and the line and four branches of
  ``words_log2`` in ``ar_upd_header_check``. They run only at elaboration,
  where Verilator counts nothing.
* The four ``if`` arms of ``beats_m1_max`` and ``write_stage`` in
  ``ar_upd_header_check``, whose bodies are a ``return``. Verilator does not
  count such an arm, although the runs take it.
* Two ``default`` arms of the message kind in ``ar_cuckoo_plan``, which only
  a kind other than insert, delete and repair reaches, and the last ``else``
  of an insert's outcome at a confirm (line 335), which was not looked into.

Cover points
------------

The corner cases of the requirements are written as SVA ``cover property``
statements in ``dv/cover``. Each cover module is bound into ``ar_top`` or
into a unit and only reads signals. ``make coverage`` adds them to the
Verilator builds of the top-level tests and counts them with
``--coverage-user``. The summary adds the counts of every instance, so a
point of a per-lane block counts both lanes.

Some corners are changes of the route set, which the lanes never see as
such. The LPM tables hold range trees, so a prefix length is not visible in
the RTL. These points are written as the event that the corner must cause
in the hardware, and the table says how.

.. list-table:: Test plan cover points
   :header-rows: 1
   :widths: 22 24 54

   * - Corner
     - Property
     - What is counted
   * - /0 and /128 in one VRF
     - ``c_v6_host_and_default`` (``ar_lpm_cover``)
     - An IPv6 key whose walk ends in a leaf interval one address wide that
       holds a route, between two intervals of one other route. In the
       root word or in any column. The module is bound into every
       ``ar_lpm_pipe``, so the reverse-path walk's source addresses count
       too.
   * - Delete of a more specific prefix
     - ``c_root_switch_under_keys``
     - A commit wave rewrites an IPv4 or IPv6 root word while a result is
       presented. The lanes cannot tell a delete from other tree changes, so
       the model checks the delete itself.
   * - Insert at the kick-out bound while both lanes look up the moved keys
     - ``c_insert_at_bound``
     - An insert succeeds after as many moves as ``KICK_BOUND`` allows (the
       ordinary exact-match writes since the previous insert or delete),
       while both lanes had exact-match hits. Which keys hit is not checked.
   * - Primary and backup both down
     - ``c_both_down``
     - A result with reason both down, per lane
   * - A flap inside a commit
     - ``c_flap_in_commit``
     - One liveness bit goes down and up, or up and down, while one commit
       is open in lane 0 (from its first wave operation to the wave's last
       slot). Events on other bits may come in between.
   * - ECMP group shrinking from 64 to 1
     - ``c_ecmp_64_to_1``
     - A group word rewritten from 16 member rows to one, or a path-list
       entry moved from a group of 16 rows to a group of one row
   * - An ACL rule and a route change in one batch
     - ``c_acl_and_route_batch``
     - A commit whose batch wrote an ACL rule and a route table (a root,
       a column, the path list, a group, member rows, a pair or an
       adjacency)
   * - Stash full
     - ``c_stash_full``
     - ``stash_used`` at 64
   * - Scrub write-back race
     - ``c_scrub_race``, ``c_scrub_write_back`` (``ar_scrub_cover``)
     - A write-back of a corrected word that the table RAM drops because the
       word was written after the scrub read, and one that the RAM takes.
       Bound into every ``ar_tmem_ram``, which makes that decision.
   * - A wave of 16 writes
     - ``c_wave_of_16``
     - A wave slot with index 15 that is the wave's last, per lane
   * - Reset under traffic
     - ``c_reset_under_traffic``
     - Reset asserted in the cycle after a key was accepted or a result was
       presented
   * - Loose and strict check, each with every verdict
     - ``c_rpf_loose_passed``, ``c_rpf_loose_failed``,
       ``c_rpf_loose_error``, ``c_rpf_strict_passed``,
       ``c_rpf_strict_failed``, ``c_rpf_strict_error`` (``ar_rpf_cover``)
     - The verdict of a key whose profile sets that mode, as the check
       registers it. A reserved mode is off and counts nowhere.
   * - Each action of a failed check applied to a result
     - ``c_rpf_action_drop``, ``c_rpf_action_punt``, ``c_rpf_action_mark``
       (``ar_rpf_action_cover``)
     - A failed verdict meeting a result that is neither an error punt nor a
       drop, in the resolver's last stage, with the profile's action. The
       key builder turns the reserved action into drop, so it counts there.
   * - Each RPF leaf kind with the check on
     - ``c_rpf_leaf_path``, ``c_rpf_leaf_miss``, ``c_rpf_leaf_drop``,
       ``c_rpf_leaf_receive`` (``ar_rpf_cover``)
     - The source walk's result as it reaches the map read, for a key with
       the check on and no uncorrectable read on its walk. A walk that ends
       at an empty node or in a bank not owned by RPF counts as a miss.
   * - An uncorrectable error in each RPF RAM
     - ``c_rpf_root4_error``, ``c_rpf_root6_error``, ``c_rpf_column_error``
       (``ar_rpf_walk_cover``), ``c_rpf_map_error``, ``c_rpf_set_error``
       (``ar_rpf_cover``)
     - An uncorrectable read of the RPF IPv4 or IPv6 root word, of an RPF
       node in a column bank, of the RPF map or of the RPF set, made for a key
       with the check on. The root words are read before the key builder
       knows the profile, so their error flags are held two cycles to meet
       it. ``ar_rpf_walk_cover`` is bound into both LPM walks of a lane and
       counts only in the reverse-path one.
   * - A bank given to another owner
     - ``c_carve_owner_change`` (``ar_carve_cover``)
     - A carve word write, in a wave or in shadow, that changes the owner of
       at least one bank among destination, ACL, RPF and none. Bound into
       each lane's small configuration registers, which hold the carve map.

Unless named, the property is in ``ar_top_cover``. The summary fails when a
planned point has a count of zero, including a point that is missing from the
coverage data.

``make coverage COVERAGE_SEEDS=first`` on commit ``6a0a07f`` hit every point,
without the data of ``top_rpf_mix`` and ``top_rpf_scrub`` (see Results). The
counts below add both lanes and every instance.

.. list-table:: Cover point counts of ``make coverage COVERAGE_SEEDS=first`` on commit ``6a0a07f``
   :header-rows: 1
   :widths: 34 12 54

   * - Property
     - Count
     - Tests that hit it
   * - ``c_v6_host_and_default``
     - 334
     - ``top_smoke``, ``top_random``, ``top_indirect`` and two more
   * - ``c_root_switch_under_keys``
     - 137
     - ``top_random``, ``top_acl_batch``, ``top_live`` and nine more
   * - ``c_insert_at_bound``
     - 2
     - ``top_em_moves``, ``top_em_burst_both``
   * - ``c_both_down``
     - 25,530
     - ``top_acl``, ``top_frr_policy``, ``top_acl_batch`` and seven more
   * - ``c_flap_in_commit``
     - 54
     - ``top_frr_policy``
   * - ``c_ecmp_64_to_1``
     - 170
     - ``top_reset``, ``top_upd_shrink``, ``top_rpf_shrink``,
       ``top_frr_shrink``
   * - ``c_acl_and_route_batch``
     - 57
     - ``top_acl``, ``top_acl_batch``, ``top_reset`` and ten more
   * - ``c_stash_full``
     - 4,019
     - ``top_em_batch``
   * - ``c_scrub_race``
     - 3
     - ``top_scrub_retry``
   * - ``c_scrub_write_back``
     - 300
     - ``top_scrub_retry``
   * - ``c_wave_of_16``
     - 862
     - ``top_reset_busy``, ``top_em_moves``, ``top_em_batch`` and 11 more
   * - ``c_reset_under_traffic``
     - 11
     - ``top_reset``, ``top_reset_busy``, ``top_rpf_reset`` and two more
   * - ``c_rpf_loose_passed``
     - 16,691
     - ``top_rpf_ecc``, ``top_rpf_cases``, ``top_rpf_repoint`` and four more
   * - ``c_rpf_loose_failed``
     - 17,001
     - ``top_rpf_ecc``, ``top_rpf_cases``, ``top_rpf_rate`` and four more
   * - ``c_rpf_loose_error``
     - 2,085
     - ``top_rpf_ecc``
   * - ``c_rpf_strict_passed``
     - 21,838
     - ``top_rpf_ecc``, ``top_rpf_repoint``, ``top_rpf_shrink`` and four more
   * - ``c_rpf_strict_failed``
     - 58,175
     - ``top_rpf_ecc``, ``top_rpf_rate``, ``top_rpf_repoint`` and four more
   * - ``c_rpf_strict_error``
     - 3,076
     - ``top_rpf_ecc``
   * - ``c_rpf_action_drop``
     - 31,952
     - ``top_rpf_ecc``, ``top_rpf_rate``, ``top_rpf_carve`` and four more
   * - ``c_rpf_action_punt``
     - 15,787
     - ``top_rpf_ecc``, ``top_rpf_carve``, ``top_rpf_repoint`` and four more
   * - ``c_rpf_action_mark``
     - 14,654
     - ``top_rpf_ecc``, ``top_rpf_carve``, ``top_rpf_repoint`` and four more
   * - ``c_rpf_leaf_path``
     - 90,070
     - ``top_rpf_ecc``, ``top_rpf_repoint``, ``top_rpf_shrink`` and four more
   * - ``c_rpf_leaf_miss``
     - 13,216
     - ``top_rpf_rate``, ``top_rpf_cases``, ``top_rpf_ecc`` and three more
   * - ``c_rpf_leaf_drop``
     - 4,572
     - ``top_rpf_ecc``, ``top_rpf_rate``, ``top_rpf_cases`` and three more
   * - ``c_rpf_leaf_receive``
     - 7,278
     - ``top_rpf_ecc``, ``top_rpf_cases``, ``top_rpf_carve`` and three more
   * - ``c_rpf_root4_error``
     - 1,441
     - ``top_rpf_ecc``
   * - ``c_rpf_root6_error``
     - 983
     - ``top_rpf_ecc``
   * - ``c_rpf_column_error``
     - 2,298
     - ``top_rpf_ecc``
   * - ``c_rpf_map_error``
     - 1,078
     - ``top_rpf_ecc``
   * - ``c_rpf_set_error``
     - 344
     - ``top_rpf_ecc``
   * - ``c_carve_owner_change``
     - 234
     - ``top_rpf_reset``, ``top_rpf_carve``, ``top_acl_carve`` and ten more

Three points come from tests written for them. ``c_flap_in_commit`` comes
from ``top_frr_policy``, which flaps the primary link from the commit until
16 cycles after the commit's last beat is taken, because a flap queued once
beside the commit was over before the parser passed the first wave operation
to the lanes. ``c_scrub_race`` comes from the fourth round of
``top_scrub_retry``, which rewrites bursts of twelve damaged bindings around
the place the corrected reports give for the walk (3 races in 300
write-backs). ``c_insert_at_bound`` needs an insert that uses its whole
kick-out bound while both lanes hit, which ``top_em_moves`` and
``top_em_burst_both`` reach once each.

The error verdicts and the five points of uncorrectable RPF reads come from
``top_rpf_ecc`` alone. The tests that hit ``c_v6_host_and_default`` leave
the check off and no RPF test hit it, so its count is still the destination
walk's alone. Most ACL and RPF tests count 16 for ``c_carve_owner_change``,
because the ACL plane writes the carve word of every column in both lanes
before traffic. The moves under traffic come on top of these, for instance
10 in ``top_rpf_carve`` (five moves in each lane).

Other corners are driven by the named tests on purpose but not counted:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Waves of every size from 1 to 16 slots
     - ``lane_ctrl``
   * - A wave held back by the oldest key's slack
     - ``lane_ctrl``, ``top_upd_b2b``
   * - 128 keys outstanding with ``key_ready`` low
     - ``lane_ctrl``
   * - Prefix lengths 0, 32 and 128, a /0 and a host route in one VRF
     - ``top_random``
   * - Trees with leaves in the root, in column 8 and in between, with skips
     - ``lpm``
   * - Every default mode
     - ``fib_merge``
   * - ECMP groups of 1 and of 64 members
     - ``top_upd_shrink``
   * - Every update error code
     - ``update``, ``top_upd_malformed``
   * - A full operation queue and a full completion FIFO
     - ``update``
   * - A corrected and an uncorrectable error on a read
     - ``table_mem``, ``fib``, ``top_ecc``
   * - An uncorrectable error in a non-chosen candidate's pair
     - ``top_ecc``
   * - An indirect read right after a shadow write
     - ``top_indirect``
   * - An indirect read queued behind a wave's write to the same RAM
     - ``top_upd_behind_wave``
   * - One-write commits back to back on lanes with no key
     - ``top_upd_b2b``
   * - A walk that reaches a carved bank
     - ``top_carve``
   * - A liveness event accepted on every cycle
     - ``top_live``

Test hooks
----------

The behavioural model of every table RAM has a simulation-only task
``flip(word, mask)`` that XORs the stored word with ``mask``. The data bits
sit in the low bits of the mask and the check bits above them. A word is
protected in segments of at most 64 data bits, where data bits
``[64k+63:64k]`` form segment ``k``. Flipping one data bit therefore gives a
corrected error and flipping two data bits of one segment an uncorrectable
one. One bit in each of two segments is still corrected.

``tb_top`` calls the task on the falling edge, away from the RAM writes, at
these paths, where ``l`` is the lane, ``c`` the column 0 to 7, ``b`` the bank
and ``p`` the pair copy:

.. list-table::
   :header-rows: 1

   * - Table
     - Instance under ``u_dut.g_lane[l].u_table_mem``
     - Word index
   * - VRF binding, IPv4 and IPv6 roots
     - ``u_vrf_bind.u_ram``, ``u_root4.u_ram``, ``u_root6.u_ram``
     - VRF
   * - Path list, ECMP group, adjacency
     - ``u_fib.u_path.u_ram``, ``u_fib.u_group.u_ram``, ``u_fib.u_adj.u_ram``
     - Table address
   * - Member rows, copy ``c``
     - ``u_fib.u_member.g_copy[c].u_table.u_ram``
     - Row
   * - Protected pairs
     - ``u_fib.u_pair.g_copy[p].u_table.u_ram``
     - Pair index
   * - ACL rules, copy ``c``
     - ``u_rule.g_copy[c].u_table.u_ram``
     - Rule number
   * - Search columns
     - ``g_col[c].g_bank[b].u_bank.u_ram``
     - Row, the column address without its bank bits

We only flip while no key is in flight, so every later key sees the damage.
The harness keeps each damaged word with the epochs it is damaged for. Any
write to the word, in shadow or in place, ends the damage at the epoch of the
batch's commit, and a tree rebuild makes a damaged node unreachable from that
epoch. A key is expected to be an error punt when its VRF binding, either
root word, a column word its walk visits, or a FIB word its walk uses is
uncorrectable at the key's epoch. The model lists the FIB words, and the
builder's image gives the column words.

Each such read is also expected to add one to ``ECC_SBE_COUNT`` or
``ECC_DBE_COUNT``. The counts are exact only while one word per lane is
damaged, because reports of two reads in one cycle merge. With several words
damaged the test checks bounds. Which pair copy serves which candidate is not
specified, so a pair is damaged in every copy alike, and so is a rule, whose
four copies serve the leaf's candidates in an order the specification leaves
open. The member copies are specified: the hashed row is read from copy 0 and
the partner row from copy 1, so the harness keeps their damage apart. A key
whose only damaged pair is a non-chosen candidate may or may not be counted,
and the test accepts either.

Test command run time
---------------------

CI runs the test command through ``.ci/run``. The requirements aim it at half
an hour, and it must finish within 75 minutes on two cores. make starts jobs
in the order of its goals and of their prerequisites, so ``.ci/run`` names the
goals as ``formal-ci test-verilator-ci test mutants lint elab``. The proofs,
the longest single runs, then start first, the Verilator builds next, and the
short unit runs fill the cores at the end. Top-level tests come before unit
tests in ``TESTS`` because ``dv/top/test.mk`` is read first.

Most of a top-level run used to be compilation. The simulator compiled the
harness and the model (18 C++ files) again in every run, which took about
100 s of the 115 to 150 s of CPU time of a run. The Makefile now compiles the
C++ of a test once into a shared library under ``build/harness``, one library
per set of sources, and every run of every test with those sources loads it.
The RTL is still elaborated in each run, because the simulator's compile cache
takes no run with a random start state and no loaded library. No check, seed
or case has changed, and a run ends as it did (``top_smoke`` seed 1 checks
3,050 results in 18,852 cycles either way).

A mutant run needs only its verdict, so it now ends at its first error
message (``STOP_AT_FIRST_ERROR``). A passing run has none, so no verdict can
change. The saving depends on where the first error falls, and in the three
``table_mem`` mutants we sampled it was small, because that testbench already
stops after 20 errors. In simulation time the first error and the end of the
full run were 77,040 and 77,230 for ``m068``, 2,586,986 and 2,590,786 for
``m038``, and 5,563,775 and 5,646,696 for ``m007``.

We measured the CPU time (user and system, ``/usr/bin/time`` around each
simulator run) with ``make JOBS=2 TOP_SEEDS=first test``, on a machine shared
with other jobs at a load average of 25 to 33 on 8 cores. The first eight
top-level tests ran before the change as well (``top_smoke`` to
``top_upd_repoint``, 1,014 s before and 196 s after, 102 s less per run). The
other rows were not run again on this tree and are given from earlier runs.

.. list-table:: CPU time of the test command by step
   :header-rows: 1
   :widths: 20 14 22 22 22

   * - Step
     - Runs
     - Before (s)
     - After (s)
     - Source
   * - ``test``, top-level
     - 44
     - about 5,940
     - 1,439
     - After measured. Before is the eight tests measured, and 102 s more
       per run for the other 36
   * - ``test``, unit
     - 93
     - not measured
     - 362
     - After measured. Only the six ``fib`` runs changed, by the compile of
       their two C++ files
   * - ``formal-ci``
     - 10
     - about 2,150
     - unchanged
     - The formal proofs notes (Runs): 1,791 s for the nine k-inductions
       on an idle machine and 361 s of CPU for the bounded run
   * - ``test-verilator-ci``
     - 39 in 19 builds
     - at most 6,456
     - about 260 less
     - Before, 3,228 s of wall clock with ``JOBS=2`` on a loaded machine.
       The two ``table_mem`` builds now take ``-O1``. Build and first run
       took 428 s of CPU time against 566 s at ``-O0`` for ``table_mem``, and
       306 s against 430 s for ``table_mem_macros`` (``make test-verilator
       VERILATOR_SEEDS=first`` with each ``VERILATOR_OPT``), and their runs
       went from 428 s and 454 s to 65 s and 70 s. The ``acl`` run now passes
   * - ``mutants``
     - 77
     - not measured
     - not measured
     - Samples above
   * - ``lint``, ``elab``
     - 
     - not measured
     - unchanged
     - 

The release tree's ``.ci/run`` took 37 min 46 s on eight cores and 221 min of
CPU time. The top-level tests alone now take about 75 min less (44 runs of 102
s), and the Verilator subset about 4 min less, which leaves about 142 min, or
about 71 min on two cores if make keeps both busy. That is within the limit by
a small margin, and the two-core run has not been repeated. On eight cores the
longest proof (``ar_lane_ctrl`` ``release``, 855 s in that run) now starts
first and bounds the run from below, and the whole is about 18 min of work per
core, so we expect the run to take about 20 to 25 minutes there.

Not covered yet
---------------

The parts of the design that no top-level test checks are listed beside the
README's features. ``top_irq`` cannot tell an event lost in the cycle of its
clear from one that came just before the clear, because no event has a
specified cycle relative to the ``IRQ_STATUS`` write. The profiles, the carve map and the stash entries are
registers without check bits, so there is no error of theirs to test.
