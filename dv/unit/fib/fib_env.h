// Shared state of the FIB unit testbench's C++ side
#pragma once

#include <cstdint>

namespace fib {

// Member copy 1 holds the same rows as copy 0 but has faults of its own
enum Table : int { kPath = 0, kGroup = 1, kMember = 2, kPair = 3, kAdjacency = 4, kMemberCopy1 = 5, kTables = 6 };

// Outcome of a FIB walk, also the categories the stimulus asks for
enum Outcome : int {
  kForward = 0,
  kBadPath = 1,
  kBadGroup = 2,
  kBadMember = 3,
  kFaultPath = 4,
  kFaultGroup = 5,
  kFaultMember = 6,
  kFaultPair = 7,
  kFaultAdjacency = 8,
  kBothDown = 9,
  kOutcomes = 10
};

struct Walk {
  Outcome outcome = kForward;
  uint32_t adjacency_index = 0;
  uint64_t adjacency_word = 0;
  uint32_t member = 0;
  bool backup = false;
  bool failover = false;
  bool all_down = false;
  bool partner = false;
};

constexpr int kMemberSlots = 4;
constexpr int kSlotBits = 40;

struct Slot {
  bool valid = false;
  uint32_t pair = 0;
  uint32_t primary_bit = 0;
  bool backup_valid = false;
  uint32_t backup_bit = 0;
};

uint64_t table_word(int table, uint32_t address, int part);
bool table_fault(int table, uint32_t address);
Slot member_slot(uint32_t row, int slot);
bool live(uint32_t index);
uint32_t both_down_policy();
uint64_t random_bits();

Walk walk(uint32_t path, uint32_t hash);

}  // namespace fib
