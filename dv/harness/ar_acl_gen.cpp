// Random ACL rules and keys aimed at them

#include "ar_acl_gen.h"

#include <algorithm>
#include <iterator>

namespace ar {

namespace {

u128 random128(std::mt19937_64& rng) {
  return (static_cast<u128>(rng()) << 64) | rng();
}

int below(std::mt19937_64& rng, int count) {
  return count > 0 ? static_cast<int>(rng() % static_cast<uint64_t>(count)) : 0;
}

bool chance(std::mt19937_64& rng, int percent) {
  return below(rng, 100) < percent;
}

// Prefix field: length 0, a host, a length past 128 now and then, else a
// pool address with random bits below some point, and noise below the length
void random_prefix(std::mt19937_64& rng, const std::vector<u128>& pool, int wildcard, u128& value,
                   int& len) {
  int pick = below(rng, 100);
  if (pick < wildcard) {
    len = 0;
  } else if (pick < wildcard + 10) {
    len = 128;
  } else if (pick < wildcard + 12) {
    len = 129 + below(rng, 127);
  } else {
    len = 16 + below(rng, 105);
  }
  int kept = std::min(len, 128);
  int shared = kept == 0 ? 0 : below(rng, kept + 1);
  u128 base = pool[below(rng, static_cast<int>(pool.size()))];
  value = (base & acl_prefix_mask(shared)) | (random128(rng) & ~acl_prefix_mask(shared));
}

void random_range(std::mt19937_64& rng, int wildcard, int& low, int& high) {
  static const int kPorts[] = {53, 80, 443, 8080, 22, 179};
  int pick = below(rng, 100);
  if (pick < wildcard) {
    low = 0;
    high = 0xFFFF;
  } else if (pick < wildcard + (100 - wildcard) / 2) {
    low = chance(rng, 70) ? kPorts[below(rng, 6)] : below(rng, 0x10000);
    high = low;
  } else if (pick < 90) {
    low = below(rng, 0x10000);
    high = std::min(0xFFFF, low + below(rng, chance(rng, 50) ? 64 : 0x4000));
  } else if (pick < 98) {
    low = 1024;
    high = 0xFFFF;
  } else {
    low = 1 + below(rng, 0xFFFF);
    high = below(rng, low);
  }
}

int value_in(std::mt19937_64& rng, int low, int high) {
  if (low > high) return below(rng, 0x10000);
  switch (below(rng, 6)) {
    case 0: return low;
    case 1: return high;
    default: return low + below(rng, high - low + 1);
  }
}

u128 prefix_value_in(std::mt19937_64& rng, u128 value, int len) {
  u128 mask = acl_prefix_mask(len);
  switch (below(rng, 5)) {
    case 0: return value & mask;
    case 1: return value | ~mask;
    default: return (value & mask) | (random128(rng) & ~mask);
  }
}

void put128(AclKey& key, int first, u128 value) {
  for (int i = 0; i < 16; i++) key[first + i] = static_cast<uint8_t>(value >> (120 - 8 * i));
}

}  // namespace

AclShape::AclShape(std::mt19937_64& rng, int pool_size, int paths) : paths(paths) {
  for (int i = 0; i < pool_size; i++) {
    a_pool.push_back(random128(rng));
    b_pool.push_back(random128(rng));
  }
}

// Source and destination prefixes, a source port that is mostly any, a
// destination port or range, and a protocol that is mostly exact
AclRule random_acl_rule(std::mt19937_64& rng, const AclShape& shape) {
  static const int kProtocols[] = {6, 17, 1, 47};
  AclRule rule;
  random_prefix(rng, shape.a_pool, 5, rule.a_value, rule.a_len);
  random_prefix(rng, shape.b_pool, 10, rule.b_value, rule.b_len);
  random_range(rng, 60, rule.c_low, rule.c_high);
  random_range(rng, 15, rule.d_low, rule.d_high);
  int pick = below(rng, 100);
  rule.e_value = below(rng, 256);
  if (pick < 20) {
    rule.e_mask = 0;
  } else if (pick < 90) {
    rule.e_mask = 0xFF;
    if (chance(rng, 80)) rule.e_value = kProtocols[below(rng, 4)];
  } else if (pick < 98) {
    rule.e_mask = (0xFF00 >> (1 + below(rng, 7))) & 0xFF;
  } else {
    rule.e_mask = below(rng, 256);
  }
  rule.valid = !chance(rng, 3);
  rule.action = below(rng, 4);
  rule.value = rule.action == kAclRedirect ? below(rng, shape.paths) : below(rng, 0x10000);
  return rule;
}

AclRule related_acl_rule(std::mt19937_64& rng, const AclShape& shape, const AclRule& base) {
  AclRule rule = base;
  auto prefix = [&rng](u128& value, int& len) {
    int kept = std::min(len, 128);
    if (chance(rng, 50)) {
      len = below(rng, kept + 1);
    } else {
      len = kept + below(rng, 128 - kept + 1);
      value = (value & acl_prefix_mask(kept)) | (random128(rng) & ~acl_prefix_mask(kept));
    }
  };
  auto range = [&rng](int& low, int& high) {
    if (low > high) return;
    if (chance(rng, 50)) {
      low = below(rng, low + 1);
      high = high + below(rng, 0x10000 - high);
    } else {
      int first = low + below(rng, high - low + 1);
      high = first + below(rng, high - first + 1);
      low = first;
    }
  };
  if (chance(rng, 50)) prefix(rule.a_value, rule.a_len);
  if (chance(rng, 50)) prefix(rule.b_value, rule.b_len);
  if (chance(rng, 40)) range(rule.c_low, rule.c_high);
  if (chance(rng, 40)) range(rule.d_low, rule.d_high);
  if (chance(rng, 30)) {
    if (chance(rng, 50)) {
      rule.e_mask = 0;
    } else {
      rule.e_value = (rule.e_value & rule.e_mask) | (below(rng, 256) & ~rule.e_mask);
      rule.e_mask = 0xFF;
    }
  }
  rule.valid = !chance(rng, 3);
  rule.action = below(rng, 4);
  rule.value = rule.action == kAclRedirect ? below(rng, shape.paths) : below(rng, 0x10000);
  return rule;
}

AclRuleList random_acl_list(std::mt19937_64& rng, const AclShape& shape,
                            const std::vector<int>& numbers, double related) {
  // A valid rule that matches every key hides all rules after it, so only
  // the last rule may be one
  auto everything = [](const AclRule& rule) {
    return rule.valid && rule.a_len == 0 && rule.b_len == 0 && rule.c_low == 0 &&
           rule.c_high == 0xFFFF && rule.d_low == 0 && rule.d_high == 0xFFFF && rule.e_mask == 0;
  };
  AclRuleList rules;
  for (int number : numbers) {
    AclRule rule;
    do {
      if (rules.empty() || below(rng, 1000) >= static_cast<int>(1000 * related)) {
        rule = random_acl_rule(rng, shape);
      } else {
        auto it = rules.begin();
        std::advance(it, below(rng, static_cast<int>(rules.size())));
        rule = related_acl_rule(rng, shape, it->second);
      }
    } while (everything(rule));
    rules[number] = rule;
  }
  if (!rules.empty() && chance(rng, 40)) {
    AclRule& last = rules.rbegin()->second;
    last = AclRule();
    last.action = below(rng, 4);
    last.value = last.action == kAclRedirect ? below(rng, shape.paths) : below(rng, 0x10000);
  }
  return rules;
}

AclKey acl_key_in(std::mt19937_64& rng, const AclRule& rule) {
  AclKey key{};
  put128(key, 0, prefix_value_in(rng, rule.a_value, rule.a_len));
  put128(key, 16, prefix_value_in(rng, rule.b_value, rule.b_len));
  int c = value_in(rng, rule.c_low, rule.c_high);
  int d = value_in(rng, rule.d_low, rule.d_high);
  key[32] = static_cast<uint8_t>(c >> 8);
  key[33] = static_cast<uint8_t>(c);
  key[34] = static_cast<uint8_t>(d >> 8);
  key[35] = static_cast<uint8_t>(d);
  key[36] = static_cast<uint8_t>((rule.e_value & rule.e_mask) | (rng() & ~rule.e_mask));
  return key;
}

AclKey acl_key_near(std::mt19937_64& rng, const AclRule& rule) {
  AclKey key = acl_key_in(rng, rule);
  std::vector<int> fields;
  if (rule.a_len > 0) fields.push_back(0);
  if (rule.b_len > 0) fields.push_back(1);
  if (rule.c_low > 0 || rule.c_high < 0xFFFF) fields.push_back(2);
  if (rule.d_low > 0 || rule.d_high < 0xFFFF) fields.push_back(3);
  if (rule.e_mask != 0) fields.push_back(4);
  if (fields.empty()) return key;
  switch (fields[below(rng, static_cast<int>(fields.size()))]) {
    case 0:
    case 1: {
      int first = rule.a_len > 0 && (rule.b_len == 0 || chance(rng, 50)) ? 0 : 16;
      int len = std::min(first == 0 ? rule.a_len : rule.b_len, 128);
      int bit = chance(rng, 50) ? len - 1 : below(rng, len);
      key[first + bit / 8] ^= static_cast<uint8_t>(0x80 >> (bit % 8));
      break;
    }
    case 2:
    case 3: {
      int index = rule.c_low > 0 || rule.c_high < 0xFFFF ? 32 : 34;
      int low = index == 32 ? rule.c_low : rule.d_low;
      int high = index == 32 ? rule.c_high : rule.d_high;
      int value = low > 0 && (high == 0xFFFF || chance(rng, 50)) ? low - 1 : high + 1;
      key[index] = static_cast<uint8_t>(value >> 8);
      key[index + 1] = static_cast<uint8_t>(value);
      break;
    }
    default: {
      int bits = rule.e_mask;
      int bit = below(rng, 8);
      while (!((bits >> bit) & 1)) bit = (bit + 1) & 7;
      key[36] ^= static_cast<uint8_t>(1 << bit);
      break;
    }
  }
  return key;
}

}  // namespace ar
