// Top-level tests of damaged exact-match slots met by walks and repairs

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>

#include "ar_tests_em.h"

namespace ar {

namespace {

constexpr int kSingleProfile = 0;
constexpr int kDoubleProfile = 2;
constexpr uint32_t kRegStashUsed = 0x058;
constexpr int kSearchTries = 2000000;

using Slot = std::pair<int, int>;  // table, index

std::string slot_text(const Slot& slot) {
  char text[24];
  snprintf(text, sizeof text, "%d:0x%02X", slot.first, slot.second);
  return text;
}

// Where the placement rule puts the keys that the test inserts, with no
// walk: a single takes the first free of its four slots and a double the two
// lowest, half 0 in the lower table. Keys are named by their position in
// `items`, and a double's slots are listed half 0 first.
class SlotPlan {
 public:
  SlotPlan(Bench& bench, ExactPlane& plane, std::shared_ptr<const ExactSetup> setup)
      : bench_(bench), plane_(plane), setup_(std::move(setup)) {}

  Slot slot(const ExactItem& item, int table) const { return {table, plane_.index(item.key, table)}; }
  bool taken(const Slot& slot) const { return owner_.count(slot) || stale_.count(slot); }
  int owner(const Slot& slot) const {
    auto found = owner_.find(slot);
    return found == owner_.end() ? -1 : found->second;
  }
  const ExactItem& item(int id) const { return items_[id]; }
  Slot where(int id) const { return where_.at(id).front(); }
  const std::vector<Slot>& slots_of(int id) const { return where_.at(id); }
  bool placed(int id) const { return where_.count(id) != 0; }
  bool wide(int id) const { return items_[id].key.wide != 0; }

  std::vector<Slot> place(const ExactItem& item) const {
    std::vector<Slot> free;
    for (int table = 0; table < 4; table++) {
      if (!taken(slot(item, table))) free.push_back(slot(item, table));
    }
    size_t need = item.key.wide ? 2 : 1;
    if (free.size() < need) return {};
    free.resize(need);
    return free;
  }

  int add(const ExactItem& item, const std::vector<Slot>& at) {
    int id = static_cast<int>(items_.size());
    items_.push_back(item);
    for (const Slot& slot : at) owner_[slot] = id;
    where_[id] = at;
    return id;
  }

  // A single to `to`, or half `half` of a double
  void move(int id, const Slot& to, int half = 0) {
    owner_.erase(where_.at(id)[half]);
    owner_[to] = id;
    where_[id][half] = to;
  }

  void remove(int id) {
    for (const Slot& slot : where_.at(id)) owner_.erase(slot);
    where_.erase(id);
  }

  // A repair that clears one half of a double leaves the other in place
  void leave_half(int id, const Slot& cleared) {
    for (const Slot& slot : where_.at(id)) {
      if (slot != cleared) stale_[slot] = entry(slot);
    }
    remove(id);
  }

  void clear(const Slot& slot) {
    stale_.erase(slot);
    if (owner(slot) >= 0) remove(owner(slot));
  }

  // A new key of `profile` that `want` accepts
  ExactItem draw(int profile, const std::function<bool(const ExactItem&)>& want) {
    for (int tries = 0; tries < kSearchTries; tries++) {
      ExactItem item = plane_.make_item(profile, exact_result(bench_));
      item.probe.vrf = setup_->vrfs[bench_.random(setup_->vrfs.size())];
      if (!want(item)) continue;
      if (plane_.state(item.key) != Model::kExactAbsent || known(item.key)) continue;
      return item;
    }
    throw std::runtime_error("test: no exact-match key of the shape asked for");
  }

  // Queued inserts and deletes, committed 16 writes at a time
  int fill(const Slot& at) { return fill_at({at}); }

  int fill_at(const std::vector<Slot>& at) {
    int profile = at.size() == 2 ? kDoubleProfile : kSingleProfile;
    ExactItem item = draw(profile, [this, &at](const ExactItem& item) {
      if (plane_.index(item.key, at[0].first) != at[0].second) return false;
      return place(item) == at;
    });
    return insert(item);
  }

  int fill_any() {
    ExactItem item = draw(kSingleProfile, [this](const ExactItem& item) { return !place(item).empty(); });
    return insert(item);
  }

  int insert(const ExactItem& item) {
    std::vector<Slot> at = place(item);
    room(static_cast<int>(at.size()));
    plane_.insert(item, 1);
    return add(item, at);
  }

  void drop(int id) {
    room(static_cast<int>(where_.at(id).size()));
    plane_.remove(items_[id].key);
    remove(id);
  }

  void flush() {
    if (queued_) plane_.commit();
    queued_ = 0;
  }

  // The planned key whose half 0 or single entry `entry` holds, or -1
  int holder(const Word& entry) const {
    for (size_t id = 0; id < items_.size(); id++) {
      Word key = ExactPlane::key_word(items_[id].key);
      bool same = true;
      for (int bit = 0; bit < 160 && same; bit += 32) same = entry.get(bit, 32) == key.get(136 + bit, 32);
      if (same) return static_cast<int>(id);
    }
    return -1;
  }

  std::vector<int> present() const {
    std::vector<int> ids;
    for (const auto& [id, at] : where_) ids.push_back(id);
    return ids;
  }

  // The entry that slot `slot` holds by the plan, or an empty one
  Word entry(const Slot& slot) const {
    Word word;
    auto stale = stale_.find(slot);
    if (stale != stale_.end()) return stale->second;
    int id = owner(slot);
    if (id < 0) return word;
    const ExactItem& item = items_[id];
    Word key = ExactPlane::key_word(item.key);
    int half = item.key.wide && where_.at(id)[1] == slot ? 1 : 0;
    for (int bit = 0; bit < 160; bit += 32) {
      word.set(bit, 32, half == 0 ? key.get(136 + bit, 32) : bit < 128 ? key.get(bit, 32) : key.get(bit, 8));
    }
    word.set(160, 1, 1);
    word.set(161, 2, static_cast<uint64_t>(item.key.key_class));
    word.set(181, 18, item.result & 0x3FFFF);
    if (item.key.wide) {
      const Slot& other = where_.at(id)[1 - half];
      word.set(163, 1, 1);
      word.set(164, 1, static_cast<uint64_t>(half));
      word.set(165, 2, static_cast<uint64_t>(other.first));
      word.set(167, 14, static_cast<uint64_t>(other.second));
    }
    return word;
  }

 private:
  void room(int writes) {
    if (queued_ + writes > kMaxInPlace) flush();
    queued_ += writes;
  }

  bool known(const ExactKey& key) const {
    for (const auto& item : items_) {
      if (item.key == key) return true;
    }
    return false;
  }

  Bench& bench_;
  ExactPlane& plane_;
  std::shared_ptr<const ExactSetup> setup_;
  std::vector<ExactItem> items_;
  std::map<Slot, int> owner_;
  std::map<int, std::vector<Slot>> where_;
  std::map<Slot, Word> stale_;
  int queued_ = 0;
};

// Single-width keys at about 40% of the slots, with no walk
void prefill(Bench& bench, ExactPlane& plane, std::shared_ptr<SlotPlan> plan) {
  auto left = std::make_shared<int>(0);
  bench.then_do([&plane, left]() { *left = plane.slots() * 2 / 5; });
  bench.then([&bench, plan, left]() {
    if (*left <= 0) return true;
    if (bench.stream_backlog() > 200) return false;
    for (int i = 0; i < kMaxInPlace && *left > 0; i++, (*left)--) plan->fill_any();
    plan->flush();
    return false;
  });
  bench.wait_completions();
}

Site site_of(int lane, const Slot& slot) {
  return {lane, kTabExact, (slot.first << 14) | slot.second, 0};
}

void check_entry(Bench& bench, const SlotPlan& plan, const Slot& slot, int lane,
                 const Word& entry, const std::string& when) {
  Word want = plan.entry(slot);
  bool valid = entry.get(160, 1) != 0;
  std::string where = "slot " + slot_text(slot) + " in lane " + std::to_string(lane) + " " + when;
  if (!want.get(160, 1)) {
    if (valid) bench.fail(where + " holds an entry, expected none");
    return;
  }
  bool half_one = want.get(163, 1) && want.get(164, 1);
  bool same = true;
  for (int bit = 0; bit < 181 && same; bit += 32) {
    int width = std::min(32, 181 - bit);
    same = entry.get(bit, width) == want.get(bit, width);
  }
  if (!half_one) same = same && entry.get(181, 18) == want.get(181, 18);
  if (same) return;
  char fields[200];
  snprintf(fields, sizeof fields,
           " (seen class %d wide %d half %d link %d:0x%02X result 0x%05X, expected %d %d %d "
           "%d:0x%02X 0x%05X)",
           static_cast<int>(entry.get(161, 2)), static_cast<int>(entry.get(163, 1)),
           static_cast<int>(entry.get(164, 1)), static_cast<int>(entry.get(165, 2)),
           static_cast<int>(entry.get(167, 14)), static_cast<unsigned>(entry.get(181, 18)),
           static_cast<int>(want.get(161, 2)), static_cast<int>(want.get(163, 1)),
           static_cast<int>(want.get(164, 1)), static_cast<int>(want.get(165, 2)),
           static_cast<int>(want.get(167, 14)), static_cast<unsigned>(want.get(181, 18)));
  int owner = plan.owner(slot);
  std::string what = owner < 0 ? "a half left alone" : "key " + std::to_string(owner);
  int seen = plan.holder(entry);
  std::string found = seen < 0 ? "" : ", it holds key " + std::to_string(seen) +
                                          (plan.placed(seen) ? " planned at " + slot_text(plan.where(seen))
                                                             : " not planned");
  bench.fail(where + " does not hold " +
             (half_one ? "half 1 of " : want.get(163, 1) ? "half 0 of " : "") + what +
             (valid ? fields : " (empty)") + found);
}

// Both lanes' copies of `slots` must hold what the plan says: the planned
// entry, or nothing. Slots in `skip` are left out in the lane named. Indirect
// reads share IND_CTRL, so each starts when the one before has returned.
void check_plan(Bench& bench, std::shared_ptr<ExactPlane> plane, std::shared_ptr<SlotPlan> plan,
                std::shared_ptr<std::vector<Slot>> slots, std::shared_ptr<std::set<Site>> skip,
                const std::string& when) {
  auto done = std::make_shared<bool>(false);
  bench.then([&bench]() { return bench.axi_idle(); });
  bench.then_do([&bench, plane, plan, slots, skip, when, done]() {
    *done = false;
    auto step = std::make_shared<std::function<void(size_t)>>();
    *step = [&bench, plane, plan, slots, skip, when, done, step](size_t next) {
      if (next == slots->size() * kLanes) {
        *done = true;
        return;
      }
      int lane = static_cast<int>(next / slots->size());
      Slot slot = (*slots)[next % slots->size()];
      if (skip && skip->count(site_of(lane, slot))) {
        (*step)(next + 1);
        return;
      }
      plane->read_entry(lane, slot.first, slot.second, [&bench, plan, slot, lane, when, step,
                                                        next](const Word& entry, uint32_t) {
        check_entry(bench, *plan, slot, lane, entry, when);
        (*step)(next + 1);
      });
    };
    (*step)(0);
  });
  bench.then([done]() { return *done; });
}

void expect_stash_used(Bench& bench, int count, const std::string& when) {
  auto seen = std::make_shared<int>(-1);
  bench.then_do([&bench, seen]() {
    bench.axi_read(kRegStashUsed, [seen](uint32_t value) { *seen = static_cast<int>(value & 0x7F); });
  });
  bench.then([seen]() { return *seen >= 0; });
  bench.then_do([&bench, seen, count, when]() {
    if (*seen != count) {
      bench.fail("STASH_USED " + std::to_string(*seen) + " " + when + ", expected " +
                 std::to_string(count));
    }
  });
}

Word two_bits() {
  Word mask;
  mask.set(5, 1, 1);
  mask.set(47, 1, 1);
  return mask;
}

// Keys of present scene keys on one lane, none on the other, in one burst
// of back-to-back keys. A key that reads a slot damaged in that lane is left
// out, because a walk can rewrite the slot at any point of the burst.
struct Burst {
  int lane = -1;
  int left = 0;
  std::vector<ExactItem> pool;
  size_t turn = 0;
};

Bench::KeySource burst_source(ExactPlane& plane, std::shared_ptr<Burst> burst) {
  return [&plane, burst](int lane, Key& key) {
    if (lane != burst->lane || burst->left == 0 || burst->pool.empty()) return false;
    key = plane.probe(burst->pool[burst->turn++ % burst->pool.size()]);
    burst->left--;
    return true;
  };
}

std::vector<ExactItem> keys_clear_of(const ExactPlane& plane, const SlotPlan& plan,
                                     const std::set<Slot>& damaged) {
  std::vector<ExactItem> pool;
  for (int id : plan.present()) {
    const ExactItem& item = plan.item(id);
    bool clear = true;
    for (int table = 0; table < 4 && clear; table++) {
      clear = !damaged.count({table, plane.index(item.key, table)});
    }
    if (clear) pool.push_back(item);
  }
  return pool;
}

// A walk scene: the walker's four slots hold singles `home[t]`, and `next`
// holds the occupants of home[0]'s other slots. Every slot that the walk can
// read is taken but `free_end`, and `flagged` is an occupied slot read by an
// earlier quad read of the same step as `free_end`.
struct WalkScene {
  ExactItem walker;
  std::array<int, 4> home{};
  std::array<int, 4> next{-1, -1, -1, -1};
  Slot free_end;
  Slot flagged;
  std::vector<Slot> lane1;  // damaged in lane 1 alone
  std::vector<Slot> read;   // every slot the walk can read
};

std::vector<Slot> quad(const SlotPlan& plan, int id) {
  std::vector<Slot> slots;
  for (int table = 0; table < 4; table++) slots.push_back(plan.slot(plan.item(id), table));
  return slots;
}

// Takes every free slot among the quads of `ids` with a new key
void close_quads(SlotPlan& plan, const std::vector<int>& ids) {
  for (int id : ids) {
    for (const Slot& slot : quad(plan, id)) {
      if (!plan.taken(slot)) plan.fill(slot);
    }
  }
}

// A filler in `choices` that no scene key is and no quad of `others` reads
int pick_filler(Bench& bench, const SlotPlan& plan, const std::vector<Slot>& choices,
                const std::set<int>& scene, const std::vector<int>& others,
                const std::set<Slot>& avoid) {
  std::set<Slot> read_elsewhere = avoid;
  for (int id : others) {
    for (const Slot& slot : quad(plan, id)) read_elsewhere.insert(slot);
  }
  std::vector<int> ids;
  for (const Slot& slot : choices) {
    int id = plan.owner(slot);
    if (id >= 0 && !scene.count(id) && !read_elsewhere.count(slot)) ids.push_back(id);
  }
  if (ids.empty()) return -1;
  return ids[bench.random(ids.size())];
}

// Builds the scene and queues its batches. With `deep` the walk must go on
// from home[0] (the walk pointer at table 0) and find the free end in the
// quad of next[2], the occupant of home[0]'s table 2 slot. Otherwise the
// free end is in home[3]'s quad.
bool build_walk(Bench& bench, SlotPlan& plan, WalkScene& scene, bool deep) {
  std::array<Slot, 4> x;
  for (int tries = 0;; tries++) {
    if (tries == 1000) throw std::runtime_error("test: no walker with four free slots");
    scene.walker = plan.draw(kSingleProfile, [&plan](const ExactItem& item) {
      return plan.place(item).size() == 1 && plan.place(item)[0].first == 0 &&
             !plan.taken(plan.slot(item, 1)) && !plan.taken(plan.slot(item, 2)) &&
             !plan.taken(plan.slot(item, 3));
    });
    for (int table = 0; table < 4; table++) x[table] = plan.slot(scene.walker, table);
    break;
  }

  // Homes in table order, so that each finds its lower tables taken
  std::set<int> scene_ids;
  for (int table = 0; table < 4; table++) {
    scene.home[table] = plan.fill(x[table]);
    scene_ids.insert(scene.home[table]);
  }
  std::vector<int> homes(scene.home.begin(), scene.home.end());
  close_quads(plan, homes);
  std::set<Slot> walker_slots(x.begin(), x.end());

  if (!deep) {
    // Free end in home[3]'s quad, flag in home[0]'s
    std::vector<Slot> ends = quad(plan, scene.home[3]);
    ends.pop_back();
    int end = pick_filler(bench, plan, ends, scene_ids, {scene.home[0], scene.home[1], scene.home[2]},
                          walker_slots);
    std::vector<Slot> flags = quad(plan, scene.home[0]);
    flags.erase(flags.begin());
    int flag = pick_filler(bench, plan, flags, scene_ids,
                           {scene.home[1], scene.home[2], scene.home[3]}, walker_slots);
    if (end < 0 || flag < 0 || end == flag) return false;
    scene.free_end = plan.where(end);
    scene.flagged = plan.where(flag);
    plan.drop(end);
    scene.lane1 = {scene.free_end};
    for (int id : homes) {
      for (const Slot& slot : quad(plan, id)) scene.read.push_back(slot);
    }
  } else {
    for (int table = 1; table < 4; table++) {
      scene.next[table] = plan.owner(plan.slot(plan.item(scene.home[0]), table));
      scene_ids.insert(scene.next[table]);
    }
    std::vector<int> nexts = {scene.next[1], scene.next[2], scene.next[3]};
    close_quads(plan, nexts);

    // Free end in next[2]'s quad, flag in next[1]'s, and next[2]'s own
    // slot damaged in lane 1 as well
    std::vector<int> others = homes;
    others.push_back(scene.next[1]);
    others.push_back(scene.next[3]);
    std::vector<Slot> ends = quad(plan, scene.next[2]);
    ends.erase(ends.begin() + 2);
    int end = pick_filler(bench, plan, ends, scene_ids, others, walker_slots);
    others = homes;
    others.push_back(scene.next[2]);
    others.push_back(scene.next[3]);
    std::vector<Slot> flags = quad(plan, scene.next[1]);
    flags.erase(flags.begin() + 1);
    int flag = pick_filler(bench, plan, flags, scene_ids, others, walker_slots);
    if (end < 0 || flag < 0 || end == flag) return false;
    scene.free_end = plan.where(end);
    scene.flagged = plan.where(flag);
    plan.drop(end);
    scene.lane1 = {plan.where(scene.next[2]), scene.free_end};
    for (int id : homes) {
      for (const Slot& slot : quad(plan, id)) scene.read.push_back(slot);
    }
    for (int id : nexts) {
      for (const Slot& slot : quad(plan, id)) scene.read.push_back(slot);
    }
  }
  std::sort(scene.read.begin(), scene.read.end());
  scene.read.erase(std::unique(scene.read.begin(), scene.read.end()), scene.read.end());
  return true;
}

// One walk with lane 0's copy of `flagged` and lane 1's copies of the
// `lane1` slots damaged, under a burst on lane 1
void damaged_walk(Bench& bench, std::shared_ptr<ExactPlane> plane, std::shared_ptr<SlotPlan> plan,
                  std::shared_ptr<Burst> burst, bool deep) {
  auto scene = std::make_shared<WalkScene>();
  auto slots = std::make_shared<std::vector<Slot>>();
  auto skip = std::make_shared<std::set<Site>>();
  int bound = deep ? 2 : 1;
  std::string name = deep ? "second-step walk" : "first-step walk";

  // Scene, with the free end's key deleted in a batch of its own
  bench.then_do([&bench, plane, plan, scene, slots, name, deep]() {
    // A failed draw leaves its keys in the table
    for (int draw = 0;; draw++) {
      if (draw == 20) throw std::runtime_error("test: no " + name + " scene in 20 draws");
      if (build_walk(bench, *plan, *scene, deep)) break;
    }
    plan->flush();
    *slots = scene->read;
    for (int table = 0; table < 4; table++) slots->push_back(plan->slot(scene->walker, table));
    std::sort(slots->begin(), slots->end());
    slots->erase(std::unique(slots->begin(), slots->end()), slots->end());
    std::string text = name + ": walker at";
    for (int table = 0; table < 4; table++) text += " " + slot_text(plan->slot(scene->walker, table));
    text += ", free end " + slot_text(scene->free_end) + ", flagged in lane 0 " +
            slot_text(scene->flagged) + ", damaged in lane 1";
    for (const Slot& slot : scene->lane1) text += " " + slot_text(slot);
    bench.log(text);
  });
  bench.wait_completions();
  check_plan(bench, plane, plan, slots, nullptr, "before the " + name);

  // Damage
  bench.then_do([&bench, scene, skip]() {
    skip->clear();
    skip->insert(site_of(0, scene->flagged));
    bench.store().flip(site_of(0, scene->flagged), two_bits(), bench.current_epoch());
    for (const Slot& slot : scene->lane1) {
      skip->insert(site_of(1, slot));
      bench.store().flip(site_of(1, slot), two_bits(), bench.current_epoch());
    }
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0; });
  bench.wait_cycles(4);

  // The insert, early in a 256-key burst on lane 1. Lane 0 is idle, so it
  // answers every quad read first.
  bench.then_do([&bench, plane, plan, scene, burst]() {
    std::set<Slot> damaged(scene->lane1.begin(), scene->lane1.end());
    damaged.insert(scene->flagged);
    burst->pool = keys_clear_of(*plane, *plan, damaged);
    burst->lane = 1;
    burst->left = 256;
    bench.set_keys(true);
  });
  bench.wait_cycles(12);
  bench.then_do([&bench, plane, plan, scene, bound, deep]() {
    bench.axi_write(kRegKickBound, static_cast<uint32_t>(bound));
    plane->insert(scene->walker, 1);
    plane->expect_damage(0);
    // The moves rewrite the lane 1 slots before the commit in both lanes
    for (const Slot& slot : scene->lane1) bench.store().heal(site_of(1, slot), bench.open_epoch());
    plane->commit();

    // Expected moves
    if (deep) {
      Slot vacated = plan->where(scene->next[2]);
      plan->move(scene->next[2], scene->free_end);
      plan->move(scene->home[0], vacated);
    } else {
      plan->move(scene->home[3], scene->free_end);
    }
    plan->add(scene->walker, {plan->slot(scene->walker, deep ? 0 : 3)});
  });
  bench.wait_completions();
  bench.then([burst]() { return burst->left == 0; });
  bench.then_do([&bench]() { bench.set_keys(false); });
  bench.then([&bench]() { return bench.keys_idle(); });
  bench.then_do([skip, scene]() {
    skip->clear();
    skip->insert(site_of(0, scene->flagged));
  });
  check_plan(bench, plane, plan, slots, skip, "after the " + name);
  expect_stash_used(bench, 0, "after the " + name);

  // Repair of the flagged slot, which reads clean from lane 1 and clears its
  // key
  bench.then_do([&bench, plane, plan, scene]() {
    int id = plan->owner(scene->flagged);
    plane->repair(scene->flagged.first, scene->flagged.second, &plan->item(id).key);
    plane->expect_damage(0);
    plane->commit();
    plan->remove(id);
  });
  bench.wait_completions();
  check_plan(bench, plane, plan, slots, nullptr, "after the repair that follows the " + name);
  bench.then_do([&bench]() { bench.axi_write(kRegKickBound, 10); });
}

// top_em_ecc_walk: walks whose quad reads meet a slot damaged in lane 0
// alone, answered first by lane 0 under a burst on lane 1, while slots read
// later in the same step are damaged in lane 1 alone. Every table must come
// from a clean copy: the walk uses the free end and moves the entry in the
// damaged slot, and bit 29 stays clear.
void test_em_ecc_walk(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto plan = std::make_shared<SlotPlan>(bench, *plane, setup);
  auto burst = std::make_shared<Burst>();
  bench.set_min_results(400);
  bench.set_max_cycles(400000);
  bench.set_rate(1.0, 256);
  bench.set_key_source(burst_source(*plane, burst));
  open_exact(bench, *plane, setup);
  prefill(bench, *plane, plan);

  damaged_walk(bench, plane, plan, burst, false);
  damaged_walk(bench, plane, plan, burst, true);

  // Every present key once in each lane
  bench.then_do([&bench, plane, plan, burst]() {
    burst->pool = keys_clear_of(*plane, *plan, {});
    burst->lane = 0;
    burst->left = static_cast<int>(burst->pool.size());
    bench.set_keys(true);
  });
  bench.then([burst]() { return burst->left == 0; });
  bench.then_do([plane, plan, burst]() {
    burst->lane = 1;
    burst->left = static_cast<int>(burst->pool.size());
  });
  bench.then([burst]() { return burst->left == 0; });
  close_exact(bench, plane);
}

// The model's answer for a repair of `slot`, with the batch view taken from
// the plan. `written` lists the slots that the open batch writes.
RepairOutcome repair_outcome(Bench& bench, const SlotPlan& plan, const ExactPlane& plane,
                             const Slot& slot, const std::set<Slot>& written) {
  auto view = [&bench, &plan, &written](int table, int index) {
    RepairSlot seen;
    seen.entry = plan.entry({table, index});
    bool bad = true;
    for (int lane = 0; lane < kLanes; lane++) {
      Site site{lane, kTabExact, (table << 14) | index, 0};
      bad = bad && bench.store().severity(site, bench.current_epoch()) == kUncorrectable;
    }
    seen.uncorrectable = bad && !written.count({table, index});
    return seen;
  };
  return Model::em_repair_outcome(slot.first, slot.second, view(slot.first, slot.second), view,
                                  plane.log2());
}

std::string outcome_text(const RepairOutcome& outcome) {
  std::string text = outcome.partner_cleared ? "partner cleared" : "slot cleared alone";
  if (outcome.damaged) text += ", bit 29";
  if (outcome.alone) text += ", bit 30";
  return text;
}

// Every slot of every planned key and of `extra`
std::vector<Slot> plan_slots(const SlotPlan& plan, const std::vector<int>& ids,
                             const std::vector<Slot>& extra) {
  std::set<Slot> all(extra.begin(), extra.end());
  for (int id : ids) {
    for (int table = 0; table < 4; table++) all.insert(plan.slot(plan.item(id), table));
  }
  return {all.begin(), all.end()};
}

// A double at tables 0 and 2: its table 1 slot is taken and the others free
int place_pair(SlotPlan& plan) {
  ExactItem item = plan.draw(kDoubleProfile, [&plan](const ExactItem& item) {
    std::vector<Slot> at = plan.place(item);
    return at.size() == 2 && at[0].first == 0 && at[1].first == 2 &&
           !plan.taken(plan.slot(item, 3));
  });
  return plan.insert(item);
}

void damage_both(Bench& bench, std::shared_ptr<std::vector<Slot>> where) {
  bench.then_do([&bench]() { bench.set_keys(false); });
  bench.then([&bench]() { return bench.keys_idle(); });
  bench.then_do([&bench, where]() {
    for (int lane = 0; lane < kLanes; lane++) {
      bench.store().flip(site_of(lane, where->front()), two_bits(), bench.current_epoch());
    }
  });
  bench.then([&bench]() { return bench.store().flips_pending() == 0; });
  bench.wait_cycles(4);
  bench.then_do([&bench]() { bench.set_keys(true); });
}

struct RepairScene {
  int pair = -1;
  int other = -1;  // the key published in a slot that a repair cleared
  Slot low, high;  // the pair's slots in tables 0 and 2
};

// One order of repairs of a damaged pair. With `high_first` the table 2
// half is damaged and repaired first, and a double then takes that slot.
// Otherwise the table 0 half goes first and a single takes its slot.
void repair_in_order(Bench& bench, std::shared_ptr<ExactPlane> plane,
                     std::shared_ptr<SlotPlan> plan, std::shared_ptr<std::vector<ExactItem>> focus,
                     bool high_first) {
  auto scene = std::make_shared<RepairScene>();
  auto slots = std::make_shared<std::vector<Slot>>();
  auto target = std::make_shared<std::vector<Slot>>();
  std::string order = high_first ? "table 2 half first" : "table 0 half first";

  bench.then_do([&bench, plan, scene, slots, target, focus, high_first, order]() {
    scene->pair = place_pair(*plan);
    plan->flush();
    scene->low = plan->slots_of(scene->pair)[0];
    scene->high = plan->slots_of(scene->pair)[1];
    *target = {high_first ? scene->high : scene->low};
    *focus = {plan->item(scene->pair)};
    *slots = plan_slots(*plan, {scene->pair}, {});
    bench.log("repairs, " + order + ": pair at " + slot_text(scene->low) + " and " +
              slot_text(scene->high));
  });
  bench.wait_completions();
  check_plan(bench, plane, plan, slots, nullptr, "after the pair's insert (" + order + ")");
  damage_both(bench, target);
  bench.wait_cycles(300);

  // The damaged half reads uncorrectable and is cleared alone
  bench.then_do([&bench, plane, plan, scene, target, order]() {
    const Slot& first = target->front();
    RepairOutcome outcome = repair_outcome(bench, *plan, *plane, first, {});
    bench.log("first repair " + slot_text(first) + ": " + outcome_text(outcome));
    plane->repair(first.first, first.second, &plan->item(scene->pair).key, &outcome);
    plane->commit();
    plan->leave_half(scene->pair, first);
  });
  bench.wait_completions();
  check_plan(bench, plane, plan, slots, nullptr, "after the first repair (" + order + ")");

  // A new key takes the cleared slot
  bench.then_do([&bench, plan, scene, target, slots, focus, high_first]() {
    const Slot first = target->front();
    ExactItem item;
    if (high_first) {
      item = plan->draw(kDoubleProfile, [&plan, first](const ExactItem& item) {
        std::vector<Slot> at = plan->place(item);
        return at.size() == 2 && at[0].first == 1 && at[1] == first;
      });
    } else {
      item = plan->draw(kSingleProfile, [&plan, first](const ExactItem& item) {
        std::vector<Slot> at = plan->place(item);
        return at.size() == 1 && at[0] == first;
      });
    }
    scene->other = plan->insert(item);
    plan->flush();
    focus->push_back(item);
    *slots = plan_slots(*plan, {scene->other}, *slots);
    bench.log("key " + std::to_string(scene->other) + " published at " +
              slot_text(plan->where(scene->other)) +
              (high_first ? " and " + slot_text(plan->slots_of(scene->other)[1]) : ""));
  });
  bench.wait_completions();
  check_plan(bench, plane, plan, slots, nullptr, "after the new key's insert (" + order + ")");

  // The other half reads clean, and its link names a slot that the new key
  // holds, so it is cleared alone
  bench.then_do([&bench, plane, plan, scene, high_first]() {
    Slot second = high_first ? scene->low : scene->high;
    RepairOutcome outcome = repair_outcome(bench, *plan, *plane, second, {});
    bench.log("second repair " + slot_text(second) + ": " + outcome_text(outcome));
    if (outcome.partner_cleared) bench.fail("the model clears the new key as a partner");
    plane->repair(second.first, second.second, &plan->item(scene->pair).key, &outcome);
    plane->commit();
    plan->clear(second);
  });
  bench.wait_completions();
  check_plan(bench, plane, plan, slots, nullptr, "after the second repair (" + order + ")");
  bench.wait_cycles(300);
}

// A pair at tables 0 and 2 with a free slot in table 3, and a single whose
// only path moves the pair's table 2 half there and takes its slot
struct MoveScene {
  int pair = -1;
  ExactItem walker;
  Slot low, high, free_end;
};

bool build_move(SlotPlan& plan, MoveScene& scene) {
  scene.pair = place_pair(plan);
  scene.low = plan.slots_of(scene.pair)[0];
  scene.high = plan.slots_of(scene.pair)[1];
  scene.free_end = plan.slot(plan.item(scene.pair), 3);
  Slot side = plan.slot(plan.item(scene.pair), 1);
  scene.walker = plan.draw(kSingleProfile, [&plan, &scene, side](const ExactItem& item) {
    if (plan.slot(item, 2) != scene.high) return false;
    for (int table : {0, 1, 3}) {
      Slot slot = plan.slot(item, table);
      if (slot == scene.low || slot == scene.free_end || slot == side) return false;
    }
    return true;
  });

  // The walker's other slots hold singles whose own slots are all taken
  std::vector<int> singles;
  for (int table : {0, 1, 3}) {
    Slot slot = plan.slot(scene.walker, table);
    int id = plan.owner(slot);
    if (id < 0) id = plan.fill(slot);
    if (plan.wide(id)) return false;
    singles.push_back(id);
  }
  for (int id : singles) {
    for (const Slot& slot : quad(plan, id)) {
      if (slot == scene.free_end) return false;
    }
  }
  close_quads(plan, singles);
  return !plan.taken(scene.free_end);
}

// `later`: the repair goes in the next batch, queued behind the walk's
// commit, so the walk's publish still holds its lock. `of_low`: the repair
// names the pair's table 0 half, otherwise the slot the walker takes.
void repair_after_move(Bench& bench, std::shared_ptr<ExactPlane> plane,
                       std::shared_ptr<SlotPlan> plan,
                       std::shared_ptr<std::vector<ExactItem>> focus, bool later, bool of_low) {
  auto scene = std::make_shared<MoveScene>();
  auto slots = std::make_shared<std::vector<Slot>>();
  std::string name = std::string(of_low ? "repair of the moved pair's table 0 half"
                                        : "repair of the walker's slot") +
                     (later ? " in the next batch" : " in the walk's batch");

  bench.then_do([&bench, plan, scene, slots, focus, name]() {
    for (int draw = 0;; draw++) {
      if (draw == 20) throw std::runtime_error("test: no move scene in 20 draws");
      if (build_move(*plan, *scene)) break;
    }
    plan->flush();
    *slots = plan_slots(*plan, {scene->pair}, {});
    for (int table = 0; table < 4; table++) {
      Slot slot = plan->slot(scene->walker, table);
      slots->push_back(slot);
      int id = plan->owner(slot);
      if (id >= 0) {
        std::vector<Slot> more = plan_slots(*plan, {id}, {});
        slots->insert(slots->end(), more.begin(), more.end());
      }
    }
    std::sort(slots->begin(), slots->end());
    slots->erase(std::unique(slots->begin(), slots->end()), slots->end());
    *focus = {plan->item(scene->pair), scene->walker};
    for (int table : {0, 1, 3}) focus->push_back(plan->item(plan->owner(plan->slot(scene->walker, table))));
    bench.log(name + ": pair at " + slot_text(scene->low) + " and " + slot_text(scene->high) +
              ", free end " + slot_text(scene->free_end));
  });
  bench.wait_completions();
  check_plan(bench, plane, plan, slots, nullptr, "before the walk (" + name + ")");
  bench.wait_cycles(200);

  // The walk moves the table 2 half to table 3, rewrites the table 0 half's
  // link, and publishes the walker in the table 2 slot
  bench.then_do([&bench, plane, plan, scene, later, of_low, name]() {
    bench.axi_write(kRegKickBound, 1);
    plane->insert(scene->walker, 1);
    if (later) plane->commit();
    plan->move(scene->pair, scene->free_end, 1);
    int walker = plan->add(scene->walker, {scene->high});
    std::set<Slot> written;
    if (!later) written.insert(scene->high);

    Slot repaired = of_low ? scene->low : scene->high;
    RepairOutcome outcome = repair_outcome(bench, *plan, *plane, repaired, written);
    bench.log(name + ": " + outcome_text(outcome));
    const ExactKey& key = plan->item(of_low ? scene->pair : walker).key;
    plane->repair(repaired.first, repaired.second, &key, &outcome, !later && !of_low);
    plane->commit();
    if (outcome.partner_cleared) {
      plan->remove(scene->pair);
    } else {
      plan->clear(repaired);
    }
    if (of_low && !outcome.partner_cleared) bench.fail("the model keeps the moved half");
  });
  bench.wait_completions();
  bench.wait_cycles(300);
  check_plan(bench, plane, plan, slots, nullptr, "after the " + name);
  bench.then_do([&bench]() { bench.axi_write(kRegKickBound, 10); });
}

void open_repair_test(Bench& bench, std::shared_ptr<ExactPlane> plane,
                      std::shared_ptr<ExactSetup> setup, std::shared_ptr<SlotPlan> plan,
                      std::shared_ptr<std::vector<ExactItem>> focus) {
  bench.set_min_results(2000);
  bench.set_max_cycles(400000);
  bench.set_rate(0.5, 16);
  bench.set_key_source(exact_source(bench, *plane, setup, focus));
  open_exact(bench, *plane, setup);
  prefill(bench, *plane, plan);
  bench.then_do([&bench]() { bench.set_keys(true); });
}

// The class counts as the model has them, one key of each class repaired
void close_repair_test(Bench& bench, std::shared_ptr<ExactPlane> plane,
                       std::shared_ptr<ExactSetup> setup,
                       std::shared_ptr<std::vector<ExactItem>> focus) {
  for (int profile : {kSingleProfile, kDoubleProfile}) {
    auto of = std::make_shared<ExactItem>();
    bench.then_do([plane, of, focus, profile]() {
      of->key.key_class = plane->profile(profile).key_class;
      focus->clear();
    });
    check_class_count(bench, plane, setup, of);
  }
  bench.wait_cycles(500);
  close_exact(bench, plane);
}

// top_em_repair_order: a pair at tables 0 and 2 damaged in one half, which
// is repaired alone. A new key takes that slot, and the repair of the other
// half must leave it. Both orders.
void test_em_repair_order(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto plan = std::make_shared<SlotPlan>(bench, *plane, setup);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  open_repair_test(bench, plane, setup, plan, focus);
  repair_in_order(bench, plane, plan, focus, false);
  repair_in_order(bench, plane, plan, focus, true);
  close_repair_test(bench, plane, setup, focus);
}

// top_em_repair_moved: a walk moves a pair's table 2 half, and a repair in
// the same batch names the pair's table 0 half, which follows the rewritten
// link, or the slot the walk publishes into, which is cleared alone
void test_em_repair_moved(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto plan = std::make_shared<SlotPlan>(bench, *plane, setup);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  open_repair_test(bench, plane, setup, plan, focus);
  repair_after_move(bench, plane, plan, focus, false, true);
  repair_after_move(bench, plane, plan, focus, false, false);
  close_repair_test(bench, plane, setup, focus);
}

// top_em_repair_locked: the same repairs in the batch after the walk's,
// queued while the walk's publish still locks the old partner slot
void test_em_repair_locked(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  auto plan = std::make_shared<SlotPlan>(bench, *plane, setup);
  auto focus = std::make_shared<std::vector<ExactItem>>();
  open_repair_test(bench, plane, setup, plan, focus);
  repair_after_move(bench, plane, plan, focus, true, true);
  repair_after_move(bench, plane, plan, focus, true, false);
  close_repair_test(bench, plane, setup, focus);
}

}  // namespace

bool run_exact_damage_test(Bench& bench, const std::string& name) {
  if (name == "em_ecc_walk") return test_em_ecc_walk(bench), true;
  if (name == "em_repair_order") return test_em_repair_order(bench), true;
  if (name == "em_repair_moved") return test_em_repair_moved(bench), true;
  if (name == "em_repair_locked") return test_em_repair_locked(bench), true;
  return false;
}

}  // namespace ar
