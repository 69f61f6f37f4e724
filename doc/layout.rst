Layout
======

The whole block is 1.67 million cells with 4,500 RAM macros, so we lay it
out unit by unit. Each unit that ``ar_top`` instantiates is synthesized on
its own, with itself as top, and then placed and routed by the stock flow
from one config and one SDC. The insert engine, which sits inside the update
engine, is also taken alone. A unit passes when every net is routed, the
router finds no design-rule violation, neither setup slack at the slow corner
nor hold slack at the fast corner is negative at 2,352 ps (425 MHz), and the
routed netlist is proved equal to the unit's RTL.

The table memory is the exception. It is laid out by its parts, and the
little logic that ``ar_table_mem`` adds around them is proved on its own (see
"Table memory" below).

``make pnr`` runs every unit of ``PNR_UNITS`` one after the other and fails
when a unit misses any of these checks. ``make pnr-UNIT`` runs one unit, for
example ``make pnr-ar_csr``. Everything lands in ``build/pnr/UNIT``. Which
tool runs each step is listed in ``tools/README.rst``.

Flow
----

For each unit the target takes these steps:

#. Synthesis of the unit as top, at the slow corner (RVT, SS), with the same
   don't-use list as ``make synth`` and the unit's table depth. The RAM
   macros stay black boxes. The synthesis also writes its inner stages,
   which later guide the equivalence check.
#. The stock flow from floorplan to the finished layout. The netlist and the
   SDC are copied in as the flow's synthesis results, so the flow's own
   synthesis step is skipped.
#. ``syn/pnr/signoff.tcl`` runs after the flow's final report, on the routed
   design with its extracted parasitics. It writes one figure per line to
   ``reports/asap7/UNIT/base/signoff.txt``, then a line for each rule that
   fails, then ``verdict PASS UNIT`` or ``verdict FAIL UNIT``. A figure that
   cannot be measured is written as ``none`` and fails. The target passes
   only on the ``PASS`` line.
#. The routed netlist is proved equal to the unit's RTL by the make function
   ``equivalence_check`` (see ``doc/gate.rst``), with the stages of step 1
   as hints. Its verdict goes to ``build/pnr/UNIT/equivalence/result``.

The figures are taken as follows.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Figure
     - How it is measured
   * - Setup and hold slack
     - Worst slack and total negative slack of late and early paths, at each
       corner, on the extracted parasitics with propagated clocks
   * - Cells and area
     - Every instance but the physical-only cells (fill and tap cells),
       macros included
   * - Utilization
     - That cell area over the core area
   * - Routed nets
     - Signal nets with two pins or more that have wires. Such a net without
       wires counts as unrouted.
   * - DRC
     - Violations that the detailed router's design-rule check finds on the
       finished layout, fill cells included

Only setup at the slow corner (WC) and hold at the fast corner (BC) decide a
pass. The other two are reported for information.

Config
------

``syn/pnr/config.mk`` is the one config for every unit. The Makefile hands
it the unit name, the netlist, the macros that the netlist instantiates, the
utilization and the pin spacing.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Setting
     - Value
     - Why
   * - ``PLATFORM``
     - ``asap7``
     -
   * - ``CORNERS``
     - ``WC BC``
     - Slow corner (SS, 0.63 V, 100 C) for setup, fast corner (FF, 0.77 V,
       25 C) for hold
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's NLDM RVT files of that corner, then the macros
     - The macros have one Liberty view, which both corners use
   * - ``ADDITIONAL_LEFS``
     - the platform's LEF of each macro in the netlist
     -
   * - ``MACRO_PLACE_HALO``
     - 2 um each way
     - ``UNIT_PNR_HALO`` for one unit. See "RAM macro pins" below.
   * - ``CORE_UTILIZATION``
     - 50 %, and less for the units and parts named below
     - ``PNR_UTILIZATION``, or ``UNIT_PNR_UTILIZATION`` for one unit
   * - ``PLACE_PINS_ARGS``, ``IO_PLACER_H``, ``IO_PLACER_V``
     - one pin per track, on M4 and M6 along the sides, M5 and M7 along the
       top and bottom
     - Units with many ports otherwise need a larger die. ``PNR_PIN_TRACKS``
       or ``UNIT_PNR_PIN_TRACKS`` sets the spacing.
   * - ``GDS_ALLOW_EMPTY``
     - the RAM macros
     - The platform has no GDS of them
   * - ``TNS_END_PERCENT``
     - 100
     - Every failing end is repaired, not only the worst
   * - ``HOLD_SLACK_MARGIN``
     - 5 ps
     - A little room at the fast corner
   * - ``NUM_CORES``
     - 4
     - ``PNR_CORES``

Three units get a larger core for their pins. The exact-match engine (18 %)
reads the whole stash and has 21,602 pins, the key builder (22 %) reads the
profile table and has 20,716, and the stash (25 %) has 20,758. At 50 % the
stash stopped at pin placement (``PPL-0024``), because they did not fit
along the die edge. Four parts of the table memory get the same treatment
(see "Table memory").

Table depths
------------

A unit's parameters are set by ``UNIT_PNR_PARAMETERS``. Most units with a
table take ``TABLE_SHIFT``, which divides every table by 2 to that power,
down to 16 rows. In the liveness map it divides the bitmap, and the map then
keeps the low bits of each index. The update engine has a depth of its own
for its two operation queues (``OP_QUEUE_DEPTH``, 128 in the chip). Units
that are not listed have no table of their own, or are laid out at full
size, as they are built into the chip.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Unit
     - Layout depth
     - Why
   * - ``ar_acl_count``
     - ``TABLE_SHIFT=7``
     - 64 counters in flip-flops instead of 8,192 in 64
       ``fakeregfile_128x64``. See "RAM macro pins" below.
   * - ``ar_table_mem``
     - 10
     - Laid out by parts, see "Table memory" below
   * - ``ar_live_map``
     - ``TABLE_SHIFT=2``
     - A map of 1,024 bits instead of 4,096, because the proof of the full
       map's synthesized netlist took 51 minutes
   * - ``ar_update_engine``
     - ``OP_QUEUE_DEPTH=4``
     - Each queue holds 4 operations in flip-flops instead of 128 in nine
       ``fakeregfile_128x64``. See "RAM macro pins" below. The commit
       buffer keeps its twelve ``fakeregfile_32x46``.
   * - ``ar_em_engine``, ``ar_cuckoo_insert``
     - full size
     - These units shrink little with the tables, and each fits the flow at
       full size

Table memory
------------

``ar_table_mem`` does not fit the flow in one piece. At ``TABLE_SHIFT`` 6 it
is 476,035 cells with 691 macros, and a deeper reduction barely shrinks it,
because the RAM wrappers build every array of 4,096 bits or less from
flip-flops, and the configuration registers and the two root tables do not
scale with ``TABLE_SHIFT`` at all. The configuration registers alone are
126,154 cells with 35,437 registers at any depth
(``make build/pnr/ar_tmem_cfg/netlist.v``). The proof of the whole unit at
full size had no answer within the hour (``doc/gate.rst``).

We therefore lay it out by parts. Every module that ``ar_table_mem``
instantiates is a part, synthesized with itself as top, laid out from the
same config and SDC and proved against its own RTL like any unit. Each part
gets the parameters that ``ar_table_mem`` hands it at ``TABLE_SHIFT`` 10, the
layout depth of the table memory (``PNR_TMEM_SHIFT`` in the Makefile). A
module that ``ar_table_mem`` uses with two sets of parameters becomes two
parts with names of their own, and ``UNIT_PNR_TOP`` names the module.

.. list-table::
   :header-rows: 1
   :widths: 20 17 29 9 25

   * - Part
     - Module
     - Parameters
     - Copies
     - Contents at this depth
   * - ``ar_tmem_column``
     - ``ar_tmem_column``
     - ``ROWS`` 4
     - 8
     - Four banks of 16 words, 13 ``fakeram_32x46`` each, and the LPM and
       ACL read ports
   * - ``ar_tmem_root``
     - ``ar_tmem_table``
     - ``DEPTH_LOG2`` 12, ``DATA_W`` 512
     - 2
     - IPv4 or IPv6 root table, 30 ``fakeram7_2048x39``, full size
   * - ``ar_tmem_bind``
     - ``ar_tmem_table``
     - ``DEPTH_LOG2`` 12, ``DATA_W`` 5
     - 1
     - VRF binding table, 16 ``fakeram_512x8``, full size
   * - ``ar_tmem_em``
     - ``ar_tmem_copies``
     - ``COPIES`` 4, ``DEPTH_LOG2`` 4, ``DATA_W`` 199, ``SHARED_FREE`` 1,
       ``COPY_LSB`` 14
     - 1
     - The four exact-match tables, in flip-flops
   * - ``ar_tmem_rule``
     - ``ar_tmem_copies``
     - ``COPIES`` 4, ``DEPTH_LOG2`` 4, ``DATA_W`` 371
     - 1
     - The four ACL rule copies, 10 ``fakeram_32x46`` each
   * - ``ar_tmem_fib``
     - ``ar_tmem_fib``
     - ``TABLE_SHIFT`` 10
     - 1
     - Path, group, member, pair and adjacency tables, in flip-flops
   * - ``ar_tmem_cfg``
     - ``ar_tmem_cfg``
     -
     - 1
     - Configuration registers, full size
   * - ``ar_tmem_wave``
     - ``ar_tmem_wave``
     -
     - 1
     - Commit wave buffer
   * - ``ar_tmem_dispatch``
     - ``ar_tmem_dispatch``
     - ``TABLE_SHIFT`` 10
     - 1
     - Operation dispatcher
   * - ``ar_tmem_quad``
     - ``ar_tmem_quad``
     - ``DEPTH_LOG2`` 4
     - 1
     - Exact-match quad read
   * - ``ar_tmem_read``
     - ``ar_tmem_read``
     -
     - 1
     - Read operations and their correction
   * - ``ar_tmem_scrub``
     - ``ar_tmem_scrub``
     - ``TABLE_SHIFT`` 10
     - 1
     - Scrubber
   * - ``ar_tmem_report``
     - ``ar_tmem_report``
     - ``NUM_SOURCES`` 39
     - 1
     - Error report

At this depth every search column has 16 rows, so one layout of
``ar_tmem_column`` stands for all eight, and the two root tables share one
layout too. The parts hold every macro of the unit: 8 x 52 in the columns,
2 x 30 in the root tables, 16 in the binding table and 40 in the rule copies,
532 in all.

What is left in ``ar_table_mem`` itself is the initialization counter, the
clear enable of each RAM and a few gates that steer addresses and read
enables, 178 cells with 17 registers. ``make pnr-ar_tmem_glue`` synthesizes
``ar_table_mem`` at ``TABLE_SHIFT`` 10 with every part kept as a black box
and proves that netlist equal to the RTL, with the 21 part instances compared
at their pins. The log of that synthesis lists each black box with its
parameter values, and we checked by hand that they are the values in the
table above. A change of the parameters in ``ar_table_mem`` must therefore be
carried into the Makefile by hand. ``make pnr`` runs the glue proof after the
layouts.

Note that the glue is proved but not laid out. Placing it would need an
abstract view of every part, which the flow does not build here. A path from
one part to another, through the glue, is therefore not timed by the layout.
Each part meets its own port budgets, and the whole path is timed by
``make synth`` on the whole block, as the paths between units are.

Some parts are as large as their pins make them. The read-back path and the
scrubber take the read data of every RAM of the lane (29,439 and 29,117
pins), and the configuration registers drive the whole configuration
interface (35,741 pins). None of these bits can be dropped as unread, so
these parts get a utilization low enough for their pins
(``UNIT_PNR_UTILIZATION``): 1.3 % for ``ar_tmem_read``, 1.4 % for
``ar_tmem_scrub`` and 5 % for ``ar_tmem_cfg``. The FIB tables (8,693 pins)
get 25 %. At 50 % ``ar_tmem_read`` stopped at pin placement and asked for a
die perimeter of 1,884 um.

Constraints
-----------

``syn/pnr/ar_unit.sdc`` holds the constraints of every unit, and it has no
timing exception.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Clock ``clk``
     - 2,352 ps (425 MHz)
   * - Inputs, ``rst_n`` included
     - 470 ps maximum delay (a fifth of the period), 20 ps minimum, from
       the arrival of ``clk`` at the reference register
   * - Outputs
     - 470 ps maximum delay, 20 ps minimum, from the same arrival
   * - Reference register
     - the clock pin of the unit's first edge-triggered register, as
       ``all_registers`` lists them (``-reference_pin``)

The delays are the same as in ``syn/ar_top.sdc``, but two rules differ, and
on purpose.

The reset is timed. Synthesis leaves ``rst_n`` untimed because it is one
unbuffered net until placement. The layout builds its buffer tree like that
of any other input, so here it gets the same minimum and maximum delay as the
data ports, and every port of the unit is timed both ways.

The port delays count from a register's clock, not from the clock pin. A
port of a unit faces a register of the neighbouring unit, and we take that
neighbour to have a tree like this one. So the delays are given with
``-reference_pin`` on the clock pin of one register of the unit, and the
timer adds the arrival of ``clk`` at that pin, before the tree an ideal 0 and
after it the propagated arrival at the corner being timed. A hold check at
the fast corner therefore sees the fast tree on both sides of the port, and
a setup check at the slow corner the slow tree.

Two earlier forms failed. With the delays on ``clk`` itself, a 20 ps input
met a clock that reached the registers of the LPM pipeline 149 ps late (at
the slow corner), and 2,521 endpoints needed hold delay cells, more than the
hold repair may insert. A virtual clock whose source latency followed the
tree had one latency for both corners, taken from the slow one (304 ps in
the stash). At the fast corner an output register was clocked at 168 ps
against a capture at 304 ps, and the 17,000 outputs of ``ar_em_stash``
missed hold by up to 58.5 ps, more than the hold repair could pad.

Unused inputs
-------------

The units are connected by interfaces that carry whole tables of settings.
The configuration interface alone has 34,111 bits, and a unit reads a few
fields of it. The result builder has 35,031 input bits, of which it reads
134. A pin for every bit would make the die edge, not the logic, set the die
size.

``syn/pnr/unused_inputs.tcl`` therefore removes every input bit that no cell
reads before the floorplan is made, and lists the removed bits in
``reports/asap7/UNIT/base/unused_inputs.txt``. The equivalence checker
compares ports by name, so the equivalence function puts those bits back into
a copy of the routed netlist, unconnected. An RTL that does read such a bit
still fails the proof.

RAM macro pins
--------------

Three units contain the PDK's RAM macros: the ACL hit counters
(``fakeregfile_128x64``), the lane controller (three ``fakeregfile_128x64``
and eight ``fakeregfile_32x46``), and the update engine's operation queues.
Each macro has its signal pins in one column of 24 nm squares on M4 along
one edge. Its M4 supply stripes start 24 nm inside that column, and its M4
obstruction only 100 nm inside it, so there is a thin strip of free M4 between
the pins and the obstruction that the stripes cross. Nearly all the router
violations at these macros are spacing, end-of-line and short faults on M4
between a signal wire and ``VDD`` or ``VSS``, 0.04 to 0.09 um inside the
macro edge, so the router ends wires inside that strip. We think this comes
from the minimum area of M4, which asks for about 0.08 um of a 24 nm wire at
the pin: where the channel in front of the pins is crowded, that length goes
inward. Extraction then refuses the layout (``RCX-0577``).

The halo is what we can set to give the pins room. The tool notes give 2 um
for the ASAP7 macros, the platform's default is 10 um, and the earlier runs
had that default. In ``ar_acl_count`` at 10 um the macro placer set the
macros back to back in pairs with their pins facing open channels.

.. list-table::
   :header-rows: 1
   :widths: 22 18 16 44

   * - Unit
     - Depth (macros)
     - Halo (um)
     - Router violations left
   * - ``ar_acl_count``
     - full (64)
     - 10
     - 5,856 to 9,115 in three runs on older RTL
   * - ``ar_acl_count``
     - full (64)
     - 2
     - 10,081
   * - ``ar_acl_count``
     - 3 (8)
     - 2
     - 101, pins 2 to 5 um from the back of the next macro
   * - ``ar_acl_count``
     - 3 (8)
     - 10
     - 0
   * - ``ar_lane_ctrl``
     - full (11)
     - 10
     - 346 to 741 in three runs on older RTL, and 388 on this tree
   * - ``ar_lane_ctrl``
     - full (11)
     - 2
     - 0
   * - ``ar_update_engine``
     - full (30)
     - 2
     - 883, nearly all at three macros whose pins face another macro 2 to
       5 um away
   * - ``ar_update_engine``
     - full (30)
     - 10
     - 1,682, at six macros, some of them with 10 um of free channel in
       front of their pins
   * - ``ar_update_engine``
     - queues of 4 (12)
     - 2
     - 0

The rows on this tree used the same config with only the halo or the depth
changed, and ``make pnr-UNIT UNIT_PNR_HALO='10 10'`` repeats the halo rows.
The last row was laid out with the present constraints, and the others with
the virtual clock.

So the halo alone is not the cure. It cleared the counter macros and the
lane controller, each at its own value, but neither value clears the update
engine. The default stays at 2 um.

To find what the router could not reach in the update engine, we ran it once
more at full size and 2 um on this tree and read the router's report after
its third pass, which still had 3,184 violations. 2,715 of them lay within
3 um of the eighteen ``fakeregfile_128x64`` of the two operation queues,
nearly all at their pin columns, and 39 at the twelve ``fakeregfile_32x46``
of the commit buffer. Most were spacing faults on M4 between a signal wire
at a pin and the macro's own supply stripes. In a ``fakeregfile_128x64``
those stripes start 48 nm in from the macro edge, against 96 nm in a
``fakeregfile_32x46``, so a wire or via landing that reaches only 5 nm past
the pin is already too close. The macro placer had set the nine macros of
each queue close together, flipped (``MX`` or ``R180``), and with many pin
columns facing the pins or the back of another macro 2 to 6 um away. The
first macros of the two queues, for example, faced each other pin to pin
across 4 um. The queue macros with a pin column facing open space had few
faults or none. The pin layer, the pin positions on the M4 tracks and the
core edge were not at fault.

We therefore lay the update engine out with queues of 4 operations
(``OP_QUEUE_DEPTH=4``). Such a queue holds 2,248 bits (4 operations of 562
bits), which the RAM wrapper builds from flip-flops, so only the commit
buffer's macros are left, and the router then cleared every violation.
Wider channels or a placement of the queue macros by hand, with every pin
column facing open space, would keep the full queues but were not tried.

We also tried a routing blockage on M4 over each macro from one spacing
behind its pin column, to keep the stubs out of the strip. The router then
kept the spacing to the blockage as well, and found fewer ways into the
pins, so the lane controller went from 0 to 5,056 violations with the same
placement, and the blockage was dropped.

At full size the 64 counter macros of ``ar_acl_count`` fill half the die
and share wide address and data buses, and neither halo left their pins
enough room. At ``TABLE_SHIFT=3`` (8 macros) a 10 um halo cleared them under
the virtual clock, but with the present constraints the macro placer
arranged them differently. Three macros then had their pin columns against
the core edge, with only the 2 um margin and the port pins in front, and
434 violations were left there. A 10 um core margin
(``CORE_MARGIN``) made it worse, 1,720 at three macros whose pins faced that
free margin or the back of another macro 10 um away. We therefore lay the
counters out at ``TABLE_SHIFT=7``, where the RAM wrapper builds them from
flip-flops.

The lane controller is now the only unit laid out with ``fakeregfile_128x64``
macros, and it routed clean with the present constraints at 2 um. How
reliably the router reaches these macros' pins is still open, and the
full-size queues and counters will need a placement of their macros that
keeps every pin column clear.

Results
-------

Every figure below comes from ``make pnr-UNIT`` on the tree of commit
39e7111, whose RTL is that of ``main`` at 59d3be8. Slack is in ps at
2,352 ps, setup at the slow corner and hold at the fast corner, and a unit's
total negative slack was 0 wherever its worst slack is positive. Cells count
every instance of the routed netlist but fill and tap cells, so they include
the port buffers, repair buffers and hold delay cells that the flow adds.
The flow time is that of the flow alone, on 2 cores of the shared machine
under heavy load, and the equivalence time covers the reference and the
proof.

.. list-table::
   :header-rows: 1
   :widths: 22 14 13 13 12 12 8 18 10

   * - Unit
     - Cells (macros)
     - Die (um)
     - Utilization (%)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
     - Flow (s)
   * - ``ar_frr_selector``
     - 2,256 (0)
     - 27.30 x 27.30
     - 55.3
     - 358.6
     - 9.0
     - 0
     - proved (7 s)
     - 128
   * - ``ar_result_builder``
     - 2,757 (0)
     - 31.12 x 31.12
     - 54.9
     - 1035.2
     - 21.7
     - 0
     - proved (17 s)
     - 199
   * - ``ar_acl_count``
     - 3,604 (8)
     - 76.29 x 76.29
     - 51.4
     - 1187.1
     - 22.7
     - 0
     - proved (3 s)
     - 71
   * - ``ar_fib_resolver``
     - 5,956 (0)
     - 41.25 x 41.25
     - 59.3
     - 472.5
     - 7.3
     - 0
     - proved (22 s)
     - 208
   * - ``ar_csr``
     - 22,240 (0)
     - 76.53 x 76.53
     - 57.6
     - 917.3
     - 16.2
     - 0
     - proved (27 s)
     - 241
   * - ``ar_lane_ctrl``
     - 25,985 (11)
     - 97.83 x 97.83
     - 57.3
     - 749.3
     - 13.5
     - 0
     - proved (32 s)
     - 515
   * - ``ar_lpm_pipe``
     - 34,918 (0)
     - 87.05 x 87.05
     - 66.1
     - 367.7
     - 12.2
     - 0
     - proved (30 s)
     - 239
   * - ``ar_key_builder``
     - 66,606 (0)
     - 160.74 x 160.74
     - 31.5
     - 1034.6
     - 13.6
     - 0
     - proved (38 s)
     - 288
   * - ``ar_acl_pipe``
     - 83,546 (0)
     - 136.28 x 136.28
     - 62.3
     - 584.4
     - 10.2
     - 0
     - proved (64 s)
     - 596
   * - ``ar_cuckoo_insert``
     - 150,907 (0)
     - 178.72 x 178.72
     - 59.9
     - 379.3
     - 18.1
     - 0
     - proved (198 s)
     - 796
   * - ``ar_live_map``
     - 154,141 (0)
     - 221.32 x 221.32
     - 39.5
     - 35.7
     - 19.4
     - 0
     - not run
     - 1655

Each unit in the table passes: every net is routed, the router leaves no
violation, setup at the slow corner and hold at the fast corner are met, and
the routed netlist is proved equal to its RTL. The exception is
``ar_live_map``, laid out at 30 % (``ar_live_map_PNR_UTILIZATION``) because at
50 % it stopped at global routing with 93 % of the die asking for more tracks
than detailed routing can fill. Its layout passes, with only 36 ps of setup
slack at the slow corner, but its routed netlist was not proved before these
results were written. The proof of its synthesized netlist took 51 minutes
(Equivalence and netlist simulation, "Results"), so the map is now laid out at 1,024 bits (see "Port
delays at each corner" below).

Release tree
~~~~~~~~~~~~

``make -k pnr`` was run again on the release tree, whose RTL carries the
timing repairs, the half moves of the insert engine and the quad answer
merge. The settings are those above. The units whose RTL did not change came
out with the same figures. These runs used the virtual clock of the earlier
constraints. ``ar_em_stash``, ``ar_update_engine`` and ``ar_live_map`` are
given under "Port delays at each corner" below, and ``ar_table_mem`` had
not reached a verdict when these figures were taken.

.. list-table::
   :header-rows: 1
   :widths: 24 16 14 14 8 24

   * - Unit
     - Cells (macros)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
   * - ``ar_frr_selector``
     - 2,326 (0)
     - 252.7
     - 9.5
     - 0
     - proved
   * - ``ar_result_builder``
     - 2,757 (0)
     - 1035.2
     - 21.7
     - 0
     - proved
   * - ``ar_fib_resolver``
     - 6,243 (0)
     - 307.2
     - 9.0
     - 0
     - proved
   * - ``ar_acl_count``
     - 3,604 (8)
     - 1187.1
     - 22.7
     - 0
     - proved
   * - ``ar_lane_ctrl``
     - 25,985 (11)
     - 749.3
     - 13.5
     - 0
     - proved
   * - ``ar_csr``
     - 22,240 (0)
     - 917.3
     - 16.2
     - 0
     - proved
   * - ``ar_lpm_pipe``
     - 34,918 (0)
     - 367.7
     - 12.2
     - 0
     - proved
   * - ``ar_key_builder``
     - 66,606 (0)
     - 1034.6
     - 13.6
     - 0
     - proved
   * - ``ar_em_engine``
     - 66,466 (0)
     - 376.3
     - 19.2
     - 0
     - proved
   * - ``ar_acl_pipe``
     - 83,546 (0)
     - 584.4
     - 10.2
     - 0
     - proved
   * - ``ar_cuckoo_insert``
     - 172,208 (0)
     - 298.5
     - 19.5
     - 0
     - proved

Port delays at each corner
~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below were laid out with the constraints of "Constraints" above,
on the RTL of commit 7c0d930, and each passes ``make pnr-UNIT``. The first
three are the ones that had failed. The others were laid out again to see
that the new constraints keep them passing. Units that are not listed still
have only the figures above, taken with the virtual clock.

.. list-table::
   :header-rows: 1
   :widths: 18 18 14 10 10 6 14 10

   * - Unit
     - Layout depth
     - Cells (macros)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
     - Flow (s)
   * - ``ar_em_stash``
     - full
     - 88,081 (0)
     - 1293.6
     - 18.4
     - 0
     - proved (60 s)
     - 658
   * - ``ar_update_engine``
     - ``OP_QUEUE_DEPTH=4``
     - 206,090 (12)
     - 390.1
     - 19.2
     - 0
     - proved (692 s)
     - 1354
   * - ``ar_live_map``
     - ``TABLE_SHIFT=2``
     - 42,764 (0)
     - 492.8
     - 21.2
     - 0
     - proved (86 s)
     - 858
   * - ``ar_acl_count``
     - ``TABLE_SHIFT=7``
     - 16,514 (0)
     - 1071.1
     - 27.8
     - 0
     - proved (14 s)
     - 137
   * - ``ar_frr_selector``
     - full
     - 2,213 (0)
     - 315.8
     - 10.6
     - 0
     - proved (7 s)
     - 162
   * - ``ar_result_builder``
     - full
     - 2,690 (0)
     - 1012.4
     - 15.0
     - 0
     - proved (12 s)
     - 130
   * - ``ar_fib_resolver``
     - full
     - 5,142 (0)
     - 255.9
     - 13.5
     - 0
     - proved (13 s)
     - 84
   * - ``ar_csr``
     - full
     - 19,701 (0)
     - 952.0
     - 13.3
     - 0
     - proved (19 s)
     - 143
   * - ``ar_lane_ctrl``
     - full
     - 20,548 (11)
     - 512.6
     - 24.4
     - 0
     - proved (25 s)
     - 240
   * - ``ar_lpm_pipe``
     - full
     - 29,587 (0)
     - 162.5
     - 10.4
     - 0
     - proved (21 s)
     - 155
   * - ``ar_key_builder``
     - full
     - 61,673 (0)
     - 1100.1
     - 10.7
     - 0
     - proved (62 s)
     - 623

The repair intake of the insert engine and the queue of the quad answer
merge were merged afterwards (commit 3e93681). Among the units that are
laid out, that RTL changes only ``ar_cuckoo_insert`` and ``ar_update_engine``,
which contains it, so these two were laid out again on it.

The quad answer merge (``ar_emq_merge``) is now a unit of ``PNR_UNITS`` of
its own, and the exact-match engine and the ACL pipeline were laid out again
under the port delays of each corner, on commit bc36f9c. The insert engine
was laid out once more after its repair change.

.. list-table::
   :header-rows: 1
   :widths: 24 16 12 12 8 16 12

   * - Unit
     - Cells (macros)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC
     - Proof
     - Flow (s)
   * - ``ar_emq_merge``
     - 16,851 (0)
     - 785.1
     - 31.5
     - 0
     - proved (20 s)
     - 231
   * - ``ar_em_engine``
     - 60,671 (0)
     - 397.8
     - 10.3
     - 0
     - proved (29 s)
     - 531
   * - ``ar_acl_pipe``
     - 74,691 (0)
     - 77.4
     - 13.1
     - 0
     - proved (104 s)
     - 735
   * - ``ar_cuckoo_insert`` (commit dc380d2, after the repair change)
     - 168,305 (0)
     - 380.0
     - 12.5
     - 0
     - proved (120 s)
     - 468

Table memory parts
~~~~~~~~~~~~~~~~~~

Every figure below comes from ``make pnr-PART``, with ``PNR_CORES=2`` on the
shared machine under heavy load, and the RTL of ``main`` at 998eca5. Each
part is at the layout depth of the table memory, ``TABLE_SHIFT`` 10. The
columns are those of the tables above. ``ar_tmem_cfg`` ran last, on the tree
of commit ef78faa, whose constraints give the port delays from the clock at
a register of the unit at each corner. Every other part ran on the tree of
commit 1d6e134, with the port delays on the aligned virtual clock.

.. list-table::
   :header-rows: 1
   :widths: 22 14 13 13 12 12 8 18 10

   * - Part
     - Cells (macros)
     - Die (um)
     - Utilization (%)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
     - Flow (s)
   * - ``ar_tmem_column``
     - 42,014 (52)
     - 122.36 x 122.36
     - 60.7
     - 227.1
     - 8.7
     - 0
     - proved (24 s)
     - 257
   * - ``ar_tmem_root``
     - 28,114 (30)
     - 456.94 x 456.94
     - 51.0
     - 245.3
     - 10.7
     - 0
     - proved (11 s)
     - 246
   * - ``ar_tmem_bind``
     - 1,429 (16)
     - 80.33 x 80.33
     - 50.6
     - 796.8
     - 11.6
     - 0
     - proved (3 s)
     - 181
   * - ``ar_tmem_em``
     - 78,189 (0)
     - 142.97 x 142.97
     - 55.5
     - 447.6
     - 12.3
     - 0
     - proved (122 s)
     - 864
   * - ``ar_tmem_rule``
     - 32,769 (40)
     - 108.89 x 108.89
     - 59.7
     - 447.9
     - 12.2
     - 0
     - proved (28 s)
     - 453
   * - ``ar_tmem_fib``
     - 55,263 (0)
     - 165.98 x 165.98
     - 27.3
     - 676.2
     - 14.7
     - 0
     - proved (38 s)
     - 274
   * - ``ar_tmem_cfg``
     - 186,964 (0)
     - 615.88 x 615.88
     - 6.4
     - 342.9
     - 17.7
     - 0
     - no answer from a reset (1,502 s), fails
     - 960
   * - ``ar_tmem_wave``
     - 46,808 (0)
     - 112.65 x 112.65
     - 55.8
     - 987.2
     - 15.9
     - 0
     - proved (61 s)
     - 485
   * - ``ar_tmem_dispatch``
     - 8,462 (0)
     - 44.29 x 44.29
     - 64.5
     - 938.4
     - 10.7
     - 0
     - proved (22 s)
     - 274
   * - ``ar_tmem_quad``
     - 8,457 (0)
     - 46.40 x 46.40
     - 58.8
     - 743.7
     - 18.7
     - 0
     - proved (43 s)
     - 511
   * - ``ar_tmem_read``
     - 71,776 (0)
     - 507.41 x 507.41
     - 2.7
     - 547.5
     - 30.4
     - 0
     - proved (48 s)
     - 463
   * - ``ar_tmem_scrub``
     - 69,416 (0)
     - 503.49 x 503.49
     - 2.8
     - 207.4
     - 17.8
     - 0
     - proved (154 s)
     - 585
   * - ``ar_tmem_report``
     - 2,018 (0)
     - 19.17 x 19.17
     - 88.8
     - 977.3
     - 30.9
     - 0
     - proved (21 s)
     - 489

Every part but ``ar_tmem_cfg`` passes: every net is routed, the router
leaves no violation, setup at the slow corner and hold at the fast corner
are met, and the routed netlist is proved equal to the part's RTL at its
parameters. ``ar_tmem_cfg`` meets all of these but the proof, which ended
without an answer. The cells include the buffers that
the flow puts on every port, which is why the small report part ends at
89 % and the read-back and scrub parts well above the utilization they were
given.

``make pnr-ar_tmem_glue`` proved the glue of ``ar_table_mem``, 178 cells with
17 registers and 21 part instances as black boxes, equal to its RTL in 67 s.
Once a proof of ``ar_tmem_cfg`` passes, the parts and the glue together
prove the whole of ``ar_table_mem`` at ``TABLE_SHIFT`` 10, and all of it but
the glue is laid out. The synthesized cells of the parts, each counted once
per instance, and the glue add up to 571,657.

``ar_tmem_cfg`` drives the whole configuration interface straight from its
registers. We expected its outputs to meet the hold fault that the stash
outputs meet at the fast corner under one source latency for both corners
(see "Units that fail"), so it was laid out only under the constraints with
port delays at each corner. The hold repair after the clock tree found no
violation there, and the part met hold at the fast corner by 17.7 ps. It was
not run under the older constraints, and the other parts were not run again
under the newer ones. The proof of its routed netlist (126,154 cells and
35,437 registers after synthesis) ended after 1,498 s without an answer
(exit 2), having found no relation between the registers of the two
designs. The checker suggested naming the reset (``rst_n`` low), as it did
for the whole unit.

Every proof now starts both designs from a reset, with ``rst_n`` held low for
one clock, because ``rst_n`` is synchronous and acts at the first edge. The
report part was proved again this way from its routed netlist, equal in 8 s.
We then ran the proof of ``ar_tmem_cfg`` again from its existing routed
netlist, with a budget of 1,500 s. It ran out of budget after 1,502 s without
an answer (exit 2) and gave no register that differs, so
``make pnr-ar_tmem_cfg`` still fails. The other parts and the glue were not
proved again with the reset. Giving the checker the register correspondence
of this part was not tried.

Units that fail
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 18 14 10 10 6 14 10

   * - Unit
     - Layout depth
     - Cells (macros)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
     - Flow (s)
   * - ``ar_cuckoo_insert``
     - full
     - 168,164 (0)
     - 520.6
     - 14.9
     - 0
     - proved (263 s)
     - 722
   * - ``ar_update_engine``
     - ``OP_QUEUE_DEPTH=4``
     - 206,788 (12)
     - 412.6
     - 14.7
     - 0
     - proved (267 s)
     - 1146

The other units kept passing, most of them with fewer cells than before.
The LPM pipeline kept less setup slack (162.5 ps against 367.7 ps), and we
have not looked into why. ``ar_acl_count`` passes only at its new depth, as
told in "RAM macro pins".

The stash missed hold by 58.5 ps at the fast corner under the virtual clock,
on paths from an entry register straight to its output, such as
``entry_q[63][276]`` to ``stash.entry[276]``. Its outputs were checked
against a capture clock at the slow corner's arrival (304 ps) while their
registers were clocked at 168 ps, and the hold repair stopped at its limit
of 18,560 cells. With the delays counted from the reference register
(``entry_q[0][0]``), the capture side of each output follows the tree at
the corner being timed, so a hold check at the fast corner compares fast
arrivals with fast arrivals. No hold fault was left after the clock tree, the
repair after routing added 142 hold buffers, and the unit came out at
88,081 cells instead of 129,715.
