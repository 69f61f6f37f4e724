// Reference model: brute-force longest match, merge, default unit, FIB walk

#include "ar_model.h"

#include <cstdio>
#include <sstream>
#include <stdexcept>

namespace ar {

std::string hex128(u128 value, int bits) {
  std::string text;
  for (int nibble = (bits + 3) / 4 - 1; nibble >= 0; nibble--) {
    text += "0123456789abcdef"[static_cast<int>((value >> (4 * nibble)) & 0xF)];
  }
  return text;
}

// CRC-16, no reflection, zero start, no final XOR, first bit first
uint16_t crc16(uint16_t poly, const uint8_t* bytes, int count) {
  uint16_t crc = 0;
  for (int i = 0; i < count; i++) {
    for (int bit = 7; bit >= 0; bit--) {
      int feedback = ((crc >> 15) & 1) ^ ((bytes[i] >> bit) & 1);
      crc = static_cast<uint16_t>(crc << 1);
      if (feedback) crc ^= poly;
    }
  }
  return crc;
}

bool Answer::operator==(const Answer& other) const {
  return status == other.status && reason == other.reason && source == other.source &&
         queue == other.queue && path == other.path && adj_index == other.adj_index &&
         adj_data == other.adj_data && acl_hit == other.acl_hit && acl_rule == other.acl_rule &&
         acl_action == other.acl_action && member == other.member && backup == other.backup &&
         rpf_verdict == other.rpf_verdict;
}

std::string Answer::text() const {
  char buffer[256];
  snprintf(buffer, sizeof buffer,
           "status %d reason %d source %d queue %d path %d adj %d data %016llx acl %d/%d/%d "
           "member %d backup %d verdict %d",
           status, reason, source, queue, path, adj_index,
           static_cast<unsigned long long>(adj_data), acl_hit, acl_rule, acl_action, member,
           backup, rpf_verdict);
  return buffer;
}

// Route sets

u128 RouteSet::mask(int len) const {
  if (len == 0) return 0;
  u128 all = width_ == 128 ? ~static_cast<u128>(0) : ((static_cast<u128>(1) << width_) - 1);
  return all & ~((static_cast<u128>(1) << (width_ - len)) - 1);
}

void RouteSet::add(u128 addr, int len, uint32_t result) {
  addr &= mask(len);
  indexed_ = false;
  for (auto& route : routes_) {
    if (route.len == len && route.addr == addr) {
      route.result = result;
      return;
    }
  }
  routes_.push_back({addr, len, result});
}

bool RouteSet::remove(u128 addr, int len) {
  addr &= mask(len);
  indexed_ = false;
  for (size_t i = 0; i < routes_.size(); i++) {
    if (routes_[i].len == len && routes_[i].addr == addr) {
      routes_[i] = routes_.back();
      routes_.pop_back();
      return true;
    }
  }
  return false;
}

static uint64_t fold(u128 value) {
  return static_cast<uint64_t>(value) ^ static_cast<uint64_t>(value >> 64) * 0x9E3779B97F4A7C15ULL;
}

void RouteSet::build_index() const {
  index_.assign(width_ + 1, {});
  for (size_t i = 0; i < routes_.size(); i++) {
    index_[routes_[i].len][fold(routes_[i].addr)].push_back(i);
  }
  indexed_ = true;
}

bool RouteSet::lookup(u128 addr, uint32_t& result) const {
  if (routes_.size() > kIndexAbove) {
    if (!indexed_) build_index();
    for (int len = width_; len >= 0; len--) {
      if (index_[len].empty()) continue;
      u128 key = addr & mask(len);
      auto found = index_[len].find(fold(key));
      if (found == index_[len].end()) continue;
      for (size_t i : found->second) {
        if (routes_[i].addr == key) {
          result = routes_[i].result;
          return true;
        }
      }
    }
    return false;
  }

  int best = -1;
  for (const auto& route : routes_) {
    if (route.len > best && (addr & mask(route.len)) == route.addr) {
      best = route.len;
      result = route.result;
    }
  }
  return best >= 0;
}

// Model state and epochs

Model::Model(int shift) {
  geometry_.shift = shift;
  if (frr_score(0x1234, 0x0056) != 0x0C) {
    throw std::runtime_error("model: fast-reroute score disagrees with the specification example");
  }
  reset();
}

void Model::reset() {
  pending_ = TableState();
  pending_.vrf_bind.assign(kVrfs, 0);
  pending_.port_bind.assign(kPorts, 0);
  pending_.profile.assign(64, Word());
  pending_.carve.assign(8, 0);
  pending_.path.assign(geometry_.depth(kTabPath), 0);
  pending_.group.assign(geometry_.depth(kTabGroup), 0);
  pending_.member.assign(geometry_.depth(kTabMember), MemberRow());
  pending_.pair.assign(geometry_.depth(kTabPair), 0);
  pending_.adj.assign(geometry_.depth(kTabAdj), 0);
  pending_.rpf_map.assign(geometry_.depth(kTabRpfMap), 0);
  pending_.rpf_set.assign(geometry_.depth(kTabRpfSet), PortMask{});
  pending_.exact = std::make_shared<const ExactSet>();
  owned_.clear();
  rpf_owned_.clear();
  exact_owned_ = false;
  exact_orphans_.fill(0);
  next_insert_ = 1;
  outcomes_.clear();
  observed_.clear();
  insert_keys_.clear();
  snapshots_.clear();
  snapshots_[0] = std::make_shared<const TableState>(pending_);
  next_epoch_ = 1;
  round_robin_.fill(0);
  default_answers_.fill(0);
  punts_.fill(0);
  exact_hits_.fill(0);
  rpf_checked_.fill(0);
  rpf_failed_.fill(0);
  for (auto& counts : cpu_results_) counts.fill(0);
  for (auto& hits : acl_hits_) hits.clear();
  live_.reset();
}

void Model::check_open(uint64_t epoch) const {
  if (epoch != next_epoch_) {
    throw std::runtime_error("model: command for epoch " + std::to_string(epoch) + " while epoch " +
                             std::to_string(next_epoch_) + " is open");
  }
}

RouteSet& Model::own_routes(int vrf, bool v6, bool rpf) {
  auto key = std::make_pair(vrf, v6 ? 1 : 0);
  auto& slot = rpf ? pending_.rpf_routes[key] : pending_.routes[key];
  auto& owned = rpf ? rpf_owned_ : owned_;
  if (!slot) {
    slot = std::make_shared<RouteSet>(v6 ? 128 : 32);
    owned.insert(key);
  } else if (!owned.count(key)) {
    slot = std::make_shared<RouteSet>(*slot);
    owned.insert(key);
  }
  return const_cast<RouteSet&>(*slot);
}

void Model::add_route(uint64_t epoch, int vrf, bool v6, u128 addr, int len, uint32_t result) {
  check_open(epoch);
  own_routes(vrf, v6).add(addr, len, result);
}

void Model::delete_route(uint64_t epoch, int vrf, bool v6, u128 addr, int len) {
  check_open(epoch);
  if (!own_routes(vrf, v6).remove(addr, len)) {
    throw std::runtime_error("model: delete of a prefix that is not present");
  }
}

void Model::rpf_add_route(uint64_t epoch, int vrf, bool v6, u128 addr, int len,
                          uint32_t result) {
  check_open(epoch);
  own_routes(vrf, v6, true).add(addr, len, result);
}

void Model::rpf_delete_route(uint64_t epoch, int vrf, bool v6, u128 addr, int len) {
  check_open(epoch);
  if (!own_routes(vrf, v6, true).remove(addr, len)) {
    throw std::runtime_error("model: delete of an RPF prefix that is not present");
  }
}

void Model::set_word(uint64_t epoch, int table, int addr, const Word& word) {
  check_open(epoch);
  if (addr < 0 || addr >= geometry_.depth(table)) {
    throw std::runtime_error("model: word " + std::to_string(addr) + " outside table " +
                             std::to_string(table));
  }
  switch (table) {
    case kTabVrfBind: pending_.vrf_bind[addr] = word.get(0, 5); break;
    case kTabPortBind: pending_.port_bind[addr] = word.get(0, 5); break;
    case kTabProfile: pending_.profile[addr] = word; break;
    case kTabCarve: pending_.carve[addr] = word.get(0, 8); break;
    case kTabResultCfg: pending_.result_cfg = word.get(0, 29); break;
    case kTabFrr: pending_.frr = word.get(0, 2); break;
    case kTabPath: pending_.path[addr] = word.get(0, 15); break;
    case kTabGroup: pending_.group[addr] = word.get(0, 18); break;
    case kTabMember: pending_.member[addr] = MemberRow::of(word); break;
    case kTabPair: pending_.pair[addr] = word.get(0, 28); break;
    case kTabAdj: pending_.adj[addr] = word.get(0, 64); break;
    case kTabRpfMap: pending_.rpf_map[addr] = word.get(0, 14); break;
    case kTabRpfSet:
      for (int part = 0; part < kPorts / 64; part++) pending_.rpf_set[addr][part] = word.part[part];
      break;
    default:
      throw std::runtime_error("model: table " + std::to_string(table) + " is not set by word");
  }
}

void Model::seal(uint64_t epoch, bool applied) {
  check_open(epoch);
  if (applied) {
    snapshots_[epoch] = std::make_shared<const TableState>(pending_);
  } else {
    auto previous = snapshots_.rbegin()->second;
    snapshots_[epoch] = previous;
    pending_ = *previous;
  }
  owned_.clear();
  rpf_owned_.clear();
  exact_owned_ = false;
  next_epoch_++;
}

void Model::release_below(uint64_t epoch) {
  // The newest sealed state always stays, it is the base of the open one
  while (snapshots_.size() > 1 && snapshots_.begin()->first < epoch) {
    snapshots_.erase(snapshots_.begin());
  }
}

void Model::set_acl_rules(uint64_t epoch, int set, const AclRuleList& rules) {
  check_open(epoch);
  pending_.acl_sets.at(set) = std::make_shared<const AclRuleList>(rules);
}

uint64_t Model::acl_hits(int lane, int rule) const {
  auto found = acl_hits_[lane].find(rule);
  return found == acl_hits_[lane].end() ? 0 : found->second;
}

std::shared_ptr<const RouteSet> Model::routes(int vrf, bool v6) const {
  const auto& state = *snapshots_.rbegin()->second;
  auto found = state.routes.find(std::make_pair(vrf, v6 ? 1 : 0));
  if (found == state.routes.end()) return nullptr;
  return found->second;
}

std::shared_ptr<const RouteSet> Model::rpf_routes(int vrf, bool v6) const {
  const auto& state = *snapshots_.rbegin()->second;
  auto found = state.rpf_routes.find(std::make_pair(vrf, v6 ? 1 : 0));
  if (found == state.rpf_routes.end()) return nullptr;
  return found->second;
}

// Reverse-path check

RpfProfile RpfProfile::of(const Word& word0) {
  RpfProfile profile;
  profile.offset = static_cast<int>(word0.get(467, 6));
  profile.mode = static_cast<int>(word0.get(473, 2));
  profile.allow_default = word0.get(475, 1) != 0;
  profile.action = static_cast<int>(word0.get(476, 2));
  profile.queue = static_cast<int>(word0.get(478, 4));
  return profile;
}

void RpfProfile::put(Word& word0) const {
  word0.set(467, 6, offset);
  word0.set(473, 2, mode);
  word0.set(475, 1, allow_default);
  word0.set(476, 2, action);
  word0.set(478, 4, queue);
}

// Looks the source up and decides the verdict, leaving read errors to the hook
void Model::rpf_check(const TableState& state, const Word& word0, const Key& key, Reads& reads,
                      uint64_t epoch) const {
  RpfProfile profile = RpfProfile::of(word0);
  reads.rpf = profile.on();
  if (!reads.rpf) {
    reads.rpf_verdict = kVerdictNone;
    return;
  }
  bool v6 = word0.get(445, 1) != 0;
  int length = v6 ? 16 : 4;
  u128 addr = 0;
  for (int i = 0; i < length; i++) {
    int index = profile.offset + i;
    addr = (addr << 8) | (index < kHeaderBytes ? key.header[index] : 0);
  }
  reads.rpf_v6 = v6;
  reads.rpf_addr = addr;
  reads.rpf_strict = profile.mode == kRpfStrict;
  reads.rpf_allow_default = profile.allow_default;
  reads.rpf_action = profile.action;

  uint32_t result = 0;
  auto routes = state.rpf_routes.find(std::make_pair(key.vrf, v6 ? 1 : 0));
  if (routes != state.rpf_routes.end()) routes->second->lookup(addr, result);
  if (hooks_.rpf_miss && hooks_.rpf_miss(key, reads, state, epoch)) result = 0;
  reads.rpf_result = result;
  reads.rpf_verdict = kVerdictFailed;
  if (result_kind(result) != kKindPath) return;

  reads.rpf_map = static_cast<int>(result_value(result) & (state.rpf_map.size() - 1));
  uint32_t entry = state.rpf_map[reads.rpf_map];
  if (!rpf_map_valid(entry) || (rpf_map_default(entry) && !profile.allow_default)) return;
  if (!reads.rpf_strict) {
    reads.rpf_verdict = kVerdictPassed;
    return;
  }
  reads.rpf_set = static_cast<int>(rpf_map_set(entry) & (state.rpf_set.size() - 1));
  const PortMask& mask = state.rpf_set[reads.rpf_set];
  bool member = (mask[(key.port & 0xFF) / 64] >> (key.port & 63)) & 1;
  reads.rpf_verdict = member ? kVerdictPassed : kVerdictFailed;
}

// A failed check acts on every result but a drop. Error punts are left to lookup.
void Model::apply_verdict(const Word& word0, int verdict, Answer& answer) {
  answer.rpf_verdict = verdict;
  if (verdict != kVerdictFailed || answer.status == kStDrop) return;
  RpfProfile profile = RpfProfile::of(word0);
  if (profile.action == kRpfMark) return;
  answer.adj_index = 0;
  answer.adj_data = 0;
  answer.member = 0;
  answer.backup = 0;
  if (profile.action == kRpfPunt) {
    answer.status = kStCpu;
    answer.reason = kRsRpfPunt;
    answer.queue = profile.queue;
  } else {
    answer.status = kStDrop;
    answer.reason = kRsRpfDrop;
    answer.queue = 0;
  }
}

// Lookup

Answer Model::decide(const TableState& state, int source, uint32_t result, uint16_t ecmp_hash,
                     Reads& reads, const LiveView& live) const {
  Answer answer;
  answer.source = source;
  uint32_t value = result_value(result);
  switch (result_kind(result)) {
    case kKindPath: return fib_walk(state, value, ecmp_hash, source, reads, live);
    case kKindDrop:
      answer.status = kStDrop;
      answer.reason = source == kSrcExact ? kRsExactDrop : kRsRouteDrop;
      return answer;
    default:
      answer.status = kStCpu;
      answer.reason = kRsReceive;
      answer.queue = value & 0xF;
      return answer;
  }
}

Answer Model::lookup(int lane, const Key& key, uint64_t epoch, uint64_t accepted,
                     const Answer& seen) {
  auto found = snapshots_.find(epoch);
  if (found == snapshots_.end()) {
    throw std::runtime_error("model: no table state for epoch " + std::to_string(epoch));
  }
  const TableState& state = *found->second;

  // The earliest map the key may read, then one answer per later change of a
  // bit it reads inside its window. An exact-match entry whose insert may have
  // failed adds the same answers with the entry absent.
  struct View {
    Answer answer;
    Reads reads;
    bool round_robin = false;
    bool absent = false;
  };
  std::vector<View> views;
  LiveView live{&live_, accepted + kLiveReadFirst};
  auto add = [&views](View view) {
    for (const auto& other : views) {
      if (other.answer == view.answer) return;
    }
    views.push_back(std::move(view));
  };
  uint64_t open = 0;
  auto add_views = [&](bool present) {
    View first;
    first.absent = !present;
    uint64_t entry_open = 0;
    first.answer = answer_of(state, key, epoch, lane, first.reads, first.round_robin, live,
                             present, entry_open);
    if (present) open = entry_open;
    std::vector<int> bits = first.reads.live_bits;
    add(first);
    for (uint64_t cycle : live_.changes(accepted + kLiveReadFirst, accepted + kLiveReadLast, bits)) {
      View view;
      view.absent = !present;
      uint64_t unused = 0;
      view.answer = answer_of(state, key, epoch, lane, view.reads, view.round_robin,
                              {&live_, cycle}, present, unused);
      add(view);
    }
  };
  add_views(true);
  alternatives_ = static_cast<int>(views.size());
  alternative_.clear();
  if (open) {
    size_t present_views = views.size();
    add_views(false);
    if (views.size() > present_views) {
      alternative_ = " (or, if the insert failed, " + views[present_views].answer.text() + ")";
    }
  }
  detail_.clear();
  for (size_t i = 0; i + 1 < views[0].reads.live_bits.size(); i += 2) {
    int primary = views[0].reads.live_bits[i];
    int backup = views[0].reads.live_bits[i + 1];
    detail_ += " " + std::to_string(primary) + "/" + std::to_string(backup) + "=" +
               std::to_string(live.bit(primary)) + std::to_string(live.bit(backup));
  }
  size_t pick = 0;
  bool matched = false;
  for (size_t i = 0; i < views.size(); i++) {
    if (views[i].answer == seen) {
      pick = i;
      matched = true;
      break;
    }
  }
  const View& view = views[pick];
  bool undecided_insert = false;
  for (const auto& other : views) undecided_insert = undecided_insert || other.absent;
  if (undecided_insert && matched) {
    if (view.absent) {
      observed_[open].second++;
    } else {
      observed_[open].first++;
    }
  }
  bool round_robin = view.round_robin;
  last_reads_ = view.reads;
  failover_ = view.answer.status == kStForward && view.reads.failover;

  // A punt for another table still counts the ACL hit
  int punt_cause = hooks_.punt ? hooks_.punt(lane, key, view.reads, state, epoch) : kNoPunt;
  if (view.answer.acl_hit && !(punt_cause & kPuntAcl)) acl_hits_[lane][view.answer.acl_rule]++;

  int verdict = (punt_cause & kPuntRpf) ? kVerdictError : view.reads.rpf_verdict;
  if (punt_cause & kPuntBinding) verdict = kVerdictNone;
  if (verdict != kVerdictNone) rpf_checked_[lane]++;
  if (verdict == kVerdictFailed) rpf_failed_[lane]++;

  // An uncorrectable read overrides everything. Only an RPF read error leaves
  // the default unit's round-robin step, taken at the merge, in place.
  if (punt_cause != kNoPunt) {
    if (round_robin && !(punt_cause & (kPuntOther | kPuntAcl))) {
      round_robin_[lane] = (round_robin_[lane] + 1) & 0xF;
    }
    punts_[lane]++;
    failover_ = false;
    Answer punt;
    punt.status = kStPunt;
    punt.reason = kRsEccError;
    punt.rpf_verdict = verdict;
    return punt;
  }
  if (view.answer.source == kSrcDefault) default_answers_[lane]++;
  if (view.reads.exact_hit) exact_hits_[lane]++;
  if (round_robin) round_robin_[lane] = (round_robin_[lane] + 1) & 0xF;
  if (view.answer.status == kStCpu) {
    int counter = 4;
    switch (view.answer.reason) {
      case kRsReceive: counter = 0; break;
      case kRsAclCpu: counter = 1; break;
      case kRsBothDown: counter = 2; break;
      case kRsDefault: counter = 3; break;
      default: break;
    }
    cpu_results_[lane][counter]++;
  }
  return view.answer;
}

void Model::live_release_before(uint64_t accepted) {
  live_.fold_through(accepted + kLiveReadFirst);
}

int Model::profile_of(const TableState& state, const Key& key) {
  uint32_t vrf_binding = state.vrf_bind[key.vrf];
  uint32_t port_binding = state.port_bind[key.port];
  if (vrf_binding & 0x10) return vrf_binding & 0xF;
  if (port_binding & 0x10) return port_binding & 0xF;
  return key.profile & 0xF;
}

// The destination's answer, then the verdict of the reverse-path check
Answer Model::answer_of(const TableState& state, const Key& key, uint64_t epoch, int lane,
                        Reads& reads, bool& round_robin, const LiveView& live,
                        bool exact_present, uint64_t& exact_open) const {
  Answer answer = destination_of(state, key, epoch, lane, reads, round_robin, live, exact_present,
                                 exact_open);
  reads.decided_status = answer.status;
  reads.decided_reason = answer.reason;
  reads.decided_source = answer.source;
  const Word& word0 = state.profile[profile_of(state, key) * 4];
  rpf_check(state, word0, key, reads, epoch);
  apply_verdict(word0, reads.rpf_verdict, answer);
  return answer;
}

Answer Model::destination_of(const TableState& state, const Key& key, uint64_t epoch, int lane,
                             Reads& reads, bool& round_robin, const LiveView& live,
                             bool exact_present, uint64_t& exact_open) const {
  int profile = profile_of(state, key);
  const Word& word0 = state.profile[profile * 4];
  const Word& word1 = state.profile[profile * 4 + 1];

  // Hashes over masked headers
  uint8_t ecmp_bytes[kHeaderBytes];
  uint8_t cpu_bytes[kHeaderBytes];
  uint64_t ecmp_select = word1.get(296, 40);
  uint64_t cpu_select = word1.get(336, 40);
  for (int i = 0; i < kHeaderBytes; i++) {
    ecmp_bytes[i] = ((ecmp_select >> i) & 1) ? key.header[i] : 0;
    cpu_bytes[i] = ((cpu_select >> i) & 1) ? key.header[i] : 0;
  }
  uint16_t ecmp_hash = crc16(0xC867, ecmp_bytes, kHeaderBytes);
  uint16_t cpu_hash = crc16(0x0589, cpu_bytes, kHeaderBytes);

  // Longest-prefix match
  uint32_t lpm_result = 0;
  if (word0.get(444, 1)) {
    bool v6 = word0.get(445, 1);
    int offset = static_cast<int>(word0.get(446, 6));
    int length = v6 ? 16 : 4;
    u128 addr = 0;
    for (int i = 0; i < length; i++) {
      int index = offset + i;
      addr = (addr << 8) | (index < kHeaderBytes ? key.header[index] : 0);
    }
    reads.lpm = true;
    reads.v6 = v6;
    reads.addr = addr;
    auto routes = state.routes.find(std::make_pair(key.vrf, v6 ? 1 : 0));
    if (routes != state.routes.end()) {
      uint32_t result;
      if (routes->second->lookup(addr, result)) lpm_result = result;
    }
    if (hooks_.lpm_miss && hooks_.lpm_miss(key, reads, state, epoch)) lpm_result = 0;
  }

  // Exact match
  uint32_t exact_result = 0;
  bool exact_hit = false;
  if (word0.get(452, 1)) {
    exact_hit =
        exact_lookup(state, word0, word1, key, exact_present, reads, exact_result, exact_open);
  }

  // ACL, whose match is reported whichever source decides
  int acl_rule = acl_lookup(state, key, profile, epoch);
  if (word0.get(456, 1)) reads.acl_set = static_cast<int>(word0.get(457, 4));
  const AclRule* acl = nullptr;
  if (acl_rule >= 0) acl = &state.acl_sets[word0.get(457, 4)]->at(acl_rule);
  auto with_acl = [acl, acl_rule](Answer answer) {
    if (acl) {
      answer.acl_hit = 1;
      answer.acl_rule = acl_rule;
      answer.acl_action = acl->action;
    }
    return answer;
  };

  // Merge: the first listed source that decides
  for (int i = 0; i < 3; i++) {
    int source = static_cast<int>(word0.get(461 + 2 * i, 2));
    Answer answer;
    answer.source = source;
    if (source == kSrcLpm && result_kind(lpm_result) != kKindMiss) {
      return with_acl(decide(state, kSrcLpm, lpm_result, ecmp_hash, reads, live));
    }
    if (source == kSrcExact && exact_hit && result_kind(exact_result) != kKindMiss) {
      return with_acl(decide(state, kSrcExact, exact_result, ecmp_hash, reads, live));
    }
    if (source == kSrcAcl && acl && acl->action != kAclPermit) {
      switch (acl->action) {
        case kAclRedirect: return with_acl(fib_walk(state, acl->value, ecmp_hash, kSrcAcl, reads, live));
        case kAclDeny:
          answer.status = kStDrop;
          answer.reason = kRsAclDeny;
          return with_acl(answer);
        default:
          answer.status = kStCpu;
          answer.reason = kRsAclCpu;
          answer.queue = acl->value & 0xF;
          return with_acl(answer);
      }
    }
  }

  // Default unit
  uint32_t config = state.result_cfg;
  int mode = config & 3;
  int queue_base = (config >> 2) & 0xF;
  int queue_log2 = (config >> 6) & 7;
  uint32_t action = (config >> 11) & 0x3FFFF;
  int queue_mask = queue_log2 >= 4 ? 0xF : (1 << queue_log2) - 1;

  Answer answer;
  answer.source = kSrcDefault;
  answer.reason = kRsDefault;
  switch (mode) {
    case 0:
      answer.status = kStCpu;
      answer.queue = queue_base | (cpu_hash & 0xF & queue_mask);
      break;
    case 1:
      answer.status = kStCpu;
      answer.queue = queue_base | (round_robin_[lane] & queue_mask);
      round_robin = true;
      break;
    case 2:
      switch (result_kind(action)) {
        case kKindPath:
          return with_acl(fib_walk(state, result_value(action), ecmp_hash, kSrcDefault, reads, live));
        case kKindReceive:
          answer.status = kStCpu;
          answer.queue = result_value(action) & 0xF;
          break;
        default: answer.status = kStDrop; break;
      }
      break;
    default: answer.status = kStDrop; break;
  }
  return with_acl(answer);
}

// Lowest-numbered matching rule of the profile's set, or -1
int Model::acl_lookup(const TableState& state, const Key& key, int profile, uint64_t epoch) const {
  const Word& word0 = state.profile[profile * 4];
  if (!word0.get(456, 1)) return -1;
  int set = static_cast<int>(word0.get(457, 4));
  AclKey acl_key = acl_key_of(key.header, word0, state.profile[profile * 4 + 2]);
  int rule = state.acl_sets[set] ? acl_first_match(*state.acl_sets[set], acl_key) : -1;
  if (acl_hook_ && acl_hook_(set, acl_key, rule, state, epoch)) return -1;
  return rule;
}

}  // namespace ar
