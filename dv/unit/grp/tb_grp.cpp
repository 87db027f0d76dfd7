#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhsb_grp.h"

#ifndef TB_SB_ENTRIES
#define TB_SB_ENTRIES 32
#endif
#ifndef TB_L1_SETS
#define TB_L1_SETS 128
#endif
#ifndef TB_L1_WAYS
#define TB_L1_WAYS 8
#endif
#ifndef TB_GROUP_LINES
#define TB_GROUP_LINES 16
#endif

namespace {

constexpr int log2c(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

constexpr int SB_ENTRIES = TB_SB_ENTRIES;
constexpr int L1_SETS = TB_L1_SETS;
constexpr int L1_WAYS = TB_L1_WAYS;
constexpr int GROUP_LINES = TB_GROUP_LINES;
constexpr int BULK_PORTS = 4;
constexpr int IDX_BITS = log2c(SB_ENTRIES);
constexpr int SET_BITS = log2c(L1_SETS);
constexpr int WAY_BITS = log2c(L1_WAYS);
constexpr int RANK_BITS_MAX = log2c(L1_SETS * L1_WAYS);
constexpr uint64_t FULL_MASK = ~0ull;

// encodings from the microarchitecture specification
enum { GOP_PROBE = 0, GOP_LOCK = 1 };
enum { RES_OWNED = 0, RES_NOT_OWNED, RES_LOCKED, RES_FAIL_S, RES_FAIL_I, RES_SQUASHED, RES_INSTALLED };
enum { DEST_SNOOP = 0, DEST_VICTIM = 1, DEST_MERGE = 2 };
enum { ITEM_GROUP = 0, ITEM_FENCE = 1, ITEM_AMO = 2 };
enum { ST_I = 0, ST_S = 1, ST_E = 2 };
enum { AMO_SWAP = 0, AMO_ADD, AMO_AND, AMO_OR, AMO_XOR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU };

// port bit access
template <std::size_t N>
uint64_t get_bits(const VlWide<N>& wide, int lsb, int count) {
  uint64_t value = 0;
  int done = 0;
  while (done < count) {
    const int bit = lsb + done;
    const int take = std::min(count - done, 32 - bit % 32);
    const uint64_t part = (wide[bit / 32] >> (bit % 32)) & (take == 32 ? 0xffffffffull : ((1ull << take) - 1));
    value |= part << done;
    done += take;
  }
  return value;
}

template <std::size_t N>
void set_bits(VlWide<N>& wide, int lsb, int count, uint64_t value) {
  int done = 0;
  while (done < count) {
    const int bit = lsb + done;
    const int take = std::min(count - done, 32 - bit % 32);
    const uint32_t mask = take == 32 ? 0xffffffffu : (((1u << take) - 1) << (bit % 32));
    wide[bit / 32] = (wide[bit / 32] & ~mask) | ((uint32_t(value >> done) << (bit % 32)) & mask);
    done += take;
  }
}

template <class T>
uint64_t get_bits(const T& word, int lsb, int count) {
  return (uint64_t(word) >> lsb) & (count == 64 ? FULL_MASK : ((1ull << count) - 1));
}

template <class T>
void set_bits(T& word, int lsb, int count, uint64_t value) {
  const uint64_t mask = (count == 64 ? FULL_MASK : ((1ull << count) - 1)) << lsb;
  word = T((uint64_t(word) & ~mask) | ((value << lsb) & mask));
}

using Bytes = std::array<uint8_t, 64>;

template <std::size_t N>
void set_line(VlWide<N>& wide, int index, const Bytes& bytes) {
  for (int word = 0; word < 16; word++) {
    uint32_t value = 0;
    for (int b = 0; b < 4; b++) value |= uint32_t(bytes[word * 4 + b]) << (8 * b);
    wide[index * 16 + word] = value;
  }
}

template <std::size_t N>
Bytes get_line(const VlWide<N>& wide, int index) {
  Bytes bytes;
  for (int word = 0; word < 16; word++)
    for (int b = 0; b < 4; b++) bytes[word * 4 + b] = uint8_t(wide[index * 16 + word] >> (8 * b));
  return bytes;
}

// model alu, written from the operation table
uint64_t amo_compute(int op, uint64_t old_value, uint64_t operand, bool word) {
  if (word) {
    const uint32_t a = uint32_t(old_value);
    const uint32_t b = uint32_t(operand);
    switch (op) {
      case AMO_SWAP: return b;
      case AMO_ADD: return uint32_t(a + b);
      case AMO_AND: return a & b;
      case AMO_OR: return a | b;
      case AMO_XOR: return a ^ b;
      case AMO_MIN: return int32_t(a) < int32_t(b) ? a : b;
      case AMO_MAX: return int32_t(a) > int32_t(b) ? a : b;
      case AMO_MINU: return a < b ? a : b;
      case AMO_MAXU: return a > b ? a : b;
    }
    return a;
  }
  switch (op) {
    case AMO_SWAP: return operand;
    case AMO_ADD: return old_value + operand;
    case AMO_AND: return old_value & operand;
    case AMO_OR: return old_value | operand;
    case AMO_XOR: return old_value ^ operand;
    case AMO_MIN: return int64_t(old_value) < int64_t(operand) ? old_value : operand;
    case AMO_MAX: return int64_t(old_value) > int64_t(operand) ? old_value : operand;
    case AMO_MINU: return old_value < operand ? old_value : operand;
    case AMO_MAXU: return old_value > operand ? old_value : operand;
  }
  return old_value;
}

struct Settings {
  std::string name;
  uint32_t seed = 1;
  int items = 200;
  int group_weight = 1;
  int fence_weight = 0;
  int amo_weight = 0;
  int pool = 48;
  int max_count = GROUP_LINES;
  int rank_bits = RANK_BITS_MAX;
  double owned = 0.6;
  double shared = 0.2;
  double full = 0.3;
  double l1_ready = 0.8;
  double prefetch_ready = 0.5;
  double ordered_ready = 0.5;
  double grant = 0.7;
  double park_empty = 0.7;
  double snoop = 0.02;
  double spurious = 0.1;
  double nack = 0.2;
  int ordered_delay = 20;
  int prefetch_delay = 30;
  int reset_every = 0;
  bool amo_corners = false;
  double change = 0.0;
  double raise = 0.0;
  double foreign_fill = 0.05;
  double min_prefetched = 0.0;
  double regain = 0.0;
  double fill_fail = 0.0;
};

struct PoolLine {
  uint64_t line = 0;
  int state = ST_I;
  int way = 0;
  Bytes data{};
  bool locked = false;
  bool ordered = false;
  uint64_t owned_since = 0;
};

struct Entry {
  uint64_t line = 0;
  Bytes data{};
  uint64_t mask = 0;
};

struct Item {
  int kind = ITEM_GROUP;
  int count = 0;
  int head = 0;
  int epoch = 0;
  uint64_t serial = 0;
  int fails = 0;
  std::vector<int> prefetch_generation;
  std::vector<int> pool_index;
  std::vector<Entry> original;
  int amo_op = 0;
  int amo_offset = 0;
  int amo_size = 3;
  uint64_t amo_operand = 0;
  uint64_t amo_old_override = 0;
  bool override_old = false;
};

struct SlotState {
  bool held = false;
  bool written = false;
  bool need = false;
  bool lock_data_valid = false;
  Bytes lock_data{};
  int fail_code = -1;
  int fail_way = 0;
  uint64_t fail_cycle = 0;
  bool filled = false;
};

struct Result {
  int code;
  int slot;
  int way;
  int pass;
};

struct ReadData {
  int dest;
  int tag;
  Bytes data;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vhsb_grp(context)) {}
  ~Bench() { top_->final(); }

  bool run(const Settings& settings);

 private:
  void reset_models();
  void fill_sb();
  void refill();
  Item make_item();
  uint64_t rank_of(uint64_t line) const { return line & ((1ull << settings_.rank_bits) - 1); }
  PoolLine& pool_line(const Item& item, int slot) { return pool_[item.pool_index[slot]]; }
  Bytes expected_line(int slot);
  void error(const std::string& text);
  void drive();
  void observe();
  void handle_request(int op, uint64_t line, int slot, bool need, int pass);
  void start_fill();
  void background();
  void head_changed();
  void update_hold();
  void tick();

  VerilatedContext* context_;
  std::unique_ptr<Vhsb_grp> top_;
  Settings settings_;
  std::mt19937_64 random_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool in_reset_ = false;

  std::vector<PoolLine> pool_;
  Entry entries_[SB_ENTRIES];
  std::deque<Item> items_;
  int sb_head_ = 0;
  int sb_used_ = 0;
  int generated_ = 0;
  int completed_ = 0;
  uint64_t last_done_ = 0;

  std::vector<SlotState> slots_;
  bool head_seen_ = false;
  std::map<uint64_t, Result> results_;
  std::map<uint64_t, ReadData> read_data_;
  // prefetches as mshr transactions by pool line, each ended by a fill or a nack
  std::multimap<uint64_t, int> prefetches_;
  std::deque<uint64_t> nacks_;
  bool prefetch_busy(uint64_t line) const;
  bool squash_ = false;
  int squash_pass_ = 0;
  bool ordered_busy_ = false;
  int ordered_slot_ = 0;
  bool ordered_upgrade_ = false;
  uint64_t fill_cycle_ = 0;
  bool fill_pending_ = false;
  uint64_t fill_block_until_ = 0;
  bool park_empty_ = true;

  // another transaction of the block on a failed line, which keeps the ordered
  // request out while it snoops the line away and maybe brings it back
  bool regain_busy_ = false;
  int regain_pool_ = 0;
  int regain_kind_ = 0;
  uint64_t regain_snoop_at_ = 0;
  uint64_t regain_fill_at_ = 0;
  uint64_t regain_free_at_ = 0;
  int stat_withdrawn_ = 0;
  int stat_redo_ = 0;
  int stat_redo_locked_ = 0;
  int stat_regained_ = 0;
  int stat_fill_fails_ = 0;

  // reconfiguration hold
  int epoch_ = 0;
  bool hold_ = false;
  bool hold_change_ = false;
  uint64_t hold_until_ = 0;
  bool item_locked_ = false;
  bool first_lock_waiting_ = false;
  int stat_changes_ = 0;
  int stat_held_items_ = 0;
  int stat_hold_on_lock_ = 0;
  bool head_counted_ = false;

  // prefetches and fills
  uint64_t serial_ = 0;
  struct Fill {
    uint64_t line;
    bool prefetch;
  };
  std::deque<Fill> fills_;
  int stat_prefetch_head_ = 0;
  int stat_prefetch_next_ = 0;
  int stat_prefetch_held_ = 0;
  int stat_nacks_ = 0;
  int stat_refusals_ = 0;
  int stat_locked_first_ = 0;
  int stat_arrived_ = 0;

  int stat_locks_ = 0;
  int stat_fails_ = 0;
  int stat_squashes_ = 0;
  int stat_lines_ = 0;
  int stat_resets_ = 0;
  uint64_t reset_at_ = 0;
  std::vector<Item> corner_items_;
  size_t corner_next_ = 0;

  double chance() { return std::uniform_real_distribution<double>(0.0, 1.0)(random_); }
  int below(int bound) { return int(random_() % uint64_t(bound)); }
};

void Bench::error(const std::string& text) {
  if (errors_ < 10) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
  errors_++;
}

// line pool with a fixed way per line, at most L1_WAYS lines a set
bool Bench::prefetch_busy(uint64_t line) const {
  for (const auto& entry : prefetches_)
    if (pool_[entry.second].line == line) return true;
  for (const Fill& fill : fills_)
    if (fill.prefetch && fill.line == line) return true;
  for (uint64_t nack : nacks_)
    if (nack == line) return true;
  return false;
}

void Bench::reset_models() {
  epoch_ = 0;
  hold_ = false;
  results_.clear();
  read_data_.clear();
  prefetches_.clear();
  nacks_.clear();
  fills_.clear();
  squash_ = false;
  ordered_busy_ = false;
  fill_pending_ = false;
  fill_block_until_ = 0;
  regain_busy_ = false;
  items_.clear();
  sb_head_ = 0;
  sb_used_ = 0;
  head_seen_ = false;
  slots_.assign(GROUP_LINES, SlotState());
  for (auto& line : pool_) {
    line.locked = false;
    line.ordered = false;
  }
}

Item Bench::make_item() {
  Item item;
  const int total = settings_.group_weight + settings_.fence_weight + settings_.amo_weight;
  const int pick = below(total);
  item.kind = pick < settings_.group_weight                              ? ITEM_GROUP
              : pick < settings_.group_weight + settings_.fence_weight ? ITEM_FENCE
                                                                        : ITEM_AMO;
  if (item.kind == ITEM_FENCE) return item;
  if (item.kind == ITEM_AMO) {
    item.count = 1;
    item.prefetch_generation.assign(1, -1);
    item.pool_index.push_back(below(int(pool_.size())));
    item.amo_op = below(9);
    item.amo_size = chance() < 0.5 ? 2 : 3;
    item.amo_offset = below(64) & ~((1 << item.amo_size) - 1);
    item.amo_operand = random_();
    Entry entry;
    entry.line = pool_[item.pool_index[0]].line;
    for (auto& byte : entry.data) byte = uint8_t(random_());
    item.original.push_back(entry);
    return item;
  }
  const int want = 1 + below(settings_.max_count);
  std::vector<int> order(pool_.size());
  for (size_t i = 0; i < order.size(); i++) order[i] = int(i);
  std::shuffle(order.begin(), order.end(), random_);
  for (int index : order) {
    if (int(item.pool_index.size()) == want) break;
    bool clash = false;
    for (int other : item.pool_index)
      if (rank_of(pool_[other].line) == rank_of(pool_[index].line)) clash = true;
    if (!clash) item.pool_index.push_back(index);
  }
  item.count = int(item.pool_index.size());
  item.prefetch_generation.assign(item.count, -1);
  for (int index : item.pool_index) {
    Entry entry;
    entry.line = pool_[index].line;
    for (auto& byte : entry.data) byte = uint8_t(random_());
    if (chance() < settings_.full) {
      entry.mask = FULL_MASK;
    } else if (chance() < 0.5) {
      entry.mask = 0xffull << (8 * below(8));
    } else {
      entry.mask = random_() & random_();
      if (entry.mask == FULL_MASK || entry.mask == 0) entry.mask = 1;
    }
    item.original.push_back(entry);
  }
  return item;
}

void Bench::fill_sb() {
  while (generated_ < settings_.items) {
    Item item = make_item();
    if (sb_used_ + item.count > SB_ENTRIES) return;
    item.head = (sb_head_ + sb_used_) % SB_ENTRIES;
    item.epoch = epoch_;
    item.serial = ++serial_;
    for (int s = 0; s < item.count; s++) entries_[(item.head + s) % SB_ENTRIES] = item.original[s];
    sb_used_ += item.count;
    items_.push_back(item);
    generated_++;
  }
}

void Bench::refill() {
  if (!settings_.amo_corners) {
    fill_sb();
    return;
  }
  while (corner_next_ < corner_items_.size() && sb_used_ < SB_ENTRIES) {
    Item item = corner_items_[corner_next_++];
    item.head = (sb_head_ + sb_used_) % SB_ENTRIES;
    item.epoch = epoch_;
    item.serial = ++serial_;
    entries_[item.head] = item.original[0];
    sb_used_ += 1;
    items_.push_back(item);
    generated_++;
  }
}

// store bytes over the line as it was when its lock was set
Bytes Bench::expected_line(int slot) {
  const Item& item = items_.front();
  const Entry& original = item.original[slot];
  Bytes line = slots_[slot].lock_data;
  if (item.kind == ITEM_AMO) {
    const int bytes = item.amo_size == 2 ? 4 : 8;
    uint64_t old_value = 0;
    for (int b = 0; b < bytes; b++) old_value |= uint64_t(line[item.amo_offset + b]) << (8 * b);
    const uint64_t result = amo_compute(item.amo_op, old_value, item.amo_operand, bytes == 4);
    for (int b = 0; b < bytes; b++) line[item.amo_offset + b] = uint8_t(result >> (8 * b));
    return line;
  }
  for (int b = 0; b < 64; b++)
    if ((original.mask >> b) & 1) line[b] = original.data[b];
  return line;
}

void Bench::head_changed() {
  slots_.assign(GROUP_LINES, SlotState());
  head_seen_ = true;
  item_locked_ = false;
  head_counted_ = false;
  if (items_.empty()) return;
  Item& item = items_.front();
  if (item.kind == ITEM_AMO && settings_.amo_corners && item.override_old) {
    PoolLine& line = pool_line(item, 0);
    const int bytes = item.amo_size == 2 ? 4 : 8;
    for (int b = 0; b < bytes; b++) line.data[item.amo_offset + b] = uint8_t(item.amo_old_override >> (8 * b));
  }
}

// snoops and remote writes on lines that are not locked
void Bench::background() {
  if (chance() >= settings_.snoop) return;
  PoolLine& line = pool_[below(int(pool_.size()))];
  if (line.locked) return;
  if (line.state == ST_E) {
    line.state = chance() < 0.5 ? ST_S : ST_I;
  } else if (line.state == ST_S) {
    line.state = ST_I;
  }
  if (line.state == ST_I && chance() < 0.5)
    for (auto& byte : line.data) byte = uint8_t(random_());
}

void Bench::start_fill() {
  Item& item = items_.front();
  PoolLine& line = pool_line(item, ordered_slot_);
  SlotState& slot = slots_[ordered_slot_];
  for (int s = 0; s < item.count; s++)
    if (rank_of(pool_line(item, s).line) < rank_of(line.line) && !slots_[s].held)
      error("install below a rank that is not held");
  // a locked fill that finds no way reports a failure and leaves the squash as it was
  if (settings_.fill_fail > 0 && chance() < settings_.fill_fail) {
    const int way = below(L1_WAYS);
    slot.fail_code = RES_FAIL_I;
    slot.fail_way = way;
    slot.fail_cycle = cycle_ + 2;
    slot.filled = false;
    results_[cycle_ + 2] = Result{RES_FAIL_I, ordered_slot_, way, 0};
    line.state = ST_I;
    ordered_busy_ = false;
    fill_pending_ = false;
    fill_block_until_ = cycle_ + 1;
    stat_fill_fails_++;
    return;
  }
  if (line.state != ST_E) line.owned_since = cycle_;
  line.state = ST_E;
  line.locked = true;
  line.ordered = false;
  fills_.push_front(Fill{line.line, false});
  slot.held = true;
  slot.lock_data = line.data;
  slot.lock_data_valid = true;
  results_[cycle_ + 2] = Result{RES_INSTALLED, ordered_slot_, line.way, 0};
  read_data_[cycle_ + 3] = ReadData{DEST_MERGE, ordered_slot_, line.data};
  ordered_busy_ = false;
  fill_pending_ = false;
  fill_block_until_ = cycle_ + 1;
}

// a change advances the epoch and holds new-epoch items until the old ones are
// gone; a raise holds the items of the current epoch for a while with no change
void Bench::update_hold() {
  if (in_reset_) {
    hold_ = false;
    return;
  }
  if (hold_) {
    bool old_left = false;
    for (const Item& item : items_) old_left |= item.epoch != epoch_;
    if (cycle_ >= hold_until_ && !(hold_change_ && old_left)) hold_ = false;
    return;
  }
  if (chance() < settings_.change) {
    epoch_ = (epoch_ + 1) % 4;
    hold_ = true;
    hold_change_ = true;
    hold_until_ = cycle_ + below(200);
    stat_changes_++;
  } else if (chance() < settings_.raise) {
    hold_ = true;
    hold_change_ = false;
    hold_until_ = cycle_ + 1 + below(100);
    stat_changes_++;
  }
}

void Bench::drive() {
  top_->rst = in_reset_;
  top_->cfg_rank_bits = settings_.rank_bits;
  const bool hold_before = hold_;
  update_hold();
  if (hold_ && !hold_before && first_lock_waiting_) stat_hold_on_lock_++;
  top_->cfg_epoch = epoch_;
  top_->cfg_lock_hold = hold_;

  // background state, prefetch completions and the ordered fill
  if (!in_reset_) {
    background();
    for (auto it = prefetches_.begin(); it != prefetches_.end() && it->first <= cycle_;) {
      PoolLine& line = pool_[it->second];
      if (!line.locked && !line.ordered && chance() >= settings_.nack) {
        if (line.state != ST_E) line.owned_since = cycle_;
        line.state = ST_E;
        fills_.push_back(Fill{line.line, true});
        stat_arrived_++;
      } else {
        nacks_.push_back(line.line);
        stat_nacks_++;
      }
      it = prefetches_.erase(it);
    }
    if (fill_pending_ && cycle_ >= fill_cycle_ && !items_.empty()) start_fill();
    if (regain_busy_) {
      PoolLine& line = pool_[regain_pool_];
      if (cycle_ == regain_snoop_at_ && !line.locked && line.state != ST_I) {
        line.state = ST_I;
        if (chance() < 0.5)
          for (auto& byte : line.data) byte = uint8_t(random_());
      }
      if (cycle_ == regain_fill_at_ && regain_kind_ != 0 && !line.locked) {
        if (regain_kind_ == 1 && line.state != ST_E) line.owned_since = cycle_;
        line.state = regain_kind_ == 1 ? ST_E : ST_S;
        fills_.push_back(Fill{line.line, false});
        stat_regained_++;
      }
      if (cycle_ >= regain_free_at_) regain_busy_ = false;
    }
  }

  // one fill a cycle into the pipeline, sometimes of a line outside the pool; the
  // fill of a prefetch ends it
  top_->mshr_l1_fill_valid = 0;
  top_->l1_mshr_fill_ready = !in_reset_ && chance() < 0.9;
  top_->mshr_l1_fill_line = random_() & ((1ull << 42) - 1);
  top_->mshr_grp_pf_fill_valid = 0;
  top_->mshr_grp_pf_fill_line = random_() & ((1ull << 42) - 1);
  if (!in_reset_ && !fills_.empty()) {
    const uint64_t fill_line = fills_.front().line;
    top_->mshr_l1_fill_valid = 1;
    top_->l1_mshr_fill_ready = 1;
    top_->mshr_l1_fill_line = fill_line;
    top_->mshr_grp_pf_fill_valid = fills_.front().prefetch;
    top_->mshr_grp_pf_fill_line = fill_line;
    for (auto& line : pool_)
      if (line.line == fill_line) line.owned_since = cycle_;
    // a fill behind a failed lock makes its ordered request stale
    if (!items_.empty() && items_.front().kind != ITEM_FENCE)
      for (int s = 0; s < items_.front().count; s++) {
        const PoolLine& line = pool_line(items_.front(), s);
        if (line.line == fill_line && slots_[s].fail_code >= 0 && !slots_[s].held &&
            !(ordered_busy_ && ordered_slot_ == s) && cycle_ + 1 >= slots_[s].fail_cycle && !slots_[s].filled) {
          slots_[s].filled = true;
          stat_withdrawn_++;
        }
      }
    fills_.pop_front();
  } else if (!in_reset_ && chance() < settings_.foreign_fill) {
    top_->mshr_l1_fill_valid = 1;
  }

  // prefetches that end without data, one a cycle
  top_->mshr_grp_pf_nack_valid = 0;
  top_->mshr_grp_pf_nack_line = pool_[below(int(pool_.size()))].line;
  if (!in_reset_ && !nacks_.empty()) {
    top_->mshr_grp_pf_nack_valid = 1;
    top_->mshr_grp_pf_nack_line = nacks_.front();
    nacks_.pop_front();
  }

  // sb head item and entries
  const bool have_item = !items_.empty();
  top_->sb_grp_valid = have_item;
  if (have_item) {
    const Item& item = items_.front();
    top_->sb_grp_kind = item.kind;
    top_->sb_grp_head = item.head;
    top_->sb_grp_count = item.count;
    top_->sb_grp_epoch = item.epoch;
    if (hold_ && item.epoch == epoch_ && item.kind != ITEM_FENCE && !item_locked_ && !head_counted_) {
      head_counted_ = true;
      stat_held_items_++;
    }
    top_->sb_grp_amo_op = item.amo_op;
    top_->sb_grp_amo_offset = item.amo_offset;
    top_->sb_grp_amo_size = item.amo_size;
    top_->sb_grp_amo_operand = item.amo_operand;
  }
  top_->sb_grp_next_valid = items_.size() > 1 && items_[1].kind == ITEM_GROUP;
  top_->sb_grp_next_head = items_.size() > 1 ? items_[1].head : 0;
  top_->sb_grp_next_count = items_.size() > 1 ? items_[1].count : 0;
  for (int e = 0; e < SB_ENTRIES; e++) {
    set_bits(top_->sb_entry_line, e * 42, 42, entries_[e].line);
    set_bits(top_->sb_entry_full, e, 1, entries_[e].mask == FULL_MASK);
  }

  // maintenance pipeline results and read data
  const bool fill_slot = cycle_ <= fill_block_until_ && fill_block_until_ != 0;
  top_->l1_grp_ready = !in_reset_ && !fill_slot && chance() < settings_.l1_ready;
  auto result = results_.find(cycle_);
  top_->l1_grp_res_valid = result != results_.end();
  if (result != results_.end()) {
    top_->l1_grp_res_code = result->second.code;
    if ((result->second.code == RES_FAIL_S || result->second.code == RES_FAIL_I) && !items_.empty())
      items_.front().fails++;
    top_->l1_grp_res_slot = result->second.slot;
    top_->l1_grp_res_way = result->second.way;
    top_->l1_grp_res_pass = result->second.pass;
    results_.erase(result);
  } else {
    top_->l1_grp_res_code = below(8);
    top_->l1_grp_res_slot = below(GROUP_LINES);
  }
  auto data = read_data_.find(cycle_);
  if (data != read_data_.end()) {
    top_->l1_rdata_valid = 1;
    top_->l1_rdata_dest = data->second.dest;
    top_->l1_rdata_tag = data->second.tag;
    set_line(top_->l1_rdata, 0, data->second.data);
    read_data_.erase(data);
  } else if (chance() < settings_.spurious) {
    Bytes junk;
    for (auto& byte : junk) byte = uint8_t(random_());
    top_->l1_rdata_valid = 1;
    top_->l1_rdata_dest = chance() < 0.5 ? DEST_SNOOP : DEST_VICTIM;
    top_->l1_rdata_tag = below(GROUP_LINES);
    set_line(top_->l1_rdata, 0, junk);
  } else {
    top_->l1_rdata_valid = 0;
  }

  // mshr and parking buffer
  const bool prefetch_open = chance() < settings_.prefetch_ready;
  top_->mshr_grp_pf_ready = 0;
  top_->mshr_grp_ord_ready = !in_reset_ && !ordered_busy_ && !regain_busy_ && chance() < settings_.ordered_ready;
  park_empty_ = chance() < settings_.park_empty;
  top_->snp_park_empty = park_empty_;

  top_->clk = 0;
  top_->l1_grp_bw_grant = 0;
  top_->eval();

  // like hsb_mshr, refuse a prefetch of a line that has one in flight
  top_->mshr_grp_pf_ready = !in_reset_ && prefetch_open && !prefetch_busy(top_->grp_mshr_pf_line);
  top_->eval();

  // same-cycle answers: sb reads and bank grants, lower port first on a pair
  for (int p = 0; p < BULK_PORTS; p++) {
    const int index = int(get_bits(top_->grp_sb_read_index, p * IDX_BITS, IDX_BITS));
    set_line(top_->sb_grp_read_data, p, entries_[index].data);
  }
  top_->eval();
  unsigned pairs = 0;
  uint32_t grant = 0;
  for (int p = 0; p < BULK_PORTS; p++) {
    if (!get_bits(top_->grp_l1_bw_valid, p, 1)) continue;
    const int pair = int(get_bits(top_->grp_l1_bw_set, p * SET_BITS, SET_BITS)) & 3;
    if ((pairs >> pair) & 1) continue;
    if (chance() < settings_.grant) {
      pairs |= 1u << pair;
      grant |= 1u << p;
    }
  }
  top_->l1_grp_bw_grant = grant;
  top_->eval();
}

void Bench::handle_request(int op, uint64_t line_address, int slot, bool need, int pass) {
  // a probe may be for the head item or for the next sealed group
  if (op == GOP_PROBE) {
    const PoolLine* probed = nullptr;
    for (size_t n = 0; n < std::min<size_t>(2, items_.size()) && !probed; n++) {
      const Item& item = items_[n];
      if (item.kind == ITEM_FENCE || (n == 1 && item.kind != ITEM_GROUP) || slot >= item.count) continue;
      if (pool_line(item, slot).line == line_address) probed = &pool_line(item, slot);
    }
    if (!probed) {
      error("probe of a line outside the head and next items");
      return;
    }
    results_[cycle_ + 2] = Result{probed->state == ST_E ? RES_OWNED : RES_NOT_OWNED, slot, probed->way, pass};
    return;
  }
  if (items_.empty() || items_.front().kind == ITEM_FENCE || slot >= items_.front().count) {
    error("pipeline request without a group slot");
    return;
  }
  Item& item = items_.front();
  PoolLine& line = pool_line(item, slot);
  if (line.line != line_address) error("request line is not the slot's line");
  if (op != GOP_LOCK) {
    error("unknown pipeline op");
    return;
  }

  // no lock phase starts for an item of the held epoch
  if (!item_locked_ && hold_ && item.epoch == epoch_) error("lock phase started under the hold");
  item_locked_ = true;

  // squash by pass bit
  if (squash_ && pass == squash_pass_) {
    results_[cycle_ + 2] = Result{RES_SQUASHED, slot, 0, pass};
    stat_squashes_++;
    return;
  }
  squash_ = false;

  const bool entry_full = entries_[(item.head + slot) % SB_ENTRIES].mask == FULL_MASK;
  const bool need_expected = item.kind == ITEM_AMO || !entry_full;
  if (need != need_expected) error("need_data does not match the entry mask");
  if (slots_[slot].held) error("lock of a line already held");
  for (int s = 0; s < item.count; s++)
    if (rank_of(pool_line(item, s).line) < rank_of(line.line) && !slots_[s].held)
      error("lock requested before a lower rank is held");

  if (slots_[slot].fail_code >= 0) error("lock issued again after a failed lock");
  if (line.state == ST_E) {
    if (item.prefetch_generation[slot] >= 0) stat_locked_first_++;
    line.locked = true;
    slots_[slot].held = true;
    slots_[slot].need = need;
    slots_[slot].lock_data = line.data;
    slots_[slot].lock_data_valid = true;
    results_[cycle_ + 2] = Result{RES_LOCKED, slot, line.way, pass};
    if (need) read_data_[cycle_ + 3] = ReadData{DEST_MERGE, slot, line.data};
    stat_locks_++;
  } else {
    const int code = line.state == ST_S ? RES_FAIL_S : RES_FAIL_I;
    line.ordered = true;
    slots_[slot].fail_code = code;
    slots_[slot].fail_way = code == RES_FAIL_S ? line.way : below(L1_WAYS);
    slots_[slot].fail_cycle = cycle_ + 2;
    slots_[slot].filled = false;
    results_[cycle_ + 2] = Result{code, slot, slots_[slot].fail_way, pass};
    if (settings_.regain > 0 && !regain_busy_ && chance() < settings_.regain) {
      regain_busy_ = true;
      regain_pool_ = item.pool_index[slot];
      regain_kind_ = below(3);
      regain_snoop_at_ = cycle_ + 2 + below(4);
      regain_fill_at_ = regain_snoop_at_ + 1 + below(10);
      regain_free_at_ = regain_fill_at_ + 2 + below(6);
    }
    squash_ = true;
    squash_pass_ = pass;
    stat_fails_++;
  }
}

void Bench::observe() {
  // s_fence_done is a port of the block, which hsb_top alone holds low in reset;
  // the top-level harness checks it there
  if (in_reset_) {
    if (top_->grp_l1_valid || top_->grp_mshr_pf_valid || top_->grp_mshr_ord_valid ||
        top_->grp_l1_bw_valid || top_->grp_sb_done || top_->grp_l1_unlock ||
        top_->s_amo_resp_valid || top_->grp_sb_merge_valid || top_->grp_ev_group)
      error("valid output during reset");
    return;
  }

  // maintenance pipeline request
  first_lock_waiting_ = top_->grp_l1_valid && !top_->l1_grp_ready && top_->grp_l1_op == GOP_LOCK && !item_locked_;
  if (top_->grp_l1_valid && top_->l1_grp_ready)
    handle_request(top_->grp_l1_op, top_->grp_l1_line, top_->grp_l1_slot, top_->grp_l1_need_data,
                   top_->grp_l1_pass);

  // prefetch
  if (top_->grp_mshr_pf_valid && !top_->mshr_grp_pf_ready) stat_refusals_++;
  if (top_->grp_mshr_pf_valid && top_->mshr_grp_pf_ready) {
    // the head item or the next sealed group, which may hold the same line; a
    // line is prefetched once for each item until a failed lock, and never once
    // its lock is held or asked for on the reserved mshr
    int found = -1;
    size_t owner = 0;
    std::string refusal = "prefetch of a line outside the head and next items";
    for (size_t n = 0; n < std::min<size_t>(2, items_.size()) && found < 0; n++) {
      const Item& item = items_[n];
      if (item.kind == ITEM_FENCE || (n == 1 && item.kind != ITEM_GROUP)) continue;
      for (int s = 0; s < item.count && found < 0; s++) {
        if (pool_line(item, s).line != top_->grp_mshr_pf_line) continue;
        if (item.prefetch_generation[s] == item.fails) {
          refusal = "prefetch repeated without a failed lock in between";
        } else if (n == 0 && slots_[s].held) {
          refusal = "prefetch of a held line";
        } else if (n == 0 && ordered_busy_ && ordered_slot_ == s) {
          refusal = "prefetch of the line of the ordered request";
        } else {
          found = s;
          owner = n;
        }
      }
    }
    if (found < 0) {
      error(refusal);
    } else {
      Item& item = items_[owner];
      PoolLine& line = pool_line(item, found);
      // a fill seen in the last two cycles may not have reached the sequencer yet
      if (line.state == ST_E && cycle_ > line.owned_since + 2) error("prefetch of an owned line");
      item.prefetch_generation[found] = item.fails;
      (owner == 0 ? stat_prefetch_head_ : stat_prefetch_next_)++;
      if (hold_ && item.epoch == epoch_) stat_prefetch_held_++;
      prefetches_.emplace(cycle_ + 2 + below(settings_.prefetch_delay), item.pool_index[found]);
    }
  }

  // ordered request, never after a fill of its line has passed the failed lock
  if (top_->grp_mshr_ord_valid && top_->mshr_grp_ord_ready) {
    const int slot = top_->grp_mshr_ord_slot;
    const bool known = !items_.empty() && slot < items_.front().count && slots_[slot].fail_code >= 0 &&
                       !slots_[slot].held;
    if (!known) {
      error("ordered request without a failed lock");
    } else if (top_->grp_mshr_ord_upgrade && pool_line(items_.front(), slot).state == ST_E) {
      error("upgrade for a line that is owned again");
    } else {
      // an upgrade turns into ReadUnique once a fill of its line has passed the failed lock
      const bool upgrade = slots_[slot].fail_code == RES_FAIL_S && !slots_[slot].filled;
      if (slots_[slot].fail_code == RES_FAIL_S && slots_[slot].filled) stat_redo_++;
      if (slots_[slot].filled && pool_line(items_.front(), slot).state == ST_E) stat_redo_locked_++;
      if (top_->grp_mshr_ord_upgrade != upgrade) error("ordered request kind");
      if (upgrade && top_->grp_mshr_ord_way != slots_[slot].fail_way) error("upgrade way");
      if (top_->grp_mshr_ord_line != pool_line(items_.front(), slot).line) error("ordered request line");
      ordered_busy_ = true;
      ordered_slot_ = slot;
      ordered_upgrade_ = upgrade;
      fill_pending_ = true;
      fill_cycle_ = cycle_ + 1 + below(settings_.ordered_delay);
    }
  }

  // merge into the sb entry
  if (top_->grp_sb_merge_valid) {
    const int index = top_->grp_sb_merge_index;
    const Bytes data = get_line(top_->grp_sb_merge_data, 0);
    const Item* item = items_.empty() ? nullptr : &items_.front();
    int slot = -1;
    if (item)
      for (int s = 0; s < item->count; s++)
        if ((item->head + s) % SB_ENTRIES == index) slot = s;
    if (slot < 0 || !slots_[slot].lock_data_valid || data != slots_[slot].lock_data) {
      error("merge does not carry the data of the operation that set the lock");
    } else {
      Entry& entry = entries_[index];
      for (int b = 0; b < 64; b++)
        if (!((entry.mask >> b) & 1)) entry.data[b] = data[b];
      entry.mask = FULL_MASK;
    }
  }

  // bulk writes
  for (int p = 0; p < BULK_PORTS; p++) {
    if (!get_bits(top_->l1_grp_bw_grant, p, 1)) continue;
    const int set = int(get_bits(top_->grp_l1_bw_set, p * SET_BITS, SET_BITS));
    const int way = int(get_bits(top_->grp_l1_bw_way, p * WAY_BITS, WAY_BITS));
    const Bytes data = get_line(top_->grp_l1_bw_data, p);
    if (items_.empty() || items_.front().kind == ITEM_FENCE) {
      error("bulk write without a group");
      continue;
    }
    Item& item = items_.front();
    int slot = -1;
    for (int s = 0; s < item.count; s++) {
      const PoolLine& line = pool_line(item, s);
      if (int(line.line & (L1_SETS - 1)) == set && line.way == way) slot = s;
    }
    if (slot < 0) {
      error("bulk write to a set and way outside the group");
      continue;
    }
    if (!slots_[slot].held) error("bulk write of a line that is not locked");
    if (slots_[slot].written) error("line written twice");
    for (int s = 0; s < item.count; s++)
      if (!slots_[s].held) error("bulk write before every line is locked");
    if (data != expected_line(slot)) error("bulk write data differs from the merged line");
    slots_[slot].written = true;
    pool_line(item, slot).data = data;
    stat_lines_++;
  }

  // completion
  if (top_->grp_amo_busy && (items_.empty() || items_.front().kind != ITEM_AMO))
    error("amo busy without an amo item");
  if (top_->grp_l1_unlock && !top_->grp_sb_done) error("unlock without done");
  if (top_->s_fence_done && !top_->grp_sb_done) error("fence done without done");
  if (top_->s_amo_resp_valid && !top_->grp_sb_done) error("amo response without done");
  if (top_->grp_sb_done) {
    if (items_.empty()) {
      error("done without an item");
      return;
    }
    Item& item = items_.front();
    if (item.kind == ITEM_FENCE) {
      if (!top_->s_fence_done) error("fence finished without s_fence_done");
      if (top_->grp_l1_unlock) error("unlock on a fence");
    } else {
      if (!top_->grp_l1_unlock) error("group finished without unlock");
      if (!top_->grp_ev_group) error("group finished without event");
      for (int s = 0; s < item.count; s++)
        if (!slots_[s].written) error("unlock before every line is written");
    }
    if (item.kind == ITEM_AMO) {
      if (!top_->s_amo_resp_valid) {
        error("amo finished without response");
      } else {
        const int bytes = item.amo_size == 2 ? 4 : 8;
        uint64_t old_value = 0;
        for (int b = 0; b < bytes; b++)
          old_value |= uint64_t(slots_[0].lock_data[item.amo_offset + b]) << (8 * b);
        if (top_->s_amo_resp_data != old_value) error("amo response value");
      }
    } else if (top_->s_amo_resp_valid) {
      error("amo response on another item");
    }
    for (int s = 0; s < item.count; s++) pool_line(item, s).locked = false;
    sb_head_ = (sb_head_ + item.count) % SB_ENTRIES;
    sb_used_ -= item.count;
    items_.pop_front();
    completed_++;
    last_done_ = cycle_;
    refill();
    head_changed();
  } else if (top_->s_fence_done || top_->s_amo_resp_valid || top_->grp_ev_group) {
    error("completion pulse without done");
  }
}

void Bench::tick() {
  drive();
  observe();
  top_->clk = 1;
  top_->eval();
  cycle_++;
}

bool Bench::run(const Settings& settings) {
  settings_ = settings;
  random_.seed(settings.seed);
  errors_ = 0;
  generated_ = completed_ = 0;
  stat_locks_ = stat_fails_ = stat_squashes_ = stat_lines_ = stat_resets_ = 0;
  stat_changes_ = stat_held_items_ = stat_hold_on_lock_ = 0;
  stat_prefetch_head_ = stat_prefetch_next_ = stat_prefetch_held_ = 0;
  stat_nacks_ = stat_refusals_ = stat_locked_first_ = stat_arrived_ = 0;
  stat_withdrawn_ = stat_redo_ = stat_redo_locked_ = stat_regained_ = stat_fill_fails_ = 0;
  epoch_ = 0;
  hold_ = false;
  first_lock_waiting_ = false;
  const uint64_t errors_before = context_->errorCount();

  // pool: random lines, one fixed way each
  pool_.clear();
  std::map<int, unsigned> ways_used;
  while (int(pool_.size()) < settings.pool) {
    PoolLine line;
    line.line = random_() & ((1ull << 42) - 1);
    const int set = int(line.line & (L1_SETS - 1));
    if (ways_used[set] == (1u << L1_WAYS) - 1) continue;
    bool duplicate = false;
    for (auto& other : pool_) duplicate |= other.line == line.line;
    if (duplicate) continue;
    do line.way = below(L1_WAYS);
    while ((ways_used[set] >> line.way) & 1);
    ways_used[set] |= 1u << line.way;
    const double state = chance();
    line.state = state < settings.owned ? ST_E : state < settings.owned + settings.shared ? ST_S : ST_I;
    for (auto& byte : line.data) byte = uint8_t(random_());
    pool_.push_back(line);
  }

  // amo corner values
  corner_items_.clear();
  corner_next_ = 0;
  if (settings.amo_corners) {
    const uint64_t corners[] = {0,
                                1,
                                0x7fffffffull,
                                0x80000000ull,
                                0xffffffffull,
                                0x80000001ull,
                                0x7fffffffffffffffull,
                                0x8000000000000000ull,
                                FULL_MASK,
                                0xffffffff7fffffffull,
                                0x00000000fffffffeull,
                                0x123456789abcdef0ull};
    for (int size = 2; size <= 3; size++)
      for (int op = 0; op < 9; op++)
        for (uint64_t a : corners)
          for (uint64_t b : corners) {
            Item item;
            item.kind = ITEM_AMO;
            item.count = 1;
            item.prefetch_generation.assign(1, -1);
            item.pool_index.push_back(below(int(pool_.size())));
            item.amo_op = op;
            item.amo_size = size;
            item.amo_offset = below(64) & ~((1 << size) - 1);
            item.amo_operand = b;
            item.amo_old_override = a;
            item.override_old = true;
            Entry entry;
            entry.line = pool_[item.pool_index[0]].line;
            for (auto& byte : entry.data) byte = uint8_t(random_());
            item.original.push_back(entry);
            corner_items_.push_back(item);
          }
    settings_.items = int(corner_items_.size());
  }

  // reset, then traffic
  in_reset_ = true;
  reset_models();
  for (auto& entry : entries_) entry = Entry();
  for (int i = 0; i < 3; i++) tick();
  in_reset_ = false;
  refill();
  head_changed();
  last_done_ = cycle_;
  reset_at_ = settings.reset_every ? cycle_ + settings.reset_every / 2 + below(settings.reset_every) : 0;
  const uint64_t start = cycle_;

  while (completed_ < settings_.items || !items_.empty()) {
    if (reset_at_ && cycle_ >= reset_at_) {
      // reset in mid-traffic: the sb loses its items, the models start over
      in_reset_ = true;
      reset_models();
      stat_resets_++;
      const int length = 1 + below(3);
      for (int i = 0; i < length; i++) tick();
      in_reset_ = false;
      refill();
      head_changed();
      last_done_ = cycle_;
      reset_at_ = cycle_ + settings.reset_every / 2 + below(settings.reset_every);
      if (generated_ >= settings_.items && items_.empty()) break;
    }
    tick();
    if (cycle_ - last_done_ > 20000) {
      error("no progress for 20000 cycles");
      break;
    }
    if (items_.empty() && generated_ >= settings_.items) break;
  }

  if (settings.change > 0 && stat_prefetch_held_ == 0) error("no prefetch of a held item went out");
  if (settings.min_prefetched > 0 && stat_prefetch_next_ == 0) error("no prefetch for a next group went out");
  if (stat_locked_first_ < settings.min_prefetched * stat_lines_)
    error("only " + std::to_string(stat_locked_first_) + " of " + std::to_string(stat_lines_) +
          " lines locked at the first try after their prefetch");
  if (settings.regain > 0 && stat_redo_locked_ == 0) error("no ordered request went out for a line owned again");
  if (settings.fill_fail > 0 && stat_fill_fails_ == 0) error("no locked fill failed");
  const uint64_t assertion_errors = context_->errorCount() - errors_before;
  const bool pass = errors_ == 0 && assertion_errors == 0;
  std::printf("%s %-22s sb=%d groups_of=%d: %d items, %d lines, %d locks, %d failed locks, %d squashed, %d resets, "
              "%llu cycles%s\n",
              pass ? "PASS" : "FAIL", settings.name.c_str(), SB_ENTRIES, GROUP_LINES, completed_, stat_lines_,
              stat_locks_, stat_fails_, stat_squashes_, stat_resets_, (unsigned long long)(cycle_ - start),
              assertion_errors ? " (assertion failures)" : "");
  std::printf("     %-22s prefetches %d head, %d next, %d nacked, %d arrived, %d offers refused; %d lines locked "
              "after their prefetch\n",
              "", stat_prefetch_head_, stat_prefetch_next_, stat_nacks_, stat_arrived_, stat_refusals_,
              stat_locked_first_);
  std::printf("     %-22s %d ordered requests behind a fill of their line, %d upgrades sent as ReadUnique, "
              "%d requests for a line owned again, %d lines regained, %d locked fills failed\n",
              "", stat_withdrawn_, stat_redo_, stat_redo_locked_, stat_regained_, stat_fill_fails_);
  if (settings.change > 0 || settings.raise > 0)
    std::printf("     %-22s %d holds, %d items held at the head, %d holds raised on a waiting first lock\n", "",
                stat_changes_, stat_held_items_, stat_hold_on_lock_);
  if (settings.change > 0 || settings.raise > 0)
    std::printf("     %-22s %d prefetches of held items\n", "", stat_prefetch_held_);
  return pass;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);
  Bench bench(context.get());

  std::vector<Settings> tests;
  Settings base;

  Settings fences = base;
  fences.name = "fence_stream";
  fences.seed = 11;
  fences.group_weight = 0;
  fences.fence_weight = 1;
  fences.items = 300;
  tests.push_back(fences);

  Settings owned = base;
  owned.name = "groups_all_owned";
  owned.seed = 12;
  owned.owned = 1.0;
  owned.snoop = 0;
  owned.l1_ready = 1.0;
  owned.grant = 1.0;
  owned.park_empty = 1.0;
  owned.spurious = 0;
  owned.items = 300;
  tests.push_back(owned);

  Settings random_states = base;
  random_states.name = "groups_random";
  random_states.seed = 13;
  random_states.items = 600;
  tests.push_back(random_states);

  Settings contention = base;
  contention.name = "groups_lock_failures";
  contention.seed = 14;
  contention.pool = 24;
  contention.owned = 0.1;
  contention.shared = 0.5;
  contention.snoop = 0.2;
  contention.nack = 0.7;
  contention.l1_ready = 0.6;
  contention.park_empty = 0.4;
  contention.items = 400;
  tests.push_back(contention);

  Settings narrow_rank = base;
  narrow_rank.name = "groups_small_modulus";
  narrow_rank.seed = 15;
  narrow_rank.rank_bits = log2c(GROUP_LINES) + 1;
  narrow_rank.pool = 64;
  narrow_rank.items = 400;
  tests.push_back(narrow_rank);

  Settings slow = base;
  slow.name = "groups_backpressure";
  slow.seed = 16;
  slow.l1_ready = 0.3;
  slow.grant = 0.2;
  slow.prefetch_ready = 0.05;
  slow.ordered_ready = 0.1;
  slow.ordered_delay = 80;
  slow.park_empty = 0.2;
  slow.full = 0.0;
  slow.items = 200;
  tests.push_back(slow);

  Settings corners = base;
  corners.name = "amo_corners";
  corners.seed = 17;
  corners.group_weight = 0;
  corners.amo_weight = 1;
  corners.snoop = 0;
  corners.amo_corners = true;
  tests.push_back(corners);

  Settings amo_random = base;
  amo_random.name = "amo_random";
  amo_random.seed = 18;
  amo_random.group_weight = 0;
  amo_random.amo_weight = 1;
  amo_random.items = 500;
  tests.push_back(amo_random);

  Settings mixed = base;
  mixed.name = "mixed_items";
  mixed.seed = 19;
  mixed.group_weight = 4;
  mixed.fence_weight = 1;
  mixed.amo_weight = 1;
  mixed.items = 800;
  tests.push_back(mixed);

  Settings resets = base;
  resets.name = "reset_in_traffic";
  resets.seed = 20;
  resets.group_weight = 4;
  resets.fence_weight = 1;
  resets.amo_weight = 1;
  resets.reset_every = 300;
  resets.items = 600;
  tests.push_back(resets);

  Settings hold = base;
  hold.name = "lock_hold";
  hold.seed = 21;
  hold.group_weight = 4;
  hold.fence_weight = 1;
  hold.amo_weight = 1;
  hold.l1_ready = 0.5;
  hold.change = 0.004;
  hold.raise = 0.02;
  hold.items = 800;
  tests.push_back(hold);

  Settings cold = base;
  cold.name = "prefetch_cold";
  cold.seed = 22;
  cold.owned = 0.0;
  cold.shared = 0.1;
  cold.pool = 400;
  cold.snoop = 0.5;
  cold.nack = 0.0;
  cold.prefetch_ready = 1.0;
  cold.l1_ready = 0.9;
  cold.park_empty = 1.0;
  cold.prefetch_delay = 40;
  cold.items = 400;
  cold.min_prefetched = 0.6;
  tests.push_back(cold);

  Settings nacked = base;
  nacked.name = "prefetch_nacked";
  nacked.seed = 23;
  nacked.owned = 0.0;
  nacked.nack = 1.0;
  nacked.prefetch_ready = 0.7;
  nacked.items = 300;
  tests.push_back(nacked);

  // the ordered request is refused while another transaction of the block has its
  // line, which is snooped away and comes back owned, shared or not at all
  Settings stale = base;
  stale.name = "ordered_stale_result";
  stale.seed = 24;
  stale.pool = 24;
  stale.owned = 0.1;
  stale.shared = 0.6;
  stale.ordered_ready = 0.9;
  stale.regain = 0.8;
  stale.fill_fail = 0.2;
  stale.items = 300;
  tests.push_back(stale);

  // +seed=N moves every test to another fixed seed
  uint32_t seed_offset = 0;
  const std::string seed_arg = context->commandArgsPlusMatch("seed=");
  if (!seed_arg.empty()) seed_offset = uint32_t(std::stoul(seed_arg.substr(6)));

  int passed = 0;
  int failed = 0;
  for (auto test : tests) {
    test.seed += 1000 * seed_offset;
    if (bench.run(test))
      passed++;
    else
      failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
