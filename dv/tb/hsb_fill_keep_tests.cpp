#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint32_t kStatus = 0x020;
constexpr uint32_t kStatusError = 0x8u;

constexpr uint64_t kHeldBase = 0x1c000;
constexpr int kHeldLines = 4;
constexpr uint64_t kStrayFirst = 2000;
constexpr uint64_t kStrayLast = 8000;
constexpr uint64_t kStrayGap = 500;
constexpr uint64_t kStatusCheck = 9000;

// An id past the write-back buffers names no transaction, and a write-back buffer never
// receives data, so neither grant can reach a line of the block.
constexpr int kUnknownId = kMshrs + kWbBuffers;
constexpr int kBufferId = kMshrs;

struct StrayRun {
  std::vector<uint64_t> lines;
  int sent = 0;
  int sent_while_held = 0;
  bool error_seen = false;
  bool error_cleared = false;
};

// two data beats with an id that has no request for data open, queued behind the grants
// already on their way
void send_stray_grant(Harness& h, int core, int id, uint64_t cycle) {
  Port& port = h.home.ports[core];
  for (int beat = 0; beat < 2; ++beat) {
    OutMsg msg;
    msg.id = id;
    msg.state = 1;
    msg.beat = beat;
    for (size_t byte = 0; byte < msg.data.size(); ++byte) msg.data[byte] = static_cast<uint8_t>(0xa5u ^ byte);
    msg.when = cycle;
    port.rdat.push_back(msg);
  }
}

bool all_held(const Harness& h, const std::vector<uint64_t>& lines) {
  for (uint64_t line : lines)
    if (!h.home.ports[0].installed.count(line)) return false;
  return true;
}

// core 0 keeps four lines dirty and locks them group after group while the home node sends
// data grants that no request of the block asked for
TestConfig stray_grant_held_lines(const std::string& name, uint64_t seed) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 12000;
  config.max_cycles = 120000;
  auto run = std::make_shared<StrayRun>();
  for (int i = 0; i < kHeldLines; ++i) run->lines.push_back(kHeldBase + 5 * static_cast<uint64_t>(i));

  config.setup = [run](Harness& h) {
    h.checker.add_lines(Pool::Shared, run->lines);
    uint64_t a = run->lines[0] << 6;
    uint64_t b = run->lines[1] << 6;
    uint64_t c = run->lines[2] << 6;
    uint64_t d = run->lines[3] << 6;
    std::vector<Instr> body = {store(a),      store(b),      store(a + 8),  store(c),      store(d),
                               store(b + 16), store(c + 24), load(a + 8),   load(d),       store(d + 32),
                               load(b + 16),  store(a + 40), load(c + 24),  fence(),       load(d + 32)};
    auto index = std::make_shared<size_t>(0);
    h.cores[0].generator = [body, index](int, Instr& out) {
      out = body[*index];
      *index = (*index + 1) % body.size();
      return true;
    };
    h.cores[0].load_port_rate = 1.0;
  };

  config.every_cycle = [run](Harness& h, uint64_t cycle) {
    if (cycle >= kStrayFirst && cycle <= kStrayLast && cycle % kStrayGap == 0) {
      send_stray_grant(h, 0, (run->sent & 1) ? kBufferId : kUnknownId, cycle);
      run->sent++;
      if (all_held(h, run->lines)) run->sent_while_held++;
    }
    if (cycle != kStatusCheck) return;

    // the sticky bit is set, clears on a write of 1, and stays clear on the other cores
    Firmware& fw = h.firmware[0];
    fw.read(kStatus, kStatusError, kStatusError, [run](uint32_t data, bool error) {
      run->error_seen = !error && (data & kStatusError);
    });
    fw.write(kStatus, kStatusError);
    fw.read(kStatus, 0, kStatusError, [run](uint32_t data, bool error) {
      run->error_cleared = !error && !(data & kStatusError);
    });
    for (int core = 1; core < kCores; ++core) h.firmware[core].read(kStatus, 0, kStatusError);
  };

  config.finish = [run](Harness& h) {
    h.figure = "stray grants " + std::to_string(run->sent) + ", sent while core 0 held every line " +
               std::to_string(run->sent_while_held) + ", loads checked " + std::to_string(h.checker.checked_loads);
    if (run->sent_while_held == 0) h.fail("no stray grant was sent while core 0 held its lines: " + h.figure);
    if (!run->error_seen) h.fail("STATUS did not show the L2 protocol error: " + h.figure);
    if (!run->error_cleared) h.fail("the L2 protocol error did not clear on a write of 1: " + h.figure);
  };
  return config;
}

}  // namespace

std::vector<TestCase> fill_keep_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"stray_grant_held_lines", 71, [] { return stray_grant_held_lines("stray_grant_held_lines", 71); }});
  return tests;
}
