Layout
======

The whole block is 1.67 million cells with 4,500 RAM macros, so we lay it
out unit by unit. Each unit is synthesized
on its own, with itself as top, and then placed and routed by the stock flow
from the same config and the same SDC. A unit passes when every net is
routed, the router finds no design-rule violation, and neither setup slack at
the slow corner nor hold slack at the fast corner is negative at 2,352 ps
(425 MHz). The routed netlist is then proved equal to the unit's RTL.

``make pnr`` runs every unit of ``PNR_UNITS`` one after the other and fails
when a unit misses any of these checks. ``make pnr-UNIT`` runs one
unit, for example ``make pnr-ar_csr``. Everything lands in
``build/pnr/UNIT``. Which tool runs each step is listed in
``tools/README.rst``.

Flow
----

For each unit the target takes these steps:

#. Synthesis of the unit as top, at the slow corner (RVT, SS), with the same
   don't-use list as ``make synth`` and the unit's own parameters, if it has
   any. The RAM macros stay black boxes.
#. The stock flow from floorplan to the finished layout, with the
   synthesized netlist as ``SYNTH_NETLIST_FILES``. The netlist and the SDC
   are copied in as the flow's synthesis results, so the flow's own
   synthesis step is skipped.
#. ``syn/pnr/signoff.tcl`` runs after the flow's final report, on the
   routed design with its extracted parasitics, and writes one figure per
   line to ``reports/asap7/UNIT/base/signoff.txt``.
#. ``syn/pnr/check_signoff.py`` reads that file and fails the unit on a
   missing file, a missing figure, a line it cannot parse, or a figure out
   of bounds. It writes ``build/pnr/UNIT/signoff.summary``.
#. The equivalence check of the routed netlist against the unit's RTL, by
   the make function ``equivalence_check`` (see ``doc/gate.rst``). Its verdict
   is written to ``build/pnr/UNIT/equivalence/result``.

The sign-off figures are taken as follows.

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
   * - ``CORE_UTILIZATION``
     - 50 %, and less for the units below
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

Two units get a larger core than the default, because their pins need the
die edge, and the lane controller gets its pins two tracks apart.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Unit
     - Setting
     - Why
   * - ``ar_em_engine``
     - 18 %
     - It reads the whole stash (20,288 bits) and has 21,602 pins
   * - ``ar_key_builder``
     - 22 %
     - It reads the profile table (24,576 bits) and has 20,716 pins
   * - ``ar_lane_ctrl``
     - pins two tracks apart
     - Its last run, see the results

A unit's parameters can be set by ``UNIT_PNR_PARAMETERS`` (for example
``ar_acl_count_PNR_PARAMETERS = TABLE_SHIFT=4``). None of the units that we
run needs one.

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
   * - Virtual clock ``clk_port``
     - 2,352 ps, aligned with the arrival of ``clk`` at the registers
   * - Inputs, ``rst_n`` included
     - 470 ps maximum delay (a fifth of the period), 20 ps minimum, on
       ``clk_port``
   * - Outputs
     - 470 ps maximum delay, 20 ps minimum, on ``clk_port``

Unlike ``syn/ar_top.sdc``, the reset is timed too, because the layout
buffers it like any other input.

A port of a unit faces a register of the neighbouring unit, not the clock
pin of the chip, so the port delays count from the clock as it arrives at
the registers. We give them on the virtual clock ``clk_port``, and the flow
keeps its source latency equal to the arrival of ``clk`` at the registers
at every step after the floorplan, with separate early and late values. The
neighbour is taken to have a tree like this one. In a first run the delays
were given on ``clk`` itself, and the LPM pipeline then missed hold by 58 ps
at the fast corner. A 20 ps input met a clock that reached the registers
149 ps late (at the slow corner), and 2,521 endpoints needed delay cells, more
than the hold repair may insert.

Unused inputs
-------------

The units are connected by interfaces that carry whole tables of settings.
The configuration interface alone has 34,111 bits (the profile table and the
ACL rule-set roots among them), and a unit reads a few fields of it. The
result builder has 35,031 input bits, of which it reads 134. A pin for
every bit would make the die edge, not the logic, set the die size.

``syn/pnr/unused_inputs.tcl`` therefore removes every input bit that no cell
reads before the floorplan is made, and lists the removed bits in
``reports/asap7/UNIT/base/unused_inputs.txt``. The flow warns once for each
such bit that its input delay is gone. The routed netlist lacks these ports,
and the equivalence checker compares ports by name, so
``syn/pnr/restore_ports.py`` gives the routed netlist the port declarations
of the synthesized one before the check. Only declarations are added, and
the added inputs stay unconnected, so an input that the RTL does read would
still make the check fail.

Results
-------

The figures below come from ``make pnr`` on this tree. Cells count every
instance of the routed netlist, so they include the port buffers, repair
buffers and hold delay cells that the flow adds to the synthesized netlist.
Slack is in ps, and a total negative slack of 0 means that no endpoint
fails. The run time is that of the flow alone, on 4 cores of the shared
machine.

Seven of the nine units pass, and each of their routed netlists is proved
equal to its RTL. ``make pnr`` fails on this tree because of the other two
(see below). Run on the seven alone, with ``PNR_UNITS`` set to them, it
passes.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Unit
     - Synthesized cells
     - Outcome
   * - ``ar_frr_selector``
     - 2,158
     - passes
   * - ``ar_result_builder``
     - 2,434
     - passes
   * - ``ar_acl_count``
     - 3,408
     - fails, router violations at the macro pins
   * - ``ar_fib_resolver``
     - 4,468
     - passes
   * - ``ar_csr``
     - 17,918
     - passes
   * - ``ar_lane_ctrl``
     - 18,654
     - fails, router violations at the macro pins
   * - ``ar_lpm_pipe``
     - 21,475
     - passes
   * - ``ar_em_engine``
     - 35,505
     - passes
   * - ``ar_key_builder``
     - 36,735
     - passes

``ar_frr_selector``
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells (macros)
     - 2,834 (0)
   * - Cell area (um2)
     - 338.2
   * - Utilization
     - 59.6 %
   * - Die (um)
     - 27.94 x 27.94
   * - Setup WNS / TNS, WC (ps)
     - 198.2 / 0
   * - Setup WNS / TNS, BC (ps)
     - 1054.3 / 0
   * - Hold WNS / TNS, BC (ps)
     - 39.6 / 0
   * - Hold WNS / TNS, WC (ps)
     - 29.6 / 0
   * - DRC violations
     - 0
   * - Routed / unrouted nets
     - 3,286 / 0
   * - Run time of the flow
     - 1 min 20 s
   * - Equivalence with the RTL
     - proved (5 s)
   * - Make target
     - ``make pnr-ar_frr_selector``

``ar_result_builder``
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells (macros)
     - 2,757 (0)
   * - Cell area (um2)
     - 397.0
   * - Utilization
     - 54.9 %
   * - Die (um)
     - 31.12 x 31.12
   * - Setup WNS / TNS, WC (ps)
     - 1035.2 / 0
   * - Setup WNS / TNS, BC (ps)
     - 1442 / 0
   * - Hold WNS / TNS, BC (ps)
     - 21.7 / 0
   * - Hold WNS / TNS, WC (ps)
     - 33.6 / 0
   * - DRC violations
     - 0
   * - Routed / unrouted nets
     - 2,889 / 0
   * - Run time of the flow
     - 1 min 8 s
   * - Equivalence with the RTL
     - proved (7 s)
   * - Make target
     - ``make pnr-ar_result_builder``

``ar_fib_resolver``
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells (macros)
     - 6,107 (0)
   * - Cell area (um2)
     - 828.6
   * - Utilization
     - 60 %
   * - Die (um)
     - 41.37 x 41.37
   * - Setup WNS / TNS, WC (ps)
     - 399.2 / 0
   * - Setup WNS / TNS, BC (ps)
     - 1106.2 / 0
   * - Hold WNS / TNS, BC (ps)
     - 11 / 0
   * - Hold WNS / TNS, WC (ps)
     - 26.3 / 0
   * - DRC violations
     - 0
   * - Routed / unrouted nets
     - 6,737 / 0
   * - Run time of the flow
     - 1 min 17 s
   * - Equivalence with the RTL
     - proved (11 s)
   * - Make target
     - ``make pnr-ar_fib_resolver``

``ar_csr``
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells (macros)
     - 21,524 (0)
   * - Cell area (um2)
     - 2,895.7
   * - Utilization
     - 56.8 %
   * - Die (um)
     - 75.62 x 75.62
   * - Setup WNS / TNS, WC (ps)
     - 720.9 / 0
   * - Setup WNS / TNS, BC (ps)
     - 1261.3 / 0
   * - Hold WNS / TNS, BC (ps)
     - 12.9 / 0
   * - Hold WNS / TNS, WC (ps)
     - 22.9 / 0
   * - DRC violations
     - 0
   * - Routed / unrouted nets
     - 22,961 / 0
   * - Run time of the flow
     - 2 min 16 s
   * - Equivalence with the RTL
     - proved (35 s)
   * - Make target
     - ``make pnr-ar_csr``

``ar_lpm_pipe``
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells (macros)
     - 34,918 (0)
   * - Cell area (um2)
     - 4,549.2
   * - Utilization
     - 66.1 %
   * - Die (um)
     - 87.05 x 87.05
   * - Setup WNS / TNS, WC (ps)
     - 367.7 / 0
   * - Setup WNS / TNS, BC (ps)
     - 1059.5 / 0
   * - Hold WNS / TNS, BC (ps)
     - 12.2 / 0
   * - Hold WNS / TNS, WC (ps)
     - 34.2 / 0
   * - DRC violations
     - 0
   * - Routed / unrouted nets
     - 39,792 / 0
   * - Run time of the flow
     - 3 min 4 s
   * - Equivalence with the RTL
     - proved (60 s)
   * - Make target
     - ``make pnr-ar_lpm_pipe``

``ar_em_engine``
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells (macros)
     - 66,466 (0)
   * - Cell area (um2)
     - 7,162.4
   * - Utilization
     - 26.6 %
   * - Die (um)
     - 168.22 x 168.22
   * - Setup WNS / TNS, WC (ps)
     - 376.3 / 0
   * - Setup WNS / TNS, BC (ps)
     - 1085.4 / 0
   * - Hold WNS / TNS, BC (ps)
     - 19.2 / 0
   * - Hold WNS / TNS, WC (ps)
     - 45.1 / 0
   * - DRC violations
     - 0
   * - Routed / unrouted nets
     - 87,977 / 0
   * - Run time of the flow
     - 17 min 16 s
   * - Equivalence with the RTL
     - proved (59 s)
   * - Make target
     - ``make pnr-ar_em_engine``

``ar_key_builder``
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells (macros)
     - 66,606 (0)
   * - Cell area (um2)
     - 7,707.4
   * - Utilization
     - 31.5 %
   * - Die (um)
     - 160.74 x 160.74
   * - Setup WNS / TNS, WC (ps)
     - 1034.6 / 0
   * - Setup WNS / TNS, BC (ps)
     - 1222.9 / 0
   * - Hold WNS / TNS, BC (ps)
     - 13.6 / 0
   * - Hold WNS / TNS, WC (ps)
     - 26.8 / 0
   * - DRC violations
     - 0
   * - Routed / unrouted nets
     - 86,464 / 0
   * - Run time of the flow
     - 8 min 9 s
   * - Equivalence with the RTL
     - proved (41 s)
   * - Make target
     - ``make pnr-ar_key_builder``

Units that fail
~~~~~~~~~~~~~~~

Two units contain the PDK's register-file macros: ``ar_acl_count`` holds its
hit counters in 64 ``fakeregfile_128x64``, and ``ar_lane_ctrl`` has three
``fakeregfile_128x64`` and eight ``fakeregfile_32x46``. In both, the detailed
router leaves violations along the macro edges. The signal pins of these
macros are 24 nm squares on M4 at the edge, beside the macros' own M4 supply
stripes, and most violations are spacing and end-of-line faults on M4
between a signal wire and such a stripe. Extraction then refuses the shorts
among them (``RCX-0577``), so the flow stops before the final timing and
these units have no sign-off figures.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Unit
     - Run
     - Violations left
   * - ``ar_acl_count``
     - 50 %, port delays on ``clk``
     - 5,856
   * - ``ar_acl_count``
     - 30 %
     - 9,115
   * - ``ar_acl_count``
     - 50 % (the committed setting)
     - 8,425, and the router stops on unrouted nets
   * - ``ar_lane_ctrl``
     - 50 %, pins on every track, port delays on ``clk``
     - 346
   * - ``ar_lane_ctrl``
     - 35 %, pins on every track
     - 741
   * - ``ar_lane_ctrl``
     - 50 %, pins two tracks apart (the committed setting)
     - 388

A larger core did not help, so the pin access of these macros has to be
solved first, for example with views whose pins reach past the supply
stripes or with a macro placement that leaves a wiring channel at each pin
edge.

Units not run
~~~~~~~~~~~~~

A unit of more than 40,000 cells is laid out only at a reduced table size.
These units cannot be brought under that figure by a parameter, so they are
not run.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Reason
   * - ``ar_acl_pipe``
     - 57,705 cells at full size (``make synth-units``), and it has no size
       parameter
   * - ``ar_em_stash``
     - 61,912 cells, no size parameter
   * - ``ar_live_map``
     - 105,513 cells, no size parameter
   * - ``ar_update_engine``
     - 118,904 cells at ``TABLE_SHIFT=10``, the smallest size, because most
       of the engine does not scale with the tables
   * - ``ar_table_mem``
     - 565,737 cells at ``TABLE_SHIFT=10``, more than at full size, because
       arrays of up to 4,096 bits become flip-flops and the profile table
       and the wave buffer do not scale

The insert engine, the quad-read unit and the scrubber are parts of the
update engine and the table memory, and are not taken alone.
