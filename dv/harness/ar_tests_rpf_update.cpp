// Top-level tests of the reverse-path check under table updates

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "ar_tests.h"

namespace ar {

namespace {

constexpr int kVrf = 9;
constexpr int kAclSet = 1;
constexpr int kAclRule = 40;

// Prefixes and addresses

struct Prefix {
  bool v6 = false;
  u128 addr = 0;
  int len = 0;
};

u128 host_bits(bool v6, int len) {
  int width = v6 ? 128 : 32;
  if (len <= 0) return width_mask(v6);
  if (len >= width) return 0;
  return (static_cast<u128>(1) << (width - len)) - 1;
}

Prefix random_prefix(Bench& bench, bool v6, int shortest, int longest) {
  Prefix prefix;
  prefix.v6 = v6;
  prefix.len = shortest + static_cast<int>(bench.random(longest - shortest + 1));
  prefix.addr = random_bits(bench) & width_mask(v6) & ~host_bits(v6, prefix.len);
  return prefix;
}

u128 address_in(Bench& bench, const Prefix& prefix) {
  return prefix.addr | (random_bits(bench) & host_bits(prefix.v6, prefix.len));
}

// Table words

std::vector<int> port_run(int first, int count) {
  std::vector<int> ports;
  for (int i = 0; i < count; i++) ports.push_back(first + i);
  return ports;
}

Word map_word(bool valid, bool is_default, int set) {
  return word_of(rpf_map_entry(valid, is_default, set));
}

// Profiles: the destination at lpm_offset and the source at rpf.offset
struct CheckProfile {
  bool v6 = false;
  int lpm_offset = 16;
  RpfProfile rpf;
  int acl_set = -1;
};

CheckProfile check_profile(bool v6, int mode, int action, bool allow_default, int queue) {
  CheckProfile spec;
  spec.v6 = v6;
  spec.lpm_offset = v6 ? 24 : 16;
  spec.rpf.offset = v6 ? 8 : 12;
  spec.rpf.mode = mode;
  spec.rpf.action = action;
  spec.rpf.allow_default = allow_default;
  spec.rpf.queue = queue;
  return spec;
}

void write_check_profile(Bench& bench, int profile, const CheckProfile& spec, bool in_place) {
  ProfileSpec base;
  base.lpm_en = true;
  base.v6 = spec.v6;
  base.offset = spec.lpm_offset;
  base.acl_set = spec.acl_set;
  base.precedence = {kSrcLpm, spec.acl_set >= 0 ? kSrcAcl : 0, 0};
  base.rpf = spec.rpf;
  auto words = profile_words(bench, base);
  for (int w = 0; w < 3; w++) bench.word(kTabProfile, profile * 4 + w, words[w], in_place);
}

// Strict, loose, off and the reserved codes, each family
std::vector<CheckProfile> mixed_profiles() {
  return {check_profile(false, kRpfStrict, kRpfDrop, false, 0),
          check_profile(true, kRpfStrict, kRpfPunt, true, 9),
          check_profile(false, kRpfLoose, kRpfPunt, true, 3),
          check_profile(true, kRpfStrict, kRpfMark, false, 0),
          check_profile(false, kRpfOff, kRpfDrop, false, 0),
          check_profile(false, kRpfStrict, 3, true, 0),
          check_profile(true, 3, kRpfPunt, false, 5),
          check_profile(true, kRpfLoose, kRpfDrop, false, 0)};
}

// Profile draws for keys, the strict ones most often
const std::vector<int> kProfileDraws = {0, 0, 0, 1, 1, 1, 2, 3, 3, 4, 5, 6, 7};

// Fast-reroute tables: adjacencies, and pair p with primary p and backup p + 512
void write_adjacencies(Bench& bench) {
  int adjacencies = bench.geometry().depth(kTabAdj);
  std::vector<Word> words;
  for (int i = 0; i < adjacencies; i++) words.push_back(word_of(bench.next()));
  bench.burst(kTabAdj, 0, words);
  words.clear();
  int pairs = bench.geometry().depth(kTabPair);
  for (int p = 0; p < pairs; p++) {
    words.push_back(pair_word(p % adjacencies, (p + 512) % adjacencies));
  }
  bench.burst(kTabPair, 0, words);
}

// Group `group` of 2^log2 rows from `base_row`, pairs first_pair upwards
void write_member_group(Bench& bench, int group, int base_row, int log2, int first_pair,
                        bool in_place) {
  std::vector<Word> rows;
  for (int row = 0; row < (1 << log2); row++) {
    int pair = first_pair + 4 * row;
    rows.push_back(member_word({pair, pair + 1, pair + 2, pair + 3}));
  }
  bench.burst(kTabMember, base_row, rows);
  bench.word(kTabGroup, group, group_word(true, base_row, log2), in_place);
}

// Keys

struct KeyPlan {
  std::vector<CheckProfile> profiles;
  std::vector<Prefix> sources;       // weighted picks of the source address
  std::vector<Prefix> destinations;
  std::vector<int> ports;            // picks of the ingress port, else any port
  double port_aim = 0.8;
  double source_aim = 0.85;
  double destination_aim = 0.85;
};

Bench::KeySource plan_source(Bench& bench, std::shared_ptr<KeyPlan> plan) {
  return [&bench, plan](int lane, Key& key) {
    (void)lane;
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.vrf = kVrf;
    key.profile = kProfileDraws[bench.random(kProfileDraws.size())];
    const CheckProfile& spec = plan->profiles[key.profile];
    key.port = !plan->ports.empty() && bench.chance(plan->port_aim)
                   ? plan->ports[bench.random(plan->ports.size())]
                   : static_cast<int>(bench.random(kPorts));
    auto pick = [&bench, &spec](const std::vector<Prefix>& pool, double aim, u128& addr) {
      std::vector<const Prefix*> family;
      for (const auto& prefix : pool) {
        if (prefix.v6 == spec.v6) family.push_back(&prefix);
      }
      if (family.empty() || !bench.chance(aim)) return false;
      addr = address_in(bench, *family[bench.random(family.size())]);
      return true;
    };
    u128 addr = 0;
    if (pick(plan->sources, plan->source_aim, addr)) {
      bench.place_address(key, spec.rpf.offset, spec.v6, addr);
    }
    if (pick(plan->destinations, plan->destination_aim, addr)) {
      bench.place_address(key, spec.lpm_offset, spec.v6, addr);
    }
    return true;
  };
}

u128 key_address(const Key& key, int offset, bool v6) {
  int length = v6 ? 16 : 4;
  u128 addr = 0;
  for (int i = 0; i < length; i++) {
    int index = offset + i;
    addr = (addr << 8) | (index < kHeaderBytes ? key.header[index] : 0);
  }
  return addr;
}

// Result of a key's source address in the RPF tree its epoch reads, 0 for a miss
uint32_t tree_source_result(Bench& bench, const KeyPlan& plan, const Key& key, uint64_t epoch) {
  const CheckProfile& spec = plan.profiles[key.profile];
  uint32_t result = 0;
  bench.builder().walk(key.vrf, spec.v6, key_address(key, spec.rpf.offset, spec.v6), epoch, true,
                       &result);
  return result;
}

// Bank 3 of every column to RPF, before any tree is built
void give_rpf_banks(Bench& bench) {
  for (int column = 1; column <= kColumns; column++) {
    bench.builder().set_owner(column, 3, kOwnerRpf);
    bench.word(kTabCarve, column - 1, word_of(bench.builder().carve_word(column)), false);
  }
}

bool has_port(const std::vector<int>& ports, int port) {
  return std::find(ports.begin(), ports.end(), port) != ports.end();
}

void expect_at_least(Bench& bench, uint64_t seen, uint64_t least, const std::string& what) {
  bench.log(what + ": " + std::to_string(seen));
  if (seen < least) {
    bench.fail(what + ": " + std::to_string(seen) + ", at least " + std::to_string(least) +
               " needed");
  }
}

void expect_verdicts(Bench& bench, uint64_t least) {
  bench.then_do([&bench, least]() {
    expect_at_least(bench, bench.verdicts(kVerdictPassed), least, "keys that passed the check");
    expect_at_least(bench, bench.verdicts(kVerdictFailed), least, "keys that failed the check");
    expect_at_least(bench, bench.verdicts(kVerdictNone), least / 4, "keys not checked");
  });
}

// rpf_repoint: path P and path Q share set S. Commits move P to another
// group and its map entry to set S' together, a route and its source route
// come in one batch, and sets are rewritten while keys use them.

constexpr int kPathP = 7;
constexpr int kPathQ = 8;
constexpr int kPathDefault = 6;
constexpr int kPathInvalid = 5;
constexpr int kSetShared = 40;
constexpr int kSetMoved = 41;
constexpr int kSetAll = 42;

// Group g has 16 members, pairs 16g up, and they lead to ports 20g up
std::vector<int> group_ports(int group) {
  return port_run(20 * group, 16);
}

std::vector<int> joined(std::vector<int> first, const std::vector<int>& second) {
  first.insert(first.end(), second.begin(), second.end());
  return first;
}

struct RepointRun {
  std::shared_ptr<KeyPlan> plan = std::make_shared<KeyPlan>();
  bool merged = false;               // RPF intervals of equal map entries merged
  std::map<int, uint32_t> entries;   // map entries as last written
  std::vector<Prefix> p_prefixes;
  std::vector<Prefix> q_prefixes;
  std::vector<Prefix> other_prefixes;
  std::vector<Prefix> added;  // route and source route added together

  // P's side by the epoch that set it, while the sets of both sides hold still
  std::map<uint64_t, int> side_from;
  uint64_t sides_until = 0;
  std::vector<int> old_ports = group_ports(1);
  std::vector<int> new_ports = group_ports(5);
  std::array<std::array<std::array<uint64_t, 2>, 2>, 2> seen{};  // side, port side, passed

  uint64_t added_passed = 0;
  uint64_t added_failed = 0;
  std::vector<int> added_ports = group_ports(6);
};

// A map entry write. Merged intervals are split or joined again in the same
// commit when the entry changes, because a merged interval follows the map
// entry of the one path list it names.
void write_entry(Bench& bench, RepointRun& run, int path, uint32_t entry, bool in_place) {
  bool changed = run.entries.count(path) && run.entries[path] != entry;
  run.entries[path] = entry;
  bench.word(kTabRpfMap, path, word_of(entry), in_place);
  if (run.merged && changed) {
    bench.builder().rebuild(kVrf, false, true);
    bench.builder().rebuild(kVrf, true, true);
  }
}

uint32_t repoint_other_result(Bench& bench) {
  switch (bench.random(8)) {
    case 0: return make_result(kKindDrop, static_cast<uint32_t>(bench.next()));
    case 1: return make_result(kKindReceive, static_cast<uint32_t>(bench.next()));
    case 2: return make_result(kKindMiss, 0);
    case 3: return make_result(kKindPath, kPathInvalid);
    default: return make_result(kKindPath, static_cast<uint32_t>(bench.random(5)));
  }
}

void repoint_tables(Bench& bench, RepointRun& run) {
  write_adjacencies(bench);
  for (int group = 0; group < 8; group++) {
    write_member_group(bench, group, 4 * group, 2, 16 * group, false);
  }
  for (int path = 0; path < 16; path++) {
    bench.word(kTabPath, path, path_word(true, path % 8), false);
  }
  bench.word(kTabPath, kPathP, path_word(true, 1), false);
  bench.word(kTabPath, kPathQ, path_word(true, 2), false);

  // Map and sets: P and Q share S, the default route's list has the flag
  give_rpf_banks(bench);
  for (int path = 0; path < 16; path++) {
    bench.word(kTabRpfSet, path, rpf_set_word(group_ports(path % 8)), false);
    run.entries[path] = rpf_map_entry(true, false, path);
  }
  bench.word(kTabRpfSet, kSetShared, rpf_set_word(joined(group_ports(1), group_ports(2))), false);
  bench.word(kTabRpfSet, kSetMoved, rpf_set_word(group_ports(5)), false);
  bench.word(kTabRpfSet, kSetAll, rpf_set_word(port_run(0, kPorts)), false);
  run.entries[kPathP] = rpf_map_entry(true, false, kSetShared);
  run.entries[kPathQ] = rpf_map_entry(true, false, kSetShared);
  run.entries[kPathDefault] = rpf_map_entry(true, true, kSetAll);
  run.entries[kPathInvalid] = rpf_map_entry(false, false, kSetAll);
  for (const auto& [path, entry] : run.entries) bench.word(kTabRpfMap, path, word_of(entry), false);

  for (size_t profile = 0; profile < run.plan->profiles.size(); profile++) {
    write_check_profile(bench, static_cast<int>(profile), run.plan->profiles[profile], false);
  }
  bench.word(kTabResultCfg, 0, result_cfg_word(0, 0, 4, 0), false);

  // The same prefixes in both trees, and a default route in each
  auto both = [&bench, &run](const Prefix& prefix, uint32_t result) {
    bench.route_add(kVrf, prefix.v6, prefix.addr, prefix.len, result);
    bench.rpf_route_add(kVrf, prefix.v6, prefix.addr, prefix.len, result);
  };
  for (int v6 = 0; v6 < 2; v6++) {
    bool family = v6 != 0;
    int scale = family ? 1 : 2;
    for (int i = 0; i < 12 * scale; i++) {
      Prefix prefix = random_prefix(bench, family, family ? 32 : 12, family ? 64 : 24);
      both(prefix, make_result(kKindPath, kPathP));
      run.p_prefixes.push_back(prefix);
    }
    // Half of Q's prefixes lie inside one of P's, so that merging has work
    for (int i = 0; i < 4 * scale; i++) {
      Prefix prefix = random_prefix(bench, family, family ? 32 : 12, family ? 64 : 24);
      if (i & 1) {
        const Prefix& outer = run.p_prefixes[run.p_prefixes.size() - 1 - i];
        prefix.len = outer.len + 2 + static_cast<int>(bench.random(4));
        prefix.addr = outer.addr | (random_bits(bench) & host_bits(family, outer.len) &
                                    ~host_bits(family, prefix.len));
      }
      both(prefix, make_result(kKindPath, kPathQ));
      run.q_prefixes.push_back(prefix);
    }
    for (int i = 0; i < 8 * scale; i++) {
      Prefix prefix = random_prefix(bench, family, family ? 16 : 8, family ? 96 : 30);
      both(prefix, repoint_other_result(bench));
      run.other_prefixes.push_back(prefix);
    }
    bench.route_add(kVrf, family, 0, 0, make_result(kKindPath, 0));
    bench.rpf_route_add(kVrf, family, 0, 0, make_result(kKindPath, kPathDefault));
  }
}

// Keys of P's sources under a strict profile, on a port of exactly one side
void repoint_tally(Bench& bench, std::shared_ptr<RepointRun> run, int lane, const Key& key,
                   const Answer& seen) {
  const KeyPlan& plan = *run->plan;
  if (plan.profiles[key.profile].rpf.mode != kRpfStrict) return;
  uint64_t epoch = bench.result_epoch(lane);
  uint32_t result = tree_source_result(bench, plan, key, epoch);
  bool passed = seen.rpf_verdict == kVerdictPassed;

  if (result == make_result(kKindPath, kPathP) && epoch <= run->sides_until) {
    bool on_old = has_port(run->old_ports, key.port);
    bool on_new = has_port(run->new_ports, key.port);
    auto side = run->side_from.upper_bound(epoch);
    if (on_old == on_new || side == run->side_from.begin()) return;
    int now = std::prev(side)->second;
    int port_side = on_new ? 1 : 0;
    run->seen[now][port_side][passed ? 1 : 0]++;
    if (passed != (now == port_side)) {
      bench.fail("repoint: lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                 " epoch " + std::to_string(epoch) + " port " + std::to_string(key.port) +
                 (passed ? " passed" : " did not pass") + " with P on the " +
                 (now ? "new" : "old") + " side");
    }
  }
  for (const auto& prefix : run->added) {
    if (prefix.v6 != plan.profiles[key.profile].v6) continue;
    u128 addr = key_address(key, plan.profiles[key.profile].rpf.offset, prefix.v6);
    if ((addr & ~host_bits(prefix.v6, prefix.len)) != prefix.addr) continue;
    if (!has_port(run->added_ports, key.port)) continue;
    (passed ? run->added_passed : run->added_failed)++;
  }
}

void test_rpf_repoint(Bench& bench) {
  auto run = std::make_shared<RepointRun>();
  run->plan->profiles = mixed_profiles();
  run->plan->ports =
      joined(joined(group_ports(1), group_ports(5)), joined(group_ports(2), group_ports(6)));
  bench.set_min_results(16000);
  bench.set_rate(0.7, 32);
  bench.set_backpressure(0.95, 4);
  bench.set_key_source(plan_source(bench, run->plan));
  bench.on_result([&bench, run](int lane, const Key& key, uint64_t, const Answer& seen) {
    repoint_tally(bench, run, lane, key, seen);
  });

  // Odd seeds merge RPF intervals whose path lists have equal map entries
  run->merged = (bench.seed() & 1) != 0;
  if (run->merged) {
    bench.builder().set_rpf_merge([run](uint32_t result) -> uint64_t {
      if (result_kind(result) != kKindPath) return (1ULL << 32) | result;
      auto found = run->entries.find(static_cast<int>(result_value(result)));
      return found == run->entries.end() ? (2ULL << 32) | result : found->second;
    });
  }
  bench.log(std::string("repoint: RPF intervals ") + (run->merged ? "merged" : "not merged"));
  open_test(bench, [&bench, run]() {
    repoint_tables(bench, *run);
    auto& plan = *run->plan;
    for (int i = 0; i < 3; i++) {
      plan.sources.insert(plan.sources.end(), run->p_prefixes.begin(), run->p_prefixes.end());
    }
    plan.sources.insert(plan.sources.end(), run->q_prefixes.begin(), run->q_prefixes.end());
    plan.sources.insert(plan.sources.end(), run->other_prefixes.begin(), run->other_prefixes.end());
    plan.destinations = plan.sources;
    run->side_from[0] = 0;
    run->sides_until = UINT64_MAX;
  });
  bench.wait_cycles(600);

  // P to group 5 and set S', and back, one commit each
  const int flips = 10;
  for (int flip = 0; flip < flips; flip++) {
    bench.then_do([&bench, run, flip]() {
      int side = (flip & 1) == 0 ? 1 : 0;
      bench.word(kTabPath, kPathP, path_word(true, side ? 5 : 1), true);
      write_entry(bench, *run, kPathP,
                  rpf_map_entry(true, false, side ? kSetMoved : kSetShared), true);
      run->side_from[bench.open_epoch()] = side;
      bench.commit();
    });
    bench.wait_cycles(250 + static_cast<int>(bench.random(300)));
  }
  bench.then_do([&bench, run]() {
    run->sides_until = bench.current_epoch();
    for (int side = 0; side < 2; side++) {
      for (int port_side = 0; port_side < 2; port_side++) {
        for (int passed = 0; passed < 2; passed++) {
          bench.log("repoint: P on the " + std::string(side ? "new" : "old") +
                    " side, port of the " +
                    (port_side ? "new" : "old") + " side, " + (passed ? "passed " : "failed ") +
                    std::to_string(run->seen[side][port_side][passed]));
        }
        if (run->seen[side][port_side][side == port_side ? 1 : 0] < 40) {
          bench.fail("repoint: too few strict keys of P's sources for one side of P and one side "
                     "of the port");
        }
      }
    }
  });

  // A new prefix in both trees, its path list and its map entry, one commit each
  for (int round = 0; round < 4; round++) {
    bench.then_do([&bench, run, round]() {
      int path = 10 + round;
      int set = 44 + round;
      bool v6 = (round & 1) != 0;
      Prefix prefix = random_prefix(bench, v6, v6 ? 40 : 16, v6 ? 56 : 22);
      uint32_t result = make_result(kKindPath, path);
      bench.word(kTabRpfSet, set, rpf_set_word(run->added_ports), false);
      bench.route_add(kVrf, v6, prefix.addr, prefix.len, result);
      bench.rpf_route_add(kVrf, v6, prefix.addr, prefix.len, result);
      bench.word(kTabPath, path, path_word(true, 6), true);
      write_entry(bench, *run, path, rpf_map_entry(true, false, set), true);
      bench.commit();
      run->added.push_back(prefix);
      for (int i = 0; i < 12; i++) {
        run->plan->sources.push_back(prefix);
        run->plan->destinations.push_back(prefix);
      }
    });
    bench.wait_cycles(500 + static_cast<int>(bench.random(200)));
  }

  // One of them leaves both trees in one commit
  bench.then_do([&bench, run]() {
    Prefix prefix = run->added.front();
    bench.route_delete(kVrf, prefix.v6, prefix.addr, prefix.len);
    bench.rpf_route_delete(kVrf, prefix.v6, prefix.addr, prefix.len);
    bench.commit();
    run->added.erase(run->added.begin());
  });
  bench.wait_cycles(600);
  bench.then_do([&bench, run]() {
    bench.log("repoint: strict keys from the added prefixes on their ports, passed " +
              std::to_string(run->added_passed) + ", failed " + std::to_string(run->added_failed));
    if (run->added_passed < 40) bench.fail("repoint: too few keys passed from the added prefixes");
  });

  // S, shared by P and Q, rewritten in place while keys use it
  for (int round = 0; round < 3; round++) {
    bench.then_do([&bench, round]() {
      auto ports = joined(group_ports(round & 1 ? 1 : 3), group_ports(2));
      bench.word(kTabRpfSet, kSetShared, rpf_set_word(ports), true);
      bench.commit();
    });
    bench.wait_cycles(400 + static_cast<int>(bench.random(200)));
  }

  // A set no key reads is written in shadow, and P's map entry moves to it
  for (int round = 0; round < 4; round++) {
    bench.wait_completions();
    bench.then_do([&bench, run, round]() {
      int set = 50 + (round & 1);
      bench.word(kTabRpfSet, set, rpf_set_word(group_ports(round & 1 ? 4 : 7)), false);
      write_entry(bench, *run, kPathP, rpf_map_entry(true, false, set), true);
      bench.commit();
    });
    bench.wait_cycles(400 + static_cast<int>(bench.random(200)));
  }

  // P's set rewritten in place together with P's group
  bench.then_do([&bench]() {
    bench.word(kTabRpfSet, 51, rpf_set_word(group_ports(3)), true);
    bench.word(kTabPath, kPathP, path_word(true, 3), true);
    bench.commit();
  });
  bench.wait_cycles(600);
  bench.then_do([&bench, run]() {
    if (run->merged) {
      expect_at_least(bench, bench.builder().rpf_intervals_merged(), 1,
                      "repoint: RPF intervals merged by the builder");
    }
  });
  expect_verdicts(bench, 1000);
  close_test(bench);
}

// rpf_shrink: a group of 64 members shrinks to one under traffic with the
// strict check on. Member m uses pair m and leads to port 100 + m.

constexpr int kShrinkGroup = 4;
constexpr int kShrinkPath = 2;
constexpr int kShrinkBaseRow = 64;
constexpr int kShrinkSingleRow = 100;
constexpr int kShrinkSinglePair = 77;
constexpr int kShrinkDefaultPath = 3;

struct ShrinkStep {
  int log2 = 4;  // rows of the group, or -1 for the one-member row
  enum Set { kInPlace, kShadow, kStay } set = kInPlace;
};

std::vector<int> shrink_ports(int log2) {
  if (log2 < 0) return {100 + kShrinkSinglePair};
  return port_run(100, 4 << log2);
}

struct ShrinkRun {
  std::shared_ptr<KeyPlan> plan = std::make_shared<KeyPlan>();
  int set = 10;  // P's set now
  std::array<uint64_t, 2> strict{};  // failed, passed
  uint64_t single_from = UINT64_MAX;
  uint64_t single_results = 0;
};

void test_rpf_shrink(Bench& bench) {
  auto run = std::make_shared<ShrinkRun>();
  run->plan->profiles = mixed_profiles();
  run->plan->ports = port_run(100, 78);
  run->plan->port_aim = 0.85;
  bench.set_min_results(15000);
  bench.set_rate(0.9, 64);
  bench.set_backpressure(0.95, 4);
  bench.set_key_source(plan_source(bench, run->plan));
  bench.on_result([&bench, run](int lane, const Key& key, uint64_t, const Answer& seen) {
    if (bench.result_epoch(lane) >= run->single_from) run->single_results++;
    if (run->plan->profiles[key.profile].rpf.mode != kRpfStrict) return;
    uint32_t result = tree_source_result(bench, *run->plan, key, bench.result_epoch(lane));
    if (result != make_result(kKindPath, kShrinkPath) || key.port < 100 || key.port > 177) return;
    run->strict[seen.rpf_verdict == kVerdictPassed ? 1 : 0]++;
  });

  open_test(bench, [&bench, run]() {
    give_rpf_banks(bench);
    write_adjacencies(bench);
    write_member_group(bench, kShrinkGroup, kShrinkBaseRow, 4, 0, false);
    std::array<MemberSlot, kMemberSlots> single;
    single[2] = slot_for_pair(kShrinkSinglePair);
    bench.word(kTabMember, kShrinkSingleRow, member_row_word(single), false);
    write_member_group(bench, 0, 0, 0, 120, false);
    bench.word(kTabPath, kShrinkPath, path_word(true, kShrinkGroup), false);
    for (int path : {0, 1, kShrinkDefaultPath}) {
      bench.word(kTabPath, path, path_word(true, 0), false);
    }

    bench.word(kTabRpfSet, 10, rpf_set_word(shrink_ports(4)), false);
    bench.word(kTabRpfSet, 1, rpf_set_word(port_run(220, 4)), false);
    bench.word(kTabRpfSet, 2, rpf_set_word(port_run(0, kPorts)), false);
    bench.word(kTabRpfMap, kShrinkPath, map_word(true, false, 10), false);
    bench.word(kTabRpfMap, 0, map_word(true, false, 1), false);
    bench.word(kTabRpfMap, 1, map_word(true, false, 1), false);
    bench.word(kTabRpfMap, kShrinkDefaultPath, map_word(true, true, 2), false);

    for (size_t profile = 0; profile < run->plan->profiles.size(); profile++) {
      write_check_profile(bench, static_cast<int>(profile), run->plan->profiles[profile], false);
    }
    bench.word(kTabResultCfg, 0, result_cfg_word(0, 0, 4, 0), false);

    std::vector<Prefix> group_prefixes;
    std::vector<Prefix> others;
    for (int v6 = 0; v6 < 2; v6++) {
      bool family = v6 != 0;
      for (int i = 0; i < (family ? 16 : 32); i++) {
        Prefix prefix = random_prefix(bench, family, family ? 32 : 12, family ? 64 : 26);
        uint32_t result = make_result(kKindPath, kShrinkPath);
        bench.route_add(kVrf, family, prefix.addr, prefix.len, result);
        bench.rpf_route_add(kVrf, family, prefix.addr, prefix.len, result);
        group_prefixes.push_back(prefix);
      }
      for (int i = 0; i < (family ? 4 : 8); i++) {
        Prefix prefix = random_prefix(bench, family, family ? 24 : 10, family ? 80 : 28);
        uint32_t result = make_result(kKindPath, static_cast<uint32_t>(bench.random(2)));
        bench.route_add(kVrf, family, prefix.addr, prefix.len, result);
        bench.rpf_route_add(kVrf, family, prefix.addr, prefix.len, result);
        others.push_back(prefix);
      }
      bench.rpf_route_add(kVrf, family, 0, 0, make_result(kKindPath, kShrinkDefaultPath));
    }
    auto& plan = *run->plan;
    for (int i = 0; i < 3; i++) {
      plan.sources.insert(plan.sources.end(), group_prefixes.begin(), group_prefixes.end());
    }
    plan.sources.insert(plan.sources.end(), others.begin(), others.end());
    plan.destinations = plan.sources;
    std::vector<int> links;
    for (int pair = 0; pair < 64; pair++) {
      links.push_back(primary_link(pair));
      links.push_back(backup_link(pair));
    }
    links.push_back(primary_link(kShrinkSinglePair));
    links.push_back(backup_link(kShrinkSinglePair));
    bench.set_live_targets(links);
  });
  bench.set_live_rate(0.02);
  bench.wait_cycles(800);

  // Down by halves, to one member, back to 64 and straight to one
  const std::vector<ShrinkStep> steps = {
      {3, ShrinkStep::kInPlace}, {2, ShrinkStep::kShadow}, {1, ShrinkStep::kStay},
      {0, ShrinkStep::kInPlace}, {-1, ShrinkStep::kShadow}, {4, ShrinkStep::kInPlace},
      {1, ShrinkStep::kShadow},  {-1, ShrinkStep::kStay},    {4, ShrinkStep::kShadow},
      {-1, ShrinkStep::kInPlace}};
  for (size_t index = 0; index < steps.size(); index++) {
    ShrinkStep step = steps[index];
    bool last = index + 1 == steps.size();
    bench.wait_completions();
    bench.then_do([&bench, run, step, last]() {
      if (step.log2 < 0) {
        bench.word(kTabGroup, kShrinkGroup, group_word(true, kShrinkSingleRow, 0), true);
      } else {
        bench.word(kTabGroup, kShrinkGroup, group_word(true, kShrinkBaseRow, step.log2), true);
      }
      Word ports = rpf_set_word(shrink_ports(step.log2));
      switch (step.set) {
        case ShrinkStep::kInPlace: bench.word(kTabRpfSet, run->set, ports, true); break;
        case ShrinkStep::kShadow: {
          int fresh = run->set == 20 ? 21 : 20;
          bench.word(kTabRpfSet, fresh, ports, false);
          bench.word(kTabRpfMap, kShrinkPath, map_word(true, false, fresh), true);
          run->set = fresh;
          break;
        }
        default: break;
      }
      bench.log("shrink: group of " + std::to_string(step.log2 < 0 ? 1 : 4 << step.log2) +
                " members, set " +
                (step.set == ShrinkStep::kInPlace ? "rewritten in place"
                 : step.set == ShrinkStep::kShadow ? "written in shadow and repointed"
                                                   : "unchanged"));
      if (last) run->single_from = bench.open_epoch();
      bench.commit();
    });
    bench.wait_cycles(500 + static_cast<int>(bench.random(300)));
  }
  bench.wait_cycles(1200);
  bench.then_do([&bench, run]() {
    bench.log("shrink: strict keys from the group's sources on its ports, failed " +
              std::to_string(run->strict[0]) + ", passed " + std::to_string(run->strict[1]));
    if (run->strict[0] < 200 || run->strict[1] < 200) {
      bench.fail("shrink: too few strict keys of the group's sources passed or failed");
    }
    expect_at_least(bench, run->single_results, 500, "shrink: results in the one-member group");
  });
  expect_verdicts(bench, 1000);
  close_test(bench);
}

// rpf_carve: banks of column 8 move between the destination LPM, RPF and
// the ACL. An owner leaves a bank before the carve map gives it away, and
// the new owner's nodes are written before anything points into the bank.

constexpr int kCarveColumn = 8;
constexpr int kCarveMoving = 1;  // destination at the start
constexpr int kCarveRpf = 2;
constexpr int kCarveAcl = 3;

// A one-rule ACL program: the root register names a leaf in column 8
class AclLeaf {
 public:
  explicit AclLeaf(Bench& bench) : bench_(bench) {
    bench.model().set_acl_hook(
        [this](int, const AclKey&, int, const TableState& state, uint64_t epoch) {
          return missed(state, epoch);
        });
  }

  // The leaf written in shadow and the root in place
  void place(int bank, int row) {
    int addr = (bank << bench_.geometry().column_row_bits(kCarveColumn)) | row;
    Word leaf;
    leaf.set(0, 2, 3);
    leaf.set(32, 14, (1u << 13) | kAclRule);
    bench_.rewrite(kTabColumn1 + kCarveColumn - 1, addr, leaf, false, 1);
    Word root;
    root.set(0, 2, 1);
    root.set(5, 3, kCarveColumn - 1);
    root.set(8, 16, addr);
    bench_.rewrite(kTabAclRoot, kAclSet, root, true, 1);
    where_[bench_.open_epoch()] = addr;
  }

  void write_rule() {
    AclRule any;
    bench_.rewrite(kTabAclRule, kAclRule, acl_rule_word(any), false, (kRuleBits + 63) / 64);
    bench_.model().set_acl_rules(bench_.open_epoch(), kAclSet, AclRuleList{{kAclRule, any}});
  }

  uint64_t visits(int bank) const { return visits_[bank]; }
  uint64_t carved() const { return carved_; }

 private:
  bool missed(const TableState& state, uint64_t epoch) {
    auto found = where_.upper_bound(epoch);
    if (found == where_.begin()) return true;
    int bank = std::prev(found)->second >> bench_.geometry().column_row_bits(kCarveColumn);
    visits_[bank]++;
    if (carve_owner(state.carve[kCarveColumn - 1], bank) == kOwnerAcl) return false;
    carved_++;
    return true;
  }

  Bench& bench_;
  std::map<uint64_t, int> where_;
  std::array<uint64_t, kBanks> visits_{};
  uint64_t carved_ = 0;
};

uint32_t carve_result(Bench& bench) {
  switch (bench.random(10)) {
    case 0: return make_result(kKindDrop, static_cast<uint32_t>(bench.next()));
    case 1: return make_result(kKindReceive, static_cast<uint32_t>(bench.next()));
    case 2: return make_result(kKindMiss, 0);
    default: return make_result(kKindPath, static_cast<uint32_t>(bench.random(SmallFib::kPaths)));
  }
}

void carve_rebuild(Bench& bench, const std::vector<int>& vrfs, bool rpf) {
  for (int vrf : vrfs) {
    bench.builder().rebuild(vrf, false, rpf);
    bench.builder().rebuild(vrf, true, rpf);
  }
}

void carve_write(Bench& bench, bool in_place) {
  bench.word(kTabCarve, kCarveColumn - 1, word_of(bench.builder().carve_word(kCarveColumn)),
             in_place);
}

// Throws when the builder still holds blocks of an owner in the moving bank
void expect_empty(Bench& bench, int bank, const std::string& owner) {
  if (bench.builder().column_space(kCarveColumn).bank_words(bank) != 0) {
    throw std::runtime_error("carve: " + owner + " nodes left in column 8 bank " +
                             std::to_string(bank) + " after the rebuild");
  }
}

void test_rpf_carve(Bench& bench) {
  auto vrfs = std::make_shared<std::vector<int>>(std::vector<int>{11, 2000});
  auto acl = std::make_shared<AclLeaf>(bench);
  auto before = std::make_shared<uint64_t>(0);
  auto profiles = std::make_shared<std::vector<CheckProfile>>(mixed_profiles());
  for (size_t profile = 0; profile < 4; profile++) (*profiles)[profile].acl_set = kAclSet;
  bench.set_min_results(14000);
  bench.set_max_cycles(1000000);
  bench.set_rate(0.7, 16);
  bench.set_active_vrfs(*vrfs);
  bench.set_key_source([&bench, vrfs, profiles](int lane, Key& key) {
    (void)lane;
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.vrf = (*vrfs)[bench.random(vrfs->size())];
    key.port = static_cast<int>(bench.random(kPorts));
    key.profile = kProfileDraws[bench.random(kProfileDraws.size())];
    bench.aim(key);
    bench.aim_source(key);
    return true;
  });

  open_test(bench, [&bench, vrfs, acl, profiles]() {
    SmallFib::write(bench);
    for (int set = 0; set < SmallFib::kPaths; set++) {
      std::vector<int> ports;
      for (int port = 0; port < kPorts; port++) {
        if (bench.chance(0.5)) ports.push_back(port);
      }
      bench.word(kTabRpfSet, set, rpf_set_word(ports), false);
      bench.word(kTabRpfMap, set, map_word(set != 5, set == 7, set), false);
    }
    for (size_t profile = 0; profile < profiles->size(); profile++) {
      write_check_profile(bench, static_cast<int>(profile), (*profiles)[profile], false);
    }
    bench.word(kTabResultCfg, 0, result_cfg_word(0, 0, 4, 0), false);

    // Columns 1 to 7: two banks for the destination and two for RPF.
    // Column 8: two for the destination, one each for RPF and the ACL.
    for (int column = 1; column < kColumns; column++) {
      bench.builder().set_owner(column, 2, kOwnerRpf);
      bench.builder().set_owner(column, 3, kOwnerRpf);
      bench.word(kTabCarve, column - 1, word_of(bench.builder().carve_word(column)), false);
    }
    bench.builder().set_owner(kCarveColumn, kCarveRpf, kOwnerRpf);
    bench.builder().set_owner(kCarveColumn, kCarveAcl, kOwnerAcl);
    carve_write(bench, false);
    acl->write_rule();
    acl->place(kCarveAcl, 0);

    bench.set_rpf_mirror(true);
    for (int vrf : *vrfs) {
      for (int k = 0; k < 60; k++) {
        Prefix prefix = random_prefix(bench, false, 8, 30);
        bench.route_add(vrf, false, prefix.addr, prefix.len, carve_result(bench));
      }
      for (int k = 0; k < 20; k++) {
        Prefix prefix = random_prefix(bench, true, 16, 96);
        bench.route_add(vrf, true, prefix.addr, prefix.len, carve_result(bench));
      }
    }
    bench.set_rpf_mirror(false);
    for (int vrf : *vrfs) {
      bench.rpf_route_add(vrf, false, 0, 0, make_result(kKindPath, 7));
      bench.rpf_route_add(vrf, true, 0, 0, make_result(kKindPath, 7));
    }
  });
  bench.wait_cycles(1000);
  bench.then_do([&bench]() {
    if (bench.builder().column_space(kCarveColumn).bank_words(kCarveMoving) == 0) {
      throw std::runtime_error("carve: no destination node in the bank to be moved");
    }
  });

  // Destination to RPF: the trees leave, then the carve word, then RPF nodes
  bench.then_do([&bench, vrfs]() {
    bench.log("carve: destination trees leave column 8 bank 1");
    bench.builder().set_owner(kCarveColumn, kCarveMoving, kOwnerNone);
    carve_rebuild(bench, *vrfs, false);
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench]() {
    expect_empty(bench, kCarveMoving, "destination");
    bench.builder().set_owner(kCarveColumn, kCarveMoving, kOwnerRpf);
    carve_write(bench, true);
    bench.commit();
  });
  bench.wait_cycles(600);
  bench.then_do([&bench, vrfs, before]() {
    carve_rebuild(bench, *vrfs, true);
    bench.commit();
    *before = bench.rpf_bank_visits(kCarveColumn, kCarveMoving);
  });
  bench.wait_cycles(1500);
  bench.then_do([&bench, before]() {
    expect_at_least(bench, bench.rpf_bank_visits(kCarveColumn, kCarveMoving) - *before, 50,
                    "carve: RPF walks through the bank taken from the destination");
  });

  // RPF to the ACL, with the leaf written in the commit that hands it over
  bench.then_do([&bench, vrfs]() {
    bench.log("carve: RPF trees leave column 8 bank 1");
    bench.builder().set_owner(kCarveColumn, kCarveMoving, kOwnerNone);
    carve_rebuild(bench, *vrfs, true);
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, acl, before]() {
    expect_empty(bench, kCarveMoving, "RPF");
    bench.builder().set_owner(kCarveColumn, kCarveMoving, kOwnerAcl);
    carve_write(bench, true);
    acl->place(kCarveMoving, 8 + static_cast<int>(bench.random(8)));
    bench.commit();
    *before = acl->visits(kCarveMoving);
  });
  bench.wait_cycles(1500);
  bench.then_do([&bench, acl, before]() {
    expect_at_least(bench, acl->visits(kCarveMoving) - *before, 50,
                    "carve: ACL walks through the bank taken from RPF");
  });

  // ACL back to the destination
  bench.then_do([&bench, acl]() {
    bench.log("carve: the ACL leaf leaves column 8 bank 1");
    acl->place(kCarveAcl, 4);
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, vrfs, before]() {
    bench.builder().set_owner(kCarveColumn, kCarveMoving, kOwnerLpm);
    carve_write(bench, true);
    bench.commit();
    carve_rebuild(bench, *vrfs, false);
    for (int vrf : *vrfs) {
      Prefix prefix = random_prefix(bench, false, 8, 30);
      bench.route_add(vrf, false, prefix.addr, prefix.len, carve_result(bench));
    }
    bench.commit();
    *before = bench.bank_visits(kCarveColumn, kCarveMoving);
  });
  bench.wait_cycles(1500);
  bench.then_do([&bench, before]() {
    expect_at_least(bench, bench.bank_visits(kCarveColumn, kCarveMoving) - *before, 50,
                    "carve: destination walks through the bank taken from the ACL");
  });

  // RPF's own bank of column 8 to no owner and back, the walks staying in
  // columns 1 to 7 meanwhile
  bench.then_do([&bench, vrfs]() {
    bench.log("carve: RPF trees leave column 8 bank 2");
    bench.builder().set_owner(kCarveColumn, kCarveRpf, kOwnerNone);
    carve_rebuild(bench, *vrfs, true);
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench]() {
    expect_empty(bench, kCarveRpf, "RPF");
    carve_write(bench, true);
    bench.commit();
  });
  bench.wait_cycles(1000);
  bench.then_do([&bench, vrfs, before]() {
    bench.builder().set_owner(kCarveColumn, kCarveRpf, kOwnerRpf);
    carve_write(bench, true);
    carve_rebuild(bench, *vrfs, true);
    bench.commit();
    *before = bench.rpf_bank_visits(kCarveColumn, kCarveRpf);
  });
  bench.wait_cycles(2500);
  bench.then_do([&bench, acl, before]() {
    expect_at_least(bench, bench.rpf_bank_visits(kCarveColumn, kCarveRpf) - *before, 50,
                    "carve: RPF walks through the bank given back to RPF");
    if (bench.rpf_carved_walks() || bench.carved_walks() || acl->carved()) {
      bench.fail("carve: walks ran into a bank of another owner (RPF " +
                 std::to_string(bench.rpf_carved_walks()) + ", destination " +
                 std::to_string(bench.carved_walks()) + ", ACL " + std::to_string(acl->carved()) +
                 "), which the test never intends");
    }
  });
  expect_verdicts(bench, 1000);
  close_test(bench);
}

// rpf_rate: fills and node bursts into RPF banks under 0.7 keys per cycle per lane

struct RateRuns {
  std::vector<Block> fills;  // column 8, one per bank
  Block narrow;              // column 8 bank 0, one-beat words
  Block v4;                  // column 7 bank 3
  Block v6;
  std::vector<uint64_t> epochs;
};

Word random_node(Bench& bench, int beats) {
  Word word;
  for (int part = 0; part < beats; part++) word.part[part] = bench.next();
  return word;
}

void reserve(Bench& bench, int column, int bank, int words, Block& block) {
  if (!bench.builder().reserve_run(column, bank, words, block)) {
    throw std::runtime_error("rate: no free run in column " + std::to_string(column) + " bank " +
                             std::to_string(bank));
  }
}

void test_rpf_rate(Bench& bench) {
  auto vrfs = std::make_shared<std::vector<int>>(std::vector<int>{0, 77, 1000, 2047, 3000, 4095});
  auto runs = std::make_shared<RateRuns>();
  const int fill_words = bench.geometry().column_rows(8) / 2;
  const int narrow_words = bench.geometry().column_rows(8) / 4;
  const int burst_words = bench.geometry().column_rows(7) / 4;
  bench.set_active_vrfs(*vrfs);
  bench.set_min_results(14000);
  bench.set_rate(0.7, 256);
  bench.set_key_source([&bench](int lane, Key& key) {
    bench.random_key(lane, key);
    bench.aim_source(key);
    return true;
  });

  // With res_ready high the credits never run out, so key_ready, which the
  // bench checks every cycle, must stay high: any stall fails the run
  auto outstanding = std::make_shared<std::array<uint64_t, kLanes>>();
  bench.on_cycle([&bench, outstanding]() {
    for (int lane = 0; lane < kLanes; lane++) {
      (*outstanding)[lane] = std::max((*outstanding)[lane], bench.outstanding(lane));
    }
  });

  open_test(bench, [&bench, vrfs, runs, fill_words, narrow_words, burst_words]() {
    // The runs are taken while the banks still belong to the destination,
    // because the builder reserves runs of destination banks only
    for (int bank = 0; bank < kBanks; bank++) {
      Block block;
      reserve(bench, 8, bank, fill_words, block);
      runs->fills.push_back(block);
    }
    reserve(bench, 8, 0, narrow_words, runs->narrow);
    reserve(bench, 7, 3, burst_words, runs->v4);
    reserve(bench, 7, 3, burst_words, runs->v6);

    // Column 8 and bank 3 of every other column to RPF
    for (int column = 1; column <= kColumns; column++) {
      for (int bank = 0; bank < kBanks; bank++) {
        if (column == 8 || bank == 3) bench.builder().set_owner(column, bank, kOwnerRpf);
      }
      bench.word(kTabCarve, column - 1, word_of(bench.builder().carve_word(column)), false);
    }

    SmallFib::write(bench);
    for (int set = 0; set < 16; set++) {
      Word ports;
      for (int part = 0; part < 4; part++) ports.part[part] = bench.next();
      bench.word(kTabRpfSet, set, ports, false);
    }
    for (int path = 0; path < SmallFib::kPaths; path++) {
      bench.word(kTabRpfMap, path,
                 map_word(!bench.chance(0.1), path == 7, static_cast<int>(bench.random(16))),
                 false);
    }
    for (int profile = 0; profile < kProfiles; profile++) {
      ProfileSpec base = random_profile(bench, 50);
      CheckProfile spec = check_profile(base.v6, static_cast<int>(bench.random(4)),
                                        static_cast<int>(bench.random(4)), bench.chance(0.5),
                                        static_cast<int>(bench.random(16)));
      if (bench.chance(0.5)) spec.rpf.mode = kRpfStrict;
      spec.lpm_offset = base.offset;
      spec.rpf.offset = static_cast<int>(bench.random(kHeaderBytes - (base.v6 ? 16 : 4) + 1));
      write_check_profile(bench, profile, spec, false);
    }
    bench.word(kTabResultCfg, 0, result_cfg_word(0, 0, 4, 0), false);
    bench.set_rpf_mirror(true);
    for (int vrf : *vrfs) {
      for (int k = 0; k < 30; k++) {
        bool v6 = bench.chance(0.5);
        Prefix prefix = random_prefix(bench, v6, v6 ? 16 : 8, v6 ? 112 : 30);
        bench.route_add(vrf, v6, prefix.addr, prefix.len, SmallFib::result(bench));
      }
    }
    bench.set_rpf_mirror(false);
  });
  bench.wait_cycles(500);

  // Fills on the four RPF banks of column 8 at once
  bench.then_do([&bench, runs, fill_words]() {
    for (int bank = 0; bank < kBanks; bank++) {
      std::vector<Beat> fill;
      msg_fill(fill, kTabColumn1 + 7, runs->fills[bank].addr, fill_words, random_node(bench, 8), 8);
      if (bank == 0) fill.front().mark = 1;
      bench.queue_beats(fill);
    }
    runs->epochs.push_back(bench.open_epoch());
    bench.commit();
  });
  bench.wait_completions();

  // Bursts of one-beat nodes into one RPF bank, then IPv4 and IPv6 nodes
  // as the stream carries them
  struct Burst {
    Block RateRuns::*block;
    int words;
    int beats;
    int column;
  };
  const std::vector<Burst> bursts = {{&RateRuns::narrow, narrow_words, 1, 8},
                                     {&RateRuns::v4, burst_words, 4, 7},
                                     {&RateRuns::v6, burst_words, 8, 7}};
  for (size_t index = 0; index < bursts.size(); index++) {
    Burst burst = bursts[index];
    bench.wait_cycles(200);
    bench.then_do([&bench, runs, burst, index]() {
      std::vector<Word> nodes;
      for (int i = 0; i < burst.words; i++) nodes.push_back(random_node(bench, burst.beats));
      std::vector<Beat> message;
      msg_burst(message, kTabColumn1 + burst.column - 1, ((*runs).*(burst.block)).addr, nodes,
                burst.beats);
      message.front().mark = 2 + static_cast<int>(index);
      bench.queue_beats(message);
      runs->epochs.push_back(bench.open_epoch());
      bench.commit();
    });
    bench.wait_completions();
  }

  // Source routes rebuilt under the same load
  for (int round = 0; round < 6; round++) {
    bench.then_do([&bench, vrfs]() {
      for (int vrf : *vrfs) {
        bool v6 = bench.chance(0.5);
        Prefix prefix = random_prefix(bench, v6, v6 ? 16 : 8, v6 ? 112 : 30);
        bench.rpf_route_add(vrf, v6, prefix.addr, prefix.len, SmallFib::result(bench));
      }
      bench.commit();
    });
    bench.wait_cycles(300);
  }

  bench.then_do([&bench, runs, fill_words, bursts]() {
    char text[200];
    uint64_t cycles = bench.record_cycle(runs->epochs[0]) - bench.mark_cycle(1);
    double per_bank = static_cast<double>(fill_words) / static_cast<double>(cycles);
    snprintf(text, sizeof text,
             "rate: fills of %d words on 4 RPF banks landed in %llu cycles, "
             "%.3f writes per bank per cycle",
             fill_words, static_cast<unsigned long long>(cycles), per_bank);
    bench.log(text);
    if (per_bank < 0.25) bench.fail("rate: RPF fill below one write every four cycles per bank");
    const char* names[] = {"one-beat", "IPv4", "IPv6"};
    for (size_t index = 0; index < bursts.size(); index++) {
      int mark = 2 + static_cast<int>(index);
      cycles = bench.record_cycle(runs->epochs[1 + index]) - bench.mark_cycle(mark);
      double rate = static_cast<double>(bursts[index].words) / static_cast<double>(cycles);
      snprintf(text, sizeof text,
               "rate: %s node burst of %d words into one RPF bank in %llu cycles, "
               "%.3f writes per cycle",
               names[index], bursts[index].words, static_cast<unsigned long long>(cycles), rate);
      bench.log(text);
      // The stream carries an IPv4 node in four beats and an IPv6 node in
      // eight, so only the one-beat burst can show the bank's own rate
      if (index == 0 && rate < 0.25) {
        bench.fail("rate: RPF burst below one write every four cycles");
      }
    }
    for (const auto& block : runs->fills) bench.builder().release_later(bench.open_epoch(), block);
    bench.builder().release_later(bench.open_epoch(), runs->narrow);
    bench.builder().release_later(bench.open_epoch(), runs->v4);
    bench.builder().release_later(bench.open_epoch(), runs->v6);
    bench.commit();
  });
  bench.wait_cycles(4000);
  bench.then_do([&bench, outstanding]() {
    bench.log("rate: at most " + std::to_string((*outstanding)[0]) + " and " +
              std::to_string((*outstanding)[1]) + " keys outstanding on lanes 0 and 1");
  });
  expect_verdicts(bench, 1000);
  close_test(bench);
}

// rpf_reset: resets in mid-traffic with the check on. A key waits for the
// first ready cycle, the tables read as cleared until they are written
// again, and then the check works as before.

struct ResetRun {
  std::vector<int> vrfs;
  bool cleared = false;      // tables not written since the reset
  uint64_t cleared_results = 0;
  uint64_t checked_while_cleared = 0;
  std::array<bool, kLanes> first_seen{};
  int resets = 0;
  int first_keys = 0;
  std::vector<std::pair<int, int>> rpf_words;  // table and address, before the reset
};

void reset_tables(Bench& bench, std::shared_ptr<ResetRun> run) {
  give_rpf_banks(bench);
  SmallFib::write(bench);
  for (int set = 0; set < 16; set++) {
    Word ports;
    for (int part = 0; part < 4; part++) ports.part[part] = bench.next();
    bench.word(kTabRpfSet, set, ports, false);
  }
  for (int path = 0; path < SmallFib::kPaths; path++) {
    bench.word(kTabRpfMap, path,
               map_word(!bench.chance(0.1), bench.chance(0.2), static_cast<int>(bench.random(16))),
               false);
  }
  for (int profile = 0; profile < kProfiles; profile++) {
    CheckProfile spec = check_profile(bench.chance(0.5), bench.chance(0.8) ? kRpfStrict : kRpfLoose,
                                      static_cast<int>(bench.random(4)), bench.chance(0.5),
                                      static_cast<int>(bench.random(16)));
    write_check_profile(bench, profile, spec, false);
  }
  bench.word(kTabResultCfg, 0, result_cfg_word(0, 0, 4, 0), false);
  bench.set_rpf_mirror(true);
  for (int vrf : run->vrfs) {
    for (int k = 0; k < 12; k++) {
      bool v6 = bench.chance(0.5);
      Prefix prefix = random_prefix(bench, v6, v6 ? 16 : 8, v6 ? 112 : 30);
      bench.route_add(vrf, v6, prefix.addr, prefix.len, SmallFib::result(bench));
    }
  }
  bench.set_rpf_mirror(false);
  for (int vrf : run->vrfs) {
    bench.rpf_route_add(vrf, false, 0, 0, SmallFib::result(bench));
    bench.rpf_route_add(vrf, true, 0, 0, SmallFib::result(bench));
  }
}

// RPF words the tables hold now, read back after the reset
void note_rpf_words(Bench& bench, ResetRun& run) {
  run.rpf_words.clear();
  int vrf = run.vrfs[bench.random(run.vrfs.size())];
  run.rpf_words.push_back({kTabRpfRoot4, vrf});
  run.rpf_words.push_back({kTabRpfRoot6, vrf});
  run.rpf_words.push_back({kTabRpfMap, static_cast<int>(bench.random(SmallFib::kPaths))});
  run.rpf_words.push_back({kTabRpfSet, static_cast<int>(bench.random(16))});
  for (int v6 = 0; v6 < 2; v6++) {
    auto image = bench.builder().image(vrf, v6 != 0, bench.current_epoch(), true);
    if (image && !image->nodes.empty()) {
      auto node = image->nodes.begin();
      run.rpf_words.push_back({kTabColumn1 + node->first.first - 1, node->first.second});
    }
  }
  for (const auto& [table, addr] : run.rpf_words) {
    if (bench.store().word(table, addr) == Word()) {
      throw std::runtime_error("reset: an RPF word to be read back is zero before the reset");
    }
  }
}

void reset_round(Bench& bench, std::shared_ptr<ResetRun> run, std::function<bool()> when,
                 int length) {
  auto checks = std::make_shared<int>(0);
  bench.then_do([&bench, run]() { note_rpf_words(bench, *run); });
  bench.then(when);
  bench.then_do([&bench, run, length]() {
    bench.log("reset for " + std::to_string(length) + " cycles");
    bench.set_rate(1.0, 1);
    run->first_seen = {};
    run->resets++;
    bench.request_reset(length);
  });
  bench.wait_cycles(2);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then_do([&bench]() { bench.set_rate(0.7, 32); });

  // Keys against the cleared tables, then the registers and words with none in flight
  bench.wait_cycles(800);
  bench.then_do([&bench]() { bench.set_keys(false); });
  bench.then([&bench]() { return bench.keys_idle(); });
  bench.check_counters();
  bench.then_do([&bench]() {
    bench.expect_register(kRegEccSbeCount, 0, "ECC_SBE_COUNT after reset");
    bench.expect_register(kRegEccDbeCount, 0, "ECC_DBE_COUNT after reset");
    bench.expect_register(kRegUpdErrCount, 0, "UPD_ERR_COUNT after reset");
    bench.expect_register(kRegIrqEnable, 0, "IRQ_ENABLE after reset");
  });
  for (int lane = 0; lane < kLanes; lane++) {
    for (int i = 0; i < 6; i++) {
      expect_indirect(
          bench, checks, lane,
          [run, i]() {
            return run->rpf_words[std::min<size_t>(i, run->rpf_words.size() - 1)];
          },
          "RPF word after the reset");
    }
  }
  bench.then_do([&bench, run, checks]() {
    if (*checks != 6 * kLanes) bench.fail("reset: RPF words read back " + std::to_string(*checks));
    bench.log("reset: " + std::to_string(run->cleared_results) +
              " results against the cleared tables");
    if (run->cleared_results < 300) bench.fail("reset: too few keys against the cleared tables");
    if (run->checked_while_cleared) {
      bench.fail("reset: " + std::to_string(run->checked_while_cleared) +
                 " keys checked before any profile turned the check on");
    }
  });

  // Tables written again
  bench.then_do([&bench, run]() {
    reset_tables(bench, run);
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
    run->cleared = false;
  });
  bench.wait_completions();
  bench.then_do([&bench]() { bench.set_keys(true); });
}

void test_rpf_reset(Bench& bench) {
  auto run = std::make_shared<ResetRun>();
  run->vrfs = {0, 4095, static_cast<int>(1 + bench.random(kVrfs - 2))};
  bench.set_active_vrfs(run->vrfs);
  bench.set_min_results(7000);
  bench.set_rate(0.7, 32);
  bench.set_backpressure(0.9, 6);
  bench.set_key_source([&bench](int lane, Key& key) {
    bench.random_key(lane, key);
    bench.aim_source(key);
    return true;
  });

  // The first ready cycle takes a key on both lanes, and a beat waits
  bench.on_reset([&bench, run]() {
    run->cleared = true;
    bench.commit();
  });
  bench.on_cycle([&bench, run]() {
    if (!bench.init_done() || bench.now() != bench.init_cycle() || run->resets == 0) return;
    for (int lane = 0; lane < kLanes; lane++) {
      if (bench.lane_accepted(lane) != 1) {
        bench.fail("reset: lane " + std::to_string(lane) + " took " +
                   std::to_string(bench.lane_accepted(lane)) + " keys in the first ready cycle");
      }
    }
  });
  bench.on_result([&bench, run](int lane, const Key& key, uint64_t accepted, const Answer& seen) {
    (void)key;
    if (!run->cleared) return;
    run->cleared_results++;
    if (seen.rpf_verdict != kVerdictNone) run->checked_while_cleared++;
    if (!run->first_seen[lane]) {
      run->first_seen[lane] = true;
      if (accepted == bench.init_cycle()) {
        run->first_keys++;
      } else {
        bench.fail("reset: lane " + std::to_string(lane) +
                   " first result after the reset is of cycle " + std::to_string(accepted) +
                   ", init done in " + std::to_string(bench.init_cycle()));
      }
    }
  });

  open_test(bench, [&bench, run]() { reset_tables(bench, run); });
  bench.wait_cycles(1000);

  // In mid-traffic
  reset_round(bench, run, []() { return true; }, 1 + static_cast<int>(bench.random(6)));
  bench.wait_cycles(1000);

  // In the middle of a batch of source routes, map entries and sets
  bench.then_do([&bench, run]() {
    for (int vrf : run->vrfs) {
      for (int k = 0; k < 6; k++) {
        bool v6 = bench.chance(0.5);
        Prefix prefix = random_prefix(bench, v6, v6 ? 16 : 8, v6 ? 112 : 30);
        bench.rpf_route_add(vrf, v6, prefix.addr, prefix.len, SmallFib::result(bench));
      }
    }
    for (int i = 0; i < 4; i++) {
      int port = static_cast<int>(bench.random(kPorts));
      bench.word(kTabRpfSet, static_cast<int>(bench.random(16)), rpf_set_word({port}), true);
      bench.word(kTabRpfMap, static_cast<int>(bench.random(SmallFib::kPaths)),
                 map_word(true, false, static_cast<int>(bench.random(16))), true);
    }
    bench.commit();
  });
  reset_round(
      bench, run, [&bench]() { return bench.stream_backlog() < 50 + bench.random(150); }, 3);
  bench.wait_cycles(2500);
  bench.then_do([&bench, run]() {
    if (run->first_keys != 2 * kLanes) {
      bench.fail("reset: " + std::to_string(run->first_keys) + " of " + std::to_string(2 * kLanes) +
                 " keys seen from the first ready cycle");
    }
  });
  expect_verdicts(bench, 500);
  close_test(bench);
}

}  // namespace

bool run_rpf_update_test(Bench& bench, const std::string& name) {
  if (name == "rpf_repoint") test_rpf_repoint(bench);
  else if (name == "rpf_shrink") test_rpf_shrink(bench);
  else if (name == "rpf_carve") test_rpf_carve(bench);
  else if (name == "rpf_rate") test_rpf_rate(bench);
  else if (name == "rpf_reset") test_rpf_reset(bench);
  else return false;
  return true;
}

}  // namespace ar
