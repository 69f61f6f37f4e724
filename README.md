# Araucaria-FIB

Araucaria-FIB is a two-lane route and ACL lookup block for a 4 x 100 GbE line
card. Each lane takes one key per cycle at 425 MHz and answers it 72 cycles
later with a longest-prefix match over range trees, a cuckoo exact match, an
ACL classification, a precedence merge with a default unit, and a
hierarchical FIB walk through path lists, ECMP groups and protected
adjacency pairs with hardware fast reroute, and it can check each key's
source address against the routes with a unicast reverse-path check in the
same cycles. Tables are rewritten through a 64-bit update stream while both
lanes keep looking up, and a commit takes effect atomically in each lane
between two keys.

```
            key stream (per lane)                                  result stream (per lane)
                  |                                                            ^
                  v                                                            |
 +---------------------------------------------------------------------------------------+
 | lane  +-----------+   +-------------+   +----------+   +---------+   +--------------+ |
 |       | lane_ctrl |-->| key_builder |-->| lpm_pipe |-->| result  |-->| fib_resolver | |
 |       | slip FIFO,|   | profiles,   |-->| em_engine|-->| builder |   | frr_selector | |
 |       | waves,    |   | keys, CRCs  |-->| acl_pipe |-->| default |   | (8 members)  | |
 |       |           |   | RPF key     |-->| rpf lpm, |---------------->| RPF verdict  | |
 |       |           |   |             |   | rpf_check|                 | applied      | |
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

This tree is release 1.1: release 1.0 plus the unicast reverse-path check.
Every feature is built and checked against the reference model by the
top-level tests (`top_*`), at the reduced table sizes of the test command
unless a full-size run is named, and no data loss or hang is known. On this
tree `make synth` meets the clock, `make pnr` passes on every unit and part
with setup and hold slack of 0 or more at both corners, `make gate-sim`
passes and `make coverage` meets its target. The release carries the known
issues below, among them two mutants that survive their tests and 128K IPv4
prefixes that touch nowhere, which do not fit beside their RPF view and 8K
ACL rules. Release 1.0 is commit b059add.

- Two lanes that each take one key per cycle, with results in order exactly
  72 cycles after the key and backpressure through 128 credits per lane.
- Profile choice from VRF and port bindings over 16 profiles, with byte select
  and masks over the 320-bit header vector. CRC-16 hashes pick the cuckoo
  slots, the ECMP row and the CPU queue.
- LPM over range trees, with IPv4 and IPv6 roots for each of the 4,096 VRFs.
  The trees sit in eight search columns of four banks, and the carve map gives
  each bank to the destination trees, the ACL, the RPF trees or no one. 128K
  IPv4 and 32K IPv6 prefixes are loaded and looked up at full size by
  `make capacity`.
- Exact match in four cuckoo tables of 160-bit entries per lane (16K each at
  full size, filled by `make em-fill`), with single and double-width keys and
  a 64-entry stash for keys whose slots are all taken.
- Hardware insert, delete and repair: a breadth-first kick-out walk over quad reads
  that both lanes answer, with each table of an answer taken from a clean copy
  when either lane has one, a programmable kick-out bound, make-before-break
  moves of single-width entries and of double-width halves, locks on pending
  publishes and clears, and per-class entry limits. Nothing of a batch shows
  before its commit. A repair writes a readable, consistent entry back with
  fresh check bits and clears only a slot unreadable in both lanes or a half
  whose partner does not name it back, which bit 30 of the completion record
  reports.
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
- Unicast reverse-path check, loose or strict per profile, with the source
  address looked up by a second LPM walk in the same cycles as the
  destination, through RPF roots and RPF banks of the search columns, an RPF
  map entry per path list (valid, default flag, set) and 4K sets of 256
  ingress ports. A failed check drops, punts to the profile's CPU queue or
  only marks the result, after the error punt and any drop, and every result
  carries its verdict. A commit that rewrites a path list and its map entry
  moves forwarding and check together (`top_rpf_*`). With the check on,
  128K random IPv4 or 32K IPv6 prefixes with an unmerged RPF view fit beside
  8K ACL rules in 16 sets (`make capacity`).
- A 4,096-bit liveness map taking one event per cycle, with a fixed window
  from key to map read, and a 64-entry failover log for the CPU.
- Update stream with writes, bursts, fills and commits of up to 16 in-place
  writes applied as a wave. Epochs, completion records with insert and delete
  counts, and malformed-message handling are included.
- SECDED on the binding, root, search column, FIB (both member-row copies),
  exact-match, ACL rule, hit counter and RPF root, map and set words, tables
  cleared after reset,
  and a scrubber that rewrites corrected words but leaves uncorrectable ones.
  A rule word that reads uncorrectable punts its key, which then counts no
  hit (`top_ecc_tables`). The hashed member row is read from copy 0 and the
  partner row from copy 1, and each copy's errors punt only the walks that
  read it (`top_fib_copy`). Profiles, the carve map and the stash carry no
  check bits, as `doc/interface.rst` specifies.
- AXI4-Lite registers give per-lane and shared counters (RPF checked and
  failed keys among them), the failover log, the liveness map and indirect
  table reads. Each of the seven interrupt
  causes raises the pin when enabled and not when masked, and is cleared by
  writing 1 (`top_irq`).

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
| `scripts/` | Test runner, test summary, coverage summary, and the RTL files of each layout |
| `tools/` | Everything specific to the team's synthesis, router, simulator and equivalence tools |

## Building and testing

The test command is

```
make TOP_SEEDS=first formal-ci test-verilator-ci test mutants lint elab
```

which runs nine k-induction proofs and the insert engine's single-width move
proof with its covers (`doc/formal.rst`), `top_smoke` with the first seed of
every unit test in Verilator so that the Verilator build keeps working, every
unit test at each of its seeds and every top-level test at its first seed in
the simulator from a random start state with every bound checker on, the
mutant table against its catching tests and the equivalence proofs of its
survivors, Verilator and slang lint on the shipped build, and the synthesis
elaboration check. make starts jobs in the order of its goals, so the
longest runs go first, and the C++ of the tests is compiled once into a
library that every run loads. `.ci/run` installs what it needs and calls the
same command. The other seeds of the top-level tests (`make test` runs them
all), the lane FIFO proofs at depths 64 and 128, the walk phase proof and
the insert engine's deeper proofs (`make formal`) are left out of CI to keep
it within its time on two cores. Tests in `KNOWN_FAIL` run and are reported
without failing the command; each is in the known issues below.

These targets run outside CI:

| Target | What it does |
| --- | --- |
| `make test-verilator` | The same tests in Verilator |
| `make coverage` | Line, branch and cover-point coverage in Verilator (`doc/verification.rst`) |
| `make formal`, `make formal-cuckoo-replace` | Every formal proof, and the insert engine's walk of two moves from a filled table on its own (`doc/formal.rst`) |
| `make formal-cuckoo-replace-fault` | The replace proof against each deliberate test bug of `formal/faults.tsv`, each applied to a copy of the tree; each must fail with a counterexample |
| `make model` | The Murphi models |
| `make synth`, `make synth-units` | Full-size synthesis, flat and unit by unit (`doc/timing.rst`) |
| `make pnr`, `make pnr-UNIT` | Layout unit by unit, and the table memory part by part, each synthesized alone at full size or at the reduced depth that `doc/layout.rst` gives, from one config and one SDC in `syn/pnr/`, with the routed netlist proved equal to its RTL |
| `make equiv-units`, `make equiv-netlist` | Equivalence of synthesized or routed unit netlists with their RTL (`doc/gate.rst`) |
| `make gate-sim` | `top_smoke` and a reset check on the synthesized netlist of the whole block at `TABLE_SHIFT` 4 (`doc/gate.rst`) |
| `make capacity` | Full-size LPM capacity, 8K ACL rules over 16 rule sets beside 128K IPv4 prefixes, and with the reverse-path check on, 128K IPv4 or 32K IPv6 prefixes with an unmerged RPF view beside the 8K rules |
| `make em-fill` | Exact-match fill runs at full size |
| `make acl-compile-stats` | How often the harness's ACL compiler places rule sets of each size |

Tool versions and the tool behind each step are in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it and the tree it was
measured on. "This tree" is the commit that carries this README. Commit
b059add is release 1.0, and commit 16e144e has its RTL, constraints and
synthesis settings. Commit 1306a10 differs from release 1.0 in the RTL only in
the fast-reroute selector, whose pair compares moved from the read cycle into
the choice cycle, and in comments, checks and names of the configuration
registers. Commit 998eca5 is an older tree, before the latest exact-match,
layout and configuration register changes. The reverse-path check changed the
RTL after release 1.0, so a figure of release 1.0 or an older commit says
nothing of the check.

| Figure | Target | Value |
| --- | --- | --- |
| The test command on a clean clone with an empty HOME, all eight cores, commit 836ca36 (this tree but for this row), nothing else running | `.ci/run` | passes in 12 min 2 s (722 s) with 5,278 s of user and 276 s of system CPU time: 11 of 11 proofs, 195 simulator runs, 58 Verilator runs (`top_reset_wait` among them), 92 mutant rows (84 killed, 2 proved equivalent, 2 waived, m072 and m082 open), lint and elaboration |
| The test command on a clean clone with an empty HOME, all eight cores, commit 2de75a4 (this tree but for documents) | `.ci/run` | passes in 28 min 33 s (1,713 s) with 12,289 s of user and system CPU time: 11 of 11 proofs, 179 simulator runs, 51 Verilator runs, 91 mutant rows (86 killed, 2 proved equivalent, 2 waived, m072 open), lint and elaboration. An earlier run on commit 9e0dca0 failed only on m072 |
| The test command on a clean clone with an empty HOME, all eight cores, commit ceff736 (release 1.0 but for documents) | `.ci/run` | passes in 26 min 24 s (1,584 s) with a coverage run beside it: 163 simulator runs, 11 of 11 proofs, 48 Verilator runs, 77 mutant rows (73 killed, 2 proved equivalent, 2 waived) |
| The test command on a clean clone with an empty HOME, pinned to two otherwise idle cores, commit 6fd8fd5 (release 1.0 but for this row) | `taskset -c 0,1 .ci/run` | passes in 78 min 36 s (4,716 s), with 8,995 s of user and 354 s of system CPU time |
| The test command on a clean clone with an empty HOME, pinned to cores 6 and 7 of a machine loaded by other runs, commit 20277a2 (this tree before the port hold checks, `top_reset_wait` and the harness changes) | `taskset -c 6,7 .ci/run` | passes in 49 min 58 s (2,998 s), with 5,591 s of user and 235 s of system CPU time: 11 of 11 proofs, 194 simulator runs, 57 Verilator runs, 92 mutant rows (84 killed, 2 proved equivalent, 2 waived, m072 and m082 open) |
| CPU time of the simulator tests, top-level tests at their first seed, before the exact-match merges | `make JOBS=2 TOP_SEEDS=first test` | 1,801 s (1,439 s for 44 top-level runs, 362 s for 93 unit runs); the first eight top-level tests took 1,014 s before the C++ was built once and 196 s after |
| Key-to-result latency, every result of every top-level test | `make test` (`top_*`) | 72 cycles, checked on each result, this tree (first seeds) |
| Keys stalled at 0.7 keys per cycle per lane in bursts of up to 256, commit 998eca5 | `make test` (`top_rate`) | none |
| Fills landed on four banks at once, under that load, commit 998eca5 | `make test` (`top_rate`) | 0.720 writes per bank per cycle (target 0.25) |
| IPv4 and IPv6 node bursts fed by the update stream, commit 998eca5 | `make test` (`top_rate`) | 0.242 and 0.123 node writes per cycle |
| Keys that must use the backup after a primary link goes down (2,048 prefixes behind one pair, four events), commit 998eca5 | `make test` (`top_frr_bound`) | 14,104 keys checked from 42 cycles before each event on, all on the backup, including 8 keys each at 7 and 8 cycles after the event, and keys 59 cycles before each event on the primary |
| The same with 131,072 prefixes behind the pair, full table size, commit 998eca5 | `make test TESTS=top_frr_capacity` | 14,104 keys checked, all on the backup, 29,812 results checked |
| Flows of a dead row spread over the live members of a 64-member group, commit 998eca5 | `make test` (`top_frr_spread`) | 4,485 flows of row 0 over all 60 live members, 37 to 139 flows each |
| ACL rules in one rule set, every result checked by first match, commit 998eca5 | `make test` (`top_acl`) | 512 rules (the whole rule table at `TABLE_SHIFT` 4), then more sets of up to 32 rules |
| 8K ACL rules over 16 rule sets at full size, every result and hit counter checked, commit 998eca5 | `make test TESTS=top_acl_spread` | 16 sets of 512 rules, 28,778 results and 160 counters per lane checked |
| Hit counters under a 256-key burst on one rule, both lanes, reads and read-and-clears racing hits, flipped bits, reads behind long bursts, commit 998eca5 | `make test` (`top_acl_count`, `top_acl_count_ecc`, `top_acl_count_bound`) | every count equal to the model's; one flipped bit corrected and counted exactly, two read as zero, logged and restarted; every read answered within the burst plus 32 keys |
| Several table errors in one cycle, and scrub write-backs while updates keep the RAM busy, commit 998eca5 | `make test` (`top_ecc_multi`, `top_scrub_retry`) | every error counted, the first logged and the rest in `ECC_LOST`; every corrected word rewritten in one pass with the newest data kept |
| A whole scrub pass at the reduced table size, with a stop halfway | `make test` (`table_mem_scrub_pass`) | seeds 1 to 3 pass on this tree: 28,096 reads in the pass (the RPF tables included), every single error reported once and rewritten, the double error reported in both passes and left in place |
| ACL rule words, member-row copies and the interrupt pin, seeds 1 and 2 | `make test` (`top_ecc_tables`, `top_fib_copy`, `top_irq`) | pass: a corrected rule word counted, an uncorrectable one punts its key without a hit; a damaged member copy answered from the other copy where the walk does not read it; each of the seven causes masked, enabled and cleared, and the registers after a reset in mid-traffic |
| Exact-match slots damaged in one lane or both, and their repair, seeds 1 and 2 | `make test` (`top_em_ecc`) | ten cases pass: one damaged copy reads clean to the engine, its key punts in that lane alone and the repair keeps it; two damaged copies set bits 29 and 30, the slot is cleared alone and the orphan half needs its own repair |
| Repairs of a damaged pair in both orders, beside a walk's move in the same and the next batch, and repairs that keep a readable entry, seeds 1 and 2 | `make test` (`top_em_repair_stale`, `_order`, `_moved`, `_locked`, `_keep`) | all pass, with bits 29 and 30 and the class counts checked; a key published by a walk in a slot damaged earlier survives a repair of that slot |
| Slots damaged in lane 1 behind a quad read flagged in lane 0, seeds 1 and 2 | `make test` (`top_em_ecc_walk`) | used and moved by the walk, bit 29 clear |
| Records of insert batches under 256-key bursts on one lane, seeds 1 and 2 | `make test` (`top_em_insert_wait`) | every record within the bounds of `doc/interface.rst` (Waits of an insert): 14 to 22 cycles inside it at worst for batches that move nothing, and 45 cycles inside it for batches whose inserts walk one step |
| Records of walking insert batches under bursts on both lanes at 0.7 keys per cycle, seeds 1 and 2 | `make test` (`top_em_burst_both`) | every record within the bound of `doc/interface.rst` (Waits of an insert). The worst batch took 811 of the 2,585 cycles its bound allows (seed 1) and 827 of 2,230 (seed 2), with 77,439 and 102,392 results checked |
| Walks that move a double-width half, every moving key looked up in both lanes, seeds 1 and 2 | `make test` (`top_em_half_*`) | all nine pass; the four bound-2 tests reach the two-move path once two inserts have moved the walk pointer to table 2 |
| Exact-match fill at the first failed insert, single-width random keys, default kick-out bound, commit 998eca5 | `make em-fill` | 92.77% of 65,536 slots (60,860 keys), stash 64 of 64 when the first insert failed (target 90%) |
| Exact-match fill at the first failed insert, double-width and mixed keys, commit 998eca5 | `make em-fill` | double-width: 68.47% (22,499 keys); mixed: 79.32% to 79.42% (18,237 single and 16,938 double keys); stash 64 of 64 in each |
| LPM capacity at full size, one VRF, commit 998eca5 | `make capacity` | 131,072 IPv4 prefixes, then 0.0.0.0/0 added and removed in one commit each, then 32,768 IPv6 prefixes, 1,511,608 results checked |
| 8K ACL rules over 16 sets beside 131,072 IPv4 prefixes, commit 998eca5 | `make capacity` (`acl_capacity`) | pass, 899,696 results and 160 counters per lane checked |
| Reverse-path check against the model: modes, leaf kinds, actions against every kind of result, default routes, two VRFs, repointed path lists and sets, a shrinking group, banks moved between owners, reset, RPF table errors and scrubbing, seeds 1 and 2, commit 96edac1 (this tree's RTL) | `make test` (`top_rpf_*`) | all pass; `top_rpf_mix` checks about 31,000 results under 40 batches of table changes with no key stall, and `top_rpf_repoint` found no key of either epoch on the wrong side of its commit |
| RPF node writes under 0.7 keys per cycle per lane in bursts of up to 256, both lanes, seeds 1 and 2, commit 96edac1 (this tree's RTL) | `make test` (`top_rpf_rate`) | no key stall; fills on four RPF banks at once 0.754 writes per bank per cycle (target 0.25), one-beat bursts 0.408; IPv4 and IPv6 node bursts fed by the stream 0.234 and 0.121 |
| Every top-level test at each of its seeds, commit ee9a436 (this tree but for documents) | `make test` (`top_*`) | 118 of 118 runs pass |
| Harness seed 928145094, which another process order of the testbench once drew, commit 3ca3585 (this tree but for documents) | `make test` with `+seed=928145094` added to the test's plusargs | `top_acl` passes (57,366 results checked over 62,359 cycles) and `top_rpf_mix` passes (30,720 results) |
| Check-on capacity at full size, commit a8da7d6 (this tree's RTL but for the lane controller's CPU counter fix) | `make capacity` (`rpf_capacity4`, `rpf_capacity6`) | 131,072 random IPv4 prefixes (224,509 intervals per tree) with an unmerged RPF view beside 8K rules in 16 sets: pass, 898,714 results checked in 909 s. 32,768 IPv6 prefixes the same way: pass, 228,942 results checked in 283 s. Carvings in `doc/design.rst` (Reverse-path check) |
| Full-size synthesis at 425 MHz, slow corner, commit ee9a436 (this tree's RTL and constraints), beside a coverage run | `make synth` | met with +118 ps by the layout estimate, 1,884,629 cells, 358,817 registers, in 8 min 19 s on 2 threads, 5.3 GiB at peak, the same netlist as on commit f23ce21 (`doc/timing.rst`) |
| Full-size synthesis with every unit kept as a module, commit 3ca3585 (this tree's RTL and constraints), beside a coverage run | `make synth-units` | met with +17 ps by the layout estimate, 1,912,340 cells. By ideal clocks every unit meets the clock, the worst at +147.0 ps (lane 0's LPM walk, into its next address) and the insert engine at +159.3 ps, with no negative slack; the reverse-path check +902.1 ps; 7 min 14 s on 2 threads (`doc/timing.rst`) |
| Full-size synthesis at 425 MHz, slow corner, commit 16e144e (release 1.0) | `make synth` | met with +112 ps by the layout estimate, 1,709,054 cells (4,500 of them macros), 333,711 registers, in 17 min 47 s on 4 threads of a loaded machine, 6.2 GB at peak |
| The same with every unit kept as a module, commit 16e144e (release 1.0) | `make synth-units` | met with +131 ps by the layout estimate. By ideal clocks every unit meets the clock, the worst at +93.7 ps (`u_live`, from its `live_index` input), with no negative slack. The insert engine has +226.6 ps, the answer merge +818.6 ps and the fast-reroute selectors +255.2 and +318.9 ps (`doc/timing.rst`) |
| Layout unit by unit and part by part, slow and fast corners, port delays from a register of the unit at each corner, commit ee9a436 (this tree's RTL and layout files), every row in one run | `make pnr` | 35 of 35 rows pass (every net routed, no DRC violation, setup and hold slack of 0 or more at both WC and BC, routed netlist proved equal from a reset) in 18 min 28 s beside a coverage run: 15 units with the reverse-path check, the insert engine, 18 parts of the table memory at `TABLE_SHIFT` 10 with the RPF map and set tables, and the proof of its glue. Reduced depths: the ACL counters at `TABLE_SHIFT` 3 (eight `fakeregfile_128x64`) and the liveness map at `TABLE_SHIFT` 2. The update engine is laid out at full depth with its 30 register-file macros. Lowest slack: setup WC +76.8 ps (`ar_acl_pipe`), hold WC +6.0 ps (`ar_em_engine`), setup BC +809.3 ps (`ar_tmem_cfg_profile`), hold BC +9.9 ps (`ar_tmem_rule`) (`doc/layout.rst`) |
| Netlist simulation of the whole block at `TABLE_SHIFT` 4, synthesized at the effort of `make synth`, commit ee9a436 (this tree's RTL and testbench) | `make gate-sim` | `top_smoke` passes on the 1,814,739-cell netlist (2,933 results checked over 18,837 cycles), and started from X every control output is known after reset; 12 min 42 s (`doc/gate.rst`) |
| Mutants, commit ceff736 (release 1.0) | `make mutants` (in `.ci/run`) | 77 rows, one seed each: 73 killed, 2 proved equivalent (m057, m080), 2 waived as equivalent (m001, m020). Rows m009, m010, m036, m049, m052 and m074 left the table because their lines are gone (`dv/mutants/retired.tsv`) |
| Formal proofs, CI set | `make formal-ci` | 11 of 11 passed in `.ci/run` on commit 153f616 (this tree's RTL and proofs), eight at a time beside layout and synthesis runs, the longest the wave proof in 394 s and `ar_lane_ctrl-release` in 385 s: nine k-inductions, and the insert engine's single-width move proof bounded at depth 22 with its covers, the completed move in step 21 (`doc/formal.rst`) |
| Insert engine half moves, commit 82c7f27 (this tree's RTL) | `make formal` (`ar_cuckoo_move-moves`, `-moves_cover`) | pass, bounded at 30, in 637 s; the covers reached in 259 s, the completed half move in step 29 |
| Insert engine walk of two moves, commit 82c7f27 (this tree's RTL) | `make formal-cuckoo-replace` (`ar_cuckoo_move-replace`, `-replace_cover`) | pass from a filled table at kick-out bound 2, bounded at 30, in 675 s; the covers reached in 312 s, the move that replaces the entry the previous move copied in step 29 |
| Insert engine walk of two moves against two deliberate test bugs in the moves, each in a copy of the tree, commit dda030b | `make formal-cuckoo-replace-fault` | both caught with a counterexample: f01 in step 27 by `f_move_one_owner` in 1,370 s, f02 (only the second move's copy sent empty) in step 28 by `f_move_before_break` in 1,482 s. Without a fault the proof passed in 1,736 s on the same commit (`doc/formal.rst`) |
| Line and branch coverage, every test at its first seed in Verilator, commit 7fd340a (this tree but for documents and a harness branch that no test takes), beside synthesis runs | `make coverage COVERAGE_SEEDS=first` | passes: 121 of 121 runs, 98.6% of line points (754 of 765) and 99.2% of branch points (1,053 of 1,062), every unit at 90% or more of both (the lowest `ar_table_mem` at 94.7% of lines and `ar_update_engine` at 95.2% of branches, `ar_rpf_check` at 100%), all 31 test-plan cover points hit; 44 min at 6 jobs (`doc/verification.rst`) |
| Line and branch coverage, every test at its first seed in Verilator, commit e538bb1 (the RTL and tests of release 1.0) | `make coverage COVERAGE_SEEDS=first` | 98.3% of line points (709 of 721) and 99.0% of branch points (1,026 of 1,036); every unit at 90% or more of both, the lowest `ar_table_mem` at 94.3% of lines and `ar_update_engine` at 95.2% of branches; 12 of 12 test-plan cover points hit; 100 runs in 1 h 28 min (`doc/verification.rst`) |
| Murphi models | `make model` | double-width moves with checked and keeping repairs 404,902 states in 60 s on release 1.0; commit cycle 1,371,908 states, commit messages 5,330,780 and cuckoo moves 1,253,807 on commit 998eca5; each "No error found" |

Details are in `doc/timing.rst`, `doc/layout.rst`, `doc/gate.rst`,
`doc/verification.rst`, `doc/formal.rst` and `doc/cuckoo_model.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Stream-fed route updates with the check on | A route change now writes a leaf of the destination tree and one of the RPF tree, so the node bursts that the 64-bit stream can feed (see below) carry half as many route changes per cycle when the RPF view is kept unmerged. |
| Mutant m072 survives | The release 1.0 row m072 in the scrubber (`corrected_q` loaded only outside the checked step) no longer fails its catching test `table_mem` at seed 1 on this tree, and `table_mem_scrub_pass` and `top_scrub_retry` did not fail on it either. No stronger test or equivalence proof was made in time, so it is in `MUTANT_KNOWN_OPEN`. |
| Mutant m082 survives | `cuckoo_stash_overflow` no longer kills m082 (`ar_cuckoo_stash` takes every stash hit instead of the lowest), because a doomed batch lists nothing. The mutant shows only when a key hits two stash entries. The one input found that did this was a fault of the list room check of a stash rewrite, which is fixed (row E19 of `doc/design_review.rst`), and `cuckoo_stash_race` covers it. No other legal input is known to give two hits, but no equivalence proof has been made, so m082 stays in `MUTANT_KNOWN_OPEN` (see `dv/mutants/README.rst`). |
| Cover needs of `top_rpf_mix` at other harness seeds | A probe of 35 harness seeds, run on the tree before the test kept its traffic on until its minimum, found 2 at which the test missed one of its own cover needs (such as 100 mark actions on a failed check). Those seeds were not run again on this tree, and no seed that the project runs is among them. |
| No hold check on the key and liveness inputs | The rule that a source holds its valid and payload until ready is asserted on the update stream and the AXI4-Lite AW, W and AR channels (`rtl/check/ar_port_chk.sv`), but not on `key_valid` and the key fields or on the liveness port, whose checkers only count what the units accept. |
| Layout of the table memory | The table memory is laid out in 18 parts at `TABLE_SHIFT` 10, because it does not fit the flow in one piece. Its glue (700 cells, 17 registers, the logic of `ar_tmem_rpf` included) is proved with every part as a black box but not laid out, because placing it would need an abstract view of every part, which the flow does not build here. A path from one part to another through the glue is timed only by `make synth`. |
| Layout depths | The ACL counters are laid out at 1,024 counters in eight `fakeregfile_128x64` (`TABLE_SHIFT` 3), not at the chip's 8,192 in 64 macros, which were not tried with the macro rows and pin keepout that made the smaller one route. The liveness map is laid out at 1,024 bits so that its proof finishes in minutes. Paths between units are timed only by `make synth`. The router lists a few M5 shorts between supply stripes and the pin keepouts of the macro units (2 in the counters, 5 in the update engine) outside its violation count; 3 of the 5 are explained by stripes that cross a keepout, and the sign-off check finds no violation in either unit (`doc/layout.rst`, Register-file macros). |
| Timing margin | By ideal clocks in `make synth-units` every unit meets the clock, but lane 0's LPM walk (+147.0 ps, into its next address) is below the 150 ps once asked for, which the routed results have replaced, and the whole build's layout estimate in that run has +17 ps. The selector's score additions are written with prefix carries, yet synthesis maps them to full-adder chains (`doc/timing.rst`). |
| Equivalence and netlist simulation | The netlist of the whole block (`make equiv-gate`) has not been proved, because at 1.6 million cells it is far past what the checker takes in one piece, and `make equiv-units` has not been run again on release 1.0 or this tree (its figures in `doc/gate.rst` are from older RTL). Every routed unit and part is proved by `make pnr`. `make gate-sim` runs `top_smoke` at its first seed only, and register bits that synthesis turns into constants do not start from X there. |
| Completion waits for both lanes | A quad read that one lane answered is still performed by the other lane in a free cycle, and that lane's next commit wave waits behind it. Under bursts on both lanes a batch of walking inserts is therefore bounded by each lane's own idle cycles, for one insert walking ten steps at kick-out bound 10 by cycle a + 12,068 (28.4 us), and for two such inserts by a + 50,692 (119 us), counted from the first beat of the batch's first exact-match message (`doc/interface.rst`, Waits of an insert). `top_em_burst_both` checks every record against the bound, and its worst batches took about a third of theirs. |
| Insert engine formal proof | The proofs run at small sizes (16 slots per table, 4 key bits, single-width messages) with idle lanes and are bounded. At kick-out bound 1, `ar_cuckoo_move-single` (depth 22, `make formal-ci`) reaches a completed single-width move in step 21, and `ar_cuckoo_move-moves` (depth 30, `make formal` only) a completed half move in step 29. At bound 2 from a filled table, `ar_cuckoo_move-replace` (depth 30, `make formal-cuckoo-replace`) reaches the move that replaces the entry the previous move copied in step 29, and `f_move_before_break` holds on it. The deliberate test bugs of `make formal-cuckoo-replace-fault` were last run at depth 29 on commit dda030b. Walks of three moves or more, and walks of two moves by a later message of the batch, are checked only by the simulation twins such as `a_move_before_break`. |
| Double-width model | `model/cuckoo_wide.m` sends quad reads through one lane and limits the walk's start pointer to two values to stay within five minutes (`doc/cuckoo_model.rst`). |
| Orphan halves and class counts | A key whose half was cleared while unreadable in both lanes still counts against its class until its orphan half is repaired, also if the key is inserted again, so a class limit can refuse an insert in between (`doc/interface.rst`, Repairs). This is reasoned from the specification and not tested. |
| Read order in `top_em_ecc_walk` | The test assumes that the engine issues a walk step's reads in the table order of the occupants, which the specification does not state. A different order would make the test weaker, not fail it. |
| Rule copy per candidate | Which of the four rule copies serves which leaf candidate is not specified, so `top_ecc_tables` damages all four alike and does not check the choice of copy. |
| Interrupt clear in an event's cycle | `top_irq` checks a cause that is present in every cycle through its clear, but cannot tell a one-cycle event lost in the cycle of its `IRQ_STATUS` clear from one just before it, because the specification gives no cycle for either. |
| 8K ACL rules in one rule set | The harness's rule compiler places no draw of 4K or 8K rules of the test shapes in one set at full size, and 1 of 20 at 2K, always for lack of depth (`make acl-compile-stats`). So `top_acl_8k` (full size, outside CI) fails at load and is in `KNOWN_FAIL`. 8K rules over 16 sets compile (17 of 20 draws, 15 of 20 beside the IPv4 table) and are tested. Whether the instruction format can hold every 8K-rule set is not shown. |
| Check-on capacity for disjoint IPv4 prefixes | 128K IPv4 prefixes that touch nowhere give 262,145 intervals, one more than a tree of the root and five columns holds, so the destination tree and its unmerged RPF view each need a sixth level with leaves in three 16K banks. No carving then leaves the ACL room for 8K rules in 16 sets: at the carving of `make capacity` the tree does not fit, and at the best carving for six levels (44K ACL words, none in column 6) only 8 of the 16 sets compile. So `top_rpf_disjoint4` (full size, outside CI) fails at its load and is in `KNOWN_FAIL`. 128K random prefixes fit (`make capacity`). |
| Counter reads under an unbroken stream of hits | Every hit uses the counter RAM's one read port, so a counter read waits for a cycle without a hit. With the offered traffic in bursts of at most 256 keys, that is the burst plus the 32-entry slip FIFO (`doc/interface.rst`, Hit counters), but an unbroken stream would hold it without bound. |
| Stream-fed node writes below one every four cycles | The 64-bit update stream carries an IPv4 node in four beats plus a header beat per burst and an IPv6 node in seven or eight, so bursts fed by the stream reach 0.242 (IPv4) and 0.123 (IPv6) node writes per cycle. This is a conflict between the channel width and the node size in the requirements. Fills reach the per-bank target. |
| Scrub walk | Scrub reads are at least five cycles apart, and a waiting write-back holds operations and waves off its RAM for a few cycles. |
| Scrub race minimum in `table_mem` | The unit test asks for at least 10 scrub races per seed, and seed 1 reaches exactly 10, so a change of the random sequence or a new seed can fail the test without a design fault. |
| Formal CI time limit under load | In one run of the test command on this tree, made while a coverage run, a synthesis run and two proofs of other work shared the eight cores (load average about 19), the wave proof and `ar_lane_ctrl-release` ran past their limit of 1,800 s and failed it. The limit assumes a core per proof (`doc/formal.rst`); in the next run they took 1,184 s and 1,122 s. |
| CI time on two cores | The test command of release 1.0 took 78 min 36 s on two otherwise idle cores (Measured results). On this tree it was not run on two cores. Its eight-core run used 12,289 s of CPU time, which on two cores would be about 102 minutes, over the 90 asked for, although CPU time on a loaded machine overstates it. The new parts are the nine `top_rpf_*` runs, the `rpf` and `csr_errors` unit tests with their Verilator builds (`csr_errors` alone runs 526 s in Verilator), 16 mutant rows and the insert engine's home-read case. |
| Repeated code | The tile loops of `ar_ram_sp` and `ar_ram_1r1w` still have the same shape, and the fakeregfile behavioural models repeat each other. The double-width Murphi model (`model/cuckoo_wide.m`) repeats the lane and queue rules of `model/cuckoo.m`, because each model is one file. The pin column scan of `syn/pnr/macro_pin_keepout.tcl` repeats that of `syn/pnr/macro_rows.tcl`. |
| Formal assumption | The failover bound proof assumes that the resolver reads the liveness map at its stage after issue. |
