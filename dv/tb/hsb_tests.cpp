#include <memory>

#include "hsb_tb.h"

std::vector<TestCase> snoop_stall_tests();
std::vector<TestCase> spec_l2_tests();

namespace {

constexpr uint64_t kModulus = static_cast<uint64_t>(kL1Sets) * kL1Ways;
constexpr uint64_t kSharedBase = 0x10000;
constexpr uint64_t kPrivateBase = 0x20000;
constexpr uint64_t kAmoBase = 0x30000;

Instr amo(int op, uint64_t addr, int size, uint64_t operand) {
  Instr instr;
  instr.kind = Kind::Amo;
  instr.amo_op = op;
  instr.addr = addr;
  instr.size = size;
  instr.data = operand;
  return instr;
}

// address pools and random traffic
struct Traffic {
  std::vector<uint64_t> shared;
  std::vector<uint64_t> amo;
  std::array<std::vector<uint64_t>, kCores> own;
  double load_rate = 0.45;
  double fence_rate = 0.01;
  double amo_rate = 0.01;
  double shared_rate = 0.5;
  double burst_rate = 0.04;
  int max_delay = 8;
  std::array<int, kCores> burst_left{};
  std::array<std::vector<uint64_t>, kCores> burst_lines;
  std::array<int, kCores> burst_step{};
};

uint64_t random_mask_data(Random& rng, int size) {
  uint64_t v = rng.next();
  return size == 3 ? v : (v & ((1ull << (8 << size)) - 1));
}

Generator random_generator(Harness* h, std::shared_ptr<Traffic> t) {
  return [h, t](int core, Instr& out) {
    Random& rng = h->cores[core].rng;
    bool use_shared = !t->shared.empty() && (t->own[core].empty() || rng.chance(t->shared_rate));
    const std::vector<uint64_t>& lines = use_shared ? t->shared : t->own[core];
    if (lines.empty()) return false;

    // bursts of 8-byte stores cycling over a few lines build merges and groups
    if (t->burst_left[core] == 0 && rng.chance(t->burst_rate)) {
      t->burst_lines[core].clear();
      int count = rng.range(1, 4);
      for (int i = 0; i < count; ++i) t->burst_lines[core].push_back(lines[rng.below(lines.size())]);
      t->burst_left[core] = rng.range(4, 24);
      t->burst_step[core] = 0;
    }
    if (t->burst_left[core] > 0) {
      t->burst_left[core]--;
      auto& burst = t->burst_lines[core];
      int step = t->burst_step[core]++;
      uint64_t line = burst[static_cast<size_t>(step) % burst.size()];
      out = store((line << 6) + 8 * static_cast<uint64_t>((step / burst.size()) % 8), 3, rng.next());
      out.sta_delay = rng.range(0, t->max_delay);
      out.std_delay = rng.range(0, t->max_delay);
      return true;
    }

    double pick = rng.next() / 18446744073709551616.0;
    uint64_t line = lines[rng.below(lines.size())];
    if (pick < t->fence_rate) {
      out = fence();
      return true;
    }
    pick -= t->fence_rate;
    if (pick < t->amo_rate) {
      if (!t->amo.empty() && rng.chance(0.5)) {
        out = amo(1, (t->amo[rng.below(t->amo.size())] << 6) + 8 * rng.below(2), 3, 1);
      } else if (!t->own[core].empty()) {
        uint64_t own_line = t->own[core][rng.below(t->own[core].size())];
        int size = rng.chance(0.5) ? 2 : 3;
        out = amo(rng.range(0, 8), (own_line << 6) + (rng.below(64) & ~((1ull << size) - 1)), size, rng.next());
      } else {
        out = fence();
      }
      out.sta_delay = rng.range(0, t->max_delay);
      out.std_delay = rng.range(0, t->max_delay);
      return true;
    }
    pick -= t->amo_rate;
    int size = use_shared ? (rng.chance(0.6) ? 3 : rng.range(0, 2)) : rng.range(0, 3);
    uint64_t addr = (line << 6) + (rng.below(64) & ~((1ull << size) - 1));
    if (pick < t->load_rate) {
      out = load(addr, size);
      out.issue_delay = rng.chance(0.2) ? rng.range(0, 10) : 0;
      return true;
    }
    if (use_shared) {
      size = 3;
      addr &= ~7ull;
    }
    out = store(addr, size, random_mask_data(rng, size));
    out.sta_delay = rng.range(0, t->max_delay);
    out.std_delay = rng.range(0, t->max_delay);
    return true;
  };
}

// shared lines with rank ties and set conflicts, private lines spread over the sets
std::shared_ptr<Traffic> standard_pools(Harness& h, int shared_lines = 12, int private_lines = 48) {
  auto t = std::make_shared<Traffic>();
  for (int i = 0; i < shared_lines; ++i) {
    uint64_t line = kSharedBase + static_cast<uint64_t>(i % 4) + kModulus * static_cast<uint64_t>(i / 4) +
                    (i >= 8 ? 37 * static_cast<uint64_t>(i) : 0);
    t->shared.push_back(line);
  }
  for (int c = 0; c < kCores; ++c)
    for (int i = 0; i < private_lines; ++i) {
      uint64_t line = kPrivateBase + static_cast<uint64_t>(c) * 0x1000 + static_cast<uint64_t>(i) * 3 +
                      (i % 5 == 0 ? static_cast<uint64_t>(kL1Sets) * static_cast<uint64_t>(i) : 0);
      t->own[c].push_back(line);
      h.checker.private_owner[line] = c;
    }
  t->amo.push_back(kAmoBase);
  h.checker.add_lines(Pool::Shared, t->shared);
  for (int c = 0; c < kCores; ++c) h.checker.add_lines(Pool::Private, t->own[c]);
  h.checker.add_lines(Pool::Amo, t->amo);
  h.home.config.snoop_lines = t->shared;
  for (int c = 0; c < kCores; ++c)
    h.home.config.snoop_lines.insert(h.home.config.snoop_lines.end(), t->own[c].begin(), t->own[c].begin() + 4);
  return t;
}

void use_random(Harness& h, std::shared_ptr<Traffic> t, double flush_rate) {
  for (int c = 0; c < kCores; ++c) {
    h.cores[c].generator = random_generator(&h, t);
    h.cores[c].flush_rate = flush_rate;
  }
}

// repeating script per core
Generator loop_generator(std::vector<Instr> body, int repeats) {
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

void require_cover(Harness& h, const std::string& key, const std::string& what) {
  if (h.cover[key] == 0) h.fail("cover point not reached: " + what);
}

uint32_t reg(Harness& h, int core, uint32_t offset) { return h.regs[core][(offset >> 2) & 31]; }

TestConfig base(const std::string& name, uint64_t seed, uint64_t cycles) {
  TestConfig config;
  config.name = name;
  config.seed = seed;
  config.stimulus_cycles = cycles;
  config.max_cycles = cycles * 6 + 60000;
  return config;
}

TestConfig random_test(const std::string& name, uint64_t seed, uint64_t cycles) {
  TestConfig config = base(name, seed, cycles);
  config.setup = [](Harness& h) {
    auto t = standard_pools(h);
    use_random(h, t, 0.02);
    h.home.config.snoop_rate = 0.02;
  };
  config.finish = [](Harness& h) {
    uint64_t merges = 0;
    uint64_t flushes = 0;
    for (int c = 0; c < kCores; ++c) {
      merges += reg(h, c, 0x44);
      flushes += h.cores[c].counters.flushes;
    }
    h.note("merges " + std::to_string(merges) + ", flushes " + std::to_string(flushes) + ", loads checked in the graph " +
           std::to_string(h.checker.checked_loads) + ", private loads " + std::to_string(h.checker.private_loads));
  };
  return config;
}

// random traffic without amos and with more store bursts, for the coalescing modes
void mode_traffic(Harness& h) {
  auto t = standard_pools(h);
  t->amo_rate = 0.0;
  t->burst_rate = 0.08;
  use_random(h, t, 0.02);
  h.home.config.snoop_rate = 0.02;
}

// dr5: core 1 keeps lines L locked while its group waits for a stolen line g of higher rank.
// cores 0 and 3 fail their lock on a stolen line f of lower rank, so they prefetch L while
// core 1 holds them, and load core 1's words of L so that the loads join the prefetches.
TestConfig nack_replay_test(const std::string& name, uint64_t seed) {
  TestConfig config = base(name, seed, 12000);
  config.setup = [](Harness& h) {
    constexpr int kLocked = 4;
    uint64_t f = kSharedBase + 0x500;
    uint64_t g = kSharedBase + 0x50c;
    std::vector<uint64_t> locked;
    for (int i = 0; i < kLocked; ++i) locked.push_back(f + 1 + static_cast<uint64_t>(i));
    std::vector<uint64_t> all = locked;
    all.push_back(f);
    all.push_back(g);
    h.checker.add_lines(Pool::Shared, all);

    std::vector<Instr> holder;
    for (uint64_t word = 0; word < 2; ++word) {
      for (uint64_t line : locked) holder.push_back(store((line << 6) + 8 * word));
      holder.push_back(store((g << 6) + 8 * word));
    }
    h.cores[1].generator = loop_generator(holder, 100000);

    h.cores[2].generator = loop_generator({store((g << 6) + 16), store((f << 6) + 16), load((g << 6) + 40)}, 100000);

    for (int c : {0, 3}) {
      uint64_t offset = c == 0 ? 24 : 32;
      std::vector<Instr> prefetcher = {store((f << 6) + offset)};
      for (uint64_t line : locked) prefetcher.push_back(store((line << 6) + offset));
      prefetcher.push_back(store((f << 6) + offset + 16));
      // staggered loads keep issuing while a full store queue holds up dispatch
      for (int pass = 0; pass < 3; ++pass)
        for (int i = 0; i < kLocked; ++i) {
          prefetcher.push_back(load((locked[static_cast<size_t>(i)] << 6) + 8 * static_cast<uint64_t>(pass % 2)));
          prefetcher.back().issue_delay = 9 * (pass * kLocked + i);
        }
      h.cores[c].generator = loop_generator(prefetcher, 100000);
      h.cores[c].load_port_rate = 1.0;
    }

    h.home.config.min_latency = 8;
    h.home.config.max_latency = 24;
  };
  config.finish = [](Harness& h) {
    h.note("prefetches " + std::to_string(h.cover["request opcode 3"]) + ", nacked " +
           std::to_string(h.cover["prefetch nacked"]) + ", loads replayed after a nack " +
           std::to_string(h.cover["load waiting on a nacked prefetch replayed"]));
    require_cover(h, "prefetch nacked", "ReadUniquePrefetch nacked");
    require_cover(h, "load waiting on a nacked prefetch replayed", "load waiting on a nacked prefetch replayed");
  };
  return config;
}

}  // namespace

std::vector<TestCase> fill_keep_tests();
std::vector<TestCase> grant_state_tests();
std::vector<TestCase> take_tests();

std::vector<TestCase> all_tests() {
  std::vector<TestCase> tests;

  // random traffic
  for (uint64_t seed : {1ull, 2ull, 3ull}) {
    std::string name = "random_mixed_" + std::to_string(seed);
    tests.push_back({name, seed, [name, seed] { return random_test(name, seed, 12000); }});
  }
  tests.push_back({"random_no_amo", 4, [] {
                     TestConfig config = random_test("random_no_amo", 4, 12000);
                     auto setup = config.setup;
                     config.setup = [setup](Harness& h) {
                       setup(h);
                       auto t = standard_pools(h);
                       t->amo_rate = 0.0;
                       use_random(h, t, 0.02);
                     };
                     return config;
                   }});
  tests.push_back({"random_stall_heavy", 11, [] {
                     TestConfig config = random_test("random_stall_heavy", 11, 8000);
                     auto setup = config.setup;
                     config.setup = [setup](Harness& h) {
                       setup(h);
                       h.home.config.req_ready = 0.3;
                       h.home.config.srsp_ready = 0.3;
                       h.home.config.wdat_ready = 0.3;
                       h.home.config.valid_gap = 0.6;
                       h.home.config.max_latency = 40;
                     };
                     return config;
                   }});

  // a, b, c: c shares a's line and must never be seen without b
  tests.push_back({"abc_pattern", 21, [] {
                     TestConfig config = base("abc_pattern", 21, 10000);
                     config.setup = [](Harness& h) {
                       uint64_t line_a = kSharedBase;
                       uint64_t line_b = kSharedBase + 5;
                       h.checker.add_lines(Pool::Shared, {line_a, line_b});
                       h.home.config.snoop_lines = {line_a, line_b};
                       h.home.config.snoop_rate = 0.01;
                       h.cores[0].generator = loop_generator(
                           {store(line_a << 6), store(line_b << 6), store((line_a << 6) + 8)}, 100000);
                       for (int c = 1; c < kCores; ++c)
                         h.cores[c].generator = loop_generator({load((line_a << 6) + 8), load(line_b << 6)}, 100000);
                     };
                     return config;
                   }});

  // two groups over the same lines in opposite order
  tests.push_back({"opposite_groups", 22, [] {
                     TestConfig config = base("opposite_groups", 22, 10000);
                     config.setup = [](Harness& h) {
                       uint64_t x = kSharedBase + 2;
                       uint64_t y = kSharedBase + 9;
                       h.checker.add_lines(Pool::Shared, {x, y});
                       h.cores[0].generator = loop_generator({store(x << 6), store(y << 6), store((x << 6) + 8)}, 100000);
                       h.cores[1].generator = loop_generator({store(y << 6), store(x << 6), store((y << 6) + 8)}, 100000);
                       for (int c = 2; c < kCores; ++c)
                         h.cores[c].generator = loop_generator({load(x << 6), load(y << 6), load((x << 6) + 8)}, 100000);
                     };
                     return config;
                   }});

  // partial overlap of a coalesced sb entry and an older queued store
  tests.push_back({"partial_overlap", 23, [] {
                     TestConfig config = base("partial_overlap", 23, 6000);
                     config.setup = [](Harness& h) {
                       uint64_t line = kPrivateBase + 7;
                       h.checker.add_lines(Pool::Private, {line});
                       h.checker.private_owner[line] = 0;
                       uint64_t a = line << 6;
                       Instr late = store(a + 4, 2, 0x11223344);
                       late.std_delay = 25;
                       Instr late_half = store(a + 8, 1, 0x5566);
                       late_half.sta_delay = 2;
                       late_half.std_delay = 30;
                       Instr wide = store(a, 3, 0x0102030405060708ull);
                       Instr byte = store(a + 3, 0, 0x99);
                       h.cores[0].generator = loop_generator(
                           {wide, byte, late, load(a, 3), load(a + 2, 1), late_half, load(a + 8, 3), load(a + 8, 2),
                            store(a + 16, 3, 0xabcdef), load(a + 16, 2), load(a + 12, 2)},
                           100000);
                       h.cores[0].load_port_rate = 1.0;
                     };
                     config.active_cores = 0x1;
                     config.finish = [](Harness& h) {
                       if (h.cores[0].counters.replay[1] == 0) h.fail("no load replayed on partial cover");
                       if (h.cores[0].counters.replay[2] == 0) h.fail("no load replayed on data pending");
                     };
                     return config;
                   }});

  // partial cover of a load by a lone buffered byte and an older queued store without data
  tests.push_back({"partial_queue_and_buffer", 25, [] {
                     TestConfig config = base("partial_queue_and_buffer", 25, 6000);
                     config.setup = [](Harness& h) {
                       uint64_t line = kPrivateBase + 9;
                       h.checker.add_lines(Pool::Private, {line});
                       h.checker.private_owner[line] = 0;
                       uint64_t a = line << 6;
                       Instr late = store(a + 4, 2, 0x11223344);
                       late.std_delay = 25;
                       h.cores[0].generator =
                           loop_generator({fence(), store(a + 3, 0, 0x77), late, load(a, 3)}, 100000);
                       h.cores[0].load_port_rate = 1.0;
                     };
                     config.active_cores = 0x1;
                     config.finish = [](Harness& h) {
                       if (h.cores[0].counters.replay[2] == 0) h.fail("no load replayed on data pending");
                     };
                     return config;
                   }});

  // fences against store-buffer reordering
  tests.push_back({"fences", 24, [] {
                     TestConfig config = base("fences", 24, 10000);
                     config.setup = [](Harness& h) {
                       uint64_t x = kSharedBase + 1;
                       uint64_t y = kSharedBase + 3 + kModulus;
                       h.checker.add_lines(Pool::Shared, {x, y});
                       h.cores[0].generator = loop_generator({store(x << 6), fence(), load(y << 6)}, 100000);
                       h.cores[1].generator = loop_generator({store(y << 6), fence(), load(x << 6)}, 100000);
                       h.cores[2].generator = loop_generator({store((x << 6) + 8), store((y << 6) + 8), fence()}, 100000);
                       h.cores[3].generator = loop_generator({load((y << 6) + 8), fence(), load((x << 6) + 8)}, 100000);
                     };
                     config.finish = [](Harness& h) {
                       for (int c = 0; c < kCores; ++c)
                         if (h.cores[c].counters.fences == 0) h.fail("core " + std::to_string(c) + " committed no fence");
                     };
                     return config;
                   }});

  // every amo op in both sizes, younger loads and stores waiting
  for (const char* variant : {"amo_ops", "dr12_amo_commit"}) {
    std::string name = variant;
    bool busy = name == "dr12_amo_commit";
    tests.push_back({name, busy ? 25ull : 26ull, [name, busy] {
                       TestConfig config = base(name, busy ? 25 : 26, 6000);
                       config.setup = [busy](Harness& h) {
                         std::vector<Instr> body;
                         uint64_t line = kPrivateBase + 11;
                         h.checker.add_lines(Pool::Private, {line, line + 1});
                         h.checker.private_owner[line] = 0;
                         h.checker.private_owner[line + 1] = 0;
                         uint64_t a = line << 6;
                         for (int op = 0; op <= 8; ++op)
                           for (int size = 2; size <= 3; ++size) {
                             uint64_t target = a + (size == 2 ? 4 : 8) * static_cast<uint64_t>(op % 4);
                             body.push_back(store(target, size, 0x8000000180000001ull * static_cast<uint64_t>(op + 3)));
                             Instr atomic = amo(op, target, size, 0x7ffffffe00000005ull ^ static_cast<uint64_t>(op * 977));
                             atomic.sta_delay = busy ? 10 : 0;
                             body.push_back(atomic);
                             body.push_back(load(target, size));
                             body.push_back(store((line + 1) << 6, 3, static_cast<uint64_t>(op * 5 + size)));
                             body.push_back(load((line + 1) << 6, 3));
                             if (busy) body.push_back(load(target, 0));
                           }
                         h.cores[0].generator = loop_generator(body, 20);
                         if (busy) {
                           auto t = standard_pools(h, 8, 16);
                           for (int c = 1; c < kCores; ++c) h.cores[c].generator = random_generator(&h, t);
                         }
                       };
                       if (!busy) config.active_cores = 0x1;
                       config.finish = [](Harness& h) {
                         if (h.cores[0].counters.amos == 0) h.fail("no amo retired");
                         if (h.cores[0].counters.replay[4] == 0) h.fail("no load replayed behind an amo");
                       };
                       return config;
                     }});
  }

  // a load younger than an amo to the same address gets the amo's result
  tests.push_back({"amo_then_load", 27, [] {
                     TestConfig config = base("amo_then_load", 27, 5000);
                     config.setup = [](Harness& h) {
                       uint64_t line = kPrivateBase + 13;
                       h.checker.add_lines(Pool::Private, {line});
                       h.checker.private_owner[line] = 0;
                       uint64_t a = line << 6;
                       h.cores[0].generator =
                           loop_generator({amo(1, a, 3, 3), load(a, 3), amo(0, a + 8, 2, 0x1234), load(a + 8, 2),
                                           load(a + 8, 3), amo(8, a, 3, 0x10), load(a + 4, 2)},
                                          100000);
                       h.cores[0].load_port_rate = 1.0;
                     };
                     config.active_cores = 0x1;
                     return config;
                   }});

  // a load while an older store has no address
  tests.push_back({"store_address_unknown", 28, [] {
                     TestConfig config = base("store_address_unknown", 28, 5000);
                     config.setup = [](Harness& h) {
                       uint64_t line = kPrivateBase + 17;
                       h.checker.add_lines(Pool::Private, {line});
                       h.checker.private_owner[line] = 0;
                       uint64_t a = line << 6;
                       Instr late = store(a, 3, 0x5a5a5a5a00000000ull);
                       late.sta_delay = 30;
                       Instr late_byte = store(a + 9, 0, 0x77);
                       late_byte.sta_delay = 20;
                       h.cores[0].generator = loop_generator(
                           {late, load(a, 3), load(a + 4, 2), late_byte, load(a + 8, 3), store(a, 3, 0x1111)}, 100000);
                       h.cores[0].load_port_rate = 1.0;
                     };
                     config.active_cores = 0x1;
                     config.finish = [](Harness& h) {
                       if (h.cores[0].counters.replay[3] == 0) h.fail("no load replayed with address unknown");
                     };
                     return config;
                   }});

  // snoops invalidate lines under loads in flight
  tests.push_back({"snoop_during_load", 29, [] {
                     TestConfig config = base("snoop_during_load", 29, 10000);
                     config.setup = [](Harness& h) {
                       uint64_t data = kSharedBase + 4;
                       uint64_t flag = kSharedBase + 6;
                       h.checker.add_lines(Pool::Shared, {data, flag});
                       h.home.config.snoop_lines = {data, flag};
                       h.home.config.snoop_rate = 0.3;
                       h.cores[1].generator = loop_generator({store(data << 6), store(flag << 6)}, 100000);
                       h.cores[0].generator = loop_generator({load(flag << 6), load(data << 6)}, 100000);
                       h.cores[2].generator = loop_generator({load(flag << 6), load((data << 6) + 8, 2), load(data << 6)}, 100000);
                     };
                     config.active_cores = 0x7;
                     config.finish = [](Harness& h) {
                       uint64_t notices = 0;
                       for (Core& core : h.cores) notices += core.counters.notices;
                       if (notices == 0) h.fail("no load-queue notice seen");
                     };
                     return config;
                   }});

  // dr1: rank tie reached by a merge into a later entry
  tests.push_back({"dr1_rank_tie", 31, [] {
                     TestConfig config = base("dr1_rank_tie", 31, 10000);
                     config.setup = [](Harness& h) {
                       uint64_t p = kSharedBase + 0x100;
                       uint64_t q = kSharedBase + 0x107;
                       uint64_t r = p + kModulus;
                       h.checker.add_lines(Pool::Shared, {p, q, r});
                       h.cores[0].generator = loop_generator(
                           {store(p << 6), store(q << 6), store((p << 6) + 8), store(r << 6), store((q << 6) + 8)}, 100000);
                       h.cores[1].generator = loop_generator(
                           {store(r << 6), store(q << 6), store((r << 6) + 8), store(p << 6), store((q << 6) + 16)}, 100000);
                       for (int c = 2; c < kCores; ++c)
                         h.cores[c].generator = loop_generator({load(q << 6), load(p << 6), load(r << 6)}, 100000);
                     };
                     return config;
                   }});

  // dr2: full parking buffer, next group snooped right after the unlock
  tests.push_back({"dr2_park_full", 32, [] {
                     TestConfig config = base("dr2_park_full", 32, 12000);
                     config.setup = [](Harness& h) {
                       std::vector<uint64_t> lines;
                       for (int i = 0; i < kGroupLines; ++i) lines.push_back(kSharedBase + 0x200 + static_cast<uint64_t>(i));
                       h.checker.add_lines(Pool::Shared, lines);
                       std::vector<Instr> body;
                       for (int pass = 0; pass < 2; ++pass)
                         for (uint64_t line : lines) body.push_back(store((line << 6) + 8 * static_cast<uint64_t>(pass)));
                       h.cores[0].generator = loop_generator(body, 100000);
                       for (int c = 1; c < kCores; ++c) {
                         std::vector<Instr> reads;
                         for (size_t i = 0; i < lines.size(); ++i)
                           reads.push_back(c == 3 && i % 4 == 0 ? store((lines[i] << 6) + 16) : load(lines[(i * 5 + static_cast<size_t>(c)) % lines.size()] << 6));
                         h.cores[c].generator = loop_generator(reads, 100000);
                       }
                       h.home.config.srsp_ready = 1.0;
                       h.home.config.wdat_ready = 1.0;
                     };
                     config.finish = [](Harness& h) {
                       if (reg(h, 0, 0x054) == 0) h.fail("no snoop parked at core 0");
                     };
                     return config;
                   }});

  // a group of GROUP_LINES lines that fills every way of one set, with its top line granted late
  tests.push_back({"park_full_locked_set", 30, [] {
                     TestConfig config = base("park_full_locked_set", 30, 12000);
                     config.setup = [](Harness& h) {
                       const uint64_t modulus = uint64_t{1} << h.boot_cap();
                       const uint64_t first = 0xa0000;
                       std::vector<uint64_t> group;
                       for (int k = 0; k < kL1Ways; ++k) group.push_back(first + static_cast<uint64_t>(k) * kL1Sets);
                       for (int j = 1; static_cast<int>(group.size()) < kGroupLines - 1; ++j)
                         group.push_back(first + static_cast<uint64_t>(j));
                       if (kGroupLines > kL1Ways) group.push_back(first + modulus - 1);
                       // a second group over eight more lines of the set, whose first store conflicts in rank
                       std::vector<uint64_t> next;
                       for (int k = kL1Ways; k < 2 * kL1Ways; ++k) next.push_back(first + static_cast<uint64_t>(k) * kL1Sets);
                       std::vector<uint64_t> loaded;
                       for (int k = 2 * kL1Ways; k < 2 * kL1Ways + 2; ++k) loaded.push_back(first + static_cast<uint64_t>(k) * kL1Sets);
                       std::vector<uint64_t> all = group;
                       all.insert(all.end(), next.begin(), next.end());
                       all.insert(all.end(), loaded.begin(), loaded.end());
                       h.checker.add_lines(Pool::Shared, all);

                       // loads of two more lines of the set compete for its ways
                       std::vector<Instr> body;
                       for (const std::vector<uint64_t>* lines : {&group, &next}) {
                         for (int pass = 0; pass < 2; ++pass)
                           for (uint64_t line : *lines) body.push_back(store((line << 6) + 8 * static_cast<uint64_t>(pass)));
                         for (uint64_t line : loaded) body.push_back(load(line << 6));
                       }
                       h.cores[0].generator = loop_generator(body, 100000);

                       // snoops on every line of the group keep the parking slots of the locked ones busy
                       h.home.config.snoop_lines = group;
                       h.home.config.storm_lines[0] = group;
                       h.home.config.snoop_storm = true;
                       h.home.config.storm_core = 0;
                       h.home.config.slow_lines = {group.back()};
                       h.home.config.slow_extra = 80;
                       h.home.config.min_latency = 1;
                       h.home.config.max_latency = 2;
                     };
                     config.active_cores = 0x1;
                     config.finish = [](Harness& h) {
                       if (reg(h, 0, 0x054) == 0) h.fail("no snoop parked at core 0");
                     };
                     return config;
                   }});

  // dr3: lock op on a shared copy races a remote store
  tests.push_back({"dr3_merge_race", 33, [] {
                     TestConfig config = base("dr3_merge_race", 33, 10000);
                     config.setup = [](Harness& h) {
                       uint64_t x = kSharedBase + 0x300;
                       uint64_t z = kSharedBase + 0x305;
                       h.checker.add_lines(Pool::Shared, {x, z});
                       h.home.config.grant_shared_rate = 0.9;
                       h.cores[0].generator =
                           loop_generator({load(x << 6), store(x << 6), store(z << 6), store((x << 6) + 16)}, 100000);
                       h.cores[1].generator = loop_generator({store((x << 6) + 8), load(x << 6)}, 100000);
                       h.cores[2].generator = loop_generator({load(x << 6), load(z << 6)}, 100000);
                     };
                     config.active_cores = 0x7;
                     return config;
                   }});

  // dr4: set filled by loads while an upgrade waits for its grant
  tests.push_back({"dr4_upgrade_pin", 34, [] {
                     TestConfig config = base("dr4_upgrade_pin", 34, 10000);
                     config.setup = [](Harness& h) {
                       uint64_t x = kSharedBase + 0x400;
                       h.checker.add_lines(Pool::Shared, {x});
                       std::vector<uint64_t> fillers;
                       for (int i = 1; i <= 12; ++i) fillers.push_back(x + static_cast<uint64_t>(kL1Sets) * static_cast<uint64_t>(i));
                       h.checker.add_lines(Pool::Private, fillers);
                       for (uint64_t line : fillers) h.checker.private_owner[line] = 0;
                       h.home.config.grant_shared_rate = 1.0;
                       h.home.config.upgrade_extra_delay = 150;
                       std::vector<Instr> body = {load(x << 6), store(x << 6)};
                       for (uint64_t line : fillers) body.push_back(load(line << 6));
                       body.push_back(load((x << 6) + 8));
                       h.cores[0].generator = loop_generator(body, 100000);
                       h.cores[1].generator = loop_generator({load(x << 6), load((x << 6) + 8)}, 100000);
                     };
                     config.active_cores = 0x3;
                     config.finish = [](Harness& h) { require_cover(h, "upgrade dataless", "dataless upgrade grant"); };
                     return config;
                   }});

  // dr5: loads joined to a prefetch that is nacked
  for (const auto& run : std::vector<std::pair<std::string, uint64_t>>{{"dr5_nack_replay", 35}, {"dr5_nack_replay_2", 5}}) {
    std::string name = run.first;
    uint64_t seed = run.second;
    tests.push_back({name, seed, [name, seed] { return nack_replay_test(name, seed); }});
  }

  // dr6: firmware cap procedure and narrow mode after a reset alone
  tests.push_back({"dr6_firmware_cap", 36, [] {
                     TestConfig config = random_test("dr6_firmware_cap", 36, 10000);
                     ResetEvent event;
                     event.cycle = 4000;
                     event.cores = 0x4;
                     config.resets.push_back(event);
                     auto setup = config.setup;
                     config.setup = [setup](Harness& h) {
                       setup(h);
                       h.home.config.filter_sets = 256;
                       h.home.config.filter_ways = 16;
                     };
                     config.on_release = [](Harness& h, int core) {
                       Firmware& fw = h.firmware[core];
                       fw.read(0x020, 0x4, 0xf);
                       fw.read(0x014, 0xff, 0xffffffffu);
                       fw.read(0x024, 0, 0xffffffffu);
                       fw.write(0x018, 3, true);
                       fw.write(0x018, 8);
                       fw.wait_done();
                       fw.read(0x020, 0x806, 0xf0f);
                       fw.read(0x024, 1, 0xffffffffu);
                       fw.write(0x01c, 1);
                       fw.read(0x020, 0x802, 0xf0f);
                       h.cover["firmware procedure after reset"]++;
                     };
                     config.finish = [](Harness& h) {
                       require_cover(h, "firmware procedure after reset", "firmware procedure after a reset alone");
                     };
                     return config;
                   }});

  // dr7: reset of a block holding parked snoops
  tests.push_back({"dr7_reset_parked", 37, [] {
                     TestConfig config = base("dr7_reset_parked", 37, 12000);
                     config.setup = [](Harness& h) {
                       std::vector<uint64_t> lines;
                       for (int i = 0; i < 8; ++i) lines.push_back(kSharedBase + 0x600 + static_cast<uint64_t>(i));
                       h.checker.add_lines(Pool::Shared, lines);
                       std::vector<Instr> body;
                       for (int pass = 0; pass < 2; ++pass)
                         for (uint64_t line : lines) body.push_back(store((line << 6) + 8 * static_cast<uint64_t>(pass)));
                       h.cores[1].generator = loop_generator(body, 100000);
                       for (int c : {0, 2, 3}) {
                         std::vector<Instr> other;
                         for (uint64_t line : lines) other.push_back(c == 3 ? store((line << 6) + 24) : load(line << 6));
                         h.cores[c].generator = loop_generator(other, 100000);
                       }
                       for (int c = 0; c < kCores; ++c) {
                         h.cores[c].inject.push_back(store((lines[0] << 6) + 32));
                         h.cores[c].inject.push_back(load(lines[1] << 6));
                       }
                     };
                     for (uint64_t at : {3000ull, 5000ull, 7001ull, 9002ull}) {
                       ResetEvent event;
                       event.cycle = at;
                       event.cores = 0x2;
                       event.length = 3;
                       config.resets.push_back(event);
                     }
                     config.every_cycle = [](Harness& h, uint64_t) {
                       if (h.in_reset[1] && h.cores[1].inject.empty()) {
                         h.cores[1].inject.push_back(store((kSharedBase + 0x600) << 6));
                         h.cores[1].inject.push_back(load((kSharedBase + 0x601) << 6));
                       }
                     };
                     config.finish = [](Harness& h) {
                       require_cover(h, "store allocated in the first cycle after reset", "store in the first cycle after reset");
                       require_cover(h, "load issued in the first cycle after reset", "load in the first cycle after reset");
                     };
                     return config;
                   }});

  // dr9: snoops at the highest rate the block accepts
  tests.push_back({"dr9_snoop_rate", 38, [] {
                     TestConfig config = random_test("dr9_snoop_rate", 38, 8000);
                     auto setup = config.setup;
                     config.setup = [setup](Harness& h) {
                       setup(h);
                       h.home.config.snoop_storm = true;
                       h.home.config.storm_core = 0;
                       h.home.config.snoop_rate = 0.0;
                     };
                     auto finish = config.finish;
                     config.finish = [finish](Harness& h) {
                       finish(h);
                       h.note("core 0 answered " + std::to_string(h.home.ports[0].snoops_answered) + " snoops");
                     };
                     return config;
                   }});

  // two groups in one snoop-filter set under the firmware cap
  std::vector<std::pair<std::string, uint64_t>> filter_runs = {
      {"filter_set_cap", 39}, {"filter_set_cap_2", 2}, {"filter_set_cap_3", 6}};
  for (const auto& run : filter_runs) {
    std::string name = run.first;
    uint64_t seed = run.second;
    tests.push_back({name, seed, [name, seed] {
                       TestConfig config = base(name, seed, 10000);
                       config.setup = [](Harness& h) {
                         h.home.config.filter_sets = 16;
                         h.home.config.filter_ways = 2;
                         auto t = std::make_shared<Traffic>();
                         for (int k = 0; k < 6; ++k) {
                           t->shared.push_back(kSharedBase + 3 + 16 * static_cast<uint64_t>(k));
                           t->shared.push_back(kSharedBase + 9 + 16 * static_cast<uint64_t>(k));
                         }
                         t->burst_rate = 0.15;
                         t->load_rate = 0.4;
                         t->amo_rate = 0.0;
                         h.checker.add_lines(Pool::Shared, t->shared);
                         use_random(h, t, 0.0);
                       };
                       config.finish = [](Harness& h) {
                         require_cover(h, "back-invalidation", "snoop-filter back-invalidation");
                       };
                       return config;
                     }});
  }

  // dirty victims on the reserved write-back buffer, lock phases crossing
  tests.push_back({"wb_reserved_cross", 40, [] {
                     TestConfig config = base("wb_reserved_cross", 40, 10000);
                     config.setup = [](Harness& h) {
                       uint64_t sets = static_cast<uint64_t>(kL1Sets);
                       std::vector<uint64_t> group_lines = {0, sets + 1, 1, sets};
                       h.checker.add_lines(Pool::Shared, group_lines);
                       for (int c = 0; c < 2; ++c) {
                         std::vector<Instr> body;
                         for (int i = 2; i < 10; ++i)
                           for (uint64_t set : {0ull, 1ull}) {
                             uint64_t line = 0x40000 + static_cast<uint64_t>(c) * 0x8000 + set + sets * static_cast<uint64_t>(i);
                             h.checker.add_lines(Pool::Private, {line});
                             h.checker.private_owner[line] = c;
                             body.push_back(store(line << 6, 3, line));
                           }
                         if (c == 0) {
                           body.push_back(store(0));
                           body.push_back(store((sets + 1) << 6));
                           body.push_back(store(8));
                         } else {
                           body.push_back(store(1 << 6));
                           body.push_back(store(sets << 6));
                           body.push_back(store((1 << 6) + 8));
                         }
                         h.cores[c].generator = loop_generator(body, 100000);
                       }
                     };
                     config.active_cores = 0x3;
                     return config;
                   }});

  // resets in mid-traffic
  tests.push_back({"reset_all", 41, [] {
                     TestConfig config = random_test("reset_all", 41, 10000);
                     ResetEvent event;
                     event.cycle = 5000;
                     event.cores = 0xf;
                     event.home = true;
                     config.resets.push_back(event);
                     auto setup = config.setup;
                     config.setup = [setup](Harness& h) {
                       setup(h);
                       for (int c = 0; c < kCores; ++c) {
                         h.cores[c].inject.push_back(store((kSharedBase << 6) + 8 * static_cast<uint64_t>(c)));
                         h.cores[c].inject.push_back(load(kSharedBase << 6));
                       }
                     };
                     config.every_cycle = [](Harness& h, uint64_t) {
                       for (int c = 0; c < kCores; ++c)
                         if (h.in_reset[c] && h.cores[c].inject.empty()) {
                           h.cores[c].inject.push_back(store((kSharedBase << 6) + 8 * static_cast<uint64_t>(c)));
                           h.cores[c].inject.push_back(load(kSharedBase << 6));
                         }
                     };
                     config.finish = [](Harness& h) {
                       require_cover(h, "store allocated in the first cycle after reset", "store in the first cycle after reset");
                       require_cover(h, "load issued in the first cycle after reset", "load in the first cycle after reset");
                       require_cover(h, "snoop sent in the first cycle after reset", "snoop in the first cycle after reset");
                     };
                     return config;
                   }});
  tests.push_back({"reset_one", 42, [] {
                     TestConfig config = random_test("reset_one", 42, 10000);
                     for (uint64_t at : {3000ull, 6500ull}) {
                       ResetEvent event;
                       event.cycle = at;
                       event.cores = 0x8;
                       config.resets.push_back(event);
                     }
                     config.every_cycle = [](Harness& h, uint64_t) {
                       if (h.in_reset[3] && h.cores[3].inject.empty()) {
                         h.cores[3].inject.push_back(store((kSharedBase << 6) + 24));
                         h.cores[3].inject.push_back(load((kSharedBase + 1) << 6));
                       }
                     };
                     config.finish = [](Harness& h) {
                       require_cover(h, "store allocated in the first cycle after reset", "store in the first cycle after reset");
                       require_cover(h, "load issued in the first cycle after reset", "load in the first cycle after reset");
                     };
                     return config;
                   }});

  // a block that never gets COMMIT
  tests.push_back({"narrow_mode", 43, [] {
                     TestConfig config = random_test("narrow_mode", 43, 10000);
                     config.commit_mask = 0xe;
                     auto finish = config.finish;
                     config.finish = [finish](Harness& h) {
                       finish(h);
                       uint32_t locks = reg(h, 0, 0x050);
                       uint32_t groups = reg(h, 0, 0x04c);
                       if (locks != groups)
                         h.fail("narrow block took " + std::to_string(locks) + " locks for " + std::to_string(groups) +
                                " groups");
                       if (groups == 0) h.fail("narrow block wrote no group");
                     };
                     return config;
                   }});
  // each coalescing mode alone, then mode changes under traffic
  for (int mode : {0, 1, 2}) {
    std::string name = "mode_" + std::to_string(mode) + "_random";
    uint64_t seed = 44 + static_cast<uint64_t>(mode);
    tests.push_back({name, seed, [name, seed, mode] {
                       TestConfig config = random_test(name, seed, 12000);
                       config.mode = mode;
                       config.setup = mode_traffic;
                       auto finish = config.finish;
                       config.finish = [finish, mode](Harness& h) {
                         finish(h);
                         uint64_t merges = 0;
                         bool wide_group = false;
                         for (int c = 0; c < kCores; ++c) {
                           uint32_t groups = reg(h, c, 0x04c);
                           uint32_t locks = reg(h, c, 0x050);
                           merges += reg(h, c, 0x044);
                           wide_group = wide_group || locks > groups;
                           if (mode != 2 && locks != groups)
                             h.fail("core " + std::to_string(c) + " took " + std::to_string(locks) + " locks for " +
                                    std::to_string(groups) + " groups in mode " + std::to_string(mode));
                         }
                         if (mode == 0 && merges != 0) h.fail(std::to_string(merges) + " merges in mode 0");
                         if (mode != 0 && merges == 0) h.fail("no merge in mode " + std::to_string(mode));
                         if (mode == 2 && !wide_group) h.fail("no group of more than one line in mode 2");
                       };
                       return config;
                     }});
  }
  tests.push_back({"mode_changes", 47, [] {
                     TestConfig config = random_test("mode_changes", 47, 12000);
                     config.setup = mode_traffic;
                     auto current = std::make_shared<std::array<int, kCores>>();
                     current->fill(2);
                     config.every_cycle = [current](Harness& h, uint64_t cycle) {
                       if (cycle < 600 || cycle > 12000 || cycle % 300 != 0) return;
                       for (int c = 0; c < kCores; ++c) {
                         if (!h.firmware[c].idle() || h.rng.chance(0.3)) continue;
                         int from = (*current)[c];
                         int to = (from + 1 + static_cast<int>(h.rng.below(2))) % 3;
                         h.firmware[c].write(0x008, static_cast<uint32_t>(to));
                         h.firmware[c].read(0x008, static_cast<uint32_t>(to), 0x3u);
                         (*current)[c] = to;
                         h.cover["mode change " + std::to_string(from) + " to " + std::to_string(to)]++;
                       }
                     };
                     auto finish = config.finish;
                     config.finish = [finish](Harness& h) {
                       finish(h);
                       for (int from = 0; from < 3; ++from)
                         for (int to = 0; to < 3; ++to)
                           if (from != to)
                             require_cover(h, "mode change " + std::to_string(from) + " to " + std::to_string(to),
                                           "MODE change from " + std::to_string(from) + " to " + std::to_string(to));
                     };
                     return config;
                   }});

  for (TestCase& test : stream_tests()) tests.push_back(test);
  for (TestCase& test : register_tests()) tests.push_back(test);
  for (TestCase& test : reconfig_tests()) tests.push_back(test);
  for (TestCase& test : stress_tests()) tests.push_back(test);
  for (TestCase& test : mutant_tests()) tests.push_back(test);
  for (TestCase& test : fill_keep_tests()) tests.push_back(test);
  for (TestCase& test : grant_state_tests()) tests.push_back(test);
  for (TestCase& test : snoop_stall_tests()) tests.push_back(test);
  for (TestCase& test : reset_snoop_tests()) tests.push_back(test);
  for (TestCase& test : spec_l2_tests()) tests.push_back(test);
  for (TestCase& test : spec_core_tests()) tests.push_back(test);
  for (TestCase& test : take_tests()) tests.push_back(test);
  return tests;
}
