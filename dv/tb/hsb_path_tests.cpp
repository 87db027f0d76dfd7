#include <cstdio>
#include <memory>

#include "hsb_tb.h"

namespace {

constexpr uint64_t kCopySourceBase = 0x60000;
constexpr uint64_t kCopySourceStride = 0x1000;
constexpr uint64_t kCopyDestBase = 0x80000;
constexpr uint64_t kCopyCoreStride = 0x10000;
constexpr int kCopySourceLines = 64;
constexpr uint64_t kCopyStores = 8000;
constexpr uint64_t kCopyWindowFirst = 1000;
constexpr uint64_t kCopyWindowLast = kCopyStores - 1000;
constexpr int kCopyLatency = 20;

constexpr uint64_t kFillBase = 0x100000;
constexpr uint64_t kFillCoreStride = 0x10000;
constexpr uint64_t kFillLoadOffset = 0x8000;
constexpr int kFillSets = 4;
constexpr int kFillLinesPerSet = 24;
constexpr int kFillRoundLines = 4;
constexpr int kFillLatency = 16;

constexpr uint64_t kPresentBase = 0x18000;

std::string fixed(double value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

Generator repeat(std::vector<Instr> body, int repeats) {
  auto index = std::make_shared<size_t>(0);
  auto count = std::make_shared<int>(0);
  return [body, repeats, index, count](int, Instr& out) {
    if (body.empty() || *count >= repeats) return false;
    out = body[*index];
    if (++*index == body.size()) {
      *index = 0;
      ++*count;
    }
    return true;
  };
}

void fixed_latency(Harness& h, int cycles) {
  h.home.config.min_latency = cycles;
  h.home.config.max_latency = cycles;
  h.home.config.req_ready = 1.0;
  h.home.config.srsp_ready = 1.0;
  h.home.config.wdat_ready = 1.0;
  h.home.config.valid_gap = 0.0;
}

// copy stream into cold lines

enum class CopyStage { Warm, WarmFence, Stream, Done };

struct CopyCore {
  CopyStage stage = CopyStage::Warm;
  uint64_t warm_next = 0;
  uint64_t issued = 0;
  bool load_next = true;
  uint64_t first_cycle = 0;
  uint64_t first_count = 0;
  uint64_t last_cycle = 0;
  uint64_t last_count = 0;
};

struct CopyRun {
  std::array<CopyCore, kCores> cores;
  std::unordered_map<uint64_t, int> dest_owner;
  std::unordered_map<uint64_t, int> arrival;

  double rate(int core) const {
    const CopyCore& s = cores[core];
    if (!s.last_cycle || s.last_cycle <= s.first_cycle) return 0.0;
    return static_cast<double>(s.last_count - s.first_count) / static_cast<double>(s.last_cycle - s.first_cycle);
  }
};

uint64_t copy_source(int core) { return kCopySourceBase + kCopySourceStride * static_cast<uint64_t>(core); }
uint64_t copy_dest(int core) { return kCopyDestBase + kCopyCoreStride * static_cast<uint64_t>(core); }

// each core copies a warm source ring into its own cold destination, one 8-byte load and store a word
Generator copy_generator(Harness* h, std::shared_ptr<CopyRun> run) {
  return [h, run](int core, Instr& out) {
    CopyCore& s = run->cores[core];
    Core& model = h->cores[core];
    switch (s.stage) {
      case CopyStage::Warm:
        if (s.warm_next < static_cast<uint64_t>(kCopySourceLines)) {
          out = load((copy_source(core) + s.warm_next++) << 6);
          return true;
        }
        out = fence();
        s.stage = CopyStage::WarmFence;
        return true;
      case CopyStage::WarmFence:
        if (!model.rob.empty() || !model.fences_waiting.empty()) return false;
        s.stage = CopyStage::Stream;
        [[fallthrough]];
      case CopyStage::Stream:
        if (s.load_next) {
          uint64_t word = s.issued % (8 * static_cast<uint64_t>(kCopySourceLines));
          out = load((copy_source(core) << 6) + 8 * word);
          s.load_next = false;
          return true;
        }
        out = store((copy_dest(core) << 6) + 8 * s.issued, 3, model.rng.next());
        s.load_next = true;
        if (++s.issued == kCopyStores) s.stage = CopyStage::Done;
        return true;
      default:
        return false;
    }
  };
}

TestConfig copy_stream_cold(const std::string& name, uint64_t seed) {
  auto run = std::make_shared<CopyRun>();
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 300000;
  config.max_cycles = 400000;
  config.setup = [run](Harness& h) {
    fixed_latency(h, kCopyLatency);
    h.home.config.grant_shared_rate = 0.0;
    for (int c = 0; c < kCores; ++c) {
      std::vector<uint64_t> source;
      for (int i = 0; i < kCopySourceLines; ++i) source.push_back(copy_source(c) + static_cast<uint64_t>(i));
      h.checker.add_lines(Pool::Private, source);
      for (uint64_t line : source) h.checker.private_owner[line] = c;
      std::vector<uint64_t> dest;
      for (uint64_t i = 0; i < kCopyStores / 8; ++i) {
        dest.push_back(copy_dest(c) + i);
        run->dest_owner[copy_dest(c) + i] = c;
      }
      h.checker.add_lines(Pool::Shared, dest);
      Core& core = h.cores[c];
      core.generator = copy_generator(&h, run);
      core.flush_rate = 0.0;
      core.exec_skip_rate = 0.0;
      core.max_exec_delay = 0;
      core.load_port_rate = 1.0;
    }

    // first install in E of each destination line at its own core
    h.home.on_install = [run](int core, uint64_t line, int opcode, int state) {
      if (state != 1) return;
      auto owner = run->dest_owner.find(line);
      if (owner == run->dest_owner.end() || owner->second != core) return;
      run->arrival.emplace(line, opcode);
    };
  };

  config.every_cycle = [run](Harness& h, uint64_t cycle) {
    bool done = true;
    for (int c = 0; c < kCores; ++c) {
      CopyCore& s = run->cores[c];
      uint64_t committed = h.cores[c].counters.stores;
      if (!s.first_cycle && committed >= kCopyWindowFirst) {
        s.first_cycle = cycle;
        s.first_count = committed;
      }
      if (!s.last_cycle && committed >= kCopyWindowLast) {
        s.last_cycle = cycle;
        s.last_count = committed;
      }
      done = done && committed >= kCopyStores;
    }
    if (done) h.stop_stimulus = true;
  };

  config.finish = [run](Harness& h) {
    double lowest = 0.0;
    std::string each;
    for (int c = 0; c < kCores; ++c) {
      double rate = run->rate(c);
      if (c == 0 || rate < lowest) lowest = rate;
      each += (c ? " " : "") + fixed(rate, 3);
      if (!run->cores[c].last_cycle) h.fail("core " + std::to_string(c) + " never reached the end of its window");
    }
    uint64_t prefetched = 0;
    uint64_t unique = 0;
    uint64_t upgraded = 0;
    uint64_t shared = 0;
    for (auto& entry : run->arrival) {
      if (entry.second == 3) prefetched++;
      else if (entry.second == 1) unique++;
      else if (entry.second == 2) upgraded++;
      else shared++;
    }
    uint64_t lines = run->dest_owner.size();
    uint64_t arrived = run->arrival.size();
    uint64_t ordered = unique + upgraded;
    h.figure = fixed(lowest, 3) + " stores a cycle (cores " + each + "), home latency " + std::to_string(kCopyLatency) +
               "; " + std::to_string(lines) + " stream lines, first owned by ReadUniquePrefetch " +
               std::to_string(prefetched) + ", by ordered request " + std::to_string(ordered) + " (ReadUnique " +
               std::to_string(unique) + ", Upgrade " + std::to_string(upgraded) + "), by ReadShared " +
               std::to_string(shared) + ", never " + std::to_string(lines - arrived);
    if (arrived != lines) h.fail("stream lines never installed in E: " + h.figure);
    if (2 * ordered > arrived) h.fail("most stream lines arrived by ordered request: " + h.figure);
  };
  return config;
}

// fills with dirty victims while every ordinary write-back buffer waits for a go-ahead

uint64_t fill_line(int core, int set, int index, bool for_load) {
  return kFillBase + kFillCoreStride * static_cast<uint64_t>(core) + (for_load ? kFillLoadOffset : 0) +
         static_cast<uint64_t>(set) + static_cast<uint64_t>(kL1Sets) * static_cast<uint64_t>(index);
}

TestConfig fill_no_wb_buffer(const std::string& name, uint64_t seed) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 10000;
  config.max_cycles = 150000;
  config.setup = [](Harness& h) {
    fixed_latency(h, kFillLatency);
    h.home.config.filter_ways = 32;

    // go-aheads of cores 0 and 1 wait while the other one owes a CompAck
    h.home.config.goahead_behind_ack = {{0, 1}, {1, 0}};
    for (int c = 0; c < 2; ++c) {
      std::vector<Instr> body;
      for (int round = 0; round < kFillLinesPerSet / kFillRoundLines; ++round) {
        for (bool for_load : {false, true})
          for (int k = 0; k < kFillRoundLines; ++k)
            for (int set = 0; set < kFillSets; ++set) {
              int index = round * kFillRoundLines + k;
              uint64_t line = fill_line(c, set, index, for_load);
              h.checker.add_lines(Pool::Private, {line});
              h.checker.private_owner[line] = c;
              uint64_t addr = (line << 6) + 8 * static_cast<uint64_t>(round % 8);
              body.push_back(for_load ? load(addr) : store(addr, 3, line * 8 + static_cast<uint64_t>(round)));
            }
      }
      h.cores[c].generator = repeat(body, 100000);
    }

    // store buffering between cores 2 and 3
    uint64_t x = kPresentBase + 0x40;
    uint64_t y = kPresentBase + 0x45;
    h.checker.add_lines(Pool::Shared, {x, y});
    h.cores[2].generator = repeat({store(x << 6), load(y << 6)}, 100000);
    h.cores[3].generator = repeat({store(y << 6), load(x << 6)}, 100000);
  };
  config.finish = [](Harness& h) {
    size_t ordinary = kWbBuffers - 1;
    h.figure = "go-aheads held " + std::to_string(h.home.goaheads_held) + ", ordinary write-back buffers busy at most " +
               std::to_string(h.home.ports[0].most_ordinary_writebacks) + " and " +
               std::to_string(h.home.ports[1].most_ordinary_writebacks) + " of " + std::to_string(ordinary) +
               ", notices " + std::to_string(h.cores[0].counters.notices) + " and " +
               std::to_string(h.cores[1].counters.notices);
    if (h.home.goaheads_held == 0) h.fail("no go-ahead was held: " + h.figure);
    for (int c = 0; c < 2; ++c)
      if (h.home.ports[c].most_ordinary_writebacks < ordinary)
        h.fail("core " + std::to_string(c) + " never had every ordinary write-back buffer busy: " + h.figure);
  };
  return config;
}

// a grant for a line that the block still holds

TestConfig fill_line_present(const std::string& name, uint64_t seed) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = 15000;
  config.max_cycles = 150000;
  config.setup = [](Harness& h) {
    std::vector<uint64_t> lines;
    for (int i = 0; i < 4; ++i) lines.push_back(kPresentBase + 3 * static_cast<uint64_t>(i));
    h.checker.add_lines(Pool::Shared, lines);
    uint64_t a = lines[0] << 6;
    uint64_t b = lines[1] << 6;
    uint64_t c = lines[2] << 6;
    uint64_t d = lines[3] << 6;

    // core 0 builds groups and loads the other words of their lines while the locks run
    h.cores[0].generator = repeat({store(a), store(b), store(a + 8), load(b + 32), load(a + 40), store(c), load(c + 48),
                                   store(b + 8), load(d + 56), store(d)},
                                  100000);
    h.cores[0].load_port_rate = 1.0;

    // cores 1 and 2 take the lines away, core 3 keeps shared copies
    h.cores[1].generator = repeat({store(a + 16), store(c + 16), load(b + 16)}, 100000);
    h.cores[2].generator = repeat({store(b + 24), store(d + 24), load(a + 24)}, 100000);
    h.cores[3].generator = repeat({load(a), load(b + 8), load(c), load(d + 8)}, 100000);
    h.home.config.grant_shared_rate = 0.5;
    h.home.config.min_latency = 4;
    h.home.config.max_latency = 24;
  };
  config.finish = [](Harness& h) {
    uint64_t found = 0;
    std::string each;
    for (int c = 0; c < kCores; ++c) {
      found += h.home.ports[c].fills_to_present_line;
      each += (c ? " " : "") + std::to_string(h.home.ports[c].fills_to_present_line);
    }
    std::string kinds;
    for (auto& entry : h.cover)
      if (entry.first.rfind("fill to a line already present, ", 0) == 0)
        kinds += (kinds.empty() ? "" : ", ") + entry.first.substr(32) + " " + std::to_string(entry.second);
    h.figure = "grants to a line the block still held " + std::to_string(found) + " (cores " + each + ")" +
               (kinds.empty() ? "" : "; " + kinds);
    if (found == 0) h.fail("no grant reached a line that the block still held: " + h.figure);
  };
  return config;
}

}  // namespace

std::vector<TestCase> path_tests() {
  std::vector<TestCase> tests;
  tests.push_back({"copy_stream_cold", 61, [] { return copy_stream_cold("copy_stream_cold", 61); }});
  tests.push_back({"fill_no_wb_buffer", 62, [] { return fill_no_wb_buffer("fill_no_wb_buffer", 62); }});
  tests.push_back({"fill_line_present", 63, [] { return fill_line_present("fill_line_present", 63); }});
  for (TestCase& test : lock_tests()) tests.push_back(test);
  return tests;
}
