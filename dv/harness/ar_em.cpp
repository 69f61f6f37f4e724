// Exact-match control plane of the top-level testbench

#include "ar_em.h"

#include <algorithm>
#include <stdexcept>

namespace ar {

namespace {

constexpr int kSingleBytes = 20;
constexpr int kTabStash = 15;
constexpr int kTabClassLimit = 26;
constexpr int kStashEntries = 64;

Word result_beat(const ExactItem& item) {
  return word_of((item.result & 0x3FFFF) | (static_cast<uint64_t>(item.key.key_class & 3) << 18) |
                 (static_cast<uint64_t>(item.key.wide & 1) << 20));
}

uint32_t indirect_ctrl(int lane, int table, int addr) {
  return (1u << 31) | (static_cast<uint32_t>(lane) << 30) | (static_cast<uint32_t>(table) << 25) |
         (static_cast<uint32_t>(addr) & 0xFFFFF);
}

}  // namespace

ExactPlane::ExactPlane(Bench& bench) : bench_(bench) {}

// Keys inserted before the reset stay as probes that must miss
void ExactPlane::reset() {
  batch_ = Batch();
  open_batches_ = 0;
  totals_.records = {};
  placed_.clear();
}

Word ExactPlane::key_word(const ExactKey& key) {
  Word word;
  for (int j = 0; j < kExactBytes; j++) word.set(288 - 8 * j, 8, key.bytes[j]);
  return word;
}

// Messages

bool ExactPlane::touched(const ExactKey& key) const {
  return std::find(batch_.touched.begin(), batch_.touched.end(), key) != batch_.touched.end();
}

// A key touched twice in a batch can have two of its writes merged into one
void ExactPlane::touch(const ExactKey& key) {
  if (std::find(batch_.touched.begin(), batch_.touched.end(), key) != batch_.touched.end()) {
    batch_.writes_min--;
  } else {
    batch_.touched.push_back(key);
  }
}

void ExactPlane::insert(const ExactItem& item, int expect) {
  int before = state(item.key);
  if (before == Model::kExactMaybe) {
    throw std::runtime_error("harness: insert of a key whose earlier insert is undecided");
  }
  std::vector<Beat> message;
  Beat header;
  header.data = msg_header(kMsgEmInsert, kTabExact, 5, 0, 0);
  message.push_back(header);
  msg_append_word(message, key_word(item.key), 5);
  msg_append_word(message, result_beat(item), 1);
  message.back().last = true;

  int width = item.key.wide ? 2 : 1;
  auto hint = placed_.find(item.key);
  bool known = before == Model::kExactPresent && hint != placed_.end();
  Step step;
  step.insert = static_cast<int>(batch_.inserts.size());
  if (touched(item.key)) {
    step.high = width;
  } else if (before == Model::kExactPresent) {
    step.low = known && !hint->second ? 2 : width;
    step.high = known ? step.low : 2;
  } else {
    // A new key can take a slot whose clear the batch already writes
    step.low = expect == 1 && !batch_.clears ? width : 0;
    step.high = width;
  }
  batch_.steps.push_back(step);
  if (before != Model::kExactPresent) placed_.erase(item.key);

  touch(item.key);
  uint64_t id = bench_.model().em_insert(bench_.open_epoch(), item.key, item.result);
  batch_.inserts.push_back({id, item, expect});
  if (before == Model::kExactPresent) {
    // One write per half, or a new stash entry set and the old one cleared
    batch_.rewrites++;
    batch_.writes_min += width;
    batch_.writes_max += known ? step.high : 2;
  } else {
    batch_.writes_max += width;
  }
  items_.push_back(item);
  bench_.queue_beats(message);
}

// Table 26 is held by the insert engine and written outside a commit
void ExactPlane::class_limit(int key_class, int limit, bool enable) {
  std::vector<Beat> message;
  msg_write(message, {kTabClassLimit, key_class,
                      word_of((static_cast<uint64_t>(enable) << 17) | (limit & 0x1FFFF)), 1});
  bench_.queue_beats(message);
}

void ExactPlane::remove(const ExactKey& key) {
  std::vector<Beat> message;
  Beat header;
  header.data = msg_header(kMsgEmDelete, kTabExact, 4, 0, 0, key.key_class | key.wide << 2);
  message.push_back(header);
  msg_append_word(message, key_word(key), 5);
  message.back().last = true;

  // Each present key has one placement: a slot, two halves or a stash entry
  int width = key.wide ? 2 : 1;
  auto hint = placed_.find(key);
  bool known = hint != placed_.end();
  int placed = known ? (hint->second ? width : 1) : -1;
  bool again = touched(key);
  Step step;

  touch(key);
  int before = bench_.model().em_delete(bench_.open_epoch(), key);
  step.deleted = before;
  if (before == Model::kExactPresent) {
    batch_.deletes_sure++;
    batch_.writes_min += known ? placed : 1;
    batch_.writes_max += known ? placed : 2;
    step.low = again ? 0 : known ? placed : 1;
    step.high = again ? width : known ? placed : width;
    batch_.clears = true;
  } else if (before == Model::kExactMaybe) {
    batch_.deletes_maybe++;
    batch_.writes_max += 2;
    step.high = width;
    batch_.clears = true;
  }
  batch_.steps.push_back(step);
  placed_.erase(key);
  bench_.queue_beats(message);
}

// The store tells whether both lanes' copies are uncorrectable. Without an
// outcome from the model, a clean entry of a present key is taken to be
// consistent and kept, and a half of an absent key to be an orphan.
void ExactPlane::repair(int table, int index, const ExactKey* held,
                        const RepairOutcome* outcome, bool merged) {
  std::vector<Beat> message;
  Beat header;
  header.data = msg_header(kMsgEmRepair, kTabExact, 0, static_cast<uint32_t>(index), 0, table);
  message.push_back(header);
  Beat body;
  body.data = bench_.next();
  body.last = true;
  message.push_back(body);

  std::array<bool, kLanes> damaged{};
  for (int lane = 0; lane < kLanes; lane++) {
    Site site{lane, kTabExact, (table << 14) | index, 0};
    damaged[lane] = bench_.store().severity(site, bench_.current_epoch()) == kUncorrectable;
  }
  bool clean = merged || !Model::em_uncorrectable(damaged[0], damaged[1]);
  int write = Model::kRepairKept;
  if (!clean) {
    write = Model::kRepairUnread;
    batch_.damage = 1;
    batch_.alone = 1;
  } else if (outcome) {
    if (outcome->damaged) batch_.damage = 1;
    if (outcome->alone) batch_.alone = 1;
    if (outcome->counted) write = Model::kRepairOrphan;
  } else if (held && held->wide && state(*held) != Model::kExactPresent) {
    write = Model::kRepairOrphan;
    batch_.alone = 1;
  }

  if (held) {
    if (!merged) touch(*held);
    bench_.model().em_repair(bench_.open_epoch(), *held, write);
  }
  batch_.writes_min += merged ? 0 : 1;
  batch_.writes_max += 1;
  Step step;
  step.high = 1;
  batch_.steps.push_back(step);
  batch_.clears = true;
  if (held) placed_.erase(*held);
  bench_.queue_beats(message);
}

// The first message whose new writes take the batch past 16 is not performed,
// nor is any message after it, and the commit is malformed with code 7
void ExactPlane::cut_batch(Batch& batch) const {
  int low = 0;
  int high = 0;
  for (size_t i = 0; i < batch.steps.size(); i++) {
    int high_before = high;
    low += batch.steps[i].low;
    high += batch.steps[i].high;
    if (high <= kMaxInPlace) continue;
    if (low <= kMaxInPlace || high_before > kMaxInPlace) {
      throw std::runtime_error("harness: batch of " + std::to_string(batch.steps.size()) +
                               " exact-match messages may or may not go past 16 writes at "
                               "message " + std::to_string(i + 1));
    }
    batch.cut = true;
    for (size_t j = i; j < batch.steps.size(); j++) {
      const Step& step = batch.steps[j];
      if (step.insert >= 0) {
        Insert& insert = batch.inserts[step.insert];
        insert.performed = false;
        if (!insert.id) batch.rewrites--;
      }
      if (step.deleted == Model::kExactPresent) batch.deletes_sure--;
      if (step.deleted == Model::kExactMaybe) batch.deletes_maybe--;
    }
    return;
  }
}

void ExactPlane::commit(const CommitOptions& options) {
  auto batch = std::make_shared<Batch>(std::move(batch_));
  batch_ = Batch();
  cut_batch(*batch);
  CommitOptions sent = options;
  if (batch->cut) {
    if (!options.replace.empty() || bench_.in_place_open() > 0) {
      throw std::runtime_error("harness: a batch past 16 exact-match writes with in-place writes");
    }
    msg_commit(sent.replace, {}, bench_.open_epoch());
    sent.error_code = kErrCommitCount;
  }
  open_batches_++;
  bench_.expect_exact([this, batch](const ExactCounts& counts) {
    open_batches_--;
    totals_.batches++;
    totals_.records[0] += counts.inserted;
    totals_.records[1] += counts.failed;
    totals_.records[2] += counts.deleted;
    return settle(*batch, counts);
  });
  bench_.commit(sent);
}

// The record decides each new insert when all succeeded, all failed, or
// there was one. Otherwise the keys stay unknown and tests delete them.
std::string ExactPlane::settle(const Batch& batch, const ExactCounts& counts) {
  std::vector<std::string> complaints;
  int inserts = 0;
  int sure_ok = 0;
  int sure_fail = 0;
  for (const auto& insert : batch.inserts) {
    if (!insert.performed) continue;
    inserts++;
    sure_ok += insert.expect == 1 ? 1 : 0;
    sure_fail += insert.expect == 0 ? 1 : 0;
  }
  int fresh = inserts - batch.rewrites;
  int fresh_ok = counts.inserted - batch.rewrites;
  if (counts.inserted + counts.failed != inserts || fresh_ok < 0) {
    complaints.push_back("inserts counted " + std::to_string(counts.inserted) + " and " +
                         std::to_string(counts.failed) + (batch.cut ? ", performed " : ", sent ") +
                         std::to_string(inserts) +
                         " of which " + std::to_string(batch.rewrites) + " rewrite present keys");
  }
  if (counts.deleted < batch.deletes_sure ||
      counts.deleted > batch.deletes_sure + batch.deletes_maybe) {
    complaints.push_back("deletes expected " + std::to_string(batch.deletes_sure) +
                         (batch.deletes_maybe
                              ? " to " + std::to_string(batch.deletes_sure + batch.deletes_maybe)
                              : std::string()));
  }
  if ((batch.damage == 0 && counts.damaged) || (batch.damage == 1 && !counts.damaged)) {
    complaints.push_back(std::string("uncorrectable-slot flag ") +
                         (counts.damaged ? "set" : "clear"));
  }
  if ((batch.alone == 0 && counts.alone) || (batch.alone == 1 && !counts.alone)) {
    complaints.push_back(std::string("repair-alone flag ") + (counts.alone ? "set" : "clear"));
  }

  if (batch.cut && !counts.aborted) complaints.push_back("a batch past 16 writes was applied");
  if (counts.aborted && (counts.inserted < sure_ok || counts.failed < sure_fail)) {
    complaints.push_back("inserts that must succeed " + std::to_string(sure_ok) +
                         ", that must fail " + std::to_string(sure_fail));
  }
  if (counts.aborted && counts.writes != 0) {
    complaints.push_back("aborted with " + std::to_string(counts.writes) + " writes applied");
  }

  bool decided = fresh_ok == fresh || counts.failed == 0 || fresh_ok == 0 || fresh <= 1;
  int writes_min = batch.writes_min;
  int writes_max = batch.writes_max;
  for (const auto& insert : batch.inserts) {
    if (!insert.id) continue;
    const ExactItem& item = insert.item;
    if (counts.aborted || !insert.performed) {
      bench_.model().em_outcome(insert.id, false);
      continue;
    }
    if (decided) {
      bool inserted = fresh_ok > 0;
      std::string seen = bench_.model().em_outcome(insert.id, inserted);
      if (!seen.empty()) complaints.push_back(seen);
      if (insert.expect >= 0 && insert.expect != (inserted ? 1 : 0)) {
        complaints.push_back(std::string("an insert that must ") +
                             (insert.expect ? "succeed failed" : "fail succeeded"));
      }
      if (inserted) {
        totals_.inserted++;
        writes_min += 1;
      } else {
        totals_.failed++;
        writes_max -= item.key.wide ? 2 : 1;
        if (failure_hook_) failure_hook_(item);
      }
    } else {
      bench_.model().em_outcome_unknown(insert.id);
      totals_.unknown++;
    }
  }
  if (!counts.aborted) {
    totals_.deleted += counts.deleted;
    if (counts.writes < writes_min || counts.writes > writes_max) {
      complaints.push_back("exact-match writes " + std::to_string(counts.writes) + ", expected " +
                           std::to_string(writes_min) + " to " + std::to_string(writes_max));
    }
  }
  if (!decided && failure_hook_) failure_hook_(batch.inserts.front().item);

  std::string text;
  for (const auto& complaint : complaints) text += (text.empty() ? "" : ", ") + complaint;
  return text;
}

std::vector<ExactItem> ExactPlane::present() const {
  std::vector<ExactItem> found;
  for (const auto& item : items_) {
    if (state(item.key) == Model::kExactPresent) found.push_back(item);
  }
  std::sort(found.begin(), found.end(),
            [](const ExactItem& a, const ExactItem& b) { return a.key < b.key; });
  found.erase(std::unique(found.begin(), found.end(),
                          [](const ExactItem& a, const ExactItem& b) { return a.key == b.key; }),
              found.end());
  return found;
}

// Stimulus

ExactItem ExactPlane::make_item(int profile, uint32_t result) {
  Key probe;
  probe.profile = profile;
  probe.vrf = static_cast<int>(bench_.random(kVrfs));
  probe.port = static_cast<int>(bench_.random(kPorts));
  for (auto& byte : probe.header) byte = static_cast<uint8_t>(bench_.next());
  return item_from(probe, result);
}

// The key that the probe's profile builds from its header
ExactItem ExactPlane::item_from(const Key& probe, uint32_t result) const {
  const ExactProfile& spec = profiles_[probe.profile];
  ExactItem item;
  item.probe = probe;
  for (int j = 0; j < kExactBytes; j++) {
    if (spec.wide || j < kSingleBytes) {
      int select = spec.select[j];
      uint8_t byte = select < kHeaderBytes ? probe.header[select] : 0;
      item.key.bytes[j] = byte & spec.mask[j];
    }
  }
  item.key.wide = spec.wide ? 1 : 0;
  item.key.key_class = spec.key_class;
  item.result = result & 0x3FFFF;
  return item;
}

// The item's header with every bit that the key does not use redrawn
Key ExactPlane::probe(const ExactItem& item) {
  const ExactProfile& spec = profiles_[item.probe.profile];
  std::array<uint8_t, kHeaderBytes> used{};
  for (int j = 0; j < kExactBytes; j++) {
    if (!(spec.wide || j < kSingleBytes)) continue;
    if (spec.select[j] < kHeaderBytes) used[spec.select[j]] |= spec.mask[j];
  }
  Key key = item.probe;
  for (int i = 0; i < kHeaderBytes; i++) {
    uint8_t fresh = static_cast<uint8_t>(bench_.next());
    key.header[i] = (item.probe.header[i] & used[i]) | (fresh & ~used[i]);
  }
  key.port = static_cast<int>(bench_.random(kPorts));
  if (bench_.chance(0.3)) key.vrf = static_cast<int>(bench_.random(kVrfs));
  return key;
}

// A key aimed at a present item with `present_share`, otherwise at any item
// ever inserted or at a random key
bool ExactPlane::aimed_key(int lane, Key& key, double present_share) {
  (void)lane;
  if (!items_.empty() && bench_.chance(present_share + (1.0 - present_share) * 0.6)) {
    const ExactItem& item = items_[bench_.random(items_.size())];
    key = probe(item);
    return true;
  }
  key.profile = static_cast<int>(bench_.random(kProfiles));
  key.vrf = static_cast<int>(bench_.random(kVrfs));
  key.port = static_cast<int>(bench_.random(kPorts));
  for (auto& byte : key.header) byte = static_cast<uint8_t>(bench_.next());
  return true;
}

// Indirect reads. Nothing else may write IND_CTRL meanwhile.

void ExactPlane::read_entry(int lane, int table, int index,
                            std::function<void(const Word&, uint32_t)> done) {
  bench_.axi_write(kRegIndCtrl, indirect_ctrl(lane, kTabExact, (table << 14) | index));
  auto poll = std::make_shared<std::function<void(int)>>();
  *poll = [this, done, poll](int left) {
    bench_.axi_read(kRegIndCtrl, [this, done, poll, left](uint32_t ctrl) {
      if (ctrl >> 31) {
        if (left == 0) {
          bench_.fail("indirect read of table 14 still busy after 4000 polls");
          return;
        }
        (*poll)(left - 1);
        return;
      }
      auto status = std::make_shared<uint32_t>(0);
      auto word = std::make_shared<Word>();
      bench_.axi_read(kRegIndStatus, [status](uint32_t value) { *status = value; });
      for (int i = 0; i < 8; i++) {
        bench_.axi_read(kRegIndData + 4 * i, [word, status, done, i](uint32_t value) {
          word->part[i / 2] |= static_cast<uint64_t>(value) << (32 * (i & 1));
          if (i == 7) done(*word, *status);
        });
      }
    });
  };
  (*poll)(4000);
}

// The four candidate slots in lane 0, one after the other
void ExactPlane::locate(const ExactKey& key, std::function<void(const ExactPlace&)> done) {
  auto place = std::make_shared<ExactPlace>();
  auto step = std::make_shared<std::function<void(int)>>();
  *step = [this, key, place, step, done](int table) {
    if (table == 4) {
      done(*place);
      return;
    }
    int slot = index(key, table);
    read_entry(0, table, slot, [key, place, step, table, slot](const Word& entry, uint32_t) {
      // Half 0 holds key bits 295:136 in entry bits 159:0
      Word half0 = key_word(key);
      // A single-width entry's half field is ignored
      bool match = entry.get(160, 1) && static_cast<int>(entry.get(161, 2)) == key.key_class &&
                   static_cast<int>(entry.get(163, 1)) == key.wide &&
                   (!key.wide || entry.get(164, 1) == 0);
      for (int bit = 0; bit < 160 && match; bit += 32) {
        if (entry.get(bit, 32) != half0.get(136 + bit, 32)) match = false;
      }
      if (match && !place->found) {
        place->found = true;
        place->table = table;
        place->index = slot;
        place->partner_table = static_cast<int>(entry.get(165, 2));
        place->partner_index = static_cast<int>(entry.get(167, 14));
      }
      (*step)(table + 1);
    });
  };
  (*step)(0);
}

void ExactPlane::count_stash(int lane, std::function<void(int)> done) {
  auto count = std::make_shared<int>(0);
  auto step = std::make_shared<std::function<void(int)>>();
  *step = [this, lane, count, step, done](int index) {
    if (index == kStashEntries) {
      done(*count);
      return;
    }
    bench_.axi_write(kRegIndCtrl, indirect_ctrl(lane, kTabStash, index));
    auto poll = std::make_shared<std::function<void(int)>>();
    *poll = [this, poll, count, step, index](int left) {
      bench_.axi_read(kRegIndCtrl, [this, poll, count, step, index, left](uint32_t ctrl) {
        if (ctrl >> 31) {
          if (left == 0) {
            bench_.fail("indirect read of table 15 still busy after 4000 polls");
            return;
          }
          (*poll)(left - 1);
          return;
        }
        bench_.axi_read(kRegIndData, [count, step, index](uint32_t value) {
          *count += value & 1;
          (*step)(index + 1);
        });
      });
    };
    (*poll)(4000);
  };
  (*step)(0);
}

}  // namespace ar
