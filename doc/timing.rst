Synthesis and timing
====================

The whole block is synthesized at full size (``TABLE_SHIFT = 0``) for the
ASAP7 slow corner at 425 MHz. Every table RAM goes through the RAM wrappers,
which tile arrays of more than 4,096 bits with the PDK's fakeram and
fakeregfile macros. Smaller arrays are built from flip-flops, and so are two
register arrays outside the wrappers, the profile table (16 x 1,536 bits) and
the wave buffer (16 x 576 bits). That is why synthesis accepts register arrays
of up to 32,768 bits. The tools behind each target and
their settings are described in ``tools/README.rst``.

Constraints
-----------

``syn/ar_top.sdc`` holds the whole set, and it has no timing exception.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Clock ``clk``
     - 2,352 ps (425 MHz), times in ps as the first Liberty file gives them
   * - Data inputs
     - 470 ps maximum delay (a fifth of the period), 20 ps minimum
   * - Outputs
     - 470 ps maximum delay, 20 ps minimum
   * - ``rst_n``
     - not timed, because the reset is not buffered before placement
   * - Libraries
     - RVT cells at the slow corner (SS), macros read after the cells

Targets
-------

``make synth`` builds the flat netlist and checks the clock against the
synthesis estimate of the layout, which includes the buffer trees that
placement will add. It fails when the clock is missed.

``make synth-units`` runs the same build with each unit kept as a module, and
times the netlist unit by unit with ideal clocks and wires by fan-out. Buffer
trees to four or more register or macro pins are built into this netlist, so
that the address and data nets of the tiled RAMs are timed as placement will
buffer them. No logic moves across a unit border here, so paths that cross one come
out a little longer than in the flat build. With every unit built, each run
takes between five and twenty minutes with four threads, depending on the load
of the machine, and ``synth-units`` peaks at 3.4 GB of memory.

Results
-------

The whole design, from ``make synth``, before the repairs below:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 1,671,253, of which 4,500 are macros
   * - Registers
     - 316,769
   * - Area
     - 12,366,877 um2, of which the macros take 12,127,654 um2 and the
       standard cells 239,223 um2
   * - Macros
     - 3,424 fakeram7_2048x39, 864 fakeram_256x64, 32 fakeram_512x8,
       152 fakeregfile_128x64, 28 fakeregfile_32x46
   * - Setup slack
     - +110 ps by the layout estimate, so the clock is met
   * - Latest path
     - search column 1 of lane 1, from the segment select of the LPM read
       port to ``addr_stage``

With the first four repairs of this round in place (all but the scrubber's
write-back gate), ``make synth`` gives 1,665,814 cells, 316,779 registers and
+76 ps by the layout estimate, and the latest path is again the LPM search
column of lane 1.

Each unit, from ``make synth-units`` with those four repairs in place. The
slack is that of the worst path ending in the unit, by ideal clocks. Cells
include the unit's macros. The insert engine and the update parser sit inside
``u_update``, and the fast-reroute selector inside ``u_fib``, so their paths
are reported there. The same run puts the whole design at +26 ps by the
layout estimate.

.. list-table::
   :header-rows: 1
   :widths: 26 11 10 10 43

   * - Instance
     - Cells
     - Registers
     - Slack (ps)
     - Worst path (start to end)
   * - ``g_lane[0].u_lane_ctrl``
     - 17,994
     - 5,016
     - +332
     - ``stamp_now`` to the context FIFO write
   * - ``g_lane[0].u_key_builder``
     - 35,968
     - 3,936
     - +856
     - VRF binding read data to ``stage3``
   * - ``g_lane[0].u_lpm``
     - 21,758
     - 7,220
     - +223
     - column 5 segment select to ``addr_stage``
   * - ``g_lane[0].u_em``
     - 35,675
     - 2,576
     - +227
     - ``stash_match_q`` to ``stash_result_q``
   * - ``g_lane[0].u_acl``
     - 57,705
     - 14,450
     - +174
     - column 1 segment select of the ACL read port to ``addr_stage``
   * - ``g_lane[0].u_acl_count``
     - 3,438
     - 387
     - +29
     - ``ram_data_q`` through the increment to ``update_q[0]``
   * - ``g_lane[0].u_result_builder``
     - 1,994
     - 879
     - +1,379
     - ACL check result to ``dec``
   * - ``g_lane[0].u_fib``
     - 4,571
     - 1,386
     - +46
     - member copy 1 read data to the selector's ``candidate_q``
   * - ``g_lane[0].u_table_mem``
     - 519,173
     - 100,399
     - -191
     - ``u_dispatch.split_q`` through the scrubber to the adjacency's
       pending address
   * - ``g_lane[1].u_lane_ctrl``
     - 18,039
     - 5,016
     - +259
     - slip FIFO stage 0 to stage 1
   * - ``g_lane[1].u_key_builder``
     - 35,968
     - 3,936
     - +856
     - VRF binding read data to ``stage3``
   * - ``g_lane[1].u_lpm``
     - 21,530
     - 7,220
     - +245
     - column 1 segment select to ``addr_stage``
   * - ``g_lane[1].u_em``
     - 35,592
     - 2,576
     - +287
     - ``stash_match_q`` to ``stash_result_q``
   * - ``g_lane[1].u_acl``
     - 57,705
     - 14,450
     - +174
     - column 1 segment select of the ACL read port to ``addr_stage``
   * - ``g_lane[1].u_acl_count``
     - 3,459
     - 387
     - +33
     - ``ram_data_q`` through the increment to ``update_q[0]``
   * - ``g_lane[1].u_result_builder``
     - 1,986
     - 879
     - +1,481
     - ACL check result to ``dec``
   * - ``g_lane[1].u_fib``
     - 4,589
     - 1,386
     - +89
     - member copy 1 read data to the selector's ``candidate_q``
   * - ``g_lane[1].u_table_mem``
     - 519,173
     - 100,399
     - -191
     - as in lane 0
   * - ``u_update``
     - 135,191
     - 19,935
     - +56
     - insert engine ``state_q`` to ``eff_q``
   * - ``u_csr``
     - 7,364
     - 1,848
     - +475
     - table-memory error report to ``dbe_count``
   * - ``u_live``
     - 105,513
     - 4,111
     - +1,412
     - ``event_index`` to ``live_bits``
   * - ``u_stash``
     - 61,912
     - 20,416
     - +1,095
     - lane controller ``slot_kind_q`` to the stash valid bits

Synthesis trades spare time for area once the clock is met, so a unit slack
close to zero does not mean that the logic is deep, and the same path can move
by 200 ps from one run to the next. The fill split of table memory shows this
well. It came out above +4 ps in the run before the repairs and at -191 ps in
the run after them, although its own logic had not changed.

The last ``make synth-units`` run, with every repair below in place, differs
from the table in these units:

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Instance
     - Slack (ps)
     - Worst path (start to end)
   * - ``u_update``
     - -231
     - parser ``in_commit_q`` to the insert engine's pending count
   * - ``g_lane[0].u_table_mem``
     - -106
     - ``u_dispatch.split_q`` to the pending address of member copy 0
   * - ``g_lane[1].u_fib``
     - +13
     - member copy 0 read data to the selector's ``candidate_q``
   * - ``g_lane[1].u_acl_count``
     - +27
     - ``update_q`` through the increment to ``update_q[0]``
   * - ``u_csr``
     - +213
     - parser ``upd_error`` to ``upd_err_count``

The whole design comes out at +16 ps by the layout estimate in that run.
A later run, with the pending-list clear moved a cycle later, puts
``u_update`` at -289 ps (136,353 cells, 19,939 registers) on the insert
engine's ``state_q`` to ``eff_q``, and the whole design 1 ps short of the
clock by the layout estimate.

Search column
-------------

A search column spends three cycles per key: the RAM takes the address, the
wrapper registers the macro output, and the third cycle corrects the word,
compares the key with the node's bounds and forms the next address. That third
cycle is the column's worst path, and in the flat build it is the latest path
of the whole design (+110 ps by the layout estimate). In an earlier
``make synth-units`` run it reached 2,076 ps against 2,321 ps required for
lane 0, column 5, and the time was spent as follows.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Cells
     - ps
   * - ``segment_select_q`` and its tree to 72 loads
     - 3
     - 253
   * - Bank mux, an AND-OR over four banks
     - 2
     - 166
   * - SECDED syndrome over a 72-bit segment
     - 5
     - 447
   * - Correction of the data bit
     - 5
     - 237
   * - Bound compares and the ones count of their results
     - 17
     - 815
   * - Last index bit and ``base | index`` into ``addr_stage[5]``
     - 4
     - 158

The read port keeps the bank of each read as a one-hot register, with one
copy per 72-bit SECDED segment (``segment_select_q``), so that each copy
drives only its own segment's bits. The copies carry a keep attribute, because
synthesis would otherwise merge them back into one register. A bank carved
away from the port gets an all-zero select, and an all-zero word decodes as
zero data without errors, so the owner gate no longer sits behind the
corrector.

In lane 0, every path from the LPM pipeline into table memory has at least
805 ps to spare, and that includes the column addresses into the macros.

Repaired paths
--------------

These are the paths that ``make synth-units`` reported late or close to late.
The figures of the last four come from the runs before and after their repair
in this round, and a figure of "+56 or more" means that the path left the
unit's worst and the unit's worst is now +56 ps. Each was fixed in the RTL, and the clock stays at 425 MHz. The latency,
the stage constants and the specification are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 14 22 10 10 44

   * - Unit
     - Path
     - Before (ps)
     - After (ps)
     - Repair
   * - ``ar_csr``
     - lane controller event to ``counter``
     - -99
     - +1,098
     - The events are registered in the register block, and the snapshot
       and clear commands are delayed by the same cycle. Each 48-bit counter
       is split into a 24-bit low half and a high half, and the carry out of
       the low half reaches the high half a cycle later. A snapshot adds a
       carry that is still on its way.
   * - ``ar_table_mem``
     - ``u_wave.deliver_ptr_q`` to ``u_cfg.profile_q``
     - -214
     - +531
     - The wave buffer decides each delivery a cycle ahead and drives the
       targets, address and data from registers. A write with stage 0 is
       held in those registers until its own slot, so only ``wave.slot`` and
       one gate remain in front of its write enable (+707 ps from the lane
       controller to ``profile_q``).
   * - ``ar_lpm_pipe``
     - ``u_key_builder.keys_q`` to ``addr_stage[0]``
     - -82
     - +1,159
     - The two root compares use a compare tree over 4-bit digits instead of
       the plain operator, which synthesis builds as a chain as long as the
       key. The columns keep the plain operator, because the layout estimate
       of the flat build rates it faster there.
   * - ``ar_lpm_pipe`` with ``ar_tmem_port``
     - bank select of a column read to ``addr_stage``, ``pending``
     - -79, -84
     - +244, +278
     - The bank select is a one-hot register per segment, as described under
       Search column.
   * - ``ar_table_mem``
     - ``split_q`` to the pending fill counts
     - -46
     - +166
     - A split rest starts on a bank boundary, so its whole bank is left. For
       the first part, the fill runs past its bank when ``count_m1`` plus the
       row reaches the bank size. Both tests now read registers only, which
       takes the split mux and one compare off the path.
   * - ``ar_cuckoo_stash``
     - ``u_pending.entry_q`` to ``u_stash.match_listed``
     - -484
     - +56 or more
     - The stash lookup isolated the lowest hit with a priority loop over 64
       entries, which synthesis built as a chain behind the pending list. The
       lowest hit is now a one-hot word, and the index and the listed bit are
       OR trees over it.
   * - ``ar_tmem_scrub``
     - ``step_target_q`` to ``corrected_q``
     - +5
     - off the list
     - The table of a scrubbed word is registered beside the word, so the
       decoder's format select starts at a register.
   * - ``ar_upd_parser``
     - ``skid_rd_ptr`` to ``d_part_ok``
     - +30
     - +56 or more
     - Each of the two skid entries has its own header check, and the read
       pointer picks among the results instead of steering the beat into a
       single check.
   * - ``ar_acl_count``
     - ``forward_q`` to ``update_q[0]``
     - -87
     - +29
     - Each forwarding source has its own incrementer, and the forward select
       follows them. The loop still holds one 48-bit increment.
   * - ``ar_tmem_scrub``
     - ``u_dispatch.split_q`` through the scrubber to the pending addresses
     - -191
     - -106
     - Each RAM's write-back is gated by that RAM's own busy bit, instead of
       a busy bit picked by the target number. The path is still late.

None of these repairs is visible at the ports or registers. For example, an
event still shows in the snapshot of a ``CTRL`` write exactly as before, and
a wave write still lands in cycle t_k + S. The unit test of the register block
runs a second copy of the block with a 3-bit low half, so that the carry is
taken over a thousand times, and the bound checker compares every snapshot
with a plain 48-bit count.

Repairs of the second round
---------------------------

Each of these was fixed in the RTL, and none is visible at the ports except
where noted. The latency and the stage constants are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Path
     - Repair
   * - ``ar_acl_count``
     - ``forward_q`` and ``update_q`` through the 48-bit increment
     - The count is held as a 24-bit low half, a 24-bit high half and a kept
       carry, so the loop holds 24-bit increments only. Forwarding covers the
       four updates in flight. From +27 ps to +253 ps or more.
   * - ``ar_frr_selector``
     - member read data through the scores to ``candidate_q``
     - The slots are scored where they sit in their rows and rotated into
       candidate order last. The flow's share of the CRC is formed a cycle
       ahead, and the 8-bit adds and score compares are prefix and tree
       logic. From -107 ps to +35 ps. Still below the margin.
   * - ``ar_live_map``
     - ``event_index`` to the failover log push
     - An event is compared with its bit when it is accepted, with the
       previous event forwarded. From -348 ps (one run) to +265 ps.
   * - ``ar_cuckoo_insert``
     - ``state_q`` to ``eff_q``, and the stash and class-limit checks
     - The list and lock answers for the key's own slots are registers,
       loaded while the quad read is out. The stash lookup takes two
       registered steps and the class-limit check is registered. From
       -289 ps to +62 ps. Still below the margin.
   * - ``ar_table_mem``
     - ``split_q`` to the pending registers
     - An empty pending register copies whatever is offered in every cycle,
       so the dispatch decision only sets its valid bit. A fill's run length
       comes from a register, and the scrubber reserves its RAM from a
       register. From -106 ps to -49 ps in its own runs, but the merged tree
       shows a different path at -72 ps (below).
   * - ``ar_csr_errors``
     - ``ecc_dbe_q`` to ``dbe_count``
     - The summed error counts of a cycle are registered before the 32-bit
       saturating adds, with the clear delayed by the same cycle. From
       -31 ps to +230 ps in the first run of the third round, where the
       unit's worst path is its own counter loop.

Repairs of the third round
--------------------------

Layout adds wire delay, so every path should keep 150 ps by ideal clocks.
After the second round the table memory was at -72 ps on the clearing address
after reset (``init_addr_q`` to ``u_read.raw_q``). We began this round with
``make synth-units`` on commit 59d3be8, which holds every repair above. It
puts the whole design at +154 ps by the layout estimate (1,737,174 cells,
326,255 registers), and the clearing address did not show there. Its thin
units were these:

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Instance
     - Slack (ps)
     - Worst path (start to end)
   * - ``g_lane[0].u_fib``
     - -41
     - member copy 0 read data through the port's corrector and the
       liveness reads of ``u_live`` to the selector's ``candidate_q``
   * - ``g_lane[*].u_table_mem``
     - +61
     - ``u_dispatch.split_q`` to ``u_read.count_wait_q``
   * - ``g_lane[1].u_fib``
     - +74
     - the selector's ``candidate_q`` to the pair stage of ``pipe_q``
   * - ``u_update``
     - +89
     - parser ``beat_q`` to the completion records

Each of the repairs below was made in the RTL, and none is visible at the
ports. The latency, the stage constants and the clear time after reset are
unchanged.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Path
     - Repair
   * - ``ar_table_mem``
     - ``init_addr_q`` through each RAM's clear enable
     - Each RAM's clear enable is a register of its own, set a cycle ahead
       from the next clearing address. The clear still writes one word per
       cycle from the first cycle after reset, so it takes 2\ :sup:`D`
       cycles as before.
   * - ``ar_tmem_dispatch``
     - ``split_q`` to ``count_wait_q``, and to ``run_m1_q`` at +40 ps in a
       later run
     - The head's bank in each column is a register, loaded with the head
       and advanced by one when a fill is split, because a split rest starts
       at the next bank. The target decode, and with it the dispatch
       decision, now starts at registers. A counter read targets no RAM, so
       its start skips the target decode.
   * - ``ar_tmem_port``
     - member read data to the selector's ``candidate_q``
     - The two member copies correct their rows as the words enter the RAM
       wrapper's output register, and the port gives registered data and
       error flags. The wrapper loads that register in every cycle, so the
       port gives the same word and flags in the same cycle as before. The
       liveness indices then leave a register, and the 4,096:1 reads of the
       liveness map no longer wait for the corrector. This costs 162
       registers per copy.
   * - ``ar_frr_selector``
     - ``candidate_q`` to the pair stage
     - All 28 pairs of candidate scores are compared in the read cycle,
       where the scores wait for nothing. In the choice cycle a candidate
       wins when it is alive, no alive candidate before it scores as high
       and no alive candidate after it scores higher. That is the winner of
       the old tree, ties and the case of no alive candidate included.
   * - ``ar_tmem_report``
     - quad read ``valid_q`` to ``ecc_table``, -173 ps in lane 0 of one run
     - The first flagged source was found as ``bits & (~bits + 1)``, which
       synthesis built as a ripple over all 39 sources. Each kind of error
       now has its own one-hot word from a prefix tree, and the kind is
       picked last.

Results of the third round
--------------------------

``make synth-units`` on commit 1796e57, which holds every repair of this
round, puts the whole design at +112 ps by the layout estimate (1,724,711
cells, 326,877 registers). The latest path of that estimate is the indirect
read's decode in table memory (``u_read.raw_q`` to ``u_read.ret_q``). Each
unit comes out as follows. Where the lanes differ the slack of lane 0 is
given first, and the cells and registers are those of lane 0.

.. list-table::
   :header-rows: 1
   :widths: 26 11 10 10 43

   * - Instance
     - Cells
     - Registers
     - Slack (ps)
     - Worst path (start to end)
   * - ``g_lane[*].u_fib``
     - 4,605
     - 1,359
     - +37, +37
     - the flow's CRC or member read data through the score adds to the
       selector's ``above_q``
   * - ``g_lane[*].u_table_mem``
     - 520,738
     - 100,778
     - +41
     - ``u_scrub.target_q`` through the write-back code to the pending
       register of ACL rule copy 1
   * - ``u_update``
     - 128,631
     - 20,865
     - +154
     - insert engine ``u_batch.clear_late`` to the completion records
   * - ``g_lane[*].u_acl``
     - 57,971
     - 14,450
     - +174
     - column 2 segment select of the ACL read port to ``addr_stage``
   * - ``g_lane[*].u_lpm``
     - 21,757
     - 7,220
     - +214, +206
     - column 2 (lane 1 column 0) segment select to ``addr_stage``
   * - ``g_lane[*].u_em``
     - 36,143
     - 2,601
     - +256, +225
     - ``stash_match_q`` to ``stash_result_q``
   * - ``g_lane[*].u_lane_ctrl``
     - 17,990
     - 5,016
     - +359, +250
     - slip FIFO or ``stamp_now`` to the context FIFO
   * - ``u_live``
     - 112,932
     - 7,281
     - +350
     - ``live_index`` input to ``change_q``
   * - ``u_csr``
     - 18,161
     - 4,764
     - +424
     - ``u_errors.dbe_count`` through its own add
   * - ``g_lane[*].u_acl_count``
     - 4,692
     - 536
     - +581, +424
     - ``clearing_q`` to the counter RAM's write data (lane 1
       ``forward_q`` to ``ret_count_q``)
   * - ``g_lane[*].u_key_builder``
     - 35,870
     - 3,936
     - +866
     - VRF binding read data to ``stage3``
   * - ``u_stash``
     - 61,775
     - 20,416
     - +961
     - lane controller ``slot_kind_q`` to the stash valid bits
   * - ``g_lane[*].u_result_builder``
     - 2,030
     - 879
     - +1,442
     - ACL check result to ``round_count_q``

The flat ``make synth`` of the same commit meets the clock by +73 ps by the
layout estimate (1,667,580 cells, 324,755 registers, 12,369,084 um2). Its
latest path runs from the segment select of the ACL read port of search
column 0 in lane 0 to ``addr_stage``, which this round did not touch. The
flat build before this round gave +102 ps on a similar ACL column path.

On commit 1796e57 ``make lint`` and ``make elab`` pass, and so does
``make test`` with the table memory and FIB unit tests (``secded``,
``ram_map``, ``ram_map_macros``, ``table_mem``, ``table_mem_macros``,
``fib``, ``fib_merge``, ``fib_frr``, ``fib_live``) and the top tests
``top_smoke``, ``top_reset``, ``top_ecc``, ``top_ecc_multi`` and
``top_scrub_retry``, every seed of each.

The run between the fourth and fifth repairs gave other figures for the same
logic, which shows how far a unit moves from one run to the next: ``u_fib``
+143 ps and +67 ps on the same score path, ``u_table_mem`` -173 ps (lane 0,
the report path repaired since) and ``u_update`` +8 ps, on a path from the
parser's ``mode_q`` to the insert engine's ``u_stash.published_q``.

Paths below the margin
----------------------

Two units stay below 150 ps in the final run. In ``ar_frr_selector`` the
read cycle now ends in the score compares. The two 8-bit adds of each score
come out of synthesis as full-adder chains (about 1.3 ns), and the compare
takes another 0.4 ns. In ``ar_table_mem`` the scrubber's write-back code is
picked by ``target_q`` through a wide AND-OR and reaches every pending
register of the RAMs. The update engine's insert-engine paths came out at
+8 ps in one run and +154 ps in the next, so they are near the margin too.

Layout of the units (``doc/layout.rst``) gives the post-route view. Seven
units passed it at both corners on the RTL before the second round, among
them ``ar_frr_selector`` and ``ar_fib_resolver`` with +198 ps and +399 ps of
setup slack after routing, because a unit laid out alone does not carry the
table memory's read path in front of it.

Release tree
------------

The release tree adds the insert engine's half moves, the merge of both
lanes' quad answers and the kick-out bound taken with each message to the
third round. Both synthesis runs were repeated on it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Result
   * - ``make synth``
     - Met with +130 ps by the layout estimate, 1,700,267 cells, 330,632
       registers
   * - ``make synth-units``
     - Met with +74 ps by the layout estimate, 1,745,917 cells, 331,957
       registers. By ideal clocks every unit meets the clock. The worst
       path is a member row into the fast-reroute selector's compare
       registers in lane 1 (+82.6 ps), and the insert engine's move pointer
       into its plan registers follows at +96.5 ps

The routed units of ``doc/layout.rst`` (Release tree) all meet setup at the
slow corner, the insert engine by +298.5 ps and the selector by +252.7 ps.

Not run
-------

- Equivalence of the repaired units (``make equiv-units``) on the release
  tree. The routed netlists of the units that pass ``make pnr`` are proved
  equal to their RTL.
- Layout of the whole block. Units are laid out one by one (``doc/layout.rst``).
