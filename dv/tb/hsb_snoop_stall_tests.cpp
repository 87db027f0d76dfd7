#include <algorithm>
#include <memory>
#include <set>

#include "hsb_tb.h"

TestConfig way_disable_procedure(const std::string& name, uint64_t seed, int core, int way,
                                 std::function<bool(Harness&)> start, uint64_t trailing);

namespace {

constexpr uint64_t kSharedBase = 0x54000;
constexpr uint64_t kOwnBase = 0x400000;
constexpr uint64_t kOwnStride = 0x10000;
constexpr uint64_t kUntouchedBase = 0x4c0000;
constexpr int kOwnLines = 96;
constexpr int kSharedLines = 16;
constexpr int kStormDepth = 8;
constexpr int kStretchLongest = 200;
constexpr double kStretchRate = 0.01;

constexpr int kReadUnique = 1;
constexpr int kUpgrade = 2;
constexpr int kPrefetch = 3;
constexpr int kWriteBack = 4;
constexpr int kSnpRespData = 1;

std::vector<uint64_t> own_lines(int core, int count) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; ++i)
    lines.push_back(kOwnBase + kOwnStride * static_cast<uint64_t>(core) + static_cast<uint64_t>(i));
  return lines;
}

std::vector<uint64_t> shared_lines() {
  std::vector<uint64_t> lines;
  for (int i = 0; i < kSharedLines; ++i) lines.push_back(kSharedBase + 5 * static_cast<uint64_t>(i));
  return lines;
}

void add_private(Harness& h, int core, const std::vector<uint64_t>& lines) {
  h.checker.add_lines(Pool::Private, lines);
  for (uint64_t line : lines) h.checker.private_owner[line] = core;
}


bool core_idle(const Core& core) {
  return core.rob.empty() && core.fences_waiting.empty() && !core.pending && core.inject.empty();
}

// stores and loads over the shared lines and the core's own lines, with bursts that build groups
struct Traffic {
  std::vector<uint64_t> shared;
  std::array<std::vector<uint64_t>, kCores> own;
  double load_rate = 0.35;
  double shared_rate = 0.3;
  double burst_rate = 0.06;
  std::array<int, kCores> burst_left{};
  std::array<int, kCores> burst_step{};
  std::array<std::vector<uint64_t>, kCores> burst_lines;
};

Generator traffic_generator(Harness* h, std::shared_ptr<Traffic> traffic) {
  return [h, traffic](int core, Instr& out) {
    Traffic& t = *traffic;
    Random& rng = h->cores[core].rng;
    bool shared = rng.chance(t.shared_rate);
    const std::vector<uint64_t>& lines = shared ? t.shared : t.own[core];

    if (t.burst_left[core] == 0 && rng.chance(t.burst_rate)) {
      t.burst_lines[core].clear();
      int count = rng.range(2, 5);
      for (int i = 0; i < count; ++i) t.burst_lines[core].push_back(lines[rng.below(lines.size())]);
      t.burst_left[core] = rng.range(6, 24);
      t.burst_step[core] = 0;
    }
    if (t.burst_left[core] > 0) {
      t.burst_left[core]--;
      const std::vector<uint64_t>& burst = t.burst_lines[core];
      uint64_t step = static_cast<uint64_t>(t.burst_step[core]++);
      out = store((burst[step % burst.size()] << 6) + 8 * ((step / burst.size()) % 8), 3, rng.next());
      out.sta_delay = rng.range(0, 3);
      out.std_delay = rng.range(0, 3);
      return true;
    }

    uint64_t addr = (lines[rng.below(lines.size())] << 6) + 8 * rng.below(8);
    if (rng.chance(t.load_rate)) {
      out = load(addr);
      return true;
    }
    out = store(addr, 3, rng.next());
    out.sta_delay = rng.range(0, 3);
    out.std_delay = rng.range(0, 3);
    return true;
  };
}

std::shared_ptr<Traffic> standard_traffic(Harness& h) {
  auto traffic = std::make_shared<Traffic>();
  traffic->shared = shared_lines();
  h.checker.add_lines(Pool::Shared, traffic->shared);
  for (int c = 0; c < kCores; ++c) {
    traffic->own[c] = own_lines(c, kOwnLines);
    add_private(h, c, traffic->own[c]);
    h.cores[c].generator = traffic_generator(&h, traffic);
    h.cores[c].flush_rate = 0.01;
  }
  return traffic;
}

// the home keeps eight snoops queued at every port, so the block's acceptance rule sets the rate.
// Shared lines are weighted because only they are locked by several cores.
void snoop_storm(Harness& h, const Traffic& traffic) {
  HomeConfig& home = h.home.config;
  home.snoop_storm = true;
  home.storm_core = -1;
  home.storm_mask = 0xf;
  home.storm_depth = kStormDepth;
  home.storm_ready = false;
  home.snoop_lines = traffic.shared;
  for (int c = 0; c < kCores; ++c) {
    std::vector<uint64_t>& lines = home.storm_lines[c];
    lines.clear();
    for (int copy = 0; copy < 4; ++copy) lines.insert(lines.end(), traffic.shared.begin(), traffic.shared.end());
    lines.insert(lines.end(), traffic.own[c].begin(), traffic.own[c].end());
    for (int i = 0; i < 16; ++i) lines.push_back(kUntouchedBase + static_cast<uint64_t>(c * 64 + i * 3));
  }
}

void outbound(Harness& h, bool srsp_stretches, bool wdat_stretches) {
  HomeConfig& home = h.home.config;
  home.srsp_ready = 1.0;
  home.wdat_ready = 1.0;
  home.valid_gap = 0.0;
  home.srsp_stretch_rate = srsp_stretches ? kStretchRate : 0.0;
  home.wdat_stretch_rate = wdat_stretches ? kStretchRate : 0.0;
  home.stretch_longest = kStretchLongest;
}

// ready statistics of the outbound channels, and the snoops and responses with data per port
struct Outbound {
  uint64_t cycles = 0;
  uint64_t accepted = 0;
  std::array<uint64_t, 2> low{};
  std::array<uint64_t, 2> longest{};
  std::array<std::array<uint64_t, 2>, kCores> run{};
  uint64_t responses = 0;
  uint64_t with_data = 0;

  void sample(Harness& h) {
    cycles++;
    accepted = snoop_answer_figure.accepted;
    for (int c = 0; c < kCores; ++c) {
      const Port& port = h.home.ports[c];
      bool ready[2] = {port.srsp_ready, port.wdat_ready};
      for (int channel = 0; channel < 2; ++channel) {
        uint64_t& length = run[c][channel];
        length = ready[channel] ? 0 : length + 1;
        if (!ready[channel]) low[channel]++;
        longest[channel] = std::max(longest[channel], length);
      }
    }
  }

  std::string text() const {
    uint64_t port_cycles = std::max<uint64_t>(cycles * kCores, 1);
    return "snoops accepted in the stimulus " + std::to_string(accepted) + " (" +
           std::to_string(100 * accepted / port_cycles) + " per 100 port cycles), responses " +
           std::to_string(responses) + ", with data " + std::to_string(with_data) + ", m_srsp_ready low " +
           std::to_string(100 * low[0] / port_cycles) + "% (longest " + std::to_string(longest[0]) +
           "), m_wdat_ready low " + std::to_string(100 * low[1] / port_cycles) + "% (longest " +
           std::to_string(longest[1]) + ")";
  }
};

void count_responses(Harness& h, std::shared_ptr<Outbound> outbound_stats) {
  auto previous = h.home.on_snoop_response;
  h.home.on_snoop_response = [outbound_stats, previous](int core, const SnoopRec& snoop, int opcode, int state,
                                                        uint64_t cycle) {
    if (opcode != 2) outbound_stats->responses++;
    if (opcode == kSnpRespData) outbound_stats->with_data++;
    if (previous) previous(core, snoop, opcode, state, cycle);
  };
}

TestConfig base(const std::string& name, uint64_t seed, uint64_t cycles) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = cycles;
  config.max_cycles = cycles * 6 + 60000;
  return config;
}

// random traffic under the snoop storm, with either or both outbound channels stalled in stretches
TestConfig stall_test(const std::string& name, uint64_t seed, bool srsp_stretches, bool wdat_stretches) {
  TestConfig config = base(name, seed, 12000);
  auto stats = std::make_shared<Outbound>();
  config.setup = [stats, srsp_stretches, wdat_stretches](Harness& h) {
    auto traffic = standard_traffic(h);
    snoop_storm(h, *traffic);
    outbound(h, srsp_stretches, wdat_stretches);
    count_responses(h, stats);
  };
  config.every_cycle = [stats](Harness& h, uint64_t) {
    if (h.cores[0].running && !h.cores[0].draining) stats->sample(h);
  };
  config.finish = [stats, srsp_stretches, wdat_stretches](Harness& h) {
    h.figure = stats->text();
    if (stats->with_data == 0) h.fail("no snoop found a dirty line: " + h.figure);
    if (srsp_stretches && stats->longest[0] < kStretchLongest / 2) h.fail("no long m_srsp stall: " + h.figure);
    if (wdat_stretches && stats->longest[1] < kStretchLongest / 2) h.fail("no long m_wdat stall: " + h.figure);
    if (!srsp_stretches && stats->low[0]) h.fail("m_srsp_ready went low: " + h.figure);
    if (!wdat_stretches && stats->low[1]) h.fail("m_wdat_ready went low: " + h.figure);
  };
  return config;
}

// Each core stores once to every line of a batch of its own lines and fences. A line is snooped only
// after the fence of its latest batch is done and no snoop has reached it since the store, so it is
// held M at the block. The test snoops these lines itself, in bursts that keep the port queue full
// from the time a core holds kBurstStart such lines until it holds none, because the cores dirty
// lines more slowly than the block accepts snoops.
constexpr int kBatchLines = kGroupLines;
constexpr int kDirtyDepth = 6;
constexpr int kDirtyPool = kL1Sets * 4;
constexpr size_t kBurstStart = kL1Sets;

struct DirtyRun {
  std::array<std::vector<uint64_t>, kCores> lines;
  std::array<size_t, kCores> next{};
  std::array<uint64_t, kCores> batches{};
  std::array<std::deque<std::pair<uint64_t, std::vector<uint64_t>>>, kCores> open;
  std::array<std::vector<uint64_t>, kCores> dirty;
  std::unordered_map<uint64_t, uint64_t> stored;
  std::unordered_map<uint64_t, uint64_t> answered;
  std::set<uint64_t> snooped;
  std::array<bool, kCores> burst{};
  uint64_t sent = 0;
  uint64_t with_data = 0;
  uint64_t without_data = 0;
  uint64_t burst_cycles = 0;
  uint64_t bursts = 0;
};

Generator dirty_generator(Harness* h, std::shared_ptr<DirtyRun> run) {
  auto step = std::make_shared<std::array<int, kCores>>();
  return [h, run, step](int core, Instr& out) {
    DirtyRun& r = *run;
    int& index = (*step)[core];
    if (index == kBatchLines) {
      out = fence();
      index = 0;
      r.batches[core]++;
      return true;
    }
    if (index == 0) r.open[core].push_back({r.batches[core] + 1, {}});
    uint64_t line = r.lines[core][r.next[core]];
    r.next[core] = (r.next[core] + 1) % r.lines[core].size();
    r.open[core].back().second.push_back(line);
    r.stored[line] = h->cycle;
    out = store((line << 6) + 8 * h->cores[core].rng.below(8), 3, h->cores[core].rng.next());
    index++;
    return true;
  };
}

void dirty_snoops(Harness& h, std::shared_ptr<DirtyRun> run) {
  DirtyRun& r = *run;
  for (int c = 0; c < kCores; ++c) {
    Core& core = h.cores[c];

    // batches whose fence is done
    while (!r.open[c].empty() && r.open[c].front().first <= core.fences_done()) {
      for (uint64_t line : r.open[c].front().second) {
        auto answer = r.answered.find(line);
        bool quiet = answer == r.answered.end() || answer->second < r.stored[line];
        if (quiet && !r.snooped.count(line)) {
          r.dirty[c].push_back(line);
          r.snooped.insert(line);
        }
      }
      r.open[c].pop_front();
    }

    // keep the port queue full during a burst
    Port& port = h.home.ports[c];
    if (!core.running || core.draining || port.in_reset) continue;
    if (!r.burst[c] && r.dirty[c].size() >= kBurstStart) {
      r.burst[c] = true;
      r.bursts++;
    }
    if (!r.burst[c]) continue;
    r.burst_cycles++;
    while (port.snp.size() < static_cast<size_t>(kDirtyDepth)) {
      if (r.dirty[c].empty()) {
        r.burst[c] = false;
        break;
      }
      size_t pick = static_cast<size_t>(core.rng.below(r.dirty[c].size()));
      uint64_t line = r.dirty[c][pick];
      r.dirty[c][pick] = r.dirty[c].back();
      r.dirty[c].pop_back();
      h.home.start_evict(line, core.rng.chance(0.5) ? 0 : 1, 1u << c, h.cycle);
      r.sent++;
    }
  }
}

TestConfig all_dirty(const std::string& name, uint64_t seed, bool stretches) {
  TestConfig config = base(name, seed, 12000);
  auto run = std::make_shared<DirtyRun>();
  auto stats = std::make_shared<Outbound>();
  config.setup = [run, stats, stretches](Harness& h) {
    for (int c = 0; c < kCores; ++c) {
      run->lines[c] = own_lines(c, kDirtyPool);
      add_private(h, c, run->lines[c]);
      h.cores[c].generator = dirty_generator(&h, run);
      h.cores[c].flush_rate = 0.0;
    }
    outbound(h, stretches, stretches);
    h.home.config.min_latency = 1;
    h.home.config.max_latency = 4;
    Harness* hp = &h;
    h.home.on_snoop_response = [run, hp](int, const SnoopRec& snoop, int opcode, int, uint64_t cycle) {
      if (!run->snooped.erase(snoop.line)) return;
      run->answered[snoop.line] = cycle;
      if (opcode == kSnpRespData) {
        run->with_data++;
      } else {
        run->without_data++;
        hp->note("snoop to line " + hex(snoop.line) + " answered without data at cycle " + std::to_string(cycle));
      }
    };
    count_responses(h, stats);
  };
  config.every_cycle = [run, stats](Harness& h, uint64_t) {
    dirty_snoops(h, run);
    if (h.cores[0].running && !h.cores[0].draining) stats->sample(h);
  };
  config.finish = [run, stats](Harness& h) {
    uint64_t burst_cycles = std::max<uint64_t>(run->burst_cycles, 1);
    h.figure = stats->text() + "; test snoops " + std::to_string(run->sent) + " in " + std::to_string(run->bursts) +
               " bursts (" + std::to_string(100 * run->sent / burst_cycles) + " per 100 port cycles of a burst), " +
               "answered with data " + std::to_string(run->with_data) + ", without " +
               std::to_string(run->without_data);
    if (run->with_data == 0) h.fail("no snoop answered with data: " + h.figure);
    if (run->without_data) h.fail("a snoop to a line held M came back without data: " + h.figure);
  };
  return config;
}

// Core 0 fills a region of one and a half caches with stores, so every way holds dirty lines, then
// keeps storing to the first lines of the region, which the fill has evicted, so victims keep leaving.
// Snoops at the full rate go to those hot lines only, because snoops to the rest would clean the
// walked way before its walk. Way 5 of core 0 is disabled once the fill has gone in. With the offer
// stream, core 0 is snooped instead only on lines that no core touches, one kept at its port in every
// cycle, and each is timed from its offer to its answer.
constexpr int kWalkedWay = 5;
constexpr int kHotLines = kL1Sets * 2;
constexpr uint64_t kOfferIdleBase = 0x4d0000;
constexpr int kOfferIdleLines = 64;
constexpr uint64_t kAnswerLimit = 12;

struct WritebackRun {
  std::vector<uint64_t> region;
  size_t filled = 0;
  uint64_t writebacks_in_change = 0;
  uint64_t shared_cycles = 0;

  // offer stream
  bool offer_stream = false;
  SnoopOffers offers;
  std::vector<uint64_t> idle;
  size_t next_idle = 0;
  OfferFigures walk;
  OfferFigures change_rest;
  OfferFigures outside;
  OfferFigures every;
  std::string slow_acceptance;
};

// the part of a way disable of core 0 in which a cycle lies: 0 walk (write to the STATUS read that shows
// WALKED), 1 the rest of the change, 2 none
int change_part(const Harness& h, uint64_t cycle) {
  for (const ChangeClock& clock : h.change_clocks) {
    if (clock.core != 0 || !clock.disables || !clock.written || cycle < clock.written) continue;
    if (!clock.walked || cycle <= clock.walked) return 0;
    if (!clock.done || cycle <= clock.done) return 1;
  }
  return 2;
}

TestConfig writeback_walk(const std::string& name, uint64_t seed, bool offer_stream) {
  auto run = std::make_shared<WritebackRun>();
  auto stats = std::make_shared<Outbound>();
  run->offer_stream = offer_stream;
  const int region_lines = kL1Sets * kL1Ways * 3 / 2;
  for (int i = 0; i < region_lines; ++i) run->region.push_back(kOwnBase + static_cast<uint64_t>(i));
  for (int i = 0; i < kOfferIdleLines; ++i) run->idle.push_back(kOfferIdleBase + static_cast<uint64_t>(i));
  auto start = [run](Harness& h) { return run->filled >= run->region.size() && h.cores[0].rob.size() < 8; };
  TestConfig config = way_disable_procedure(name, seed, 0, kWalkedWay, start, 1500);

  config.setup = [run, stats](Harness& h) {
    auto traffic = standard_traffic(h);
    traffic->own[0].assign(run->region.begin(), run->region.begin() + kHotLines);
    add_private(h, 0, run->region);
    auto own_traffic = traffic;
    if (run->offer_stream) {
      // core 0 keeps to its own lines, so no snoop of another core's request reaches it
      own_traffic = std::make_shared<Traffic>(*traffic);
      own_traffic->shared_rate = 0.0;
    }
    Generator mixed = traffic_generator(&h, own_traffic);
    h.cores[0].generator = [run, mixed](int core, Instr& out) {
      if (run->filled < run->region.size()) {
        out = store(run->region[run->filled++] << 6, 3, 0);
        return true;
      }
      return mixed(core, out);
    };
    snoop_storm(h, *traffic);
    h.home.config.storm_lines[0] = traffic->own[0];
    if (run->offer_stream) h.home.config.storm_mask = 0xe;
    outbound(h, false, false);
    count_responses(h, stats);
    Harness* hp = &h;
    h.home.on_request = [run, hp](int core, int opcode, uint64_t, uint64_t) {
      const ChangeClock* clock = hp->open_clock(core);
      if (core == 0 && opcode == kWriteBack && clock && clock->disables) run->writebacks_in_change++;
    };
    run->offers.on_answer = [run, hp](const OfferedSnoop& snoop) {
      if (std::find(run->idle.begin(), run->idle.end(), snoop.line) == run->idle.end()) return;
      run->every.add(snoop);
      int part = change_part(*hp, snoop.offer);
      (part == 0 ? run->walk : part == 1 ? run->change_rest : run->outside).add(snoop);
      if (snoop.accept_time() > kAnswerLimit && run->slow_acceptance.empty())
        run->slow_acceptance = "snoop to line " + hex(snoop.line) + " accepted at cycle " + std::to_string(snoop.accept) +
                               " was answered " + std::to_string(snoop.accept_time()) + " cycles later";
    };
  };
  if (offer_stream)
    config.port_sample = [run](Harness& h, int block) {
      if (block == 0) run->offers.sample(h.tops[0], h.cycle);
    };

  // write-back beats on m_wdat while a dirty snoop still owes its data
  auto plan_step = config.every_cycle;
  config.every_cycle = [run, stats, plan_step](Harness& h, uint64_t cycle) {
    plan_step(h, cycle);
    if (!h.cores[0].running || h.cores[0].draining) return;
    stats->sample(h);

    // a snoop to an untouched line kept at the port of core 0
    Port& port = h.home.ports[0];
    if (run->offer_stream && !h.stop_stimulus && port.snp.size() < 2)
      snoop_idle_line(h, run->idle, run->next_idle, cycle);

    Vhsb_top* top = h.tops[0];
    if (!top->m_wdat_valid || top->m_wdat_kind != 1) return;
    for (auto& entry : port.snoops) {
      const SnoopRec& snoop = entry.second;
      bool owed = snoop.transfer_opcode < 0 || (snoop.transfer_opcode == kSnpRespData && !snoop.data_seen);
      if (snoop.accepted && owed) {
        run->shared_cycles++;
        break;
      }
    }
  };

  auto plan_finish = config.finish;
  config.finish = [run, stats, plan_finish](Harness& h) {
    plan_finish(h);
    if (h.failed) return;
    h.figure += "; " + stats->text() + "; write-backs during the way disable " +
                std::to_string(run->writebacks_in_change) +
                ", cycles of write-back data on m_wdat with snoop data owed " + std::to_string(run->shared_cycles);
    if (run->writebacks_in_change == 0) h.fail("no write-back during the way disable: " + h.figure);
    if (!run->offer_stream) {
      if (run->shared_cycles == 0) h.fail("write-back data never met owed snoop data on m_wdat: " + h.figure);
      return;
    }
    h.figure += "; snoops to untouched lines offered during the walk: " + run->walk.text() +
                "; in the rest of the change: " + run->change_rest.text() + "; outside the change: " +
                run->outside.text();
    if (!run->walk.count) h.fail("no snoop was offered during the walk: " + h.figure);
    const SnoopAnswerFigure& answers = snoop_answer_figure;
    if (answers.late || answers.largest > kAnswerLimit)
      h.fail("the answer checker saw a snoop answered " + std::to_string(answers.largest) +
             " cycles after its acceptance: " + h.figure);
    if (!run->slow_acceptance.empty()) h.fail(run->slow_acceptance + ": " + h.figure);

    // the requirement, last
    if (run->every.offer_time > kAnswerLimit)
      h.fail_last("answered " + std::to_string(run->every.offer_time) + " cycles after its offer, a snoop to line " +
                  hex(run->every.slowest.line) + " offered at cycle " + std::to_string(run->every.slowest.offer) +
                  " (limit " + std::to_string(kAnswerLimit) + ")");
  };
  return config;
}

// Core 0 locks a group of GROUP_LINES lines in one bank pair whose last line waits for a grant that
// the home holds, and the home snoops every locked line, so all but one slot of the parking buffer
// fill. On the grant's release the home snoops dirty lines of the same bank pair and the last line,
// which parks in the last slot if it arrives before the bulk write ends. The next group is one line
// that core 0 does not hold and whose prefetch the home nacks, so its lock op fails and shows as an
// ordered request.
constexpr uint64_t kGroupBase = 0x480000;
constexpr uint64_t kDirtyBase = 0x490000;
constexpr uint64_t kNextLine = 0x4a0002;
constexpr int kDirtyLines = 96;
constexpr int kParkRounds = 6;
constexpr uint64_t kLockSettle = 40;
constexpr uint64_t kStageTimeout = 3000;
constexpr int kLastLineWeight = 16;

// longest wait of a snoop at the port after an unlock, with a write-back in flight, as the
// microarchitecture specification states it under "Replays after an unlock"
constexpr uint64_t kPortWaitLimit = kGroupLines == 16 ? 62 : 30;

enum class ParkStage { Dirty, DirtyWait, EvictWait, Ordered, Park, Flood, Unlocked, End, Done };

struct ParkRun {
  std::vector<uint64_t> group;
  std::vector<uint64_t> dirty;
  ParkStage stage = ParkStage::Dirty;
  int round = 0;
  uint64_t stage_cycle = 0;
  uint64_t ordered_cycle = 0;
  uint64_t group_fence = 0;
  uint64_t parked_base = 0;
  uint64_t unlock_cycle = 0;
  bool flooding = false;
  int full_rounds = 0;
  uint64_t most_parked = 0;
  size_t most_outstanding = 0;
  uint64_t longest_wait = 0;
  uint64_t longest_gap = 0;
  uint64_t longest_replay = 0;
  uint64_t round_wait = 0;
  uint64_t prefetch_cycle = 0;
  uint64_t replayed_cycle = 0;
  std::set<uint64_t> parked_lines;
  int waiting_id = -1;
  uint64_t wait_run = 0;

  uint64_t last() const { return group.back(); }
};

void enter(ParkRun& run, ParkStage stage, uint64_t cycle) {
  run.stage = stage;
  run.stage_cycle = cycle;
}

size_t outstanding_on(Harness& h, const std::vector<uint64_t>& lines) {
  size_t count = 0;
  for (auto& entry : h.home.ports[0].snoops) {
    const SnoopRec& snoop = entry.second;
    if (snoop.accepted && !snoop.responded && std::find(lines.begin(), lines.end(), snoop.line) != lines.end()) count++;
  }
  return count;
}

void park_step(Harness& h, ParkRun& run, uint64_t cycle) {
  Core& core = h.cores[0];
  HomeConfig& home = h.home.config;
  uint64_t word = static_cast<uint64_t>(run.round % 8);
  const size_t lines = run.group.size();

  // wait at the port of the snoop at the head of the queue
  const Port& port = h.home.ports[0];
  if (port.snp_valid && !port.snp.empty()) {
    if (port.snp.front().id != run.waiting_id) {
      run.waiting_id = port.snp.front().id;
      run.wait_run = 0;
    }
    run.wait_run++;
    if (run.stage == ParkStage::Unlocked || run.stage == ParkStage::End)
      run.round_wait = std::max(run.round_wait, run.wait_run);
  } else {
    run.waiting_id = -1;
  }

  if (run.stage != ParkStage::Dirty && run.stage != ParkStage::Done && cycle > run.stage_cycle + kStageTimeout) {
    h.fail("round " + std::to_string(run.round) + " stuck in stage " + std::to_string(static_cast<int>(run.stage)));
    return;
  }

  switch (run.stage) {
    case ParkStage::Dirty:
      for (uint64_t line : run.dirty) core.inject.push_back(store((line << 6) + 8 * word, 3, line + word));
      core.inject.push_back(fence());
      enter(run, ParkStage::DirtyWait, cycle);
      break;
    case ParkStage::DirtyWait:
      if (!core_idle(core)) break;
      home.held_grant_lines.insert(run.last());
      h.home.start_evict(run.last(), 1, 1u, cycle);
      h.home.start_evict(kNextLine, 1, 1u, cycle);
      enter(run, ParkStage::EvictWait, cycle);
      break;
    case ParkStage::EvictWait:
      if (!h.home.line_idle(run.last()) || !h.home.line_idle(kNextLine)) break;
      for (uint64_t line : run.group) core.inject.push_back(store((line << 6) + 8 * word, 3, line + word));
      core.inject.push_back(fence());
      core.inject.push_back(store((kNextLine << 6) + 8 * word, 3, kNextLine + word));
      core.inject.push_back(fence());
      run.group_fence = core.counters.fences + 1;
      run.ordered_cycle = 0;
      enter(run, ParkStage::Ordered, cycle);
      break;
    case ParkStage::Ordered:
      if (!run.ordered_cycle || cycle < run.ordered_cycle + kLockSettle) break;
      home.storm_lines[0].assign(run.group.begin(), run.group.end() - 1);
      home.snoop_storm = true;
      run.parked_base = snoop_answer_figure.parked;
      enter(run, ParkStage::Park, cycle);
      break;
    case ParkStage::Park:
      if (snoop_answer_figure.parked - run.parked_base < lines - 1 && cycle < run.stage_cycle + kStageTimeout / 2)
        break;
      home.storm_lines[0].assign(1, run.last());
      home.held_grant_lines.erase(run.last());
      run.flooding = false;
      enter(run, ParkStage::Flood, cycle);
      break;
    case ParkStage::Flood: {
      // dirty snoops start once the last line's snoop is in, so they cannot hold it at the port
      bool last_in = false;
      for (auto& entry : port.snoops) last_in = last_in || (entry.second.accepted && entry.second.line == run.last());
      if (!run.flooding && (last_in || core.fences_done() >= run.group_fence)) {
        home.storm_lines[0] = run.dirty;
        home.storm_lines[0].insert(home.storm_lines[0].end(), kLastLineWeight, run.last());
        run.flooding = true;
      }
      if (core.fences_done() < run.group_fence) break;
      run.unlock_cycle = cycle;
      uint64_t parked = snoop_answer_figure.parked - run.parked_base;
      size_t outstanding = outstanding_on(h, run.group);
      run.most_parked = std::max(run.most_parked, parked);
      run.most_outstanding = std::max(run.most_outstanding, outstanding);
      if (parked >= lines && outstanding >= lines) run.full_rounds++;
      run.round_wait = run.wait_run;
      run.prefetch_cycle = 0;
      run.replayed_cycle = cycle;
      run.parked_lines.clear();
      for (auto& entry : port.snoops) {
        const SnoopRec& snoop = entry.second;
        bool in_group = std::find(run.group.begin(), run.group.end(), snoop.line) != run.group.end();
        if (snoop.accepted && !snoop.responded && in_group) run.parked_lines.insert(snoop.line);
      }
      enter(run, ParkStage::Unlocked, cycle);
      break;
    }
    case ParkStage::Unlocked:
      break;
    case ParkStage::End:
      if (!core_idle(core) || !port.snp.empty() || !port.snoops.empty()) break;
      run.longest_wait = std::max(run.longest_wait, run.round_wait);
      h.note("round " + std::to_string(run.round) + ": longest wait at the port after the unlock " +
             std::to_string(run.round_wait) + " cycles");
      if (++run.round == kParkRounds) {
        h.stop_stimulus = true;
        enter(run, ParkStage::Done, cycle);
        break;
      }
      enter(run, ParkStage::Dirty, cycle);
      break;
    default:
      break;
  }
}

TestConfig park_full_unlock(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 200000);
  config.max_cycles = 200000;
  auto run = std::make_shared<ParkRun>();
  for (int k = 0; k < kGroupLines; ++k) run->group.push_back(kGroupBase + 4 * static_cast<uint64_t>(k));
  for (int k = 0; k < kDirtyLines; ++k) run->dirty.push_back(kDirtyBase + 4 * static_cast<uint64_t>(k));

  config.setup = [run](Harness& h) {
    std::vector<uint64_t> own = run->group;
    own.insert(own.end(), run->dirty.begin(), run->dirty.end());
    own.push_back(kNextLine);
    add_private(h, 0, own);

    // the other harts keep their own lines busy
    auto traffic = std::make_shared<Traffic>();
    for (int c = 1; c < kCores; ++c) {
      traffic->own[c] = own_lines(c, kOwnLines);
      add_private(h, c, traffic->own[c]);
      h.cores[c].generator = traffic_generator(&h, traffic);
    }
    traffic->shared_rate = 0.0;
    for (Core& core : h.cores) core.flush_rate = 0.0;

    HomeConfig& home = h.home.config;
    home.min_latency = 1;
    home.max_latency = 4;
    home.snoop_lines = run->group;
    home.storm_core = 0;
    home.storm_depth = kStormDepth;
    home.storm_ready = false;
    home.nack_prefetch_lines = {kNextLine, run->last()};
    outbound(h, false, false);

    ParkRun* r = run.get();
    Harness* hp = &h;
    h.home.on_request = [r, hp](int core, int opcode, uint64_t line, uint64_t cycle) {
      bool unlocked = r->stage == ParkStage::Unlocked;
      if (core == 0 && line == kNextLine && opcode == kPrefetch && unlocked && !r->prefetch_cycle)
        r->prefetch_cycle = cycle;
      if (core != 0 || (opcode != kReadUnique && opcode != kUpgrade)) return;
      if (line == r->last() && r->stage == ParkStage::Ordered && !r->ordered_cycle) r->ordered_cycle = cycle;
      if (line == kNextLine && r->stage == ParkStage::Unlocked) {
        r->longest_gap = std::max(r->longest_gap, cycle - r->unlock_cycle);
        std::string prefetch = r->prefetch_cycle ? std::to_string(r->prefetch_cycle - r->unlock_cycle) : "none";
        hp->note("round " + std::to_string(r->round) + ": unlock at cycle " + std::to_string(r->unlock_cycle) +
                 ", last parked snoop answered " + std::to_string(r->replayed_cycle - r->unlock_cycle) +
                 " cycles later, next group's prefetch " + prefetch + ", its ordered request " +
                 std::to_string(cycle - r->unlock_cycle));
        hp->home.config.snoop_storm = false;
        enter(*r, ParkStage::End, cycle);
      }
    };
    h.home.on_snoop_response = [r](int core, const SnoopRec& snoop, int, int, uint64_t cycle) {
      if (core == 0 && r->stage == ParkStage::Unlocked && r->parked_lines.count(snoop.line) &&
          snoop.accept_cycle < r->unlock_cycle) {
        r->replayed_cycle = cycle;
        r->longest_replay = std::max(r->longest_replay, cycle - r->unlock_cycle);
      }
    };
  };
  config.every_cycle = [run](Harness& h, uint64_t cycle) {
    if (h.cores[0].running && !h.failed) park_step(h, *run, cycle);
  };
  config.finish = [run](Harness& h) {
    h.figure = "rounds " + std::to_string(run->round) + ", with every parking slot filled " +
               std::to_string(run->full_rounds) + ", most parked in one lock phase " +
               std::to_string(run->most_parked) +
               " (" + std::to_string(run->most_outstanding) + " outstanding at the unlock), longest wait at the port " +
               "after the unlock " + std::to_string(run->longest_wait) + " cycles, unlock to the last parked snoop's " +
               "answer " + std::to_string(run->longest_replay) + " cycles, unlock to the next group's first ordered " +
               "request " + std::to_string(run->longest_gap) + " cycles, wait limit " + std::to_string(kPortWaitLimit);
    if (run->round < kParkRounds) h.fail("rounds not finished: " + h.figure);
    if (run->longest_wait > kPortWaitLimit) h.fail("a snoop waited at the port past the limit: " + h.figure);
    if (run->full_rounds == 0) h.fail("the parking buffer was never full at an unlock: " + h.figure);
  };
  return config;
}

}  // namespace

std::vector<TestCase> snoop_stall_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"stall_both_stretches", 201, [] { return stall_test("stall_both_stretches", 201, true, true); }});
  tests.push_back({"stall_srsp_only", 202, [] { return stall_test("stall_srsp_only", 202, true, false); }});
  tests.push_back({"stall_wdat_only", 203, [] { return stall_test("stall_wdat_only", 203, false, true); }});
  tests.push_back({"snoop_all_dirty", 204, [] { return all_dirty("snoop_all_dirty", 204, false); }});
  tests.push_back({"snoop_all_dirty_stretches", 205, [] { return all_dirty("snoop_all_dirty_stretches", 205, true); }});
  tests.push_back(
      {"snoop_behind_writeback", 206, [] { return writeback_walk("snoop_behind_writeback", 206, false); }});
  tests.push_back({"park_full_unlock", 207, [] { return park_full_unlock("park_full_unlock", 207); }});
  tests.push_back({"snoop_offer_walk", 208, [] { return writeback_walk("snoop_offer_walk", 208, true); }});
  return tests;
}
