// Transaction-level reference model of the lookup
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <unordered_map>
#include <utility>
#include <vector>

#include "ar_model_acl.h"
#include "ar_model_frr.h"
#include "ar_spec.h"
#include "ar_word.h"

namespace ar {

uint16_t crc16(uint16_t poly, const uint8_t* bytes, int count);

struct Key {
  std::array<uint8_t, kHeaderBytes> header{};
  int port = 0;
  int vrf = 0;
  int profile = 0;
  int tag = 0;
};

struct Answer {
  int status = 0;
  int reason = 0;
  int source = 0;
  int queue = 0;
  int path = 0;
  int adj_index = 0;
  uint64_t adj_data = 0;
  int acl_hit = 0;
  int acl_rule = 0;
  int acl_action = 0;
  int member = 0;
  int backup = 0;
  int rpf_verdict = 0;

  bool operator==(const Answer& other) const;
  std::string text() const;
};

// Exact-match key as the lookup sees it: the masked 296-bit key (bits 135:0
// zero for a single-width key), its width and its class
constexpr int kExactBytes = 37;

struct ExactKey {
  std::array<uint8_t, kExactBytes> bytes{};
  int wide = 0;
  int key_class = 0;

  bool operator<(const ExactKey& other) const {
    return std::tie(bytes, wide, key_class) < std::tie(other.bytes, other.wide, other.key_class);
  }
  bool operator==(const ExactKey& other) const {
    return bytes == other.bytes && wide == other.wide && key_class == other.key_class;
  }
};

// `insert` names the insert that made the entry while its outcome is open
struct ExactEntry {
  uint32_t result = 0;
  uint64_t insert = 0;
};

using ExactSet = std::map<ExactKey, ExactEntry>;

// A table 14 slot as a repair sees it. `uncorrectable` is set when both
// lanes' copies are and the open batch does not write the slot.
struct RepairSlot {
  bool uncorrectable = false;
  Word entry;
};

struct RepairOutcome {
  bool partner_read = false;
  int partner_table = 0;
  int partner_index = 0;
  bool kept = false;     // the entry is written back and stays present
  bool counted = false;  // one off the class of the cleared half
  int key_class = 0;
  bool damaged = false;  // record bit 29
  bool alone = false;    // record bit 30
};

constexpr uint16_t kExactPoly[4] = {0x8005, 0x1021, 0x3D65, 0x8BB7};

// The key a profile builds from a header (before the width is applied when
// `raw`), and the key's slot index in exact-match table `table`
ExactKey exact_key(const Word& word0, const Word& word1, const Key& key, bool raw = false);
int exact_index(const ExactKey& key, int table, int log2);

struct Route {
  u128 addr = 0;
  int len = 0;
  uint32_t result = 0;
};

// Prefixes of one VRF and family. The answer is a plain scan for the
// longest match. Large sets also get a per-length hash index, because the
// capacity run checks hundreds of thousands of intervals.
class RouteSet {
 public:
  explicit RouteSet(int width) : width_(width) {}

  void add(u128 addr, int len, uint32_t result);
  bool remove(u128 addr, int len);
  bool lookup(u128 addr, uint32_t& result) const;
  const std::vector<Route>& routes() const { return routes_; }
  int width() const { return width_; }

 private:
  static constexpr size_t kIndexAbove = 2048;

  u128 mask(int len) const;
  void build_index() const;

  int width_;
  std::vector<Route> routes_;
  mutable bool indexed_ = false;
  mutable std::vector<std::unordered_map<uint64_t, std::vector<size_t>>> index_;
};

// RPF set: ingress port mask, bit p for port p
using PortMask = std::array<uint64_t, kPorts / 64>;

struct TableState {
  std::vector<uint32_t> vrf_bind;
  std::vector<uint32_t> port_bind;
  std::vector<Word> profile;
  std::vector<uint32_t> carve;
  uint32_t result_cfg = 0;
  uint32_t frr = 0;
  std::vector<uint32_t> path;
  std::vector<uint32_t> group;
  std::vector<MemberRow> member;
  std::vector<uint64_t> pair;
  std::vector<uint64_t> adj;
  std::map<std::pair<int, int>, std::shared_ptr<const RouteSet>> routes;
  std::map<std::pair<int, int>, std::shared_ptr<const RouteSet>> rpf_routes;
  std::vector<uint32_t> rpf_map;  // {valid, default, set[11:0]}
  std::vector<PortMask> rpf_set;
  std::shared_ptr<const ExactSet> exact;
  std::array<std::shared_ptr<const AclRuleList>, kRuleSets> acl_sets;
};

// Table words a key reads, apart from its VRF binding and both root words,
// which every key reads. The column nodes of the walk come from the builder.
struct Reads {
  bool lpm = false;
  bool v6 = false;
  u128 addr = 0;
  std::vector<std::pair<int, int>> fib;  // table and address, in walk order
  int partner_row = -1;                  // member copy 1, read with the hashed row
  std::vector<int> live_bits;            // liveness bits of the valid candidates
  bool failover = false;
  std::vector<int> exact;                // exact-match slots read, {table[1:0], index}
  bool exact_hit = false;
  int acl_set = -1;                      // rule set walked, -1 with the ACL disabled
  // Reverse-path check, as the model's own view answers it. A test that
  // merges RPF intervals gets other map and set indices from the tree.
  bool rpf = false;                      // check on
  bool rpf_v6 = false;
  bool rpf_strict = false;
  bool rpf_allow_default = false;
  int rpf_action = 0;
  u128 rpf_addr = 0;
  uint32_t rpf_result = 0;               // interval result, miss included
  int rpf_map = -1;                      // map entry read
  int rpf_set = -1;                      // set entry read
  int rpf_verdict = 0;                   // before any read error
  int decided_status = 0;                // the result before the check
  int decided_reason = 0;
  int decided_source = 0;
};

// Why a key is an error punt, as flags. A key punted for the ACL's own words
// is not an ACL hit and is not counted. A read made for the reverse-path
// check gives the verdict error, and the key keeps its round-robin step. A key
// whose VRF binding is unreadable has no profile, so its check is off.
enum PuntCause : int {
  kNoPunt = 0,
  kPuntOther = 1,
  kPuntAcl = 2,
  kPuntRpf = 4,
  kPuntBinding = 8
};

// Answers from outside the model, which never sees node images: whether the
// LPM or RPF walk ends early in a bank of another owner, and whether a read
// is uncorrectable
struct Hooks {
  std::function<bool(const Key&, const Reads&, const TableState&, uint64_t)> lpm_miss;
  std::function<bool(const Key&, const Reads&, const TableState&, uint64_t)> rpf_miss;
  std::function<int(int, const Key&, const Reads&, const TableState&, uint64_t)> punt;
};

// Profile word 0 fields of the reverse-path check
struct RpfProfile {
  int offset = 0;
  int mode = kRpfOff;  // 3 reads as off
  bool allow_default = false;
  int action = kRpfDrop;  // 3 reads as drop
  int queue = 0;

  static RpfProfile of(const Word& word0);
  void put(Word& word0) const;
  bool on() const { return mode == kRpfLoose || mode == kRpfStrict; }
};

// RPF map entry, table 29
inline uint32_t rpf_map_entry(bool valid, bool is_default, int set) {
  return (valid ? 1u << 13 : 0) | (is_default ? 1u << 12 : 0) | (set & 0xFFF);
}
inline bool rpf_map_valid(uint32_t entry) { return (entry >> 13) & 1; }
inline bool rpf_map_default(uint32_t entry) { return (entry >> 12) & 1; }
inline int rpf_map_set(uint32_t entry) { return entry & 0xFFF; }

// Whether the ACL walk ends early, in a bank not carved to the ACL. It gets
// the rule set, the ACL key and the first match the model found.
using AclHook = std::function<bool(int, const AclKey&, int, const TableState&, uint64_t)>;

class Model {
 public:
  explicit Model(int shift);

  void reset();

  // Commands take effect at `epoch`, the epoch of the commit that makes them
  // visible, which must be the next commit still open.
  void add_route(uint64_t epoch, int vrf, bool v6, u128 addr, int len, uint32_t result);
  void delete_route(uint64_t epoch, int vrf, bool v6, u128 addr, int len);
  // Source routes of the reverse-path check, kept apart from the destination's
  void rpf_add_route(uint64_t epoch, int vrf, bool v6, u128 addr, int len, uint32_t result);
  void rpf_delete_route(uint64_t epoch, int vrf, bool v6, u128 addr, int len);
  void set_word(uint64_t epoch, int table, int addr, const Word& word);
  void seal(uint64_t epoch, bool applied);

  // Keys can no longer carry an epoch below `epoch`
  void release_below(uint64_t epoch);

  bool has_epoch(uint64_t epoch) const { return snapshots_.count(epoch) != 0; }
  uint64_t sealed_epochs() const { return next_epoch_ - 1; }
  size_t live_snapshots() const { return snapshots_.size(); }

  // The answer for a key accepted in cycle `accepted`. When liveness events
  // inside the key's read window change the answer, or an exact-match entry
  // waits for its insert's outcome, the one equal to `seen` is returned if
  // there is one, and `alternatives()` tells how many the liveness window gives.
  Answer lookup(int lane, const Key& key, uint64_t epoch, uint64_t accepted, const Answer& seen);
  int alternatives() const { return alternatives_; }
  // Liveness bits of the last key's valid candidates, primary/backup=states
  const std::string& live_detail() const { return detail_; }
  bool failover() const { return failover_; }
  // Reads of the last key, with its RPF lookup and its result before the check
  const Reads& last_reads() const { return last_reads_; }

  // Liveness events, in acceptance order, and the oldest acceptance cycle a
  // key still to be checked can have
  void live_event(uint64_t cycle, int index, int state) { live_.event(cycle, index, state); }
  void live_release_before(uint64_t accepted);
  const LiveMap& live() const { return live_; }
  uint64_t default_answers(int lane) const { return default_answers_[lane]; }
  uint64_t punts(int lane) const { return punts_[lane]; }
  uint64_t exact_hits(int lane) const { return exact_hits_[lane]; }
  uint64_t rpf_checked(int lane) const { return rpf_checked_[lane]; }
  uint64_t rpf_failed(int lane) const { return rpf_failed_[lane]; }
  // Results with status CPU by counter: receive, ACL CPU, both down, default, other
  uint64_t cpu_results(int lane, int counter) const { return cpu_results_[lane][counter]; }
  void set_hooks(Hooks hooks) { hooks_ = std::move(hooks); }

  // Exact match. An insert of a new key is tentative until the completion
  // record gives its outcome, and em_insert returns its number (0 for a
  // rewrite of a present key, which cannot fail). em_outcome returns a
  // complaint when an earlier answer contradicts the outcome.
  enum ExactState : int { kExactAbsent = 0, kExactPresent = 1, kExactMaybe = 2 };
  uint64_t em_insert(uint64_t epoch, const ExactKey& key, uint32_t result);
  int em_delete(uint64_t epoch, const ExactKey& key);  // the state before
  int em_state(const ExactKey& key) const;             // in the open batch
  // A repair of a slot holding a valid entry of `key`. An entry that is
  // kept changes nothing. A slot cleared unread takes the key away but keeps
  // its count, and a clean orphan half that is cleared takes that count off.
  enum RepairWrite : int { kRepairKept = 0, kRepairUnread = 1, kRepairOrphan = 2 };
  static bool em_uncorrectable(bool lane0, bool lane1) { return lane0 && lane1; }
  void em_repair(uint64_t epoch, const ExactKey& key, int write);
  // What a repair of slot `index` of table `table` does, from the named
  // slot and its partner as the batch view shows them
  static RepairOutcome em_repair_outcome(int table, int index, const RepairSlot& slot,
                                         const std::function<RepairSlot(int, int)>& partner,
                                         int log2);
  int em_class_count(int key_class) const;  // as the engine counts, in the open batch
  std::string em_outcome(uint64_t insert, bool inserted);
  void em_outcome_unknown(uint64_t insert);
  bool em_certain(const ExactEntry& entry) const;
  bool em_failed(const ExactEntry& entry) const;
  int exact_log2() const;
  const std::string& alternative() const { return alternative_; }
  // ACL rule sets and per-lane hit counts of every rule
  void set_acl_rules(uint64_t epoch, int set, const AclRuleList& rules);
  void set_acl_hook(AclHook hook) { acl_hook_ = std::move(hook); }
  uint64_t acl_hits(int lane, int rule) const;
  void clear_acl_hits(int lane, int rule) { acl_hits_[lane].erase(rule); }

  // Newest sealed state, for stimulus
  std::shared_ptr<const RouteSet> routes(int vrf, bool v6) const;
  std::shared_ptr<const RouteSet> rpf_routes(int vrf, bool v6) const;
  const TableState& newest() const { return *snapshots_.rbegin()->second; }

 private:
  void check_open(uint64_t epoch) const;
  RouteSet& own_routes(int vrf, bool v6, bool rpf = false);
  void rpf_check(const TableState& state, const Word& word0, const Key& key, Reads& reads,
                 uint64_t epoch) const;
  static void apply_verdict(const Word& word0, int verdict, Answer& answer);
  Answer answer_of(const TableState& state, const Key& key, uint64_t epoch, int lane, Reads& reads,
                   bool& round_robin, const LiveView& live, bool exact_present,
                   uint64_t& exact_open) const;
  Answer destination_of(const TableState& state, const Key& key, uint64_t epoch, int lane,
                        Reads& reads, bool& round_robin, const LiveView& live, bool exact_present,
                        uint64_t& exact_open) const;
  static int profile_of(const TableState& state, const Key& key);
  ExactSet& own_exact();
  bool exact_lookup(const TableState& state, const Word& word0, const Word& word1, const Key& key,
                    bool present, Reads& reads, uint32_t& result, uint64_t& open) const;
  Answer decide(const TableState& state, int source, uint32_t result, uint16_t ecmp_hash,
                Reads& reads, const LiveView& live) const;
  Answer fib_walk(const TableState& state, int path, uint16_t hash, int source, Reads& reads,
                  const LiveView& live) const;
  int acl_lookup(const TableState& state, const Key& key, int profile, uint64_t epoch) const;

  Geometry geometry_;
  TableState pending_;
  std::set<std::pair<int, int>> owned_;
  std::set<std::pair<int, int>> rpf_owned_;
  std::map<uint64_t, std::shared_ptr<const TableState>> snapshots_;
  uint64_t next_epoch_ = 1;
  std::array<int, kLanes> round_robin_{};
  std::array<uint64_t, kLanes> default_answers_{};
  std::array<uint64_t, kLanes> punts_{};
  std::array<uint64_t, kLanes> exact_hits_{};
  std::array<uint64_t, kLanes> rpf_checked_{};
  std::array<uint64_t, kLanes> rpf_failed_{};
  std::array<std::array<uint64_t, 5>, kLanes> cpu_results_{};
  Hooks hooks_;
  AclHook acl_hook_;
  std::array<std::map<int, uint64_t>, kLanes> acl_hits_;
  LiveMap live_;
  int alternatives_ = 1;
  std::string detail_;
  bool failover_ = false;
  Reads last_reads_;

  enum class Outcome { kOpen, kInserted, kFailed, kUnknown };
  bool exact_owned_ = false;
  uint64_t next_insert_ = 1;
  std::map<uint64_t, Outcome> outcomes_;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> observed_;  // answers as present, as absent
  std::map<uint64_t, ExactKey> insert_keys_;
  std::array<int, 4> exact_orphans_{};  // class counts of entries cleared unread
  std::string alternative_;
};

}  // namespace ar
