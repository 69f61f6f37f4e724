// Table words as written through the update stream, and injected damage

#include "ar_store.h"

#include <algorithm>
#include <bitset>
#include <stdexcept>
#include <string>

namespace ar {

namespace {

bool word_table(int table) {
  return (table >= kTabVrfBind && table <= kTabCarve) || table == kTabAclRoot ||
         table == kTabAclRule || (table >= kTabResultCfg && table <= kTabFrr) ||
         (table >= kTabRpfRoot4 && table <= kTabRpfSet);
}

}  // namespace

int table_copies(int table) {
  switch (table) {
    case kTabPair: return kPairCopies;
    case kTabMember: return kMemberCopies;
    case kTabAclRule: return kRuleCopies;
    default: return 1;
  }
}

Store::Store(const Geometry& geometry) : geometry_(geometry) {}

void Store::reset() {
  words_.clear();
  message_.clear();
  batch_.clear();
  damage_.clear();
  flips_.clear();
  corrected_.fill(0);
  uncorrectable_.fill(0);
  uncertain_.fill(0);
  healed_.clear();
  watched_.clear();
}

Word Store::masked(int table, const Word& word) const {
  Word result = word;
  int bits = geometry_.bits(table);
  for (int bit = bits; bit < 512; bit++) result.set(bit, 1, 0);
  return result;
}

Word Store::word(int table, int addr) const {
  auto found = words_.find({table, addr});
  return found == words_.end() ? Word() : found->second;
}

void Store::store(int table, int addr, const Word& word) {
  words_[{table, addr}] = masked(table, word);
  batch_.push_back({table, addr});
}

void Store::feed(const Beat& beat) {
  message_.push_back(beat);
  if (!beat.last) return;
  std::vector<Beat> message;
  message.swap(message_);
  apply(message);
}

// A message that does not parse as a well-formed write, burst, fill or
// commit is skipped: no test that reads the store sends one
void Store::apply(const std::vector<Beat>& message) {
  uint64_t header = message[0].data;
  int kind = static_cast<int>(header >> 60);
  int table = static_cast<int>((header >> 55) & 0x1F);
  int beats = static_cast<int>((header >> 52) & 7) + 1;
  int addr = static_cast<int>((header >> 32) & 0xFFFFF);
  int count = static_cast<int>((header >> 16) & 0xFFFF);
  uint64_t epoch = message.back().ends_commit;

  auto fits = [this](int table, int beats, int addr, int words) {
    if (!word_table(table)) return false;
    if (beats > (geometry_.bits(table) + 63) / 64) return false;
    if (table == kTabProfile && (addr & 3) == 3) return false;
    return addr + words <= geometry_.depth(table);
  };
  auto word_at = [&message](size_t first, int beats) {
    Word word;
    for (int i = 0; i < beats; i++) word.part[i] = message[first + i].data;
    return word;
  };

  switch (kind) {
    case kMsgWrite:
      if (count == 0 && fits(table, beats, addr, 1) &&
          message.size() == static_cast<size_t>(1 + beats)) {
        store(table, addr, word_at(1, beats));
      }
      break;
    case kMsgBurst:
      if (fits(table, beats, addr, count + 1) &&
          message.size() == static_cast<size_t>(1 + (count + 1) * beats)) {
        for (int i = 0; i <= count; i++) store(table, addr + i, word_at(1 + i * beats, beats));
      }
      break;
    case kMsgFill:
      if (fits(table, beats, addr, count + 1) && message.size() == static_cast<size_t>(1 + beats)) {
        Word value = word_at(1, beats);
        for (int i = 0; i <= count; i++) store(table, addr + i, value);
      }
      break;
    case kMsgEmRepair:
      // A repair rewrites its slot at the batch's commit, which ends the damage
      if (table == kTabExact) {
        batch_.push_back({kTabExact, static_cast<int>((header & 3) << 14) | (addr & 0x3FFF)});
      }
      break;
    case kMsgCommit: {
      // In-place writes of an aborted commit are not stored
      std::vector<WordWrite> writes;
      size_t next = 1;
      bool good = count <= kMaxInPlace;
      for (int n = 0; n < count && good; n++) {
        if (next >= message.size()) {
          good = false;
          break;
        }
        uint64_t inner = message[next].data;
        WordWrite write;
        write.table = static_cast<int>((inner >> 55) & 0x1F);
        write.beats = static_cast<int>((inner >> 52) & 7) + 1;
        write.addr = static_cast<int>((inner >> 32) & 0xFFFFF);
        good = (inner >> 60) == kMsgWrite && ((inner >> 16) & 0xFFFF) == 0 &&
               fits(write.table, write.beats, write.addr, 1) &&
               next + 1 + write.beats <= message.size();
        if (!good) break;
        write.word = word_at(next + 1, write.beats);
        writes.push_back(write);
        next += 1 + write.beats;
      }
      if (good && next == message.size()) {
        for (const auto& write : writes) store(write.table, write.addr, write.word);
      }

      // Every write of the batch clears damage for keys of this epoch on
      if (epoch) {
        for (const auto& [written_table, written_addr] : batch_) {
          int copies = table_copies(written_table);
          for (int lane = 0; lane < kLanes; lane++) {
            for (int copy = 0; copy < copies; copy++) {
              auto found = damage_.find({lane, written_table, written_addr, copy});
              if (found == damage_.end()) continue;
              for (auto& damage : found->second) {
                if (damage.until == UINT64_MAX) damage.until = epoch;
              }
            }
          }
        }
      }
      batch_.clear();
      break;
    }
    default: break;
  }
}

// Damage

void Store::flip(const Site& site, const Word& mask, uint64_t epoch) {
  // Flips happen with no key in flight, so keys of an older epoch are done
  auto& history = damage_[site];
  Word total = mask;
  if (!history.empty() && history.back().until == UINT64_MAX) {
    for (int part = 0; part < 8; part++) total.part[part] ^= history.back().mask.part[part];
    if (history.back().from == epoch) {
      history.pop_back();
    } else {
      history.back().until = epoch;
    }
  }
  for (int part = 0; part < 8; part++) {
    if (std::bitset<64>(total.part[part]).count() > 2) {
      throw std::runtime_error("store: more than two flipped bits in one segment");
    }
  }
  Damage damage;
  damage.from = epoch;
  damage.mask = total;
  history.push_back(damage);

  FlipRequest request;
  request.lane = site.lane;
  request.copy = site.copy;
  request.row = site.addr;
  request.mask = mask;
  switch (site.table) {
    case kTabVrfBind: request.ram = kRamVrfBind; break;
    case kTabRoot4: request.ram = kRamRoot4; break;
    case kTabRoot6: request.ram = kRamRoot6; break;
    case kTabPath: request.ram = kRamPath; break;
    case kTabGroup: request.ram = kRamGroup; break;
    case kTabMember: request.ram = kRamMember; break;
    case kTabAdj: request.ram = kRamAdj; break;
    case kTabPair: request.ram = kRamPair; break;
    case kTabAclCount: request.ram = kRamAclCount; break;
    case kTabAclRule: request.ram = kRamAclRule; break;
    case kTabExact:
      request.ram = kRamExact;
      request.column = (site.addr >> 14) & 3;
      request.row = site.addr & 0x3FFF;
      break;
    default: {
      if (site.table < kTabColumn1 || site.table >= kTabColumn1 + kColumns) {
        throw std::runtime_error("store: table " + std::to_string(site.table) +
                                 " has no RAM to flip");
      }
      int column = site.table - kTabColumn1 + 1;
      int row_bits = geometry_.column_row_bits(column);
      request.ram = kRamBank;
      request.column = column - 1;
      request.bank = (site.addr >> row_bits) & (kBanks - 1);
      request.row = site.addr & ((1 << row_bits) - 1);
      break;
    }
  }
  flips_.push_back(request);
}

void Store::heal(const Site& site, uint64_t epoch) {
  auto found = damage_.find(site);
  if (found == damage_.end()) return;
  for (auto& damage : found->second) {
    if (damage.until == UINT64_MAX) damage.until = epoch;
  }
}

bool Store::next_flip(FlipRequest& request) {
  if (flips_.empty()) return false;
  request = flips_.front();
  flips_.pop_front();
  return true;
}

// Segments of 64 data bits: two flipped bits in one is uncorrectable, one is corrected
Severity Store::severity(const Site& site, uint64_t epoch) const {
  auto found = damage_.find(site);
  if (found == damage_.end()) return kClean;
  Word mask;
  for (const auto& damage : found->second) {
    if (epoch < damage.from || epoch >= damage.until) continue;
    for (int part = 0; part < 8; part++) mask.part[part] ^= damage.mask.part[part];
  }
  Severity worst = kClean;
  for (int part = 0; part < 8; part++) {
    size_t bits = std::bitset<64>(mask.part[part]).count();
    if (bits >= 2) return kUncorrectable;
    if (bits == 1) worst = kCorrected;
  }
  return worst;
}

// Which copy serves which candidate is not specified, so tests damage every copy alike
Severity Store::pair_severity(int lane, int addr, uint64_t epoch) const {
  Severity worst = kClean;
  for (int copy = 0; copy < kPairCopies; copy++) {
    worst = std::max(worst, severity({lane, kTabPair, addr, copy}, epoch));
  }
  return worst;
}

bool Store::healed(const Site& site, uint64_t epoch) const {
  auto found = damage_.find(site);
  if (found == damage_.end()) return false;
  for (const auto& damage : found->second) {
    if (damage.until <= epoch) return true;
  }
  return false;
}

Severity Store::read(const Site& site, uint64_t epoch) {
  auto watched = watched_.find(site);
  if (watched != watched_.end()) watched->second++;
  Severity found = severity(site, epoch);
  if (found == kClean && healed(site, epoch)) healed_[site]++;
  return found;
}

Severity Store::read_pair(int lane, int addr, uint64_t epoch) {
  Severity found = pair_severity(lane, addr, epoch);
  if (found != kClean) return found;
  for (int copy = 0; copy < kPairCopies; copy++) {
    Site site{lane, kTabPair, addr, copy};
    if (healed(site, epoch)) healed_[site]++;
  }
  return found;
}

Severity Store::read_any_copy(int lane, int table, int addr, uint64_t epoch) {
  Severity worst = kClean;
  for (int copy = 0; copy < table_copies(table); copy++) {
    worst = std::max(worst, read({lane, table, addr, copy}, epoch));
  }
  return worst;
}

uint64_t Store::watched_reads(const Site& site) const {
  auto found = watched_.find(site);
  return found == watched_.end() ? 0 : found->second;
}

uint64_t Store::healed_reads(const Site& site) const {
  auto found = healed_.find(site);
  return found == healed_.end() ? 0 : found->second;
}

void Store::count(int lane, Severity severity) {
  if (severity == kCorrected) corrected_[lane]++;
  if (severity == kUncorrectable) uncorrectable_[lane]++;
}

uint64_t Store::expected(int lane, Severity severity) const {
  return severity == kCorrected ? corrected_[lane] : uncorrectable_[lane];
}

}  // namespace ar
