# Araucaria-FIB

Araucaria-FIB is a two-lane route lookup block for a 4 x 100 GbE line card.
Each lane takes one key per cycle at 425 MHz and answers it with a
longest-prefix match, a precedence merge with a default unit, and a
hierarchical FIB walk through path lists, ECMP groups and protected
adjacency pairs. Tables are rewritten through a 64-bit update stream while
both lanes keep looking up, and a commit takes effect atomically in each lane
between two keys.

```
             key stream (per lane)                        result stream (per lane)
                    |                                               ^
                    v                                               |
  +-------------------------------------------------------------------------+
  | lane  +-----------+   +-------------+   +---------+   +-------+   +-----+ |
  |       | lane_ctrl |-->| key_builder |-->| lpm_pipe|-->| result|-->| fib | |
  |       | slip FIFO |   | profile,    |   | root +  |   | builder   | res-| |
  |       | waves,    |   | keys, CRCs  |   | 8 cols  |   | default|  | olver |
  |       | result    |<--------------------------------------------------+ | |
  |       | FIFO      |         |               |             |        |    | |
  |       +-----------+         v               v             v        v    | |
  |             ^        +------------------------------------------------+ | |
  |             | waves  |  table_mem: RAMs, SECDED, per-RAM operations,   | | |
  |             +------->|  wave path, carve map, clear after reset        | | |
  |                      +------------------------------------------------+ | |
  +-------------------------------^-----------------------------------------+
        (second lane identical)   | operations, both lanes
                          +----------------+      +---------+    +----------+
  update stream --------->| update_engine  |<---->|   csr   |<---| AXI4-Lite|
                          +----------------+      +---------+    +----------+
  liveness events ------->  live_map
```

## Features working in this release

- Two lanes, one key per cycle each, fixed latency of 72 cycles from key to
  result, in-order results with backpressure through credits.
- Profile choice from VRF and port bindings, 16 profiles, byte select and
  masks over the 320-bit header vector, CRC-16 hashes for the exact-match
  tables, ECMP and the CPU queues.
- LPM over range trees: per-VRF IPv4 and IPv6 root nodes for 4,096 VRFs and
  eight search columns of four banks each, with the carve map.
- Precedence merge and the default unit (hash, round robin or action).
- FIB walk: path list, ECMP group with a consistent-hash member table, the
  four pair copies, adjacency.
- Update stream with writes, bursts, fills and commits of up to 16 in-place
  writes applied as a wave, epochs, completion records and malformed-message
  handling.
- SECDED on every table word, clearing after reset, AXI4-Lite registers with
  counters, interrupts and indirect table reads.

The exact-match engine, the cuckoo insert engine, the ACL pipeline, the
fast-reroute selector and the scrubber are not built yet (see Known issues).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, one module per file, with `ar_top.f` (shipped build) and `ar_top_chk.f` (bound checkers) |
| `dv/` | Unit testbenches, the top-level testbench, the C++ reference model and table builder, mutants |
| `doc/` | Interface specification, design notes, design review, commit protocol model |
| `model/` | Murphi models of the commit protocol, cycle by cycle and by messages |
| `syn/` | Clock constraints |
| `sw/` | Register header for software |
| `tools/` | Everything specific to the team's synthesis, router, simulator and equivalence tools |

## Building and testing

The test command is

```
make lint test elab mutants
```

which runs Verilator and slang lint on the shipped build, every unit and
top-level test in the simulator from a random start state with every bound
checker on, the synthesis elaboration check, and the mutant table against its
catching tests. `.ci/run` installs what it needs and calls the same command.
Other targets are `make test-verilator` (the same tests in Verilator), `make
model` (the Murphi models, outside CI), `make synth` and `make synth-units`
(full-size synthesis, flat and unit by unit), `make formal` (outside CI) and
`make capacity` (full-size LPM capacity run, outside CI). Tool versions and the
tool behind each step are in `tools/README.rst`.

## Measured results

Every figure below was measured on this tree with the target named beside it.

| Figure | Target | Value |
| --- | --- | --- |
| Key-to-result latency, every result of every top-level test | `make test` (`top_*`) | 72 cycles, checked on each result |
| Keys stalled at 0.7 keys per cycle per lane in bursts of up to 256 | `make test` (`top_rate`) | none |
| Fills landed on four banks at once, under that load | `make test` (`top_rate`) | 0.763 writes per bank per cycle (target 0.25) |
| IPv4 node burst fed by the update stream | `make test` (`top_rate`) | 0.242 node writes per cycle |
| IPv6 node burst fed by the update stream | `make test` (`top_rate`) | 0.123 node writes per cycle |
| LPM capacity at full size, one VRF | `make capacity` | 131,072 IPv4 prefixes (230,009 intervals, tree height 5), 0.0.0.0/0 added and removed in one commit each with two full trees in the columns (column 8 peak 57,504 of 65,536 words), then 32,768 IPv6 prefixes (65,537 intervals, height 8), about 1.51M results checked, 92 s |
| Full-size synthesis at 425 MHz, slow corner | `make synth` | met with +134 ps by the synthesis estimate, 841,562 cells (4,004 macros), 9.62 mm2 (9.49 mm2 macros) |
| The same with every unit kept as a module | `make synth-units` | met with +115 ps, every unit positive |
| Mutants | `make mutants` | 28 of 30 killed, 2 waived as equivalent |
| Formal proofs of the lane controller, its FIFOs and the commit wave, unbounded k-induction at the package sizes | `make formal` | 9 of 9 proved, 383 s on 8 cores |

Details are in `doc/timing.rst` and `doc/verification.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Exact-match engine, cuckoo insert engine and stash | Not built yet. Exact match never decides, and insert, delete and repair messages are counted as unsupported. |
| ACL pipeline and hit counters | Not built yet. The ACL never decides and its column ports stay idle. |
| Fast-reroute selector and failover log | Not built yet. The liveness map is written but no result depends on it, so the 8-cycle failover target is not measured. |
| Background scrubber | Not built yet. Errors are corrected on read and flagged, but stored words are not rewritten. |
| Exact-match fill target (90% before the first failed insert) | Not measured, the insert engine is not built. |
| Stream-fed node writes below one every four cycles | The 64-bit update stream carries an IPv4 node in four beats plus a header beat per burst and an IPv6 node in seven or eight, so bursts fed by the stream reach 0.242 (IPv4) and 0.123 (IPv6) node writes per cycle. This is a conflict between the channel width and the node size in the requirements. Fills reach the per-bank target. |
| Timing margin | Margins are synthesis estimates before layout. The update parser's skid pointer path, with 67 loads, has the least margin (+30 ps in `make synth-units`). |
| Place and route, equivalence check, netlist simulation | Not run. They belong to a release (`make pnr` is not written yet). |
| Coverage and formal in CI | The coverage target is not written. `make formal` runs outside CI. Make-before-break moves and the failover bound have no proof because their units are not built. |
| Second-review cases S1, S2, S4 and S5 | Rules are in the specification, but their units are not built (`doc/design_review.rst`). |
