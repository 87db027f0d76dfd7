#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint32_t kStatus = 0x020;
constexpr uint32_t kStatusError = 0x8u;

constexpr uint64_t kGrantBase = 0x1e000;
constexpr int kGrantLines = 6;
constexpr int kSharedUnique = 4;
constexpr int kSharedPrefetch = 4;
constexpr uint64_t kCleanCheck = 1000;
constexpr uint64_t kGrantsOn = 1500;
constexpr uint64_t kStatusDelay = 300;

struct GrantStateRun {
  std::vector<uint64_t> lines;
  bool clean_before = false;
  uint64_t last_grant_cycle = 0;
  bool status_read = false;
  bool error_seen = false;
  bool error_cleared = false;
};

// core 0 builds groups over lines that cores 1 to 3 keep taking away, so its lock phases send
// ReadUniquePrefetch and ordered ReadUnique requests again and again
TestConfig grant_s_ordered(const std::string& name, uint64_t seed) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 12000;
  config.max_cycles = 120000;
  auto run = std::make_shared<GrantStateRun>();
  for (int i = 0; i < kGrantLines; ++i) run->lines.push_back(kGrantBase + 3 * static_cast<uint64_t>(i));

  config.setup = [run](Harness& h) {
    h.checker.add_lines(Pool::Shared, run->lines);
    std::vector<uint64_t> lines = run->lines;
    auto step = std::make_shared<uint64_t>(0);
    h.cores[0].generator = [lines, step](int, Instr& out) {
      uint64_t round = *step / 8;
      uint64_t first = lines[round % lines.size()] << 6;
      uint64_t second = lines[(round + 1) % lines.size()] << 6;
      uint64_t third = lines[(round + 3) % lines.size()] << 6;
      uint64_t word = 8 * (round % 8);
      Instr pattern[8] = {store(first + word), store(second + word), store(first + 8),  store(third + word),
                          store(second + 16),  load(third + word),   store(third + 24), fence()};
      out = pattern[*step % 8];
      ++*step;
      return true;
    };
    h.cores[0].load_port_rate = 1.0;
    Harness* harness = &h;
    for (int core = 1; core < kCores; ++core) {
      h.cores[core].generator = [harness, lines](int core_id, Instr& out) {
        Random& rng = harness->cores[core_id].rng;
        uint64_t addr = (lines[rng.below(lines.size())] << 6) + 8 * rng.below(8);
        out = rng.chance(0.5) ? load(addr) : store(addr);
        out.issue_delay = rng.range(0, 20);
        out.sta_delay = rng.range(0, 20);
        out.std_delay = rng.range(0, 20);
        return true;
      };
    }
  };

  config.every_cycle = [run](Harness& h, uint64_t cycle) {
    Home& home = h.home;
    if (cycle == kCleanCheck) {
      h.firmware[0].read(kStatus, 0, kStatusError, [run](uint32_t data, bool error) {
        run->clean_before = !error && !(data & kStatusError);
      });
    }
    if (cycle == kGrantsOn) {
      home.config.shared_grant_core = 0;
      home.config.shared_grant_unique = kSharedUnique;
      home.config.shared_grant_prefetch = kSharedPrefetch;
    }
    if (cycle < kGrantsOn || run->status_read) return;
    bool all_sent = home.config.shared_grant_unique == 0 && home.config.shared_grant_prefetch == 0;
    if (!all_sent) return;
    if (!run->last_grant_cycle) run->last_grant_cycle = cycle;
    if (cycle < run->last_grant_cycle + kStatusDelay) return;

    // the sticky bit is set, clears on a write of 1, and stays clear on the other cores
    run->status_read = true;
    Firmware& fw = h.firmware[0];
    fw.read(kStatus, kStatusError, kStatusError, [run](uint32_t data, bool error) {
      run->error_seen = !error && (data & kStatusError);
    });
    fw.write(kStatus, kStatusError);
    fw.read(kStatus, 0, kStatusError, [run](uint32_t data, bool error) {
      run->error_cleared = !error && !(data & kStatusError);
    });
    for (int core = 1; core < kCores; ++core) h.firmware[core].read(kStatus, 0, kStatusError);
  };

  // The home node records core 0 as the owner of every line that it granted in S, as after a
  // grant in E. The block holds such a line in E (ordered) or S (prefetch), both within what the
  // directory allows, so the TSO checker expects exactly the results of legal grants and core 0
  // keeps running after the illegal grants.
  config.finish = [run](Harness& h) {
    const Home& home = h.home;
    h.figure = "ReadUnique granted S " + std::to_string(home.shared_grants_unique) + ", ReadUniquePrefetch granted S " +
               std::to_string(home.shared_grants_prefetch) + ", core 0 stores " +
               std::to_string(h.cores[0].counters.stores) + ", loads checked " + std::to_string(h.checker.checked_loads);
    if (home.shared_grants_unique < kSharedUnique || home.shared_grants_prefetch < kSharedPrefetch)
      h.fail("the home node did not send every grant in S: " + h.figure);
    if (!run->clean_before) h.fail("STATUS showed an L2 protocol error before the first grant in S: " + h.figure);
    if (!run->status_read) h.fail("STATUS was not read after the grants in S: " + h.figure);
    if (!run->error_seen) h.fail("STATUS did not show the L2 protocol error: " + h.figure);
    if (!run->error_cleared) h.fail("the L2 protocol error did not clear on a write of 1: " + h.figure);
  };
  return config;
}

}  // namespace

std::vector<TestCase> grant_state_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"grant_s_ordered", 73, [] { return grant_s_ordered("grant_s_ordered", 73); }});
  return tests;
}
