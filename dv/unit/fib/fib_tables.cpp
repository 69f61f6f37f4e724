// FIB table contents, injected faults, the liveness map and the random source of the FIB unit testbench
#include <array>
#include <bitset>
#include <cstdint>
#include <random>
#include <unordered_map>
#include <unordered_set>

#include "fib_env.h"

namespace fib {
namespace {

std::mt19937_64 generator;
std::unordered_map<uint32_t, uint64_t> words[kTables];
std::unordered_map<uint32_t, std::array<Slot, kMemberSlots>> member_rows;
std::unordered_set<uint32_t> faults[kTables];
std::bitset<4096> live_map;
uint32_t policy = 0;

// Table region the random contents use. The slots name few links, so that
// liveness changes hit many of them.
constexpr uint32_t kPaths = 1024;
constexpr uint32_t kGroups = 96;
constexpr uint32_t kPairs = 512;
constexpr uint32_t kAdjacencies = 2048;
constexpr uint32_t kLinks = 64;

uint32_t below(uint32_t bound) { return static_cast<uint32_t>(generator() % bound); }
bool chance(uint32_t percent) { return below(100) < percent; }

uint64_t path_entry(bool valid, uint32_t group) { return (uint64_t{valid} << 14) | (group & 0x3FFF); }

uint64_t group_entry(bool valid, uint32_t base_row, uint32_t rows_log2) {
  return (uint64_t{valid} << 17) | (uint64_t{base_row & 0x3FFF} << 3) | (rows_log2 & 7);
}

uint64_t pair_entry(uint32_t primary_adj, uint32_t backup_adj) {
  return (uint64_t{primary_adj & 0x3FFF} << 14) | (backup_adj & 0x3FFF);
}

// Slot fields from bit 0: backup_bit, backup_valid, primary_bit, pair, valid
uint64_t slot_bits(const Slot& slot) {
  return uint64_t{slot.backup_bit & 0xFFF} | (uint64_t{slot.backup_valid} << 12) |
         (uint64_t{slot.primary_bit & 0xFFF} << 13) | (uint64_t{slot.pair & 0x3FFF} << 25) |
         (uint64_t{slot.valid} << 39);
}

void add_faults(int table, uint32_t span, uint32_t count) {
  for (uint32_t i = 0; i < count; i++) faults[table].insert(below(span));
}

void clear_tables() {
  for (int table = 0; table < kTables; table++) {
    words[table].clear();
    faults[table].clear();
  }
  member_rows.clear();
}

}  // namespace

uint64_t table_word(int table, uint32_t address, int part) {
  if (table == kMember || table == kMemberCopy1) {
    const auto found = member_rows.find(address);
    if (found == member_rows.end()) return 0;
    // Bits 64*part+63 .. 64*part of the 160-bit row
    uint64_t word = 0;
    for (int slot = 0; slot < kMemberSlots; slot++) {
      const uint64_t bits = slot_bits(found->second[slot]);
      const int low = kSlotBits * slot - 64 * part;
      if (low >= 64 || low <= -kSlotBits) continue;
      word |= low >= 0 ? bits << low : bits >> -low;
    }
    return word;
  }
  if (part != 0) return 0;
  const auto found = words[table].find(address);
  return found == words[table].end() ? 0 : found->second;
}

bool table_fault(int table, uint32_t address) { return faults[table].count(address) != 0; }

Slot member_slot(uint32_t row, int slot) {
  const auto found = member_rows.find(row);
  return found == member_rows.end() ? Slot{} : found->second[slot];
}

bool live(uint32_t index) { return live_map.test(index & 0xFFF); }

uint32_t both_down_policy() { return policy; }

uint64_t random_bits() { return generator(); }

}  // namespace fib

using namespace fib;

extern "C" void fib_seed(unsigned seed) { generator.seed(seed); }

// Uniform below bound, or 32 random bits for bound 0
extern "C" unsigned fib_random(unsigned bound) {
  return bound == 0 ? static_cast<unsigned>(generator()) : below(bound);
}

extern "C" void fib_table_read(unsigned table, unsigned address, unsigned part, unsigned long long* word,
                               unsigned* dbe) {
  *word = table_word(static_cast<int>(table), address, static_cast<int>(part));
  *dbe = table_fault(static_cast<int>(table), address);
}

// The testbench drives the same bit into the design's map in the same cycle
extern "C" void fib_live_set(unsigned index, unsigned state) { live_map.set(index & 0xFFF, state != 0); }

extern "C" unsigned fib_live_get(unsigned index) { return live_map.test(index & 0xFFF); }

extern "C" void fib_set_policy(unsigned both_down) { policy = both_down & 3; }

// A liveness event on one of the links that the random slots use
extern "C" void fib_live_pick(unsigned* index, unsigned* state) {
  *index = below(kLinks);
  *state = chance(70);
}

// Random tables: path lists, groups of 1 to 128 rows with a few misaligned
// ones, rows with valid and invalid slots whose primary and backup links are
// drawn from a few links, pairs and adjacencies. With faults set, a few words
// of every table read as uncorrectable, each member copy with its own faults.
extern "C" void fib_tables_random(unsigned with_faults) {
  clear_tables();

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
      std::array<Slot, kMemberSlots> slots;
      for (auto& slot : slots) {
        slot.valid = chance(valid_percent);
        slot.pair = below(kPairs);
        slot.primary_bit = below(kLinks);
        slot.backup_valid = chance(70);
        slot.backup_bit = below(kLinks);
        if (chance(3)) slot.primary_bit = below(4096);
      }
      member_rows[row] = slots;
    }
  }

  for (uint32_t pair = 0; pair < kPairs; pair++) {
    words[kPair][pair] = pair_entry(below(kAdjacencies), below(kAdjacencies));
  }

  for (uint32_t adjacency = 0; adjacency < kAdjacencies; adjacency++) {
    if (chance(95)) words[kAdjacency][adjacency] = random_bits();
  }

  for (uint32_t link = 0; link < kLinks; link++) live_map.set(link, chance(75));

  if (with_faults) {
    add_faults(kPath, kPaths, 12);
    add_faults(kGroup, kGroups, 3);
    add_faults(kMember, next_row, 20);
    add_faults(kMemberCopy1, next_row, 20);
    add_faults(kPair, kPairs, 8);
    add_faults(kAdjacency, kAdjacencies, 30);
  }
}

// One group of 16 rows with four valid slots each: member m = 4 * row + slot
// uses pair m, whose primary adjacency is m, on link m, with no backup.
// Path 0 leads to it. Every link is up.
extern "C" void fib_tables_wide_group() {
  clear_tables();
  constexpr uint32_t kRowsLog2 = 4;
  words[kPath][0] = path_entry(true, 0);
  words[kGroup][0] = group_entry(true, 0, kRowsLog2);
  for (uint32_t row = 0; row < (1u << kRowsLog2); row++) {
    std::array<Slot, kMemberSlots> slots;
    for (uint32_t slot = 0; slot < kMemberSlots; slot++) {
      const uint32_t member = kMemberSlots * row + slot;
      slots[slot] = Slot{true, member, member, false, 0};
      words[kPair][member] = pair_entry(member, 0);
      words[kAdjacency][member] = random_bits();
    }
    member_rows[row] = slots;
  }
  live_map.reset();
  for (uint32_t link = 0; link < 64; link++) live_map.set(link);
}

// A path and hash whose walk ends in the asked outcome; 0 when none was found
extern "C" unsigned fib_pick_walk(unsigned outcome, unsigned* path, unsigned* hash) {
  for (int attempt = 0; attempt < 100000; attempt++) {
    const uint32_t candidate_path = below(kPaths + 64);
    const uint32_t candidate_hash = below(1u << 16);
    const Walk result = walk(candidate_path, candidate_hash);
    // Every candidate dead, whatever the policy makes of it
    const bool found = outcome == kBothDown ? result.all_down : result.outcome == static_cast<Outcome>(outcome);
    if (found) {
      *path = candidate_path;
      *hash = candidate_hash;
      return 1;
    }
  }
  return 0;
}
