// Top-level test scenarios

#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <set>
#include <stdexcept>

#include "ar_tests.h"

namespace ar {

// Word images

Word binding_word(bool valid, int profile) {
  return word_of((valid ? 0x10 : 0) | (profile & 0xF));
}

Word path_word(bool valid, int group) {
  return word_of((valid ? 1u << 14 : 0) | (group & 0x3FFF));
}

Word group_word(bool valid, int base_row, int rows_log2) {
  return word_of((valid ? 1u << 17 : 0) | ((base_row & 0x3FFF) << 3) | (rows_log2 & 7));
}

Word member_word(const std::array<int, 4>& pairs) {
  std::array<MemberSlot, kMemberSlots> slots;
  for (int slot = 0; slot < 4; slot++) {
    if (pairs[slot] >= 0) slots[slot] = slot_for_pair(pairs[slot]);
  }
  return member_row_word(slots);
}

Word result_cfg_word(int mode, int queue_base, int queue_log2, uint32_t action) {
  return word_of((mode & 3) | ((queue_base & 0xF) << 2) | ((queue_log2 & 7) << 6) |
                 (static_cast<uint64_t>(action & 0x3FFFF) << 11));
}

Word rpf_set_word(const std::vector<int>& ports) {
  Word word;
  for (int port : ports) word.set(port & 0xFF, 1, 1);
  return word;
}

std::array<Word, 3> profile_words(Bench& bench, const ProfileSpec& spec) {
  std::array<Word, 3> words;
  auto& rng = bench.rng();
  for (int part = 0; part < 7; part++) words[0].part[part] = rng();
  words[0].part[7] = 0;
  words[0].set(444, 1, spec.lpm_en);
  words[0].set(445, 1, spec.v6);
  words[0].set(446, 6, spec.offset);
  for (int i = 0; i < 3; i++) words[0].set(461 + 2 * i, 2, spec.precedence[i]);
  words[0].set(467, 45, 0);
  spec.rpf.put(words[0]);
  if (spec.acl_set >= 0) {
    words[0].set(456, 1, 1);
    words[0].set(457, 4, static_cast<uint64_t>(spec.acl_set));
  }
  for (int part = 0; part < 6; part++) words[1].part[part] = rng();
  words[1].set(376, 136, 0);
  for (int part = 0; part < 5; part++) words[2].part[part] = rng();
  words[2].set(296, 216, 0);
  return words;
}

ProfileSpec random_profile(Bench& bench, int v6_percent) {
  ProfileSpec spec;
  spec.lpm_en = bench.chance(0.9);
  spec.v6 = bench.random(100) < static_cast<uint64_t>(v6_percent);
  int length = spec.v6 ? 16 : 4;
  spec.offset = bench.chance(0.9) ? static_cast<int>(bench.random(kHeaderBytes - length + 1))
                                  : static_cast<int>(bench.random(64));
  std::array<int, 3> order = {kSrcLpm, kSrcExact, kSrcAcl};
  std::shuffle(order.begin(), order.end(), bench.rng());
  for (int i = 0; i < 3; i++) spec.precedence[i] = bench.chance(0.8) ? order[i] : 0;
  if (bench.chance(0.8) &&
      std::find(spec.precedence.begin(), spec.precedence.end(), kSrcLpm) == spec.precedence.end()) {
    spec.precedence[bench.random(3)] = kSrcLpm;
  }
  return spec;
}

// Prefixes

u128 random_bits(Bench& bench) {
  return (static_cast<u128>(bench.next()) << 64) | bench.next();
}

int random_length(Bench& bench, bool v6) {
  if (!v6) {
    switch (bench.random(8)) {
      case 0: return static_cast<int>(bench.random(33));
      case 1: return 32;
      default: return 8 + static_cast<int>(bench.random(25));
    }
  }
  switch (bench.random(8)) {
    case 0: return static_cast<int>(bench.random(129));
    case 1: return 128;
    case 2: return 64;
    default: return 16 + static_cast<int>(bench.random(49));
  }
}

u128 width_mask(bool v6) {
  return v6 ? ~static_cast<u128>(0) : static_cast<u128>(0xFFFFFFFFULL);
}

void write_profile(Bench& bench, int profile, const ProfileSpec& spec, bool in_place) {
  auto words = profile_words(bench, spec);
  for (int w = 0; w < 3; w++) bench.word(kTabProfile, profile * 4 + w, words[w], in_place);
}

// Shared opening: registers, tables written with no key in flight, then traffic
void open_test(Bench& bench, std::function<void()> tables) {
  bench.wait_cycles(1);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then_do([&bench]() {
    bench.expect_register(kRegId, kIdValue, "ID");
    bench.expect_register(kRegVersion, kVersionValue, "VERSION");
    bench.axi_read(kRegStatus, [&bench](uint32_t status) {
      if (!(status & 1)) bench.fail("STATUS init done clear after init");
    });
    bench.axi_write(kRegIrqEnable, 0x3);
  });
  bench.then_do([&bench, tables]() {
    tables();
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
  live_all_up(bench);
  bench.then_do([&bench]() { bench.set_keys(true); });
}

void close_test(Bench& bench) {
  bench.wait_drained();
  bench.check_counters();
}

namespace {

// FIB tables and the routes that use them

struct Universe {
  explicit Universe(Bench& bench)
      : bench(bench),
        paths(std::min(bench.geometry().depth(kTabPath), 1024)),
        groups(64),
        pairs(bench.geometry().depth(kTabPair)),
        adjacencies(bench.geometry().depth(kTabAdj)),
        rows_used(bench.geometry().depth(kTabMember), false),
        group_base(groups, 0),
        group_log2(groups, 0) {}

  Bench& bench;
  int paths;
  int groups;
  int pairs;
  int adjacencies;
  std::vector<bool> rows_used;
  std::vector<int> group_base;
  std::vector<int> group_log2;
  std::vector<std::pair<uint64_t, std::pair<int, int>>> rows_pending;
  int adj_limit = 0;  // when set, pairs point only below it

  void clear() {
    rows_used.assign(rows_used.size(), false);
    group_base.assign(groups, 0);
    group_log2.assign(groups, 0);
    rows_pending.clear();
  }

  int allocate_rows(int log2) {
    int count = 1 << log2;
    for (int base = 0; base + count <= static_cast<int>(rows_used.size()); base += count) {
      bool free = true;
      for (int i = 0; i < count && free; i++) free = !rows_used[base + i];
      if (!free) continue;
      for (int i = 0; i < count; i++) rows_used[base + i] = true;
      return base;
    }
    return -1;
  }

  void release_rows() {
    auto done = bench.completed_epoch();
    for (size_t i = 0; i < rows_pending.size();) {
      if (rows_pending[i].first <= done) {
        for (int row = 0; row < rows_pending[i].second.second; row++) {
          rows_used[rows_pending[i].second.first + row] = false;
        }
        rows_pending[i] = rows_pending.back();
        rows_pending.pop_back();
      } else {
        i++;
      }
    }
  }

  std::array<int, 4> random_slots(double valid) {
    std::array<int, 4> slots;
    for (auto& slot : slots)
      slot = bench.chance(valid) ? static_cast<int>(bench.random(pairs)) : -1;
    return slots;
  }

  Word random_pair() {
    int limit = adj_limit ? adj_limit : adjacencies;
    return pair_word(static_cast<int>(bench.random(limit)),
                     static_cast<int>(bench.random(adjacencies)));
  }

  // Group rows written in shadow, the group word in place or in shadow
  void write_group(int group, int log2, double valid_slots, bool in_place) {
    int base = allocate_rows(log2);
    if (base < 0) throw std::runtime_error("test: member rows ran out");
    std::vector<Word> rows;
    for (int row = 0; row < (1 << log2); row++)
      rows.push_back(member_word(random_slots(valid_slots)));
    bench.burst(kTabMember, base, rows);
    if (in_place) {
      rows_pending.push_back({bench.open_epoch(), {group_base[group], 1 << group_log2[group]}});
    }
    group_base[group] = base;
    group_log2[group] = log2;
    bench.word(kTabGroup, group, group_word(!bench.chance(0.03), base, log2), in_place);
  }

  // Everything below the path list, written before any traffic
  void setup() {
    std::vector<Word> words;
    for (int i = 0; i < adjacencies; i++) words.push_back(word_of(bench.next()));
    bench.burst(kTabAdj, 0, words);
    words.clear();
    for (int i = 0; i < pairs; i++) words.push_back(random_pair());
    bench.burst(kTabPair, 0, words);
    for (int group = 0; group < groups; group++) {
      int log2 = static_cast<int>(bench.random(5));
      double valid = bench.chance(0.1) ? 0.0 : (bench.chance(0.5) ? 1.0 : 0.6);
      write_group(group, log2, valid, false);
    }
    words.clear();
    for (int path = 0; path < paths; path++) {
      words.push_back(path_word(!bench.chance(0.03), static_cast<int>(bench.random(groups))));
    }
    bench.burst(kTabPath, 0, words);
  }

  uint32_t random_result() {
    switch (bench.random(10)) {
      case 7: return make_result(kKindDrop, static_cast<uint32_t>(bench.next()));
      case 8: return make_result(kKindReceive, static_cast<uint32_t>(bench.next()));
      case 9: return make_result(kKindMiss, static_cast<uint32_t>(bench.next()));
      default: return make_result(kKindPath, static_cast<uint32_t>(bench.random(paths)));
    }
  }

  // A new prefix, nested under an existing one now and then
  void add_random_route(int vrf, bool v6) {
    int width = v6 ? 128 : 32;
    auto routes = bench.builder().prefixes(vrf, v6);
    u128 addr = random_bits(bench) & width_mask(v6);
    int len = random_length(bench, v6);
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
    bench.route_add(vrf, v6, addr, len, random_result());
  }

  // Deletes the longest of a random sample, so its cover takes the intervals back
  bool delete_random_route(int vrf, bool v6) {
    auto routes = bench.builder().prefixes(vrf, v6);
    if (!routes || routes->empty()) return false;
    auto best = routes->begin();
    for (int tries = 0; tries < 4; tries++) {
      auto it = routes->begin();
      std::advance(it, bench.random(std::min<size_t>(routes->size(), 256)));
      if (it->first.second > best->first.second) best = it;
    }
    auto key = best->first;
    bench.route_delete(vrf, v6, key.first, key.second);
    return true;
  }
};

uint32_t random_action(Bench& bench, const Universe& universe) {
  int kind = static_cast<int>(bench.random(4));
  uint32_t value = kind == kKindPath ? static_cast<uint32_t>(bench.random(universe.paths))
                                     : static_cast<uint32_t>(bench.next());
  return make_result(kind, value);
}

void write_result_cfg(Bench& bench, const Universe& universe, bool in_place, int mode = -1) {
  if (mode < 0) mode = static_cast<int>(bench.random(4));
  bench.word(kTabResultCfg, 0,
             result_cfg_word(mode, static_cast<int>(bench.random(16)),
                             static_cast<int>(bench.random(8)), random_action(bench, universe)),
             in_place);
}

std::vector<int> pick_vrfs(Bench& bench, int count) {
  std::set<int> chosen;
  if (count >= 2) {
    chosen.insert(0);
    chosen.insert(kVrfs - 1);
  }
  while (static_cast<int>(chosen.size()) < count)
    chosen.insert(static_cast<int>(bench.random(kVrfs)));
  return std::vector<int>(chosen.begin(), chosen.end());
}

// Tests

void test_smoke(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  bench.set_min_results(1500);
  bench.set_rate(0.5, 8);
  bench.set_active_vrfs({0, 4095});
  open_test(bench, [&bench, universe]() {
    universe->setup();
    write_profile(bench, 0, {true, false, 12, {kSrcLpm, 0, 0}}, false);
    write_profile(bench, 1, {true, true, 8, {kSrcLpm, 0, 0}}, false);
    for (int profile = 2; profile < kProfiles; profile++) {
      write_profile(bench, profile, {true, (profile & 1) != 0, 4, {kSrcLpm, 0, 0}}, false);
    }
    write_result_cfg(bench, *universe, false, 0);
    for (int vrf : {0, 4095}) {
      bench.route_add(vrf, false, 0, 0, universe->random_result());
      bench.route_add(vrf, true, 0, 0, universe->random_result());
      for (int i = 0; i < 6; i++) {
        universe->add_random_route(vrf, false);
        universe->add_random_route(vrf, true);
      }
    }
  });
  bench.wait_cycles(1500);
  bench.then_do([&bench, universe]() {
    universe->add_random_route(0, false);
    universe->add_random_route(4095, true);
    bench.commit();
  });
  bench.wait_cycles(1500);
  close_test(bench);
}

void random_round(Bench& bench, Universe& universe, const std::vector<int>& vrfs) {
  universe.release_rows();
  int budget = kMaxInPlace;
  std::set<std::pair<int, int>> touched;
  int operations = 1 + static_cast<int>(bench.random(4));
  auto exact_sent = std::make_shared<std::pair<int, int>>(0, 0);  // inserts, deletes
  for (int op = 0; op < operations && budget > 0; op++) {
    switch (bench.random(12)) {
      case 0:
      case 1:
      case 2:
      case 3:
      case 4: {
        int vrf = vrfs[bench.random(std::min<size_t>(vrfs.size(), 8))];
        bool v6 = bench.chance(0.5);
        if (!touched.count({vrf, v6})) {
          touched.insert({vrf, v6});
          budget--;
        }
        int changes = 1 + static_cast<int>(bench.random(6));
        for (int i = 0; i < changes; i++) {
          if (bench.chance(0.4)) {
            universe.delete_random_route(vrf, v6);
          } else {
            universe.add_random_route(vrf, v6);
          }
        }
        break;
      }
      case 5:
        bench.word(kTabPath, static_cast<int>(bench.random(universe.paths)),
                   path_word(!bench.chance(0.05), static_cast<int>(bench.random(universe.groups))),
                   true);
        budget--;
        break;
      case 6:
        bench.word(kTabAdj, static_cast<int>(bench.random(universe.adjacencies)),
                   word_of(bench.next()), true);
        budget--;
        break;
      case 7:
        bench.word(kTabPair, static_cast<int>(bench.random(universe.pairs)), universe.random_pair(),
                   true);
        budget--;
        break;
      case 8:
        universe.write_group(static_cast<int>(bench.random(universe.groups)),
                             static_cast<int>(bench.random(5)), bench.chance(0.8) ? 1.0 : 0.5,
                             true);
        budget--;
        break;
      case 9: {
        int choice = static_cast<int>(bench.random(3));
        if (choice == 0) {
          auto words = profile_words(bench, random_profile(bench, 50));
          int profile = static_cast<int>(bench.random(kProfiles));
          int part = static_cast<int>(bench.random(3));
          bench.word(kTabProfile, profile * 4 + part, words[part], true);
        } else if (choice == 1) {
          bench.word(kTabVrfBind, vrfs[bench.random(vrfs.size())],
                     binding_word(bench.chance(0.5), static_cast<int>(bench.random(kProfiles))),
                     true);
        } else {
          bench.word(kTabPortBind, static_cast<int>(bench.random(kPorts)),
                     binding_word(bench.chance(0.3), static_cast<int>(bench.random(kProfiles))),
                     true);
        }
        budget--;
        break;
      }
      case 10:
        write_result_cfg(bench, universe, true);
        budget--;
        break;
      default: {
        // Exact-match messages of keys no profile looks up, each good for
        // up to two in-place writes of the commit once the engine performs them
        if (bench.exact_engine() && budget < 2) break;
        if (bench.exact_engine()) budget -= 2;
        std::vector<Beat> message;
        bool insert = bench.chance(0.5);
        Word key;
        for (int part = 0; part < 5; part++) key.part[part] = bench.next();
        key.part[4] &= (1ULL << 40) - 1;
        Beat header;
        header.data =
            msg_header(insert ? kMsgEmInsert : kMsgEmDelete, kTabExact, insert ? 5 : 4, 0, 0);
        message.push_back(header);
        msg_append_word(message, key, 5);
        if (insert) {
          Beat result;
          result.data = bench.random(1ULL << 21);
          message.push_back(result);
        }
        message.back().last = true;
        if (!bench.exact_engine()) {
          bench.unsupported(message);
          break;
        }
        bench.queue_beats(message);
        (insert ? exact_sent->first : exact_sent->second)++;
        break;
      }
    }
  }
  if (exact_sent->first || exact_sent->second) {
    bench.expect_exact([exact_sent](const ExactCounts& counts) -> std::string {
      auto [inserts, deletes] = *exact_sent;
      if (counts.inserted + counts.failed != inserts || counts.deleted > deletes ||
          counts.damaged || counts.writes > 2 * (inserts + deletes)) {
        return "exact-match counts do not match " + std::to_string(inserts) + " inserts and " +
               std::to_string(deletes) + " deletes";
      }
      return "";
    });
  }
  bench.commit();
}

void test_random(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  int vrf_count;
  switch (bench.random(3)) {
    case 0: vrf_count = 1; break;
    case 1: vrf_count = 2 + static_cast<int>(bench.random(31)); break;
    default: vrf_count = 33 + static_cast<int>(bench.random(368)); break;
  }
  auto vrfs = std::make_shared<std::vector<int>>(pick_vrfs(bench, vrf_count));
  std::shuffle(vrfs->begin(), vrfs->end(), bench.rng());
  bench.log("random: " + std::to_string(vrf_count) + " VRFs");
  bench.set_active_vrfs(*vrfs);
  bench.set_min_results(6000);
  bench.set_rate(0.3 + 0.1 * static_cast<double>(bench.random(7)),
                 1 + static_cast<int>(bench.random(64)));
  bench.set_backpressure(0.6 + 0.1 * static_cast<double>(bench.random(4)),
                         1 + static_cast<int>(bench.random(40)));
  bench.set_update_gaps(0.2);
  const double live_rates[] = {0.05, 0.5, 1.0};
  bench.set_live_rate(live_rates[bench.random(3)]);

  open_test(bench, [&bench, universe, vrfs]() {
    universe->setup();
    for (int profile = 0; profile < kProfiles; profile++) {
      write_profile(bench, profile, random_profile(bench, 50), false);
    }
    for (int vrf : *vrfs) {
      if (bench.chance(0.3))
        bench.word(kTabVrfBind, vrf, binding_word(true, static_cast<int>(bench.random(kProfiles))),
                   false);
    }
    for (int port = 0; port < kPorts; port++) {
      if (bench.chance(0.2))
        bench.word(kTabPortBind, port,
                   binding_word(true, static_cast<int>(bench.random(kProfiles))), false);
    }
    write_result_cfg(bench, *universe, false);

    // A /0 and a /128 in one VRF, with a chain between them
    int first = vrfs->front();
    u128 host = random_bits(bench);
    bench.route_add(first, true, 0, 0, universe->random_result());
    bench.route_add(first, true, host, 32, universe->random_result());
    bench.route_add(first, true, host, 64, universe->random_result());
    bench.route_add(first, true, host, 128, universe->random_result());
    bench.route_add(first, false, 0, 0, universe->random_result());
    bench.route_add(first, false, host, 32, universe->random_result());

    for (size_t i = 0; i < vrfs->size(); i++) {
      int count =
          i < 2 ? 40 + static_cast<int>(bench.random(80)) : 1 + static_cast<int>(bench.random(4));
      for (int k = 0; k < count; k++) universe->add_random_route((*vrfs)[i], bench.chance(0.5));
    }
  });

  // The more specific chain prefix goes first, so /32 takes its intervals back
  bench.wait_cycles(300);
  bench.then_do([&bench, vrfs]() {
    int first = vrfs->front();
    auto routes = bench.builder().prefixes(first, true);
    for (const auto& [key, result] : *routes) {
      if (key.second == 64) {
        bench.route_delete(first, true, key.first, 64);
        break;
      }
    }
    bench.commit();
  });

  int rounds = 50;
  for (int round = 0; round < rounds; round++) {
    bench.then([&bench]() { return bench.stream_backlog() < 600; });
    bench.then_do([&bench, universe, vrfs]() { random_round(bench, *universe, *vrfs); });
    bench.wait_cycles(100 + static_cast<int>(bench.random(600)));
    if (bench.chance(0.2)) bench.wait_completions();
  }
  bench.wait_cycles(500);
  close_test(bench);
}

// Routes whose keys all walk to the first adjacencies
struct Focus {
  int vrf = 5;
  std::vector<std::pair<u128, int>> v4;
  std::vector<std::pair<u128, int>> v6;
  size_t next = 0;
};

void focus_tables(Bench& bench, Universe& universe, Focus& focus, int path, int adjacency_count) {
  universe.adj_limit = adjacency_count;
  universe.setup();
  write_profile(bench, 0, {true, false, 26, {kSrcLpm, 0, 0}}, false);
  write_profile(bench, 1, {true, true, 22, {kSrcLpm, kSrcAcl, 0}}, false);
  for (int i = 0; i < 24; i++) {
    u128 addr = random_bits(bench) & width_mask(false);
    int len = 16 + static_cast<int>(bench.random(17));
    bench.route_add(focus.vrf, false, addr, len, make_result(kKindPath, path));
    focus.v4.push_back({addr, len});
    u128 addr6 = random_bits(bench);
    int len6 = 32 + static_cast<int>(bench.random(97));
    bench.route_add(focus.vrf, true, addr6, len6, make_result(kKindPath, path));
    focus.v6.push_back({addr6, len6});
  }
}

Bench::KeySource focus_source(Bench& bench, std::shared_ptr<Focus> focus) {
  return [&bench, focus](int lane, Key& key) {
    (void)lane;
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.vrf = focus->vrf;
    key.port = static_cast<int>(bench.random(kPorts));
    size_t index = focus->next++ % (focus->v4.size() + focus->v6.size());
    bool v6 = index >= focus->v4.size();
    const auto& route = v6 ? focus->v6[index - focus->v4.size()] : focus->v4[index];
    int width = v6 ? 128 : 32;
    u128 span = (static_cast<u128>(1) << (width - route.second)) - 1;
    if (route.second == width) span = 0;
    key.profile = v6 ? 1 : 0;
    bench.place_address(key, v6 ? 22 : 26, v6, route.first | (random_bits(bench) & span));
    return true;
  };
}

// Universe and focus routes of a focus test, opened with `tables` written
// after the focus routes
struct FocusRun {
  std::shared_ptr<Universe> universe;
  std::shared_ptr<Focus> focus;
};

FocusRun open_focus(Bench& bench, int min_results, double rate, int burst, int path,
                    int adjacency_count, std::function<void(Universe&)> tables) {
  FocusRun run{std::make_shared<Universe>(bench), std::make_shared<Focus>()};
  bench.set_min_results(min_results);
  bench.set_rate(rate, burst);
  bench.set_key_source(focus_source(bench, run.focus));
  open_test(bench, [&bench, run, path, adjacency_count, tables]() {
    focus_tables(bench, *run.universe, *run.focus, path, adjacency_count);
    tables(*run.universe);
  });
  return run;
}

// Path `path` to group `group` of 2^rows_log2 member rows
void path_to_group(Bench& bench, Universe& universe, int path, int group, int rows_log2) {
  bench.word(kTabPath, path, path_word(true, group), false);
  universe.write_group(group, rows_log2, 1.0, false);
}

// One action a round, each after a pause of `pause` plus up to `spread` - 1 cycles
void paced_rounds(Bench& bench, int rounds, int pause, int spread,
                  std::function<void(int)> action) {
  for (int round = 0; round < rounds; round++) {
    bench.wait_cycles(pause + static_cast<int>(bench.random(spread)));
    bench.then_do([action, round]() { action(round); });
  }
}

void test_commit16(Bench& bench) {
  open_focus(bench, 4000, 0.8, 32, 3, 16,
             [&bench](Universe& universe) { path_to_group(bench, universe, 3, 1, 4); });
  paced_rounds(bench, 12, 150, 200, [&bench](int) {
    for (int adjacency = 0; adjacency < 16; adjacency++) {
      bench.word(kTabAdj, adjacency, word_of(bench.next()), true);
    }
    bench.commit();
  });
  bench.wait_cycles(400);
  close_test(bench);
}

void test_adjacent(Bench& bench) {
  open_focus(bench, 1200, 0.12, 1, 3, 16,
             [&bench](Universe& universe) { path_to_group(bench, universe, 3, 1, 2); });
  paced_rounds(bench, 16, 200, 200, [&bench](int round) {
    int adjacent = 2 + (round & 1);
    for (int commit = 0; commit < adjacent; commit++) {
      int writes = commit == 0 ? 16 : 1 + static_cast<int>(bench.random(16));
      for (int i = 0; i < writes; i++) {
        bench.word(kTabAdj, static_cast<int>(bench.random(16)), word_of(bench.next()), true);
      }
      bench.commit();
    }
  });
  bench.wait_cycles(400);
  close_test(bench);
}

// Every planned indirect read must have been checked
void close_indirect(Bench& bench, std::shared_ptr<int> checks, std::shared_ptr<int> planned) {
  bench.then_do([&bench, checks, planned]() {
    bench.log("indirect reads checked " + std::to_string(*checks));
    if (*checks != *planned) {
      bench.fail("indirect reads checked " + std::to_string(*checks) + " of " +
                 std::to_string(*planned));
    }
  });
  close_test(bench);
}

void test_b2b(Bench& bench) {
  open_focus(bench, 2000, 1.0, 256, 3, 16,
             [&bench](Universe& universe) { path_to_group(bench, universe, 3, 1, 3); });
  paced_rounds(bench, 6, 100, 100, [&bench](int) {
    for (int commit = 0; commit < 24; commit++) {
      bench.word(kTabAdj, static_cast<int>(bench.random(16)), word_of(bench.next()), true);
      bench.commit();
    }
  });

  // Idle lanes, then sparse keys: two to four one-write commits back to
  // back, each to its own adjacency, read back in both lanes afterwards
  auto checks = std::make_shared<int>(0);
  auto planned = std::make_shared<int>(0);
  for (int round = 0; round < 8; round++) {
    bool idle = round < 4;
    int commits = 2 + static_cast<int>(bench.random(3));
    auto entries = std::make_shared<std::vector<int>>();
    if (idle) {
      bench.then_do([&bench]() { bench.set_keys(false); });
      bench.then([&bench]() { return bench.keys_idle(); });
    } else if (round == 4) {
      bench.then_do([&bench]() {
        bench.set_rate(0.05, 2);
        bench.set_keys(true);
      });
    }
    bench.wait_cycles(20 + static_cast<int>(bench.random(60)));
    bench.then_do([&bench, entries, commits]() {
      std::vector<int> order(16);
      for (int i = 0; i < 16; i++) order[i] = i;
      std::shuffle(order.begin(), order.end(), bench.rng());
      for (int commit = 0; commit < commits; commit++) {
        int entry = order[commit];
        Word value;
        do {
          value = word_of(bench.next());
        } while (value == bench.store().word(kTabAdj, entry));
        bench.word(kTabAdj, entry, value, true);
        bench.commit();
        entries->push_back(entry);
      }
    });
    bench.wait_completions();
    for (int lane = 0; lane < kLanes; lane++) {
      for (int i = 0; i < commits; i++) {
        expect_indirect(
            bench, checks, lane, [entries, i]() { return std::make_pair(kTabAdj, (*entries)[i]); },
            idle ? "after back-to-back commits on idle lanes"
                 : "after back-to-back commits under sparse keys");
        (*planned)++;
      }
    }
    if (idle) {
      bench.then_do([&bench]() {
        bench.set_rate(0.5, 16);
        bench.set_keys(true);
      });
      bench.wait_cycles(300);
    }
  }
  bench.wait_cycles(600);
  close_indirect(bench, checks, planned);
}

void test_repoint(Bench& bench) {
  bench.set_backpressure(0.9, 8);
  open_focus(bench, 4000, 0.9, 64, 7, 0, [&bench](Universe& universe) {
    path_to_group(bench, universe, 7, 2, 4);
    universe.write_group(3, 1, 1.0, false);
  });
  paced_rounds(bench, 16, 120, 200, [&bench](int round) {
    bool valid = round % 5 != 4;
    bench.word(kTabPath, 7, path_word(valid, round & 1 ? 2 : 3), true);
    bench.commit();
  });
  bench.wait_cycles(400);
  close_test(bench);
}

// 64 members, then 4 and 1, each new block written by fill and the group
// repointed in place
void test_shrink(Bench& bench) {
  FocusRun run = open_focus(bench, 3000, 0.9, 64, 9, 0, [&bench](Universe& tables) {
    bench.word(kTabPath, 9, path_word(true, 4), false);
    int base = tables.allocate_rows(4);
    std::vector<Word> rows;
    for (int row = 0; row < 16; row++) {
      rows.push_back(member_word({4 * row, 4 * row + 1, 4 * row + 2, 4 * row + 3}));
    }
    bench.burst(kTabMember, base, rows);
    bench.word(kTabGroup, 4, group_word(true, base, 4), false);
    tables.group_base[4] = base;
    tables.group_log2[4] = 4;
  });
  auto universe = run.universe;

  struct Stage {
    int log2;
    std::array<int, 4> slots;
  };
  auto stages = std::make_shared<std::vector<Stage>>(std::vector<Stage>{{4, {100, 101, 102, 103}},
                                                                        {4, {-1, -1, 200, -1}},
                                                                        {0, {-1, 300, -1, -1}},
                                                                        {2, {400, -1, -1, -1}}});
  for (size_t stage = 0; stage < stages->size(); stage++) {
    bench.wait_cycles(400);
    bench.then_do([&bench, universe, stages, stage]() {
      universe->release_rows();
      const Stage& next = (*stages)[stage];
      int count = 1 << next.log2;
      int base = universe->allocate_rows(next.log2);
      if (base < 0) throw std::runtime_error("test: member rows ran out");
      Word row = member_word(next.slots);
      for (int i = 0; i < count; i++)
        bench.model().set_word(bench.open_epoch(), kTabMember, base + i, row);
      std::vector<Beat> fill;
      msg_fill(fill, kTabMember, base, count, row, row.used_beats());
      bench.queue_beats(fill);
      universe->rows_pending.push_back(
          {bench.open_epoch(), {universe->group_base[4], 1 << universe->group_log2[4]}});
      universe->group_base[4] = base;
      universe->group_log2[4] = next.log2;
      bench.word(kTabGroup, 4, group_word(true, base, next.log2), true);
      bench.commit();
    });
  }
  bench.wait_cycles(400);
  close_test(bench);
}

// One batch per error code: an in-place write that must stay invisible,
// the malformed message, then the commit
void test_malformed(Bench& bench) {
  open_focus(bench, 3000, 0.7, 32, 3, 16,
             [&bench](Universe& universe) { path_to_group(bench, universe, 3, 1, 2); });

  auto errors = std::make_shared<int>(0);
  auto logged = std::make_shared<uint64_t>(0);
  for (int code = kErrKind; code <= kErrCommitPart; code++) {
    bench.wait_cycles(300);
    bench.then_do([&bench, code, errors, logged]() {
      // A repair of an empty slot, which the abort cancels, or an
      // unsupported message before the insert engine
      std::vector<Beat> repair;
      Beat header;
      header.data = msg_header(kMsgEmRepair, kTabExact, 0, 5, 0, 2);
      repair.push_back(header);
      Beat body;
      body.data = bench.next();
      body.last = true;
      repair.push_back(body);
      if (bench.exact_engine()) {
        bench.queue_beats(repair);
        bench.expect_exact([](const ExactCounts& counts) -> std::string {
          if (counts.inserted || counts.failed || counts.deleted || counts.damaged) {
            return "an aborted batch with one repair reports exact-match counts";
          }
          return "";
        });
      } else {
        bench.unsupported(repair);
      }

      for (int adjacency = 0; adjacency < 4; adjacency++) {
        bench.word(kTabAdj, adjacency, word_of(bench.next()), true);
      }

      std::vector<Beat> bad;
      auto push = [&bad](uint64_t data, bool last) {
        Beat beat;
        beat.data = data;
        beat.last = last;
        bad.push_back(beat);
      };
      uint64_t depth = bench.geometry().depth(kTabAdj);
      CommitOptions options;
      switch (code) {
        case kErrKind:
          push(msg_header(7 + static_cast<int>(bench.random(9)), kTabAdj, 0, 0, 0), false);
          push(bench.next(), true);
          break;
        case kErrTable:
          // The exact-match tables, the stash and the hit counters take no stream write
          push(msg_header(kMsgWrite, std::array<int, 3>{14, 15, 18}[bench.random(3)], 0, 0, 0),
               false);
          push(bench.next(), true);
          break;
        case kErrAddress:
          push(msg_header(kMsgBurst, kTabAdj, 0, depth - 1, 1), false);
          push(bench.next(), false);
          push(bench.next(), true);
          break;
        case kErrLength:
          push(msg_header(kMsgWrite, kTabAdj, 1, 0, 0), false);
          push(bench.next(), false);
          push(bench.next(), true);
          break;
        case kErrEarlyLast:
          push(msg_header(kMsgWrite, kTabRoot4, 7, 4000, 0), false);
          push(bench.next(), false);
          push(bench.next(), true);
          break;
        case kErrMissingLast:
          push(msg_header(kMsgWrite, kTabAdj, 0, 20, 0), false);
          push(bench.next(), false);
          push(bench.next(), true);
          break;
        case kErrCommitCount:
          push(msg_header(kMsgCommit, 0, 0, 0, 17), true);
          options.replace = bad;
          options.error_code = code;
          break;
        default:
          push(msg_header(kMsgCommit, 0, 0, 0, 1), false);
          push(msg_header(kMsgBurst, kTabAdj, 0, 30, 0), false);
          push(bench.next(), true);
          options.replace = bad;
          options.error_code = code;
          break;
      }
      uint64_t header_beat = bad.front().data;
      *logged = header_beat;
      if (options.replace.empty()) bench.inject(bad, code, header_beat);
      bench.commit(options);
      (*errors)++;
    });
    bench.wait_completions();
    bench.then_do([&bench, code, errors, logged]() {
      bench.log("malformed message, error code " + std::to_string(code));
      bench.expect_register(kRegUpdErrCode, code, "UPD_ERR_CODE");
      bench.expect_register(kRegUpdErrCount, *errors, "UPD_ERR_COUNT");
      bench.expect_register(kRegUpdErrHdrLo, static_cast<uint32_t>(*logged), "UPD_ERR_HDR_LO");
      bench.expect_register(kRegUpdErrHdrHi, static_cast<uint32_t>(*logged >> 32),
                            "UPD_ERR_HDR_HI");
      bench.axi_read(kRegIrqStatus, [&bench](uint32_t status) {
        if (!(status & 2))
          bench.fail("IRQ_STATUS update error bit clear after a malformed message");
      });
      bench.axi_write(kRegIrqStatus, 0x3);
    });
  }
  bench.wait_cycles(400);
  close_test(bench);
}

constexpr int kResetAclSet = 2;
constexpr int kResetRule = 11;
constexpr int kResetScrubWords = 48;

void test_reset(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto vrfs = std::make_shared<std::vector<int>>(pick_vrfs(bench, 6));
  bench.set_active_vrfs(*vrfs);
  bench.set_min_results(2000);
  bench.set_rate(0.7, 32);
  bench.set_backpressure(0.8, 10);

  auto tables = [&bench, universe, vrfs]() {
    universe->clear();
    universe->setup();
    // Half of the profiles count hits of one rule, so counter updates are in flight
    for (int profile = 0; profile < kProfiles; profile++) {
      ProfileSpec spec = random_profile(bench, 50);
      if (profile < kProfiles / 2) spec.acl_set = kResetAclSet;
      write_profile(bench, profile, spec, false);
    }
    write_catch_all(bench, kResetAclSet, kResetRule);
    write_result_cfg(bench, *universe, false);
    for (int vrf : *vrfs) {
      for (int k = 0; k < 10; k++) universe->add_random_route(vrf, bench.chance(0.5));
    }
  };

  // After every reset: a register read offered in the first cycle and taken
  // in the third, and a key, a beat and a liveness event waiting for init done
  auto first_reads = std::make_shared<int>(0);
  auto resets = std::make_shared<int>(0);
  bench.on_reset([&bench, first_reads, resets]() {
    (*resets)++;
    bench.axi_read(kRegId, [&bench, first_reads](uint32_t id) {
      if (id != kIdValue) bench.fail("ID read right after reset is wrong");
      uint64_t release = bench.reset_release();
      if (bench.axi_offered() != release || bench.axi_taken() != release + 2) {
        bench.fail("ID read after reset offered in cycle " + std::to_string(bench.axi_offered()) +
                   " and taken in cycle " + std::to_string(bench.axi_taken()) +
                   ", expected offered in cycle " + std::to_string(release) +
                   " and taken in cycle " + std::to_string(release + 2));
      }
      (*first_reads)++;
    });
    bench.axi_read(kRegStatus, [](uint32_t) {});
    bench.commit();
    bench.set_live_rate(1.0);
  });

  // With offers, the reset comes while a key, an update beat and a register
  // read are offered, so they fall in the first cycle with rst_n low
  auto cycle_reset = [&bench, tables](std::function<bool()> when, int length, bool offers) {
    auto before = std::make_shared<FirstLowCounts>();
    if (offers) {
      bench.then_do([&bench]() {
        for (int i = 0; i < 16; i++)
          bench.word(kTabAdj, static_cast<int>(bench.random(64)), word_of(bench.next()), true);
        bench.commit();
      });
    }
    bench.then(when);
    bench.then([&bench, length, offers, before]() {
      if (offers) {
        // A queued register request goes out in the next cycle unless one is
        // still in flight, and completion polling keeps the queue busy
        if (bench.axi_in_flight() || bench.stream_backlog() == 0) return false;
        if (!bench.key_due(0) && !bench.key_due(1)) return false;
        if (bench.axi_idle()) bench.axi_read(kRegId, [](uint32_t) {});
      }
      *before = bench.first_low();
      bench.log("reset for " + std::to_string(length) + " cycles");
      bench.request_reset(length);
      return true;
    });
    bench.wait_cycles(2);
    if (offers) {
      bench.then_do([&bench, before]() {
        const FirstLowCounts& now = bench.first_low();
        int keys = now.keys_offered - before->keys_offered;
        int beats = now.beats_offered - before->beats_offered;
        int requests = now.axi_offered - before->axi_offered;
        bench.log("first reset cycle: keys offered " + std::to_string(keys) + " taken " +
                  std::to_string(now.keys_taken - before->keys_taken) + ", beats offered " +
                  std::to_string(beats) + " taken " +
                  std::to_string(now.beats_taken - before->beats_taken) +
                  ", register requests offered " + std::to_string(requests) + " taken " +
                  std::to_string(now.axi_taken - before->axi_taken));
        if (now.resets != before->resets + 1 || keys == 0 || beats == 0 || requests == 0)
          bench.fail("the first reset cycle lacks a key, an update beat or a register request");
      });
    }
    bench.then([&bench]() { return bench.init_done(); });
    bench.then_do([&bench]() {
      bench.set_live_rate(0.05);
      bench.set_keys(false);
    });
    bench.then([&bench]() { return bench.keys_idle(); });
    bench.wait_completions();
    bench.then_do([&bench, tables]() {
      tables();
      CommitOptions options;
      options.shadow_all = true;
      bench.commit(options);
    });
    bench.wait_completions();
    bench.then_do([&bench]() { bench.set_keys(true); });
  };

  open_test(bench, tables);
  bench.wait_cycles(800);

  // In mid-traffic, for one cycle and then for two to six
  cycle_reset([]() { return true; }, 1, true);
  bench.wait_cycles(600);
  cycle_reset([]() { return true; }, 2 + static_cast<int>(bench.random(5)), true);
  bench.wait_cycles(600);

  // In the middle of a batch
  bench.then_do([&bench, universe, vrfs]() {
    for (int vrf : *vrfs) {
      for (int k = 0; k < 6; k++) universe->add_random_route(vrf, bench.chance(0.5));
    }
    bench.commit();
  });
  cycle_reset([&bench]() { return bench.stream_backlog() < 100 + bench.random(200); }, 3, false);
  bench.wait_cycles(600);

  // In the middle of a commit
  bench.then_do([&bench]() {
    for (int i = 0; i < 16; i++)
      bench.word(kTabAdj, static_cast<int>(bench.random(64)), word_of(bench.next()), true);
    bench.commit();
  });
  cycle_reset([&bench]() { return bench.stream_backlog() < 30 + bench.random(100); }, 2, false);
  bench.wait_cycles(800);

  // While the scrubber writes back a run of corrected bindings that no active
  // VRF uses
  auto scrubbed = std::make_shared<int>(0);
  auto corrected = std::make_shared<uint32_t>(0);
  bench.then_do([&bench, vrfs, scrubbed]() {
    int first = 300;
    for (int vrf : *vrfs) {
      if (vrf >= first && vrf < first + kResetScrubWords) first = vrf + 1;
    }
    *scrubbed = first;
    uint64_t epoch = bench.current_epoch();
    for (int lane = 0; lane < kLanes; lane++) {
      for (int addr = first; addr < first + kResetScrubWords; addr++) {
        bench.store().flip({lane, kTabVrfBind, addr, 0}, bits_mask({addr % 5}), epoch);
      }
    }
    bench.axi_write(kRegScrubInterval, 1);
  });
  cycle_reset(
      [&bench, corrected]() {
        if (*corrected >= 8) return true;
        if (bench.axi_idle()) {
          bench.axi_read(kRegEccSbeCount, [corrected](uint32_t value) { *corrected = value; });
        }
        return false;
      },
      1 + static_cast<int>(bench.random(3)), false);

  // Nothing of it is left: counters, log, interval, the words and the hit counts
  bench.then_do([&bench]() {
    bench.expect_register(kRegScrubInterval, 256, "SCRUB_INTERVAL after reset");
    bench.expect_register(kRegEccSbeCount, 0, "ECC_SBE_COUNT after reset");
    bench.expect_register(kRegEccDbeCount, 0, "ECC_DBE_COUNT after reset");
    bench.expect_register(kRegEccLog, 0, "ECC_LOG after reset");
    if (bench.error_counts()) bench.expect_register(kRegEccLost, 0, "ECC_LOST after reset");
  });
  auto checks = std::make_shared<int>(0);
  for (int lane = 0; lane < kLanes; lane++) {
    for (int i = 0; i < 4; i++) {
      int offset = i * kResetScrubWords / 4 + static_cast<int>(bench.random(kResetScrubWords / 4));
      expect_indirect(
          bench, checks, lane,
          [scrubbed, offset]() { return std::make_pair(kTabVrfBind, *scrubbed + offset); },
          "damaged before the reset");
    }
  }
  bench.wait_cycles(800);
  bench.wait_drained();
  for (int lane = 0; lane < kLanes; lane++) {
    auto done = std::make_shared<bool>(false);
    bench.then_do([&bench, lane, done]() {
      uint64_t expected = bench.model().acl_hits(lane, kResetRule);
      if (expected == 0) bench.fail("no ACL hit counted since the last reset");
      indirect_read(bench, lane, kTabAclCount, kResetRule,
                    [&bench, lane, expected, done](const Indirect& seen) {
                      Word want;
                      want.part[0] = expected;
                      check_indirect(bench, seen, lane, kTabAclCount, kResetRule, want, 1,
                                     "ACL hits since the reset");
                      *done = true;
                    });
    });
    bench.then([done]() { return *done; });
  }
  bench.then_do([&bench, first_reads, resets, checks]() {
    if (*first_reads != *resets) {
      bench.fail("register reads right after reset: " + std::to_string(*first_reads) + " of " +
                 std::to_string(*resets));
    }
    if (*checks != 4 * kLanes) {
      bench.fail("indirect reads after the scrub reset: " + std::to_string(*checks) + " of " +
                 std::to_string(4 * kLanes));
    }
  });
  close_test(bench);
}

// Offered load with fills on several banks and node bursts
void test_rate(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto vrfs = std::make_shared<std::vector<int>>(pick_vrfs(bench, 8));
  bench.set_active_vrfs(*vrfs);
  bench.set_min_results(15000);
  bench.set_rate(0.7, 256);
  open_test(bench, [&bench, universe, vrfs]() {
    universe->setup();
    for (int profile = 0; profile < kProfiles; profile++) {
      write_profile(bench, profile, random_profile(bench, 50), false);
    }
    write_result_cfg(bench, *universe, false);
    for (int vrf : *vrfs) {
      for (int k = 0; k < 30; k++) universe->add_random_route(vrf, bench.chance(0.5));
    }
  });
  bench.wait_cycles(500);

  // Fills on four banks of one column at once
  const int column = 8;
  int rows = bench.geometry().column_rows(column);
  int words = rows / 2;
  auto blocks = std::make_shared<std::vector<Block>>();
  auto epochs = std::make_shared<std::vector<uint64_t>>();
  bench.then_do([&bench, blocks, epochs, column, words]() {
    for (int bank = 0; bank < kBanks; bank++) {
      Block block;
      if (!bench.builder().reserve_run(column, bank, words, block)) {
        throw std::runtime_error("test: no free run for the fill measurement");
      }
      blocks->push_back(block);
      Word value;
      for (int part = 0; part < 8; part++) value.part[part] = bench.next();
      std::vector<Beat> fill;
      msg_fill(fill, kTabColumn1 + column - 1, block.addr, words, value, 8);
      if (bank == 0) fill.front().mark = 1;
      bench.queue_beats(fill);
    }
    epochs->push_back(bench.open_epoch());
    for (const auto& block : *blocks) bench.builder().release_later(bench.open_epoch(), block);
    bench.commit();
  });
  bench.wait_completions();

  // Node bursts fed by the stream
  for (int v6 = 0; v6 < 2; v6++) {
    bench.wait_cycles(200);
    bench.then_do([&bench, epochs, v6]() {
      int burst_column = 7;
      int count = bench.geometry().column_rows(burst_column) / 2;
      Block block;
      if (!bench.builder().reserve_run(burst_column, 1 + v6, count, block)) {
        throw std::runtime_error("test: no free run for the burst measurement");
      }
      std::vector<Word> nodes(count);
      for (auto& node : nodes) {
        for (int part = 0; part < 8; part++) node.part[part] = bench.next();
      }
      std::vector<Beat> burst;
      msg_burst(burst, kTabColumn1 + burst_column - 1, block.addr, nodes, v6 ? 8 : 4);
      burst.front().mark = 2 + v6;
      bench.queue_beats(burst);
      epochs->push_back(bench.open_epoch());
      bench.builder().release_later(bench.open_epoch(), block);
      bench.commit();
    });
    bench.wait_completions();
  }

  bench.then_do([&bench, epochs, words, rows]() {
    uint64_t fill_cycles = bench.record_cycle((*epochs)[0]) - bench.mark_cycle(1);
    double per_bank = static_cast<double>(words) / static_cast<double>(fill_cycles);
    char text[200];
    snprintf(
        text, sizeof text,
        "rate: fills of %d words on 4 banks landed in %llu cycles, %.3f writes per bank per cycle",
        words, static_cast<unsigned long long>(fill_cycles), per_bank);
    bench.log(text);
    if (per_bank < 0.25) bench.fail("fill rate below one write every four cycles per bank");
    for (int v6 = 0; v6 < 2; v6++) {
      int count = bench.geometry().column_rows(7) / 2;
      uint64_t cycles = bench.record_cycle((*epochs)[1 + v6]) - bench.mark_cycle(2 + v6);
      snprintf(text, sizeof text,
               "rate: stream-fed %s node burst of %d words in %llu cycles, %.3f words per cycle",
               v6 ? "IPv6" : "IPv4", count, static_cast<unsigned long long>(cycles),
               static_cast<double>(count) / static_cast<double>(cycles));
      bench.log(text);
    }
    (void)rows;
  });
  bench.wait_cycles(4000);
  close_test(bench);
}

// Every interval of 128K IPv4 and then 32K IPv6 prefixes in one VRF
void test_capacity(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  const int vrf = 77;
  bench.set_max_cycles(4000000);
  auto checked = std::make_shared<size_t>(0);
  bench.set_rate(1.0, 256);
  auto addresses = std::make_shared<std::vector<std::pair<u128, bool>>>();
  auto next = std::make_shared<size_t>(0);
  bench.set_key_source([&bench, addresses, next, vrf](int lane, Key& key) {
    (void)lane;
    if (*next >= addresses->size()) return false;
    auto [addr, v6] = (*addresses)[(*next)++];
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.vrf = vrf;
    key.port = 0;
    key.profile = v6 ? 1 : 0;
    bench.place_address(key, v6 ? 8 : 16, v6, addr);
    return true;
  });

  // Both ends of every interval of the VRF's tree
  auto targets = [&bench, addresses, next, checked, vrf](bool v6) {
    int width = v6 ? 128 : 32;
    Intervals intervals = make_intervals(*bench.builder().prefixes(vrf, v6), width);
    addresses->clear();
    *next = 0;
    addresses->push_back({0, v6});
    for (u128 bound : intervals.bounds) {
      addresses->push_back({bound, v6});
      addresses->push_back({bound - 1, v6});
    }
    *checked += addresses->size();
    bench.set_min_results(*checked);
    bench.log("capacity: " + std::to_string(bench.builder().prefixes(vrf, v6)->size()) +
              (v6 ? " IPv6" : " IPv4") + " prefixes, " + std::to_string(intervals.results.size()) +
              " intervals");
  };

  auto load = [&bench, universe, targets, vrf](bool v6) {
    int count = v6 ? 32768 : 131072;
    while (static_cast<int>(bench.builder().prefixes(vrf, v6)
                                ? bench.builder().prefixes(vrf, v6)->size()
                                : 0) < count) {
      int len =
          v6 ? 24 + static_cast<int>(bench.random(105)) : 12 + static_cast<int>(bench.random(21));
      bench.route_add(vrf, v6, random_bits(bench) & width_mask(v6), len, universe->random_result());
    }
    targets(v6);
  };

  auto columns = [&bench](const std::string& when) {
    std::string text = "capacity: node words per column " + when + ", peak/now/size:";
    for (int column = 1; column <= kColumns; column++) {
      const ColumnSpace& space = bench.builder().column_space(column);
      text += " " + std::to_string(space.peak_words()) + "/" + std::to_string(space.used_words()) +
              "/" + std::to_string(kBanks * bench.geometry().column_rows(column));
    }
    bench.log(text);
  };

  open_test(bench, [&bench, universe, load]() {
    universe->setup();
    write_profile(bench, 0, {true, false, 16, {kSrcLpm, 0, 0}}, false);
    write_profile(bench, 1, {true, true, 8, {kSrcLpm, 0, 0}}, false);
    load(false);
  });
  bench.then([&bench, addresses, next]() { return *next >= addresses->size(); });
  bench.then_do([&bench, columns]() {
    bench.log("capacity: IPv4 tree height " +
              std::to_string(bench.builder().tree_height(77, false)));
    columns("after the IPv4 load");
  });
  bench.wait_drained();

  // A covering /0 changes the result of every gap interval. It is added in
  // one commit and removed in another, and each time the builder writes the
  // whole new tree in shadow beside the old one (second-review case S3).
  for (int step = 0; step < 2; step++) {
    bench.then_do([&bench, universe, step, vrf]() {
      if (step == 0) {
        uint32_t path = static_cast<uint32_t>(bench.random(universe->paths));
        bench.route_add(vrf, false, 0, 0, make_result(kKindPath, path));
      } else {
        bench.route_delete(vrf, false, 0, 0);
      }
      bench.commit();
    });
    bench.wait_completions();
    bench.then_do([&bench, targets, columns, step]() {
      columns(step == 0 ? "after adding 0.0.0.0/0" : "after removing 0.0.0.0/0");
      targets(false);
      bench.set_keys(true);
    });
    bench.then([&bench, addresses, next]() { return *next >= addresses->size(); });
    bench.wait_drained();
  }
  bench.then_do([&bench, load]() {
    load(true);
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
  bench.then_do([&bench, columns]() {
    bench.log("capacity: IPv6 tree height " +
              std::to_string(bench.builder().tree_height(77, true)));
    columns("after the IPv6 load");
    bench.set_keys(true);
  });
  bench.then([&bench, addresses, next]() { return *next >= addresses->size(); });
  close_test(bench);
}

}  // namespace

Word bits_mask(std::initializer_list<int> bits) {
  Word mask;
  for (int bit : bits) mask.set(bit, 1, 1);
  return mask;
}

// Indirect reads

uint32_t indirect_request(int lane, int table, int addr) {
  return (1u << 31) | (static_cast<uint32_t>(lane) << 30) | (static_cast<uint32_t>(table) << 25) |
         (static_cast<uint32_t>(addr) & 0xFFFFF);
}

// Polls IND_CTRL until busy clears, then reads IND_STATUS and the data words.
// Nothing else may write IND_CTRL before `done` runs.
void indirect_collect(Bench& bench, std::function<void(const Indirect&)> done, int polls) {
  bench.axi_read(kRegIndCtrl, [&bench, done, polls](uint32_t ctrl) {
    if (ctrl >> 31) {
      if (polls == 0) {
        bench.fail("indirect read still busy after 4000 polls");
        return;
      }
      indirect_collect(bench, done, polls - 1);
      return;
    }
    auto result = std::make_shared<Indirect>();
    result->ctrl = ctrl;
    bench.axi_read(kRegIndStatus, [&bench, result](uint32_t status) {
      result->status = status;
      result->status_cycle = bench.now();
    });
    for (int i = 0; i < 16; i++) {
      bench.axi_read(kRegIndData + 4 * i, [result, i, done](uint32_t value) {
        result->data.part[i / 2] |= static_cast<uint64_t>(value) << (32 * (i & 1));
        if (i == 15) done(*result);
      });
    }
  });
}

void indirect_read(Bench& bench, int lane, int table, int addr,
                   std::function<void(const Indirect&)> done) {
  bench.axi_write(kRegIndCtrl, indirect_request(lane, table, addr));
  indirect_collect(bench, std::move(done), 4000);
}

std::string word_text(const Word& word) {
  std::string text;
  for (int part = 7; part >= 0; part--) {
    char chunk[20];
    snprintf(chunk, sizeof chunk, "%016llx", static_cast<unsigned long long>(word.part[part]));
    text += chunk;
  }
  return text;
}

// The word the store holds now, or zero for profile word 3
Word stored_word(Bench& bench, int table, int addr) {
  if (table == kTabProfile && (addr & 3) == 3) return Word();
  return bench.store().word(table, addr);
}

// Compares one indirect read with the expected word and status flags
void check_indirect(Bench& bench, const Indirect& seen, int lane, int table, int addr,
                    const Word& expected, uint32_t status, const std::string& what) {
  char where[96];
  snprintf(where, sizeof where, "indirect read lane %d table %d word %d (%s)", lane, table, addr,
           what.c_str());
  uint32_t request = indirect_request(lane, table, addr) & 0x7FFFFFFF;
  if (seen.ctrl != request) {
    char text[200];
    snprintf(text, sizeof text, "%s: IND_CTRL %08x, expected %08x", where, seen.ctrl, request);
    bench.fail(text);
  }
  if (seen.status != status) {
    bench.fail(std::string(where) + ": IND_STATUS " + std::to_string(seen.status) + ", expected " +
               std::to_string(status));
  }
  if (seen.data != expected) {
    bench.fail(std::string(where) + ": data " + word_text(seen.data) + ", expected " +
               word_text(expected));
  }
}

// One indirect read as a script step, checked against the store when it is
// issued. `pick` names the table and word then.
void expect_indirect(Bench& bench, std::shared_ptr<int> checks, int lane,
                     std::function<std::pair<int, int>()> pick, const std::string& what) {
  auto done = std::make_shared<bool>(false);
  bench.then_do([&bench, checks, done, lane, pick, what]() {
    auto [table, addr] = pick();
    Word expected = stored_word(bench, table, addr);
    indirect_read(bench, lane, table, addr,
                  [&bench, checks, done, lane, table, addr, expected, what](const Indirect& seen) {
                    check_indirect(bench, seen, lane, table, addr, expected, 1, what);
                    (*checks)++;
                    *done = true;
                  });
  });
  bench.then([done]() { return *done; });
}

// Table errors

uint64_t store_total(Bench& bench, Severity severity) {
  uint64_t total = 0;
  for (int lane = 0; lane < kLanes; lane++) total += bench.store().expected(lane, severity);
  return total;
}

uint64_t store_uncertain(Bench& bench) {
  uint64_t total = 0;
  for (int lane = 0; lane < kLanes; lane++) total += bench.store().uncertain(lane);
  return total;
}

uint64_t model_punts(Bench& bench) {
  return bench.model().punts(0) + bench.model().punts(1);
}

// Addresses in `vrf` whose longest match is a walk from one of `paths`
std::vector<std::pair<u128, bool>> addresses_to_paths(Bench& bench, int vrf,
                                                      const std::set<int>& paths) {
  std::vector<std::pair<u128, bool>> found;
  for (int v6 = 0; v6 < 2; v6++) {
    auto routes = bench.model().routes(vrf, v6 != 0);
    if (!routes) continue;
    int width = v6 ? 128 : 32;
    for (const auto& route : routes->routes()) {
      for (int sample = 0; sample < 4; sample++) {
        u128 span = route.len == 0 ? width_mask(v6 != 0)
                                   : ((static_cast<u128>(1) << (width - route.len)) - 1);
        u128 addr = route.addr | (random_bits(bench) & span);
        uint32_t result = 0;
        if (!routes->lookup(addr, result)) continue;
        if (result_kind(result) == kKindPath && paths.count(result_value(result))) {
          found.push_back({addr, v6 != 0});
        }
      }
    }
  }
  return found;
}

// Addresses whose walk reads column word `addr` of `column`
std::vector<std::pair<u128, bool>> addresses_through(Bench& bench, int vrf, bool v6, int column,
                                                     int addr) {
  std::vector<std::pair<u128, bool>> found;
  auto routes = bench.model().routes(vrf, v6);
  if (!routes) return found;
  int width = v6 ? 128 : 32;
  for (const auto& route : routes->routes()) {
    for (int sample = 0; sample < 8; sample++) {
      u128 span =
          route.len == 0 ? width_mask(v6) : ((static_cast<u128>(1) << (width - route.len)) - 1);
      u128 value = route.addr | (random_bits(bench) & span);
      for (const auto& node : bench.builder().walk(vrf, v6, value, bench.current_epoch())) {
        if (node.column == column && node.addr == addr) found.push_back({value, v6});
      }
    }
  }
  return found;
}

// A node of the VRF's tree in its shallowest or deepest column
std::pair<int, int> tree_node(Bench& bench, int vrf, bool v6, bool deepest) {
  auto image = bench.builder().image(vrf, v6, bench.current_epoch());
  if (!image || image->nodes.empty()) throw std::runtime_error("test: the tree has no column node");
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

void rewrite_site(Bench& bench, const Site& site, bool in_place) {
  Word value = bench.store().word(site.table, site.addr);
  if (site.table == kTabRoot4 || site.table == kTabRoot6 || site.table == kTabRpfRoot4 ||
      site.table == kTabRpfRoot6 ||
      (site.table >= kTabColumn1 && site.table < kTabColumn1 + kColumns)) {
    bench.rewrite(site.table, site.addr, value, in_place, 8);
  } else if (site.table == kTabAclRule) {
    bench.rewrite(site.table, site.addr, value, in_place, (kRuleBits + 63) / 64);
  } else {
    bench.word(site.table, site.addr, value, in_place);
  }
}

// A wait whose length is known only when the step starts
Bench::Step wait_for(Bench& bench, std::function<int()> cycles) {
  auto until = std::make_shared<uint64_t>(0);
  auto armed = std::make_shared<bool>(false);
  return [&bench, cycles, until, armed]() {
    if (!*armed) {
      *armed = true;
      *until = bench.now() + cycles();
    }
    return bench.now() >= *until;
  };
}

// Damage, keys, a rewrite, keys again, then the counters, the log and the
// interrupt bits against the reads the harness counted
void ecc_phase(Bench& bench, std::shared_ptr<EccPlan> plan, EccPhase::Repair repair,
               std::function<EccPhase()> make) {
  auto phase = std::make_shared<EccPhase>();
  bench.wait_drained();
  bench.then_do([&bench, plan, phase, make, repair]() {
    *phase = make();
    phase->repair = repair;
    plan->phases++;
    bench.log("ecc phase " + phase->name);
    bench.axi_write(kRegEccLog, 1u << 31);
    bench.axi_write(kRegIrqStatus, 0xC);
    bench.expect_register(kRegEccLog, 0, "ECC_LOG after its clear");
    bench.axi_read(kRegIrqStatus, [&bench](uint32_t status) {
      if (status & 0xC) bench.fail("IRQ_STATUS table error bits still set after the W1C write");
    });
    plan->punts = model_punts(bench);
    for (const auto& [site, mask] : phase->flips) {
      bench.store().flip(site, mask, bench.current_epoch());
    }
    for (const auto& [site, least] : phase->watched) bench.store().watch(site);
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0 && bench.axi_idle(); });
  bench.wait_cycles(4);

  // Probe before any key, so the probe's report is the first of the phase
  auto probed = std::make_shared<bool>(false);
  bench.then_do([&bench, phase, probed]() {
    if (!phase->probe) {
      *probed = true;
      return;
    }
    Site site = phase->flips.front().first;
    Site copy0 = site;
    copy0.copy = 0;
    Severity severity = bench.store().severity(copy0, bench.current_epoch());
    bench.store().count(site.lane, severity);
    Word expected = bench.store().word(site.table, site.addr);
    indirect_read(bench, site.lane, site.table, site.addr,
                  [&bench, site, severity, expected, probed](const Indirect& seen) {
                    uint32_t flags = seen.status & 6;
                    uint32_t want = severity == kUncorrectable ? 4u
                                    : severity == kCorrected   ? 2u
                                                               : 0u;
                    if (flags != want) {
                      bench.fail("indirect read of a damaged word: IND_STATUS " +
                                 std::to_string(seen.status) + ", expected error flags " +
                                 std::to_string(want));
                    }
                    if (severity != kUncorrectable) {
                      check_indirect(bench, seen, site.lane, site.table, site.addr, expected,
                                     1 | want, "damaged word");
                    }
                    *probed = true;
                  });
  });
  bench.then([probed]() { return *probed; });

  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.then(wait_for(bench, [phase]() { return phase->damaged_cycles; }));

  bench.then_do([&bench, plan, phase]() {
    if (phase->repair == EccPhase::kInPlace) {
      std::set<std::pair<int, int>> done;
      for (const auto& [site, mask] : phase->flips) {
        if (done.insert({site.table, site.addr}).second) rewrite_site(bench, site, true);
      }
      bench.commit();
    } else if (phase->repair == EccPhase::kRebuild) {
      Site site = phase->flips.front().first;
      auto image = bench.builder().image(plan->vrf, false, bench.current_epoch());
      bool v6 = !(image && image->nodes.count({site.table - kTabColumn1 + 1, site.addr}));
      bench.route_add(plan->vrf, v6, random_bits(bench) & width_mask(v6), v6 ? 48 : 24,
                      SmallFib::result(bench));
      bench.commit();
    }
  });
  if (repair == EccPhase::kShadow) {
    bench.wait_drained();
    bench.then_do([&bench, phase]() {
      std::set<std::pair<int, int>> done;
      for (const auto& [site, mask] : phase->flips) {
        if (done.insert({site.table, site.addr}).second) rewrite_site(bench, site, false);
      }
      bench.commit();
    });
    bench.wait_completions();
    bench.then_do([&bench]() { bench.set_keys(true); });
  }
  bench.then(wait_for(bench, [phase]() { return phase->repaired_cycles; }));
  bench.wait_drained();

  // Counters, log and interrupt bits, and each lane's own error counters
  auto seen = std::make_shared<std::array<uint32_t, 5>>();
  auto lane_seen = std::make_shared<std::array<std::array<uint64_t, 2>, kLanes>>();
  bench.then_do([&bench, lane_seen]() {
    bench.axi_write(kRegCtrl, 1);
    for (int lane = 0; lane < kLanes; lane++) {
      for (int kind = 0; kind < 2; kind++) {
        uint32_t addr = kRegLaneErrors + 0x80 * lane + 8 * kind;
        auto& value = (*lane_seen)[lane][kind];
        value = 0;
        bench.axi_read(addr, [&value](uint32_t low) { value |= low; });
        bench.axi_read(addr + 4, [&value](uint32_t high) {
          value |= static_cast<uint64_t>(high & 0xFFFF) << 32;
        });
      }
    }
  });
  bench.then_do([&bench, seen]() {
    bench.axi_read(kRegEccSbeCount, [seen](uint32_t value) { (*seen)[0] = value; });
    bench.axi_read(kRegEccDbeCount, [seen](uint32_t value) { (*seen)[1] = value; });
    bench.axi_read(kRegEccLog, [seen](uint32_t value) { (*seen)[2] = value; });
    bench.axi_read(kRegIrqStatus, [seen](uint32_t value) { (*seen)[3] = value; });
    if (bench.error_counts()) {
      bench.axi_read(kRegEccLost, [seen](uint32_t value) { (*seen)[4] = value; });
    }
  });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, plan, phase, seen, lane_seen]() {
    uint64_t sbe = store_total(bench, kCorrected);
    uint64_t dbe = store_total(bench, kUncorrectable);
    uint64_t uncertain = store_uncertain(bench) - plan->store_uncertain;
    uint64_t new_sbe = sbe - plan->store_sbe;
    uint64_t new_dbe = dbe - plan->store_dbe;
    uint64_t want_sbe = plan->sbe_base + new_sbe;
    uint64_t want_dbe = plan->dbe_base + new_dbe;
    uint64_t seen_sbe = (*seen)[0];
    uint64_t seen_dbe = (*seen)[1];
    uint32_t log = (*seen)[2];
    uint32_t irq = (*seen)[3];
    uint64_t lost = (*seen)[4];
    uint64_t punts = model_punts(bench) - plan->punts;
    char text[440];
    snprintf(text, sizeof text,
             "ecc phase %s: reports expected corrected %llu uncorrectable %llu uncertain %llu, "
             "counters seen %llu and %llu (base %llu and %llu), punts %llu, ECC_LOG %08x, "
             "ECC_LOST %llu, IRQ_STATUS %x",
             phase->name.c_str(), static_cast<unsigned long long>(new_sbe),
             static_cast<unsigned long long>(new_dbe), static_cast<unsigned long long>(uncertain),
             static_cast<unsigned long long>(seen_sbe), static_cast<unsigned long long>(seen_dbe),
             static_cast<unsigned long long>(plan->sbe_base),
             static_cast<unsigned long long>(plan->dbe_base),
             static_cast<unsigned long long>(punts), log, static_cast<unsigned long long>(lost),
             irq);
    bench.log(text);

    // Every read that finds an error is counted, however many share a cycle.
    // Before that change a lane reported one error a cycle, so with several
    // words of a lane damaged only bounds hold.
    std::array<int, kLanes> damaged{};
    std::set<Site> sites;
    for (const auto& [site, mask] : phase->flips) {
      Site word = site;
      word.copy = 0;
      if (sites.insert(word).second) damaged[site.lane]++;
    }
    bool merged = !bench.error_counts() && std::max(damaged[0], damaged[1]) > 1;
    bool counts_ok;
    if (!merged) {
      counts_ok = seen_sbe >= want_sbe && seen_dbe >= want_dbe &&
                  seen_sbe + seen_dbe <= want_sbe + want_dbe + uncertain;
    } else {
      // An uncorrectable error of the same cycle can hide every corrected one
      counts_ok = seen_sbe <= want_sbe + uncertain && seen_dbe <= want_dbe + uncertain &&
                  seen_sbe >= plan->sbe_base + (new_sbe > 0 && new_dbe == 0 ? 1 : 0) &&
                  seen_dbe >= plan->dbe_base + (new_dbe > 0 ? 1 : 0);
    }
    if (!counts_ok) {
      bench.fail("ECC_SBE_COUNT or ECC_DBE_COUNT does not match: " + std::string(text));
    }
    for (int lane = 0; lane < kLanes && !merged; lane++) {
      const auto& base = plan->lane_base[lane];
      const auto& stored = plan->lane_store[lane];
      uint64_t lane_sbe = (*lane_seen)[lane][0] - base[0];
      uint64_t lane_dbe = (*lane_seen)[lane][1] - base[1];
      uint64_t want_lane_sbe = bench.store().expected(lane, kCorrected) - stored[0];
      uint64_t want_lane_dbe = bench.store().expected(lane, kUncorrectable) - stored[1];
      uint64_t lane_uncertain = bench.store().uncertain(lane) - stored[2];
      if (lane_sbe < want_lane_sbe || lane_dbe < want_lane_dbe ||
          lane_sbe + lane_dbe > want_lane_sbe + want_lane_dbe + lane_uncertain) {
        bench.fail("lane " + std::to_string(lane) + " error counters " +
                   std::to_string(lane_sbe) + " and " + std::to_string(lane_dbe) +
                   ", expected " + std::to_string(want_lane_sbe) + " and " +
                   std::to_string(want_lane_dbe) + " with " + std::to_string(lane_uncertain) +
                   " uncertain");
      }
    }

    // The log keeps the first uncorrectable error and ECC_LOST counts the rest
    uint64_t lost_low = new_dbe > 0 ? std::min<uint64_t>(new_dbe - 1, 0xFFFF) : 0;
    uint64_t lost_high = std::min<uint64_t>(new_dbe + uncertain, 0xFFFF);
    if (new_dbe + uncertain > 0) lost_high = std::min<uint64_t>(lost_high, new_dbe + uncertain - 1);
    if (!bench.error_counts()) {
      bench.log("ECC_LOST not in the registers, not checked");
    } else if (lost < lost_low || lost > lost_high) {
      bench.fail("ECC_LOST does not match: " + std::string(text));
    }

    // Log: the first uncorrectable report, which names one of the damaged words
    bool any_dbe = new_dbe > 0;
    bool maybe_dbe = any_dbe || uncertain > 0;
    bool log_valid = (log >> 31) & 1;
    if (any_dbe && !log_valid) bench.fail("ECC_LOG not valid after uncorrectable errors");
    if (!maybe_dbe && log != 0) bench.fail("ECC_LOG set with no uncorrectable error");
    if (log_valid) {
      int lane = (log >> 30) & 1;
      int table = (log >> 25) & 0x1F;
      int addr = log & 0xFFFFF;
      bool named = false;
      for (const auto& [site, mask] : phase->flips) {
        if (site.lane == lane && site.table == table && site.addr == addr) named = true;
      }
      if (!named || ((log >> 20) & 0x1F) != 0) {
        bench.fail("ECC_LOG " + std::to_string(log) + " names no uncorrectably damaged word");
      }
      const Site& first = phase->flips.front().first;
      if (phase->log_first &&
          (lane != first.lane || table != first.table || addr != first.addr)) {
        bench.fail("ECC_LOG " + std::to_string(log) + " does not name lane " +
                   std::to_string(first.lane) + " table " + std::to_string(first.table) +
                   " word " + std::to_string(first.addr) + ", the first error of its cycle");
      }
    }

    // A report that is uncertain may or may not have set its bit
    bool irq_dbe = (irq >> 2) & 1;
    bool irq_sbe = (irq >> 3) & 1;
    bool dbe_ok = any_dbe ? irq_dbe : (uncertain > 0 || !irq_dbe);
    bool sbe_ok = new_sbe > 0 ? irq_sbe || (merged && new_dbe > 0) : (uncertain > 0 || !irq_sbe);
    if (!dbe_ok || !sbe_ok) {
      bench.fail("IRQ_STATUS table error bits " + std::to_string((irq >> 2) & 3) +
                 " do not match the reports: " + std::string(text));
    }

    // The phase must have exercised what it claims
    if (punts < phase->min_punts) {
      bench.fail("ecc phase " + phase->name + ": only " + std::to_string(punts) +
                 " punts, at least " + std::to_string(phase->min_punts) + " needed");
    }
    if (new_sbe < phase->min_corrected) {
      bench.fail("ecc phase " + phase->name + ": only " + std::to_string(new_sbe) +
                 " corrected reads, at least " + std::to_string(phase->min_corrected) + " needed");
    }
    uint64_t healed = 0;
    for (const auto& [site, mask] : phase->flips) healed += bench.store().healed_reads(site);
    if (phase->repair != EccPhase::kRebuild && healed < phase->min_healed) {
      bench.fail("ecc phase " + phase->name + ": only " + std::to_string(healed) +
                 " reads of the rewritten word");
    }
    for (const auto& [site, least] : phase->watched) {
      uint64_t reads = bench.store().watched_reads(site);
      if (reads < least) {
        bench.fail("ecc phase " + phase->name + ": only " + std::to_string(reads) +
                   " reads of the undamaged copy " + std::to_string(site.copy) + " of word " +
                   std::to_string(site.addr) + ", at least " + std::to_string(least) + " needed");
      }
    }

    plan->sbe_base = seen_sbe;
    plan->dbe_base = seen_dbe;
    plan->store_sbe = sbe;
    plan->store_dbe = dbe;
    plan->store_uncertain = store_uncertain(bench);
    for (int lane = 0; lane < kLanes; lane++) {
      plan->lane_base[lane] = (*lane_seen)[lane];
      plan->lane_store[lane] = {bench.store().expected(lane, kCorrected),
                                bench.store().expected(lane, kUncorrectable),
                                bench.store().uncertain(lane)};
    }
    plan->focus.clear();
  });
}

namespace {

// The design's answers never feed the expected punts. The store holds each
// damaged word and the epochs it is damaged for, the model lists the FIB words
// a key's walk uses, and the builder's node images give the column words it
// visits. A key is a punt when its binding, either root, or one of those words
// is uncorrectable at its epoch.
void ecc_open(Bench& bench, std::shared_ptr<EccPlan> plan, int scrub_interval) {
  bench.set_rate(0.7, 16);
  bench.set_key_source([&bench, plan](int lane, Key& key) {
    (void)lane;
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.port = static_cast<int>(bench.random(kPorts));
    if (!plan->focus.empty() && bench.chance(0.5)) {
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

  open_test(bench, [&bench, plan]() {
    SmallFib::write(bench);
    write_profile(bench, 0, {true, false, 16, {kSrcLpm, 0, 0}}, false);
    write_profile(bench, 1, {true, true, 8, {kSrcLpm, kSrcAcl, 0}}, false);
    write_profile(bench, 2, {false, false, 16, {kSrcLpm, 0, 0}}, false);
    write_profile(bench, 3, {true, false, 16, {kSrcExact, 0, 0}}, false);
    // Round robin over 16 queues shows whether a punt advanced the count
    bench.word(kTabResultCfg, 0, result_cfg_word(1, 0, 4, 0), false);
    std::vector<int> vrfs = plan->others;
    vrfs.push_back(plan->vrf);
    for (int vrf : vrfs) {
      bench.route_add(vrf, false, 0, 0, make_result(kKindPath, 1));
      bench.route_add(vrf, true, 0, 0, make_result(kKindPath, 2));
      for (int i = 0; i < 48; i++) {
        bench.route_add(vrf, false, random_bits(bench) & width_mask(false),
                        8 + static_cast<int>(bench.random(25)), SmallFib::result(bench));
      }
      for (int i = 0; i < 16; i++) {
        bench.route_add(vrf, true, random_bits(bench), 16 + static_cast<int>(bench.random(100)),
                        SmallFib::result(bench));
      }
    }
  });

  bench.then_do([&bench, scrub_interval]() {
    bench.axi_write(kRegScrubInterval, scrub_interval);
    bench.expect_register(kRegScrubInterval, scrub_interval, "SCRUB_INTERVAL");
  });
  bench.wait_cycles(400);
}

void test_ecc(Bench& bench) {
  auto plan = std::make_shared<EccPlan>();
  bench.set_min_results(15000);
  bench.set_max_cycles(1200000);
  ecc_open(bench, plan, 16);

  const int vrf = plan->vrf;
  ecc_phase(bench, plan, EccPhase::kInPlace, [vrf]() {
    EccPhase phase;
    phase.name = "VRF binding, uncorrectable, lane 0";
    phase.flips = {{{0, kTabVrfBind, vrf, 0}, bits_mask({0, 3})}};
    phase.min_punts = 100;
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [vrf]() {
    EccPhase phase;
    phase.name = "IPv4 root, uncorrectable in segment 1, lane 1, probed";
    phase.flips = {{{1, kTabRoot4, vrf, 0}, bits_mask({70, 100})}};
    phase.probe = true;
    phase.min_punts = 100;
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [vrf]() {
    EccPhase phase;
    phase.name = "IPv6 root, one bit in each of two segments, both lanes, probed";
    phase.flips = {{{0, kTabRoot6, vrf, 0}, bits_mask({5, 200})},
                   {{1, kTabRoot6, vrf, 0}, bits_mask({5, 200})}};
    phase.probe = true;
    phase.min_corrected = 200;
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kRebuild, [&bench, plan]() {
    EccPhase phase;
    auto [column, addr] = tree_node(bench, plan->vrf, false, true);
    phase.name = "IPv4 leaf in column " + std::to_string(column) +
                 ", uncorrectable, lane 0, rebuilt";
    phase.flips = {{{0, kTabColumn1 + column - 1, addr, 0}, bits_mask({300, 301})}};
    phase.min_punts = 20;
    plan->focus = addresses_through(bench, plan->vrf, false, column, addr);
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kShadow, [&bench, plan]() {
    EccPhase phase;
    auto [column, addr] = tree_node(bench, plan->vrf, false, false);
    phase.name = "IPv4 node in column " + std::to_string(column) +
                 ", corrected boundary bit, lane 1, rewritten in shadow";
    phase.flips = {{{1, kTabColumn1 + column - 1, addr, 0}, bits_mask({40})}};
    phase.min_corrected = 20;
    plan->focus = addresses_through(bench, plan->vrf, false, column, addr);
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    auto [column, addr] = tree_node(bench, plan->vrf, true, true);
    phase.name = "IPv6 node in column " + std::to_string(column) + ", uncorrectable, lane 1";
    phase.flips = {{{1, kTabColumn1 + column - 1, addr, 0}, bits_mask({130, 170})}};
    phase.min_punts = 20;
    plan->focus = addresses_through(bench, plan->vrf, true, column, addr);
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    phase.name = "path-list entry 5, uncorrectable, lane 1, probed";
    phase.flips = {{{1, kTabPath, 5, 0}, bits_mask({2, 9})}};
    phase.probe = true;
    phase.min_punts = 20;
    plan->focus = addresses_to_paths(bench, plan->vrf, {5});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kShadow, [&bench, plan]() {
    EccPhase phase;
    phase.name = "ECMP group 2, uncorrectable, lane 0, rewritten in shadow";
    phase.flips = {{{0, kTabGroup, 2, 0}, bits_mask({0, 17})}};
    phase.min_punts = 20;
    plan->focus = addresses_to_paths(bench, plan->vrf, {2, 6});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    int row = 4 + static_cast<int>(bench.random(4));
    phase.name = "member row " + std::to_string(row) + " in both copies, uncorrectable, lane 1";
    for (int copy = 0; copy < kMemberCopies; copy++) {
      phase.flips.push_back({{1, kTabMember, row, copy}, bits_mask({3, 59})});
    }
    phase.min_punts = 10;
    plan->focus = addresses_to_paths(bench, plan->vrf, {1, 5});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    int pair = static_cast<int>(bench.random(4));
    phase.name = "pair " + std::to_string(pair) + " in every copy, uncorrectable, lane 0";
    for (int copy = 0; copy < kPairCopies; copy++) {
      phase.flips.push_back({{0, kTabPair, pair, copy}, bits_mask({12, 20})});
    }
    phase.min_punts = 10;
    plan->focus = addresses_to_paths(bench, plan->vrf, {0, 4});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    int pair = 12 + static_cast<int>(bench.random(4));
    phase.name = "pair " + std::to_string(pair) +
                 " in every copy of four-slot rows, uncorrectable, lane 1";
    for (int copy = 0; copy < kPairCopies; copy++) {
      phase.flips.push_back({{1, kTabPair, pair, copy}, bits_mask({0, 27})});
    }
    phase.min_punts = 10;
    plan->focus = addresses_to_paths(bench, plan->vrf, {3, 7});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    int adjacency = 8 + static_cast<int>(bench.random(4));
    phase.name = "adjacency " + std::to_string(adjacency) + ", uncorrectable, lane 1";
    phase.flips = {{{1, kTabAdj, adjacency, 0}, bits_mask({0, 63})}};
    phase.min_punts = 10;
    plan->focus = addresses_to_paths(bench, plan->vrf, {2, 6});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    phase.name = "corrected errors on many tables, both lanes";
    auto [column, addr] = tree_node(bench, plan->vrf, false, true);
    for (int lane = 0; lane < kLanes; lane++) {
      phase.flips.push_back({{lane, kTabVrfBind, plan->others[0], 0}, bits_mask({1})});
      phase.flips.push_back({{lane, kTabRoot4, plan->vrf, 0}, bits_mask({400})});
      phase.flips.push_back({{lane, kTabColumn1 + column - 1, addr, 0}, bits_mask({270})});
      phase.flips.push_back({{lane, kTabPath, 1, 0}, bits_mask({14})});
      phase.flips.push_back({{lane, kTabGroup, 1, 0}, bits_mask({5})});
      phase.flips.push_back({{lane, kTabAdj, 3, 0}, bits_mask({33})});
    }
    phase.min_corrected = 200;
    return phase;
  });

  // An indirect read of a pair reports its corrected error in one lane only
  auto checks = std::make_shared<int>(0);
  bench.wait_drained();
  auto pair = std::make_shared<int>(0);
  bench.then_do([&bench, pair]() {
    *pair = 12 + static_cast<int>(bench.random(4));
    uint64_t epoch = bench.current_epoch();
    bench.store().flip({0, kTabPair, *pair, 0}, bits_mask({24}), epoch);
    bench.store().count(0, kCorrected);
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0; });
  bench.wait_cycles(4);
  for (int lane = 0; lane < kLanes; lane++) {
    auto done = std::make_shared<bool>(false);
    bench.then_do([&bench, pair, lane, done, checks]() {
      Word expected = bench.store().word(kTabPair, *pair);
      indirect_read(bench, lane, kTabPair, *pair,
                    [&bench, pair, lane, done, expected, checks](const Indirect& seen) {
                      check_indirect(bench, seen, lane, kTabPair, *pair, expected,
                                     lane == 0 ? 3 : 1, "pair copy 0");
                      (*checks)++;
                      *done = true;
                    });
    });
    bench.then([done]() { return *done; });
  }
  bench.then_do([&bench, pair]() {
    bench.word(kTabPair, *pair, bench.store().word(kTabPair, *pair), false);
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plan]() {
    uint64_t sbe = plan->sbe_base + store_total(bench, kCorrected) - plan->store_sbe;
    uint64_t dbe = plan->dbe_base + store_total(bench, kUncorrectable) - plan->store_dbe;
    bench.expect_register(kRegEccSbeCount, static_cast<uint32_t>(sbe), "ECC_SBE_COUNT");
    bench.expect_register(kRegEccDbeCount, static_cast<uint32_t>(dbe), "ECC_DBE_COUNT");
  });
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(800);
  bench.then_do([&bench, plan, checks]() {
    if (plan->phases != 13) {
      bench.fail("only " + std::to_string(plan->phases) + " of 13 phases ran");
    }
    if (*checks != 2) bench.fail("pair copy reads: " + std::to_string(*checks) + " of 2");
  });
  close_test(bench);
}

// Several damaged words read in one cycle: each read is counted, ECC_LOG
// keeps the first uncorrectable one and ECC_LOST counts the others
void test_ecc_multi(Bench& bench) {
  auto plan = std::make_shared<EccPlan>();
  bench.set_min_results(6000);
  bench.set_max_cycles(600000);
  ecc_open(bench, plan, 0);

  const int vrf = plan->vrf;
  ecc_phase(bench, plan, EccPhase::kInPlace, [vrf]() {
    EccPhase phase;
    phase.name = "VRF binding and both roots of one VRF, uncorrectable, lane 0";
    phase.flips = {{{0, kTabVrfBind, vrf, 0}, bits_mask({1, 2})},
                   {{0, kTabRoot4, vrf, 0}, bits_mask({70, 100})},
                   {{0, kTabRoot6, vrf, 0}, bits_mask({5, 6})}};
    phase.log_first = true;
    phase.min_punts = 100;
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kShadow, [vrf]() {
    EccPhase phase;
    phase.name = "IPv6 root uncorrectable and IPv4 root corrected, lane 1";
    phase.flips = {{{1, kTabRoot6, vrf, 0}, bits_mask({300, 310})},
                   {{1, kTabRoot4, vrf, 0}, bits_mask({9})}};
    phase.log_first = true;
    phase.min_punts = 100;
    phase.min_corrected = 100;
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [&bench, plan]() {
    EccPhase phase;
    phase.name = "both member rows of every walk through group 1, corrected, lane 0";
    for (int row = 4; row < 8; row++) {
      for (int copy = 0; copy < kMemberCopies; copy++) {
        phase.flips.push_back({{0, kTabMember, row, copy}, bits_mask({20 + row})});
      }
    }
    phase.min_corrected = 40;
    plan->focus = addresses_to_paths(bench, plan->vrf, {1, 5});
    return phase;
  });
  ecc_phase(bench, plan, EccPhase::kInPlace, [vrf]() {
    EccPhase phase;
    phase.name = "IPv6 root in lane 0 and VRF binding in lane 1, uncorrectable";
    phase.flips = {{{0, kTabRoot6, vrf, 0}, bits_mask({130, 131})},
                   {{1, kTabVrfBind, vrf, 0}, bits_mask({0, 4})}};
    phase.min_punts = 100;
    return phase;
  });

  bench.then_do([&bench, plan]() {
    if (plan->phases != 4) bench.fail("only " + std::to_string(plan->phases) + " of 4 phases ran");
  });
  close_test(bench);
}

// Indirect reads of every table in both lanes, under traffic

Word random_word(Bench& bench, int bits) {
  Word word;
  for (auto& part : word.part) part = bench.next();
  for (int bit = bits; bit < 512; bit++) word.set(bit, 1, 0);
  return word;
}

void test_indirect(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto vrfs = std::make_shared<std::vector<int>>(pick_vrfs(bench, 4));
  auto checks = std::make_shared<int>(0);
  auto planned = std::make_shared<int>(0);
  bench.set_min_results(4000);
  bench.set_rate(0.5, 16);

  // Keys stay in the active VRFs, so the words of the others are free to write
  bench.set_key_source([&bench, vrfs](int lane, Key& key) {
    (void)lane;
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.vrf = (*vrfs)[bench.random(vrfs->size())];
    key.port = static_cast<int>(bench.random(kPorts));
    key.profile = static_cast<int>(bench.random(kProfiles));
    bench.aim(key);
    return true;
  });

  open_test(bench, [&bench, universe, vrfs]() {
    universe->setup();
    for (int profile = 0; profile < kProfiles; profile++) {
      write_profile(bench, profile, random_profile(bench, 50), false);
    }
    for (int port = 0; port < kPorts; port++) {
      if (bench.chance(0.2))
        bench.word(kTabPortBind, port,
                   binding_word(true, static_cast<int>(bench.random(kProfiles))), false);
    }
    for (int vrf : *vrfs) {
      if (bench.chance(0.3))
        bench.word(kTabVrfBind, vrf, binding_word(true, static_cast<int>(bench.random(kProfiles))),
                   false);
    }
    write_result_cfg(bench, *universe, false);
    bench.word(kTabFrr, 0, word_of(bench.random(3)), false);

    // Two banks leave the LPM before any tree is built, one to the ACL and one to RPF
    bench.builder().set_carved(1, 3, true);
    bench.word(kTabCarve, 0, word_of(bench.builder().carve_word(1)), false);
    bench.builder().set_owner(6, 1, kOwnerRpf);
    bench.word(kTabCarve, 5, word_of(bench.builder().carve_word(6)), false);

    for (int vrf : *vrfs) {
      for (int k = 0; k < 24; k++) universe->add_random_route(vrf, bench.chance(0.5));
    }
  });
  bench.wait_cycles(300);

  using Place = std::pair<int, int>;
  auto any_node = [&bench, vrfs]() -> Place {
    int vrf = (*vrfs)[bench.random(vrfs->size())];
    bool v6 = bench.chance(0.5);
    auto image = bench.builder().image(vrf, v6, bench.current_epoch());
    if (!image || image->nodes.empty()) return {kTabColumn1 + 7, 0};
    auto it = image->nodes.begin();
    std::advance(it, bench.random(image->nodes.size()));
    return {kTabColumn1 + it->first.first - 1, it->first.second};
  };
  auto below = [&bench](int table, int limit) {
    return [&bench, table, limit]() -> Place {
      return {table, static_cast<int>(bench.random(limit))};
    };
  };
  auto active = [&bench, vrfs](int table) {
    return [&bench, vrfs, table]() -> Place {
      return {table, (*vrfs)[bench.random(vrfs->size())]};
    };
  };
  auto fixed = [](int table, int addr) {
    return [table, addr]() -> Place { return {table, addr}; };
  };
  const Geometry& geometry = bench.geometry();

  // Words written before the traffic, and the register-backed tables
  for (int lane = 0; lane < kLanes; lane++) {
    std::vector<std::pair<std::string, std::function<Place()>>> reads = {
        {"VRF binding", active(kTabVrfBind)},
        {"port binding", below(kTabPortBind, kPorts)},
        {"profile",
         [&bench]() -> Place {
           return {kTabProfile, static_cast<int>(4 * bench.random(kProfiles) + bench.random(3))};
         }},
        {"profile word 3",
         [&bench]() -> Place {
           return {kTabProfile, static_cast<int>(4 * bench.random(kProfiles) + 3)};
         }},
        {"IPv4 root", active(kTabRoot4)},
        {"IPv6 root", active(kTabRoot6)},
        {"tree node", any_node},
        {"tree node", any_node},
        {"column word never written", below(kTabColumn1 + 1, geometry.depth(kTabColumn1 + 1))},
        {"carve map", fixed(kTabCarve, lane == 0 ? 0 : 5)},
        {"result configuration", fixed(kTabResultCfg, 0)},
        {"fast-reroute configuration", fixed(kTabFrr, 0)},
        {"path list", below(kTabPath, universe->paths)},
        {"ECMP group", below(kTabGroup, universe->groups)},
        {"member row", below(kTabMember, geometry.depth(kTabMember))},
        {"protected pair", below(kTabPair, geometry.depth(kTabPair))},
        {"adjacency", below(kTabAdj, geometry.depth(kTabAdj))}};
    for (const auto& [what, pick] : reads) {
      expect_indirect(bench, checks, lane, pick, what);
      (*planned)++;
    }
  }

  // A read right after a shadow write must see it, in both lanes. Each word
  // lies outside what keys can reach.
  auto unused_path = [&bench, universe](int count) {
    int free = bench.geometry().depth(kTabPath) - universe->paths - count;
    return universe->paths + static_cast<int>(bench.random(free));
  };
  auto unused_vrf = [&bench, vrfs]() {
    int vrf;
    do {
      vrf = static_cast<int>(bench.random(kVrfs));
    } while (std::find(vrfs->begin(), vrfs->end(), vrf) != vrfs->end());
    return vrf;
  };
  int mark = 100;
  for (int lane = 0; lane < kLanes; lane++) {
    std::vector<std::string> kinds = {"path list", "member rows", "column word",
                                      "IPv4 root", "VRF binding", "path list fill"};
    for (const auto& kind : kinds) {
      auto target = std::make_shared<Place>();
      mark++;
      bench.then_do([&bench, universe, target, kind, mark, unused_path, unused_vrf]() {
        if (kind == "path list") {
          int addr = unused_path(1);
          int group = static_cast<int>(bench.random(1 << 14));
          bench.word(kTabPath, addr, path_word(bench.chance(0.5), group), false);
          *target = {kTabPath, addr};
        } else if (kind == "member rows") {
          int base = universe->allocate_rows(2);
          if (base < 0) throw std::runtime_error("test: member rows ran out");
          std::vector<Word> rows;
          for (int row = 0; row < 4; row++) rows.push_back(random_word(bench, 60));
          bench.burst(kTabMember, base, rows);
          *target = {kTabMember, base + 3};
        } else if (kind == "column word") {
          Block block;
          int bank = static_cast<int>(bench.random(kBanks));
          if (!bench.builder().reserve_run(5, bank, 4, block)) {
            throw std::runtime_error("test: no free run in column 5");
          }
          int addr = block.addr + static_cast<int>(bench.random(4));
          bench.rewrite(kTabColumn1 + 4, addr, random_word(bench, 512), false, 8);
          bench.builder().release_later(bench.open_epoch(), block);
          *target = {kTabColumn1 + 4, addr};
        } else if (kind == "IPv4 root") {
          int vrf = unused_vrf();
          bench.rewrite(kTabRoot4, vrf, random_word(bench, 512), false, 8);
          *target = {kTabRoot4, vrf};
        } else if (kind == "VRF binding") {
          int vrf = unused_vrf();
          int profile = static_cast<int>(bench.random(kProfiles));
          bench.word(kTabVrfBind, vrf, binding_word(true, profile), false);
          *target = {kTabVrfBind, vrf};
        } else {
          int count = 64;
          int addr = unused_path(count);
          Word value = path_word(true, static_cast<int>(bench.random(1 << 14)));
          for (int i = 0; i < count; i++) {
            bench.model().set_word(bench.open_epoch(), kTabPath, addr + i, value);
          }
          std::vector<Beat> fill;
          msg_fill(fill, kTabPath, addr, count, value, 1);
          bench.queue_beats(fill);
          *target = {kTabPath, addr + count - 1};
        }
        bench.mark_last(mark);
      });
      bench.then([&bench, mark]() { return bench.mark_cycle(mark) != 0; });
      expect_indirect(
          bench, checks, lane, [target]() { return *target; }, "right after a " + kind + " write");
      (*planned)++;
    }
  }
  bench.then_do([&bench]() { bench.commit(); });
  bench.wait_completions();

  // In-place writes, read once the commit's record is back
  auto in_place = std::make_shared<std::vector<std::pair<int, int>>>();
  bench.then_do([&bench, universe, in_place]() {
    int profile = static_cast<int>(bench.random(kProfiles));
    int part = static_cast<int>(bench.random(3));
    auto words = profile_words(bench, random_profile(bench, 50));
    bench.word(kTabProfile, profile * 4 + part, words[part], true);
    write_result_cfg(bench, *universe, true);
    int port = static_cast<int>(bench.random(kPorts));
    int profile_bound = static_cast<int>(bench.random(kProfiles));
    bench.word(kTabPortBind, port, binding_word(bench.chance(0.5), profile_bound), true);
    bench.builder().set_owner(1, 2, kOwnerNone);
    bench.word(kTabCarve, 0, word_of(bench.builder().carve_word(1)), true);
    bench.word(kTabFrr, 0, word_of(bench.random(3)), true);
    int adjacency = static_cast<int>(bench.random(universe->adjacencies));
    bench.word(kTabAdj, adjacency, word_of(bench.next()), true);
    int pair = static_cast<int>(bench.random(universe->pairs));
    bench.word(kTabPair, pair, universe->random_pair(), true);
    *in_place = {{kTabProfile, profile * 4 + part}, {kTabResultCfg, 0}, {kTabPortBind, port},
                 {kTabCarve, 0}, {kTabFrr, 0}, {kTabAdj, adjacency}, {kTabPair, pair}};
    bench.commit();
  });
  bench.wait_completions();
  for (int lane = 0; lane < kLanes; lane++) {
    for (int i = 0; i < 7; i++) {
      expect_indirect(bench, checks, lane, [in_place, i]() { return (*in_place)[i]; },
                      "after an in-place write");
      (*planned)++;
    }
  }

  // A request written while one is busy is ignored. The first request reads
  // the last word of a long fill, so it waits behind the fill.
  for (int lane = 0; lane < kLanes; lane++) {
    auto block = std::make_shared<Block>();
    auto value = std::make_shared<Word>();
    auto busy = std::make_shared<int>(-1);
    auto done = std::make_shared<bool>(false);
    int fill_mark = 200 + lane;
    int words = bench.geometry().column_rows(8) / 2;
    bench.then_do([&bench, block, value, fill_mark, words]() {
      int bank = static_cast<int>(bench.random(kBanks));
      if (!bench.builder().reserve_run(8, bank, words, *block)) {
        throw std::runtime_error("test: no free run in column 8");
      }
      *value = random_word(bench, 512);
      std::vector<Beat> fill;
      msg_fill(fill, kTabColumn1 + 7, block->addr, words, *value, 8);
      bench.queue_beats(fill);
      bench.mark_last(fill_mark);
      bench.builder().release_later(bench.open_epoch(), *block);
    });
    bench.then([&bench, fill_mark]() { return bench.mark_cycle(fill_mark) != 0; });
    bench.then_do([&bench, lane, block, value, busy, done, checks, words]() {
      int addr = block->addr + words - 1;
      bench.axi_write(kRegIndCtrl, indirect_request(lane, kTabColumn1 + 7, addr));
      bench.axi_read(kRegIndCtrl, [busy](uint32_t ctrl) { *busy = static_cast<int>(ctrl >> 31); });
      bench.axi_write(kRegIndCtrl, indirect_request(1 - lane, kTabAdj, 0));
      indirect_collect(bench,
                       [&bench, lane, addr, value, busy, done, checks](const Indirect& seen) {
                         if (*busy != 1) {
                           bench.fail("IND_CTRL not busy while the read waits behind a fill, so "
                                      "the ignored second request could not be tested");
                         }
                         check_indirect(bench, seen, lane, kTabColumn1 + 7, addr, *value, 1,
                                        "behind a fill, with a second request while busy");
                         (*checks)++;
                         *done = true;
                       },
                       4000);
    });
    bench.then([done]() { return *done; });
    bench.wait_cycles(100);
    bench.then_do([&bench, lane, block, words]() {
      uint32_t request = indirect_request(lane, kTabColumn1 + 7, block->addr + words - 1);
      bench.expect_register(kRegIndCtrl, request & 0x7FFFFFFF, "IND_CTRL after an ignored request");
      bench.commit();
    });
    bench.wait_completions();
    (*planned)++;
  }

  bench.wait_cycles(300);
  close_indirect(bench, checks, planned);
}

// Commits of one adjacency write, each followed at once by a shadow write to
// an adjacency no pair names and an indirect read of the committed entry

void test_behind_wave(Bench& bench) {
  auto spare = std::make_shared<std::vector<int>>();
  auto checks = std::make_shared<int>(0);
  auto racing = std::make_shared<int>(0);
  auto latest = std::make_shared<uint64_t>(0);
  const int rounds = 40;
  FocusRun run = open_focus(bench, 3000, 0.2, 4, 3, 16,
                            [&bench](Universe& tables) { path_to_group(bench, tables, 3, 1, 2); });
  auto universe = run.universe;

  // Adjacencies above 15 that no pair names as primary or backup
  bench.then_do([&bench, universe, spare]() {
    std::set<int> named;
    for (int pair = 0; pair < universe->pairs; pair++) {
      Word word = bench.store().word(kTabPair, pair);
      named.insert(pair_primary(word.get(0, 28)));
      named.insert(pair_backup(word.get(0, 28)));
    }
    for (int entry = 16; entry < universe->adjacencies; entry++) {
      if (!named.count(entry)) spare->push_back(entry);
    }
    if (spare->empty()) throw std::runtime_error("test: every adjacency is named by a pair");
  });

  for (int round = 0; round < rounds; round++) {
    int first = round & 1;
    int commit_mark = 1000 + 2 * round;
    int shadow_mark = commit_mark + 1;
    auto entry = std::make_shared<int>(0);
    auto value = std::make_shared<Word>();
    bench.wait_cycles(60 + static_cast<int>(bench.random(300)));
    bench.then_do([&bench, spare, entry, value, commit_mark, shadow_mark]() {
      *entry = static_cast<int>(bench.random(16));
      do {
        *value = word_of(bench.next());
      } while (*value == bench.store().word(kTabAdj, *entry));
      bench.word(kTabAdj, *entry, *value, true);
      bench.commit();
      bench.mark_last(commit_mark);
      int shadow = (*spare)[bench.random(spare->size())];
      bench.word(kTabAdj, shadow, word_of(bench.next()), false);
      bench.mark_last(shadow_mark);
    });
    bench.then([&bench, shadow_mark]() { return bench.mark_cycle(shadow_mark) != 0; });

    for (int turn = 0; turn < kLanes; turn++) {
      int lane = turn == 0 ? first : 1 - first;
      auto done = std::make_shared<bool>(false);
      bench.then_do([&bench, checks, racing, latest, entry, value, done, lane, turn,
                     commit_mark]() {
        bench.axi_write(kRegIndCtrl, indirect_request(lane, kTabAdj, *entry),
                        [&bench, racing, latest, turn, commit_mark](uint32_t) {
                          if (turn != 0) return;
                          // A request written within 40 cycles of the commit's
                          // last beat is queued before the wave's adjacency
                          // write, which lands at stage 48 or later.
                          uint64_t delay = bench.now() - bench.mark_cycle(commit_mark);
                          *latest = std::max(*latest, delay);
                          if (delay <= 40) (*racing)++;
                        });
        indirect_collect(
            bench,
            [&bench, checks, entry, value, done, lane, turn](const Indirect& seen) {
              check_indirect(bench, seen, lane, kTabAdj, *entry, *value, 1,
                             turn == 0 ? "right behind the wave" : "after the wave");
              (*checks)++;
              *done = true;
            },
            4000);
      });
      bench.then([done]() { return *done; });
    }
  }

  bench.wait_cycles(400);
  bench.then_do([&bench, checks, racing, latest, rounds]() {
    bench.log("indirect reads checked " + std::to_string(*checks) + ", " +
              std::to_string(*racing) + " written while the wave was in flight, at most " +
              std::to_string(*latest) + " cycles after the commit");
    if (*checks != kLanes * rounds) {
      bench.fail("indirect reads checked " + std::to_string(*checks) + " of " +
                 std::to_string(kLanes * rounds));
    }
    if (*racing < rounds * 3 / 4) {
      bench.fail("only " + std::to_string(*racing) + " of " + std::to_string(rounds) +
                 " reads were written while the wave was in flight");
    }
  });
  close_test(bench);
}

// Liveness events on every cycle, many of them on the bits the pairs name

void test_live(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto vrfs = std::make_shared<std::vector<int>>(pick_vrfs(bench, 12));
  bench.set_active_vrfs(*vrfs);
  bench.set_min_results(8000);
  bench.set_rate(0.8, 32);
  bench.set_backpressure(0.9, 8);
  bench.set_live_rate(1.0);
  open_test(bench, [&bench, universe, vrfs]() {
    universe->setup();
    for (int profile = 0; profile < kProfiles; profile++) {
      write_profile(bench, profile, random_profile(bench, 50), false);
    }
    write_result_cfg(bench, *universe, false);
    bench.word(kTabFrr, 0, word_of(1), false);
    for (int vrf : *vrfs) {
      for (int k = 0; k < 20; k++) universe->add_random_route(vrf, bench.chance(0.5));
    }
  });
  bench.then_do([&bench, universe]() {
    std::vector<int> bits;
    for (int pair = 0; pair < universe->pairs; pair++) {
      bits.push_back(primary_link(pair));
      bits.push_back(backup_link(pair));
    }
    bench.set_live_targets(bits);
  });

  // Every both-down policy, and table changes, while the events go on
  for (int round = 0; round < 12; round++) {
    bench.wait_cycles(500 + static_cast<int>(bench.random(400)));
    bench.then_do([&bench, universe, vrfs, round]() {
      if (round % 3 == 0) bench.word(kTabFrr, 0, word_of(round / 3 % 3), true);
      random_round(bench, *universe, *vrfs);
    });
  }
  bench.wait_cycles(500);
  bench.then_do([&bench]() {
    uint64_t cycles = bench.now() - bench.init_cycle();
    bench.log("liveness events accepted " + std::to_string(bench.live_accepted()) + " in " +
              std::to_string(cycles) + " cycles since init done");
    if (bench.live_accepted() + 2 < cycles) {
      bench.fail("liveness port took " + std::to_string(bench.live_accepted()) + " events in " +
                 std::to_string(cycles) + " cycles, not one per cycle");
    }
  });
  close_test(bench);
}

// Carve map: a bank without nodes, then a bank with nodes of one tree

void test_carve(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto vrfs = std::make_shared<std::vector<int>>(std::vector<int>{11, 2000});
  auto target = std::make_shared<std::pair<int, int>>(0, 0);
  auto before = std::make_shared<uint64_t>(0);
  auto spare = std::make_shared<int>(static_cast<int>(bench.random(kBanks)));
  bench.set_min_results(6000);
  bench.set_rate(0.7, 16);
  bench.set_key_source([&bench, vrfs](int lane, Key& key) {
    (void)lane;
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.vrf = (*vrfs)[bench.random(vrfs->size())];
    key.port = static_cast<int>(bench.random(kPorts));
    key.profile = static_cast<int>(bench.random(2));
    bench.aim(key);
    return true;
  });
  open_test(bench, [&bench, universe, vrfs, spare]() {
    universe->setup();
    write_profile(bench, 0, {true, false, 16, {kSrcLpm, 0, 0}}, false);
    write_profile(bench, 1, {true, true, 8, {kSrcLpm, 0, 0}}, false);
    bench.word(kTabResultCfg, 0, result_cfg_word(0, 0, 4, 0), false);

    // The builder round-robins blocks over the banks, so one bank of column 8
    // is kept free of nodes to be given away later
    bench.builder().set_owner(8, *spare, kOwnerNone);
    for (int vrf : *vrfs) {
      for (int k = 0; k < 60; k++) universe->add_random_route(vrf, false);
      for (int k = 0; k < 20; k++) universe->add_random_route(vrf, true);
    }
  });
  bench.wait_cycles(600);

  // Banks in use: column and bank to the trees with nodes there
  auto owners = [&bench, vrfs]() {
    std::map<std::pair<int, int>, std::set<int>> found;
    for (int vrf : *vrfs) {
      for (int v6 = 0; v6 < 2; v6++) {
        auto image = bench.builder().image(vrf, v6 != 0, bench.current_epoch());
        if (!image) continue;
        for (const auto& [place, word] : image->nodes) {
          int bank = place.second >> bench.geometry().column_row_bits(place.first);
          found[{place.first, bank}].insert(vrf);
        }
      }
    }
    return found;
  };

  // A bank that holds no node changes nothing, also across a rebuild
  bench.then_do([&bench, owners, spare]() {
    const int column = 8;
    int bank = *spare;
    if (owners().count({column, bank}) || bench.builder().column_space(column).bank_words(bank)) {
      throw std::runtime_error("test: the spare bank holds nodes");
    }
    if (bench.builder().column_space(column).used_words() == 0) {
      throw std::runtime_error("test: no tree reaches column 8");
    }
    bench.log("carve: column " + std::to_string(column) + " bank " + std::to_string(bank) +
              " holds no node");
    bench.word(kTabCarve, column - 1, word_of(bench.builder().carve_word(column)), true);
    bench.commit();
  });
  bench.wait_cycles(1200);
  bench.then_do([&bench, universe, vrfs]() {
    for (int vrf : *vrfs) {
      universe->add_random_route(vrf, false);
      universe->add_random_route(vrf, true);
    }
    bench.commit();
  });
  bench.wait_cycles(1200);

  // A bank with nodes of one VRF goes to RPF: its walks now miss
  bench.then_do([&bench, owners, target, before]() {
    auto used = owners();
    bool found = false;
    for (const auto& [place, trees] : used) {
      if (trees.size() != 1 || bench.builder().owner(place.first, place.second) != kOwnerLpm) {
        continue;
      }
      if (!found || place.first > target->first) *target = place;
      found = true;
    }
    if (!found) throw std::runtime_error("test: no bank holds the nodes of exactly one VRF");
    bench.log("carve: column " + std::to_string(target->first) + " bank " +
              std::to_string(target->second) + " holds nodes of one VRF");
    bench.builder().set_owner(target->first, target->second, kOwnerRpf);
    bench.word(kTabCarve, target->first - 1, word_of(bench.builder().carve_word(target->first)),
               true);
    bench.commit();
    *before = bench.carved_walks();
  });
  bench.wait_cycles(1500);

  // Given back, the same walks hit again
  bench.then_do([&bench, target, before]() {
    uint64_t carved = bench.carved_walks() - *before;
    bench.log("carve: " + std::to_string(carved) + " walks ended in the carved bank");
    if (carved < 50) {
      bench.fail("carve: only " + std::to_string(carved) + " walks reached the carved bank");
    }
    bench.builder().set_owner(target->first, target->second, kOwnerLpm);
    bench.word(kTabCarve, target->first - 1, word_of(bench.builder().carve_word(target->first)),
               true);
    bench.commit();
    *before = bench.bank_visits(target->first, target->second);
  });
  bench.wait_cycles(1500);
  bench.then_do([&bench, target, before]() {
    uint64_t visits = bench.bank_visits(target->first, target->second) - *before;
    bench.log("carve: " + std::to_string(visits) + " walks read the bank once given back");
    if (visits < 50) {
      bench.fail("carve: only " + std::to_string(visits) +
                 " walks read the bank after it was given back");
    }
  });
  close_test(bench);
}

}  // namespace

void run_test(Bench& bench, const std::string& name) {
  if (run_frr_test(bench, name)) return;
  if (name == "smoke") return test_smoke(bench);
  if (name == "random") return test_random(bench);
  if (name == "reset") return test_reset(bench);
  if (name == "upd_commit16") return test_commit16(bench);
  if (name == "upd_adjacent") return test_adjacent(bench);
  if (name == "upd_b2b") return test_b2b(bench);
  if (name == "upd_behind_wave") return test_behind_wave(bench);
  if (name == "upd_repoint") return test_repoint(bench);
  if (name == "upd_shrink") return test_shrink(bench);
  if (name == "upd_malformed") return test_malformed(bench);
  if (name == "rate") return test_rate(bench);
  if (name == "capacity") return test_capacity(bench);
  if (name == "ecc") return test_ecc(bench);
  if (name == "ecc_multi") return test_ecc_multi(bench);
  if (name == "indirect") return test_indirect(bench);
  if (name == "live") return test_live(bench);
  if (name == "carve") return test_carve(bench);
  if (run_exact_test(bench, name)) return;
  if (run_error_test(bench, name)) return;
  if (run_check_test(bench, name)) return;
  if (run_acl_test(bench, name)) return;
  if (run_rpf_test(bench, name)) return;
  if (run_rpf_update_test(bench, name)) return;
  if (run_rpf_error_test(bench, name)) return;
  if (run_reset_test(bench, name)) return;
  throw std::runtime_error("no test named " + name);
}

}  // namespace ar
