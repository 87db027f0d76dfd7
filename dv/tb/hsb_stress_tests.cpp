#include <algorithm>
#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kMode = 0x008;
constexpr uint32_t kDrainTimer = 0x00c;
constexpr uint32_t kWatermark = 0x010;
constexpr uint32_t kWayEnable = 0x014;
constexpr uint32_t kRankCap = 0x018;
constexpr uint32_t kControl = 0x01c;
constexpr uint32_t kStatus = 0x020;
constexpr uint32_t kEpoch = 0x024;
constexpr uint32_t kCounterFirst = 0x040;
constexpr uint32_t kCounterLast = 0x058;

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

constexpr uint64_t kHotBase = 0x50000;
constexpr uint64_t kSharedBase = 0x58000;
constexpr uint64_t kOwnBase = 0x60000;
constexpr uint64_t kAmoBase = 0x68000;
constexpr uint64_t kUntouchedBase = 0x6c000;
constexpr uint64_t kModulus = static_cast<uint64_t>(kL1Sets) * kL1Ways;

constexpr uint64_t kChangeLimit = 2000;
constexpr uint64_t kChangeWatch = 20000;
constexpr uint64_t kRetireWatch = 20000;
constexpr uint64_t kInvalidWatch = 4000;

uint32_t build_value() {
  return static_cast<uint32_t>(log2_of(kSqEntries)) | (static_cast<uint32_t>(log2_of(kSbEntries)) << 6) |
         (static_cast<uint32_t>(kLoadPorts) << 12) | (static_cast<uint32_t>(kCommitWidth) << 14) |
         (static_cast<uint32_t>(log2_of(kL1Sets)) << 16) | (static_cast<uint32_t>(kL1Ways) << 20) |
         (static_cast<uint32_t>(log2_of(kMshrs)) << 24) | (static_cast<uint32_t>(log2_of(kGroupLines)) << 28);
}

int enabled_count(uint32_t mask) {
  int ways = 0;
  for (int w = 0; w < kL1Ways; ++w) ways += (mask >> w) & 1;
  return ways;
}

// log2 of sets times the largest power of two not above the enabled ways
int own_term(uint32_t mask) {
  int ways = enabled_count(mask);
  int bits = 0;
  while ((2 << bits) <= ways) ++bits;
  return log2_of(kL1Sets) + bits;
}

int modulus_log2(uint32_t ways, int cap) { return std::min(own_term(ways), cap); }

bool disables_a_way(uint32_t from, uint32_t to) { return (from & ~to & 0xffu) != 0; }

std::string who(int core) { return "core " + std::to_string(core) + ": "; }

Instr amo(int op, uint64_t addr, int size, uint64_t operand) {
  Instr instr;
  instr.kind = Kind::Amo;
  instr.amo_op = op;
  instr.addr = addr;
  instr.size = size;
  instr.data = operand;
  return instr;
}

// what the firmware expects of one block
struct Expect {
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

struct ChangeRecord {
  std::string kind;
  int core = 0;
  uint64_t written = 0;
  uint64_t done = 0;
  bool abandoned = false;
};

struct Write {
  int core = 0;
  uint32_t addr = 0;
  uint32_t value = 0;
};

// one step of a procedure: writes of one register on some blocks, or COMMIT on every block
struct Step {
  bool commit = false;
  std::vector<Write> writes;
  std::array<int, kCores> state{};
  bool last_change = false;
};

enum StepState { kPending = 0, kIssued = 1, kWritten = 2, kFinished = 3, kAfterRecovery = 4 };

enum class ResetKind { Alone, InChange, All };

struct Stress {
  // knobs
  uint64_t stimulus = 30000;
  int min_gap = 500;
  int max_gap = 2500;
  double illegal_rate = 1.0 / 150;
  int lowest_cap = 4;
  std::vector<ResetKind> reset_plan;

  // firmware state
  std::array<Expect, kCores> expect;
  std::array<uint32_t, kCores> target_ways{};
  std::array<int, kCores> target_cap{};
  std::array<bool, kCores> poll_pending{};
  std::array<int, kCores> current_change{};
  std::array<int, kCores> recovery{};
  std::array<bool, kCores> was_in_reset{};
  std::array<uint64_t, kCores> released{};
  std::vector<ChangeRecord> changes;
  std::deque<Step> steps;
  bool procedure_open = false;
  uint64_t next_procedure = 1500;
  uint64_t procedures = 0;
  bool stopping = false;
  int system_cap = kMaxRankLog2;
  std::array<uint32_t, kCores> system_ways{};

  // resets
  size_t next_reset = 0;
  uint64_t reset_after = 0;
  bool reset_armed = false;

  // lines a block held before its reset must miss afterwards
  std::array<uint64_t, kCores> reset_seq{};
  std::array<uint64_t, kCores> watch_until{};
  std::array<std::set<uint64_t>, kCores> requested;
  std::array<std::set<uint64_t>, kCores> written_lines;
  std::array<std::set<uint64_t>, kCores> checked_loads;

  // store commit to fence done
  std::array<uint64_t, kCores> stores_seen{};
  std::array<uint64_t, kCores> fences_seen{};
  std::array<uint64_t, kCores> last_store_commit{};
  std::array<uint64_t, kCores> measured_store{};
  std::array<std::deque<uint64_t>, kCores> fence_shadow;
  uint64_t visibility_worst = 0;
  uint64_t visibility_count = 0;
  int visibility_core = -1;
  uint64_t visibility_cycle = 0;
  uint64_t visibility_commit = 0;
  bool failure_noted = false;

  // traffic
  std::vector<uint64_t> hot;
  std::vector<uint64_t> shared;
  std::array<std::vector<uint64_t>, kCores> own;
  double load_rate = 0.3;
  double amo_rate = 0.006;
  double fence_rate = 0.004;
  double probe_rate = 0.01;
  double hot_rate = 0.3;
  double shared_rate = 0.3;
  double burst_rate = 0.06;
  int max_delay = 4;
  std::array<int, kCores> burst_left{};
  std::array<int, kCores> burst_step{};
  std::array<std::vector<uint64_t>, kCores> burst_lines;
  std::array<bool, kCores> fence_next{};

  uint64_t worst(const std::string& kind) const {
    const ChangeRecord* change = worst_change(kind);
    return change ? change->done - change->written : 0;
  }

  const ChangeRecord* worst_change(const std::string& kind) const {
    const ChangeRecord* found = nullptr;
    for (const ChangeRecord& change : changes)
      if (!change.abandoned && change.done && (kind.empty() || change.kind == kind) &&
          (!found || change.done - change.written > found->done - found->written))
        found = &change;
    return found;
  }
};

using StressPtr = std::shared_ptr<Stress>;

// traffic

Generator stress_generator(Harness* h, StressPtr s) {
  return [h, s](int core, Instr& out) {
    Random& rng = h->cores[core].rng;
    if (s->fence_next[core]) {
      s->fence_next[core] = false;
      out = fence();
      return true;
    }

    // bursts over hot lines run in ascending line order on even cores and descending on odd ones,
    // so that groups of two cores meet in opposite order
    if (s->burst_left[core] == 0 && rng.chance(s->burst_rate)) {
      std::vector<uint64_t>& burst = s->burst_lines[core];
      burst.clear();
      double pick = rng.next() / 18446744073709551616.0;
      const std::vector<uint64_t>& pool = pick < 0.5 ? s->hot : pick < 0.8 ? s->shared : s->own[core];
      int count = rng.range(2, 5);
      for (int i = 0; i < count; ++i) burst.push_back(pool[rng.below(pool.size())]);
      if (&pool == &s->hot) {
        std::sort(burst.begin(), burst.end());
        if (core & 1) std::reverse(burst.begin(), burst.end());
      }
      s->burst_left[core] = rng.range(4, 24);
      s->burst_step[core] = 0;
    }
    if (s->burst_left[core] > 0) {
      s->burst_left[core]--;
      const std::vector<uint64_t>& burst = s->burst_lines[core];
      uint64_t step = static_cast<uint64_t>(s->burst_step[core]++);
      out = store((burst[step % burst.size()] << 6) + 8 * ((step / burst.size()) % 8), 3, rng.next());
      out.sta_delay = rng.range(0, s->max_delay);
      out.std_delay = rng.range(0, s->max_delay);
      return true;
    }

    double pick = rng.next() / 18446744073709551616.0;
    if (pick < s->fence_rate) {
      out = fence();
      return true;
    }
    pick -= s->fence_rate;
    if (pick < s->amo_rate) {
      if (rng.chance(0.5)) {
        out = amo(1, (kAmoBase << 6) + 8 * rng.below(2), 3, 1);
      } else {
        uint64_t line = s->own[core][rng.below(s->own[core].size())];
        int size = rng.chance(0.5) ? 2 : 3;
        out = amo(rng.range(0, 8), (line << 6) + (rng.below(64) & ~((1ull << size) - 1)), size, rng.next());
      }
      out.sta_delay = rng.range(0, s->max_delay);
      out.std_delay = rng.range(0, s->max_delay);
      return true;
    }
    double where = rng.next() / 18446744073709551616.0;
    bool hot = where < s->hot_rate;
    bool shared = !hot && where < s->hot_rate + s->shared_rate;
    const std::vector<uint64_t>& lines = hot ? s->hot : shared ? s->shared : s->own[core];
    uint64_t line = lines[rng.below(lines.size())];
    bool tracked = hot || shared;
    int size = tracked ? (rng.chance(0.6) ? 3 : rng.range(0, 2)) : rng.range(0, 3);
    uint64_t addr = (line << 6) + (rng.below(64) & ~((1ull << size) - 1));
    if (rng.chance(s->load_rate)) {
      out = load(addr, size);
      out.issue_delay = rng.chance(0.2) ? rng.range(0, 10) : 0;
      return true;
    }
    if (tracked) {
      size = 3;
      addr &= ~7ull;
    }
    out = store(addr, size, size == 3 ? rng.next() : rng.next() & ((1ull << (8 << size)) - 1));
    out.sta_delay = rng.range(0, s->max_delay);
    out.std_delay = rng.range(0, s->max_delay);
    s->fence_next[core] = rng.chance(s->probe_rate);
    return true;
  };
}

// hot lines tie in rank under every modulus from 16 up and share sets
std::vector<uint64_t> hot_lines() {
  std::vector<uint64_t> lines;
  const uint64_t sets = static_cast<uint64_t>(kL1Sets);
  for (uint64_t offset : std::vector<uint64_t>{0, 16, 64, sets, 2 * sets + 1, kModulus / 2, kModulus, kModulus + 16})
    lines.push_back(kHotBase + offset);
  return lines;
}

void setup_traffic(Harness& h, StressPtr s) {
  s->hot = hot_lines();
  for (int i = 0; i < 16; ++i)
    s->shared.push_back(kSharedBase + static_cast<uint64_t>(i % 4) + kModulus * static_cast<uint64_t>(i / 4) +
                        (i >= 8 ? 37 * static_cast<uint64_t>(i) : 0));
  for (int c = 0; c < kCores; ++c) {
    for (int i = 0; i < 64; ++i) {
      uint64_t line = kOwnBase + 0x1000 * static_cast<uint64_t>(c) + 5 * static_cast<uint64_t>(i);
      s->own[c].push_back(line);
      h.checker.private_owner[line] = c;
    }
    h.checker.add_lines(Pool::Private, s->own[c]);
  }
  h.checker.add_lines(Pool::Shared, s->hot);
  h.checker.add_lines(Pool::Shared, s->shared);
  h.checker.add_lines(Pool::Amo, {kAmoBase});
  for (int c = 0; c < kCores; ++c) {
    h.cores[c].generator = stress_generator(&h, s);
    h.cores[c].flush_rate = 0.01;
  }

  // snoops at the highest rate every block accepts, weighted to the lines that get locked
  HomeConfig& home = h.home.config;
  home.snoop_lines = s->hot;
  home.snoop_storm = true;
  home.storm_core = -1;
  home.storm_mask = 0xf;
  home.storm_depth = 8;
  home.storm_ready = false;
  for (int c = 0; c < kCores; ++c) {
    std::vector<uint64_t>& lines = home.storm_lines[c];
    for (int copy = 0; copy < 3; ++copy) lines.insert(lines.end(), s->hot.begin(), s->hot.end());
    for (int copy = 0; copy < 2; ++copy) lines.insert(lines.end(), s->shared.begin(), s->shared.end());
    lines.insert(lines.end(), s->own[c].begin(), s->own[c].begin() + 32);
    for (int i = 0; i < 16; ++i) lines.push_back(kUntouchedBase + static_cast<uint64_t>(c * 64 + i * 7));
  }
}

// firmware accesses

void apb(Firmware& fw, bool write, uint32_t addr, uint32_t data, bool either, std::function<void(uint32_t, bool)> done) {
  ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.either = either;
  op.done = done;
  fw.ops.push_back(op);
}

void check_status(Harness& h, const Expect& block, int core, uint32_t status) {
  bool busy = status & kBusy;
  bool done = status & kDone;
  int modulus = static_cast<int>((status >> 8) & 0xf);
  if (busy && done) h.fail(who(core) + "STATUS " + hex(status) + " shows busy and done together");
  if (((status & kNarrow) != 0) != block.narrow)
    h.fail(who(core) + "STATUS " + hex(status) + " narrow bit, expected " + (block.narrow ? "set" : "clear"));
  if (status & kError) h.fail(who(core) + "STATUS " + hex(status) + " shows an L2 protocol error");
  if (block.busy) {
    if (!busy && !done) h.fail(who(core) + "STATUS " + hex(status) + " neither busy nor done after an accepted change");
    if (modulus != block.modulus() && (!busy || modulus != block.previous))
      h.fail(who(core) + "STATUS " + hex(status) + " shows M 2^" + std::to_string(modulus) + ", expected 2^" +
             std::to_string(block.modulus()) + (busy ? " or 2^" + std::to_string(block.previous) : ""));
  } else if ((status & kStatusFields) != block.status()) {
    h.fail(who(core) + "STATUS " + hex(status) + ", expected " + hex(block.status()));
  }
}

std::string change_kind(const Expect& before, uint32_t addr, uint32_t value) {
  if (addr == kRankCap) return static_cast<int>(value) == before.cap ? "repeated write" : "modulus change";
  if (value == before.ways) return "repeated write";
  return disables_a_way(before.ways, value) ? "way disable" : "way enable";
}

// expected effect of an accepted WAY_ENABLE or RANK_CAP write
void start_change(Harness& h, StressPtr s, int core, uint32_t addr, uint32_t value) {
  Expect& block = s->expect[core];
  std::string kind = change_kind(block, addr, value);
  block.previous = block.modulus();
  if (addr == kWayEnable) block.ways = value & 0xffu;
  else block.cap = static_cast<int>(value & 0xfu);
  block.epoch = (block.epoch + 1) & 3;
  block.narrow = block.narrow || block.modulus() != block.previous;
  block.busy = true;
  block.done = false;
  s->current_change[core] = static_cast<int>(s->changes.size());
  s->changes.push_back({kind, core, h.cycle, 0, false});
}

// called from the completion of an access, so the read-back goes in right behind it and ahead of
// any write already queued that could start the next change
void finish_change(Harness& h, StressPtr s, int core, bool read_back = true) {
  Expect& block = s->expect[core];
  block.busy = false;
  block.done = true;
  int index = s->current_change[core];
  if (index >= 0) s->changes[static_cast<size_t>(index)].done = h.cycle;
  s->current_change[core] = -1;
  if (!read_back) return;
  std::deque<ApbOp>& ops = h.firmware[core].ops;
  std::vector<std::pair<uint32_t, uint32_t>> reads = {
      {kEpoch, static_cast<uint32_t>(block.epoch)}, {kWayEnable, block.ways}, {kRankCap, static_cast<uint32_t>(block.cap)}};
  auto at = ops.empty() ? ops.end() : ops.begin() + 1;
  for (const auto& read : reads) {
    ApbOp op;
    op.addr = read.first;
    op.check = true;
    op.expect = read.second;
    at = ops.insert(at, op) + 1;
  }
}

// a status read that also ends the expected change once done shows
void read_status(Harness& h, StressPtr s, int core, std::function<void(uint32_t)> then = nullptr) {
  Harness* hp = &h;
  s->poll_pending[core] = true;
  h.firmware[core].read_any(kStatus, [hp, s, core, then](uint32_t status, bool) {
    s->poll_pending[core] = false;
    check_status(*hp, s->expect[core], core, status);
    if (s->expect[core].busy && (status & kDone) && !(status & kBusy)) finish_change(*hp, s, core);
    if (then) then(status);
  });
}

void poll(Harness& h, StressPtr s, int core) {
  if (s->expect[core].busy && !s->poll_pending[core] && h.firmware[core].idle()) read_status(h, s, core);
}

void write_change(Harness& h, StressPtr s, int core, uint32_t addr, uint32_t value, std::function<void()> written) {
  start_change(h, s, core, addr, value);
  size_t index = s->changes.size() - 1;
  Harness* hp = &h;
  apb(h.firmware[core], true, addr, value, false, [hp, s, index, written](uint32_t, bool) {
    s->changes[index].written = hp->cycle;
    if (written) written();
  });
}

bool usable(Harness& h, StressPtr s, int core) {
  return !h.in_reset[core] && !s->recovery[core] && h.firmware[core].idle() && !s->expect[core].busy;
}

// recovery after a reset and at boot: the system cap, then the block's ways one disable at a time,
// then COMMIT unless a procedure is open, whose own commit step then ends narrow mode
void recovery_step(Harness& h, StressPtr s, int core) {
  int& stage = s->recovery[core];
  Expect& block = s->expect[core];
  if (stage == 0 || h.in_reset[core]) return;
  if (block.busy) {
    poll(h, s, core);
    return;
  }
  if (!h.firmware[core].idle()) return;
  if (stage == 1) {
    write_change(h, s, core, kRankCap, static_cast<uint32_t>(s->target_cap[core]), nullptr);
    stage = 2;
    return;
  }
  if (stage == 2) {
    uint32_t extra = block.ways & ~s->target_ways[core] & 0xffu;
    if (extra) {
      uint32_t lowest = extra & (~extra + 1);
      write_change(h, s, core, kWayEnable, block.ways & ~lowest, nullptr);
      return;
    }
    stage = 3;
  }
  if (!s->procedure_open) {
    h.firmware[core].write(kControl, 1);
    block.narrow = false;
    read_status(h, s, core);
  }
  h.cover["block recovered by the procedure for a hart reset alone"]++;
  stage = 0;
}

void begin_recovery(Harness& h, StressPtr s, int core, bool read_reset_values) {
  s->expect[core] = Expect{};
  s->current_change[core] = -1;
  s->poll_pending[core] = false;
  s->recovery[core] = 1;
  if (!read_reset_values) return;
  Firmware& fw = h.firmware[core];
  fw.read(kId, 0x48530100u, kAll);
  fw.read(kBuild, build_value(), kAll);
  fw.read(kMode, 2, kAll);
  fw.read(kDrainTimer, 64, kAll);
  fw.read(kWatermark, kWatermarkReset, kAll);
  fw.read(kWayEnable, 0xff, kAll);
  fw.read(kRankCap, static_cast<uint32_t>(kMaxRankLog2), kAll);
  fw.read(kEpoch, 0, kAll);
  fw.read(kStatus, kStatusReset, kAll);
}

// the first access after a reset reads one register whose reset value is known; the counters are
// still zero because nothing can have been counted yet
void first_access(Harness& h, int core) {
  static const std::vector<std::pair<uint32_t, uint32_t>> values = {
      {kId, 0x48530100u},  {kMode, 2},         {kDrainTimer, 64}, {kWatermark, kWatermarkReset},
      {kWayEnable, 0xff},  {kStatus, kStatusReset}, {kEpoch, 0}, {kCounterFirst, 0},
      {kCounterLast, 0},   {kRankCap, static_cast<uint32_t>(kMaxRankLog2)}};
  const auto& pick = values[h.rng.below(values.size())];
  Harness* hp = &h;
  h.firmware[core].read(pick.first, pick.second, kAll, [hp](uint32_t, bool) { hp->cover["apb read in the first cycle after reset"]++; });
}

// refused accesses

std::vector<uint32_t> unmapped() {
  std::vector<uint32_t> list;
  for (uint32_t addr = 0x028; addr < kCounterFirst; addr += 4) list.push_back(addr);
  for (uint32_t addr = kCounterLast + 4; addr < 0x1000; addr += 4) list.push_back(addr);
  return list;
}

// a mask that disables two of the enabled ways and keeps at least one way on
bool two_disabled(Random& rng, uint32_t ways, uint32_t& mask) {
  std::vector<int> on;
  std::vector<int> off;
  for (int w = 0; w < kL1Ways; ++w) ((ways >> w) & 1 ? on : off).push_back(w);
  if (on.size() < 2) return false;
  std::shuffle(on.begin(), on.end(), rng.engine);
  mask = ways & ~(1u << on[0]) & ~(1u << on[1]);
  if (mask == 0 || rng.chance(0.3)) {
    if (off.empty()) return false;
    mask |= 1u << off[rng.below(off.size())];
  }
  return mask != 0;
}

void refused_write(Harness& h, StressPtr s, int core, uint32_t addr, uint32_t value, const std::string& name) {
  Firmware& fw = h.firmware[core];
  const Expect& block = s->expect[core];
  bool during = block.busy;
  h.cover["refused " + name]++;
  if (during) h.cover["refused access during a change"]++;
  fw.write(addr, value, true);

  // registers that a change is moving are read back once it is done
  switch (addr) {
    case kId:
      fw.read(kId, 0x48530100u, kAll);
      break;
    case kBuild:
      fw.read(kBuild, build_value(), kAll);
      break;
    case kMode:
      fw.read(kMode, 2, kAll);
      break;
    case kDrainTimer:
      fw.read(kDrainTimer, 64, kAll);
      break;
    case kWatermark:
      fw.read(kWatermark, kWatermarkReset, kAll);
      break;
    case kEpoch:
    case kWayEnable:
    case kRankCap:
      if (!during) {
        fw.read(kEpoch, static_cast<uint32_t>(block.epoch), kAll);
        fw.read(kWayEnable, block.ways, kAll);
        fw.read(kRankCap, static_cast<uint32_t>(block.cap), kAll);
      }
      break;
    default:
      break;
  }
  read_status(h, s, core);
}

// a write that is refused only while the change runs: the status read just before it decides
void busy_write(Harness& h, StressPtr s, int core, uint32_t addr, uint32_t value, const std::string& name) {
  auto busy_seen = std::make_shared<bool>(false);
  read_status(h, s, core, [busy_seen](uint32_t status) { *busy_seen = (status & kBusy) != 0; });
  Harness* hp = &h;
  apb(h.firmware[core], true, addr, value, true, [hp, s, core, addr, value, name, busy_seen](uint32_t, bool error) {
    Expect& block = s->expect[core];
    if (error) {
      if (!*busy_seen) {
        hp->fail(who(core) + name + " refused although the STATUS read just before showed no change busy");
        return;
      }
      hp->cover["refused " + name + " during a change"]++;
      hp->cover["refused access during a change"]++;
      return;
    }

    // accepted: the change before it had ended, so this write starts one of its own
    hp->cover["accepted " + name + " just after a change ended"]++;
    if (block.busy) finish_change(*hp, s, core, addr == kControl);
    if (addr == kControl) {
      block.narrow = false;
      return;
    }
    start_change(*hp, s, core, addr, value);
    s->changes.back().written = hp->cycle;
  });
  read_status(h, s, core);
}

void inject_refused(Harness& h, StressPtr s, int core) {
  Random& rng = h.rng;
  Firmware& fw = h.firmware[core];
  const Expect& block = s->expect[core];
  static const std::vector<uint32_t> holes = unmapped();
  switch (rng.below(12)) {
    case 0: {
      uint32_t addr = holes[rng.below(holes.size())];
      h.cover["refused unmapped read"]++;
      if (block.busy) h.cover["refused access during a change"]++;
      fw.read_error(addr);
      read_status(h, s, core);
      break;
    }
    case 1: {
      uint32_t addr = holes[rng.below(holes.size())];
      refused_write(h, s, core, addr, static_cast<uint32_t>(rng.next()), "unmapped write");
      fw.read_error(addr);
      break;
    }
    case 2: {
      static const uint32_t read_only[] = {kId, kBuild, kEpoch};
      uint32_t addr = read_only[rng.below(3)];
      refused_write(h, s, core, addr, static_cast<uint32_t>(rng.next()), "write to a read-only register");
      break;
    }
    case 3: {
      uint32_t addr = kCounterFirst + 4 * static_cast<uint32_t>(rng.below((kCounterLast - kCounterFirst) / 4 + 1));
      auto before = std::make_shared<uint32_t>(0);
      fw.read_any(addr, [before](uint32_t value, bool) { *before = value; });
      refused_write(h, s, core, addr, static_cast<uint32_t>(rng.below(16)), "counter write");
      Harness* hp = &h;
      fw.read_any(addr, [hp, core, addr, before](uint32_t value, bool) {
        if (value < *before)
          hp->fail(who(core) + "counter " + hex(addr) + " went from " + hex(*before) + " to " + hex(value) +
                   " across a refused write");
      });
      break;
    }
    case 4:
      refused_write(h, s, core, kMode, 3, "MODE 3");
      break;
    case 5:
      refused_write(h, s, core, kDrainTimer, 0, "DRAIN_TIMER 0");
      break;
    case 6: {
      static const uint32_t values[] = {0, kSbEntries + 1, 0x100u + kSbEntries, 0x80000001u};
      refused_write(h, s, core, kWatermark, values[rng.below(4)], "WATERMARK out of range");
      break;
    }
    case 7: {
      static const uint32_t values[] = {0x00, 0x100, 0xff00, 0xffffff00u};
      refused_write(h, s, core, kWayEnable, values[rng.below(4)], "WAY_ENABLE with no way");
      break;
    }
    case 8: {
      uint32_t mask = 0;
      if (two_disabled(rng, block.ways, mask)) refused_write(h, s, core, kWayEnable, mask, "WAY_ENABLE disabling two ways");
      break;
    }
    case 9: {
      uint32_t value = rng.chance(0.5) ? static_cast<uint32_t>(rng.below(4))
                                       : static_cast<uint32_t>(rng.range(kMaxRankLog2 + 1, 15));
      if (value <= 15 && (value < 4 || static_cast<int>(value) > kMaxRankLog2))
        refused_write(h, s, core, kRankCap, value, "RANK_CAP out of range");
      break;
    }
    case 10:
      // the value of the running change, so that an acceptance only repeats it
      if (block.busy) {
        if (rng.chance(0.5)) busy_write(h, s, core, kWayEnable, block.ways, "WAY_ENABLE");
        else busy_write(h, s, core, kRankCap, static_cast<uint32_t>(block.cap), "RANK_CAP");
      }
      break;
    default:
      // only in the last change of a procedure, after every write of it has landed, where an early
      // COMMIT is what the procedure does next anyway
      if (block.busy && !s->steps.empty() && s->steps.front().last_change) {
        bool landed = true;
        for (int state : s->steps.front().state) landed = landed && state != kPending && state != kIssued;
        if (landed) busy_write(h, s, core, kControl, 1, "COMMIT");
      }
      break;
  }
}

// procedures

int limit_cap(const std::array<uint32_t, kCores>& ways, const Harness& h) {
  int limit = std::min(kMaxRankLog2, log2_of(static_cast<uint64_t>(h.home.config.filter_sets)));
  for (uint32_t mask : ways) limit = std::min(limit, own_term(mask));
  return limit;
}

uint32_t random_ways(Random& rng, uint32_t ways) {
  std::vector<int> on;
  std::vector<int> off;
  for (int w = 0; w < kL1Ways; ++w) ((ways >> w) & 1 ? on : off).push_back(w);
  uint32_t next = ways;
  bool disable = on.size() > 1 && (off.empty() || rng.chance(0.5));
  bool enable = !off.empty() && (!disable || rng.chance(0.3));
  if (enable) {
    int count = rng.range(1, static_cast<int>(std::min<size_t>(off.size(), 3)));
    std::shuffle(off.begin(), off.end(), rng.engine);
    for (int i = 0; i < count; ++i) next |= 1u << off[static_cast<size_t>(i)];
  }
  if (disable) next &= ~(1u << on[rng.below(on.size())]);
  return next;
}

void plan_procedure(Harness& h, StressPtr s) {
  Random& rng = h.rng;
  std::array<uint32_t, kCores> ways = s->system_ways;
  bool any = false;

  // the first two procedures disable a way and enable it again, so every run has both
  if (s->procedures == 0) {
    int core = static_cast<int>(rng.below(kCores));
    ways[core] &= ~(1u << rng.below(kL1Ways));
    any = true;
  } else if (s->procedures == 1) {
    for (int c = 0; c < kCores; ++c) {
      any = any || ways[c] != 0xff;
      ways[c] = 0xff;
    }
  }
  for (int c = 0; c < kCores && s->procedures > 1; ++c)
    if (rng.chance(0.4)) {
      ways[c] = random_ways(rng, ways[c]);
      any = true;
    }
  int limit = limit_cap(ways, h);
  int cap = limit;
  if (rng.chance(0.5)) cap = rng.range(std::max(s->lowest_cap, limit - 3), limit);
  if (!any && cap == s->system_cap) cap = cap > s->lowest_cap && rng.chance(0.6) ? cap - 1 : limit;

  auto all_caps = [](int value) {
    Step step;
    for (int c = 0; c < kCores; ++c) step.writes.push_back({c, kRankCap, static_cast<uint32_t>(value)});
    return step;
  };
  std::vector<Step> list;
  if (cap < s->system_cap) list.push_back(all_caps(cap));
  Step way_step;
  for (int c = 0; c < kCores; ++c)
    if (ways[c] != s->system_ways[c]) way_step.writes.push_back({c, kWayEnable, ways[c]});
  if (!way_step.writes.empty()) list.push_back(way_step);
  if (cap > s->system_cap) list.push_back(all_caps(cap));

  // a write of the current value runs a change without a walk
  if (list.empty()) {
    Step repeat;
    for (int c = 0; c < kCores; ++c)
      if (rng.chance(0.5)) repeat.writes.push_back({c, kWayEnable, ways[c]});
    if (repeat.writes.empty()) repeat.writes.push_back({0, kRankCap, static_cast<uint32_t>(cap)});
    list.push_back(repeat);
  }
  list.back().last_change = true;
  Step commit;
  commit.commit = true;
  list.push_back(commit);
  for (Step& step : list) s->steps.push_back(step);
  s->system_cap = cap;
  s->system_ways = ways;
  s->procedure_open = true;
  s->procedures++;
  h.cover["procedure"]++;
}

void run_step(Harness& h, StressPtr s) {
  if (s->steps.empty()) return;
  Step& step = s->steps.front();
  bool finished = true;
  if (step.commit) {
    for (int c = 0; c < kCores; ++c) {
      int& state = step.state[static_cast<size_t>(c)];
      if (state == kFinished) continue;
      finished = false;
      if (state != kPending) continue;
      if (!usable(h, s, c)) {
        if (!s->recovery[c] && !h.in_reset[c]) poll(h, s, c);
        continue;
      }
      state = kIssued;
      s->expect[c].narrow = false;
      apb(h.firmware[c], true, kControl, 1, false, [s, c](uint32_t, bool) {
        if (!s->steps.empty() && s->steps.front().commit) s->steps.front().state[static_cast<size_t>(c)] = kFinished;
      });
      read_status(h, s, c);
    }
  } else {
    for (const Write& write : step.writes) {
      int c = write.core;
      int& state = step.state[static_cast<size_t>(c)];
      switch (state) {
        case kPending:
          finished = false;
          if (!usable(h, s, c)) {
            if (!s->recovery[c] && !h.in_reset[c]) poll(h, s, c);
            break;
          }
          if (write.addr == kWayEnable) s->target_ways[c] = write.value;
          else s->target_cap[c] = static_cast<int>(write.value);
          state = kIssued;
          write_change(h, s, c, write.addr, write.value, [s, c]() {
            if (!s->steps.empty() && !s->steps.front().commit) s->steps.front().state[static_cast<size_t>(c)] = kWritten;
          });
          break;
        case kIssued:
          finished = false;
          break;
        case kWritten:
          finished = false;
          if (s->expect[c].busy) poll(h, s, c);
          else state = kFinished;
          break;
        case kAfterRecovery:
          finished = false;
          if (!s->recovery[c] && !h.in_reset[c]) state = kFinished;
          break;
        default:
          break;
      }
    }
  }
  if (!finished) return;
  bool was_commit = step.commit;
  s->steps.pop_front();
  if (was_commit) {
    s->procedure_open = false;
    s->next_procedure = h.cycle + static_cast<uint64_t>(h.rng.range(s->min_gap, s->max_gap));
  }
}

// resets: a block alone in mid-traffic, a block whose STATUS has just shown a change busy, and every block

void schedule_reset(Harness& h, uint32_t cores, const std::string& what) {
  ResetEvent event;
  event.cycle = h.cycle + 1;
  event.cores = cores;
  event.length = h.rng.range(4, 8);
  h.config.resets.push_back(event);
  h.cover[what]++;
}

void drive_resets(Harness& h, StressPtr s) {
  if (s->next_reset >= s->reset_plan.size() || h.cycle < s->reset_after || s->stopping) return;
  for (int c = 0; c < kCores; ++c)
    if (h.in_reset[c] || s->recovery[c]) return;
  ResetKind kind = s->reset_plan[s->next_reset];
  int core = static_cast<int>(h.rng.below(kCores));
  if (kind == ResetKind::All) {
    schedule_reset(h, 0xf, "reset of every block");
  } else if (kind == ResetKind::Alone) {
    if (s->expect[core].busy) return;
    schedule_reset(h, 1u << core, "reset of one block in mid-traffic");
  } else {
    if (s->reset_armed) return;
    for (int c = 0; c < kCores; ++c) {
      if (!s->expect[c].busy || s->poll_pending[c] || !h.firmware[c].idle()) continue;
      s->reset_armed = true;
      Harness* hp = &h;
      read_status(h, s, c, [hp, s, c](uint32_t status) {
        s->reset_armed = false;
        if (!(status & kBusy) || hp->in_reset[c]) return;
        bool drain = ((status >> 8) & 0xf) == static_cast<uint32_t>(s->expect[c].previous) &&
                     s->expect[c].previous != s->expect[c].modulus();
        schedule_reset(*hp, 1u << c, drain ? "reset of one block while its change drained" : "reset of one block in a change");
        s->next_reset++;
        s->reset_after = hp->cycle + 2000;
      });
      return;
    }
    return;
  }
  s->next_reset++;
  s->reset_after = h.cycle + 2000;
}

// what the firmware loses and the steps skip when a block enters reset
void on_reset_entry(Harness& h, StressPtr s, int core) {
  int index = s->current_change[core];
  if (index >= 0) s->changes[static_cast<size_t>(index)].abandoned = true;
  s->expect[core] = Expect{};
  s->current_change[core] = -1;
  s->poll_pending[core] = false;
  s->recovery[core] = 0;
  if (!s->steps.empty()) {
    Step& step = s->steps.front();
    int& state = step.state[static_cast<size_t>(core)];
    if (step.commit) state = kPending;
    else if (state == kIssued || state == kWritten) state = kAfterRecovery;
  }
  s->fence_shadow[core].clear();
  s->requested[core].clear();
  s->written_lines[core].clear();
  s->checked_loads[core].clear();
  s->reset_seq[core] = h.cores[core].next_seq;
  s->watch_until[core] = 0;
  s->stores_seen[core] = h.cores[core].counters.stores;
  s->fences_seen[core] = h.cores[core].counters.fences;
}

// a load after a reset that completes on a line the block neither requested nor wrote since the reset
// read a line that the reset should have invalidated
void check_invalid_lines(Harness& h, StressPtr s, int core) {
  if (h.cycle > s->watch_until[core]) return;
  for (const Instr& instr : h.cores[core].rob) {
    if (instr.seq < s->reset_seq[core]) continue;
    uint64_t line = instr.addr >> 6;
    if (instr.kind == Kind::Store || instr.kind == Kind::Amo) {
      s->written_lines[core].insert(line);
      continue;
    }
    if (instr.kind != Kind::Load || !instr.completed || !s->checked_loads[core].insert(instr.seq).second) continue;
    if (s->written_lines[core].count(line) || s->requested[core].count(line)) {
      h.cover["load after reset on a line fetched or written since"]++;
      continue;
    }
    h.fail(who(core) + "load " + hex(instr.addr) + " completed " + std::to_string(h.cycle - s->released[core]) +
           " cycles after reset without a request for its line, so the line was still valid");
  }
}

// largest time from the commit of the youngest store before a fence to that fence's s_fence_done;
// stores become visible in commit order, so it is the visibility time of that store
void track_visibility(Harness& h, StressPtr s, int core) {
  Core& model = h.cores[core];
  if (model.counters.stores != s->stores_seen[core]) {
    s->stores_seen[core] = model.counters.stores;
    s->last_store_commit[core] = h.cycle;
  }
  uint64_t pushed = model.counters.fences - s->fences_seen[core];
  s->fences_seen[core] = model.counters.fences;
  std::deque<uint64_t>& shadow = s->fence_shadow[core];
  for (uint64_t i = 0; i < pushed; ++i) {
    bool fresh = s->last_store_commit[core] > s->measured_store[core];
    shadow.push_back(fresh ? s->last_store_commit[core] : 0);
    s->measured_store[core] = s->last_store_commit[core];
  }
  while (shadow.size() > model.fences_waiting.size()) {
    uint64_t commit = shadow.front();
    shadow.pop_front();
    if (!commit) continue;
    uint64_t time = h.cycle - commit;
    s->visibility_count++;
    if (time > s->visibility_worst) {
      s->visibility_worst = time;
      s->visibility_core = core;
      s->visibility_cycle = h.cycle;
      s->visibility_commit = commit;
    }
  }
}

// the changes around a failure, for the log
void note_changes(Harness& h, StressPtr s) {
  for (const ChangeRecord& change : s->changes) {
    if (change.written + 4000 < h.cycle && change.done && change.done + 4000 < h.cycle) continue;
    h.note(who(change.core) + change.kind + " written at cycle " + std::to_string(change.written) +
           (change.abandoned ? ", abandoned by a reset"
                             : change.done ? ", done at cycle " + std::to_string(change.done) : ", not done"));
  }
  for (int c = 0; c < kCores; ++c)
    for (const auto& entry : h.home.ports[c].txns)
      h.note(who(c) + "open transaction id " + std::to_string(entry.first) + " opcode " + std::to_string(entry.second.opcode) +
             " line " + hex(entry.second.line) + " from cycle " + std::to_string(entry.second.start_cycle) +
             (entry.second.granted ? ", granted" : "") + (entry.second.go_ahead ? ", go-ahead" : ""));
  for (int c = 0; c < kCores; ++c)
    h.note(who(c) + "expected ways " + hex(s->expect[c].ways) + ", cap " + std::to_string(s->expect[c].cap) + ", epoch " +
           std::to_string(s->expect[c].epoch) + (s->expect[c].narrow ? ", narrow" : "") + (s->expect[c].busy ? ", busy" : ""));
}

void every_cycle(Harness& h, StressPtr s) {
  if (h.failed) {
    if (!s->failure_noted) note_changes(h, s);
    s->failure_noted = true;
    return;
  }
  bool running = false;
  for (const Core& core : h.cores) running = running || core.running;

  for (int c = 0; c < kCores; ++c) {
    if (h.in_reset[c] && !s->was_in_reset[c] && h.cycle > 20) on_reset_entry(h, s, c);
    s->was_in_reset[c] = h.in_reset[c];
    if (h.in_reset[c] && h.cycle > 20) {
      if (h.firmware[c].ops.empty()) first_access(h, c);
      if (h.cores[c].inject.empty()) {
        h.cores[c].inject.push_back(store((s->hot[static_cast<size_t>(c)] << 6) + 8 * static_cast<uint64_t>(c)));
        h.cores[c].inject.push_back(load(s->hot[static_cast<size_t>(c) + 1] << 6));
      }
      continue;
    }
    recovery_step(h, s, c);
    check_invalid_lines(h, s, c);
    track_visibility(h, s, c);
  }
  if (!running || h.failed) return;

  // watchdogs
  for (int c = 0; c < kCores; ++c) {
    const Core& core = h.cores[c];
    if (h.in_reset[c] || core.draining) continue;
    uint64_t since = std::max(core.last_retire_cycle, s->released[c]);
    if (h.cycle > since + kRetireWatch) {
      h.fail(who(c) + "nothing retired for " + std::to_string(kRetireWatch) + " cycles; " + core.describe() + "; " +
             h.home.describe());
      return;
    }
  }
  for (const ChangeRecord& change : s->changes)
    if (!change.abandoned && !change.done && change.written && h.cycle > change.written + kChangeWatch) {
      h.fail(who(change.core) + change.kind + " not done " + std::to_string(kChangeWatch) + " cycles after its write");
      return;
    }

  // refused accesses at random times, ahead of the status polls that would otherwise keep the firmware busy
  if (!s->stopping)
    for (int c = 0; c < kCores; ++c)
      if (!h.in_reset[c] && !s->recovery[c] && h.firmware[c].idle() && !s->poll_pending[c] && h.rng.chance(s->illegal_rate))
        inject_refused(h, s, c);

  drive_resets(h, s);
  run_step(h, s);
  if (!s->stopping && s->steps.empty() && h.cycle >= s->next_procedure) {
    bool ready = true;
    for (int c = 0; c < kCores; ++c) ready = ready && !h.in_reset[c] && !s->recovery[c];
    if (ready) plan_procedure(h, s);
  }

  // the end: no new procedure, the open one finished, every block recovered
  if (h.cycle >= s->stimulus) s->stopping = true;
  if (s->stopping && s->steps.empty() && !h.stop_stimulus) {
    bool quiet = true;
    for (int c = 0; c < kCores; ++c) quiet = quiet && !h.in_reset[c] && !s->recovery[c] && !s->expect[c].busy;
    if (quiet) h.stop_stimulus = true;
    else
      for (int c = 0; c < kCores; ++c)
        if (!h.in_reset[c] && !s->recovery[c]) poll(h, s, c);
  }
}

std::string figures(Harness& h, StressPtr s) {
  std::string text = "worst change ";
  const ChangeRecord* worst = s->worst_change("");
  if (worst)
    text += h.change_breakdown(worst->core, worst->written, worst->done) + " (" + who(worst->core) + worst->kind +
            " written at cycle " + std::to_string(worst->written) + ")";
  else
    text += "none";
  text += " (";
  bool first = true;
  for (const char* kind : {"modulus change", "way disable", "way enable", "repeated write"}) {
    int count = 0;
    for (const ChangeRecord& change : s->changes) count += change.kind == kind && change.done && !change.abandoned;
    const ChangeRecord* change = s->worst_change(kind);
    if (!change) continue;
    text += std::string(first ? "" : ", ") + kind + " " + h.change_breakdown(change->core, change->written, change->done) +
            " over " + std::to_string(count);
    first = false;
  }
  int abandoned = 0;
  for (const ChangeRecord& change : s->changes) abandoned += change.abandoned;
  text += "), procedures " + std::to_string(s->procedures) + ", changes abandoned by reset " + std::to_string(abandoned);
  text += "; store commit to visibility worst " + std::to_string(s->visibility_worst) + " cycles over " +
          std::to_string(s->visibility_count) + " fenced stores";
  if (s->visibility_core >= 0) {
    int overlapping = 0;
    uint64_t busy = 0;
    for (const ChangeRecord& change : s->changes) {
      if (change.core != s->visibility_core || !change.written) continue;
      uint64_t end = change.done ? change.done : s->visibility_cycle;
      uint64_t from = std::max(change.written, s->visibility_commit);
      uint64_t until = std::min(end, s->visibility_cycle);
      if (from >= until) continue;
      overlapping++;
      busy += until - from;
    }
    std::string line;
    for (auto it = h.checker.stores.rbegin(); it != h.checker.stores.rend(); ++it)
      if (it->core == s->visibility_core && it->committed && it->commit_cycle == s->visibility_commit) {
        line = ", line " + hex(it->word >> 3);
        break;
      }
    text += " (core " + std::to_string(s->visibility_core) + line + ", committed at cycle " + std::to_string(s->visibility_commit) +
            ", " + std::to_string(overlapping) + " changes busy for " + std::to_string(busy) + " of those cycles)";
  }
  uint64_t go_ahead = 0;
  for (const Port& port : h.home.ports) go_ahead = std::max(go_ahead, port.max_go_ahead);
  text += "; largest write-back go-ahead " + std::to_string(go_ahead) + " cycles";
  text += "; refused accesses " + std::to_string(h.cover["refused access during a change"]) + " during a change";
  return text;
}

struct Options {
  uint64_t stimulus = 30000;
  double outbound_ready = 0.7;
  bool bounded = true;
  std::vector<ResetKind> resets;
};

TestConfig stress(const std::string& name, uint64_t seed, const Options& options) {
  auto s = std::make_shared<Stress>();
  s->stimulus = options.stimulus;
  s->reset_plan = options.resets;
  s->target_ways.fill(0xff);
  s->target_cap.fill(kMaxRankLog2);
  s->system_ways.fill(0xff);
  s->current_change.fill(-1);
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 10000000;
  config.max_cycles = options.stimulus * 3 + 60000;
  config.check_apb_in_reset = true;
  config.setup = [s, options](Harness& h) {
    setup_traffic(h, s);
    h.home.config.srsp_ready = options.outbound_ready;
    h.home.config.wdat_ready = options.outbound_ready;
    h.home.config.req_ready = 0.7;
    h.home.config.outbound_stall_limit = options.bounded ? 4 : 0;
    if (options.bounded) h.home.config.valid_gap = 0.0;
    for (Firmware& fw : h.firmware) fw.drive_in_reset = true;
    s->reset_after = 3000 + h.rng.below(2000);
    Harness* hp = &h;
    h.home.on_request = [s, hp](int core, int, uint64_t line, uint64_t) {
      if (!hp->in_reset[core]) s->requested[core].insert(line);
    };
  };
  config.boot = [s](Harness& h, int core) {
    s->released[core] = h.cycle;
    begin_recovery(h, s, core, false);
  };
  config.on_release = [s](Harness& h, int core) {
    s->released[core] = h.cycle;
    s->watch_until[core] = h.cycle + kInvalidWatch;
    begin_recovery(h, s, core, true);
  };
  config.every_cycle = [s](Harness& h, uint64_t) { every_cycle(h, s); };
  config.finish = [s, options](Harness& h) {
    h.figure = figures(h, s);
    if (!s->steps.empty()) h.fail("a procedure did not finish");
    if (options.bounded && s->worst("") > kChangeLimit)
      h.fail_last("worst change " + std::to_string(s->worst("")) + " cycles from the write to done, limit " +
                  std::to_string(kChangeLimit));
    for (const ChangeRecord& change : s->changes)
      if (!change.abandoned && !change.done) h.fail(who(change.core) + change.kind + " written at cycle " +
                                                    std::to_string(change.written) + " never showed done");
    std::vector<std::string> needed = {"refused access during a change", "procedure"};
    for (const char* kind : {"way disable", "way enable", "modulus change"}) {
      int count = 0;
      for (const ChangeRecord& change : s->changes) count += change.kind == kind && change.done;
      if (!count) h.fail(std::string("no ") + kind + " completed");
    }
    for (ResetKind kind : options.resets) {
      if (kind == ResetKind::All) needed.push_back("reset of every block");
      if (kind == ResetKind::Alone) needed.push_back("reset of one block in mid-traffic");
    }
    if (!options.resets.empty()) {
      needed.push_back("apb read in the first cycle after reset");
      needed.push_back("store allocated in the first cycle after reset");
      needed.push_back("load issued in the first cycle after reset");
      needed.push_back("snoop sent in the first cycle after reset");
      needed.push_back("load after reset on a line fetched or written since");
      if (std::find(options.resets.begin(), options.resets.end(), ResetKind::InChange) != options.resets.end() &&
          !h.cover["reset of one block while its change drained"] && !h.cover["reset of one block in a change"])
        h.fail("cover point not reached: reset of one block while STATUS showed a change busy");
      if (s->next_reset < options.resets.size())
        h.fail("only " + std::to_string(s->next_reset) + " of " + std::to_string(options.resets.size()) + " resets ran");
    }
    for (const std::string& key : needed)
      if (!h.cover[key]) h.fail("cover point not reached: " + key);

  };
  return config;
}

}  // namespace

std::vector<TestCase> stress_tests() {
  std::vector<TestCase> tests;
  for (uint64_t seed : {101ull, 102ull, 103ull}) {
    std::string name = "stress_reconfig_" + std::to_string(seed - 100);
    tests.push_back({name, seed, [name, seed] {
                       Options options;
                       options.bounded = seed != 103;
                       options.outbound_ready = seed == 103 ? 0.5 : 0.7;
                       return stress(name, seed, options);
                     }});
  }
  for (uint64_t seed : {111ull, 112ull, 113ull}) {
    std::string name = "stress_reset_" + std::to_string(seed - 110);
    tests.push_back({name, seed, [name, seed] {
                       Options options;
                       options.resets = {ResetKind::Alone, ResetKind::InChange, ResetKind::All, ResetKind::InChange};
                       std::rotate(options.resets.begin(), options.resets.begin() + static_cast<long>(seed % 3),
                                   options.resets.begin() + 3);
                       return stress(name, seed, options);
                     }});
  }
  return tests;
}
