// Top-level tests of fast reroute, the liveness window and the failover log

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>

#include "ar_frr.h"

namespace ar {

void live_all_up(Bench& bench) {
  bench.then_do([&bench]() {
    for (int bit = 0; bit < kLiveBits; bit++) bench.live_script(bit, 1);
  });
  bench.then([&bench]() { return bench.live_script_left() == 0; });
}

namespace {

// Failover log, liveness word and failover counter registers are checked
constexpr bool kCheckLogRegisters = true;
constexpr uint32_t kRegLaneCountersB = 0x200;
constexpr uint32_t kLaneFailovers = 0x50;
constexpr uint32_t kRegFoCount = 0x0C0;
constexpr uint32_t kRegFoOverflow = 0x0C4;
constexpr uint32_t kRegFoLo = 0x0C8;
constexpr uint32_t kRegFoHi = 0x0CC;
constexpr uint32_t kRegLiveWord = 0x400;

constexpr int kVrf = 7;
constexpr int kProfile = 0;

// One profile: IPv4 LPM at header byte 0, the ECMP hash over all 40 bytes
void write_frr_profile(Bench& bench) {
  Word word0;
  word0.set(444, 1, 1);
  word0.set(461, 2, kSrcLpm);
  Word word1;
  word1.set(296, 40, (1ULL << 40) - 1);
  bench.word(kTabProfile, kProfile * 4, word0, false);
  bench.word(kTabProfile, kProfile * 4 + 1, word1, false);
  bench.word(kTabProfile, kProfile * 4 + 2, Word(), false);
}

uint16_t ecmp_hash(const Key& key) {
  return crc16(0xC867, key.header.data(), kHeaderBytes);
}

std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "%llx", static_cast<unsigned long long>(value));
  return text;
}

// Tables written with no key in flight, links up, then traffic at full rate
void frr_open(Bench& bench, std::function<void()> tables) {
  bench.wait_cycles(1);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then_do([&bench, tables]() {
    std::vector<Word> words;
    for (int i = 0; i < bench.geometry().depth(kTabAdj); i++) words.push_back(word_of(bench.next()));
    bench.burst(kTabAdj, 0, words);
    write_frr_profile(bench);
    tables();
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
  live_all_up(bench);
  bench.then_do([&bench]() { bench.set_keys(true); });
}

// Keys of one VRF inside the given /24 prefixes
Bench::KeySource prefix_source(Bench& bench, std::shared_ptr<std::vector<uint32_t>> prefixes,
                               std::function<bool(const Key&)> accept = nullptr) {
  return [&bench, prefixes, accept](int, Key& key) {
    for (int tries = 0; tries < 64; tries++) {
      key.vrf = kVrf;
      key.port = static_cast<int>(bench.random(kPorts));
      key.profile = kProfile;
      for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
      uint32_t addr = (*prefixes)[bench.random(prefixes->size())] | (bench.random(256) & 0xFF);
      bench.place_address(key, 0, false, addr);
      if (!accept || accept(key)) break;
    }
    return true;
  };
}

std::shared_ptr<std::vector<uint32_t>> add_prefixes(Bench& bench, int count, int first_path,
                                                    int paths) {
  auto prefixes = std::make_shared<std::vector<uint32_t>>();
  for (int i = 0; i < count; i++) {
    uint32_t addr = 0x0A000000u + (static_cast<uint32_t>(i) << 8);
    prefixes->push_back(addr);
    bench.route_add(kVrf, false, addr, 24, make_result(kKindPath, first_path + i % paths));
  }
  return prefixes;
}

// Failover counter snapshots against the model's count of forward results
// that used a backup or a member other than the hashed one
void check_failover_counters(Bench& bench) {
  bench.then_do([&bench]() {
    bench.axi_write(kRegCtrl, 1);
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t addr = kRegLaneCountersB + 0x80 * lane + kLaneFailovers;
      auto low = std::make_shared<uint32_t>(0);
      bench.axi_read(addr, [low](uint32_t value) { *low = value; });
      bench.axi_read(addr + 4, [&bench, low, lane](uint32_t high) {
        uint64_t value = (static_cast<uint64_t>(high & 0xFFFF) << 32) | *low;
        if (value != bench.failovers(lane)) {
          bench.fail("lane " + std::to_string(lane) + " failover counter: expected " +
                     std::to_string(bench.failovers(lane)) + ", seen " + std::to_string(value));
        }
      });
    }
  });
  bench.then([&bench]() { return bench.axi_idle(); });
}

void frr_close(Bench& bench) {
  bench.wait_drained();
  bench.check_counters();
  if (kCheckLogRegisters) check_failover_counters(bench);
}

// Many prefixes behind one pair. Each time the primary link clears, every key
// accepted 42 cycles before the event or later uses the backup adjacency, and
// every key accepted 59 cycles before it or earlier still uses the primary.

void test_frr_bound(Bench& bench) {
  constexpr int kPair = 5;
  constexpr int kPrimaryLink = 300;
  constexpr int kBackupLink = 301;
  constexpr int kPaths = 64;
  constexpr int kClears = 4;
  bool full = bench.geometry().shift == 0;
  int prefix_count = full ? 131072 : 2048;
  int primary_adj = 10;
  int backup_adj = 11;

  struct Window {
    uint64_t down = 0;
    uint64_t up = UINT64_MAX;
  };
  auto windows = std::make_shared<std::vector<Window>>();
  auto at_offset = std::make_shared<std::map<int, uint64_t>>();
  auto checked = std::make_shared<uint64_t>(0);
  auto before_down = std::make_shared<std::map<int, uint64_t>>();
  auto prefixes = std::make_shared<std::vector<uint32_t>>();

  // Keys flow only during the clear rounds, whose length does not depend on the table size
  bench.set_min_results(20000);
  bench.set_max_cycles(full ? 4000000 : 400000);
  bench.set_rate(1.0, 1 << 20);
  bench.set_backpressure(1.0, 1);
  bench.set_live_rate(0.0);
  bench.set_key_source(prefix_source(bench, prefixes));

  bench.on_live([windows](uint64_t cycle, int index, int state) {
    if (index != kPrimaryLink) return;
    if (state == 0) {
      windows->push_back({cycle, UINT64_MAX});
    } else if (!windows->empty() && windows->back().up == UINT64_MAX) {
      windows->back().up = cycle;
    }
  });
  bench.on_result([&bench, windows, at_offset, checked, before_down, primary_adj, backup_adj](
                      int lane, const Key& key, uint64_t accepted, const Answer& seen) {
    // Up for certain: every clear comes after the key's last map cycle, or
    // its restore before the first
    bool up = true;
    int64_t nearest = INT64_MIN;
    for (const auto& window : *windows) {
      int64_t offset = static_cast<int64_t>(accepted) - static_cast<int64_t>(window.down);
      bool old = accepted + kLiveReadLast < window.down;
      bool restored = window.up != UINT64_MAX && accepted + kLiveReadFirst >= window.up;
      if (!old && !restored) up = false;
      if (old) nearest = std::max(nearest, offset);
    }
    if (up) {
      if (nearest != INT64_MIN) (*before_down)[static_cast<int>(nearest)]++;
      if (seen.status != kStForward || seen.backup || seen.adj_index != primary_adj) {
        bench.fail("lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                   " accepted with link " + std::to_string(kPrimaryLink) +
                   " up for its whole read window: expected the primary adjacency " +
                   std::to_string(primary_adj) + ", seen " + seen.text());
      }
      return;
    }
    for (const auto& window : *windows) {
      if (accepted + kLiveReadFirst < window.down) continue;
      if (window.up != UINT64_MAX && accepted + kLiveReadLast + 1 > window.up) continue;
      int64_t offset = static_cast<int64_t>(accepted) - static_cast<int64_t>(window.down);
      (*at_offset)[static_cast<int>(offset)]++;
      (*checked)++;
      if (seen.status != kStForward || !seen.backup || seen.adj_index != backup_adj) {
        bench.fail("lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                   " accepted " + std::to_string(offset) + " cycles after link " +
                   std::to_string(kPrimaryLink) + " cleared: expected the backup adjacency " +
                   std::to_string(backup_adj) + ", seen " + seen.text());
      }
      return;
    }
    if (seen.status == kStForward && seen.adj_index != primary_adj && seen.adj_index != backup_adj) {
      bench.fail("lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                 ": adjacency " + std::to_string(seen.adj_index) + " is not the pair's");
    }
  });

  frr_open(bench, [&bench, prefixes, prefix_count, primary_adj, backup_adj]() {
    bench.word(kTabPair, kPair, pair_word(primary_adj, backup_adj), false);
    MemberSlot slot = slot_for_pair(kPair);
    slot.primary_bit = kPrimaryLink;
    slot.backup_bit = kBackupLink;
    std::vector<Word> rows(4, member_row_word({slot, slot, slot, slot}));
    bench.burst(kTabMember, 0, rows);
    bench.word(kTabGroup, 0, word_of((1u << 17) | (0 << 3) | 2), false);
    std::vector<Word> paths;
    for (int path = 0; path < kPaths; path++) paths.push_back(word_of((1u << 14) | 0));
    bench.burst(kTabPath, 0, paths);
    auto added = add_prefixes(bench, prefix_count, 0, kPaths);
    *prefixes = *added;
  });

  // Clear and restore the primary link under full-rate traffic
  for (int round = 0; round < kClears; round++) {
    bench.wait_cycles(1500 + static_cast<int>(bench.random(500)));
    bench.then_do([&bench]() { bench.live_script(kPrimaryLink, 0); });
    bench.wait_cycles(1500 + static_cast<int>(bench.random(500)));
    bench.then_do([&bench]() { bench.live_script(kPrimaryLink, 1); });
  }
  bench.wait_cycles(500);
  frr_close(bench);
  bench.then_do([&bench, at_offset, checked, windows, before_down]() {
    bench.log("keys checked against the backup " + std::to_string(*checked) + " over " +
              std::to_string(windows->size()) + " clears, at offset 7: " +
              std::to_string((*at_offset)[7]) + ", at offset 8: " +
              std::to_string((*at_offset)[8]) + ", against the primary at offset -59: " +
              std::to_string((*before_down)[-59]));
    if ((*before_down)[-59] == 0 || (*before_down)[-60] == 0) {
      bench.fail("no key accepted 59 or 60 cycles before a clear was checked against the primary");
    }
    if (static_cast<int>(windows->size()) != kClears) bench.fail("not every link clear was taken");
    if ((*at_offset)[7] == 0 || (*at_offset)[8] == 0) {
      bench.fail("no key accepted 7 or 8 cycles after a clear");
    }
    for (int offset = -kLiveReadFirst; offset <= 8; offset++) {
      if ((*at_offset)[offset] == 0) {
        bench.fail("no key checked at offset " + std::to_string(offset) + " from a clear");
      }
    }
  });
}

// A 64-member group whose row 0 is dead. Flows hashed to row 0 move to live
// members of their partner rows and spread over them.

void test_frr_spread(Bench& bench) {
  constexpr int kRowsLog2 = 4;
  constexpr int kRows = 1 << kRowsLog2;
  constexpr int kBaseRow = 16;
  auto prefixes = std::make_shared<std::vector<uint32_t>>();
  auto moved = std::make_shared<std::map<int, uint64_t>>();
  auto row0_flows = std::make_shared<uint64_t>(0);
  auto from = std::make_shared<uint64_t>(UINT64_MAX);

  bench.set_min_results(16000);
  bench.set_rate(1.0, 1 << 20);
  bench.set_backpressure(1.0, 1);
  bench.set_live_rate(0.0);
  bench.set_key_source(prefix_source(bench, prefixes, [&bench](const Key& key) {
    return (ecmp_hash(key) & (kRows - 1)) == 0 || bench.chance(0.2);
  }));

  bench.on_result([&bench, moved, row0_flows, from](int lane, const Key& key, uint64_t accepted,
                                                   const Answer& seen) {
    if (accepted < *from) return;
    bool row0 = (ecmp_hash(key) & (kRows - 1)) == 0;
    int row = seen.member >> 2;
    int member = 4 * row + (seen.member & 3);
    if (seen.status != kStForward || seen.backup) {
      bench.fail("lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                 ": expected a forward on a primary, seen " + seen.text());
      return;
    }
    if (seen.adj_index != 100 + member) {
      bench.fail("lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                 ": adjacency " + std::to_string(seen.adj_index) + " does not belong to member " +
                 std::to_string(member));
    }
    if (row == 0) {
      bench.fail("lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                 " chose dead member " + std::to_string(member));
    }
    if (row0) {
      (*row0_flows)++;
      (*moved)[member]++;
    }
  });

  frr_open(bench, [&bench, prefixes]() {
    std::vector<Word> pairs;
    for (int member = 0; member < 4 * kRows; member++) pairs.push_back(pair_word(100 + member, 0));
    bench.burst(kTabPair, 0, pairs);
    std::vector<Word> rows;
    for (int row = 0; row < kRows; row++) {
      std::array<MemberSlot, kMemberSlots> slots;
      for (int s = 0; s < kMemberSlots; s++) slots[s] = slot_for_pair(4 * row + s);
      rows.push_back(member_row_word(slots));
    }
    bench.burst(kTabMember, kBaseRow, rows);
    bench.word(kTabGroup, 3, word_of((1u << 17) | (kBaseRow << 3) | kRowsLog2), false);
    bench.word(kTabPath, 9, word_of((1u << 14) | 3), false);
    *prefixes = *add_prefixes(bench, 64, 9, 1);
  });

  // Row 0 dead, primary and backup, before the keys start
  bench.then_do([&bench]() {
    bench.set_keys(false);
    for (int pair = 0; pair < 4; pair++) {
      bench.live_script(primary_link(pair), 0);
      bench.live_script(backup_link(pair), 0);
    }
  });
  bench.then([&bench]() { return bench.live_script_left() == 0 && bench.keys_idle(); });
  bench.wait_cycles(80);
  bench.then_do([&bench, from]() {
    *from = bench.now();
    bench.set_keys(true);
  });
  bench.wait_cycles(9000);
  frr_close(bench);
  bench.then_do([&bench, moved, row0_flows]() {
    std::string text = "row 0 flows " + std::to_string(*row0_flows) + " over " +
                       std::to_string(moved->size()) + " members:";
    uint64_t most = 0;
    for (const auto& [member, count] : *moved) {
      text += " " + std::to_string(member) + ":" + std::to_string(count);
      most = std::max(most, count);
    }
    bench.log(text);
    double mean = moved->empty() ? 0.0 : static_cast<double>(*row0_flows) / moved->size();
    if (*row0_flows < 2000) bench.fail("too few row 0 flows to judge the spread");
    if (moved->size() < 40) {
      bench.fail("row 0 flows reached only " + std::to_string(moved->size()) +
                 " of 60 live members");
    }
    if (most > 4 * mean) {
      bench.fail("one member took " + std::to_string(most) + " row 0 flows, mean " +
                 std::to_string(static_cast<uint64_t>(mean)));
    }
  });
}

// Primary and backup both down under each policy, then a flap inside a wave

void test_frr_policy(Bench& bench) {
  constexpr int kGroup = 2;
  constexpr int kBaseRow = 8;
  auto prefixes = std::make_shared<std::vector<uint32_t>>();
  auto policy = std::make_shared<int>(-1);
  auto policy_from = std::make_shared<uint64_t>(UINT64_MAX);
  auto per_policy = std::make_shared<std::array<uint64_t, 4>>();

  bench.set_min_results(6000);
  bench.set_rate(0.9, 64);
  bench.set_backpressure(0.95, 4);
  bench.set_live_rate(0.0);
  bench.set_key_source(prefix_source(bench, prefixes));

  // Independent checks while every link of the group is down
  bench.on_result([&bench, policy, policy_from, per_policy](int lane, const Key& key,
                                                          uint64_t accepted, const Answer& seen) {
    if (*policy < 0 || accepted < *policy_from) return;
    bool good = false;
    switch (*policy) {
      case kPolicyPunt:
        good = seen.status == kStCpu && seen.reason == kRsBothDown && seen.queue == 0;
        break;
      case kPolicyKeep: {
        int slot = seen.member & 3;
        good = seen.status == kStForward && !seen.backup && seen.adj_index == 200 + slot;
        break;
      }
      default: good = seen.status == kStDrop && seen.reason == kRsBothDown; break;
    }
    (*per_policy)[*policy]++;
    if (!good) {
      bench.fail("lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                 " under both-down policy " + std::to_string(*policy) + ": seen " + seen.text());
    }
  });

  frr_open(bench, [&bench, prefixes]() {
    std::vector<Word> pairs;
    for (int slot = 0; slot < 4; slot++) pairs.push_back(pair_word(200 + slot, 300 + slot));
    bench.burst(kTabPair, 40, pairs);
    std::array<MemberSlot, kMemberSlots> slots;
    for (int s = 0; s < kMemberSlots; s++) slots[s] = slot_for_pair(40 + s);
    bench.word(kTabMember, kBaseRow, member_row_word(slots), false);
    bench.word(kTabGroup, kGroup, word_of((1u << 17) | (kBaseRow << 3) | 0), false);
    bench.word(kTabPath, 1, word_of((1u << 14) | kGroup), false);
    *prefixes = *add_prefixes(bench, 32, 1, 1);
  });

  // Every policy with both links of every slot down
  bench.then_do([&bench]() {
    for (int pair = 40; pair < 44; pair++) {
      bench.live_script(primary_link(pair), 0);
      bench.live_script(backup_link(pair), 0);
    }
  });
  for (int code : {0, 1, 2, 3}) {
    bench.then_do([&bench, code, policy]() {
      *policy = -1;
      bench.word(kTabFrr, 0, word_of(code), true);
      bench.commit();
    });
    bench.wait_completions();
    bench.then_do([&bench, code, policy, policy_from]() {
      *policy = code;
      *policy_from = bench.now() + 32;
    });
    bench.wait_cycles(1200);
  }

  // A flap of one primary, up and down again, while a wave rewrites the adjacencies. The
  // link keeps flapping from the commit until 16 cycles after its last beat is taken, because
  // the wave's operations reach the lanes only as the parser takes the message. A flap queued
  // once beside the commit was over before the first of them.
  bench.then_do([&bench, policy]() {
    *policy = -1;
    for (int pair = 40; pair < 44; pair++) bench.live_script(backup_link(pair), 1);
  });
  for (int flap = 0; flap < 6; flap++) {
    constexpr int kFirstMark = 700;
    constexpr int kFlapTail = 16;
    constexpr int kMostEvents = 64;
    auto events = std::make_shared<int>(0);
    bench.wait_cycles(300);
    bench.then_do([&bench, flap]() {
      for (int adj = 200; adj < 204; adj++) bench.word(kTabAdj, adj, word_of(bench.next()), true);
      for (int adj = 300; adj < 304; adj++) bench.word(kTabAdj, adj, word_of(bench.next()), true);
      bench.commit();
      bench.mark_last(kFirstMark + flap);
    });
    bench.then([&bench, flap, events]() {
      if (bench.live_script_left() != 0) return false;
      int pair = 40 + flap % 4;
      uint64_t taken = bench.mark_cycle(kFirstMark + flap);
      bool late = taken != 0 && bench.now() > taken + kFlapTail;
      // The link ends down, as it began, after an even number of events
      if (*events % 2 == 0 && (late || *events >= kMostEvents)) return true;
      bench.live_script(primary_link(pair), *events % 2 == 0 ? 1 : 0);
      (*events)++;
      return false;
    });
  }
  bench.wait_cycles(500);
  frr_close(bench);
  bench.then_do([&bench, per_policy]() {
    bench.log("both-down results: drop " + std::to_string((*per_policy)[0]) + ", punt " +
              std::to_string((*per_policy)[1]) + ", keep " + std::to_string((*per_policy)[2]) +
              ", reserved " + std::to_string((*per_policy)[3]));
    for (int code = 0; code < 4; code++) {
      if ((*per_policy)[code] < 200) bench.fail("too few results under policy " + std::to_string(code));
    }
  });
}

// An ECMP group shrinking from 64 members to one under traffic, in one commit
// and in steps

void test_frr_shrink(Bench& bench) {
  constexpr int kGroup = 4;
  constexpr int kBaseRow = 64;
  constexpr int kSingleRow = 100;
  auto prefixes = std::make_shared<std::vector<uint32_t>>();
  auto final_from = std::make_shared<uint64_t>(UINT64_MAX);
  auto single_seen = std::make_shared<uint64_t>(0);

  bench.set_min_results(10000);
  bench.set_rate(0.9, 64);
  bench.set_backpressure(0.95, 4);
  bench.set_live_rate(0.02);
  bench.set_key_source(prefix_source(bench, prefixes));

  auto full_group = [&bench]() {
    bench.word(kTabGroup, kGroup, word_of((1u << 17) | (kBaseRow << 3) | 4), true);
  };
  auto single_group = [&bench]() {
    bench.word(kTabGroup, kGroup, word_of((1u << 17) | (kSingleRow << 3) | 0), true);
  };

  bench.on_result([&bench, final_from, single_seen](int lane, const Key& key, uint64_t accepted,
                                                    const Answer& seen) {
    if (accepted < *final_from) return;
    (*single_seen)++;
    bool good = seen.status == kStForward && seen.member == 2 &&
                seen.adj_index == (seen.backup ? 500 + 77 : 400 + 77);
    bool down = seen.status == kStDrop && seen.reason == kRsBothDown;
    if (!good && !down) {
      bench.fail("lane " + std::to_string(lane) + " tag " + std::to_string(key.tag) +
                 " in the one-member group: seen " + seen.text());
    }
  });

  frr_open(bench, [&bench, prefixes]() {
    std::vector<Word> pairs;
    for (int member = 0; member < 128; member++) pairs.push_back(pair_word(400 + member, 500 + member));
    bench.burst(kTabPair, 0, pairs);
    std::vector<Word> rows;
    for (int row = 0; row < 16; row++) {
      std::array<MemberSlot, kMemberSlots> slots;
      for (int s = 0; s < kMemberSlots; s++) slots[s] = slot_for_pair(4 * row + s);
      rows.push_back(member_row_word(slots));
    }
    bench.burst(kTabMember, kBaseRow, rows);
    std::array<MemberSlot, kMemberSlots> single;
    single[2] = slot_for_pair(77);
    bench.word(kTabMember, kSingleRow, member_row_word(single), false);
    bench.word(kTabGroup, kGroup, word_of((1u << 17) | (kBaseRow << 3) | 4), false);
    bench.word(kTabPath, 2, word_of((1u << 14) | kGroup), false);
    *prefixes = *add_prefixes(bench, 64, 2, 1);
    std::vector<int> links;
    for (int pair = 0; pair < 64; pair++) {
      links.push_back(primary_link(pair));
      links.push_back(backup_link(pair));
    }
    links.push_back(primary_link(77));
    links.push_back(backup_link(77));
    bench.set_live_targets(links);
  });

  // 64 to 1 in one commit, back to 64, then down by halves
  bench.wait_cycles(800);
  bench.then_do([&bench, single_group]() {
    single_group();
    bench.commit();
  });
  bench.wait_cycles(800);
  bench.then_do([&bench, full_group]() {
    full_group();
    bench.commit();
  });
  for (int log2 = 3; log2 >= 0; log2--) {
    bench.wait_cycles(600);
    bench.then_do([&bench, log2]() {
      bench.word(kTabGroup, kGroup, word_of((1u << 17) | (kBaseRow << 3) | log2), true);
      bench.commit();
    });
  }
  bench.wait_cycles(600);
  bench.then_do([&bench, single_group]() {
    single_group();
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, final_from]() { *final_from = bench.now(); });
  bench.wait_cycles(1500);
  frr_close(bench);
  bench.then_do([&bench, single_seen]() {
    bench.log("results checked in the one-member group " + std::to_string(*single_seen));
    if (*single_seen < 500) bench.fail("too few results in the one-member group");
  });
}

// Liveness events in every cycle, from the first cycle after reset. The
// expected failover log is kept from the accepted events.

struct LogEntry {
  uint64_t stamp = 0;
  int state = 0;
  int index = 0;
};

// With no event in flight: count and overflow, every entry in order, the
// clear, and the 128 map words
void check_log_registers(Bench& bench, std::shared_ptr<std::deque<LogEntry>> log,
                         std::shared_ptr<uint64_t> overflow, std::shared_ptr<std::vector<int>> map) {
  bench.then_do([&bench, log, overflow, map]() {
    bench.expect_register(kRegFoCount, static_cast<uint32_t>(log->size()), "FO_COUNT");
    bench.expect_register(kRegFoOverflow, static_cast<uint32_t>(std::min<uint64_t>(*overflow, 65535)),
                          "FO_OVERFLOW");
    int position = 0;
    for (const auto& entry : *log) {
      uint32_t low = (1u << 31) | (static_cast<uint32_t>(entry.state) << 12) |
                     static_cast<uint32_t>(entry.index);
      std::string name = "failover log entry " + std::to_string(position++);
      bench.expect_register(kRegFoLo, low, name + " FO_LO");
      bench.expect_register(kRegFoHi, static_cast<uint32_t>(entry.stamp), name + " FO_HI");
    }
    log->clear();
    bench.expect_register(kRegFoCount, 0, "FO_COUNT after the reads");
    bench.expect_register(kRegFoLo, 0, "FO_LO of an empty log");
    bench.axi_write(kRegFoOverflow, 1u << 31);
    *overflow = 0;
    bench.expect_register(kRegFoOverflow, 0, "FO_OVERFLOW after the clear");
    for (int word = 0; word < kLiveBits / 32; word++) {
      uint32_t value = 0;
      for (int bit = 0; bit < 32; bit++) value |= static_cast<uint32_t>((*map)[32 * word + bit]) << bit;
      bench.expect_register(kRegLiveWord + 4 * word, value, "LIVE_WORD" + std::to_string(word));
    }
  });
  bench.then([&bench]() { return bench.axi_idle(); });
}

void test_frr_events(Bench& bench) {
  auto accepted_at = std::make_shared<std::vector<uint64_t>>();
  auto map = std::make_shared<std::vector<int>>(kLiveBits, 0);
  auto log = std::make_shared<std::deque<LogEntry>>();
  auto overflow = std::make_shared<uint64_t>(0);
  auto prefixes = std::make_shared<std::vector<uint32_t>>();

  bench.set_min_results(8000);
  bench.set_rate(0.9, 64);
  bench.set_backpressure(0.9, 8);
  bench.set_live_rate(1.0);
  bench.set_key_source(prefix_source(bench, prefixes));

  // The first event is offered during reset, so it is taken in the first
  // cycle in which the liveness port is ready
  bench.live_script(primary_link(3), 1);
  bench.on_reset([&bench, accepted_at, map, log, overflow]() {
    // An event taken in the first cycle with rst_n low is dropped by the reset
    accepted_at->clear();
    map->assign(kLiveBits, 0);
    log->clear();
    *overflow = 0;
    bench.live_script(primary_link(3), 1);
  });
  bench.on_live([&bench, accepted_at, map, log, overflow](uint64_t cycle, int index, int state) {
    accepted_at->push_back(cycle);
    if ((*map)[index] == state) return;
    (*map)[index] = state;
    if (log->size() == 64) {
      (*overflow)++;
      return;
    }
    // The stamp counts from zero in the second cycle after reset
    log->push_back({cycle - (bench.reset_release() + 1), state, index});
  });

  // Path 0 to one group of 16 rows over pairs 0 to 63, a /24 prefix each
  auto write_fib = [&bench, prefixes]() {
    std::vector<Word> pairs;
    for (int pair = 0; pair < 64; pair++) pairs.push_back(pair_word(600 + pair, 700 + pair));
    bench.burst(kTabPair, 0, pairs);
    std::vector<Word> rows;
    for (int row = 0; row < 16; row++) {
      std::array<MemberSlot, kMemberSlots> slots;
      for (int s = 0; s < kMemberSlots; s++) slots[s] = slot_for_pair(4 * row + s);
      rows.push_back(member_row_word(slots));
    }
    bench.burst(kTabMember, 0, rows);
    bench.word(kTabGroup, 0, word_of((1u << 17) | (0 << 3) | 4), false);
    bench.word(kTabPath, 0, word_of((1u << 14) | 0), false);
  };

  frr_open(bench, [&bench, prefixes, write_fib]() {
    write_fib();
    bench.word(kTabFrr, 0, word_of(2), false);
    *prefixes = *add_prefixes(bench, 64, 0, 1);
    std::vector<int> links;
    for (int pair = 0; pair < 64; pair++) {
      links.push_back(primary_link(pair));
      links.push_back(backup_link(pair));
    }
    bench.set_live_targets(links);
  });

  auto check_first = [&bench, accepted_at]() {
    if (accepted_at->empty() || accepted_at->front() != bench.init_cycle()) {
      bench.fail("first liveness event taken in cycle " +
                 (accepted_at->empty() ? std::string("never") : std::to_string(accepted_at->front())) +
                 ", init done in cycle " + std::to_string(bench.init_cycle()));
    }
  };
  bench.then_do(check_first);
  bench.wait_cycles(6000);
  if (kCheckLogRegisters) {
    bench.then_do([&bench]() { bench.set_live_rate(0.0); });
    bench.then([&bench]() { return bench.live_script_left() == 0; });
    bench.wait_cycles(8);
  }
  bench.then_do([&bench, log, overflow]() {
    bench.log("failover log expected: " + std::to_string(log->size()) + " entries, overflow " +
              std::to_string(*overflow) +
              (kCheckLogRegisters ? "" : " (log registers not mapped, not read)"));
    if (*overflow == 0) bench.fail("events in every cycle did not fill the failover log");
  });
  if (kCheckLogRegisters) {
    check_log_registers(bench, log, overflow, map);
    bench.then_do([&bench]() { bench.set_live_rate(1.0); });
  }

  // Reset with keys in flight, then events again from the first ready cycle
  bench.then_do([&bench, accepted_at]() {
    accepted_at->clear();
    bench.set_keys(false);
    bench.request_reset(5);
  });
  bench.wait_cycles(8);
  frr_open(bench, [&bench, prefixes, write_fib]() {
    write_fib();
    *prefixes = *add_prefixes(bench, 64, 0, 1);
  });
  bench.then_do(check_first);
  bench.wait_cycles(4000);
  frr_close(bench);
  bench.then_do([&bench, accepted_at]() {
    uint64_t cycles = bench.now() - bench.init_cycle();
    if (accepted_at->size() + 2 < cycles) {
      bench.fail("liveness port took " + std::to_string(accepted_at->size()) + " events in " +
                 std::to_string(cycles) + " cycles since init done");
    }
    bench.log("failovers seen by the model: lane 0 " + std::to_string(bench.failovers(0)) +
              ", lane 1 " + std::to_string(bench.failovers(1)));
  });
}

}  // namespace

bool run_frr_test(Bench& bench, const std::string& name) {
  if (name == "frr_bound") test_frr_bound(bench);
  else if (name == "frr_spread") test_frr_spread(bench);
  else if (name == "frr_policy") test_frr_policy(bench);
  else if (name == "frr_shrink") test_frr_shrink(bench);
  else if (name == "frr_events") test_frr_events(bench);
  else return false;
  return true;
}

}  // namespace ar
