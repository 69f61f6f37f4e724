// FIB table contents, injected faults and the random source of the FIB unit testbench
#include <cstdint>
#include <random>
#include <unordered_map>
#include <unordered_set>

#include "fib_env.h"

namespace fib {
namespace {

std::mt19937_64 generator;
std::unordered_map<uint32_t, uint64_t> words[kTables];
std::unordered_set<uint32_t> faults[kTables];

// Table region the random contents use
constexpr uint32_t kPaths = 1024;
constexpr uint32_t kGroups = 96;
constexpr uint32_t kPairs = 512;
constexpr uint32_t kAdjacencies = 2048;

uint32_t below(uint32_t bound) { return static_cast<uint32_t>(generator() % bound); }
bool chance(uint32_t percent) { return below(100) < percent; }

uint64_t path_entry(bool valid, uint32_t group) { return (uint64_t{valid} << 14) | (group & 0x3FFF); }

uint64_t group_entry(bool valid, uint32_t base_row, uint32_t rows_log2) {
  return (uint64_t{valid} << 17) | (uint64_t{base_row & 0x3FFF} << 3) | (rows_log2 & 7);
}

uint64_t member_slot(bool valid, uint32_t pair) { return (uint64_t{valid} << 14) | (pair & 0x3FFF); }

void add_faults(int table, uint32_t span, uint32_t count) {
  for (uint32_t i = 0; i < count; i++) faults[table].insert(below(span));
}

}  // namespace

uint64_t table_word(int table, uint32_t address) {
  const auto found = words[table].find(address);
  return found == words[table].end() ? 0 : found->second;
}

bool table_fault(int table, uint32_t address) { return faults[table].count(address) != 0; }

uint64_t random_bits() { return generator(); }

}  // namespace fib

using namespace fib;

extern "C" void fib_seed(unsigned seed) { generator.seed(seed); }

// Uniform below bound, or 32 random bits for bound 0
extern "C" unsigned fib_random(unsigned bound) {
  return bound == 0 ? static_cast<unsigned>(generator()) : below(bound);
}

extern "C" void fib_table_read(unsigned table, unsigned address, unsigned long long* word, unsigned* dbe) {
  *word = table_word(static_cast<int>(table), address);
  *dbe = table_fault(static_cast<int>(table), address);
}

// Random tables: path lists, groups of 1 to 64 members with a few wider or
// misaligned ones, rows with valid and invalid slots, pairs and adjacencies.
// With faults set, a few words of every table read as uncorrectable.
extern "C" void fib_tables_random(unsigned with_faults) {
  for (int table = 0; table < kTables; table++) {
    words[table].clear();
    faults[table].clear();
  }

  for (uint32_t path = 0; path < kPaths; path++) {
    if (chance(90)) words[kPath][path] = path_entry(chance(85), below(kGroups + 16));
  }

  uint32_t next_row = 0;
  for (uint32_t group = 0; group < kGroups; group++) {
    const uint32_t rows_log2 = chance(90) ? below(5) : 5 + below(3);
    const uint32_t rows = 1u << rows_log2;
    uint32_t base_row = (next_row + rows - 1) & ~(rows - 1);
    next_row = base_row + rows;
    if (chance(10)) base_row |= below(rows);
    words[kGroup][group] = group_entry(chance(85), base_row, rows_log2);

    for (uint32_t row = base_row; row < base_row + rows; row++) {
      const uint32_t valid_percent = chance(15) ? 0 : chance(20) ? 25 : 80;
      uint64_t word = 0;
      for (uint32_t slot = 0; slot < 4; slot++) {
        word |= member_slot(chance(valid_percent), below(kPairs)) << (15 * slot);
      }
      words[kMember][row] = word;
    }
  }

  for (uint32_t pair = 0; pair < kPairs; pair++) {
    const uint64_t primary = below(kAdjacencies);
    words[kPair][pair] = (random_bits() & ~(uint64_t{0x3FFF} << 12) & ((uint64_t{1} << 53) - 1)) | (primary << 12);
  }

  for (uint32_t adjacency = 0; adjacency < kAdjacencies; adjacency++) {
    if (chance(95)) words[kAdjacency][adjacency] = random_bits();
  }

  if (with_faults) {
    add_faults(kPath, kPaths, 12);
    add_faults(kGroup, kGroups, 3);
    add_faults(kMember, next_row, 20);
    add_faults(kPair, kPairs, 8);
    add_faults(kAdjacency, kAdjacencies, 30);
  }
}

// A path and hash whose walk ends in the asked outcome; 0 when none was found
extern "C" unsigned fib_pick_walk(unsigned outcome, unsigned* path, unsigned* hash) {
  for (int attempt = 0; attempt < 100000; attempt++) {
    const uint32_t candidate_path = below(kPaths + 64);
    const uint32_t candidate_hash = below(1u << 16);
    if (walk(candidate_path, candidate_hash).outcome == static_cast<Outcome>(outcome)) {
      *path = candidate_path;
      *hash = candidate_hash;
      return 1;
    }
  }
  return 0;
}
