// Top-level tests of table errors, scrubbing and the ACL hit counters

#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>
#include <stdexcept>
#include <vector>

#include "ar_model_acl.h"
#include "ar_tests.h"

namespace ar {

void write_catch_all(Bench& bench, int set, int rule) {
  AclRule any;
  bench.rewrite(kTabAclRule, rule, acl_rule_word(any), false, (kRuleBits + 63) / 64);
  Word root;
  root.set(0, 2, 3);
  root.set(32, 14, (1u << 13) | static_cast<uint32_t>(rule));
  bench.rewrite(kTabAclRoot, set, root, false, 8);
  bench.model().set_acl_rules(bench.open_epoch(), set, AclRuleList{{rule, any}});
}

namespace {

constexpr int kAclSet = 3;
constexpr int kRule = 37;
constexpr uint64_t kCountMask = (1ULL << 48) - 1;

// A hit enters the counters at stage 34, behind up to 32 keys in the slip
// FIFO. A poll of IND_CTRL and the status read after it take a few cycles
// more than on the idle lane the latency is measured on.
constexpr uint64_t kHitStage = 34;
constexpr uint64_t kSlipKeys = 32;
constexpr uint64_t kPollSlack = 8;

// Keys of two VRFs under profiles 0 (IPv4) and 1 (IPv6), both with the
// catch-all rule set, over the small FIB
void errors_open(Bench& bench, const std::vector<int>& vrfs) {
  bench.set_key_source([&bench, vrfs](int, Key& key) {
    for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
    key.vrf = vrfs[bench.random(vrfs.size())];
    key.port = static_cast<int>(bench.random(kPorts));
    key.profile = static_cast<int>(bench.random(2));
    bench.aim(key);
    return true;
  });
  open_test(bench, [&bench, vrfs]() {
    SmallFib::write(bench);
    ProfileSpec v4{true, false, 16, {kSrcLpm, kSrcAcl, 0}, kAclSet};
    ProfileSpec v6{true, true, 8, {kSrcLpm, kSrcAcl, 0}, kAclSet};
    write_profile(bench, 0, v4, false);
    write_profile(bench, 1, v6, false);
    bench.word(kTabResultCfg, 0, result_cfg_word(1, 0, 4, 0), false);
    write_catch_all(bench, kAclSet, kRule);
    for (int vrf : vrfs) {
      bench.route_add(vrf, false, 0, 0, make_result(kKindPath, 1));
      bench.route_add(vrf, true, 0, 0, make_result(kKindPath, 2));
      for (int i = 0; i < 24; i++) {
        bench.route_add(vrf, false, random_bits(bench) & width_mask(false),
                        8 + static_cast<int>(bench.random(25)), SmallFib::result(bench));
        bench.route_add(vrf, true, random_bits(bench), 16 + static_cast<int>(bench.random(100)),
                        SmallFib::result(bench));
      }
    }
  });
}

// Scrub write-back

struct ScrubRound {
  int first = 0;  // VRF binding words first .. first + words - 1, the last uncorrectable
  int words = 0;
  int overwritten = 0;
  std::set<int> rewritten;  // damaged words that software rewrote during the walk
  bool race = false;        // rewrites go as bursts around the walk
  uint64_t sbe_base = 0;
  uint64_t dbe_base = 0;
  uint64_t sbe_seen = 0;
  uint64_t dbe_seen = 0;
  bool passed = false;
};

// A run of damaged VRF bindings that no key reads, the last one
// uncorrectable, in both lanes. The scrubber walks over them while the
// update stream writes other bindings of the same RAM and rewrites a few of
// the damaged ones. Every corrected word must then read back clean with the
// newest data, in the same pass.
void scrub_round(Bench& bench, std::shared_ptr<ScrubRound> round) {
  bench.then_do([&bench, round]() {
    bench.axi_write(kRegEccLog, 1u << 31);
    bench.axi_read(kRegEccSbeCount, [round](uint32_t value) { round->sbe_base = value; });
    bench.axi_read(kRegEccDbeCount, [round](uint32_t value) { round->dbe_base = value; });
    uint64_t epoch = bench.current_epoch();
    for (int lane = 0; lane < kLanes; lane++) {
      for (int i = 0; i < round->words; i++) {
        int addr = round->first + i;
        Word mask = i + 1 == round->words ? bits_mask({0, 3}) : bits_mask({i % 5});
        bench.store().flip({lane, kTabVrfBind, addr, 0}, mask, epoch);
      }
    }
    bench.log("scrub round over VRF bindings " + std::to_string(round->first) + " to " +
              std::to_string(round->first + round->words - 1));
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0 && bench.axi_idle(); });
  bench.then_do([&bench]() { bench.axi_write(kRegScrubInterval, 1); });

  // Writes on the same RAM until both uncorrectable words are reported. Some
  // of the damaged words are rewritten once the walk has reached the run.
  auto polled = std::make_shared<bool>(false);
  bench.then([&bench, round, polled]() {
    if (!bench.axi_idle()) return false;
    if (*polled && round->dbe_seen >= round->dbe_base + kLanes) return true;
    *polled = true;
    bench.axi_read(kRegEccSbeCount, [round](uint32_t value) { round->sbe_seen = value; });
    bench.axi_read(kRegEccDbeCount, [round](uint32_t value) { round->dbe_seen = value; });
    bool inside = round->sbe_seen > round->sbe_base;
    if (bench.stream_backlog() > 20) return false;
    if (inside && round->race && round->overwritten < 8 && bench.chance(0.5)) {
      // The reports place the walk only roughly, so a burst of twelve words around it is
      // written with the words' own data. A burst loaded between the scrub read of a word and
      // its write-back writes that word first, and the RAM must drop the write-back.
      int walked = static_cast<int>((round->sbe_seen - round->sbe_base) / kLanes);
      int first = round->first + std::max(0, walked - 4 + static_cast<int>(bench.random(5)));
      int last = std::min(round->first + round->words - 2, first + 11);
      if (first > last) return false;
      std::vector<Word> words;
      for (int addr = first; addr <= last; addr++) {
        words.push_back(bench.store().word(kTabVrfBind, addr));
        round->rewritten.insert(addr);
      }
      bench.burst(kTabVrfBind, first, words);
      round->overwritten++;
    } else if (inside && !round->race && round->overwritten < 4 && bench.chance(0.5)) {
      int addr = round->first + static_cast<int>(bench.random(round->words - 1));
      bench.word(kTabVrfBind, addr,
                 binding_word(true, static_cast<int>(bench.random(kProfiles))), bench.chance(0.5));
      round->rewritten.insert(addr);
      round->overwritten++;
    } else if (bench.chance(0.1)) {
      std::vector<Word> words;
      int first = round->first - 64 + static_cast<int>(bench.random(48));
      for (int addr = first; addr < first + 8; addr++) {
        words.push_back(bench.store().word(kTabVrfBind, addr));
      }
      bench.burst(kTabVrfBind, first, words);
    } else {
      return false;
    }
    bench.commit();
    return false;
  });
  bench.then_do([&bench]() { bench.axi_write(kRegScrubInterval, 0); });
  bench.wait_completions();

  // Reports of the pass
  bench.then_do([&bench, round]() {
    bench.axi_read(kRegEccSbeCount, [round](uint32_t value) { round->sbe_seen = value; });
    bench.axi_read(kRegEccDbeCount, [round](uint32_t value) { round->dbe_seen = value; });
    if (bench.error_counts()) {
      bench.expect_register(kRegEccLost, 1, "ECC_LOST after one uncorrectable word in each lane");
    }
    bench.axi_read(kRegEccLog, [&bench, round](uint32_t log) {
      uint32_t named = (static_cast<uint32_t>(kTabVrfBind) << 25) |
                       static_cast<uint32_t>(round->first + round->words - 1);
      if ((log & ~(1u << 30)) != ((1u << 31) | named)) {
        char text[120];
        snprintf(text, sizeof text, "ECC_LOG %08x, expected the uncorrectable binding %08x", log,
                 (1u << 31) | named);
        bench.fail(text);
      }
    });
  });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, round]() {
    uint64_t corrected = kLanes * static_cast<uint64_t>(round->words - 1);
    uint64_t sbe = round->sbe_seen - round->sbe_base;
    uint64_t dbe = round->dbe_seen - round->dbe_base;
    char text[200];
    snprintf(text, sizeof text,
             "scrub reports: corrected %llu (%llu words, %d rewritten by software), "
             "uncorrectable %llu",
             static_cast<unsigned long long>(sbe), static_cast<unsigned long long>(corrected),
             static_cast<int>(round->rewritten.size()), static_cast<unsigned long long>(dbe));
    bench.log(text);
    uint64_t least =
        corrected - std::min<uint64_t>(corrected, kLanes * round->rewritten.size());
    if (sbe < least || sbe > corrected || dbe != kLanes) {
      bench.fail(std::string("scrub reports out of range: ") + text);
    }
  });

  // Every corrected word reads back clean, and no read adds a corrected report
  for (int lane = 0; lane < kLanes; lane++) {
    auto next = std::make_shared<int>(0);
    bench.then([&bench, round, lane, next]() {
      if (!bench.axi_idle()) return false;
      if (*next == round->words) return true;
      int addr = round->first + (*next)++;
      bool last = *next == round->words;
      Word expected = bench.store().word(kTabVrfBind, addr);
      indirect_read(bench, lane, kTabVrfBind, addr,
                    [&bench, lane, addr, last, expected](const Indirect& seen) {
                      if (last) {
                        if ((seen.status & 6) != 4) {
                          bench.fail("uncorrectable binding " + std::to_string(addr) +
                                     " of lane " + std::to_string(lane) + " read with IND_STATUS " +
                                     std::to_string(seen.status) + " after the scrub passed");
                        }
                        return;
                      }
                      check_indirect(bench, seen, lane, kTabVrfBind, addr, expected, 1,
                                     "after the scrub pass");
                    });
      return false;
    });
  }
  bench.then_do([&bench, round]() {
    uint64_t sbe_before = round->sbe_seen;
    uint64_t dbe_before = round->dbe_seen;
    bench.axi_read(kRegEccSbeCount, [&bench, sbe_before](uint32_t value) {
      if (value != sbe_before) {
        bench.fail("indirect reads after the scrub pass found " +
                   std::to_string(value - sbe_before) + " corrected words");
      }
    });
    bench.axi_read(kRegEccDbeCount, [&bench, dbe_before](uint32_t value) {
      if (value != dbe_before + kLanes) {
        bench.fail("indirect reads of the uncorrectable bindings added " +
                   std::to_string(value - dbe_before) + " uncorrectable reports, expected 2");
      }
    });
  });

  // Software repairs the uncorrectable word
  bench.then_do([&bench, round]() {
    int addr = round->first + round->words - 1;
    bench.word(kTabVrfBind, addr, bench.store().word(kTabVrfBind, addr), false);
    bench.commit();
    round->passed = true;
  });
  bench.wait_completions();
}

void test_scrub_retry(Bench& bench) {
  bench.set_min_results(5000);
  bench.set_max_cycles(400000);
  bench.set_rate(0.6, 16);
  errors_open(bench, {5, 6});

  // Stop the walk near the start of the bindings, where it is after reset
  bench.then_do([&bench]() { bench.axi_write(kRegScrubInterval, 0); });
  bench.wait_cycles(200);

  // The last round is longer and rewrites bursts around the walk, for the write-back race
  std::vector<std::shared_ptr<ScrubRound>> rounds;
  int first = 1000;
  for (int i = 0; i < 4; i++) {
    auto round = std::make_shared<ScrubRound>();
    round->first = first;
    round->words = i < 3 ? 16 + 8 * i : 96;
    round->race = i == 3;
    first += round->words + 200;
    rounds.push_back(round);
    scrub_round(bench, round);
  }
  bench.then_do([&bench, rounds]() {
    for (const auto& round : rounds) {
      if (!round->passed) bench.fail("a scrub round did not finish");
    }
  });
  close_test(bench);
}

// Counter reads under a stream of hits

struct CountCheck {
  int lane = 0;
  bool clear = false;
  uint64_t written = 0;  // IND_CTRL write answered
  uint64_t ready = 0;    // IND_STATUS read
  uint32_t status = 0;
  uint64_t value = 0;
};

// A hit of the counted rule: when its result was presented, when its key was
// accepted, and the model's count up to and including it
struct Hit {
  uint64_t accepted = 0;
  uint64_t presented = 0;
  uint64_t total = 0;
};

struct CountPlan {
  std::array<std::vector<Hit>, kLanes> hits;
  std::array<uint64_t, kLanes> cut{};  // count at the last clear
  std::vector<CountCheck> checks;
  uint64_t idle_latency = 0;
  uint64_t longest_wait = 0;
};

// Reads the counter and records the read. Nothing else may use IND_CTRL meanwhile.
void count_read(Bench& bench, std::shared_ptr<CountPlan> plan, int lane, bool clear,
                std::shared_ptr<bool> done) {
  bench.then_do([&bench, plan, lane, clear, done]() {
    *done = false;
    auto check = std::make_shared<CountCheck>();
    check->lane = lane;
    check->clear = clear;
    uint32_t request = indirect_request(lane, kTabAclCount, kRule) | (clear ? 1u << 24 : 0);
    bench.axi_write(kRegIndCtrl, request,
                    [&bench, check](uint32_t) { check->written = bench.now(); });
    indirect_collect(
        bench,
        [&bench, plan, check, request, done](const Indirect& seen) {
          check->ready = seen.status_cycle;
          check->status = seen.status;
          check->value = seen.data.part[0] & kCountMask;
          Word rest = seen.data;
          rest.part[0] &= ~kCountMask;
          if (seen.ctrl != (request & 0x7FFFFFFF) || (seen.status & 1) == 0 || rest != Word()) {
            char text[200];
            snprintf(text, sizeof text,
                     "counter read lane %d: IND_CTRL %08x, IND_STATUS %u, data %s", check->lane,
                     seen.ctrl, seen.status, word_text(seen.data).c_str());
            bench.fail(text);
          }
          plan->checks.push_back(*check);
          *done = true;
        },
        4000);
  });
  bench.then([done]() { return *done; });
}

// The model's count at the last hit that satisfies `before`, or at the clear
uint64_t count_at(const std::vector<Hit>& hits, std::function<bool(const Hit&)> before) {
  uint64_t total = 0;
  for (const Hit& hit : hits) {
    if (before(hit)) total = std::max(total, hit.total);
  }
  return total;
}

// Each read holds the hits of keys presented before its request and none of
// keys accepted after its status, and each clear cuts the count exactly
void check_count(Bench& bench, CountPlan& plan, const CountCheck& check,
                 uint64_t latest_accept) {
  const auto& hits = plan.hits[check.lane];
  uint64_t low = count_at(hits, [&check](const Hit& hit) { return hit.presented < check.written; });
  uint64_t high = count_at(hits, [&check](const Hit& hit) { return hit.accepted < check.ready; });
  uint64_t cut = plan.cut[check.lane];
  uint64_t at = cut + check.value;
  uint64_t wait = check.ready - check.written;
  uint64_t bound = std::max(check.written, latest_accept + kHitStage + kSlipKeys) -
                   check.written + plan.idle_latency + kPollSlack;
  char text[300];
  snprintf(text, sizeof text,
           "lane %d counter read%s: %llu after the clear at %llu, the count must be within "
           "%llu..%llu, waited %llu cycles (bound %llu)",
           check.lane, check.clear ? " and clear" : "", static_cast<unsigned long long>(check.value),
           static_cast<unsigned long long>(cut), static_cast<unsigned long long>(low),
           static_cast<unsigned long long>(high), static_cast<unsigned long long>(wait),
           static_cast<unsigned long long>(bound));
  bench.log(text);
  if (check.status != 1) bench.fail("counter read with IND_STATUS " + std::to_string(check.status));
  if (at < low || at > high) bench.fail(std::string("counter value out of range: ") + text);
  if (wait > bound) bench.fail(std::string("counter read waited too long: ") + text);
  if (check.clear) plan.cut[check.lane] = at;
  plan.longest_wait = std::max(plan.longest_wait, wait);
}

void test_acl_count_bound(Bench& bench) {
  auto plan = std::make_shared<CountPlan>();
  bench.set_min_results(4000);
  bench.set_max_cycles(300000);
  bench.set_rate(1.0, 1 << 20);
  bench.set_backpressure(1.0, 1);
  bench.set_live_rate(0.0);
  bench.on_result([&bench, plan](int lane, const Key&, uint64_t accepted, const Answer&) {
    plan->hits[lane].push_back({accepted, bench.now(), bench.model().acl_hits(lane, kRule)});
  });
  errors_open(bench, {5});
  bench.then_do([&bench]() { bench.set_keys(false); });
  bench.wait_drained();

  // Latency of a read on an idle lane
  auto done = std::make_shared<bool>(false);
  for (int lane = 0; lane < kLanes; lane++) count_read(bench, plan, lane, false, done);
  bench.then_do([&bench, plan]() {
    for (const auto& check : plan->checks) {
      plan->idle_latency = std::max(plan->idle_latency, check.ready - check.written);
      check_count(bench, *plan, check, 0);
    }
    plan->checks.clear();
    bench.log("counter read on an idle lane: " + std::to_string(plan->idle_latency) + " cycles");
  });

  // Bursts of hitting keys on both lanes with a read of one lane requested
  // while the burst passes stage 34
  const std::array<int, 6> lengths = {256, 256, 512, 256, 1024, 300};
  for (size_t round = 0; round < lengths.size(); round++) {
    int lane = static_cast<int>(round % kLanes);
    bool clear = round % 3 != 0;
    int length = lengths[round];
    auto sent = std::make_shared<std::array<int, kLanes>>();
    auto first = std::make_shared<uint64_t>(0);
    bench.then_do([&bench, sent, first, length, lane]() {
      sent->fill(0);
      *first = bench.lane_accepted(lane);
      bench.set_key_source([&bench, sent, length](int source_lane, Key& key) {
        if ((*sent)[source_lane] >= length) return false;
        (*sent)[source_lane]++;
        for (auto& byte : key.header) byte = static_cast<uint8_t>(bench.next());
        key.vrf = 5;
        key.port = static_cast<int>(bench.random(kPorts));
        key.profile = static_cast<int>(bench.random(2));
        bench.aim(key);
        return true;
      });
      bench.set_keys(true);
    });
    bench.then([&bench, first, lane]() { return bench.lane_accepted(lane) >= *first + 100; });
    count_read(bench, plan, lane, clear, done);
    bench.wait_drained();
    bench.then_do([&bench, plan, lane]() {
      uint64_t latest = 0;
      for (const Hit& hit : plan->hits[lane]) latest = std::max(latest, hit.accepted);
      for (const auto& check : plan->checks) check_count(bench, *plan, check, latest);
      plan->checks.clear();
    });
  }

  // A last read and clear with no traffic takes every remaining hit
  for (int lane = 0; lane < kLanes; lane++) count_read(bench, plan, lane, true, done);
  bench.then_do([&bench, plan]() {
    for (const auto& check : plan->checks) {
      check_count(bench, *plan, check, 0);
      uint64_t total = bench.model().acl_hits(check.lane, kRule);
      if (plan->cut[check.lane] != total) {
        bench.fail("lane " + std::to_string(check.lane) + " counter reads and clears account for " +
                   std::to_string(plan->cut[check.lane]) + " hits, the model counts " +
                   std::to_string(total));
      }
    }
    if (plan->longest_wait < plan->idle_latency + 100) {
      bench.fail("no counter read waited behind a stream of hits (longest wait " +
                 std::to_string(plan->longest_wait) + " cycles)");
    }
  });
  close_test(bench);
}

// Check bits on the hit counters

// Keys for a while on both lanes, then none in flight
void hit_for(Bench& bench, int cycles) {
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(cycles);
  bench.wait_drained();
}

// A counter read whose value and error flags are known when it is written.
// `expected` runs then and gives the value; `flags` are IND_STATUS bits 2:1.
void expect_count(Bench& bench, std::shared_ptr<CountPlan> plan, int lane, bool clear,
                  std::function<uint64_t()> expected, uint32_t flags, const std::string& what) {
  auto want = std::make_shared<uint64_t>(0);
  auto done = std::make_shared<bool>(false);
  bench.then_do([want, expected]() { *want = expected(); });
  count_read(bench, plan, lane, clear, done);
  bench.then_do([&bench, plan, lane, clear, want, flags, what]() {
    const CountCheck& check = plan->checks.back();
    char text[200];
    snprintf(text, sizeof text, "lane %d counter %s%s: %llu with IND_STATUS %u, expected %llu and %u",
             lane, what.c_str(), clear ? " (read and clear)" : "",
             static_cast<unsigned long long>(check.value), check.status,
             static_cast<unsigned long long>(*want), 1 | flags);
    bench.log(text);
    if (check.value != *want || check.status != (1 | flags)) bench.fail(text);
    if (clear) bench.model().clear_acl_hits(lane, kRule);
    plan->checks.clear();
  });
}

// Damage to lane `lane`'s counter word with no key in flight. Earlier damage
// is gone, because every operation on a counter writes it back.
void damage_count(Bench& bench, int lane, const Word& mask) {
  bench.then_do([&bench, lane, mask]() {
    Site site{lane, kTabAclCount, kRule, 0};
    bench.store().heal(site, bench.current_epoch());
    bench.store().flip(site, mask, bench.current_epoch());
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0; });
  bench.wait_cycles(4);
}

// ECC counters and log against the reports the test expects
void expect_reports(Bench& bench, std::shared_ptr<std::array<uint64_t, 2>> reports,
                    int logged_lane) {
  bench.then_do([&bench, reports, logged_lane]() {
    bench.expect_register(kRegEccSbeCount, static_cast<uint32_t>((*reports)[0]), "ECC_SBE_COUNT");
    bench.expect_register(kRegEccDbeCount, static_cast<uint32_t>((*reports)[1]), "ECC_DBE_COUNT");
    uint32_t log = logged_lane < 0 ? 0
                                   : (1u << 31) | (static_cast<uint32_t>(logged_lane) << 30) |
                                         (static_cast<uint32_t>(kTabAclCount) << 25) | kRule;
    bench.expect_register(kRegEccLog, log, "ECC_LOG");
    bench.axi_write(kRegEccLog, 1u << 31);
  });
  bench.then([&bench]() { return bench.axi_idle(); });
}

void test_acl_count_ecc(Bench& bench) {
  auto plan = std::make_shared<CountPlan>();
  auto reports = std::make_shared<std::array<uint64_t, 2>>();
  bench.set_min_results(2000);
  bench.set_max_cycles(300000);
  bench.set_rate(0.8, 32);
  errors_open(bench, {5, 6});
  bench.wait_cycles(300);
  bench.wait_drained();

  for (int lane = 0; lane < kLanes; lane++) {
    auto count = [&bench, lane]() { return bench.model().acl_hits(lane, kRule); };
    auto zero = []() { return static_cast<uint64_t>(0); };

    // A corrected word is reported by the read that finds it
    damage_count(bench, lane, bits_mask({static_cast<int>(bench.random(48))}));
    expect_count(bench, plan, lane, false, count, 2, "with one flipped bit");
    bench.then_do([reports]() { (*reports)[0]++; });
    expect_count(bench, plan, lane, false, count, 0, "read again");
    expect_reports(bench, reports, -1);

    // A hit repairs it without a report
    damage_count(bench, lane, bits_mask({static_cast<int>(bench.random(48))}));
    hit_for(bench, 200);
    expect_count(bench, plan, lane, false, count, 0, "after hits on one flipped bit");
    expect_reports(bench, reports, -1);

    // An uncorrectable word reads as zero, reported and logged, and stays zero
    damage_count(bench, lane, bits_mask({3, 40}));
    expect_count(bench, plan, lane, lane == 1, zero, 4, "with two flipped bits");
    bench.then_do([&bench, reports, lane]() {
      (*reports)[1]++;
      bench.model().clear_acl_hits(lane, kRule);
    });
    expect_count(bench, plan, lane, false, zero, 0, "read again");
    expect_reports(bench, reports, lane);

    // Hits restart it from zero, and the next read reports the restart
    hit_for(bench, 200);
    damage_count(bench, lane, bits_mask({0, 47}));
    bench.then_do([&bench, lane]() { bench.model().clear_acl_hits(lane, kRule); });
    hit_for(bench, 200);
    expect_count(bench, plan, lane, false, count, 4, "hit after two flipped bits");
    bench.then_do([reports]() { (*reports)[1]++; });
    expect_count(bench, plan, lane, false, count, 0, "read again");
    expect_reports(bench, reports, lane);
  }
  close_test(bench);
}

}  // namespace

bool run_error_test(Bench& bench, const std::string& name) {
  if (name == "scrub_retry") return test_scrub_retry(bench), true;
  if (name == "acl_count_bound") return test_acl_count_bound(bench), true;
  if (name == "acl_count_ecc") return test_acl_count_ecc(bench), true;
  return false;
}

}  // namespace ar
