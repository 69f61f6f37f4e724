// Transaction-level reference model of the lookup
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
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

  bool operator==(const Answer& other) const;
  std::string text() const;
};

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
};

// Answers from outside the model, which never sees node images: whether the
// LPM walk ends early in a carved bank, and whether a read is uncorrectable
struct Hooks {
  std::function<bool(const Key&, const Reads&, const TableState&, uint64_t)> lpm_miss;
  std::function<bool(int, const Key&, const Reads&, const TableState&, uint64_t)> punt;
};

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
  void set_word(uint64_t epoch, int table, int addr, const Word& word);
  void seal(uint64_t epoch, bool applied);

  // Keys can no longer carry an epoch below `epoch`
  void release_below(uint64_t epoch);

  bool has_epoch(uint64_t epoch) const { return snapshots_.count(epoch) != 0; }
  uint64_t sealed_epochs() const { return next_epoch_ - 1; }
  size_t live_snapshots() const { return snapshots_.size(); }

  // The answer for a key accepted in cycle `accepted`. When liveness events
  // inside the key's read window change the answer, the one equal to `seen`
  // is returned if there is one, and `alternatives()` tells how many exist.
  Answer lookup(int lane, const Key& key, uint64_t epoch, uint64_t accepted, const Answer& seen);
  int alternatives() const { return alternatives_; }
  // Liveness bits of the last key's valid candidates, primary/backup=states
  const std::string& live_detail() const { return detail_; }
  bool failover() const { return failover_; }

  // Liveness events, in acceptance order, and the oldest acceptance cycle a
  // key still to be checked can have
  void live_event(uint64_t cycle, int index, int state) { live_.event(cycle, index, state); }
  void live_release_before(uint64_t accepted);
  const LiveMap& live() const { return live_; }
  uint64_t default_answers(int lane) const { return default_answers_[lane]; }
  uint64_t punts(int lane) const { return punts_[lane]; }
  void set_hooks(Hooks hooks) { hooks_ = std::move(hooks); }

  // ACL rule sets and per-lane hit counts of every rule
  void set_acl_rules(uint64_t epoch, int set, const AclRuleList& rules);
  void set_acl_hook(AclHook hook) { acl_hook_ = std::move(hook); }
  uint64_t acl_hits(int lane, int rule) const;
  void clear_acl_hits(int lane, int rule) { acl_hits_[lane].erase(rule); }

  // Newest sealed state, for stimulus
  std::shared_ptr<const RouteSet> routes(int vrf, bool v6) const;
  const TableState& newest() const { return *snapshots_.rbegin()->second; }

 private:
  void check_open(uint64_t epoch) const;
  RouteSet& own_routes(int vrf, bool v6);
  Answer answer_of(const TableState& state, const Key& key, uint64_t epoch, int lane, Reads& reads,
                   bool& round_robin, const LiveView& live) const;
  Answer fib_walk(const TableState& state, int path, uint16_t hash, int source, Reads& reads,
                  const LiveView& live) const;
  int acl_lookup(const TableState& state, const Key& key, int profile, uint64_t epoch) const;

  Geometry geometry_;
  TableState pending_;
  std::set<std::pair<int, int>> owned_;
  std::map<uint64_t, std::shared_ptr<const TableState>> snapshots_;
  uint64_t next_epoch_ = 1;
  std::array<int, kLanes> round_robin_{};
  std::array<uint64_t, kLanes> default_answers_{};
  std::array<uint64_t, kLanes> punts_{};
  Hooks hooks_;
  AclHook acl_hook_;
  std::array<std::map<int, uint64_t>, kLanes> acl_hits_;
  LiveMap live_;
  int alternatives_ = 1;
  std::string detail_;
  bool failover_ = false;
};

}  // namespace ar
