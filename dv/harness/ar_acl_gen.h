// Random ACL rules and keys aimed at them
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "ar_model_acl.h"

namespace ar {

// Address pools shared by the rules of a test, so prefixes nest and overlap
struct AclShape {
  std::vector<u128> a_pool;
  std::vector<u128> b_pool;
  int paths = 1;  // redirect values stay below this

  AclShape(std::mt19937_64& rng, int pool_size, int paths);
};

AclRule random_acl_rule(std::mt19937_64& rng, const AclShape& shape);

// A rule that overlaps `base`: some fields wider, some narrower, a new action
AclRule related_acl_rule(std::mt19937_64& rng, const AclShape& shape, const AclRule& base);

// Rules on the given numbers, some overlapping one drawn before so that the
// order matters, and now and then a catch-all as the last rule
AclRuleList random_acl_list(std::mt19937_64& rng, const AclShape& shape,
                            const std::vector<int>& numbers, double related);

// A key that the rule matches, often at an edge of one of its fields
AclKey acl_key_in(std::mt19937_64& rng, const AclRule& rule);

// A key that misses the rule in one field and matches it elsewhere, when the rule allows it
AclKey acl_key_near(std::mt19937_64& rng, const AclRule& rule);

}  // namespace ar
