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
   * - Data inputs
     - 470 ps maximum delay (a fifth of the period), 20 ps minimum
   * - Outputs
     - 470 ps maximum delay, 20 ps minimum
   * - ``rst_n``
     - not timed
   * - Libraries
     - RVT cells at the slow corner (SS), macros read after the cells

There is no timing exception: no false path, multicycle path, disabled arc or
case analysis. The one input left untimed is ``rst_n``, because the reset is
not buffered before placement and would show as a single net driving every
reset register. The layout constraints
(``syn/pnr/ar_unit.sdc``, see ``doc/layout.rst``) time the reset like any
other input.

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

Results
-------

Both runs were made on commit 1f2cdd1, whose RTL is that of ``main`` at
768b8c0, with the configuration registers of table memory in groups. Each
run was started alone on the machine, but two formal proofs of another job
(4 to 5 GB each) ran beside both. Commit 1306a10 has the same RTL,
constraints and synthesis settings, and neither target was run again on it.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - ``make synth``
     - ``make synth-units``
   * - Cells
     - 1,705,885, of which 4,500 are macros
     - 1,756,661
   * - Registers
     - 333,639
     - 334,767
   * - Area (um2)
     - 12,374,449, of which the macros take 12,127,653 and the standard
       cells 246,796
     - 12,381,026
   * - Setup slack, layout estimate
     - +93 ps, met
     - +127 ps, met
   * - Setup slack, ideal clocks
     - not reported
     - -54.2 ps (total -93.0 ps), missed in ``g_lane[1].u_fib``
   * - Latest path
     - search column 1 of lane 0, from the segment select of the ACL read
       port to ``g_lane[0].u_acl.addr_stage``
     - flow CRC of the fast-reroute selector in lane 1 to its
       ``above_q``
   * - Run time, 8 threads
     - 10 min 17 s
     - 9 min 1 s
   * - Peak memory
     - 6.7 GB
     - 4.0 GB

The macros are 3,424 fakeram7_2048x39, 864 fakeram_256x64, 32 fakeram_512x8,
152 fakeregfile_128x64 and 28 fakeregfile_32x46.

Units
~~~~~

Each unit, from ``make synth-units`` on commit 1f2cdd1. The slack is that of
the worst path ending in the unit, by ideal clocks. Cells include the unit's
macros. Where the two lanes differ, lane 0 comes first.

.. list-table::
   :header-rows: 1
   :widths: 24 13 11 13 39

   * - Instance
     - Cells
     - Registers
     - Slack (ps)
     - Worst path (start to end)
   * - ``g_lane[*].u_fib``
     - 4,465, 4,575
     - 1,359
     - +29.6, -54.2
     - lane 0: corrected read data of member copy 0 to the selector's
       ``above_q``. Lane 1: the selector's ``flow_crc`` to ``above_q``
   * - ``g_lane[*].u_lane_ctrl``
     - 18,214, 18,202
     - 5,016
     - +608.7, +156.2
     - ``stamp_now`` to the slip FIFO (lane 1: to the context FIFO)
   * - ``g_lane[*].u_table_mem``
     - 519,918
     - 100,744
     - +161.7
     - ``u_scrub.target_q`` through the write-back code to the pending
       data of column 2, bank 2
   * - ``g_lane[*].u_acl``
     - 57,659
     - 14,450
     - +184.3
     - column 1 segment select of the ACL read port to ``addr_stage``
   * - ``g_lane[*].u_lpm``
     - 21,592, 21,647
     - 7,220
     - +193.3, +204.7
     - column 3 segment select of the LPM read port to ``addr_stage``
   * - ``g_lane[*].u_em``
     - 36,354, 36,149
     - 2,601
     - +267.7, +353.4
     - ``stash_match_q`` to ``stash_result_q``
   * - ``u_update``
     - 151,988
     - 25,586
     - +295.1
     - the insert engine's path below
   * - ``u_update/u_insert``
     - 132,310
     - 20,723
     - +295.1
     - ``u_batch.u_pending.count`` to ``u_intake.u_counts.class_done_q``
   * - ``g_lane[*].u_acl_count``
     - 4,667, 4,727
     - 536
     - +323.0, +376.4
     - ``forward_q`` to ``ret_count_q``
   * - ``u_csr``
     - 18,089
     - 4,764
     - +343.9
     - ``u_errors.sbe_count`` through its own add
   * - ``u_live``
     - 108,915
     - 7,281
     - +482.0
     - ``live_index`` input to ``change_q``
   * - ``g_lane[*].u_key_builder``
     - 35,892
     - 3,936
     - +787.0
     - VRF binding read data to ``stage3``
   * - ``u_emq_merge``
     - 14,345
     - 3,237
     - +846.4
     - ``state_q`` to ``kept_q``
   * - ``u_stash``
     - 61,780
     - 20,416
     - +1,046.3
     - wave buffer ``live_q`` of lane 1 to the stash valid bits
   * - ``g_lane[*].u_result_builder``
     - 1,999, 2,003
     - 879
     - +1,493.7, +1,540.2
     - exact-match result (lane 1: ``carry_q``) to ``dec``

Between the table memory and the LPM pipeline of lane 0, the worst path into
the pipeline is the column path of the table (+193.3 ps), and the worst path
back into table memory ends at the read-back select ``u_read.sel_q``
(+772.4 ps).

Late path
~~~~~~~~~

The fast-reroute selector of lane 1 misses the clock by ideal clocks, by
54.2 ps on ``above_q[7]`` and by 38.8 ps on ``above_q[0]``, both from
``flow_crc[8]``. Its read cycle spends the time as follows.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Step
     - Arrival (ps)
     - Share (ps)
   * - ``flow_crc[8]`` to 11 loads, and the first gate of a score
     - 331
     - 331
   * - The two 8-bit adds of a score, built as full-adder chains although
       the RTL gives them prefix carries
     - 1,983
     - 1,652
   * - The score compare into ``above_q[7]``
     - 2,376
     - 393
   * - Required
     - 2,322
     -

The path runs from register to register inside the selector. With the same
selector RTL, ``make synth-units`` on commit 998eca5 had the worst path into
these registers (from a member row) at +82.6 ps, so this path moves by more
than 130 ps from one build to the next. The selector of lane 0, the same
module, meets the clock into the same registers by 29.6 ps, and the layout
estimate of the whole design meets it. The requirements ask for every
failing path to be fixed in the RTL, so this one is open (see Not run and
open).

Insert engine and answer merge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst path ending in the insert engine (``ar_cuckoo_insert``) has
+295.1 ps by ideal clocks. It starts at the count of the pending list, leaves
the engine for the update engine's batch-end logic and comes back as the
batch end that copies the live class counts into ``class_done_q``.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Step
     - Arrival (ps)
     - Share (ps)
   * - ``u_batch.u_pending.count[2]`` and its decode in the insert engine
     - 265
     - 265
   * - Batch-end logic of the update engine, ending in two nets of 85 and
       90 loads
     - 1,434
     - 1,169
   * - Back in the insert engine, two nets of 69 and 68 loads and the load
       mux of ``class_done_q[0]``
     - 2,027
     - 593
   * - Required
     - 2,322
     -

The worst path ending in the answer merge (``ar_emq_merge``) has +846.4 ps.
It runs from ``state_q[0]`` through the merge's decode (nets of 224 and 268
loads) and the keep decision to the load of ``kept_q[3]``, and arrives at
1,476 ps.

Search column
~~~~~~~~~~~~~

A search column spends three cycles per key: the RAM takes the address, the
wrapper registers the macro output, and the third cycle corrects the word,
compares the key with the node's bounds and forms the next address. That third
cycle is the latest path of the flat build, and in ``make synth-units`` on
commit 1f2cdd1 it reaches 2,138 ps against 2,322 ps required in the ACL
pipeline of lane 0, column 1.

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
     - 1,288
     - 824
   * - Bound compares, the ones count of their results, and ``base | index``
       into ``addr_stage``
     - 2,138
     - 850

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
       ahead. The 8-bit score adds are written with prefix carries and the
       score compares as trees, because the plain operators were built as
       ripples. Synthesis still maps the adds to full-adder chains (Late
       path). All 28 pairs of candidate scores are compared in the read
       cycle, and the choice cycle picks the winner from the registered
       outcomes, ties and the case of no live candidate included.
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

- The late selector path of lane 1 (-54.2 ps by ideal clocks in
  ``make synth-units`` on commit 1f2cdd1) is not fixed. The selector is
  also the thinnest unit of lane 0 (+29.6 ps), so the 8-bit score adds are
  the place to work on.
- ``make synth`` does not report slack by ideal clocks, so the flat build is
  judged by the layout estimate alone.
- Equivalence of the repaired units on this tree (``make equiv-units``) was
  not run. See ``doc/gate.rst``.
- Layout of the whole block. Units are laid out one by one
  (``doc/layout.rst``), and paths between units are timed only here.
