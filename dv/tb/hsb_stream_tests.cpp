#include <cstdio>
#include <memory>

#include "hsb_tb.h"

namespace {

enum class Pattern { Sequential, FourLines, StackSpill, DistinctLines };

constexpr uint64_t kStreamBase = 0x50000;
constexpr uint64_t kCoreStride = 0x1000;
constexpr int kRegionLines = 256;
constexpr int kStackLines = 8;
constexpr uint64_t kStreamStores = 8000;
constexpr uint64_t kWindowFirst = 1000;
constexpr uint64_t kWindowLast = kStreamStores - 1000;
constexpr uint64_t kProfileCycles = 500;
constexpr double kStoreTarget = kCommitWidth == 2 ? 1.9 : 0.95;

constexpr uint32_t kCntCommit = 0x040;
constexpr uint32_t kCntMerge = 0x044;
constexpr uint32_t kCntWrite = 0x048;
constexpr uint32_t kCntGroup = 0x04c;
constexpr uint32_t kCntLock = 0x050;

enum class Stage { Warm, WarmFence, Before, Stream, StreamFence, After, Done };

struct Counts {
  uint32_t commit = 0;
  uint32_t merge = 0;
  uint32_t write = 0;
  uint32_t group = 0;
  uint32_t lock = 0;
};

struct StreamCore {
  Stage stage = Stage::Warm;
  std::vector<uint64_t> lines;
  size_t warm_next = 0;
  uint64_t issued = 0;
  uint64_t stores_at_start = 0;
  uint64_t first_cycle = 0;
  uint64_t first_count = 0;
  uint64_t last_cycle = 0;
  uint64_t last_count = 0;
  int spill_left = 0;
  uint64_t spill_word = 0;
  Counts before;
  Counts after;
  std::vector<uint64_t> profile;
};

struct StreamRun {
  Pattern pattern = Pattern::Sequential;
  std::array<StreamCore, kCores> cores;

  double rate(int core) const {
    const StreamCore& s = cores[core];
    if (!s.last_cycle || s.last_cycle <= s.first_cycle) return 0.0;
    return static_cast<double>(s.last_count - s.first_count) / static_cast<double>(s.last_cycle - s.first_cycle);
  }
};

uint64_t region_base(int core) { return kStreamBase + kCoreStride * static_cast<uint64_t>(core); }

std::vector<uint64_t> region_lines(Pattern pattern, int core) {
  int count = pattern == Pattern::FourLines ? 4 : pattern == Pattern::StackSpill ? kStackLines : kRegionLines;
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; ++i) lines.push_back(region_base(core) + static_cast<uint64_t>(i));
  return lines;
}

uint64_t stream_address(Pattern pattern, StreamCore& s, Random& rng, uint64_t step) {
  uint64_t base = s.lines.front() << 6;
  switch (pattern) {
    case Pattern::Sequential:
      return base + (8 * step) % (64 * kRegionLines);
    case Pattern::FourLines:
      return base + 64 * (step % 4) + 8 * ((step / 4) % 8);
    case Pattern::StackSpill: {
      // one spill is 4 to 16 doublewords from a frame anywhere in the stack lines
      if (s.spill_left == 0) {
        s.spill_left = rng.range(4, 16);
        s.spill_word = rng.below(static_cast<uint64_t>(8 * kStackLines - s.spill_left + 1));
      }
      s.spill_left--;
      return base + 8 * s.spill_word++;
    }
    default:
      return base + 64 * (step % kRegionLines) + 8 * ((step / kRegionLines) % 8);
  }
}

void read_counts(Firmware& fw, Counts& counts) {
  fw.read_any(kCntCommit, [&counts](uint32_t value, bool) { counts.commit = value; });
  fw.read_any(kCntMerge, [&counts](uint32_t value, bool) { counts.merge = value; });
  fw.read_any(kCntWrite, [&counts](uint32_t value, bool) { counts.write = value; });
  fw.read_any(kCntGroup, [&counts](uint32_t value, bool) { counts.group = value; });
  fw.read_any(kCntLock, [&counts](uint32_t value, bool) { counts.lock = value; });
}

// warm-up stores take every line into M, then the stream runs between two counter reads
Generator stream_generator(Harness* h, std::shared_ptr<StreamRun> run) {
  return [h, run](int core, Instr& out) {
    StreamCore& s = run->cores[core];
    Core& model = h->cores[core];
    Firmware& fw = h->firmware[core];
    bool quiet = model.rob.empty() && model.fences_waiting.empty();
    switch (s.stage) {
      case Stage::Warm:
        if (s.warm_next < s.lines.size()) {
          out = store(s.lines[s.warm_next++] << 6, 3, model.rng.next());
          return true;
        }
        out = fence();
        s.stage = Stage::WarmFence;
        return true;
      case Stage::WarmFence:
        if (!quiet) return false;
        fw.read(0x008, h->config.mode >= 0 ? static_cast<uint32_t>(h->config.mode) : 2u, 0x3u);
        fw.read(0x00c, 64, 0xffffu);
        fw.read(0x010, static_cast<uint32_t>(kSbEntries * 3 / 4), 0xffffffffu);
        read_counts(fw, s.before);
        s.stage = Stage::Before;
        return false;
      case Stage::Before:
        if (!fw.idle()) return false;
        s.stores_at_start = model.counters.stores;
        s.stage = Stage::Stream;
        [[fallthrough]];
      case Stage::Stream:
        if (s.issued < kStreamStores) {
          out = store(stream_address(run->pattern, s, model.rng, s.issued), 3, model.rng.next());
          s.issued++;
          return true;
        }
        out = fence();
        s.stage = Stage::StreamFence;
        return true;
      case Stage::StreamFence:
        if (!quiet) return false;
        read_counts(fw, s.after);
        s.stage = Stage::After;
        return false;
      case Stage::After:
        if (fw.idle()) s.stage = Stage::Done;
        return false;
      default:
        return false;
    }
  };
}

TestConfig stream_config(const std::string& name, uint64_t seed, std::shared_ptr<StreamRun> run, int mode) {
  Pattern pattern = run->pattern;
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 200000;
  config.max_cycles = 300000;
  config.mode = mode;
  config.setup = [run, pattern](Harness& h) {
    for (int c = 0; c < kCores; ++c) {
      StreamCore& s = run->cores[c];
      s.lines = region_lines(pattern, c);
      h.checker.add_lines(Pool::Private, s.lines);
      for (uint64_t line : s.lines) h.checker.private_owner[line] = c;
      Core& core = h.cores[c];
      core.generator = stream_generator(&h, run);
      core.flush_rate = 0.0;
      core.exec_skip_rate = 0.0;
    }
  };

  // steady-state window from the 1,000th to the 7,000th committed store of the stream
  config.every_cycle = [run](Harness& h, uint64_t cycle) {
    bool done = true;
    for (int c = 0; c < kCores; ++c) {
      StreamCore& s = run->cores[c];
      done = done && s.stage == Stage::Done;
      if (s.stage < Stage::Stream) continue;
      uint64_t committed = h.cores[c].counters.stores - s.stores_at_start;
      if (s.stage == Stage::Stream && cycle % kProfileCycles == 0) s.profile.push_back(committed);
      if (!s.first_cycle && committed >= kWindowFirst) {
        s.first_cycle = cycle;
        s.first_count = committed;
      }
      if (!s.last_cycle && committed >= kWindowLast) {
        s.last_cycle = cycle;
        s.last_count = committed;
      }
    }
    if (done) h.stop_stimulus = true;
  };
  return config;
}

std::string fixed(double value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

TestConfig throughput_test(const std::string& name, uint64_t seed, Pattern pattern, bool has_target) {
  auto run = std::make_shared<StreamRun>();
  run->pattern = pattern;
  TestConfig config = stream_config(name, seed, run, -1);
  config.finish = [run, has_target](Harness& h) {
    double lowest = 0.0;
    std::string each;
    Counts total;
    for (int c = 0; c < kCores; ++c) {
      double rate = run->rate(c);
      if (c == 0 || rate < lowest) lowest = rate;
      each += (c ? " " : "") + fixed(rate, 3);
      const StreamCore& s = run->cores[c];
      total.commit += s.after.commit - s.before.commit;
      total.merge += s.after.merge - s.before.merge;
      total.write += s.after.write - s.before.write;
      total.group += s.after.group - s.before.group;
      total.lock += s.after.lock - s.before.lock;
    }
    h.figure = fixed(lowest, 3) + " stores a cycle (cores " + each + ")" +
               (has_target ? ", target " + fixed(kStoreTarget, 2) : ", no target") + "; stores " +
               std::to_string(total.commit) + ", merges " + std::to_string(total.merge) + ", line writes " +
               std::to_string(total.write) + ", groups " + std::to_string(total.group) + ", locks " +
               std::to_string(total.lock);
    for (int c = 0; c < kCores; ++c) {
      std::string text = "core " + std::to_string(c) + " stream stores committed every " + std::to_string(kProfileCycles) +
                         " cycles:";
      uint64_t last = 0;
      for (uint64_t count : run->cores[c].profile) {
        text += " " + std::to_string(count - last);
        last = count;
      }
      h.note(text);
      if (!run->cores[c].last_cycle) h.fail("core " + std::to_string(c) + " never reached the end of its window");
    }
    if (has_target && lowest < kStoreTarget) h.fail("throughput below target: " + h.figure);
  };
  return config;
}

// data-array line writes per store on the four-line stream
TestConfig write_count_test(const std::string& name, uint64_t seed, int mode) {
  auto run = std::make_shared<StreamRun>();
  run->pattern = Pattern::FourLines;
  TestConfig config = stream_config(name, seed, run, mode);
  config.finish = [run, mode](Harness& h) {
    uint64_t writes = 0;
    uint64_t stores = 0;
    uint64_t merges = 0;
    for (int c = 0; c < kCores; ++c) {
      const StreamCore& s = run->cores[c];
      uint32_t core_stores = s.after.commit - s.before.commit;
      if (core_stores != kStreamStores)
        h.fail("core " + std::to_string(c) + ": CNT_COMMIT rose by " + std::to_string(core_stores) + " over a stream of " +
               std::to_string(kStreamStores) + " stores");
      writes += s.after.write - s.before.write;
      stores += core_stores;
      merges += s.after.merge - s.before.merge;
    }
    h.figure = "mode " + std::to_string(mode) + ": " + std::to_string(writes) + " line writes for " +
               std::to_string(stores) + " stores, one per " + fixed(writes ? static_cast<double>(stores) / writes : 0.0, 1) +
               " stores, " + std::to_string(merges) + " merges" + (mode == 2 ? ", target one per 8" : ", no target");
    if (mode == 2 && writes * 8 > stores) h.fail("more than one line write per eight stores: " + h.figure);

    // without coalescing, and with no two stores in a row to one line, every store is a line write
    if (mode != 2 && (writes != stores || merges != 0))
      h.fail("mode " + std::to_string(mode) + " merged stores of the four-line stream: " + h.figure);
  };
  return config;
}

}  // namespace

std::vector<TestCase> stream_tests() {
  std::vector<TestCase> tests;
  struct Spec {
    const char* name;
    uint64_t seed;
    Pattern pattern;
    bool target;
  };
  for (Spec spec : {Spec{"throughput_sequential", 51, Pattern::Sequential, true},
                    Spec{"throughput_four_lines", 52, Pattern::FourLines, true},
                    Spec{"throughput_stack_spill", 53, Pattern::StackSpill, true},
                    Spec{"throughput_distinct_lines", 54, Pattern::DistinctLines, false}}) {
    tests.push_back({spec.name, spec.seed, [spec] { return throughput_test(spec.name, spec.seed, spec.pattern, spec.target); }});
  }
  for (int mode : {2, 0, 1}) {
    std::string name = mode == 2 ? "write_count_groups" : "write_count_mode" + std::to_string(mode);
    uint64_t seed = 55 + static_cast<uint64_t>(mode);
    tests.push_back({name, seed, [name, seed, mode] { return write_count_test(name, seed, mode); }});
  }
  return tests;
}
