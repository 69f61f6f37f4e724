// Top-level tests of exact-match batches whose writes go past 16

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>

#include "ar_bench.h"
#include "ar_em.h"
#include "ar_tests_em.h"

namespace ar {

namespace {

constexpr int kOneClass = 0;  // profile 0, single width
constexpr int kTableCount = 4;
constexpr int kStashEntries = 64;

// Both lanes' copies of the slots read, and the stash valid counts
struct Census {
  std::vector<std::pair<int, int>> slots;
  std::array<std::map<std::pair<int, int>, Word>, kLanes> entries;
  std::array<int, kLanes> stash{{-1, -1}};
  std::set<ExactKey> in_two;  // present keys seen in two slots of a lane
};

std::string key_text(const ExactKey& key) {
  char text[64];
  snprintf(text, sizeof text, "key %02x%02x%02x%02x%02x%02x class %d", key.bytes[0], key.bytes[1],
           key.bytes[2], key.bytes[3], key.bytes[4], key.bytes[5], key.key_class);
  return text;
}

bool holds(const Word& entry, const ExactKey& key) {
  if (!entry.get(160, 1) || static_cast<int>(entry.get(161, 2)) != key.key_class ||
      static_cast<int>(entry.get(163, 1)) != key.wide) {
    return false;
  }
  Word half0 = ExactPlane::key_word(key);
  for (int bit = 0; bit < 160; bit += 32) {
    if (entry.get(bit, 32) != half0.get(136 + bit, 32)) return false;
  }
  return true;
}

// Indirect reads of every slot in `census->slots`, lane 0 then lane 1, and
// of the stash valid bits. Keys keep flowing meanwhile.
void read_census(Bench& bench, std::shared_ptr<ExactPlane> plane, std::shared_ptr<Census> census) {
  auto done = std::make_shared<bool>(false);
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([plane, census, done]() {
    for (auto& lane : census->entries) lane.clear();
    census->stash = {-1, -1};
    auto step = std::make_shared<std::function<void(size_t)>>();
    *step = [plane, census, done, step](size_t at) {
      size_t count = census->slots.size();
      if (at == kLanes * count) {
        plane->count_stash(0, [plane, census, done](int zero) {
          census->stash[0] = zero;
          plane->count_stash(1, [census, done](int one) {
            census->stash[1] = one;
            *done = true;
          });
        });
        return;
      }
      int lane = static_cast<int>(at / count);
      auto slot = census->slots[at % count];
      plane->read_entry(lane, slot.first, slot.second,
                        [census, step, at, lane, slot](const Word& entry, uint32_t) {
                          census->entries[lane][slot] = entry;
                          (*step)(at + 1);
                        });
    };
    (*step)(0);
  });
  bench.then([done]() { return *done; });
}

void all_slots(ExactPlane& plane, Census& census) {
  census.slots.clear();
  for (int table = 0; table < kTableCount; table++) {
    for (int index = 0; index < (1 << plane.log2()); index++) census.slots.push_back({table, index});
  }
}

void slots_of(ExactPlane& plane, const std::vector<ExactItem>& items, Census& census) {
  std::set<std::pair<int, int>> found;
  for (const auto& item : items) {
    for (int table = 0; table < kTableCount; table++) found.insert({table, plane.index(item.key, table)});
  }
  census.slots.assign(found.begin(), found.end());
}

// Every present key sits in exactly one of its slots in each lane, the same
// slot in both, or in the stash, where the valid counts add up. Absent keys
// and stray entries hold no slot that was read.
void check_census(Bench& bench, std::shared_ptr<ExactPlane> plane, std::shared_ptr<Census> census,
                  std::shared_ptr<std::vector<ExactItem>> absent, const std::string& when) {
  bench.then_do([&bench, plane, census, absent, when]() {
    census->in_two.clear();
    auto present = plane->present();
    std::set<std::pair<int, int>> owned;
    std::array<int, kLanes> stashed{};
    int reported = 0;
    auto report = [&bench, &reported, when](const std::string& text) {
      if (reported++ < 8) bench.fail(when + ": " + text);
    };
    for (const auto& item : present) {
      std::array<int, kLanes> table{{-1, -1}};
      for (int lane = 0; lane < kLanes; lane++) {
        int copies = 0;
        for (int t = 0; t < kTableCount; t++) {
          std::pair<int, int> slot{t, plane->index(item.key, t)};
          auto entry = census->entries[lane].find(slot);
          if (entry == census->entries[lane].end()) continue;
          if (!holds(entry->second, item.key)) continue;
          owned.insert(slot);
          copies++;
          if (table[lane] < 0) table[lane] = t;
        }
        if (copies == 0) stashed[lane]++;
        if (copies > 1) {
          census->in_two.insert(item.key);
          report(key_text(item.key) + " in lane " + std::to_string(lane) +
                 ": expected one placement, seen " + std::to_string(copies) + " slots");
        }
      }
      if (table[0] != table[1]) {
        report(key_text(item.key) + ": expected the same table in both lanes, seen table " +
               std::to_string(table[0]) + " in lane 0 and " + std::to_string(table[1]) +
               " in lane 1");
      }
      plane->place_hint(item.key, table[0] >= 0);
    }
    for (const auto& item : *absent) {
      if (plane->state(item.key) != Model::kExactAbsent) continue;
      for (int lane = 0; lane < kLanes; lane++) {
        for (int t = 0; t < kTableCount; t++) {
          std::pair<int, int> slot{t, plane->index(item.key, t)};
          auto entry = census->entries[lane].find(slot);
          if (entry != census->entries[lane].end() && holds(entry->second, item.key)) {
            report(key_text(item.key) + " of an aborted batch in lane " + std::to_string(lane) +
                   ": expected absent, seen in table " + std::to_string(t) + " slot " +
                   std::to_string(slot.second));
          }
        }
      }
    }
    for (int lane = 0; lane < kLanes; lane++) {
      for (const auto& [slot, entry] : census->entries[lane]) {
        if (entry.get(160, 1) && !owned.count(slot)) {
          report("table " + std::to_string(slot.first) + " slot " + std::to_string(slot.second) +
                 " in lane " + std::to_string(lane) +
                 ": expected empty or a present key, seen a valid entry");
        }
      }
      // Keys outside the slots read may also be in the stash
      bool whole = census->slots.size() == static_cast<size_t>(kTableCount << plane->log2());
      if (((whole || present.empty()) && census->stash[lane] != stashed[lane]) || census->stash[lane] < 0 ||
          census->stash[lane] > kStashEntries) {
        report("stash entries valid in lane " + std::to_string(lane) + ": expected " +
               std::to_string(stashed[lane]) + ", seen " + std::to_string(census->stash[lane]));
      }
    }
    bench.log(when + ": " + std::to_string(present.size()) + " present keys, " +
              std::to_string(census->slots.size()) + " slots read in each lane, stash " +
              std::to_string(census->stash[0]) + " and " + std::to_string(census->stash[1]));
  });
}

// The update error log holds the commit header with code 7
void expect_code7(Bench& bench, std::shared_ptr<uint64_t> header, std::shared_ptr<int> errors) {
  bench.then_do([&bench, header, errors]() {
    bench.expect_register(kRegUpdErrCode, kErrCommitCount, "UPD_ERR_CODE");
    bench.expect_register(kRegUpdErrCount, static_cast<uint32_t>(*errors), "UPD_ERR_COUNT");
    bench.expect_register(kRegUpdErrHdrLo, static_cast<uint32_t>(*header), "UPD_ERR_HDR_LO");
    bench.expect_register(kRegUpdErrHdrHi, static_cast<uint32_t>(*header >> 32),
                          "UPD_ERR_HDR_HI");
  });
  bench.then([&bench]() { return bench.axi_idle(); });
}

uint64_t commit_header(Bench& bench) {
  std::vector<Beat> beats;
  msg_commit(beats, {}, bench.open_epoch());
  return beats.front().data;
}

// top_em_batch_over: 600 keys of one class at TABLE_SHIFT 6, then batches of
// 40 and 70 new keys that walk, with deletes behind them, which go past 16
// writes and are aborted. Every key keeps one placement, and a later batch
// of rewrites and deletes costs one write each.
void test_em_batch_over(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  auto aborted = std::make_shared<std::vector<ExactItem>>();
  auto census = std::make_shared<Census>();
  auto header = std::make_shared<uint64_t>(0);
  auto errors = std::make_shared<int>(0);
  bench.set_min_results(10000);
  bench.set_max_cycles(1500000);
  bench.set_rate(0.5, 16);
  bench.set_key_source(exact_source(bench, *plane, setup, focus));
  open_exact(bench, *plane, setup);
  bench.then_do([&bench]() {
    bench.axi_write(kRegKickBound, 10);
    bench.set_keys(true);
  });

  // 600 keys in batches of 16
  auto left = std::make_shared<int>(600);
  bench.then([&bench, plane, setup, left]() {
    if (*left == 0) return true;
    if (plane->any_open() || bench.stream_backlog() > 0) return false;
    for (int i = 0; i < 16 && *left > 0; i++, (*left)--) {
      plane->insert(new_item(bench, *plane, *setup, kOneClass), 1);
    }
    plane->commit();
    return false;
  });
  bench.wait_completions();
  bench.then_do([&bench, plane]() {
    bench.log("filled: " + std::to_string(plane->present().size()) + " keys in " +
              std::to_string(plane->slots()) + " slots");
  });

  for (int inserts : {40, 70}) {
    bench.wait_cycles(300);
    bench.then_do([&bench, plane, setup, focus, aborted, header, errors, inserts]() {
      auto present = plane->present();
      ExactItem old = present[bench.random(present.size())];
      std::vector<ExactItem> fresh;
      for (int i = 0; i < inserts; i++) fresh.push_back(new_item(bench, *plane, *setup, kOneClass));
      *focus = {old};
      for (const auto& item : fresh) {
        auto near = neighbours(*plane, item.key, 1);
        focus->insert(focus->end(), near.begin(), near.end());
      }
      focus->insert(focus->end(), fresh.begin(), fresh.end());
      aborted->insert(aborted->end(), fresh.begin(), fresh.end());
      bench.log("batch of " + std::to_string(inserts) + " inserts and 3 deletes, " +
                std::to_string(focus->size()) + " keys looked up");

      for (const auto& item : fresh) plane->insert(item, 1);
      plane->remove(fresh[bench.random(inserts / 2)].key);
      plane->remove(fresh[inserts / 2 + bench.random(inserts / 2)].key);
      plane->remove(old.key);
      *header = commit_header(bench);
      (*errors)++;
      plane->commit();
    });
    bench.wait_completions();
    expect_code7(bench, header, errors);

    // The old copies of the batch's moves are cleared after its commit
    bench.wait_cycles(500);
    bench.then_do([plane, census]() { all_slots(*plane, *census); });
    read_census(bench, plane, census);
    check_census(bench, plane, census, aborted,
                 "after the batch of " + std::to_string(inserts) + " inserts");
  }

  // Rewrites and deletes of keys in the tables, those seen twice first, then
  // those the aborted walks could have moved
  bench.then_do([&bench, plane, census, focus, aborted]() {
    std::vector<ExactItem> chosen;
    std::set<ExactKey> taken;
    auto take = [&chosen, &taken, plane, census](const ExactItem& item) {
      if (chosen.size() >= 8 || taken.count(item.key)) return;
      if (plane->state(item.key) != Model::kExactPresent) return;
      bool in_table = false;
      for (int t = 0; t < kTableCount && !in_table; t++) {
        auto entry = census->entries[0].find({t, plane->index(item.key, t)});
        in_table = entry != census->entries[0].end() && holds(entry->second, item.key);
      }
      if (!in_table) return;
      taken.insert(item.key);
      chosen.push_back(item);
    };
    auto present = plane->present();
    for (const auto& item : present) {
      if (census->in_two.count(item.key)) take(item);
    }
    std::vector<ExactItem> near;
    for (const auto& item : *aborted) {
      auto ring = neighbours(*plane, item.key, 1);
      near.insert(near.end(), ring.begin(), ring.end());
    }
    std::shuffle(near.begin(), near.end(), bench.rng());
    for (const auto& item : near) take(item);
    for (const auto& item : present) take(item);
    *focus = chosen;
    for (size_t i = 0; i < chosen.size(); i++) {
      if (i % 2 == 0) {
        ExactItem again = chosen[i];
        again.result = exact_result(bench);
        plane->insert(again, 1);
      } else {
        plane->remove(chosen[i].key);
      }
    }
    int twice = 0;
    for (const auto& item : chosen) twice += census->in_two.count(item.key) ? 1 : 0;
    bench.log("batch of " + std::to_string(chosen.size()) + " rewrites and deletes, " +
              std::to_string(twice) + " of them seen in two slots");
    plane->commit();
  });
  bench.wait_completions();
  bench.wait_cycles(1000);
  close_exact(bench, plane);
}

// top_em_batch_empty: 100 inserts of new keys into an empty table, which find
// free slots and are cut after the 16th, then 100 deletes of keys that are
// not there, which write nothing and are applied
void test_em_batch_empty(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  auto census = std::make_shared<Census>();
  auto header = std::make_shared<uint64_t>(0);
  auto errors = std::make_shared<int>(0);
  bench.set_min_results(6000);
  bench.set_max_cycles(600000);
  bench.set_rate(0.5, 16);
  bench.set_key_source(exact_source(bench, *plane, setup, focus));
  open_exact(bench, *plane, setup);
  bench.then_do([&bench, plane, setup, focus]() {
    for (int i = 0; i < 100; i++) focus->push_back(new_item(bench, *plane, *setup, kOneClass));
    bench.set_keys(true);
  });
  bench.wait_cycles(500);

  bench.then_do([&bench, plane, focus, header, errors]() {
    for (const auto& item : *focus) plane->insert(item, 1);
    *header = commit_header(bench);
    (*errors)++;
    plane->commit();
  });
  bench.wait_completions();
  expect_code7(bench, header, errors);
  bench.wait_cycles(500);
  bench.then_do([plane, census, focus]() { slots_of(*plane, *focus, *census); });
  read_census(bench, plane, census);
  check_census(bench, plane, census, focus, "after the aborted inserts");

  bench.then_do([plane, focus]() {
    for (const auto& item : *focus) plane->remove(item.key);
    plane->commit();
  });
  bench.wait_completions();
  bench.wait_cycles(500);
  read_census(bench, plane, census);
  check_census(bench, plane, census, focus, "after the deletes");
  bench.wait_cycles(1000);
  close_exact(bench, plane);
}

}  // namespace

bool run_exact_over_test(Bench& bench, const std::string& name) {
  if (name == "em_batch_over") return test_em_batch_over(bench), true;
  if (name == "em_batch_empty") return test_em_batch_empty(bench), true;
  return false;
}

}  // namespace ar
