// Steps and word images shared by the top-level tests
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <initializer_list>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "ar_bench.h"
#include "ar_frr.h"

namespace ar {

// Word images
Word binding_word(bool valid, int profile);
Word path_word(bool valid, int group);
Word group_word(bool valid, int base_row, int rows_log2);
Word member_word(const std::array<int, 4>& pairs);
Word result_cfg_word(int mode, int queue_base, int queue_log2, uint32_t action);
Word bits_mask(std::initializer_list<int> bits);
Word rpf_set_word(const std::vector<int>& ports);

// Profiles
struct ProfileSpec {
  bool lpm_en = true;
  bool v6 = false;
  int offset = 0;
  std::array<int, 3> precedence = {kSrcLpm, 0, 0};
  int acl_set = -1;  // ACL disabled
  RpfProfile rpf;     // check off
};

std::array<Word, 3> profile_words(Bench& bench, const ProfileSpec& spec);
ProfileSpec random_profile(Bench& bench, int v6_percent);
void write_profile(Bench& bench, int profile, const ProfileSpec& spec, bool in_place);

// Prefixes
u128 random_bits(Bench& bench);
int random_length(Bench& bench, bool v6);
u128 width_mask(bool v6);

// Opening and closing of a test
void open_test(Bench& bench, std::function<void()> tables);
void close_test(Bench& bench);

// Indirect reads
struct Indirect {
  uint32_t ctrl = 0;
  uint32_t status = 0;
  Word data;
  uint64_t status_cycle = 0;  // cycle in which IND_STATUS was read
};

uint32_t indirect_request(int lane, int table, int addr);
void indirect_collect(Bench& bench, std::function<void(const Indirect&)> done, int polls);
void indirect_read(Bench& bench, int lane, int table, int addr,
                   std::function<void(const Indirect&)> done);
std::string word_text(const Word& word);
Word stored_word(Bench& bench, int table, int addr);
void check_indirect(Bench& bench, const Indirect& seen, int lane, int table, int addr,
                    const Word& expected, uint32_t status, const std::string& what);
void expect_indirect(Bench& bench, std::shared_ptr<int> checks, int lane,
                     std::function<std::pair<int, int>()> pick, const std::string& what);

// Small FIB: paths 0..7 to groups p % 4, groups of four member rows, and
// pairs 0..15 whose primary adjacency is the pair's own index. Rows of groups
// 0 to 2 have one valid slot, rows of group 3 all four.
struct SmallFib {
  static constexpr int kPaths = 8;
  static constexpr int kGroups = 4;
  static constexpr int kPairs = 16;

  static void write(Bench& bench) {
    std::vector<Word> words;
    for (int i = 0; i < kPairs; i++) words.push_back(word_of(bench.next()));
    bench.burst(kTabAdj, 0, words);
    words.clear();
    for (int i = 0; i < kPairs; i++) {
      words.push_back(pair_word(i, static_cast<int>(bench.random(kPairs))));
    }
    bench.burst(kTabPair, 0, words);
    words.clear();
    for (int row = 0; row < 4 * kGroups; row++) {
      std::array<int, 4> slots = {-1, -1, -1, -1};
      if (row < 12) {
        slots[bench.random(4)] = row;
      } else {
        std::array<int, 4> pairs = {12, 13, 14, 15};
        std::shuffle(pairs.begin(), pairs.end(), bench.rng());
        slots = pairs;
      }
      words.push_back(member_word(slots));
    }
    bench.burst(kTabMember, 0, words);
    for (int group = 0; group < kGroups; group++) {
      bench.word(kTabGroup, group, group_word(true, 4 * group, 2), false);
    }
    for (int path = 0; path < kPaths; path++) {
      bench.word(kTabPath, path, path_word(true, path % kGroups), false);
    }
  }

  static uint32_t result(Bench& bench) {
    switch (bench.random(10)) {
      case 0: return make_result(kKindDrop, static_cast<uint32_t>(bench.next()));
      case 1: return make_result(kKindReceive, static_cast<uint32_t>(bench.next()));
      case 2: return make_result(kKindMiss, static_cast<uint32_t>(bench.next()));
      default: return make_result(kKindPath, static_cast<uint32_t>(bench.random(kPaths)));
    }
  }
};

// Rule set `set` whose root is a leaf naming one rule that every key matches
void write_catch_all(Bench& bench, int set, int rule);

bool run_error_test(Bench& bench, const std::string& name);
bool run_check_test(Bench& bench, const std::string& name);
bool run_rpf_update_test(Bench& bench, const std::string& name);
bool run_rpf_error_test(Bench& bench, const std::string& name);
bool run_reset_test(Bench& bench, const std::string& name);

// Table errors: damage, keys, a rewrite, keys again, then the error counters,
// ECC_LOG, ECC_LOST and the interrupt bits against the reads the harness counted

struct EccPlan {
  int vrf = 7;
  std::vector<int> others = {300, 4000};
  std::vector<std::pair<u128, bool>> focus;

  // Hardware counters and the store's expected totals at the last sync
  uint64_t sbe_base = 0;
  uint64_t dbe_base = 0;
  uint64_t store_sbe = 0;
  uint64_t store_dbe = 0;
  uint64_t store_uncertain = 0;
  uint64_t punts = 0;
  int phases = 0;

  // The same per lane: corrected, uncorrectable and uncertain
  std::array<std::array<uint64_t, 2>, kLanes> lane_base{};
  std::array<std::array<uint64_t, 3>, kLanes> lane_store{};
};

struct EccPhase {
  enum Repair { kInPlace, kShadow, kRebuild };

  std::string name;
  std::vector<std::pair<Site, Word>> flips;
  bool probe = false;  // indirect read of the first site before the keys
  bool log_first = false;  // ECC_LOG must name the first site
  Repair repair = kInPlace;  // set by ecc_phase
  uint64_t min_punts = 0;
  uint64_t min_corrected = 0;
  uint64_t min_healed = 10;  // clean reads of the rewritten words
  int damaged_cycles = 1500;  // of keys before the rewrite, and after it
  int repaired_cycles = 1200;
  // Undamaged sites that keys must read during the phase, with the least count
  std::vector<std::pair<Site, uint64_t>> watched;
};

uint64_t store_total(Bench& bench, Severity severity);
uint64_t store_uncertain(Bench& bench);
uint64_t model_punts(Bench& bench);
std::vector<std::pair<u128, bool>> addresses_to_paths(Bench& bench, int vrf,
                                                      const std::set<int>& paths);
void rewrite_site(Bench& bench, const Site& site, bool in_place);
void ecc_phase(Bench& bench, std::shared_ptr<EccPlan> plan, EccPhase::Repair repair,
               std::function<EccPhase()> make);

}  // namespace ar
