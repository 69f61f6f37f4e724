# Araucaria-FIB

Araucaria-FIB is a two-lane route and ACL lookup block for a 4 x 100 GbE line
card. Each lane takes one key per cycle at 425 MHz and answers it 72 cycles
later with a longest-prefix match over range trees, a cuckoo exact match, an
ACL classification, a precedence merge with a default unit, and a
hierarchical FIB walk through path lists, ECMP groups and protected
adjacency pairs with hardware fast reroute. Tables are rewritten through a
64-bit update stream while both lanes keep looking up, and a commit takes
effect atomically in each lane between two keys.

```
            key stream (per lane)                                  result stream (per lane)
                  |                                                            ^
                  v                                                            |
 +---------------------------------------------------------------------------------------+
 | lane  +-----------+   +-------------+   +----------+   +---------+   +--------------+ |
 |       | lane_ctrl |-->| key_builder |-->| lpm_pipe |-->| result  |-->| fib_resolver | |
 |       | slip FIFO,|   | profiles,   |-->| em_engine|-->| builder |   | frr_selector | |
 |       | waves,    |   | keys, CRCs  |-->| acl_pipe |-->| default |   | (8 members)  | |
 |       | result    |<---------------------------------------------------------+      | |
 |       | FIFO      |       |               |   |acl_count    |              |        | |
 |       +-----------+       v               v   v             v              v        | |
 |             ^       +----------------------------------------------------------+    | |
 |             | waves | table_mem: RAM groups, SECDED, per-RAM operations, wave  |    | |
 |             +------>| path, carve map, quad reads, scrubber, error report      |    | |
 |                     +----------------------------------------------------------+    | |
 +--------------------------------^--------------------------^----------------^--------+
       (second lane identical)    | operations, both lanes   | stash valid    | liveness
                      +-------------------------------+      bits   +-------------------+
 update stream ------>| update_engine + cuckoo_insert |--+          | live_map, fo_log  |<--- liveness events
                      +-------------------------------+  |          +-------------------+
                          ^           |  em_stash (64, shared) |              |
                          |           +------------------------+              v
                      +-------+                                        +------------+
 AXI4-Lite <--------->|  csr  |<---------------------------------------| failover   |
                      +-------+   counters, interrupts, indirect reads | log, map   |
                                                                       +------------+
```

## Features

- Two lanes, one key per cycle each, a fixed latency of 72 cycles from key to
  result, in-order results with backpressure through credits.
- Profile choice from VRF and port bindings, 16 profiles, byte select and
  masks over the 320-bit header vector, CRC-16 hashes for the four cuckoo
  tables, ECMP and the CPU queues.
- LPM over range trees: per-VRF IPv4 and IPv6 root nodes for 4,096 VRFs and
  eight search columns of four banks each, shared with the ACL through the
  carve map.
- Exact match: four cuckoo tables of 16K 160-bit entries per lane with side
  words, single and double-width keys (IPv6 5-tuples in any two tables), and
  a 64-entry stash shared by the lanes with per-lane valid bits.
- Hardware insert, delete and repair: a breadth-first kick-out walk over
  quad reads, a programmable kick-out bound (10 after reset), make-before-break
  moves, locks on pending publishes and clears, stash fallback, per-class
  entry limits, all published by the batch's commit.
- ACL: 16 rule sets over 8K rules, a root range lookup per rule set, n-ary
  compare and hash instructions with skip in the ACL banks of the eight
  columns, four candidate rules per leaf checked in full from four rule
  copies, lowest rule number wins, a 48-bit hit counter per rule and lane with
  read and read-and-clear.
- Precedence merge of LPM, exact match and ACL, and the default unit (hash,
  round robin or action).
- FIB walk: path list, ECMP group, two member-row copies (hashed row and a
  per-flow partner row), one protected pair, adjacency. The fast-reroute
  selector keeps a flow on its hashed member while it is alive, moves the
  flows of a dead member over the live candidates by highest random weight,
  and applies the both-down policy only when all eight candidates are dead.
- A 4,096-bit liveness map taking one event per cycle, visible to selector
  reads two cycles later, and a 64-entry failover log for the CPU.
- Update stream with writes, bursts, fills and commits of up to 16 in-place
  writes applied as a wave, epochs, completion records with insert and delete
  counts, and malformed-message handling.
- SECDED on every table word, clearing after reset, a background scrubber
  that rewrites corrected words and never writes back an uncorrectable one,
  AXI4-Lite registers with per-lane and shared counters, interrupts, the
  failover log, the liveness map and indirect table reads.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, one module per file, with `ar_top.f` (shipped build) and `ar_top_chk.f` (bound checkers) |
| `dv/` | Unit testbenches, the top-level testbench, the C++ reference model, table builder and ACL compiler, mutants, coverage exclusions |
| `doc/` | Interface specification, design notes, design review, commit and cuckoo model notes, formal proofs, timing, verification |
| `model/` | Murphi models of the commit protocol and of cuckoo moves |
| `formal/` | Formal proofs with their harnesses |
| `syn/` | Clock constraints |
| `sw/` | Register header for software |
| `scripts/` | Test runner, test summary and coverage summary |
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
coverage` (line and branch coverage in Verilator), `make model` (the Murphi
models), `make formal` (the formal proofs), `make synth` and `make
synth-units` (full-size synthesis, flat and unit by unit), `make capacity`
(full-size LPM capacity) and `make em-fill` (exact-match fill runs). None of
these runs in CI. Tool versions and the tool behind each step are in
`tools/README.rst`.

## Measured results

Every figure below was measured on this tree, or on the tree named beside it,
with the target named beside it.

| Figure | Target | Value |
| --- | --- | --- |
| Key-to-result latency, every result of every top-level test | `make test` (`top_*`) | 72 cycles, checked on each result |
| Keys stalled at 0.7 keys per cycle per lane in bursts of up to 256 | `make test` (`top_rate`) | none |
| Fills landed on four banks at once, under that load | `make test` (`top_rate`) | 0.720 writes per bank per cycle (target 0.25) |
| IPv4 and IPv6 node bursts fed by the update stream | `make test` (`top_rate`) | 0.242 and 0.123 node writes per cycle |
| Keys that must use the backup after a primary link goes down (2,048 prefixes behind one pair, four events) | `make test` (`top_frr_bound`) | 14,104 keys checked from 42 cycles before each event on, all on the backup, including 8 keys each at 7 and 8 cycles after the event |
| Flows of a dead row spread over the live members of a 64-member group | `make test` (`top_frr_spread`) | 4,485 flows of row 0 over all 60 live members, 37 to 139 flows each |
| ACL rules in one rule set, every result checked by first match | `make test` (`top_acl`) | 512 rules (the whole rule table at `TABLE_SHIFT` 4), then 15 more sets of up to 32 rules |
| Hit counters under a 256-key burst on one rule, both lanes, and reads and read-and-clears racing hits | `make test` (`top_acl_count`) | every count equal to the model's |
| Exact-match fill at the first failed insert, single-width random keys, default kick-out bound | `make em-fill` | 92.6% of 65,536 slots (60,753 keys), with the stash at 64 of 64 when the first insert failed (target 90%) |
| Exact-match fill at the first failed insert, double-width and mixed keys | `make em-fill` | double-width: 26.1% (8,619 keys, stash 64 of 64); mixed: 35.8% (15,949 keys, stash 64 of 64), 65,536 slots |
| LPM capacity at full size, one VRF | `make capacity`, on the tree before exact match, ACL and fast reroute were added | 131,072 IPv4 prefixes, then 0.0.0.0/0 added and removed in one commit each, then 32,768 IPv6 prefixes, about 1.51M results checked. Not run again on this tree |
| Full-size synthesis at 425 MHz, slow corner | `make synth` | met with +76 ps by the layout estimate, 1,665,814 cells, 316,779 registers, with four of the six timing repairs (the last two were not synthesized flat) |
| The same with every unit kept as a module | `make synth-units` | 1 ps short of the clock by the layout estimate; by ideal clocks the update engine at -289 ps, lane 0's FIB resolver at -107 ps and the ACL hit counters at -87 ps (see Known issues) |
| Mutants | `make mutants` | 50 rows: 47 killed, 1 proved equivalent by its equivalence proof (m052), 2 waived as equivalent (m001, m020) |
| Formal proofs | `make formal` | the commit wave, the failover bound and the failover log by k-induction, passed on this tree; the lane controller and its FIFOs passed on the tree before this release and were not run again (the lane controller is unchanged); the insert engine's moves bounded at depth 20, passed; the insert engine's cover task not finished |
| Murphi models | `make model` | commit cycle and message models, and the cuckoo move model (1,253,807 states, 61 s on 8 threads), each "No error found" with the fixes in. The cuckoo model's five counterexamples are directed tests (`cuckoo_*`), and all pass |

Details are in `doc/timing.rst`, `doc/verification.rst`, `doc/formal.rst` and
`doc/cuckoo_model.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Cuckoo move model coverage | The model leaves out double-width keys, repair messages and double-bit errors in lane 1 or arising mid-run. Its fifth counterexample (the commit hold over all four exact-match tables) is tested on the insert engine's side only, not in the table memory. |
| Double-width exact-match fill | A walk never moves a double-width entry and a double takes at most one walk, so random double-width keys fail at 26.1% fill and a mixed table at 35.8% (`make em-fill`), against the near-50% and above that the design review case R3 asks for. |
| Insert engine formal proof | The bounded run passes at depth 20 only, which covers one insert whose walk moves one entry. The make-before-break property is not reached at that depth, so it proves nothing yet, and the cover task did not finish, so `make formal` fails on it. The proof assumes that the update parser starts a commit only when the engine is idle and that each lane performs a wave after the operations queued before it. |
| Insert waits without bound | Quad reads take lane 0's free exact-match cycles, so a key stream with an exact-match profile at one key per cycle on lane 0 stops the insert engine until the stream pauses. Damage in lane 1 never reaches the walk, because quad reads go to lane 0 only. |
| 8K ACL rules in one rule set | The harness's rule compiler fits 512 rules in one set at `TABLE_SHIFT` 4 and about one draw in three of 2K rules at full size, and no draw of 8K rules of the test shapes, so neither `top_acl` nor `make capacity` loads 8K rules. Whether the instruction format (one shared child field per block, four candidates per leaf) can hold every 8K-rule set is not shown. |
| ACL hit counters | The counter RAM has no check bits. A counter read waits while hits enter the counter pipeline in every cycle, so an unbroken stream of hitting keys delays it without bound. |
| Timing margin below 150 ps | The last `make synth-units` run has the update engine at -289 ps (the insert engine's pending-list query and home compare in one cycle), lane 0's FIB resolver at -107 ps, the ACL hit counters at -87 ps and the table memory near 0 ps (operation load to the pending addresses, -106 ps in the run before), and the whole design 1 ps short of the clock by the layout estimate. The flat `make synth` met the clock by +76 ps before the last two repairs. The fast-reroute score path (+13 to +89 ps) is also below the 150 ps margin. Slack moved by up to about 250 ps between runs with no RTL change. Five paths were repaired in RTL (`doc/timing.rst`), two attempts were made at the table memory path, one at the parser path (now +412 ps), and none yet at the others. |
| Stream-fed node writes below one every four cycles | The 64-bit update stream carries an IPv4 node in four beats plus a header beat per burst and an IPv6 node in seven or eight, so bursts fed by the stream reach 0.242 (IPv4) and 0.123 (IPv6) node writes per cycle. This is a conflict between the channel width and the node size in the requirements. Fills reach the per-bank target. |
| Error counting | Each lane reports one table error per cycle, so errors found together (for example two tables of one quad read) beyond the first are neither counted nor logged. |
| Scrub write-back | A corrected word whose RAM has a busy pending register is not written back in that pass, so it can take several passes. |
| Place and route, equivalence check, netlist simulation | Not run. They belong to a release (`make pnr` is not written yet). |
| Coverage | `make coverage` is written but was not run to completion, and it is not in CI. |
| Formal proofs in CI | `make formal` runs outside CI, because the proofs take over half an hour. The failover bound proof assumes that the resolver reads the liveness map at its stage after issue. |
| `make capacity` | Not run again on this tree, and it loads no ACL rules. The fast-reroute bound with 128K prefixes behind one pair (`top_frr_capacity`) was not run. |
