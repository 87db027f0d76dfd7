#include <algorithm>
#include <stdexcept>

#include "hsb_tb.h"

TestCase reseeded(const TestCase& base, uint64_t seed, const std::string& name) {
  std::function<TestConfig()> make = base.make;
  return {name.empty() ? base.name : name, seed,
          [make, name, seed] {
            TestConfig config = make();
            if (!name.empty()) config.name = name;
            config.seed = seed;
            return config;
          },
          base.large_only};
}

// failing seeds of the random tests, each kept as its base test on that seed
std::vector<TestCase> seed_tests(const std::vector<TestCase>& every) {
  const std::vector<std::pair<std::string, uint64_t>> runs = {
      {"stress_reset_2", 1016},
      {"stress_reset_1", 1028},
      {"stress_reset_2", 1010},
      {"stress_reconfig_1", 1011},
      {"stress_reset_3", 1026},
      {"reconfig_time_1", 1001},
      {"reset_in_change", 1003},
  };
  std::vector<TestCase> tests;
  for (const auto& run : runs) {
    auto base = std::find_if(every.begin(), every.end(), [&run](const TestCase& test) { return test.name == run.first; });
    if (base == every.end()) throw std::runtime_error("seed case names no test: " + run.first);
    tests.push_back(reseeded(*base, run.second, run.first + "_seed_" + std::to_string(run.second)));
  }
  return tests;
}
