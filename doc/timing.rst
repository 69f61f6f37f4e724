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
out a little longer than in the flat build. Both builds take about two minutes on eight
cores.

Results
-------

The whole design, from ``make synth``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 841,562, of which 4,004 are macros
   * - Registers
     - 202,444
   * - Area
     - 9,619,823 um2, of which the macros take 9,493,276 um2 and the
       standard cells 126,547 um2
   * - Macros
     - 2,544 fakeram7_2048x39, 1,376 fakeram_256x64, 32 fakeram_512x8,
       24 fakeregfile_128x64, 28 fakeregfile_32x46
   * - Setup slack
     - +134 ps by the layout estimate, so the clock is met
   * - Latest path
     - search column 2 of lane 1, from the segment select of the LPM read
       port to the next column address

Each unit, from ``make synth-units``. The slack is that of the worst path
ending in the unit. Cells include the unit's macros.

.. list-table::
   :header-rows: 1
   :widths: 26 11 10 10 43

   * - Instance
     - Cells
     - Registers
     - Slack (ps)
     - Worst path (start to end)
   * - ``g_lane[0].u_lane_ctrl``
     - 17,969
     - 5,016
     - +194
     - ``stamp_now`` to the context FIFO write
   * - ``g_lane[0].u_key_builder``
     - 6,316
     - 1,635
     - +980
     - VRF binding read data to ``stage3``
   * - ``g_lane[0].u_lpm``
     - 21,647
     - 7,220
     - +244
     - column 5 segment select to ``addr_stage[5]``
   * - ``g_lane[0].u_result_builder``
     - 1,380
     - 650
     - +1,753
     - ``carry_q`` to ``round_count_q``
   * - ``g_lane[0].u_fib``
     - 2,031
     - 894
     - +692
     - adjacency read data to ``res``
   * - ``g_lane[0].u_table_mem``
     - 388,169
     - 82,806
     - +109
     - ``head_q`` to the fill count of a column bank's pending operation
   * - ``g_lane[1].u_lane_ctrl``
     - 18,194
     - 5,016
     - +567
     - ``stamp_now`` to the context FIFO count
   * - ``g_lane[1].u_key_builder``
     - 6,464
     - 1,635
     - +960
     - ``stage3`` to ``keys_q``
   * - ``g_lane[1].u_lpm``
     - 21,670
     - 7,220
     - +278
     - column 2 segment select to ``addr_stage[2]``
   * - ``g_lane[1].u_result_builder``
     - 1,380
     - 650
     - +1,743
     - ``carry_q`` to ``round_count_q``
   * - ``g_lane[1].u_fib``
     - 2,029
     - 894
     - +703
     - adjacency read data to ``res``
   * - ``g_lane[1].u_table_mem``
     - 388,169
     - 82,806
     - +109
     - ``head_q`` to the fill count of a column bank's pending operation
   * - ``u_update``
     - 18,085
     - 4,582
     - +30
     - ``u_parser.skid_rd_ptr`` to ``u_parser.d_part_ok``
   * - ``u_csr``
     - 7,179
     - 1,848
     - +158
     - ``u_update`` error flag to ``upd_err_count``
   * - ``u_live``
     - 3
     - 1
     - +2,047
     - ``init_active_q`` to ``ready_q``

Taken as a whole, this build meets the clock by 115 ps by the layout estimate.
Note that the liveness map shrinks to three cells, because nothing reads the
bitmap until the fast-reroute selector is built.

Synthesis trades spare time for area once the clock is met, so a unit slack
close to zero does not mean that the logic is deep. In one of our builds, with
the repairs below in place, it traded the update parser down to -20 ps and the
fill split in table memory (``split_q`` to the pending fill counts) down to
-46 ps, although neither had changed and both had more than 120 ps before. We
shortened the fill split in the RTL (see below). The update parser path is
still the one with the least margin.

Search column
-------------

A search column spends three cycles per key: the RAM takes the address, the
wrapper registers the macro output, and the third cycle corrects the word,
compares the key with the node's bounds and forms the next address. That third
cycle is the column's worst path, and in the flat build it is the latest path
of the whole design (+134 ps by the layout estimate). In ``make synth-units``
it reaches 2,076 ps against 2,321 ps required for lane 0, column 5. The time
is spent as follows.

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

These are the paths that ``make synth-units`` reported late before this
round. Each was fixed in the RTL, and the clock stays at 425 MHz. The latency,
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

None of these repairs is visible at the ports or registers. For example, an
event still shows in the snapshot of a ``CTRL`` write exactly as before, and
a wave write still lands in cycle t_k + S. The unit test of the register block
runs a second copy of the block with a 3-bit low half, so that the carry is
taken over a thousand times, and the bound checker compares every snapshot
with a plain 48-bit count.

Not run
-------

- Layout, so there is no post-route timing, no hold check (synthesis does not
  time hold) and no fast corner.
- Equivalence of the netlist with the RTL, and simulation of the netlist.
- The exact-match engine, the cuckoo insert engine, the ACL pipeline, the
  fast-reroute selector and the scrubber are not built, so they are absent
  from every figure here.
- Reduced table depths, which are not needed now that the macros are mapped.
