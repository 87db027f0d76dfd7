#include <algorithm>
#include <map>
#include <memory>

#include "hsb_bits.h"
#include "hsb_tb.h"

namespace {

constexpr uint32_t kMode = 0x008;
constexpr uint32_t kDrainTimer = 0x00c;
constexpr uint32_t kWatermark = 0x010;
constexpr uint32_t kWayEnable = 0x014;
constexpr uint32_t kRankCap = 0x018;
constexpr uint32_t kStatus = 0x020;
constexpr uint32_t kEpoch = 0x024;
constexpr uint32_t kStatusError = 0x8u;
constexpr uint32_t kAll = 0xffffffffu;

constexpr uint64_t kStageTimeout = 4000;

// an injected response carries this line so that the test can tell when the block has taken it
constexpr uint64_t kInjectedTag = 0x3ffffffffffull;

constexpr int kSnpShared = 0;
constexpr int kSnpUnique = 1;
constexpr int kSnpUniquePrefetch = 2;

constexpr int kRspDataless = 0;
constexpr int kRspNack = 1;
constexpr int kRspGoAhead = 2;
constexpr int kRspReserved = 3;
// not m_rsp opcodes: two beats on m_rdat, and one beat with m_rdat_last high
constexpr int kDataGrant = 4;
constexpr int kLastBeatOnly = 5;

std::string who(int core) { return "core " + std::to_string(core) + ": "; }

TestConfig base(const std::string& name, uint64_t seed, uint64_t cycles) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = cycles;
  config.max_cycles = cycles * 6 + 60000;
  return config;
}

void add_private(Harness& h, int core, const std::vector<uint64_t>& lines) {
  h.checker.add_lines(Pool::Private, lines);
  for (uint64_t line : lines) h.checker.private_owner[line] = core;
}

std::vector<uint64_t> private_lines(int core, int count) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; ++i)
    lines.push_back(0x64000 + static_cast<uint64_t>(core) * 0x1000 + static_cast<uint64_t>(i) * 5);
  return lines;
}

// loads and stores of every size on own lines, 8-byte stores on shared ones
Generator background(Harness* h, std::vector<uint64_t> own, std::vector<uint64_t> shared) {
  return [h, own, shared](int core, Instr& out) {
    Random& rng = h->cores[core].rng;
    bool use_shared = !shared.empty() && rng.chance(0.4);
    const std::vector<uint64_t>& lines = use_shared ? shared : own;
    uint64_t line = lines[rng.below(lines.size())];
    int size = rng.range(0, 3);
    uint64_t address = (line << 6) + (rng.below(64) & ~((1ull << size) - 1));
    if (rng.chance(0.01)) {
      out = fence();
      return true;
    }
    if (rng.chance(0.5)) {
      out = load(address, size);
      return true;
    }
    if (use_shared) {
      size = 3;
      address &= ~7ull;
    }
    out = store(address, size, rng.next() & field_mask(8 << size));
    out.sta_delay = rng.range(0, 6);
    out.std_delay = rng.range(0, 6);
    return true;
  };
}

void use_background(Harness& h, uint32_t cores, const std::vector<uint64_t>& shared) {
  if (!shared.empty()) h.checker.add_lines(Pool::Shared, shared);
  for (int c = 0; c < kCores; ++c) {
    if (!((cores >> c) & 1)) continue;
    std::vector<uint64_t> own = private_lines(c, 24);
    add_private(h, c, own);
    h.cores[c].generator = background(&h, own, shared);
  }
}

bool block_txn_on(const Harness& h, int core, uint64_t line, int* id = nullptr) {
  for (auto& entry : h.home.ports[core].txns)
    if (entry.second.line == line) {
      if (id) *id = entry.first;
      return true;
    }
  return false;
}

// STATUS bit 3 read set, cleared by a write of 1, then read clear
struct ErrorProbe {
  bool seen = false;
  bool cleared = false;
  bool done = false;
};

void probe_error(Harness& h, int core, std::shared_ptr<ErrorProbe> probe) {
  *probe = ErrorProbe();
  Firmware& fw = h.firmware[core];
  fw.read_any(kStatus, [probe](uint32_t data, bool error) { probe->seen = !error && (data & kStatusError); });
  fw.write(kStatus, kStatusError);
  fw.read_any(kStatus, [probe](uint32_t data, bool error) {
    probe->cleared = !error && !(data & kStatusError);
    probe->done = true;
  });
}

// snoop outcomes by line state, with the notice and the later hit or miss that each final state implies

enum class Held { Absent, Evicted, Shared, Exclusive, Modified };

bool holds(Held held) { return held == Held::Shared || held == Held::Exclusive || held == Held::Modified; }

// an evicted line is pushed out by loads of these other lines of its set
constexpr int kEvictingLoads = 12;

uint64_t set_neighbour(uint64_t line, int k) {
  return line + static_cast<uint64_t>(k) * static_cast<uint64_t>(kL1Sets);
}

const char* held_name(Held held) {
  switch (held) {
    case Held::Absent: return "not present";
    case Held::Evicted: return "a clean line evicted without a message";
    case Held::Shared: return "S";
    case Held::Exclusive: return "E";
    default: return "M";
  }
}

const char* snoop_name(int opcode) {
  static const char* names[4] = {"SnpShared", "SnpUnique", "SnpUniquePrefetch", "snoop opcode 3"};
  return names[std::min(std::max(opcode, 0), 3)];
}

struct OutcomeCase {
  Held held = Held::Absent;
  int opcode = 0;
  uint64_t line = 0;
  uint64_t offset = 0;
};

struct OutcomeRun {
  std::vector<OutcomeCase> cases;
  size_t index = 0;
  int stage = 0;
  uint64_t stage_cycle = 0;
  bool answered = false;
  int response = -1;
  int state = -1;
  uint64_t accept_cycle = 0;
  uint64_t answer_cycle = 0;
  std::map<uint64_t, std::vector<uint64_t>> notices;
  std::map<uint64_t, std::vector<uint64_t>> requests;
  int checked = 0;
  int kept = 0;
  int invalidated = 0;
};

using OutcomeRunPtr = std::shared_ptr<OutcomeRun>;

bool seen_between(const std::vector<uint64_t>& cycles, uint64_t from, uint64_t until) {
  for (uint64_t cycle : cycles)
    if (cycle >= from && cycle <= until) return true;
  return false;
}

uint64_t first_after(const std::vector<uint64_t>& cycles, uint64_t from) {
  uint64_t first = UINT64_MAX;
  for (uint64_t cycle : cycles)
    if (cycle >= from) first = std::min(first, cycle);
  return first;
}

void outcome_step(Harness& h, OutcomeRunPtr run) {
  if (run->index >= run->cases.size()) return;
  const OutcomeCase& item = run->cases[run->index];
  std::string text = "case " + std::to_string(run->index) + " (" + snoop_name(item.opcode) + " to a line in " +
                     held_name(item.held) + ", line " + hex(item.line) + "): ";
  if (h.cycle - run->stage_cycle > kStageTimeout) {
    h.fail(text + "stage " + std::to_string(run->stage) + " did not finish");
    return;
  }
  uint64_t address = (item.line << 6) + item.offset;
  switch (run->stage) {
    case 0:
      h.home.config.grant_shared_rate = item.held == Held::Shared ? 1.0 : 0.0;
      if (item.held != Held::Absent && item.held != Held::Modified) h.cores[0].inject.push_back(load(address));
      if (item.held == Held::Evicted)
        for (int k = 1; k <= kEvictingLoads; ++k) h.cores[0].inject.push_back(load(set_neighbour(item.line, k) << 6));
      if (item.held == Held::Modified) {
        h.cores[0].inject.push_back(store(address, 3, h.rng.next()));
        h.cores[0].inject.push_back(fence());
      }
      run->stage = 1;
      run->stage_cycle = h.cycle;
      return;

    case 1: {
      bool present = item.held == Held::Absent || h.home.ports[0].installed.count(item.line);
      if (item.held == Held::Evicted) present = seen_between(run->notices[item.line], run->stage_cycle, h.cycle);
      if (!h.cores[0].quiet() || block_txn_on(h, 0, item.line) || !present || h.cycle < run->stage_cycle + 20) return;
      run->answered = false;
      h.home.start_evict(item.line, item.opcode, 1u, h.cycle);
      run->stage = 2;
      run->stage_cycle = h.cycle;
      return;
    }

    case 2: {
      if (!run->answered) return;
      int response = item.held == Held::Modified ? 1 : 0;
      int state = item.opcode == kSnpShared && holds(item.held) ? 1 : 0;
      if (run->response != response || run->state != state) {
        h.fail(text + "answered opcode " + std::to_string(run->response) + " state " + std::to_string(run->state) +
               ", expected opcode " + std::to_string(response) + " state " + std::to_string(state));
        return;
      }
      run->stage = 3;
      run->stage_cycle = h.cycle;
      return;
    }

    case 3:
      if (h.cycle < run->stage_cycle + 40 || !h.home.line_idle(item.line)) return;
      h.cores[0].inject.push_back(load(address));
      run->stage = 4;
      run->stage_cycle = h.cycle;
      return;

    default: {
      if (!h.cores[0].quiet() || block_txn_on(h, 0, item.line) || h.cycle < run->stage_cycle + 20) return;
      const std::vector<uint64_t>& notices = run->notices[item.line];
      const std::vector<uint64_t>& requests = run->requests[item.line];
      bool keeps = item.opcode == kSnpShared && holds(item.held);
      if (keeps) {
        // the line stays in S, so the load hits unless a notice reported an eviction first
        uint64_t request = first_after(requests, run->answer_cycle);
        if (request != UINT64_MAX && !seen_between(notices, run->answer_cycle, request)) {
          h.fail(text + "answered with final state S, but a load at cycle " + std::to_string(request) +
                 " sent a request with no notice for the line since the answer");
          return;
        }
        run->kept++;
      } else {
        if (first_after(requests, run->answer_cycle) == UINT64_MAX) {
          h.fail(text + "answered with final state I, but a later load of the line sent no request");
          return;
        }
        if (holds(item.held)) {
          if (!seen_between(notices, run->accept_cycle, h.cycle)) {
            h.fail(text + "a snoop invalidated the line and no notice for it came by cycle " + std::to_string(h.cycle));
            return;
          }
          run->invalidated++;
        }
      }
      run->checked++;
      run->index++;
      run->stage = 0;
      run->stage_cycle = h.cycle;
      if (run->index == run->cases.size()) h.stop_stimulus = true;
      return;
    }
  }
}

TestConfig snoop_outcome_table(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 60000);
  auto run = std::make_shared<OutcomeRun>();
  config.setup = [run](Harness& h) {
    const Held states[5] = {Held::Absent, Held::Evicted, Held::Shared, Held::Exclusive, Held::Modified};
    std::vector<uint64_t> lines;
    for (int pass = 0; pass < 2; ++pass)
      for (Held held : states)
        for (int opcode = 0; opcode < 4; ++opcode) {
          OutcomeCase item;
          item.held = held;
          item.opcode = opcode;
          item.line = 0x5c000 + static_cast<uint64_t>(run->cases.size());
          item.offset = 8 * (run->cases.size() % 8);
          lines.push_back(item.line);
          if (held == Held::Evicted)
            for (int k = 1; k <= kEvictingLoads; ++k) lines.push_back(set_neighbour(item.line, k));
          run->cases.push_back(item);
        }
    add_private(h, 0, lines);
    use_background(h, 0xe, {0x5e000, 0x5e003, 0x5e009});
    h.home.on_snoop_response = [run](int core, const SnoopRec& snoop, int opcode, int state, uint64_t cycle) {
      if (core != 0 || run->index >= run->cases.size() || snoop.line != run->cases[run->index].line) return;
      run->answered = true;
      run->response = opcode;
      run->state = state;
      run->accept_cycle = snoop.accept_cycle;
      run->answer_cycle = cycle;
    };
    h.home.on_request = [run](int core, int, uint64_t line, uint64_t cycle) {
      if (core == 0) run->requests[line].push_back(cycle);
    };
  };
  config.on_notice = [run](Harness& h, int core, uint64_t line) {
    if (core == 0) run->notices[line].push_back(h.cycle);
  };
  config.every_cycle = [run](Harness& h, uint64_t) { outcome_step(h, run); };
  config.finish = [run](Harness& h) {
    h.figure = "cases checked " + std::to_string(run->checked) + " of " + std::to_string(run->cases.size()) +
               ", kept in S " + std::to_string(run->kept) + ", invalidated with a notice " +
               std::to_string(run->invalidated);
    if (run->checked != static_cast<int>(run->cases.size())) h.fail("not every case ran: " + h.figure);
  };
  return config;
}

// responses with an opcode that the open transaction does not expect, or an id that names none

enum class Target { ReadShared, Unknown, IdleMshr, WriteBack };

struct ErrorCase {
  Target target = Target::ReadShared;
  int opcode = 0;
};

struct ErrorRun {
  std::vector<ErrorCase> cases;
  size_t index = 0;
  int stage = 0;
  uint64_t stage_cycle = 0;
  uint64_t line = 0;
  int id = -1;
  bool saved_valid = false;
  BlockTxn saved;
  bool wb_armed = false;
  uint64_t mret_before = 0;
  uint64_t retries_before = 0;
  uint64_t wb_data_before = 0;
  std::shared_ptr<ErrorProbe> probe = std::make_shared<ErrorProbe>();
  int checked = 0;
  int set_index = 0;
  std::map<int, uint64_t> last_line;
  int stale_loads = 0;
};

using ErrorRunPtr = std::shared_ptr<ErrorRun>;

uint64_t read_line(size_t index) { return 0x5a000 + index * 3; }

std::vector<uint64_t> victim_set(int index) {
  uint64_t set = static_cast<uint64_t>(index) * 3 + 1;
  std::vector<uint64_t> lines;
  for (uint64_t way = 0; way <= static_cast<uint64_t>(kL1Ways); ++way)
    lines.push_back(0x48000 + set + way * static_cast<uint64_t>(kL1Sets));
  return lines;
}

const char* target_name(Target target) {
  switch (target) {
    case Target::ReadShared: return "open ReadShared";
    case Target::Unknown: return "id of no transaction";
    case Target::IdleMshr: return "idle MSHR";
    default: return "open WriteBack";
  }
}

void inject_response(Harness& h, ErrorRun& run, int opcode, int id) {
  Port& port = h.home.ports[0];
  auto it = port.txns.find(id);
  run.saved_valid = it != port.txns.end();
  if (run.saved_valid) run.saved = it->second;
  run.id = id;
  if (opcode == kDataGrant || opcode == kLastBeatOnly) {
    for (int beat = opcode == kDataGrant ? 0 : 1; beat < 2; ++beat) {
      OutMsg msg;
      msg.id = id;
      msg.state = 1;
      msg.beat = beat;
      msg.line = kInjectedTag;
      for (size_t byte = 0; byte < msg.data.size(); ++byte) msg.data[byte] = static_cast<uint8_t>(0x3cu ^ byte);
      msg.when = h.cycle;
      port.rdat.push_back(msg);
    }
  } else {
    OutMsg msg;
    msg.opcode = opcode;
    msg.id = id;
    msg.line = kInjectedTag;
    msg.when = h.cycle;
    port.rsp.push_back(msg);
  }
  run.mret_before = h.cores[0].counters.mret;
  run.retries_before = h.cores[0].counters.replay[7];
  h.cover["unexpected response injected"]++;
}

bool injected_pending(const Harness& h) {
  for (const OutMsg& msg : h.home.ports[0].rsp)
    if (msg.line == kInjectedTag) return true;
  for (const OutMsg& msg : h.home.ports[0].rdat)
    if (msg.line == kInjectedTag) return true;
  return false;
}

// the home model books every response that the block takes, so the record of the open transaction
// is put back once the injected one is gone
void restore_record(Harness& h, ErrorRun& run) {
  Port& port = h.home.ports[0];
  if (run.saved_valid) port.txns[run.id] = run.saved;
  port.granted_state.erase(run.id);
  port.present_at_grant.erase(run.id);
}

void error_step(Harness& h, ErrorRunPtr run) {
  if (run->index >= run->cases.size()) return;
  const ErrorCase& item = run->cases[run->index];
  std::string what = item.opcode == kDataGrant      ? std::string("data grant")
                     : item.opcode == kLastBeatOnly ? std::string("one data beat with m_rdat_last high")
                                                    : "response opcode " + std::to_string(item.opcode);
  std::string text = "case " + std::to_string(run->index) + " (" + what + " to " + target_name(item.target) + "): ";
  if (h.cycle - run->stage_cycle > kStageTimeout) {
    h.fail(text + "stage " + std::to_string(run->stage) + " did not finish");
    return;
  }
  Port& port = h.home.ports[0];
  Core& core = h.cores[0];
  switch (run->stage) {
    case 0:
      run->stage_cycle = h.cycle;
      if (item.target == Target::ReadShared) {
        run->line = read_line(run->index);
        h.home.config.held_grant_lines.insert(run->line);
        core.inject.push_back(load((run->line << 6) + 8));
        run->stage = 1;
      } else if (item.target == Target::Unknown) {
        inject_response(h, *run, item.opcode, (1 << kTxnIdBits) - 1);
        run->stage = 2;
      } else if (item.target == Target::IdleMshr) {
        // the last MSHR is the reserved one, so both kinds are tried, and a data grant goes to an MSHR
        // that has fetched a line before
        int id = run->index % 2 ? kMshrs - 1 : 1;
        if (item.opcode == kDataGrant)
          for (auto& entry : run->last_line)
            if (!port.txns.count(entry.first)) id = entry.first;
        if (!h.cores[0].quiet() || port.txns.count(id)) return;
        inject_response(h, *run, item.opcode, id);
        run->stage = 2;
      } else {
        // eight dirty lines fill one set, and a ninth line's load evicts one of them
        std::vector<uint64_t> lines = victim_set(run->set_index++);
        for (int way = 0; way < kL1Ways; ++way)
          core.inject.push_back(store((lines[static_cast<size_t>(way)] << 6) + 16, 3, h.rng.next()));
        core.inject.push_back(fence());
        core.inject.push_back(load(lines.back() << 6));
        run->line = 0;
        run->wb_armed = true;
        run->wb_data_before = h.cover["write-back data"];
        run->stage = 2;
      }
      return;

    case 1: {
      int id = -1;
      if (!block_txn_on(h, 0, run->line, &id)) return;
      if (h.cycle < run->stage_cycle + 40) return;
      inject_response(h, *run, item.opcode, id);
      run->stage = 2;
      return;
    }

    case 2:
      if (run->wb_armed || injected_pending(h)) return;
      restore_record(h, *run);
      run->stage = 3;
      run->stage_cycle = h.cycle;
      return;

    case 3:
      if (h.cycle < run->stage_cycle + 10) return;
      probe_error(h, 0, run->probe);
      run->stage = 4;
      return;

    case 4:
      if (!run->probe->done) return;
      if (!run->probe->seen) {
        h.fail(text + "STATUS bit 3 not set after the response");
        return;
      }
      if (!run->probe->cleared) {
        h.fail(text + "STATUS bit 3 not cleared by a write of 1");
        return;
      }
      if (item.target == Target::ReadShared) {
        // the dropped response must leave the miss waiting for its data
        if (core.counters.mret != run->mret_before || core.counters.replay[7] != run->retries_before) {
          h.fail(text + "the load that waits on the transaction was answered before its grant");
          return;
        }
        if (!block_txn_on(h, 0, run->line)) {
          h.fail(text + "the transaction ended without its grant");
          return;
        }
        h.home.config.held_grant_lines.erase(run->line);
      }
      if (item.target == Target::IdleMshr && item.opcode == kDataGrant && run->last_line.count(run->id)) {
        // the line that this MSHR fetched last must not have taken the dropped data
        uint64_t line = run->last_line[run->id];
        for (uint64_t word = 0; word < 8; word += 3) core.inject.push_back(load((line << 6) + 8 * word));
        run->stale_loads++;
      }
      run->stage = 5;
      run->stage_cycle = h.cycle;
      return;

    default:
      if (!h.cores[0].quiet() || (run->line && block_txn_on(h, 0, run->line)) || h.cycle < run->stage_cycle + 20) return;
      if (item.target == Target::ReadShared &&
          (core.counters.mret != run->mret_before + 1 || core.counters.replay[7] != run->retries_before)) {
        h.fail(text + "the load got " + std::to_string(core.counters.mret - run->mret_before) +
               " miss responses and " + std::to_string(core.counters.replay[7] - run->retries_before) +
               " retries, expected one response with data");
        return;
      }
      if (item.target == Target::WriteBack) {
        if (port.txns.count(run->id)) return;
        if (h.cover["write-back data"] <= run->wb_data_before) {
          h.fail(text + "the write-back ended without its data");
          return;
        }
      }
      run->checked++;
      run->index++;
      run->stage = 0;
      run->stage_cycle = h.cycle;
      if (run->index == run->cases.size()) h.stop_stimulus = true;
      return;
  }
}

TestConfig unexpected_response(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 60000);
  auto run = std::make_shared<ErrorRun>();
  for (int pass = 0; pass < 2; ++pass) {
    run->cases.push_back({Target::ReadShared, kRspNack});
    run->cases.push_back({Target::ReadShared, kRspGoAhead});
    run->cases.push_back({Target::ReadShared, kRspDataless});
    run->cases.push_back({Target::Unknown, kRspNack});
    run->cases.push_back({Target::Unknown, kRspDataless});
    run->cases.push_back({Target::Unknown, kRspGoAhead});
    run->cases.push_back({Target::IdleMshr, kDataGrant});
    run->cases.push_back({Target::IdleMshr, kRspNack});
    run->cases.push_back({Target::IdleMshr, kRspDataless});
    run->cases.push_back({Target::IdleMshr, kRspGoAhead});
    run->cases.push_back({Target::WriteBack, kRspNack});
    run->cases.push_back({Target::WriteBack, kRspDataless});
    run->cases.push_back({Target::WriteBack, kDataGrant});
    run->cases.push_back({Target::ReadShared, kRspReserved});
    run->cases.push_back({Target::Unknown, kRspReserved});
    run->cases.push_back({Target::ReadShared, kLastBeatOnly});
  }
  config.setup = [run](Harness& h) {
    int sets = 0;
    for (size_t i = 0; i < run->cases.size(); ++i) {
      if (run->cases[i].target == Target::ReadShared) add_private(h, 0, {read_line(i)});
      if (run->cases[i].target == Target::WriteBack) add_private(h, 0, victim_set(sets++));
    }
    use_background(h, 0xe, {0x5e100, 0x5e104});
    h.home.on_request = [&h, run](int core, int opcode, uint64_t line, uint64_t) {
      if (core != 0) return;
      if (opcode != 4) {
        for (auto& entry : h.home.ports[0].txns)
          if (entry.second.line == line && entry.second.opcode == opcode) run->last_line[entry.first] = line;
        return;
      }
      if (!run->wb_armed) return;
      int id = -1;
      for (auto& entry : h.home.ports[0].txns)
        if (entry.second.line == line && entry.second.opcode == 4) id = entry.first;
      if (id < 0) return;
      run->wb_armed = false;
      run->line = line;
      inject_response(h, *run, run->cases[run->index].opcode, id);
    };
  };
  config.every_cycle = [run](Harness& h, uint64_t) { error_step(h, run); };
  config.finish = [run](Harness& h) {
    h.figure = "cases checked " + std::to_string(run->checked) + " of " + std::to_string(run->cases.size()) +
               ", lines of an idle MSHR loaded after a dropped grant " + std::to_string(run->stale_loads);
    if (run->stale_loads == 0) h.fail("no idle MSHR had fetched a line before its dropped grant: " + h.figure);
    if (run->checked != static_cast<int>(run->cases.size())) h.fail("not every case ran: " + h.figure);
  };
  return config;
}

// a SnpUniquePrefetch to a locked line is Nacked at once, a SnpShared to it parks, and a second snoop
// to the parked line is a protocol error that is dropped

struct ParkRun {
  int round = 0;
  int stage = 0;
  uint64_t stage_cycle = 0;
  uint64_t low = 0;
  uint64_t high = 0;
  uint64_t high_request = 0;
  int expect_line_snoop = -1;
  bool answered = false;
  int response = -1;
  int state = -1;
  uint64_t accept_cycle = 0;
  uint64_t answer_cycle = 0;
  uint64_t release_cycle = 0;
  int dropped_id = -1;
  std::vector<int> dropped_ids;
  std::shared_ptr<ErrorProbe> probe = std::make_shared<ErrorProbe>();
  int nacked = 0;
  int parked = 0;
  uint64_t longest_nack = 0;
};

using ParkRunPtr = std::shared_ptr<ParkRun>;

constexpr int kParkRounds = 4;

// odd rounds park the reserved snoop opcode, which is handled as SnpUnique
int parking_opcode(int round) { return round % 2 ? 3 : kSnpShared; }

int free_snoop_id(Harness& h, int core) {
  Port& port = h.home.ports[core];
  for (int id = 255; id >= 0; --id)
    if (!port.snoop_busy[static_cast<size_t>(id)]) return id;
  return -1;
}

void park_step(Harness& h, ParkRunPtr run) {
  if (run->round >= kParkRounds) return;
  std::string text =
      "round " + std::to_string(run->round) + " (lines " + hex(run->low) + " and " + hex(run->high) + "): ";
  if (h.cycle - run->stage_cycle > kStageTimeout) {
    h.fail(text + "stage " + std::to_string(run->stage) + " did not finish");
    return;
  }
  Port& port = h.home.ports[0];
  Core& core = h.cores[0];
  switch (run->stage) {
    case 0: {
      // group {low, high} in rank order, with the grant of the high line held so the low lock stays
      run->low = 0x5b000 + static_cast<uint64_t>(run->round) * 4;
      run->high = run->low + 1;
      h.home.config.held_grant_lines.insert(run->high);
      run->high_request = 0;
      core.inject.push_back(store((run->low << 6), 3, h.rng.next()));
      core.inject.push_back(store((run->high << 6), 3, h.rng.next()));
      core.inject.push_back(store((run->low << 6) + 8, 3, h.rng.next()));
      core.inject.push_back(fence());
      run->stage = 1;
      run->stage_cycle = h.cycle;
      return;
    }

    case 1:
      if (!run->high_request || !port.installed.count(run->low)) return;
      if (h.cycle < std::max(run->high_request, run->stage_cycle) + 60) return;
      run->answered = false;
      run->expect_line_snoop = kSnpUniquePrefetch;
      h.home.start_evict(run->low, kSnpUniquePrefetch, 1u, h.cycle);
      run->stage = 2;
      run->stage_cycle = h.cycle;
      return;

    case 2:
      if (!run->answered) return;
      if (run->response != 2) {
        h.fail(text + "SnpUniquePrefetch to the locked line answered with opcode " + std::to_string(run->response) +
               " state " + std::to_string(run->state) + ", expected SnpNack");
        return;
      }
      // nacked at once: within the answer limit of a snoop, with the outbound channels ready
      run->longest_nack = std::max(run->longest_nack, run->answer_cycle - run->accept_cycle);
      if (run->answer_cycle - run->accept_cycle > 12) {
        h.fail(text + "SnpNack took " + std::to_string(run->answer_cycle - run->accept_cycle) + " cycles");
        return;
      }
      run->nacked++;
      run->answered = false;
      run->expect_line_snoop = parking_opcode(run->round);
      h.home.start_evict(run->low, run->expect_line_snoop, 1u, h.cycle);
      run->stage = 3;
      run->stage_cycle = h.cycle;
      return;

    case 3: {
      if (run->answered) {
        h.fail(text + snoop_name(parking_opcode(run->round)) + " to the locked line answered at cycle " +
               std::to_string(run->answer_cycle) + " while the group still waits for its grant");
        return;
      }
      bool accepted = false;
      for (auto& entry : port.snoops)
        if (entry.second.line == run->low && entry.second.accepted) accepted = true;
      if (!accepted || h.cycle < run->stage_cycle + 40) return;
      int id = free_snoop_id(h, 0);
      if (id < 0) {
        h.fail(text + "no free snoop id");
        return;
      }
      port.snoop_busy[static_cast<size_t>(id)] = true;
      OutMsg msg;
      msg.opcode = kSnpUnique;
      msg.id = id;
      msg.line = run->low;
      msg.when = h.cycle;
      port.snp.push_back(msg);
      run->dropped_id = id;
      h.cover["second snoop to a parked line sent"]++;
      run->stage = 4;
      run->stage_cycle = h.cycle;
      return;
    }

    case 4: {
      // the home model keeps no record of the second snoop, so any answer to it fails the run
      auto it = port.snoops.find(run->dropped_id);
      if (it == port.snoops.end() || !it->second.accepted) return;
      port.snoops.erase(it);
      run->dropped_ids.push_back(run->dropped_id);
      run->stage = 5;
      run->stage_cycle = h.cycle;
      return;
    }

    case 5:
      if (h.cycle < run->stage_cycle + 30) return;
      if (run->answered) {
        h.fail(text + "parked " + snoop_name(parking_opcode(run->round)) + " answered at cycle " +
               std::to_string(run->answer_cycle) + " before the unlock");
        return;
      }
      probe_error(h, 0, run->probe);
      run->stage = 6;
      return;

    case 6:
      if (!run->probe->done) return;
      if (!run->probe->seen) {
        h.fail(text + "STATUS bit 3 not set by a second snoop to a parked line");
        return;
      }
      if (!run->probe->cleared) {
        h.fail(text + "STATUS bit 3 not cleared by a write of 1");
        return;
      }
      h.home.config.held_grant_lines.erase(run->high);
      run->release_cycle = h.cycle;
      run->stage = 7;
      run->stage_cycle = h.cycle;
      return;

    default:
      if (!run->answered || !h.cores[0].quiet()) return;
      if (run->response != 1 || run->state != (parking_opcode(run->round) == kSnpShared ? 1 : 0)) {
        h.fail(text + "parked " + snoop_name(parking_opcode(run->round)) + " answered with opcode " +
               std::to_string(run->response) + " state " + std::to_string(run->state) +
               ", expected SnpRespData after the group write, S for SnpShared and I otherwise");
        return;
      }
      run->parked++;
      run->round++;
      run->stage = 0;
      run->stage_cycle = h.cycle;
      if (run->round == kParkRounds) h.stop_stimulus = true;
      return;
  }
}

TestConfig parked_snoop_protocol(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 60000);
  auto run = std::make_shared<ParkRun>();
  config.setup = [run](Harness& h) {
    for (int round = 0; round < kParkRounds; ++round) {
      uint64_t low = 0x5b000 + static_cast<uint64_t>(round) * 4;
      add_private(h, 0, {low, low + 1});
    }
    use_background(h, 0xe, {});
    h.home.config.min_latency = 1;
    h.home.config.max_latency = 4;
    h.home.config.srsp_ready = 1.0;
    h.home.config.wdat_ready = 1.0;
    h.home.on_request = [run](int core, int, uint64_t line, uint64_t cycle) {
      if (core == 0 && line == run->high && !run->high_request) run->high_request = cycle;
    };
    h.home.on_snoop_response = [run](int core, const SnoopRec& snoop, int opcode, int state, uint64_t cycle) {
      if (core != 0 || snoop.line != run->low || snoop.opcode != run->expect_line_snoop) return;
      run->answered = true;
      run->response = opcode;
      run->state = state;
      run->accept_cycle = snoop.accept_cycle;
      run->answer_cycle = cycle;
    };
  };
  config.every_cycle = [run](Harness& h, uint64_t) { park_step(h, run); };
  config.finish = [run](Harness& h) {
    h.figure = "rounds " + std::to_string(run->round) + ", nacked " + std::to_string(run->nacked) + " (longest " +
               std::to_string(run->longest_nack) + " cycles), parked and answered after the unlock " +
               std::to_string(run->parked) + ", second snoops dropped " + std::to_string(run->dropped_ids.size());
    if (run->round != kParkRounds) h.fail("not every round ran: " + h.figure);
  };
  return config;
}

// three snoops in every four cycles with the outbound channels ready and no data owed

struct RateRun {
  std::vector<uint64_t> lines;
  size_t next = 0;
  std::array<bool, 4> valid{};
  std::array<bool, 4> accepted{};
  uint64_t windows[2] = {0, 0};
  uint64_t short_windows[2] = {0, 0};
  uint64_t first_short[2] = {0, 0};
  uint64_t accepts[2] = {0, 0};
  uint64_t data_answers = 0;
};

using RateRunPtr = std::shared_ptr<RateRun>;

constexpr uint64_t kIdleFrom = 1500;
constexpr uint64_t kIdleUntil = 4500;
constexpr uint64_t kBusyFrom = 6000;
constexpr uint64_t kBusyUntil = 9000;

TestConfig snoop_accept_rate(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 9200);
  config.active_cores = 0x1;
  auto run = std::make_shared<RateRun>();
  config.setup = [run](Harness& h) {
    for (uint64_t i = 0; i < 240; ++i) run->lines.push_back(0x7a000 + i);
    std::vector<uint64_t> own = private_lines(0, 8);
    add_private(h, 0, own);

    // from kIdleUntil on, core 0 stores over its own lines, which it owns after the first pass
    auto count = std::make_shared<uint64_t>(0);
    Harness* harness = &h;
    h.cores[0].generator = [own, count, harness](int, Instr& out) {
      if (harness->cycle < kIdleUntil) return false;
      uint64_t n = (*count)++;
      out = store((own[n % own.size()] << 6) + 8 * ((n / own.size()) % 8), 3, n * 0x9e3779b97f4a7c15ull);
      return true;
    };
    h.home.config.min_latency = 1;
    h.home.config.max_latency = 1;
    h.home.config.valid_gap = 0.0;
    h.home.config.req_ready = 1.0;
    h.home.config.srsp_ready = 1.0;
    h.home.config.wdat_ready = 1.0;
    h.home.on_snoop_response = [run](int core, const SnoopRec& snoop, int opcode, int state, uint64_t) {
      if (core == 0 && snoop.line >= 0x7a000 && snoop.line < 0x7a000 + 240 && (opcode != 0 || state != 0))
        run->data_answers++;
    };
  };
  config.every_cycle = [run](Harness& h, uint64_t cycle) {
    Port& port = h.home.ports[0];
    if (h.in_reset[0] || cycle < 200 || cycle >= kBusyUntil) return;

    // keep snoops to lines that no block holds waiting at the port
    for (size_t tries = 0; port.snp.size() < 6 && tries < run->lines.size(); ++tries) {
      uint64_t line = run->lines[run->next];
      run->next = (run->next + 1) % run->lines.size();
      if (h.home.line_idle(line)) h.home.start_evict(line, static_cast<int>(h.rng.below(3)), 1u, cycle);
    }

    // the m_snp inputs are still those of the cycle just sampled
    for (int i = 3; i > 0; --i) {
      run->valid[static_cast<size_t>(i)] = run->valid[static_cast<size_t>(i - 1)];
      run->accepted[static_cast<size_t>(i)] = run->accepted[static_cast<size_t>(i - 1)];
    }
    run->valid[0] = h.tops[0]->m_snp_valid;
    run->accepted[0] = port.snoop_accepts[0] == cycle;
    int phase = cycle >= kIdleFrom && cycle < kIdleUntil ? 0 : cycle >= kBusyFrom && cycle < kBusyUntil ? 1 : -1;
    if (phase < 0) return;
    run->accepts[phase] += run->accepted[0];
    if (!(run->valid[0] && run->valid[1] && run->valid[2] && run->valid[3])) return;
    int taken = run->accepted[0] + run->accepted[1] + run->accepted[2] + run->accepted[3];
    run->windows[phase]++;
    if (taken != 3) {
      if (!run->short_windows[phase]) run->first_short[phase] = cycle;
      run->short_windows[phase]++;
    }
  };
  config.finish = [run](Harness& h) {
    uint64_t idle_cycles = kIdleUntil - kIdleFrom;
    uint64_t busy_cycles = kBusyUntil - kBusyFrom;
    h.figure = "core idle: " + std::to_string(run->accepts[0]) + " snoops in " + std::to_string(idle_cycles) +
               " cycles, " + std::to_string(run->short_windows[0]) + " of " + std::to_string(run->windows[0]) +
               " full windows without three; core storing to owned lines: " + std::to_string(run->accepts[1]) +
               " in " + std::to_string(busy_cycles) + ", " + std::to_string(run->short_windows[1]) + " of " +
               std::to_string(run->windows[1]) + " without three";
    for (int phase = 0; phase < 2; ++phase) {
      if (run->windows[phase] < 1000) h.fail("too few windows with a snoop offered in every cycle: " + h.figure);
      if (run->short_windows[phase])
        h.fail(std::string("fewer than three snoops accepted in four cycles with a snoop offered in each, ") +
               (phase ? "core storing" : "core idle") + ", first at cycle " + std::to_string(run->first_short[phase]) +
               ": " + h.figure);
    }
    if (run->data_answers)
      h.fail("a snoop to a line that no block holds was answered with data or state S: " + h.figure);
  };
  return config;
}

// m_rsp_ready and m_rdat_ready high outside reset, and m_snp_ready independent of every input

struct ReadyRun {
  uint64_t probes = 0;
  uint64_t snoop_ready_high = 0;
};

// Flips every valid and ready input and the snoop payload with the clock held, and compares the
// outputs. No clock edge is made, so the registers keep their values.
void probe_ready(Harness& h, int core, ReadyRun& run) {
  Vhsb_top* top = h.tops[core];
  struct Inputs {
    uint8_t snp_valid, snp_opcode, snp_id, srsp_ready, wdat_ready, req_ready, rsp_valid, rsp_opcode, rsp_id, rdat_valid,
        rdat_id, rdat_last, rdat_state, alloc_valid, load_valid, commit_valid, flush_valid, sta_valid, std_valid, psel,
        penable, pwrite;
    uint64_t snp_line;
  };
  Inputs saved{top->m_snp_valid,  top->m_snp_opcode,  top->m_snp_id,        top->m_srsp_ready,   top->m_wdat_ready,
               top->m_req_ready,  top->m_rsp_valid,   top->m_rsp_opcode,    top->m_rsp_id,       top->m_rdat_valid,
               top->m_rdat_id,    top->m_rdat_last,   top->m_rdat_state,    top->s_alloc_valid,  top->s_load_valid,
               top->s_commit_valid, top->s_flush_valid, top->s_sta_valid,   top->s_std_valid,    top->s_apb_psel,
               top->s_apb_penable, top->s_apb_pwrite, top->m_snp_line};
  auto apply = [top](const Inputs& in) {
    top->m_snp_valid = in.snp_valid;
    top->m_snp_opcode = in.snp_opcode;
    top->m_snp_id = in.snp_id;
    top->m_srsp_ready = in.srsp_ready;
    top->m_wdat_ready = in.wdat_ready;
    top->m_req_ready = in.req_ready;
    top->m_rsp_valid = in.rsp_valid;
    top->m_rsp_opcode = in.rsp_opcode;
    top->m_rsp_id = in.rsp_id;
    top->m_rdat_valid = in.rdat_valid;
    top->m_rdat_id = in.rdat_id;
    top->m_rdat_last = in.rdat_last;
    top->m_rdat_state = in.rdat_state;
    top->s_alloc_valid = in.alloc_valid;
    top->s_load_valid = in.load_valid;
    top->s_commit_valid = in.commit_valid;
    top->s_flush_valid = in.flush_valid;
    top->s_sta_valid = in.sta_valid;
    top->s_std_valid = in.std_valid;
    top->s_apb_psel = in.psel;
    top->s_apb_penable = in.penable;
    top->s_apb_pwrite = in.pwrite;
    top->m_snp_line = in.snp_line;
  };
  uint8_t lanes = static_cast<uint8_t>((1u << kCommitWidth) - 1);
  uint8_t ports = static_cast<uint8_t>((1u << kLoadPorts) - 1);
  Inputs flipped = saved;
  flipped.snp_valid ^= 1;
  flipped.snp_opcode = static_cast<uint8_t>((saved.snp_opcode + 1) % 3);
  flipped.snp_id ^= 0x5a;
  flipped.srsp_ready ^= 1;
  flipped.wdat_ready ^= 1;
  flipped.req_ready ^= 1;
  flipped.rsp_valid ^= 1;
  flipped.rsp_opcode = static_cast<uint8_t>((saved.rsp_opcode + 1) % 3);
  flipped.rsp_id ^= 0x15;
  flipped.rdat_valid ^= 1;
  flipped.rdat_id ^= 0x2a;
  flipped.rdat_last ^= 1;
  flipped.rdat_state ^= 1;
  flipped.alloc_valid = static_cast<uint8_t>(saved.alloc_valid ^ lanes);
  flipped.load_valid = static_cast<uint8_t>(saved.load_valid ^ ports);
  flipped.commit_valid = static_cast<uint8_t>(saved.commit_valid ^ lanes);
  flipped.flush_valid ^= 1;
  flipped.sta_valid = static_cast<uint8_t>(saved.sta_valid ^ lanes);
  flipped.std_valid = static_cast<uint8_t>(saved.std_valid ^ lanes);
  flipped.psel ^= 1;
  flipped.penable ^= 1;
  flipped.pwrite ^= 1;
  flipped.snp_line = saved.snp_line ^ 0x155555ull;

  top->eval();
  bool snoop_ready = top->m_snp_ready;
  bool rsp_ready = top->m_rsp_ready;
  bool rdat_ready = top->m_rdat_ready;
  apply(flipped);
  top->eval();
  bool snoop_flipped = top->m_snp_ready;
  bool rsp_flipped = top->m_rsp_ready;
  bool rdat_flipped = top->m_rdat_ready;
  apply(saved);
  top->eval();

  run.probes++;
  run.snoop_ready_high += snoop_ready;
  if (snoop_ready != snoop_flipped)
    h.fail(who(core) + "m_snp_ready changed from " + std::to_string(snoop_ready) + " to " +
           std::to_string(snoop_flipped) + " when only the inputs changed");
  if (!rsp_ready || !rdat_ready || !rsp_flipped || !rdat_flipped)
    h.fail(who(core) + "m_rsp_ready or m_rdat_ready low outside reset");
}

TestConfig ready_rules(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 8000);
  auto run = std::make_shared<ReadyRun>();
  config.setup = [](Harness& h) {
    std::vector<uint64_t> shared = {0x5e200, 0x5e201, 0x5e205, 0x5e205 + kL1Sets, 0x5e207};
    use_background(h, 0xf, shared);
    for (int c = 0; c < kCores; ++c) {
      h.cores[c].flush_rate = 0.02;
      h.home.config.storm_lines[static_cast<size_t>(c)] = shared;
      std::vector<uint64_t> own = private_lines(c, 8);
      h.home.config.storm_lines[static_cast<size_t>(c)].insert(h.home.config.storm_lines[static_cast<size_t>(c)].end(),
                                                                own.begin(), own.end());
    }
    h.home.config.snoop_lines = shared;
    h.home.config.snoop_storm = true;
    h.home.config.storm_mask = 0xf;
    h.home.config.storm_depth = 4;
    h.home.config.storm_ready = false;
    h.home.config.srsp_stretch_rate = 0.01;
    h.home.config.wdat_stretch_rate = 0.01;
    h.home.config.stretch_longest = 60;
    h.home.config.req_ready = 0.7;
  };
  config.every_cycle = [run](Harness& h, uint64_t cycle) {
    if (cycle < 8) return;
    for (int c = 0; c < kCores; ++c)
      if (!h.in_reset[c]) probe_ready(h, c, *run);
  };
  config.finish = [run](Harness& h) {
    h.figure =
        "probes " + std::to_string(run->probes) + ", m_snp_ready high in " + std::to_string(run->snoop_ready_high);
    if (run->probes < 20000) h.fail("too few probes: " + h.figure);
    if (run->snoop_ready_high == 0 || run->snoop_ready_high == run->probes)
      h.fail("m_snp_ready never changed, so the probe saw no refusal: " + h.figure);
  };
  return config;
}

// resets of one cycle, at power-on from random state and in mid-traffic, back to back included

struct ResetRun {
  std::array<uint64_t, kCores> released{};
  std::array<uint64_t, kCores> reset_seq{};
  std::array<std::set<uint64_t>, kCores> requested;
  std::array<std::set<uint64_t>, kCores> written;
  std::array<std::set<uint64_t>, kCores> checked;
  std::array<double, kCores> port_rate{};
  std::array<bool, kCores> reading{};
  uint64_t resets = 0;
  uint64_t reads_across_reset = 0;
  uint64_t reads_cut = 0;
  uint64_t reset_values_read = 0;
  uint64_t invalid_checks = 0;
};

using ResetRunPtr = std::shared_ptr<ResetRun>;

constexpr uint64_t kWatchCycles = 3000;

void expect_reset_values(Harness& h, int core, ResetRunPtr run) {
  Firmware& fw = h.firmware[core];
  run->reading[core] = true;
  fw.read(kMode, 2, kAll);
  fw.read(kDrainTimer, 64, kAll);
  fw.read(kWatermark, static_cast<uint32_t>(kSbEntries * 3 / 4), kAll);
  fw.read(kWayEnable, 0xff, kAll);
  fw.read(kRankCap, static_cast<uint32_t>(kMaxRankLog2), kAll);
  fw.read(kEpoch, 0, kAll);
  fw.read(kStatus, (static_cast<uint32_t>(kMaxRankLog2) << 8) | 0x4u, 0xf3fu,
          [run, core](uint32_t, bool) {
            run->reset_values_read++;
            run->reading[core] = false;
          });
}

void check_lines_invalid(Harness& h, ResetRun& run, int core) {
  if (!run.released[core] || h.cycle > run.released[core] + kWatchCycles) return;
  for (const Instr& instr : h.cores[core].rob) {
    if (instr.seq < run.reset_seq[core]) continue;
    uint64_t line = instr.addr >> 6;
    if (instr.kind == Kind::Store || instr.kind == Kind::Amo) {
      run.written[core].insert(line);
      continue;
    }
    if (instr.kind != Kind::Load || !instr.completed || !run.checked[core].insert(instr.seq).second) continue;
    run.invalid_checks++;
    if (run.written[core].count(line) || run.requested[core].count(line)) continue;
    h.fail(who(core) + "load " + hex(instr.addr) + " completed " + std::to_string(h.cycle - run.released[core]) +
           " cycles after a one-cycle reset with no request for its line, so the line was still valid");
  }
}

TestConfig one_cycle_reset(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 11000);
  config.check_apb_in_reset = true;
  config.rank_cap = kMaxRankLog2 - 1;
  // one block twice with one cycle between, two blocks, all blocks, then all blocks and the home node
  const std::vector<std::pair<uint64_t, uint32_t>> schedule = {{3000, 0x2}, {3002, 0x2}, {5000, 0x6}, {7000, 0xf}};
  for (const auto& entry : schedule) {
    ResetEvent event;
    event.cycle = entry.first;
    event.cores = entry.second;
    event.length = 1;
    config.resets.push_back(event);
  }
  ResetEvent whole;
  whole.cycle = 9000;
  whole.cores = 0xf;
  whole.home = true;
  whole.length = 1;
  config.resets.push_back(whole);

  auto run = std::make_shared<ResetRun>();
  const std::vector<uint64_t> shared = {0x5e300, 0x5e302, 0x5e302 + kL1Sets};
  config.setup = [run, shared](Harness& h) {
    use_background(h, 0xf, shared);
    for (int c = 0; c < kCores; ++c) {
      h.reset_left[c] = 1;
      run->port_rate[c] = h.cores[c].load_port_rate;

      // an APB read whose setup phase is the power-on reset cycle completes in the first cycle after it
      ApbOp op;
      op.addr = kMode;
      op.check = true;
      op.expect = 2;
      op.done = [run](uint32_t, bool) { run->reads_across_reset++; };
      Firmware& fw = h.firmware[c];
      fw.ops.push_front(op);
      fw.phase = 1;
      Vhsb_top* top = h.tops[c];
      top->s_apb_psel = 1;
      top->s_apb_penable = 0;
      top->s_apb_pwrite = 0;
      top->s_apb_paddr = static_cast<uint16_t>(kMode);
      top->s_apb_pwdata = 0;
      top->s_apb_pstrb = 0xf;
      top->s_apb_pprot = 0;
    }
    h.home.config.snoop_lines = shared;
    h.home.config.snoop_rate = 0.02;
    h.home.on_request = [run](int core, int, uint64_t line, uint64_t) { run->requested[core].insert(line); };
  };
  config.boot = [run](Harness& h, int core) {
    expect_reset_values(h, core, run);
    h.boot_firmware(core, true);
  };
  config.on_release = [run](Harness& h, int core) {
    // a reset that comes before the reads of the last one have finished cuts them short
    if (run->reading[core]) run->reads_cut++;
    run->resets++;
    run->released[core] = h.cycle;
    run->reset_seq[core] = h.cores[core].next_seq;
    run->requested[core].clear();
    run->written[core].clear();
    run->checked[core].clear();
    expect_reset_values(h, core, run);
    h.boot_firmware(core, true);
  };
  config.every_cycle = [run, shared](Harness& h, uint64_t cycle) {
    // registers away from their reset values before the first reset
    if (cycle == 2000)
      for (int c = 0; c < kCores; ++c) {
        h.firmware[c].write(kMode, 1);
        h.firmware[c].write(kDrainTimer, 100);
        h.firmware[c].write(kWatermark, 5);
      }
    for (int c = 0; c < kCores; ++c) {
      Core& core = h.cores[c];
      if (h.in_reset[c] && cycle > 20) {
        // a store and a load leave in the first cycle after the reset
        core.load_port_rate = 1.0;
        core.inject.clear();
        core.inject.push_back(store((private_lines(c, 1)[0] << 6) + 8, 3, h.rng.next()));
        core.inject.push_back(load(shared[static_cast<size_t>(c) % shared.size()] << 6));
      } else if (run->released[c] && cycle == run->released[c] + 2) {
        core.load_port_rate = run->port_rate[c];
      }
      check_lines_invalid(h, *run, c);
    }
  };
  config.finish = [run](Harness& h) {
    uint64_t stores = h.cover["store allocated in the first cycle after reset"];
    uint64_t loads = h.cover["load issued in the first cycle after reset"];
    uint64_t snoops = h.cover["snoop sent in the first cycle after reset"];
    h.figure = "block resets " + std::to_string(run->resets) + ", APB reads across the power-on reset " +
               std::to_string(run->reads_across_reset) + ", reset values read " +
               std::to_string(run->reset_values_read) + ", first-cycle stores " + std::to_string(stores) + ", loads " +
               std::to_string(loads) + ", snoops " + std::to_string(snoops) + ", loads checked for invalid lines " +
               std::to_string(run->invalid_checks);
    if (run->resets != 12) h.fail("expected 12 block resets in mid-traffic: " + h.figure);
    if (run->reads_cut != 1 || run->reset_values_read != kCores + run->resets - run->reads_cut)
      h.fail("reset values not read after every reset: " + h.figure + ", reads cut short by the next reset " +
             std::to_string(run->reads_cut));
    if (run->reads_across_reset != kCores) h.fail("an APB read started in reset did not complete: " + h.figure);
    if (stores < run->resets || loads < run->resets || snoops < run->resets)
      h.fail("an access missed the first cycle after a reset: " + h.figure);
  };
  return config;
}

// wait of a new snoop at the port after an unlock that releases a full parking buffer, each parked
// snoop owing data, with the outbound channels ready. l2_unlock_wait measures the wait with no
// write-back in flight. The offer tests run the same rounds and time every snoop to an unlocked line
// from its offer to its answer, with a snoop kept at the port in the first rounds and a single snoop
// offered near the unlock in the others, with or without a dirty victim's write-back in flight.

constexpr uint64_t kUnlockWaitLimit = kGroupLines == 16 ? 29 : 15;
constexpr int kUnlockRounds = 8;

// port wait after such an unlock, without and with a write-back in flight, and the answer limit
constexpr uint64_t kOfferWaitLimit = kGroupLines == 16 ? 33 : 17;
constexpr uint64_t kOfferWaitLimitWriteBack = kGroupLines == 16 ? 62 : 30;
constexpr uint64_t kAnswerLimit = 12;
constexpr uint64_t kGoAheadLimit = 40;

// The single-snoop rounds offer their snoop at these offsets from the fence done of the group, as
// the stream rounds timed it from the acceptance of the last line's snoop. The unlock itself is not
// seen at the ports, and the fence completes in or shortly after its cycle.
constexpr int kStreamRounds = 4;
constexpr int kSingleOffsets[] = {-8, -6, -4, -3, -2, -1, 0, 1, 2};
constexpr int kOfferRounds = kStreamRounds + static_cast<int>(sizeof(kSingleOffsets) / sizeof(kSingleOffsets[0]));

// a set of dirty lines of core 0 apart from the group's sets, whose next load evicts one of them
constexpr uint64_t kVictimSet = 40;
constexpr uint64_t kVictimBase = 0x58000 + kVictimSet;
constexpr uint64_t kGoAheadExtra = 36;

enum class UnlockVariant { PortWait, Offer, OfferWriteBack };

struct UnlockRun {
  UnlockVariant variant = UnlockVariant::PortWait;
  int total_rounds = kUnlockRounds;
  int round = 0;
  int stage = 0;
  uint64_t stage_cycle = 0;
  std::vector<uint64_t> group;
  std::vector<uint64_t> idle_lines;
  size_t next_idle = 0;
  uint64_t last_request = 0;
  uint64_t parked_base = 0;
  uint64_t release_cycle = 0;
  bool streaming = false;
  int waiting_id = -1;
  uint64_t wait_run = 0;
  uint64_t round_wait = 0;
  uint64_t first_replay = 0;
  uint64_t last_replay = 0;
  std::vector<std::pair<uint64_t, uint64_t>> new_snoops;
  uint64_t passed_replays = 0;
  uint64_t after_replays = 0;
  int full_rounds = 0;
  uint64_t longest_full = 0;
  uint64_t longest_any = 0;
  std::string rounds;
  std::string first_late;

  // offer tests
  SnoopOffers offers;
  bool prepared = false;
  uint64_t victim = 0;
  uint64_t last_accept = 0;
  uint64_t fence_base = 0;
  uint64_t fence_done = 0;
  uint64_t unlock_delay = UINT64_MAX;
  uint64_t single_at = 0;
  bool single_sent = false;
  uint64_t writeback_request = 0;
  bool writeback_at_unlock = false;
  int writeback_rounds = 0;
  OfferFigures round_figures;
  OfferFigures stream_full;
  OfferFigures single_full;
  OfferFigures every;
  std::string single_offsets;
  std::string slow_acceptance;

  bool offer_test() const { return variant != UnlockVariant::PortWait; }
  bool single_round() const { return offer_test() && round >= kStreamRounds; }
};

using UnlockRunPtr = std::shared_ptr<UnlockRun>;

uint64_t unlock_group_line(int round, int index) {
  return 0x5d000 + static_cast<uint64_t>(round) * 0x40 + static_cast<uint64_t>(index);
}

uint64_t victim_set_line(int round, int index) {
  return kVictimBase + static_cast<uint64_t>(round * 9 + index) * static_cast<uint64_t>(kL1Sets);
}

bool group_answered(Harness& h, const UnlockRun& run) {
  for (auto& entry : h.home.ports[0].snoops)
    if (std::find(run.group.begin(), run.group.end(), entry.second.line) != run.group.end()) return false;
  for (uint64_t line : run.group)
    if (!h.home.line_idle(line)) return false;
  return true;
}

bool writeback_open(const Port& port) {
  for (auto& entry : port.txns)
    if (entry.second.opcode == 4) return true;
  return false;
}

void unlock_step(Harness& h, UnlockRunPtr run) {
  Port& port = h.home.ports[0];
  Core& core = h.cores[0];
  uint64_t cycle = h.cycle;

  // refused cycles of the snoop at the front of the port
  if (port.snp_valid && !port.snp.empty()) {
    if (port.snp.front().id != run->waiting_id) {
      run->waiting_id = port.snp.front().id;
      run->wait_run = 0;
    }
    run->wait_run++;
    if (run->stage >= 4) run->round_wait = std::max(run->round_wait, run->wait_run);
  } else {
    run->waiting_id = -1;
  }

  // from the unlock on, a snoop to a line that no block holds is kept at the port
  if (run->streaming && port.snp.size() < 2) snoop_idle_line(h, run->idle_lines, run->next_idle, cycle);

  // the group's fence done, and the single snoop, which the home offers in the cycle after it is sent
  if (run->offer_test() && run->stage >= 3 && run->stage <= 4 && !run->fence_done && core.fences_done() > run->fence_base) {
    run->fence_done = cycle;
    run->writeback_at_unlock = writeback_open(port);
  }
  if (run->single_at && !run->single_sent && cycle + 1 >= run->single_at) {
    run->single_sent = true;
    snoop_idle_line(h, run->idle_lines, run->next_idle, cycle);
  }

  if (run->round >= run->total_rounds) return;
  std::string text = "round " + std::to_string(run->round) + ": ";
  if (cycle - run->stage_cycle > kStageTimeout) {
    h.fail(text + "stage " + std::to_string(run->stage) + " did not finish");
    return;
  }
  switch (run->stage) {
    case 0:
      // the dirty set of the victim first, written and with no write-back left
      if (run->variant == UnlockVariant::OfferWriteBack && !run->prepared) {
        for (int k = 0; k < kL1Ways; ++k) core.inject.push_back(store(victim_set_line(run->round, k) << 6, 3, h.rng.next()));
        core.inject.push_back(fence());
        run->stage = 6;
        run->stage_cycle = cycle;
        return;
      }
      run->prepared = false;

      // one group of every line, in rank order, whose last lock waits for a held grant
      run->group.clear();
      for (int k = 0; k < kGroupLines; ++k) run->group.push_back(unlock_group_line(run->round, k));
      h.home.config.held_grant_lines.insert(run->group.back());
      run->last_request = 0;
      for (uint64_t line : run->group) core.inject.push_back(store(line << 6, 3, h.rng.next()));
      core.inject.push_back(store((run->group.front() << 6) + 8, 3, h.rng.next()));
      if (run->variant == UnlockVariant::OfferWriteBack) {
        run->victim = victim_set_line(run->round, kL1Ways);
        h.home.config.held_grant_lines.insert(run->victim);
        core.inject.push_back(load(run->victim << 6));
      }
      core.inject.push_back(fence());
      run->fence_base = core.fences_done();
      run->fence_done = 0;
      run->last_accept = 0;
      run->single_at = 0;
      run->single_sent = false;
      run->writeback_request = 0;
      run->writeback_at_unlock = false;
      run->round_figures = OfferFigures();
      run->stage = 1;
      run->stage_cycle = cycle;
      return;

    case 6:
      if (!h.cores[0].quiet() || !port.txns.empty()) return;
      run->prepared = true;
      run->stage = 0;
      run->stage_cycle = cycle;
      return;

    case 1: {
      if (!run->last_request) return;
      for (size_t k = 0; k + 1 < run->group.size(); ++k)
        if (!port.installed.count(run->group[k])) return;
      if (cycle < run->last_request + 60) return;
      run->parked_base = snoop_answer_figure.parked;
      for (uint64_t line : run->group) h.home.start_evict(line, kSnpShared, 1u, cycle);
      run->stage = 2;
      run->stage_cycle = cycle;
      return;
    }

    case 2: {
      // every line but the last is parked before the grant goes out
      uint64_t parked = snoop_answer_figure.parked - run->parked_base;
      if (parked + 1 < run->group.size() || cycle < run->stage_cycle + 10) return;
      h.home.config.held_grant_lines.erase(run->group.back());
      if (run->victim) h.home.config.held_grant_lines.erase(run->victim);
      run->release_cycle = cycle;
      run->round_wait = 0;
      run->first_replay = 0;
      run->last_replay = 0;
      run->new_snoops.clear();
      run->stage = 3;
      run->stage_cycle = cycle;
      return;
    }

    case 3: {
      // the snoop of the last line follows its CompAck, then new snoops start
      bool last_accepted = false;
      for (auto& entry : port.snoops)
        if (entry.second.line == run->group.back() && entry.second.accepted) last_accepted = true;
      if (!last_accepted && h.home.line_idle(run->group.back())) last_accepted = true;
      if (!last_accepted) return;
      run->last_accept = cycle;
      if (run->single_round()) {
        int index = run->round - kStreamRounds;
        run->single_at = static_cast<uint64_t>(static_cast<int64_t>(cycle + run->unlock_delay) + kSingleOffsets[index]);
      } else {
        run->streaming = true;
      }
      run->stage = 4;
      return;
    }

    case 4:
      if (!group_answered(h, *run) || !h.cores[0].quiet()) return;
      if (run->offer_test() && (!run->fence_done || (run->single_at && !run->single_sent))) return;
      run->streaming = false;
      run->stage = 5;
      run->stage_cycle = cycle;
      return;

    default: {
      if (!port.snp.empty() || !port.snoops.empty() || cycle < run->stage_cycle + 20) return;
      uint64_t parked = snoop_answer_figure.parked - run->parked_base;
      bool full = parked >= static_cast<uint64_t>(kGroupLines);
      run->longest_any = std::max(run->longest_any, run->round_wait);
      if (full) {
        run->full_rounds++;
        run->longest_full = std::max(run->longest_full, run->round_wait);
      }
      run->rounds += (run->rounds.empty() ? "" : ", ") + std::to_string(parked) + " parked " +
                     std::to_string(run->round_wait) + " cycles";
      // replays go ahead of new snoops, so a snoop accepted once replays are answered is answered after all of them
      if (full)
        for (auto& accepted_answered : run->new_snoops) {
          if (accepted_answered.first <= run->first_replay) continue;
          run->after_replays++;
          if (accepted_answered.second < run->last_replay) run->passed_replays++;
        }
      if (full && run->round_wait > kUnlockWaitLimit && run->first_late.empty())
        run->first_late = text + "a snoop waited " + std::to_string(run->round_wait) +
                          " cycles at the port after an unlock of " + std::to_string(parked) + " parked snoops";
      if (run->offer_test()) {
        const OfferFigures& figures = run->round_figures;
        if (!run->single_round()) run->unlock_delay = std::min(run->unlock_delay, run->fence_done - run->last_accept);
        if (full) (run->single_round() ? run->single_full : run->stream_full).merge(figures);
        if (run->writeback_at_unlock) run->writeback_rounds++;
        std::string offset;
        if (run->single_round() && figures.count) {
          int64_t at = static_cast<int64_t>(figures.slowest.offer) - static_cast<int64_t>(run->fence_done);
          offset = ", offered " + std::to_string(at) + " from the fence done";
          run->single_offsets += (run->single_offsets.empty() ? "" : " ") + std::to_string(at);
        }
        h.note(text + std::to_string(parked) + " parked, " + (run->single_round() ? "one snoop" : "snoops kept at the port") +
               offset + ", fence done " + std::to_string(run->fence_done - run->last_accept) +
               " cycles after the last line's snoop was accepted, write-back in flight at the fence done " +
               (run->writeback_at_unlock ? "yes" : "no") +
               (run->writeback_request ? " (WriteBack accepted " +
                                             std::to_string(static_cast<int64_t>(run->writeback_request) -
                                                            static_cast<int64_t>(run->fence_done)) +
                                             " from it)"
                                       : "") +
               "; " + figures.text());
      }
      run->round++;
      run->stage = 0;
      run->stage_cycle = cycle;
      if (run->round == run->total_rounds) h.stop_stimulus = true;
      return;
    }
  }
}

TestConfig unlock_rounds(const std::string& name, uint64_t seed, UnlockVariant variant) {
  TestConfig config = base(name, seed, 60000);
  config.active_cores = 0x1;
  auto run = std::make_shared<UnlockRun>();
  run->variant = variant;
  if (run->offer_test()) {
    run->total_rounds = kOfferRounds;
    config.stimulus_cycles = 120000;
    config.max_cycles = config.stimulus_cycles * 6 + 60000;
  }
  config.setup = [run](Harness& h) {
    std::vector<uint64_t> lines;
    for (int round = 0; round < run->total_rounds; ++round)
      for (int k = 0; k < kGroupLines; ++k) lines.push_back(unlock_group_line(round, k));
    if (run->variant == UnlockVariant::OfferWriteBack)
      for (int round = 0; round < run->total_rounds; ++round)
        for (int k = 0; k <= kL1Ways; ++k) lines.push_back(victim_set_line(round, k));
    add_private(h, 0, lines);
    for (uint64_t i = 0; i < 64; ++i) run->idle_lines.push_back(0x7c000 + i);
    h.home.config.min_latency = 1;
    h.home.config.max_latency = 1;
    h.home.config.valid_gap = 0.0;
    h.home.config.req_ready = 1.0;
    h.home.config.srsp_ready = 1.0;
    h.home.config.wdat_ready = 1.0;
    if (run->variant == UnlockVariant::OfferWriteBack) h.home.config.goahead_extra = kGoAheadExtra;
    h.home.on_request = [run](int core, int opcode, uint64_t line, uint64_t cycle) {
      if (core == 0 && !run->group.empty() && line == run->group.back() && !run->last_request)
        run->last_request = cycle;
      if (core == 0 && opcode == 4 && run->stage >= 3 && run->stage <= 4 && !run->writeback_request)
        run->writeback_request = cycle;
    };
    h.home.on_snoop_response = [run](int core, const SnoopRec& snoop, int, int, uint64_t cycle) {
      if (core != 0 || run->stage < 3) return;
      if (std::find(run->group.begin(), run->group.end(), snoop.line) != run->group.end()) {
        if (!run->first_replay) run->first_replay = cycle;
        run->last_replay = cycle;
      } else {
        run->new_snoops.push_back({snoop.accept_cycle, cycle});
      }
    };

    // every snoop to a line that no block holds is measured
    run->offers.on_answer = [run](const OfferedSnoop& snoop) {
      if (std::find(run->idle_lines.begin(), run->idle_lines.end(), snoop.line) == run->idle_lines.end()) return;
      run->every.add(snoop);
      run->round_figures.add(snoop);
      if (snoop.accept_time() > kAnswerLimit && run->slow_acceptance.empty())
        run->slow_acceptance = "snoop to line " + hex(snoop.line) + " accepted at cycle " + std::to_string(snoop.accept) +
                               " was answered " + std::to_string(snoop.accept_time()) + " cycles later";
    };
  };
  if (run->offer_test())
    config.port_sample = [run](Harness& h, int block) {
      if (block == 0) run->offers.sample(h.tops[0], h.cycle);
    };
  config.every_cycle = [run](Harness& h, uint64_t) { unlock_step(h, run); };
  if (!run->offer_test()) {
    config.finish = [run](Harness& h) {
      h.figure = "rounds with every slot parked " + std::to_string(run->full_rounds) + " of " +
                 std::to_string(kUnlockRounds) + ", longest wait at the port after such an unlock " +
                 std::to_string(run->longest_full) + " cycles (limit " + std::to_string(kUnlockWaitLimit) +
                 "), over every round " + std::to_string(run->longest_any) + ", new snoops accepted after the first " +
                 "replayed answer " + std::to_string(run->after_replays) + "; rounds: " + run->rounds;
      if (run->round != kUnlockRounds) h.fail("not every round ran: " + h.figure);
      if (h.home.cancelled_writebacks || h.cover["request opcode 4"])
        h.fail("a write-back was in flight, so the limit does not apply: " + h.figure);
      if (run->full_rounds == 0) h.fail("no unlock released a full parking buffer: " + h.figure);
      if (run->after_replays == 0) h.fail("no snoop was accepted while replays were answered: " + h.figure);
      if (run->passed_replays)
        h.fail(std::to_string(run->passed_replays) +
               " snoops accepted after the first replayed answer were answered before the last one: " + h.figure);
      if (!run->first_late.empty()) h.fail(run->first_late + ", past the limit: " + h.figure);
    };
    return config;
  }

  config.finish = [run](Harness& h) {
    bool writeback = run->variant == UnlockVariant::OfferWriteBack;
    uint64_t limit = writeback ? kOfferWaitLimitWriteBack : kOfferWaitLimit;
    uint64_t go_ahead = h.home.ports[0].max_go_ahead;
    h.figure = "rounds " + std::to_string(run->round) + ", with every slot parked " + std::to_string(run->full_rounds) +
               ", with a write-back in flight at the fence done " + std::to_string(run->writeback_rounds) +
               "; snoops kept at the port after a full unlock: " + run->stream_full.text() +
               "; one snoop near a full unlock (offsets from the fence done " + run->single_offsets +
               "): " + run->single_full.text() + "; every snoop to an unlocked line: " + run->every.text() +
               "; port wait limit " + std::to_string(limit) + ", largest go-ahead " + std::to_string(go_ahead) + " cycles";
    if (run->round != run->total_rounds) h.fail("not every round ran: " + h.figure);
    if (!writeback && (h.home.cancelled_writebacks || h.cover["request opcode 4"]))
      h.fail("a write-back was in flight, so the limit does not apply: " + h.figure);
    if (writeback && run->writeback_rounds == 0) h.fail("no write-back was in flight at an unlock: " + h.figure);
    if (writeback && go_ahead > kGoAheadLimit) h.fail("the home node held a go-ahead past its bound: " + h.figure);
    if (run->full_rounds == 0) h.fail("no unlock released a full parking buffer: " + h.figure);
    if (!run->stream_full.count || !run->single_full.count) h.fail("a kind of round measured no snoop: " + h.figure);
    const SnoopAnswerFigure& answers = snoop_answer_figure;
    if (answers.late || answers.largest > kAnswerLimit)
      h.fail("the answer checker saw a snoop answered " + std::to_string(answers.largest) +
             " cycles after its acceptance: " + h.figure);
    if (!run->slow_acceptance.empty()) h.fail(run->slow_acceptance + ": " + h.figure);
    uint64_t wait = std::max(run->stream_full.port_wait, run->single_full.port_wait);
    if (wait > limit)
      h.fail("a snoop waited " + std::to_string(wait) + " cycles at the port after an unlock of a full parking " +
             "buffer, limit " + std::to_string(limit) + ": " + h.figure);

    // the requirement, last
    if (run->every.offer_time > kAnswerLimit)
      h.fail_last("answered " + std::to_string(run->every.offer_time) + " cycles after its offer, a snoop to line " +
                  hex(run->every.slowest.line) + " offered at cycle " + std::to_string(run->every.slowest.offer) +
                  " (limit " + std::to_string(kAnswerLimit) + ")");
  };
  return config;
}

// a waiting CompAck passes queued snoop responses at most once in 16 counted cycles

constexpr uint64_t kPassSpacing = 16;
// A snoop accepted this long ago has its response queued: the answer limit of 12 cycles leaves no time
// to decide it later.
constexpr uint64_t kQueuedAfter = 12;

struct PassRun {
  std::vector<uint64_t> idle_lines;
  size_t next_idle = 0;
  std::map<int, bool> granted;
  std::set<int> refused;
  uint64_t counted = 0;
  uint64_t last_pass = 0;
  bool queued_before = false;
  bool passed_before = false;
  uint64_t passes = 0;
  uint64_t ahead = 0;
  uint64_t compacks = 0;
  uint64_t closest = UINT64_MAX;
  uint64_t stalls = 0;
};

using PassRunPtr = std::shared_ptr<PassRun>;

void pass_step(Harness& h, PassRun& run, uint64_t cycle) {
  Port& port = h.home.ports[0];
  if (h.in_reset[0]) return;

  if (!h.stop_stimulus && cycle < h.config.stimulus_cycles && port.snp.size() < 3)
    for (size_t tries = 0; tries < run.idle_lines.size(); ++tries) {
      uint64_t line = run.idle_lines[run.next_idle];
      run.next_idle = (run.next_idle + 1) % run.idle_lines.size();
      if (!h.home.line_idle(line)) continue;
      h.home.start_evict(line, static_cast<int>(h.rng.below(3)), 1u, cycle);
      break;
    }

  // the transfers of this cycle: a granted transaction that is gone sent its CompAck
  bool response_queued = false;
  for (auto& entry : port.snoops) {
    const SnoopRec& snoop = entry.second;
    if (snoop.accepted && !snoop.responded && snoop.accept_cycle + kQueuedAfter <= cycle) response_queued = true;
  }
  for (auto it = run.granted.begin(); it != run.granted.end();) {
    auto txn = port.txns.find(it->first);
    if (txn != port.txns.end() && txn->second.granted) {
      ++it;
      continue;
    }
    if (txn == port.txns.end()) {
      run.compacks++;
      bool stays_ahead = run.refused.erase(it->first) != 0;
      if (stays_ahead) {
        run.ahead++;
      } else if (run.queued_before) {
        if (run.passed_before) {
          uint64_t spacing = run.counted - run.last_pass;
          run.closest = std::min(run.closest, spacing);
          if (spacing < kPassSpacing)
            h.fail("CompAck for id " + std::to_string(it->first) + " passed a queued snoop response " +
                   std::to_string(spacing) + " counted cycles after the last one that did");
        }
        run.passed_before = true;
        run.last_pass = run.counted;
        run.passes++;
      }
    }
    it = run.granted.erase(it);
  }
  run.queued_before = response_queued;
  for (auto& entry : port.txns)
    if (entry.second.granted && entry.second.opcode != 4) run.granted[entry.first] = true;
  if (port.srsp_hold) {
    run.stalls++;
    if (port.srsp_hold_payload[0] == 3) run.refused.insert(static_cast<int>(port.srsp_hold_payload[1]));
  } else {
    run.counted++;
  }
}

TestConfig compack_pass(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 12000);
  config.active_cores = 0x1;
  auto run = std::make_shared<PassRun>();
  config.setup = [run](Harness& h) {
    // twelve lines in each of four sets keep fills and CompAcks coming
    std::vector<uint64_t> lines;
    for (uint64_t set = 0; set < 4; ++set)
      for (uint64_t k = 0; k < 12; ++k) lines.push_back(0x66000 + set + k * static_cast<uint64_t>(kL1Sets));
    add_private(h, 0, lines);
    auto count = std::make_shared<uint64_t>(0);
    h.cores[0].generator = [lines, count](int, Instr& out) {
      uint64_t n = (*count)++;
      if (n % 5 == 4) {
        out = store((lines[(n * 7) % lines.size()] << 6) + 8 * (n % 8), 3, n);
        return true;
      }
      out = load((lines[(n * 13) % lines.size()] << 6) + 8 * (n % 8));
      return true;
    };
    h.cores[0].load_port_rate = 1.0;
    for (uint64_t i = 0; i < 64; ++i) run->idle_lines.push_back(0x7d000 + i);
    h.home.config.min_latency = 2;
    h.home.config.max_latency = 6;
    h.home.config.valid_gap = 0.0;
    h.home.config.srsp_ready = 1.0;
    h.home.config.wdat_ready = 1.0;
    h.home.config.srsp_stretch_rate = 0.02;
    h.home.config.stretch_longest = 40;
  };
  config.every_cycle = [run](Harness& h, uint64_t cycle) { pass_step(h, *run, cycle); };
  config.finish = [run](Harness& h) {
    h.figure = "CompAcks " + std::to_string(run->compacks) + ", that passed a queued snoop response " +
               std::to_string(run->passes) + " (closest " +
               (run->closest == UINT64_MAX ? std::string("none") : std::to_string(run->closest)) +
               " counted cycles apart), offered first and refused " + std::to_string(run->ahead) +
               ", refused m_srsp cycles " + std::to_string(run->stalls);
    if (run->passes < 2) h.fail("too few CompAcks passed a queued response to check their spacing: " + h.figure);
  };
  return config;
}

// every line that leaves the L1 is reported by a notice before the block installs it again

struct NoticeRun {
  std::array<std::set<uint64_t>, kCores> loaded;
  std::array<std::set<uint64_t>, kCores> noticed;
  uint64_t refetched_after_notice = 0;
  std::array<std::set<uint64_t>, kCores> unreported;
  uint64_t refetches = 0;
  uint64_t reported = 0;
};

using NoticeRunPtr = std::shared_ptr<NoticeRun>;

TestConfig eviction_notices(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 12000);
  auto run = std::make_shared<NoticeRun>();
  config.setup = [run](Harness& h) {
    // twelve lines in each of four sets on every core, and shared lines in the same sets
    std::vector<uint64_t> shared;
    for (uint64_t k = 0; k < 4; ++k) shared.push_back(0x68000 + 2 + k * static_cast<uint64_t>(kL1Sets));
    h.checker.add_lines(Pool::Shared, shared);
    for (int c = 0; c < kCores; ++c) {
      std::vector<uint64_t> own;
      for (uint64_t set = 0; set < 4; ++set)
        for (uint64_t k = 0; k < 12; ++k)
          own.push_back(0x6a000 + static_cast<uint64_t>(c) * 0x2000 + set + k * static_cast<uint64_t>(kL1Sets));
      add_private(h, c, own);
      h.cores[c].generator = background(&h, own, shared);
    }
    h.home.config.snoop_lines = shared;
    h.home.config.snoop_rate = 0.02;
    h.home.config.grant_shared_rate = 0.3;
    // Only lines that a ReadShared installed are followed. A prefetch fill that completes without
    // allocating returns no load data and so owes no notice, yet the home model counts it as installed.
    h.home.on_request = [&h, run](int core, int opcode, uint64_t line, uint64_t) {
      bool held = h.home.ports[core].installed.count(line) && run->loaded[core].count(line);
      run->loaded[core].erase(line);
      if (run->noticed[core].erase(line) && opcode == 0) run->refetched_after_notice++;
      if (opcode != 0 || !held) return;
      // a ReadShared is a miss, so a line installed since its last notice has left silently
      run->unreported[core].insert(line);
      run->refetches++;
    };
    h.home.on_install = [&h, run](int core, uint64_t line, int opcode, int) {
      if (run->unreported[core].count(line))
        h.fail(who(core) + "line " + hex(line) + " left the L1 without a notice and was installed again");
      if (opcode == 0) run->loaded[core].insert(line);
    };
  };
  config.on_notice = [run](Harness&, int core, uint64_t line) {
    if (run->loaded[core].erase(line)) run->noticed[core].insert(line);
    if (run->unreported[core].erase(line)) run->reported++;
  };
  config.finish = [run](Harness& h) {
    uint64_t notices = 0;
    for (const Core& core : h.cores) notices += core.counters.notices;
    h.figure = "notices " + std::to_string(notices) + ", ReadShared for a loaded line after its notice " +
               std::to_string(run->refetched_after_notice) + ", before any notice " + std::to_string(run->refetches) +
               " (reported later " + std::to_string(run->reported) + ")";
    for (int c = 0; c < kCores; ++c)
      if (!run->unreported[c].empty())
        h.fail(who(c) + std::to_string(run->unreported[c].size()) + " lines left the L1 without a notice: " + h.figure);
    if (run->refetched_after_notice < 100) h.fail("too few lines loaded again after leaving the L1: " + h.figure);
  };
  return config;
}

// a snoop to a line that waits in a write-back buffer, before the WriteBack leaves or after it left
// and before its go-ahead, is answered SnpRespData I and the write-back data is cancelled

struct BufferRun {
  int round = 0;
  int stage = 0;
  uint64_t stage_cycle = 0;
  std::vector<uint64_t> lines;
  uint64_t victim = 0;
  bool answered = false;
  int response = -1;
  int state = -1;
  uint64_t cancelled_before = 0;
  int held = 0;
  int left = 0;
};

using BufferRunPtr = std::shared_ptr<BufferRun>;

constexpr int kBufferRounds = 12;

int buffer_opcode(int round) { return round % 3; }

// rounds 3 to 5 and 9 to 11 hold the WriteBack at the port while the snoop is answered
bool buffer_held(int round) { return (round / 3) % 2 == 1; }

std::vector<uint64_t> buffer_lines(int round) {
  std::vector<uint64_t> lines;
  for (uint64_t way = 0; way <= static_cast<uint64_t>(kL1Ways); ++way)
    lines.push_back(0x4c000 + 5 + static_cast<uint64_t>(round) * 3 + way * static_cast<uint64_t>(kL1Sets));
  return lines;
}

void buffer_step(Harness& h, BufferRunPtr run) {
  if (run->round >= kBufferRounds) return;
  int opcode = buffer_opcode(run->round);
  std::string text = "round " + std::to_string(run->round) + " (" + snoop_name(opcode) +
                     (buffer_held(run->round) ? ", WriteBack held at the port" : ", WriteBack sent") + "): ";
  if (h.cycle - run->stage_cycle > kStageTimeout) {
    h.fail(text + "stage " + std::to_string(run->stage) + " did not finish");
    return;
  }
  Port& port = h.home.ports[0];
  Core& core = h.cores[0];
  switch (run->stage) {
    case 0:
      run->lines = buffer_lines(run->round);
      run->victim = 0;
      run->answered = false;
      run->cancelled_before = h.home.cancelled_writebacks;
      for (int way = 0; way < kL1Ways; ++way)
        core.inject.push_back(store((run->lines[static_cast<size_t>(way)] << 6) + 24, 3, h.rng.next()));
      core.inject.push_back(fence());
      run->stage = 1;
      run->stage_cycle = h.cycle;
      return;

    case 1:
      if (!h.cores[0].quiet()) return;
      core.inject.push_back(load(run->lines.back() << 6));
      run->stage = 2;
      run->stage_cycle = h.cycle;
      return;

    case 2:
      // the WriteBack held at the port names its victim before it leaves
      if (buffer_held(run->round) && !run->victim && port.req_hold && port.req_hold_payload[0] == 4) {
        run->victim = port.req_hold_payload[2];
        h.home.start_evict(run->victim, opcode, 1u, h.cycle);
      }
      if (!run->answered) return;
      h.home.config.req_ready = 1.0;
      if (run->response != 1 || run->state != 0) {
        h.fail(text + "snoop to line " + hex(run->victim) + " answered with opcode " + std::to_string(run->response) +
               " state " + std::to_string(run->state) + ", expected SnpRespData I");
        return;
      }
      run->stage = 3;
      run->stage_cycle = h.cycle;
      return;

    default:
      if (!h.cores[0].quiet() || block_txn_on(h, 0, run->victim) || !h.home.line_idle(run->victim)) return;
      if (h.home.cancelled_writebacks != run->cancelled_before + 1) {
        h.fail(text + "the write-back of line " + hex(run->victim) + " was not cancelled");
        return;
      }
      (buffer_held(run->round) ? run->held : run->left)++;
      run->round++;
      run->stage = 0;
      run->stage_cycle = h.cycle;
      if (run->round == kBufferRounds) h.stop_stimulus = true;
      return;
  }
}

TestConfig snoop_writeback_buffer(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 60000);
  config.active_cores = 0x1;
  auto run = std::make_shared<BufferRun>();
  config.setup = [run](Harness& h) {
    for (int round = 0; round < kBufferRounds; ++round) add_private(h, 0, buffer_lines(round));
    h.home.config.req_ready = 1.0;
    h.home.on_request = [&h, run](int core, int opcode, uint64_t line, uint64_t cycle) {
      if (core != 0 || run->round >= kBufferRounds || run->stage != 2) return;
      // once the last line's ReadShared is out, the WriteBack of its victim is refused until the snoop is answered
      if (opcode == 0 && line == run->lines.back() && buffer_held(run->round)) h.home.config.req_ready = 0.0;
      // the WriteBack has not reached the home node, so the snoop goes ahead of it on the line
      if (opcode == 4 && !buffer_held(run->round) && !run->victim) {
        run->victim = line;
        h.home.start_evict(line, buffer_opcode(run->round), 1u, cycle);
      }
    };
    h.home.on_snoop_response = [run](int core, const SnoopRec& snoop, int opcode, int state, uint64_t) {
      if (core != 0 || !run->victim || snoop.line != run->victim) return;
      run->answered = true;
      run->response = opcode;
      run->state = state;
    };
  };
  config.every_cycle = [run](Harness& h, uint64_t) { buffer_step(h, run); };
  config.finish = [run](Harness& h) {
    h.figure = "snoops answered from a write-back buffer with the WriteBack held at the port " +
               std::to_string(run->held) + ", after it left " + std::to_string(run->left) +
               ", write-backs cancelled " + std::to_string(h.home.cancelled_writebacks);
    if (run->round != kBufferRounds) h.fail("not every round ran: " + h.figure);
  };
  return config;
}

// a block reset in the cycle after a transfer that leaves a duty open on the L2 channels

enum class Duty { HalfGrant, CompAckOwed, CompAckRefused, WriteBackData };

const char* duty_name(Duty duty) {
  switch (duty) {
    case Duty::HalfGrant: return "first beat of a data grant taken";
    case Duty::CompAckOwed: return "grant taken, CompAck not sent";
    case Duty::CompAckRefused: return "CompAck offered and refused";
    default: return "go-ahead taken, write-back data not sent";
  }
}

constexpr int kDuties = 4;
constexpr int kDutyRounds = 3;
constexpr uint64_t kDutySpacing = 800;
constexpr int kDutyCore = 1;

struct DutyRun {
  int next = 0;
  uint64_t armed_from = 1500;
  std::set<int> granted;
  std::set<int> go_ahead;
  std::array<int, kDuties> reached{};
  int resets = 0;
  std::vector<uint64_t> lines;
};

using DutyRunPtr = std::shared_ptr<DutyRun>;

bool duty_open(Harness& h, DutyRun& run, Duty duty) {
  Port& port = h.home.ports[kDutyCore];
  switch (duty) {
    case Duty::HalfGrant: return !port.rdat.empty() && port.rdat.front().beat == 1;
    case Duty::CompAckOwed:
      for (auto& entry : port.txns)
        if (entry.second.granted && !run.granted.count(entry.first)) return true;
      return false;
    case Duty::CompAckRefused: return port.srsp_hold && port.srsp_hold_payload[0] == 3;
    default:
      for (auto& entry : port.txns)
        if (entry.second.go_ahead && !run.go_ahead.count(entry.first)) return true;
      return false;
  }
}

void duty_step(Harness& h, DutyRun& run, uint64_t cycle) {
  Port& port = h.home.ports[kDutyCore];
  Core& core = h.cores[kDutyCore];
  if (h.in_reset[kDutyCore]) {
    core.inject.clear();
    core.inject.push_back(store((run.lines[cycle % run.lines.size()] << 6) + 8, 3, h.rng.next()));
    core.inject.push_back(load(run.lines[(cycle + 1) % run.lines.size()] << 6));
    return;
  }
  bool armed = cycle >= run.armed_from && run.resets < kDuties * kDutyRounds && !core.draining;
  Duty duty = static_cast<Duty>(run.next);
  if (armed && duty_open(h, run, duty)) {
    ResetEvent event;
    event.cycle = cycle + 1;
    event.cores = 1u << kDutyCore;
    event.length = 2;
    h.config.resets.push_back(event);
    run.reached[static_cast<size_t>(run.next)]++;
    h.cover[std::string("reset with ") + duty_name(duty)]++;
    run.resets++;
    run.next = (run.next + 1) % kDuties;
    run.armed_from = cycle + kDutySpacing;
  }
  run.granted.clear();
  run.go_ahead.clear();
  for (auto& entry : port.txns) {
    if (entry.second.granted) run.granted.insert(entry.first);
    if (entry.second.go_ahead) run.go_ahead.insert(entry.first);
  }
}

TestConfig reset_open_duty(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 20000);
  auto run = std::make_shared<DutyRun>();
  config.setup = [run](Harness& h) {
    std::vector<uint64_t> shared = {0x5e400, 0x5e401, 0x5e404};
    use_background(h, 0xd, shared);

    // twelve lines in each of four sets keep misses, fills and write-backs going
    for (uint64_t set = 0; set < 4; ++set)
      for (uint64_t k = 0; k < 12; ++k) run->lines.push_back(0x6e000 + set + k * static_cast<uint64_t>(kL1Sets));
    add_private(h, kDutyCore, run->lines);
    h.checker.add_lines(Pool::Shared, shared);
    h.cores[kDutyCore].generator = background(&h, run->lines, shared);
    h.cores[kDutyCore].load_port_rate = 1.0;
    h.home.config.srsp_ready = 0.6;
    h.home.config.valid_gap = 0.3;
    h.home.config.snoop_lines = shared;
    h.home.config.snoop_rate = 0.02;
  };
  config.every_cycle = [run](Harness& h, uint64_t cycle) { duty_step(h, *run, cycle); };
  config.finish = [run](Harness& h) {
    h.figure = "resets " + std::to_string(run->resets);
    for (int d = 0; d < kDuties; ++d)
      h.figure += ", " + std::string(duty_name(static_cast<Duty>(d))) + " " +
                  std::to_string(run->reached[static_cast<size_t>(d)]);
    h.figure += ", snoops with data owed closed " + std::to_string(h.home.reset_snoops_without_data) +
                ", write-backs cancelled at a reset " + std::to_string(h.home.reset_writebacks_cancelled);
    if (run->resets != kDuties * kDutyRounds) h.fail("not every reset was made: " + h.figure);
    uint64_t stores = h.cover["store allocated in the first cycle after reset"];
    uint64_t loads = h.cover["load issued in the first cycle after reset"];
    if (stores < static_cast<uint64_t>(run->resets) || loads < static_cast<uint64_t>(run->resets))
      h.fail("a store or load missed the first cycle after a reset: " + h.figure);
  };
  return config;
}

}  // namespace

std::vector<TestCase> spec_l2_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"l2_snoop_outcomes", 301, [] { return snoop_outcome_table("l2_snoop_outcomes", 301); }});
  tests.push_back({"l2_unexpected_response", 302, [] { return unexpected_response("l2_unexpected_response", 302); }});
  tests.push_back({"l2_parked_second_snoop", 303, [] { return parked_snoop_protocol("l2_parked_second_snoop", 303); }});
  tests.push_back({"l2_snoop_accept_rate", 304, [] { return snoop_accept_rate("l2_snoop_accept_rate", 304); }});
  tests.push_back({"l2_ready_inputs", 305, [] { return ready_rules("l2_ready_inputs", 305); }});
  tests.push_back({"reset_one_cycle", 306, [] { return one_cycle_reset("reset_one_cycle", 306); }});
  tests.push_back({"l2_unlock_wait", 307, [] { return unlock_rounds("l2_unlock_wait", 307, UnlockVariant::PortWait); }});
  tests.push_back({"l2_compack_pass", 308, [] { return compack_pass("l2_compack_pass", 308); }});
  tests.push_back({"l2_eviction_notices", 309, [] { return eviction_notices("l2_eviction_notices", 309); }});
  tests.push_back(
      {"l2_snoop_writeback_buffer", 310, [] { return snoop_writeback_buffer("l2_snoop_writeback_buffer", 310); }});
  tests.push_back({"reset_open_duty", 311, [] { return reset_open_duty("reset_open_duty", 311); }});
  tests.push_back(
      {"snoop_offer_unlock", 312, [] { return unlock_rounds("snoop_offer_unlock", 312, UnlockVariant::Offer); }});
  tests.push_back({"snoop_offer_unlock_wb", 313,
                   [] { return unlock_rounds("snoop_offer_unlock_wb", 313, UnlockVariant::OfferWriteBack); }});
  return tests;
}
