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
     - 845,449, of which 4,004 are macros
   * - Registers
     - 200,088
   * - Area
     - 9,619,891 um2, of which the macros take 9,493,276 um2 and the
       standard cells 126,615 um2
   * - Macros
     - 2,544 fakeram7_2048x39, 1,376 fakeram_256x64, 32 fakeram_512x8,
       24 fakeregfile_128x64, 28 fakeregfile_32x46
   * - Setup slack
     - +126 ps by the layout estimate, so the clock is met
   * - Latest path
     - search column 4 of lane 1, from the bank select of the LPM read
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
     - 17,864
     - 5,016
     - +85
     - ``stamp_now`` to the context FIFO write
   * - ``g_lane[0].u_key_builder``
     - 6,289
     - 1,635
     - +954
     - VRF binding read data to ``stage3``
   * - ``g_lane[0].u_lpm``
     - 21,119
     - 7,220
     - -82
     - ``u_key_builder.keys_q`` (LPM key) to ``addr_stage[0]``
   * - ``g_lane[0].u_result_builder``
     - 1,381
     - 650
     - +1,755
     - ``carry_q`` to ``round_count_q``
   * - ``g_lane[0].u_fib``
     - 2,026
     - 894
     - +919
     - adjacency read data to ``res``
   * - ``g_lane[0].u_table_mem``
     - 400,084
     - 81,647
     - -214
     - ``u_wave.deliver_ptr_q`` to ``u_cfg.profile_q``
   * - ``g_lane[1].u_lane_ctrl``
     - 18,044
     - 5,016
     - +73
     - ``stamp_now`` to the context FIFO write
   * - ``g_lane[1].u_key_builder``
     - 6,339
     - 1,635
     - +907
     - VRF binding read data to ``stage3``
   * - ``g_lane[1].u_lpm``
     - 21,252
     - 7,220
     - -84
     - column 1 bank select to ``pending[1]``
   * - ``g_lane[1].u_result_builder``
     - 1,376
     - 650
     - +1,776
     - ``carry_q`` to ``dec``
   * - ``g_lane[1].u_fib``
     - 2,025
     - 894
     - +795
     - adjacency read data to ``res``
   * - ``g_lane[1].u_table_mem``
     - 400,084
     - 81,647
     - -214
     - ``u_wave.deliver_ptr_q`` to ``u_cfg.profile_q``
   * - ``u_update``
     - 17,696
     - 4,582
     - +57
     - ``u_parser.in_commit_q`` to ``u_completion.records``
   * - ``u_csr``
     - 6,559
     - 1,826
     - -99
     - lane 1 ``u_lane_ctrl.slot_kind_q`` to ``counter``
   * - ``u_live``
     - 3
     - 1
     - +2,141
     - ``init_active_q`` to ``ready_q``

Taken as a whole, this build misses the clock by 38 ps by the layout
estimate, on the statistics counters. They meet in the flat build, where
synthesis can move logic across the border between the lane controller and
the register block. Note that the liveness map shrinks to three cells,
because nothing reads the bitmap until the fast-reroute selector is built.

Search column
-------------

A search column spends three cycles per key: the RAM takes the address, the
wrapper registers the macro output, and the third cycle corrects the word,
compares the key with the node's bounds and forms the next address. That third
cycle is the column's worst path, and in the flat build it is the latest path
of the whole design (+126 ps by the layout estimate). In ``make synth-units``
it reaches 2,397 ps against 2,318 ps required, so it is 79 ps late for lane
0, column 1. The time is spent as follows.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Cells
     - ps
   * - ``u_lpm_port.bank_q`` and its select tree to 256 loads
     - 3
     - 617
   * - Bank mux, four banks of 576 bits
     - 2
     - 111
   * - SECDED syndrome over a 72-bit segment
     - 6
     - 484
   * - Correction of the data bit and the owner gate
     - 6
     - 265
   * - Bound compares and the ones count of their results
     - 18
     - 752
   * - Last index bit and ``base | index`` into ``addr_stage[1]``
     - 5
     - 168

In lane 0, every path from the LPM pipeline into table memory has at least
903 ps to spare, and that includes the column addresses into the macros.

Paths that miss
---------------

These are the paths that ``make synth-units`` reports late. The fixes belong
in the RTL, and the clock stays at 425 MHz.

.. list-table::
   :header-rows: 1
   :widths: 12 17 15 7 25 24

   * - Unit
     - Start
     - End
     - Slack (ps)
     - Logic on the path
     - Suggested fix
   * - ``ar_table_mem``
     - ``u_wave.deliver_ptr_q``
     - ``u_cfg.profile_q`` (any bit of profile 15)
     - -214
     - 16:1 read of ``due_q``, compare with ``now_q``, ``fire``, target
       decode, ``free`` and ``go`` of the profile's pending operation, write
       enable buffered to 256 loads
     - Register the delivery in ``ar_tmem_wave``. Compute next cycle's
       ``fire`` from ``due_q == now_q + 1`` and drive ``deliver``,
       ``deliver_addr`` and ``deliver_code`` from flip-flops, so that
       ``wave_en``, ``free`` and every write enable start at a register.
       Stage-0 writes, which land in their issue cycle, then need the wave
       slot a cycle ahead from the lane controller.
   * - ``ar_csr``
     - ``g_lane[1].u_lane_ctrl.slot_kind_q``
     - ``counter[383]``
     - -99
     - the event crosses into the register block and runs up a 48-bit
       increment that synthesis built as a chain of about 45 OR gates
     - Register ``count_events`` inside ``ar_csr`` and delay ``clear_go``
       and ``snapshot_go`` by the same cycle. If that is not enough, split
       each counter into 24-bit halves with a registered carry.
   * - ``ar_lpm_pipe``
     - ``u_key_builder.keys_q`` (LPM key bit 1)
     - ``addr_stage[0]`` (root walk address)
     - -82
     - the key bit fans out to 21 loads, then the root bound
       compares run as a chain of about 50 cells, then the ones count, the
       family choice and ``base | index``
     - Register the bound results (``v4_at_or_below``, ``v6_at_or_below``)
       and form the index and address a cycle later. This moves the column
       stages in ``ar_pkg`` by one cycle, which the latency budget must
       absorb. A copy of ``lpm_key`` per root family in the key builder
       removes the fan-out but not the chain.
   * - ``ar_lpm_pipe`` with ``ar_tmem_port``
     - ``g_col_port[0].u_lpm_port.g_banked.bank_q``
     - ``addr_stage[1]``, ``pending[1]``
     - -79, -84
     - the column's third cycle, as in the table above
     - Keep the bank of the read as a one-hot register with one copy per
       72-bit segment, which takes about 400 ps of select tree off the path.
       Moving the bank mux in front of the wrapper's read register would take
       off the mux as well.

Not run
-------

- Layout, so there is no post-route timing, no hold check (synthesis does not
  time hold) and no fast corner.
- Equivalence of the netlist with the RTL, and simulation of the netlist.
- The exact-match engine, the cuckoo insert engine, the ACL pipeline, the
  fast-reroute selector and the scrubber are not built, so they are absent
  from every figure here.
- Reduced table depths, which are not needed now that the macros are mapped.
