// Top-level tests of table errors in the reverse-path check and of its scrubbing

#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "ar_frr.h"
#include "ar_model_acl.h"
#include "ar_tests.h"

namespace ar {

namespace {

constexpr int kVrf = 7;
constexpr int kDenySet = 6;
constexpr int kDenyRule = 55;
constexpr int kMapEntries = SmallFib::kPaths;
constexpr int kSets = 4;
constexpr uint32_t kRegScrubPasses = 0x258;  // lane l at +0x80 l

// Profiles of the error tests. Profiles 3 and 6 read the source address from
// the destination's bytes, so their RPF walk visits the replica of every node
// that their destination walk visits.
enum RpfTestProfile : int {
  kLoose4 = 0,
  kStrict6 = 1,
  kOff4 = 2,
  kSame4 = 3,
  kDeny4 = 4,
  kOff6 = 5,
  kSame6 = 6,
  kTestProfiles = 7
};

constexpr int kLpmOffset4 = 16;
constexpr int kLpmOffset6 = 8;

ProfileSpec rpf_spec(int profile) {
  ProfileSpec spec;
  spec.v6 = profile == kStrict6 || profile == kOff6 || profile == kSame6;
  spec.offset = spec.v6 ? kLpmOffset6 : kLpmOffset4;
  switch (profile) {
    case kLoose4: spec.rpf = {12, kRpfLoose, false, kRpfDrop, 0}; break;
    case kStrict6: spec.rpf = {24, kRpfStrict, true, kRpfPunt, 5}; break;
    case kOff4: spec.rpf = {12, kRpfOff, true, kRpfPunt, 3}; break;
    case kSame4: spec.rpf = {kLpmOffset4, kRpfStrict, true, kRpfMark, 0}; break;
    case kDeny4:
      spec.rpf = {12, kRpfStrict, false, kRpfPunt, 9};
      spec.precedence = {kSrcAcl, kSrcLpm, 0};
      spec.acl_set = kDenySet;
      break;
    case kOff6: spec.rpf = {24, 3, true, kRpfDrop, 0}; break;  // the reserved mode, read as off
    default: spec.rpf = {kLpmOffset6, kRpfLoose, false, kRpfDrop, 0}; break;
  }
  return spec;
}

bool profile_v6(int profile) {
  return rpf_spec(profile).v6;
}

bool profile_on(int profile) {
  return rpf_spec(profile).rpf.on();
}

// What a test needs from each result
struct Seen {
  int lane = 0;
  int vrf = 0;
  int profile = 0;
  Answer answer;
};

// Keys and the addresses they aim at. With `focus` set, most keys of the
// test VRF take one of its source addresses. With `same_only` every key of
// the test VRF uses profile 3 or 6, and with `off_only` a profile with the
// check off.
struct RpfPlan {
  std::shared_ptr<EccPlan> ecc = std::make_shared<EccPlan>();
  std::vector<std::pair<u128, bool>> focus;
  bool same_only = false;
  bool off_only = false;
  std::vector<Seen> seen;
  std::vector<int> others = {300, 4000};
};

int pick_profile(Bench& bench, const RpfPlan& plan, int vrf, int v6) {
  if (plan.same_only && vrf == kVrf) {
    if (v6 < 0) v6 = static_cast<int>(bench.random(2));
    return v6 ? kSame6 : kSame4;
  }
  std::vector<int> choices;
  for (int profile = 0; profile < kTestProfiles; profile++) {
    if (plan.off_only && vrf == kVrf && profile_on(profile)) continue;
    if (v6 < 0 || profile_v6(profile) == (v6 != 0)) choices.push_back(profile);
  }
  return choices[bench.random(choices.size())];
}

void place_source(Bench& bench, Key& key, u128 addr, bool v6) {
  bench.place_address(key, rpf_spec(key.profile).rpf.offset, v6, addr);
}

void rpf_keys(Bench& bench, std::shared_ptr<RpfPlan> plan) {
  bench.set_key_source([&bench, plan](int lane, Key& key) {
    (void)lane;
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.port = static_cast<int>(bench.random(kPorts));
    if (!plan->focus.empty() && bench.chance(0.6)) {
      auto [addr, v6] = plan->focus[bench.random(plan->focus.size())];
      key.vrf = kVrf;
      key.profile = pick_profile(bench, *plan, kVrf, v6 ? 1 : 0);
      bench.aim(key);
      place_source(bench, key, addr, v6);
      return true;
    }
    key.vrf = plan->others.empty() || bench.chance(0.6)
                  ? kVrf
                  : plan->others[bench.random(plan->others.size())];
    key.profile = pick_profile(bench, *plan, key.vrf, -1);
    bench.aim(key);
    bench.aim_source(key);
    return true;
  });
}

void rpf_source(Bench& bench, std::shared_ptr<RpfPlan> plan) {
  rpf_keys(bench, plan);
  bench.on_result([plan](int lane, const Key& key, uint64_t, const Answer& answer) {
    plan->seen.push_back({lane, key.vrf, key.profile, answer});
  });
}

// RPF map entries of the small FIB's paths: two default entries and an
// invalid one, over four port sets
uint32_t map_entry_of(int path) {
  switch (path) {
    case 1: return rpf_map_entry(true, true, 1);
    case 5: return rpf_map_entry(false, false, 2);
    case 7: return rpf_map_entry(true, true, 2);
    default: return rpf_map_entry(true, false, path % kSets);
  }
}

Word random_set_word(Bench& bench) {
  std::vector<int> ports;
  for (int port = 0; port < kPorts; port++) {
    if (bench.chance(0.5)) ports.push_back(port);
  }
  return rpf_set_word(ports);
}

// Banks 2 and 3 of every column hold the RPF trees, banks 0 and 1 the
// destination trees. Every route goes to both.
void rpf_tables(Bench& bench, const std::vector<int>& vrfs, int routes4, int routes6) {
  SmallFib::write(bench);
  for (int column = 1; column <= kColumns; column++) {
    bench.builder().set_owner(column, 2, kOwnerRpf);
    bench.builder().set_owner(column, 3, kOwnerRpf);
    bench.word(kTabCarve, column - 1, word_of(bench.builder().carve_word(column)), false);
  }
  bench.set_rpf_mirror(true);
  for (int profile = 0; profile < kTestProfiles; profile++) {
    write_profile(bench, profile, rpf_spec(profile), false);
  }
  AclRule deny;
  deny.action = kAclDeny;
  bench.rewrite(kTabAclRule, kDenyRule, acl_rule_word(deny), false, (kRuleBits + 63) / 64);
  Word root;
  root.set(0, 2, 3);
  root.set(32, 14, (1u << 13) | kDenyRule);
  bench.rewrite(kTabAclRoot, kDenySet, root, false, 8);
  bench.model().set_acl_rules(bench.open_epoch(), kDenySet, AclRuleList{{kDenyRule, deny}});

  bench.word(kTabResultCfg, 0, result_cfg_word(1, 0, 4, 0), false);
  for (int path = 0; path < kMapEntries; path++) {
    bench.word(kTabRpfMap, path, word_of(map_entry_of(path)), false);
  }
  for (int set = 0; set < kSets; set++) bench.word(kTabRpfSet, set, random_set_word(bench), false);
  for (int vrf : vrfs) {
    bench.route_add(vrf, false, 0, 0, make_result(kKindPath, 1));
    bench.route_add(vrf, true, 0, 0, make_result(kKindPath, 7));
    for (int i = 0; i < routes4; i++) {
      bench.route_add(vrf, false, random_bits(bench) & width_mask(false),
                      8 + static_cast<int>(bench.random(25)), SmallFib::result(bench));
    }
    for (int i = 0; i < routes6; i++) {
      bench.route_add(vrf, true, random_bits(bench), 16 + static_cast<int>(bench.random(100)),
                      SmallFib::result(bench));
    }
  }
}

// Source addresses

// Addresses of the RPF view of `vrf` whose longest match passes `keep`
std::vector<std::pair<u128, bool>> sources_where(Bench& bench, int vrf,
                                                 std::function<bool(uint32_t)> keep) {
  std::vector<std::pair<u128, bool>> found;
  for (int v6 = 0; v6 < 2; v6++) {
    auto routes = bench.model().rpf_routes(vrf, v6 != 0);
    if (!routes) continue;
    int width = v6 ? 128 : 32;
    for (const auto& route : routes->routes()) {
      for (int sample = 0; sample < 4; sample++) {
        u128 span = route.len == 0 ? width_mask(v6 != 0)
                                   : ((static_cast<u128>(1) << (width - route.len)) - 1);
        u128 addr = route.addr | (random_bits(bench) & span);
        uint32_t result = 0;
        routes->lookup(addr, result);
        if (keep(result)) found.push_back({addr, v6 != 0});
      }
    }
  }
  return found;
}

// Addresses whose walk in the destination or the RPF tree reads column word
// `addr` of `column`
std::vector<u128> addresses_through(Bench& bench, int vrf, bool v6, bool rpf, int column,
                                    int addr) {
  std::vector<u128> found;
  auto routes = rpf ? bench.model().rpf_routes(vrf, v6) : bench.model().routes(vrf, v6);
  if (!routes) return found;
  int width = v6 ? 128 : 32;
  for (const auto& route : routes->routes()) {
    for (int sample = 0; sample < 8; sample++) {
      u128 span =
          route.len == 0 ? width_mask(v6) : ((static_cast<u128>(1) << (width - route.len)) - 1);
      u128 value = route.addr | (random_bits(bench) & span);
      for (const auto& node : bench.builder().walk(vrf, v6, value, bench.current_epoch(), rpf)) {
        if (node.column == column && node.addr == addr) found.push_back(value);
      }
    }
  }
  return found;
}

std::vector<std::pair<u128, bool>> with_family(const std::vector<u128>& addrs, bool v6) {
  std::vector<std::pair<u128, bool>> tagged;
  for (u128 addr : addrs) tagged.push_back({addr, v6});
  return tagged;
}

// A node of an RPF tree in its shallowest or deepest column
std::pair<int, int> rpf_node(Bench& bench, int vrf, bool v6, bool deepest) {
  auto image = bench.builder().image(vrf, v6, bench.current_epoch(), true);
  if (!image || image->nodes.empty()) {
    throw std::runtime_error("test: the RPF tree has no column node");
  }
  int column = deepest ? 0 : kColumns + 1;
  for (const auto& [place, word] : image->nodes) {
    column = deepest ? std::max(column, place.first) : std::min(column, place.first);
  }
  std::vector<int> addrs;
  for (const auto& [place, word] : image->nodes) {
    if (place.first == column) addrs.push_back(place.second);
  }
  return {column, addrs[bench.random(addrs.size())]};
}

int bank_of(Bench& bench, int column, int addr) {
  return addr >> bench.geometry().column_row_bits(column);
}

// A destination node and its RPF replica in the same column, such that a
// key of profile 3 or 6 reads either exactly when it reads the other
struct NodePair {
  int column = 0;
  int lpm = 0;
  int rpf = 0;
  std::vector<u128> addrs;
};

NodePair replica_pair(Bench& bench, int vrf, bool v6) {
  auto routes = bench.model().routes(vrf, v6);
  int width = v6 ? 128 : 32;
  uint64_t epoch = bench.current_epoch();
  for (int tries = 0; tries < 200; tries++) {
    const Route& route = routes->routes()[bench.random(routes->routes().size())];
    u128 span =
        route.len == 0 ? width_mask(v6) : ((static_cast<u128>(1) << (width - route.len)) - 1);
    u128 addr = route.addr | (random_bits(bench) & span);
    auto lpm = bench.builder().walk(vrf, v6, addr, epoch);
    auto rpf = bench.builder().walk(vrf, v6, addr, epoch, true);
    if (lpm.empty() || rpf.empty() || lpm.back().column != rpf.back().column) continue;
    NodePair pair{lpm.back().column, lpm.back().addr, rpf.back().addr, {}};
    auto through_lpm = addresses_through(bench, vrf, v6, false, pair.column, pair.lpm);
    auto through_rpf = addresses_through(bench, vrf, v6, true, pair.column, pair.rpf);
    bool same = !through_lpm.empty();
    for (u128 value : through_lpm) {
      bool hit = false;
      for (const auto& node : bench.builder().walk(vrf, v6, value, epoch, true)) {
        hit = hit || (node.column == pair.column && node.addr == pair.rpf);
      }
      same = same && hit;
    }
    for (u128 value : through_rpf) {
      bool hit = false;
      for (const auto& node : bench.builder().walk(vrf, v6, value, epoch)) {
        hit = hit || (node.column == pair.column && node.addr == pair.lpm);
      }
      same = same && hit;
    }
    if (!same) continue;
    pair.addrs = through_lpm;
    return pair;
  }
  throw std::runtime_error("test: no destination node with a replica read by the same keys");
}

// Checks over the results of a phase

using SeenTest = std::function<bool(const Seen&)>;

// At least `least` results of the phase pass `test`
void expect_seen(Bench& bench, std::shared_ptr<RpfPlan> plan, const std::string& what,
                 uint64_t least, SeenTest test) {
  bench.then_do([&bench, plan, what, least, test]() {
    uint64_t count = 0;
    for (const Seen& seen : plan->seen) count += test(seen) ? 1 : 0;
    bench.log("rpf: " + std::to_string(count) + " results " + what);
    if (count < least) {
      bench.fail("rpf: only " + std::to_string(count) + " results " + what + ", at least " +
                 std::to_string(least) + " needed");
    }
  });
}

// No result of the phase passes `test`
void expect_none(Bench& bench, std::shared_ptr<RpfPlan> plan, const std::string& what,
                 SeenTest test) {
  bench.then_do([&bench, plan, what, test]() {
    for (const Seen& seen : plan->seen) {
      if (!test(seen)) continue;
      bench.fail("rpf: lane " + std::to_string(seen.lane) + " vrf " + std::to_string(seen.vrf) +
                 " profile " + std::to_string(seen.profile) + " " + what + ": " +
                 seen.answer.text());
      return;
    }
  });
}

bool punted(const Seen& seen) {
  return seen.answer.status == kStPunt;
}

// A phase with the key options reset
void plain_phase(Bench& bench, std::shared_ptr<RpfPlan> plan, EccPhase::Repair repair,
                 std::function<EccPhase()> make) {
  ecc_phase(bench, plan->ecc, repair, [plan, make]() {
    plan->seen.clear();
    plan->focus.clear();
    plan->same_only = false;
    plan->off_only = false;
    return make();
  });
}

// A phase whose damage is only in RPF tables: keys with the check off are
// never punted
void rpf_phase(Bench& bench, std::shared_ptr<RpfPlan> plan, EccPhase::Repair repair,
               std::function<EccPhase()> make) {
  plain_phase(bench, plan, repair, make);
  expect_none(bench, plan, "with the check off is an error punt", [](const Seen& seen) {
    return !profile_on(seen.profile) && punted(seen);
  });
}

// Two keys whose reads meet in one cycle

// Routes of the order VRF, the same in the RPF view: 10.0.0.0/8 to path 3,
// 20.0.0.0/8 dropped, 30.0.0.0/8 to path 4, and enough others that the
// tree has a column level
constexpr int kOrderVrf = 50;

void order_routes(Bench& bench) {
  bench.route_add(kOrderVrf, false, 0x0A000000, 8, make_result(kKindPath, 3));
  bench.route_add(kOrderVrf, false, 0x14000000, 8, make_result(kKindDrop, 0));
  bench.route_add(kOrderVrf, false, 0x1E000000, 8, make_result(kKindPath, 4));
  for (uint32_t block = 0; block < 8; block++) {
    bench.route_add(kOrderVrf, false, 0x28000000 | (block << 17), 16,
                    make_result(kKindPath, block % kMapEntries));
  }
}

// A key of the order VRF with its destination and source in the given /8
Key order_key(Bench& bench, int profile, int destination, int source) {
  Key key;
  for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
  key.vrf = kOrderVrf;
  key.port = static_cast<int>(bench.random(kPorts));
  key.profile = profile;
  u128 low = bench.random(1 << 24);
  bench.place_address(key, kLpmOffset4, false, (static_cast<u128>(destination) << 24) | low);
  place_source(bench, key, (static_cast<u128>(source) << 24) | low, false);
  return key;
}

struct OrderCase {
  std::string name;
  int lane = 0;
  std::vector<std::pair<Site, Word>> flips;
  std::vector<std::pair<int, Key>> keys;  // cycle from the first key, and the key
  std::vector<Site> logged;               // sites one of which ECC_LOG must name
};

// The keys run alone in their lane, so the only cycle with errors is the one
// in which both damaged words are read, and ECC_LOG names the first of them
// in the order of the error reports
void order_case(Bench& bench, std::shared_ptr<RpfPlan> plan, std::function<OrderCase()> make) {
  auto test = std::make_shared<OrderCase>();
  auto base = std::make_shared<std::array<uint64_t, 2>>();
  auto seen = std::make_shared<std::array<uint32_t, 4>>();
  bench.wait_drained();
  bench.then_do([&bench, test, base, make]() {
    *test = make();
    bench.log("rpf order: " + test->name);
    bench.axi_write(kRegEccLog, 1u << 31);
    (*base)[0] = store_total(bench, kUncorrectable);
    bench.axi_read(kRegEccDbeCount, [base](uint32_t value) { (*base)[1] = value; });
    for (const auto& [site, mask] : test->flips) {
      bench.store().flip(site, mask, bench.current_epoch());
    }
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0 && bench.axi_idle(); });
  bench.wait_cycles(4);

  auto script = std::make_shared<std::deque<std::pair<bool, Key>>>();
  bench.then_do([&bench, test, script]() {
    int cycle = 0;
    for (const auto& [at, key] : test->keys) {
      while (cycle < at) {
        script->push_back({false, Key()});
        cycle++;
      }
      script->push_back({true, key});
      cycle++;
    }
    int lane = test->lane;
    bench.set_key_source([script, lane](int source_lane, Key& key) {
      if (source_lane != lane || script->empty()) return false;
      auto [valid, next] = script->front();
      script->pop_front();
      key = next;
      return valid;
    });
    bench.set_rate(1.0, 1);
    bench.set_keys(true);
  });
  bench.then([script]() { return script->empty(); });
  bench.wait_drained();

  bench.then_do([&bench, seen]() {
    bench.axi_read(kRegEccDbeCount, [seen](uint32_t value) { (*seen)[0] = value; });
    bench.axi_read(kRegEccLog, [seen](uint32_t value) { (*seen)[1] = value; });
    bench.axi_read(kRegEccLost, [seen](uint32_t value) { (*seen)[2] = value; });
  });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, plan, test, base, seen]() {
    uint64_t expected = store_total(bench, kUncorrectable) - (*base)[0];
    uint64_t dbe = (*seen)[0] - (*base)[1];
    uint32_t log = (*seen)[1];
    char text[240];
    snprintf(text, sizeof text,
             "rpf order %s: %llu uncorrectable reports (expected %llu), ECC_LOG %08x, ECC_LOST %u",
             test->name.c_str(), static_cast<unsigned long long>(dbe),
             static_cast<unsigned long long>(expected), log, (*seen)[2]);
    bench.log(text);
    bool named = false;
    for (const Site& site : test->logged) {
      uint32_t want = (1u << 31) | (static_cast<uint32_t>(site.lane) << 30) |
                      (static_cast<uint32_t>(site.table) << 25) | static_cast<uint32_t>(site.addr);
      named = named || log == want;
    }
    if (expected < 2 || dbe != expected || !named || (*seen)[2] != expected - 1) {
      bench.fail(std::string(text) + ", the log must name the first read in report order");
    }

    // Words rewritten, and the usual keys again
    std::set<std::pair<int, int>> done;
    for (const auto& [site, mask] : test->flips) {
      if (done.insert({site.table, site.addr}).second) rewrite_site(bench, site, true);
    }
    bench.commit();
    rpf_keys(bench, plan);
    bench.set_rate(0.7, 16);
  });
  bench.wait_completions();
}

void order_cases(Bench& bench, std::shared_ptr<RpfPlan> plan) {
  // Every link up and no more events, so that a walk reads the primary
  // adjacency of its hashed member
  bench.wait_drained();
  bench.then_do([&bench]() { bench.set_live_rate(0.0); });
  live_all_up(bench);

  // Path list of one key at stage 35, RPF map of a key five cycles behind at stage 30
  order_case(bench, plan, [&bench]() {
    OrderCase test;
    test.name = "path list before RPF map";
    test.lane = 0;
    test.flips = {{{0, kTabPath, 3, 0}, bits_mask({1, 2})},
                  {{0, kTabRpfMap, 4, 0}, bits_mask({3, 4})}};
    test.keys = {{0, order_key(bench, kOff4, 10, 10)}, {5, order_key(bench, kLoose4, 20, 30)}};
    test.logged = {test.flips[0].first};
    return test;
  });

  // RPF set of one key at stage 33, RPF map of a key three cycles behind at stage 30
  order_case(bench, plan, [&bench]() {
    OrderCase test;
    test.name = "RPF map before RPF set";
    test.lane = 1;
    test.flips = {{{1, kTabRpfSet, rpf_map_set(map_entry_of(3)), 0}, bits_mask({200, 201})},
                  {{1, kTabRpfMap, 4, 0}, bits_mask({0, 5})}};
    test.keys = {{0, order_key(bench, kDeny4, 20, 10)}, {3, order_key(bench, kLoose4, 20, 30)}};
    test.logged = {test.flips[1].first};
    return test;
  });

  // Adjacency of one key at stage 48, RPF set of a key fifteen cycles behind at stage 33
  order_case(bench, plan, [&bench]() {
    OrderCase test;
    test.name = "adjacency before RPF set";
    test.lane = 0;
    for (int adjacency = 12; adjacency < 16; adjacency++) {
      test.flips.push_back({{0, kTabAdj, adjacency, 0}, bits_mask({30, 31})});
      test.logged.push_back(test.flips.back().first);
    }
    test.flips.push_back({{0, kTabRpfSet, rpf_map_set(map_entry_of(3)), 0}, bits_mask({10, 11})});
    test.keys = {{0, order_key(bench, kOff4, 10, 10)}, {15, order_key(bench, kDeny4, 20, 10)}};
    return test;
  });

  // RPF IPv4 root of a key with the check off at stage 0, a search column of
  // a key ahead of it at the column's stage
  order_case(bench, plan, [&bench]() {
    OrderCase test;
    auto nodes = bench.builder().walk(kOrderVrf, false, 0x0A000000, bench.current_epoch());
    if (nodes.empty()) throw std::runtime_error("test: the order VRF's tree has no column level");
    int column = nodes.front().column;
    test.name = "RPF root before search column " + std::to_string(column);
    test.lane = 1;
    test.flips = {{{1, kTabColumn1 + column - 1, nodes.front().addr, 0}, bits_mask({100, 101})},
                  {{1, kTabRpfRoot4, kVrf, 0}, bits_mask({5, 6})}};
    test.keys = {{0, order_key(bench, kOff4, 10, 10)},
                 {5 + 3 * (column - 1), order_key(bench, kOff4, 20, 20)}};
    test.keys[1].second.vrf = kVrf;
    test.logged = {test.flips[1].first};
    return test;
  });
}

void rpf_open(Bench& bench, std::shared_ptr<RpfPlan> plan) {
  bench.set_rate(0.7, 16);
  rpf_source(bench, plan);
  open_test(bench, [&bench, plan]() {
    std::vector<int> vrfs = plan->others;
    vrfs.push_back(kVrf);
    rpf_tables(bench, vrfs, 48, 16);
    order_routes(bench);
  });
  bench.then_do([&bench]() { bench.axi_write(kRegScrubInterval, 0); });
  bench.wait_cycles(400);
}

void test_rpf_ecc(Bench& bench) {
  auto plan = std::make_shared<RpfPlan>();
  plan->ecc->vrf = kVrf;
  bench.set_min_results(20000);
  bench.set_max_cycles(1500000);
  rpf_open(bench, plan);

  auto in_lane = [](int lane) {
    return [lane](const Seen& seen) { return seen.lane == lane && seen.vrf == kVrf; };
  };

  // Roots are read for every key, the check on or off
  rpf_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase;
    phase.name = "RPF IPv4 root, uncorrectable, lane 0";
    phase.flips = {{{0, kTabRpfRoot4, kVrf, 0}, bits_mask({40, 41})}};
    phase.log_first = true;
    phase.min_punts = 100;
    return phase;
  });
  expect_seen(bench, plan, "of lane 0 with the check on punted with verdict error", 100,
              [in_lane](const Seen& seen) {
                return in_lane(0)(seen) && profile_on(seen.profile) && punted(seen) &&
                       seen.answer.rpf_verdict == kVerdictError;
              });
  expect_seen(bench, plan, "of lane 0 with the check on in IPv6 punted for the IPv4 RPF root", 20,
              [in_lane](const Seen& seen) {
                return in_lane(0)(seen) && profile_on(seen.profile) && profile_v6(seen.profile) &&
                       punted(seen);
              });
  expect_seen(bench, plan, "of lane 0 with the check off that read the damaged root", 100,
              [in_lane](const Seen& seen) {
                return in_lane(0)(seen) && !profile_on(seen.profile);
              });
  expect_seen(bench, plan, "of lane 0 under the ACL deny punted instead of denied", 20,
              [in_lane](const Seen& seen) {
                return in_lane(0)(seen) && seen.profile == kDeny4 && punted(seen);
              });

  rpf_phase(bench, plan, EccPhase::kShadow, []() {
    EccPhase phase;
    phase.name = "RPF IPv6 root, one bit in each of two segments, lane 1, probed";
    phase.flips = {{{1, kTabRpfRoot6, kVrf, 0}, bits_mask({7, 300})}};
    phase.probe = true;
    phase.min_corrected = 200;
    return phase;
  });
  expect_seen(bench, plan, "of lane 1 with the check on and a corrected root that passed", 50,
              [in_lane](const Seen& seen) {
                return in_lane(1)(seen) && seen.answer.rpf_verdict == kVerdictPassed;
              });

  // Order within stage 0: the destination roots, then the RPF roots
  plain_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase;
    phase.name = "IPv6 root, RPF IPv4 root and RPF IPv6 root, uncorrectable, lane 1";
    phase.flips = {{{1, kTabRoot6, kVrf, 0}, bits_mask({64, 127})},
                   {{1, kTabRpfRoot4, kVrf, 0}, bits_mask({100, 101})},
                   {{1, kTabRpfRoot6, kVrf, 0}, bits_mask({450, 451})}};
    phase.log_first = true;
    phase.min_punts = 100;
    return phase;
  });
  rpf_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase;
    phase.name = "RPF IPv4 and IPv6 roots, uncorrectable, lane 0";
    phase.flips = {{{0, kTabRpfRoot4, kVrf, 0}, bits_mask({2, 3})},
                   {{0, kTabRpfRoot6, kVrf, 0}, bits_mask({200, 250})}};
    phase.log_first = true;
    phase.min_punts = 100;
    return phase;
  });

  // Keys of the test VRF with the check off only: still counted and logged
  rpf_phase(bench, plan, EccPhase::kInPlace, [plan]() {
    plan->off_only = true;
    EccPhase phase;
    phase.name = "RPF IPv4 root, uncorrectable, lane 1, keys with the check off";
    phase.flips = {{{1, kTabRpfRoot4, kVrf, 0}, bits_mask({300, 310})}};
    phase.log_first = true;
    return phase;
  });
  expect_seen(bench, plan, "of lane 1 with the check off that read the damaged root", 200,
              [in_lane](const Seen& seen) { return in_lane(1)(seen); });
  bench.then_do([plan]() { plan->off_only = false; });

  // Column nodes of the RPF walk, read only with the check on
  rpf_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    auto [column, addr] = rpf_node(bench, kVrf, false, true);
    phase.name = "RPF IPv4 leaf in column " + std::to_string(column) + " bank " +
                 std::to_string(bank_of(bench, column, addr)) + ", uncorrectable, lane 0";
    phase.flips = {{{0, kTabColumn1 + column - 1, addr, 0}, bits_mask({300, 301})}};
    phase.log_first = true;
    phase.min_punts = 20;
    plan->focus = with_family(addresses_through(bench, kVrf, false, true, column, addr), false);
    return phase;
  });
  expect_seen(bench, plan, "of lane 0 with the check off, most with a source under the leaf", 20,
              [in_lane](const Seen& seen) {
                return in_lane(0)(seen) && seen.profile == kOff4;
              });
  rpf_phase(bench, plan, EccPhase::kShadow, [&bench, plan]() {
    EccPhase phase;
    auto [column, addr] = rpf_node(bench, kVrf, true, false);
    phase.name = "RPF IPv6 node in column " + std::to_string(column) +
                 ", corrected boundary bit, lane 1, rewritten in shadow";
    phase.flips = {{{1, kTabColumn1 + column - 1, addr, 0}, bits_mask({33})}};
    phase.min_corrected = 20;
    plan->focus = with_family(addresses_through(bench, kVrf, true, true, column, addr), true);
    return phase;
  });
  rpf_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    auto [column, addr] = rpf_node(bench, kVrf, true, true);
    phase.name = "RPF IPv6 leaf in column " + std::to_string(column) + ", uncorrectable, lane 1";
    phase.flips = {{{1, kTabColumn1 + column - 1, addr, 0}, bits_mask({420, 421})}};
    phase.min_punts = 20;
    plan->focus = with_family(addresses_through(bench, kVrf, true, true, column, addr), true);
    return phase;
  });

  // Order within a column: the destination read, then the RPF read
  for (int v6 = 0; v6 < 2; v6++) {
    auto pair = std::make_shared<NodePair>();
    plain_phase(bench, plan, EccPhase::kInPlace, [&bench, plan, pair, v6]() {
      *pair = replica_pair(bench, kVrf, v6 != 0);
      plan->same_only = true;
      plan->focus = with_family(pair->addrs, v6 != 0);
      int table = kTabColumn1 + pair->column - 1;
      int lane = 1 - v6;
      EccPhase phase;
      phase.name = std::string(v6 ? "IPv6" : "IPv4") + " leaf and its RPF replica in column " +
                   std::to_string(pair->column) + " (banks " +
                   std::to_string(bank_of(bench, pair->column, pair->lpm)) + " and " +
                   std::to_string(bank_of(bench, pair->column, pair->rpf)) +
                   "), uncorrectable, lane " + std::to_string(lane);
      phase.flips = {{{lane, table, pair->lpm, 0}, bits_mask({260, 261})},
                     {{lane, table, pair->rpf, 0}, bits_mask({262, 263})}};
      phase.log_first = true;
      phase.min_punts = 20;
      return phase;
    });
    bench.then_do([plan]() { plan->same_only = false; });
  }

  // Map entries: read only for a path leaf, so keys whose source leaf is a
  // miss, drop or receive still fail and are not punted
  rpf_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase;
    phase.name = "every RPF map entry in use, uncorrectable, lane 1";
    for (int path = 0; path < kMapEntries; path++) {
      phase.flips.push_back({{1, kTabRpfMap, path, 0}, bits_mask({path % 12, 13})});
    }
    phase.min_punts = 100;
    return phase;
  });
  expect_seen(bench, plan, "of lane 1 with the check on and a source leaf that is not a path",
              50, [in_lane](const Seen& seen) {
                return in_lane(1)(seen) && profile_on(seen.profile) && !punted(seen) &&
                       seen.answer.rpf_verdict == kVerdictFailed;
              });
  expect_seen(bench, plan, "of lane 1 under the ACL deny punted for a map entry", 10,
              [in_lane](const Seen& seen) {
                return in_lane(1)(seen) && seen.profile == kDeny4 && punted(seen) &&
                       seen.answer.rpf_verdict == kVerdictError;
              });
  expect_seen(bench, plan, "of lane 1 under the ACL deny that failed and kept the deny", 10,
              [in_lane](const Seen& seen) {
                return in_lane(1)(seen) && seen.profile == kDeny4 &&
                       seen.answer.status == kStDrop && seen.answer.reason == kRsAclDeny &&
                       seen.answer.rpf_verdict == kVerdictFailed;
              });

  rpf_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    phase.name = "RPF map entry 3, uncorrectable, lane 0, probed";
    phase.flips = {{{0, kTabRpfMap, 3, 0}, bits_mask({0, 12})}};
    phase.probe = true;
    phase.min_punts = 20;
    plan->focus = sources_where(bench, kVrf, [](uint32_t result) {
      return result_kind(result) == kKindPath && result_value(result) == 3;
    });
    return phase;
  });
  rpf_phase(bench, plan, EccPhase::kShadow, [&bench, plan]() {
    EccPhase phase;
    phase.name = "RPF map entries 0 and 4, corrected, lane 0, rewritten in shadow";
    phase.flips = {{{0, kTabRpfMap, 0, 0}, bits_mask({13})},
                   {{0, kTabRpfMap, 4, 0}, bits_mask({1})}};
    phase.min_corrected = 20;
    plan->focus = sources_where(bench, kVrf, [](uint32_t result) {
      return result_kind(result) == kKindPath &&
             (result_value(result) == 0 || result_value(result) == 4);
    });
    return phase;
  });
  expect_seen(bench, plan, "of lane 0 with the check on through map entries 0 and 4 that passed",
              20, [in_lane](const Seen& seen) {
                return in_lane(0)(seen) && seen.answer.rpf_verdict == kVerdictPassed;
              });

  // Sets: read only in strict mode, for a valid entry the profile allows
  rpf_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    phase.name = "every RPF set in use, uncorrectable, lane 0";
    for (int set = 0; set < kSets; set++) {
      phase.flips.push_back({{0, kTabRpfSet, set, 0}, bits_mask({64 * set + 5, 64 * set + 6})});
    }
    phase.min_punts = 50;
    plan->focus = sources_where(bench, kVrf, [](uint32_t result) {
      return result_kind(result) == kKindPath;
    });
    return phase;
  });
  expect_seen(bench, plan, "of lane 0 in loose mode that passed beside damaged sets", 50,
              [in_lane](const Seen& seen) {
                int mode = rpf_spec(seen.profile).rpf.mode;
                return in_lane(0)(seen) && mode == kRpfLoose &&
                       seen.answer.rpf_verdict == kVerdictPassed;
              });
  expect_seen(bench, plan, "of lane 0 in strict mode that failed without reading a set", 10,
              [in_lane](const Seen& seen) {
                int mode = rpf_spec(seen.profile).rpf.mode;
                return in_lane(0)(seen) && mode == kRpfStrict &&
                       seen.answer.rpf_verdict == kVerdictFailed;
              });
  expect_seen(bench, plan, "of lane 0 in strict mode punted for a set", 50,
              [in_lane](const Seen& seen) {
                int mode = rpf_spec(seen.profile).rpf.mode;
                return in_lane(0)(seen) && mode == kRpfStrict && punted(seen);
              });
  rpf_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    phase.name = "RPF sets 0 and 2, corrected, lane 1, probed";
    phase.flips = {{{1, kTabRpfSet, 2, 0}, bits_mask({255})},
                   {{1, kTabRpfSet, 0, 0}, bits_mask({0})}};
    phase.probe = true;
    phase.min_corrected = 20;
    plan->focus = sources_where(bench, kVrf, [](uint32_t result) {
      return result_kind(result) == kKindPath;
    });
    return phase;
  });
  expect_seen(bench, plan, "of lane 1 in strict mode that passed on a corrected set", 20,
              [in_lane](const Seen& seen) {
                int mode = rpf_spec(seen.profile).rpf.mode;
                return in_lane(1)(seen) && mode == kRpfStrict &&
                       seen.answer.rpf_verdict == kVerdictPassed;
              });

  // Corrected errors in every RPF table of both lanes
  rpf_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    phase.name = "corrected errors in every RPF table, both lanes";
    auto [column, addr] = rpf_node(bench, kVrf, false, true);
    for (int lane = 0; lane < kLanes; lane++) {
      phase.flips.push_back({{lane, kTabRpfRoot4, kVrf, 0}, bits_mask({500})});
      phase.flips.push_back({{lane, kTabRpfRoot6, plan->others[0], 0}, bits_mask({77})});
      phase.flips.push_back({{lane, kTabColumn1 + column - 1, addr, 0}, bits_mask({290})});
      phase.flips.push_back({{lane, kTabRpfMap, 2, 0}, bits_mask({12})});
      phase.flips.push_back({{lane, kTabRpfSet, 3, 0}, bits_mask({130})});
    }
    phase.min_corrected = 200;
    plan->focus = with_family(addresses_through(bench, kVrf, false, true, column, addr), false);
    return phase;
  });

  // An unreadable binding leaves no profile: verdict not checked, no RPF
  // read but the roots, not counted
  plain_phase(bench, plan, EccPhase::kInPlace, []() {
    EccPhase phase;
    phase.name = "VRF binding, uncorrectable, lane 0, keys with the check on";
    phase.flips = {{{0, kTabVrfBind, kVrf, 0}, bits_mask({0, 4})}};
    phase.min_punts = 100;
    return phase;
  });
  expect_none(bench, plan, "with an unreadable binding has a verdict", [in_lane](const Seen& seen) {
    return in_lane(0)(seen) && punted(seen) && seen.answer.rpf_verdict != kVerdictNone;
  });

  order_cases(bench, plan);

  bench.then_do([&bench, plan]() {
    if (plan->ecc->phases != 17) {
      bench.fail("only " + std::to_string(plan->ecc->phases) + " of 17 phases ran");
    }
  });
  close_test(bench);
}

// Scrubbing of the RPF tables

struct ScrubSite {
  Site site;
  Word mask;
  bool single = true;
};

struct ScrubPlan {
  std::vector<ScrubSite> sites;
  uint64_t sbe_base = 0;
  uint64_t dbe_base = 0;
  std::array<uint64_t, kLanes> passes_base{};
  std::array<uint64_t, kLanes> passes{};
  std::array<std::array<uint64_t, 2>, kLanes> lane_base{};  // corrected, uncorrectable
  std::array<std::array<uint64_t, 2>, kLanes> lane_seen{};
  uint64_t sbe = 0;
  uint64_t dbe = 0;
  uint64_t dbe_probes = 0;
  int checks = 0;
};

// Keys use VRF 7 only, so no key reads the RPF words of VRFs 9 and 10, the
// map entries from 100 or the sets from 10
constexpr int kScrubVrf = 9;
constexpr int kScrubDoubleVrf = 10;
constexpr int kScrubMap = 100;
constexpr int kScrubSet = 10;

void read_passes(Bench& bench, std::array<uint64_t, kLanes>& passes) {
  bench.axi_write(kRegCtrl, 1);
  for (int lane = 0; lane < kLanes; lane++) {
    uint32_t addr = kRegScrubPasses + 0x80 * lane;
    auto& value = passes[lane];
    bench.axi_read(addr, [&value](uint32_t low) { value = low; });
    bench.axi_read(addr + 4, [&value](uint32_t high) {
      value |= static_cast<uint64_t>(high & 0xFFFF) << 32;
    });
  }
}

// Each lane's corrected and uncorrectable table errors, after a snapshot
void read_lane_errors(Bench& bench, std::array<std::array<uint64_t, 2>, kLanes>& errors) {
  bench.axi_write(kRegCtrl, 1);
  for (int lane = 0; lane < kLanes; lane++) {
    for (int kind = 0; kind < 2; kind++) {
      uint32_t addr = kRegLaneErrors + 0x80 * lane + 8 * kind;
      auto& value = errors[lane][kind];
      bench.axi_read(addr, [&value](uint32_t low) { value = low; });
      bench.axi_read(addr + 4, [&value](uint32_t high) {
        value |= static_cast<uint64_t>(high & 0xFFFF) << 32;
      });
    }
  }
}

// Polls the error counters until `done` holds
void scrub_wait(Bench& bench, std::shared_ptr<ScrubPlan> plan,
                std::function<bool(const ScrubPlan&)> done) {
  auto polled = std::make_shared<uint64_t>(0);
  bench.then([&bench, plan, polled, done]() {
    if (!bench.axi_idle()) return false;
    if (*polled && done(*plan)) return true;
    if (bench.now() < *polled + 2000) return false;
    *polled = bench.now();
    bench.axi_read(kRegEccSbeCount, [plan](uint32_t value) { plan->sbe = value; });
    bench.axi_read(kRegEccDbeCount, [plan](uint32_t value) { plan->dbe = value; });
    read_passes(bench, plan->passes);
    return false;
  });
}

// Indirect reads of every damaged word in both lanes: single errors read
// back clean with their data, double errors stay uncorrectable
void scrub_probe(Bench& bench, std::shared_ptr<ScrubPlan> plan, const std::string& when) {
  for (int lane = 0; lane < kLanes; lane++) {
    auto next = std::make_shared<size_t>(0);
    bench.then([&bench, plan, lane, next, when]() {
      if (!bench.axi_idle()) return false;
      while (*next < plan->sites.size() && plan->sites[*next].site.lane != lane) (*next)++;
      if (*next == plan->sites.size()) return true;
      const ScrubSite& entry = plan->sites[(*next)++];
      Word expected = bench.store().word(entry.site.table, entry.site.addr);
      bool single = entry.single;
      Site site = entry.site;
      if (!single) plan->dbe_probes++;
      indirect_read(bench, lane, site.table, site.addr,
                    [&bench, plan, site, single, expected, when](const Indirect& seen) {
                      plan->checks++;
                      if (single) {
                        check_indirect(bench, seen, site.lane, site.table, site.addr, expected, 1,
                                       when);
                      } else if ((seen.status & 6) != 4) {
                        bench.fail("double error in lane " + std::to_string(site.lane) +
                                   " table " + std::to_string(site.table) + " word " +
                                   std::to_string(site.addr) + " read with IND_STATUS " +
                                   std::to_string(seen.status) + " " + when);
                      }
                    });
      return false;
    });
  }
}

void test_rpf_scrub(Bench& bench) {
  auto plan = std::make_shared<ScrubPlan>();
  auto keys = std::make_shared<RpfPlan>();
  keys->others.clear();
  bench.set_min_results(3000);
  bench.set_max_cycles(900000);
  bench.set_rate(0.15, 8);
  rpf_source(bench, keys);

  // The walk is held near the start of the bindings while the tables load
  bench.then([&bench]() { return bench.init_done(); });
  bench.then_do([&bench]() { bench.axi_write(kRegScrubInterval, 0); });
  open_test(bench, [&bench]() {
    rpf_tables(bench, {kVrf, kScrubVrf}, 40, 16);
    bench.set_rpf_mirror(false);
    bench.rpf_route_add(kScrubDoubleVrf, false, random_bits(bench) & width_mask(false), 12,
                        make_result(kKindPath, 2));
    for (int i = 0; i < 5; i++) {
      bench.word(kTabRpfMap, kScrubMap + i, word_of(rpf_map_entry(true, i & 1, 1 + i)), false);
      bench.word(kTabRpfSet, kScrubSet + i, random_set_word(bench), false);
    }
  });

  // Single errors in every RPF RAM, one double error in each, both lanes
  bench.then_do([&bench, plan]() {
    auto [column, addr] = rpf_node(bench, kScrubVrf, false, true);
    auto [column6, addr6] = rpf_node(bench, kScrubVrf, true, false);
    auto [column_double, addr_double] = rpf_node(bench, kScrubVrf, true, true);
    if (column_double == column6) throw std::runtime_error("test: the RPF IPv6 tree has one level");
    for (int lane = 0; lane < kLanes; lane++) {
      auto add = [plan, lane](int table, int addr, std::initializer_list<int> bits) {
        plan->sites.push_back({{lane, table, addr, 0}, bits_mask(bits), bits.size() == 1});
      };
      add(kTabColumn1 + column - 1, addr, {100 + lane});
      add(kTabColumn1 + column6 - 1, addr6, {200});
      add(kTabColumn1 + column_double - 1, addr_double, {40, 41});
      add(kTabRpfRoot4, kScrubVrf, {60});
      add(kTabRpfRoot6, kScrubVrf, {130 + lane});
      add(kTabRpfRoot4, kScrubDoubleVrf, {32, 63});
      for (int i = 0; i < 4; i++) add(kTabRpfMap, kScrubMap + i, {i + 10 * lane % 13});
      add(kTabRpfMap, kScrubMap + 4, {0, 13});
      for (int i = 0; i < 4; i++) add(kTabRpfSet, kScrubSet + i, {64 * i + 3 * lane});
      add(kTabRpfSet, kScrubSet + 4, {70, 71});
    }
    bench.log("rpf scrub: RPF nodes in column " + std::to_string(column) + " bank " +
              std::to_string(bank_of(bench, column, addr)) + ", column " +
              std::to_string(column6) + " bank " + std::to_string(bank_of(bench, column6, addr6)) +
              " and column " + std::to_string(column_double) + " bank " +
              std::to_string(bank_of(bench, column_double, addr_double)));
    bench.axi_write(kRegEccLog, 1u << 31);
    bench.axi_read(kRegEccSbeCount, [plan](uint32_t value) { plan->sbe_base = value; });
    bench.axi_read(kRegEccDbeCount, [plan](uint32_t value) { plan->dbe_base = value; });
    read_passes(bench, plan->passes_base);
    read_lane_errors(bench, plan->lane_base);
    for (const auto& entry : plan->sites) {
      bench.store().flip(entry.site, entry.mask, bench.current_epoch());
    }
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0 && bench.axi_idle(); });
  bench.then_do([&bench]() { bench.axi_write(kRegScrubInterval, 1); });

  auto count = [plan](bool single) {
    uint64_t total = 0;
    for (const auto& entry : plan->sites) total += entry.single == single ? 1 : 0;
    return total;
  };

  // First pass: every single error corrected once, every double reported
  scrub_wait(bench, plan, [count](const ScrubPlan& seen) {
    return seen.dbe >= seen.dbe_base + count(false);
  });
  bench.then_do([&bench, plan, count]() {
    uint64_t sbe = plan->sbe - plan->sbe_base;
    uint64_t dbe = plan->dbe - plan->dbe_base;
    bench.log("rpf scrub: first pass reported " + std::to_string(sbe) + " corrected and " +
              std::to_string(dbe) + " uncorrectable words, expected " +
              std::to_string(count(true)) + " and " + std::to_string(count(false)));
    if (sbe != count(true) || dbe != count(false)) {
      bench.fail("rpf scrub: first pass reports " + std::to_string(sbe) + " and " +
                 std::to_string(dbe) + ", expected " + std::to_string(count(true)) + " and " +
                 std::to_string(count(false)));
    }
  });
  scrub_probe(bench, plan, "after the first pass");
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, plan, count]() {
    uint64_t expected_sbe = plan->sbe_base + count(true);
    bench.expect_register(kRegEccSbeCount, static_cast<uint32_t>(expected_sbe),
                          "ECC_SBE_COUNT after the reads of the rewritten words");
  });

  // Second pass: the double errors again, no single error
  scrub_wait(bench, plan, [count](const ScrubPlan& seen) {
    return seen.dbe >= seen.dbe_base + 2 * count(false) + seen.dbe_probes &&
           seen.passes[0] >= seen.passes_base[0] + 2 && seen.passes[1] >= seen.passes_base[1] + 2;
  });
  bench.then_do([&bench]() { bench.axi_write(kRegScrubInterval, 0); });
  bench.wait_cycles(20);
  bench.then_do([&bench, plan, count]() {
    bench.axi_read(kRegEccSbeCount, [plan](uint32_t value) { plan->sbe = value; });
    bench.axi_read(kRegEccDbeCount, [plan](uint32_t value) { plan->dbe = value; });
    bench.axi_read(kRegEccLog, [&bench, plan](uint32_t log) {
      const ScrubSite* first = nullptr;
      for (const auto& entry : plan->sites) {
        if (!entry.single && !first) first = &entry;
      }
      uint32_t named = (1u << 31) | (static_cast<uint32_t>(first->site.table) << 25) |
                       static_cast<uint32_t>(first->site.addr);
      if ((log & ~(1u << 30)) != named) {
        char text[160];
        snprintf(text, sizeof text,
                 "rpf scrub: ECC_LOG %08x, expected the double error first in the walk %08x", log,
                 named);
        bench.fail(text);
      }
    });
    read_lane_errors(bench, plan->lane_seen);
    bench.axi_read(kRegEccLost, [&bench, plan](uint32_t lost) {
      uint64_t dbe = plan->dbe - plan->dbe_base;
      if (lost != dbe - 1) {
        bench.fail("rpf scrub: ECC_LOST " + std::to_string(lost) + " after " +
                   std::to_string(dbe) + " uncorrectable reports");
      }
    });
  });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, plan, count]() {
    uint64_t sbe = plan->sbe - plan->sbe_base;
    uint64_t dbe = plan->dbe - plan->dbe_base;
    uint64_t expected_dbe = 2 * count(false) + plan->dbe_probes;
    bench.log("rpf scrub: after the second pass " + std::to_string(sbe) + " corrected and " +
              std::to_string(dbe) + " uncorrectable reports, passes " +
              std::to_string(plan->passes[0] - plan->passes_base[0]) + " and " +
              std::to_string(plan->passes[1] - plan->passes_base[1]));
    if (sbe != count(true) || dbe != expected_dbe) {
      bench.fail("rpf scrub: reports after the second pass " + std::to_string(sbe) + " and " +
                 std::to_string(dbe) + ", expected " + std::to_string(count(true)) + " and " +
                 std::to_string(expected_dbe));
    }
    for (int lane = 0; lane < kLanes; lane++) {
      std::array<uint64_t, 2> want{};
      for (const auto& entry : plan->sites) {
        if (entry.site.lane != lane) continue;
        if (entry.single) {
          want[0]++;
        } else {
          want[1] += 3;  // both passes and the indirect read
        }
      }
      for (int kind = 0; kind < 2; kind++) {
        uint64_t seen = plan->lane_seen[lane][kind] - plan->lane_base[lane][kind];
        if (seen != want[kind]) {
          bench.fail("rpf scrub: lane " + std::to_string(lane) + " counter of " +
                     (kind ? "uncorrectable" : "corrected") + " errors " + std::to_string(seen) +
                     ", expected " + std::to_string(want[kind]));
        }
      }
    }
    if (plan->checks != static_cast<int>(plan->sites.size())) {
      bench.fail("rpf scrub: " + std::to_string(plan->checks) + " of " +
                 std::to_string(plan->sites.size()) + " damaged words read back");
    }
  });
  close_test(bench);
}

}  // namespace

bool run_rpf_error_test(Bench& bench, const std::string& name) {
  if (name == "rpf_ecc") return test_rpf_ecc(bench), true;
  if (name == "rpf_scrub") return test_rpf_scrub(bench), true;
  return false;
}

}  // namespace ar
