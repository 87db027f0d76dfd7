#include <algorithm>
#include <limits>
#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint32_t kWayEnable = 0x014;
constexpr uint32_t kRankCap = 0x018;
constexpr uint32_t kControl = 0x01c;
constexpr uint32_t kStatus = 0x020;

constexpr int kReadShared = 0;
constexpr int kReadUnique = 1;
constexpr int kUpgrade = 2;
constexpr int kPrefetch = 3;

constexpr uint64_t kLockedBase = 0x240000;
constexpr uint64_t kHeadBase = 0x2c0000;
constexpr uint64_t kWarmBase = 0x340000;
constexpr int kLockExtraSet = 8;
constexpr int kLockExtraLines = 6;
constexpr int kHeadSet = 9;
constexpr int kHeadFillers = 5;
constexpr int kHeadLines = 4;

constexpr uint64_t kGrantDelay = 300;
constexpr uint64_t kTriggerWait = 3000;

bool ordered(int opcode) { return opcode == kReadUnique || opcode == kUpgrade; }

uint32_t way_mask(int ways) { return (1u << ways) - 1; }

// cap, way disables one change at a time, then commit
void boot_ways(Harness& h, int core, int cap, int ways, bool commit) {
  Firmware& fw = h.firmware[core];
  fw.write(kRankCap, static_cast<uint32_t>(cap));
  fw.wait_done();
  for (int enabled = kL1Ways - 1; enabled >= ways; --enabled) {
    fw.write(kWayEnable, way_mask(enabled));
    fw.wait_done();
    fw.read(kWayEnable, way_mask(enabled), 0xffu);
  }
  fw.read(kStatus, (static_cast<uint32_t>(cap) << 8) | 0x6u, 0xf0fu);
  if (commit) {
    fw.write(kControl, 1);
    fw.read(kStatus, 0x2u, 0xfu);
  }
}

// fill into a set whose enabled ways a waiting group holds locked

enum class FillStage { Dirty, DirtyFence, Group, Trigger, LoadFence, Unlocked, Reload, RoundEnd, Done };

struct FillRun {
  std::vector<uint64_t> group;
  uint64_t contended = 0;
  uint64_t loaded = 0;
  FillStage stage = FillStage::Dirty;
  int round = 0;
  int rounds = 6;
  uint64_t group_cycle = 0;
  uint64_t reload_cycle = 0;

  // request port and notices of core 0
  bool ordered_seen = false;
  std::vector<uint64_t> read_shared;
  std::vector<uint64_t> notices;

  // rounds whose fill came while the group waited
  uint64_t window_cycle = 0;
  int window_rounds = 0;
  int missed_rounds = 0;
};

bool core_idle(const Core& core) { return core.rob.empty() && core.fences_waiting.empty() && !core.pending; }

Generator fill_generator(Harness* h, std::shared_ptr<FillRun> run) {
  return [h, run](int, Instr& out) {
    FillRun& r = *run;
    Core& core = h->cores[0];
    uint64_t word = static_cast<uint64_t>(r.round % 8);
    switch (r.stage) {
      case FillStage::Dirty:
        // dirty the loaded line first, so the group evicts it and the later fill must bring the written bytes back
        out = store((r.loaded << 6) + 8 * word, 3, (r.loaded << 8) + static_cast<uint64_t>(r.round));
        r.stage = FillStage::DirtyFence;
        return true;
      case FillStage::DirtyFence:
        out = fence();
        r.stage = FillStage::Group;
        return true;
      case FillStage::Group:
        if (!core_idle(core)) return false;
        r.ordered_seen = false;
        r.window_cycle = 0;
        r.group_cycle = h->cycle;
        out = store((r.group[0] << 6) + 8 * word, 3, r.group[0] + 16 * word);
        for (size_t i = 1; i < r.group.size(); ++i)
          core.inject.push_back(store((r.group[i] << 6) + 8 * word, 3, r.group[i] + 16 * word));
        core.inject.push_back(store((r.contended << 6) + 8 * word, 3, (r.contended << 4) + word));
        r.stage = FillStage::Trigger;
        return true;
      case FillStage::Trigger:
        if (r.ordered_seen) {
          out = load((r.loaded << 6) + 8 * word);
          r.stage = FillStage::LoadFence;
          return true;
        }
        if (h->cycle < r.group_cycle + kTriggerWait) return false;
        r.missed_rounds++;
        out = fence();
        r.stage = FillStage::RoundEnd;
        return true;
      case FillStage::LoadFence:
        out = fence();
        r.stage = FillStage::Unlocked;
        return true;
      case FillStage::Unlocked:
        if (!core_idle(core)) return false;
        r.reload_cycle = h->cycle;
        out = load((r.loaded << 6) + 8 * ((word + 1) % 8));
        r.stage = FillStage::Reload;
        return true;
      case FillStage::Reload:
        out = fence();
        r.stage = FillStage::RoundEnd;
        return true;
      case FillStage::RoundEnd: {
        if (!core_idle(core)) return false;
        if (r.reload_cycle && r.window_cycle) {
          bool noticed = false;
          for (uint64_t at : r.notices) noticed = noticed || at >= r.window_cycle;
          bool missed_again = false;
          for (uint64_t at : r.read_shared) missed_again = missed_again || at >= r.reload_cycle;
          std::string round = "round " + std::to_string(r.round) + ": ";
          if (!noticed) h->fail(round + "no notice for line " + hex(r.loaded) + " after its fill into the locked set");
          if (!missed_again)
            h->fail(round + "line " + hex(r.loaded) + " hit after the unlock, so the fill into the locked set allocated");
          r.window_rounds++;
        }
        r.reload_cycle = 0;
        r.notices.clear();
        r.read_shared.clear();
        if (++r.round >= r.rounds) {
          r.stage = FillStage::Done;
          h->stop_stimulus = true;
          return false;
        }
        r.stage = FillStage::Dirty;
        return false;
      }
      default:
        return false;
    }
  };
}

// ways is 8 at the largest cap, or 1 after the cap was lowered to the sets and seven ways disabled
TestConfig fill_all_locked(const std::string& name, uint64_t seed, int ways) {
  auto run = std::make_shared<FillRun>();
  const uint64_t sets = static_cast<uint64_t>(kL1Sets);
  const uint64_t modulus = sets * static_cast<uint64_t>(ways);
  for (int k = 0; k < ways; ++k) run->group.push_back(kLockedBase + sets * static_cast<uint64_t>(k));

  // the waiting line takes the highest rank; when the set's lines already fill a group it is the last of them.
  // lines of lower rank in other sets lengthen the lock phase before it, so a snoop can take it in between
  int extra = std::min(kLockExtraLines, kGroupLines - 1 - ways);
  if (extra >= 0) {
    for (int j = 0; j < extra; ++j) run->group.push_back(kLockedBase + static_cast<uint64_t>(kLockExtraSet + j));
    run->contended = kLockedBase + modulus - 1;
  } else {
    run->contended = run->group.back();
    run->group.pop_back();
  }
  run->loaded = kLockedBase + modulus;

  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 40000;
  config.max_cycles = 120000;
  config.active_cores = 0x3;
  if (ways < kL1Ways) {
    int cap = log2_of(sets);
    config.boot = [cap, ways](Harness& h, int core) { boot_ways(h, core, cap, core == 0 ? ways : kL1Ways, true); };
  }

  config.setup = [run](Harness& h) {
    h.home.config.min_latency = 1;
    h.home.config.max_latency = 1;
    h.home.config.req_ready = 1.0;
    h.home.config.srsp_ready = 1.0;
    h.home.config.wdat_ready = 1.0;
    h.home.config.valid_gap = 0.0;
    h.home.config.slow_lines = {run->contended};
    h.home.config.slow_extra = kGrantDelay;
    h.home.config.nack_prefetch_lines = {run->contended};

    std::vector<uint64_t> own = run->group;
    own.push_back(run->loaded);
    h.checker.add_lines(Pool::Private, own);
    for (uint64_t line : own) h.checker.private_owner[line] = 0;
    h.checker.add_lines(Pool::Shared, {run->contended});

    h.cores[0].generator = fill_generator(&h, run);
    h.cores[0].flush_rate = 0.0;
    h.cores[0].load_port_rate = 1.0;

    // core 1 reads the waiting line, so core 0 keeps losing it to S. The home Nacks core 0's prefetches of
    // that line, because a lock would otherwise wait for its prefetch and never send the ordered request
    std::vector<Instr> reads;
    for (uint64_t word = 0; word < 8; ++word) {
      reads.push_back(load((run->contended << 6) + 8 * word));
      reads.back().issue_delay = 6;
    }
    auto index = std::make_shared<size_t>(0);
    h.cores[1].generator = [reads, index, run](int, Instr& out) {
      if (run->stage == FillStage::Done) return false;
      out = reads[(*index)++ % reads.size()];
      return true;
    };
    h.cores[1].flush_rate = 0.0;

    h.home.on_request = [run](int core, int opcode, uint64_t line, uint64_t cycle) {
      if (core != 0) return;
      if (line == run->contended && ordered(opcode) && run->stage == FillStage::Trigger) run->ordered_seen = true;
      if (line == run->loaded && opcode == kReadShared) run->read_shared.push_back(cycle);
    };
  };

  // the fill must deliver the load's data before its notice
  config.on_notice = [run](Harness& h, int core, uint64_t line) {
    if (core != 0 || line != run->loaded) return;
    run->notices.push_back(h.cycle);
    for (const Instr& instr : h.cores[0].rob)
      if (instr.kind == Kind::Load && (instr.addr >> 6) == line && instr.in_flight)
        h.fail("notice for line " + hex(line) + " while a load of it still waits for its data");
  };

  // a grant of the loaded line counts when the group's ordered request is still waiting for its own grant
  config.every_cycle = [run](Harness& h, uint64_t cycle) {
    if (!run->ordered_seen || run->window_cycle) return;
    Port& port = h.home.ports[0];
    bool waiting = false;
    for (auto& entry : port.txns)
      if (entry.second.line == run->contended && ordered(entry.second.opcode) && !entry.second.granted) waiting = true;
    for (auto& entry : port.txns) {
      const BlockTxn& txn = entry.second;
      if (txn.line != run->loaded || txn.opcode != kReadShared || !txn.granted) continue;
      if (waiting) {
        run->window_cycle = cycle;
        h.cover["load fill while the group held every way of its set"]++;
      }
    }
  };

  config.finish = [run](Harness& h) {
    h.figure = "rounds " + std::to_string(run->round) + ", fills into the locked set " +
               std::to_string(run->window_rounds) + ", rounds without an ordered request " +
               std::to_string(run->missed_rounds) + ", notices at core 0 " + std::to_string(h.cores[0].counters.notices);
    if (run->stage != FillStage::Done) h.fail("core 0 did not finish its rounds: " + h.figure);
    if (run->window_rounds == 0) h.fail("no load fill arrived while the group held every way of its set: " + h.figure);
  };
  return config;
}

// prefetches for the next group against the head group's ordered requests in narrow mode

struct HeadRun {
  std::vector<uint64_t> fillers;
  std::vector<uint64_t> heads;
  int round = 0;
  bool done = false;
  std::map<uint64_t, int> fetches;
  int most = 0;
  uint64_t worst_line = 0;
  int worst_round = -1;
  uint64_t ordered_requests = 0;
  uint64_t prefetches = 0;
  int counted_from = 0;
  std::vector<uint64_t> warm;
  bool warm_sent = false;
  bool warmed = false;
  bool changed = false;
};

// narrow from reset with seven ways, or group mode until a cap change and a way disable. In the second
// the way walk holds the write-back buffers while the set's other lines are dirty, so fills there can
// take only its clean ways
TestConfig prefetch_head_group(const std::string& name, uint64_t seed, bool change) {
  auto run = std::make_shared<HeadRun>();
  const uint64_t sets = static_cast<uint64_t>(kL1Sets);
  for (int k = 0; k < kHeadFillers + kHeadLines; ++k) {
    uint64_t line = kHeadBase + static_cast<uint64_t>(kHeadSet) + sets * static_cast<uint64_t>(k);
    (k < kHeadFillers ? run->fillers : run->heads).push_back(line);
  }
  if (change)
    for (uint64_t i = 0; i < sets * kL1Ways; ++i) run->warm.push_back(kWarmBase + i);

  // seven ways give M of sets x 4, which every hart takes as its cap
  const int cap = log2_of(sets) + 2;
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = change ? 12000 : 14000;
  config.max_cycles = 100000;
  config.commit_mask = 0xe;
  config.active_cores = 0x7;
  if (!change) {
    config.boot = [cap](Harness& h, int core) { boot_ways(h, core, cap, core == 0 ? kL1Ways - 1 : kL1Ways, core != 0); };
  } else {
    run->counted_from = std::numeric_limits<int>::max();
    config.boot = [](Harness& h, int core) { h.boot_firmware(core, true); };

    // the change starts once core 0 has dirtied a cache worth of lines
    config.every_cycle = [cap, run](Harness& h, uint64_t) {
      if (!run->warmed || run->changed) return;
      run->changed = true;
      run->counted_from = run->round + 1;
      for (int c = 0; c < kCores; ++c) {
        h.firmware[c].write(kRankCap, static_cast<uint32_t>(cap));
        h.firmware[c].wait_done();
      }
      h.firmware[0].write(kWayEnable, way_mask(kL1Ways - 1));
      h.firmware[0].wait_done([&h](uint32_t, bool) {
        h.cover["way disabled in mid-stream"]++;
        for (int c = 1; c < kCores; ++c) h.firmware[c].write(kControl, 1);
      });
      h.firmware[0].read(kStatus, (static_cast<uint32_t>(cap) << 8) | 0x6u, 0xf0fu);
    };
  }

  config.setup = [run](Harness& h) {
    // one-cycle messages until the first round
    h.home.config.min_latency = 1;
    h.home.config.max_latency = 1;
    h.home.config.grant_shared_rate = 0.5;
    std::vector<uint64_t> own = run->fillers;
    own.insert(own.end(), run->warm.begin(), run->warm.end());
    h.checker.add_lines(Pool::Private, own);
    for (uint64_t line : own) h.checker.private_owner[line] = 0;
    h.checker.add_lines(Pool::Shared, run->heads);

    // in each round core 0 dirties its fillers, then stores once to each contended line with loads of the
    // fillers in between
    auto stage = std::make_shared<int>(0);
    h.cores[0].generator = [&h, run, stage](int, Instr& out) {
      Core& core = h.cores[0];
      if (run->done) return false;
      if (*stage == 0) {
        if (!core_idle(core)) return false;
        if (!run->warm.empty() && !run->warm_sent) {
          for (uint64_t line : run->warm) core.inject.push_back(store(line << 6, 3, line));
          core.inject.push_back(fence());
          run->warm_sent = true;
          *stage = 1;
          return false;
        }
        if (!run->warmed) {
          h.home.config.min_latency = 6;
          h.home.config.max_latency = 20;
          run->warmed = true;
        }
        if (h.stop_stimulus) {
          run->done = true;
          return false;
        }
        run->round++;
        run->fetches.clear();
        uint64_t word = static_cast<uint64_t>(run->round % 8);
        for (uint64_t filler : run->fillers) core.inject.push_back(store((filler << 6) + 8 * word, 3, filler + word));
        for (uint64_t line : run->heads) {
          for (uint64_t filler : run->fillers) core.inject.push_back(load((filler << 6) + 8 * word));
          core.inject.push_back(store((line << 6) + 8 * word));
        }
        core.inject.push_back(fence());
        *stage = 1;
        return false;
      }
      if (core.inject.empty()) *stage = 0;
      return false;
    };
    h.cores[0].flush_rate = 0.0;

    // core 1 writes the same lines, core 2 reads them
    std::vector<Instr> writes;
    std::vector<Instr> reads;
    for (uint64_t word = 0; word < 8; ++word)
      for (uint64_t line : run->heads) {
        writes.push_back(store((line << 6) + 8 * ((word + 3) % 8)));
        writes.back().sta_delay = 8;
        reads.push_back(load((line << 6) + 8 * word));
        reads.back().issue_delay = 10;
      }
    auto write_index = std::make_shared<size_t>(0);
    auto read_index = std::make_shared<size_t>(0);
    h.cores[1].generator = [writes, write_index, run](int, Instr& out) {
      if (run->done) return false;
      out = writes[(*write_index)++ % writes.size()];
      return true;
    };
    h.cores[2].generator = [reads, read_index, run](int, Instr& out) {
      if (run->done) return false;
      out = reads[(*read_index)++ % reads.size()];
      return true;
    };
    for (int c = 1; c < 3; ++c) h.cores[c].flush_rate = 0.0;

    h.home.on_request = [&h, run](int core, int opcode, uint64_t line, uint64_t) {
      if (core != 0 || opcode == kReadShared || opcode > kPrefetch) return;
      bool head = false;
      for (uint64_t candidate : run->heads) head = head || candidate == line;
      if (!head || run->round < run->counted_from) return;
      if (opcode == kPrefetch)
        run->prefetches++;
      else
        run->ordered_requests++;
      int count = ++run->fetches[line];
      if (count > run->most) {
        run->most = count;
        run->worst_line = line;
        run->worst_round = run->round;
      }
      if (count > 2)
        h.fail("line " + hex(line) + " fetched " + std::to_string(count) + " times by core 0 in round " +
               std::to_string(run->round));
    };
  };
  config.finish = [run, change](Harness& h) {
    h.figure = "rounds " + std::to_string(run->round) + ", most fetches of one head line in a round " +
               std::to_string(run->most) + " (line " + hex(run->worst_line) + ", round " + std::to_string(run->worst_round) +
               "), ordered requests " + std::to_string(run->ordered_requests) +
               ", prefetches " + std::to_string(run->prefetches);
    if (run->ordered_requests == 0) h.fail("no ordered request for a head line: " + h.figure);
    if (change && h.cover["way disabled in mid-stream"] == 0) h.fail("the way disable never completed: " + h.figure);
  };
  return config;
}

}  // namespace

std::vector<TestCase> lock_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"fill_all_locked", 64, [] { return fill_all_locked("fill_all_locked", 64, kL1Ways); }});
  tests.push_back({"fill_all_locked_one_way", 65, [] { return fill_all_locked("fill_all_locked_one_way", 65, 1); }});
  tests.push_back({"prefetch_head_group", 66, [] { return prefetch_head_group("prefetch_head_group", 66, false); }});
  tests.push_back(
      {"prefetch_head_group_change", 67, [] { return prefetch_head_group("prefetch_head_group_change", 67, true); }});
  return tests;
}
