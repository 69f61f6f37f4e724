// Member slots, pairs and liveness stimulus shared by the top-level tests
#pragma once

#include <array>
#include <string>

#include "ar_bench.h"
#include "ar_model_frr.h"

namespace ar {

// Links a slot names for a pair when a test does not choose them
inline int primary_link(int pair) {
  return (2 * pair) & (kLiveBits - 1);
}
inline int backup_link(int pair) {
  return (2 * pair + 1) & (kLiveBits - 1);
}

inline MemberSlot slot_for_pair(int pair) {
  MemberSlot slot;
  slot.valid = true;
  slot.pair = pair;
  slot.primary_bit = primary_link(pair);
  slot.backup_valid = true;
  slot.backup_bit = backup_link(pair);
  return slot;
}

inline Word member_row_word(const std::array<MemberSlot, kMemberSlots>& slots) {
  MemberRow row;
  for (int s = 0; s < kMemberSlots; s++) row.set_slot(s, slots[s]);
  return row.word();
}

inline Word pair_word(int primary_adj, int backup_adj) {
  return word_of(pair_bits(primary_adj, backup_adj));
}

// Every liveness bit up, offered one per cycle before any other event
void live_all_up(Bench& bench);

bool run_frr_test(Bench& bench, const std::string& name);

}  // namespace ar
