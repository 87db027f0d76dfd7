#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint64_t kSharedBase = 0x10700;
constexpr uint64_t kPrivateBase = 0x24000;
constexpr int kResets = 3;
constexpr uint64_t kHoldLimit = 4000;
constexpr uint64_t kResetSpacing = 1500;
constexpr uint64_t kCloseLimit = 2000;
constexpr double kAttemptReady = 0.3;

Generator repeat(std::vector<Instr> body) {
  auto index = std::make_shared<size_t>(0);
  return [body, index](int, Instr& out) {
    if (body.empty()) return false;
    out = body[*index];
    *index = (*index + 1) % body.size();
    return true;
  };
}

TestConfig base(const std::string& name, uint64_t seed) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 16000;
  config.max_cycles = config.stimulus_cycles * 6 + 60000;
  return config;
}

void add_private(Harness& h, int core, const std::vector<uint64_t>& lines) {
  h.checker.add_lines(Pool::Private, lines);
  for (uint64_t line : lines) h.checker.private_owner[line] = core;
}

std::vector<uint64_t> private_lines(int core, int count) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; ++i)
    lines.push_back(kPrivateBase + static_cast<uint64_t>(core) * 0x1000 + 0x40 + static_cast<uint64_t>(i) * 3);
  return lines;
}

// stores and loads of every core to its own lines, so the final image of each is checked
std::vector<Instr> private_body(const std::vector<uint64_t>& lines, uint64_t salt) {
  std::vector<Instr> body;
  for (size_t i = 0; i < lines.size(); ++i) {
    uint64_t address = (lines[i] << 6) + 8 * (i % 8);
    body.push_back(store(address, 3, salt * 0x9e3779b97f4a7c15ull + i));
    body.push_back(load(address, 3));
  }
  return body;
}

// A reset of one block is placed in the cycle after the trigger sees the data that it owes refused on
// m_wdat. m_wdat_ready is lowered on every block during an attempt, because the home model has no
// control of it per block, and it is not held at zero, because the block under test could then never
// win back a line whose previous owner waits on m_wdat itself.
struct ResetPlan {
  int core = 0;
  int stage = 0;
  int done = 0;
  int misses = 0;
  uint64_t next_attempt = 3000;
  uint64_t hold_start = 0;
  uint64_t reset_cycle = 0;
  uint64_t line = 0;
  int key = -1;
  double saved_ready = 0.8;
  double saved_port_rate = 0.8;
  uint64_t longest_close = 0;
  std::function<bool(Harness&, ResetPlan&)> trigger;
};

using PlanPtr = std::shared_ptr<ResetPlan>;

void drive_plan(Harness& h, PlanPtr plan) {
  switch (plan->stage) {
    case 0:
      if (plan->done >= kResets || h.cycle < plan->next_attempt || h.in_reset[plan->core] || h.cores[0].draining) return;
      plan->saved_ready = h.home.config.wdat_ready;
      plan->saved_port_rate = h.cores[plan->core].load_port_rate;
      h.home.config.wdat_ready = kAttemptReady;
      plan->hold_start = h.cycle;
      plan->stage = 1;
      return;

    case 1:
      if (plan->trigger(h, *plan)) {
        ResetEvent event;
        event.cycle = h.cycle + 1;
        event.cores = 1u << plan->core;
        event.length = 4;
        h.config.resets.push_back(event);
        plan->reset_cycle = h.cycle;
        plan->stage = 2;
        return;
      }
      if (h.cycle - plan->hold_start > kHoldLimit || h.cores[0].draining) {
        h.home.config.wdat_ready = plan->saved_ready;
        plan->misses++;
        plan->next_attempt = h.cycle + 500;
        plan->stage = 0;
      }
      return;

    case 2: {
      // injected during the reset so that both leave in the first cycle after it
      Core& core = h.cores[plan->core];
      if (h.in_reset[plan->core]) {
        core.load_port_rate = 1.0;
        if (core.inject.empty()) {
          core.inject.push_back(store((plan->line << 6) + 8 * static_cast<uint64_t>(plan->core), 3, h.rng.next()));
          core.inject.push_back(load(plan->line << 6));
        }
        return;
      }
      if (h.cycle <= plan->reset_cycle + 1) return;
      core.load_port_rate = plan->saved_port_rate;
      h.home.config.wdat_ready = plan->saved_ready;
      plan->done++;
      plan->next_attempt = h.cycle + kResetSpacing;
      plan->stage = 3;
      return;
    }

    default:
      // the transaction that waited for the owed data must end, or its line stays serialized
      if (!h.home.txns.count(plan->key)) {
        plan->longest_close = std::max(plan->longest_close, h.cycle - plan->reset_cycle);
        plan->stage = 0;
      } else if (h.cycle - plan->reset_cycle > kCloseLimit) {
        h.fail("core " + std::to_string(plan->core) + ": the home transaction on line " + hex(plan->line) +
               " still waits " + std::to_string(kCloseLimit) + " cycles after a reset that dropped its data");
      }
      return;
  }
}

void finish_plan(Harness& h, const ResetPlan& plan, const std::string& what, uint64_t closed) {
  if (plan.done < kResets)
    h.fail("only " + std::to_string(plan.done) + " of " + std::to_string(kResets) + " resets with " + what + " reached (" +
           std::to_string(plan.misses) + " attempts timed out)");
  if (closed < static_cast<uint64_t>(plan.done))
    h.fail("home closed " + std::to_string(closed) + " transactions for " + std::to_string(plan.done) + " resets with " +
           what);
  for (const char* key : {"store allocated in the first cycle after reset", "load issued in the first cycle after reset"})
    if (h.cover[key] < static_cast<uint64_t>(plan.done))
      h.fail(std::string("cover point reached in fewer resets than were made: ") + key);
  h.figure = std::to_string(plan.done) + " resets with " + what + ", " + std::to_string(closed) +
             " closed by the home, longest from reset to the end of the waiting transaction " +
             std::to_string(plan.longest_close) + " cycles";
}

// core 1 keeps the shared lines dirty, the others and the home snoop them
TestConfig snoop_data_reset(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed);
  auto plan = std::make_shared<ResetPlan>();
  plan->core = 1;
  plan->trigger = [](Harness& h, ResetPlan& run) {
    Port& port = h.home.ports[run.core];
    if (!port.wdat_hold || port.wdat_beat != 0 || port.wdat_hold_payload[0] != 0) return false;
    auto it = port.snoops.find(static_cast<int>(port.wdat_hold_payload[1]));
    if (it == port.snoops.end() || !it->second.responded || it->second.transfer_opcode != 1) return false;
    run.line = it->second.line;
    run.key = it->second.txn;
    h.cover["reset with snoop data owed"]++;
    return true;
  };
  config.setup = [](Harness& h) {
    std::vector<uint64_t> shared;
    for (uint64_t i = 0; i < 6; ++i) shared.push_back(kSharedBase + i);
    h.checker.add_lines(Pool::Shared, shared);
    h.home.config.snoop_lines = shared;
    h.home.config.snoop_rate = 0.02;

    std::vector<Instr> owner;
    for (uint64_t word = 0; word < 8; ++word)
      for (uint64_t line : shared) owner.push_back(store((line << 6) + 8 * word));
    for (int c = 0; c < kCores; ++c) {
      auto own = private_lines(c, 6);
      add_private(h, c, own);
      std::vector<Instr> body = c == 1 ? owner : std::vector<Instr>{};
      if (c != 1)
        for (uint64_t line : shared) {
          body.push_back(load((line << 6) + 8 * static_cast<uint64_t>(c)));
          if (c == 3) body.push_back(store((line << 6) + 56));
        }
      for (const Instr& instr : private_body(own, static_cast<uint64_t>(c))) body.push_back(instr);
      h.cores[c].generator = repeat(body);
    }
  };
  config.every_cycle = [plan](Harness& h, uint64_t) { drive_plan(h, plan); };
  config.finish = [plan](Harness& h) {
    finish_plan(h, *plan, "snoop data owed", h.home.reset_snoops_without_data);
  };
  return config;
}

// core 2 cycles through more dirty lines of one set than it has ways, so victims are written back
TestConfig writeback_data_reset(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed);
  auto plan = std::make_shared<ResetPlan>();
  plan->core = 2;
  plan->trigger = [](Harness& h, ResetPlan& run) {
    Port& port = h.home.ports[run.core];
    if (!port.wdat_hold || port.wdat_beat != 0 || port.wdat_hold_payload[0] != 1) return false;
    auto it = port.txns.find(static_cast<int>(port.wdat_hold_payload[1]));
    if (it == port.txns.end() || it->second.opcode != 4 || !it->second.go_ahead) return false;
    run.line = it->second.line;
    run.key = -1;
    for (auto& entry : h.home.txns)
      if (entry.second.core == run.core && entry.second.id == it->first && entry.second.waiting_data) run.key = entry.first;
    h.cover["reset with write-back data owed"]++;
    return true;
  };
  config.setup = [](Harness& h) {
    constexpr uint64_t kSet = 5;
    std::vector<uint64_t> shared;
    std::vector<uint64_t> victims;
    for (uint64_t k = 0; k < 4; ++k) shared.push_back(kSharedBase + kSet + k * static_cast<uint64_t>(kL1Sets));
    for (uint64_t k = 0; k < 8; ++k) victims.push_back(kPrivateBase + 0x3000 + kSet + k * static_cast<uint64_t>(kL1Sets));
    h.checker.add_lines(Pool::Shared, shared);
    h.home.config.snoop_lines = shared;
    h.home.config.snoop_rate = 0.01;

    std::vector<Instr> writer;
    for (uint64_t word = 0; word < 8; ++word) {
      for (uint64_t line : victims) writer.push_back(store((line << 6) + 8 * word));
      for (uint64_t line : shared) writer.push_back(store((line << 6) + 8 * word));
    }
    for (int c = 0; c < kCores; ++c) {
      std::vector<uint64_t> own = c == 2 ? victims : private_lines(c, 6);
      add_private(h, c, own);
      std::vector<Instr> body = c == 2 ? writer : std::vector<Instr>{};
      if (c != 2)
        for (uint64_t line : shared) body.push_back(load((line << 6) + 8 * static_cast<uint64_t>(c)));
      if (c != 2)
        for (const Instr& instr : private_body(own, static_cast<uint64_t>(c))) body.push_back(instr);
      h.cores[c].generator = repeat(body);
    }
  };
  config.every_cycle = [plan](Harness& h, uint64_t) { drive_plan(h, plan); };
  config.finish = [plan](Harness& h) {
    finish_plan(h, *plan, "write-back data owed", h.home.reset_writebacks_cancelled);
  };
  return config;
}

}  // namespace

std::vector<TestCase> reset_snoop_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"dr25_reset_snoop_data", 91, [] { return snoop_data_reset("dr25_reset_snoop_data", 91); }});
  tests.push_back(
      {"dr25_reset_writeback_data", 92, [] { return writeback_data_reset("dr25_reset_writeback_data", 92); }});
  return tests;
}
