#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint32_t kCntCommit = 0x040;
constexpr uint64_t kPinBase = 0x70000;

Instr store_at(uint64_t addr, uint64_t data) {
  Instr instr;
  instr.kind = Kind::Store;
  instr.addr = addr;
  instr.data = data;
  return instr;
}

Instr load_at(uint64_t addr) {
  Instr instr;
  instr.kind = Kind::Load;
  instr.addr = addr;
  return instr;
}

Instr fence() {
  Instr instr;
  instr.kind = Kind::Fence;
  return instr;
}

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
                         out = store_at(((kPinBase + n % 8) << 6) + 8 * ((n / 8) % 8), n * 0x9e3779b97f4a7c15ull);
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
                         for (uint64_t line : stored) program.push_back(store_at((line << 6) + 8 * round, line + round));
                         program.push_back(fence());
                       }
                       for (int round = 0; round < 20; ++round) {
                         for (uint64_t line : loaded) program.push_back(load_at((line << 6) + 8 * (round % 8)));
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

  return tests;
}
