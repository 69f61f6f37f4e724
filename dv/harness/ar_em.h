// Exact-match control plane of the top-level testbench
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "ar_bench.h"

namespace ar {

// Profile fields that build the exact-match key
struct ExactProfile {
  bool enabled = true;
  bool wide = false;
  int key_class = 0;
  std::array<int, kExactBytes> select{};
  std::array<uint8_t, kExactBytes> mask{};
};

// A key the harness inserted, with a header and profile that build it
struct ExactItem {
  ExactKey key;
  Key probe;
  uint32_t result = 0;
};

// Where an entry sits, as the indirect reads of table 14 found it
struct ExactPlace {
  bool found = false;
  int table = 0;   // of half 0 for a double
  int index = 0;
  int partner_table = 0;
  int partner_index = 0;
};

struct ExactTotals {
  uint64_t inserted = 0;
  uint64_t failed = 0;
  uint64_t unknown = 0;
  uint64_t deleted = 0;
  uint64_t batches = 0;
  std::array<uint64_t, 3> records{};  // record counts of every batch, aborted ones too
};

class ExactPlane {
 public:
  explicit ExactPlane(Bench& bench);
  void reset();  // after a reset of the block, with the model's

  // Messages of the open batch
  // `expect`: 1 must succeed, 0 must fail, -1 either
  void insert(const ExactItem& item, int expect = -1);
  void class_limit(int key_class, int limit, bool enable);
  void remove(const ExactKey& key);
  // `held` is the key the test found in the slot.
  // `outcome` is the model's answer from the slot and its partner as the
  // test read them, and `merged` tells that the open batch already writes
  // the slot.
  void repair(int table, int index, const ExactKey* held = nullptr,
              const RepairOutcome* outcome = nullptr, bool merged = false);
  void commit(const CommitOptions& options = CommitOptions());
  // Where a present key sits, as indirect reads showed it: a table slot (or
  // two halves) or the stash. Rewrites and deletes of the key then predict
  // their writes exactly.
  void place_hint(const ExactKey& key, bool in_table) { placed_[key] = in_table; }
  // Bits 29 and 30 of the open batch's record: 0 clear, 1 set, 2 either
  void expect_damage(int damage) { batch_.damage = damage; }
  void expect_alone(int alone) { batch_.alone = alone; }
  int writes_max() const { return batch_.writes_max; }

  // Keys and places
  int log2() const { return bench_.model().exact_log2(); }
  int slots() const { return 4 << log2(); }
  int index(const ExactKey& key, int table) const { return exact_index(key, table, log2()); }
  int state(const ExactKey& key) const { return bench_.model().em_state(key); }
  std::vector<ExactItem> present() const;  // certainly present in the open batch
  const std::vector<ExactItem>& items() const { return items_; }
  bool any_open() const { return open_batches_ > 0; }
  const ExactTotals& totals() const { return totals_; }
  void on_failure(std::function<void(const ExactItem&)> hook) { failure_hook_ = std::move(hook); }

  // Stimulus
  ExactItem make_item(int profile, uint32_t result);
  ExactItem item_from(const Key& probe, uint32_t result) const;
  Key probe(const ExactItem& item);
  bool aimed_key(int lane, Key& key, double present_share);
  void set_profile(int profile, const ExactProfile& spec) { profiles_[profile] = spec; }
  const ExactProfile& profile(int profile) const { return profiles_[profile]; }

  // Indirect reads of the exact-match tables and the stash valid bits
  void read_entry(int lane, int table, int index, std::function<void(const Word&, uint32_t)> done);
  void locate(const ExactKey& key, std::function<void(const ExactPlace&)> done);
  void count_stash(int lane, std::function<void(int)> done);

  static Word key_word(const ExactKey& key);

 private:
  struct Insert {
    uint64_t id = 0;  // 0 for a rewrite
    ExactItem item;
    int expect = -1;
    bool performed = true;
  };

  // New in-place writes of one message, after merging with the batch's
  // earlier writes
  struct Step {
    int low = 0;
    int high = 0;
    int insert = -1;  // index in `inserts`
    int deleted = Model::kExactAbsent;
  };

  struct Batch {
    std::vector<Insert> inserts;
    int rewrites = 0;
    int deletes_sure = 0;
    int deletes_maybe = 0;
    int writes_min = 0;  // beyond the new inserts', which the outcome decides
    int writes_max = 0;
    int damage = 0;
    int alone = 0;
    std::vector<ExactKey> touched;
    std::vector<Step> steps;
    bool clears = false;  // a slot of the batch may hold a pending clear
    bool cut = false;     // past 16 writes: aborted with code 7
  };

  bool touched(const ExactKey& key) const;
  void touch(const ExactKey& key);
  void cut_batch(Batch& batch) const;
  std::string settle(const Batch& batch, const ExactCounts& counts);

  Bench& bench_;
  Batch batch_;
  std::vector<ExactItem> items_;
  std::array<ExactProfile, kProfiles> profiles_{};
  std::map<ExactKey, bool> placed_;
  ExactTotals totals_;
  int open_batches_ = 0;
  std::function<void(const ExactItem&)> failure_hook_;
};

}  // namespace ar
