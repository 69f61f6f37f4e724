// Table words as written through the update stream, and injected damage
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <tuple>
#include <vector>

#include "ar_msg.h"
#include "ar_spec.h"
#include "ar_word.h"

namespace ar {

// RAMs that tb_top can reach with the flip task
enum FlipRam : int {
  kRamVrfBind = 0,
  kRamRoot4 = 1,
  kRamRoot6 = 2,
  kRamPath = 3,
  kRamGroup = 4,
  kRamMember = 5,
  kRamAdj = 6,
  kRamPair = 7,
  kRamBank = 8,
  kRamExact = 9,
  kRamAclCount = 10,
  kRamAclRule = 11,
  kRamRpfRoot4 = 12,
  kRamRpfRoot6 = 13,
  kRamRpfMap = 14,
  kRamRpfSet = 15
};

constexpr int kPairCopies = 1;
constexpr int kMemberCopies = 2;
constexpr int kRuleCopies = 4;

// Read copies of a table, 1 for a table kept once
int table_copies(int table);

// One stored word of one lane. `copy` names the pair, member-row or rule
// copy and is 0 elsewhere.
struct Site {
  int lane = 0;
  int table = 0;
  int addr = 0;
  int copy = 0;

  bool operator<(const Site& other) const {
    return std::tie(lane, table, addr, copy) <
           std::tie(other.lane, other.table, other.addr, other.copy);
  }
};

struct FlipRequest {
  int ram = 0;
  int lane = 0;
  int copy = 0;
  int column = 0;  // 0..7, or the exact-match table
  int bank = 0;
  int row = 0;
  Word mask;
};

enum Severity : int { kClean = 0, kCorrected = 1, kUncorrectable = 2 };

class Store {
 public:
  explicit Store(const Geometry& geometry);

  void reset();

  // Every beat queued on the update stream, in order. A batch's writes count
  // as landed for keys of the epoch its commit starts.
  void feed(const Beat& beat);
  Word word(int table, int addr) const;

  // Damage takes effect for keys of `epoch` and later, until a write clears it
  void flip(const Site& site, const Word& mask, uint64_t epoch);
  // Ends damage that the design repaired by itself, as a hit counter does
  void heal(const Site& site, uint64_t epoch);
  bool next_flip(FlipRequest& request);
  Severity severity(const Site& site, uint64_t epoch) const;
  Severity pair_severity(int lane, int addr, uint64_t epoch) const;

  // A key's read, which also counts reads of words whose damage was rewritten
  Severity read(const Site& site, uint64_t epoch);
  Severity read_pair(int lane, int addr, uint64_t epoch);
  // A read served by any copy of a word that tests damage in every copy alike
  Severity read_any_copy(int lane, int table, int addr, uint64_t epoch);
  uint64_t healed_reads(const Site& site) const;
  // Key reads of a site, counted from the call on
  void watch(const Site& site) { watched_[site] = 0; }
  uint64_t watched_reads(const Site& site) const;
  bool damaged() const { return !damage_.empty(); }
  int flips_pending() const { return static_cast<int>(flips_.size()); }

  // Error reports a lane is expected to make. A key whose only damaged pair
  // read is a non-chosen candidate may or may not report, so it is counted
  // apart as uncertain.
  void count(int lane, Severity severity);
  void count_uncertain(int lane) { uncertain_[lane]++; }
  uint64_t expected(int lane, Severity severity) const;
  uint64_t uncertain(int lane) const { return uncertain_[lane]; }

 private:
  struct Damage {
    uint64_t from = 0;
    uint64_t until = UINT64_MAX;
    Word mask;
  };

  void apply(const std::vector<Beat>& message);
  void store(int table, int addr, const Word& word);
  Word masked(int table, const Word& word) const;
  bool healed(const Site& site, uint64_t epoch) const;

  Geometry geometry_;
  std::map<std::pair<int, int>, Word> words_;
  std::vector<Beat> message_;
  std::vector<std::pair<int, int>> batch_;
  std::map<Site, std::vector<Damage>> damage_;
  std::deque<FlipRequest> flips_;
  std::array<uint64_t, kLanes> corrected_{};
  std::array<uint64_t, kLanes> uncorrectable_{};
  std::array<uint64_t, kLanes> uncertain_{};
  std::map<Site, uint64_t> healed_;
  std::map<Site, uint64_t> watched_;
};

}  // namespace ar
