// Shared state of the FIB unit testbench's C++ side
#pragma once

#include <cstdint>

namespace fib {

enum Table : int { kPath = 0, kGroup = 1, kMember = 2, kPair = 3, kAdjacency = 4, kTables = 5 };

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
  kOutcomes = 9
};

struct Walk {
  Outcome outcome = kForward;
  uint32_t adjacency_index = 0;
  uint64_t adjacency_word = 0;
  uint32_t member = 0;
};

uint64_t table_word(int table, uint32_t address);
bool table_fault(int table, uint32_t address);
uint64_t random_bits();

Walk walk(uint32_t path, uint32_t hash);

}  // namespace fib
