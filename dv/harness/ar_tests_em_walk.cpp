// Top-level tests of walks that move double-width halves, and of inserts
// under a key stream

#include <algorithm>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>

#include "ar_tests_em.h"

namespace ar {

namespace {

constexpr int kSingleProfile = 0;
constexpr int kDoubleProfile = 2;
constexpr int kHalfBytes = 20;  // key bytes 0 to 19 are half 0
constexpr uint32_t kRegStashUsed = 0x058;
constexpr int kSearchTries = 4000000;

using Slot = std::pair<int, int>;  // table, index
using SlotWords = std::map<Slot, Word>;

// Fields of a table 14 entry
struct Entry {
  bool valid;
  int key_class;
  bool wide;
  int half;
  Slot partner;
  uint32_t result;
};

Entry entry_of(const Word& word) {
  return {word.get(160, 1) != 0,
          static_cast<int>(word.get(161, 2)),
          word.get(163, 1) != 0,
          static_cast<int>(word.get(164, 1)),
          {static_cast<int>(word.get(165, 2)), static_cast<int>(word.get(167, 14))},
          static_cast<uint32_t>(word.get(181, 18))};
}

// Key bits 295:136 (half 0) or 135:0 (half 1) against entry bits 159:0
bool half_matches(const Word& entry, const ExactKey& key, int half) {
  Word bits = ExactPlane::key_word(key);
  for (int bit = 0; bit < 160; bit++) {
    uint64_t want = half == 0 ? bits.get(136 + bit, 1) : bit < 136 ? bits.get(bit, 1) : 0;
    if (entry.get(bit, 1) != want) return false;
  }
  return true;
}

// Where one key sits among the slots read
struct Found {
  std::vector<Slot> singles;  // single-width copies
  std::vector<Slot> tops;     // double-width halves 0 and 1, linked or not
  std::vector<Slot> lows;
  std::vector<std::pair<Slot, Slot>> pairs;  // half 0 and half 1 that name each other
  std::vector<uint32_t> results;             // of each copy or pair
};

Found find_key(const SlotWords& words, const ExactPlane& plane, const ExactKey& key) {
  Found found;
  for (int table = 0; table < 4; table++) {
    Slot slot{table, plane.index(key, table)};
    auto word = words.find(slot);
    if (word == words.end()) continue;
    Entry entry = entry_of(word->second);
    if (!entry.valid || entry.key_class != key.key_class || entry.wide != (key.wide != 0)) continue;
    if (!key.wide) {
      if (half_matches(word->second, key, 0)) {
        found.singles.push_back(slot);
        found.results.push_back(entry.result);
      }
    } else if (half_matches(word->second, key, entry.half)) {
      (entry.half == 0 ? found.tops : found.lows).push_back(slot);
    }
  }
  for (const Slot& top : found.tops) {
    for (const Slot& low : found.lows) {
      Entry high = entry_of(words.at(top));
      Entry rest = entry_of(words.at(low));
      if (high.partner == low && rest.partner == top && top.first != low.first) {
        found.pairs.push_back({top, low});
        found.results.push_back(high.result);
      }
    }
  }
  return found;
}

std::string slot_text(const Slot& slot) {
  char text[24];
  snprintf(text, sizeof text, "%d:0x%02X", slot.first, slot.second);
  return text;
}

std::string slots_text(const std::vector<Slot>& slots) {
  std::string text;
  for (const Slot& slot : slots) text += (text.empty() ? "" : " ") + slot_text(slot);
  return text.empty() ? "none" : text;
}

// The slots a key holds, sorted: one for a single, both halves for a double
std::vector<Slot> held(const Found& found) {
  std::vector<Slot> slots = found.singles;
  for (const auto& pair : found.pairs) {
    slots.push_back(pair.first);
    slots.push_back(pair.second);
  }
  std::sort(slots.begin(), slots.end());
  return slots;
}

// Placement of inserts that need no move: the lowest free slot of a single,
// the two lowest free slots of a double (Insert placement)
class Occupancy {
 public:
  explicit Occupancy(const ExactPlane& plane) : plane_(plane) {}

  std::vector<Slot> place(const ExactKey& key) {
    std::vector<Slot> free;
    for (int table = 0; table < 4; table++) {
      Slot slot{table, plane_.index(key, table)};
      if (!taken_.count(slot)) free.push_back(slot);
    }
    size_t need = key.wide ? 2 : 1;
    if (free.size() < need) return {};
    free.resize(need);
    taken_.insert(free.begin(), free.end());
    if (!key.wide) singles_[free[0]] = key;
    return free;
  }

  bool taken(const Slot& slot) const { return taken_.count(slot) != 0; }

  // The single placed in `slot`, while no walk can have moved it
  const ExactKey* single_at(const Slot& slot) const {
    auto found = singles_.find(slot);
    return found == singles_.end() ? nullptr : &found->second;
  }

  // A walk leaves its slots taken by entries that are not known
  void walked(const std::set<Slot>& slots) {
    for (const Slot& slot : slots) {
      taken_.insert(slot);
      singles_.erase(slot);
    }
  }

 private:
  const ExactPlane& plane_;
  std::set<Slot> taken_;
  std::map<Slot, ExactKey> singles_;
};

// The walker's four slots hold the halves of two doubles: `low` in tables 0
// and 1 and `high` in tables 2 and 3. The other slots of `high` hold two
// singles that can move, and those of `low` the halves of a third double,
// `block`, which sits on two more singles. Every path for the walker then
// moves a half: two moves through `high`, three through `low`.
struct Scene {
  enum Role { kLow, kHigh, kUnder0, kUnder1, kBlockUnder0, kBlockUnder1, kBlock, kShareTop,
              kShareLow };
  ExactItem walker;
  ExactItem never;                      // shares half 0 with `high`, never inserted
  std::vector<ExactItem> keys;          // by role, in insert order
  std::vector<std::vector<Slot>> want;  // slots the placement rule gives each
  std::vector<uint32_t> results;        // current result of each

  const ExactItem& key(Role role) const { return keys[role]; }
  std::vector<Slot> slots_read(const ExactPlane& plane) const {
    std::set<Slot> all;
    for (const auto& item : keys) {
      for (int table = 0; table < 4; table++) all.insert({table, plane.index(item.key, table)});
    }
    for (int table = 0; table < 4; table++) {
      all.insert({table, plane.index(walker.key, table)});
      all.insert({table, plane.index(never.key, table)});
    }
    return {all.begin(), all.end()};
  }
};

// A new key of `profile` with index want[t] in table t, or any where it is -1
ExactItem key_at(Bench& bench, ExactPlane& plane, const ExactSetup& setup, int profile,
                 const std::array<int, 4>& want) {
  for (int tries = 0; tries < kSearchTries; tries++) {
    ExactItem item = plane.make_item(profile, 0);
    bool fits = true;
    for (int table = 0; table < 4 && fits; table++) {
      fits = want[table] < 0 || plane.index(item.key, table) == want[table];
    }
    if (!fits || plane.state(item.key) != Model::kExactAbsent) continue;
    item.probe.vrf = setup.vrfs[bench.random(setup.vrfs.size())];
    item.result = exact_result(bench);
    return item;
  }
  throw std::runtime_error("test: no exact-match key with the slots asked for");
}

// A double-width key that keeps one half of `base` and differs in the other
ExactItem twin(Bench& bench, ExactPlane& plane, const ExactItem& base, bool keep_top) {
  const ExactProfile& spec = plane.profile(base.probe.profile);
  std::array<bool, kHeaderBytes> feeds_top{};
  for (int j = 0; j < kHalfBytes; j++) {
    if (spec.select[j] < kHeaderBytes) feeds_top[spec.select[j]] = true;
  }
  for (int tries = 0; tries < 1000; tries++) {
    Key probe = base.probe;
    for (int i = 0; i < kHeaderBytes; i++) {
      if (feeds_top[i] != keep_top) probe.header[i] = static_cast<uint8_t>(bench.next());
    }
    ExactItem item = plane.item_from(probe, exact_result(bench));
    bool top_same = std::equal(item.key.bytes.begin(), item.key.bytes.begin() + kHalfBytes,
                               base.key.bytes.begin());
    bool low_same = std::equal(item.key.bytes.begin() + kHalfBytes, item.key.bytes.end(),
                               base.key.bytes.begin() + kHalfBytes);
    if (top_same == keep_top && low_same != keep_top &&
        plane.state(item.key) == Model::kExactAbsent) {
      return item;
    }
  }
  throw std::runtime_error("test: no double-width key sharing a half found");
}

// Draws until the placement rule puts every key where the scene needs it
Scene make_scene(Bench& bench, ExactPlane& plane, const ExactSetup& setup, bool twins,
                 bool wide_walker) {
  for (int draw = 0; draw < 50; draw++) {
    Scene scene;
    std::array<int, 4> any = {-1, -1, -1, -1};
    scene.walker =
        key_at(bench, plane, setup, wide_walker ? kDoubleProfile : kSingleProfile, any);
    std::array<int, 4> x;
    for (int table = 0; table < 4; table++) x[table] = plane.index(scene.walker.key, table);

    ExactItem low = key_at(bench, plane, setup, kDoubleProfile, {x[0], x[1], -1, -1});
    ExactItem high = key_at(bench, plane, setup, kDoubleProfile, {-1, -1, x[2], x[3]});
    int h0 = plane.index(high.key, 0);
    int h1 = plane.index(high.key, 1);
    ExactItem under0 = key_at(bench, plane, setup, kSingleProfile, {h0, -1, -1, -1});
    ExactItem under1 = key_at(bench, plane, setup, kSingleProfile, {h0, h1, -1, -1});
    ExactItem block = key_at(bench, plane, setup, kDoubleProfile,
                             {-1, -1, plane.index(low.key, 2), plane.index(low.key, 3)});
    int b0 = plane.index(block.key, 0);
    int b1 = plane.index(block.key, 1);
    ExactItem block_under0 = key_at(bench, plane, setup, kSingleProfile, {b0, -1, -1, -1});
    ExactItem block_under1 = key_at(bench, plane, setup, kSingleProfile, {b0, b1, -1, -1});
    scene.keys = {low, high, under0, under1, block_under0, block_under1, block};
    if (twins) {
      scene.keys.push_back(twin(bench, plane, high, true));
      scene.keys.push_back(twin(bench, plane, high, false));
    }
    scene.never = twin(bench, plane, high, true);

    // Insert order: the singles under a double go in before it
    std::vector<int> order = {Scene::kLow, Scene::kUnder0, Scene::kUnder1, Scene::kHigh,
                              Scene::kBlockUnder0, Scene::kBlockUnder1, Scene::kBlock};
    if (twins) {
      order.push_back(Scene::kShareTop);
      order.push_back(Scene::kShareLow);
    }
    Occupancy occupancy(plane);
    scene.want.assign(scene.keys.size(), {});
    for (int role : order) scene.want[role] = occupancy.place(scene.keys[role].key);

    std::vector<std::vector<Slot>> need = {
        {{0, x[0]}, {1, x[1]}},
        {{2, x[2]}, {3, x[3]}},
        {{0, h0}},
        {{1, h1}},
        {{0, b0}},
        {{1, b1}},
        {{2, plane.index(low.key, 2)}, {3, plane.index(low.key, 3)}}};
    bool fits = true;
    for (size_t role = 0; role < need.size(); role++) fits = fits && scene.want[role] == need[role];

    // Each single under a double has a free slot to go to, and the twins
    // keep off every slot of the walker, `low`, `high` and the singles
    // under it
    for (int role : {Scene::kUnder0, Scene::kUnder1, Scene::kBlockUnder0, Scene::kBlockUnder1}) {
      bool free_end = false;
      for (int table = 0; table < 4; table++) {
        free_end = free_end || !occupancy.taken({table, plane.index(scene.keys[role].key, table)});
      }
      fits = fits && free_end;
    }
    if (twins) {
      std::set<Slot> keep_off;
      for (const ExactItem* item : {&scene.walker, &low, &high, &under0, &under1}) {
        for (int table = 0; table < 4; table++) keep_off.insert({table, plane.index(item->key, table)});
      }
      for (int role : {Scene::kShareTop, Scene::kShareLow}) {
        if (scene.want[role].size() != 2) fits = false;
        for (const Slot& slot : scene.want[role]) fits = fits && !keep_off.count(slot);
      }
    }
    if (!fits) continue;
    for (const auto& item : scene.keys) scene.results.push_back(item.result);
    return scene;
  }
  throw std::runtime_error("test: no scene fits the placement rule in 50 draws");
}

// Table 14 words of `slots` in one lane, one read after the other
void read_slots(Bench& bench, std::shared_ptr<ExactPlane> plane, int lane,
                std::shared_ptr<std::vector<Slot>> slots, std::shared_ptr<SlotWords> words) {
  auto done = std::make_shared<bool>(false);
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([plane, lane, slots, words, done]() {
    words->clear();
    *done = false;
    auto step = std::make_shared<std::function<void(size_t)>>();
    *step = [plane, lane, slots, words, done, step](size_t next) {
      if (next == slots->size()) {
        *done = true;
        return;
      }
      Slot slot = (*slots)[next];
      plane->read_entry(lane, slot.first, slot.second,
                        [words, slot, step, next](const Word& word, uint32_t) {
                          (*words)[slot] = word;
                          (*step)(next + 1);
                        });
    };
    (*step)(0);
  });
  bench.then([done]() { return *done; });
}

// Both lanes' words of the scene's slots, and STASH_USED after them
struct Snapshot {
  std::array<SlotWords, kLanes> lanes;
  int stash_used = -1;
};

void snapshot(Bench& bench, std::shared_ptr<ExactPlane> plane, std::shared_ptr<Scene> scene,
              std::shared_ptr<Snapshot> shot) {
  auto slots = std::make_shared<std::vector<Slot>>();
  bench.then_do([plane, scene, slots, shot]() {
    *slots = scene->slots_read(*plane);
    shot->stash_used = -1;
  });
  auto words0 = std::make_shared<SlotWords>();
  auto words1 = std::make_shared<SlotWords>();
  read_slots(bench, plane, 0, slots, words0);
  read_slots(bench, plane, 1, slots, words1);
  bench.then_do([&bench, shot, words0, words1]() {
    shot->lanes[0] = *words0;
    shot->lanes[1] = *words1;
    bench.axi_read(kRegStashUsed, [shot](uint32_t value) {
      shot->stash_used = static_cast<int>(value & 0x7F);
    });
  });
  bench.then([shot]() { return shot->stash_used >= 0; });
}

// Checks of one snapshot against the scene. `present` tells which scene keys
// must be present, the walker last. Returns the slots each one holds in lane 0.
std::vector<std::vector<Slot>> check_snapshot(Bench& bench, const ExactPlane& plane,
                                              const Scene& scene, const Snapshot& shot,
                                              const std::vector<bool>& present,
                                              const std::string& when) {
  std::vector<std::vector<Slot>> holds;
  for (int lane = 0; lane < kLanes; lane++) {
    const SlotWords& words = shot.lanes[lane];
    std::set<Slot> accounted;
    for (size_t i = 0; i <= scene.keys.size(); i++) {
      const ExactItem& item = i < scene.keys.size() ? scene.keys[i] : scene.walker;
      uint32_t result = i < scene.keys.size() ? scene.results[i] : scene.walker.result;
      std::string name = i < scene.keys.size() ? "scene key " + std::to_string(i) : "walker";
      Found found = find_key(words, plane, item.key);
      std::vector<Slot> slots = held(found);
      std::string where = " in lane " + std::to_string(lane) + " " + when;
      size_t copies = found.singles.size() + found.pairs.size();
      if (present[i]) {
        if (copies != 1) {
          bench.fail(name + " held " + std::to_string(copies) + " times" + where + " (" +
                     slots_text(slots) + ")");
        } else if (found.results[0] != result) {
          bench.fail(name + " holds result " + std::to_string(found.results[0]) + ", expected " +
                     std::to_string(result) + where);
        }
        // A half that no pair accounts for is a stale copy
        if (item.key.wide && (found.tops.size() != 1 || found.lows.size() != 1)) {
          bench.fail(name + " has halves 0 at " + slots_text(found.tops) + " and halves 1 at " +
                     slots_text(found.lows) + where);
        }
      } else if (copies || !found.tops.empty() || !found.lows.empty()) {
        bench.fail(name + " must be gone but is found at " + slots_text(slots) + " " +
                   slots_text(found.tops) + " " + slots_text(found.lows) + where);
      }
      if (present[i]) accounted.insert(slots.begin(), slots.end());
      if (lane == 0) holds.push_back(slots);
    }
    for (const auto& [slot, word] : words) {
      if (entry_of(word).valid && !accounted.count(slot)) {
        bench.fail("slot " + slot_text(slot) + " holds a valid entry of no present key in lane " +
                   std::to_string(lane) + " " + when);
      }
    }
  }
  if (shot.lanes[0] != shot.lanes[1]) bench.fail("the lanes' exact-match slots differ " + when);
  return holds;
}

// Three keys in four go to the entries a walk at bound 2 can move and to
// the walker, in turn and one step apart in the two lanes, so that each of
// them is looked up every other cycle of a burst. The rest go to every
// scene key and the never-inserted twin in turn.
Bench::KeySource scene_source(ExactPlane& plane, std::shared_ptr<std::vector<ExactItem>> hot,
                              std::shared_ptr<std::vector<ExactItem>> watched) {
  auto turn = std::make_shared<std::array<size_t, kLanes>>();
  auto rest = std::make_shared<std::array<size_t, kLanes>>();
  return [&plane, hot, watched, turn, rest](int lane, Key& key) {
    if (watched->empty()) return plane.aimed_key(lane, key, 0.7);
    size_t step = (*turn)[lane]++;
    if (step % 4 == 3) {
      key = plane.probe((*watched)[(*rest)[lane]++ % watched->size()]);
    } else {
      key = plane.probe((*hot)[(step + lane) % hot->size()]);
    }
    return true;
  };
}

enum class Variant { kWalk, kAbort, kDelete, kShared, kDouble };

// em_half_walk, em_half_abort, em_half_delete, em_half_shared: the walker's
// insert at kick-out bound 1 must go to the stash, and so must its first two
// inserts at bound 2, while the walk pointer leads to `low`. The third at
// bound 2 must move the half of `high` in table 2 and take its slot, while
// both lanes look up every key of the scene. The
// variants abort that batch, delete `high` in it, or add two doubles that
// share a half with `high`. In em_half_double the walker is a double, which
// needs two paths of at least two moves each: at bound 3 it must go to the
// stash, and at bound 5 it must take two of its slots. In em_half_one and
// its variants the singles under `high` are deleted first, so that its half
// has a free slot to go to: at bound 0 the walker goes to the stash, at
// bound 1 it must move that half.
void test_half_walk(Bench& bench, Variant variant, bool one_move) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto scene = std::make_shared<Scene>();
  auto watched = std::make_shared<std::vector<ExactItem>>();
  auto hot = std::make_shared<std::vector<ExactItem>>();
  bool twins = variant == Variant::kShared;
  bool wide = variant == Variant::kDouble;
  int short_bound = wide ? 3 : one_move ? 0 : 1;
  int bound = wide ? 5 : one_move ? 1 : 2;
  bench.set_min_results(3000);
  bench.set_max_cycles(400000);
  bench.set_rate(0.8, 16);
  bench.set_key_source(scene_source(*plane, hot, watched));
  open_exact(bench, *plane, setup);

  bench.then_do([&bench, plane, setup, scene, watched, hot, twins, wide]() {
    *scene = make_scene(bench, *plane, *setup, twins, wide);
    std::vector<int> order = {Scene::kLow, Scene::kUnder0, Scene::kUnder1, Scene::kHigh,
                              Scene::kBlockUnder0, Scene::kBlockUnder1, Scene::kBlock};
    if (twins) {
      order.push_back(Scene::kShareTop);
      order.push_back(Scene::kShareLow);
    }
    for (int role : order) plane->insert(scene->keys[role], 1);
    plane->commit();
    *watched = scene->keys;
    watched->push_back(scene->walker);
    watched->push_back(scene->never);
    *hot = {scene->key(Scene::kHigh), scene->key(Scene::kUnder0), scene->key(Scene::kUnder1),
            scene->walker};
    for (size_t i = 0; i <= scene->keys.size(); i++) {
      const ExactItem& item = i < scene->keys.size() ? scene->keys[i] : scene->walker;
      std::string text = i < scene->keys.size() ? "scene key " + std::to_string(i) : "walker";
      text += " (class " + std::to_string(item.key.key_class) + ", " +
              (item.key.wide ? "double" : "single") + ") ";
      for (int j = 0; j < (item.key.wide ? kExactBytes : kHalfBytes); j++) {
        char hex[4];
        snprintf(hex, sizeof hex, "%02x", item.key.bytes[j]);
        text += hex;
      }
      text += ", slots";
      for (int table = 0; table < 4; table++) {
        text += " " + slot_text({table, plane->index(item.key, table)});
      }
      bench.log(text);
    }
  });
  bench.wait_completions();
  bench.then_do([&bench]() { bench.set_keys(true); });

  // The scene as the placement rule puts it
  auto before = std::make_shared<Snapshot>();
  auto after = std::make_shared<Snapshot>();
  auto present = std::make_shared<std::vector<bool>>();
  snapshot(bench, plane, scene, before);
  bench.then_do([&bench, plane, scene, before, present]() {
    present->assign(scene->keys.size() + 1, true);
    present->back() = false;
    auto holds = check_snapshot(bench, *plane, *scene, *before, *present, "after the scene's batch");
    for (size_t i = 0; i < scene->keys.size(); i++) {
      auto want = scene->want[i];
      std::sort(want.begin(), want.end());
      if (holds[i] != want) {
        bench.fail("scene key " + std::to_string(i) + " placed at " + slots_text(holds[i]) +
                   ", the placement rule gives " + slots_text(want));
      }
    }
    if (before->stash_used != 0) bench.fail("stash in use after the scene's batch");
  });
  if (one_move) {
    bench.then_do([plane, scene, present]() {
      for (int role : {Scene::kUnder0, Scene::kUnder1}) {
        plane->remove(scene->key(static_cast<Scene::Role>(role)).key);
        (*present)[role] = false;
      }
      plane->commit();
    });
    bench.wait_completions();
    bench.wait_cycles(50);
    snapshot(bench, plane, scene, before);
    bench.then_do([&bench, plane, scene, before, present]() {
      check_snapshot(bench, *plane, *scene, *before, *present, "after the singles' delete");
    });
  }

  // Inserts of the walker that must go to the stash with nothing moved
  auto to_stash = [&bench, plane, scene, before, after, present](int at_bound,
                                                                 const std::string& what) {
    std::string text = what + " at bound " + std::to_string(at_bound);
    bench.then_do([&bench, plane, scene, at_bound]() {
      bench.axi_write(kRegKickBound, static_cast<uint32_t>(at_bound));
      plane->insert(scene->walker, 1);
      plane->commit();
    });
    bench.wait_completions();
    snapshot(bench, plane, scene, after);
    bench.then_do([&bench, plane, scene, before, after, present, text]() {
      check_snapshot(bench, *plane, *scene, *after, *present, "after the insert " + text);
      if (after->lanes[0] != before->lanes[0]) bench.fail("an entry moved " + text);
      if (after->stash_used != 1) {
        bench.fail("STASH_USED " + std::to_string(after->stash_used) + " after the insert " +
                   text + ", expected 1");
      }
      plane->remove(scene->walker.key);
      plane->commit();
    });
    bench.wait_completions();
    bench.wait_cycles(50);
  };

  // Below the cheapest placement
  to_stash(short_bound, "below the cheapest path");

  // The walk pointer is at table 0 after reset and moves on by one table
  // with each step that a walk goes on from. At bound 2 the first two walks
  // go on from low's halves in tables 0 and 1, whose paths move three
  // entries, and leave the pointer at table 2 for the walk under test.
  // Keys are stopped meanwhile to keep the run short, because the bound 1
  // insert already checked lookups around a walk that moves nothing.
  if (!one_move && !wide) {
    bench.then_do([&bench]() { bench.set_keys(false); });
    to_stash(bound, "with the walk pointer at table 0");
    to_stash(bound, "with the walk pointer at table 1");
    bench.then_do([&bench]() { bench.set_keys(true); });
    bench.wait_cycles(200);
  }

  // Lookups of the entries that can move, from the insert to its record
  constexpr int kWalkMark = 10;
  auto window = std::make_shared<std::array<uint64_t, 2>>();
  auto looked = std::make_shared<std::array<uint64_t, kLanes>>();
  bench.on_result([plane, hot, window, looked](int lane, const Key& key, uint64_t accepted,
                                               const Answer&) {
    if (!(*window)[0] || accepted < (*window)[0] || ((*window)[1] && accepted > (*window)[1])) {
      return;
    }
    ExactKey built = plane->item_from(key, 0).key;
    for (const auto& item : *hot) {
      if (item.key == built) (*looked)[lane]++;
    }
  });

  // Bound 2: the walker's insert must move one single under `high` and then
  // a half of `high`, whose partner gets an ordinary write of the new link
  auto epoch = std::make_shared<uint64_t>(0);
  bench.then_do([&bench, plane, scene, variant, epoch, bound]() {
    bench.axi_write(kRegKickBound, static_cast<uint32_t>(bound));
    plane->insert(scene->walker, variant == Variant::kAbort ? -1 : 1);
    bench.mark_last(kWalkMark);
    *epoch = bench.open_epoch();
    if (variant == Variant::kDelete) plane->remove(scene->key(Scene::kHigh).key);
    if (variant == Variant::kAbort) {
      std::vector<Beat> bad;
      Beat header;
      header.data = msg_header(7 + static_cast<int>(bench.random(9)), kTabAdj, 0, 0, 0);
      bad.push_back(header);
      Beat body;
      body.data = bench.next();
      body.last = true;
      bad.push_back(body);
      bench.inject(bad, kErrKind, header.data);
    }
    plane->commit();
  });
  bench.then([&bench, window]() {
    (*window)[0] = bench.mark_cycle(kWalkMark);
    return (*window)[0] != 0;
  });
  bench.then([&bench, window, epoch]() {
    (*window)[1] = bench.record_cycle(*epoch);
    return (*window)[1] != 0;
  });
  bench.wait_completions();
  bench.wait_cycles(300);
  bench.then_do([&bench, window, looked]() {
    char text[200];
    snprintf(text, sizeof text,
             "lookups of the entries that can move in the %llu cycles from the insert to its "
             "record: %llu in lane 0, %llu in lane 1",
             static_cast<unsigned long long>((*window)[1] - (*window)[0]),
             static_cast<unsigned long long>((*looked)[0]),
             static_cast<unsigned long long>((*looked)[1]));
    bench.log(text);
    if ((*looked)[0] < 8 || (*looked)[1] < 8) bench.fail("too few lookups during the walk");
  });
  snapshot(bench, plane, scene, after);
  bench.then_do([&bench, plane, scene, before, after, present, variant, bound, one_move]() {
    present->back() = variant != Variant::kAbort;
    if (variant == Variant::kDelete) (*present)[Scene::kHigh] = false;
    std::vector<std::vector<Slot>> old_holds;
    for (size_t i = 0; i < scene->keys.size(); i++) {
      old_holds.push_back(held(find_key(before->lanes[0], *plane, scene->keys[i].key)));
    }
    std::string text = "at bound " + std::to_string(bound);
    auto holds = check_snapshot(bench, *plane, *scene, *after, *present, "after the insert " + text);
    if (after->stash_used != 0) {
      bench.fail("STASH_USED " + std::to_string(after->stash_used) + " after the insert " + text +
                 ", expected 0");
    }

    // Which entries moved
    std::string moved;
    for (size_t i = 0; i < scene->keys.size(); i++) {
      if ((*present)[i] && holds[i] != old_holds[i]) {
        moved += " key " + std::to_string(i) + " from " + slots_text(old_holds[i]) + " to " +
                 slots_text(holds[i]) + ",";
      }
    }
    bench.log("entries moved " + text + ":" + (moved.empty() ? std::string(" none") : moved));
    bool under_moved = holds[Scene::kUnder0] != old_holds[Scene::kUnder0] ||
                       holds[Scene::kUnder1] != old_holds[Scene::kUnder1];
    if (variant == Variant::kDouble) {
      bool half_moved = holds[Scene::kHigh] != old_holds[Scene::kHigh] ||
                        holds[Scene::kLow] != old_holds[Scene::kLow];
      if (holds.back().size() != 2) bench.fail("the double-width walker holds no pair");
      if (!half_moved) bench.fail("no half of the doubles on the walker's slots moved");
      return;
    }
    if (!under_moved && !one_move) {
      bench.fail("neither single under the moved half left its slot");
    }

    // The walker took a slot of `high`, which moved one half onto the slot
    // a single left. After an abort the moves stay and the walker is gone.
    const ExactItem& walker = scene->walker;
    std::vector<Slot> walker_slots = holds.back();
    Slot x2{2, plane->index(walker.key, 2)};
    Slot x3{3, plane->index(walker.key, 3)};
    std::string walker_want = one_move ? slot_text(x2) + " or " + slot_text(x3) : slot_text(x2);
    bool walker_ok = walker_slots.size() == 1 &&
                     (walker_slots[0] == x2 || (one_move && walker_slots[0] == x3));
    if (variant != Variant::kAbort && !walker_ok) {
      bench.fail("the walker is at " + slots_text(walker_slots) + ", expected " + walker_want);
    }
    for (int role : {Scene::kLow, Scene::kBlock, Scene::kBlockUnder0, Scene::kBlockUnder1}) {
      if (holds[role] != old_holds[role]) {
        bench.fail("scene key " + std::to_string(role) + " moved off the shortest paths");
      }
    }
    if (variant == Variant::kShared) {
      for (int role : {Scene::kShareTop, Scene::kShareLow}) {
        if (holds[role] != old_holds[role]) {
          bench.fail("a double that shares a half with the moved one moved too");
        }
      }
    }
    if (variant == Variant::kDelete) return;
    const auto& high = holds[Scene::kHigh];
    const auto& old_high = old_holds[Scene::kHigh];
    int kept = 0;
    for (const Slot& slot : high) kept += std::count(old_high.begin(), old_high.end(), slot);
    Slot h0{0, plane->index(scene->key(Scene::kHigh).key, 0)};
    Slot h1{1, plane->index(scene->key(Scene::kHigh).key, 1)};
    bool landed = std::count(high.begin(), high.end(), h0) + std::count(high.begin(), high.end(), h1);
    if (kept != 1 || !landed) {
      bench.fail("the double on the walker's slots is at " + slots_text(high) + ", was at " +
                 slots_text(old_high) + ": exactly one half must move, to " + slot_text(h0) +
                 " or " + slot_text(h1));
    }

    // With the pointer at table 2 the half that moves is the one in table 2
    if (!one_move && std::count(high.begin(), high.end(), x3) != 1) {
      bench.fail("the half of high in table 3 moved, expected the one in table 2");
    }
  });
  bench.wait_cycles(2000);
  close_exact(bench, plane);
}

// Keys on one lane only: `left` more keys back to back on `lane`
struct Stream {
  int lane = -1;
  int left = 0;
  std::vector<ExactItem> pool;
  size_t turn = 0;
  std::array<uint64_t, kLanes> last_accepted{};
};

Bench::KeySource stream_source(ExactPlane& plane, std::shared_ptr<Stream> stream) {
  return [&plane, stream](int lane, Key& key) {
    if (lane != stream->lane || stream->left == 0 || stream->pool.empty()) return false;
    key = plane.probe(stream->pool[stream->turn++ % stream->pool.size()]);
    stream->left--;
    return true;
  };
}

// Bound on the record of a batch (Waits of an insert): max(d, e) +
// 2(m + 8s + v) + 100 with d = c + 24m + 42s + v, which is max(c + 24m, e) +
// 100 when nothing walks (s = v = 0)
constexpr int kMessageCycles = 24;
constexpr int kStepCycles = 42;
constexpr int kStepReads = 8;
constexpr int kRecordCycles = 100;
constexpr int kBurstKeys = 256;
constexpr int kBurstGap = 110;  // after 256 keys, for 0.7 keys per cycle
constexpr int kWaitRounds = 4;

// When the completion bit of IRQ_STATUS was last read clear and first read
// set. The record was pushed after `clear_issued` and by `set_seen`. A read
// is queued behind the harness's own record polls, so the cycle it is asked
// for is taken as its issue.
struct RecordPoll {
  uint64_t clear_issued = 0;
  uint64_t set_seen = 0;
  bool reading = false;
};

void poll_record(Bench& bench, std::shared_ptr<RecordPoll> poll) {
  bench.then([&bench, poll]() {
    if (poll->set_seen) return true;
    if (poll->reading) return false;
    poll->reading = true;
    uint64_t issued = bench.now();
    bench.axi_read(kRegIrqStatus, [&bench, poll, issued](uint32_t status) {
      poll->reading = false;
      if (status & 1) {
        poll->set_seen = bench.now();
      } else {
        poll->clear_issued = issued;
      }
    });
    return false;
  });
}

// One batch of `inserts` new keys, sent early in a 256-key burst on `lane`
// (none for -1). With `walking` each key's slots hold singles and its first
// walk step finds a free slot, so every insert takes one step and moves one
// entry. The record must be pushed by the bound.
struct WaitRound {
  int lane = -1;
  int inserts = 1;
  bool walking = false;
  int mark = 0;
};

void wait_round(Bench& bench, std::shared_ptr<ExactPlane> plane, std::shared_ptr<Stream> stream,
                std::function<ExactItem(std::set<Slot>*)> new_key,
                std::shared_ptr<std::array<int64_t, 2 * (kLanes + 1)>> worst, WaitRound round) {
  auto poll = std::make_shared<RecordPoll>();
  bench.then_do([&bench]() { bench.axi_write(kRegIrqStatus, 1); });
  bench.then([&bench]() { return bench.axi_idle(); });
  if (round.lane >= 0) {
    bench.then_do([stream, round]() {
      stream->lane = round.lane;
      stream->left = kBurstKeys;
    });
    bench.wait_cycles(4 + static_cast<int>(bench.random(40)));
  }
  bench.then_do([&bench, plane, new_key, round]() {
    std::set<Slot> used;
    for (int i = 0; i < round.inserts; i++) {
      plane->insert(new_key(round.walking ? &used : nullptr), 1);
      if (i == 0) bench.mark_last(round.mark + 500);
    }
    plane->commit();
    bench.mark_last(round.mark);
  });
  poll_record(bench, poll);
  bench.then([stream]() { return stream->left == 0; });
  bench.wait_cycles(100);
  bench.then_do([&bench, stream, poll, worst, round]() {
    int64_t first = static_cast<int64_t>(bench.mark_cycle(round.mark + 500));
    int64_t commit = static_cast<int64_t>(bench.mark_cycle(round.mark));
    int64_t busy = round.lane < 0 ? 0 : static_cast<int64_t>(stream->last_accepted[round.lane]);
    int64_t messages = round.inserts;
    int64_t steps = round.walking ? round.inserts : 0;
    int64_t moves = steps;
    int64_t late = commit + kMessageCycles * messages + kStepCycles * steps + moves;
    int64_t catch_up = round.walking ? 2 * (messages + kStepReads * steps + moves) : 0;
    int64_t bound = std::max(late, busy) + catch_up + kRecordCycles;
    int64_t cleared = static_cast<int64_t>(poll->clear_issued);
    int64_t seen = static_cast<int64_t>(poll->set_seen);
    int64_t& top = (*worst)[(round.walking ? kLanes + 1 : 0) + round.lane + 1];
    top = std::max(top, seen - bound);
    char text[320];
    snprintf(text, sizeof text,
             "batch of %d %sinserts under %s: first insert taken at %lld, commit at %lld, "
             "burst's last key %lld, record pushed after %lld and by %lld, bound %lld",
             round.inserts, round.walking ? "walking " : "",
             round.lane < 0 ? "no key load" : round.lane ? "a burst on lane 1" : "a burst on lane 0",
             static_cast<long long>(first), static_cast<long long>(commit),
             static_cast<long long>(busy), static_cast<long long>(cleared),
             static_cast<long long>(seen), static_cast<long long>(bound));
    bench.log(text);
    if (cleared >= bound) bench.fail("a completion record was pushed after its bound");
  });
  bench.wait_completions();
  bench.wait_cycles(kBurstGap);
}

// em_insert_wait: batches of 1, 4 and 8 new keys at half fill, each key
// with a free slot so that nothing moves, sent early in a burst of 256
// exact-match keys at one key per cycle on lane 0, then on lane 1, with
// the other lane idle. Then batches of one and two inserts that each walk
// one step and move one entry, the same way. Each completion record must
// be pushed by the bound that the spec gives, with the burst's last key as
// `e`. The same batches with no key load come first.
void test_insert_wait(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto stream = std::make_shared<Stream>();
  auto occupancy = std::make_shared<Occupancy>(*plane);
  auto worst = std::make_shared<std::array<int64_t, 2 * (kLanes + 1)>>();
  worst->fill(INT64_MIN);
  bench.set_min_results(3000);
  bench.set_max_cycles(2000000);
  bench.set_rate(1.0, 1);
  bench.set_key_source(stream_source(*plane, stream));
  bench.on_result([stream](int lane, const Key&, uint64_t accepted, const Answer&) {
    stream->last_accepted[lane] = std::max(stream->last_accepted[lane], accepted);
  });
  open_exact(bench, *plane, setup);

  // A new key that finds a free slot, its slots then taken
  auto free_key = [&bench, plane, setup, occupancy]() {
    for (int tries = 0; tries < 1000; tries++) {
      int profile = bench.chance(0.25) ? kDoubleProfile : kSingleProfile;
      ExactItem item = new_item(bench, *plane, *setup, profile);
      if (!occupancy->place(item.key).empty()) return item;
    }
    throw std::runtime_error("test: no new key with a free slot");
  };

  // A new single whose four slots hold known singles, one of whose other
  // slots is free, and whose slots and those of the singles keep off `used`
  auto walking_key = [&bench, plane, setup, occupancy](std::set<Slot>& used) {
    for (int tries = 0; tries < 100000; tries++) {
      ExactItem item = new_item(bench, *plane, *setup, kSingleProfile);
      std::set<Slot> reads;
      bool known = true;
      bool free_end = false;
      for (int table = 0; table < 4 && known; table++) {
        Slot slot{table, plane->index(item.key, table)};
        const ExactKey* single = occupancy->single_at(slot);
        known = single != nullptr;
        for (int other = 0; known && other < 4; other++) {
          Slot next{other, plane->index(*single, other)};
          reads.insert(next);
          free_end = free_end || !occupancy->taken(next);
        }
      }
      if (!known || !free_end) continue;
      bool apart = true;
      for (const Slot& slot : reads) apart = apart && !used.count(slot);
      if (!apart) continue;
      used.insert(reads.begin(), reads.end());
      occupancy->walked(reads);
      return item;
    }
    throw std::runtime_error("test: no new key that walks one step");
  };
  auto new_key = [free_key, walking_key](std::set<Slot>* used) {
    return used ? walking_key(*used) : free_key();
  };

  // Half fill, with no walk
  auto placed = std::make_shared<int>(0);
  bench.then([&bench, plane, placed, free_key]() {
    if (*placed >= plane->slots() / 2) return true;
    if (bench.stream_backlog() > 200) return false;
    int writes = 0;
    while (writes + 2 <= kMaxInPlace) {
      ExactItem item = free_key();
      plane->insert(item, 1);
      writes += item.key.wide ? 2 : 1;
    }
    *placed += writes;
    plane->commit();
    return false;
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, stream]() {
    stream->pool = plane->present();
    bench.set_keys(true);
  });
  bench.wait_cycles(200);

  WaitRound round;
  round.mark = 1000;
  for (int lane = -1; lane < kLanes; lane++) {
    for (int repeat = 0; repeat < kWaitRounds; repeat++) {
      for (int inserts : {1, 4, 8}) {
        round.lane = lane;
        round.inserts = inserts;
        round.mark++;
        wait_round(bench, plane, stream, new_key, worst, round);
      }
    }
  }
  for (int lane = -1; lane < kLanes; lane++) {
    for (int inserts : {1, 2}) {
      round.lane = lane;
      round.inserts = inserts;
      round.walking = true;
      round.mark++;
      wait_round(bench, plane, stream, new_key, worst, round);
    }
  }
  // Every walker's four slots were taken, so none may sit in the stash
  auto stash_used = std::make_shared<int>(-1);
  bench.then_do([&bench, stash_used]() {
    bench.axi_read(kRegStashUsed, [stash_used](uint32_t value) {
      *stash_used = static_cast<int>(value & 0x7F);
    });
  });
  bench.then([stash_used]() { return *stash_used >= 0; });
  bench.then_do([&bench, stash_used]() {
    if (*stash_used != 0) {
      bench.fail("STASH_USED " + std::to_string(*stash_used) + " after the walking inserts, expected 0");
    }
  });
  bench.then_do([&bench, worst]() {
    char text[400];
    snprintf(text, sizeof text,
             "insert batches at half fill, record seen minus bound at worst: %lld cycles with no "
             "key load, %lld under 256-key bursts on lane 0, %lld on lane 1. Walking inserts: "
             "%lld, %lld and %lld",
             static_cast<long long>((*worst)[0]), static_cast<long long>((*worst)[1]),
             static_cast<long long>((*worst)[2]), static_cast<long long>((*worst)[3]),
             static_cast<long long>((*worst)[4]), static_cast<long long>((*worst)[5]));
    bench.log(text);
  });
  close_exact(bench, plane);
}

// Key bursts on both lanes: 64 to 256 back-to-back keys, then at least 16
// idle cycles, about 0.7 keys per cycle per lane. Overlapping bursts start on
// both lanes together. Alternating bursts start on lane 1 halfway through a
// lane 0 burst, so that each lane's idle cycles fall inside the other lane's
// burst.
constexpr int kBurstShortest = 64;
constexpr int kBurstIdle = 16;
constexpr int kIdleSpread = 84;
constexpr int kPeriod = kBurstKeys + kBurstIdle;
constexpr int kRecordBatches = 32;  // per phase

struct BurstTraffic {
  bool running = false;
  bool alternate = false;
  std::array<int, kLanes> left{};    // keys left in the burst
  std::array<int, kLanes> quiet{};   // idle cycles before a burst may start
  std::array<int, kLanes> length{};  // of the burst under way
  std::array<int, kLanes> sent{};    // keys of it sent
};

int burst_length(Bench& bench) {
  return kBurstShortest + static_cast<int>(bench.random(kBurstKeys - kBurstShortest + 1));
}

Bench::KeySource burst_source(Bench& bench, Bench::KeySource keys,
                              std::shared_ptr<BurstTraffic> traffic) {
  return [&bench, keys, traffic](int lane, Key& key) {
    BurstTraffic& t = *traffic;
    if (t.left[lane] == 0) {
      if (t.quiet[lane] > 0) {
        t.quiet[lane]--;
        return false;
      }
      if (!t.running) return false;

      // Lane 0 is asked first in a cycle, so it can start both lanes
      if (!t.alternate && lane == 0 && t.left[1] == 0 && t.quiet[1] == 0) {
        t.length[0] = burst_length(bench);
        int near = t.length[0] + static_cast<int>(bench.random(33)) - 16;
        t.length[1] = std::clamp(near, kBurstShortest, kBurstKeys);
        t.left = t.length;
        t.sent = {};
      } else if (t.alternate && lane == 0) {
        t.length[0] = burst_length(bench);
        t.left[0] = t.length[0];
        t.sent[0] = 0;
      } else if (t.alternate && lane == 1 && (t.left[0] == 0 || 2 * t.sent[0] >= t.length[0])) {
        t.length[1] = t.length[0];
        t.left[1] = t.length[1];
        t.sent[1] = 0;
      }
      if (t.left[lane] == 0) return false;
    }
    if (!keys(lane, key)) return false;
    t.sent[lane]++;
    if (--t.left[lane] == 0) {
      t.quiet[lane] = kBurstIdle + static_cast<int>(bench.random(kIdleSpread));
    }
    return true;
  };
}

// Keys accepted per lane, and the burst rule that the bound relies on
struct LaneWatch {
  std::array<uint64_t, kLanes> accepted{};
  std::array<int, kLanes> run{};
  std::array<int, kLanes> idle{};
  std::array<bool, kLanes> after_burst{};
  std::array<uint64_t, kLanes> keys{};
  std::array<uint64_t, kLanes> cycles{};
  bool checking = false;
};

// One batch under the bursts. A batch that fits in the operation queue is
// bounded by the first cycle by which each lane has had `need` cycles
// without a key from the first beat of its first message.
struct BurstBatch {
  int mark = 0;
  int messages = 0;
  int fresh = 0;
  int doubles = 0;
  int need = 0;
  bool counted = false;
  uint64_t first = 0;
  std::array<int, kLanes> seen{};
  std::array<uint64_t, kLanes> reached{};
  std::shared_ptr<RecordPoll> poll = std::make_shared<RecordPoll>();
  std::array<int, 2> stash = {-1, -1};
  bool done = false;
};

struct BurstTotals {
  std::array<int64_t, 2> worst = {INT64_MIN, INT64_MIN};  // seen minus bound: fits, does not
  std::array<int64_t, 2> longest{};                       // seen minus first beat
  std::array<int64_t, 2> bound_of_longest{};
  std::array<int, 2> batches{};
  int fresh = 0;
  int doubles = 0;
  int stash_grew = 0;
};

// Worst-case walk of a new key at kick-out bound 10: ten steps and twenty
// moves and partner rewrites
constexpr int kWalkSteps = 10;
constexpr int kWalkMoves = 20;

void settle_batch(Bench& bench, BurstBatch& batch, BurstTotals& totals) {
  int64_t m = batch.messages;
  int64_t s = kWalkSteps * batch.fresh;
  int64_t v = kWalkMoves * batch.fresh;
  int64_t first = static_cast<int64_t>(bench.mark_cycle(batch.mark + 500));
  int64_t commit = static_cast<int64_t>(bench.mark_cycle(batch.mark));
  int64_t wait;
  if (batch.counted) {
    wait = static_cast<int64_t>(std::max(batch.reached[0], batch.reached[1]));
  } else {
    wait = first + kPeriod * ((33 * m + 58 * s + 3 * v) / 8 + 18);
  }
  int64_t bound = std::max(commit, wait) + kRecordCycles;
  int64_t seen = static_cast<int64_t>(batch.poll->set_seen);
  int kind = batch.counted ? 0 : 1;
  totals.batches[kind]++;
  totals.worst[kind] = std::max(totals.worst[kind], seen - bound);
  if (seen - first > totals.longest[kind]) {
    totals.longest[kind] = seen - first;
    totals.bound_of_longest[kind] = bound - first;
  }
  char text[400];
  snprintf(text, sizeof text,
           "batch of %d messages, %d new keys (%d double): first beat at %lld, commit at %lld, "
           "record pushed after %llu and by %llu, bound %lld (%s), stash %d to %d",
           batch.messages, batch.fresh, batch.doubles, static_cast<long long>(first),
           static_cast<long long>(commit),
           static_cast<unsigned long long>(batch.poll->clear_issued),
           static_cast<unsigned long long>(batch.poll->set_seen), static_cast<long long>(bound),
           batch.counted ? "counted" : "periods", batch.stash[0], batch.stash[1]);
  bench.log(text);
  if (static_cast<int64_t>(batch.poll->clear_issued) >= bound) {
    bench.fail("a completion record was pushed after its bound");
  }
}

// em_burst_both: batches of new keys at high fill, single and double width,
// while both lanes carry key bursts, overlapping and then alternating. A
// batch holds one new key, or two to four, beside deletes and a rewrite of
// present keys. Every record must be pushed by the bound of Waits of an
// insert, with every new key taken to walk ten steps and move twenty entries.
void test_burst_both(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto traffic = std::make_shared<BurstTraffic>();
  auto watch = std::make_shared<LaneWatch>();
  auto batches = std::make_shared<std::vector<std::shared_ptr<BurstBatch>>>();
  auto totals = std::make_shared<BurstTotals>();
  bench.set_min_results(60000);
  bench.set_max_cycles(3000000);
  bench.set_rate(1.0, 1);
  bench.set_key_source(burst_source(bench, exact_source(bench, *plane, setup, nullptr), traffic));

  bench.on_cycle([&bench, watch, batches]() {
    for (int lane = 0; lane < kLanes; lane++) {
      bool key = bench.lane_accepted(lane) != watch->accepted[lane];
      watch->accepted[lane] = bench.lane_accepted(lane);

      // Burst rule
      if (watch->checking) {
        watch->cycles[lane]++;
        if (key) {
          watch->keys[lane]++;
          if (watch->run[lane] == 0 && watch->after_burst[lane] && watch->idle[lane] < kBurstIdle) {
            bench.fail("lane " + std::to_string(lane) + " began a burst after " +
                       std::to_string(watch->idle[lane]) + " idle cycles");
          }
          if (++watch->run[lane] > kBurstKeys) {
            bench.fail("lane " + std::to_string(lane) + " burst longer than 256 keys");
          }
          watch->idle[lane] = 0;
        } else {
          if (watch->run[lane] > 0) watch->after_burst[lane] = true;
          watch->run[lane] = 0;
          watch->idle[lane]++;
        }
      }

      // Cycles without a key from each batch's first beat
      for (auto& batch : *batches) {
        if (!batch->counted || batch->reached[lane]) continue;
        if (!batch->first) batch->first = bench.mark_cycle(batch->mark + 500);
        if (!batch->first || key) continue;
        if (++batch->seen[lane] == batch->need) batch->reached[lane] = bench.now();
      }
    }
  });

  open_exact(bench, *plane, setup);
  fill_exact(bench, *plane, setup, 0.9, false, 16);
  bench.then_do([&bench, plane, traffic, watch]() {
    bench.log("filled to " + std::to_string(plane->present().size()) + " keys");
    traffic->running = true;
    watch->checking = true;
    bench.set_keys(true);
  });
  bench.wait_cycles(2000);

  // Records whose bound is known by now
  auto settle = [&bench, batches, totals]() {
    for (auto& batch : *batches) {
      if (batch->done || !batch->poll->set_seen) continue;
      if (batch->counted && (!batch->reached[0] || !batch->reached[1])) continue;
      batch->done = true;
      settle_batch(bench, *batch, *totals);
    }
  };

  // Each batch: clear the completion bit, wait for a random point of the
  // bursts, send, and time the record
  auto round = [&bench, plane, setup, batches, totals](int mark, bool several) {
    auto batch = std::make_shared<BurstBatch>();
    batch->mark = mark;
    bench.then_do([&bench, batch]() {
      bench.axi_read(kRegStashUsed, [batch](uint32_t value) { batch->stash[0] = value & 0x7F; });
      bench.axi_write(kRegIrqStatus, 1);
    });
    bench.then([&bench]() { return bench.axi_idle(); });
    bench.wait_cycles(static_cast<int>(bench.random(400)));
    bench.then_do([&bench, plane, setup, batches, batch, several]() {
      int fresh = several ? 2 + static_cast<int>(bench.random(3)) : 1;
      size_t front = bench.stream_backlog();
      for (int i = 0; i < fresh && plane->writes_max() + 2 <= kMaxInPlace; i++) {
        ExactItem item = new_item(bench, *plane, *setup, exact_profile(bench, false));
        batch->doubles += item.key.wide;
        plane->insert(item);
        batch->messages++;
        batch->fresh++;
      }
      bench.mark_beat(front, batch->mark + 500);

      // Deletes keep the fill where it is
      auto present = plane->present();
      int deletes = batch->fresh + static_cast<int>(bench.random(2));
      for (int i = 0; i < deletes && plane->writes_max() + 2 <= kMaxInPlace; i++) {
        const ExactItem& item = present[bench.random(present.size())];
        if (plane->state(item.key) != Model::kExactPresent) continue;
        plane->remove(item.key);
        batch->messages++;
      }
      if (bench.chance(0.5) && plane->writes_max() + 2 <= kMaxInPlace) {
        ExactItem item = present[bench.random(present.size())];
        if (plane->state(item.key) == Model::kExactPresent) {
          item.result = exact_result(bench);
          plane->insert(item);
          batch->messages++;
        }
      }
      plane->commit();
      bench.mark_last(batch->mark);

      // A batch that fits in the queue is counted from its first beat on
      int operations = batch->messages + (8 * kWalkSteps + kWalkMoves) * batch->fresh;
      if (operations <= 128) {
        batch->counted = true;
        batch->need = 33 * batch->messages + (58 * kWalkSteps + 3 * kWalkMoves) * batch->fresh + 16;
      }
      batches->push_back(batch);
    });
    poll_record(bench, batch->poll);
    bench.wait_completions();
    bench.then_do([&bench, batch, totals]() {
      bench.axi_read(kRegStashUsed, [batch](uint32_t value) { batch->stash[1] = value & 0x7F; });
    });
    bench.then([batch]() { return batch->stash[1] >= 0; });
    bench.then_do([batch, totals]() {
      totals->fresh += batch->fresh;
      totals->doubles += batch->doubles;
      totals->stash_grew += std::max(0, batch->stash[1] - batch->stash[0]);
    });
  };

  int mark = 2000;
  for (bool alternate : {false, true}) {
    bench.then_do([&bench, traffic, alternate]() {
      bench.log(alternate ? "alternating bursts" : "overlapping bursts");
      traffic->alternate = alternate;
    });
    for (int batch = 0; batch < kRecordBatches; batch++) {
      round(++mark, batch % 2 == 1);
      bench.then_do(settle);
    }
  }

  // The last counts need the bursts to go on
  bench.then([batches, settle]() {
    settle();
    for (const auto& batch : *batches) {
      if (!batch->done) return false;
    }
    return true;
  });
  bench.then_do([&bench, traffic, watch, totals]() {
    traffic->running = false;
    watch->checking = false;
    std::array<double, kLanes> rate;
    for (int lane = 0; lane < kLanes; lane++) {
      rate[lane] = static_cast<double>(watch->keys[lane]) /
                   static_cast<double>(std::max<uint64_t>(watch->cycles[lane], 1));
    }
    char text[700];
    snprintf(text, sizeof text,
             "keys per cycle %.3f on lane 0 and %.3f on lane 1. Batches that fit in the queue: %d, "
             "record seen minus bound at worst %lld, longest %lld cycles from the first beat "
             "(bound %lld). Batches of several new keys: %d, at worst %lld, longest %lld (bound "
             "%lld). New keys %d, %d double, stash grew by %d",
             rate[0], rate[1], totals->batches[0], static_cast<long long>(totals->worst[0]),
             static_cast<long long>(totals->longest[0]),
             static_cast<long long>(totals->bound_of_longest[0]), totals->batches[1],
             static_cast<long long>(totals->worst[1]), static_cast<long long>(totals->longest[1]),
             static_cast<long long>(totals->bound_of_longest[1]), totals->fresh, totals->doubles,
             totals->stash_grew);
    bench.log(text);
    for (int lane = 0; lane < kLanes; lane++) {
      if (rate[lane] < 0.65 || rate[lane] > 0.75) {
        bench.fail("lane " + std::to_string(lane) + " offered " + std::to_string(rate[lane]) +
                   " keys per cycle, not about 0.7");
      }
    }
  });
  close_exact(bench, plane);
}

}  // namespace

bool run_exact_walk_test(Bench& bench, const std::string& name) {
  static const std::map<std::string, Variant> kVariants = {{"walk", Variant::kWalk},
                                                           {"abort", Variant::kAbort},
                                                           {"delete", Variant::kDelete},
                                                           {"shared", Variant::kShared},
                                                           {"double", Variant::kDouble}};
  if (name == "em_half_one") return test_half_walk(bench, Variant::kWalk, true), true;
  for (const auto& [tail, variant] : kVariants) {
    if (name == "em_half_" + tail) return test_half_walk(bench, variant, false), true;
    if (name == "em_half_one_" + tail && variant != Variant::kDouble) {
      return test_half_walk(bench, variant, true), true;
    }
  }
  if (name == "em_insert_wait") return test_insert_wait(bench), true;
  if (name == "em_burst_both") return test_burst_both(bench), true;
  return false;
}

}  // namespace ar
