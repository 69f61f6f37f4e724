// Reference model of exact match: the key set of each epoch, answered by a map

#include <stdexcept>

#include "ar_model.h"

namespace ar {

namespace {

constexpr int kExactFullLog2 = 14;
constexpr int kMinTableLog2 = 4;
constexpr int kSingleBytes = 20;  // key bits 295:136

}  // namespace

ExactKey exact_key(const Word& word0, const Word& word1, const Key& key, bool raw) {
  ExactKey built;
  for (int j = 0; j < kExactBytes; j++) {
    int select = static_cast<int>(word0.get(6 * j, 6));
    uint8_t byte = select < kHeaderBytes ? key.header[select] : 0;
    built.bytes[j] = byte & static_cast<uint8_t>(word1.get(288 - 8 * j, 8));
  }
  built.wide = static_cast<int>(word0.get(453, 1));
  built.key_class = static_cast<int>(word0.get(454, 2));
  if (!raw && !built.wide) {
    for (int j = kSingleBytes; j < kExactBytes; j++) built.bytes[j] = 0;
  }
  return built;
}

int exact_index(const ExactKey& key, int table, int log2) {
  return crc16(kExactPoly[table], key.bytes.data(), kExactBytes) & ((1 << log2) - 1);
}

int Model::exact_log2() const {
  int shift = geometry_.shift;
  return kExactFullLog2 < shift + kMinTableLog2 ? kMinTableLog2 : kExactFullLog2 - shift;
}

ExactSet& Model::own_exact() {
  if (!exact_owned_) {
    pending_.exact = std::make_shared<const ExactSet>(*pending_.exact);
    exact_owned_ = true;
  }
  return const_cast<ExactSet&>(*pending_.exact);
}

uint64_t Model::em_insert(uint64_t epoch, const ExactKey& key, uint32_t result) {
  check_open(epoch);
  ExactEntry entry;
  entry.result = result & 0x3FFFF;
  if (em_state(key) == kExactPresent) {
    own_exact()[key] = entry;
    return 0;
  }
  uint64_t insert = next_insert_++;
  outcomes_[insert] = Outcome::kOpen;
  entry.insert = insert;
  own_exact()[key] = entry;
  insert_keys_[insert] = key;
  return insert;
}

int Model::em_state(const ExactKey& key) const {
  auto found = pending_.exact->find(key);
  if (found == pending_.exact->end() || em_failed(found->second)) return kExactAbsent;
  return em_certain(found->second) ? kExactPresent : kExactMaybe;
}

int Model::em_delete(uint64_t epoch, const ExactKey& key) {
  check_open(epoch);
  int before = em_state(key);
  if (pending_.exact->count(key)) own_exact().erase(key);
  return before;
}

// A key that the open batch publishes in the repaired slot was never
// counted, so its removal leaves the orphans as they are
void Model::em_repair(uint64_t epoch, const ExactKey& key, bool clean) {
  int before = em_delete(epoch, key);
  if (before == kExactPresent && !clean) exact_orphans_[key.key_class]++;
  if (before == kExactAbsent && clean && exact_orphans_[key.key_class] > 0) {
    exact_orphans_[key.key_class]--;
  }
}

RepairOutcome Model::em_repair_outcome(int table, int index, const RepairSlot& slot,
                                       const std::function<RepairSlot(int, int)>& partner,
                                       int log2) {
  RepairOutcome outcome;
  if (slot.uncorrectable) {
    outcome.damaged = true;
    outcome.alone = true;
    return outcome;
  }
  const Word& entry = slot.entry;
  bool valid = entry.get(160, 1) != 0;
  outcome.counted = valid;
  outcome.key_class = static_cast<int>(entry.get(161, 2));
  if (!valid || !entry.get(163, 1)) return outcome;

  // A double-width half: the partner is cleared only when it passes every
  // check that a walk makes before it moves a half
  int own_half = static_cast<int>(entry.get(164, 1));
  int other_table = static_cast<int>(entry.get(165, 2));
  int other_index = static_cast<int>(entry.get(167, 14)) & ((1 << log2) - 1);
  bool pass = other_table != table;
  if (pass) {
    outcome.partner_read = true;
    outcome.partner_table = other_table;
    outcome.partner_index = other_index;
    RepairSlot other = partner(other_table, other_index);
    if (other.uncorrectable) {
      outcome.damaged = true;
      pass = false;
    }
    const Word& mate = other.entry;
    pass = pass && mate.get(160, 1) && mate.get(163, 1) &&
           static_cast<int>(mate.get(161, 2)) == outcome.key_class &&
           static_cast<int>(mate.get(164, 1)) != own_half &&
           static_cast<int>(mate.get(165, 2)) == table &&
           static_cast<int>(mate.get(167, 14)) == index;
    if (pass) {
      const Word& top = own_half == 0 ? entry : mate;
      const Word& low = own_half == 0 ? mate : entry;
      ExactKey key;
      key.wide = 1;
      key.key_class = outcome.key_class;
      for (int j = 0; j < kExactBytes; j++) {
        int bit = 288 - 8 * j;
        key.bytes[j] = static_cast<uint8_t>(bit >= 136 ? top.get(bit - 136, 8) : low.get(bit, 8));
      }
      pass = low.get(136, 24) == 0 && exact_index(key, table, log2) == index &&
             exact_index(key, other_table, log2) == other_index;
    }
  }
  outcome.partner_cleared = pass;
  outcome.alone = !pass;
  return outcome;
}

int Model::em_class_count(int key_class) const {
  int count = exact_orphans_[key_class];
  for (const auto& [key, entry] : *pending_.exact) {
    if (key.key_class == key_class && em_certain(entry)) count++;
  }
  return count;
}

std::string Model::em_outcome(uint64_t insert, bool inserted) {
  outcomes_[insert] = inserted ? Outcome::kInserted : Outcome::kFailed;
  auto key = insert_keys_.find(insert);
  if (key != insert_keys_.end()) {
    auto entry = pending_.exact->find(key->second);
    if (!inserted && entry != pending_.exact->end() && entry->second.insert == insert) {
      own_exact().erase(key->second);
    }
    insert_keys_.erase(key);
  }
  auto found = observed_.find(insert);
  if (found == observed_.end()) return "";
  auto [present, absent] = found->second;
  observed_.erase(found);
  if (inserted && absent) {
    return std::to_string(absent) + " lookups answered as if the insert had failed";
  }
  if (!inserted && present) {
    return std::to_string(present) + " lookups found the key of a failed insert";
  }
  return "";
}

void Model::em_outcome_unknown(uint64_t insert) {
  outcomes_[insert] = Outcome::kUnknown;
  observed_.erase(insert);
  insert_keys_.erase(insert);
}

bool Model::em_certain(const ExactEntry& entry) const {
  if (!entry.insert) return true;
  auto found = outcomes_.find(entry.insert);
  return found != outcomes_.end() && found->second == Outcome::kInserted;
}

bool Model::em_failed(const ExactEntry& entry) const {
  auto found = outcomes_.find(entry.insert);
  return entry.insert && found != outcomes_.end() && found->second == Outcome::kFailed;
}

// A stash or table entry gives the same answer, so the map is enough. The
// four slot reads are listed for the error check.
bool Model::exact_lookup(const TableState& state, const Word& word0, const Word& word1,
                         const Key& key, bool present, Reads& reads, uint32_t& result,
                         uint64_t& open) const {
  ExactKey built = exact_key(word0, word1, key);
  int log2 = exact_log2();
  for (int table = 0; table < 4; table++) {
    reads.exact.push_back((table << kExactFullLog2) | exact_index(built, table, log2));
  }

  auto found = state.exact->find(built);
  if (found == state.exact->end()) return false;
  const ExactEntry& entry = found->second;
  if (em_failed(entry)) return false;
  if (!em_certain(entry)) {
    open = entry.insert;
    if (!present) return false;
  }
  result = entry.result;
  reads.exact_hit = true;
  return true;
}

}  // namespace ar
