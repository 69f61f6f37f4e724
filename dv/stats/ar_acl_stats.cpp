// ACL compiler figures over seeds of random rule sets at full table size

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "ar_acl_builder.h"
#include "ar_acl_gen.h"

using namespace ar;

namespace {

constexpr int kPaths = 64;
constexpr int kPool = 12;

struct Result {
  bool ok = false;
  int words = 0;
  int height = 0;
  int banks = 0;
  long candidates = 0;
  int rules = 0;
  double seconds = 0;
  std::string failure;
};

int banks_used(const AclBuilder& builder) {
  int banks = 0;
  for (int column = 1; column <= kColumns; column++) {
    for (int bank = 0; bank < kBanks; bank++) banks += builder.space(column).bank_words(bank) > 0;
  }
  return banks;
}

std::vector<int> numbers_from(std::mt19937_64& rng, int first, int count) {
  std::vector<int> numbers;
  for (int number = first; number < first + count; number++) numbers.push_back(number);
  std::shuffle(numbers.begin(), numbers.end(), rng);
  return numbers;
}

// Keys aimed at the rules, walked through the image: the leaf must hold the
// sequential first match
bool check(const Geometry& geometry, std::mt19937_64& rng, const AclRuleList& rules,
           const AclImage& image, std::string& failure) {
  std::vector<uint32_t> carve(kColumns, acl_carve_word(0xF));
  std::vector<const AclRule*> list;
  for (const auto& entry : rules) list.push_back(&entry.second);
  for (int i = 0; i < 20000; i++) {
    const AclRule& aimed = *list[rng() % list.size()];
    AclKey key = i % 3 ? acl_key_in(rng, aimed) : acl_key_near(rng, aimed);
    int expected = acl_first_match(rules, key);
    AclWalk walk = acl_walk(image, key, geometry, carve);
    int seen = -1;
    for (const auto& candidate : walk.candidates) {
      if (!candidate.valid) continue;
      if (!acl_rule_matches(rules.at(candidate.rule), key)) continue;
      if (seen < 0 || candidate.rule < seen) seen = candidate.rule;
    }
    if (seen != expected) {
      failure = "a key walks to rule " + std::to_string(seen) + ", the first match is " +
                std::to_string(expected);
      return false;
    }
  }
  return true;
}

// `sets` rule sets of `count` rules each, all in one builder
Result run(const Geometry& geometry, uint64_t seed, int sets, int count,
           const std::vector<int>& acl_banks) {
  std::mt19937_64 rng(seed);
  AclShape shape(rng, kPool, kPaths);
  AclBuilder builder(geometry, seed);
  for (int column = 1; column <= kColumns; column++) {
    builder.set_banks(column, acl_banks[column - 1]);
  }

  Result result;
  result.ok = true;
  auto start = std::chrono::steady_clock::now();
  for (int set = 0; set < sets && result.ok; set++) {
    AclRuleList rules = random_acl_list(rng, shape, numbers_from(rng, set * count, count), 0.0);
    AclProgram program;
    if (!builder.compile(rules, program)) {
      result.ok = false;
      result.failure = builder.failure();
      break;
    }
    if (!check(geometry, rng, rules, *program.image, result.failure)) {
      result.ok = false;
      break;
    }
    result.words += program.words;
    result.height = std::max(result.height, program.height);
    result.candidates += program.candidates;
    result.rules += static_cast<int>(rules.size());
  }
  result.seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  result.banks = banks_used(builder);
  return result;
}

}  // namespace

int main(int argc, char** argv) {
  int seeds = argc > 1 ? std::atoi(argv[1]) : 20;
  Geometry geometry;
  geometry.shift = 0;

  // Every bank, or the banks left beside 128K IPv4 prefixes as the
  // full-size tests carve them
  const std::vector<int> every(kColumns, 0xF);
  const std::vector<int> beside = {0xF, 0xF, 0xF, 0xE, 0xE, 0xE, 0xC, 0xC};
  struct Case {
    int sets;
    int count;
    const std::vector<int>* banks;
  };
  const Case cases[] = {{1, 2048, &every}, {1, 4096, &every}, {1, 8192, &every},
                        {16, 512, &every}, {1, 8192, &beside}, {16, 512, &beside}};
  std::printf("%-9s %-8s %9s %11s %11s %7s %11s %7s\n", "banks", "rules", "compiled",
              "words(avg)", "banks(max)", "height", "replication", "s(avg)");
  for (const Case& entry : cases) {
    int compiled = 0;
    long words = 0;
    int banks = 0;
    int height = 0;
    double replication = 0;
    double seconds = 0;
    std::string name = entry.sets > 1 ? std::to_string(entry.sets) + "x" + std::to_string(entry.count)
                                      : std::to_string(entry.count);
    const char* where = entry.banks == &every ? "all" : "beside";
    for (int seed = 1; seed <= seeds; seed++) {
      Result result = run(geometry, seed, entry.sets, entry.count, *entry.banks);
      seconds += result.seconds;
      if (!result.ok) {
        std::printf("  %s %s seed %d: %s\n", where, name.c_str(), seed, result.failure.c_str());
        continue;
      }
      compiled++;
      words += result.words;
      banks = std::max(banks, result.banks);
      height = std::max(height, result.height);
      replication += static_cast<double>(result.candidates) / result.rules;
    }
    std::printf("%-9s %-8s %6d/%-2d %11ld %11d %7d %11.2f %7.2f\n", where, name.c_str(), compiled,
                seeds, compiled ? words / compiled : 0, banks, height,
                compiled ? replication / compiled : 0.0, seconds / seeds);
    std::fflush(stdout);
  }
  return 0;
}
