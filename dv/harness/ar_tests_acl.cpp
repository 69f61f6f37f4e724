// Top-level ACL tests: rule sets, batches with routes, hit counters, carving

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>

#include "ar_acl_builder.h"
#include "ar_acl_gen.h"
#include "ar_bench.h"

namespace ar {

namespace {

constexpr int kPaths = 64;
constexpr int kGroups = 16;
constexpr int kRootBeats = 8;
constexpr int kRuleBeats = 6;

// Rule sets as software keeps them, compiled into the ACL banks

class AclPlane {
 public:
  explicit AclPlane(Bench& bench)
      : bench_(bench), builder_(bench.geometry(), bench.next()), visits_{} {
    bench.model().set_acl_hook([this](int set, const AclKey& key, int rule,
                                      const TableState& state, uint64_t epoch) {
      return check_walk(set, key, rule, state, epoch);
    });
  }

  AclBuilder& builder() { return builder_; }
  const AclRuleList& rules(int set) const { return sets_[set].rules; }
  const AclProgram& program(int set) const { return sets_[set].program; }
  int attempts() const { return attempts_; }
  int failures() const { return failures_; }
  uint64_t carved_walks() const { return carved_walks_; }
  uint64_t visits(int column, int bank) const { return visits_[column - 1][bank]; }

  // Banks of a column for the ACL, taken from the route builder
  void give_banks(int column, int banks) {
    builder_.set_banks(column, banks);
    for (int bank = 0; bank < kBanks; bank++) {
      bench_.builder().set_carved(column, bank, (banks >> bank) & 1);
    }
  }

  // A rule number is free once no key of an epoch still in flight can read it
  bool number_free(int number) const {
    for (const auto& entry : sets_) {
      if (entry.rules.count(number)) return false;
    }
    auto found = freed_at_.find(number);
    return found == freed_at_.end() || found->second <= bench_.completed_epoch();
  }

  // Compiles the new list of a set and queues its words: nodes and new rules
  // in shadow, changed rules and the root in place
  bool change(int set, const AclRuleList& rules) {
    release_done();
    attempts_++;
    AclProgram program;
    if (!builder_.compile(rules, program)) {
      failures_++;
      bench_.log("acl: set " + std::to_string(set) + " of " + std::to_string(rules.size()) +
                 " rules did not compile (" + builder_.failure() + "), drawing another");
      return false;
    }
    uint64_t epoch = bench_.open_epoch();
    SetState& state = sets_[set];

    // Node words, one burst per run of adjacent addresses
    std::map<int, std::vector<std::pair<int, Word>>> columns;
    for (const auto& [place, word] : program.image->nodes) {
      columns[place.first].push_back({place.second, word});
    }
    for (const auto& [column, words] : columns) {
      size_t start = 0;
      while (start < words.size()) {
        size_t end = start + 1;
        while (end < words.size() && words[end].first == words[end - 1].first + 1 &&
               end - start < 256) {
          end++;
        }
        std::vector<Word> run;
        int beats = 1;
        for (size_t i = start; i < end; i++) {
          run.push_back(words[i].second);
          beats = std::max(beats, words[i].second.used_beats());
        }
        std::vector<Beat> message;
        msg_burst(message, kTabColumn1 + column - 1, words[start].first, run, beats);
        bench_.queue_beats(message);
        start = end;
      }
    }

    for (const auto& [number, rule] : rules) {
      auto old = state.rules.find(number);
      if (old != state.rules.end() && old->second == rule) continue;
      if (old == state.rules.end() && !number_free(number)) {
        throw std::runtime_error("acl: rule " + std::to_string(number) + " is not free yet");
      }
      bench_.rewrite(kTabAclRule, number, acl_rule_word(rule), old != state.rules.end(),
                     kRuleBeats);
    }
    for (const auto& [number, rule] : state.rules) {
      if (!rules.count(number)) freed_at_[number] = epoch;
    }
    bench_.rewrite(kTabAclRoot, set, program.image->root, true, kRootBeats);
    bench_.model().set_acl_rules(epoch, set, rules);

    if (state.program.image) retired_.push_back({epoch, state.program});
    images_[set][epoch] = program.image;
    state.rules = rules;
    state.program = program;
    return true;
  }

  // The same rules again, in a new program, so that it leaves a bank
  bool move(int set) { return change(set, AclRuleList(sets_[set].rules)); }

  void release_done() {
    uint64_t done = bench_.completed_epoch();
    for (size_t i = 0; i < retired_.size();) {
      if (retired_[i].first <= done) {
        builder_.release(retired_[i].second);
        retired_[i] = retired_.back();
        retired_.pop_back();
      } else {
        i++;
      }
    }
  }

  bool retiring() const { return !retired_.empty(); }

  // A test whose keys rarely hit a rule checks little of the ACL
  void report() const {
    bench_.log("acl: " + std::to_string(failures_) + " of " + std::to_string(attempts_) +
               " rule-set programs did not compile and were drawn again");
    bench_.log("acl: " + std::to_string(hits_) + " of " + std::to_string(lookups_) +
               " ACL lookups hit a rule");
    if (hits_ < 1000 || 4 * hits_ < lookups_) {
      bench_.fail("acl: only " + std::to_string(hits_) + " of " + std::to_string(lookups_) +
                  " ACL lookups hit a rule");
    }
  }

 private:
  struct SetState {
    AclRuleList rules;
    AclProgram program;
  };

  // Walks the program a key of `epoch` reads. A walk into a bank the carve
  // map gives to the LPM is a miss. Otherwise the leaf must give the model's
  // first match, or the compiler is wrong.
  bool check_walk(int set, const AclKey& key, int rule, const TableState& state, uint64_t epoch) {
    lookups_++;
    std::shared_ptr<const AclImage> image;
    auto history = images_.find(set);
    if (history != images_.end()) {
      auto found = history->second.upper_bound(epoch);
      if (found != history->second.begin()) image = std::prev(found)->second;
    }
    if (!image) {
      if (rule >= 0) throw std::runtime_error("acl: a rule matched in a set with no program");
      return false;
    }
    AclWalk walk = acl_walk(*image, key, bench_.geometry(), state.carve);
    for (const auto& read : walk.reads) {
      visits_[read.column - 1][read.addr >> bench_.geometry().column_row_bits(read.column)]++;
    }
    if (walk.carved) {
      carved_walks_++;
      return true;
    }
    if (rule >= 0) hits_++;
    int best = -1;
    const auto& list = state.acl_sets[set];
    for (const auto& candidate : walk.candidates) {
      if (!candidate.valid || !list) continue;
      auto found = list->find(candidate.rule);
      if (found == list->end() || !acl_rule_matches(found->second, key)) continue;
      if (best < 0 || candidate.rule < best) best = candidate.rule;
    }
    if (best != rule) {
      throw std::runtime_error("acl: program of set " + std::to_string(set) + " at epoch " +
                               std::to_string(epoch) + " gives rule " + std::to_string(best) +
                               ", the list " + std::to_string(rule));
    }
    return false;
  }

  Bench& bench_;
  AclBuilder builder_;
  std::array<SetState, kRuleSets> sets_;
  std::map<int, std::map<uint64_t, std::shared_ptr<const AclImage>>> images_;
  std::vector<std::pair<uint64_t, AclProgram>> retired_;
  std::map<int, uint64_t> freed_at_;
  int attempts_ = 0;
  int failures_ = 0;
  uint64_t carved_walks_ = 0;
  uint64_t lookups_ = 0;
  uint64_t hits_ = 0;
  std::array<std::array<uint64_t, kBanks>, kColumns> visits_;
};

// Profiles

struct AclProfile {
  bool lpm_en = true;
  bool v6 = false;
  int lpm_offset = 0;
  bool acl_en = true;
  int acl_set = 0;
  std::array<int, 3> precedence = {kSrcAcl, kSrcLpm, 0};
  bool partial_mask = false;
};

std::array<Word, 3> acl_profile_words(Bench& bench, const AclProfile& spec) {
  std::array<Word, 3> words;

  // Key bytes from distinct header bytes, in some profiles one from past the header
  std::vector<int> bytes(kHeaderBytes);
  for (int i = 0; i < kHeaderBytes; i++) bytes[i] = i;
  std::shuffle(bytes.begin(), bytes.end(), bench.rng());
  if (bench.chance(0.15)) bytes[bench.random(kAclKeyBytes)] = kHeaderBytes + bench.random(24);
  for (int j = 0; j < kAclKeyBytes; j++) {
    words[0].set(222 + 6 * j, 6, bytes[j]);
    words[0].set(6 * j, 6, bench.random(64));
  }
  words[0].set(444, 1, spec.lpm_en);
  words[0].set(445, 1, spec.v6);
  words[0].set(446, 6, spec.lpm_offset);
  words[0].set(456, 1, spec.acl_en);
  words[0].set(457, 4, spec.acl_set);
  for (int i = 0; i < 3; i++) words[0].set(461 + 2 * i, 2, spec.precedence[i]);

  for (int part = 0; part < 6; part++) words[1].part[part] = bench.next();
  words[1].set(376, 136, 0);

  for (int bit = 0; bit < 296; bit += 64) words[2].set(bit, std::min(64, 296 - bit), ~0ULL);
  if (spec.partial_mask) {
    for (int i = 0; i < 6; i++) words[2].set(static_cast<int>(bench.random(296)), 1, 0);
  }
  return words;
}

void write_acl_profile(Bench& bench, int profile, const AclProfile& spec, bool in_place) {
  auto words = acl_profile_words(bench, spec);
  for (int w = 0; w < 3; w++) bench.word(kTabProfile, profile * 4 + w, words[w], in_place);
}

AclProfile random_acl_profile(Bench& bench, int set) {
  AclProfile spec;
  spec.lpm_en = bench.chance(0.8);
  spec.v6 = bench.chance(0.5);
  spec.lpm_offset = static_cast<int>(bench.random(kHeaderBytes - (spec.v6 ? 16 : 4) + 1));
  spec.acl_en = bench.chance(0.9);
  spec.acl_set = set;
  std::array<int, 3> order = {kSrcLpm, kSrcExact, kSrcAcl};
  std::shuffle(order.begin(), order.end(), bench.rng());
  for (int i = 0; i < 3; i++) spec.precedence[i] = bench.chance(0.85) ? order[i] : 0;
  spec.partial_mask = bench.chance(0.2);
  return spec;
}

// FIB words, routes and the default unit

void fib_setup(Bench& bench) {
  const Geometry& geometry = bench.geometry();
  std::vector<Word> words;
  int adjacencies = geometry.depth(kTabAdj);
  for (int i = 0; i < adjacencies; i++) words.push_back(word_of(bench.next()));
  bench.burst(kTabAdj, 0, words);
  words.clear();
  int pairs = geometry.depth(kTabPair);
  for (int i = 0; i < pairs; i++) {
    uint64_t value = bench.random(1ULL << 12) | (bench.random(adjacencies) << 12) |
                     (bench.random(2) << 26) | (bench.random(1ULL << 12) << 27) |
                     (bench.random(adjacencies) << 39);
    words.push_back(word_of(value));
  }
  bench.burst(kTabPair, 0, words);
  words.clear();
  for (int row = 0; row < kGroups * 4; row++) {
    uint64_t slots = 0;
    for (int slot = 0; slot < 4; slot++) {
      if (bench.chance(0.8)) {
        slots |= (static_cast<uint64_t>(1u << 14) | bench.random(pairs)) << (15 * slot);
      }
    }
    words.push_back(word_of(slots));
  }
  bench.burst(kTabMember, 0, words);
  words.clear();
  for (int group = 0; group < kGroups; group++) {
    words.push_back(word_of((1u << 17) | ((group * 4) << 3) | bench.random(3)));
  }
  bench.burst(kTabGroup, 0, words);
  words.clear();
  for (int path = 0; path < kPaths; path++) {
    words.push_back(word_of((bench.chance(0.95) ? 1u << 14 : 0) | bench.random(kGroups)));
  }
  bench.burst(kTabPath, 0, words);
  uint32_t action = make_result(static_cast<int>(bench.random(4)), bench.random(kPaths));
  bench.word(kTabResultCfg, 0,
             word_of(bench.random(4) | (bench.random(16) << 2) | (bench.random(8) << 6) |
                     (static_cast<uint64_t>(action) << 11)),
             false);
}

uint32_t random_route_result(Bench& bench) {
  switch (bench.random(8)) {
    case 0: return make_result(kKindDrop, static_cast<uint32_t>(bench.next()));
    case 1: return make_result(kKindReceive, static_cast<uint32_t>(bench.next()));
    case 2: return make_result(kKindMiss, 0);
    default: return make_result(kKindPath, static_cast<uint32_t>(bench.random(kPaths)));
  }
}

void add_route(Bench& bench, int vrf, bool v6) {
  int width = v6 ? 128 : 32;
  u128 addr = (static_cast<u128>(bench.next()) << 64) | bench.next();
  if (!v6) addr &= 0xFFFFFFFFULL;
  int len = bench.chance(0.1) ? 0 : 8 + static_cast<int>(bench.random(width - 7));
  bench.route_add(vrf, v6, addr, len, random_route_result(bench));
}

// Changes one route of a VRF, so its tree is written again
void touch_routes(Bench& bench, int vrf, bool v6) {
  const PrefixMap* prefixes = bench.builder().prefixes(vrf, v6);
  if (prefixes && prefixes->size() > 4 && bench.chance(0.5)) {
    auto it = prefixes->begin();
    std::advance(it, bench.random(prefixes->size()));
    bench.route_delete(vrf, v6, it->first.first, it->first.second);
  } else {
    add_route(bench, vrf, v6);
  }
}

// Rule sets

struct AclUniverse {
  explicit AclUniverse(Bench& bench) : shape(bench.rng(), 12, kPaths) {}
  AclShape shape;
  uint64_t compile_redraws = 0;
};

// Some rules overlap one already drawn, so the order of the list matters
AclRule new_rule(Bench& bench, const AclUniverse& universe, const AclRuleList& rules,
                 double related) {
  if (rules.empty() || !bench.chance(related)) return random_acl_rule(bench.rng(), universe.shape);
  auto it = rules.begin();
  std::advance(it, bench.random(rules.size()));
  return related_acl_rule(bench.rng(), universe.shape, it->second);
}

// `count` rules on random free numbers of [first, first + span)
AclRuleList draw_rules(Bench& bench, AclPlane& plane, const AclUniverse& universe, int first,
                       int span, int count, double related) {
  std::vector<int> numbers;
  for (int number = first; number < first + span; number++) {
    if (plane.number_free(number)) numbers.push_back(number);
  }
  std::shuffle(numbers.begin(), numbers.end(), bench.rng());
  numbers.resize(std::min(numbers.size(), static_cast<size_t>(count)));
  return random_acl_list(bench.rng(), universe.shape, numbers, related);
}

// Draws until a list compiles. The compiler cannot fit a whole table of
// rules that overlap one another this much, so a full set draws them apart.
void load_set(Bench& bench, AclPlane& plane, const AclUniverse& universe, int set, int first,
              int span, int count) {
  double related = count > 64 ? 0.0 : 0.25;
  for (int tries = 0; tries < 40; tries++) {
    if (plane.change(set, draw_rules(bench, plane, universe, first, span, count, related))) return;
  }
  throw std::runtime_error("acl: no draw of set " + std::to_string(set) + " compiled in 40 tries");
}

// Removes, adds and rewrites a few rules of a set. Rewrites are in-place
// writes, at most `in_place` of them.
bool edit_set(Bench& bench, AclPlane& plane, const AclUniverse& universe, int set, int first,
              int span, int in_place) {
  for (int tries = 0; tries < 10; tries++) {
    AclRuleList rules = plane.rules(set);
    int removals = static_cast<int>(bench.random(4));
    for (int i = 0; i < removals && rules.size() > 2; i++) {
      auto it = rules.begin();
      std::advance(it, bench.random(rules.size()));
      rules.erase(it);
    }
    int additions = static_cast<int>(bench.random(4));
    for (int i = 0; i < additions; i++) {
      int number = first + static_cast<int>(bench.random(span));
      if (plane.number_free(number) && !rules.count(number)) {
        rules[number] = new_rule(bench, universe, rules, 0.25);
      }
    }
    int rewrites = static_cast<int>(bench.random(in_place + 1));
    for (int i = 0; i < rewrites && !plane.rules(set).empty(); i++) {
      auto it = plane.rules(set).begin();
      std::advance(it, bench.random(plane.rules(set).size()));
      if (!rules.count(it->first)) continue;
      AclRule& rule = rules[it->first];
      switch (bench.random(3)) {
        case 0: rule.action = static_cast<int>(bench.random(4)); break;
        case 1: rule.valid = !rule.valid; break;
        default: rule = random_acl_rule(bench.rng(), universe.shape); break;
      }
      if (rule.action == kAclRedirect) rule.value = static_cast<int>(bench.random(kPaths));
    }
    if (plane.change(set, rules)) return true;
  }
  return false;
}

// Keys

// A key whose ACL key is aimed at a rule of its profile's set, or near it
Bench::KeySource acl_source(Bench& bench, std::shared_ptr<AclPlane> plane,
                            std::vector<int> profiles, double aim) {
  return [&bench, plane, profiles, aim](int lane, Key& key) {
    (void)lane;
    bench.random_key(lane, key);
    key.profile = profiles[bench.random(profiles.size())];
    const TableState& state = bench.newest();
    int profile = bench.effective_profile(key);
    const Word& word0 = state.profile[profile * 4];
    int set = static_cast<int>(word0.get(457, 4));
    const AclRuleList& rules = plane->rules(set);
    if (rules.empty() || !bench.chance(aim)) return true;

    auto it = rules.begin();
    std::advance(it, bench.random(rules.size()));
    AclKey target = bench.chance(0.7) ? acl_key_in(bench.rng(), it->second)
                                      : acl_key_near(bench.rng(), it->second);
    for (int j = 0; j < kAclKeyBytes; j++) {
      int select = static_cast<int>(word0.get(222 + 6 * j, 6));
      if (select < kHeaderBytes) key.header[select] = target[j];
    }
    if (bench.chance(0.1)) bench.aim(key);
    return true;
  };
}

// Opening and closing

void acl_open(Bench& bench, std::function<void()> tables) {
  bench.wait_cycles(1);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then_do([&bench]() { bench.axi_write(kRegIrqEnable, 0x3); });
  bench.then_do([&bench, tables]() {
    tables();
    CommitOptions options;
    options.shadow_all = true;
    bench.commit(options);
  });
  bench.wait_completions();
  bench.then_do([&bench]() { bench.set_keys(true); });
}

void acl_close(Bench& bench, std::shared_ptr<AclPlane> plane) {
  bench.wait_drained();
  bench.check_counters();
  bench.then_do([plane]() { plane->report(); });
}

// Carve map words for the ACL banks
void write_carve(Bench& bench, AclPlane& plane, bool in_place) {
  for (int column = 1; column <= kColumns; column++) {
    bench.word(kTabCarve, column - 1, word_of(acl_carve_word(plane.builder().banks(column))),
               in_place);
  }
}

std::vector<int> all_profiles() {
  std::vector<int> profiles;
  for (int profile = 0; profile < kProfiles; profile++) profiles.push_back(profile);
  return profiles;
}

// top_acl: the whole rule table in one set, then 16 sets changing under traffic

void test_acl(Bench& bench) {
  auto plane = std::make_shared<AclPlane>(bench);
  auto universe = std::make_shared<AclUniverse>(bench);
  const int rules_total = bench.geometry().depth(kTabAclRule);
  const int per_set = rules_total / kRuleSets;
  auto vrfs = std::make_shared<std::vector<int>>(std::vector<int>{3, 900, 4095});
  bench.set_active_vrfs(*vrfs);
  bench.set_min_results(14000);
  bench.set_max_cycles(2000000);
  bench.set_rate(0.5 + 0.1 * static_cast<double>(bench.random(5)),
                 1 + static_cast<int>(bench.random(32)));
  bench.set_backpressure(0.7 + 0.1 * static_cast<double>(bench.random(4)),
                         1 + static_cast<int>(bench.random(16)));
  bench.set_update_gaps(0.1);
  bench.set_key_source(acl_source(bench, plane, all_profiles(), 0.85));

  // The deep columns go to the ACL whole, the LPM keeps bank 0 of the rest
  for (int column = 1; column <= kColumns; column++) {
    plane->give_banks(column, column >= 6 ? 0xF : 0xE);
  }
  acl_open(bench, [&bench, plane, universe, vrfs, rules_total]() {
    fib_setup(bench);
    write_carve(bench, *plane, false);
    for (int profile = 0; profile < kProfiles; profile++) {
      write_acl_profile(bench, profile, random_acl_profile(bench, 0), false);
    }
    for (int vrf : *vrfs) {
      for (int i = 0; i < 12; i++) add_route(bench, vrf, bench.chance(0.5));
    }
    bench.log("acl: " + std::to_string(rules_total) + " rules in set 0");
    load_set(bench, *plane, *universe, 0, 0, rules_total, rules_total);
  });
  bench.wait_cycles(12000);

  // Set 0 shrinks to its first numbers, and the others are loaded once it has
  bench.then_do([&bench, plane, per_set]() {
    AclRuleList kept;
    for (const auto& [number, rule] : plane->rules(0)) {
      if (number < per_set) kept[number] = rule;
    }
    if (!plane->change(0, kept)) throw std::runtime_error("acl: set 0 cut to one share failed");
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, universe, per_set]() {
    for (int set = 1; set < kRuleSets; set++) {
      load_set(bench, *plane, *universe, set, set * per_set, per_set,
               per_set / 2 + static_cast<int>(bench.random(per_set / 2 + 1)));
    }
    bench.commit();
  });
  bench.then_do([&bench]() {
    for (int profile = 0; profile < kProfiles; profile++) {
      auto words = acl_profile_words(bench, random_acl_profile(bench, profile));
      bench.word(kTabProfile, profile * 4, words[0], true);
    }
    bench.commit();
  });

  // Rule changes, now and then with routes in the same batch
  for (int round = 0; round < 24; round++) {
    bench.wait_cycles(300 + static_cast<int>(bench.random(500)));
    bench.then([&bench]() { return bench.stream_backlog() < 2000; });
    bench.then_do([&bench, plane, universe, vrfs, per_set]() {
      // At most three sets of four in-place writes each, and one root word
      int sets = 1 + static_cast<int>(bench.random(3));
      for (int i = 0; i < sets; i++) {
        int set = static_cast<int>(bench.random(kRuleSets));
        edit_set(bench, *plane, *universe, set, set * per_set, per_set, 3);
      }
      if (bench.chance(0.3)) {
        touch_routes(bench, (*vrfs)[bench.random(vrfs->size())], bench.chance(0.5));
      }
      bench.commit();
    });
    if (bench.chance(0.3)) bench.wait_completions();
  }
  bench.wait_cycles(1000);
  acl_close(bench, plane);
}

// top_acl_batch: an ACL change and a route change in every batch

void test_acl_batch(Bench& bench) {
  auto plane = std::make_shared<AclPlane>(bench);
  auto universe = std::make_shared<AclUniverse>(bench);
  const int sets = 4;
  const int span = 48;
  auto vrfs = std::make_shared<std::vector<int>>(std::vector<int>{7, 2048});
  bench.set_active_vrfs(*vrfs);
  bench.set_min_results(8000);
  bench.set_rate(0.8, 32);
  bench.set_backpressure(0.9, 8);
  bench.set_key_source(acl_source(bench, plane, {0, 1, 2, 3, 4, 5, 6, 7}, 0.7));

  for (int column = 1; column <= kColumns; column++) plane->give_banks(column, 0xC);
  acl_open(bench, [&bench, plane, universe, vrfs]() {
    fib_setup(bench);
    write_carve(bench, *plane, false);
    for (int profile = 0; profile < 8; profile++) {
      AclProfile spec = random_acl_profile(bench, profile % sets);
      spec.acl_en = true;
      spec.lpm_en = true;
      spec.v6 = profile >= 4;
      write_acl_profile(bench, profile, spec, false);
    }
    for (int vrf : *vrfs) {
      for (int i = 0; i < 30; i++) add_route(bench, vrf, bench.chance(0.5));
    }
    for (int set = 0; set < sets; set++) {
      load_set(bench, *plane, *universe, set, set * span, span, 32);
    }
  });

  for (int round = 0; round < 20; round++) {
    bench.wait_cycles(250 + static_cast<int>(bench.random(400)));
    bench.then([&bench]() { return bench.stream_backlog() < 1000; });
    bench.then_do([&bench, plane, universe, vrfs, span]() {
      int set = static_cast<int>(bench.random(sets));
      if (!edit_set(bench, *plane, *universe, set, set * span, span, 4)) {
        bench.log("acl: batch without an ACL change, no edit compiled");
      }
      int vrf = (*vrfs)[bench.random(vrfs->size())];
      bool v6 = bench.chance(0.5);
      touch_routes(bench, vrf, v6);
      if (bench.chance(0.5)) touch_routes(bench, vrf, !v6);
      bench.commit();
    });
    if (bench.chance(0.25)) bench.wait_completions();
  }
  bench.wait_cycles(600);
  acl_close(bench, plane);
}

// Indirect counter reads

struct CounterRead {
  uint32_t ctrl = 0;
  uint32_t status = 0;
  std::array<uint32_t, 4> data{};
};

void counter_collect(Bench& bench, std::function<void(const CounterRead&)> done, int polls) {
  bench.axi_read(kRegIndCtrl, [&bench, done, polls](uint32_t ctrl) {
    if (ctrl >> 31) {
      if (polls == 0) {
        bench.fail("counter read still busy after 4000 polls");
        return;
      }
      counter_collect(bench, done, polls - 1);
      return;
    }
    auto result = std::make_shared<CounterRead>();
    result->ctrl = ctrl;
    bench.axi_read(kRegIndStatus, [result](uint32_t status) { result->status = status; });
    for (int i = 0; i < 4; i++) {
      bench.axi_read(kRegIndData + 4 * i, [result, i, done](uint32_t value) {
        result->data[i] = value;
        if (i == 3) done(*result);
      });
    }
  });
}

// Reads lane `lane`'s counter of a rule, optionally clearing it, and checks
// it against the model's count when the request is written
void expect_counter(Bench& bench, int lane, std::function<int()> pick, bool clear) {
  bench.then_do([&bench, lane, pick, clear]() {
    int rule = pick();
    uint64_t expected = bench.model().acl_hits(lane, rule);
    if (clear) bench.model().clear_acl_hits(lane, rule);
    uint32_t request = (1u << 31) | (static_cast<uint32_t>(lane) << 30) |
                       (static_cast<uint32_t>(kTabAclCount) << 25) | (clear ? 1u << 24 : 0) |
                       static_cast<uint32_t>(rule);
    bench.axi_write(kRegIndCtrl, request);
    counter_collect(
        bench,
        [&bench, lane, rule, clear, expected, request](const CounterRead& seen) {
          uint64_t count = (static_cast<uint64_t>(seen.data[1] & 0xFFFF) << 32) | seen.data[0];
          char text[280];
          snprintf(text, sizeof text,
                   "lane %d rule %d counter%s: expected %llu, seen %llu (IND_CTRL %08x, "
                   "IND_STATUS %u, IND_DATA1..3 %08x %08x %08x)",
                   lane, rule, clear ? " read and clear" : "",
                   static_cast<unsigned long long>(expected), static_cast<unsigned long long>(count),
                   seen.ctrl, seen.status, seen.data[1], seen.data[2], seen.data[3]);
          if (count != expected || seen.ctrl != (request & 0x7FFFFFFF) || seen.status != 1 ||
              (seen.data[1] >> 16) != 0 || seen.data[2] != 0 || seen.data[3] != 0) {
            bench.fail(text);
          } else if (expected > 0) {
            bench.log(text);
          }
        },
        4000);
  });
  bench.then([&bench]() { return bench.axi_idle(); });
}

// Every number of a span on both lanes
void expect_span(Bench& bench, int first, int span, bool clear) {
  for (int lane = 0; lane < kLanes; lane++) {
    for (int number = first; number < first + span; number++) {
      expect_counter(bench, lane, [number]() { return number; }, clear);
    }
  }
}

// A key of `profile` whose first match is `rule`, or none after some tries
bool key_for_rule(Bench& bench, const AclPlane& plane, int profile, int rule, Key& key) {
  const TableState& state = bench.newest();
  const Word& word0 = state.profile[profile * 4];
  const Word& word2 = state.profile[profile * 4 + 2];
  int set = static_cast<int>(word0.get(457, 4));
  const AclRuleList& rules = plane.rules(set);
  auto found = rules.find(rule);
  for (int tries = 0; tries < 64 && found != rules.end(); tries++) {
    bench.random_key(0, key);
    key.profile = profile;
    AclKey target = acl_key_in(bench.rng(), found->second);
    for (int j = 0; j < kAclKeyBytes; j++) {
      int select = static_cast<int>(word0.get(222 + 6 * j, 6));
      if (select < kHeaderBytes) key.header[select] = target[j];
    }
    if (acl_first_match(rules, acl_key_of(key.header, word0, word2)) == rule) return true;
  }
  return false;
}

// top_acl_count: one rule hit in every cycle, and hits a few cycles apart

void test_acl_count(Bench& bench) {
  auto plane = std::make_shared<AclPlane>(bench);
  auto universe = std::make_shared<AclUniverse>(bench);
  const int set = 5;
  const int span = 32;
  auto targets = std::make_shared<std::vector<int>>();
  bench.set_active_vrfs({12});
  bench.set_min_results(2500);

  for (int column = 1; column <= kColumns; column++) plane->give_banks(column, 0xC);
  acl_open(bench, [&bench, plane, universe]() {
    fib_setup(bench);
    write_carve(bench, *plane, false);
    AclProfile spec = random_acl_profile(bench, set);
    spec.acl_en = true;
    spec.partial_mask = false;
    write_acl_profile(bench, 0, spec, false);
    write_acl_profile(bench, 1, random_acl_profile(bench, set), false);
    for (int i = 0; i < 20; i++) add_route(bench, 12, bench.chance(0.5));
    load_set(bench, *plane, *universe, set, 64, span, 24);
  });
  bench.then_do([&bench]() { bench.set_keys(false); });
  bench.wait_drained();

  // Targets: rules that some key reaches as its first match
  bench.then_do([&bench, plane, targets]() {
    for (const auto& [number, rule] : plane->rules(set)) {
      Key key;
      if (targets->size() < 2 && key_for_rule(bench, *plane, 0, number, key)) {
        targets->push_back(number);
      }
    }
    if (targets->size() < 2) throw std::runtime_error("acl: fewer than two rules are reachable");
    bench.log("acl: counting rules " + std::to_string((*targets)[0]) + " and " +
              std::to_string((*targets)[1]));
  });

  // A burst of 256 keys per lane, every one on the first target
  auto sent = std::make_shared<std::array<int, kLanes>>();
  bench.then_do([&bench, plane, targets, sent]() {
    sent->fill(0);
    bench.set_rate(1.0, 256);
    bench.set_key_source([&bench, plane, targets, sent](int lane, Key& key) {
      if ((*sent)[lane] >= 256) return false;
      if (!key_for_rule(bench, *plane, 0, (*targets)[0], key)) {
        throw std::runtime_error("acl: no key for the counted rule");
      }
      (*sent)[lane]++;
      return true;
    });
    bench.set_keys(true);
  });
  bench.then([sent]() { return (*sent)[0] >= 256 && (*sent)[1] >= 256; });
  bench.wait_drained();
  bench.wait_cycles(50);
  for (int lane = 0; lane < kLanes; lane++) {
    expect_counter(bench, lane, [targets]() { return (*targets)[0]; }, false);
  }

  // The targets one to five cycles apart, with other keys and idle cycles between
  auto gaps = std::make_shared<std::array<int, kLanes>>();
  auto start = [&bench, plane, targets, sent, gaps](int keys) {
    bench.then_do([&bench, plane, targets, sent, gaps, keys]() {
      sent->fill(0);
      gaps->fill(0);
      bench.set_rate(0.9, 64);
      bench.set_key_source([&bench, plane, targets, sent, gaps, keys](int lane, Key& key) {
        if ((*sent)[lane] >= keys) return false;
        (*sent)[lane]++;
        if ((*gaps)[lane] > 0) {
          (*gaps)[lane]--;
          if (bench.chance(0.3)) return false;
          bench.random_key(lane, key);
          key.profile = static_cast<int>(bench.random(2));
          return true;
        }
        (*gaps)[lane] = static_cast<int>(bench.random(5));
        int target = (*targets)[bench.chance(0.8) ? 0 : 1];
        if (!key_for_rule(bench, *plane, 0, target, key)) {
          throw std::runtime_error("acl: no key for a counted rule");
        }
        return true;
      });
      bench.set_keys(true);
    });
  };
  auto spaced = [&bench, start, sent](int keys) {
    start(keys);
    bench.then([sent, keys]() { return (*sent)[0] >= keys && (*sent)[1] >= keys; });
    bench.wait_drained();
    bench.wait_cycles(50);
  };

  // Read, read and clear, read again, then count from zero
  spaced(2000);
  expect_span(bench, 64, span, false);
  expect_span(bench, 64, span, true);
  expect_span(bench, 64, span, false);
  spaced(600);
  expect_span(bench, 64, span, false);

  // Reads and clears while the first target is hit: every hit must turn up
  // in exactly one of the values returned, including a last one after the traffic
  auto collected = std::make_shared<std::array<uint64_t, kLanes>>();
  auto reads = std::make_shared<int>(0);
  auto waiting = std::make_shared<bool>(false);
  start(3000);
  auto read_clear = [&bench, targets, collected, waiting](int lane) {
    *waiting = true;
    uint32_t request = (1u << 31) | (static_cast<uint32_t>(lane) << 30) |
                       (static_cast<uint32_t>(kTabAclCount) << 25) | (1u << 24) |
                       static_cast<uint32_t>((*targets)[0]);
    bench.axi_write(kRegIndCtrl, request);
    counter_collect(
        bench,
        [collected, waiting, lane](const CounterRead& seen) {
          (*collected)[lane] += (static_cast<uint64_t>(seen.data[1] & 0xFFFF) << 32) | seen.data[0];
          *waiting = false;
        },
        4000);
  };
  bench.then([sent, reads, waiting, read_clear]() {
    if ((*sent)[0] >= 3000 && (*sent)[1] >= 3000) return true;
    if (!*waiting) read_clear((*reads)++ % kLanes);
    return false;
  });
  bench.then([waiting]() { return !*waiting; });
  bench.wait_drained();
  bench.wait_cycles(50);
  for (int lane = 0; lane < kLanes; lane++) {
    bench.then_do([read_clear, lane]() { read_clear(lane); });
    bench.then([waiting]() { return !*waiting; });
  }
  bench.then_do([&bench, targets, collected, reads]() {
    for (int lane = 0; lane < kLanes; lane++) {
      uint64_t expected = bench.model().acl_hits(lane, (*targets)[0]);
      bench.model().clear_acl_hits(lane, (*targets)[0]);
      std::string text = "lane " + std::to_string(lane) + " rule " +
                         std::to_string((*targets)[0]) + ": " + std::to_string(*reads) +
                         " reads and clears under traffic returned " +
                         std::to_string((*collected)[lane]) + " hits in all, expected " +
                         std::to_string(expected);
      if ((*collected)[lane] != expected) {
        bench.fail(text);
      } else {
        bench.log(text);
      }
    }
  });
  expect_span(bench, 64, span, false);
  acl_close(bench, plane);
}

// top_acl_carve: a profile moved to another rule set, and column-8 banks
// moved between the LPM and the ACL under traffic once the owner has left

// Rewrites the set and enable of a profile in place, leaving its other fields
void repoint_profile(Bench& bench, int profile, int set, bool acl_en) {
  Word word0 = bench.newest().profile[profile * 4];
  word0.set(456, 1, acl_en);
  word0.set(457, 4, set);
  bench.word(kTabProfile, profile * 4, word0, true);
}

void touch_all_routes(Bench& bench, const std::vector<int>& vrfs) {
  for (int vrf : vrfs) {
    touch_routes(bench, vrf, false);
    touch_routes(bench, vrf, true);
  }
}

void test_acl_carve(Bench& bench) {
  auto plane = std::make_shared<AclPlane>(bench);
  auto universe = std::make_shared<AclUniverse>(bench);
  const int span = 48;
  const int column = kColumns;
  auto vrfs = std::make_shared<std::vector<int>>(std::vector<int>{21, 3000});
  auto moved = std::make_shared<std::pair<int, int>>(-1, -1);  // ACL to LPM, LPM to ACL
  auto before = std::make_shared<uint64_t>(0);
  bench.set_active_vrfs(*vrfs);
  bench.set_min_results(9000);
  bench.set_max_cycles(1000000);
  bench.set_rate(0.7, 16);
  bench.set_key_source(acl_source(bench, plane, {0, 1, 2, 3}, 0.8));

  for (int c = 1; c <= kColumns; c++) plane->give_banks(c, 0xC);
  acl_open(bench, [&bench, plane, universe, vrfs]() {
    fib_setup(bench);
    write_carve(bench, *plane, false);
    const int sets[] = {1, 2, 1, 3};
    for (int profile = 0; profile < 4; profile++) {
      AclProfile spec = random_acl_profile(bench, sets[profile]);
      spec.acl_en = true;
      spec.lpm_en = true;
      spec.v6 = (profile & 1) != 0;
      write_acl_profile(bench, profile, spec, false);
    }
    for (int vrf : *vrfs) {
      for (int i = 0; i < 40; i++) add_route(bench, vrf, bench.chance(0.5));
    }
    for (int set = 1; set <= 3; set++) load_set(bench, *plane, *universe, set, set * span, span, 40);
  });
  bench.wait_cycles(1500);

  // Rule-set changes by profile
  bench.then_do([&bench]() {
    repoint_profile(bench, 0, 3, true);
    bench.commit();
  });
  bench.wait_cycles(1200);
  bench.then_do([&bench]() {
    repoint_profile(bench, 1, 1, true);
    repoint_profile(bench, 3, 3, false);
    bench.commit();
  });
  bench.wait_cycles(1200);
  bench.then_do([&bench]() {
    repoint_profile(bench, 3, 2, true);
    bench.commit();
  });
  bench.wait_cycles(800);

  // An ACL bank of column 8 goes to the LPM: the programs leave it first
  bench.then_do([&bench, plane, moved]() {
    const AclSpace& space = plane->builder().space(column);
    int bank = -1;
    for (int b = 0; b < kBanks; b++) {
      if (((space.banks() >> b) & 1) && (bank < 0 || space.bank_words(b) > space.bank_words(bank)))
        bank = b;
    }
    if (bank < 0 || space.bank_words(bank) == 0) {
      throw std::runtime_error("acl: no ACL bank of column 8 holds instructions");
    }
    moved->first = bank;
    bench.log("acl: column 8 bank " + std::to_string(bank) + " (" +
              std::to_string(space.bank_words(bank)) + " words) leaves the ACL");
    plane->builder().set_banks(column, space.banks() & ~(1 << bank));
    for (int set = 1; set <= 3; set++) {
      if (!plane->move(set)) throw std::runtime_error("acl: a program did not fit without the bank");
    }
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, moved]() {
    plane->release_done();
    if (plane->builder().space(column).bank_words(moved->first) != 0) {
      throw std::runtime_error("acl: instructions left in the bank after the move");
    }
    bench.word(kTabCarve, column - 1, word_of(acl_carve_word(plane->builder().banks(column))), true);
    bench.commit();
  });
  bench.wait_completions();
  bench.wait_cycles(400);
  for (int round = 0; round < 2; round++) {
    bench.then_do([&bench, plane, moved, vrfs, before, round]() {
      if (round == 0) {
        bench.builder().set_carved(column, moved->first, false);
        *before = bench.bank_visits(column, moved->first);
      }
      touch_all_routes(bench, *vrfs);
      bench.commit();
    });
    bench.wait_cycles(1200);
  }
  bench.then_do([&bench, moved, before]() {
    uint64_t visits = bench.bank_visits(column, moved->first) - *before;
    bench.log("acl: " + std::to_string(visits) + " LPM walks read the bank given to the LPM");
    if (visits < 20) bench.fail("LPM walks did not reach the bank given to the LPM");
  });

  // An LPM bank of column 8 goes to the ACL once no tree has nodes there
  bench.then_do([&bench, moved, vrfs]() {
    const ColumnSpace& space = bench.builder().column_space(column);
    int bank = -1;
    for (int b = 0; b < kBanks; b++) {
      if (b == moved->first || carve_owner(bench.newest().carve[column - 1], b) == kOwnerAcl) continue;
      if (bank < 0 || space.bank_words(b) > space.bank_words(bank)) bank = b;
    }
    if (bank < 0 || space.bank_words(bank) == 0) {
      throw std::runtime_error("acl: no LPM bank of column 8 holds nodes");
    }
    moved->second = bank;
    bench.log("acl: column 8 bank " + std::to_string(bank) + " (" +
              std::to_string(space.bank_words(bank)) + " words) leaves the LPM");
    bench.builder().set_carved(column, bank, true);
    touch_all_routes(bench, *vrfs);
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, moved]() {
    if (bench.builder().column_space(column).bank_words(moved->second) != 0) {
      throw std::runtime_error("acl: LPM nodes left in the bank after the rebuild");
    }
    plane->builder().set_banks(column, plane->builder().banks(column) | (1 << moved->second));
    bench.word(kTabCarve, column - 1, word_of(acl_carve_word(plane->builder().banks(column))), true);
    bench.commit();
  });
  bench.wait_completions();
  bench.then_do([&bench, plane, moved, before]() {
    for (int set = 1; set <= 3; set++) {
      if (!plane->move(set)) throw std::runtime_error("acl: a program did not fit");
    }
    bench.commit();
    *before = plane->visits(column, moved->second);
  });
  bench.wait_cycles(2000);
  bench.then_do([&bench, plane, moved, before]() {
    uint64_t visits = plane->visits(column, moved->second) - *before;
    bench.log("acl: " + std::to_string(visits) + " ACL walks read the bank given to the ACL");
    if (visits < 50) bench.fail("ACL walks did not reach the bank given to the ACL");
    if (plane->carved_walks() != 0) {
      bench.fail("acl: " + std::to_string(plane->carved_walks()) +
                 " ACL walks ran into an LPM bank, which the test never intends");
    }
  });
  acl_close(bench, plane);
}

// Full-size tests: 8K rules in one set, 8K rules over 16 sets, and 8K rules
// over 16 sets beside 128K IPv4 prefixes

constexpr int kCapacityVrf = 77;
constexpr int kCapacityPrefixes = 131072;

// Counters of rules the model saw hit, and some it did not, on both lanes
void expect_hit_counters(Bench& bench, std::shared_ptr<AclPlane> plane, int hit, int missed) {
  bench.then_do([&bench, plane, hit, missed]() {
    for (int lane = 0; lane < kLanes; lane++) {
      std::vector<int> hits;
      std::vector<int> misses;
      for (int set = 0; set < kRuleSets; set++) {
        for (const auto& entry : plane->rules(set)) {
          (bench.model().acl_hits(lane, entry.first) ? hits : misses).push_back(entry.first);
        }
      }
      std::shuffle(hits.begin(), hits.end(), bench.rng());
      std::shuffle(misses.begin(), misses.end(), bench.rng());
      hits.resize(std::min(hits.size(), static_cast<size_t>(hit)));
      misses.resize(std::min(misses.size(), static_cast<size_t>(missed)));
      hits.insert(hits.end(), misses.begin(), misses.end());
      if (hits.empty()) bench.fail("acl: no rule to read a counter of");
      bench.log("acl: lane " + std::to_string(lane) + " counters read back: " +
                std::to_string(hits.size()));
      for (int rule : hits) expect_counter(bench, lane, [rule]() { return rule; }, false);
    }
  });
}

// Keys on both ends of every interval of the capacity VRF, shuffled, and
// between them on either lane keys aimed at the rules
Bench::KeySource capacity_source(Bench& bench, std::shared_ptr<AclPlane> plane,
                                 std::shared_ptr<std::vector<u128>> addresses,
                                 std::shared_ptr<size_t> next) {
  auto aimed = acl_source(bench, plane, all_profiles(), 1.0);
  return [&bench, aimed, addresses, next](int lane, Key& key) {
    if (*next >= addresses->size()) return false;
    if (bench.chance(0.5)) {
      aimed(lane, key);
    } else {
      bench.random_key(lane, key);
      key.profile = 0;
      bench.place_address(key, 16, false, (*addresses)[(*next)++]);
    }
    key.vrf = kCapacityVrf;
    key.port = 0;
    return true;
  };
}

enum class FullTest { kOneSet, kSpread, kCapacity };

void test_acl_full(Bench& bench, FullTest kind) {
  auto plane = std::make_shared<AclPlane>(bench);
  auto universe = std::make_shared<AclUniverse>(bench);
  const int rules_total = bench.geometry().depth(kTabAclRule);
  const int sets = kind == FullTest::kOneSet ? 1 : kRuleSets;
  const int per_set = rules_total / sets;
  auto addresses = std::make_shared<std::vector<u128>>();
  auto next = std::make_shared<size_t>(0);
  if (bench.geometry().shift != 0) throw std::runtime_error("acl: this test runs at full size");

  bench.set_max_cycles(4000000);
  bench.set_update_gaps(0.05);
  if (kind == FullTest::kCapacity) {
    bench.set_active_vrfs({kCapacityVrf});
    bench.set_rate(1.0, 256);
    bench.set_key_source(capacity_source(bench, plane, addresses, next));
  } else {
    bench.set_active_vrfs({3, 4000});
    bench.set_min_results(20000);
    bench.set_rate(0.9, 64);
    bench.set_backpressure(0.9, 8);
    bench.set_key_source(acl_source(bench, plane, all_profiles(), 0.9));
  }

  // The LPM keeps bank 0 of columns 4 to 6 and banks 0 and 1 of columns 7
  // and 8, which hold the 128K-prefix tree with room to spare
  for (int column = 1; column <= kColumns; column++) {
    plane->give_banks(column, column <= 3 ? 0xF : column <= 6 ? 0xE : 0xC);
  }
  acl_open(bench, [&bench, plane, universe, kind, sets, per_set]() {
    fib_setup(bench);
    write_carve(bench, *plane, false);
    for (int profile = 0; profile < kProfiles; profile++) {
      AclProfile spec = random_acl_profile(bench, profile % sets);
      if (kind == FullTest::kCapacity) {
        spec = AclProfile();
        spec.lpm_offset = 16;
        spec.acl_set = profile;
        spec.precedence = {kSrcAcl, kSrcLpm, 0};
      }
      write_acl_profile(bench, profile, spec, false);
    }
    if (kind == FullTest::kCapacity) {
      while (!bench.builder().prefixes(kCapacityVrf, false) ||
             bench.builder().prefixes(kCapacityVrf, false)->size() < kCapacityPrefixes) {
        u128 addr = ((static_cast<u128>(bench.next()) << 64) | bench.next()) & 0xFFFFFFFFULL;
        int len = 12 + static_cast<int>(bench.random(21));
        bench.route_add(kCapacityVrf, false, addr, len, random_route_result(bench));
      }
    } else {
      for (int vrf : {3, 4000}) {
        for (int i = 0; i < 20; i++) add_route(bench, vrf, bench.chance(0.5));
      }
    }
    for (int set = 0; set < sets; set++) {
      load_set(bench, *plane, *universe, set, set * per_set, per_set, per_set);
    }
    bench.log("acl: " + std::to_string(per_set) + " rules in each of " + std::to_string(sets) +
              " rule sets, " + std::to_string(plane->attempts()) + " compiles");
    for (int column = 1; column <= kColumns; column++) {
      const AclSpace& space = plane->builder().space(column);
      bench.log("acl: column " + std::to_string(column) + " holds " +
                std::to_string(space.used_words()) + " ACL words of " +
                std::to_string(space.capacity()));
    }
  });

  if (kind == FullTest::kCapacity) {
    // Interval ends of the whole table, in an order that mixes the banks
    bench.then_do([&bench, addresses]() {
      Intervals intervals = make_intervals(*bench.builder().prefixes(kCapacityVrf, false), 32);
      addresses->push_back(0);
      for (u128 bound : intervals.bounds) {
        addresses->push_back(bound);
        addresses->push_back(bound - 1);
      }
      std::shuffle(addresses->begin(), addresses->end(), bench.rng());
      bench.set_min_results(addresses->size());
      bench.log("capacity: " + std::to_string(kCapacityPrefixes) + " IPv4 prefixes, " +
                std::to_string(intervals.results.size()) + " intervals, " +
                std::to_string(addresses->size()) + " interval keys");
      for (int column = 1; column <= kColumns; column++) {
        bench.log("capacity: column " + std::to_string(column) + " holds " +
                  std::to_string(bench.builder().column_space(column).used_words()) +
                  " LPM words");
      }
    });
    bench.then([addresses, next]() { return *next >= addresses->size(); });
    bench.wait_drained();
  } else {
    bench.wait_cycles(8000);

    // A few rules change in two sets, and the whole program of each is
    // written again beside the old one
    bench.then_do([&bench, plane, universe, sets, per_set]() {
      for (int i = 0; i < 2; i++) {
        int set = static_cast<int>(bench.random(sets));
        if (!edit_set(bench, *plane, *universe, set, set * per_set, per_set, 3)) {
          bench.fail("acl: no edit of set " + std::to_string(set) + " compiled in 10 tries");
        }
      }
      bench.commit();
    });
    bench.wait_cycles(8000);
    bench.wait_drained();
  }
  expect_hit_counters(bench, plane, 120, 40);
  acl_close(bench, plane);
}

}  // namespace

bool run_acl_test(Bench& bench, const std::string& name) {
  if (name == "acl") {
    test_acl(bench);
    return true;
  }
  if (name == "acl_batch") {
    test_acl_batch(bench);
    return true;
  }
  if (name == "acl_count") {
    test_acl_count(bench);
    return true;
  }
  if (name == "acl_carve") {
    test_acl_carve(bench);
    return true;
  }
  if (name == "acl_8k") {
    test_acl_full(bench, FullTest::kOneSet);
    return true;
  }
  if (name == "acl_spread") {
    test_acl_full(bench, FullTest::kSpread);
    return true;
  }
  if (name == "acl_capacity") {
    test_acl_full(bench, FullTest::kCapacity);
    return true;
  }
  return false;
}

}  // namespace ar
