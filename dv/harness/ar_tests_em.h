// Steps shared by the exact-match top-level tests
#pragma once

#include <array>
#include <memory>
#include <string>
#include <vector>

#include "ar_bench.h"
#include "ar_em.h"

namespace ar {

// Profiles: 0/1, 2/3 and 4/5 are twins that build the same key bytes under
// another class or width, 6 and 7 have exact match disabled
struct ExactSetup {
  std::array<ExactProfile, kProfiles> profiles;
  std::array<std::array<int, 3>, kProfiles> precedence{};
  std::vector<int> vrfs = {1, 2, 3, 4};
};

uint32_t exact_result(Bench& bench);
void write_exact_tables(Bench& bench, ExactPlane& plane, ExactSetup& setup);
void open_exact(Bench& bench, ExactPlane& plane, std::shared_ptr<ExactSetup> setup);
void check_exact_counters(Bench& bench, std::shared_ptr<ExactPlane> plane);
void close_exact(Bench& bench, std::shared_ptr<ExactPlane> plane);
ExactItem new_item(Bench& bench, ExactPlane& plane, const ExactSetup& setup, int profile);
int exact_profile(Bench& bench, bool singles_only);
Bench::KeySource exact_source(Bench& bench, ExactPlane& plane, std::shared_ptr<ExactSetup> setup,
                              std::shared_ptr<std::vector<ExactItem>> focus);
void fill_exact(Bench& bench, ExactPlane& plane, std::shared_ptr<ExactSetup> setup, double fill,
                bool singles_only, int per_batch);
std::vector<ExactItem> present_of(ExactPlane& plane, bool wide);
std::vector<ExactItem> neighbours(ExactPlane& plane, const ExactKey& key, int depth);
void check_class_count(Bench& bench, std::shared_ptr<ExactPlane> plane,
                       std::shared_ptr<ExactSetup> setup, std::shared_ptr<ExactItem> of);
void locate_all(Bench& bench, std::shared_ptr<ExactPlane> plane,
                std::shared_ptr<std::vector<ExactItem>> items,
                std::shared_ptr<std::vector<ExactPlace>> places);

// Moves of double-width halves and inserts under key load
bool run_exact_walk_test(Bench& bench, const std::string& name);
// Damaged slots met by walks and repairs
bool run_exact_damage_test(Bench& bench, const std::string& name);
// Batches past 16 exact-match writes
bool run_exact_over_test(Bench& bench, const std::string& name);

}  // namespace ar
