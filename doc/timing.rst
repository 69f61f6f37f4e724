Synthesis and timing
====================

The whole block is synthesized at full size (``TABLE_SHIFT = 0``) for the
ASAP7 slow corner at 425 MHz. Every table RAM goes through the RAM wrappers,
which tile arrays of more than 4,096 bits with the PDK's fakeram and
fakeregfile macros. Smaller arrays are built from flip-flops, and so are two
register arrays outside the wrappers, the profile table (16 x 1,536 bits) and
the wave buffer (16 x 576 bits). That is why synthesis accepts register arrays
of up to 32,768 bits. The tools behind each target and their settings are
described in ``tools/README.rst``.

Constraints
-----------

``syn/ar_top.sdc`` holds the whole set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Clock ``clk``
     - 2,352 ps (425 MHz), times in ps as the first Liberty file gives them
   * - Inputs, ``rst_n`` included
     - 470 ps maximum delay (a fifth of the period), 20 ps minimum
   * - Outputs
     - 470 ps maximum delay, 20 ps minimum
   * - Libraries
     - RVT cells at the slow corner (SS), macros read after the cells

There is no timing exception: no false path, multicycle path, disabled arc or
case analysis.

The reset is timed in two parts. ``ar_top`` registers ``rst_n`` once for each
unit instance, and each unit takes its ``rst_n`` from its own register (for
example ``g_lane[1].lpm_rst_n`` for ``g_lane[1].u_lpm``). The port therefore
feeds only these registers, and ``make synth`` times it with the port delays
above like any data input. The path from each register to the flops of its
unit is timed by that unit's layout, where ``rst_n`` has the budget of a port
that faces a register of the neighbouring unit (see "Constraints" in
``doc/layout.rst``).

The ready and valid outputs of the top and ``irq`` pass through one AND gate
with the reset register of the unit that drives them, which holds them low
while that unit is in reset. That gate lies between the unit's border and the
port, outside every unit's layout, so ``make synth`` alone times it, as it
does every path between units.

Targets
-------

``make synth`` builds the flat netlist and checks the clock against the
synthesis estimate of the layout, which adds wires, the clock tree and
buffers at the ports. It fails when the clock is missed by that estimate.
Synthesis runs on ``SYNTH_THREADS`` threads, which defaults to ``JOBS`` and
so to every core of the machine.

``make synth-units`` runs the same build with each unit of ``SYNTH_UNITS``
kept as a module. It gives the same estimate for the whole design, and then
times the netlist unit by unit with ideal clocks and wires by fan-out, before
the repair that the estimate counts. These unit slacks are therefore a little
lower than the estimate. Buffer trees to four or more register or macro pins
are built into this netlist, so that the address and data nets of the tiled
RAMs are timed as placement will buffer them. No logic moves across a unit
border here, so paths that cross one come out a little longer than in the
flat build.

The report has one line per top-level instance (cells, registers, worst slack
and the path behind it), then the worst path ending in each. The insert
engine sits inside ``u_update`` and is named in ``SYNTH_UNIT_REPORTS`` to get
a line of its own. The answer merge (``u_emq_merge``) is kept as a unit. Pairs
in ``SYNTH_UNIT_PATHS`` add the worst path from one instance to another, here
between the table memory and the LPM pipeline of lane 0. Note that
``make synth-units`` fails only when synthesis fails. A late unit path shows
in its report and does not change its exit code.

Results of this tree
--------------------

``make synth`` was run on commit f23ce21, whose RTL and constraints are those
of this tree, with four threads on a machine shared with layout and
simulation runs. It meets the clock with 118 ps to spare by the layout
estimate: 1,884,629 cells, 358,817 of them registers, in 3 min 53 s with a
peak of 6.4 GiB. The latest path runs from the segment select of the RPF
port of search column 2 in lane 0 to the RPF walk's next address
(``g_lane[0].u_rpf_lpm.addr_stage``). The ``rst_n`` port drives the 28 reset
registers and nothing else, and the run timed it with the port delays above.
Synthesis leaves the buffers of that net to layout and counts them as built.

``make synth-units`` was run on commit 3ca3585, whose RTL and constraints are
also those of this tree, with two threads beside a coverage run. It meets the
clock with 17 ps to spare by the layout estimate (1,912,340 cells, 359,329 of
them registers, 7 min 14 s, 3.8 GiB at peak). By ideal clocks every unit
meets the clock. The unit tables further below are those of older trees, and
the units with the least slack on this tree are these:

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 36

   * - Instance
     - Cells
     - Registers
     - Slack (ps)
     - Worst path end
   * - ``g_lane[0].u_lpm``
     - 21,568
     - 7,220
     - +147.0
     - ``addr_stage``, the walk's next address
   * - ``u_update/u_insert``
     - 132,221
     - 20,727
     - +159.3
     - a class count of the intake (``class_live_q``)
   * - ``g_lane[*].u_acl``
     - 57,707
     - 14,450
     - +185.9
     - ``addr_stage``, the walk's next address
   * - ``g_lane[*].u_table_mem``
     - 572,385
     - 104,732
     - +194.1
     - the dispatcher's run length (``u_dispatch.run_m1_q``)
   * - ``g_lane[*].u_rpf_lpm``
     - 21,435
     - 7,140
     - +214.2
     - ``addr_stage``, the walk's next address
   * - ``g_lane[*].u_lane_ctrl``
     - 17,980
     - 5,031
     - +270.9
     - the context FIFO, from the acceptance stamp

Every other instance has more than 250 ps, ``u_live`` +675.1 ps and
``g_lane[*].u_rpf`` +902.1 ps among them.

Results with the reverse-path check
-----------------------------------

Both runs were made again on commit 6d50504, whose RTL has the check but
not yet the reset registers and the insert engine's list room check, with
three threads each on a machine shared with simulation runs, so they were
not alone on it either. The tables further below are those of release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - ``make synth``
     - ``make synth-units``
   * - Cells
     - 1,879,194
     - 1,909,106
   * - Registers
     - 357,947
     - 359,287
   * - Setup slack, layout estimate
     - +119 ps, met
     - +79 ps, met
   * - Setup slack, ideal clocks
     - not reported
     - +58.3 ps, met (total negative slack 0), in ``g_lane[1].u_lane_ctrl``
       from the acceptance stamp into the context FIFO
   * - Run time, 3 threads
     - 15 min 39 s
     - 19 min 24 s
   * - Peak memory
     - 6.9 GB
     - 4.1 GB

The paths the check added, from ``make synth-units`` by ideal clocks, lane 0:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Path
     - Slack
     - Note
   * - RPF port of search column 4 into the RPF walk's next address
       (``u_rpf_port`` segment select to ``u_rpf_lpm.addr_stage``)
     - +186.5 ps
     - The same shape as the destination walk's worst path (+177.6 ps)
   * - RPF set word into the registered verdict (``u_rpf/u_set`` read
       register to ``u_rpf.verdict_q``)
     - +915.0 ps
     - SECDED correction of 256 bits and the port bit select
   * - RPF check into the table memory (``u_rpf.check_q`` to the indirect
       read register)
     - +851.2 ps
     -
   * - ``ar_rpf_check``, whole unit
     - +915.0 ps
     - 1,569 cells, 700 registers
   * - ``ar_lpm_pipe`` of the RPF walk, whole unit
     - +186.5 ps
     - 21,418 cells, 7,140 registers

On that commit the worst unit path was in the lane controllers (+58.3 ps
in lane 1 and +206.7 ps in lane 0, the same logic), where release 1.0 had
``u_live`` at +93.7 ps. On this tree the same paths have +349.8 ps and
+270.9 ps. Why the two lanes differ has not been looked into.

Results of release 1.0
----------------------

Both runs (``make JOBS=4 synth`` and ``make JOBS=4 synth-units``) were made
on commit 16e144e, whose RTL is that of release 1.0. The machine was loaded at
the time, with a layout run, a coverage run and formal proofs beside them.
Each run averaged less than one busy core over its four threads (72 % for
``make synth`` and 68 % for ``make synth-units``, CPU time over wall time),
so the run times are longer than on a quiet machine.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - ``make synth``
     - ``make synth-units``
   * - Cells
     - 1,709,054, of which 4,500 are macros
     - 1,759,190, of which 4,500 are macros
   * - Registers
     - 333,711
     - 334,839
   * - Area (um2)
     - 12,374,664, of which the macros take 12,127,653 and the standard
       cells 247,011
     - 12,381,261
   * - Setup slack, layout estimate
     - +112 ps, met
     - +131 ps, met
   * - Setup slack, ideal clocks
     - not reported
     - +93.7 ps, met (total negative slack 0), in ``u_live``
   * - Latest path, layout estimate
     - search column 4 of lane 1, from the segment select of the ACL read
       port to ``g_lane[1].u_acl.addr_stage``
     - correction of a table memory read, from ``u_read.raw_q`` to
       ``u_read.ret_q``
   * - Worst path, ideal clocks
     - not reported
     - ``live_index`` input to ``u_live.change_q``
   * - Run time, 4 threads
     - 17 min 47 s
     - 25 min 52 s
   * - Peak memory
     - 5.9 GiB
     - 3.6 GiB

The macros are 3,424 fakeram7_2048x39, 864 fakeram_256x64, 32 fakeram_512x8,
152 fakeregfile_128x64 and 28 fakeregfile_32x46.

Units
~~~~~

Each unit, from ``make synth-units`` on commit 16e144e. The slack is that of
the worst path ending in the unit, by ideal clocks. Cells include the unit's
macros. Where the two lanes differ, lane 0 comes first. Every unit meets the
clock.

.. list-table::
   :header-rows: 1
   :widths: 24 13 11 13 39

   * - Instance
     - Cells
     - Registers
     - Slack (ps)
     - Worst path (start to end)
   * - ``u_live``
     - 111,799
     - 7,281
     - +93.7
     - ``live_index`` input through the read of the map to ``change_q``
   * - ``g_lane[*].u_table_mem``
     - 519,956
     - 100,744
     - +143.6
     - ``u_scrub.target_q`` through the write-back code to the pending
       data of the RAMs (the first is copy 0 of the rule table)
   * - ``g_lane[*].u_acl``
     - 57,638
     - 14,450
     - +161.5
     - column 1 segment select of the ACL read port to ``addr_stage``
   * - ``g_lane[*].u_lane_ctrl``
     - 18,114, 18,016
     - 5,016
     - +382.6, +206.6
     - ``stamp_now`` (lane 1: the slip FIFO) to the context FIFO
   * - ``g_lane[*].u_lpm``
     - 21,604, 21,631
     - 7,220
     - +256.8, +218.3
     - segment select of the LPM read port, column 1 (lane 1: column 0),
       to ``addr_stage``
   * - ``u_update``
     - 151,724
     - 25,586
     - +226.6
     - the insert engine's path below
   * - ``u_update/u_insert``
     - 132,354
     - 20,723
     - +226.6
     - ``state_q`` to ``u_plan.plan_entry_q``
   * - ``g_lane[*].u_em``
     - 36,072, 36,050
     - 2,601
     - +257.9, +233.5
     - ``stash_match_q`` to ``stash_result_q``
   * - ``g_lane[*].u_fib``
     - 4,532, 4,579
     - 1,395
     - +255.2, +318.9
     - corrected read data of member copy 0 (lane 1: copy 1) to the
       selector's ``score_q``
   * - ``g_lane[*].u_acl_count``
     - 4,684, 4,846
     - 536
     - +467.1, +403.8
     - ``forward_q`` to ``ret_count_q``
   * - ``u_csr``
     - 18,403
     - 4,764
     - +421.2
     - ``u_errors.sbe_count`` through its own add
   * - ``g_lane[*].u_key_builder``
     - 35,897
     - 3,936
     - +668.6
     - VRF binding read data to ``stage3``
   * - ``u_emq_merge``
     - 14,318
     - 3,237
     - +818.6
     - ``state_q`` to ``passed_q``
   * - ``u_stash``
     - 61,796
     - 20,416
     - +945.0
     - the insert engine's ``state_q`` to the data of an entry
       (``entry_q``)
   * - ``g_lane[*].u_result_builder``
     - 1,996, 2,032
     - 879
     - +1,459.2, +1,450.0
     - exact-match result to ``dec`` (lane 1: ``carry_q`` to
       ``round_count_q``)

The thinnest unit, ``u_live``, starts at an input port, so its path begins
at the 470 ps input delay of the constraints. The event's index is decoded
for the 4,096:1 read of the map, with the previous event forwarded, and the
bit is compared with the event's state.

Between the table memory and the LPM pipeline of lane 0, the worst path into
the pipeline is the column path of the table (+256.8 ps), and the worst path
back into table memory ends at the read-back select ``u_read.sel_q``
(+822.5 ps).

Fast-reroute selector
~~~~~~~~~~~~~~~~~~~~~

The worst path of each FIB resolver ends in the selector, at the registered
scores (``score_q``), with +255.2 ps in lane 0 and +318.9 ps in lane 1 by
ideal clocks. It starts at the corrected word of the lane's member copy and
ends in the read cycle. Lane 0 spends the time as follows.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Step
     - Arrival (ps)
     - Share (ps)
   * - ``corrected[76]`` of member copy 0, into the selector
     - 163
     - 163
   * - The pair's share of the CRC and the two 8-bit adds of a score,
       built as full-adder chains
     - 1,937
     - 1,774
   * - The rotation into candidate order and the load of ``score_q[15]``
     - 2,067
     - 130
   * - Required
     - 2,322
     -

The adds take most of the cycle, so the scores are registered right after
the rotation, and the 28 pair compares (``higher``) are made in the choice
cycle from ``score_q``, beside the alive flags. The choice cycle's paths end
in the resolver's stage registers, in the same unit, so they have at least
the slack above. The selector is kept as a module in this run and has 2,002
cells in lane 0 and 2,043 in lane 1, with 228 registers each.

Insert engine and answer merge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst path ending in the insert engine (``ar_cuckoo_insert``) has
+226.6 ps by ideal clocks, and it is also the worst path of ``u_update``. It
stays inside the engine, from its state register ``state_q[4]`` to a bit of
the entry that the plan writes to the pending list.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Step
     - Arrival (ps)
     - Share (ps)
   * - ``state_q[4]`` and its decode
     - 313
     - 313
   * - Two nets of 38 and 50 loads and the gates behind them
     - 935
     - 622
   * - Nets of 101 and 126 loads, then of 53 and 84 loads
     - 1,926
     - 991
   * - The load mux of ``u_plan.plan_entry_q[92]``
     - 2,115
     - 189
   * - Required
     - 2,341
     -

The worst path ending in the answer merge (``ar_emq_merge``) has +818.6 ps.
It runs from ``state_q[0]`` through the merge's decode (nets of 200 to 277
loads) to the valid of the merged stream, then along the carry of the answer
count into ``passed_q[7]``, and arrives at 1,523 ps.

Search column
~~~~~~~~~~~~~

A search column spends three cycles per key: the RAM takes the address, the
wrapper registers the macro output, and the third cycle corrects the word,
compares the key with the node's bounds and forms the next address. That third
cycle is the latest path of the flat build (column 4 of lane 1 there). In
``make synth-units`` it reaches 2,161 ps against 2,322 ps required in the
ACL pipeline of both lanes, column 1.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Step
     - Arrival (ps)
     - Share (ps)
   * - ``segment_select_q`` and its tree to 72 loads
     - 302
     - 302
   * - Bank mux, an AND-OR over four banks
     - 464
     - 162
   * - SECDED syndrome over a 72-bit segment and correction of the bit
     - 1,291
     - 827
   * - Bound compares, the ones count of their results, and ``base | index``
       into ``addr_stage``
     - 2,161
     - 870

The read port keeps the bank of each read as a one-hot register, with one
copy per 72-bit SECDED segment (``segment_select_q``), so that each copy
drives only its own segment's bits. The copies carry a keep attribute, because
synthesis would otherwise merge them back into one register. A bank carved
away from the port gets an all-zero select, and an all-zero word decodes as
zero data without errors, so the owner gate does not sit behind the
corrector.

Structures kept for timing
--------------------------

The RTL holds a number of structures that exist only to meet the clock. Each
one replaced a plainer form that ``make synth-units`` reported late or close
to late. None of them is visible at the ports, and none changes the latency,
the stage constants or the specification. The earlier figures are in the
commit log.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Structure
   * - ``ar_tmem_port``
     - The one-hot bank select per segment (Search column). The two member
       copies of the FIB correct their rows as the words enter the RAM
       wrapper's output register, so that the liveness indices leave a
       register and the 4,096:1 reads of the liveness map do not wait for
       the corrector. This costs 162 registers per copy.
   * - ``ar_lpm_pipe``
     - The two root compares use a compare tree over 4-bit digits, because
       the plain operator is built as a chain as long as the key. The columns
       keep the plain operator, which the layout estimate of the flat build
       rates faster there.
   * - ``ar_csr``, ``ar_csr_errors``
     - Events are registered in the register block, and the snapshot and
       clear commands are delayed by the same cycle. Each 48-bit counter is
       split into a 24-bit low half and a high half, and the carry reaches
       the high half a cycle later. A snapshot adds a carry that is still on
       its way. The summed error counts of a cycle are registered before the
       32-bit saturating adds. The unit test of the register block runs a
       second copy with a 3-bit low half, so that the carry is taken over a
       thousand times, and the bound checker compares every snapshot with a
       plain 48-bit count.
   * - ``ar_acl_count``
     - A count is held as two 24-bit halves and a kept carry, and each
       forwarding source has its own incrementer ahead of the forward
       select. Forwarding covers the four updates in flight.
   * - ``ar_tmem_dispatch``
     - The head's bank in each column is a register, advanced by one when a
       fill is split. An empty pending register copies whatever is offered,
       so the dispatch decision only sets its valid bit. A fill's run length
       comes from a register, and a counter read skips the target decode.
   * - ``ar_tmem_wave``, ``ar_table_mem``
     - The wave buffer decides each delivery a cycle ahead and drives the
       targets, address and data from registers. Each RAM's clear enable is
       a register of its own, set a cycle ahead from the next clearing
       address.
   * - ``ar_tmem_scrub``
     - The table of a scrubbed word is registered beside the word. Each RAM's
       write-back is gated by that RAM's own busy bit, and the scrubber
       reserves its RAM from a register.
   * - ``ar_tmem_report``
     - Each kind of error has its own one-hot first-source word from a prefix
       tree, and the kind is picked last. ``bits & (~bits + 1)`` was built as
       a ripple over all 39 sources.
   * - ``ar_frr_selector``
     - The slots are scored where they sit in their rows and rotated into
       candidate order last. The flow's share of the CRC is formed a cycle
       ahead. The scores are registered at the end of the read cycle
       (``score_q``), and the choice cycle compares all 28 pairs of them
       (``higher``) beside the alive flags and picks the winner, ties and
       the case of no live candidate included. Each compare merges bit
       pairs from the top.
   * - ``ar_live_map``
     - An event is compared with its bit when it is accepted, with the
       previous event forwarded.
   * - ``ar_cuckoo_insert``
     - The list and lock answers for the key's own slots are registers,
       loaded while the quad read is out. The stash lookup takes two
       registered steps, isolates the lowest hit as a one-hot word and
       builds the index and the listed bit as OR trees over it. The
       class-limit check is registered.
   * - ``ar_upd_parser``
     - Each of the two skid entries has its own header check, and the read
       pointer picks among the results.

Not run and open
----------------

- ``make synth`` does not report slack by ideal clocks, so the flat build is
  judged by the layout estimate alone.
- Equivalence of the units on this tree (``make equiv-units``) was not run.
  See ``doc/gate.rst``.
- Layout of the whole block. Units are laid out one by one
  (``doc/layout.rst``), and paths between units are timed only here.
