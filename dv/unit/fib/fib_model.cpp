// Reference for the merge, default unit and FIB walk, from the interface specification
#include <cstdint>

#include "fib_env.h"

namespace fib {
namespace {

// Codes of the specification
enum Status : uint32_t { kStatusForward = 0, kStatusDrop = 1, kStatusCpu = 2, kStatusError = 3 };

enum Reason : uint32_t {
  kReasonNone = 0,
  kReasonDefault = 1,
  kReasonRouteDrop = 2,
  kReasonReceive = 3,
  kReasonAclDeny = 4,
  kReasonAclCpu = 5,
  kReasonBadPath = 6,
  kReasonBadGroup = 7,
  kReasonBadMember = 8,
  kReasonBothDown = 9,
  kReasonEcc = 10,
  kReasonExactDrop = 11,
  kReasonRpfDrop = 12,
  kReasonRpfPunt = 13
};

enum Source : uint32_t { kSourceNone = 0, kSourceLpm = 1, kSourceExact = 2, kSourceAcl = 3 };
enum Kind : uint32_t { kKindMiss = 0, kKindPath = 1, kKindDrop = 2, kKindReceive = 3 };
enum AclAction : uint32_t { kPermit = 0, kDeny = 1, kRedirect = 2, kToCpu = 3 };
enum Mode : uint32_t { kModeHash = 0, kModeRound = 1, kModeAction = 2 };
enum Policy : uint32_t { kDrop = 0, kPunt = 1, kKeep = 2 };
enum RpfVerdict : uint32_t { kVerdictNone = 0, kVerdictPass = 1, kVerdictFail = 2, kVerdictError = 3 };
enum RpfAction : uint32_t { kRpfDrop = 0, kRpfPunt = 1, kRpfMark = 2 };

// Error origin of an uncorrectable reverse-path read, after the FIB tables
constexpr unsigned kOriginRpf = 2 + (kFaultAdjacency - kFaultPath) + 1;

uint32_t round_robin_count = 0;
uint32_t partner_results = 0;
uint32_t keep_results = 0;

uint32_t bits(uint64_t word, int high, int low) {
  return static_cast<uint32_t>((word >> low) & ((uint64_t{1} << (high - low + 1)) - 1));
}

// Bit i set when log2 > i
uint32_t below_mask(uint32_t log2, int width) {
  uint32_t mask = 0;
  for (int i = 0; i < width; i++) {
    if (log2 > static_cast<uint32_t>(i)) mask |= 1u << i;
  }
  return mask;
}

// What the merge or the default unit asks for
struct Verdict {
  bool walk = false;
  uint32_t path = 0;
  uint32_t status = kStatusDrop;
  uint32_t reason = kReasonNone;
  uint32_t queue = 0;
  uint32_t source = kSourceNone;
};

Verdict leaf_verdict(uint32_t kind, uint32_t value, uint32_t source, uint32_t drop_reason) {
  Verdict verdict;
  verdict.source = source;
  if (kind == kKindPath) {
    verdict.walk = true;
    verdict.path = value;
  } else if (kind == kKindDrop) {
    verdict.status = kStatusDrop;
    verdict.reason = drop_reason;
  } else {
    verdict.status = kStatusCpu;
    verdict.reason = kReasonReceive;
    verdict.queue = value & 0xF;
  }
  return verdict;
}

}  // namespace

// Score of the fast-reroute choice: CRC-16 0x1021 of {hash, pair}, then the mix
uint32_t rotate_left(uint32_t value, int amount) { return ((value << amount) | (value >> (8 - amount))) & 0xFF; }

uint32_t frr_score(uint32_t hash, uint32_t pair) {
  const uint32_t message = ((hash & 0xFFFF) << 14) | (pair & 0x3FFF);
  uint32_t code = 0;
  for (int index = 29; index >= 0; index--) {
    const uint32_t feedback = ((code >> 15) ^ (message >> index)) & 1;
    code = ((code << 1) & 0xFFFF) ^ (feedback ? 0x1021 : 0);
  }
  const uint32_t high = code >> 8;
  const uint32_t low = code & 0xFF;
  const uint32_t sum = (high + low) & 0xFF;
  const uint32_t spread = sum ^ rotate_left(sum, 3) ^ rotate_left(low, 5);
  return (spread + rotate_left(high, 1)) & 0xFF;
}

Walk walk(uint32_t path, uint32_t hash) {
  Walk result;

  // Path-list entry
  if (table_fault(kPath, path)) return {kFaultPath};
  const uint64_t path_entry = table_word(kPath, path, 0);
  if (!bits(path_entry, 14, 14)) return {kBadPath};
  const uint32_t group = bits(path_entry, 13, 0);

  // ECMP group
  if (table_fault(kGroup, group)) return {kFaultGroup};
  const uint64_t group_entry = table_word(kGroup, group, 0);
  if (!bits(group_entry, 17, 17)) return {kBadGroup};
  const uint32_t base_row = bits(group_entry, 16, 3);
  const uint32_t rows_log2 = bits(group_entry, 2, 0);

  // Hashed and partner rows
  const uint32_t mask = below_mask(rows_log2, 7);
  const uint32_t offset = hash & 0x7F & mask;
  uint32_t distance = (hash >> 9) & 0x7F & mask;
  if (distance == 0 && mask != 0) distance = (mask + 1) >> 1;
  const uint32_t offsets[2] = {offset, offset ^ distance};
  const bool two_rows = mask != 0;
  if (table_fault(kMember, base_row | offsets[0])) return {kFaultMember};
  if (two_rows && table_fault(kMemberCopy1, base_row | offsets[1])) return {kFaultMember};

  // Candidates in order
  struct Candidate {
    Slot slot;
    uint32_t member;
    bool primary_up;
    bool alive;
  };
  Candidate candidates[8];
  int count = 0;
  for (int row = 0; row < (two_rows ? 2 : 1); row++) {
    for (uint32_t k = 0; k < 4; k++) {
      const uint32_t slot_index = (bits(hash, 8, 7) + k) % 4;
      Candidate& candidate = candidates[count++];
      candidate.slot = member_slot(base_row | offsets[row], static_cast<int>(slot_index));
      candidate.member = (offsets[row] << 2) | slot_index;
      candidate.primary_up = live(candidate.slot.primary_bit);
      candidate.alive = candidate.slot.valid &&
                        (candidate.primary_up || (candidate.slot.backup_valid && live(candidate.slot.backup_bit)));
    }
  }

  int hashed = -1;
  for (int k = 0; k < count && hashed < 0; k++) {
    if (candidates[k].slot.valid) hashed = k;
  }
  if (hashed < 0) return {kBadMember};

  int chosen = -1;
  if (candidates[hashed].alive) {
    chosen = hashed;
  } else {
    for (int k = 0; k < count; k++) {
      if (!candidates[k].alive) continue;
      if (chosen < 0 || frr_score(hash, candidates[k].slot.pair) > frr_score(hash, candidates[chosen].slot.pair)) {
        chosen = k;
      }
    }
  }

  bool use_backup = false;
  if (chosen < 0) {
    result.all_down = true;
    if (both_down_policy() != kKeep) {
      result.outcome = kBothDown;
      return result;
    }
    chosen = hashed;
  } else {
    use_backup = !candidates[chosen].primary_up;
  }

  // Protected pair, the side in use
  const uint32_t pair = candidates[chosen].slot.pair;
  if (table_fault(kPair, pair)) return {kFaultPair};
  const uint64_t pair_word = table_word(kPair, pair, 0);
  const uint32_t adjacency = use_backup ? bits(pair_word, 13, 0) : bits(pair_word, 27, 14);

  // Adjacency
  if (table_fault(kAdjacency, adjacency)) return {kFaultAdjacency};
  result.adjacency_index = adjacency;
  result.adjacency_word = table_word(kAdjacency, adjacency, 0);
  result.member = candidates[chosen].member;
  result.backup = use_backup;
  result.failover = use_backup || chosen != hashed;
  result.partner = chosen >= 4;
  return result;
}

}  // namespace fib

using namespace fib;

extern "C" void fib_model_reset() { round_robin_count = 0; }

namespace {

// Result of the merge, the default unit and the FIB walk, before the reverse-path verdict
void expect_route(unsigned key_dbe, unsigned precedence, unsigned ecmp_hash, unsigned cpu_hash,
                           unsigned lpm_kind, unsigned lpm_value, unsigned lpm_dbe, unsigned exact_hit,
                           unsigned exact_kind, unsigned exact_value, unsigned exact_dbe, unsigned acl_hit,
                           unsigned acl_rule, unsigned acl_action, unsigned acl_value, unsigned acl_dbe,
                           unsigned result_cfg, unsigned* status, unsigned* reason, unsigned* source,
                           unsigned* queue, unsigned* path, unsigned* adjacency_index,
                           unsigned long long* adjacency_word, unsigned* out_acl_hit, unsigned* out_acl_rule,
                           unsigned* out_acl_action, unsigned* member, unsigned* backup, unsigned* failover,
                           unsigned* error_origin) {
  *status = *reason = *source = *queue = *path = *adjacency_index = 0;
  *adjacency_word = 0;
  *out_acl_hit = *out_acl_rule = *out_acl_action = *member = *backup = *failover = 0;
  *error_origin = 0;

  const bool lpm_decides = lpm_kind != kKindMiss;
  const bool exact_decides = exact_hit && exact_kind != kKindMiss;
  const bool acl_decides = acl_hit && acl_action != kPermit;

  // Any uncorrectable error so far punts the key
  if (key_dbe || lpm_dbe || exact_dbe || acl_dbe) {
    *status = kStatusError;
    *reason = kReasonEcc;
    *error_origin = 1;
    return;
  }

  // First deciding source in precedence order
  Verdict verdict;
  bool decided = false;
  for (int entry = 0; entry < 3 && !decided; entry++) {
    const uint32_t listed = (precedence >> (2 * entry)) & 3;
    if (listed == kSourceLpm && lpm_decides) {
      verdict = leaf_verdict(lpm_kind, lpm_value, kSourceLpm, kReasonRouteDrop);
      decided = true;
    } else if (listed == kSourceExact && exact_decides) {
      verdict = leaf_verdict(exact_kind, exact_value, kSourceExact, kReasonExactDrop);
      decided = true;
    } else if (listed == kSourceAcl && acl_decides) {
      verdict.source = kSourceAcl;
      if (acl_action == kDeny) {
        verdict.status = kStatusDrop;
        verdict.reason = kReasonAclDeny;
      } else if (acl_action == kRedirect) {
        verdict.walk = true;
        verdict.path = acl_value;
      } else {
        verdict.status = kStatusCpu;
        verdict.reason = kReasonAclCpu;
        verdict.queue = acl_value & 0xF;
      }
      decided = true;
    }
  }

  // Default unit
  if (!decided) {
    const uint32_t mode = bits(result_cfg, 1, 0);
    const uint32_t queue_base = bits(result_cfg, 5, 2);
    const uint32_t mask = below_mask(bits(result_cfg, 8, 6), 4);
    const uint32_t action_kind = bits(result_cfg, 28, 27);
    const uint32_t action_value = bits(result_cfg, 26, 11);
    verdict.source = kSourceNone;
    verdict.reason = kReasonDefault;
    if (mode == kModeHash) {
      verdict.status = kStatusCpu;
      verdict.queue = queue_base | (cpu_hash & 0xF & mask);
    } else if (mode == kModeRound) {
      verdict.status = kStatusCpu;
      verdict.queue = queue_base | (round_robin_count & mask);
      round_robin_count = (round_robin_count + 1) & 0xF;
    } else if (mode == kModeAction && action_kind == kKindPath) {
      verdict.walk = true;
      verdict.path = action_value;
    } else if (mode == kModeAction && action_kind == kKindReceive) {
      verdict.status = kStatusCpu;
      verdict.queue = action_value & 0xF;
    } else {
      verdict.status = kStatusDrop;
    }
  }

  *source = verdict.source;
  if (acl_hit) {
    *out_acl_hit = 1;
    *out_acl_rule = acl_rule;
    *out_acl_action = acl_action;
  }

  if (!verdict.walk) {
    *status = verdict.status;
    *reason = verdict.reason;
    *queue = verdict.queue;
    return;
  }

  // FIB walk
  const Walk result = walk(verdict.path, ecmp_hash);
  switch (result.outcome) {
    case kForward:
      *status = kStatusForward;
      *reason = kReasonNone;
      *path = verdict.path;
      *adjacency_index = result.adjacency_index;
      *adjacency_word = result.adjacency_word;
      *member = result.member;
      *backup = result.backup;
      *failover = result.failover;
      if (result.partner) partner_results++;
      if (result.all_down) keep_results++;
      return;
    case kBothDown:
      *status = both_down_policy() == kPunt ? kStatusCpu : kStatusDrop;
      *reason = kReasonBothDown;
      *path = verdict.path;
      return;
    case kBadPath:
    case kBadGroup:
    case kBadMember:
      *status = kStatusDrop;
      *reason = result.outcome == kBadPath    ? kReasonBadPath
                : result.outcome == kBadGroup ? kReasonBadGroup
                                              : kReasonBadMember;
      *path = verdict.path;
      return;
    default:
      *status = kStatusError;
      *reason = kReasonEcc;
      *source = 0;
      *out_acl_hit = *out_acl_rule = *out_acl_action = 0;
      *error_origin = 2 + (result.outcome - kFaultPath);
      return;
  }
}

}  // namespace

// One key in lane order, in the cycle it reads the liveness map. The error origin is 0 for none,
// 1 for a decision-side error, 2 + table for a FIB read and 7 for a reverse-path read. The
// verdict comes last: an error punt stays, a verdict of error punts, a drop stays, and a failed
// check then drops or punts unless its action only marks.
extern "C" void fib_expect(unsigned key_dbe, unsigned precedence, unsigned ecmp_hash, unsigned cpu_hash,
                           unsigned lpm_kind, unsigned lpm_value, unsigned lpm_dbe, unsigned exact_hit,
                           unsigned exact_kind, unsigned exact_value, unsigned exact_dbe, unsigned acl_hit,
                           unsigned acl_rule, unsigned acl_action, unsigned acl_value, unsigned acl_dbe,
                           unsigned result_cfg, unsigned rpf_verdict, unsigned rpf_action, unsigned rpf_queue,
                           unsigned* status, unsigned* reason, unsigned* source, unsigned* queue, unsigned* path,
                           unsigned* adjacency_index, unsigned long long* adjacency_word, unsigned* out_acl_hit,
                           unsigned* out_acl_rule, unsigned* out_acl_action, unsigned* member, unsigned* backup,
                           unsigned* failover, unsigned* error_origin, unsigned* out_rpf_verdict) {
  expect_route(key_dbe, precedence, ecmp_hash, cpu_hash, lpm_kind, lpm_value, lpm_dbe, exact_hit, exact_kind,
               exact_value, exact_dbe, acl_hit, acl_rule, acl_action, acl_value, acl_dbe, result_cfg, status, reason,
               source, queue, path, adjacency_index, adjacency_word, out_acl_hit, out_acl_rule, out_acl_action, member,
               backup, failover, error_origin);
  *out_rpf_verdict = rpf_verdict & 3;
  if (*status == kStatusError) return;

  if (rpf_verdict == kVerdictError) {
    *status = kStatusError;
    *reason = kReasonEcc;
    *source = *queue = *path = *adjacency_index = 0;
    *adjacency_word = 0;
    *out_acl_hit = *out_acl_rule = *out_acl_action = *member = *backup = *failover = 0;
    *error_origin = kOriginRpf;
    return;
  }
  if (*status == kStatusDrop) return;
  if (rpf_verdict != kVerdictFail || rpf_action == kRpfMark) return;

  *adjacency_index = 0;
  *adjacency_word = 0;
  *member = *backup = *failover = 0;
  if (rpf_action == kRpfPunt) {
    *status = kStatusCpu;
    *reason = kReasonRpfPunt;
    *queue = rpf_queue & 0xF;
  } else {
    *status = kStatusDrop;
    *reason = kReasonRpfDrop;
    *queue = 0;
  }
}

// Forward results that used the partner row, for the coverage report
extern "C" unsigned fib_partner_count() { return partner_results; }

// Forward results of the keep policy with every candidate dead
extern "C" unsigned fib_keep_count() { return keep_results; }
