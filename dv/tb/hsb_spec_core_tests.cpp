#include <algorithm>
#include <functional>
#include <map>
#include <memory>
#include <set>

#include "hsb_bits.h"
#include "hsb_tb.h"

namespace {

constexpr uint32_t kMode = 0x008;
constexpr uint32_t kDrainTimer = 0x00c;
constexpr uint32_t kWatermark = 0x010;
constexpr uint32_t kWayEnable = 0x014;
constexpr uint32_t kRankCap = 0x018;
constexpr uint32_t kControl = 0x01c;
constexpr uint32_t kStatus = 0x020;
constexpr uint32_t kEpoch = 0x024;
constexpr uint32_t kCntMerge = 0x044;
constexpr uint32_t kCntWrite = 0x048;
constexpr uint32_t kCntGroup = 0x04c;
constexpr uint32_t kCntLock = 0x050;
constexpr uint32_t kAll = 0xffffffffu;

constexpr int kIndexMask = (1 << kIndexBits) - 1;
constexpr uint32_t kWatermarkReset = static_cast<uint32_t>(kSbEntries * 3 / 4);

// line addresses of the directed core and of the background
constexpr uint64_t kScriptBase = 0x90000;
constexpr uint64_t kBackShared = 0xa0000;
constexpr uint64_t kBackPrivate = 0xb0000;

// a replay or an AMO that only a seal can end must finish well inside the largest drain timer
constexpr uint64_t kPartialLimit = 2000;

// random loads, stores and fences on the other cores
void background(Harness& h, uint32_t cores, double fence_rate = 0.01) {
  std::vector<uint64_t> shared;
  for (uint64_t i = 0; i < 12; ++i) shared.push_back(kBackShared + i * 5);
  h.checker.add_lines(Pool::Shared, shared);
  h.home.config.snoop_lines = shared;
  h.home.config.snoop_rate = 0.01;
  for (int c = 0; c < kCores; ++c) {
    if (!(cores & (1u << c))) continue;
    std::vector<uint64_t> own;
    for (uint64_t i = 0; i < 24; ++i) own.push_back(kBackPrivate + static_cast<uint64_t>(c) * 0x1000 + i * 7);
    h.checker.add_lines(Pool::Private, own);
    for (uint64_t line : own) h.checker.private_owner[line] = c;
    Harness* harness = &h;
    h.cores[c].flush_rate = 0.01;
    h.cores[c].generator = [harness, shared, own, fence_rate](int core, Instr& out) {
      Random& rng = harness->cores[core].rng;
      if (rng.chance(fence_rate)) {
        out = fence();
        return true;
      }
      bool use_shared = rng.chance(0.4);
      const std::vector<uint64_t>& lines = use_shared ? shared : own;
      uint64_t line = lines[rng.below(lines.size())];
      int size = use_shared ? 3 : rng.range(0, 3);
      uint64_t addr = (line << 6) + (rng.below(64) & ~((1ull << size) - 1));
      if (rng.chance(0.5)) {
        out = load(addr, size);
      } else {
        out = store(addr, size, rng.next() & (size == 3 ? ~0ull : ((1ull << (8 << size)) - 1)));
        out.sta_delay = rng.range(0, 6);
        out.std_delay = rng.range(0, 6);
      }
      return true;
    };
  }
}

// one queue entry as the directed core sees it
struct Entry {
  Kind kind = Kind::Store;
  uint64_t addr = 0;
  int size = 3;
  uint64_t data = 0;
  int amo = 0;
  int index = -1;
  bool allocated = false;
  uint64_t alloc_cycle = 0;
  bool address_sent = false;
  bool data_sent = false;
  uint64_t exec_cycle = 0;
  bool hold_address = false;
  bool hold_data = false;
  bool hold_commit = false;
  bool committed = false;
  uint64_t commit_cycle = 0;
  bool flushed = false;
  bool done = false;
  uint64_t done_cycle = 0;
  uint64_t result = 0;
};

struct LoadRecord {
  uint64_t issue_cycle = 0;
  bool counted = false;
  uint64_t addr = 0;
  int size = 3;
  int bound = 0;
  size_t older = 0;
  bool accepted = false;
  bool answered = false;
  int reason = -1;
  uint64_t value = 0;
  uint64_t answer_cycle = 0;
};

class Script;
using Step = std::function<bool(Script&)>;

// port-level driver of one block: queue entries are allocated, executed and committed in order as
// soon as the ports allow, unless an entry holds them, and steps add entries, loads and checks
class Script {
 public:
  Harness& h;
  int core;
  std::vector<Entry> entries;
  std::vector<LoadRecord> loads;
  std::deque<Step> steps;
  std::map<std::string, uint64_t> values;
  bool started = false;
  bool finished = false;
  bool engine = true;
  bool hold_alloc = false;
  bool check_capacity = false;
  int commit_gap = 0;
  uint64_t last_commit = 0;
  uint64_t cycle = 0;

  // this cycle's port actions
  int alloc_lanes = 0;
  int sta_lanes = 0;
  int std_lanes = 0;
  int commit_lanes = 0;
  bool flush = false;
  int flush_index = 0;
  std::array<int, kLoadPorts> load_slot{};

  // port state
  int index_now = 0;
  bool ready_now = false;
  int expected_index = -1;
  std::array<int, kLoadPorts> port_load{};
  std::array<int, 256> tag_load{};
  int next_tag = 0;
  size_t next_alloc = 0;
  size_t next_commit = 0;
  bool amo_outstanding = false;
  std::vector<std::string> flush_indices;
  uint64_t apb_noise = 0;
  size_t first_open_load = 0;

  Script(Harness& harness, int block) : h(harness), core(block) {
    tag_load.fill(-1);
    load_slot.fill(-1);
    port_load.fill(-1);
  }

  Vhsb_top* top() { return h.tops[core]; }

  size_t push(Kind kind, uint64_t addr, int size, uint64_t data, int amo = 0) {
    Entry entry;
    entry.kind = kind;
    entry.addr = addr;
    entry.size = size;
    entry.data = size == 3 ? data : (data & ((1ull << (8 << size)) - 1));
    entry.amo = amo;
    entries.push_back(entry);
    return entries.size() - 1;
  }

  size_t live_entries() const {
    size_t count = 0;
    for (const Entry& entry : entries)
      if (entry.allocated && !entry.flushed && !entry.committed) count++;
    return count;
  }

  // memory as seen after the first `older` entries, bytes that no entry wrote at their initial value
  uint64_t expected(uint64_t addr, int size, size_t older) const {
    std::map<uint64_t, uint8_t> bytes;
    auto byte_at = [&](uint64_t a) {
      auto it = bytes.find(a);
      return it != bytes.end() ? it->second : static_cast<uint8_t>(h.checker.init_value(a >> 3) >> (8 * (a & 7)));
    };
    for (size_t i = 0; i < older && i < entries.size(); ++i) {
      const Entry& entry = entries[i];
      if (entry.flushed || entry.kind == Kind::Fence) continue;
      if (entry.kind == Kind::Amo) {
        if (!entry.done) continue;
        uint64_t old_value = 0;
        for (int b = (1 << entry.size) - 1; b >= 0; --b) old_value = (old_value << 8) | byte_at(entry.addr + b);
        uint64_t result = amo_compute(entry.amo, entry.size, old_value, entry.data);
        for (int b = 0; b < (1 << entry.size); ++b) bytes[entry.addr + b] = static_cast<uint8_t>(result >> (8 * b));
        continue;
      }
      for (int b = 0; b < (1 << entry.size); ++b) bytes[entry.addr + b] = static_cast<uint8_t>(entry.data >> (8 * b));
    }
    uint64_t value = 0;
    for (int b = (1 << size) - 1; b >= 0; --b) value = (value << 8) | byte_at(addr + b);
    return value;
  }

  Instr as_instr(const Entry& entry) const {
    Instr instr;
    instr.kind = entry.kind;
    instr.addr = entry.addr;
    instr.size = entry.size;
    instr.data = entry.data;
    instr.amo_op = entry.amo;
    instr.value = entry.result;
    return instr;
  }

  // a load on the given port, or on the first free one. Its bound is the index that the next
  // allocation takes, unless a load that an out-of-order core issues late gives those of its dispatch.
  int issue_load(uint64_t addr, int size, int port = -1, int bound = -1, size_t older = 0) {
    if (port < 0)
      for (int p = 0; p < kLoadPorts && port < 0; ++p)
        if (port_load[p] < 0 && load_slot[p] < 0) port = p;
    if (port < 0 || port_load[port] >= 0 || load_slot[port] >= 0) return -1;
    LoadRecord record;
    record.addr = addr;
    record.size = size;
    record.bound = bound >= 0 ? bound : (index_now + alloc_lanes) & kIndexMask;
    record.older = bound >= 0 ? older : next_alloc;
    record.issue_cycle = cycle;
    loads.push_back(record);
    load_slot[port] = static_cast<int>(loads.size()) - 1;
    return load_slot[port];
  }

  void answer(int tag, int reason, uint64_t data) {
    int slot = tag_load[tag];
    if (slot < 0) {
      h.fail("core " + std::to_string(core) + ": load response for tag " + std::to_string(tag) + " with no load");
      return;
    }
    tag_load[tag] = -1;
    LoadRecord& record = loads[static_cast<size_t>(slot)];
    record.answered = true;
    record.reason = reason;
    record.value = data;
    record.answer_cycle = cycle;
    if (reason != 0) return;
    uint64_t expect = expected(record.addr, record.size, record.older);
    if (data != expect)
      h.fail("core " + std::to_string(core) + ": load " + hex(record.addr) + " size " + std::to_string(1 << record.size) +
             " bound " + std::to_string(record.bound) + " returned " + hex(data) + ", expected " + hex(expect));
  }

  void sample() {
    Vhsb_top* t = top();
    cycle = h.cycle;
    for (int p = 0; p < kLoadPorts; ++p)
      if (port_load[p] >= 0 && get_field(t->s_load_ready, p, 1)) {
        loads[static_cast<size_t>(port_load[p])].accepted = true;
        port_load[p] = -1;
      }
    for (int p = 0; p < kLoadPorts; ++p)
      if (get_field(t->s_load_resp_valid, p, 1))
        answer(static_cast<int>(get_field(t->s_load_resp_id, p * kLoadIdBits, kLoadIdBits)),
               static_cast<int>(get_field(t->s_load_resp_reason, p * 3, 3)), get_field(t->s_load_resp_data, p * 64, 64));
    if (t->s_mret_valid) answer(static_cast<int>(t->s_mret_id), static_cast<int>(t->s_mret_reason), t->s_mret_data);

    if (t->s_fence_done) {
      bool found = false;
      for (Entry& entry : entries)
        if (entry.kind == Kind::Fence && entry.committed && !entry.done) {
          entry.done = true;
          entry.done_cycle = cycle;
          found = true;
          break;
        }
      if (!found) h.fail("core " + std::to_string(core) + ": s_fence_done with no committed fence waiting");
      h.progress();
    }
    if (t->s_amo_resp_valid) {
      Entry* amo = nullptr;
      size_t position = 0;
      for (size_t i = 0; i < entries.size(); ++i)
        if (entries[i].kind == Kind::Amo && entries[i].committed && !entries[i].done) {
          amo = &entries[i];
          position = i;
          break;
        }
      if (!amo) {
        h.fail("core " + std::to_string(core) + ": s_amo_resp_valid with no committed amo");
        return;
      }
      uint64_t expect = expected(amo->addr, amo->size, position);
      amo->done = true;
      amo->done_cycle = cycle;
      amo->result = t->s_amo_resp_data;
      amo_outstanding = false;
      if (amo->result != expect)
        h.fail("core " + std::to_string(core) + ": amo at " + hex(amo->addr) + " returned " + hex(amo->result) +
               ", expected old value " + hex(expect));
      h.checker.on_amo(core, as_instr(*amo), cycle);
      h.progress();
    }
  }

  bool stage_alloc(Entry& entry) {
    if (alloc_lanes >= kCommitWidth || !ready_now) return false;
    Vhsb_top* t = top();
    int lane = alloc_lanes++;
    entry.index = (index_now + lane) & kIndexMask;
    entry.allocated = true;
    entry.alloc_cycle = cycle;
    set_field(t->s_alloc_kind, lane * 2, 2, entry.kind == Kind::Store ? 0 : entry.kind == Kind::Fence ? 1 : 2);
    set_field(t->s_alloc_amo_op, lane * 4, 4, static_cast<uint64_t>(entry.amo));
    next_alloc++;
    return true;
  }

  bool stage_address(Entry& entry) {
    if (sta_lanes >= kCommitWidth) return false;
    Vhsb_top* t = top();
    int lane = sta_lanes++;
    set_field(t->s_sta_index, lane * kIndexBits, kIndexBits, static_cast<uint64_t>(entry.index));
    set_field(t->s_sta_addr, lane * 48, 48, entry.addr);
    set_field(t->s_sta_size, lane * 2, 2, static_cast<uint64_t>(entry.size));
    entry.address_sent = true;
    entry.exec_cycle = cycle;
    return true;
  }

  bool stage_data(Entry& entry) {
    if (std_lanes >= kCommitWidth) return false;
    Vhsb_top* t = top();
    int lane = std_lanes++;
    set_field(t->s_std_index, lane * kIndexBits, kIndexBits, static_cast<uint64_t>(entry.index));
    set_field(t->s_std_data, lane * 64, 64, entry.data);
    entry.data_sent = true;
    entry.exec_cycle = cycle;
    return true;
  }

  bool committable(const Entry& entry) const {
    if (!entry.allocated || entry.flushed || entry.committed || entry.hold_commit || amo_outstanding) return false;
    if (entry.kind == Kind::Fence) return true;
    return entry.address_sent && entry.data_sent && entry.exec_cycle < cycle;
  }

  bool stage_commit(Entry& entry) {
    if (commit_lanes >= kCommitWidth || !committable(entry)) return false;
    if (entry.kind == Kind::Amo && commit_lanes != 0) return false;
    commit_lanes++;
    entry.committed = true;
    entry.commit_cycle = cycle + 1;
    if (entry.kind == Kind::Store) h.checker.on_commit(core, as_instr(entry), cycle + 1);
    if (entry.kind == Kind::Amo) amo_outstanding = true;
    h.progress();
    return true;
  }

  // frees the entry and every younger one, the allocations of this cycle included
  void stage_flush(size_t first) {
    flush = true;
    flush_index = entries[first].index;
    for (size_t i = first; i < entries.size(); ++i)
      if (entries[i].allocated && !entries[i].flushed) {
        if (entries[i].committed) h.fail("script flushes a committed entry");
        entries[i].flushed = true;
      }
  }

  void run_engine() {
    while (next_commit < entries.size() &&
           (entries[next_commit].flushed || (entries[next_commit].committed && entries[next_commit].kind != Kind::Amo) ||
            (entries[next_commit].kind == Kind::Amo && entries[next_commit].done)))
      next_commit++;
    if (!engine) return;

    // a store younger than a load still in flight must not commit, as in an in-order core
    size_t oldest_load = entries.size();
    for (size_t i = first_open_load; i < loads.size(); ++i)
      if (!loads[i].answered) oldest_load = std::min(oldest_load, loads[i].older);
    while (first_open_load < loads.size() && loads[first_open_load].answered) first_open_load++;
    for (size_t i = next_commit; i < entries.size() && i < oldest_load; ++i) {
      Entry& entry = entries[i];
      if (entry.flushed || (entry.committed && entry.kind != Kind::Amo)) continue;
      if (entry.committed) break;
      if (commit_gap && (commit_lanes || cycle < last_commit + static_cast<uint64_t>(commit_gap))) break;
      if (!stage_commit(entry)) break;
      last_commit = cycle;
      if (entry.kind == Kind::Amo) break;
    }
    while (!flush && !hold_alloc && next_alloc < entries.size())
      if (!stage_alloc(entries[next_alloc])) break;
    for (size_t i = next_commit; i < next_alloc; ++i) {
      Entry& entry = entries[i];
      if (entry.flushed || entry.kind == Kind::Fence || entry.alloc_cycle >= cycle) continue;
      if (!entry.address_sent && !entry.hold_address) stage_address(entry);
      if (!entry.data_sent && !entry.hold_data) stage_data(entry);
    }
  }

  void drive() {
    Vhsb_top* t = top();
    cycle = h.cycle;
    index_now = static_cast<int>(t->s_alloc_index) & kIndexMask;
    ready_now = t->s_alloc_ready;
    if (expected_index >= 0 && index_now != expected_index)
      h.fail("core " + std::to_string(core) + ": s_alloc_index " + std::to_string(index_now) + ", expected " +
             std::to_string(expected_index) + " after the allocations before it");
    if (check_capacity) {
      size_t live = live_entries();
      bool free_enough = static_cast<int>(kSqEntries - live) >= kCommitWidth;
      if (ready_now != free_enough)
        h.fail("core " + std::to_string(core) + ": s_alloc_ready " + std::to_string(ready_now) + " with " +
               std::to_string(live) + " of " + std::to_string(kSqEntries) + " entries in use");
    }
    alloc_lanes = sta_lanes = std_lanes = commit_lanes = 0;
    flush = false;
    load_slot.fill(-1);
    assign_port(t->s_alloc_kind, 0);
    assign_port(t->s_alloc_amo_op, 0);

    if (started && !finished) {
      int guard = 0;
      while (!steps.empty() && guard++ < 16 && !h.failed) {
        if (!steps.front()(*this)) break;
        steps.pop_front();
        h.progress();
      }
      if (steps.empty()) finished = true;
    }
    run_engine();

    assign_port(t->s_alloc_valid, (1u << alloc_lanes) - 1);
    assign_port(t->s_sta_valid, (1u << sta_lanes) - 1);
    assign_port(t->s_std_valid, (1u << std_lanes) - 1);
    assign_port(t->s_commit_valid, (1u << commit_lanes) - 1);
    t->s_flush_valid = flush;
    assign_port(t->s_flush_index, static_cast<uint64_t>(flush_index));
    if (flush) {
      expected_index = -1;
    } else {
      expected_index = (index_now + alloc_lanes) & kIndexMask;
    }

    uint64_t valid = 0;
    for (int p = 0; p < kLoadPorts; ++p) {
      if (load_slot[p] >= 0) {
        int tag = next_tag;
        for (int i = 0; i < 256 && tag_load[tag] >= 0; ++i) tag = (tag + 1) & 255;
        next_tag = (tag + 1) & 255;
        tag_load[tag] = load_slot[p];
        port_load[p] = load_slot[p];
        set_field(t->s_load_id, p * kLoadIdBits, kLoadIdBits, static_cast<uint64_t>(tag));
        LoadRecord& record = loads[static_cast<size_t>(load_slot[p])];
        set_field(t->s_load_addr, p * 48, 48, record.addr);
        set_field(t->s_load_size, p * 2, 2, static_cast<uint64_t>(record.size));
        set_field(t->s_load_sq_bound, p * kIndexBits, kIndexBits, static_cast<uint64_t>(record.bound));
      }
      if (port_load[p] >= 0) valid |= 1ull << p;
    }
    assign_port(t->s_load_valid, valid);

    // the block ignores PSTRB and PPROT, so each access of the firmware gets random ones
    if (!t->s_apb_penable) apb_noise = (cycle * 0x9e3779b97f4a7c15ull) >> 40;
    t->s_apb_pstrb = static_cast<uint8_t>(apb_noise & 0xf);
    t->s_apb_pprot = static_cast<uint8_t>((apb_noise >> 4) & 0x7);
  }

  // step builders
  void then(Step step) { steps.push_back(std::move(step)); }

  void wait(uint64_t cycles) {
    auto until = std::make_shared<uint64_t>(0);
    then([until, cycles](Script& s) {
      if (!*until) *until = s.cycle + cycles;
      return s.cycle >= *until;
    });
  }

  void store(uint64_t addr, int size, uint64_t data) {
    then([addr, size, data](Script& s) {
      s.push(Kind::Store, addr, size, data);
      return true;
    });
  }

  void committed() {
    then([](Script& s) {
      for (const Entry& entry : s.entries)
        if (!entry.flushed && !entry.committed) return false;
      return !s.amo_outstanding;
    });
  }

  // a fence after everything so far, then its s_fence_done
  void fenced() {
    auto slot = std::make_shared<size_t>(0);
    then([slot](Script& s) {
      *slot = s.push(Kind::Fence, 0, 0, 0);
      return true;
    });
    then([slot](Script& s) { return s.entries[*slot].done; });
  }

  // a load that is issued again after every replay until it returns data
  void load_value(uint64_t addr, int size) {
    auto slot = std::make_shared<int>(-1);
    auto again = std::make_shared<uint64_t>(0);
    then([slot, again, addr, size](Script& s) {
      if (*slot >= 0) {
        LoadRecord& record = s.loads[static_cast<size_t>(*slot)];
        if (!record.answered) return false;
        if (record.reason == 0) return true;
        *slot = -1;
        *again = s.cycle + 3;
      }
      if (s.cycle < *again) return false;
      *slot = s.issue_load(addr, size);
      return false;
    });
  }

  void apb_done() {
    then([](Script& s) { return s.h.firmware[s.core].idle(); });
  }

  void read_into(uint32_t addr, const std::string& key) {
    then([addr, key](Script& s) {
      s.h.firmware[s.core].read_any(addr, [&s, key](uint32_t value, bool) { s.values[key] = value; });
      return true;
    });
    apb_done();
  }

  void write(uint32_t addr, uint32_t data, bool expect_error = false) {
    then([addr, data, expect_error](Script& s) {
      s.h.firmware[s.core].write(addr, data, expect_error);
      return true;
    });
    apb_done();
  }

  void check(std::function<void(Script&)> body) {
    then([body](Script& s) {
      body(s);
      return true;
    });
  }
};

// the script drives block `core`, whose core model stays idle, and starts once the other cores run
TestConfig script_test(const std::string& name, uint64_t seed, uint64_t cycles,
                       std::function<void(Harness&, Script&)> build, int core = 0) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = cycles;
  config.max_cycles = cycles * 4 + 60000;
  config.active_cores = 0xfu & ~(1u << core);
  auto script = std::make_shared<std::unique_ptr<Script>>();
  config.setup = [script, build, core](Harness& h) {
    *script = std::make_unique<Script>(h, core);
    background(h, 0xfu & ~(1u << core));
    build(h, **script);
  };
  config.port_sample = [script, core](Harness&, int block) {
    if (block == core && *script) (*script)->sample();
  };
  config.port_drive = [script, core](Harness& h, int block) {
    if (block != core || !*script) return;
    Script& s = **script;
    if (!s.started && h.cores[(core + 1) % kCores].running) s.started = true;
    s.drive();
    if (s.finished) h.stop_stimulus = true;
  };
  config.finish = [script, core](Harness& h) {
    Script& s = **script;
    if (!s.finished) h.fail("script stopped with " + std::to_string(s.steps.size()) + " steps left");

    // counters read after the run against what the ports saw
    for (int c = 0; c < kCores; ++c) {
      uint32_t nacks = h.regs[c][0x058 >> 2];
      if (nacks != static_cast<uint32_t>(h.home.ports[c].snoops_nacked))
        h.fail("core " + std::to_string(c) + ": CNT_NACK reads " + std::to_string(nacks) + " after " +
               std::to_string(h.home.ports[c].snoops_nacked) + " SnpNack responses");
    }
    uint64_t stores = 0;
    bool amos = false;
    for (const Entry& entry : s.entries) {
      if (entry.kind == Kind::Store && entry.committed) stores++;
      if (entry.kind == Kind::Amo) amos = true;
    }
    uint32_t commits = h.regs[core][0x040 >> 2];
    if (!amos && commits != static_cast<uint32_t>(stores))
      h.fail("CNT_COMMIT reads " + std::to_string(commits) + " after " + std::to_string(stores) + " committed stores");
    if (!s.flush_indices.empty()) {
      std::string text = "s_alloc_index after each flush (flushed index, index next cycle):";
      for (const std::string& item : s.flush_indices) text += " " + item;
      h.note(text);
    }
  };
  return config;
}

void private_lines(Harness& h, int core, uint64_t first, uint64_t count, uint64_t stride = 1) {
  std::vector<uint64_t> lines;
  for (uint64_t i = 0; i < count; ++i) lines.push_back(first + i * stride);
  h.checker.add_lines(Pool::Private, lines);
  for (uint64_t line : lines) h.checker.private_owner[line] = core;
}

// entries that have no execution writes and so can never leave the queue, pushed until it is full
void fill_queue(Script& s, uint64_t line, std::shared_ptr<size_t> first, const std::string& what) {
  s.then([line, first](Script& t) {
    *first = t.entries.size();
    for (int i = 0; i < kSqEntries + 2 * kCommitWidth; ++i) {
      size_t slot = t.push(Kind::Store, (line << 6) + 8 * static_cast<uint64_t>(i % 8), 3, 0x5100 + static_cast<uint64_t>(i));
      t.entries[slot].hold_address = true;
      t.entries[slot].hold_data = true;
      t.entries[slot].hold_commit = true;
    }
    t.check_capacity = true;
    return true;
  });
  s.wait(40);
  s.check([what](Script& t) {
    t.check_capacity = false;
    int live = static_cast<int>(t.live_entries());
    if (live > kSqEntries || live <= kSqEntries - kCommitWidth)
      t.h.fail(what + ": the queue took " + std::to_string(live) + " entries before s_alloc_ready fell, expected " +
               std::to_string(kSqEntries - kCommitWidth + 1) + " to " + std::to_string(kSqEntries));
  });
}

// unallocated entries are dropped after a flush, and the index of the next cycle is logged
void after_flush(Script& s) {
  s.then([](Script& t) {
    t.entries.erase(t.entries.begin() + static_cast<long>(t.next_alloc), t.entries.end());
    return true;
  });
  s.wait(1);
  s.then([](Script& t) {
    t.flush_indices.back() += std::to_string(t.index_now);
    t.hold_alloc = false;
    t.engine = true;
    return true;
  });
}

// SQ capacity, index order, flushes with allocations and commits in the same cycle
TestConfig sq_capacity_flush(const std::string& name, uint64_t seed) {
  return script_test(name, seed, 40000, [](Harness& h, Script& s) {
    const uint64_t x = kScriptBase + 1;
    const uint64_t y = kScriptBase + 2;
    const uint64_t spare = kScriptBase + 3;
    private_lines(h, 0, kScriptBase + 1, 3);

    for (int round = 0; round < 4; ++round) {
      const int keep = 2 + round;
      auto first = std::make_shared<size_t>(0);
      auto second = std::make_shared<size_t>(0);
      s.fenced();
      s.wait(50);

      // full queue, then a flush of all but keep + 1 entries
      fill_queue(s, spare, first, "empty queue");
      s.then([first, keep](Script& t) {
        t.hold_alloc = true;
        t.stage_flush(*first + static_cast<size_t>(keep) + 1);
        t.flush_indices.push_back(std::to_string(t.flush_index) + "->");
        return true;
      });
      after_flush(s);

      // a flush of the youngest entry with W allocations in its cycle frees them all
      s.then([first, keep](Script& t) {
        t.hold_alloc = true;
        if (!t.ready_now) return false;
        for (int lane = 0; lane < kCommitWidth; ++lane)
          t.stage_alloc(t.entries[t.push(Kind::Store, (0x90003ull << 6) + 8, 3, 0x77)]);
        t.stage_flush(*first + static_cast<size_t>(keep));
        t.flush_indices.push_back(std::to_string(t.flush_index) + "+alloc->");
        return true;
      });
      after_flush(s);
      fill_queue(s, spare, second, "queue after a flush with allocations in its cycle");

      // the kept entries become stores to x and y once the fill is flushed
      s.then([second, first, keep, x, y, round](Script& t) {
        t.hold_alloc = true;
        t.stage_flush(*second);
        t.flush_indices.push_back(std::to_string(t.flush_index) + "->");
        for (int i = 0; i < keep; ++i) {
          Entry& entry = t.entries[*first + static_cast<size_t>(i)];
          entry.addr = i % 2 ? (y << 6) + 8 * static_cast<uint64_t>(round) : (x << 6) + 8 * static_cast<uint64_t>(i);
          entry.size = i == 2 ? 1 : 3;
          entry.data = (0x1111111111111111ull * static_cast<uint64_t>(i + 1)) ^ static_cast<uint64_t>(round << 8);
          if (entry.size == 1) entry.data &= 0xffff;
          entry.hold_address = false;
          entry.hold_data = false;
        }
        return true;
      });
      after_flush(s);
      s.then([first, keep](Script& t) {
        for (int i = 0; i < keep; ++i) {
          const Entry& entry = t.entries[*first + static_cast<size_t>(i)];
          if (!entry.address_sent || !entry.data_sent || entry.exec_cycle >= t.cycle) return false;
        }
        return true;
      });

      // commits of the oldest kept entries, a flush of the others and W allocations, all in one cycle
      s.then([first, keep](Script& t) {
        t.engine = false;
        if (!t.ready_now) return false;
        int commits = std::min(kCommitWidth, keep - 1);
        for (int i = 0; i < commits; ++i) {
          Entry& entry = t.entries[*first + static_cast<size_t>(i)];
          entry.hold_commit = false;
          if (!t.stage_commit(entry)) t.h.fail("script could not commit a kept entry");
        }
        for (int lane = 0; lane < kCommitWidth; ++lane)
          t.stage_alloc(t.entries[t.push(Kind::Store, (0x90001ull << 6) + 56, 3, 0xdead)]);
        t.stage_flush(*first + static_cast<size_t>(commits));
        t.flush_indices.push_back(std::to_string(t.flush_index) + "+commit+alloc->");
        return true;
      });
      after_flush(s);
      for (int word = 0; word < 8; ++word) s.load_value((x << 6) + 8 * static_cast<uint64_t>(word), 3);
      s.load_value((y << 6) + 8 * static_cast<uint64_t>(round), 3);
      s.store((y << 6) + 8 * static_cast<uint64_t>(round), 3, 0xabcd0000ull + static_cast<uint64_t>(round));
      s.load_value((y << 6) + 8 * static_cast<uint64_t>(round), 3);
      s.load_value((x << 6) + 4, 2);
    }
    s.fenced();
  });
}

// two stores of one cycle to one line or one byte take effect in lane order
TestConfig two_lanes_one_line(const std::string& name, uint64_t seed) {
  return script_test(name, seed, 40000, [](Harness& h, Script& s) {
    const uint64_t x = kScriptBase + 0x10;
    const uint64_t y = kScriptBase + 0x10 + static_cast<uint64_t>(kL1Sets) * kL1Ways;
    private_lines(h, 0, x, 1);
    private_lines(h, 0, y, 1);
    auto rng = std::make_shared<Random>(h.config.seed * 7919 + 1);
    for (int round = 0; round < 120; ++round) {
      s.then([rng, x, y, round](Script& t) {
        Random& r = *rng;
        uint64_t base = (r.chance(0.5) ? x : y) << 6;
        int first_size = r.range(0, 3);
        uint64_t first = base + (r.below(64) & ~((1ull << first_size) - 1));
        int second_size = r.range(0, 3);
        uint64_t second;
        switch (round % 3) {
          case 0:
            // same bytes, or bytes inside the first store
            second = (first & ~7ull) + (r.below(8) & ~((1ull << second_size) - 1));
            break;
          case 1:
            second = base + (r.below(64) & ~((1ull << second_size) - 1));
            break;
          default:
            second = ((base >> 6 == x ? y : x) << 6) + (first & 63 & ~((1ull << second_size) - 1));
            break;
        }
        size_t a = t.push(Kind::Store, first, first_size, r.next());
        size_t b = t.push(Kind::Store, second, second_size, r.next());
        t.entries[a].hold_commit = true;
        t.entries[b].hold_commit = true;
        return true;
      });
      s.then([](Script& t) {
        size_t n = t.entries.size();
        Entry& a = t.entries[n - 2];
        Entry& b = t.entries[n - 1];
        if (!a.address_sent || !a.data_sent || !b.address_sent || !b.data_sent || a.exec_cycle >= t.cycle ||
            b.exec_cycle >= t.cycle)
          return false;
        a.hold_commit = false;
        b.hold_commit = false;
        return true;
      });
      s.committed();
      if (round % 3 == 2) {
        for (int word = 0; word < 8; ++word) {
          s.load_value((x << 6) + 8 * static_cast<uint64_t>(word), 3);
          s.load_value((y << 6) + 8 * static_cast<uint64_t>(word), 3);
        }
      }
      if (round % 10 == 9) {
        // two fences that commit together get one s_fence_done each
        auto pair = std::make_shared<size_t>(0);
        s.then([pair](Script& t) {
          *pair = t.push(Kind::Fence, 0, 0, 0);
          t.push(Kind::Fence, 0, 0, 0);
          return true;
        });
        s.then([pair](Script& t) { return t.entries[*pair].done && t.entries[*pair + 1].done; });
        s.check([pair](Script& t) {
          const Entry& first = t.entries[*pair];
          const Entry& second = t.entries[*pair + 1];
          if (first.commit_cycle == second.commit_cycle) t.h.cover["two fences committed in one cycle"]++;
          if (first.done_cycle >= second.done_cycle)
            t.h.fail("s_fence_done of two fences in cycles " + std::to_string(first.done_cycle) + " and " +
                     std::to_string(second.done_cycle));
        });
      }
    }
    s.fenced();
    for (int word = 0; word < 8; ++word) s.load_value((x << 6) + 8 * static_cast<uint64_t>(word), 3);
    s.check([](Script& t) {
      size_t pairs = 0;
      for (size_t i = 0; i + 1 < t.entries.size(); ++i)
        if (t.entries[i].kind == Kind::Store && t.entries[i + 1].kind == Kind::Store &&
            t.entries[i].commit_cycle == t.entries[i + 1].commit_cycle)
          pairs++;
      t.h.note("store pairs committed in one cycle " + std::to_string(pairs));
      if (kCommitWidth > 1 && pairs < 100) t.h.fail("only " + std::to_string(pairs) + " store pairs committed in one cycle");
      if (kCommitWidth > 1 && !t.h.cover["two fences committed in one cycle"])
        t.h.fail("cover point not reached: two fences committed in one cycle");
    });
  });
}

// counters over one store sequence to owned lines, closed by a fence: every SB entry is one lock and
// one line write, so both rise by the stores less the merges. CNT_GROUP rises by `groups` where the
// rules fix it, and otherwise by at least one group per GROUP_LINES entries and at most one per entry.
void merge_sequence(Script& s, const std::string& what, const std::vector<uint64_t>& lines, int expect, int groups = -1) {
  auto before = std::make_shared<std::array<uint32_t, 4>>();
  s.read_into(kCntMerge, "merge");
  s.read_into(kCntLock, "lock");
  s.read_into(kCntWrite, "write");
  s.read_into(kCntGroup, "group");
  s.check([before](Script& t) {
    *before = {static_cast<uint32_t>(t.values["merge"]), static_cast<uint32_t>(t.values["lock"]),
               static_cast<uint32_t>(t.values["write"]), static_cast<uint32_t>(t.values["group"])};
  });
  s.then([lines](Script& t) {
    std::map<uint64_t, uint64_t> word;
    for (uint64_t line : lines) {
      uint64_t offset = 8 * (word[line]++ % 8);
      t.push(Kind::Store, (line << 6) + offset, 3, (line << 16) ^ (offset << 8) ^ t.entries.size());
    }
    return true;
  });
  s.committed();
  s.wait(40);
  s.fenced();
  s.wait(20);
  s.read_into(kCntMerge, "merge");
  s.read_into(kCntLock, "lock");
  s.read_into(kCntWrite, "write");
  s.read_into(kCntGroup, "group");
  s.check([before, what, expect, lines, groups](Script& t) {
    int merges = static_cast<int>(static_cast<uint32_t>(t.values["merge"]) - (*before)[0]);
    int locks = static_cast<int>(static_cast<uint32_t>(t.values["lock"]) - (*before)[1]);
    int writes = static_cast<int>(static_cast<uint32_t>(t.values["write"]) - (*before)[2]);
    int written = static_cast<int>(static_cast<uint32_t>(t.values["group"]) - (*before)[3]);
    int entries = static_cast<int>(lines.size()) - expect;
    t.h.note(what + ": " + std::to_string(merges) + " merges, " + std::to_string(locks) + " locks, " +
             std::to_string(writes) + " line writes, " + std::to_string(written) + " groups");
    if (merges != expect)
      t.h.fail(what + ": CNT_MERGE rose by " + std::to_string(merges) + ", expected " + std::to_string(expect));
    else if (locks != entries || writes != entries)
      t.h.fail(what + ": CNT_LOCK rose by " + std::to_string(locks) + " and CNT_WRITE by " + std::to_string(writes) +
               ", expected " + std::to_string(entries) + " each");
    else if (groups >= 0 ? written != groups
                         : (written > entries || written * kGroupLines < entries || written < 1))
      t.h.fail(what + ": CNT_GROUP rose by " + std::to_string(written) + " for " + std::to_string(entries) + " entries");
  });
}

// a lone store, a register write that seals the open region, then two stores to the first line
void sealed_by_write(Script& s, const std::string& what, uint32_t addr, uint32_t data, uint64_t a, uint64_t b,
                     bool wait_done, int expect = 1) {
  auto before = std::make_shared<uint32_t>(0);
  s.read_into(kCntMerge, "merge");
  s.check([before](Script& t) { *before = static_cast<uint32_t>(t.values["merge"]); });
  s.store(a << 6, 3, 11);
  s.store(b << 6, 3, 12);
  s.committed();
  s.wait(40);
  s.write(addr, data);
  if (wait_done) {
    s.then([](Script& t) {
      t.h.firmware[t.core].wait_done();
      return true;
    });
    s.apb_done();
  }
  s.store((a << 6) + 8, 3, 13);
  s.committed();
  s.wait(20);
  s.store((a << 6) + 16, 3, 14);
  s.committed();
  s.wait(20);
  s.fenced();
  s.wait(20);
  s.read_into(kCntMerge, "merge");
  s.check([before, what, expect](Script& t) {
    int merges = static_cast<int>(static_cast<uint32_t>(t.values["merge"]) - *before);
    t.h.note(what + ": " + std::to_string(merges) + " merges");
    if (merges != expect)
      t.h.fail(what + ": CNT_MERGE rose by " + std::to_string(merges) + ", expected " + std::to_string(expect));
  });
}

TestConfig merge_counts(const std::string& name, uint64_t seed) {
  return script_test(name, seed, 60000, [](Harness& h, Script& s) {
    const int cap = h.boot_cap();
    const uint64_t modulus = 1ull << cap;
    const uint64_t base = kScriptBase + 0x400;
    const uint64_t a = base + 1;
    const uint64_t b = base + 2;
    const uint64_t c = base + 3;
    const uint64_t d = base + 4;
    const uint64_t p = base + 5;
    const uint64_t q = base + 6;
    const uint64_t r = p + modulus;
    private_lines(h, 0, base, 64);
    private_lines(h, 0, r, 1);

    // every line owned before the counts; stores then reach the SB a few cycles apart, so no two
    // arrive in one cycle, and only the sealing rules under test apply
    s.then([base, r](Script& t) {
      for (uint64_t i = 0; i < 64; ++i) t.push(Kind::Store, ((base + i) << 6) + 56, 3, i);
      t.push(Kind::Store, (r << 6) + 56, 3, 0);
      return true;
    });
    s.fenced();
    s.check([](Script& t) { t.commit_gap = 4; });
    s.write(kDrainTimer, 0xffff);
    s.write(kWatermark, static_cast<uint32_t>(kSbEntries));

    merge_sequence(s, "groups: a b a", {a, b, a}, 1, 1);
    merge_sequence(s, "groups: a a a a", {a, a, a, a}, 3, 1);
    merge_sequence(s, "groups: p r p with p and r of one rank", {p, r, p}, 0, 3);
    merge_sequence(s, "groups: p q p r q", {p, q, p, r, q}, 1);
    std::vector<uint64_t> many;
    for (int i = 0; i <= kGroupLines; ++i) many.push_back(base + 8 + static_cast<uint64_t>(i));
    many.push_back(many.front());
    merge_sequence(s, "groups: GROUP_LINES + 1 lines, then the first", many, 0);

    // a merge that would make a group of exactly GROUP_LINES lines is legal by the interface, but the
    // open region may already have been sealed on reaching that many entries, so it is only reported
    {
      std::vector<uint64_t> full;
      for (int i = 0; i < kGroupLines; ++i) full.push_back(base + 32 + static_cast<uint64_t>(i));
      full.push_back(full.front());
      auto before = std::make_shared<uint32_t>(0);
      s.read_into(kCntMerge, "merge");
      s.check([before](Script& t) { *before = static_cast<uint32_t>(t.values["merge"]); });
      s.then([full](Script& t) {
        for (size_t i = 0; i < full.size(); ++i) t.push(Kind::Store, (full[i] << 6) + (i ? 8 : 16), 3, 0x60 + i);
        return true;
      });
      s.committed();
      s.wait(40);
      s.fenced();
      s.read_into(kCntMerge, "merge");
      s.check([before](Script& t) {
        t.h.note("groups: GROUP_LINES lines, then the first: " +
                 std::to_string(static_cast<uint32_t>(t.values["merge"]) - *before) + " merges");
      });
    }

    // watermark of 4
    s.write(kWatermark, 4);
    merge_sequence(s, "watermark 4: a b c a", {a, b, c, a}, 1, 1);
    merge_sequence(s, "watermark 4: a b c d a", {a, b, c, d, a}, 0);
    s.write(kWatermark, static_cast<uint32_t>(kSbEntries));

    // drain timer: an entry older than the timer is sealed, a younger one is not
    s.write(kDrainTimer, 200);
    {
      auto before = std::make_shared<uint32_t>(0);
      s.read_into(kCntMerge, "merge");
      s.check([before](Script& t) { *before = static_cast<uint32_t>(t.values["merge"]); });
      s.store(a << 6, 3, 1);
      s.committed();
      s.wait(20);
      s.store((a << 6) + 8, 3, 2);
      s.committed();
      s.wait(400);
      s.store((a << 6) + 16, 3, 3);
      s.committed();
      s.wait(20);
      s.fenced();
      s.wait(20);
      s.read_into(kCntMerge, "merge");
      s.check([before](Script& t) {
        int merges = static_cast<int>(static_cast<uint32_t>(t.values["merge"]) - *before);
        t.h.note("drain timer 200: a, a after 20 cycles, a after 400: " + std::to_string(merges) + " merges");
        if (merges != 1) t.h.fail("drain timer 200: CNT_MERGE rose by " + std::to_string(merges) + ", expected 1");
      });
    }
    s.write(kDrainTimer, 0xffff);

    // a MODE write and a change seal the open region
    sealed_by_write(s, "MODE write between a b and a a", kMode, 2, a, b, false);

    // the new mode applies to the stores that reach the SB after the write
    sealed_by_write(s, "MODE 0 written between a b and a a", kMode, 0, a, b, false, 0);
    sealed_by_write(s, "MODE 1 written between a b and a a", kMode, 1, a, b, false, 1);
    sealed_by_write(s, "MODE 2 written between a b and a a", kMode, 2, a, b, false, 1);
    sealed_by_write(s, "RANK_CAP write of its value between a b and a a", kRankCap, static_cast<uint32_t>(cap), a, b, true);

    // youngest entry only, then no coalescing
    s.write(kMode, 1);
    merge_sequence(s, "mode 1: a b a a", {a, b, a, a}, 1, 3);
    merge_sequence(s, "mode 1: a a b b", {a, a, b, b}, 2, 2);
    merge_sequence(s, "mode 1: p q p", {p, q, p}, 0, 3);
    s.write(kMode, 0);
    merge_sequence(s, "mode 0: a a b b", {a, a, b, b}, 0, 4);
    s.write(kMode, 2);

    // narrow mode from a change of M, kept when M returns, until COMMIT
    s.write(kRankCap, static_cast<uint32_t>(cap - 1));
    s.then([](Script& t) {
      t.h.firmware[t.core].wait_done();
      t.h.firmware[t.core].read(kStatus, 0x4, 0x4);
      return true;
    });
    s.apb_done();
    merge_sequence(s, "narrow: a b a a", {a, b, a, a}, 1, 3);
    merge_sequence(s, "narrow: p q p", {p, q, p}, 0, 3);
    s.write(kRankCap, static_cast<uint32_t>(cap));
    s.then([cap](Script& t) {
      t.h.firmware[t.core].wait_done();
      t.h.firmware[t.core].read(kStatus, (static_cast<uint32_t>(cap) << 8) | 0x4u, 0xf04);
      return true;
    });
    s.apb_done();
    merge_sequence(s, "narrow with M restored: a b a a", {a, b, a, a}, 1, 3);
    s.write(kControl, 1);
    s.then([](Script& t) {
      t.h.firmware[t.core].read(kStatus, 0x0, 0x4);
      return true;
    });
    s.apb_done();
    merge_sequence(s, "groups after COMMIT: a b a", {a, b, a}, 1, 1);

    // the interface lets the second of two stores of one cycle merge into the first's entry but does
    // not require it, so the count of same-cycle pairs is only reported
    if (kCommitWidth > 1) {
      s.check([](Script& t) { t.commit_gap = 0; });
      s.read_into(kCntMerge, "merge");
      auto before = std::make_shared<uint32_t>(0);
      s.check([before](Script& t) { *before = static_cast<uint32_t>(t.values["merge"]); });
      s.then([a](Script& t) {
        for (uint64_t i = 0; i < 8; ++i) t.push(Kind::Store, (a << 6) + 8 * i, 3, 0x40 + i);
        return true;
      });
      s.committed();
      s.wait(40);
      s.fenced();
      s.read_into(kCntMerge, "merge");
      s.check([before](Script& t) {
        t.h.note("eight stores to one line, two a cycle: " +
                 std::to_string(static_cast<uint32_t>(t.values["merge"]) - *before) + " merges");
      });
    }
    s.write(kDrainTimer, 64);
    s.write(kWatermark, kWatermarkReset);
  });
}

// loads behind an older store without address, or an uncommitted AMO, to other lines
TestConfig replay_other_line(const std::string& name, uint64_t seed) {
  return script_test(name, seed, 40000, [](Harness& h, Script& s) {
    const uint64_t x = kScriptBase + 0x20;
    const uint64_t y = kScriptBase + 0x21;
    private_lines(h, 0, x, 2);

    // only the sealing rules of the interface may end a replay or an AMO's wait
    s.write(kDrainTimer, 0xffff);

    // tally of the reasons a load got while the condition held
    auto tally = std::make_shared<std::map<std::string, std::map<int, int>>>();
    auto probe = [tally](Script& script, const std::string& what, uint64_t addr, int size, std::function<bool(int)> allowed,
                         int tries) {
      for (int i = 0; i < tries; ++i) {
        auto slot = std::make_shared<int>(-1);
        script.then([slot, addr, size](Script& t) {
          *slot = t.issue_load(addr, size);
          return *slot >= 0;
        });
        script.then([slot, tally, what, allowed](Script& t) {
          LoadRecord& record = t.loads[static_cast<size_t>(*slot)];
          if (!record.answered) return false;
          (*tally)[what][record.reason]++;
          if (!allowed(record.reason))
            t.h.fail(what + ": load " + hex(record.addr) + " answered with reason " + std::to_string(record.reason));
          return true;
        });
        script.wait(4);
      }
    };

    for (int round = 0; round < 6; ++round) {
      uint64_t word = 8 * static_cast<uint64_t>(round % 8);
      s.store((x << 6) + word, 3, 0x1000 + static_cast<uint64_t>(round));
      s.store((y << 6) + word, 3, 0x2000 + static_cast<uint64_t>(round));
      s.fenced();
      s.load_value((x << 6) + word, 3);

      // an older store to y without its address
      auto held = std::make_shared<size_t>(0);
      s.then([held, y, word, round](Script& t) {
        *held = t.push(Kind::Store, (y << 6) + word, 3, 0x3000 + static_cast<uint64_t>(round));
        t.entries[*held].hold_address = true;
        return true;
      });
      s.then([held](Script& t) { return t.entries[*held].data_sent && t.entries[*held].exec_cycle < t.cycle; });
      probe(s, "older store without address", (x << 6) + word, 3, [](int reason) { return reason == 3; }, 4);
      s.check([held](Script& t) { t.entries[*held].hold_address = false; });
      s.load_value((x << 6) + word, 3);
      s.committed();

      // an older store to y without its data covers no byte of the load
      s.then([held, y, word, round](Script& t) {
        *held = t.push(Kind::Store, (y << 6) + word, 3, 0x4000 + static_cast<uint64_t>(round));
        t.entries[*held].hold_data = true;
        return true;
      });
      s.then([held](Script& t) { return t.entries[*held].address_sent && t.entries[*held].exec_cycle < t.cycle; });
      probe(s, "older store to another line without data", (x << 6) + word, 3,
            [](int reason) { return reason == 0 || reason > 4; }, 4);
      s.check([held](Script& t) { t.entries[*held].hold_data = false; });
      s.committed();

      // an older AMO to y, executed but not committed
      s.then([held, y, word, round](Script& t) {
        *held = t.push(Kind::Amo, (y << 6) + word, round % 2 ? 2 : 3, 5 + static_cast<uint64_t>(round), round % 9);
        t.entries[*held].hold_commit = true;
        return true;
      });
      s.then([held](Script& t) {
        const Entry& entry = t.entries[*held];
        return entry.address_sent && entry.data_sent && entry.exec_cycle < t.cycle;
      });
      probe(s, "older uncommitted AMO", (x << 6) + word, 3, [](int reason) { return reason == 4; }, 4);
      if (round % 2) {
        // a flushed AMO and the fence behind it never perform and never answer
        s.then([](Script& t) {
          t.push(Kind::Fence, 0, 0, 0);
          return true;
        });
        s.then([](Script& t) { return t.next_alloc == t.entries.size(); });
        s.then([held](Script& t) {
          t.hold_alloc = true;
          t.stage_flush(*held);
          return true;
        });
        s.then([](Script& t) {
          t.hold_alloc = false;
          return true;
        });
        s.wait(200);
        s.check([](Script& t) { t.h.cover["AMO and fence flushed"]++; });
      } else {
        s.check([held](Script& t) { t.entries[*held].hold_commit = false; });
      }
      s.committed();
      s.load_value((x << 6) + word, 3);
      s.load_value((y << 6) + word, 3);

      // a lone unsealed SB byte covers part of a load: the load replays with reason 1 and the entry
      // is sealed, so the load completes long before the drain timer
      s.store((x << 6) + word + 1 + static_cast<uint64_t>(round % 3), 0, 0xa0 + static_cast<uint64_t>(round));
      s.committed();
      s.wait(30);
      auto mark = std::make_shared<std::pair<size_t, uint64_t>>();
      s.check([mark](Script& t) { *mark = {t.loads.size(), t.cycle}; });
      s.load_value((x << 6) + word, 3);
      s.check([mark](Script& t) {
        bool partial = false;
        for (size_t i = mark->first; i < t.loads.size(); ++i) partial = partial || t.loads[i].reason == 1;
        uint64_t took = t.cycle - mark->second;
        t.h.cover["load over an unsealed byte done"]++;
        if (!partial) t.h.fail("load over a lone buffered byte never replayed with reason 1");
        if (took > kPartialLimit)
          t.h.fail("load over a lone buffered byte took " + std::to_string(took) + " cycles with DRAIN_TIMER 0xffff");
      });

      // an AMO behind an unsealed store seals it and completes
      s.store((y << 6) + word + 8 * static_cast<uint64_t>(round % 2), 3, 0xb0 + static_cast<uint64_t>(round));
      s.committed();
      s.wait(30);
      s.then([held, x, word](Script& t) {
        *held = t.push(Kind::Amo, (x << 6) + (word ^ 8), 3, 1, 1);
        return true;
      });
      s.committed();
      s.check([held](Script& t) {
        const Entry& amo = t.entries[*held];
        if (amo.done_cycle - amo.commit_cycle > kPartialLimit)
          t.h.fail("AMO behind an unsealed store took " + std::to_string(amo.done_cycle - amo.commit_cycle) +
                   " cycles with DRAIN_TIMER 0xffff");
      });
    }
    s.fenced();
    s.write(kDrainTimer, 64);
    s.check([tally](Script& t) {
      std::string text = "replay reasons:";
      for (auto& entry : *tally) {
        text += " " + entry.first + " {";
        for (auto& count : entry.second) text += " " + std::to_string(count.first) + ":" + std::to_string(count.second);
        text += " }";
      }
      t.h.note(text);
    });
  });
}

// what the firmware sees of one change
struct ChangeWatch {
  uint64_t written = 0;
  uint32_t lock_base = 0;
  uint32_t write_base = 0;
  uint64_t last_busy = 0;
  uint64_t first_lock = 0;
  uint64_t first_write = 0;
  bool done = false;
  bool writes_made = false;
  size_t amo = 0;
  size_t first_store = 0;
  size_t first_load = 0;
  uint64_t first_ordered = 0;
  std::set<uint64_t> new_lines;
};

// STATUS, CNT_LOCK and CNT_WRITE in turn until STATUS shows done
void poll_change(Script& s, std::shared_ptr<ChangeWatch> watch) {
  Firmware& fw = s.h.firmware[s.core];
  fw.read_any(kStatus, [&s, &fw, watch](uint32_t value, bool) {
    if (((value ^ (value >> 1)) & 0x1u) == 0)
      s.h.fail("STATUS " + hex(value) + " after an accepted WAY_ENABLE write shows neither or both of busy and done");
    if (value & 0x1u) watch->last_busy = s.h.cycle;
    if ((value & 0x3u) == 0x2u) {
      watch->done = true;
      return;
    }
    if (!watch->writes_made && (value & 0x1u)) {
      watch->writes_made = true;
      fw.write(kMode, 2);
      fw.read(kMode, 2, kAll);
      fw.write(kWatermark, static_cast<uint32_t>(kSbEntries / 2));
      fw.read(kWatermark, static_cast<uint32_t>(kSbEntries / 2), kAll);
      fw.write(kWatermark, kWatermarkReset);
      fw.read(kWatermark, kWatermarkReset, kAll);
      s.h.cover["MODE and WATERMARK written while busy"]++;
    }
    fw.read_any(kCntLock, [&s, watch](uint32_t lock, bool) {
      if (lock != watch->lock_base && !watch->first_lock) watch->first_lock = s.h.cycle;
    });
    fw.read_any(kCntWrite, [&s, watch](uint32_t write, bool) {
      if (write != watch->write_base && !watch->first_write) watch->first_write = s.h.cycle;
      poll_change(s, watch);
    });
  });
}

// a way disable with every way dirty: new-epoch locks and an AMO wait for done, loads go on, and
// MODE and WATERMARK writes are accepted while the change is busy
TestConfig change_holds_new_epoch(const std::string& name, uint64_t seed) {
  TestConfig config = script_test(name, seed, 150000, [](Harness& h, Script& s) {
    const uint64_t region = kScriptBase + 0x4000;
    const uint64_t lines = static_cast<uint64_t>(kL1Sets) * kL1Ways;
    const uint64_t fresh = kScriptBase + 0x8000;
    private_lines(h, 0, region, lines);
    private_lines(h, 0, fresh, 32);

    for (int pass = 0; pass < 2; ++pass) {
      auto watch = std::make_shared<ChangeWatch>();
      s.then([region, lines](Script& t) {
        for (uint64_t i = 0; i < lines; ++i) t.push(Kind::Store, ((region + i) << 6) + 8 * (i % 8), 3, i * 0x9e3779b9ull);
        return true;
      });
      s.fenced();
      s.wait(100);
      s.read_into(kCntLock, "lock");
      s.read_into(kCntWrite, "write");
      s.read_into(kEpoch, "epoch");

      // in the second change old-epoch groups of cold lines are still in the SB at the write
      if (pass == 1) {
        s.then([fresh](Script& t) {
          for (uint64_t i = 0; i < 12; ++i) t.push(Kind::Store, ((fresh + 16 + i % 4) << 6) + 8 * (i / 4), 3, 0x900 + i);
          return true;
        });
        s.committed();
      }
      s.then([watch, fresh, pass](Script& t) {
        // the prefetches of the new-epoch lines are Nacked, so only a lock phase can request them, ordered
        for (uint64_t i = 0; i < 4; ++i) {
          watch->new_lines.insert(fresh + 20 + 4 * static_cast<uint64_t>(pass) + i);
          t.h.home.config.nack_prefetch_lines.insert(fresh + 20 + 4 * static_cast<uint64_t>(pass) + i);
        }
        t.h.home.on_request = [watch](int block, int opcode, uint64_t line, uint64_t cycle) {
          if (block == 0 && (opcode == 1 || opcode == 2) && watch->new_lines.count(line) && !watch->first_ordered)
            watch->first_ordered = cycle;
        };
        watch->lock_base = static_cast<uint32_t>(t.values["lock"]);
        watch->write_base = static_cast<uint32_t>(t.values["write"]);
        ApbOp op;
        op.write = true;
        op.addr = kWayEnable;
        op.data = pass ? 0x7fu : 0xfeu;
        op.done = [watch, &t](uint32_t, bool) {
          watch->written = t.h.cycle;
          poll_change(t, watch);
        };
        t.h.firmware[t.core].ops.push_back(op);
        return true;
      });
      s.then([watch](Script&) { return watch->written != 0; });

      // new-epoch work in program order: stores that merge, loads of lines that miss and of dirty lines
      // of every way, some ahead of the walk and some behind it, then an AMO
      s.then([watch, fresh, pass](Script& t) {
        watch->first_store = t.entries.size();
        for (uint64_t i = 0; i < 12; ++i) t.push(Kind::Store, ((fresh + 20 + 4 * pass + i % 4) << 6) + 8 * (i / 4), 3, 0x700 + i);
        return true;
      });
      s.then([](Script& t) { return t.next_alloc == t.entries.size(); });
      auto batch = std::make_shared<std::vector<std::pair<uint64_t, int>>>();
      auto dispatch = std::make_shared<std::pair<int, size_t>>();
      s.then([watch, fresh, region, lines, pass, batch, dispatch](Script& t) {
        *dispatch = {t.index_now, t.next_alloc};
        for (uint64_t i = 0; i < 4; ++i) batch->push_back({(fresh + 8 + 4 * static_cast<uint64_t>(pass) + i) << 6, -1});
        for (uint64_t i = 0; i < 96; ++i) {
          uint64_t index = (i * 37 + static_cast<uint64_t>(pass) * 11) % lines;
          batch->push_back({((region + index) << 6) + 8 * (index % 8), -1});
        }
        watch->amo = t.push(Kind::Amo, (fresh + 5) << 6, 3, 3, 1);
        watch->first_load = t.loads.size();
        return true;
      });
      s.then([batch, dispatch](Script& t) {
        bool all = true;
        for (auto& item : *batch) {
          if (item.second >= 0) {
            const LoadRecord& record = t.loads[static_cast<size_t>(item.second)];
            if (record.answered && record.reason == 0) continue;
            all = false;
            if (!record.answered) continue;
          }
          all = false;
          int slot = t.issue_load(item.first, 3, -1, dispatch->first, dispatch->second);
          if (slot >= 0) item.second = slot;
        }
        return all;
      });
      s.then([watch](Script&) { return watch->done; });
      s.apb_done();
      s.check([watch, pass](Script& t) {
        std::string tag = "change " + std::to_string(pass) + ": ";
        const Entry& amo = t.entries[watch->amo];
        uint64_t last_busy = watch->last_busy;
        t.h.note(tag + "written at " + std::to_string(watch->written) + ", last busy read " + std::to_string(last_busy) +
                 ", first lock " + std::to_string(watch->first_lock) + ", first line write " +
                 std::to_string(watch->first_write) + ", amo committed " + std::to_string(amo.commit_cycle) +
                 " answered " + std::to_string(amo.done_cycle));
        if (!last_busy) {
          t.h.fail(tag + "no STATUS read showed the change busy");
          return;
        }
        if (pass == 0 && watch->first_lock && watch->first_lock < last_busy)
          t.h.fail(tag + "CNT_LOCK rose by cycle " + std::to_string(watch->first_lock) +
                   " while STATUS still showed the change busy at cycle " + std::to_string(last_busy));
        if (pass == 0 && watch->first_write && watch->first_write < last_busy)
          t.h.fail(tag + "CNT_WRITE rose by cycle " + std::to_string(watch->first_write) +
                   " while STATUS still showed the change busy at cycle " + std::to_string(last_busy));
        if (amo.done && amo.done_cycle <= last_busy)
          t.h.fail(tag + "AMO answered at cycle " + std::to_string(amo.done_cycle) +
                   " while STATUS still showed the change busy at cycle " + std::to_string(last_busy));
        if (!amo.committed || amo.commit_cycle >= last_busy)
          t.h.fail(tag + "the AMO was not committed while the change was busy");
        if (t.entries[watch->first_store].commit_cycle >= last_busy)
          t.h.fail(tag + "no new-epoch store was committed while the change was busy");
        bool load_done = false;
        int region_loads = 0;
        for (size_t i = watch->first_load; i < t.loads.size(); ++i) {
          const LoadRecord& record = t.loads[i];
          if (!record.answered || record.reason != 0 || record.answer_cycle >= last_busy) continue;
          if ((record.addr >> 6) >= kScriptBase + 0x8000) load_done = true;
          else region_loads++;
        }
        if (!load_done) t.h.fail(tag + "no load of a missing line returned data while the change was busy");
        t.h.note(tag + std::to_string(region_loads) + " loads of dirty region lines returned data while busy");
        if (!region_loads) t.h.fail(tag + "no load of a dirty region line returned data while the change was busy");
        if (!watch->writes_made) t.h.fail(tag + "MODE and WATERMARK were not written while the change was busy");
        if (watch->first_ordered && watch->first_ordered <= last_busy)
          t.h.fail(tag + "ordered request for a new-epoch line at cycle " + std::to_string(watch->first_ordered) +
                   " while STATUS still showed the change busy at cycle " + std::to_string(last_busy));
      });
      s.committed();
      s.fenced();

      // done and the next epoch stay until the next change
      s.then([](Script& t) {
        Firmware& fw = t.h.firmware[t.core];
        fw.read(kStatus, 0x2u, 0x3u);
        fw.read(kEpoch, static_cast<uint32_t>(t.values["epoch"] + 1) & 0x3u, kAll);
        return true;
      });
      s.apb_done();

      // with seven ways left, eight lines of one set cannot all hit, so every set must miss at least once
      s.then([watch](Script& t) { return watch->first_ordered != 0 || t.cycle > watch->written + 20000; });
      s.check([watch, pass](Script& t) {
        t.h.note("change " + std::to_string(pass) + ": first ordered request for a new-epoch line at cycle " +
                 std::to_string(watch->first_ordered));
        if (!watch->first_ordered)
          t.h.fail("change " + std::to_string(pass) + ": no ordered request for a new-epoch line whose prefetches were Nacked");
      });
      auto misses = std::make_shared<std::map<uint64_t, int>>();
      s.check([misses](Script& t) {
        t.h.home.on_request = [misses](int block, int opcode, uint64_t line, uint64_t) {
          if (block == 0 && opcode == 0) (*misses)[line % static_cast<uint64_t>(kL1Sets)]++;
        };
      });
      for (uint64_t set = 0; set < static_cast<uint64_t>(kL1Sets); set += 4)
        for (uint64_t way = 0; way < static_cast<uint64_t>(kL1Ways); ++way)
          s.load_value((region + set + way * static_cast<uint64_t>(kL1Sets)) << 6, 3);
      s.check([misses, pass](Script& t) {
        t.h.home.on_request = nullptr;
        int sets = 0;
        for (uint64_t set = 0; set < static_cast<uint64_t>(kL1Sets); set += 4) {
          if ((*misses)[set] == 0)
            t.h.fail("change " + std::to_string(pass) + ": eight lines of set " + std::to_string(set) +
                     " all hit with seven ways enabled after done");
          sets++;
        }
        t.h.note("change " + std::to_string(pass) + ": " + std::to_string(sets) + " sets each missed at least once");
      });
      s.then([](Script& t) {
        Firmware& fw = t.h.firmware[t.core];
        fw.write(kWayEnable, 0xff);
        fw.wait_done();
        return true;
      });
      s.apb_done();
      for (uint64_t i = 0; i < 6; ++i) s.load_value((fresh + i) << 6, 3);
    }
    s.fenced();
  });
  config.rank_cap = log2_of(static_cast<uint64_t>(kL1Sets) * 4);
  return config;
}

// a store most cycles and a load on every free port to the same few lines, so loads meet their older
// stores in the SQ without data, committed, in the SB, during the bulk write and in the L1
TestConfig forward_stream(const std::string& name, uint64_t seed, bool stir = false) {
  return script_test(name, seed, 60000, [stir](Harness& h, Script& s) {
    const uint64_t base = kScriptBase + 0x30;
    std::vector<uint64_t> lines = {base, base + 1, base + 2, base + 3 + static_cast<uint64_t>(kL1Sets) * kL1Ways};
    for (uint64_t line : lines) private_lines(h, 0, line, 1);
    h.home.config.snoop_lines.insert(h.home.config.snoop_lines.end(), lines.begin(), lines.end());
    h.home.config.snoop_rate = 0.02;

    auto rng = std::make_shared<Random>(h.config.seed * 7919 + 2);
    auto until = std::make_shared<uint64_t>(0);
    s.then([rng, until, lines, stir](Script& t) {
      Random& r = *rng;
      if (!*until) *until = t.cycle + 6000;
      if (t.cycle >= *until) return true;

      // MODE, DRAIN_TIMER and WATERMARK rewritten every few hundred cycles
      Firmware& fw = t.h.firmware[t.core];
      if (stir && fw.idle() && r.chance(0.005)) {
        uint32_t mode = static_cast<uint32_t>(r.below(3));
        uint32_t timer = static_cast<uint32_t>(r.range(1, 100));
        uint32_t watermark = static_cast<uint32_t>(r.range(1, kSbEntries));
        fw.write(kMode, mode);
        fw.write(kDrainTimer, timer);
        fw.write(kWatermark, watermark);
        fw.read(kMode, mode, kAll);
        fw.read(kDrainTimer, timer, kAll);
        fw.read(kWatermark, watermark, kAll);
        t.h.cover["mode " + std::to_string(mode) + " during the stream"]++;
      }
      auto pick = [&](int& size) {
        size = r.range(0, 3);
        return (lines[r.below(lines.size())] << 6) + (r.below(16) & ~((1ull << size) - 1));
      };
      if (t.next_alloc + 2 > t.entries.size() && r.chance(0.35)) {
        int size = 0;
        uint64_t addr = pick(size);
        size_t slot = t.push(Kind::Store, addr, size, r.next());
        t.entries[slot].hold_data = r.chance(0.15);
        t.entries[slot].hold_address = r.chance(0.01);
        t.entries[slot].hold_commit = r.chance(0.3);
      }
      for (size_t i = t.next_commit; i < t.entries.size(); ++i) {
        Entry& entry = t.entries[i];
        if (entry.hold_address && r.chance(0.4)) entry.hold_address = false;
        if (entry.hold_data && r.chance(0.1)) entry.hold_data = false;
        if (entry.hold_commit && r.chance(0.15)) entry.hold_commit = false;
      }
      if (r.chance(0.01)) t.push(Kind::Fence, 0, 0, 0);
      if (stir && r.chance(0.002)) {
        int size = r.chance(0.5) ? 2 : 3;
        uint64_t addr = (lines[r.below(lines.size())] << 6) + (r.below(16) & ~((1ull << size) - 1));
        t.push(Kind::Amo, addr, size, r.next(), static_cast<int>(r.below(9)));
      }
      // most loads wait until every older store has its address, so few replay with reason 3
      bool addresses_known = true;
      for (size_t i = t.next_commit; i < t.next_alloc; ++i) {
        const Entry& entry = t.entries[i];
        if (entry.kind == Kind::Store && !entry.flushed && (!entry.address_sent || entry.exec_cycle + 1 >= t.cycle))
          addresses_known = false;
      }
      if (!addresses_known && r.chance(0.85)) return false;
      for (int p = 0; p < kLoadPorts; ++p) {
        int size = 0;
        uint64_t addr = pick(size);
        t.issue_load(addr, size, p);
      }
      return false;
    });
    s.then([](Script& t) {
      for (Entry& entry : t.entries) entry.hold_data = entry.hold_address = entry.hold_commit = false;
      return true;
    });
    s.apb_done();
    if (stir) {
      s.write(kMode, 2);
      s.write(kDrainTimer, 64);
      s.write(kWatermark, kWatermarkReset);
      s.check([](Script& t) {
        for (int mode = 0; mode < 3; ++mode)
          if (!t.h.cover["mode " + std::to_string(mode) + " during the stream"])
            t.h.fail("cover point not reached: mode " + std::to_string(mode) + " during the stream");
      });
    }
    s.fenced();
    for (uint64_t line : lines)
      for (int word = 0; word < 2; ++word) s.load_value((line << 6) + 8 * static_cast<uint64_t>(word), 3);
    s.check([](Script& t) {
      std::map<int, int> reasons;
      int from_queue = 0;
      int fresh_commit = 0;
      for (const LoadRecord& record : t.loads) {
        if (!record.answered) continue;
        reasons[record.reason]++;
        if (record.reason != 0) continue;
        // the youngest older store that wrote the first byte
        for (size_t i = record.older; i-- > 0;) {
          const Entry& entry = t.entries[i];
          if (entry.kind != Kind::Store || entry.flushed) continue;
          if (record.addr < entry.addr || record.addr >= entry.addr + (1ull << entry.size)) continue;
          if (!entry.committed || entry.commit_cycle > record.answer_cycle) from_queue++;
          else if (record.answer_cycle - entry.commit_cycle < 12) fresh_commit++;
          break;
        }
      }
      std::string text = "loads by reason:";
      for (auto& entry : reasons) text += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
      uint64_t amos = 0;
      uint64_t wait = 0;
      uint64_t perform = 0;
      for (const Entry& entry : t.entries)
        if (entry.kind == Kind::Amo && entry.done) {
          amos++;
          wait = std::max(wait, entry.commit_cycle - entry.alloc_cycle);
          perform = std::max(perform, entry.done_cycle - entry.commit_cycle);
        }
      if (amos)
        text += "; " + std::to_string(amos) + " AMOs, longest from allocation to commit " + std::to_string(wait) +
                " and from commit to answer " + std::to_string(perform) + " cycles";
      t.h.note(text + "; data from an uncommitted store " + std::to_string(from_queue) +
               ", from a store committed less than 12 cycles before " + std::to_string(fresh_commit));
      if (reasons[0] < 1000) t.h.fail("only " + std::to_string(reasons[0]) + " loads returned data");
      if (from_queue < 50 || fresh_commit < 100) t.h.fail("too few loads met a store in the queue or just committed");
      if (!reasons[1] || !reasons[2] || !reasons[3]) t.h.fail("no load replayed on partial cover, data pending or address unknown");
    });
  });
}

// loads that miss while every queue entry younger than them is a store to the same bytes, first with
// the queue filled behind the load and then with a flushed index allocated again
TestConfig bound_wrap(const std::string& name, uint64_t seed) {
  TestConfig config = script_test(name, seed, 80000, [](Harness& h, Script& s) {
    const uint64_t cold = kScriptBase + 0x1000;
    const int rounds = 24;
    private_lines(h, 0, cold, static_cast<uint64_t>(rounds));

    for (int round = 0; round < rounds; ++round) {
      uint64_t line = cold + static_cast<uint64_t>(round);
      uint64_t addr = (line << 6) + 8 * static_cast<uint64_t>(round % 8);
      int older = round % 4;
      auto load_slot = std::make_shared<int>(-1);
      auto first = std::make_shared<size_t>(0);

      // a few older stores to other bytes of the line, then the load
      for (int i = 0; i < older; ++i)
        s.store((line << 6) + 8 * static_cast<uint64_t>((round + 1 + i) % 8), 3, 0x100 * static_cast<uint64_t>(round) + i);
      s.then([](Script& t) {
        for (size_t i = t.next_commit; i < t.entries.size(); ++i)
          if (!t.entries[i].allocated || !t.entries[i].address_sent || !t.entries[i].data_sent ||
              t.entries[i].exec_cycle >= t.cycle)
            return false;
        return true;
      });
      s.then([load_slot, addr](Script& t) {
        *load_slot = t.issue_load(addr, 3);
        return *load_slot >= 0;
      });

      if (round % 2 == 0) {
        // every younger entry is a store to the loaded bytes, until the queue is full
        s.then([first, addr, round](Script& t) {
          *first = t.entries.size();
          for (int i = 0; i < kSqEntries; ++i)
            t.entries[t.push(Kind::Store, addr, 3, 0xf000000 + 0x1000 * static_cast<uint64_t>(round) + i)].hold_commit = true;
          return true;
        });
      } else {
        // younger stores to the loaded bytes are flushed and their indices allocated again
        s.then([first, addr, round](Script& t) {
          *first = t.entries.size();
          for (int i = 0; i < 4; ++i)
            t.entries[t.push(Kind::Store, addr, 3, 0xe000000 + 0x1000 * static_cast<uint64_t>(round) + i)].hold_commit = true;
          return true;
        });
        s.then([first](Script& t) {
          for (size_t i = *first; i < t.entries.size(); ++i)
            if (!t.entries[i].data_sent || !t.entries[i].address_sent || t.entries[i].exec_cycle >= t.cycle) return false;
          t.hold_alloc = true;
          t.stage_flush(*first);
          return true;
        });
        s.then([](Script& t) {
          t.entries.erase(t.entries.begin() + static_cast<long>(t.next_alloc), t.entries.end());
          t.hold_alloc = false;
          return true;
        });
        s.then([first, addr, round](Script& t) {
          for (int i = 0; i < 6; ++i)
            t.entries[t.push(Kind::Store, addr, 2 + i % 2, 0xd000000 + 0x1000 * static_cast<uint64_t>(round) + i)].hold_commit =
                true;
          return true;
        });
      }
      s.then([load_slot, first](Script& t) {
        const LoadRecord& record = t.loads[static_cast<size_t>(*load_slot)];
        if (!record.answered) return false;
        t.h.cover["load answered with younger stores in the queue, reason " + std::to_string(record.reason)]++;
        size_t younger = 0;
        for (size_t i = *first; i < t.entries.size(); ++i) {
          if (t.entries[i].allocated && !t.entries[i].flushed && t.entries[i].alloc_cycle < record.answer_cycle) younger++;
          t.entries[i].hold_commit = false;
        }
        if (record.reason == 0 && younger + 4 >= static_cast<size_t>(kSqEntries)) t.h.cover["load answered behind a full queue"]++;
        if (record.reason == 0 && younger && t.entries[*first].flushed) t.h.cover["load answered behind reused indices"]++;
        return true;
      });
      s.load_value(addr, 3);
      s.committed();
      s.fenced();
    }
    s.check([](Script& t) {
      if (!t.h.cover["load answered behind a full queue"])
        t.h.fail("cover point not reached: load answered with data while younger stores filled the queue");
      if (!t.h.cover["load answered behind reused indices"])
        t.h.fail("cover point not reached: load answered with data after younger indices were flushed and reused");
    });
  });
  auto setup = config.setup;
  config.setup = [setup](Harness& h) {
    setup(h);
    h.home.config.min_latency = 20;
    h.home.config.max_latency = 30;
  };
  return config;
}

// at each s_fence_done or AMO response the home node snoops the lines of the stores before it at
// once, so a fence or AMO answered before its stores were written returns stale data
TestConfig fence_visible(const std::string& name, uint64_t seed) {
  TestConfig config = script_test(name, seed, 60000, [](Harness& h, Script& s) {
    const uint64_t base = kScriptBase + 0x50;
    std::vector<uint64_t> lines = {base, base + 1, base + 2, base + 3 + static_cast<uint64_t>(kL1Sets) * kL1Ways};
    for (uint64_t line : lines) private_lines(h, 0, line, 1);
    auto rng = std::make_shared<Random>(h.config.seed * 7919 + 3);

    for (int round = 0; round < 150; ++round) {
      auto fence_slot = std::make_shared<size_t>(0);
      auto keys = std::make_shared<std::vector<std::pair<uint64_t, int>>>();
      s.then([rng, lines, fence_slot, round](Script& t) {
        Random& r = *rng;
        int count = r.range(1, 8);
        for (int i = 0; i < count; ++i) {
          int size = r.range(0, 3);
          uint64_t addr = (lines[r.below(lines.size())] << 6) + (r.below(64) & ~((1ull << size) - 1));
          t.push(Kind::Store, addr, size, r.next());
        }
        // every fourth round ends with an AMO, which orders like a fence and answers once it has written
        if (round % 4 == 3) {
          int size = r.chance(0.5) ? 2 : 3;
          uint64_t addr = (lines[r.below(lines.size())] << 6) + (r.below(64) & ~((1ull << size) - 1));
          *fence_slot = t.push(Kind::Amo, addr, size, r.next(), static_cast<int>(r.below(9)));
        } else {
          *fence_slot = t.push(Kind::Fence, 0, 0, 0);
        }
        return true;
      });
      s.then([rng, lines, fence_slot, keys, round](Script& t) {
        if (!t.entries[*fence_slot].done) return false;
        Random& r = *rng;
        for (uint64_t line : lines)
          if (r.chance(0.6)) keys->push_back({line, t.h.home.start_evict(line, round % 3 == 2 ? 1 : 0, 1u, t.h.cycle)});
        t.h.cover["snoops at s_fence_done"] += keys->size();
        return true;
      });
      s.then([keys](Script& t) {
        for (auto& key : *keys)
          if (t.h.home.txns.count(key.second)) return false;
        return true;
      });
      s.check([keys, fence_slot](Script& t) {
        for (auto& key : *keys) {
          Line& data = t.h.home.mem(key.first);
          for (uint64_t word = 0; word < 8; ++word) {
            uint64_t value = 0;
            for (int b = 7; b >= 0; --b) value = (value << 8) | data[word * 8 + static_cast<uint64_t>(b)];
            uint64_t expect = t.expected((key.first << 6) + 8 * word, 3, *fence_slot + 1);
            if (value != expect)
              t.h.fail("line " + hex(key.first) + " word " + std::to_string(word) + " snooped at s_fence_done holds " +
                       hex(value) + ", expected " + hex(expect));
          }
        }
      });
    }
    s.check([](Script& t) {
      int amos = 0;
      for (const Entry& entry : t.entries) amos += entry.kind == Kind::Amo && entry.done;
      t.h.note("snoops sent at s_fence_done or an AMO response " + std::to_string(t.h.cover["snoops at s_fence_done"]) +
               ", AMOs " + std::to_string(amos));
      if (t.h.cover["snoops at s_fence_done"] < 200) t.h.fail("fewer than 200 snoops sent at s_fence_done");
    });
  });
  auto setup = config.setup;
  config.setup = [setup](Harness& h) {
    setup(h);
    h.home.config.min_latency = 1;
    h.home.config.max_latency = 1;
  };
  return config;
}

// WATERMARK counts every SB entry: with a sealed group of three cold lines still waiting for
// ownership, the fourth entry reaches a WATERMARK of 4 and seals the open region
TestConfig watermark_occupancy(const std::string& name, uint64_t seed) {
  TestConfig config = script_test(name, seed, 60000, [](Harness& h, Script& s) {
    const uint64_t cold = kScriptBase + 0x2000;
    const uint64_t warm = kScriptBase + 0x2800;
    const int rounds = 8;
    private_lines(h, 0, cold, 3 * rounds);
    private_lines(h, 0, warm, 4);

    s.check([](Script& t) { t.commit_gap = 2; });
    s.write(kDrainTimer, 0xffff);
    for (uint64_t i = 0; i < 4; ++i) s.store((warm + i) << 6, 3, i);
    s.fenced();
    s.write(kWatermark, 4);

    // a round without the cold group first: d e d makes two entries and merges once
    for (int round = -1; round < rounds; ++round) {
      uint64_t d = warm + static_cast<uint64_t>((round + 2) % 2);
      uint64_t e = warm + 2 + static_cast<uint64_t>((round + 2) % 2);
      auto before = std::make_shared<std::array<uint32_t, 2>>();
      s.read_into(kCntMerge, "merge");
      s.read_into(kCntWrite, "write");
      s.check([before](Script& t) {
        *before = {static_cast<uint32_t>(t.values["merge"]), static_cast<uint32_t>(t.values["write"])};
      });
      if (round >= 0) {
        for (uint64_t i = 0; i < 3; ++i) s.store((cold + 3 * static_cast<uint64_t>(round) + i) << 6, 3, 0x300 + i);
        s.committed();
        s.wait(10);
      }
      s.write(kMode, 2);
      s.store(d << 6, 3, 0x400);
      s.store(e << 6, 3, 0x401);
      s.store((d << 6) + 8, 3, 0x402);
      s.committed();
      s.read_into(kCntWrite, "write");
      s.check([before, round](Script& t) {
        // the cold group was still in the SB when d arrived if no line was written by now
        if (round >= 0 && static_cast<uint32_t>(t.values["write"]) == (*before)[1])
          t.h.cover["cold group in the SB behind d e d"]++;
      });
      s.fenced();
      s.read_into(kCntMerge, "merge");
      s.check([before, round](Script& t) {
        int merges = static_cast<int>(static_cast<uint32_t>(t.values["merge"]) - (*before)[0]);
        int expect = round < 0 ? 1 : 0;
        if (merges != expect)
          t.h.fail("round " + std::to_string(round) + ": d e d " + (round < 0 ? "alone" : "behind a sealed group of three") +
                   " gave " + std::to_string(merges) + " merges with WATERMARK 4, expected " + std::to_string(expect));
      });
    }
    s.check([rounds](Script& t) {
      int held = static_cast<int>(t.h.cover["cold group in the SB behind d e d"]);
      t.h.note(std::to_string(held) + " of " + std::to_string(rounds) + " rounds had no line written by the commit of d e d");
      if (held < rounds / 2) t.h.fail("the cold group was written before d e d in most rounds");
    });
    s.write(kWatermark, kWatermarkReset);
    s.write(kDrainTimer, 64);
  });
  auto setup = config.setup;
  config.setup = [setup](Harness& h) {
    setup(h);
    h.home.config.min_latency = 25;
    h.home.config.max_latency = 30;
  };
  return config;
}

// load misses to more lines than there are MSHRs: at most MSHRS - 1 lines wait at once, the last MSHR
// never carries a ReadShared, and a load to a line that already waits joins it
TestConfig miss_capacity(const std::string& name, uint64_t seed) {
  TestConfig config = script_test(name, seed, 60000, [](Harness& h, Script& s) {
    const uint64_t cold = kScriptBase + 0x3000;
    const int count = kMshrs + 8;
    const int rounds = 4;
    private_lines(h, 0, cold, static_cast<uint64_t>(count * rounds));

    struct Watch {
      int most_waiting = 0;
      int no_mshr = 0;
      int no_mshr_early = 0;
      int joined = 0;
      std::map<uint64_t, int> open_reads;
    };
    auto watch = std::make_shared<Watch>();
    for (int round = 0; round < rounds; ++round) {
      auto items = std::make_shared<std::vector<std::pair<uint64_t, int>>>();
      s.then([items, cold, round](Script&) {
        for (int i = 0; i < count; ++i) {
          uint64_t line = cold + static_cast<uint64_t>(round * count + i);
          items->push_back({(line << 6) + 8 * static_cast<uint64_t>(i % 8), -1});
          items->push_back({(line << 6) + 8 * static_cast<uint64_t>((i + 3) % 8), -1});
        }
        return true;
      });
      s.then([items, watch](Script& t) {
        // lines with a load accepted at least 8 cycles ago and not answered wait on a miss
        std::set<uint64_t> waiting;
        for (auto& item : *items) {
          if (item.second < 0) continue;
          const LoadRecord& record = t.loads[static_cast<size_t>(item.second)];
          if (!record.answered && record.accepted && record.issue_cycle + 8 <= t.cycle) waiting.insert(record.addr >> 6);
        }
        watch->most_waiting = std::max(watch->most_waiting, static_cast<int>(waiting.size()));
        if (static_cast<int>(waiting.size()) > kMshrs - 1)
          t.h.fail(std::to_string(waiting.size()) + " lines wait on load misses, more than MSHRS - 1");
        int open_reads = 0;
        for (auto& entry : t.h.home.ports[t.core].txns) {
          if (entry.second.opcode != 4) open_reads++;
          if (entry.first == kMshrs - 1 && (entry.second.opcode == 0 || entry.second.opcode == 3))
            t.h.fail("request opcode " + std::to_string(entry.second.opcode) + " on the reserved MSHR id " +
                     std::to_string(entry.first));
        }
        watch->open_reads[t.cycle] = open_reads;

        bool all = true;
        for (auto& item : *items) {
          if (item.second >= 0) {
            LoadRecord& record = t.loads[static_cast<size_t>(item.second)];
            if (record.answered && record.reason == 0) continue;
            all = false;
            if (!record.answered) continue;
            if (record.reason == 6 && !record.counted) {
              // the lines that waited on a miss when this load looked for an MSHR, and the most read
              // transactions open at the home node from its issue to its answer
              record.counted = true;
              watch->no_mshr++;
              std::set<uint64_t> busy;
              for (auto& other : *items) {
                if (other.second < 0) continue;
                const LoadRecord& load = t.loads[static_cast<size_t>(other.second)];
                if (load.accepted && load.issue_cycle + 8 <= record.issue_cycle &&
                    (!load.answered || load.answer_cycle > record.answer_cycle))
                  busy.insert(load.addr >> 6);
              }
              int most_open = 0;
              for (auto it = watch->open_reads.lower_bound(record.issue_cycle);
                   it != watch->open_reads.end() && it->first <= record.answer_cycle; ++it)
                most_open = std::max(most_open, it->second);
              if (most_open < kMshrs - 3) watch->no_mshr_early++;
              if (busy.count(record.addr >> 6)) watch->joined++;
            }
            if (t.cycle < record.answer_cycle + 4) continue;
          }
          all = false;
          int slot = t.issue_load(item.first, 3);
          if (slot >= 0) item.second = slot;
        }
        return all;
      });
      s.wait(200);
    }
    s.check([watch](Script& t) {
      t.h.note("most lines waiting on load misses " + std::to_string(watch->most_waiting) + ", loads answered no MSHR " +
               std::to_string(watch->no_mshr) + ", of which with a load of the same line waiting " +
               std::to_string(watch->joined));
      if (watch->no_mshr == 0) t.h.fail("no load was answered with reason 6");
      if (watch->most_waiting < kMshrs - 1)
        t.h.fail("at most " + std::to_string(watch->most_waiting) + " lines waited on load misses at once, fewer than MSHRS - 1");
      if (watch->no_mshr_early)
        t.h.fail(std::to_string(watch->no_mshr_early) + " loads got reason 6 while at most MSHRS - 3 read transactions were open");
      if (watch->joined) t.h.fail(std::to_string(watch->joined) + " loads got reason 6 while a load of their line waited on a miss");
    });
  });
  auto setup = config.setup;
  config.setup = [setup](Harness& h) {
    setup(h);
    h.home.config.min_latency = 80;
    h.home.config.max_latency = 90;
    h.home.config.srsp_ready = 1.0;
    h.home.config.req_ready = 1.0;
  };
  return config;
}

}  // namespace

std::vector<TestCase> spec_core_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"spec_sq_capacity_flush", 201, [] { return sq_capacity_flush("spec_sq_capacity_flush", 201); }});
  tests.push_back({"spec_two_lanes_one_line", 202, [] { return two_lanes_one_line("spec_two_lanes_one_line", 202); }});
  tests.push_back({"spec_merge_counts", 203, [] { return merge_counts("spec_merge_counts", 203); }});
  tests.push_back({"spec_replay_other_line", 204, [] { return replay_other_line("spec_replay_other_line", 204); }});
  tests.push_back({"spec_watermark_occupancy", 210, [] { return watermark_occupancy("spec_watermark_occupancy", 210); }});
  tests.push_back({"spec_miss_capacity", 211, [] { return miss_capacity("spec_miss_capacity", 211); }});
  tests.push_back({"spec_fence_visible", 209, [] { return fence_visible("spec_fence_visible", 209); }});
  tests.push_back({"spec_bound_wrap", 207, [] { return bound_wrap("spec_bound_wrap", 207); }});
  tests.push_back({"spec_forward_stream", 206, [] { return forward_stream("spec_forward_stream", 206); }});
  tests.push_back({"spec_forward_modes", 208, [] { return forward_stream("spec_forward_modes", 208, true); }});
  tests.push_back(
      {"spec_change_holds_new_epoch", 205, [] { return change_holds_new_epoch("spec_change_holds_new_epoch", 205); }});
  return tests;
}
