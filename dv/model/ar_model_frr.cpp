// FIB walk with the fast-reroute selector, and the liveness map history

#include <algorithm>
#include <stdexcept>

#include "ar_model.h"
#include "ar_model_frr.h"

namespace ar {

// Member slots and rows

uint64_t MemberSlot::bits() const {
  return (static_cast<uint64_t>(valid) << 39) | (static_cast<uint64_t>(pair & 0x3FFF) << 25) |
         (static_cast<uint64_t>(primary_bit & 0xFFF) << 13) |
         (static_cast<uint64_t>(backup_valid) << 12) | static_cast<uint64_t>(backup_bit & 0xFFF);
}

MemberSlot MemberSlot::of(uint64_t bits) {
  MemberSlot slot;
  slot.backup_bit = static_cast<int>(bits & 0xFFF);
  slot.backup_valid = (bits >> 12) & 1;
  slot.primary_bit = static_cast<int>((bits >> 13) & 0xFFF);
  slot.pair = static_cast<int>((bits >> 25) & 0x3FFF);
  slot.valid = (bits >> 39) & 1;
  return slot;
}

MemberSlot MemberRow::slot(int index) const {
  return MemberSlot::of(word().get(kSlotBits * index, kSlotBits));
}

void MemberRow::set_slot(int index, const MemberSlot& slot) {
  Word whole = word();
  whole.set(kSlotBits * index, kSlotBits, slot.bits());
  *this = of(whole);
}

Word MemberRow::word() const {
  Word whole;
  for (int i = 0; i < 3; i++) whole.part[i] = part[i];
  return whole;
}

MemberRow MemberRow::of(const Word& word) {
  MemberRow row;
  row.part[0] = word.part[0];
  row.part[1] = word.part[1];
  row.part[2] = word.part[2] & 0xFFFFFFFFULL;
  return row;
}

// Score

uint16_t crc16_bits(uint16_t poly, uint64_t message, int bits) {
  uint16_t crc = 0;
  for (int bit = bits - 1; bit >= 0; bit--) {
    int feedback = ((crc >> 15) & 1) ^ static_cast<int>((message >> bit) & 1);
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= poly;
  }
  return crc;
}

static int rotl8(int value, int count) {
  value &= 0xFF;
  return ((value << count) | (value >> (8 - count))) & 0xFF;
}

int frr_score(uint16_t hash, int pair) {
  uint64_t message = (static_cast<uint64_t>(hash) << 14) | static_cast<uint64_t>(pair & 0x3FFF);
  uint16_t crc = crc16_bits(0x1021, message, 30);
  int high = crc >> 8;
  int low = crc & 0xFF;
  int sum = (high + low) & 0xFF;
  int mixed = sum ^ rotl8(sum, 3) ^ rotl8(low, 5);
  return (mixed + rotl8(high, 1)) & 0xFF;
}

// Liveness history

void LiveMap::reset() {
  base_.fill(0);
  for (auto& queue : pending_) queue.clear();
  order_.clear();
}

void LiveMap::event(uint64_t cycle, int index, int state) {
  index &= kLiveBits - 1;
  if (!order_.empty() && order_.back().first > cycle) {
    throw std::runtime_error("model: liveness events out of order");
  }
  pending_[index].push_back({cycle, state & 1});
  order_.push_back({cycle, index});
}

void LiveMap::fold_through(uint64_t cycle) {
  while (!order_.empty() && order_.front().first <= cycle) {
    int index = order_.front().second;
    base_[index] = static_cast<uint8_t>(pending_[index].front().second);
    pending_[index].pop_front();
    order_.pop_front();
  }
}

int LiveMap::bit(uint64_t cycle, int index) const {
  index &= kLiveBits - 1;
  int state = base_[index];
  for (const auto& [when, value] : pending_[index]) {
    if (when > cycle) break;
    state = value;
  }
  return state;
}

std::vector<uint64_t> LiveMap::changes(uint64_t from, uint64_t to,
                                       const std::vector<int>& bits) const {
  std::vector<uint64_t> cycles;
  for (int index : bits) {
    for (const auto& [when, value] : pending_[index & (kLiveBits - 1)]) {
      if (when > from && when <= to) cycles.push_back(when);
    }
  }
  std::sort(cycles.begin(), cycles.end());
  cycles.erase(std::unique(cycles.begin(), cycles.end()), cycles.end());
  return cycles;
}

int LiveMap::newest(int index) const {
  index &= kLiveBits - 1;
  return pending_[index].empty() ? base_[index] : pending_[index].back().second;
}

// FIB walk

Answer Model::fib_walk(const TableState& state, int path, uint16_t hash, int source, Reads& reads,
                       const LiveView& live) const {
  Answer answer;
  answer.source = source;
  answer.path = path;
  answer.status = kStDrop;
  path &= static_cast<int>(state.path.size()) - 1;

  uint32_t entry = state.path[path];
  reads.fib.push_back({kTabPath, path});
  if (!((entry >> 14) & 1)) {
    answer.reason = kRsBadPath;
    return answer;
  }

  int group_index = static_cast<int>(entry & 0x3FFF) & (static_cast<int>(state.group.size()) - 1);
  uint32_t group = state.group[group_index];
  reads.fib.push_back({kTabGroup, group_index});
  if (!((group >> 17) & 1)) {
    answer.reason = kRsBadGroup;
    return answer;
  }

  // Hashed and partner rows
  int base_row = (group >> 3) & 0x3FFF;
  int rows_log2 = group & 7;
  int row_mask = (1 << rows_log2) - 1;
  int offset = hash & 0x7F & row_mask;
  int distance = (hash >> 9) & 0x7F & row_mask;
  if (distance == 0 && row_mask != 0) distance = (row_mask + 1) >> 1;
  int partner_offset = offset ^ distance;
  int rows = static_cast<int>(state.member.size());
  int hashed_row = (base_row | offset) & (rows - 1);
  int partner_row = (base_row | partner_offset) & (rows - 1);
  reads.fib.push_back({kTabMember, hashed_row});
  if (row_mask != 0) reads.partner_row = partner_row;

  // Candidates in order
  struct Candidate {
    MemberSlot slot;
    int offset = 0;
    int index = 0;
    bool alive = false;
    bool primary_up = false;
  };
  std::vector<Candidate> candidates;
  int first = (hash >> 7) & 3;
  for (int row = 0; row < (row_mask != 0 ? 2 : 1); row++) {
    const MemberRow& words = state.member[row == 0 ? hashed_row : partner_row];
    for (int k = 0; k < kMemberSlots; k++) {
      Candidate candidate;
      candidate.index = (first + k) & 3;
      candidate.offset = row == 0 ? offset : partner_offset;
      candidate.slot = words.slot(candidate.index);
      if (candidate.slot.valid) {
        reads.live_bits.push_back(candidate.slot.primary_bit);
        reads.live_bits.push_back(candidate.slot.backup_bit);
        candidate.primary_up = live.bit(candidate.slot.primary_bit);
        bool backup_up = candidate.slot.backup_valid && live.bit(candidate.slot.backup_bit);
        candidate.alive = candidate.primary_up || backup_up;
      }
      candidates.push_back(candidate);
    }
  }

  const Candidate* hashed = nullptr;
  for (const auto& candidate : candidates) {
    if (candidate.slot.valid) {
      hashed = &candidate;
      break;
    }
  }
  if (!hashed) {
    answer.reason = kRsBadMember;
    return answer;
  }

  const Candidate* chosen = hashed->alive ? hashed : nullptr;
  int best = -1;
  if (!chosen) {
    for (const auto& candidate : candidates) {
      if (!candidate.alive) continue;
      int score = frr_score(hash, candidate.slot.pair);
      if (score > best) {
        best = score;
        chosen = &candidate;
      }
    }
  }

  // Both down
  bool keep = false;
  if (!chosen) {
    switch (state.frr & 3) {
      case kPolicyPunt:
        answer.status = kStCpu;
        answer.reason = kRsBothDown;
        return answer;
      case kPolicyKeep:
        keep = true;
        chosen = hashed;
        break;
      default:
        answer.reason = kRsBothDown;
        return answer;
    }
  }

  int pair_index = chosen->slot.pair & (static_cast<int>(state.pair.size()) - 1);
  uint64_t pair = state.pair[pair_index];
  bool backup = !keep && !chosen->primary_up;
  int adjacency = backup ? pair_backup(pair) : pair_primary(pair);
  int adjacency_row = adjacency & (static_cast<int>(state.adj.size()) - 1);
  reads.fib.push_back({kTabPair, pair_index});
  reads.fib.push_back({kTabAdj, adjacency_row});
  answer.status = kStForward;
  answer.reason = kRsNone;
  answer.adj_index = adjacency;
  answer.adj_data = state.adj[adjacency_row];
  answer.member = (chosen->offset << 2) | chosen->index;
  answer.backup = backup;
  reads.failover = backup || chosen != hashed;
  return answer;
}

}  // namespace ar
