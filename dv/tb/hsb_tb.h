#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vhsb_top.h"
#include "verilated.h"

// build parameters, given to the compiler with the verilator -G values
#ifdef HSB_SMALL_BUILD
constexpr int kSqEntries = 32;
constexpr int kSbEntries = 16;
constexpr int kLoadPorts = 1;
constexpr int kCommitWidth = 1;
constexpr int kL1Sets = 64;
constexpr int kMshrs = 8;
constexpr int kGroupLines = 8;
#else
constexpr int kSqEntries = 64;
constexpr int kSbEntries = 32;
constexpr int kLoadPorts = 2;
constexpr int kCommitWidth = 2;
constexpr int kL1Sets = 128;
constexpr int kMshrs = 16;
constexpr int kGroupLines = 16;
#endif
constexpr int kL1Ways = 8;
constexpr int kWbBuffers = 8;
constexpr int kLoadIdBits = 8;
constexpr int kSnoopIdBits = 8;
constexpr int kTxnIdBits = 6;
constexpr int kCores = 4;
constexpr int kIndexBits = [] {
  int bits = 0;
  while ((1 << bits) < kSqEntries) ++bits;
  return bits + 1;
}();
constexpr int kMaxRankLog2 = [] {
  int bits = 0;
  while ((1 << bits) < kL1Sets * kL1Ways) ++bits;
  return bits;
}();

inline int log2_of(uint64_t v) {
  int bits = 0;
  while ((1ull << bits) < v) ++bits;
  return bits;
}

using Line = std::array<uint8_t, 64>;

class Harness;

// random source with the few draws the harness needs
struct Random {
  std::mt19937_64 engine;
  explicit Random(uint64_t seed = 1) : engine(seed) {}
  uint64_t next() { return engine(); }
  uint64_t below(uint64_t n) { return n ? engine() % n : 0; }
  int range(int lo, int hi) { return lo + static_cast<int>(below(static_cast<uint64_t>(hi - lo + 1))); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine) < p; }
};

enum class Kind { Load, Store, Fence, Amo };

enum class Pool { None, Shared, Private, Amo };

struct Instr {
  Kind kind = Kind::Load;
  uint64_t addr = 0;
  int size = 3;
  uint64_t data = 0;
  int amo_op = 0;
  int sta_delay = 0;
  int std_delay = 0;
  int issue_delay = 0;

  // dynamic state
  uint64_t seq = 0;
  uint64_t dispatch_cycle = 0;
  int sq_index = -1;
  bool sta_sent = false;
  bool std_sent = false;
  uint64_t sta_cycle = 0;
  uint64_t std_cycle = 0;
  bool committed = false;
  int sq_bound = 0;
  bool on_port = false;
  bool in_flight = false;
  bool completed = false;
  uint64_t value = 0;
  uint64_t ready_cycle = 0;
  int replays = 0;
  bool amo_done = false;
  int store_ref = -1;
};

inline Instr store(uint64_t addr, int size = 3, uint64_t data = 0) {
  Instr instr;
  instr.kind = Kind::Store;
  instr.addr = addr;
  instr.size = size;
  instr.data = data;
  return instr;
}

inline Instr load(uint64_t addr, int size = 3) {
  Instr instr;
  instr.kind = Kind::Load;
  instr.addr = addr;
  instr.size = size;
  return instr;
}

inline Instr fence() {
  Instr instr;
  instr.kind = Kind::Fence;
  return instr;
}


struct Counters {
  uint64_t loads = 0;
  uint64_t stores = 0;
  uint64_t fences = 0;
  uint64_t amos = 0;
  uint64_t flushes = 0;
  uint64_t flush_with_commit = 0;
  uint64_t squashes = 0;
  uint64_t notices = 0;
  uint64_t replay[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint64_t mret = 0;
};

using Generator = std::function<bool(int core, Instr&)>;

// core pipeline and load queue of one hart
class Core {
 public:
  int id = 0;
  Harness* harness = nullptr;
  Vhsb_top* top = nullptr;
  Random rng;
  Generator generator;
  Counters counters;

  // knobs
  int rob_size = 48;
  double flush_rate = 0.0;
  int max_exec_delay = 6;
  int max_replay_delay = 6;
  double load_port_rate = 0.8;
  double exec_skip_rate = 0.3;

  bool running = false;
  bool draining = false;
  bool drained = false;
  bool final_fence_sent = false;
  uint64_t last_retire_cycle = 0;
  uint64_t next_seq = 1;
  std::deque<Instr> rob;
  std::deque<uint64_t> fences_waiting;
  bool amo_waiting = false;
  uint64_t amo_seq = 0;
  std::array<Instr*, 256> tags{};
  std::array<bool, 256> tag_busy{};
  std::array<Instr*, 2> port_load{};
  std::array<int, 2> port_tag{};
  std::array<uint64_t, 256> tag_line{};
  std::array<uint64_t, 256> tag_accept_cycle{};
  bool flush_now = false;
  int alloc_count_now = 0;
  std::unique_ptr<Instr> pending;
  std::deque<Instr> inject;

  void reset_state();
  void sample(uint64_t cycle);
  void drive(uint64_t cycle);
  bool idle() const;
  // idle with nothing left to inject
  bool quiet() const { return idle() && inject.empty(); }
  // committed fences that have completed
  uint64_t fences_done() const { return counters.fences - fences_waiting.size(); }
  std::string describe() const;

 private:
  void handle_load_response(int tag, int reason, uint64_t data, uint64_t cycle, bool miss);
  void retire_load(Instr& instr, uint64_t cycle);
  int alloc_tag();
};

// home node, private l2 channels and snoop filter
struct HomeConfig {
  int filter_sets = 1024;
  int filter_ways = 8;
  double req_ready = 0.8;
  double srsp_ready = 0.8;
  double wdat_ready = 0.8;
  double valid_gap = 0.2;
  int min_latency = 1;
  int max_latency = 12;
  double grant_shared_rate = 0.2;
  // write-back core and acknowledging core: go-aheads of the first wait while the second owes a CompAck
  std::vector<std::pair<int, int>> goahead_behind_ack;
  double snoop_rate = 0.0;
  bool snoop_storm = false;
  int storm_core = -1;
  std::vector<uint64_t> snoop_lines;
  uint64_t upgrade_extra_delay = 0;
  uint32_t storm_mask = 0;
  std::array<std::vector<uint64_t>, kCores> storm_lines;
  bool storm_ready = true;
  int storm_depth = 2;
  std::set<uint64_t> slow_lines;
  uint64_t slow_extra = 0;
  // grants of these lines wait until a test removes the line, and prefetches of these are Nacked
  std::set<uint64_t> held_grant_lines;
  std::set<uint64_t> nack_prefetch_lines;
  // WriteBacks of these lines wait at the home until a test removes the line, and transactions that
  // reach the line meanwhile go ahead of them; the wait counts towards the go-ahead latency
  std::set<uint64_t> held_writeback_lines;
  // m_req_ready stays low at these cores
  uint32_t refused_requests = 0;
  int outbound_stall_limit = 0;
  // low stretches of m_srsp_ready and m_wdat_ready, each channel on its own. A stretch starts at this
  // chance in a cycle after a ready one, and its length is drawn evenly from 1 to stretch_longest.
  double srsp_stretch_rate = 0.0;
  double wdat_stretch_rate = 0.0;
  int stretch_longest = 200;
  // this many ReadUnique and ReadUniquePrefetch data grants to one core go out in S, which is an
  // L2 protocol error, while the directory still records the core as the owner
  int shared_grant_core = -1;
  int shared_grant_unique = 0;
  int shared_grant_prefetch = 0;
  // every write-back go-ahead leaves this many cycles late
  uint64_t goahead_extra = 0;
};

struct BlockTxn {
  int opcode = 0;
  uint64_t line = 0;
  bool granted = false;
  bool go_ahead = false;
  bool snooped_with_data = false;
  int data_beats = 0;
  uint64_t start_cycle = 0;
  uint64_t line_wait = 0;
};

struct SnoopRec {
  int opcode = 0;
  uint64_t line = 0;
  int txn = -1;
  uint64_t accept_cycle = 0;
  bool accepted = false;
  bool responded = false;
  bool first_seen = false;
  int resp_opcode = -1;
  int resp_state = 0;
  int beats = 0;
  Line data{};
  bool clean_path = true;
  int transfer_opcode = -1;
  bool data_seen = false;
};

struct HomeTxn {
  enum class Type { ReadShared, ReadUnique, Upgrade, Prefetch, WriteBack, Evict };
  Type type = Type::ReadShared;
  int core = -1;
  int id = -1;
  uint64_t line = 0;
  int pending_snoops = 0;
  bool nacked = false;
  bool started = false;
  bool snoops_sent = false;
  bool waiting_ack = false;
  bool waiting_data = false;
  bool done = false;
  int evict_opcode = 1;
  uint32_t evict_targets = 0;
  bool back_invalidation = false;
  bool dataless = false;
  bool aborted = false;
  uint64_t arrive_cycle = 0;
  int key = 0;
};

struct LineDir {
  uint32_t holders = 0;
  int owner = -1;
  bool in_filter = false;
  int active = -1;
  std::deque<int> waiting;
};

struct OutMsg {
  uint64_t when = 0;
  int opcode = 0;
  int id = 0;
  uint64_t line = 0;
  int state = 0;
  Line data{};
  int beat = 0;
};

struct InMsg {
  uint64_t when = 0;
  int channel = 0;
  int opcode = 0;
  int id = 0;
  uint64_t line = 0;
  int state = 0;
  int kind = 0;
  bool cancel = false;
  Line data{};
};

struct NackedPrefetch {
  uint64_t line = 0;
  uint64_t request_cycle = 0;
  uint64_t nack_cycle = 0;
};

struct Port {
  std::deque<OutMsg> rsp;
  std::deque<OutMsg> rdat;
  std::deque<OutMsg> snp;
  std::deque<InMsg> inbound;
  bool rsp_valid = false;
  bool rdat_valid = false;
  bool snp_valid = false;
  bool req_ready = false;
  bool srsp_ready = false;
  bool wdat_ready = false;
  std::map<int, BlockTxn> txns;
  std::map<int, SnoopRec> snoops;
  // lines given to a snoop with data and final state I since their last grant, so a
  // WriteBack that leaves afterwards carries data that must be cancelled
  std::set<uint64_t> given_to_snoop;
  std::array<bool, 256> snoop_busy{};
  uint64_t snoop_accepts[4] = {0, 0, 0, 0};
  // outputs held last cycle without a transfer
  bool req_hold = false;
  uint64_t req_hold_payload[3]{};
  bool srsp_hold = false;
  uint64_t srsp_hold_payload[4]{};
  bool wdat_hold = false;
  uint64_t wdat_hold_payload[6]{};
  uint64_t last_in_when = 0;
  uint64_t last_rsp_when = 0;
  uint64_t last_rdat_when = 0;
  uint64_t last_snp_when = 0;
  bool force_valid = false;
  int wdat_beat = 0;
  int wdat_kind = 0;
  int wdat_id = 0;
  bool wdat_cancel = false;
  uint8_t wdat_first[32]{};
  bool in_reset = false;
  // lines that a completed fill installed and that no notice, snoop or write-back has removed since
  std::set<uint64_t> installed;
  std::map<int, bool> present_at_grant;
  std::set<int> lost_since_grant;
  std::map<int, int> granted_state;
  uint64_t fills_to_present_line = 0;
  size_t most_ordinary_writebacks = 0;
  // snoop latency
  uint64_t max_snoop_latency = 0;
  uint64_t max_snoop_latency_ready = 0;
  uint64_t slowest_snoop_line = 0;
  uint64_t slowest_snoop_accept = 0;
  uint64_t snoops_answered = 0;
  uint64_t snoops_nacked = 0;
  uint64_t srsp_stall_cycles = 0;
  std::deque<NackedPrefetch> nacked_prefetches;
  // bounded outbound backpressure and write-back go-ahead latency
  int srsp_low_run = 0;
  int wdat_low_run = 0;
  uint64_t max_go_ahead = 0;
  // ReadUnique and Upgrade requests accepted
  uint64_t ordered_requests = 0;
  // cycles in a row with m_srsp or m_wdat refused while the block refuses an inbound transfer
  int srsp_refusal = 0;
  int wdat_refusal = 0;
};

class Home {
 public:
  Harness* harness = nullptr;
  HomeConfig config;
  Random rng;
  std::array<Port, kCores> ports;
  std::unordered_map<uint64_t, Line> memory;
  std::unordered_map<uint64_t, LineDir> dir;
  std::map<int, std::vector<uint64_t>> filter;
  std::map<int, HomeTxn> txns;
  int next_key = 1;
  uint64_t completed_txns = 0;
  uint64_t goaheads_held = 0;
  // a granted line installed at the block, seen at its CompAck, with the request opcode and granted state
  std::function<void(int core, uint64_t line, int opcode, int state)> on_install;
  uint64_t back_invalidations = 0;
  uint64_t nacks_forwarded = 0;
  uint64_t upgrades_with_data = 0;
  uint64_t shared_grants_unique = 0;
  uint64_t shared_grants_prefetch = 0;
  uint64_t cancelled_writebacks = 0;
  uint64_t requests_waited = 0;
  uint64_t reset_snoops_without_data = 0;
  uint64_t reset_writebacks_cancelled = 0;
  std::function<void(int core, int opcode, uint64_t line, uint64_t cycle)> on_request;
  std::function<void(int core, const SnoopRec& snoop, int opcode, int state, uint64_t cycle)> on_snoop_response;

  Line& mem(uint64_t line);
  void sample(int core, Vhsb_top* top, uint64_t cycle);
  void step(uint64_t cycle);
  void drive(int core, Vhsb_top* top, uint64_t cycle);
  void block_reset(int core, uint64_t cycle);
  void home_reset(uint64_t cycle);
  int start_evict(uint64_t line, int opcode, uint32_t targets, uint64_t cycle, bool back_invalidation = false);
  // no transaction active or waiting on the line
  bool line_idle(uint64_t line);
  void collect_all(uint64_t cycle);
  bool collect_more(uint64_t cycle);
  bool quiet() const;
  std::string describe() const;
  void on_notice(int core, uint64_t line);

 private:
  uint64_t latency();
  void deliver(int core, InMsg& msg, uint64_t cycle);
  void try_start(uint64_t line, uint64_t cycle);
  bool reserve_filter(uint64_t line, uint64_t cycle);
  void send_snoop(int core, int opcode, uint64_t line, int key, uint64_t cycle);
  void snoop_done(int core, int sid, uint64_t cycle);
  void advance(HomeTxn& txn, uint64_t cycle);
  void finish(HomeTxn& txn, uint64_t cycle);
  void write_memory(uint64_t line, const Line& data, int core, uint64_t cycle);
  void release_filter(uint64_t line);
  void send_data(int core, int id, int state, const Line& data, uint64_t cycle, uint64_t extra = 0);
  void send_rsp(int core, int opcode, int id, uint64_t cycle, uint64_t extra = 0);
  int filter_set(uint64_t line) const;
  std::set<uint64_t> pending_lines;
  std::map<int, int> set_back_invalidation;
  std::set<int> refused_sets;
  std::vector<int> held_goaheads;
  std::vector<int> held_grants;
  std::vector<int> held_writebacks;
  bool goahead_blocked(int core) const;
  bool hold_goahead(const HomeTxn& txn);
  void release_goaheads(uint64_t cycle);
  bool hold_grant(const HomeTxn& txn);
  void release_grants(uint64_t cycle);
  void release_writebacks(uint64_t cycle);
  void line_lost(int core, uint64_t line);
};

// transaction-level tso reference
struct StoreRec {
  int core = 0;
  uint64_t seq = 0;
  uint64_t word = 0;
  int j = 0;
  uint64_t value = 0;
  bool committed = false;
  bool flushed = false;
  bool observed = false;
  uint64_t commit_cycle = 0;
  int node = -1;
};

struct LoadRec {
  int core = 0;
  uint64_t seq = 0;
  uint64_t addr = 0;
  int size = 3;
  uint64_t value = 0;
  int own_last = -1;
  int node = -1;
  uint64_t cycle = 0;
};

struct WordState {
  std::vector<int> writers;
  std::vector<int> observed;
  std::unordered_map<uint64_t, int> by_value;
};

class Checker {
 public:
  Harness* harness = nullptr;
  std::unordered_map<uint64_t, Pool> pools;
  std::vector<StoreRec> stores;
  std::vector<LoadRec> loads;
  std::unordered_map<uint64_t, WordState> words;
  std::vector<std::vector<int>> edges;
  std::vector<std::string> node_names;
  std::array<int, kCores> last_load_node{};
  std::array<int, kCores> last_store_node{};
  std::array<int, kCores> last_fence_node{};
  std::array<std::unordered_map<uint64_t, int>, kCores> own_last;
  std::array<std::unordered_map<uint64_t, uint8_t>, kCores> image;
  std::array<std::vector<uint64_t>, kCores> reset_cycles;
  std::unordered_map<uint64_t, int> private_owner;
  std::unordered_map<uint64_t, int> init_nodes;
  std::unordered_map<uint64_t, uint64_t> amo_count;
  std::unordered_map<uint64_t, std::set<uint64_t>> amo_results;
  bool amo_checks = true;
  uint64_t ambiguous_loads = 0;
  uint64_t checked_loads = 0;
  uint64_t private_loads = 0;
  uint64_t graph_nodes = 0;
  uint64_t graph_edges = 0;

  Checker();
  Pool pool_of(uint64_t addr) const;
  void add_lines(Pool pool, const std::vector<uint64_t>& lines);
  uint64_t init_value(uint64_t word) const;
  void init_line(uint64_t line, Line& data) const;
  uint64_t encode(uint64_t word, int j) const;
  int new_store(int core, uint64_t seq, uint64_t addr, uint64_t& value);
  void on_flush(int store_ref);
  void on_commit(int core, const Instr& instr, uint64_t cycle);
  void on_fence(int core);
  void on_load(int core, const Instr& instr, uint64_t cycle);
  void on_amo(int core, const Instr& instr, uint64_t cycle);
  void on_home_write(uint64_t line, const Line& before, const Line& after, int core, uint64_t cycle);
  void on_reset(int core, uint64_t cycle, Home& home);
  void final_check(Home& home);

 private:
  int add_node(const std::string& name);
  void add_edge(int from, int to);
  bool reset_between(int core, uint64_t from, uint64_t until) const;
  bool find_cycle(std::string& text);
};

// apb firmware sequencer
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  bool check = false;
  uint32_t expect = 0;
  uint32_t mask = 0xffffffffu;
  bool expect_error = false;
  // either response is accepted, and done sees which one came
  bool either = false;
  std::function<void(uint32_t, bool)> done;
  std::function<bool(uint32_t)> until;
};

class Firmware {
 public:
  int id = 0;
  Harness* harness = nullptr;
  std::deque<ApbOp> ops;
  int phase = 0;
  uint64_t status_reads = 0;
  bool drive_in_reset = false;
  void sample(Vhsb_top* top, uint64_t cycle);
  void drive(Vhsb_top* top);
  bool idle() const { return ops.empty() && phase == 0; }
  void write(uint32_t addr, uint32_t data, bool expect_error = false);
  void read(uint32_t addr, uint32_t expect, uint32_t mask, std::function<void(uint32_t, bool)> done = nullptr);
  void read_any(uint32_t addr, std::function<void(uint32_t, bool)> done);
  void read_error(uint32_t addr);
  void wait_done(std::function<void(uint32_t, bool)> done = nullptr);
};

// a change as seen at the APB port: the accepted WAY_ENABLE or RANK_CAP write, then the first STATUS
// reads that show DRAINED, WALKED and done
struct ChangeClock {
  int core = 0;
  uint32_t addr = 0;
  bool disables = false;
  uint64_t written = 0;
  uint64_t drained = 0;
  uint64_t walked = 0;
  uint64_t done = 0;
  uint64_t ordered_base = 0;
  uint64_t ordered = 0;
  bool abandoned = false;
};

struct ResetEvent {
  uint64_t cycle = 0;
  uint32_t cores = 0;
  bool home = false;
  int length = 4;
};

struct TestConfig {
  std::string name;
  uint64_t seed = 1;
  uint64_t stimulus_cycles = 20000;
  uint64_t watchdog = 20000;
  uint64_t max_cycles = 400000;
  int rank_cap = -1;
  int mode = -1;
  bool check_apb_in_reset = false;
  uint32_t commit_mask = 0xf;
  uint32_t active_cores = 0xf;
  std::vector<ResetEvent> resets;
  std::function<void(Harness&)> setup;
  std::function<void(Harness&, uint64_t)> every_cycle;
  std::function<void(Harness&)> finish;
  std::function<void(Harness&, int)> on_release;
  std::function<void(Harness&, int)> boot;
  std::function<void(Harness&, int, uint64_t)> on_notice;
  // a test's own port driver for a block whose core model is idle: sample runs before the core
  // model samples, drive after it has driven
  std::function<void(Harness&, int)> port_sample;
  std::function<void(Harness&, int)> port_drive;
};

class Harness {
 public:
  TestConfig config;
  std::unique_ptr<VerilatedContext> context;
  std::array<Vhsb_top*, kCores> tops{};
  std::array<Core, kCores> cores;
  std::array<Firmware, kCores> firmware;
  Home home;
  Checker checker;
  Random rng;
  uint64_t cycle = 0;
  uint64_t last_progress = 0;
  bool failed = false;
  bool collecting = false;
  bool stop_stimulus = false;
  std::string reason;
  std::string last_reason;
  std::string figure;
  std::vector<std::string> notes;
  std::array<bool, kCores> in_reset{};
  std::array<int, kCores> reset_left{};
  std::array<bool, kCores> first_after_reset{};
  std::array<uint64_t, kCores> ready_low_since{};
  std::array<std::array<uint32_t, 32>, kCores> regs{};
  std::map<std::string, uint64_t> cover;
  std::vector<ChangeClock> change_clocks;
  std::array<int, kCores> open_change{};
  std::array<uint32_t, kCores> way_mask{};
  std::array<bool, kCores> changed_since_reset{};

  explicit Harness(const TestConfig& config);
  ~Harness();
  void fail(const std::string& text);
  void fail_last(const std::string& text);
  void progress() { last_progress = cycle; }
  void note(const std::string& text) { notes.push_back(text); }
  bool run();
  int boot_cap() const;
  void boot_firmware(int core, bool commit);
  void read_counters(int core);
  void on_apb(int core, const ApbOp& op, uint32_t data, bool error);
  const ChangeClock* find_change(int core, uint64_t written) const;
  const ChangeClock* open_clock(int core) const;
  std::string change_breakdown(int core, uint64_t written, uint64_t done) const;

 private:
  void tick();
  void check_reset_outputs(int core);
  void check_assertions();
  uint64_t assertion_cycle = 0;
  void apply_resets();
};

// tests
struct TestCase {
  std::string name;
  uint64_t seed;
  std::function<TestConfig()> make;
  bool large_only = false;
};

std::vector<TestCase> path_tests();
std::vector<TestCase> lock_tests();
std::vector<TestCase> all_tests();
std::vector<TestCase> stream_tests();
std::vector<TestCase> register_tests();
std::vector<TestCase> reconfig_tests();
std::vector<TestCase> stress_tests();
std::vector<TestCase> mutant_tests();
std::vector<TestCase> reset_snoop_tests();
std::vector<TestCase> spec_core_tests();

// snoop answer times from the bound answer checker; count covers the snoops that were neither parked
// nor nacked and were answered before the run ended, largest_ready those that never saw a low ready,
// late those answered or still waiting past the limit
struct SnoopAnswerFigure {
  uint64_t largest = 0;
  uint64_t largest_ready = 0;
  uint64_t count = 0;
  uint64_t accepted = 0;
  uint64_t parked = 0;
  uint64_t nacked = 0;
  uint64_t late = 0;
};
extern SnoopAnswerFigure snoop_answer_figure;

// one snoop seen at a block's pins, from its offer (first cycle of m_snp_valid with it) to its answer.
// The refused-transfer cycles that the answer time leaves out are counted twice, from the offer and
// from the acceptance, each in two counts that the response opcode chooses between, as the answer
// checker does.
struct OfferedSnoop {
  int id = -1;
  uint64_t line = 0;
  uint64_t offer = 0;
  uint64_t accept = 0;
  bool accepted = false;
  bool responded = false;
  int opcode = -1;
  uint64_t response = 0;
  bool last_beat = false;
  uint64_t last = 0;
  uint64_t answer = 0;
  std::array<uint64_t, 2> left_out_offer{};
  std::array<uint64_t, 2> left_out_accept{};

  uint64_t port_wait() const { return accept - offer; }
  uint64_t offer_time() const { return answer - offer - left_out_offer[opcode == 1]; }
  uint64_t accept_time() const { return answer - accept - left_out_accept[opcode == 1]; }
};

// a SnpShared to the next line of the list, round robin, that has no transaction at the home node
bool snoop_idle_line(Harness& h, const std::vector<uint64_t>& lines, size_t& next, uint64_t cycle);

class SnoopOffers {
 public:
  std::function<void(const OfferedSnoop&)> on_answer;
  void sample(const Vhsb_top* top, uint64_t cycle);
  size_t open() const { return snoops.size(); }

 private:
  std::map<int, OfferedSnoop> snoops;
};

// worst figures over a set of answered snoops
struct OfferFigures {
  uint64_t count = 0;
  uint64_t offer_time = 0;
  uint64_t port_wait = 0;
  uint64_t accept_time = 0;
  OfferedSnoop slowest;

  void add(const OfferedSnoop& snoop);
  void merge(const OfferFigures& other);
  std::string text() const;
};

// plusargs for the per-test contexts
struct CommandLine {
  int argc = 0;
  char** argv = nullptr;
};
extern CommandLine command_line;
std::string hex(uint64_t v);
uint64_t amo_compute(int op, int size, uint64_t old_value, uint64_t operand);
