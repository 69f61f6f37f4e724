// ACL rules, keys and the sequential first match
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>

#include "ar_spec.h"
#include "ar_word.h"

namespace ar {

constexpr int kAclKeyBytes = 37;
constexpr int kRuleSets = 16;
constexpr int kAclCandidates = 4;
constexpr int kRuleBits = 371;
constexpr uint16_t kPolyAcl = 0x2F15;

enum AclAction : int { kAclPermit = 0, kAclDeny = 1, kAclRedirect = 2, kAclToCpu = 3 };

using AclKey = std::array<uint8_t, kAclKeyBytes>;

// Field A is key bytes 0..15, B bytes 16..31, C bytes 32..33, D bytes 34..35, E byte 36
struct AclRule {
  u128 a_value = 0;
  int a_len = 0;
  u128 b_value = 0;
  int b_len = 0;
  int c_low = 0;
  int c_high = 0xFFFF;
  int d_low = 0;
  int d_high = 0xFFFF;
  int e_value = 0;
  int e_mask = 0;
  bool valid = true;
  int action = kAclPermit;
  int value = 0;

  bool operator==(const AclRule& other) const;
  bool operator!=(const AclRule& other) const { return !(*this == other); }
};

// Rule number to rule. The lowest number that matches wins.
using AclRuleList = std::map<int, AclRule>;

Word acl_rule_word(const AclRule& rule);
AclRule acl_rule_of(const Word& word);

u128 acl_prefix_mask(int len);
u128 acl_field_a(const AclKey& key);
u128 acl_field_b(const AclKey& key);
int acl_field_c(const AclKey& key);
int acl_field_d(const AclKey& key);
int acl_field_e(const AclKey& key);
bool acl_rule_matches(const AclRule& rule, const AclKey& key);

// First match over the list, or -1
int acl_first_match(const AclRuleList& rules, const AclKey& key);

// ACL key from the header: selected bytes under the profile's mask
AclKey acl_key_of(const std::array<uint8_t, kHeaderBytes>& header, const Word& word0,
                  const Word& word2);

}  // namespace ar
