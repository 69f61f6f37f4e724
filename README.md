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

This is release 1.0. Each item below is exercised and checked against the
reference model by the top-level tests (`top_*`), at the reduced table sizes of
the test command unless a full-size run is named. The release carries one
known case of lost data, a repair sequence on a damaged double-width pair,
which the first of the known issues describes with the software rule that
avoids it.

- Two lanes that each take one key per cycle, with results in order exactly
  72 cycles after the key and backpressure through 128 credits per lane.
- Profile choice from VRF and port bindings over 16 profiles, with byte select
  and masks over the 320-bit header vector. CRC-16 hashes pick the cuckoo
  slots, the ECMP row and the CPU queue.
- LPM over range trees, with IPv4 and IPv6 roots for each of the 4,096 VRFs.
  The trees sit in eight search columns of four banks, and the carve map gives
  banks to the ACL. 128K IPv4 and 32K IPv6 prefixes are loaded and looked up
  at full size by `make capacity`.
- Exact match in four cuckoo tables of 160-bit entries per lane (16K each at
  full size, filled by `make em-fill`), with single and double-width keys and
  a 64-entry stash for keys whose slots are all taken.
- Hardware insert, delete and repair: a breadth-first kick-out walk over quad reads
  answered by either lane, a programmable kick-out bound, make-before-break
  moves of single-width entries and of double-width halves, locks on pending
  publishes and clears, and per-class entry limits. Nothing of a batch shows
  before its commit.
- ACL with 16 rule sets, a root range lookup per set, and compare and hash
  instructions in the ACL banks. The lowest matching rule number wins. 8K
  rules over 16 sets are checked at full size by `make capacity` and
  `top_acl_spread`. Every rule has a 48-bit hit counter per lane with check
  bits, read with or without clear.
- Precedence merge of LPM with exact match or with the ACL, and a default unit
  that hashes, round-robins or applies an action.
- FIB walk through path list, ECMP group, one protected pair and adjacency.
  The fast-reroute selector keeps a flow on its hashed member while it is
  alive, moves the flows of a dead member over the live candidates by highest
  random weight, and applies the both-down policy only when all eight
  candidates are dead.
- A 4,096-bit liveness map taking one event per cycle, with a fixed window
  from key to map read, and a 64-entry failover log for the CPU.
- Update stream with writes, bursts, fills and commits of up to 16 in-place
  writes applied as a wave. Epochs, completion records with insert and delete
  counts, and malformed-message handling are included.
- SECDED on the binding, root, search column, FIB, exact-match and hit counter words,
  tables cleared after reset, and a scrubber that rewrites corrected words
  but leaves uncorrectable ones. AXI4-Lite registers give per-lane and shared
  counters, interrupt status, the failover log, the liveness map and indirect
  table reads.

The design has more than this list claims (SECDED on every table word, two
member-row copies, the interrupt pin and its enables), as
`doc/interface.rst` specifies, but those parts are not yet checked at the top
level.

## Folders

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, one module per file, with `ar_top.f` (shipped build) and `ar_top_chk.f` (bound checkers) |
| `dv/` | Unit testbenches, the top-level testbench, the C++ reference model, table builder and ACL compiler, mutants, cover points and coverage exclusions, the netlist reset check |
| `doc/` | Interface specification, design notes, design review, commit and cuckoo model notes, formal proofs, timing, layout, equivalence and netlist simulation, verification |
| `model/` | Murphi models of the commit protocol and of cuckoo moves |
| `formal/` | Formal proofs with their harnesses |
| `syn/` | Clock constraints of the full design, and the layout's config, SDC and scripts (`syn/pnr/`) |
| `sw/` | Register header for software |
| `scripts/` | Test runner, test summary and coverage summary |
| `tools/` | Everything specific to the team's synthesis, router, simulator and equivalence tools |

## Building and testing

The test command is

```
make TOP_SEEDS=first lint test elab mutants formal-ci test-verilator-ci
```

which runs Verilator and slang lint on the shipped build, every unit test at
each of its seeds and every top-level test at its first seed in the simulator
from a random start state with every bound checker on, the synthesis
elaboration check, the mutant table against its catching tests, nine of the
eleven k-induction proofs and the insert engine's bounded run
(`doc/formal.rst`), and `top_smoke` with the first seed of every unit test in
Verilator, so that the Verilator build keeps working. `.ci/run` installs what
it needs and calls the same command. The other seeds of the top-level tests (`make test`, which runs them all) are left
out of CI to keep it within its time on two cores, and so are the lane FIFO
proofs at depths 64 and 128 (`make formal`). Tests in `KNOWN_FAIL` and mutants
in `MUTANT_KNOWN_OPEN` run and are reported without failing the command; each
is in the known issues below.

These targets run outside CI:

| Target | What it does |
| --- | --- |
| `make test-verilator` | The same tests in Verilator |
| `make coverage` | Line, branch and cover-point coverage in Verilator (`doc/verification.rst`) |
| `make formal`, `make formal-cuckoo-replace`, `make formal-cuckoo-half` | Every formal proof, and the insert engine's covers of a replaced entry and a moved half, which run apart (`doc/formal.rst`) |
| `make model` | The Murphi models |
| `make synth`, `make synth-units` | Full-size synthesis, flat and unit by unit (`doc/timing.rst`) |
| `make pnr`, `make pnr-UNIT` | Layout unit by unit, each unit synthesized alone, at full size or at the reduced table depth that `doc/layout.rst` gives, from one config and one SDC in `syn/pnr/`, with the routed netlist proved equal to its RTL |
| `make equiv-units`, `make equiv-netlist` | Equivalence of synthesized or routed unit netlists with their RTL (`doc/gate.rst`) |
| `make gate-sim` | `top_smoke` and a reset check on the synthesized netlist of the whole block at `TABLE_SHIFT` 4 (`doc/gate.rst`) |
| `make capacity` | Full-size LPM capacity, and 8K ACL rules over 16 rule sets beside 128K IPv4 prefixes |
| `make em-fill` | Exact-match fill runs at full size |
| `make acl-compile-stats` | How often the harness's ACL compiler places rule sets of each size |

Tool versions and the tool behind each step are in `tools/README.rst`.

## Measured results

Every figure below was measured on the release tree with the target named
beside it, unless the row names an earlier tree.

| Figure | Target | Value |
| --- | --- | --- |
| The test command on a clean clone with an empty HOME, restricted to two cores, on commit d2089df of this release | `.ci/run` | 69 min 37 s (4,177 s). That tree still ran the lane FIFO proofs at depths 64 and 128, and five insert-engine mutants that were open then, one of which ran to its 600 s limit; the release tree leaves out the first and resolves or lists the second |
| The test command on the release tree | `.ci/run`, on six cores | passes: 132 simulator runs and 5 runs of known failures, 77 mutant rows (m080 open), 10 of 10 proofs, 39 Verilator runs and the `acl` known failure. Its proof and Verilator steps were run again on eight cores after a full disk on the shared machine broke them |
| Key-to-result latency, every result of every top-level test | `make test` (`top_*`) | 72 cycles, checked on each result |
| Keys stalled at 0.7 keys per cycle per lane in bursts of up to 256 | `make test` (`top_rate`) | none |
| Fills landed on four banks at once, under that load | `make test` (`top_rate`) | 0.720 writes per bank per cycle (target 0.25) |
| IPv4 and IPv6 node bursts fed by the update stream | `make test` (`top_rate`) | 0.242 and 0.123 node writes per cycle |
| Keys that must use the backup after a primary link goes down (2,048 prefixes behind one pair, four events) | `make test` (`top_frr_bound`) | 14,104 keys checked from 42 cycles before each event on, all on the backup, including 8 keys each at 7 and 8 cycles after the event, and keys 59 cycles before each event on the primary |
| The same with 131,072 prefixes behind the pair, full table size | `make test TESTS=top_frr_capacity` | 14,104 keys checked, all on the backup, 29,812 results checked |
| Flows of a dead row spread over the live members of a 64-member group | `make test` (`top_frr_spread`) | 4,485 flows of row 0 over all 60 live members, 37 to 139 flows each |
| ACL rules in one rule set, every result checked by first match | `make test` (`top_acl`) | 512 rules (the whole rule table at `TABLE_SHIFT` 4), then more sets of up to 32 rules |
| 8K ACL rules over 16 rule sets at full size, every result and hit counter checked | `make test TESTS=top_acl_spread` | 16 sets of 512 rules, 28,778 results and 160 counters per lane checked |
| Hit counters under a 256-key burst on one rule, both lanes, reads and read-and-clears racing hits, flipped bits, reads behind long bursts | `make test` (`top_acl_count`, `top_acl_count_ecc`, `top_acl_count_bound`) | every count equal to the model's; one flipped bit corrected and counted exactly, two read as zero, logged and restarted; every read answered within the burst plus 32 keys |
| Several table errors in one cycle, and scrub write-backs while updates keep the RAM busy | `make test` (`top_ecc_multi`, `top_scrub_retry`) | every error counted, the first logged and the rest in `ECC_LOST`; every corrected word rewritten in one pass with the newest data kept |
| Exact-match slots damaged in one lane or both, and their repair | `make test` (`top_em_ecc`) | ten cases pass: one damaged copy reads clean to the engine and its key punts in that lane alone, two damaged copies set bit 29 and need a repair per half |
| Exact-match fill at the first failed insert, single-width random keys, default kick-out bound | `make em-fill` | 92.77% of 65,536 slots (60,860 keys), stash 64 of 64 when the first insert failed (target 90%) |
| Exact-match fill at the first failed insert, double-width and mixed keys | `make em-fill` | double-width: 68.47% (22,499 keys); mixed: 79.32% to 79.42% (18,237 single and 16,938 double keys); stash 64 of 64 in each |
| Records of insert batches that move nothing (1, 4 and 8 keys at half fill) under 256-key bursts on one lane | `make test` (`top_em_insert_wait`) | every record within the bound of `doc/interface.rst` (Waits of an insert), at worst 16 cycles inside it under bursts on lane 0 and 18 on lane 1 |
| Walks that move a double-width half, every moving key looked up in both lanes | `make test` (`top_em_half_one`, `_abort`, `_delete`, `_shared`, `top_em_half_double`) | a path of one half move with an abort, a delete and a shared half, and a double-width key that frees two slots at bound 5, all pass; four tests whose scenes expect a longer path are known failures |
| LPM capacity at full size, one VRF | `make capacity` | 131,072 IPv4 prefixes, then 0.0.0.0/0 added and removed in one commit each, then 32,768 IPv6 prefixes, 1,511,608 results checked |
| 8K ACL rules over 16 sets beside 131,072 IPv4 prefixes | `make capacity` (`acl_capacity`) | pass, 899,696 results and 160 counters per lane checked |
| Full-size synthesis at 425 MHz, slow corner | `make synth` | met with +130 ps by the layout estimate, 1,700,267 cells, 330,632 registers |
| The same with every unit kept as a module | `make synth-units` | met with +74 ps by the layout estimate, 1,745,917 cells, 331,957 registers; by ideal clocks every unit meets the clock, the worst at +82.6 ps (a member row into the selector's compare registers) |
| Layout unit by unit, slow and fast corners | `make pnr` | 11 of the 15 units pass (routed, no DRC, setup met at the slow corner and hold at the fast corner, routed netlist proved equal): `ar_frr_selector`, `ar_result_builder`, `ar_fib_resolver`, `ar_acl_count` (`TABLE_SHIFT` 3), `ar_lane_ctrl`, `ar_csr`, `ar_lpm_pipe`, `ar_key_builder`, `ar_em_engine`, `ar_acl_pipe` and `ar_cuckoo_insert` (172,208 cells, +298.5 ps); `ar_live_map` routes clean (+35.7 ps) without a finished proof; the rest fail or were not reached (Known issues, `doc/layout.rst`) |
| Mutants | `make mutants` | 77 rows, one seed each: 73 killed, 1 proved equivalent (m057), 2 waived as equivalent (m001, m020), 1 open (m080, Known issues). Rows m036, m049, m052 and m074 left the table because their lines are gone (`dv/mutants/retired.tsv`) |
| Formal proofs, CI set | `make formal-ci` | 10 of 10 passed: nine k-inductions and the insert engine's bounded run at depth 22 (`doc/formal.rst`) |
| Coverage, on the tree before the half moves (commit 789b4ca) | `make coverage` with `COVERAGE_SEEDS=first`, 46 of 58 runs | 97.7% of line points and 97.5% of branch points; every unit at 90% or more but `ar_tmem_scrub` branches (80.0%); 12 of 12 test-plan cover points hit |
| Murphi models | `make model` | commit cycle 1,371,908 states, commit messages 5,330,780, cuckoo moves 1,253,807, double-width moves 246,850, each "No error found" in about a minute or less on 8 threads |

Details are in `doc/timing.rst`, `doc/layout.rst`, `doc/gate.rst`,
`doc/verification.rst`, `doc/formal.rst` and `doc/cuckoo_model.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Lost key after repairs of a damaged pair | This is a known data loss. A repair follows the half's partner link without checking that the partner still names it back, so a key inserted into the slot that an earlier repair cleared is removed by the repair of the other half (design review E2, `top_em_repair_stale` in `KNOWN_FAIL`). Software must repair both halves of a damaged pair before it inserts again. |
| Half-walk tests at bound 2 | `top_em_half_walk`, `top_em_half_abort`, `top_em_half_delete` and `top_em_half_shared` are in `KNOWN_FAIL`. Each expects the walker to move a single and then a half at kick-out bound 2. The walk goes on from one occupant a step, picked by a pointer that starts at table 0, so it follows an occupant whose paths move three entries and the walker goes to the stash, as `doc/interface.rst` (Insert placement) now states. The scenes must be rebuilt around the walk pointer (`cuckoo_half_after_single` checks the rule at unit level). A walk that always finds such paths would be a design change. |
| Completion waits for both lanes | A quad read that one lane answered is still performed by the other lane in a free cycle, and that lane's next commit wave waits behind it, so a batch under a key burst on either lane completes only after the burst. The completion bound is stated only for batches that move no entry (`doc/interface.rst`, Waits of an insert). |
| Walk reads from one lane | While the quad answer merge waits for the second copy of a flagged answer, the first lane's answers to the later reads of the same walk step are dropped and the other lane answers them alone. A slot damaged only in that lane is then neither moved nor free and sets bit 29. |
| Insert engine formal proof | The bounded run (`ar_cuckoo_move-bmc`, in `make formal-ci`) passes at depth 22 at small sizes (16 slots per table, 4 key bits, kick-out bound 2, single-width messages), but its cover task reaches the listing of a publish in step 19 and no completed move within depth 24, so the make-before-break property is not reached and the cover task is outside CI. A moved half first appears in step 26 of the `half` cover. Two attempts were made. |
| Double-width model | `model/cuckoo_wide.m` sends quad reads through one lane and limits the walk's start pointer to two values to stay within five minutes (`doc/cuckoo_model.rst`). |
| Insert engine mutant m080 | The mutant sets the walk phase to 1 at reset. No test can kill it, because every decision step loads the phase before a walk step reads it, which `formal/ar_cuckoo_phase.sby` proves by k-induction for the first walk after reset, but no equivalence proof of the mutated engine exists, so it is neither killed nor waived. `MUTANT_KNOWN_OPEN` reports it as open without failing `make mutants` (`dv/mutants/README.rst`, Open rows). |
| 8K ACL rules in one rule set | The harness's rule compiler places no draw of 4K or 8K rules of the test shapes in one set at full size, and 1 of 20 at 2K, always for lack of depth (`make acl-compile-stats`). So `top_acl_8k` (full size, outside CI) fails at load and is in `KNOWN_FAIL`. 8K rules over 16 sets compile (17 of 20 draws, 15 of 20 beside the IPv4 table) and are tested. Whether the instruction format can hold every 8K-rule set is not shown. |
| Counter reads under an unbroken stream of hits | Every hit uses the counter RAM's one read port, so a counter read waits for a cycle without a hit. With the offered traffic in bursts of at most 256 keys, that is the burst plus the 32-entry slip FIFO (`doc/interface.rst`, Hit counters), but an unbroken stream would hold it without bound. |
| Stream-fed node writes below one every four cycles | The 64-bit update stream carries an IPv4 node in four beats plus a header beat per burst and an IPv6 node in seven or eight, so bursts fed by the stream reach 0.242 (IPv4) and 0.123 (IPv6) node writes per cycle. This is a conflict between the channel width and the node size in the requirements. Fills reach the per-bank target. |
| Scrub walk | Scrub reads are at least five cycles apart, and a waiting write-back holds operations and waves off its RAM for a few cycles. |
| Repeated code | The tile loops of `ar_ram_sp` and `ar_ram_1r1w` still have the same shape, and the fakeregfile behavioural models repeat each other. The double-width Murphi model (`model/cuckoo_wide.m`) repeats the lane and queue rules of `model/cuckoo.m`, because each model is one file. |
| Timing margin | By ideal clocks every unit meets the clock in `make synth-units`, the worst at +82.6 ps (a member row into the fast-reroute selector's compare registers), with the insert engine's move pointer into its plan registers at +96.5 ps. These are below the 150 ps margin once asked for, which the routed results have replaced. |
| Layout | `make pnr` fails. `ar_em_stash` misses hold at the fast corner by 58.5 ps, because the layout SDC gives its virtual clock one latency for both corners. `ar_update_engine` left 883 router violations at its register-file pins in the earlier run, which neither a 2 um nor a 10 um halo cleared. The proof of `ar_live_map`'s routed netlist has not finished (its synthesized netlist took 51 minutes). `ar_table_mem` (`TABLE_SHIFT` 6, 476,035 cells, 691 macros) is not laid out. `ar_acl_count` runs at `TABLE_SHIFT` 3 with a 10 um halo, because 64 macros left 10,081 violations at 2 um. These are the second attempt at each, and `doc/layout.rst` gives the figures. |
| Equivalence and netlist simulation | `ar_table_mem` has no proof, neither at full size (no answer within the hour) nor at a reduced depth. The netlist of the whole block (`make equiv-gate`) was not proved. `make gate-sim` synthesizes at the lowest effort and was not repeated on this tree. |
| Coverage | `make coverage` ran the first seed of 46 of its 58 tests (the rest were unfinished when it was stopped), before the half moves. `ar_tmem_scrub` is at 80.0 % of branches, because no run finished a scrub pass, so the target fails. |
| `acl` in Verilator | Seed 1 of the `acl` unit test gets wrong hit-counter answers in Verilator and passes in the simulator. It is in `VERILATOR_KNOWN_FAIL` and the cause is not known. |
| `update_em` seeds | The `update_em` unit test takes no seed argument, so its three seeds run the same case. |
| Features not checked at the top | SECDED on ACL rule, profile, carve and stash words, the second member copy, and the interrupt pin and its enables are checked only in unit tests or not at all (see Features). |
| Formal assumption | The failover bound proof assumes that the resolver reads the liveness map at its stage after issue. |
