Layout
======

At full size the block is 1,709,054 cells, 4,500 of them RAM macros
(``make synth`` on commit 16e144e, see ``doc/timing.rst``). That is far more
than the flow takes in one piece, so we lay it out unit by unit. Each unit that
``ar_top`` instantiates is synthesized with itself as top and then placed and
routed by the stock flow. The insert engine, which sits inside the update
engine, is also laid out alone. The table memory is laid out by its parts,
and the few gates that ``ar_table_mem`` adds around them are proved on their
own (see "Table memory"). Every unit and part takes the same config
(``syn/pnr/config.mk``) and the same SDC (``syn/pnr/ar_unit.sdc``).

A unit or part passes when all of these hold:

* every signal net is routed
* the router's design-rule check finds no violation on the finished layout
* setup and hold slack are 0 or more at 2,352 ps (425 MHz), both at the
  slow corner (WC) and at the fast corner (BC)
* the routed netlist is proved equal to the RTL at the same parameters,
  starting from a reset

``make pnr`` runs every unit and part of ``PNR_UNITS`` and the proof of the
table memory's glue, then prints one table of them all, and it fails when
any row fails. ``make pnr-UNIT`` runs one of them, for example
``make pnr-ar_csr``, and ``make pnr-table`` prints the table from whatever
``build/pnr`` holds, which is useful after a run that stopped. With
``PNR_TABLE_RST=doc/layout.rst`` it also writes the rows into the table under
"Results" and keeps the row of every unit that has no folder in the build, so
a run of a few units can be merged in. Each unit's files land in
``build/pnr/UNIT``. Which tool runs each step is listed in
``tools/README.rst``.

A unit's synthesis depends on the RTL files of its own module tree, which
``scripts/unit_sources.py`` finds from the file list, together with every
package and interface. A change in one unit therefore redoes only the layouts
that contain it. A change of a unit's settings in the Makefile is not tracked,
so its folder in ``build/pnr`` must be removed to lay it out again.

Flow
----

Each unit goes through four steps:

#. Synthesis of the unit as top at the slow corner (RVT, SS), with the
   don't-use list of ``make synth`` and the unit's parameters. The RAM macros
   stay black boxes. Synthesis also writes its inner stages, which guide the
   proof in step 4.
#. The stock flow from floorplan to the finished layout. The netlist and the
   SDC are copied in as the flow's synthesis results, so the flow's own
   synthesis is skipped.
#. ``syn/pnr/signoff.tcl`` runs after the flow's final report, on the routed
   design with its extracted parasitics. It writes one figure per line to
   ``reports/asap7/UNIT/base/signoff.txt``, a ``failed`` line for each rule
   that is broken, and then ``verdict PASS UNIT`` or ``verdict FAIL UNIT``. A
   figure that cannot be measured is written as ``none`` and fails. The unit
   goes on to its proof only on the ``PASS`` line.
#. The routed netlist is proved equal to the unit's RTL by the make function
   ``equivalence_check`` (``doc/gate.rst``), with the stages of step 1 as
   hints. Both designs start from a reset, ``rst_n`` held low for one clock,
   because ``rst_n`` is synchronous and acts at the first edge. Without the
   reset the checker may start the netlist in a state that the RTL never
   reaches, and the proof of the configuration registers in one piece found
   no relation between the registers of the two designs. The verdict goes to
   ``build/pnr/UNIT/equivalence/result``, with the reset it named.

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

All four slack figures decide the pass. Setup is usually tightest at WC and
hold at BC, but the clock tree's skew is largest at WC in absolute terms, so
hold there is checked too.

A unit's synthesis, flow and proof each take ``PNR_CORES`` threads (4 by
default). Without ``-j``, ``make pnr`` runs as many units side by side as
there are cores for, and ``make -j N`` sets the number. ``PNR_UNITS`` lists
the longest runs first, so that the short ones fill the gaps at the end.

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
     - Slow corner (SS, 0.63 V, 100 C) and fast corner (FF, 0.77 V, 25 C),
       each timed for setup and hold
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's NLDM RVT files of that corner, then the macros
     - The macros have one Liberty view, which both corners use
   * - ``ADDITIONAL_LEFS``
     - the platform's LEF of each macro in the netlist
     -
   * - ``MACRO_PLACE_HALO``
     - 2 um each way
     - See "Register-file macros"
   * - ``CORE_UTILIZATION``
     - 50 %, and less for the units named under "Unit settings"
     - ``PNR_UTILIZATION``, or ``UNIT_PNR_UTILIZATION`` for one unit
   * - ``PLACE_PINS_ARGS``, ``IO_PLACER_H``, ``IO_PLACER_V``
     - one pin per track, on M4 and M6 along the sides, M5 and M7 along the
       top and bottom
     - Units with many ports otherwise need a larger die. ``PNR_PIN_TRACKS``
       or ``UNIT_PNR_PIN_TRACKS`` sets the spacing.
   * - ``PRE_FLOORPLAN_TCL``
     - ``syn/pnr/unused_inputs.tcl``
     - See "Unused inputs"
   * - ``GDS_ALLOW_EMPTY``
     - the RAM macros
     - The platform has no GDS of them
   * - ``TNS_END_PERCENT``
     - 100
     - Every failing end is repaired, not only the worst
   * - ``HOLD_SLACK_MARGIN``
     - 5 ps
     - A little room for hold
   * - ``NUM_CORES``
     - ``PNR_CORES``
     -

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

The delays are those of ``syn/ar_top.sdc``, and every port of a unit is
timed both ways.

The reset is timed like any other input. Every unit takes ``rst_n`` from a
reset register in ``ar_top``, one per unit instance, so its ``rst_n`` port
faces a register of the neighbouring unit, as its other inputs do, and gets
the same delays as the data ports. The path from the ``rst_n`` port of
``ar_top`` to those registers is timed by ``make synth`` (see
``doc/timing.rst``).

One rule differs from ``syn/ar_top.sdc`` on purpose. The port delays count
from a register's clock, not from the clock port. A
port of a unit faces a register of the neighbouring unit, and we take that
neighbour to have a clock tree like this one. The timer adds the arrival of
``clk`` at the reference pin to the delay, an ideal 0 before the tree is built
and the propagated arrival at the corner being timed after it. A hold check at
the fast corner therefore sees the fast tree on both sides of the port, and a
setup check at the slow corner the slow tree. With the delays on ``clk``
itself, a 20 ps input met registers clocked well after the clock port, and
the hold repair could not insert enough delay cells. A virtual clock that
follows the tree has one latency for both corners, taken from the slow one,
and with it the outputs of ``ar_em_stash`` missed hold at the fast corner.

Unused inputs
-------------

The units are connected by interfaces that carry whole tables of settings,
such as the configuration interface, of which a unit reads a few fields. A
pin for every bit would make the die edge, not the logic, set the die size.

``syn/pnr/unused_inputs.tcl`` therefore removes every input bit that no cell
reads before the floorplan is made, and lists the removed bits in
``reports/asap7/UNIT/base/unused_inputs.txt``. The checker compares ports by
name, so ``equivalence_check`` puts those bits back, unconnected, into a copy
of the routed netlist. An RTL that does read such a bit still fails the
proof. In the run under "Results", for example, 34,897 input bits of the
result builder were removed, and it kept 195 pins.

Unit settings
-------------

A unit's parameters are set by ``UNIT_PNR_PARAMETERS`` and its utilization
by ``UNIT_PNR_UTILIZATION``. Units that are not listed are laid out at full
size, as they are built into the chip, at 50 %. ``TABLE_SHIFT`` divides every
table of a unit by 2 to that power, down to 16 rows.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Unit
     - Setting
     - Why
   * - ``ar_update_engine``
     - macros in rows, M5 keepout
     - The chip's two 128-deep operation queues, nine ``fakeregfile_128x64``
       each, and the twelve ``fakeregfile_32x46`` of the commit buffer, set
       by ``syn/pnr/macro_rows.tcl`` (see "Register-file macros")
   * - ``ar_acl_count``
     - ``TABLE_SHIFT=3``, 25 %, macros in rows, M5 keepout
     - 1,024 counters in eight ``fakeregfile_128x64``, the macro of the chip,
       instead of 8,192 in 64. At 50 % the core is about 70 um wide, too
       small for two rows of macros with their channels.
   * - ``ar_live_map``
     - ``TABLE_SHIFT=2``, 30 %
     - A map of 1,024 bits instead of 4,096, because the proof of the full
       map's netlist takes most of an hour. In the liveness map
       ``TABLE_SHIFT`` divides the bitmap, and the map keeps the low bits of
       each index. The 30 % dates from the full map, which at 50 % left most
       of the die short of tracks in global routing. The smaller map has not
       been tried at 50 %.
   * - ``ar_em_engine``
     - 18 %
     - 21,602 pins, because it reads the whole stash. The pin counts in
       this table are those of the run under "Results".
   * - ``ar_key_builder``
     - 22 %
     - 20,716 pins, because it reads the profile table
   * - ``ar_em_stash``
     - 25 %
     - 20,758 pins, which at 50 % do not fit along the die edge, so the flow
       stops at pin placement

The parts of the table memory have settings of their own, given under
"Table memory".

Register-file macros
~~~~~~~~~~~~~~~~~~~~

The ASAP7 register files have all their signal pins in one column of 24 nm
squares on M4 along one edge, with their M4 supply stripes starting just
inside it. Where the macro placer sets such a column facing another macro a
few um away, the router leaves spacing and short faults on M4 between the
signal wires at the pins and the stripes, and extraction then refuses the
layout. At full size the eighteen queue macros of ``ar_update_engine`` kept
883 violations with a 2 um halo and 1,682 with 10 um, and the 64 counter
macros of ``ar_acl_count`` kept 10,081 with 2 um, nearly all at their pin
columns (``make pnr-UNIT`` on the tree of commit 39e7111). The lane
controller, with three ``fakeregfile_128x64`` and eight ``fakeregfile_32x46``,
routes clean with the 2 um halo that every unit has.

The ACL counters and the update engine are therefore laid out with their
register-file macros placed by a script of their own. The counters run at
``TABLE_SHIFT=3``, which gives 1,024 counters in eight ``fakeregfile_128x64``, the macro of the chip. The update
engine runs with the chip's 128-deep operation queues, nine
``fakeregfile_128x64`` each, next to the twelve ``fakeregfile_32x46`` of its
commit buffer. Both units replace the macro placer with
``syn/pnr/macro_rows.tcl``. It sets the macros in rows of back-to-back pairs
with every pin column facing a 6 um channel, and the cell rows are cut back by
the same 6 um (``UNIT_PNR_MACRO_PLACEMENT``, ``UNIT_PNR_ROWS_HALO``). The
counters get a 25 % core, because at 50 % the core would be about 70 um wide,
too small for two rows with their channels.

The rows alone did not clear the counters. The first run left 56 router
violations at three of the eight macros, all of them on M4 at the pin column.
At every faulty pin the router had dropped a via from M5 onto a track over the
macro edge, either on the pin itself or 32 nm inside it, and then grown the M4
inward to its minimum area, into the macro's supply stripes. Clean pins had
their via outside it. M5 is free over the macro, because its obstruction
covers only M1 to M4. ``syn/pnr/macro_pin_keepout.tcl`` therefore blocks M5
over the 76 nm strip between each pin column and the macro's M4 obstruction
(``UNIT_PNR_PIN_KEEPOUT=1``), so every via to a pin lands outside the macro.
The blockage is made after the power grid, because the grid would otherwise
cut its M5 stripes there. The router then lists a few shorts on M5 among
supplies and blockages and leaves them out of its count, since a blockage is
no metal. In the counters there are 2, exactly where an M5 supply stripe
crosses a blocked strip. In the update engine there are 5, of which that
explains 3. The final report removes the blockages before the sign-off check,
which finds no violation in either unit.

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 16 7 10 8 7 9 9

   * - Unit
     - Depth
     - Macros
     - Placement
     - DRC
     - Routed nets
     - Setup WC (ps)
     - Hold BC (ps)
     - Proof
     - Result
   * - ``ar_acl_count``
     - ``TABLE_SHIFT=3``
     - 8 ``fakeregfile_128x64``
     - rows, 6 um channels
     - 56
     - not measured
     - not measured
     - not measured
     - not run
     - miss, extraction refused the layout (``RCX-0577``)
   * - ``ar_acl_count``
     - ``TABLE_SHIFT=3``
     - 8 ``fakeregfile_128x64``
     - rows, 6 um channels, M5 keepout
     - 0
     - 4,129, none unrouted
     - 1,174.8
     - 16.7
     - proved (5 s)
     - pass
   * - ``ar_update_engine``
     - ``OP_QUEUE_DEPTH=128``
     - 18 ``fakeregfile_128x64``, 12 ``fakeregfile_32x46``
     - rows, 6 um channels, M5 keepout
     - 0
     - 215,381, none unrouted
     - 510.2
     - 17.3
     - proved (222 s)
     - pass

The first row was run on the tree of commit 1306a10 with ``make
pnr-ar_acl_count ar_acl_count_PNR_PARAMETERS=TABLE_SHIFT=3
ar_acl_count_PNR_UTILIZATION=25
ar_acl_count_PNR_MACRO_PLACEMENT=syn/pnr/macro_rows.tcl
ar_acl_count_PNR_ROWS_HALO='6 6'``. Its DRC figure is the router's count after
its last pass. The other two rows are ``make pnr-ar_acl_count`` and ``make
pnr-ar_update_engine`` on the tree of commit 7ac6d3a, where these settings are
the defaults. Each of the two passes had first been run on the tree of commit
e5a5665 with the same settings given on the command line, and gave the same
sign-off figures.

Two questions are still open. The counters were not tried at full size (64
macros), and the lane controller still has its macros set by the macro placer.

Table memory
------------

``ar_table_mem`` does not fit the flow in one piece. Even at ``TABLE_SHIFT``
10 its parts add up to 899,751 cells after layout (see "Results"), because
the RAM wrappers build every array of 4,096 bits or less from flip-flops, and
the configuration registers and the four root tables do not scale with
``TABLE_SHIFT`` at all. The proof of the whole unit at full size had no
answer within the hour (``doc/gate.rst``).

We therefore lay it out by parts. Every module that ``ar_table_mem``
instantiates is a part, but for the configuration registers (``ar_tmem_cfg``)
and the RPF tables (``ar_tmem_rpf``), whose register groups and tables are
parts instead. A part is synthesized with itself as top, laid out from the
same config and SDC and proved against its own RTL like any unit. It gets the
parameters that ``ar_table_mem`` (or ``ar_tmem_rpf``) hands it at
``TABLE_SHIFT`` 10, the layout depth of the table memory (``PNR_TMEM_SHIFT``
in the Makefile). A module that is used with more than one set of parameters
becomes one part for each, with a name of its own, and ``UNIT_PNR_TOP`` names
the module.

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
     - 4
     - IPv4 or IPv6 root table of the destination or of the source (RPF),
       30 ``fakeram7_2048x39``, full size
   * - ``ar_tmem_bind``
     - ``ar_tmem_table``
     - ``DEPTH_LOG2`` 12, ``DATA_W`` 5
     - 1
     - VRF binding table, 16 ``fakeram_512x8``, full size
   * - ``ar_tmem_rpf_map``
     - ``ar_tmem_table``
     - ``DEPTH_LOG2`` 6, ``DATA_W`` 14
     - 1
     - RPF map from path list to port set, in flip-flops
   * - ``ar_tmem_rpf_set``
     - ``ar_tmem_table``
     - ``DEPTH_LOG2`` 4, ``DATA_W`` 256
     - 1
     - RPF port sets, 7 ``fakeram_32x46``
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
   * - ``ar_tmem_cfg_bind``
     - ``ar_tmem_cfg_regs``
     - ``ADDR_BITS`` 8, ``ENTRIES`` 256, ``ENTRY_WORDS`` 1, ``DATA_W`` 5
     - 1
     - Port bindings, full size
   * - ``ar_tmem_cfg_profile``
     - ``ar_tmem_cfg_regs``
     - ``ADDR_BITS`` 6, ``ENTRIES`` 16, ``ENTRY_WORDS`` 3, ``DATA_W`` 512
     - 1
     - Profiles, full size
   * - ``ar_tmem_cfg_root``
     - ``ar_tmem_cfg_regs``
     - ``ADDR_BITS`` 4, ``ENTRIES`` 16, ``ENTRY_WORDS`` 1, ``DATA_W`` 512
     - 1
     - ACL rule-set roots, full size
   * - ``ar_tmem_cfg_small``
     - ``ar_tmem_cfg_small``
     -
     - 1
     - Carve map, result and fast-reroute words, stash valid bits and the
       key stages that tell each group when it is read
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
     - ``NUM_SOURCES`` 51
     - 1
     - Error report

At this depth every search column has 16 rows, so one layout of
``ar_tmem_column`` stands for all eight. The RPF roots in ``ar_tmem_rpf``
(``u_rpf.u_root4``, ``u_rpf.u_root6``) have the parameters of the destination
roots (``u_root4``, ``u_root6``), so one layout of ``ar_tmem_root`` stands
for all four. The parts hold every macro of the unit: 8 x 52 in the columns,
4 x 30 in the root tables, 16 in the binding table, 40 in the rule copies and
7 in the RPF sets, 599 in all.

Some parts are as large as their pins make them, because they read or drive
every bit of their ports and none can be dropped as unread. They get a
utilization low enough for their pins. The pin counts are those of the run
under "Results".

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Part
     - Utilization
     - Pins
   * - ``ar_tmem_read``
     - 1.3 %
     - 29,439, the read data of every RAM of the lane. At 50 % the flow
       stopped at pin placement and asked for a die perimeter of 1,884 um.
   * - ``ar_tmem_scrub``
     - 1.4 %
     - 29,117, the read data of every RAM of the lane
   * - ``ar_tmem_cfg_profile``
     - 5 %
     - 26,675, of which 24,576 drive the profiles on the configuration
       interface
   * - ``ar_tmem_cfg_root``
     - 25 %
     - 10,283, of which 8,192 drive the rule-set roots on the configuration
       interface
   * - ``ar_tmem_fib``
     - 25 %
     - 7,400

What is left in ``ar_table_mem`` itself is the glue: the initialization
counter, the clear enable of each RAM, the gates that steer addresses and
read enables, and the OR of the read data of the four configuration groups
in ``ar_tmem_cfg``. The wiring of ``ar_tmem_rpf`` around its four tables is
part of it too. It is 700 cells with 17 registers around 28 part instances.
``make pnr-ar_tmem_glue`` synthesizes ``ar_table_mem`` at ``TABLE_SHIFT`` 10
with every part module kept as a black box and proves that netlist equal to
the RTL, the 28 part instances compared at their pins.

The synthesis log names each set of parameter values once, at the first
instance that has it. The four root tables, for example, appear only as
``rtl/mem/ar_tmem_rpf.sv:65`` with ``DATA_W`` 512 and ``DEPTH_LOG2`` 12, and
the netlist shows which instances share that box. These are the values of
the table above. A change of the parameters in ``ar_table_mem`` must be
carried into the Makefile by hand.

Note that the glue is proved but not laid out. Placing it would need an
abstract view of every part, which the flow does not build here. A path from
one part to another through the glue is therefore not timed by the layout.
Each part meets its own port budgets, and the whole path is timed by
``make synth`` on the whole block, as the paths between units are.

Results
-------

Every row below comes from ``make -k -j3 PNR_CORES=2 pnr`` in an empty build
folder on the tree of commit ee9a436, whose RTL and layout files are those of
this tree. It took 18 min 28 s on a machine of 8 cores shared with a
coverage run, and ``make pnr-table PNR_TABLE_RST=doc/layout.rst`` wrote the
table from its files. All 35 rows pass, with setup and hold slack of 0 or
more at both corners. The earlier runs of the same RTL gave the same figures
but for the proof and flow times.

Slack is in ps at 2,352 ps. The total negative slack of every unit is 0 at
both corners. Cells count every instance of the routed netlist but fill and
tap cells, so they include the port, repair and hold buffers that the flow
adds, and macros are given in parentheses. The proof time covers the
reference and the proof, and the flow time the flow alone, from floorplan to
sign-off, both on a loaded machine. Every row has no unrouted net and no
violation left by the router.

.. list-table::
   :header-rows: 1
   :widths: 18 17 12 7 7 7 7 5 9 15 6

   * - Unit or part
     - Depth
     - Cells (macros)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Routed nets
     - Proof
     - Flow (s)
   * - ``ar_tmem_cfg_profile``
     - ``ADDR_BITS=6`` ``ENTRIES=16`` ``ENTRY_WORDS=3`` ``DATA_W=512``
     - 132,183 (0)
     - 298.6
     - 25.6
     - 809.3
     - 17.0
     - 0
     - 133,255
     - proved, from reset rst_n (20 s)
     - 272
   * - ``ar_update_engine``
     - ``OP_QUEUE_DEPTH=128``
     - 192,760 (30)
     - 457.3
     - 21.9
     - 954.5
     - 15.5
     - 0
     - 214,716
     - proved, from reset rst_n (78 s)
     - 268
   * - ``ar_tmem_em``
     - ``COPIES=4`` ``DEPTH_LOG2=4`` ``DATA_W=199`` ``SHARED_FREE=1`` ``COPY_LSB=14``
     - 73,459 (0)
     - 567.2
     - 10.9
     - 1182.4
     - 10.7
     - 0
     - 74,296
     - proved, from reset rst_n (15 s)
     - 102
   * - ``ar_live_map``
     - ``TABLE_SHIFT=2``
     - 42,764 (0)
     - 492.8
     - 30.8
     - 966.9
     - 21.2
     - 0
     - 43,121
     - proved, from reset rst_n (12 s)
     - 106
   * - ``ar_acl_pipe``
     - full
     - 75,790 (0)
     - 76.8
     - 23.3
     - 1006.1
     - 16.3
     - 0
     - 87,332
     - proved, from reset rst_n (18 s)
     - 117
   * - ``ar_cuckoo_insert``
     - full
     - 166,635 (0)
     - 390.3
     - 21.5
     - 920.8
     - 15.5
     - 0
     - 187,169
     - proved, from reset rst_n (63 s)
     - 222
   * - ``ar_tmem_scrub``
     - ``TABLE_SHIFT=10``
     - 67,156 (0)
     - 513.6
     - 62.9
     - 930.6
     - 35.3
     - 0
     - 97,810
     - proved, from reset rst_n (45 s)
     - 156
   * - ``ar_em_stash``
     - full
     - 88,081 (0)
     - 1293.6
     - 26.5
     - 1584.2
     - 18.4
     - 0
     - 88,423
     - proved, from reset rst_n (8 s)
     - 130
   * - ``ar_key_builder``
     - full
     - 63,453 (0)
     - 1083.3
     - 12.1
     - 1354.3
     - 11.0
     - 0
     - 83,551
     - proved, from reset rst_n (15 s)
     - 118
   * - ``ar_tmem_cfg_root``
     - ``ADDR_BITS=4`` ``ENTRIES=16`` ``ENTRY_WORDS=1`` ``DATA_W=512``
     - 44,038 (0)
     - 772.1
     - 22.5
     - 1088.0
     - 17.6
     - 0
     - 45,107
     - proved, from reset rst_n (7 s)
     - 71
   * - ``ar_em_engine``
     - full
     - 60,676 (0)
     - 448.1
     - 6.0
     - 1210.1
     - 11.2
     - 0
     - 82,187
     - proved, from reset rst_n (5 s)
     - 94
   * - ``ar_tmem_quad``
     - ``DEPTH_LOG2=4``
     - 8,351 (0)
     - 722.1
     - 33.6
     - 1325.2
     - 22.9
     - 0
     - 9,295
     - proved, from reset rst_n (2 s)
     - 33
   * - ``ar_tmem_wave``
     - full
     - 43,535 (0)
     - 1149.2
     - 39.9
     - 1283.9
     - 29.9
     - 0
     - 44,208
     - proved, from reset rst_n (8 s)
     - 71
   * - ``ar_tmem_read``
     - full
     - 70,585 (0)
     - 500.9
     - 33.7
     - 1214.1
     - 19.8
     - 0
     - 101,770
     - proved, from reset rst_n (15 s)
     - 151
   * - ``ar_tmem_report``
     - ``NUM_SOURCES=51``
     - 2,684 (0)
     - 767.4
     - 49.5
     - 1359.6
     - 31.1
     - 0
     - 4,153
     - proved, from reset rst_n (2 s)
     - 28
   * - ``ar_tmem_rule``
     - ``COPIES=4`` ``DEPTH_LOG2=4`` ``DATA_W=371``
     - 29,380 (40)
     - 560.6
     - 7.2
     - 1187.2
     - 9.9
     - 0
     - 32,417
     - proved, from reset rst_n (6 s)
     - 69
   * - ``ar_tmem_fib``
     - ``TABLE_SHIFT=10``
     - 51,287 (0)
     - 742.3
     - 12.0
     - 1225.8
     - 11.4
     - 0
     - 52,033
     - proved, from reset rst_n (11 s)
     - 81
   * - ``ar_tmem_cfg_small``
     - full
     - 1,646 (0)
     - 777.0
     - 37.8
     - 1213.6
     - 25.7
     - 0
     - 1,789
     - proved, from reset rst_n (1 s)
     - 32
   * - ``ar_tmem_dispatch``
     - ``TABLE_SHIFT=10``
     - 7,196 (0)
     - 928.2
     - 25.6
     - 1180.4
     - 17.6
     - 0
     - 7,836
     - proved, from reset rst_n (3 s)
     - 39
   * - ``ar_tmem_column``
     - ``ROWS=4``
     - 35,746 (52)
     - 381.9
     - 18.1
     - 1137.3
     - 15.6
     - 0
     - 39,867
     - proved, from reset rst_n (7 s)
     - 83
   * - ``ar_lane_ctrl``
     - full
     - 20,499 (11)
     - 626.2
     - 19.3
     - 1277.6
     - 17.4
     - 0
     - 21,575
     - proved, from reset rst_n (4 s)
     - 65
   * - ``ar_tmem_root``
     - ``DEPTH_LOG2=12`` ``DATA_W=512``
     - 15,480 (30)
     - 446.7
     - 11.3
     - 1175.4
     - 11.0
     - 0
     - 18,442
     - proved, from reset rst_n (3 s)
     - 72
   * - ``ar_emq_merge``
     - full
     - 16,851 (0)
     - 785.1
     - 53.0
     - 1097.7
     - 31.5
     - 0
     - 18,456
     - proved, from reset rst_n (5 s)
     - 46
   * - ``ar_tmem_cfg_bind``
     - ``ADDR_BITS=8`` ``ENTRIES=256`` ``ENTRY_WORDS=1`` ``DATA_W=5``
     - 6,926 (0)
     - 891.4
     - 32.5
     - 1200.7
     - 21.4
     - 0
     - 6,988
     - proved, from reset rst_n (2 s)
     - 32
   * - ``ar_tmem_bind``
     - ``DEPTH_LOG2=12`` ``DATA_W=5``
     - 1,296 (16)
     - 826.1
     - 14.7
     - 1258.6
     - 16.9
     - 0
     - 1,502
     - proved, from reset rst_n (1 s)
     - 45
   * - ``ar_frr_selector``
     - full
     - 2,136 (0)
     - 397.0
     - 16.1
     - 1090.1
     - 16.6
     - 0
     - 2,576
     - proved, no reset input (1 s)
     - 28
   * - ``ar_lpm_pipe``
     - full
     - 29,827 (0)
     - 154.2
     - 10.9
     - 1048.7
     - 10.7
     - 0
     - 34,689
     - proved, from reset rst_n (5 s)
     - 53
   * - ``ar_csr``
     - full
     - 21,173 (0)
     - 882.4
     - 13.0
     - 1523.0
     - 13.1
     - 0
     - 22,680
     - proved, from reset rst_n (5 s)
     - 43
   * - ``ar_acl_count``
     - ``TABLE_SHIFT=3``
     - 3,653 (8)
     - 1174.8
     - 45.7
     - 1355.2
     - 16.7
     - 0
     - 4,129
     - proved, from reset rst_n (1 s)
     - 37
   * - ``ar_result_builder``
     - full
     - 2,679 (0)
     - 1081.7
     - 17.9
     - 1491.4
     - 16.1
     - 0
     - 2,811
     - proved, from reset rst_n (2 s)
     - 27
   * - ``ar_fib_resolver``
     - full
     - 5,289 (0)
     - 479.8
     - 8.3
     - 1198.6
     - 10.2
     - 0
     - 5,912
     - proved, from reset rst_n (3 s)
     - 29
   * - ``ar_tmem_rpf_set``
     - ``DEPTH_LOG2=4`` ``DATA_W=256``
     - 5,299 (7)
     - 692.5
     - 16.7
     - 1200.2
     - 14.9
     - 0
     - 6,508
     - proved, from reset rst_n (1 s)
     - 32
   * - ``ar_tmem_rpf_map``
     - ``DEPTH_LOG2=6`` ``DATA_W=14``
     - 6,142 (0)
     - 769.7
     - 12.7
     - 1251.3
     - 11.5
     - 0
     - 6,278
     - proved, from reset rst_n (2 s)
     - 30
   * - ``ar_rpf_check``
     - full
     - 1,947 (0)
     - 1304.0
     - 17.0
     - 1360.0
     - 14.5
     - 0
     - 2,259
     - proved, from reset rst_n (1 s)
     - 26
   * - ``ar_tmem_glue``
     - ``TABLE_SHIFT=10``
     - not laid out
     - -
     - -
     - -
     - -
     - -
     - -
     - proved, from reset rst_n (6 s)
     - -

The lowest figures are setup at WC in the ACL pipeline (76.8 ps), hold at WC
in the exact-match engine (6.0 ps), setup at BC in the profile registers
(809.3 ps) and hold at BC in the rule copies (9.9 ps). Hold at WC is lower
than hold at BC in six of the 34 rows, though never below the 5 ps that
the hold repair aims for.

The fast-reroute selector has no reset input, so its proof names none and
lets the RTL start in whatever state matches the netlist.

The laid-out parts, each counted once per instance, and the 700
synthesized cells of the glue come to 899,751 cells and 599 macros for the
table memory of one lane at ``TABLE_SHIFT`` 10.

What the layout does not cover
------------------------------

* Paths between units, and between parts of the table memory through the
  glue, are timed only by ``make synth`` on the whole block. Each unit meets
  its own port budgets of a fifth of the period.
* The glue of the table memory is proved but not laid out.
* The ACL counters are laid out at 1,024 counters in eight register-file
  macros, not at the 8,192 counters and 64 macros of the chip, and the
  liveness map at 1,024 bits (see "Unit settings").
* The table memory is laid out at ``TABLE_SHIFT`` 10 only, and never at full
  size.
