// Top-level tests of exact match and the insert engine

#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>
#include <stdexcept>

#include "ar_bench.h"
#include "ar_em.h"
#include "ar_tests_em.h"

namespace ar {

namespace {

constexpr int kExactPaths = 16;
constexpr int kStashEntries = 64;
constexpr uint32_t kRegStashUsed = 0x058;

}  // namespace

uint32_t exact_result(Bench& bench) {
  switch (bench.random(10)) {
    case 0: return make_result(kKindDrop, static_cast<uint32_t>(bench.next()));
    case 1: return make_result(kKindReceive, static_cast<uint32_t>(bench.next()));
    case 2: return make_result(kKindMiss, static_cast<uint32_t>(bench.next()));
    default: return make_result(kKindPath, static_cast<uint32_t>(bench.random(kExactPaths)));
  }
}

namespace {

ExactProfile random_exact_profile(Bench& bench, bool wide, int key_class) {
  ExactProfile spec;
  spec.wide = wide;
  spec.key_class = key_class;
  for (int j = 0; j < kExactBytes; j++) {
    spec.select[j] = bench.chance(0.92) ? static_cast<int>(bench.random(kHeaderBytes))
                                        : kHeaderBytes + static_cast<int>(bench.random(24));
    spec.mask[j] = bench.chance(0.8) ? 0xFF : static_cast<uint8_t>(bench.next());
  }
  return spec;
}

std::array<Word, 3> exact_profile_words(Bench& bench, const ExactProfile& spec,
                                        const std::array<int, 3>& precedence, bool v6) {
  std::array<Word, 3> words;
  for (int j = 0; j < kExactBytes; j++) {
    words[0].set(6 * j, 6, static_cast<uint64_t>(spec.select[j]));
    words[0].set(222 + 6 * j, 6, bench.random(64));
    words[1].set(288 - 8 * j, 8, spec.mask[j]);
    words[2].set(288 - 8 * j, 8, bench.random(256));
  }
  words[0].set(444, 1, 1);
  words[0].set(445, 1, v6 ? 1 : 0);
  words[0].set(446, 6, bench.random(v6 ? 25 : 37));
  words[0].set(452, 1, spec.enabled ? 1 : 0);
  words[0].set(453, 1, spec.wide ? 1 : 0);
  words[0].set(454, 2, static_cast<uint64_t>(spec.key_class));
  words[0].set(457, 4, bench.random(16));
  for (int i = 0; i < 3; i++) words[0].set(461 + 2 * i, 2, static_cast<uint64_t>(precedence[i]));
  words[1].set(296, 40, bench.next() & ((1ULL << 40) - 1));
  words[1].set(336, 40, bench.next() & ((1ULL << 40) - 1));
  return words;
}

// Paths 0..15 to four groups of four member rows, pairs and adjacencies 0..15
void write_exact_fib(Bench& bench) {
  std::vector<Word> words;
  for (int i = 0; i < 16; i++) words.push_back(word_of(bench.next()));
  bench.burst(kTabAdj, 0, words);
  words.clear();
  for (int i = 0; i < 16; i++) {
    uint64_t value = bench.random(1ULL << 12) | (static_cast<uint64_t>(i) << 12) |
                     (bench.random(2) << 26) | (bench.random(1ULL << 12) << 27) |
                     (bench.random(16) << 39);
    words.push_back(word_of(value));
  }
  bench.burst(kTabPair, 0, words);
  words.clear();
  for (int row = 0; row < 16; row++) {
    uint64_t slots = 0;
    for (int slot = 0; slot < 4; slot++) {
      if (row < 12 && slot != static_cast<int>(bench.random(4))) continue;
      slots |= static_cast<uint64_t>(1u << 14 | ((row + slot) & 15)) << (15 * slot);
    }
    words.push_back(word_of(slots));
  }
  bench.burst(kTabMember, 0, words);
  for (int group = 0; group < 4; group++) {
    bench.word(kTabGroup, group, word_of((1u << 17) | ((4 * group) << 3) | 2), false);
  }
  for (int path = 0; path < kExactPaths; path++) {
    bench.word(kTabPath, path, word_of((bench.chance(0.9) ? 1u << 14 : 0) | (path % 4)), false);
  }
}

}  // namespace

// Profiles, result configuration, FIB and a few routes that compete with
// exact match in the probe VRFs
void write_exact_tables(Bench& bench, ExactPlane& plane, ExactSetup& setup) {
  std::array<std::pair<bool, int>, 8> kinds = {
      {{false, 0}, {false, 1}, {true, 2}, {true, 0}, {false, 3}, {true, 3}, {false, 0}, {true, 1}}};
  for (int profile = 0; profile < kProfiles; profile++) {
    int base = profile & 7;
    ExactProfile spec;
    if ((base & 1) && base < 6) {
      spec = setup.profiles[profile - 1];
    } else {
      spec = random_exact_profile(bench, kinds[base].first, kinds[base].second);
    }
    // Profile 2 takes every header byte once, so that its two halves come
    // from different bytes and two keys can share one half
    if (base == 2) {
      std::array<int, kHeaderBytes> order;
      for (int i = 0; i < kHeaderBytes; i++) order[i] = i;
      std::shuffle(order.begin(), order.end(), bench.rng());
      for (int j = 0; j < kExactBytes; j++) spec.select[j] = order[j];
    }
    spec.wide = kinds[base].first;
    spec.key_class = kinds[base].second;
    spec.enabled = base < 6;
    setup.profiles[profile] = spec;

    std::array<int, 3> order = {kSrcExact, kSrcLpm, kSrcAcl};
    std::shuffle(order.begin(), order.end(), bench.rng());
    if (bench.chance(0.2)) order[bench.random(3)] = 0;
    if (profile < 4) order = {kSrcExact, kSrcLpm, 0};
    setup.precedence[profile] = order;
    auto words = exact_profile_words(bench, spec, order, false);
    for (int w = 0; w < 3; w++) bench.word(kTabProfile, profile * 4 + w, words[w], false);
    plane.set_profile(profile, spec);
  }
  bench.word(kTabResultCfg, 0,
             word_of(bench.random(4) | (bench.random(16) << 2) | (bench.random(8) << 6) |
                     (static_cast<uint64_t>(make_result(kKindPath, 3)) << 11)),
             false);
  write_exact_fib(bench);
  for (int vrf : setup.vrfs) {
    if (bench.chance(0.5)) bench.route_add(vrf, false, 0, 0, exact_result(bench));
    for (int i = 0; i < 6; i++) {
      int len = 1 + static_cast<int>(bench.random(24));
      u128 addr = bench.next() & 0xFFFFFFFFULL & ~((1ULL << (32 - len)) - 1);
      if (!bench.builder().has_route(vrf, false, addr, len)) {
        bench.route_add(vrf, false, addr, len, exact_result(bench));
      }
    }
  }
}

// Shared opening, as the other top-level tests open
void open_exact(Bench& bench, ExactPlane& plane, std::shared_ptr<ExactSetup> setup) {
  bench.wait_cycles(1);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then_do([&bench, &plane, setup]() {
    bench.axi_write(kRegIrqEnable, 0x3);
    write_exact_tables(bench, plane, *setup);
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
}

// Snapshot counters of exact match, read after check_counters took the
// snapshot: hits per lane against the model, stash hits within them, and the
// shared insert and delete counters against the completion records
void check_exact_counters(Bench& bench, std::shared_ptr<ExactPlane> plane) {
  if (!bench.exact_counters()) {
    bench.then_do([&bench]() { bench.log("exact-match counters not in the registers, not checked"); });
    return;
  }
  auto values = std::make_shared<std::array<uint64_t, 7>>();
  bench.then_do([&bench, values]() {
    std::array<uint32_t, 7> addrs = {0x238, 0x240, 0x2B8, 0x2C0, 0x300, 0x308, 0x310};
    for (size_t i = 0; i < addrs.size(); i++) {
      bench.axi_read(addrs[i], [values, i](uint32_t low) { (*values)[i] = low; });
      bench.axi_read(addrs[i] + 4, [values, i](uint32_t high) {
        (*values)[i] |= static_cast<uint64_t>(high & 0xFFFF) << 32;
      });
    }
  });
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, plane, values]() {
    for (int lane = 0; lane < kLanes; lane++) {
      uint64_t hits = (*values)[2 * lane];
      uint64_t stash = (*values)[2 * lane + 1];
      bench.log("lane " + std::to_string(lane) + " exact-match hits " + std::to_string(hits) +
                ", stash hits " + std::to_string(stash));
      if (hits != bench.model().exact_hits(lane)) {
        bench.fail("lane " + std::to_string(lane) + " counter exact-match hits: expected " +
                   std::to_string(bench.model().exact_hits(lane)) + ", seen " +
                   std::to_string(hits));
      }
      if (stash > hits) bench.fail("more stash hits than exact-match hits");
    }
    const char* names[] = {"inserts that succeeded", "inserts that failed", "deletes"};
    for (int i = 0; i < 3; i++) {
      if ((*values)[4 + i] != plane->totals().records[i]) {
        bench.fail(std::string("shared counter of ") + names[i] + ": " +
                   std::to_string((*values)[4 + i]) + ", the records add up to " +
                   std::to_string(plane->totals().records[i]));
      }
    }
  });
}

// The last steps hold the plane, which the earlier steps kept alive
void close_exact(Bench& bench, std::shared_ptr<ExactPlane> plane) {
  bench.wait_drained();
  bench.check_counters();
  check_exact_counters(bench, plane);
  bench.then_do([&bench, plane]() {
    const ExactTotals& totals = plane->totals();
    char text[200];
    snprintf(text, sizeof text,
             "exact match: %llu inserts succeeded, %llu failed, %llu undecided, %llu deletes, "
             "%llu batches",
             static_cast<unsigned long long>(totals.inserted),
             static_cast<unsigned long long>(totals.failed),
             static_cast<unsigned long long>(totals.unknown),
             static_cast<unsigned long long>(totals.deleted),
             static_cast<unsigned long long>(totals.batches));
    bench.log(text);
  });
}

// A new item under one of the exact-match profiles
ExactItem new_item(Bench& bench, ExactPlane& plane, const ExactSetup& setup, int profile) {
  for (int tries = 0; tries < 100; tries++) {
    ExactItem item = plane.make_item(profile, exact_result(bench));
    item.probe.vrf = setup.vrfs[bench.random(setup.vrfs.size())];
    if (plane.state(item.key) == Model::kExactAbsent) return item;
  }
  throw std::runtime_error("test: no new exact-match key found");
}

int exact_profile(Bench& bench, bool singles_only) {
  static const int kSingles[] = {0, 1, 4};
  static const int kAll[] = {0, 1, 2, 3, 4, 5};
  return singles_only ? kSingles[bench.random(3)] : kAll[bench.random(6)];
}

// Probes of inserted keys, their twins, and random keys
Bench::KeySource exact_source(Bench& bench, ExactPlane& plane, std::shared_ptr<ExactSetup> setup,
                              std::shared_ptr<std::vector<ExactItem>> focus) {
  return [&bench, &plane, setup, focus](int lane, Key& key) {
    if (focus && !focus->empty() && bench.chance(0.85)) {
      key = plane.probe((*focus)[bench.random(focus->size())]);
    } else {
      plane.aimed_key(lane, key, 0.7);
      if (!plane.items().empty() && bench.chance(0.1)) key.profile ^= 1;
    }
    if (bench.chance(0.7)) key.vrf = setup->vrfs[bench.random(setup->vrfs.size())];
    return true;
  };
}

// Batches of up to `per_batch` new keys until `cost` slots are taken or an
// insert fails. Doubles cost two slots.
void fill_exact(Bench& bench, ExactPlane& plane, std::shared_ptr<ExactSetup> setup, double fill,
                bool singles_only, int per_batch) {
  auto cost = std::make_shared<int>(0);
  bench.then([&bench, &plane, setup, fill, singles_only, per_batch, cost]() {
    int target = static_cast<int>(fill * plane.slots());
    if (*cost >= target) return true;
    if (plane.totals().failed || plane.totals().unknown) {
      throw std::runtime_error("test: an insert failed while filling to " +
                               std::to_string(static_cast<int>(fill * 100)) + "%");
    }
    if (bench.stream_backlog() > 200) return false;
    int writes = 0;
    for (int i = 0; i < per_batch && *cost < target; i++) {
      int profile = exact_profile(bench, singles_only);
      int slots = setup->profiles[profile].wide ? 2 : 1;
      if (writes + slots > kMaxInPlace) break;
      plane.insert(new_item(bench, plane, *setup, profile));
      writes += slots;
      *cost += slots;
    }
    plane.commit();
    return false;
  });
  bench.wait_completions();
}

namespace {

// top_em: random batches of inserts, rewrites and deletes on both lanes,
// with in-place writes beside them and backpressure on the results
void test_em(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  bench.set_min_results(8000);
  bench.set_rate(0.3 + 0.1 * static_cast<double>(bench.random(7)),
                 1 + static_cast<int>(bench.random(32)));
  bench.set_backpressure(0.6 + 0.1 * static_cast<double>(bench.random(4)),
                         1 + static_cast<int>(bench.random(30)));
  bench.set_update_gaps(0.1);
  bench.set_key_source(exact_source(bench, *plane, setup, nullptr));
  open_exact(bench, *plane, setup);
  fill_exact(bench, *plane, setup, 0.2, false, 8);
  bench.then_do([&bench]() { bench.set_keys(true); });

  for (int round = 0; round < 80; round++) {
    bench.then([&bench]() { return bench.stream_backlog() < 300; });
    bench.then_do([&bench, plane, setup]() {
      int messages = 1 + static_cast<int>(bench.random(6));
      auto present = plane->present();
      for (int m = 0; m < messages; m++) {
        if (plane->writes_max() + 2 > kMaxInPlace - 2) break;
        int choice = static_cast<int>(bench.random(10));
        if (choice < 4 || present.empty()) {
          plane->insert(new_item(bench, *plane, *setup, exact_profile(bench, false)));
        } else if (choice < 6) {
          ExactItem item = present[bench.random(present.size())];
          if (plane->state(item.key) != Model::kExactPresent) continue;
          item.result = exact_result(bench);
          plane->insert(item);
        } else if (choice < 9) {
          const ExactItem& item = present[bench.random(present.size())];
          plane->remove(item.key);
        } else {
          ExactItem absent = plane->make_item(0, 0);
          plane->remove(absent.key);
        }
      }
      if (bench.chance(0.3)) bench.word(kTabAdj, static_cast<int>(bench.random(16)),
                                        word_of(bench.next()), true);
      plane->commit();
    });
    bench.wait_cycles(50 + static_cast<int>(bench.random(300)));
    if (bench.chance(0.1)) bench.wait_completions();
  }
  bench.wait_cycles(600);
  close_exact(bench, plane);
}

}  // namespace

// Present keys of one width, in no particular order
std::vector<ExactItem> present_of(ExactPlane& plane, bool wide) {
  std::vector<ExactItem> found;
  for (const auto& item : plane.present()) {
    if (item.key.wide == (wide ? 1 : 0)) found.push_back(item);
  }
  return found;
}

// The keys whose hash slots meet the new key's slots, then theirs: the
// entries a walk for `key` can move first
std::vector<ExactItem> neighbours(ExactPlane& plane, const ExactKey& key, int depth) {
  std::set<std::pair<int, int>> slots;
  for (int table = 0; table < 4; table++) slots.insert({table, plane.index(key, table)});
  std::vector<ExactItem> found;
  std::set<ExactKey> seen;
  auto present = plane.present();
  for (int level = 0; level < depth; level++) {
    std::set<std::pair<int, int>> next;
    for (const auto& item : present) {
      if (item.key.wide || seen.count(item.key)) continue;
      bool meets = false;
      for (int table = 0; table < 4 && !meets; table++) {
        meets = slots.count({table, plane.index(item.key, table)}) != 0;
      }
      if (!meets) continue;
      seen.insert(item.key);
      found.push_back(item);
      for (int table = 0; table < 4; table++) next.insert({table, plane.index(item.key, table)});
    }
    slots = next;
  }
  return found;
}

// Places of `items` in lane 0, one after the other
void locate_all(Bench& bench, std::shared_ptr<ExactPlane> plane,
                std::shared_ptr<std::vector<ExactItem>> items,
                std::shared_ptr<std::vector<ExactPlace>> places) {
  auto done = std::make_shared<bool>(false);
  bench.then_do([plane, items, places, done]() {
    places->clear();
    auto step = std::make_shared<std::function<void()>>();
    *step = [plane, items, places, done, step]() {
      if (places->size() == items->size()) {
        *done = true;
        return;
      }
      plane->locate((*items)[places->size()].key, [places, step](const ExactPlace& place) {
        places->push_back(place);
        (*step)();
      });
    };
    (*step)();
  });
  bench.then([done]() { return *done; });
}

namespace {

// top_em_moves: inserts at high fill under heavy key load on both lanes,
// aimed at the entries the walk can move, at kick-out bounds 10, 2, 1 and 0.
// The walk's reads and moves need cycles that keys leave free, so the key
// stream leaves short gaps.
void test_em_moves(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  bench.set_min_results(20000);
  bench.set_max_cycles(2000000);
  bench.set_rate(0.9, 16);
  bench.set_key_source(exact_source(bench, *plane, setup, focus));
  open_exact(bench, *plane, setup);
  fill_exact(bench, *plane, setup, 0.88 + 0.01 * static_cast<double>(bench.random(5)), true, 16);
  bench.then_do([&bench]() { bench.set_keys(true); });

  // The first rounds at bound 10 locate the first ring of neighbours before
  // and after the insert, so that the test can tell that entries did move
  auto aimed = std::make_shared<int>(0);
  auto moved = std::make_shared<int>(0);
  for (int bound : {10, 2, 1, 0}) {
    bench.then_do([&bench, bound]() {
      bench.log("kick-out bound " + std::to_string(bound));
      bench.axi_write(kRegKickBound, static_cast<uint32_t>(bound));
    });
    for (int round = 0; round < 10; round++) {
      bool watch = bound == 10 && round < 8;
      auto item = std::make_shared<ExactItem>();
      auto ring = std::make_shared<std::vector<ExactItem>>();
      auto before = std::make_shared<std::vector<ExactPlace>>();
      auto after = std::make_shared<std::vector<ExactPlace>>();
      bench.then_do([&bench, plane, setup, focus, item, ring]() {
        *item = new_item(bench, *plane, *setup, exact_profile(bench, true));
        *ring = neighbours(*plane, item->key, 1);
        *focus = neighbours(*plane, item->key, 2);
        focus->push_back(*item);
      });
      if (watch) locate_all(bench, plane, ring, before);
      bench.wait_cycles(80);
      bench.then_do([&bench, plane, item]() {
        plane->insert(*item);
        plane->commit();
      });
      bench.wait_completions();
      bench.wait_cycles(150);
      if (watch) locate_all(bench, plane, ring, after);
      // The key just inserted, when it failed, must not stay in the focus
      bench.then_do([&bench, focus, aimed, moved, ring, before, after, watch]() {
        (*aimed) += static_cast<int>(focus->size());
        focus->clear();
        if (!watch) return;
        int count = 0;
        for (size_t i = 0; i < ring->size(); i++) {
          const ExactPlace& old_place = (*before)[i];
          const ExactPlace& new_place = (*after)[i];
          if (old_place.found != new_place.found || old_place.table != new_place.table) count++;
        }
        bench.log("entries of the first ring that moved: " + std::to_string(count) + " of " +
                  std::to_string(ring->size()));
        *moved += count;
      });
    }
  }
  bench.then_do([&bench, aimed, moved]() {
    bench.log("lookups aimed at " + std::to_string(*aimed) + " keys a walk could move");
    if (*moved == 0) bench.fail("no entry was seen to move in the watched inserts");
  });
  close_exact(bench, plane);
}

// Two double-width keys that share half 0, two that share half 1, and a key
// with a shared half that was never inserted
void shared_halves(Bench& bench, ExactPlane& plane, ExactSetup& setup,
                   std::vector<ExactItem>& focus) {
  int profile = 2;
  const ExactProfile& spec = setup.profiles[profile];
  ExactItem first = new_item(bench, plane, setup, profile);

  // Header bytes that do not feed the kept half are redrawn
  std::array<bool, kHeaderBytes> feeds_top{};
  for (int j = 0; j < 20; j++) {
    if (spec.select[j] < kHeaderBytes && spec.mask[j]) feeds_top[spec.select[j]] = true;
  }
  auto variant = [&](const ExactItem& base, bool keep_top) {
    for (int tries = 0; tries < 200; tries++) {
      Key probe = base.probe;
      for (int i = 0; i < kHeaderBytes; i++) {
        if (feeds_top[i] != keep_top) probe.header[i] = static_cast<uint8_t>(bench.next());
      }
      ExactItem item = plane.item_from(probe, exact_result(bench));
      bool top_same = std::equal(item.key.bytes.begin(), item.key.bytes.begin() + 20,
                                 base.key.bytes.begin());
      bool low_same = std::equal(item.key.bytes.begin() + 20, item.key.bytes.end(),
                                 base.key.bytes.begin() + 20);
      if (top_same == keep_top && low_same != keep_top &&
          plane.state(item.key) == Model::kExactAbsent) {
        return item;
      }
    }
    throw std::runtime_error("test: no double-width key sharing a half found");
  };

  ExactItem same_top = variant(first, true);
  ExactItem same_low = variant(first, false);
  ExactItem never = variant(first, true);
  plane.insert(first);
  plane.insert(same_top);
  plane.insert(same_low);
  focus = {first, same_top, same_low, never};
}

// top_em_batch: batches whose messages meet at 85 to 95% fill
void test_em_batch(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  bench.set_min_results(15000);
  bench.set_max_cycles(3000000);
  bench.set_rate(0.8, 64);
  bench.set_backpressure(0.8, 12);
  bench.set_key_source(exact_source(bench, *plane, setup, focus));
  open_exact(bench, *plane, setup);
  double fill = 0.85 + 0.01 * static_cast<double>(bench.random(10));
  fill_exact(bench, *plane, setup, fill, true, 16);
  bench.then_do([&bench, fill]() {
    bench.log("filled to " + std::to_string(static_cast<int>(fill * 100)) + "% of the slots");
    bench.set_keys(true);
  });

  // Delete then insert a present key with a new result, and insert then
  // delete a new key, in one batch
  for (int round = 0; round < 6; round++) {
    bench.then_do([&bench, plane, setup, focus]() {
      auto present = plane->present();
      ExactItem again = present[bench.random(present.size())];
      ExactItem fresh = new_item(bench, *plane, *setup, exact_profile(bench, false));
      again.result = exact_result(bench);
      *focus = {again, fresh};
      if (bench.chance(0.5)) {
        plane->remove(again.key);
        plane->insert(again);
        plane->insert(fresh);
        plane->remove(fresh.key);
      } else {
        plane->insert(fresh);
        plane->remove(fresh.key);
        plane->remove(again.key);
        plane->insert(again);
      }
      plane->commit();
    });
    bench.wait_completions();
    bench.wait_cycles(300);
  }

  // An aborted batch after moves: new keys at high fill, then a malformed
  // message. Nothing of the batch may show, before or after its commit.
  for (int round = 0; round < 4; round++) {
    bench.then_do([&bench, plane, setup, focus]() {
      focus->clear();
      for (int i = 0; i < 4; i++) {
        ExactItem item = new_item(bench, *plane, *setup, exact_profile(bench, true));
        auto near = neighbours(*plane, item.key, 1);
        focus->insert(focus->end(), near.begin(), near.end());
        focus->push_back(item);
        plane->insert(item);
      }
      auto present = plane->present();
      plane->remove(present[bench.random(present.size())].key);
      std::vector<Beat> bad;
      Beat header;
      header.data = msg_header(7 + static_cast<int>(bench.random(9)), kTabAdj, 0, 0, 0);
      bad.push_back(header);
      Beat body;
      body.data = bench.next();
      body.last = true;
      bad.push_back(body);
      bench.inject(bad, kErrKind, header.data);
      plane->commit();
    });
    bench.wait_completions();
    bench.wait_cycles(400);
  }

  // Two doubles that share a half
  bench.then_do([&bench, plane, setup, focus]() {
    shared_halves(bench, *plane, *setup, *focus);
    plane->commit();
  });
  bench.wait_completions();
  bench.wait_cycles(1500);

  // A class limit: two more keys of class 3 fit, the next two fail, and a
  // delete in the same batch makes room for one
  bench.then_do([&bench, plane, setup, focus]() {
    int count = 0;
    for (const auto& item : plane->present()) count += item.key.key_class == 3 ? 1 : 0;
    bench.log("class 3 limit at " + std::to_string(count + 2) + " keys");
    plane->class_limit(3, count + 2, true);
    focus->clear();
    for (int i = 0; i < 4; i++) {
      ExactItem item = new_item(bench, *plane, *setup, 4);
      focus->push_back(item);
      plane->insert(item, i < 2 ? 1 : 0);
      plane->commit();
    }
    auto present = present_of(*plane, false);
    for (const auto& item : present) {
      if (item.key.key_class != 3) continue;
      plane->remove(item.key);
      ExactItem fresh = new_item(bench, *plane, *setup, 4);
      focus->push_back(fresh);
      plane->insert(fresh, 1);
      plane->commit();
      break;
    }
    plane->class_limit(3, 0, false);
  });
  bench.wait_completions();
  bench.wait_cycles(800);

  // The stash: with no moves allowed, new keys go to the stash once their
  // four slots are taken, until it is full and an insert fails
  // The hook is set when the phase starts, so that the class limit's expected
  // failures above are not counted
  auto stash_fails = std::make_shared<int>(0);
  bench.then_do([&bench, plane, stash_fails]() {
    plane->on_failure([stash_fails](const ExactItem&) { (*stash_fails)++; });
    bench.axi_write(kRegKickBound, 0);
  });
  bench.then([&bench, plane, setup, focus, stash_fails]() {
    if (*stash_fails > 0) return true;
    if (plane->any_open() || bench.stream_backlog() > 0) return false;
    ExactItem item = new_item(bench, *plane, *setup, exact_profile(bench, true));
    focus->push_back(item);
    if (focus->size() > 40) focus->erase(focus->begin());
    plane->insert(item);
    plane->commit();
    return false;
  });
  auto used = std::make_shared<int>(-1);
  bench.wait_drained();
  bench.then_do([&bench, plane, used]() {
    plane->count_stash(0, [used](int count) { *used = count; });
  });
  bench.then([used]() { return *used >= 0; });
  bench.then_do([&bench, used]() {
    bench.log("stash entries valid in lane 0 at the failed insert: " + std::to_string(*used));
    if (*used != kStashEntries) {
      bench.fail("an insert failed with " + std::to_string(*used) + " of 64 stash entries used");
    }
    bench.set_keys(true);
  });
  bench.wait_cycles(1000);

  // Deleting keys frees a slot or a stash entry for each, so the first of
  // them fits again once the deleting commit's record is out, with no moves
  auto freed = std::make_shared<std::vector<ExactItem>>();
  bench.then_do([&bench, plane, focus, freed]() {
    for (size_t i = 2; i <= focus->size() && freed->size() < 4; i++) {
      const ExactItem& item = (*focus)[focus->size() - i];
      if (plane->state(item.key) != Model::kExactPresent) continue;
      freed->push_back(item);
      plane->remove(item.key);
    }
    plane->commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, freed]() {
    // Only the first is sure to fit: it may take a slot another one freed
    for (size_t i = 0; i < freed->size(); i++) {
      (*freed)[i].result = exact_result(bench);
      plane->insert((*freed)[i], i == 0 ? 1 : -1);
      plane->commit();
    }
  });
  bench.wait_completions();
  bench.then_do([&bench]() { bench.axi_write(kRegKickBound, 10); });
  bench.wait_cycles(1000);
  close_exact(bench, plane);
}

// Keys of both lanes, or of one lane alone while `only` is 0 or 1
Bench::KeySource lane_source(Bench::KeySource source, std::shared_ptr<int> only) {
  return [source, only](int lane, Key& key) {
    if (*only >= 0 && lane != *only) return false;
    return source(lane, key);
  };
}

// Both lanes' copies of a slot, valid or cleared. Indirect reads share
// IND_CTRL, so each starts when the one before has returned.
void expect_slot(Bench& bench, std::shared_ptr<ExactPlane> plane, int table, int index,
                 bool valid, const std::string& what, int lane = 0) {
  plane->read_entry(lane, table, index, [&bench, plane, table, index, valid, what, lane](
                                            const Word& entry, uint32_t) {
    if ((entry.get(160, 1) != 0) != valid) {
      bench.fail(what + ": table " + std::to_string(table) + " slot " + std::to_string(index) +
                 " in lane " + std::to_string(lane) + (valid ? " cleared" : " still valid"));
    }
    if (lane + 1 < kLanes) expect_slot(bench, plane, table, index, valid, what, lane + 1);
  });
}

}  // namespace

// The class count as the model has it: a limit one above it lets exactly one
// more key of the class in
void check_class_count(Bench& bench, std::shared_ptr<ExactPlane> plane,
                       std::shared_ptr<ExactSetup> setup, std::shared_ptr<ExactItem> of) {
  bench.then_do([&bench, plane, setup, of]() {
    int key_class = of->key.key_class;
    int profile = -1;
    for (int candidate = 0; candidate < 6 && profile < 0; candidate++) {
      if (setup->profiles[candidate].key_class == key_class) profile = candidate;
    }
    int count = bench.model().em_class_count(key_class);
    bench.log("class " + std::to_string(key_class) + " count " + std::to_string(count) +
              ", limit set at " + std::to_string(count + 1));
    plane->class_limit(key_class, count + 1, true);
    for (int i = 0; i < 2; i++) {
      plane->insert(new_item(bench, *plane, *setup, profile), i == 0 ? 1 : 0);
      plane->commit();
    }
    plane->class_limit(key_class, 0, false);
  });
  bench.wait_completions();
}

namespace {

struct DamageCase {
  std::array<bool, kLanes> lanes{};
  bool wide = false;
  int keys_lane = -1;  // lane that takes keys during the repair, -1 for none
};

// One damaged slot: find a key's slot, flip two bits of its first data
// segment in one lane or both, look up the keys that read it, repair it,
// check the slots, the log and the class count, then insert the key again
// (a rewrite when the repair kept it)
void exact_damage(Bench& bench, std::shared_ptr<ExactPlane> plane,
                  std::shared_ptr<ExactSetup> setup, std::shared_ptr<std::vector<ExactItem>> focus,
                  std::shared_ptr<int> only, const DamageCase& damage) {
  auto target = std::make_shared<ExactItem>();
  auto place = std::make_shared<ExactPlace>();
  auto located = std::make_shared<bool>(false);
  auto punts = std::make_shared<std::array<uint64_t, kLanes>>();
  bool both = damage.lanes[0] && damage.lanes[1];
  bool wide = damage.wide;

  bench.then([&bench, plane, target, place, located, wide]() {
    if (!bench.axi_idle()) return false;
    if (place->found) return true;
    if (*located) *located = false;
    auto candidates = present_of(*plane, wide);
    if (candidates.empty()) throw std::runtime_error("test: no key to damage");
    *target = candidates[bench.random(candidates.size())];
    plane->locate(target->key, [place, located](const ExactPlace& seen) {
      *place = seen;
      *located = true;
    });
    return false;
  });
  bench.wait_drained();
  bench.then_do([&bench, plane, target, place, focus, punts, damage]() {
    std::string lanes = damage.lanes[0] && damage.lanes[1]
                            ? "both lanes"
                            : "lane " + std::to_string(damage.lanes[1] ? 1 : 0);
    std::string text = "damaging table " + std::to_string(place->table) + " slot " +
                       std::to_string(place->index) + " in " + lanes +
                       (damage.wide ? " (double-width key)" : " (single-width key)");
    text += damage.keys_lane < 0 ? ", keys stopped for the repair"
                                 : ", keys in lane " + std::to_string(damage.keys_lane) +
                                       " alone for the repair";
    bench.log(text);
    bench.axi_write(kRegEccLog, 1u << 31);
    bench.axi_write(kRegIrqStatus, 0xC);
    Word mask;
    mask.set(3, 1, 1);
    mask.set(41, 1, 1);
    for (int lane = 0; lane < kLanes; lane++) {
      if (!damage.lanes[lane]) continue;
      bench.store().flip({lane, kTabExact, (place->table << 14) | place->index, 0}, mask,
                         bench.current_epoch());
    }
    for (int lane = 0; lane < kLanes; lane++) (*punts)[lane] = bench.model().punts(lane);

    // Every key whose slot in that table is the damaged one reads it
    focus->clear();
    focus->push_back(*target);
    for (const auto& item : plane->items()) {
      if (plane->index(item.key, place->table) == place->index) focus->push_back(item);
    }
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0; });
  bench.wait_cycles(4);
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(1500);
  bench.then_do([&bench, punts, damage]() {
    for (int lane = 0; lane < kLanes; lane++) {
      uint64_t seen = bench.model().punts(lane) - (*punts)[lane];
      bench.log("lane " + std::to_string(lane) + " punts expected while the slot was damaged: " +
                std::to_string(seen));
      if (damage.lanes[lane] && seen < 10) {
        bench.fail("only " + std::to_string(seen) + " keys of lane " + std::to_string(lane) +
                   " read the damaged slot");
      }
    }
  });

  // With keys in one lane alone, the other lane answers the quad read first
  bench.then_do([&bench, only, damage]() {
    if (damage.keys_lane < 0) {
      bench.set_keys(false);
    } else {
      *only = damage.keys_lane;
      bench.set_rate(0.9, 256);
    }
  });
  bench.then([&bench, damage]() { return damage.keys_lane >= 0 || bench.keys_idle(); });
  bench.then_do([&bench, plane, target, place]() {
    plane->repair(place->table, place->index, &target->key);
    plane->commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, only]() {
    *only = -1;
    bench.set_rate(0.7, 16);
    bench.set_keys(true);
  });
  bench.wait_cycles(1000);

  // The first uncorrectable error is a lookup in a damaged lane
  bench.then_do([&bench, place, damage, both]() {
    uint32_t expected = (1u << 31) | (kTabExact << 25) |
                        static_cast<uint32_t>((place->table << 14) | place->index);
    bench.axi_read(kRegEccLog, [&bench, expected, damage, both](uint32_t log) {
      int lane = static_cast<int>((log >> 30) & 1);
      if ((log & ~(1u << 30)) != expected || !damage.lanes[lane]) {
        char text[160];
        snprintf(text, sizeof text,
                 "ECC_LOG after a damaged exact-match slot: expected 0x%08x%s, seen 0x%08x",
                 expected | (both || damage.lanes[0] ? 0 : 1u << 30),
                 both ? " with either lane" : "", log);
        bench.fail(text);
      }
    });
    bench.axi_read(kRegIrqStatus, [&bench](uint32_t status) {
      if (!(status & 4)) bench.fail("IRQ_STATUS uncorrectable bit clear after a damaged slot");
    });
  });

  // A clean read keeps the entry, an uncorrectable one clears the slot alone
  bench.then_do([&bench, plane, place, both]() {
    expect_slot(bench, plane, place->table, place->index, !both,
                both ? "slot repaired unread" : "repaired slot");
  });
  bench.wait_drained();
  if (wide) {
    bench.then_do([&bench, plane, place, both]() {
      expect_slot(bench, plane, place->partner_table, place->partner_index, true,
                  both ? "partner of a slot repaired unread" : "partner of a repaired half");
    });
    bench.wait_drained();
  }
  check_class_count(bench, plane, setup, target);

  // The partner left behind reads clean and takes the class count down
  if (wide && both) {
    bench.then_do([&bench, plane, target, place]() {
      plane->repair(place->partner_table, place->partner_index, &target->key);
      plane->commit();
    });
    bench.wait_completions();
    bench.then_do([&bench, plane, place]() {
      expect_slot(bench, plane, place->partner_table, place->partner_index, false,
                  "repaired partner");
    });
    bench.wait_drained();
    check_class_count(bench, plane, setup, target);
  }

  bench.then_do([&bench, plane, target]() {
    target->result = exact_result(bench);
    plane->insert(*target);
    plane->commit();
  });
  bench.wait_completions();
  bench.wait_cycles(1000);
  bench.then_do([focus, place]() {
    focus->clear();
    *place = ExactPlace();
  });
}

// top_em_ecc: a double-bit error in an exact-match slot punts the keys that
// read it in the damaged lane. A slot damaged in one lane reads clean to the
// insert engine, and one damaged in both lanes is repaired slot by slot.
void test_em_ecc(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  auto only = std::make_shared<int>(-1);
  bench.set_min_results(8000);
  bench.set_max_cycles(1500000);
  bench.set_rate(0.7, 16);
  bench.set_key_source(lane_source(exact_source(bench, *plane, setup, focus), only));
  open_exact(bench, *plane, setup);
  fill_exact(bench, *plane, setup, 0.3, false, 8);
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(500);

  std::vector<DamageCase> cases;
  for (int wide = 0; wide < 2; wide++) {
    for (int lane = 0; lane < kLanes; lane++) {
      for (int keys = 0; keys < 2; keys++) {
        DamageCase one;
        one.lanes[lane] = true;
        one.wide = wide != 0;
        one.keys_lane = keys ? 1 - lane : -1;
        cases.push_back(one);
      }
    }
    DamageCase one;
    one.lanes = {true, true};
    one.wide = wide != 0;
    one.keys_lane = static_cast<int>(bench.random(3)) - 1;
    cases.push_back(one);
  }
  for (const auto& one : cases) exact_damage(bench, plane, setup, focus, only, one);
  close_exact(bench, plane);
}

// A single-width key of profile 0 whose slot in `table` is `index`, and
// whose table 0 slot is not `avoid` when one is given
ExactItem item_at(Bench& bench, ExactPlane& plane, const ExactSetup& setup, int table, int index,
                  int avoid = -1) {
  for (int tries = 0; tries < 200000; tries++) {
    ExactItem item = new_item(bench, plane, setup, 0);
    if (plane.index(item.key, table) != index) continue;
    if (avoid >= 0 && plane.index(item.key, 0) == avoid) continue;
    return item;
  }
  throw std::runtime_error("test: no key found for table " + std::to_string(table) + " slot " +
                           std::to_string(index));
}

// top_em_repair_stale: double-width key B sits in tables 0 and 2, and its
// table 0 half is damaged in both lanes. A repair of the table 2 half keeps
// it, and the table 0 half is then repaired alone. Key X takes that slot,
// and the repair of B's orphan table 2 half must leave X in place.
void test_em_repair_stale(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  auto wide = std::make_shared<ExactItem>();
  auto stale = std::make_shared<ExactItem>();
  auto place = std::make_shared<ExactPlace>();
  bench.set_min_results(3000);
  bench.set_max_cycles(400000);
  bench.set_rate(0.7, 16);
  bench.set_key_source(exact_source(bench, *plane, setup, focus));
  open_exact(bench, *plane, setup);

  // B's table 1 slot is taken by a key pushed out of table 0, so B takes
  // tables 0 and 2
  bench.then_do([&bench, plane, setup, wide, stale, focus]() {
    *wide = new_item(bench, *plane, *setup, 3);
    int home = plane->index(wide->key, 0);
    ExactItem second = item_at(bench, *plane, *setup, 1, plane->index(wide->key, 1), home);
    ExactItem first = item_at(bench, *plane, *setup, 0, plane->index(second.key, 0));
    *stale = item_at(bench, *plane, *setup, 0, home);
    plane->insert(first, 1);
    plane->insert(second, 1);
    plane->insert(*wide, 1);
    plane->commit();
    *focus = {*wide, *stale, first, second};
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, wide, place]() {
    plane->locate(wide->key, [place](const ExactPlace& seen) { *place = seen; });
  });
  bench.wait_drained();
  bench.then_do([&bench, plane, wide, place]() {
    char text[160];
    snprintf(text, sizeof text, "key B: half 0 in table %d slot %d, half 1 in table %d slot %d",
             place->table, place->index, place->partner_table, place->partner_index);
    bench.log(text);
    if (!place->found || place->table != 0 || place->partner_table != 2 ||
        place->index != plane->index(wide->key, 0) ||
        place->partner_index != plane->index(wide->key, 2)) {
      bench.fail("key B is not placed in tables 0 and 2");
    }
  });
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(1000);

  // B's table 0 half is damaged in both lanes, and its repair reads it
  // uncorrectable and clears that slot alone
  bench.then_do([&bench]() { bench.set_keys(false); });
  bench.then([&bench]() { return bench.keys_idle(); });
  bench.then_do([&bench, place]() {
    Word mask;
    mask.set(3, 1, 1);
    mask.set(41, 1, 1);
    for (int lane = 0; lane < kLanes; lane++) {
      bench.store().flip({lane, kTabExact, place->index, 0}, mask, bench.current_epoch());
    }
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0; });
  bench.wait_cycles(4);
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(1000);
  bench.then_do([&bench, plane, wide, place]() {
    plane->repair(2, place->partner_index, &wide->key);
    plane->expect_damage(1);
    plane->expect_alone(0);
    plane->commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, place]() {
    expect_slot(bench, plane, 2, place->partner_index, true, "B's half with its partner unread");
  });
  bench.wait_drained();
  bench.then_do([&bench, plane, wide, place]() {
    plane->repair(0, place->index, &wide->key);
    plane->commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, place]() {
    expect_slot(bench, plane, 0, place->index, false, "B's half repaired unread");
  });
  bench.wait_drained();
  bench.then_do([&bench, plane, place]() {
    expect_slot(bench, plane, 2, place->partner_index, true, "B's half left in table 2");
  });
  bench.wait_drained();

  // X is published in the slot that B's table 2 half still names
  bench.then_do([&bench, plane, stale]() {
    plane->insert(*stale, 1);
    plane->commit();
  });
  bench.wait_completions();
  bench.wait_cycles(1000);
  bench.then_do([&bench, plane, place]() {
    expect_slot(bench, plane, 0, place->index, true, "key X");
  });
  bench.wait_drained();

  // The repair of B's table 2 half reads clean, follows its link to X and
  // clears the half as an orphan
  bench.then_do([&bench]() { bench.set_keys(false); });
  bench.then([&bench]() { return bench.keys_idle(); });
  bench.then_do([&bench, plane, wide, place]() {
    plane->repair(2, place->partner_index, &wide->key);
    plane->expect_alone(1);
    plane->commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, place]() {
    expect_slot(bench, plane, 2, place->partner_index, false, "B's half repaired");
  });
  bench.wait_drained();
  bench.then_do([&bench, plane, place]() {
    expect_slot(bench, plane, 0, place->index, true, "key X after the repair of B's table 2 half");
  });
  bench.wait_drained();
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(1500);
  close_exact(bench, plane);
}

// top_reset_busy: reset while the insert engine walks at high fill, then
// the tables again from zero. The last round fills with both widths and
// resets while double-width keys are inserted.
void test_reset_busy(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  bench.set_min_results(4000);
  bench.set_max_cycles(2000000);
  bench.set_rate(0.8, 32);
  bench.set_backpressure(0.8, 10);
  bench.set_key_source(exact_source(bench, *plane, setup, nullptr));
  bench.on_reset([plane]() { plane->reset(); });
  open_exact(bench, *plane, setup);

  for (int round = 0; round < 3; round++) {
    bool doubles = round == 2;
    fill_exact(bench, *plane, setup, doubles ? 0.3 : round == 0 ? 0.9 : 0.85, !doubles, 16);
    bench.then_do([&bench]() { bench.set_keys(true); });
    bench.wait_cycles(300);
    bench.then_do([&bench, plane, setup, doubles]() {
      for (int i = 0; i < 8; i++) {
        int profile = doubles && i % 2 == 0 ? 2 + static_cast<int>(bench.random(2))
                                            : exact_profile(bench, true);
        plane->insert(new_item(bench, *plane, *setup, profile));
      }
      plane->commit();
    });
    bench.then([&bench]() { return bench.stream_backlog() <= 1; });
    bench.wait_cycles(static_cast<int>(bench.random(40)));
    bench.then_do([&bench]() {
      bench.log("reset with the insert engine busy");
      bench.request_reset(1 + static_cast<int>(bench.random(4)));
    });
    bench.wait_cycles(2);
    bench.then([&bench]() { return bench.init_done(); });
    bench.then_do([&bench]() { bench.set_keys(false); });
    bench.then([&bench]() { return bench.keys_idle(); });
    open_exact(bench, *plane, setup);
    bench.then_do([&bench]() { bench.set_keys(true); });
    bench.wait_cycles(800);
  }
  close_exact(bench, plane);
}

// Figures of a fill run
struct FillRun {
  int singles = 0;  // keys placed
  int doubles = 0;
  bool failed = false;
  bool undecided = false;
  int stash = -1;       // valid in lane 0 once every batch is done
  int stash_used = -1;  // STASH_USED when the failed insert's record was read
};

// em_fill_single, em_fill_double, em_fill_mixed: new keys at the default
// bound until the first failed insert, 16 slots a batch up to 80% and one
// key a batch from there
void test_em_fill(Bench& bench, int mode) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto run = std::make_shared<FillRun>();
  bench.set_min_results(2000);
  bench.set_max_cycles(60000000);
  bench.set_rate(0.05, 4);
  bench.set_key_source(exact_source(bench, *plane, setup, nullptr));
  open_exact(bench, *plane, setup);
  plane->on_failure([&bench, plane, run](const ExactItem& item) {
    if (!run->failed) {
      bench.axi_read(kRegStashUsed, [run](uint32_t value) {
        run->stash_used = static_cast<int>(value & 0x7F);
      });
    }
    run->failed = true;
    run->undecided = plane->totals().unknown > 0;
    (item.key.wide ? run->doubles : run->singles)--;
  });
  bench.then_do([&bench]() { bench.set_keys(true); });

  auto cost = std::make_shared<int>(0);
  bench.then([&bench, plane, setup, run, cost, mode]() {
    if (run->failed) return true;
    bool bulk = *cost < 0.8 * plane->slots();
    if (plane->any_open() && (!bulk || bench.stream_backlog() > 400)) return false;
    int writes = 0;
    int keys = bulk ? 16 : 1;
    for (int i = 0; i < keys; i++) {
      bool wide = mode == 1 || (mode == 2 && bench.chance(0.5));
      int profile = wide ? 2 : 0;
      int slots = wide ? 2 : 1;
      if (writes + slots > kMaxInPlace) break;
      plane->insert(new_item(bench, *plane, *setup, profile));
      writes += slots;
      *cost += slots;
      (wide ? run->doubles : run->singles)++;
    }
    plane->commit();
    return false;
  });
  bench.wait_drained();
  bench.then_do([&bench, plane, run]() {
    plane->count_stash(0, [run](int count) { run->stash = count; });
  });
  bench.then([run]() { return run->stash >= 0 && run->stash_used >= 0; });
  bench.then_do([&bench, plane, run, mode]() {
    static const char* kNames[] = {"single-width", "double-width", "mixed"};
    int slots = plane->slots();
    int keys = run->singles + run->doubles;
    int demand = run->singles + 2 * run->doubles;
    // Stash keys hold no slot. Which stash keys are doubles is not known in
    // the mixed run, so its table fill is given as a range.
    int stash_doubles_max = std::min(run->stash, run->doubles);
    int stash_doubles_min = std::max(0, run->stash - run->singles);
    double fill_low = static_cast<double>(demand - run->stash - stash_doubles_max) / slots;
    double fill_high = static_cast<double>(demand - run->stash - stash_doubles_min) / slots;
    char text[500];
    snprintf(text, sizeof text,
             "exact-match fill (%s), %d slots, kick-out bound 10: first failed insert after %d "
             "keys (%d single, %d double)%s, stash %d of 64 when it was reported (STASH_USED), "
             "%d of 64 valid in lane 0 at the end, table fill %.2f%% to %.2f%%",
             kNames[mode], slots, keys, run->singles, run->doubles,
             run->undecided ? " with a batch undecided" : "", run->stash_used, run->stash,
             100.0 * fill_low, 100.0 * fill_high);
    bench.log(text);
    // With no class limit an insert fails only on a full stash, and no
    // entry is freed after it
    if (run->stash_used != kStashEntries || run->stash != kStashEntries) {
      bench.fail("the first insert failed with the stash not full");
    }
    if (mode == 0 && fill_high < 0.9) bench.fail("single-width fill below the 90% target");
  });
  bench.wait_cycles(300);
  close_exact(bench, plane);
}

}  // namespace

bool run_exact_test(Bench& bench, const std::string& name) {
  if (name == "em") return test_em(bench), true;
  if (name == "em_moves") return test_em_moves(bench), true;
  if (name == "em_batch") return test_em_batch(bench), true;
  if (name == "em_ecc") return test_em_ecc(bench), true;
  if (name == "em_repair_stale") return test_em_repair_stale(bench), true;
  if (name == "reset_busy") return test_reset_busy(bench), true;
  if (name == "em_fill_single") return test_em_fill(bench, 0), true;
  if (name == "em_fill_double") return test_em_fill(bench, 1), true;
  if (name == "em_fill_mixed") return test_em_fill(bench, 2), true;
  if (run_exact_walk_test(bench, name)) return true;
  if (run_exact_damage_test(bench, name)) return true;
  if (run_exact_over_test(bench, name)) return true;
  return false;
}

}  // namespace ar
