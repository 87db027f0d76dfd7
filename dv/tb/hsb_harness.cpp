#include <algorithm>
#include <cstdlib>
#include <sstream>

// the netlist build binds no checker with a DPI call, so it has no DPI header
#if __has_include("Vhsb_top__Dpi.h")
#include "Vhsb_top__Dpi.h"
#endif
#include "hsb_bits.h"
#include "hsb_tb.h"

SnoopAnswerFigure snoop_answer_figure;
CommandLine command_line;

void hsb_snoop_accepted() { snoop_answer_figure.accepted++; }

void hsb_snoop_excluded(int nacked) {
  if (nacked) snoop_answer_figure.nacked++;
  else snoop_answer_figure.parked++;
}

void hsb_snoop_late() { snoop_answer_figure.late++; }

void hsb_snoop_answer(int cycles, int ready) {
  SnoopAnswerFigure& figure = snoop_answer_figure;
  figure.largest = std::max(figure.largest, static_cast<uint64_t>(cycles));
  if (ready) figure.largest_ready = std::max(figure.largest_ready, static_cast<uint64_t>(cycles));
  figure.count++;
}

namespace {

constexpr uint64_t kIdleLine = 0x3ffff0000ull;

uint32_t build_value() {
  return static_cast<uint32_t>(log2_of(kSqEntries)) | (static_cast<uint32_t>(log2_of(kSbEntries)) << 6) |
         (static_cast<uint32_t>(kLoadPorts) << 12) | (static_cast<uint32_t>(kCommitWidth) << 14) |
         (static_cast<uint32_t>(log2_of(kL1Sets)) << 16) | (static_cast<uint32_t>(kL1Ways) << 20) |
         (static_cast<uint32_t>(log2_of(kMshrs)) << 24) | (static_cast<uint32_t>(log2_of(kGroupLines)) << 28);
}

}  // namespace

void Firmware::write(uint32_t addr, uint32_t data, bool expect_error) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.expect_error = expect_error;
  ops.push_back(op);
}

void Firmware::read(uint32_t addr, uint32_t expect, uint32_t mask, std::function<void(uint32_t, bool)> done) {
  ApbOp op;
  op.addr = addr;
  op.check = true;
  op.expect = expect;
  op.mask = mask;
  op.done = done;
  ops.push_back(op);
}

void Firmware::read_any(uint32_t addr, std::function<void(uint32_t, bool)> done) {
  ApbOp op;
  op.addr = addr;
  op.done = done;
  ops.push_back(op);
}

// status is read again until the change is done and no longer busy
void Firmware::wait_done(std::function<void(uint32_t, bool)> done) {
  ApbOp op;
  op.addr = 0x020;
  op.done = done;
  op.until = [](uint32_t status) { return (status & 0x3u) == 0x2u; };
  ops.push_back(op);
}

void Firmware::read_error(uint32_t addr) {
  ApbOp op;
  op.addr = addr;
  op.check = true;
  op.expect = 0;
  op.expect_error = true;
  ops.push_back(op);
}

void Firmware::sample(Vhsb_top* top, uint64_t cycle) {
  (void)cycle;
  if (phase != 2) return;
  ApbOp op = ops.front();
  if (!top->s_apb_pready) {
    harness->fail("core " + std::to_string(id) + ": apb access to " + hex(op.addr) + " not ready in its first access cycle");
    return;
  }
  uint32_t data = top->s_apb_prdata;
  bool error = top->s_apb_pslverr;
  if (!op.either && error != op.expect_error)
    harness->fail("core " + std::to_string(id) + ": apb " + (op.write ? "write " : "read ") + hex(op.addr) +
                  (error ? " got PSLVERR" : " completed without PSLVERR"));
  if (op.check && (data & op.mask) != (op.expect & op.mask))
    harness->fail("core " + std::to_string(id) + ": apb read " + hex(op.addr) + " returned " + hex(data) + ", expected " +
                  hex(op.expect) + " under mask " + hex(op.mask));
  if (!op.write) harness->regs[id][(op.addr >> 2) & 31] = data;
  harness->on_apb(id, op, data, error);
  if (op.until && !op.until(data)) {
    phase = 0;
    return;
  }
  if (op.done) op.done(data, error);
  ops.pop_front();
  phase = 0;
  harness->progress();
}

void Firmware::drive(Vhsb_top* top) {
  if (phase == 1) {
    top->s_apb_penable = 1;
    phase = 2;
    return;
  }

  // an access started during reset is held until it completes after reset
  if (phase == 2) return;
  top->s_apb_psel = 0;
  top->s_apb_penable = 0;
  if (ops.empty()) return;
  const ApbOp& op = ops.front();
  top->s_apb_psel = 1;
  top->s_apb_pwrite = op.write;
  top->s_apb_paddr = static_cast<uint16_t>(op.addr);
  top->s_apb_pwdata = op.data;
  top->s_apb_pstrb = 0xf;
  top->s_apb_pprot = 0;
  phase = 1;
}

Harness::Harness(const TestConfig& test_config) : config(test_config), rng(test_config.seed) {
  context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  if (command_line.argc) context->commandArgs(command_line.argc, command_line.argv);
  context->randReset(2);
  context->randSeed(static_cast<int>(config.seed & 0x7fffffff));
  for (int c = 0; c < kCores; ++c) {
    tops[c] = new Vhsb_top(context.get(), ("core" + std::to_string(c)).c_str());
    cores[c].id = c;
    cores[c].harness = this;
    cores[c].top = tops[c];
    cores[c].rng.engine.seed(config.seed * 7919 + static_cast<uint64_t>(c) * 104729 + 1);
    firmware[c].id = c;
    firmware[c].harness = this;
  }
  open_change.fill(-1);
  way_mask.fill(0xff);
  home.harness = this;
  home.rng.engine.seed(config.seed * 31 + 17);
  checker.harness = this;
}

Harness::~Harness() {
  for (Vhsb_top* top : tops) {
    top->final();
    delete top;
  }
}

void Harness::fail(const std::string& text) {
  if (failed) return;
  failed = true;
  std::ostringstream out;
  out << "cycle " << cycle << ": " << text;
  reason = out.str();
}

// a failure that stands only if every other check passes, so that a known miss of a
// limit hides no other failure
void Harness::fail_last(const std::string& text) {
  if (!last_reason.empty()) return;
  std::ostringstream out;
  out << "cycle " << cycle << ": " << text;
  last_reason = out.str();
}

int Harness::boot_cap() const {
  return config.rank_cap >= 0 ? config.rank_cap : std::min(kMaxRankLog2, log2_of(static_cast<uint64_t>(home.config.filter_sets)));
}

void Harness::boot_firmware(int core, bool commit) {
  Firmware& fw = firmware[core];
  int cap = boot_cap();
  fw.read(0x000, 0x48530100u, 0xffffffffu);
  fw.read(0x004, build_value(), 0xffffffffu);
  fw.read(0x020, 0x4u, 0xcu);
  fw.write(0x018, static_cast<uint32_t>(cap));
  fw.wait_done();
  fw.read(0x018, static_cast<uint32_t>(cap), 0xfu);
  fw.read(0x020, (static_cast<uint32_t>(cap) << 8) | 0x6u, 0xf0fu);
  if (commit) {
    fw.write(0x01c, 1);
    fw.read(0x020, 0x2u, 0xfu);
  }
  if (config.mode >= 0) {
    fw.write(0x008, static_cast<uint32_t>(config.mode));
    fw.read(0x008, static_cast<uint32_t>(config.mode), 0x3u);
  }
}

void Harness::read_counters(int core) {
  Firmware& fw = firmware[core];
  for (uint32_t addr = 0x40; addr <= 0x58; addr += 4) fw.read_any(addr, nullptr);
  bool narrow = !(config.commit_mask & (1u << core));
  fw.read(0x020, narrow ? 0x4u : 0x0u, 0xcu);
}

// change clock and the STATUS rules of DRAINED (bit 4) and WALKED (bit 5), on every access of every test
void Harness::on_apb(int core, const ApbOp& op, uint32_t data, bool error) {
  if (error) return;
  if (op.write && (op.addr == 0x014 || op.addr == 0x018)) {
    // an accepted write shows that the change before it had ended, even if no read saw done
    if (open_change[core] >= 0) {
      ChangeClock& last = change_clocks[static_cast<size_t>(open_change[core])];
      last.done = cycle;
      last.ordered = home.ports[core].ordered_requests - last.ordered_base;
    }
    ChangeClock clock;
    clock.core = core;
    clock.addr = op.addr;
    clock.written = cycle;
    clock.disables = op.addr == 0x014 && (way_mask[core] & ~op.data & 0xffu) != 0;
    clock.ordered_base = home.ports[core].ordered_requests;
    if (op.addr == 0x014) way_mask[core] = op.data & 0xffu;
    open_change[core] = static_cast<int>(change_clocks.size());
    change_clocks.push_back(clock);
    changed_since_reset[core] = true;
    return;
  }
  if (op.write || op.addr != 0x020) return;

  std::string text = "core " + std::to_string(core) + ": STATUS " + hex(data);
  bool busy = data & 0x1u;
  bool done = data & 0x2u;
  bool drained = data & 0x10u;
  bool walked = data & 0x20u;
  if (!changed_since_reset[core]) {
    if (drained || walked) fail(text + " shows DRAINED or WALKED before any change since reset");
    return;
  }
  if (done && !(drained && walked)) fail(text + " shows done without both DRAINED and WALKED");
  if (open_change[core] < 0) return;
  ChangeClock& clock = change_clocks[static_cast<size_t>(open_change[core])];
  if (!clock.disables && !walked) fail(text + " without WALKED after a change that disables no way");
  if ((clock.drained && !drained) || (clock.walked && !walked))
    fail(text + " clears DRAINED or WALKED within a change");
  if (drained && !clock.drained) clock.drained = cycle;
  if (walked && !clock.walked) clock.walked = cycle;
  if (done && !busy) {
    clock.done = cycle;
    clock.ordered = home.ports[core].ordered_requests - clock.ordered_base;
    open_change[core] = -1;
  }
}

const ChangeClock* Harness::find_change(int core, uint64_t written) const {
  for (auto it = change_clocks.rbegin(); it != change_clocks.rend(); ++it)
    if (it->core == core && it->written == written) return &*it;
  return nullptr;
}

const ChangeClock* Harness::open_clock(int core) const {
  return open_change[core] < 0 ? nullptr : &change_clocks[static_cast<size_t>(open_change[core])];
}

// total, drain (write to DRAINED), walk (write to WALKED), revisit (done less the later of the two) and
// the ordered requests between the write and done
std::string Harness::change_breakdown(int core, uint64_t written, uint64_t done) const {
  std::string text = std::to_string(done - written) + " cycles";
  const ChangeClock* clock = find_change(core, written);
  if (!clock || !clock->drained || !clock->walked) return text + " (DRAINED or WALKED never read)";
  uint64_t later = std::max(clock->drained, clock->walked);
  uint64_t ordered = clock->done ? clock->ordered : home.ports[core].ordered_requests - clock->ordered_base;
  return text + " (drain " + std::to_string(clock->drained - written) + ", walk " + std::to_string(clock->walked - written) +
         ", revisit " + std::to_string(done > later ? done - later : 0) + ", ordered requests " + std::to_string(ordered) + ")";
}

void Harness::check_reset_outputs(int core) {
  // before the first clock edge at power-on no synchronous reset can have acted
  if (cycle == 0) return;
  Vhsb_top* top = tops[core];
  std::string high;
  if (top->s_alloc_ready) high += " s_alloc_ready";
  if (top->s_load_ready) high += " s_load_ready";
  if (top->m_rsp_ready) high += " m_rsp_ready";
  if (top->m_rdat_ready) high += " m_rdat_ready";
  if (top->m_snp_ready) high += " m_snp_ready";
  if (top->m_req_valid) high += " m_req_valid";
  if (top->m_srsp_valid) high += " m_srsp_valid";
  if (top->m_wdat_valid) high += " m_wdat_valid";
  if (top->s_load_resp_valid) high += " s_load_resp_valid";
  if (top->s_mret_valid) high += " s_mret_valid";
  if (top->s_fence_done) high += " s_fence_done";
  if (top->s_amo_resp_valid) high += " s_amo_resp_valid";
  if (top->s_notice_valid) high += " s_notice_valid";
  if (config.check_apb_in_reset && top->s_apb_pready) high += " s_apb_pready";
  if (!high.empty()) fail("core " + std::to_string(core) + ": high while rst is high:" + high);
}

// HSB_CONTINUE keeps a run going past a design assertion, so a diagnosis also sees what the
// end-to-end checks find; the test fails either way
void Harness::check_assertions() {
  if (!context->gotError() || assertion_cycle) return;
  assertion_cycle = cycle ? cycle : 1;
  if (!std::getenv("HSB_CONTINUE")) fail("design assertion failed");
}

void Harness::apply_resets() {
  for (const ResetEvent& event : config.resets) {
    if (event.cycle != cycle + 1) continue;
    if (event.home) {
      home.home_reset(cycle);
    }
    for (int c = 0; c < kCores; ++c) {
      if (!(event.cores & (1u << c))) continue;
      if (!event.home) home.block_reset(c, cycle);
      cores[c].reset_state();
      firmware[c].ops.clear();
      firmware[c].phase = 0;
      checker.on_reset(c, cycle + 1, home);
      if (open_change[c] >= 0) change_clocks[static_cast<size_t>(open_change[c])].abandoned = true;
      open_change[c] = -1;
      way_mask[c] = 0xff;
      changed_since_reset[c] = false;
      in_reset[c] = true;
      reset_left[c] = event.length;
      cover["block reset"]++;
    }
  }
}

void Harness::tick() {
  for (int c = 0; c < kCores; ++c) {
    tops[c]->clk = 0;
    tops[c]->eval();
  }

  // sample this cycle's transfers
  for (int c = 0; c < kCores; ++c) {
    if (in_reset[c]) {
      check_reset_outputs(c);
      continue;
    }
    if (first_after_reset[c]) {
      Vhsb_top* top = tops[c];
      bool ready = top->s_alloc_ready && top->m_rsp_ready && top->m_rdat_ready && top->m_snp_ready &&
                   get_field(top->s_load_ready, 0, kLoadPorts) == ((1ull << kLoadPorts) - 1);
      if (!ready) fail("core " + std::to_string(c) + ": a port is not ready in the first cycle after reset");
      if (top->s_alloc_valid) cover["store allocated in the first cycle after reset"]++;
      if (top->s_load_valid) cover["load issued in the first cycle after reset"]++;
      if (top->m_snp_valid) cover["snoop sent in the first cycle after reset"]++;
    }
    firmware[c].sample(tops[c], cycle);
    if (config.port_sample) config.port_sample(*this, c);
    cores[c].sample(cycle);
    if (tops[c]->s_notice_valid) {
      home.on_notice(c, tops[c]->s_notice_line);
      if (config.on_notice) config.on_notice(*this, c, tops[c]->s_notice_line);
    }
    home.sample(c, tops[c], cycle);
  }
  check_assertions();

  for (int c = 0; c < kCores; ++c) {
    tops[c]->clk = 1;
    tops[c]->eval();
  }
  check_assertions();

  home.step(cycle);
  if (config.every_cycle) config.every_cycle(*this, cycle);

  // reset schedule for the next cycle
  for (int c = 0; c < kCores; ++c) first_after_reset[c] = false;
  for (int c = 0; c < kCores; ++c) {
    if (!in_reset[c]) continue;
    if (--reset_left[c] > 0) continue;
    in_reset[c] = false;
    home.ports[c].in_reset = false;
    first_after_reset[c] = true;
    tops[c]->rst = 0;
    if (config.on_release && cycle > 20)
      config.on_release(*this, c);
    else if (config.boot)
      config.boot(*this, c);
    else
      boot_firmware(c, (config.commit_mask >> c) & 1);
    home.start_evict(kIdleLine + static_cast<uint64_t>(c), 0, 1u << c, cycle);
    if (!home.ports[c].snp.empty()) home.ports[c].snp.front().when = 0;
    home.ports[c].force_valid = true;
  }
  apply_resets();
  for (int c = 0; c < kCores; ++c)
    if (in_reset[c]) tops[c]->rst = 1;

  for (int c = 0; c < kCores; ++c) {
    if (in_reset[c] && !firmware[c].drive_in_reset) {
      tops[c]->s_apb_psel = 0;
      tops[c]->s_apb_penable = 0;
    } else {
      firmware[c].drive(tops[c]);
    }
    cores[c].drive(cycle);
    if (config.port_drive && !in_reset[c]) config.port_drive(*this, c);
    home.drive(c, tops[c], cycle);
  }
  cycle++;
}

bool Harness::run() {
  for (int c = 0; c < kCores; ++c) {
    Vhsb_top* top = tops[c];
    top->rst = 1;
    top->s_alloc_valid = 0;
    top->s_load_valid = 0;
    top->s_apb_psel = 0;
    top->s_apb_penable = 0;
    in_reset[c] = true;
    reset_left[c] = 5;
    home.ports[c].in_reset = true;
  }
  if (config.setup) config.setup(*this);

  enum class Phase { Boot, Run, Drain, Collect, Read, Done } phase = Phase::Boot;
  uint64_t run_start = 0;
  while (!failed && phase != Phase::Done) {
    tick();
    switch (phase) {
      case Phase::Boot: {
        bool done = cycle > 8;
        for (auto& fw : firmware) done = done && fw.idle();
        if (done) {
          for (int c = 0; c < kCores; ++c) cores[c].running = (config.active_cores >> c) & 1;
          run_start = cycle;
          phase = Phase::Run;
          progress();
        }
        break;
      }
      case Phase::Run:
        if (cycle >= run_start + config.stimulus_cycles || stop_stimulus) {
          for (Core& core : cores) {
            core.draining = true;
            core.flush_rate = 0.0;
          }
          home.config.snoop_rate = 0.0;
          home.config.snoop_storm = false;
          phase = Phase::Drain;
        }
        break;
      case Phase::Drain: {
        bool done = true;
        for (int c = 0; c < kCores; ++c) {
          if (!cores[c].running) continue;
          done = done && !in_reset[c] && cores[c].drained && cores[c].idle();
        }
        for (auto& fw : firmware) done = done && fw.idle();
        if (done && home.quiet()) {
          collecting = true;
          progress();
          home.collect_all(cycle);
          phase = Phase::Collect;
        }
        break;
      }
      case Phase::Collect:
        if (home.quiet() && !home.collect_more(cycle)) {
          for (int c = 0; c < kCores; ++c) read_counters(c);
          phase = Phase::Read;
        }
        break;
      case Phase::Read: {
        bool done = true;
        for (auto& fw : firmware) done = done && fw.idle();
        if (done) phase = Phase::Done;
        break;
      }
      default:
        break;
    }
    if (cycle - last_progress > config.watchdog) {
      std::string text = "no progress for " + std::to_string(config.watchdog) + " cycles;";
      for (Core& core : cores) text += " " + core.describe() + ";";
      text += " " + home.describe();
      fail(text);
    }
    if (cycle > config.max_cycles) {
      std::string text = "run longer than " + std::to_string(config.max_cycles) + " cycles;";
      for (Core& core : cores) text += " " + core.describe() + ";";
      fail(text + " " + home.describe());
    }
  }
  if (!failed) checker.final_check(home);
  if (!failed && config.finish) config.finish(*this);
  if (!failed && !last_reason.empty()) {
    failed = true;
    reason = last_reason;
  }
  if (assertion_cycle && std::getenv("HSB_CONTINUE")) {
    std::string later = failed ? "; then " + reason : "; end-to-end checks passed";
    failed = false;
    fail("design assertion failed at cycle " + std::to_string(assertion_cycle) + later);
  }

  uint64_t latency = 0;
  uint64_t answered = 0;
  const Port* slowest = &home.ports[0];
  for (Port& port : home.ports) {
    latency = std::max(latency, port.max_snoop_latency);
    if (port.max_snoop_latency_ready > slowest->max_snoop_latency_ready) slowest = &port;
    answered += port.snoops_answered;
  }
  std::ostringstream out;
  out << "cycles " << cycle << ", snoops answered " << answered << ", largest time to a snoop response, parked snoops included, "
      << latency << " (" << slowest->max_snoop_latency_ready << " with outbound channels ready, core "
      << (slowest - &home.ports[0]) << " line " << hex(slowest->slowest_snoop_line) << " accepted at cycle "
      << slowest->slowest_snoop_accept << ")";
  note(out.str());
  return !failed;
}
