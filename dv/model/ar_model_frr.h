// Liveness map history, member slots, protected pairs and the fast-reroute score
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

#include "ar_word.h"

namespace ar {

constexpr int kLiveBits = 4096;
constexpr int kMemberSlots = 4;
constexpr int kSlotBits = 40;
constexpr int kLiveReadFirst = 42;  // earliest map cycle a key sees, after acceptance
constexpr int kLiveReadLast = 58;   // latest

enum FrrPolicy : int { kPolicyDrop = 0, kPolicyPunt = 1, kPolicyKeep = 2 };

struct MemberSlot {
  bool valid = false;
  int pair = 0;
  int primary_bit = 0;
  bool backup_valid = false;
  int backup_bit = 0;

  uint64_t bits() const;
  static MemberSlot of(uint64_t bits);
};

// A 160-bit member row in three 64-bit parts
struct MemberRow {
  std::array<uint64_t, 3> part{};

  MemberSlot slot(int index) const;
  void set_slot(int index, const MemberSlot& slot);
  Word word() const;
  static MemberRow of(const Word& word);
};

inline uint64_t pair_bits(int primary_adj, int backup_adj) {
  return (static_cast<uint64_t>(primary_adj & 0x3FFF) << 14) | (backup_adj & 0x3FFF);
}
inline int pair_primary(uint64_t pair) {
  return static_cast<int>((pair >> 14) & 0x3FFF);
}
inline int pair_backup(uint64_t pair) {
  return static_cast<int>(pair & 0x3FFF);
}

uint16_t crc16_bits(uint16_t poly, uint64_t message, int bits);
int frr_score(uint16_t hash, int pair);

// Every accepted event, with the map as left by the events already folded in.
// A key accepted in cycle a sees the map of one cycle c, a + 42 <= c <= a + 58.
class LiveMap {
 public:
  void reset();
  void event(uint64_t cycle, int index, int state);

  // Fold every event accepted up to `cycle` into the base map
  void fold_through(uint64_t cycle);

  int bit(uint64_t cycle, int index) const;

  // Cycles in (from, to] with an event on one of `bits`, in order
  std::vector<uint64_t> changes(uint64_t from, uint64_t to, const std::vector<int>& bits) const;

  // Current state as left by every event so far
  int newest(int index) const;

 private:
  std::array<uint8_t, kLiveBits> base_{};
  std::array<std::deque<std::pair<uint64_t, int>>, kLiveBits> pending_;
  std::deque<std::pair<uint64_t, int>> order_;  // cycle and index
};

// One time point of the map, as the walk reads it
struct LiveView {
  const LiveMap* map = nullptr;
  uint64_t cycle = 0;
  int bit(int index) const { return map ? map->bit(cycle, index) : 0; }
};

}  // namespace ar
