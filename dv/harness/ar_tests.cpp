// Top-level test scenarios

#include <algorithm>
#include <memory>
#include <set>
#include <stdexcept>

#include "ar_bench.h"

namespace ar {

namespace {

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
  uint64_t value = 0;
  for (int slot = 0; slot < 4; slot++) {
    if (pairs[slot] >= 0) {
      value |= (static_cast<uint64_t>(1u << 14 | (pairs[slot] & 0x3FFF))) << (15 * slot);
    }
  }
  return word_of(value);
}

Word result_cfg_word(int mode, int queue_base, int queue_log2, uint32_t action) {
  return word_of((mode & 3) | ((queue_base & 0xF) << 2) | ((queue_log2 & 7) << 6) |
                 (static_cast<uint64_t>(action & 0x3FFFF) << 11));
}

struct ProfileSpec {
  bool lpm_en = true;
  bool v6 = false;
  int offset = 0;
  std::array<int, 3> precedence = {kSrcLpm, 0, 0};
};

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
    uint64_t value = static_cast<uint64_t>(bench.random(1ULL << 12)) | (bench.random(limit) << 12) |
                     (bench.random(2) << 26) | (bench.random(1ULL << 12) << 27) |
                     (bench.random(adjacencies) << 39);
    return word_of(value);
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

void write_profile(Bench& bench, int profile, const ProfileSpec& spec, bool in_place) {
  auto words = profile_words(bench, spec);
  for (int w = 0; w < 3; w++) bench.word(kTabProfile, profile * 4 + w, words[w], in_place);
}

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
  bench.then_do([&bench]() { bench.set_keys(true); });
}

void close_test(Bench& bench) {
  bench.wait_drained();
  bench.check_counters();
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
        bench.unsupported(message);
        break;
      }
    }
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

void test_commit16(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto focus = std::make_shared<Focus>();
  bench.set_min_results(4000);
  bench.set_rate(0.8, 32);
  bench.set_key_source(focus_source(bench, focus));
  open_test(bench, [&bench, universe, focus]() {
    focus_tables(bench, *universe, *focus, 3, 16);
    bench.word(kTabPath, 3, path_word(true, 1), false);
    universe->write_group(1, 4, 1.0, false);
  });
  for (int round = 0; round < 12; round++) {
    bench.wait_cycles(150 + static_cast<int>(bench.random(200)));
    bench.then_do([&bench]() {
      for (int adjacency = 0; adjacency < 16; adjacency++) {
        bench.word(kTabAdj, adjacency, word_of(bench.next()), true);
      }
      bench.commit();
    });
  }
  bench.wait_cycles(400);
  close_test(bench);
}

void test_adjacent(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto focus = std::make_shared<Focus>();
  bench.set_min_results(1200);
  bench.set_rate(0.12, 1);
  bench.set_key_source(focus_source(bench, focus));
  open_test(bench, [&bench, universe, focus]() {
    focus_tables(bench, *universe, *focus, 3, 16);
    bench.word(kTabPath, 3, path_word(true, 1), false);
    universe->write_group(1, 2, 1.0, false);
  });
  for (int round = 0; round < 16; round++) {
    int adjacent = 2 + (round & 1);
    bench.wait_cycles(200 + static_cast<int>(bench.random(200)));
    bench.then_do([&bench, adjacent]() {
      for (int commit = 0; commit < adjacent; commit++) {
        int writes = commit == 0 ? 16 : 1 + static_cast<int>(bench.random(16));
        for (int i = 0; i < writes; i++) {
          bench.word(kTabAdj, static_cast<int>(bench.random(16)), word_of(bench.next()), true);
        }
        bench.commit();
      }
    });
  }
  bench.wait_cycles(400);
  close_test(bench);
}

void test_b2b(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto focus = std::make_shared<Focus>();
  bench.set_min_results(2000);
  bench.set_rate(1.0, 256);
  bench.set_key_source(focus_source(bench, focus));
  open_test(bench, [&bench, universe, focus]() {
    focus_tables(bench, *universe, *focus, 3, 16);
    bench.word(kTabPath, 3, path_word(true, 1), false);
    universe->write_group(1, 3, 1.0, false);
  });
  for (int round = 0; round < 6; round++) {
    bench.wait_cycles(100 + static_cast<int>(bench.random(100)));
    bench.then_do([&bench]() {
      for (int commit = 0; commit < 24; commit++) {
        bench.word(kTabAdj, static_cast<int>(bench.random(16)), word_of(bench.next()), true);
        bench.commit();
      }
    });
  }
  bench.wait_cycles(600);
  close_test(bench);
}

void test_repoint(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto focus = std::make_shared<Focus>();
  bench.set_min_results(4000);
  bench.set_rate(0.9, 64);
  bench.set_backpressure(0.9, 8);
  bench.set_key_source(focus_source(bench, focus));
  open_test(bench, [&bench, universe, focus]() {
    focus_tables(bench, *universe, *focus, 7, 0);
    bench.word(kTabPath, 7, path_word(true, 2), false);
    universe->write_group(2, 4, 1.0, false);
    universe->write_group(3, 1, 1.0, false);
  });
  for (int round = 0; round < 16; round++) {
    bench.wait_cycles(120 + static_cast<int>(bench.random(200)));
    bench.then_do([&bench, round]() {
      bool valid = round % 5 != 4;
      bench.word(kTabPath, 7, path_word(valid, round & 1 ? 2 : 3), true);
      bench.commit();
    });
  }
  bench.wait_cycles(400);
  close_test(bench);
}

// 64 members, then 4 and 1, each new block written by fill and the group
// repointed in place
void test_shrink(Bench& bench) {
  auto universe = std::make_shared<Universe>(bench);
  auto focus = std::make_shared<Focus>();
  bench.set_min_results(3000);
  bench.set_rate(0.9, 64);
  bench.set_key_source(focus_source(bench, focus));
  open_test(bench, [&bench, universe, focus]() {
    focus_tables(bench, *universe, *focus, 9, 0);
    bench.word(kTabPath, 9, path_word(true, 4), false);
    int base = universe->allocate_rows(4);
    std::vector<Word> rows;
    for (int row = 0; row < 16; row++) {
      rows.push_back(member_word({4 * row, 4 * row + 1, 4 * row + 2, 4 * row + 3}));
    }
    bench.burst(kTabMember, base, rows);
    bench.word(kTabGroup, 4, group_word(true, base, 4), false);
    universe->group_base[4] = base;
    universe->group_log2[4] = 4;
  });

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
      msg_fill(fill, kTabMember, base, count, row, 1);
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
  auto universe = std::make_shared<Universe>(bench);
  auto focus = std::make_shared<Focus>();
  bench.set_min_results(3000);
  bench.set_rate(0.7, 32);
  bench.set_key_source(focus_source(bench, focus));
  open_test(bench, [&bench, universe, focus]() {
    focus_tables(bench, *universe, *focus, 3, 16);
    bench.word(kTabPath, 3, path_word(true, 1), false);
    universe->write_group(1, 2, 1.0, false);
  });

  auto errors = std::make_shared<int>(0);
  auto logged = std::make_shared<uint64_t>(0);
  for (int code = kErrKind; code <= kErrCommitPart; code++) {
    bench.wait_cycles(300);
    bench.then_do([&bench, code, errors, logged]() {
      // A well-formed exact-match message counts as unsupported
      std::vector<Beat> repair;
      Beat header;
      header.data = msg_header(kMsgEmRepair, kTabExact, 0, 5, 0, 2);
      repair.push_back(header);
      Beat body;
      body.data = bench.next();
      body.last = true;
      repair.push_back(body);
      bench.unsupported(repair);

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
          push(msg_header(kMsgWrite, 14 + static_cast<int>(bench.random(5)), 0, 0, 0), false);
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
    for (int profile = 0; profile < kProfiles; profile++) {
      write_profile(bench, profile, random_profile(bench, 50), false);
    }
    write_result_cfg(bench, *universe, false);
    for (int vrf : *vrfs) {
      for (int k = 0; k < 10; k++) universe->add_random_route(vrf, bench.chance(0.5));
    }
  };

  // After every reset: a register read in the first cycle, and a key, a beat
  // and a liveness event waiting for init done
  auto first_reads = std::make_shared<int>(0);
  bench.on_reset([&bench, first_reads]() {
    bench.axi_read(kRegId, [&bench, first_reads](uint32_t id) {
      if (id != kIdValue) bench.fail("ID read right after reset is wrong");
      if (bench.now() > bench.reset_release() + 24)
        bench.fail("register read right after reset answered late");
      (*first_reads)++;
    });
    bench.axi_read(kRegStatus, [](uint32_t) {});
    bench.commit();
    bench.set_live_rate(1.0);
  });

  auto cycle_reset = [&bench, tables](std::function<bool()> when, int length) {
    bench.then(when);
    bench.then_do([&bench, length]() {
      bench.log("reset for " + std::to_string(length) + " cycles");
      bench.request_reset(length);
    });
    bench.wait_cycles(2);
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

  // In mid-traffic
  cycle_reset([]() { return true; }, 1 + static_cast<int>(bench.random(6)));
  bench.wait_cycles(600);

  // In the middle of a batch
  bench.then_do([&bench, universe, vrfs]() {
    for (int vrf : *vrfs) {
      for (int k = 0; k < 6; k++) universe->add_random_route(vrf, bench.chance(0.5));
    }
    bench.commit();
  });
  cycle_reset([&bench]() { return bench.stream_backlog() < 100 + bench.random(200); }, 3);
  bench.wait_cycles(600);

  // In the middle of a commit
  bench.then_do([&bench]() {
    for (int i = 0; i < 16; i++)
      bench.word(kTabAdj, static_cast<int>(bench.random(64)), word_of(bench.next()), true);
    bench.commit();
  });
  cycle_reset([&bench]() { return bench.stream_backlog() < 30 + bench.random(100); }, 2);
  bench.wait_cycles(800);
  bench.then_do([&bench, first_reads]() {
    if (*first_reads != 3)
      bench.fail("register reads right after reset: " + std::to_string(*first_reads) + " of 3");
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

  auto load = [&bench, universe, addresses, next, checked, vrf](bool v6) {
    int count = v6 ? 32768 : 131072;
    int width = v6 ? 128 : 32;
    while (static_cast<int>(bench.builder().prefixes(vrf, v6)
                                ? bench.builder().prefixes(vrf, v6)->size()
                                : 0) < count) {
      int len =
          v6 ? 24 + static_cast<int>(bench.random(105)) : 12 + static_cast<int>(bench.random(21));
      bench.route_add(vrf, v6, random_bits(bench) & width_mask(v6), len, universe->random_result());
    }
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
    bench.log("capacity: " + std::to_string(count) + (v6 ? " IPv6" : " IPv4") + " prefixes, " +
              std::to_string(intervals.results.size()) + " intervals");
  };

  open_test(bench, [&bench, universe, load]() {
    universe->setup();
    write_profile(bench, 0, {true, false, 16, {kSrcLpm, 0, 0}}, false);
    write_profile(bench, 1, {true, true, 8, {kSrcLpm, 0, 0}}, false);
    load(false);
  });
  bench.then([&bench, addresses, next]() { return *next >= addresses->size(); });
  bench.then_do([&bench]() {
    bench.log("capacity: IPv4 tree height " +
              std::to_string(bench.builder().tree_height(77, false)));
  });
  bench.wait_drained();
  bench.then_do([&bench, load]() {
    load(true);
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
  bench.then_do([&bench]() {
    bench.log("capacity: IPv6 tree height " +
              std::to_string(bench.builder().tree_height(77, true)));
    bench.set_keys(true);
  });
  bench.then([&bench, addresses, next]() { return *next >= addresses->size(); });
  close_test(bench);
}

}  // namespace

void run_test(Bench& bench, const std::string& name) {
  if (name == "smoke") return test_smoke(bench);
  if (name == "random") return test_random(bench);
  if (name == "reset") return test_reset(bench);
  if (name == "upd_commit16") return test_commit16(bench);
  if (name == "upd_adjacent") return test_adjacent(bench);
  if (name == "upd_b2b") return test_b2b(bench);
  if (name == "upd_repoint") return test_repoint(bench);
  if (name == "upd_shrink") return test_shrink(bench);
  if (name == "upd_malformed") return test_malformed(bench);
  if (name == "rate") return test_rate(bench);
  if (name == "capacity") return test_capacity(bench);
  throw std::runtime_error("no test named " + name);
}

}  // namespace ar
