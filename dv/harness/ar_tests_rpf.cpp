// Top-level tests of the reverse-path check

#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <tuple>

#include "ar_frr.h"
#include "ar_tests.h"

namespace ar {

namespace {

constexpr int kGroups = 16;
constexpr int kPairs = 64;
constexpr int kAdjacencies = 64;
constexpr int kAclSet = 1;
constexpr int kAclRule = 20;  // deny, redirect, to CPU and permit from here on
constexpr int kRedirectPath = 2;
constexpr int kRuleBeats = (kRuleBits + 63) / 64;

// FIB below the path list: groups of two member rows over all-up pairs

void write_fib(Bench& bench, int paths, const std::map<int, int>& path_groups) {
  std::vector<Word> words;
  for (int i = 0; i < kAdjacencies; i++) words.push_back(word_of(bench.next()));
  bench.burst(kTabAdj, 0, words);
  words.clear();
  for (int i = 0; i < kPairs; i++) words.push_back(pair_word(i, (i + 1) % kAdjacencies));
  bench.burst(kTabPair, 0, words);
  words.clear();
  for (int row = 0; row < 2 * kGroups; row++) {
    std::array<int, 4> slots = {-1, -1, -1, -1};
    slots[bench.random(4)] = static_cast<int>(bench.random(kPairs));
    for (auto& slot : slots) {
      if (slot < 0 && bench.chance(0.6)) slot = static_cast<int>(bench.random(kPairs));
    }
    words.push_back(member_word(slots));
  }
  bench.burst(kTabMember, 0, words);
  words.clear();
  for (int group = 0; group < kGroups; group++) words.push_back(group_word(true, 2 * group, 1));
  bench.burst(kTabGroup, 0, words);
  words.clear();
  for (int path = 0; path < paths; path++) {
    auto found = path_groups.find(path);
    int group = found == path_groups.end() ? path % kGroups : found->second;
    words.push_back(path_word(group >= 0, std::max(group, 0)));
  }
  bench.burst(kTabPath, 0, words);
}

// Rule set whose root is a leaf of four rules told apart by ACL key byte 36:
// deny, redirect, to CPU and permit for its low two bits 0 to 3
void write_acl_leaf(Bench& bench) {
  AclRuleList rules;
  Word root;
  root.set(0, 2, 3);
  const int actions[] = {kAclDeny, kAclRedirect, kAclToCpu, kAclPermit};
  for (int i = 0; i < 4; i++) {
    AclRule rule;
    rule.e_value = i;
    rule.e_mask = 3;
    rule.action = actions[i];
    rule.value = actions[i] == kAclRedirect ? kRedirectPath : 9;
    rules[kAclRule + i] = rule;
    bench.rewrite(kTabAclRule, kAclRule + i, acl_rule_word(rule), false, kRuleBeats);
    root.set(32 + 14 * i, 14, (1u << 13) | static_cast<uint32_t>(kAclRule + i));
  }
  bench.rewrite(kTabAclRoot, kAclSet, root, false, 8);
  bench.model().set_acl_rules(bench.open_epoch(), kAclSet, rules);
}

// The check's own bank in every column, and one more in the deep columns
void give_rpf_banks(Bench& bench, bool in_place) {
  for (int column = 1; column <= kColumns; column++) {
    bench.builder().set_owner(column, 3, kOwnerRpf);
    if (column >= 6) bench.builder().set_owner(column, 2, kOwnerRpf);
    bench.word(kTabCarve, column - 1, word_of(bench.builder().carve_word(column)), in_place);
  }
}

Word random_mask(Bench& bench, double density) {
  Word word;
  for (int port = 0; port < kPorts; port++) word.set(port, 1, bench.chance(density));
  return word;
}

RpfProfile random_rpf(Bench& bench, bool v6) {
  RpfProfile rpf;
  const int modes[] = {kRpfOff, kRpfLoose, kRpfLoose, kRpfStrict, kRpfStrict, kRpfStrict, 3};
  rpf.mode = modes[bench.random(7)];
  int length = v6 ? 16 : 4;
  rpf.offset = bench.chance(0.9) ? static_cast<int>(bench.random(kHeaderBytes - length + 1))
                                 : static_cast<int>(bench.random(64));
  rpf.allow_default = bench.chance(0.5);
  const int actions[] = {kRpfDrop, kRpfDrop, kRpfPunt, kRpfPunt, kRpfMark, kRpfMark, 3};
  rpf.action = actions[bench.random(7)];
  rpf.queue = static_cast<int>(bench.random(16));
  return rpf;
}

// Class of an RPF result for merging. Only path lists with equal map entries
// may share an interval, so any other result is a class of its own.
uint64_t merge_class(const std::vector<uint32_t>& map, uint32_t result) {
  if (result_kind(result) != kKindPath) return (1ULL << 32) | result;
  return map[result_value(result) & (map.size() - 1)];
}

// Decided result of a key before its check, as the coverage of the tests sees it
enum Decided : int {
  kDecForward,
  kDecDrop,
  kDecReceive,
  kDecDefault,
  kDecAclDeny,
  kDecAclRedirect,
  kDecAclCpu,
  kDecOther,
  kDecCount
};

const char* const kDecidedNames[kDecCount] = {"forward",     "drop",         "receive",
                                              "default unit", "ACL deny",     "ACL redirect",
                                              "ACL CPU",     "other"};

int decided_of(const Reads& reads) {
  if (reads.decided_status == kStPunt) return kDecOther;
  if (reads.decided_reason == kRsAclDeny) return kDecAclDeny;
  if (reads.decided_reason == kRsAclCpu) return kDecAclCpu;
  if (reads.decided_source == kSrcAcl && reads.decided_status == kStForward) return kDecAclRedirect;
  if (reads.decided_source == kSrcDefault) return kDecDefault;
  if (reads.decided_status == kStForward) return kDecForward;
  if (reads.decided_status == kStDrop) return kDecDrop;
  if (reads.decided_reason == kRsReceive) return kDecReceive;
  return kDecOther;
}

// Profile action as a column of the coverage tables: drop, punt, mark
int action_column(int action) {
  return action == kRpfPunt ? 1 : action == kRpfMark ? 2 : 0;
}

const char* const kActionNames[3] = {"drop", "punt", "mark"};

// Counts that a test must reach, with a name each
class Coverage {
 public:
  void hit(const std::string& name) { counts_[name]++; }
  void need(const std::string& name, uint64_t least) { needs_[name] = least; }
  uint64_t count(const std::string& name) const {
    auto found = counts_.find(name);
    return found == counts_.end() ? 0 : found->second;
  }

  void check(Bench& bench, const std::string& test) const {
    int short_of = 0;
    for (const auto& [name, least] : needs_) {
      uint64_t seen = count(name);
      if (seen < least) {
        bench.fail(test + ": " + name + " reached " + std::to_string(seen) + " times, " +
                   std::to_string(least) + " needed");
        short_of++;
      }
    }
    bench.log(test + ": " + std::to_string(needs_.size() - short_of) + " of " +
              std::to_string(needs_.size()) + " coverage points reached");
  }

  void log(Bench& bench, const std::string& prefix) const {
    for (const auto& [name, seen] : counts_) {
      if (name.compare(0, prefix.size(), prefix) == 0) {
        bench.log(name + ": " + std::to_string(seen));
      }
    }
  }

 private:
  std::map<std::string, uint64_t> counts_;
  std::map<std::string, uint64_t> needs_;
};

// rpf_mix: random profiles with the check off, loose and strict, 256-key
// bursts on both lanes, and table changes, RPF tables included, under them

constexpr uint64_t kMixResults = 30000;

struct MixPlane {
  explicit MixPlane(Bench& bench) : bench(bench) {}

  Bench& bench;
  int paths = 0;       // path lists routes use from the start
  int spare_paths = 0;  // above them, taken by new routes under traffic
  int next_spare = 0;
  int sets = 0;
  int spare_sets = 0;
  std::vector<uint32_t> map;             // RPF map as software keeps it
  std::map<int, uint64_t> set_freed_at;  // epoch whose commit dropped a set's last reference
  std::vector<int> vrfs;
  std::vector<std::tuple<int, bool, u128, int>> rpf_only;
  Coverage coverage;

  uint32_t random_result() {
    switch (bench.random(10)) {
      case 7: return make_result(kKindDrop, static_cast<uint32_t>(bench.next()));
      case 8: return make_result(kKindReceive, static_cast<uint32_t>(bench.next()));
      case 9: return make_result(kKindMiss, static_cast<uint32_t>(bench.next()));
      default: return make_result(kKindPath, static_cast<uint32_t>(bench.random(paths)));
    }
  }

  // Most entries come from a few sets, so that neighbouring intervals often
  // have equal entries and merge
  uint32_t random_entry(int live_sets) {
    int set = static_cast<int>(bench.random(bench.chance(0.7) ? 3 : live_sets));
    return rpf_map_entry(!bench.chance(0.12), bench.chance(0.1), set);
  }

  void write_map(int path, uint32_t entry, bool in_place) {
    int old_set = rpf_map_set(map[path]);
    map[path] = entry;
    bench.word(kTabRpfMap, path, word_of(entry), in_place);
    if (references(old_set) == 0) set_freed_at[old_set] = bench.open_epoch();
  }

  int references(int set) const {
    int count = 0;
    for (uint32_t entry : map) count += rpf_map_set(entry) == set ? 1 : 0;
    return count;
  }

  // A set no map entry names and no key in flight can read
  int free_set() {
    std::vector<int> free;
    for (int set = 0; set < sets + spare_sets; set++) {
      if (references(set)) continue;
      auto freed = set_freed_at.find(set);
      if (freed != set_freed_at.end() && freed->second > bench.completed_epoch()) continue;
      free.push_back(set);
    }
    return free.empty() ? -1 : free[bench.random(free.size())];
  }

  // RPF trees whose merged intervals may name `path`
  std::vector<std::pair<int, bool>> trees_with(int path) const {
    std::vector<std::pair<int, bool>> found;
    for (int vrf : vrfs) {
      for (int v6 = 0; v6 < 2; v6++) {
        const PrefixMap* prefixes = bench.builder().prefixes(vrf, v6 != 0, true);
        if (!prefixes) continue;
        for (const auto& [prefix, result] : *prefixes) {
          if (result_kind(result) == kKindPath && static_cast<int>(result_value(result)) == path) {
            found.push_back({vrf, v6 != 0});
            break;
          }
        }
      }
    }
    return found;
  }

  void add_route(int vrf, bool v6, uint32_t result) {
    int width = v6 ? 128 : 32;
    u128 addr = random_bits(bench) & width_mask(v6);
    int len = random_length(bench, v6);
    const PrefixMap* routes = bench.builder().prefixes(vrf, v6);
    if (routes && !routes->empty() && bench.chance(0.4)) {
      auto it = routes->begin();
      std::advance(it, bench.random(std::min<size_t>(routes->size(), 64)));
      int outer = it->first.second;
      if (outer < width) {
        len = outer + 1 + static_cast<int>(bench.random(width - outer));
        u128 span = len == width ? 0 : ((static_cast<u128>(1) << (width - len)) - 1);
        u128 inside = outer == 0 ? width_mask(v6) : ((static_cast<u128>(1) << (width - outer)) - 1);
        addr = it->first.first | (random_bits(bench) & inside & ~span);
      }
    }
    bench.route_add(vrf, v6, addr, len, result);
  }

  bool delete_route(int vrf, bool v6) {
    const PrefixMap* routes = bench.builder().prefixes(vrf, v6);
    if (!routes || routes->size() < 4) return false;
    auto it = routes->begin();
    std::advance(it, bench.random(routes->size()));
    auto key = it->first;
    bench.route_delete(vrf, v6, key.first, key.second);
    return true;
  }

  // A source route the destination does not have, or the removal of one
  int change_rpf_only(int vrf, bool v6) {
    if (!rpf_only.empty() && bench.chance(0.4)) {
      size_t index = bench.random(rpf_only.size());
      auto [old_vrf, old_v6, addr, len] = rpf_only[index];
      rpf_only[index] = rpf_only.back();
      rpf_only.pop_back();
      if (!bench.builder().has_route(old_vrf, old_v6, addr, len, true) ||
          bench.builder().has_route(old_vrf, old_v6, addr, len)) {
        return 0;
      }
      bench.rpf_route_delete(old_vrf, old_v6, addr, len);
      return 1;
    }
    u128 addr = random_bits(bench) & width_mask(v6);
    int len = random_length(bench, v6);
    u128 mask = len == 0 ? 0 : (width_mask(v6) & ~((static_cast<u128>(1) << ((v6 ? 128 : 32) - len)) - 1));
    addr &= mask;
    if (bench.builder().has_route(vrf, v6, addr, len, true)) return 0;
    bench.rpf_route_add(vrf, v6, addr, len, random_result());
    rpf_only.push_back({vrf, v6, addr, len});
    return 1;
  }
};

// One batch of table changes, within the commit's 16 in-place writes
void mix_round(Bench& bench, MixPlane& plane) {
  int budget = kMaxInPlace;
  std::set<std::tuple<int, bool, bool>> touched;  // trees whose root this batch writes
  auto touch = [&touched, &budget](int vrf, bool v6, bool rpf) {
    if (touched.insert({vrf, v6, rpf}).second) budget--;
  };
  auto rebuild_with = [&](int path) {
    for (const auto& [vrf, v6] : plane.trees_with(path)) {
      bench.builder().rebuild(vrf, v6, true);
      touch(vrf, v6, true);
    }
  };
  auto pick_vrf = [&]() { return plane.vrfs[bench.random(plane.vrfs.size())]; };
  int operations = 1 + static_cast<int>(bench.random(4));
  for (int op = 0; op < operations && budget > 4; op++) {
    switch (bench.random(12)) {
      case 0:
      case 1: {
        int vrf = pick_vrf();
        bool v6 = bench.chance(0.5);
        int changes = 1 + static_cast<int>(bench.random(4));
        for (int i = 0; i < changes; i++) {
          if (!bench.chance(0.4) || !plane.delete_route(vrf, v6)) {
            plane.add_route(vrf, v6, plane.random_result());
          }
        }
        touch(vrf, v6, false);
        touch(vrf, v6, true);
        plane.coverage.hit("mix change: routes");
        break;
      }
      case 2: {
        int vrf = pick_vrf();
        bool v6 = bench.chance(0.5);
        if (plane.change_rpf_only(vrf, v6)) {
          touch(vrf, v6, true);
          plane.coverage.hit("mix change: source route only");
        }
        break;
      }
      case 3:
      case 4: {
        int path = static_cast<int>(bench.random(plane.paths));
        if (plane.trees_with(path).size() + 1 > static_cast<size_t>(budget)) break;
        plane.write_map(path, plane.random_entry(plane.sets), true);
        budget--;
        rebuild_with(path);
        plane.coverage.hit("mix change: map entry in place");
        break;
      }
      case 5: {
        int set = static_cast<int>(bench.random(plane.sets));
        bench.word(kTabRpfSet, set, random_mask(bench, 0.5), true);
        budget--;
        plane.coverage.hit("mix change: set in place");
        break;
      }
      case 6: {
        // A free set written in shadow, then a map entry moved onto it
        int set = plane.free_set();
        int path = static_cast<int>(bench.random(plane.paths));
        if (set < 0 || plane.trees_with(path).size() + 1 > static_cast<size_t>(budget)) break;
        bench.word(kTabRpfSet, set, random_mask(bench, bench.chance(0.5) ? 0.9 : 0.2), false);
        plane.write_map(path, rpf_map_entry(true, bench.chance(0.1), set), true);
        budget--;
        rebuild_with(path);
        plane.coverage.hit("mix change: shadow set and map repoint");
        break;
      }
      case 7: {
        // A path list not yet used, written in shadow, then a route onto it
        if (plane.next_spare >= plane.paths + plane.spare_paths) break;
        int path = plane.next_spare++;
        bench.word(kTabPath, path, path_word(true, static_cast<int>(bench.random(kGroups))), false);
        plane.write_map(path, plane.random_entry(plane.sets), false);
        int vrf = pick_vrf();
        bool v6 = bench.chance(0.5);
        plane.add_route(vrf, v6, make_result(kKindPath, path));
        touch(vrf, v6, false);
        touch(vrf, v6, true);
        plane.coverage.hit("mix change: shadow path and map, new route");
        break;
      }
      case 8: {
        int profile = static_cast<int>(bench.random(kProfiles));
        Word word0 = bench.newest().profile[profile * 4];
        random_rpf(bench, word0.get(445, 1) != 0).put(word0);
        bench.word(kTabProfile, profile * 4, word0, true);
        budget--;
        plane.coverage.hit("mix change: profile");
        break;
      }
      case 9: {
        bench.word(kTabResultCfg, 0,
                   result_cfg_word(static_cast<int>(bench.random(4)),
                                   static_cast<int>(bench.random(16)),
                                   static_cast<int>(bench.random(8)),
                                   make_result(static_cast<int>(bench.random(4)),
                                               static_cast<uint32_t>(bench.random(plane.paths)))),
                   true);
        budget--;
        break;
      }
      case 10: {
        int path = static_cast<int>(bench.random(plane.paths));
        bench.word(kTabPath, path,
                   path_word(!bench.chance(0.05), static_cast<int>(bench.random(kGroups))), true);
        budget--;
        break;
      }
      default: {
        bench.word(kTabPortBind, static_cast<int>(bench.random(kPorts)),
                   binding_word(bench.chance(0.3), static_cast<int>(bench.random(kProfiles))),
                   true);
        budget--;
        break;
      }
    }
  }
  plane.coverage.hit("mix commits");
  bench.commit();
}

void test_rpf_mix(Bench& bench) {
  auto plane = std::make_shared<MixPlane>(bench);
  plane->paths = 192;
  plane->spare_paths = 64;
  plane->next_spare = plane->paths;
  plane->sets = 24;
  plane->spare_sets = 8;
  plane->map.assign(bench.geometry().depth(kTabRpfMap), 0);
  std::set<int> chosen = {0, kVrfs - 1};
  while (chosen.size() < 8) chosen.insert(static_cast<int>(bench.random(kVrfs)));
  plane->vrfs.assign(chosen.begin(), chosen.end());
  bench.set_active_vrfs(plane->vrfs);
  bench.set_min_results(kMixResults);
  bench.set_rate(0.7, 256, true);
  bench.set_update_gaps(0.1);
  bench.set_rpf_mirror(true);
  bench.builder().set_rpf_merge(
      [plane](uint32_t result) { return merge_class(plane->map, result); });
  bench.set_key_source([&bench](int lane, Key& key) {
    bench.random_key(lane, key);
    bench.aim_source(key);
    return true;
  });

  // Results are always taken, so no lane reaches its credit limit and the
  // bench fails any cycle in which key_ready is low, and any result that is
  // not presented exactly 72 cycles after its key
  bench.on_result([&bench, plane](int, const Key&, uint64_t, const Answer&) {
    const Reads& reads = bench.model().last_reads();
    static const char* const verdicts[] = {"not checked", "passed", "failed", "error"};
    plane->coverage.hit(std::string("mix verdict: ") + verdicts[reads.rpf_verdict & 3]);
    if (!reads.rpf) return;
    plane->coverage.hit(std::string("mix mode: ") + (reads.rpf_strict ? "strict" : "loose"));
    if (reads.rpf_verdict == kVerdictFailed && reads.decided_status != kStDrop) {
      plane->coverage.hit(std::string("mix failed, action ") +
                          kActionNames[action_column(reads.rpf_action)]);
    }
  });

  open_test(bench, [&bench, plane]() {
    write_fib(bench, plane->paths + plane->spare_paths, {});
    give_rpf_banks(bench, false);
    write_acl_leaf(bench);
    for (int profile = 0; profile < kProfiles; profile++) {
      ProfileSpec spec = random_profile(bench, 50);
      spec.rpf = random_rpf(bench, spec.v6);
      if (bench.chance(0.4)) spec.acl_set = kAclSet;
      write_profile(bench, profile, spec, false);
    }
    for (int port = 0; port < kPorts; port++) {
      if (bench.chance(0.15)) {
        bench.word(kTabPortBind, port,
                   binding_word(true, static_cast<int>(bench.random(kProfiles))), false);
      }
    }
    bench.word(kTabResultCfg, 0, result_cfg_word(0, 0, 4, 0), false);
    for (int set = 0; set < plane->sets + plane->spare_sets; set++) {
      double density = set == 0 ? 1.0 : set == 1 ? 0.0 : 0.2 + 0.1 * (set % 7);
      bench.word(kTabRpfSet, set, random_mask(bench, density), false);
    }
    for (int path = 0; path < plane->paths; path++) {
      plane->write_map(path, plane->random_entry(plane->sets), false);
    }
    for (int vrf : plane->vrfs) {
      for (int v6 = 0; v6 < 2; v6++) {
        if (bench.chance(0.7)) bench.route_add(vrf, v6 != 0, 0, 0, plane->random_result());
        for (int k = 0; k < 30; k++) plane->add_route(vrf, v6 != 0, plane->random_result());
        for (int k = 0; k < 6; k++) plane->change_rpf_only(vrf, v6 != 0);
      }
    }
  });
  bench.then_do([&bench]() {
    bench.log("rpf_mix: " + std::to_string(bench.builder().rpf_intervals_merged()) +
              " RPF intervals merged in the first build");
  });

  for (int round = 0; round < 40; round++) {
    bench.then([&bench]() { return bench.stream_backlog() < 600; });
    bench.then_do([&bench, plane]() { mix_round(bench, *plane); });
    bench.wait_cycles(250 + static_cast<int>(bench.random(500)));
    if (bench.chance(0.15)) bench.wait_completions();
  }

  // The rounds' drawn waits can end the traffic a few hundred results short
  // of the minimum, so keys keep coming under the last tables until it is met
  bench.then([&bench]() { return bench.results_checked() >= kMixResults; });
  bench.wait_cycles(500);
  bench.then_do([&bench, plane]() {
    bench.log("rpf_mix: " + std::to_string(bench.builder().rpf_intervals_merged()) +
              " RPF intervals merged over all builds, " +
              std::to_string(bench.rpf_carved_walks()) + " RPF walks left the RPF banks");
    for (const char* verdict : {"not checked", "passed", "failed"}) {
      plane->coverage.need(std::string("mix verdict: ") + verdict, 1000);
    }
    plane->coverage.need("mix mode: loose", 1000);
    for (uint64_t i = 0; i < bench.builder().rpf_intervals_merged(); i++) {
      plane->coverage.hit("mix intervals merged");
    }
    plane->coverage.need("mix intervals merged", 100);
    plane->coverage.need("mix mode: strict", 1000);
    for (const char* action : kActionNames) {
      plane->coverage.need(std::string("mix failed, action ") + action, 100);
    }
    for (const char* change : {"routes", "map entry in place", "set in place",
                               "shadow set and map repoint", "shadow path and map, new route",
                               "profile"}) {
      plane->coverage.need(std::string("mix change: ") + change, 1);
    }
    plane->coverage.log(bench, "mix");
    plane->coverage.check(bench, "rpf_mix");
    if (bench.rpf_carved_walks() != 0 || bench.carved_walks() != 0) {
      bench.fail("rpf_mix: " + std::to_string(bench.rpf_carved_walks()) + " RPF and " +
                 std::to_string(bench.carved_walks()) +
                 " LPM walks reached a bank of another owner, which the test never intends");
    }
  });
  close_test(bench);
}

// rpf_cases: directed sources, profiles and decided results, each phase
// under another default-unit mode

constexpr int kVrfA = 10;
constexpr int kVrfB = 2000;
constexpr int kBadPath = 62;
constexpr int kDefaultPath4 = 40;
constexpr int kDefaultPath6 = 41;
constexpr int kAclByte = 2;  // header byte that ACL key byte 36 takes

// Sets: every port, none, about half, a few low ports, the odd ports
constexpr int kSetAll = 0;
constexpr int kSetNone = 1;
constexpr int kSetHalf = 2;
constexpr int kSetFew = 3;
constexpr int kSetOdd = 4;

struct CaseProfile {
  bool v6;
  bool lpm_en;
  int mode;
  int action;
  bool allow_default;
  int queue;
  bool acl;
};

const CaseProfile kCaseProfiles[kProfiles] = {
    {false, true, kRpfLoose, kRpfDrop, false, 0, false},
    {false, true, kRpfStrict, 3, true, 4, false},
    {false, true, kRpfLoose, kRpfPunt, true, 5, false},
    {false, true, kRpfStrict, kRpfPunt, false, 11, false},
    {false, true, kRpfLoose, kRpfMark, false, 2, false},
    {false, true, kRpfStrict, kRpfMark, true, 0, false},
    {true, true, kRpfLoose, kRpfDrop, true, 0, false},
    {true, true, kRpfStrict, kRpfPunt, false, 3, false},
    {true, true, kRpfStrict, kRpfMark, true, 8, false},
    {true, true, kRpfLoose, kRpfPunt, false, 14, false},
    {false, true, kRpfOff, kRpfPunt, true, 6, false},
    {true, false, kRpfStrict, kRpfDrop, true, 1, false},
    {false, true, 3, kRpfPunt, true, 12, false},
    {false, true, kRpfLoose, kRpfDrop, true, 7, true},
    {false, true, kRpfStrict, kRpfPunt, false, 9, true},
    {false, true, kRpfLoose, kRpfMark, false, 10, true},
};

u128 v4(int a, int b, int c, int d) {
  return (static_cast<u128>(a) << 24) | (b << 16) | (c << 8) | d;
}

u128 v6_prefix(uint64_t high, uint64_t low) {
  return (static_cast<u128>(high) << 64) | low;
}

const u128 kHost6 = v6_prefix(0x20010db800000000ULL, 1);

// Address classes of the source and the destination
enum SourceClass : int {
  kSrcOutside,   // under the /0 in VRF A, under nothing in VRF B
  kSrcSpecific,  // a shorter path route (both VRFs, different answers)
  kSrcHost,      // exactly the /32 or /128 host route
  kSrcNearHost,  // next to the host route
  kSrcDropLeaf,
  kSrcReceiveLeaf,
  kSrcMissLeaf,
  kSrcInvalid,   // a path whose map entry is invalid
  kSrcNoPort,    // a path whose set is empty
  kSrcFiller,
  kSrcEdge,      // lowest or highest address
  kSourceClasses
};

const char* const kSourceNames[kSourceClasses] = {
    "outside", "specific", "host", "near host", "drop leaf", "receive leaf",
    "miss leaf", "invalid map", "empty set", "filler", "edge"};

enum DestClass : int { kDstForward, kDstDrop, kDstReceive, kDstBadPath, kDstMiss, kDestClasses };

struct CaseLabel {
  int source = 0;
  int dest = 0;
};

u128 random_under(Bench& bench, u128 prefix, int len, bool v6) {
  int width = v6 ? 128 : 32;
  u128 span = len == 0 ? width_mask(v6) : ((static_cast<u128>(1) << (width - len)) - 1);
  return (prefix & ~span & width_mask(v6)) | (random_bits(bench) & span);
}

u128 case_source(Bench& bench, bool v6, int cls) {
  if (!v6) {
    switch (cls) {
      case kSrcOutside: return v4(8, 0, 0, 0) | bench.random(1 << 24);
      case kSrcSpecific: {
        u128 addr = random_under(bench, v4(192, 168, 0, 0), 16, false);
        return addr == v4(192, 168, 7, 9) ? addr + 1 : addr;
      }
      case kSrcHost: return v4(192, 168, 7, 9);
      case kSrcNearHost: return bench.chance(0.5) ? v4(192, 168, 7, 8) : v4(192, 168, 7, 10);
      case kSrcDropLeaf: return random_under(bench, v4(172, 16, 0, 0), 14, false);
      case kSrcReceiveLeaf: return random_under(bench, v4(172, 20, 0, 0), 16, false);
      case kSrcMissLeaf: return random_under(bench, v4(172, 21, 0, 0), 16, false);
      case kSrcInvalid: return random_under(bench, v4(100, 64, 0, 0), 10, false);
      case kSrcNoPort: return random_under(bench, v4(198, 51, 100, 0), 24, false);
      case kSrcFiller: return random_under(bench, v4(60, 0, 0, 0), 8, false);
      default: return bench.chance(0.5) ? 0 : width_mask(false);
    }
  }
  switch (cls) {
    case kSrcOutside: return v6_prefix(0x3000000000000000ULL | (bench.next() >> 8), bench.next());
    case kSrcSpecific: {
      u128 addr = random_under(bench, v6_prefix(0x20010db800000000ULL, 0), 32, true);
      return addr == kHost6 ? addr + 2 : addr;
    }
    case kSrcHost: return kHost6;
    case kSrcNearHost: return bench.chance(0.5) ? kHost6 - 1 : kHost6 + 1;
    case kSrcDropLeaf: return random_under(bench, v6_prefix(0xfc00000000000000ULL, 0), 7, true);
    case kSrcReceiveLeaf: return random_under(bench, v6_prefix(0xfe80000000000000ULL, 0), 10, true);
    case kSrcMissLeaf:
      return random_under(bench, v6_prefix(0x20010db800000badULL, 0), 64, true);
    case kSrcInvalid: return random_under(bench, v6_prefix(0x2002000000000000ULL, 0), 16, true);
    case kSrcNoPort: return random_under(bench, v6_prefix(0x2003000000000000ULL, 0), 16, true);
    case kSrcFiller: return random_under(bench, v6_prefix(0x2400000000000000ULL, 0), 8, true);
    default: return bench.chance(0.5) ? 0 : width_mask(true);
  }
}

u128 case_dest(Bench& bench, bool v6, int cls) {
  if (!v6) {
    switch (cls) {
      case kDstForward: {
        u128 addr = random_under(bench, v4(10, 0, 0, 0), 8, false);
        return (addr >> 16) <= v4(0, 0, 10, 4) ? v4(10, 9, 0, 0) | (addr & 0xFFFF) : addr;
      }
      case kDstDrop: return random_under(bench, v4(10, 1, 0, 0), 16, false);
      case kDstReceive: return random_under(bench, v4(10, 2, 0, 0), 16, false);
      case kDstBadPath: return random_under(bench, v4(10, 4, 0, 0), 16, false);
      default: return random_under(bench, v4(11, 0, 0, 0), 8, false);
    }
  }
  switch (cls) {
    case kDstForward: return random_under(bench, v6_prefix(0x20010db8aaaa0000ULL, 0), 48, true);
    case kDstDrop: return random_under(bench, v6_prefix(0x20010db8dead0000ULL, 0), 48, true);
    case kDstReceive: return random_under(bench, v6_prefix(0xfd00000000000000ULL, 0), 8, true);
    case kDstBadPath: return random_under(bench, v6_prefix(0x20010db8bbbb0000ULL, 0), 48, true);
    default: return random_under(bench, v6_prefix(0x2a00000000000000ULL, 0), 8, true);
  }
}

void case_tables(Bench& bench) {
  // Path lists: 40 and 41 carry the default routes on the group of path 1
  write_fib(bench, 64, {{kDefaultPath4, 1}, {kDefaultPath6, 1}, {kBadPath, -1}});
  give_rpf_banks(bench, false);
  write_acl_leaf(bench);
  bench.word(kTabResultCfg, 0, result_cfg_word(0, 0, 4, 0), false);

  // Sets and map entries
  bench.word(kTabRpfSet, kSetAll, random_mask(bench, 1.0), false);
  bench.word(kTabRpfSet, kSetNone, Word(), false);
  bench.word(kTabRpfSet, kSetHalf, random_mask(bench, 0.5), false);
  Word few = rpf_set_word({0, 3, 5, 7, 200});
  bench.word(kTabRpfSet, kSetFew, few, false);
  Word odd;
  for (int port = 1; port < kPorts; port += 2) odd.set(port, 1, 1);
  bench.word(kTabRpfSet, kSetOdd, odd, false);
  const std::vector<std::pair<int, uint32_t>> entries = {
      {1, rpf_map_entry(true, false, kSetHalf)},
      {kRedirectPath, rpf_map_entry(true, false, kSetAll)},
      {3, rpf_map_entry(true, false, kSetFew)},
      {4, rpf_map_entry(true, false, kSetOdd)},
      {5, rpf_map_entry(false, false, kSetAll)},
      {6, rpf_map_entry(true, false, kSetNone)},
      {7, rpf_map_entry(true, false, kSetOdd)},
      {8, rpf_map_entry(true, false, kSetHalf)},
      {9, rpf_map_entry(true, false, kSetFew)},
      {10, rpf_map_entry(true, false, kSetOdd)},
      {kDefaultPath4, rpf_map_entry(true, true, kSetAll)},
      {kDefaultPath6, rpf_map_entry(true, true, kSetHalf)}};
  for (const auto& [path, entry] : entries) {
    bench.word(kTabRpfMap, path, word_of(entry), false);
  }
  for (int path = 11; path < 31; path++) {
    bench.word(kTabRpfMap, path,
               word_of(rpf_map_entry(true, false, static_cast<int>(bench.random(5)))), false);
  }

  // Profiles
  for (int profile = 0; profile < kProfiles; profile++) {
    const CaseProfile& spec = kCaseProfiles[profile];
    ProfileSpec words_spec;
    words_spec.lpm_en = spec.lpm_en;
    words_spec.v6 = spec.v6;
    words_spec.offset = spec.v6 ? 24 : 16;
    words_spec.precedence = {spec.acl ? kSrcAcl : kSrcLpm, spec.acl ? kSrcLpm : 0, 0};
    words_spec.acl_set = spec.acl ? kAclSet : -1;
    words_spec.rpf = {spec.v6 ? 8 : 12, spec.mode, spec.allow_default, spec.action, spec.queue};
    auto words = profile_words(bench, words_spec);
    words[0].set(222 + 6 * 36, 6, kAclByte);
    words[2].set(0, 8, 0xFF);
    for (int w = 0; w < 3; w++) bench.word(kTabProfile, profile * 4 + w, words[w], false);
  }

  // Destination routes: the same classes in both VRFs, and a default route
  // in VRF B on the group of its specific route
  for (int vrf : {kVrfA, kVrfB}) {
    int forward = vrf == kVrfA ? 1 : 7;
    bench.route_add(vrf, false, v4(10, 0, 0, 0), 8, make_result(kKindPath, forward));
    bench.route_add(vrf, false, v4(10, 1, 0, 0), 16, make_result(kKindDrop, 0x1234));
    bench.route_add(vrf, false, v4(10, 2, 0, 0), 16, make_result(kKindReceive, 7));
    bench.route_add(vrf, false, v4(10, 3, 0, 0), 16, make_result(kKindMiss, 9));
    bench.route_add(vrf, false, v4(10, 4, 0, 0), 16, make_result(kKindPath, kBadPath));
    bench.route_add(vrf, true, v6_prefix(0x20010db8aaaa0000ULL, 0), 48,
                    make_result(kKindPath, vrf == kVrfA ? 8 : 10));
    bench.route_add(vrf, true, v6_prefix(0x20010db8dead0000ULL, 0), 48,
                    make_result(kKindDrop, 5));
    bench.route_add(vrf, true, v6_prefix(0xfd00000000000000ULL, 0), 8,
                    make_result(kKindReceive, 12));
    bench.route_add(vrf, true, v6_prefix(0x20010db8bbbb0000ULL, 0), 48,
                    make_result(kKindPath, kBadPath));
  }
  bench.route_add(kVrfB, false, 0, 0, make_result(kKindPath, kDefaultPath4));

  // Source routes. VRF A has the default routes, VRF B none, and the host
  // routes answer differently in the two.
  bench.rpf_route_add(kVrfA, false, 0, 0, make_result(kKindPath, kDefaultPath4));
  bench.rpf_route_add(kVrfA, false, v4(192, 168, 0, 0), 16, make_result(kKindPath, 1));
  bench.rpf_route_add(kVrfA, false, v4(192, 168, 7, 9), 32, make_result(kKindPath, 3));
  bench.rpf_route_add(kVrfA, false, v4(172, 16, 0, 0), 12, make_result(kKindDrop, 3));
  bench.rpf_route_add(kVrfA, false, v4(172, 20, 0, 0), 16, make_result(kKindReceive, 1));
  bench.rpf_route_add(kVrfA, false, v4(172, 21, 0, 0), 16, make_result(kKindMiss, 1));
  bench.rpf_route_add(kVrfA, false, v4(100, 64, 0, 0), 10, make_result(kKindPath, 5));
  bench.rpf_route_add(kVrfA, false, v4(198, 51, 100, 0), 24, make_result(kKindPath, 6));
  bench.rpf_route_add(kVrfB, false, v4(192, 168, 0, 0), 16, make_result(kKindReceive, 2));
  bench.rpf_route_add(kVrfB, false, v4(192, 168, 7, 9), 32, make_result(kKindPath, 7));
  bench.rpf_route_add(kVrfB, false, v4(172, 16, 0, 0), 12, make_result(kKindPath, 1));
  bench.rpf_route_add(kVrfB, false, v4(100, 64, 0, 0), 10, make_result(kKindPath, 4));

  bench.rpf_route_add(kVrfA, true, 0, 0, make_result(kKindPath, kDefaultPath6));
  bench.rpf_route_add(kVrfA, true, v6_prefix(0x20010db800000000ULL, 0), 32,
                      make_result(kKindPath, 8));
  bench.rpf_route_add(kVrfA, true, kHost6, 128, make_result(kKindPath, 9));
  bench.rpf_route_add(kVrfA, true, v6_prefix(0xfc00000000000000ULL, 0), 7,
                      make_result(kKindDrop, 0));
  bench.rpf_route_add(kVrfA, true, v6_prefix(0xfe80000000000000ULL, 0), 10,
                      make_result(kKindReceive, 0));
  bench.rpf_route_add(kVrfA, true, v6_prefix(0x20010db800000badULL, 0), 64,
                      make_result(kKindMiss, 0));
  bench.rpf_route_add(kVrfA, true, v6_prefix(0x2002000000000000ULL, 0), 16,
                      make_result(kKindPath, 5));
  bench.rpf_route_add(kVrfA, true, v6_prefix(0x2003000000000000ULL, 0), 16,
                      make_result(kKindPath, 6));
  bench.rpf_route_add(kVrfB, true, v6_prefix(0x20010db800000000ULL, 0), 32,
                      make_result(kKindPath, 10));
  bench.rpf_route_add(kVrfB, true, kHost6, 128, make_result(kKindDrop, 0));
  bench.rpf_route_add(kVrfB, true, v6_prefix(0xfe80000000000000ULL, 0), 10,
                      make_result(kKindPath, 3));

  // Fillers deepen the trees
  for (int vrf : {kVrfA, kVrfB}) {
    for (int v6 = 0; v6 < 2; v6++) {
      u128 base = v6 ? v6_prefix(0x2400000000000000ULL, 0) : v4(60, 0, 0, 0);
      for (int k = 0; k < 40; k++) {
        int len = v6 ? 16 + static_cast<int>(bench.random(49)) : 12 + static_cast<int>(bench.random(21));
        u128 addr = random_under(bench, base, 8, v6 != 0);
        uint32_t result = bench.chance(0.8)
                              ? make_result(kKindPath, 11 + static_cast<uint32_t>(bench.random(20)))
                              : make_result(static_cast<int>(bench.random(4)), 0);
        if (!bench.builder().has_route(vrf, v6 != 0, addr, len, true)) {
          bench.rpf_route_add(vrf, v6 != 0, addr, len, result);
        }
      }
    }
  }
}

void test_rpf_cases(Bench& bench) {
  auto coverage = std::make_shared<Coverage>();
  auto labels = std::make_shared<std::array<std::deque<CaseLabel>, kLanes>>();
  bench.set_min_results(12000);
  bench.set_rate(0.5, 16);
  bench.set_cpu_counters(true);
  bench.set_key_source([&bench, labels](int lane, Key& key) {
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.vrf = bench.chance(0.6) ? kVrfA : kVrfB;
    key.profile = static_cast<int>(bench.random(kProfiles));
    key.port = bench.chance(0.5) ? static_cast<int>(bench.random(16))
                                 : static_cast<int>(bench.random(kPorts));
    const CaseProfile& spec = kCaseProfiles[key.profile];
    CaseLabel label;
    label.source = static_cast<int>(bench.random(kSourceClasses));
    label.dest = static_cast<int>(bench.random(kDestClasses));
    bench.place_address(key, spec.v6 ? 24 : 16, spec.v6, case_dest(bench, spec.v6, label.dest));
    bench.place_address(key, spec.v6 ? 8 : 12, spec.v6, case_source(bench, spec.v6, label.source));
    (*labels)[lane].push_back(label);
    return true;
  });

  // Every result, from the model's view of the key
  bench.on_result([&bench, coverage, labels](int lane, const Key& key, uint64_t,
                                             const Answer&) {
    if ((*labels)[lane].empty()) {
      bench.fail("rpf_cases: a result with no key of the case list");
      return;
    }
    CaseLabel label = (*labels)[lane].front();
    (*labels)[lane].pop_front();
    const Reads& reads = bench.model().last_reads();
    const CaseProfile& spec = kCaseProfiles[key.profile];
    std::string vrf = key.vrf == kVrfA ? "A" : "B";
    std::string family = spec.v6 ? "IPv6" : "IPv4";
    coverage->hit("source " + family + " " + kSourceNames[label.source] + " VRF " + vrf);
    if (!reads.rpf) {
      coverage->hit(reads.rpf_verdict == kVerdictNone ? "check off, not checked"
                                                      : "check off, checked");
      return;
    }
    std::string mode = reads.rpf_strict ? "strict" : "loose";
    static const char* const kinds[] = {"miss", "path", "drop", "receive"};
    int kind = result_kind(reads.rpf_result);
    coverage->hit(std::string("leaf ") + kinds[kind] + " " + mode);
    if (reads.rpf_map >= 0) {
      uint32_t entry = bench.model().newest().rpf_map[reads.rpf_map];
      if (rpf_map_valid(entry) && rpf_map_default(entry)) {
        coverage->hit(std::string("default entry, allow ") +
                      (reads.rpf_allow_default ? "1" : "0") + ", verdict " +
                      std::to_string(reads.rpf_verdict));
      }
    }
    if (label.source == kSrcHost) {
      coverage->hit("host " + family + " VRF " + vrf + " leaf " + kinds[kind] + " " +
                    std::to_string(result_value(reads.rpf_result)));
    }
    if (reads.rpf_verdict == kVerdictFailed) {
      int decided = decided_of(reads);
      coverage->hit(std::string("failed ") + kActionNames[action_column(reads.rpf_action)] +
                    " on " + kDecidedNames[decided]);
    }
  });

  open_test(bench, [&bench]() { case_tables(bench); });

  // Default unit by hash, round robin, a path action and a drop action
  const Word defaults[] = {result_cfg_word(0, 0, 4, 0), result_cfg_word(1, 4, 2, 0),
                           result_cfg_word(2, 0, 0, make_result(kKindPath, 4)),
                           result_cfg_word(2, 0, 0, make_result(kKindDrop, 0))};
  for (int phase = 0; phase < 4; phase++) {
    if (phase > 0) {
      Word word = defaults[phase];
      bench.then_do([&bench, word]() {
        bench.word(kTabResultCfg, 0, word, true);
        bench.commit();
      });
    }
    bench.wait_cycles(3500);
  }

  bench.then_do([&bench, coverage]() {
    for (const char* action : kActionNames) {
      for (int decided : {kDecForward, kDecDrop, kDecReceive, kDecDefault, kDecAclDeny,
                          kDecAclRedirect, kDecAclCpu}) {
        coverage->need(std::string("failed ") + action + " on " + kDecidedNames[decided], 3);
      }
    }
    for (const char* kind : {"miss", "path", "drop", "receive"}) {
      for (const char* mode : {"loose", "strict"}) {
        coverage->need(std::string("leaf ") + kind + " " + mode, 20);
      }
    }
    for (const char* allow : {"0", "1"}) {
      for (int verdict : {kVerdictPassed, kVerdictFailed}) {
        if (std::string(allow) == "0" && verdict == kVerdictPassed) continue;
        coverage->need(std::string("default entry, allow ") + allow + ", verdict " +
                           std::to_string(verdict),
                       10);
      }
    }
    // One source address, two VRFs, two answers
    coverage->need("host IPv4 VRF A leaf path 3", 10);
    coverage->need("host IPv4 VRF B leaf path 7", 10);
    coverage->need("host IPv6 VRF A leaf path 9", 10);
    coverage->need("host IPv6 VRF B leaf drop 0", 10);
    coverage->need("check off, not checked", 100);
    for (const char* family : {"IPv4", "IPv6"}) {
      for (const char* source : {"outside", "host", "edge"}) {
        for (const char* vrf : {"A", "B"}) {
          coverage->need(std::string("source ") + family + " " + source + " VRF " + vrf, 10);
        }
      }
    }
    coverage->log(bench, "");
    coverage->check(bench, "rpf_cases");
  });
  close_test(bench);
}

}  // namespace

bool run_rpf_test(Bench& bench, const std::string& name) {
  if (name == "rpf_mix") {
    test_rpf_mix(bench);
    return true;
  }
  if (name == "rpf_cases") {
    test_rpf_cases(bench);
    return true;
  }
  return false;
}

}  // namespace ar
