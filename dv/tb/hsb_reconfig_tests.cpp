#include <algorithm>
#include <cstdio>
#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kMode = 0x008;
constexpr uint32_t kDrainTimer = 0x00c;
constexpr uint32_t kWatermark = 0x010;
constexpr uint32_t kWayEnable = 0x014;
constexpr uint32_t kRankCap = 0x018;
constexpr uint32_t kControl = 0x01c;
constexpr uint32_t kStatus = 0x020;
constexpr uint32_t kEpoch = 0x024;
constexpr uint32_t kCntGroup = 0x04c;
constexpr uint32_t kCntLock = 0x050;
constexpr uint32_t kCntPark = 0x054;

constexpr uint32_t kBusy = 0x1;
constexpr uint32_t kDone = 0x2;
constexpr uint32_t kDrained = 0x10;
constexpr uint32_t kWalked = 0x20;
constexpr uint32_t kNarrow = 0x4;
constexpr uint32_t kError = 0x8;
constexpr uint32_t kStatusFields = 0xf3f;
constexpr uint32_t kAll = 0xffffffffu;
constexpr uint32_t kWatermarkReset = static_cast<uint32_t>(kSbEntries * 3 / 4);
constexpr uint32_t kStatusReset = (static_cast<uint32_t>(kMaxRankLog2) << 8) | kNarrow;

constexpr uint64_t kChangeLimit = 2000;
constexpr uint64_t kGoAheadLimit = 40;
constexpr uint64_t kStepLimit = 60000;
constexpr uint64_t kModulus = static_cast<uint64_t>(kL1Sets) * kL1Ways;
constexpr uint64_t kSharedBase = 0x70000;
constexpr uint64_t kRegionBase = 0x200000;
constexpr uint64_t kRegionStride = 0x10000;
constexpr uint64_t kUntouchedBase = 0x380000;
constexpr int kRegionLines = kL1Sets * kL1Ways;

// modulus bookkeeping
int ways_log2(uint32_t mask) {
  int ways = 0;
  for (int w = 0; w < kL1Ways; ++w) ways += (mask >> w) & 1;
  int bits = 0;
  while ((2 << bits) <= ways) ++bits;
  return bits;
}

int modulus_log2(uint32_t ways, int cap) { return std::min(log2_of(kL1Sets) + ways_log2(ways), cap); }

int newly_disabled(uint32_t from, uint32_t to) {
  int count = 0;
  for (int w = 0; w < kL1Ways; ++w) count += ((from >> w) & 1) && !((to >> w) & 1);
  return count;
}

std::string core_name(int core) { return "core " + std::to_string(core) + ": "; }

struct BlockState {
  uint32_t ways = 0xff;
  int cap = kMaxRankLog2;
  int epoch = 0;
  bool narrow = true;
  bool busy = false;
  bool done = false;
  int previous = kMaxRankLog2;
  int modulus() const { return modulus_log2(ways, cap); }
  uint32_t status() const {
    return (static_cast<uint32_t>(modulus()) << 8) | (narrow ? kNarrow : 0) | (done ? kDone | kDrained | kWalked : 0) | (busy ? kBusy : 0);
  }
};

struct ChangeTime {
  std::string kind;
  int core = 0;
  uint64_t written = 0;
  uint64_t done = 0;
};

using Poll = std::function<bool(Harness&)>;

// firmware model: steps that run one after another, each polled every cycle until it returns true
struct Plan {
  std::array<BlockState, kCores> blocks;
  std::array<BlockState, kCores> planned;
  std::deque<std::pair<std::string, Poll>> steps;
  std::string current;
  uint64_t step_start = 0;
  bool finished = false;
  bool enforce_limit = false;
  std::vector<ChangeTime> changes;
  std::array<size_t, kCores> change_index{};
  std::array<uint32_t, kCores> group_base{};
  std::array<uint32_t, kCores> group_last{};
  std::function<void(Harness&, int)> on_written;

  void add(const std::string& name, Poll poll) { steps.push_back({name, poll}); }

  void run(Harness& h) {
    bool running = false;
    for (const Core& core : h.cores) running = running || core.running;
    if (!running || finished || h.failed) return;
    while (!steps.empty()) {
      if (current != steps.front().first) {
        current = steps.front().first;
        step_start = h.cycle;
      }
      if (h.cycle - step_start > kStepLimit) {
        h.fail("firmware step \"" + current + "\" did not finish in " + std::to_string(kStepLimit) + " cycles");
        return;
      }
      if (!steps.front().second(h)) return;
      steps.pop_front();
      current.clear();
    }
    finished = true;
  }

  uint64_t worst(const std::string& kind) const {
    const ChangeTime* change = worst_change(kind);
    return change ? change->done - change->written : 0;
  }

  const ChangeTime* worst_change(const std::string& kind) const {
    const ChangeTime* found = nullptr;
    for (const ChangeTime& change : changes)
      if (change.kind == kind && change.done && (!found || change.done - change.written > found->done - found->written))
        found = &change;
    return found;
  }

  std::string figures(const Harness& h) const {
    std::string text;
    for (const char* kind : {"modulus change", "way disable", "way enable", "repeated write"}) {
      int count = 0;
      for (const ChangeTime& change : changes) count += change.kind == kind && change.done;
      const ChangeTime* change = worst_change(kind);
      if (!change) continue;
      text += std::string(text.empty() ? "" : ", ") + kind + " " + h.change_breakdown(change->core, change->written, change->done) +
              " of " + std::to_string(count);
    }
    return text.empty() ? "no change measured" : "worst write to done: " + text;
  }

  // every change, one note each, for the log
  void note_all(Harness& h) const {
    for (const ChangeTime& change : changes)
      if (change.done)
        h.note(core_name(change.core) + change.kind + " written at cycle " + std::to_string(change.written) + ": " +
               h.change_breakdown(change.core, change.written, change.done));
  }
};

bool firmware_idle(Harness& h, uint32_t mask) {
  for (int c = 0; c < kCores; ++c)
    if ((mask >> c) & 1 && !h.firmware[c].idle()) return false;
  return true;
}

void apb_write(Firmware& fw, uint32_t addr, uint32_t data, bool expect_error, std::function<void(uint32_t, bool)> done) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.expect_error = expect_error;
  op.done = done;
  fw.ops.push_back(op);
}

// status checks while a change runs and once it is done
void check_status(Harness& h, const BlockState& block, int core, uint32_t status) {
  bool busy = status & kBusy;
  bool done = status & kDone;
  int modulus = static_cast<int>((status >> 8) & 0xf);
  if (busy && done) h.fail(core_name(core) + "STATUS " + hex(status) + " shows busy and done together");
  if (((status & kNarrow) != 0) != block.narrow)
    h.fail(core_name(core) + "STATUS " + hex(status) + " narrow bit, expected " + (block.narrow ? "set" : "clear"));
  if (status & kError) h.fail(core_name(core) + "STATUS " + hex(status) + " shows an L2 protocol error");
  if (block.busy) {
    if (!busy && !done) h.fail(core_name(core) + "STATUS " + hex(status) + " neither busy nor done after an accepted change");
    if (modulus != block.modulus() && (busy ? modulus != block.previous : true))
      h.fail(core_name(core) + "STATUS " + hex(status) + " shows M 2^" + std::to_string(modulus) + ", expected 2^" +
             std::to_string(block.modulus()) + (busy ? " or 2^" + std::to_string(block.previous) : ""));
  } else if ((status & kStatusFields) != block.status()) {
    h.fail(core_name(core) + "STATUS " + hex(status) + ", expected " + hex(block.status()));
  }
}

void read_status(Harness& h, std::shared_ptr<Plan> plan, int core) {
  Harness* hp = &h;
  h.firmware[core].read_any(kStatus, [hp, plan, core](uint32_t value, bool) { check_status(*hp, plan->blocks[core], core, value); });
}

// every register that a refused write could change
void readback(Harness& h, std::shared_ptr<Plan> plan, int core) {
  Firmware& fw = h.firmware[core];
  const BlockState& block = plan->blocks[core];
  fw.read(kMode, 2, kAll);
  fw.read(kDrainTimer, 64, kAll);
  fw.read(kWatermark, kWatermarkReset, kAll);
  fw.read(kWayEnable, block.ways, kAll);
  fw.read(kRankCap, static_cast<uint32_t>(block.cap), kAll);
  fw.read(kEpoch, static_cast<uint32_t>(block.epoch), kAll);
  read_status(h, plan, core);
}

// accepted writes of a way mask or a cap on the cores of mask, then polls until each reports done
void change(std::shared_ptr<Plan> plan, uint32_t mask, uint32_t addr, std::array<uint32_t, kCores> values,
            const std::string& kind, bool watch_groups = false) {
  for (int c = 0; c < kCores; ++c) {
    if (!((mask >> c) & 1)) continue;
    if (addr == kWayEnable) plan->planned[c].ways = values[c];
    else plan->planned[c].cap = static_cast<int>(values[c]);
  }
  auto pending = std::make_shared<int>(-1);
  plan->add(kind + " write", [plan, mask, addr, values, kind, pending, watch_groups](Harness& h) {
    if (*pending < 0) {
      *pending = 0;
      for (int c = 0; c < kCores; ++c) {
        if (!((mask >> c) & 1)) continue;
        BlockState& block = plan->blocks[c];
        block.previous = block.modulus();
        if (addr == kWayEnable) block.ways = values[c] & 0xff;
        else block.cap = static_cast<int>(values[c] & 0xf);
        block.epoch = (block.epoch + 1) & 3;
        block.narrow = block.narrow || block.modulus() != block.previous;
        block.busy = true;
        block.done = false;
        plan->change_index[c] = plan->changes.size();
        plan->changes.push_back({kind, c, 0, 0});
        Firmware& fw = h.firmware[c];
        if (watch_groups)
          fw.read_any(kCntGroup, [plan, c](uint32_t value, bool) { plan->group_base[c] = plan->group_last[c] = value; });
        ++*pending;
        Harness* hp = &h;
        size_t index = plan->changes.size() - 1;
        apb_write(fw, addr, values[c], false, [plan, index, pending, hp, c](uint32_t, bool) {
          plan->changes[index].written = hp->cycle;
          --*pending;
          if (plan->on_written) plan->on_written(*hp, c);
        });
      }
      return false;
    }
    return *pending == 0;
  });

  auto seen = std::make_shared<std::array<bool, kCores>>();
  plan->add(kind + " done", [plan, mask, seen, watch_groups](Harness& h) {
    bool all = true;
    for (int c = 0; c < kCores; ++c) {
      if (!((mask >> c) & 1) || (*seen)[c]) continue;
      all = false;
      Firmware& fw = h.firmware[c];
      if (!fw.idle()) continue;
      if (watch_groups)
        fw.read_any(kCntGroup, [plan, c](uint32_t value, bool) { plan->group_last[c] = value; });
      Harness* hp = &h;
      fw.read_any(kStatus, [plan, seen, hp, c, watch_groups](uint32_t status, bool) {
        BlockState& block = plan->blocks[c];
        check_status(*hp, block, c, status);

        // a group written while busy is of the old epoch, because new-epoch lock phases wait for done
        if (watch_groups && (status & kBusy) && plan->group_last[c] != plan->group_base[c])
          hp->cover["old-epoch group written while a change was busy"]++;
        if (!(status & kDone) || (status & kBusy)) return;
        ChangeTime& time = plan->changes[plan->change_index[c]];
        time.done = hp->cycle;
        block.busy = false;
        block.done = true;
        (*seen)[c] = true;
        uint64_t elapsed = time.done - time.written;
        if (plan->enforce_limit && elapsed > kChangeLimit)
          hp->fail_last(core_name(c) + time.kind + " took " + hp->change_breakdown(c, time.written, time.done) +
                        " from the write to done");
        Firmware& fw = hp->firmware[c];
        fw.read(kEpoch, static_cast<uint32_t>(block.epoch), kAll);
        fw.read(kWayEnable, block.ways, kAll);
        fw.read(kRankCap, static_cast<uint32_t>(block.cap), kAll);
      });
    }
    return all && firmware_idle(h, mask);
  });
}

void commit(std::shared_ptr<Plan> plan, uint32_t mask) {
  for (int c = 0; c < kCores; ++c)
    if ((mask >> c) & 1) plan->planned[c].narrow = false;
  auto queued = std::make_shared<bool>(false);
  plan->add("commit", [plan, mask, queued](Harness& h) {
    if (!*queued) {
      *queued = true;
      for (int c = 0; c < kCores; ++c) {
        if (!((mask >> c) & 1)) continue;
        plan->blocks[c].narrow = false;
        h.firmware[c].write(kControl, 1);
        read_status(h, plan, c);
      }
      return false;
    }
    return firmware_idle(h, mask);
  });
}

void action(std::shared_ptr<Plan> plan, const std::string& name, std::function<void(Harness&)> body) {
  plan->add(name, [body](Harness& h) {
    body(h);
    return true;
  });
}

void wait_cycles(std::shared_ptr<Plan> plan, uint64_t cycles) {
  auto until = std::make_shared<uint64_t>(0);
  plan->add("wait " + std::to_string(cycles) + " cycles", [until, cycles](Harness& h) {
    if (!*until) *until = h.cycle + cycles;
    return h.cycle >= *until;
  });
}

void wait_idle(std::shared_ptr<Plan> plan, uint32_t mask) {
  plan->add("firmware idle", [mask](Harness& h) { return firmware_idle(h, mask); });
}

// steps 2 to 6 of the firmware procedure for new way masks and a new system cap
void procedure(std::shared_ptr<Plan> plan, std::array<uint32_t, kCores> ways, int cap, uint32_t commit_mask = 0xf,
               bool watch_groups = false) {
  std::array<uint32_t, kCores> caps;
  caps.fill(static_cast<uint32_t>(cap));
  int cap_now = plan->planned[0].cap;
  if (cap < cap_now) change(plan, 0xf, kRankCap, caps, "modulus change", watch_groups);
  uint32_t changed = 0;
  bool disables = false;
  for (int c = 0; c < kCores; ++c) {
    if (ways[c] == plan->planned[c].ways) continue;
    changed |= 1u << c;
    disables = disables || newly_disabled(plan->planned[c].ways, ways[c]) > 0;
  }
  if (changed) change(plan, changed, kWayEnable, ways, disables ? "way disable" : "way enable", watch_groups);
  if (cap > cap_now) change(plan, 0xf, kRankCap, caps, "modulus change", watch_groups);
  commit(plan, commit_mask);
}

// boot: reset values, the system cap, done, then COMMIT
void poll_done(Harness& h, int core, uint64_t deadline, std::function<void(uint32_t)> then) {
  Harness* hp = &h;
  h.firmware[core].read_any(kStatus, [hp, core, deadline, then](uint32_t status, bool) {
    if ((status & kDone) && !(status & kBusy)) {
      then(status);
      return;
    }
    if (hp->cycle > deadline) {
      hp->fail(core_name(core) + "change not done at boot, STATUS " + hex(status));
      return;
    }
    poll_done(*hp, core, deadline, then);
  });
}

void boot_block(Harness& h, std::shared_ptr<Plan> plan, int core, int cap, bool commit_now) {
  Firmware& fw = h.firmware[core];
  BlockState& block = plan->blocks[core];
  block = BlockState{};
  fw.read(kId, 0x48530100u, kAll);
  fw.read(kStatus, kStatusReset, kAll);
  fw.read(kEpoch, 0, kAll);
  fw.read(kWayEnable, 0xff, kAll);
  fw.read(kRankCap, static_cast<uint32_t>(kMaxRankLog2), kAll);
  fw.write(kRankCap, static_cast<uint32_t>(cap));
  block.previous = block.modulus();
  block.cap = cap;
  block.epoch = 1;
  block.done = true;
  Harness* hp = &h;
  poll_done(h, core, h.cycle + 5000, [hp, plan, core, commit_now](uint32_t status) {
    BlockState& state = plan->blocks[core];
    check_status(*hp, state, core, status);
    Firmware& firmware = hp->firmware[core];
    firmware.read(kEpoch, 1, kAll);
    if (!commit_now) return;
    firmware.write(kControl, 1);
    state.narrow = false;
    firmware.read(kStatus, state.status(), kAll);
  });
}

// store, load and fence mix over shared and per-core lines, after an optional fill of each core's region
struct Mix {
  std::vector<uint64_t> shared;
  std::array<std::vector<uint64_t>, kCores> own;
  std::array<std::vector<uint64_t>, kCores> fill;
  std::array<size_t, kCores> fill_next{};
  std::array<bool, kCores> active{};
  double load_rate = 0.3;
  double shared_rate = 0.5;
  double burst_rate = 0.05;
  double fence_rate = 0.005;
  int max_delay = 4;
  std::array<int, kCores> burst_left{};
  std::array<int, kCores> burst_step{};
  std::array<std::vector<uint64_t>, kCores> burst_lines;

  bool filled(int core) const { return fill_next[core] >= fill[core].size(); }
};

Generator mix_generator(Harness* h, std::shared_ptr<Mix> mix) {
  return [h, mix](int core, Instr& out) {
    Random& rng = h->cores[core].rng;
    if (!mix->active[core]) return false;
    if (!mix->filled(core)) {
      out = store(mix->fill[core][mix->fill_next[core]++] << 6, 3, rng.next());
      return true;
    }
    bool use_shared = !mix->shared.empty() && (mix->own[core].empty() || rng.chance(mix->shared_rate));
    const std::vector<uint64_t>& lines = use_shared ? mix->shared : mix->own[core];
    if (lines.empty()) return false;

    // bursts cycling over a few lines build groups
    if (mix->burst_left[core] == 0 && rng.chance(mix->burst_rate)) {
      mix->burst_lines[core].clear();
      int count = rng.range(2, 6);
      for (int i = 0; i < count; ++i) mix->burst_lines[core].push_back(lines[rng.below(lines.size())]);
      mix->burst_left[core] = rng.range(6, 24);
      mix->burst_step[core] = 0;
    }
    if (mix->burst_left[core] > 0) {
      mix->burst_left[core]--;
      const std::vector<uint64_t>& burst = mix->burst_lines[core];
      uint64_t step = static_cast<uint64_t>(mix->burst_step[core]++);
      out = store((burst[step % burst.size()] << 6) + 8 * ((step / burst.size()) % 8), 3, rng.next());
      out.sta_delay = rng.range(0, mix->max_delay);
      out.std_delay = rng.range(0, mix->max_delay);
      return true;
    }
    if (rng.chance(mix->fence_rate)) {
      out = fence();
      return true;
    }
    uint64_t line = lines[rng.below(lines.size())];
    int size = use_shared ? 3 : rng.range(0, 3);
    uint64_t addr = (line << 6) + (rng.below(64) & ~((1ull << size) - 1));
    if (rng.chance(mix->load_rate)) {
      out = load(addr, rng.chance(0.7) ? size : 3);
      if (out.size == 3) out.addr &= ~7ull;
      return true;
    }
    out = store(addr, size, rng.next());
    out.sta_delay = rng.range(0, mix->max_delay);
    out.std_delay = rng.range(0, mix->max_delay);
    return true;
  };
}

std::vector<uint64_t> shared_lines() {
  std::vector<uint64_t> lines;
  for (int i = 0; i < 16; ++i)
    lines.push_back(kSharedBase + static_cast<uint64_t>(i % 4) + kModulus * static_cast<uint64_t>(i / 4) +
                    (i >= 8 ? 37 * static_cast<uint64_t>(i) : 0));
  return lines;
}

std::vector<uint64_t> region(int core, int count) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; ++i) lines.push_back(kRegionBase + kRegionStride * static_cast<uint64_t>(core) + static_cast<uint64_t>(i));
  return lines;
}

// shared pool on every core, a private region per core, optionally stored once line by line first
void standard_mix(Harness& h, std::shared_ptr<Mix> mix, int region_lines, bool fill_region, uint32_t active = 0xf) {
  mix->shared = shared_lines();
  h.checker.add_lines(Pool::Shared, mix->shared);
  for (int c = 0; c < kCores; ++c) {
    mix->active[c] = (active >> c) & 1;
    mix->own[c] = region(c, region_lines);
    if (fill_region) mix->fill[c] = mix->own[c];
    h.checker.add_lines(Pool::Private, mix->own[c]);
    for (uint64_t line : mix->own[c]) h.checker.private_owner[line] = c;
    h.cores[c].generator = mix_generator(&h, mix);
    h.cores[c].flush_rate = 0.01;
  }
  h.home.config.snoop_lines = mix->shared;
  h.home.config.snoop_rate = 0.02;
}

void wait_filled(std::shared_ptr<Plan> plan, std::shared_ptr<Mix> mix) {
  plan->add("region stores", [mix](Harness& h) {
    for (int c = 0; c < kCores; ++c)
      if (mix->active[c] && (!mix->filled(c) || h.cores[c].rob.size() > 8)) return false;
    return true;
  });
}

// snoops at the highest rate each block accepts, on shared lines (weighted, because only they are
// ever locked), lines of the block's region and lines that no core touches
void full_snoop_traffic(Harness& h, uint32_t cores, int region_lines = 2 * kL1Sets) {
  h.home.config.snoop_storm = true;
  h.home.config.storm_core = -1;
  h.home.config.storm_mask = cores;
  h.home.config.storm_depth = 8;
  h.home.config.snoop_rate = 0.0;
  for (int c = 0; c < kCores; ++c) {
    std::vector<uint64_t>& lines = h.home.config.storm_lines[c];
    for (int copy = 0; copy < 8; ++copy)
      for (uint64_t line : shared_lines()) lines.push_back(line);
    for (uint64_t line : region(c, region_lines)) lines.push_back(line);
    for (int i = 0; i < 16; ++i) lines.push_back(kUntouchedBase + static_cast<uint64_t>(c * 64 + i * 7));
  }
}

void finish_plan(std::shared_ptr<Plan> plan, uint64_t trailing) {
  wait_cycles(plan, trailing);
  action(plan, "end of stimulus", [](Harness& h) { h.stop_stimulus = true; });
}

TestConfig plan_config(const std::string& name, uint64_t seed, std::shared_ptr<Plan> plan, int cap,
                       uint32_t commit_mask = 0xf) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 1000000;
  config.max_cycles = 400000;
  config.commit_mask = commit_mask;
  for (BlockState& block : plan->planned) block.cap = cap;
  config.boot = [plan, cap](Harness& h, int core) { boot_block(h, plan, core, cap, true); };
  config.every_cycle = [plan](Harness& h, uint64_t) { plan->run(h); };
  return config;
}

void require_plan(Harness& h, std::shared_ptr<Plan> plan) {
  if (!plan->finished) h.fail("firmware plan stopped at step \"" + plan->current + "\"");
}

void require_cover(Harness& h, const std::string& key) {
  if (!h.cover[key]) h.fail("cover point not reached: " + key);
}

uint64_t largest_go_ahead(Harness& h) {
  uint64_t largest = 0;
  for (const Port& port : h.home.ports) largest = std::max(largest, port.max_go_ahead);
  return largest;
}

// a way disabled while core 0 holds locks in a set whose every way holds a line of its group
struct LockedSet {
  std::vector<uint64_t> lines;
  int stage = 0;
  int round = 0;
  int round_lines = 0;
  int pass = 0;
  bool measuring = false;
  bool round_open = false;
  std::array<uint64_t, 2> requests{};
  std::vector<std::string> seen;
  std::array<int, 2> measured_rounds{};
  uint64_t parked_line = 0;
  int parked_id = -1;
  uint64_t stores = 0;
};

constexpr int kWarmRounds = 3;
constexpr int kMeasuredRounds = 6;

Generator locked_set_generator(Harness* h, std::shared_ptr<LockedSet> set) {
  return [h, set](int core, Instr& out) {
    Core& model = h->cores[core];
    if (set->stage == 0) {
      uint64_t n = set->stores++;
      out = store((set->lines[n % kL1Ways] << 6) + 8 * ((n / kL1Ways) % 8), 3, model.rng.next());
      return true;
    }
    if (set->stage != 2) return false;

    // load rounds over seven and then eight lines of the set, a fence after each round
    if (set->round_open) {
      out = fence();
      set->round_open = false;
      return true;
    }
    if (!model.rob.empty() || !model.fences_waiting.empty()) return false;
    int pass = set->round < kWarmRounds + kMeasuredRounds ? 0 : 1;
    int in_pass = set->round - pass * (kWarmRounds + kMeasuredRounds);
    if (pass == 1 && in_pass >= kWarmRounds + kMeasuredRounds) {
      set->measuring = false;
      set->stage = 3;
      return false;
    }
    set->pass = pass;
    set->measuring = in_pass >= kWarmRounds;
    if (set->measuring && set->round_lines == 0) set->measured_rounds[static_cast<size_t>(pass)]++;
    int count = pass == 0 ? kL1Ways - 1 : kL1Ways;
    out = load((set->lines[static_cast<size_t>(set->round_lines)] << 6) + 8 * static_cast<uint64_t>(set->round % 8));
    if (++set->round_lines == count) {
      set->round_lines = 0;
      set->round++;
      set->round_open = true;
    }
    return true;
  };
}

TestConfig way_disable_locked(const std::string& name, uint64_t seed, int way) {
  auto plan = std::make_shared<Plan>();
  plan->enforce_limit = true;
  auto set = std::make_shared<LockedSet>();
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2, 0xe);
  uint32_t mask = 0xffu & ~(1u << way);
  config.setup = [plan, set, mask](Harness& h) {
    standard_mix(h, std::make_shared<Mix>(), 48, false, 0xe);
    constexpr uint64_t kSet = 5;
    for (int k = 0; k < kL1Ways; ++k)
      set->lines.push_back(0x90000 + kSet + static_cast<uint64_t>(k) * static_cast<uint64_t>(kL1Sets));
    h.checker.add_lines(Pool::Private, set->lines);
    for (uint64_t line : set->lines) h.checker.private_owner[line] = 0;
    h.cores[0].generator = locked_set_generator(&h, set);
    h.cores[0].flush_rate = 0.0;
    h.home.config.srsp_ready = 1.0;
    h.home.config.wdat_ready = 1.0;
    h.home.config.slow_lines = {set->lines[kL1Ways - 1]};
    h.home.config.slow_extra = 80;
    h.home.on_request = [set](int core, int opcode, uint64_t line, uint64_t cycle) {
      if (core != 0 || !set->measuring) return;
      if (std::find(set->lines.begin(), set->lines.end(), line) == set->lines.end()) return;
      set->requests[static_cast<size_t>(set->pass)]++;
      if (set->seen.size() < 40)
        set->seen.push_back("cycle " + std::to_string(cycle) + " round " + std::to_string(set->round) + " opcode " +
                            std::to_string(opcode) + " line " + hex(line));
    };
  };

  // shared snoops to the top line of the set take it to S and the home grants it back late, so a lock
  // phase holds the lower seven locked while it waits; a snoop parked on rank 6 shows that
  plan->add("parked snoop in the set", [set](Harness& h) {
    Port& port = h.home.ports[0];
    for (auto& entry : port.snoops) {
      const SnoopRec& snoop = entry.second;
      if (!snoop.accepted || snoop.responded || h.cycle - snoop.accept_cycle < 14) continue;
      auto it = std::find(set->lines.begin(), set->lines.end(), snoop.line);
      if (it == set->lines.end()) continue;
      long rank = it - set->lines.begin();
      if (rank >= kL1Ways - 2) {
        set->parked_line = snoop.line;
        set->parked_id = entry.first;
        h.cover["way disable written with rank " + std::to_string(rank) + " of the set locked"]++;
        set->stage = 1;
        return true;
      }
    }
    if (h.cycle % 11 == 0) {
      size_t pick = h.rng.chance(0.5) ? kL1Ways - 1 : kL1Ways - 2;
      uint64_t line = set->lines[pick];
      if (h.home.dir[line].active < 0 && h.home.dir[line].waiting.empty() && h.home.ports[0].snp.size() < 2)
        h.home.start_evict(line, 0, 1u, h.cycle);
    }
    return false;
  });
  plan->on_written = [set](Harness& h, int core) {
    if (core != 0 || set->parked_id < 0) return;
    auto it = h.home.ports[0].snoops.find(set->parked_id);
    if (it != h.home.ports[0].snoops.end() && it->second.line == set->parked_line && !it->second.responded)
      h.cover["way disable landed while a snoop to the set was parked"]++;
    set->parked_id = -1;
  };
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  ways[0] = mask;
  change(plan, 0x1, kWayEnable, ways, "way disable");
  // a fence done shows that the store buffer has drained
  auto fenced = std::make_shared<bool>(false);
  plan->add("core 0 fenced", [fenced](Harness& h) {
    if (!*fenced) {
      *fenced = true;
      h.cores[0].inject.push_back(fence());
      return false;
    }
    return h.cores[0].rob.empty() && h.cores[0].fences_waiting.empty() && h.cores[0].inject.empty();
  });

  // clean lines make every fill of the load rounds allocate, because a fill whose victim is dirty
  // may complete without allocating when no write-back buffer is free; the lines are taken to I,
  // because an eighth line left in S holds a way until the fills of the rounds happen to pick it
  auto cleaned = std::make_shared<bool>(false);
  plan->add("set lines cleaned", [set, cleaned](Harness& h) {
    if (!*cleaned) {
      *cleaned = true;
      for (uint64_t line : set->lines) h.home.start_evict(line, 1, 1u, h.cycle);
      return false;
    }
    for (uint64_t line : set->lines)
      if (h.home.dir[line].active >= 0 || !h.home.dir[line].waiting.empty()) return false;
    set->stage = 2;
    return true;
  });
  plan->add("load rounds", [set](Harness&) { return set->stage == 3; });
  finish_plan(plan, 500);
  config.finish = [plan, set](Harness& h) {
    require_plan(h, plan);
    require_cover(h, "way disable landed while a snoop to the set was parked");
    for (const std::string& text : set->seen) h.note("request in a measured round: " + text);
    h.figure = plan->figures(h) + "; requests for the set's lines in " + std::to_string(set->measured_rounds[0]) +
               " rounds of seven lines " + std::to_string(set->requests[0]) + ", in " + std::to_string(set->measured_rounds[1]) +
               " rounds of eight lines " + std::to_string(set->requests[1]);
    if (set->requests[0] != 0) h.fail("seven lines of the set did not stay in its seven enabled ways: " + h.figure);
    if (set->requests[1] < static_cast<uint64_t>(set->measured_rounds[1]))
      h.fail("eight lines of the set fit after a way was disabled: " + h.figure);
  };
  return config;
}

// modulus shrink and grow by the firmware procedure on all four cores under traffic
TestConfig firmware_modulus(const std::string& name, uint64_t seed) {
  auto plan = std::make_shared<Plan>();
  plan->enforce_limit = true;
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2);
  config.setup = [](Harness& h) {
    auto mix = std::make_shared<Mix>();
    mix->burst_rate = 0.12;
    mix->shared_rate = 0.7;
    standard_mix(h, mix, 48, false);
  };
  std::array<uint32_t, kCores> all;
  all.fill(0xff);
  wait_cycles(plan, 1500);
  procedure(plan, all, kMaxRankLog2 - 1, 0xf, true);
  wait_cycles(plan, 1500);
  procedure(plan, all, kMaxRankLog2, 0xf, true);
  wait_cycles(plan, 1000);
  procedure(plan, all, kMaxRankLog2 - 3, 0xf, true);
  wait_cycles(plan, 1000);
  procedure(plan, all, kMaxRankLog2 - 2, 0xf, true);
  finish_plan(plan, 1000);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    require_cover(h, "old-epoch group written while a change was busy");
    h.figure = plan->figures(h);
  };
  return config;
}

// way disables and enables by the firmware procedure, lowering the cap first
TestConfig firmware_way_disable(const std::string& name, uint64_t seed) {
  auto plan = std::make_shared<Plan>();
  plan->enforce_limit = true;
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2);
  config.setup = [](Harness& h) {
    auto mix = std::make_shared<Mix>();
    mix->burst_rate = 0.1;
    standard_mix(h, mix, 64, false);
  };
  int four_ways = log2_of(kL1Sets) + 2;
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  wait_cycles(plan, 1500);
  ways[1] = 0x7f;
  procedure(plan, ways, four_ways, 0xf, true);
  wait_cycles(plan, 800);
  ways[1] = 0x3f;
  ways[2] = 0xfb;
  procedure(plan, ways, four_ways, 0xf, true);
  wait_cycles(plan, 800);
  ways[1] = 0xbf;
  procedure(plan, ways, four_ways);
  wait_cycles(plan, 800);
  ways.fill(0xff);
  procedure(plan, ways, kMaxRankLog2);
  finish_plan(plan, 1000);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    h.figure = plan->figures(h);
  };
  return config;
}

// change time under full store and snoop traffic, with every way of every set dirty first
TestConfig reconfig_time(const std::string& name, uint64_t seed, bool backpressure) {
  auto plan = std::make_shared<Plan>();
  plan->enforce_limit = true;
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2);
  auto mix = std::make_shared<Mix>();
  mix->load_rate = 0.15;
  mix->shared_rate = 0.3;
  mix->burst_rate = 0.08;
  mix->fence_rate = 0.0;
  mix->max_delay = 1;
  config.setup = [plan, mix, backpressure](Harness& h) {
    standard_mix(h, mix, kRegionLines, true);
    Harness* hp = &h;
    h.home.on_request = [plan, hp](int core, int opcode, uint64_t, uint64_t) {
      if (opcode != 4 || !plan->blocks[core].busy) return;
      if (plan->changes[plan->change_index[core]].kind == "way disable") hp->cover["write-back during a way disable"]++;
    };
    for (Core& core : h.cores) {
      core.flush_rate = 0.0;
      core.exec_skip_rate = 0.0;
    }
    full_snoop_traffic(h, 0xf);
    h.home.config.valid_gap = 0.0;
    h.home.config.max_latency = 12;
    if (backpressure) {
      h.home.config.storm_ready = false;
      h.home.config.srsp_ready = 0.7;
      h.home.config.wdat_ready = 0.7;
      h.home.config.outbound_stall_limit = 4;
    }
  };
  int lower = kMaxRankLog2 - 1;
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  wait_filled(plan, mix);
  wait_cycles(plan, 600);
  procedure(plan, ways, lower);
  wait_cycles(plan, 600);
  for (int c = 0; c < kCores; ++c) ways[c] = 0xffu & ~(1u << (2 * c + 1));
  procedure(plan, ways, lower);
  wait_cycles(plan, 1200);
  for (int c = 0; c < kCores; ++c) ways[c] &= ~(1u << (2 * c));
  procedure(plan, ways, lower);
  wait_cycles(plan, 600);
  ways.fill(0xff);
  procedure(plan, ways, kMaxRankLog2);
  finish_plan(plan, 500);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    uint64_t go_ahead = largest_go_ahead(h);
    uint64_t worst = std::max(plan->worst("way disable"), plan->worst("modulus change"));
    h.figure = std::to_string(worst) + " cycles worst change, limit " + std::to_string(kChangeLimit) + " (" + plan->figures(h) +
               "); write-backs during way disables " + std::to_string(h.cover["write-back during a way disable"]) +
               ", largest write-back go-ahead " + std::to_string(go_ahead) + " cycles";
    if (go_ahead > kGoAheadLimit) h.fail("home node broke its go-ahead bound, so the change times do not count: " + h.figure);
    require_cover(h, "write-back during a way disable");
  };
  return config;
}

// snoops at the highest accepted rate to lines of every kind while way walks run on core 0
struct WalkSnoops {
  std::set<uint64_t> snooped;
  std::set<uint64_t> written_back;
  uint64_t in_walk = 0;
};

TestConfig walk_snoops(const std::string& name, uint64_t seed) {
  auto plan = std::make_shared<Plan>();
  auto seen = std::make_shared<WalkSnoops>();
  plan->enforce_limit = true;
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2 - 1);
  auto mix = std::make_shared<Mix>();
  mix->shared_rate = 0.4;
  mix->burst_rate = 0.1;
  config.setup = [plan, seen, mix](Harness& h) {
    standard_mix(h, mix, kRegionLines, true);
    full_snoop_traffic(h, 0x1, kRegionLines);

    // late ownership grants of the shared lines keep lock phases, and so the drains, long
    for (uint64_t line : mix->shared) h.home.config.slow_lines.insert(line);
    h.home.config.slow_extra = 30;
    h.home.on_request = [plan, seen](int core, int opcode, uint64_t line, uint64_t) {
      if (core == 0 && opcode == 4 && plan->blocks[0].busy) seen->written_back.insert(line);
    };
    Harness* hp = &h;
    h.home.on_snoop_response = [plan, seen, hp](int core, const SnoopRec& snoop, int opcode, int, uint64_t cycle) {
      if (core != 0 || !plan->blocks[0].busy) return;
      seen->in_walk++;
      seen->snooped.insert(snoop.line);
      if (cycle - snoop.accept_cycle > 12) hp->cover["snoop parked on a locked line during a walk"]++;
      if (opcode == 1) hp->cover["snoop to a dirty line during a walk"]++;
      if (opcode == 0 && (hp->home.dir[snoop.line].holders & 1u)) hp->cover["snoop to a clean line during a walk"]++;
    };
  };
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  wait_filled(plan, mix);
  for (int way : {4, 1, 6}) {
    // The walk starts at the write and fills skip the way from then on, so the dirty lines
    // that it writes back must be there at the write: core 0 stores to its whole region again,
    // which the snoops strip within a few hundred cycles. The mix then runs for a while, so
    // that groups on the shared lines lock and park snoops during the change.
    wait_cycles(plan, 300);
    action(plan, "core 0 refills its region", [mix](Harness&) { mix->fill_next[0] = 0; });
    wait_filled(plan, mix);
    wait_cycles(plan, 200);
    ways[0] = 0xffu & ~(1u << way);
    procedure(plan, ways, kMaxRankLog2 - 1);
    wait_cycles(plan, 300);
    ways[0] = 0xff;
    procedure(plan, ways, kMaxRankLog2 - 1);
  }
  finish_plan(plan, 300);
  config.finish = [plan, seen](Harness& h) {
    require_plan(h, plan);
    uint64_t walked = 0;
    for (uint64_t line : seen->snooped) walked += seen->written_back.count(line);
    if (walked) h.cover["snoop to a line that the walk wrote back"] += walked;
    h.figure = plan->figures(h) + "; snoops answered during walks " + std::to_string(seen->in_walk) + ", to dirty lines " +
               std::to_string(h.cover["snoop to a dirty line during a walk"]) + ", clean " +
               std::to_string(h.cover["snoop to a clean line during a walk"]) + ", parked " +
               std::to_string(h.cover["snoop parked on a locked line during a walk"]) + ", written back by the walk " +
               std::to_string(walked);
    for (const char* key : {"snoop to a dirty line during a walk", "snoop to a clean line during a walk",
                            "snoop parked on a locked line during a walk", "snoop to a line that the walk wrote back"})
      require_cover(h, key);
  };
  return config;
}

// refused writes of the change registers, idle and busy, each followed by a read of every register
void refused(std::shared_ptr<Plan> plan, int core, uint32_t addr, uint32_t value) {
  auto queued = std::make_shared<bool>(false);
  plan->add("refused " + hex(addr) + " " + hex(value), [plan, core, addr, value, queued](Harness& h) {
    if (!*queued) {
      *queued = true;
      h.firmware[core].write(addr, value, true);
      readback(h, plan, core);
      return false;
    }
    return h.firmware[core].idle();
  });
}

TestConfig apb_reconfig_errors(const std::string& name, uint64_t seed) {
  auto plan = std::make_shared<Plan>();
  plan->enforce_limit = true;
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2);
  config.active_cores = 0x1;
  auto mix = std::make_shared<Mix>();
  mix->load_rate = 0.2;
  mix->shared_rate = 0.0;
  config.setup = [mix](Harness& h) {
    standard_mix(h, mix, kRegionLines, true, 0x1);
    h.home.config.snoop_rate = 0.0;
  };
  wait_filled(plan, mix);
  wait_idle(plan, 0x1);
  action(plan, "read every register", [plan](Harness& h) { readback(h, plan, 0); });
  wait_idle(plan, 0x1);

  // idle refusals
  for (uint32_t mask : {0x00u, 0x100u, 0xff00u, 0x3fu, 0xfcu, 0x7eu, 0x5fu, 0xf0u}) refused(plan, 0, kWayEnable, mask);
  for (uint32_t cap = 0; cap < 4; ++cap) refused(plan, 0, kRankCap, cap);
  for (uint32_t cap = static_cast<uint32_t>(kMaxRankLog2) + 1; cap < 16; ++cap) refused(plan, 0, kRankCap, cap);

  // refusals while a way walk with dirty lines runs
  auto stage = std::make_shared<int>(0);
  plan->add("refusals while busy", [plan, stage](Harness& h) {
    Firmware& fw = h.firmware[0];
    if (*stage == 0) {
      *stage = 1;
      BlockState& block = plan->blocks[0];
      block.previous = block.modulus();
      block.ways = 0x7f;
      block.epoch = (block.epoch + 1) & 3;
      block.narrow = block.narrow || block.modulus() != block.previous;
      block.busy = true;
      block.done = false;
      plan->change_index[0] = plan->changes.size();
      plan->changes.push_back({"way disable", 0, 0, 0});
      size_t index = plan->changes.size() - 1;
      Harness* hp = &h;
      apb_write(fw, kWayEnable, 0x7f, false, [plan, index, hp](uint32_t, bool) { plan->changes[index].written = hp->cycle; });
      auto busy_check = [hp](const std::string& when) {
        return [hp, when](uint32_t status, bool) {
          if (status & kBusy) hp->cover["change busy " + when]++;
          else hp->fail("core 0: change no longer busy " + when + ", STATUS " + hex(status) + "; busy refusals not checked");
        };
      };
      fw.read_any(kStatus, busy_check("before the refused writes"));
      fw.write(kWayEnable, 0xff, true);
      fw.write(kWayEnable, 0x3f, true);
      fw.write(kWayEnable, 0x7f, true);
      fw.write(kRankCap, static_cast<uint32_t>(kMaxRankLog2), true);
      fw.write(kRankCap, 5, true);
      fw.write(kControl, 1, true);
      fw.write(kControl, 0);
      fw.write(kDrainTimer, 100);
      fw.read(kDrainTimer, 100, kAll);
      fw.write(kDrainTimer, 64);
      readback(h, plan, 0);
      fw.read_any(kStatus, busy_check("after the refused writes"));
      return false;
    }
    return fw.idle();
  });
  plan->add("walk done", [plan](Harness& h) {
    Firmware& fw = h.firmware[0];
    if (!fw.idle()) return false;
    Harness* hp = &h;
    bool done = !plan->blocks[0].busy;
    if (!done)
      fw.read_any(kStatus, [plan, hp](uint32_t status, bool) {
        BlockState& block = plan->blocks[0];
        check_status(*hp, block, 0, status);
        if ((status & kDone) && !(status & kBusy)) {
          plan->changes[plan->change_index[0]].done = hp->cycle;
          block.busy = false;
          block.done = true;
        }
      });
    return done;
  });
  for (int c = 1; c < kCores; ++c) plan->planned[c].ways = 0xff;
  plan->planned[0].ways = 0x7f;

  // from 0x7f: two ways newly disabled, none enabled, then one enabled with one disabled
  refused(plan, 0, kWayEnable, 0x3e);
  refused(plan, 0, kWayEnable, 0x00);
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  ways[0] = 0xbf;
  change(plan, 0x1, kWayEnable, ways, "way disable");
  std::array<uint32_t, kCores> caps;
  caps.fill(4);
  change(plan, 0x1, kRankCap, caps, "modulus change");
  caps.fill(static_cast<uint32_t>(kMaxRankLog2));
  change(plan, 0x1, kRankCap, caps, "modulus change");

  // back to the M of the last commit, which must not end narrow mode
  ways[0] = 0xff;
  change(plan, 0x1, kWayEnable, ways, "way enable");
  commit(plan, 0x1);
  action(plan, "read every register", [plan](Harness& h) { readback(h, plan, 0); });
  wait_idle(plan, 0x1);
  finish_plan(plan, 200);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    require_cover(h, "change busy after the refused writes");
    h.figure = plan->figures(h);
  };
  return config;
}

// resets of core 0 in the drain and in the walk of a way disable that changes M, an access in the
// first cycle after each, then the procedure for a hart reset alone
struct ResetRun {
  int target = 0;
  int attempts = 0;
  int stage = 0;
  bool recovered = false;
  uint64_t reset_cycle = 0;
};

TestConfig reset_in_change(const std::string& name, uint64_t seed) {
  auto plan = std::make_shared<Plan>();
  auto run = std::make_shared<ResetRun>();
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2);
  config.check_apb_in_reset = true;
  auto mix = std::make_shared<Mix>();
  mix->shared_rate = 0.6;
  mix->burst_rate = 0.15;
  config.setup = [mix](Harness& h) {
    standard_mix(h, mix, kRegionLines / 2, true);
    h.firmware[0].drive_in_reset = true;
  };
  config.every_cycle = [plan, run](Harness& h, uint64_t) {
    plan->run(h);
    if (!h.in_reset[0] || h.cycle < 20) return;
    if (h.cores[0].inject.empty()) {
      h.cores[0].inject.push_back(store((kSharedBase << 6) + 16, 3, 0));
      h.cores[0].inject.push_back(load((kSharedBase + 1) << 6));
    }
    if (h.firmware[0].ops.empty() && h.cycle > 20)
      h.firmware[0].read(kStatus, kStatusReset, kAll, [&h](uint32_t, bool) { h.cover["apb read across a reset in a change"]++; });
  };
  config.on_release = [plan, run](Harness& h, int core) {
    Firmware& fw = h.firmware[core];
    plan->blocks[core] = BlockState{};
    fw.read(kWayEnable, 0xff, kAll);
    fw.read(kRankCap, static_cast<uint32_t>(kMaxRankLog2), kAll);
    fw.read(kEpoch, 0, kAll);
    fw.read(kMode, 2, kAll);
    fw.read(kStatus, kStatusReset, kAll);
    Harness* hp = &h;
    fw.write(kRankCap, static_cast<uint32_t>(kMaxRankLog2));
    BlockState& block = plan->blocks[core];
    block.epoch = 1;
    poll_done(h, core, h.cycle + 5000, [hp, plan, run, core](uint32_t status) {
      BlockState& state = plan->blocks[core];
      state.done = true;
      check_status(*hp, state, core, status);
      Firmware& firmware = hp->firmware[core];
      firmware.read(kEpoch, 1, kAll);
      firmware.write(kControl, 1);
      state.narrow = false;
      firmware.read(kStatus, state.status(), kAll, [run](uint32_t, bool) { run->recovered = true; });
    });
  };

  auto mix_ref = mix;
  wait_filled(plan, mix_ref);
  for (int target = 0; target < 2; ++target) {
    wait_cycles(plan, 800);
    plan->add(target == 0 ? "reset in the drain" : "reset in the walk", [plan, run, target](Harness& h) {
      Firmware& fw = h.firmware[0];
      BlockState& block = plan->blocks[0];
      Harness* hp = &h;
      switch (run->stage) {
        case 0: {
          if (!fw.idle()) return false;
          if (++run->attempts > 40) {
            h.fail("core 0: no status read caught the change in its " + std::string(target == 0 ? "drain" : "walk"));
            return false;
          }
          block.previous = block.modulus();
          block.ways = 0x7f;
          block.epoch = (block.epoch + 1) & 3;
          block.narrow = true;
          block.busy = true;
          block.done = false;
          fw.write(kWayEnable, 0x7f);
          run->stage = 1;
          return false;
        }
        case 1: {
          if (!fw.idle()) return false;
          fw.read_any(kStatus, [plan, run, hp, target](uint32_t status, bool) {
            BlockState& state = plan->blocks[0];
            check_status(*hp, state, 0, status);
            int modulus = static_cast<int>((status >> 8) & 0xf);
            bool busy = status & kBusy;
            bool hit = busy && (target == 0 ? modulus == state.previous : modulus == state.modulus());
            if (hit) {
              ResetEvent event;
              event.cycle = hp->cycle + 1;
              event.cores = 0x1;
              event.length = 4;
              hp->config.resets.push_back(event);
              hp->cover[target == 0 ? "reset while a change drained" : "reset while a way walk ran"]++;
              run->recovered = false;
              run->reset_cycle = hp->cycle;
              run->stage = 3;
              return;
            }
            if (!busy) run->stage = 2;
          });
          return false;
        }
        case 2: {
          // the change ended before a read caught the wanted phase: enable the way again and retry
          if (!fw.idle()) return false;
          block.previous = block.modulus();
          block.ways = 0xff;
          block.epoch = (block.epoch + 1) & 3;
          block.busy = true;
          block.done = false;
          fw.write(kWayEnable, 0xff);
          poll_done(h, 0, h.cycle + 20000, [plan, hp](uint32_t status) {
            BlockState& state = plan->blocks[0];
            state.busy = false;
            state.done = true;
            check_status(*hp, state, 0, status);
          });
          run->stage = 4;
          return false;
        }
        case 4:
          if (!fw.idle()) return false;
          run->stage = 0;
          return false;
        default:
          if (!run->recovered) return false;
          run->stage = 0;
          return true;
      }
    });
  }
  finish_plan(plan, 1500);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    for (const char* key : {"reset while a change drained", "reset while a way walk ran", "apb read across a reset in a change",
                            "store allocated in the first cycle after reset", "load issued in the first cycle after reset"})
      require_cover(h, key);
  };
  return config;
}

// core 0 never gets COMMIT after a modulus change and keeps one lock per group
struct Withheld {
  std::array<uint32_t, kCores> locks{};
  std::array<uint32_t, kCores> groups{};
  std::array<uint32_t, kCores> locks_after{};
  std::array<uint32_t, kCores> groups_after{};
};

TestConfig commit_withheld(const std::string& name, uint64_t seed) {
  auto plan = std::make_shared<Plan>();
  plan->enforce_limit = true;
  auto counts = std::make_shared<Withheld>();
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2, 0xe);
  config.watchdog = 5000;
  config.setup = [](Harness& h) {
    auto mix = std::make_shared<Mix>();
    mix->shared_rate = 0.7;
    mix->burst_rate = 0.12;
    standard_mix(h, mix, 32, false);
  };
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  wait_cycles(plan, 1500);
  procedure(plan, ways, kMaxRankLog2 - 1, 0xe, true);
  auto read_counts = [counts](bool after) {
    return [counts, after](Harness& h) {
      for (int c = 0; c < kCores; ++c) {
        Firmware& fw = h.firmware[c];
        // the counters are read under traffic, one after the other: groups first at the start and locks first at
        // the end, so a group in flight at either read can only add one lock at the end and never hide one
        auto lock = [counts, c, after](uint32_t value, bool) { (after ? counts->locks_after : counts->locks)[c] = value; };
        auto group = [counts, c, after](uint32_t value, bool) { (after ? counts->groups_after : counts->groups)[c] = value; };
        if (after) {
          fw.read_any(kCntLock, lock);
          fw.read_any(kCntGroup, group);
        } else {
          fw.read_any(kCntGroup, group);
          fw.read_any(kCntLock, lock);
        }
      }
    };
  };
  action(plan, "counters after the commit", read_counts(false));
  wait_idle(plan, 0xf);
  wait_cycles(plan, 8000);
  action(plan, "counters at the end", read_counts(true));
  wait_idle(plan, 0xf);
  action(plan, "narrow check", [plan](Harness& h) { read_status(h, plan, 0); });
  finish_plan(plan, 200);
  config.finish = [plan, counts](Harness& h) {
    require_plan(h, plan);
    std::string text;
    for (int c = 0; c < kCores; ++c) {
      uint32_t locks = counts->locks_after[c] - counts->locks[c];
      uint32_t groups = counts->groups_after[c] - counts->groups[c];
      text += std::string(c ? ", " : "") + "core " + std::to_string(c) + " " + std::to_string(locks) + " locks for " +
              std::to_string(groups) + " groups";
    }
    h.figure = plan->figures(h) + "; after the commit of cores 1 to 3: " + text;
    uint32_t locks = counts->locks_after[0] - counts->locks[0];
    uint32_t groups = counts->groups_after[0] - counts->groups[0];
    if (groups == 0) h.fail("core 0 wrote no group in narrow mode: " + h.figure);
    if (locks > groups + 1) h.fail("core 0 took more than one lock per group in narrow mode: " + h.figure);
  };
  return config;
}

// instructions injected on one core and a fence, waited for until the core has retired them all
void run_on(std::shared_ptr<Plan> plan, const std::string& name, int core, std::function<std::vector<Instr>()> body) {
  auto queued = std::make_shared<bool>(false);
  plan->add(name, [queued, core, body](Harness& h) {
    Core& model = h.cores[core];
    if (!*queued) {
      *queued = true;
      for (const Instr& instr : body()) model.inject.push_back(instr);
      model.inject.push_back(fence());
      return false;
    }
    return model.inject.empty() && !model.pending && model.rob.empty() && model.fences_waiting.empty();
  });
}

// dr15: core 0 builds a group in one set whose lines sit outside way 7, except its last line, whose
// ordered grant the home node holds. Way 7 is disabled while the group holds its locks, and the grant
// goes out only once STATUS shows WALKED, so the fill comes behind the walk.
struct SetRequest {
  int opcode = 0;
  uint64_t line = 0;
  uint64_t cycle = 0;
};

struct ExceptionRun {
  bool exception = false;
  std::vector<uint64_t> lines;
  std::vector<uint64_t> group;
  std::vector<uint64_t> region;
  uint64_t top = 0;
  uint64_t below = 0;
  bool holding = false;
  uint64_t ordered_cycle = 0;
  uint64_t snoop_cycle = 0;
  int snoop_id = -1;
  bool parked = false;
  uint64_t written = 0;
  uint64_t walked = 0;
  uint64_t released = 0;
  uint64_t done = 0;
  uint64_t probe_start = 0;
  uint64_t probe_end = 0;
  uint64_t prepared = 0;
  size_t walk_writebacks = 0;
  std::vector<SetRequest> requests;
};

constexpr uint64_t kSetBase = 0x90000;
constexpr uint64_t kSetRegionBase = 0x280000;
constexpr uint64_t kExceptionSet = 5;

// every word, or only the word that a region store wrote and the next one, which keeps its initial value
std::vector<Instr> word_loads(const std::vector<uint64_t>& lines, bool every_word) {
  std::vector<Instr> loads;
  for (uint64_t line : lines)
    for (uint64_t word = 0; word < 8; ++word)
      if (every_word || word == line % 8 || word == (line + 1) % 8) loads.push_back(load((line << 6) + 8 * word));
  return loads;
}

TestConfig exception_fill(const std::string& name, uint64_t seed, bool exception) {
  auto plan = std::make_shared<Plan>();
  auto run = std::make_shared<ExceptionRun>();
  run->exception = exception;
  int cap = exception ? kMaxRankLog2 : kMaxRankLog2 - 1;
  TestConfig config = plan_config(name, seed, plan, cap);
  for (int k = 0; k < kL1Ways; ++k)
    run->lines.push_back(kSetBase + kExceptionSet + static_cast<uint64_t>(k) * static_cast<uint64_t>(kL1Sets));
  for (int i = 0; i < kRegionLines; ++i)
    if (static_cast<uint64_t>(i) % kL1Sets != kExceptionSet) run->region.push_back(kSetRegionBase + static_cast<uint64_t>(i));

  // sets times eight ways fits all eight lines in one group, sets times four only the lowest three and the last
  run->top = run->lines[kL1Ways - 1];
  if (exception) {
    run->group = run->lines;
  } else {
    run->group = {run->lines[0], run->lines[1], run->lines[2], run->top};
  }
  run->below = run->group[run->group.size() - 2];

  config.setup = [run](Harness& h) {
    auto mix = std::make_shared<Mix>();
    mix->shared_rate = 0.6;
    mix->burst_rate = 0.1;
    standard_mix(h, mix, 48, false, 0xe);
    h.checker.add_lines(Pool::Private, run->lines);
    h.checker.add_lines(Pool::Private, run->region);
    for (uint64_t line : run->lines) h.checker.private_owner[line] = 0;
    for (uint64_t line : run->region) h.checker.private_owner[line] = 0;
    h.cores[0].generator = nullptr;
    h.cores[0].flush_rate = 0.0;
    Harness* hp = &h;
    h.home.on_request = [run, hp](int core, int opcode, uint64_t line, uint64_t cycle) {
      if (core != 0 || std::find(run->lines.begin(), run->lines.end(), line) == run->lines.end()) return;
      run->requests.push_back({opcode, line, cycle});
      if (line == run->top && opcode == 1 && run->holding && !run->ordered_cycle) {
        run->ordered_cycle = cycle;
        hp->cover["ordered ReadUnique for the last line of the group"]++;
      }
    };
  };

  config.every_cycle = [plan, run](Harness& h, uint64_t) {
    plan->run(h);
    const ChangeClock* clock = h.open_clock(0);

    // core 0 has no fill with a dirty victim while its way disable runs, so every ordinary
    // write-back buffer in use holds a walk write-back
    if (run->written && clock && clock->written == run->written) {
      size_t ordinary = 0;
      for (auto& entry : h.home.ports[0].txns)
        if (entry.second.opcode == 4 && entry.first < kMshrs + kWbBuffers - 1) ordinary++;
      run->walk_writebacks = std::max(run->walk_writebacks, ordinary);
    }
    if (!run->holding || !run->written) return;
    if (!clock || clock->written != run->written || !clock->walked) return;
    run->walked = clock->walked;
    run->released = h.cycle;
    run->holding = false;
    h.home.config.held_grant_lines.clear();
    h.cover["grant of the group's last line released after WALKED"]++;
  };

  // way 7 off while the seven lines are stored, so they take ways 0 to 6, then on again and empty
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  ways[0] = 0x7f;
  wait_cycles(plan, 300);
  change(plan, 0x1, kWayEnable, ways, "way disable");
  run_on(plan, "seven lines of the set stored", 0, [run]() {
    std::vector<Instr> stores;
    for (int k = 0; k < kL1Ways - 1; ++k) stores.push_back(store(run->lines[static_cast<size_t>(k)] << 6, 3, 0x1000u + k));
    return stores;
  });
  action(plan, "set prepared", [run](Harness& h) { run->prepared = h.cycle; });
  ways[0] = 0xff;
  change(plan, 0x1, kWayEnable, ways, "way enable");
  commit(plan, 0x1);
  run_on(plan, "region stores", 0, [run]() {
    std::vector<Instr> stores;
    for (uint64_t line : run->region) stores.push_back(store((line << 6) + 8 * (line % 8), 3, line * 0x9e3779b97f4a7c15ull));
    return stores;
  });

  // the cap first, here rewritten with its value, then the way
  std::array<uint32_t, kCores> caps;
  caps.fill(static_cast<uint32_t>(cap));
  change(plan, 0xf, kRankCap, caps, "repeated write");

  action(plan, "group stores", [run](Harness& h) {
    h.home.config.held_grant_lines = {run->top};
    h.home.config.nack_prefetch_lines = {run->top};
    run->holding = true;
    Core& core = h.cores[0];
    for (uint64_t line : run->group) core.inject.push_back(store((line << 6) + 16, 3, h.rng.next()));
    core.inject.push_back(store((run->group[0] << 6) + 24, 3, h.rng.next()));
    core.inject.push_back(fence());
  });

  // locks go in ascending rank, so the ordered request for the last line means every lower line is locked
  plan->add("snoop parked below the last line", [run](Harness& h) {
    if (!run->ordered_cycle) return false;
    Port& port = h.home.ports[0];
    if (run->snoop_id < 0) {
      if (run->snoop_cycle) {
        for (auto& entry : port.snoops)
          if (entry.second.line == run->below && !entry.second.responded) run->snoop_id = entry.first;
        if (run->snoop_id < 0 && h.cycle - run->snoop_cycle > 200) h.fail("snoop to the line below the last one never sent");
        return false;
      }
      if (h.home.dir[run->below].active >= 0 || !h.home.dir[run->below].waiting.empty()) return false;
      h.home.start_evict(run->below, 0, 1u, h.cycle);
      run->snoop_cycle = h.cycle;
      return false;
    }
    auto it = port.snoops.find(run->snoop_id);
    if (it == port.snoops.end() || it->second.responded || it->second.line != run->below) {
      h.fail("snoop to line " + hex(run->below) + " answered while the group waited for its last line, so it was not locked");
      return false;
    }
    if (!it->second.accepted || h.cycle - it->second.accept_cycle < 14) return false;
    run->parked = true;
    h.cover["snoop parked below the last line of the group"]++;
    return true;
  });
  plan->on_written = [run](Harness& h, int core) {
    if (core != 0 || !run->holding || run->written) return;
    run->written = h.cycle;
    auto it = h.home.ports[0].snoops.find(run->snoop_id);
    if (it != h.home.ports[0].snoops.end() && it->second.line == run->below && !it->second.responded)
      h.cover["way disable written while the group held its locks"]++;
  };
  ways[0] = 0x7f;
  change(plan, 0x1, kWayEnable, ways, "way disable");
  action(plan, "change done", [plan, run](Harness& h) {
    run->done = plan->changes[plan->change_index[0]].done;
    run->probe_start = h.cycle;
  });

  // the last line must be gone from the disabled way, and with no exception in an enabled way
  run_on(plan, "load of the last line", 0, [run]() { return std::vector<Instr>{load(run->top << 6)}; });
  action(plan, "probe done", [run](Harness& h) { run->probe_end = h.cycle; });
  run_on(plan, "loads of the region and the set", 0, [run]() {
    std::vector<Instr> loads = word_loads(run->lines, true);
    std::vector<Instr> more = word_loads(run->region, false);
    loads.insert(loads.end(), more.begin(), more.end());
    return loads;
  });

  // the rest of the procedure: every core to the cap of seven ways, then COMMIT
  if (exception) {
    std::array<uint32_t, kCores> lower;
    lower.fill(static_cast<uint32_t>(kMaxRankLog2 - 1));
    change(plan, 0xf, kRankCap, lower, "modulus change");
    commit(plan, 0xf);
  }
  finish_plan(plan, 500);

  config.finish = [plan, run](Harness& h) {
    require_plan(h, plan);
    plan->note_all(h);
    for (const SetRequest& request : run->requests)
      if (request.cycle >= run->prepared)
        h.note("request of core 0 for a line of the set: cycle " + std::to_string(request.cycle) + " opcode " +
               std::to_string(request.opcode) + " line " + hex(request.line));
    require_cover(h, "way disable written while the group held its locks");
    require_cover(h, "grant of the group's last line released after WALKED");

    // the seven lines stay where they were stored until the disable: only Upgrades after a snoop to S
    for (const SetRequest& request : run->requests)
      if (request.cycle > run->prepared && request.cycle < run->released && request.line != run->top && request.opcode != 2)
        h.fail("core 0 sent opcode " + std::to_string(request.opcode) + " for line " + hex(request.line) +
               " of the set before the grant was released, so the set was not as prepared");

    // a WriteBack request may leave a few cycles after done, and the probe load brings in no other line
    std::vector<SetRequest> top_after;
    bool other_written_back = false;
    uint64_t until = run->exception ? run->probe_start : run->probe_end;
    for (const SetRequest& request : run->requests) {
      if (request.cycle < run->released) continue;
      if (request.line == run->top) top_after.push_back(request);
      if (request.line != run->top && request.opcode == 4 && request.cycle <= until) other_written_back = true;
    }
    std::string when = "grant released at cycle " + std::to_string(run->released) + ", " +
                       std::to_string(run->released - run->written) + " cycles after the way disable and " +
                       std::to_string(run->released - run->walked) + " after WALKED was read, done at cycle " +
                       std::to_string(run->done);
    h.figure = plan->figures(h) + "; " + when + "; most walk write-backs in flight " + std::to_string(run->walk_writebacks);
    if (run->walk_writebacks > static_cast<size_t>(kWbBuffers - 3))
      h.fail("the walk had more than " + std::to_string(kWbBuffers - 3) + " write-backs in flight: " + h.figure);
    if (run->walk_writebacks == 0) h.fail("no walk write-back seen: " + h.figure);
    if (run->exception) {
      // the fill took the disabled way, so the revisit writes the line back before a load can fetch it again
      bool read_again = false;
      for (const SetRequest& request : top_after)
        read_again = read_again || (request.opcode == 0 && request.cycle >= run->probe_start && request.cycle <= run->probe_end);
      if (other_written_back) h.fail("a locked line of the set was written back before the load after done: " + h.figure);
      if (top_after.empty() || top_after[0].opcode != 4)
        h.fail("the last line, filled into the disabled way behind the walk, was not written back first: " + h.figure);
      if (!read_again) h.fail("a load of the last line after done hit, so the line stayed in the disabled way: " + h.figure);
    } else {
      if (!other_written_back)
        h.fail("no unlocked line of the set was written back for the fill of the last line, so the fill took the "
               "disabled way: " + h.figure);
      for (const SetRequest& request : top_after)
        if (request.cycle <= run->probe_end)
          h.fail("core 0 sent opcode " + std::to_string(request.opcode) + " for the last line after its fill, so it was "
                 "not kept in an enabled way: " + h.figure);
    }
  };
  return config;
}

// dr16: WAY_ENABLE and RANK_CAP rewritten with their values on every core, each write as soon as the
// last change of that core shows done, under store and snoop traffic
struct BackToBack {
  std::array<int, kCores> left{};
  std::array<int, kCores> count{};
  std::array<bool, kCores> polling{};
};

constexpr int kBackToBackChanges = 16;

TestConfig back_to_back(const std::string& name, uint64_t seed) {
  auto plan = std::make_shared<Plan>();
  auto loop = std::make_shared<BackToBack>();
  loop->left.fill(kBackToBackChanges);
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2);
  config.setup = [](Harness& h) {
    auto mix = std::make_shared<Mix>();
    mix->shared_rate = 0.5;
    mix->burst_rate = 0.12;
    mix->load_rate = 0.2;
    standard_mix(h, mix, 64, false);
    full_snoop_traffic(h, 0xf, 64);
  };
  wait_cycles(plan, 1000);
  plan->add("back-to-back changes", [plan, loop](Harness& h) {
    bool finished = true;
    for (int c = 0; c < kCores; ++c) {
      if (!loop->left[c] && !loop->polling[c]) continue;
      finished = false;
      Firmware& fw = h.firmware[c];
      if (!fw.idle()) continue;
      BlockState& block = plan->blocks[c];
      Harness* hp = &h;
      if (!loop->polling[c]) {
        bool way = loop->count[c] % 2 == 0;
        block.previous = block.modulus();
        block.epoch = (block.epoch + 1) & 3;
        block.busy = true;
        block.done = false;
        plan->change_index[c] = plan->changes.size();
        plan->changes.push_back({"repeated write", c, 0, 0});
        size_t index = plan->changes.size() - 1;
        apb_write(fw, way ? kWayEnable : kRankCap, way ? block.ways : static_cast<uint32_t>(block.cap), false,
                  [plan, index, hp](uint32_t, bool) { plan->changes[index].written = hp->cycle; });
        loop->count[c]++;
        loop->left[c]--;
        loop->polling[c] = true;
        continue;
      }
      fw.read_any(kStatus, [plan, loop, hp, c](uint32_t status, bool) {
        BlockState& state = plan->blocks[c];
        check_status(*hp, state, c, status);
        if (!(status & kDone) || (status & kBusy)) return;
        plan->changes[plan->change_index[c]].done = hp->cycle;
        state.busy = false;
        state.done = true;
        hp->firmware[c].read(kEpoch, static_cast<uint32_t>(state.epoch), kAll);
        loop->polling[c] = false;
      });
    }
    return finished && firmware_idle(h, 0xf);
  });
  finish_plan(plan, 1000);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    plan->note_all(h);
    h.figure = plan->figures(h);
  };
  return config;
}

// dr17: COMMIT before any RANK_CAP write since reset is refused, at power-on after a WAY_ENABLE change
// too; later a block is reset in the middle of its cap change and follows the procedure
void boot_commit_refused(Harness& h, std::shared_ptr<Plan> plan, int core, int cap) {
  Firmware& fw = h.firmware[core];
  plan->blocks[core] = BlockState{};
  Harness* hp = &h;
  fw.read(kStatus, kStatusReset, kAll);
  fw.write(kControl, 1, true);
  fw.read(kStatus, kStatusReset, kAll, [hp](uint32_t, bool) { hp->cover["COMMIT refused at power-on"]++; });
  fw.write(kWayEnable, 0xff);
  BlockState& block = plan->blocks[core];
  block.epoch = 1;
  block.busy = true;
  poll_done(h, core, h.cycle + 5000, [hp, plan, core, cap](uint32_t status) {
    BlockState& state = plan->blocks[core];
    state.busy = false;
    state.done = true;
    check_status(*hp, state, core, status);
    Firmware& firmware = hp->firmware[core];
    firmware.write(kControl, 1, true);
    firmware.read(kStatus, state.status(), kAll,
                  [hp](uint32_t, bool) { hp->cover["COMMIT refused after a WAY_ENABLE change alone"]++; });

    // a refused RANK_CAP write does not count
    firmware.write(kRankCap, 3, true);
    firmware.write(kControl, 1, true);
    firmware.read(kStatus, state.status(), kAll,
                  [hp](uint32_t, bool) { hp->cover["COMMIT refused after a refused RANK_CAP write"]++; });
    firmware.read(kEpoch, 1, kAll);
    firmware.write(kRankCap, static_cast<uint32_t>(cap));
    state.previous = state.modulus();
    state.cap = cap;
    state.epoch = 2;
    state.busy = true;
    state.done = false;
    poll_done(*hp, core, hp->cycle + 5000, [hp, plan, core](uint32_t after) {
      BlockState& ready = plan->blocks[core];
      ready.busy = false;
      ready.done = true;
      check_status(*hp, ready, core, after);
      Firmware& again = hp->firmware[core];
      again.read(kEpoch, 2, kAll);
      again.write(kControl, 1);
      ready.narrow = false;
      again.read(kStatus, ready.status(), kAll, [hp](uint32_t, bool) { hp->cover["COMMIT accepted after the cap write"]++; });
    });
  });
}

TestConfig commit_before_cap(const std::string& name, uint64_t seed) {
  auto plan = std::make_shared<Plan>();
  auto run = std::make_shared<ResetRun>();
  run->target = 2;
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2);
  int lower = kMaxRankLog2 - 1;
  config.boot = [plan](Harness& h, int core) { boot_commit_refused(h, plan, core, kMaxRankLog2); };
  config.setup = [run](Harness& h) {
    auto mix = std::make_shared<Mix>();
    mix->shared_rate = 0.6;
    mix->burst_rate = 0.15;
    standard_mix(h, mix, 64, false);

    // the reset core offers every ready load, because a port left idle at random would let the load
    // injected during the reset miss the first cycle after it
    h.cores[run->target].load_port_rate = 1.0;
  };
  config.every_cycle = [plan, run](Harness& h, uint64_t) {
    plan->run(h);
    int core = run->target;
    if (h.in_reset[core] && h.cycle > 20 && h.cores[core].inject.empty()) {
      h.cores[core].inject.push_back(store((kSharedBase << 6) + 8, 3, 0));
      h.cores[core].inject.push_back(load((kSharedBase + 2) << 6));
    }
  };
  config.on_release = [plan, run, lower](Harness& h, int core) {
    Firmware& fw = h.firmware[core];
    plan->blocks[core] = BlockState{};
    Harness* hp = &h;
    fw.read(kWayEnable, 0xff, kAll);
    fw.read(kRankCap, static_cast<uint32_t>(kMaxRankLog2), kAll);
    fw.read(kEpoch, 0, kAll);
    fw.read(kStatus, kStatusReset, kAll);
    fw.write(kControl, 1, true);
    fw.read(kStatus, kStatusReset, kAll, [hp](uint32_t, bool) { hp->cover["COMMIT refused after a reset in a cap change"]++; });
    fw.write(kRankCap, static_cast<uint32_t>(lower));
    BlockState& block = plan->blocks[core];
    block.previous = block.modulus();
    block.cap = lower;
    block.epoch = 1;
    block.busy = true;
    poll_done(h, core, h.cycle + 5000, [hp, plan, run, core](uint32_t status) {
      BlockState& state = plan->blocks[core];
      state.busy = false;
      state.done = true;
      check_status(*hp, state, core, status);
      Firmware& firmware = hp->firmware[core];
      firmware.read(kEpoch, 1, kAll);
      firmware.write(kControl, 1);
      state.narrow = false;
      firmware.read(kStatus, state.status(), kAll, [run](uint32_t, bool) { run->recovered = true; });
    });
  };

  wait_cycles(plan, 1500);
  std::array<uint32_t, kCores> caps;
  caps.fill(static_cast<uint32_t>(lower));
  uint32_t others = 0xfu & ~(1u << run->target);
  change(plan, others, kRankCap, caps, "modulus change");
  plan->add("reset of core 2 in its cap change", [plan, run, lower](Harness& h) {
    int core = run->target;
    Firmware& fw = h.firmware[core];
    BlockState& block = plan->blocks[core];
    Harness* hp = &h;
    if (run->stage == 2) return run->recovered;
    if (!fw.idle() || run->stage == 1) return false;
    if (++run->attempts > 20) {
      h.fail(core_name(core) + "no STATUS read caught the cap change busy");
      return false;
    }
    block.previous = block.modulus();
    block.cap = lower;
    block.epoch = (block.epoch + 1) & 3;
    block.narrow = block.narrow || block.modulus() != block.previous;
    block.busy = true;
    block.done = false;
    fw.write(kRankCap, static_cast<uint32_t>(lower));
    run->stage = 1;
    fw.read_any(kStatus, [plan, run, hp, core](uint32_t status, bool) {
      BlockState& state = plan->blocks[core];
      check_status(*hp, state, core, status);
      if (!(status & kBusy)) {
        state.busy = false;
        state.done = true;
        run->stage = 0;
        return;
      }
      ResetEvent event;
      event.cycle = hp->cycle + 1;
      event.cores = 1u << core;
      event.length = 4;
      hp->config.resets.push_back(event);
      hp->cover["reset of one block while its cap change was busy"]++;
      run->recovered = false;
      run->stage = 2;
    });
    return false;
  });
  commit(plan, others);
  action(plan, "status of every core", [plan](Harness& h) {
    for (int c = 0; c < kCores; ++c) read_status(h, plan, c);
  });
  wait_idle(plan, 0xf);
  finish_plan(plan, 1500);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    for (const char* key : {"COMMIT refused at power-on", "COMMIT refused after a WAY_ENABLE change alone",
                            "COMMIT refused after a refused RANK_CAP write",
                            "COMMIT accepted after the cap write", "reset of one block while its cap change was busy",
                            "COMMIT refused after a reset in a cap change", "store allocated in the first cycle after reset",
                            "load issued in the first cycle after reset"})
      require_cover(h, key);
    h.figure = plan->figures(h);
  };
  return config;
}

// dr18 and dr19: a way disable at the largest cap as two changes, the cap and then the way, under
// stores only on four cores with every way dirty and snoops at the highest accepted rate
TestConfig change_time_pair(const std::string& name, uint64_t seed, bool backpressure) {
  auto plan = std::make_shared<Plan>();
  plan->enforce_limit = true;
  TestConfig config = plan_config(name, seed, plan, kMaxRankLog2);
  auto mix = std::make_shared<Mix>();
  mix->load_rate = 0.0;
  mix->shared_rate = 0.4;
  mix->burst_rate = 0.1;
  mix->fence_rate = 0.0;
  mix->max_delay = 1;
  config.setup = [plan, mix, backpressure](Harness& h) {
    standard_mix(h, mix, kRegionLines, true);
    Harness* hp = &h;
    h.home.on_request = [plan, hp](int core, int opcode, uint64_t, uint64_t) {
      if (opcode != 4 || !plan->blocks[core].busy) return;
      if (plan->changes[plan->change_index[core]].kind == "way disable") hp->cover["write-back during a way disable"]++;
    };
    for (Core& core : h.cores) {
      core.flush_rate = 0.0;
      core.exec_skip_rate = 0.0;
    }
    full_snoop_traffic(h, 0xf);
    h.home.config.valid_gap = 0.0;
    h.home.config.max_latency = 12;
    if (backpressure) {
      h.home.config.storm_ready = false;
      h.home.config.srsp_ready = 0.7;
      h.home.config.wdat_ready = 0.7;
      h.home.config.outbound_stall_limit = 4;
    }
  };
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  wait_filled(plan, mix);
  wait_cycles(plan, 600);
  for (int c = 0; c < kCores; ++c) ways[c] = 0xffu & ~(1u << ((c + static_cast<int>(seed)) % kL1Ways));
  procedure(plan, ways, kMaxRankLog2 - 1);
  wait_cycles(plan, 800);
  ways.fill(0xff);
  procedure(plan, ways, kMaxRankLog2);
  finish_plan(plan, 500);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    plan->note_all(h);
    uint64_t go_ahead = largest_go_ahead(h);
    h.figure = plan->figures(h) + "; limit " + std::to_string(kChangeLimit) + " a change, write-backs during way disables " +
               std::to_string(h.cover["write-back during a way disable"]) + ", largest write-back go-ahead " +
               std::to_string(go_ahead) + " cycles";
    if (go_ahead > kGoAheadLimit) h.fail("home node broke its go-ahead bound, so the change times do not count: " + h.figure);
    require_cover(h, "write-back during a way disable");
  };
  return config;
}

}  // namespace

// one way of one core disabled by the firmware procedure once start holds, at the cap of seven ways so
// that M stays and no narrow mode interrupts the traffic
TestConfig way_disable_procedure(const std::string& name, uint64_t seed, int core, int way,
                                 std::function<bool(Harness&)> start, uint64_t trailing) {
  auto plan = std::make_shared<Plan>();
  plan->enforce_limit = true;
  const int cap = log2_of(kL1Sets) + 2;
  TestConfig config = plan_config(name, seed, plan, cap);
  std::array<uint32_t, kCores> ways;
  ways.fill(0xff);
  plan->add("stimulus ready", start);
  ways[core] = 0xffu & ~(1u << way);
  procedure(plan, ways, cap);
  finish_plan(plan, trailing);
  config.finish = [plan](Harness& h) {
    require_plan(h, plan);
    h.figure = plan->figures(h);
  };
  return config;
}

std::vector<TestCase> reconfig_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"way_disable_locked", 71, [] { return way_disable_locked("way_disable_locked", 71, 3); }});
  tests.push_back({"way_disable_locked_2", 9, [] { return way_disable_locked("way_disable_locked_2", 9, 6); }});
  tests.push_back({"firmware_modulus", 72, [] { return firmware_modulus("firmware_modulus", 72); }});
  tests.push_back({"firmware_way_disable", 73, [] { return firmware_way_disable("firmware_way_disable", 73); }});
  for (uint64_t seed : {1ull, 2ull, 3ull}) {
    std::string name = "reconfig_time_" + std::to_string(seed);
    tests.push_back({name, 73 + seed, [name, seed] { return reconfig_time(name, 73 + seed, seed == 2); }});
  }
  tests.push_back({"dr9_walk_snoops", 77, [] { return walk_snoops("dr9_walk_snoops", 77); }});
  tests.push_back({"apb_reconfig_errors", 78, [] { return apb_reconfig_errors("apb_reconfig_errors", 78); }});
  tests.push_back({"reset_in_change", 79, [] { return reset_in_change("reset_in_change", 79); }});
  tests.push_back({"commit_withheld", 80, [] { return commit_withheld("commit_withheld", 80); }});
  tests.push_back({"dr15_exception_fill", 81, [] { return exception_fill("dr15_exception_fill", 81, true); }});
  tests.push_back({"dr15_no_exception", 82, [] { return exception_fill("dr15_no_exception", 82, false); }});
  tests.push_back({"dr16_back_to_back", 83, [] { return back_to_back("dr16_back_to_back", 83); }});
  tests.push_back({"dr17_commit_before_cap", 84, [] { return commit_before_cap("dr17_commit_before_cap", 84); }});
  for (uint64_t seed : {1ull, 2ull}) {
    std::string name = "dr18_dr19_change_time_" + std::to_string(seed);
    tests.push_back({name, 84 + seed, [name, seed] { return change_time_pair(name, 84 + seed, seed == 2); }});
  }
  return tests;
}
