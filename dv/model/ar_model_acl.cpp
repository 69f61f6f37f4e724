// ACL rules, keys and the sequential first match

#include "ar_model_acl.h"

#include <algorithm>

namespace ar {

bool AclRule::operator==(const AclRule& other) const {
  return a_value == other.a_value && a_len == other.a_len && b_value == other.b_value &&
         b_len == other.b_len && c_low == other.c_low && c_high == other.c_high &&
         d_low == other.d_low && d_high == other.d_high && e_value == other.e_value &&
         e_mask == other.e_mask && valid == other.valid && action == other.action &&
         value == other.value;
}

Word acl_rule_word(const AclRule& rule) {
  Word word;
  word.set128(0, rule.a_value);
  word.set(128, 8, rule.a_len);
  word.set128(136, rule.b_value);
  word.set(264, 8, rule.b_len);
  word.set(272, 16, rule.c_low);
  word.set(288, 16, rule.c_high);
  word.set(304, 16, rule.d_low);
  word.set(320, 16, rule.d_high);
  word.set(336, 8, rule.e_value);
  word.set(344, 8, rule.e_mask);
  word.set(352, 1, rule.valid);
  word.set(353, 2, rule.action);
  word.set(355, 16, rule.value);
  return word;
}

AclRule acl_rule_of(const Word& word) {
  AclRule rule;
  rule.a_value = word.get128(0);
  rule.a_len = static_cast<int>(word.get(128, 8));
  rule.b_value = word.get128(136);
  rule.b_len = static_cast<int>(word.get(264, 8));
  rule.c_low = static_cast<int>(word.get(272, 16));
  rule.c_high = static_cast<int>(word.get(288, 16));
  rule.d_low = static_cast<int>(word.get(304, 16));
  rule.d_high = static_cast<int>(word.get(320, 16));
  rule.e_value = static_cast<int>(word.get(336, 8));
  rule.e_mask = static_cast<int>(word.get(344, 8));
  rule.valid = word.get(352, 1) != 0;
  rule.action = static_cast<int>(word.get(353, 2));
  rule.value = static_cast<int>(word.get(355, 16));
  return rule;
}

// Lengths above 128 compare all 128 bits
u128 acl_prefix_mask(int len) {
  len = std::min(len, 128);
  if (len == 0) return 0;
  if (len == 128) return ~static_cast<u128>(0);
  return ~((static_cast<u128>(1) << (128 - len)) - 1);
}

static u128 bytes128(const AclKey& key, int first) {
  u128 value = 0;
  for (int i = 0; i < 16; i++) value = (value << 8) | key[first + i];
  return value;
}

u128 acl_field_a(const AclKey& key) {
  return bytes128(key, 0);
}

u128 acl_field_b(const AclKey& key) {
  return bytes128(key, 16);
}

int acl_field_c(const AclKey& key) {
  return (key[32] << 8) | key[33];
}

int acl_field_d(const AclKey& key) {
  return (key[34] << 8) | key[35];
}

int acl_field_e(const AclKey& key) {
  return key[36];
}

bool acl_rule_matches(const AclRule& rule, const AclKey& key) {
  if (!rule.valid) return false;
  u128 a_mask = acl_prefix_mask(rule.a_len);
  u128 b_mask = acl_prefix_mask(rule.b_len);
  if ((acl_field_a(key) & a_mask) != (rule.a_value & a_mask)) return false;
  if ((acl_field_b(key) & b_mask) != (rule.b_value & b_mask)) return false;
  int c = acl_field_c(key);
  int d = acl_field_d(key);
  if (c < rule.c_low || c > rule.c_high) return false;
  if (d < rule.d_low || d > rule.d_high) return false;
  return (acl_field_e(key) & rule.e_mask) == (rule.e_value & rule.e_mask);
}

int acl_first_match(const AclRuleList& rules, const AclKey& key) {
  for (const auto& [number, rule] : rules) {
    if (acl_rule_matches(rule, key)) return number;
  }
  return -1;
}

AclKey acl_key_of(const std::array<uint8_t, kHeaderBytes>& header, const Word& word0,
                  const Word& word2) {
  AclKey key;
  for (int j = 0; j < kAclKeyBytes; j++) {
    int select = static_cast<int>(word0.get(222 + 6 * j, 6));
    uint8_t byte = select < kHeaderBytes ? header[select] : 0;
    key[j] = byte & static_cast<uint8_t>(word2.get(288 - 8 * j, 8));
  }
  return key;
}

}  // namespace ar
