#include <algorithm>
#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint64_t kStageTimeout = 4000;
constexpr uint64_t kGoAheadBound = 40;
constexpr int kRounds = 9;
constexpr int kWriter = 1;
constexpr uint64_t kWord = 24;

const char* snoop_name(int opcode) {
  static const char* names[3] = {"SnpShared", "SnpUnique", "SnpUniquePrefetch"};
  return names[std::min(std::max(opcode, 0), 2)];
}

// how the first snoop takes the buffer's data: the writer's own request snoops after the WriteBack
// has left, the home node sends a SnpShared after it has left and then grants the writer's request,
// or the writer's load snoops while m_req_ready still holds the WriteBack at the port
enum class First { WriterRequest, HomeShared, BeforeLeaving };

const char* first_name(First first) {
  switch (first) {
    case First::WriterRequest: return "the writer's request";
    case First::HomeShared: return "a home SnpShared";
    default: return "the writer's load before the WriteBack left";
  }
}

First first_kind(int round) { return static_cast<First>(round / 3); }
int second_opcode(int round) { return round % 3; }

std::vector<uint64_t> round_lines(int round) {
  std::vector<uint64_t> lines;
  for (uint64_t way = 0; way <= static_cast<uint64_t>(kL1Ways); ++way)
    lines.push_back(0x52000 + 9 + static_cast<uint64_t>(round) * 2 + way * static_cast<uint64_t>(kL1Sets));
  return lines;
}

struct SnoopSeen {
  bool seen = false;
  int snoop = -1;
  int opcode = -1;
  int state = -1;
  bool data_before = false;
  uint64_t accept = 0;
};

struct TakeRun {
  int round = 0;
  int stage = 0;
  uint64_t stage_cycle = 0;
  std::vector<uint64_t> lines;
  uint64_t victim = 0;
  int writeback_id = -1;
  uint64_t writeback_accept = 0;
  uint64_t go_ahead = 0;
  uint64_t writer_request = 0;
  uint64_t cancelled_before = 0;
  SnoopSeen first;
  SnoopSeen take_back;
  SnoopSeen second;
  uint64_t longest_go_ahead = 0;
  uint64_t latest_second = 0;
  int passed = 0;
};

using TakeRunPtr = std::shared_ptr<TakeRun>;

void next_stage(Harness& h, TakeRun& run, int stage) {
  run.stage = stage;
  run.stage_cycle = h.cycle;
}

void take_step(Harness& h, TakeRunPtr run) {
  if (run->round >= kRounds) return;
  int opcode = second_opcode(run->round);
  First first = first_kind(run->round);
  std::string text = "round " + std::to_string(run->round) + " (first snoop from " + first_name(first) +
                     ", second snoop " + snoop_name(opcode) + "): ";
  if (h.cycle - run->stage_cycle > kStageTimeout) {
    h.fail(text + "stage " + std::to_string(run->stage) + " did not finish");
    return;
  }
  Port& port = h.home.ports[0];
  Core& owner = h.cores[0];
  Core& writer = h.cores[kWriter];

  // go-ahead of the held WriteBack
  if (run->writeback_id >= 0 && !run->go_ahead) {
    auto it = port.txns.find(run->writeback_id);
    if (it != port.txns.end() && it->second.go_ahead) run->go_ahead = h.cycle;
  }

  switch (run->stage) {
    case 0:
      run->lines = round_lines(run->round);
      run->victim = 0;
      run->writeback_id = -1;
      run->writeback_accept = run->go_ahead = run->writer_request = 0;
      run->first = run->take_back = run->second = SnoopSeen();
      run->cancelled_before = h.home.cancelled_writebacks;
      for (int way = 0; way < kL1Ways; ++way)
        owner.inject.push_back(store((run->lines[static_cast<size_t>(way)] << 6) + kWord));
      owner.inject.push_back(fence());
      next_stage(h, *run, 1);
      return;

    case 1:
      if (!h.cores[0].quiet()) return;
      owner.inject.push_back(load(run->lines.back() << 6));
      next_stage(h, *run, 2);
      return;

    // the WriteBack waits at the port and names its victim
    case 2:
      if (!port.req_hold || port.req_hold_payload[0] != 4) return;
      run->victim = port.req_hold_payload[2];
      h.home.config.held_writeback_lines.insert(run->victim);
      if (first == First::BeforeLeaving) writer.inject.push_back(load((run->victim << 6) + kWord));
      writer.inject.push_back(store((run->victim << 6) + kWord));
      writer.inject.push_back(fence());
      next_stage(h, *run, 3);
      return;

    // the writer's request is out, so the WriteBack leaves and waits for its go-ahead
    case 3:
      if (!run->writer_request) return;
      if (first != First::BeforeLeaving) h.home.config.refused_requests &= ~1u;
      next_stage(h, *run, 4);
      return;

    // the first snoop takes the buffer's data and the writer's store becomes visible
    case 4:
      if (!run->first.seen || !h.cores[kWriter].quiet() || !h.home.line_idle(run->victim)) return;
      if ((first == First::BeforeLeaving) != (!run->writeback_accept || run->first.accept < run->writeback_accept)) {
        h.fail(text + "the first snoop to line " + hex(run->victim) + " was accepted " +
               (first == First::BeforeLeaving ? "after" : "before") + " the WriteBack");
        return;
      }
      h.home.config.refused_requests &= ~1u;
      if (first != First::WriterRequest && run->first.snoop != 0) {
        h.fail(text + "the first snoop to line " + hex(run->victim) + " was not a SnpShared");
        return;
      }
      if (run->first.opcode != 1 || run->first.state != 0) {
        h.fail(text + "first snoop to line " + hex(run->victim) + " answered with opcode " +
               std::to_string(run->first.opcode) + " state " + std::to_string(run->first.state) +
               ", expected SnpRespData I");
        return;
      }
      h.home.start_evict(run->victim, 1, 1u << kWriter, h.cycle);
      next_stage(h, *run, 5);
      return;

    // the home node takes the written line back, then snoops the first block, which it records as I
    case 5:
      if (!run->take_back.seen || !h.home.line_idle(run->victim) || !run->writeback_accept) return;
      if (run->take_back.opcode != 1) {
        h.fail(text + "the writer answered the take-back of line " + hex(run->victim) + " without data");
        return;
      }
      h.home.start_evict(run->victim, opcode, 1u, h.cycle);
      next_stage(h, *run, 6);
      return;

    case 6:
      if (!run->second.seen || !h.home.line_idle(run->victim)) return;
      if (run->go_ahead) {
        h.fail(text + "the go-ahead of line " + hex(run->victim) + " left before the second snoop was answered");
        return;
      }
      if (run->second.opcode != 0 || run->second.state != 0 || run->second.data_before) {
        h.fail(text + "second snoop to line " + hex(run->victim) + " answered with opcode " +
               std::to_string(run->second.opcode) + " state " + std::to_string(run->second.state) +
               (run->second.data_before ? " after data beats" : "") + ", expected SnpResp I without data");
        return;
      }
      run->latest_second = std::max(run->latest_second, h.cycle - run->writeback_accept);
      h.home.config.held_writeback_lines.erase(run->victim);
      next_stage(h, *run, 7);
      return;

    default: {
      bool open = false;
      for (auto& entry : port.txns)
        if (entry.second.line == run->victim) open = true;
      if (open || !h.home.line_idle(run->victim) || !h.cores[0].quiet()) return;
      if (h.home.cancelled_writebacks != run->cancelled_before + 1) {
        h.fail(text + "the write-back of line " + hex(run->victim) + " was not cancelled");
        return;
      }
      uint64_t wait = run->go_ahead - run->writeback_accept;
      run->longest_go_ahead = std::max(run->longest_go_ahead, wait);
      if (wait > kGoAheadBound) {
        h.fail(text + "the go-ahead of line " + hex(run->victim) + " came " + std::to_string(wait) +
               " cycles after the WriteBack, above the bound of " + std::to_string(kGoAheadBound));
        return;
      }

      // the writer reads its own store back from the home node
      writer.inject.push_back(load((run->victim << 6) + kWord));
      run->passed++;
      run->round++;
      next_stage(h, *run, 0);
      if (run->round == kRounds) h.stop_stimulus = true;
      return;
    }
  }
}

TestConfig snoop_after_take(const std::string& name, uint64_t seed) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 40000;
  config.max_cycles = 300000;
  config.active_cores = 0x1u | (1u << kWriter);
  auto run = std::make_shared<TakeRun>();
  config.setup = [run](Harness& h) {
    for (int round = 0; round < kRounds; ++round) h.checker.add_lines(Pool::Shared, round_lines(round));
    HomeConfig& home = h.home.config;
    home.req_ready = 1.0;
    home.srsp_ready = 1.0;
    home.wdat_ready = 1.0;
    home.valid_gap = 0.0;
    home.min_latency = 1;
    home.max_latency = 1;
    home.grant_shared_rate = 0.0;
    h.home.on_request = [&h, run](int core, int opcode, uint64_t line, uint64_t cycle) {
      if (run->round >= kRounds) return;
      if (core == 0 && opcode == 0 && run->stage == 2 && line == run->lines.back())
        h.home.config.refused_requests |= 1u;
      if (core == 0 && opcode == 4 && run->victim && line == run->victim) {
        run->writeback_accept = cycle;
        for (auto& entry : h.home.ports[0].txns)
          if (entry.second.line == line) run->writeback_id = entry.first;
      }
      if (core != kWriter || !run->victim || line != run->victim || run->writer_request) return;
      run->writer_request = cycle;

      // the SnpShared reaches the line ahead of the writer's request
      if (first_kind(run->round) == First::HomeShared) h.home.start_evict(line, 0, 1u, cycle);
    };
    h.home.on_snoop_response = [run](int core, const SnoopRec& snoop, int opcode, int state, uint64_t) {
      if (run->round >= kRounds || !run->victim || snoop.line != run->victim) return;
      SnoopSeen* seen = nullptr;
      if (core == 0 && run->stage == 4) seen = &run->first;
      if (core == kWriter && run->stage == 5) seen = &run->take_back;
      if (core == 0 && run->stage == 6) seen = &run->second;
      if (!seen || seen->seen) return;
      seen->seen = true;
      seen->snoop = snoop.opcode;
      seen->opcode = opcode;
      seen->state = state;
      seen->data_before = snoop.data_seen;
      seen->accept = snoop.accept_cycle;
    };
  };
  config.every_cycle = [run](Harness& h, uint64_t) { take_step(h, run); };
  config.finish = [run](Harness& h) {
    h.figure = "rounds " + std::to_string(run->passed) + ", second snoop answered by " +
               std::to_string(run->latest_second) + " cycles after the WriteBack, longest go-ahead " +
               std::to_string(run->longest_go_ahead) + ", write-backs cancelled " +
               std::to_string(h.home.cancelled_writebacks);
    if (run->passed != kRounds) h.fail("not every round ran: " + h.figure);
  };
  return config;
}

}  // namespace

std::vector<TestCase> take_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"snoop_after_take", 312, [] { return snoop_after_take("snoop_after_take", 312); }});
  return tests;
}
