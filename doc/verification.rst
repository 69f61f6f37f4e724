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
has been read. The model never sees node images.

Every top-level test checks, for every result, all fields against the model
at the result's epoch, that epochs never decrease in a lane, that no result is
lost, duplicated or reordered, that the latency follows the specification's
release rule, and that ``key_ready`` is high exactly when fewer than 128 keys
are outstanding. Completion records are read and checked in order. A cycle
watchdog fails a test that stops making progress, and a test passes only after
a stated minimum of results has been checked.

Tests run in the simulator with the DUT's registers started from random
values and every bound checker on (``make test``), and in Verilator, which
also measures coverage (``make test-verilator``).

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
       mode, bursts and backpressure, batches and commits during traffic
   * - ``top_reset``
     - Reset in mid-traffic, in the middle of a batch and in the middle of a
       commit, then a register read in the first cycle after reset and a key,
       an update beat and a liveness event in the first cycle the ports open
   * - ``top_upd_commit16``
     - A commit of 16 in-place writes to one RAM under traffic
   * - ``top_upd_adjacent``
     - Two and three adjacent commits on a sparse key stream (review finding
       R1)
   * - ``top_upd_b2b``
     - Back-to-back one-write commits under a burst (R1)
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
   * - ``capacity``
     - Full size: 128K random IPv4 prefixes in one VRF, then 32K IPv6, every
       interval checked (R4, outside CI, ``make capacity``)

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
       errors injected on the stored word
   * - ``secded``, ``ram_map``
     - The SECDED codec at every width in use, and the RAM wrappers' macro
       tiling against the behavioural array
   * - ``lpm``
     - Key builder and LPM pipeline against a brute-force longest match and a
       bit-serial CRC, with hand-built trees that skip columns or run past
       column 8
   * - ``fib``, ``fib_merge``
     - FIB walk outcomes, errors on every table, precedence lists and every
       default mode against a C++ model
   * - ``update``, ``update_full``
     - Every message type and error code, stable sorting of commits, full
       queues and completion FIFO, reset in mid-batch and mid-commit
   * - ``csr``
     - Every register, W1C, snapshots, the completion FIFO read path, reset

Cover points
------------

Each point below is driven by the named test on purpose. The coverage target,
which will count them from Verilator's coverage data, is not built yet, so
today nothing counts them.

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
     - ``table_mem``, ``fib``

Not covered yet
---------------

The exact-match engine, the cuckoo insert engine, the ACL pipeline, the
fast-reroute selector and the scrubber are not built, so their tests (review
findings R2, R3, R5, R9, R10 and the second-review cases S1, S2, S4 and S5)
wait for them. At the top level no test injects a table error yet, and the
carve map and the indirect read are exercised only in the unit tests.
