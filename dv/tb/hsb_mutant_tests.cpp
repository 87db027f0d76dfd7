#include <memory>
#include <set>

#include "hsb_tb.h"

namespace {

constexpr uint32_t kCntCommit = 0x040;
constexpr uint64_t kPinBase = 0x70000;

TestConfig one_core_config(const std::string& name, uint64_t seed) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 8000;
  config.max_cycles = 60000;
  config.active_cores = 0x1;
  return config;
}

}  // namespace

std::vector<TestCase> mutant_tests() {
  std::vector<TestCase> tests;

  // CNT_COMMIT against the stores the core committed, with one and with two commits in a cycle
  tests.push_back({"commit_counter", 71, [] {
                     TestConfig config = one_core_config("commit_counter", 71);
                     config.setup = [](Harness& h) {
                       std::vector<uint64_t> lines;
                       for (uint64_t i = 0; i < 8; ++i) lines.push_back(kPinBase + i);
                       h.checker.add_lines(Pool::Private, lines);
                       for (uint64_t line : lines) h.checker.private_owner[line] = 0;
                       auto count = std::make_shared<uint64_t>(0);
                       Harness* harness = &h;
                       // a fence after every third store leaves a store to commit alone
                       h.cores[0].generator = [count, harness](int, Instr& out) {
                         if (*count >= 2000 || harness->cycle >= 4000) return false;
                         uint64_t n = (*count)++;
                         if (n % 4 == 3) {
                           out = fence();
                           return true;
                         }
                         out = store(((kPinBase + n % 8) << 6) + 8 * ((n / 8) % 8), 3, n * 0x9e3779b97f4a7c15ull);
                         return true;
                       };
                     };
                     config.every_cycle = [](Harness& h, uint64_t cycle) {
                       if (cycle != 6000) return;
                       h.firmware[0].read_any(kCntCommit, [&h](uint32_t value, bool) {
                         h.cover["commit counter read"]++;
                         uint64_t stores = h.cores[0].counters.stores;
                         if (value != static_cast<uint32_t>(stores))
                           h.fail("CNT_COMMIT reads " + std::to_string(value) + " after " + std::to_string(stores) +
                                  " committed stores");
                       });
                     };
                     config.finish = [](Harness& h) {
                       if (!h.cover["commit counter read"]) h.fail("cover point not reached: commit counter read");
                       if (h.cores[0].counters.stores < 1000) h.fail("fewer than 1000 stores committed");
                     };
                     return config;
                   }});

  // a set filled by loads after a group wrote every way of it; the loaded lines must stay in
  // the L1, because no way is locked or waits for an upgrade once the group has unlocked
  tests.push_back({"refill_after_group", 72, [] {
                     TestConfig config = one_core_config("refill_after_group", 72);
                     auto snapshot = std::make_shared<uint64_t>(0);
                     config.setup = [snapshot](Harness& h) {
                       std::vector<uint64_t> stored;
                       std::vector<uint64_t> loaded;
                       for (uint64_t i = 0; i < 8; ++i) {
                         stored.push_back(kPinBase + 0x100 + static_cast<uint64_t>(kL1Sets) * i);
                         loaded.push_back(kPinBase + 0x100 + static_cast<uint64_t>(kL1Sets) * (8 + i));
                       }
                       h.checker.add_lines(Pool::Private, stored);
                       h.checker.add_lines(Pool::Private, loaded);
                       for (uint64_t line : stored) h.checker.private_owner[line] = 0;
                       for (uint64_t line : loaded) h.checker.private_owner[line] = 0;
                       std::vector<Instr> program;
                       for (int round = 0; round < 3; ++round) {
                         for (uint64_t line : stored) program.push_back(store((line << 6) + 8 * round, 3, line + round));
                         program.push_back(fence());
                       }
                       for (int round = 0; round < 20; ++round) {
                         for (uint64_t line : loaded) program.push_back(load((line << 6) + 8 * (round % 8)));
                         if (round == 0) program.push_back(fence());
                       }
                       auto next = std::make_shared<size_t>(0);
                       h.cores[0].generator = [program, next](int, Instr& out) {
                         if (*next >= program.size()) return false;
                         out = program[(*next)++];
                         return true;
                       };
                       *snapshot = 0;
                     };
                     config.every_cycle = [snapshot](Harness& h, uint64_t) {
                       if (*snapshot == 0 && h.cores[0].counters.loads >= 16) *snapshot = h.home.completed_txns + 1;
                     };
                     config.finish = [snapshot](Harness& h) {
                       if (*snapshot == 0) {
                         h.fail("the second round of loads did not complete");
                         return;
                       }
                       uint64_t later = h.home.completed_txns + 1 - *snapshot;
                       h.figure = std::to_string(later) + " L2 transactions after the second round of loads began";
                       // write-backs of the evicted group lines may finish late, but the 144 loads
                       // that follow must hit, so a count near one per load is a failure
                       if (later > 40) h.fail("loads of resident lines went to the L2: " + h.figure);
                     };
                     return config;
                   }});

  // after a group, snoops invalidate four of eight shared lines of one set; the freed ways must
  // take those lines back, so later rounds over the eight lines hit
  tests.push_back({"snoop_after_group", 73, [] {
                     TestConfig config;
                     config.name = "snoop_after_group";
                     config.seed = 73;
                     config.stimulus_cycles = 12000;
                     config.max_cycles = 80000;
                     config.active_cores = 0x3;
                     struct Progress {
                       size_t next = 0;
                       size_t stored = 0;
                       std::set<uint64_t> snooped;
                       uint64_t shared_installs = 0;
                       uint64_t measured_requests = 0;
                       bool measuring = false;
                     };
                     auto progress = std::make_shared<Progress>();
                     config.setup = [progress](Harness& h) {
                       h.home.config.grant_shared_rate = 1.0;
                       std::vector<uint64_t> owned = {kPinBase + 0x203, kPinBase + 0x205};
                       std::vector<uint64_t> set_lines;
                       for (uint64_t i = 0; i < 8; ++i)
                         set_lines.push_back(kPinBase + 0x411 + static_cast<uint64_t>(kL1Sets) * i);
                       std::vector<uint64_t> taken(set_lines.begin(), set_lines.begin() + 4);
                       h.checker.add_lines(Pool::Private, owned);
                       for (uint64_t line : owned) h.checker.private_owner[line] = 0;
                       h.checker.add_lines(Pool::Shared, set_lines);

                       // own both lines, then group them twice so that every lock finds its line owned
                       std::vector<Instr> first;
                       for (uint64_t line : owned) first.push_back(store(line << 6, 3, line));
                       first.push_back(fence());
                       for (uint64_t round = 1; round < 3; ++round) {
                         first.push_back(store(owned[0] << 6, 3, round));
                         first.push_back(store(owned[1] << 6, 3, round));
                         first.push_back(store((owned[0] << 6) + 8, 3, round));
                         first.push_back(fence());
                       }
                       for (uint64_t line : set_lines) first.push_back(load(line << 6));
                       first.push_back(fence());

                       std::vector<Instr> rounds;
                       for (int round = 0; round < 20; ++round)
                         for (uint64_t line : set_lines) rounds.push_back(load((line << 6) + 8 * (round % 8)));

                       Harness* harness = &h;
                       h.cores[0].generator = [progress, first, rounds, harness](int, Instr& out) {
                         if (progress->next < first.size()) {
                           out = first[progress->next++];
                           return true;
                         }
                         if (progress->snooped.size() < 4 || harness->cycle < 6000) return false;
                         size_t index = progress->next - first.size();
                         if (index >= rounds.size()) return false;
                         progress->measuring = true;
                         out = rounds[index];
                         progress->next++;
                         return true;
                       };

                       // core 1 stores to four of the lines once core 0 holds all eight shared
                       h.cores[1].generator = [progress, taken, harness](int, Instr& out) {
                         if (progress->stored >= taken.size() || harness->cycle < 4000 || progress->shared_installs < 8)
                           return false;
                         out = store((taken[progress->stored] << 6) + 16, 3, 0x5a5a + progress->stored);
                         progress->stored++;
                         return true;
                       };

                       std::set<uint64_t> watched(set_lines.begin(), set_lines.end());
                       h.home.on_install = [progress, watched](int core, uint64_t line, int, int state) {
                         if (core == 0 && state == 0 && watched.count(line)) progress->shared_installs++;
                       };
                       std::set<uint64_t> snoop_targets(taken.begin(), taken.end());
                       h.home.on_snoop_response = [progress, snoop_targets](int core, const SnoopRec& snoop, int, int,
                                                                             uint64_t) {
                         if (core == 0 && snoop_targets.count(snoop.line)) progress->snooped.insert(snoop.line);
                       };
                       h.home.on_request = [progress](int core, int, uint64_t, uint64_t) {
                         if (core == 0 && progress->measuring) progress->measured_requests++;
                       };
                     };
                     config.finish = [progress](Harness& h) {
                       if (progress->shared_installs < 8) h.fail("core 0 did not install the eight lines shared");
                       if (progress->snooped.size() < 4) h.fail("core 0 was not snooped for the four stored lines");
                       if (!progress->measuring) h.fail("the load rounds did not start");
                       h.figure = std::to_string(progress->measured_requests) + " requests of core 0 during 160 loads";
                       // the four snooped lines come back once each, and every other load must hit
                       if (progress->measured_requests > 6) h.fail("loads of resident lines went to the L2: " + h.figure);
                     };
                     return config;
                   }});

  return tests;
}
