// Top-level tests of rule-word errors, the member-row copies and the interrupt pin

#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "ar_frr.h"
#include "ar_model_acl.h"
#include "ar_tests.h"
#include "ar_tests_em.h"

namespace ar {

namespace {

constexpr int kSetOne = 3;   // root leaf with one candidate
constexpr int kSetFour = 5;  // root leaf with three valid candidates and one invalid
constexpr int kRuleAny = 37;
constexpr int kRuleCpu = 41;
constexpr int kRuleDeny = 43;
constexpr int kRuleUnused = 45;
constexpr int kRuleLast = 47;
constexpr int kOneRowPath = 8;
constexpr int kOneRowGroup = 4;
constexpr int kOneRow = 16;

constexpr uint32_t kRegFoOverflow = 0x0C4;
constexpr uint32_t kRegFoLo = 0x0C8;
constexpr uint32_t kRegFoHi = 0x0CC;

constexpr uint32_t kIrqCompletion = 1u << 0;
constexpr uint32_t kIrqUpdError = 1u << 1;
constexpr uint32_t kIrqDbe = 1u << 2;
constexpr uint32_t kIrqSbe = 1u << 3;
constexpr uint32_t kIrqLogNotEmpty = 1u << 4;
constexpr uint32_t kIrqLogOverflow = 1u << 5;
constexpr uint32_t kIrqInsertFail = 1u << 6;
constexpr uint32_t kIrqAll = 0x7F;

Word leaf_word(const std::vector<std::pair<bool, int>>& candidates) {
  Word root;
  root.set(0, 2, 3);
  for (size_t j = 0; j < candidates.size(); j++) {
    auto [valid, rule] = candidates[j];
    root.set(32 + 14 * static_cast<int>(j), 14,
             (valid ? 1u << 13 : 0u) | static_cast<uint32_t>(rule));
  }
  return root;
}

void write_rule(Bench& bench, int number, const AclRule& rule) {
  bench.rewrite(kTabAclRule, number, acl_rule_word(rule), false, (kRuleBits + 63) / 64);
}

// Set 3 is a leaf naming rule 37 alone. Set 5 is a leaf naming rules 47, 41
// and 43, with an invalid candidate that names rule 45 in between.
void write_rule_sets(Bench& bench) {
  AclRule any;
  AclRule cpu;
  cpu.e_value = 1;
  cpu.e_mask = 1;
  cpu.action = kAclToCpu;
  cpu.value = 5;
  AclRule deny;
  deny.action = kAclDeny;
  write_rule(bench, kRuleAny, any);
  write_rule(bench, kRuleCpu, cpu);
  write_rule(bench, kRuleDeny, deny);
  write_rule(bench, kRuleUnused, deny);
  write_rule(bench, kRuleLast, any);
  bench.rewrite(kTabAclRoot, kSetOne, leaf_word({{true, kRuleAny}}), false, 8);
  bench.rewrite(kTabAclRoot, kSetFour,
                leaf_word({{true, kRuleLast}, {true, kRuleCpu}, {false, kRuleUnused},
                           {true, kRuleDeny}}),
                false, 8);
  bench.model().set_acl_rules(bench.open_epoch(), kSetOne, AclRuleList{{kRuleAny, any}});
  bench.model().set_acl_rules(bench.open_epoch(), kSetFour,
                              AclRuleList{{kRuleCpu, cpu}, {kRuleDeny, deny}, {kRuleLast, any}});
}

// The small FIB plus a group of one row, three VRFs, IPv4 and IPv6 profiles
// with the two rule sets, and a profile without LPM that only the ACL and the
// default unit answer
void checks_open(Bench& bench, std::shared_ptr<EccPlan> plan) {
  bench.set_rate(0.7, 16);
  bench.set_key_source([&bench, plan](int lane, Key& key) {
    (void)lane;
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.port = static_cast<int>(bench.random(kPorts));
    if (!plan->focus.empty() && bench.chance(0.6)) {
      auto [addr, v6] = plan->focus[bench.random(plan->focus.size())];
      key.vrf = plan->vrf;
      key.profile = v6 ? 1 : (bench.chance(0.8) ? 0 : 3);
      bench.place_address(key, v6 ? 8 : 16, v6, addr);
      return true;
    }
    key.vrf = bench.chance(0.6) ? plan->vrf : plan->others[bench.random(plan->others.size())];
    key.profile = static_cast<int>(bench.random(4));
    bench.aim(key);
    return true;
  });
  bench.set_acl_leaf([](int set, uint64_t) {
    if (set == kSetOne) return std::vector<int>{kRuleAny};
    if (set == kSetFour) return std::vector<int>{kRuleLast, kRuleCpu, kRuleDeny};
    return std::vector<int>{};
  });

  // Only the links of pairs 0 to 15 come up, which takes 32 events
  // rather than the 4,096 of the shared opening
  bench.wait_cycles(1);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then_do([&bench, plan]() {
    SmallFib::write(bench);
    std::array<int, 4> pairs = {12, 13, 14, 15};
    std::shuffle(pairs.begin(), pairs.end(), bench.rng());
    bench.word(kTabMember, kOneRow, member_word(pairs), false);
    bench.word(kTabGroup, kOneRowGroup, group_word(true, kOneRow, 0), false);
    bench.word(kTabPath, kOneRowPath, path_word(true, kOneRowGroup), false);

    write_profile(bench, 0, {true, false, 16, {kSrcLpm, kSrcAcl, 0}, kSetOne}, false);
    // ACL key byte 36 is header byte 5 unmasked, so rule 41 matches half the keys
    auto words = profile_words(bench, {true, true, 8, {kSrcLpm, kSrcAcl, 0}, kSetFour});
    words[0].set(438, 6, 5);
    words[2].set(0, 8, 0xFF);
    for (int w = 0; w < 3; w++) bench.word(kTabProfile, 4 + w, words[w], false);
    write_profile(bench, 2, {false, false, 16, {kSrcAcl, 0, 0}, kSetOne}, false);
    write_profile(bench, 3, {true, false, 16, {kSrcLpm, 0, 0}}, false);
    bench.word(kTabResultCfg, 0, result_cfg_word(1, 0, 4, 0), false);
    write_rule_sets(bench);

    std::vector<int> vrfs = plan->others;
    vrfs.push_back(plan->vrf);
    for (int vrf : vrfs) {
      bench.route_add(vrf, false, 0, 0, make_result(kKindPath, 1));
      bench.route_add(vrf, true, 0, 0, make_result(kKindPath, 2));
      for (int i = 0; i < 40; i++) {
        bench.route_add(vrf, false, random_bits(bench) & width_mask(false),
                        8 + static_cast<int>(bench.random(25)), SmallFib::result(bench));
      }
      for (int i = 0; i < 8; i++) {
        bench.route_add(vrf, false, random_bits(bench) & width_mask(false),
                        12 + static_cast<int>(bench.random(12)),
                        make_result(kKindPath, kOneRowPath));
      }
      for (int i = 0; i < 16; i++) {
        bench.route_add(vrf, true, random_bits(bench), 16 + static_cast<int>(bench.random(100)),
                        SmallFib::result(bench));
      }
    }
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
  bench.then_do([&bench]() {
    for (int pair = 0; pair < SmallFib::kPairs; pair++) {
      bench.live_script(primary_link(pair), 1);
      bench.live_script(backup_link(pair), 1);
    }
  });
  bench.then([&bench]() { return bench.live_script_left() == 0; });

  // The scrubber would add reports of its own
  bench.then_do([&bench]() {
    bench.axi_write(kRegScrubInterval, 0);
    bench.expect_register(kRegScrubInterval, 0, "SCRUB_INTERVAL");
    bench.set_keys(true);
  });
  bench.wait_cycles(100);
}

// Phases here need a few hundred keys per lane, not the thousands of top_ecc
EccPhase short_phase(const std::string& name) {
  EccPhase phase;
  phase.name = name;
  phase.damaged_cycles = 500;
  phase.repaired_cycles = 300;
  return phase;
}

// Hit counters of every rule in use against the model, in both lanes
void expect_rule_counters(Bench& bench) {
  bench.wait_drained();
  for (int lane = 0; lane < kLanes; lane++) {
    for (int rule : {kRuleAny, kRuleCpu, kRuleDeny, kRuleLast}) {
      auto done = std::make_shared<bool>(false);
      bench.then_do([&bench, lane, rule, done]() {
        uint64_t expected = bench.model().acl_hits(lane, rule);
        bench.log("lane " + std::to_string(lane) + " rule " + std::to_string(rule) + " hits " +
                  std::to_string(expected) + " expected");
        indirect_read(bench, lane, kTabAclCount, rule,
                      [&bench, lane, rule, expected, done](const Indirect& seen) {
                        Word want;
                        want.part[0] = expected;
                        check_indirect(bench, seen, lane, kTabAclCount, rule, want, 1,
                                       "rule hits");
                        *done = true;
                      });
      });
      bench.then([done]() { return *done; });
    }
  }
}

std::vector<std::pair<Site, Word>> every_rule_copy(int lane, int rule, const Word& mask) {
  std::vector<std::pair<Site, Word>> flips;
  for (int copy = 0; copy < kRuleCopies; copy++) flips.push_back({{lane, kTabAclRule, rule, copy}, mask});
  return flips;
}

void test_ecc_tables(Bench& bench) {
  auto plan = std::make_shared<EccPlan>();
  bench.set_min_results(3000);
  bench.set_max_cycles(600000);
  checks_open(bench, plan);

  ecc_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase = short_phase("rule 37, corrected, lane 0, probed");
    phase.flips = every_rule_copy(0, kRuleAny, bits_mask({100}));
    phase.probe = true;
    phase.min_corrected = 60;
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase = short_phase("rule 37, uncorrectable, lane 1, probed");
    phase.flips = every_rule_copy(1, kRuleAny, bits_mask({200, 230}));
    phase.probe = true;
    phase.min_punts = 60;
    return phase;
  });
  expect_rule_counters(bench);
  ecc_phase(bench, plan, EccPhase::kShadow, []() {
    EccPhase phase = short_phase("rule 47, a valid candidate that never wins, uncorrectable, lane 0, rewritten in shadow");
    phase.flips = every_rule_copy(0, kRuleLast, bits_mask({5, 60}));
    phase.min_punts = 30;
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase = short_phase("rule 45, named only by an invalid candidate, uncorrectable, lane 1");
    phase.flips = every_rule_copy(1, kRuleUnused, bits_mask({64, 65}));
    phase.min_healed = 0;
    phase.watched = {{{1, kTabAclRule, kRuleDeny, 0}, 30}};
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase = short_phase("rule 41, corrected in its last segment, both lanes");
    phase.flips = every_rule_copy(0, kRuleCpu, bits_mask({350}));
    auto other = every_rule_copy(1, kRuleCpu, bits_mask({370}));
    phase.flips.insert(phase.flips.end(), other.begin(), other.end());
    phase.min_corrected = 60;
    return phase;
  });
  expect_rule_counters(bench);
  bench.then_do([&bench, plan]() {
    if (plan->phases != 5) bench.fail("only " + std::to_string(plan->phases) + " of 5 phases ran");
  });
  close_test(bench);
}

// A row of group 1 or group 3, which the walks of paths 1 and 5 or 3 and 7 use
int group_row(Bench& bench, int group) {
  return 4 * group + static_cast<int>(bench.random(4));
}

void test_fib_copy(Bench& bench) {
  auto plan = std::make_shared<EccPlan>();
  bench.set_min_results(3000);
  bench.set_max_cycles(600000);
  checks_open(bench, plan);

  // Damage in copy 1 reaches only walks whose partner row it is
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    int row = group_row(bench, 3);
    EccPhase phase = short_phase("member row " + std::to_string(row) + " copy 1, corrected, lane 0, probed");
    phase.flips = {{{0, kTabMember, row, 1}, bits_mask({45})}};
    phase.probe = true;
    phase.min_corrected = 10;
    phase.watched = {{{0, kTabMember, row, 0}, 10}};
    plan->focus = addresses_to_paths(bench, plan->vrf, {3, 7});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    int row = group_row(bench, 1);
    EccPhase phase = short_phase("member row " + std::to_string(row) + " copy 1, uncorrectable, lane 1, probed");
    phase.flips = {{{1, kTabMember, row, 1}, bits_mask({3, 59})}};
    phase.probe = true;
    phase.min_punts = 10;
    phase.watched = {{{1, kTabMember, row, 0}, 10}};
    plan->focus = addresses_to_paths(bench, plan->vrf, {1, 5});
    return phase;
  });

  // Damage in copy 0 reaches only walks whose hashed row it is, and indirect reads
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    int row = group_row(bench, 3);
    EccPhase phase = short_phase("member row " + std::to_string(row) + " copy 0, uncorrectable, lane 0, probed");
    phase.flips = {{{0, kTabMember, row, 0}, bits_mask({70, 100})}};
    phase.probe = true;
    phase.min_punts = 10;
    phase.watched = {{{0, kTabMember, row, 1}, 10}};
    plan->focus = addresses_to_paths(bench, plan->vrf, {3, 7});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kShadow, [&bench, plan]() {
    int row = group_row(bench, 1);
    EccPhase phase = short_phase("member row " + std::to_string(row) +
                 " copy 0, corrected, lane 1, rewritten in shadow");
    phase.flips = {{{1, kTabMember, row, 0}, bits_mask({150})}};
    phase.min_corrected = 10;
    phase.watched = {{{1, kTabMember, row, 1}, 10}};
    plan->focus = addresses_to_paths(bench, plan->vrf, {1, 5});
    return phase;
  });

  // A group of one row never reads copy 1
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase = short_phase("row of a one-row group, copy 1, uncorrectable, lane 0");
    phase.flips = {{{0, kTabMember, kOneRow, 1}, bits_mask({0, 1})}};
    phase.min_healed = 0;
    phase.watched = {{{0, kTabMember, kOneRow, 0}, 10}};
    plan->focus = addresses_to_paths(bench, plan->vrf, {kOneRowPath});
    return phase;
  });

  // The two copies of one row damaged differently
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    int row = group_row(bench, 3);
    EccPhase phase = short_phase("member row " + std::to_string(row) +
                 " uncorrectable in copy 0 and corrected in copy 1, lane 1");
    phase.flips = {{{1, kTabMember, row, 0}, bits_mask({10, 20})},
                   {{1, kTabMember, row, 1}, bits_mask({130})}};
    phase.min_punts = 10;
    phase.min_corrected = 10;
    plan->focus = addresses_to_paths(bench, plan->vrf, {3, 7});
    return phase;
  });

  bench.then_do([&bench, plan]() {
    if (plan->phases != 6) bench.fail("only " + std::to_string(plan->phases) + " of 6 phases ran");
  });
  close_test(bench);
}

// Interrupt pin

// What the pin must show: the status bits that the test knows are set, the
// enables it wrote, and from which cycle on that holds. A register write or
// an event in flight disarms the check until it has settled.
struct IrqWatch {
  uint32_t status = 0;
  uint32_t enable = 0;
  bool armed = false;
  uint64_t from = 0;
  uint64_t checked = 0;
  uint64_t high = 0;
  int steps = 0;
};

void irq_disarm(Bench& bench, std::shared_ptr<IrqWatch> watch) {
  bench.then_do([watch]() { watch->armed = false; });
}

// IRQ_STATUS must read `status` exactly, and the pin must follow from then on
void irq_expect(Bench& bench, std::shared_ptr<IrqWatch> watch, uint32_t status,
                const std::string& what) {
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, watch, status, what]() {
    watch->armed = false;
    bench.axi_read(kRegIrqStatus, [&bench, watch, status, what](uint32_t seen) {
      if (seen != status) {
        char text[160];
        snprintf(text, sizeof text, "IRQ_STATUS %02x, expected %02x (%s)", seen, status,
                 what.c_str());
        bench.fail(text);
      }
      watch->status = status;
      watch->armed = true;
      watch->from = bench.now() + 2;
      watch->steps++;
    });
  });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.wait_cycles(6);
}

// A write of IRQ_ENABLE or IRQ_STATUS. `kept` are status bits whose cause
// is still present, so the clear does not hold for them.
void irq_write(Bench& bench, std::shared_ptr<IrqWatch> watch, uint32_t addr, uint32_t value,
               uint32_t kept = 0) {
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, watch, addr, value, kept]() {
    watch->armed = false;
    bench.axi_write(addr, value, [&bench, watch, addr, value, kept](uint32_t) {
      if (addr == kRegIrqEnable) {
        watch->enable = value;
      } else {
        watch->status &= ~value | kept;
      }
      watch->armed = true;
      watch->from = bench.now() + 2;
    });
  });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.wait_cycles(6);
}

// One cause: masked it must leave the pin low, enabled alone it must raise
// it, and a write of 1 must clear it
void irq_cause(Bench& bench, std::shared_ptr<IrqWatch> watch, uint32_t bit,
               const std::string& name, std::function<void()> provoke,
               std::function<void()> settle, uint32_t side = 0) {
  irq_write(bench, watch, kRegIrqEnable, kIrqAll & ~bit);
  irq_disarm(bench, watch);
  bench.then_do([&bench, name]() { bench.log("interrupt cause: " + name); });
  bench.then_do(provoke);
  settle();
  irq_expect(bench, watch, bit | side, name + ", masked");
  if (side) {
    irq_write(bench, watch, kRegIrqStatus, side);
    irq_expect(bench, watch, bit, name + ", masked, other bits cleared");
  }
  irq_write(bench, watch, kRegIrqEnable, bit);
  irq_expect(bench, watch, bit, name + ", enabled");
  irq_write(bench, watch, kRegIrqEnable, kIrqAll);
  irq_write(bench, watch, kRegIrqStatus, bit);
  irq_expect(bench, watch, 0, name + ", cleared");
}

void test_irq(Bench& bench) {
  auto watch = std::make_shared<IrqWatch>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto setup = std::make_shared<ExactSetup>();
  const int vrf = setup->vrfs[0];
  bench.set_min_results(500);
  bench.set_max_cycles(400000);
  bench.set_live_rate(0.0);
  bench.set_rate(0.5, 8);

  bench.on_cycle([&bench, watch]() {
    if (bench.irq()) watch->high++;
    if (!watch->armed || bench.now() < watch->from) return;
    int expected = (watch->status & watch->enable) != 0;
    watch->checked++;
    if (bench.irq() != expected) {
      char text[160];
      snprintf(text, sizeof text, "irq %d, expected %d with IRQ_STATUS %02x and IRQ_ENABLE %02x",
               bench.irq(), expected, watch->status, watch->enable);
      bench.fail(text);
      watch->armed = false;
    }
  });

  // After every reset the registers are zero, and the first access, offered
  // in the first cycle after reset and taken in the third, is a write of
  // IRQ_ENABLE that must hold
  auto first_writes = std::make_shared<int>(0);
  bench.on_reset([&bench, watch, first_writes, plane]() {
    plane->reset();
    watch->armed = false;
    watch->status = 0;
    watch->enable = 0;
    bench.axi_write(kRegIrqEnable, kIrqLogNotEmpty, [&bench, watch, first_writes](uint32_t) {
      uint64_t release = bench.reset_release();
      if (bench.axi_offered() != release || bench.axi_taken() != release + 2) {
        bench.fail("IRQ_ENABLE write after reset offered in cycle " +
                   std::to_string(bench.axi_offered()) + " and taken in cycle " +
                   std::to_string(bench.axi_taken()) + ", expected offered in cycle " +
                   std::to_string(release) + " and taken in cycle " + std::to_string(release + 2));
      }
      (*first_writes)++;
      watch->enable = kIrqLogNotEmpty;
      watch->armed = true;
      watch->from = bench.now() + 2;
    });
    bench.expect_register(kRegIrqEnable, kIrqLogNotEmpty, "IRQ_ENABLE written right after reset");
    bench.expect_register(kRegIrqStatus, 0, "IRQ_STATUS after reset");
  });

  // Exact-match tables and profiles, and no liveness events, so the
  // failover log stays empty
  bench.set_key_source([&bench, setup](int, Key& key) {
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.port = static_cast<int>(bench.random(kPorts));
    key.vrf = setup->vrfs[bench.random(setup->vrfs.size())];
    key.profile = static_cast<int>(bench.random(kProfiles));
    bench.aim(key);
    return true;
  });
  auto tables = [&bench, plane, setup]() { write_exact_tables(bench, *plane, *setup); };
  bench.wait_cycles(1);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, tables]() {
    bench.expect_register(kRegIrqEnable, 0, "IRQ_ENABLE after reset");
    bench.expect_register(kRegIrqStatus, 0, "IRQ_STATUS after reset");
    bench.axi_write(kRegScrubInterval, 0);
    tables();
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
  irq_expect(bench, watch, kIrqCompletion, "after the first commit");
  irq_write(bench, watch, kRegIrqStatus, kIrqAll);
  irq_expect(bench, watch, 0, "after a write of every bit");

  // Completion
  irq_cause(
      bench, watch, kIrqCompletion, "completion",
      [&bench]() {
        bench.word(kTabAdj, 3, word_of(bench.next()), true);
        bench.commit();
      },
      [&bench]() { bench.wait_completions(); });

  // Update error, whose aborted commit also adds a record
  irq_cause(
      bench, watch, kIrqUpdError, "update error",
      [&bench]() {
        Beat beat;
        beat.data = msg_header(kMsgCommit, 0, 0, 0, 17);
        beat.last = true;
        CommitOptions options;
        options.replace = {beat};
        options.error_code = kErrCommitCount;
        bench.commit(options);
      },
      [&bench]() { bench.wait_completions(); }, kIrqCompletion);

  // Insert failed, at a class limit of zero, with the batch's record
  irq_cause(
      bench, watch, kIrqInsertFail, "insert failed",
      [&bench, plane, setup]() {
        int key_class = setup->profiles[0].key_class;
        plane->class_limit(key_class, 0, true);
        plane->insert(new_item(bench, *plane, *setup, 0), 0);
        plane->commit();
        plane->class_limit(key_class, 0, false);
      },
      [&bench]() { bench.wait_completions(); }, kIrqCompletion);

  // Table errors from keys, in the first VRF's binding in lane 1
  auto damage = [&bench, vrf](const Word& mask) {
    return [&bench, vrf, mask]() {
      bench.store().flip({1, kTabVrfBind, vrf, 0}, mask, bench.current_epoch());
    };
  };
  auto keys_then_repair = [&bench]() {
    bench.then([&bench]() { return bench.store().flips_pending() == 0; });
    bench.wait_cycles(4);
    bench.then_do([&bench]() { bench.set_keys(true); });
    bench.wait_cycles(300);
    bench.wait_drained();
  };
  auto repair = [&bench, vrf, watch]() {
    irq_disarm(bench, watch);
    bench.then_do([&bench, vrf]() {
      bench.word(kTabVrfBind, vrf, bench.store().word(kTabVrfBind, vrf), false);
      bench.commit();
    });
    bench.wait_completions();
    irq_write(bench, watch, kRegIrqStatus, kIrqCompletion);
    irq_expect(bench, watch, 0, "after the repair");
  };
  irq_cause(bench, watch, kIrqDbe, "uncorrectable table error", damage(bits_mask({0, 2})),
            keys_then_repair);
  repair();
  irq_cause(bench, watch, kIrqSbe, "corrected table error", damage(bits_mask({1})),
            keys_then_repair);
  repair();

  // Failover log: bit 4 is set again while the log holds an entry, so a
  // clear in that state does not hold, and holds once the log is read out
  irq_write(bench, watch, kRegIrqEnable, kIrqAll & ~kIrqLogNotEmpty);
  irq_disarm(bench, watch);
  bench.then_do([&bench]() { bench.live_script(100, 1); });
  bench.then([&bench]() { return bench.live_script_left() == 0; });
  bench.wait_cycles(8);
  irq_expect(bench, watch, kIrqLogNotEmpty, "failover entry, masked");
  irq_write(bench, watch, kRegIrqEnable, kIrqLogNotEmpty);
  irq_expect(bench, watch, kIrqLogNotEmpty, "failover entry, enabled");
  irq_write(bench, watch, kRegIrqStatus, kIrqLogNotEmpty, kIrqLogNotEmpty);
  irq_expect(bench, watch, kIrqLogNotEmpty, "failover entry still in the log after the clear");
  bench.then_do([&bench]() {
    bench.axi_read(kRegFoLo, [&bench](uint32_t value) {
      if (value != ((1u << 31) | (1u << 12) | 100u)) bench.fail("FO_LO does not hold bit 100 up");
    });
    bench.axi_read(kRegFoHi, [](uint32_t) {});
  });
  irq_write(bench, watch, kRegIrqStatus, kIrqLogNotEmpty);
  irq_expect(bench, watch, 0, "failover log read out and cleared");

  // Overflow: 65 changes without a read lose one entry
  irq_write(bench, watch, kRegIrqEnable, kIrqAll & ~(kIrqLogNotEmpty | kIrqLogOverflow));
  irq_disarm(bench, watch);
  bench.then_do([&bench]() {
    for (int i = 0; i < 65; i++) bench.live_script(200 + i, 1);
  });
  bench.then([&bench]() { return bench.live_script_left() == 0; });
  bench.wait_cycles(8);
  irq_expect(bench, watch, kIrqLogNotEmpty | kIrqLogOverflow, "failover log overflow, masked");
  irq_write(bench, watch, kRegIrqEnable, kIrqLogOverflow);
  irq_expect(bench, watch, kIrqLogNotEmpty | kIrqLogOverflow, "failover log overflow, enabled");
  irq_write(bench, watch, kRegIrqStatus, kIrqLogOverflow);
  irq_expect(bench, watch, kIrqLogNotEmpty, "overflow cleared, log still full");
  bench.then_do([&bench]() { bench.axi_write(kRegFoOverflow, 1u << 31); });
  irq_write(bench, watch, kRegIrqStatus, kIrqLogNotEmpty);
  irq_expect(bench, watch, 0, "failover log emptied");

  // A reset with an enabled interrupt pending, in mid-traffic and with a
  // commit on the stream
  irq_write(bench, watch, kRegIrqEnable, kIrqAll);
  irq_disarm(bench, watch);
  bench.then_do([&bench]() { bench.live_script(300, 1); });
  bench.then([&bench]() { return bench.live_script_left() == 0; });
  bench.wait_cycles(8);
  irq_expect(bench, watch, kIrqLogNotEmpty, "failover entry before the reset");
  bench.then_do([&bench]() {
    if (!bench.irq()) bench.fail("irq low before the reset");
    bench.set_keys(true);
    for (int i = 0; i < 12; i++) {
      bench.word(kTabAdj, static_cast<int>(bench.random(16)), word_of(bench.next()), true);
    }
    bench.commit();
  });
  bench.wait_cycles(150);
  bench.then_do([&bench, watch]() {
    watch->armed = false;
    bench.log("reset in mid-traffic");
    bench.request_reset(3);
  });
  bench.wait_cycles(2);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench]() {
    bench.set_keys(false);
    bench.set_live_rate(0.0);
  });
  bench.then([&bench]() { return bench.keys_idle(); });
  bench.then_do([&bench, tables]() {
    tables();
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
  irq_expect(bench, watch, kIrqCompletion, "first commit after the reset");
  irq_write(bench, watch, kRegIrqStatus, kIrqCompletion);

  // The enable written in the first cycle still holds
  irq_disarm(bench, watch);
  bench.then_do([&bench]() { bench.live_script(301, 1); });
  bench.then([&bench]() { return bench.live_script_left() == 0; });
  bench.wait_cycles(8);
  irq_expect(bench, watch, kIrqLogNotEmpty, "failover entry after the reset");
  bench.then_do([&bench]() {
    if (!bench.irq()) bench.fail("irq low with the enable written right after reset");
    bench.axi_write(kRegFoOverflow, 1u << 31);
  });
  irq_write(bench, watch, kRegIrqStatus, kIrqLogNotEmpty);
  irq_expect(bench, watch, 0, "failover log emptied after the reset");

  // A last stretch of traffic to reach the result count
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(400);
  bench.wait_drained();
  bench.then_do([&bench, watch, first_writes]() {
    char text[160];
    snprintf(text, sizeof text, "pin checked in %llu cycles, high in %llu, %d status checks",
             static_cast<unsigned long long>(watch->checked),
             static_cast<unsigned long long>(watch->high), watch->steps);
    bench.log(text);
    if (*first_writes != 1) bench.fail("no IRQ_ENABLE write right after the reset");
  });
  close_exact(bench, plane);
}

}  // namespace

bool run_check_test(Bench& bench, const std::string& name) {
  if (name == "ecc_tables") return test_ecc_tables(bench), true;
  if (name == "fib_copy") return test_fib_copy(bench), true;
  if (name == "irq") return test_irq(bench), true;
  return false;
}

}  // namespace ar
