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

void Model::em_repair(uint64_t epoch, const ExactKey& key, bool clean) {
  bool present = em_delete(epoch, key) == kExactPresent;
  if (present && !clean) exact_orphans_[key.key_class]++;
  if (!present && clean && exact_orphans_[key.key_class] > 0) exact_orphans_[key.key_class]--;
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
