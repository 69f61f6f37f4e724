Equivalence and netlist simulation
==================================

Before layout we want two things from a netlist. It must be equal to the RTL
it came from, and it must come out of reset cleanly when nothing in it starts
from a known value. The first is proved by the equivalence checker unit by
unit, the second is shown by running a top-level test on the synthesized
netlist of the whole block in the simulator. The tools behind each step are
listed in ``tools/README.rst``.

Equivalence
-----------

``make equiv-units`` synthesizes each unit of ``EQUIV_UNITS`` on its own,
as its own top and at full size, with the libraries, SDC and settings of
``make synth``. Each netlist is then proved equal to the RTL of that unit. The
proof compares outputs, not register names, so synthesis may merge, copy or
recode registers. The RAM macros are compared at their pins, which means the
proof covers the RAM wrappers' tiling and the logic around the macros but not
the macros themselves. An unknown value in the RTL is not taken as a
don't-care. A unit passes only when the checker says the two are equivalent.
A counterexample, a refused input and a run that ends without an answer (for
example at its time budget, ``EQ_BUDGET_S``, one hour by default) all fail.

The same check is a make function, ``equivalence_check`` in ``tools/gate.mk``,
so layout can prove its routed netlists with it. Its arguments are described
where it is defined. A routed netlist is checked like a synthesized one, with
the tap, fill and decap cells named in the last argument, because they carry
no logic. The checker's hints come from the synthesis run that fed layout.
They only guide the search, so a stale hint costs time but cannot make a wrong
netlist pass. The checker refuses a netlist whose ports differ from the RTL,
and layout takes off the input bits that no cell reads. The function therefore
checks a copy of the netlist in which ``dv/gate/restore_ports.py`` has put
every missing input bit back, unconnected and at the RTL's width. An RTL that
reads such a bit still fails the proof.

A unit with an ``rst_n`` input is proved from a reset, with ``rst_n`` held low
in both designs for the first cycle (``EQ_RESET_CYCLES``). Without it the
checker may start the netlist in states that the RTL never reaches after a
reset, and on the configuration registers of table memory it ended without
relating the registers of the two designs.

Each run writes ``build/equiv/<unit>.result`` with one line: PASS or FAIL,
the unit, the exit code of the checker, the seconds taken and the reset it
named (``rst_n``, or ``none`` for a unit without that input). The logs are in
``build/equiv/<unit>/synth`` and ``build/equiv/<unit>/check``.

Netlist simulation
------------------

``make gate-sim`` synthesizes the whole of ``ar_top`` flat at the top tests'
reduced size (``GATE_TABLE_SHIFT``, 4 by default, as in ``dv/top/tb.f``) and
runs ``top_smoke`` on it in the simulator. The netlist is built at the same
synthesis effort as ``make synth``. The top-level testbench, ``dv/top/tb_top.sv``, is used
as it is, with the netlist in place of the RTL. The testbench sets
``TABLE_SHIFT`` on ``ar_top``, so the parameter is written back into the
netlist's module header, where it has no effect, and the reset check stops the
run at time 0 when the two sizes differ. The netlist runs on the PDK's cell
models with their timing paths and checks off, and the RAM macros on their
behavioural models in ``rtl/mem``. The run is four-state and nothing is
randomized at start, so every flip-flop and every RAM word starts as x. Fault
injection is left out (``AR_GATE_NETLIST``) because the netlist has no RAM
wrappers to reach.

The reset check, ``dv/gate/ar_gate_reset_check.sv``, is bound into the
netlist's ``ar_top`` and watches the control outputs for 256 cycles after the
units leave the first reset, which is one cycle after ``rst_n`` rises at the
port:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Output
     - Role
   * - ``key_ready``, ``res_valid``
     - key and result handshakes of both lanes
   * - ``upd_tready``, ``live_ready``
     - update and liveness handshakes
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``
     - AXI4-Lite write handshakes
   * - ``s_axil_arready``, ``s_axil_rvalid``
     - AXI4-Lite read handshakes
   * - ``irq``
     - interrupt

An x on any of them is an assertion failure. The check prints one line when
the window is over, and ``gate-sim`` fails without that line, so a test that
ends early cannot pass it. The testbench's own check on the same outputs and
on presented results also stays on for the whole test.

Results
-------

Netlist simulation
~~~~~~~~~~~~~~~~~~

From ``make gate-sim`` on commit f23ce21, whose RTL is that of this tree, on
the whole top at ``TABLE_SHIFT`` 4 and at the effort of ``make synth``. The
simulation runs on one thread. The machine was shared with layout and
simulation runs at the time.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Result
   * - Netlist
     - 1,814,739 cells, 355,349 of them registers and 2,218 of them macros.
       The layout estimate meets the clock with 72 ps to spare.
   * - Run time
     - 10 min 7 s in all, of which 311 s of simulation, with a peak of
       6.3 GiB
   * - Reset from x
     - passed: control outputs known for 256 cycles after reset
   * - ``top_smoke``
     - passed (simulator seed 1): 2,933 results checked against the model
       over 18,837 cycles

The macros at this size are 248 fakeram7_2048x39, 64 fakeram7_256x256, 706
fakeram_256x64, 1,040 fakeram_32x46, 100 fakeram_512x8, 32
fakeregfile_128x64 and 28 fakeregfile_32x46.

Synthesis replaces register bits that never change by constants at this size
(1,917 of them in the netlist of commit 1306a10, such as
``g_lane[0].u_acl.compare_stage[135]``), including bits that no reset sets,
which it takes to power up at their constant value. These bits therefore do
not start from x in the simulation.

Equivalence
~~~~~~~~~~~

Each unit, from ``make JOBS=1 equiv-units`` on the RTL of commit 77ec8a0, on
the shared machine under heavy load. Cells and registers are those of the
unit's own synthesis at full size, and the check time covers the reference
and the proof. Several of these units have changed since, among them
``ar_frr_selector``, ``ar_live_map``, ``ar_table_mem`` and
``ar_cuckoo_insert``, and the proofs have not been repeated on this tree.

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 12 12 28

   * - Unit
     - Cells
     - Registers
     - Synthesis (s)
     - Check (s)
     - Result
   * - ``ar_result_builder``
     - 2,434
     - 879
     - 7
     - 16
     - equivalent
   * - ``ar_fib_resolver``
     - 4,455
     - 1,393
     - 10
     - 26
     - equivalent
   * - ``ar_csr``
     - 18,128
     - 4,593
     - 13
     - 28
     - equivalent
   * - ``ar_acl_count``
     - 3,410
     - 387
     - 4
     - 13
     - equivalent, 64 macros at their pins
   * - ``ar_lane_ctrl``
     - 18,080
     - 5,016
     - 17
     - 33
     - equivalent
   * - ``ar_frr_selector``
     - 2,100
     - 210
     - 4
     - 11
     - equivalent
   * - ``ar_key_builder``
     - 36,722
     - 3,960
     - 64
     - 299
     - equivalent
   * - ``ar_em_stash``
     - 61,958
     - 20,416
     - 14
     - 43
     - equivalent
   * - ``ar_em_engine``
     - 35,457
     - 2,601
     - 28
     - 40
     - equivalent
   * - ``ar_acl_pipe``
     - 56,879
     - 14,450
     - 69
     - 134
     - equivalent
   * - ``ar_tmem_quad``
     - 6,824
     - 1,032
     - 5
     - 15
     - equivalent
   * - ``ar_tmem_scrub``
     - 26,569
     - 1,229
     - 32
     - 285
     - equivalent
   * - ``ar_update_engine``
     - 125,554
     - 19,929
     - 171
     - 322
     - equivalent
   * - ``ar_cuckoo_insert``
     - 108,829
     - 15,092
     - 156
     - 312
     - equivalent
   * - ``ar_lpm_pipe``
     - 22,171
     - 7,220
     - 12
     - 24
     - equivalent
   * - ``ar_live_map``
     - 100,910
     - 7,280
     - 168
     - 3,087
     - equivalent, on the second run
   * - ``ar_table_mem``
     - 505,648
     - 100,408
     - 696
     - 3,227
     - no answer within the hour

``ar_update_engine`` contains the insert engine, which is also proved on its
own. The check of ``ar_table_mem`` ended at its time budget without relating
the registers of the two designs. It ran before the check named the reset,
and the whole unit has not been checked since. The layout proves the table
memory by parts instead, each part on its own and the glue around them with
every part as a black box (``doc/layout.rst``).

The first proof of ``ar_live_map`` was stopped after 26 minutes, when the
machine ran out of memory. Run alone with
``make JOBS=1 equiv-units EQUIV_UNITS=ar_live_map EQ_BUDGET_S=3300``, it was
proved equal after 51 minutes, close to that budget, so its budget must stay
at an hour or more.

``make pnr`` proves every routed netlist with the same function, with the
stages of the unit's own layout synthesis as hints. Those results are in
``doc/layout.rst``. ``make equiv-netlist EQUIV_TOP=<unit>
EQUIV_NETLIST=<netlist>`` checks one netlist by hand.

Not run
-------

- ``make equiv-units`` on this tree. The unit figures above are from the RTL
  of commit 77ec8a0.
- ``make equiv-gate``, the proof of the ``gate-sim`` netlist as a whole. At
  1.6 million cells it is far past what the checker takes in one piece. It
  holds ``rst_n`` low for two cycles, because the units of ``ar_top`` are
  reset one cycle after the port.
- Other top-level tests and seeds on the netlist. ``gate-sim`` runs
  ``top_smoke`` with its first seed only.
