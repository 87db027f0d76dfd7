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

constexpr uint32_t kWatermarkReset = static_cast<uint32_t>(kSbEntries * 3 / 4);
// done, drained and walked, as a finished change leaves them
constexpr uint32_t kChangeDone = 0x32u;
constexpr uint32_t kStatusReset = (static_cast<uint32_t>(kMaxRankLog2) << 8) | 0x4u;
constexpr uint32_t kAll = 0xffffffffu;

uint32_t build_value() {
  return static_cast<uint32_t>(log2_of(kSqEntries)) | (static_cast<uint32_t>(log2_of(kSbEntries)) << 6) |
         (static_cast<uint32_t>(kLoadPorts) << 12) | (static_cast<uint32_t>(kCommitWidth) << 14) |
         (static_cast<uint32_t>(log2_of(kL1Sets)) << 16) | (static_cast<uint32_t>(kL1Ways) << 20) |
         (static_cast<uint32_t>(log2_of(kMshrs)) << 24) | (static_cast<uint32_t>(log2_of(kGroupLines)) << 28);
}

void expect_reset_values(Firmware& fw) {
  fw.read(kId, 0x48530100u, kAll);
  fw.read(kBuild, build_value(), kAll);
  fw.read(kMode, 2, kAll);
  fw.read(kDrainTimer, 64, kAll);
  fw.read(kWatermark, kWatermarkReset, kAll);
  fw.read(kWayEnable, 0xff, kAll);
  fw.read(kRankCap, static_cast<uint32_t>(kMaxRankLog2), kAll);
  fw.read(kStatus, kStatusReset, kAll);
  fw.read(kEpoch, 0, kAll);
  for (uint32_t addr = kCounterFirst; addr <= kCounterLast; addr += 4) fw.read(addr, 0, kAll);
}

// a refused write leaves the register as it was
void refused(Firmware& fw, uint32_t addr, uint32_t data, uint32_t keep) {
  fw.write(addr, data, true);
  fw.read(addr, keep, kAll);
}

void accepted(Firmware& fw, uint32_t addr, uint32_t data, uint32_t expect) {
  fw.write(addr, data);
  fw.read(addr, expect, kAll);
}

void error_cases(Harness& h, Firmware& fw) {
  // unmapped offsets, reads return zero
  for (uint32_t addr : {0x028u, 0x02cu, 0x030u, 0x03cu, 0x05cu, 0x060u, 0x07cu, 0x100u, 0x800u, 0xffcu}) {
    fw.read_error(addr);
    fw.write(addr, 0xffffffffu, true);
  }

  // read-only registers
  refused(fw, kId, 0, 0x48530100u);
  refused(fw, kBuild, 0xffffffffu, build_value());
  refused(fw, kEpoch, 3, 0);
  for (uint32_t addr = kCounterFirst; addr <= kCounterLast; addr += 4) refused(fw, addr, 0x12345678u, 0);

  refused(fw, kMode, 3, 2);
  accepted(fw, kMode, 0, 0);
  accepted(fw, kMode, 1, 1);
  refused(fw, kMode, 3, 1);
  accepted(fw, kMode, 0x102, 2);

  refused(fw, kDrainTimer, 0, 64);
  accepted(fw, kDrainTimer, 1, 1);
  accepted(fw, kDrainTimer, 0xffff, 0xffff);
  accepted(fw, kDrainTimer, 0x10040, 0x40);
  refused(fw, kDrainTimer, 0, 0x40);

  refused(fw, kWatermark, 0, kWatermarkReset);
  refused(fw, kWatermark, kSbEntries + 1, kWatermarkReset);
  refused(fw, kWatermark, 0x100u + static_cast<uint32_t>(kSbEntries), kWatermarkReset);
  refused(fw, kWatermark, 0x80000001u, kWatermarkReset);
  accepted(fw, kWatermark, 1, 1);
  accepted(fw, kWatermark, kSbEntries, kSbEntries);
  accepted(fw, kWatermark, kWatermarkReset, kWatermarkReset);

  // way masks with no way enabled or with two ways dropped
  for (uint32_t mask : {0x00u, 0x3fu, 0x01u, 0x7eu, 0xf00u, 0xffffff00u}) refused(fw, kWayEnable, mask, 0xff);

  // cap range
  for (uint32_t cap = 0; cap < 4; ++cap) refused(fw, kRankCap, cap, static_cast<uint32_t>(kMaxRankLog2));
  for (uint32_t cap = static_cast<uint32_t>(kMaxRankLog2) + 1; cap < 16; ++cap)
    refused(fw, kRankCap, cap, static_cast<uint32_t>(kMaxRankLog2));
  fw.read(kEpoch, 0, kAll);

  // every accepted change advances the epoch and ends done
  fw.write(kRankCap, 4);
  fw.wait_done();
  fw.read(kRankCap, 4, kAll);
  fw.read(kStatus, 0x406, 0xf0f);
  fw.read(kEpoch, 1, kAll);
  fw.write(kRankCap, static_cast<uint32_t>(kMaxRankLog2));
  fw.wait_done();
  fw.read(kStatus, kStatusReset | kChangeDone, kAll);
  fw.read(kEpoch, 2, kAll);
  fw.write(kWayEnable, 0x1ff);
  fw.wait_done();
  fw.read(kWayEnable, 0xff, kAll);
  fw.read(kEpoch, 3, kAll);
  refused(fw, kWayEnable, 0x00, 0xff);
  refused(fw, kRankCap, 3, static_cast<uint32_t>(kMaxRankLog2));
  fw.read(kStatus, kStatusReset | kChangeDone, kAll);

  // status writes are not refused and change no read-only bit
  fw.write(kStatus, 0xffffffffu);
  fw.read(kStatus, kStatusReset | kChangeDone, kAll);
  fw.write(kControl, 0);
  fw.read(kStatus, kStatusReset | kChangeDone, kAll);

  // after commit a change that keeps the modulus stays out of narrow mode, and the epoch wraps
  h.boot_firmware(fw.id, true);
  const uint32_t cap = static_cast<uint32_t>(h.boot_cap());
  fw.read(kEpoch, 0, kAll);
  for (uint32_t value = 0; value < 4; ++value) refused(fw, kRankCap, value, cap);
  fw.write(kRankCap, cap);
  fw.wait_done();
  fw.read(kStatus, (cap << 8) | kChangeDone, kAll);
  fw.read(kEpoch, 1, kAll);
  refused(fw, kWayEnable, 0x3f, 0xff);
  fw.read(kEpoch, 1, kAll);

  // sticky protocol error from a go-ahead whose id has no write-back waiting
  fw.read_any(kId, [&h, &fw](uint32_t, bool) {
    OutMsg msg;
    msg.opcode = 2;
    msg.id = kMshrs + kWbBuffers - 1;
    h.home.ports[fw.id].rsp.push_back(msg);
    h.cover["protocol error injected"]++;
  });
  for (int i = 0; i < 6; ++i) fw.read(kId, 0x48530100u, kAll);
  fw.read(kStatus, 0x8, 0x8);
  fw.write(kStatus, 0);
  fw.read(kStatus, 0x8, 0x8);
  fw.write(kStatus, 0xfffffff7u);
  fw.read(kStatus, 0x8, 0x8);
  fw.write(kStatus, 0x8);
  fw.read(kStatus, (cap << 8) | kChangeDone, kAll);
  fw.read_any(kStatus, [&h](uint32_t, bool) { h.cover["register checks done"]++; });
}

TestConfig register_config(const std::string& name, uint64_t seed) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 6000;
  config.max_cycles = 60000;
  config.check_apb_in_reset = true;
  return config;
}

}  // namespace

std::vector<TestCase> register_tests() {
  std::vector<TestCase> tests;

  // reset values and every refused access of the register table
  tests.push_back({"apb_errors", 61, [] {
                     TestConfig config = register_config("apb_errors", 61);
                     config.active_cores = 0;
                     config.stimulus_cycles = 200;
                     config.boot = [](Harness& h, int core) {
                       if (core != 0) {
                         h.boot_firmware(core, true);
                         return;
                       }
                       expect_reset_values(h.firmware[0]);
                       error_cases(h, h.firmware[0]);
                     };
                     config.finish = [](Harness& h) {
                       if (!h.cover["register checks done"]) h.fail("register sequence did not finish");
                     };
                     return config;
                   }});

  // register reset values at power-on and after a reset in mid-traffic, with an access
  // started during each reset that completes in the first cycle after it
  tests.push_back({"apb_reset", 62, [] {
                     TestConfig config = register_config("apb_reset", 62);
                     config.active_cores = 0x1;
                     ResetEvent event;
                     event.cycle = 3000;
                     event.cores = 0x1;
                     event.length = 4;
                     config.resets.push_back(event);
                     config.setup = [](Harness& h) {
                       std::vector<uint64_t> lines;
                       for (uint64_t i = 0; i < 8; ++i) lines.push_back(0x60000 + i);
                       h.checker.add_lines(Pool::Private, lines);
                       for (uint64_t line : lines) h.checker.private_owner[line] = 0;
                       auto count = std::make_shared<uint64_t>(0);
                       // traffic ends well before the reset, so the counters read after it must be zero
                       Harness* harness = &h;
                       h.cores[0].generator = [count, harness](int, Instr& out) {
                         if (*count >= 1500 || harness->cycle >= 2200) return false;
                         uint64_t n = (*count)++;
                         out = store(((0x60000 + n % 8) << 6) + 8 * ((n / 8) % 8), 3, n * 0x9e3779b97f4a7c15ull);
                         return true;
                       };
                       Firmware& fw = h.firmware[0];
                       fw.drive_in_reset = true;
                       fw.read(kId, 0x48530100u, kAll, [&h](uint32_t, bool) { h.cover["apb read across power-on reset"]++; });
                     };
                     config.every_cycle = [](Harness& h, uint64_t cycle) {
                       Firmware& fw = h.firmware[0];
                       if (cycle == 2000) {
                         fw.read_any(kCounterFirst, [&h](uint32_t value, bool) {
                           if (value == 0) h.fail("CNT_COMMIT still zero before the reset");
                         });
                         fw.write(kMode, 1);
                         fw.write(kDrainTimer, 100);
                         fw.write(kWatermark, 5);
                         fw.read(kMode, 1, kAll);
                       }
                       if (h.in_reset[0] && fw.ops.empty() && !h.cover["apb read across block reset"]) {
                         fw.read(kMode, 2, kAll, [&h](uint32_t, bool) { h.cover["apb read across block reset"]++; });
                       }
                     };
                     config.on_release = [](Harness& h, int core) {
                       expect_reset_values(h.firmware[core]);
                       h.boot_firmware(core, true);
                     };
                     config.boot = [](Harness& h, int core) {
                       if (core == 0) expect_reset_values(h.firmware[0]);
                       h.boot_firmware(core, true);
                     };
                     config.finish = [](Harness& h) {
                       if (!h.cover["apb read across power-on reset"])
                         h.fail("cover point not reached: apb read started in power-on reset");
                       if (!h.cover["apb read across block reset"])
                         h.fail("cover point not reached: apb read started in a block reset");
                     };
                     return config;
                   }});
  return tests;
}
