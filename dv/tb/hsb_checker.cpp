#include <algorithm>
#include <sstream>

#include "hsb_tb.h"

namespace {

constexpr uint64_t kChunkScale[4] = {0x9e37, 0x7f4b, 0x3c6f, 0xd2a5};

uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

uint64_t extract(uint64_t value, int offset, int bytes) {
  uint64_t shifted = value >> (8 * offset);
  return bytes == 8 ? shifted : (shifted & ((1ull << (8 * bytes)) - 1));
}

}  // namespace

std::string hex(uint64_t v) {
  std::ostringstream out;
  out << "0x" << std::hex << v;
  return out.str();
}

uint64_t amo_compute(int op, int size, uint64_t old_value, uint64_t operand) {
  bool word = size == 2;
  uint64_t mask = word ? 0xffffffffull : ~0ull;
  uint64_t a = old_value & mask;
  uint64_t b = operand & mask;
  int64_t sa = word ? static_cast<int64_t>(static_cast<int32_t>(a)) : static_cast<int64_t>(a);
  int64_t sb = word ? static_cast<int64_t>(static_cast<int32_t>(b)) : static_cast<int64_t>(b);
  uint64_t result = 0;
  switch (op) {
    case 0: result = b; break;
    case 1: result = a + b; break;
    case 2: result = a & b; break;
    case 3: result = a | b; break;
    case 4: result = a ^ b; break;
    case 5: result = sa < sb ? a : b; break;
    case 6: result = sa > sb ? a : b; break;
    case 7: result = a < b ? a : b; break;
    default: result = a > b ? a : b; break;
  }
  return result & mask;
}

Checker::Checker() {
  last_load_node.fill(-1);
  last_store_node.fill(-1);
  last_fence_node.fill(-1);
}

Pool Checker::pool_of(uint64_t addr) const {
  auto it = pools.find(addr >> 6);
  return it == pools.end() ? Pool::None : it->second;
}

void Checker::add_lines(Pool pool, const std::vector<uint64_t>& lines) {
  for (uint64_t line : lines) pools[line] = pool;
}

uint64_t Checker::encode(uint64_t word, int j) const {
  uint64_t salt = mix(word);
  uint64_t value = 0;
  for (int k = 0; k < 4; ++k) {
    uint64_t chunk = (static_cast<uint64_t>(j) * kChunkScale[k] + (salt >> (16 * k))) & 0xffff;
    value |= chunk << (16 * k);
  }
  return value;
}

uint64_t Checker::init_value(uint64_t word) const { return encode(word, 0); }

void Checker::init_line(uint64_t line, Line& data) const {
  for (int w = 0; w < 8; ++w) {
    uint64_t value = init_value(line * 8 + w);
    for (int b = 0; b < 8; ++b) data[w * 8 + b] = static_cast<uint8_t>(value >> (8 * b));
  }
}

int Checker::add_node(const std::string& name) {
  edges.emplace_back();
  node_names.push_back(name);
  graph_nodes++;
  return static_cast<int>(edges.size()) - 1;
}

void Checker::add_edge(int from, int to) {
  if (from < 0 || to < 0 || from == to) return;
  edges[from].push_back(to);
  graph_edges++;
}

int Checker::new_store(int core, uint64_t seq, uint64_t addr, uint64_t& value) {
  uint64_t word = addr >> 3;
  WordState& state = words[word];
  if (state.writers.empty()) {
    StoreRec init;
    init.core = -1;
    init.word = word;
    init.value = init_value(word);
    init.committed = true;
    init.observed = true;
    state.by_value[init.value] = 0;
    state.writers.push_back(static_cast<int>(stores.size()));
    stores.push_back(init);
  }
  int j = static_cast<int>(state.writers.size());
  if (j >= 65536) harness->fail("checker: more than 65535 stores to word " + hex(word * 8));
  StoreRec rec;
  rec.core = core;
  rec.seq = seq;
  rec.word = word;
  rec.j = j;
  rec.value = encode(word, j);
  value = rec.value;
  state.by_value[rec.value] = j;
  state.writers.push_back(static_cast<int>(stores.size()));
  stores.push_back(rec);
  return static_cast<int>(stores.size()) - 1;
}

void Checker::on_flush(int store_ref) { stores[store_ref].flushed = true; }

void Checker::on_commit(int core, const Instr& instr, uint64_t cycle) {
  Pool pool = pool_of(instr.addr);
  if (pool == Pool::Private) {
    auto& bytes = image[core];
    for (int b = 0; b < (1 << instr.size); ++b) bytes[instr.addr + b] = static_cast<uint8_t>(instr.data >> (8 * b));
    return;
  }
  if (pool != Pool::Shared || instr.store_ref < 0) return;
  StoreRec& rec = stores[instr.store_ref];
  rec.committed = true;
  rec.commit_cycle = cycle;
  rec.node = add_node("core " + std::to_string(core) + " store " + hex(instr.addr) + " #" + std::to_string(rec.j) +
                      " seq " + std::to_string(instr.seq));
  add_edge(last_store_node[core], rec.node);
  add_edge(last_load_node[core], rec.node);
  add_edge(last_fence_node[core], rec.node);
  last_store_node[core] = rec.node;
  own_last[core][rec.word] = instr.store_ref;
}

void Checker::on_fence(int core) {
  int node = add_node("core " + std::to_string(core) + " fence");
  add_edge(last_store_node[core], node);
  add_edge(last_load_node[core], node);
  add_edge(last_fence_node[core], node);
  last_fence_node[core] = node;
}

void Checker::on_load(int core, const Instr& instr, uint64_t cycle) {
  Pool pool = pool_of(instr.addr);
  int bytes = 1 << instr.size;
  if (pool == Pool::Private) {
    private_loads++;
    uint64_t expect = 0;
    for (int b = bytes - 1; b >= 0; --b) {
      uint64_t addr = instr.addr + b;
      auto it = image[core].find(addr);
      uint8_t byte = it != image[core].end() ? it->second
                                             : static_cast<uint8_t>(init_value(addr >> 3) >> (8 * (addr & 7)));
      expect = (expect << 8) | byte;
    }
    if (expect != instr.value)
      harness->fail("core " + std::to_string(core) + ": load " + hex(instr.addr) + " size " + std::to_string(bytes) +
                    " seq " + std::to_string(instr.seq) + " returned " + hex(instr.value) + ", expected " + hex(expect));
    return;
  }
  if (pool != Pool::Shared) return;
  LoadRec rec;
  rec.core = core;
  rec.seq = instr.seq;
  rec.addr = instr.addr;
  rec.size = instr.size;
  rec.value = instr.value;
  rec.cycle = cycle;
  auto it = own_last[core].find(instr.addr >> 3);
  rec.own_last = it == own_last[core].end() ? -1 : it->second;
  rec.node = add_node("core " + std::to_string(core) + " load " + hex(instr.addr) + " = " + hex(instr.value) + " seq " +
                      std::to_string(instr.seq));
  add_edge(last_load_node[core], rec.node);
  add_edge(last_fence_node[core], rec.node);
  last_load_node[core] = rec.node;
  loads.push_back(rec);
}

void Checker::on_amo(int core, const Instr& instr, uint64_t cycle) {
  (void)cycle;
  on_fence(core);
  Pool pool = pool_of(instr.addr);
  uint64_t aligned = instr.addr & ~((1ull << instr.size) - 1);
  if (pool == Pool::Private) {
    auto& bytes = image[core];
    uint64_t old_value = 0;
    for (int b = (1 << instr.size) - 1; b >= 0; --b) {
      uint64_t addr = aligned + b;
      auto it = bytes.find(addr);
      uint8_t byte = it != bytes.end() ? it->second : static_cast<uint8_t>(init_value(addr >> 3) >> (8 * (addr & 7)));
      old_value = (old_value << 8) | byte;
    }
    if (instr.value != old_value)
      harness->fail("core " + std::to_string(core) + ": amo op " + std::to_string(instr.amo_op) + " size " +
                    std::to_string(1 << instr.size) + " at " + hex(aligned) + " returned " + hex(instr.value) +
                    ", expected old value " + hex(old_value));
    uint64_t new_value = amo_compute(instr.amo_op, instr.size, old_value, instr.data);
    for (int b = 0; b < (1 << instr.size); ++b) bytes[aligned + b] = static_cast<uint8_t>(new_value >> (8 * b));
    return;
  }
  if (pool == Pool::Amo) {
    uint64_t word = aligned >> 3;
    amo_count[word]++;
    if (!amo_results[word].insert(instr.value).second && amo_checks)
      harness->fail("core " + std::to_string(core) + ": two amo adds at " + hex(aligned) + " returned the same old value " +
                    hex(instr.value));
  }
}

void Checker::on_home_write(uint64_t line, const Line& before, const Line& after, int core, uint64_t cycle) {
  if (pool_of(line << 6) != Pool::Shared) return;
  for (int w = 0; w < 8; ++w) {
    uint64_t old_value = 0;
    uint64_t new_value = 0;
    for (int b = 7; b >= 0; --b) {
      old_value = (old_value << 8) | before[w * 8 + b];
      new_value = (new_value << 8) | after[w * 8 + b];
    }
    if (old_value == new_value) continue;
    uint64_t word = line * 8 + w;
    WordState& state = words[word];
    auto it = state.by_value.find(new_value);
    std::string where = "home: line " + hex(line) + " word " + std::to_string(w) + " from core " + std::to_string(core);
    if (it == state.by_value.end()) {
      harness->fail(where + " holds " + hex(new_value) + ", which no store wrote");
      continue;
    }
    StoreRec& rec = stores[state.writers[it->second]];
    if (rec.core != core)
      harness->fail(where + " carries a store of core " + std::to_string(rec.core) + " that it did not own");
    else if (rec.flushed)
      harness->fail(where + " carries a flushed store (seq " + std::to_string(rec.seq) + ")");
    else if (!rec.committed)
      harness->fail(where + " carries an uncommitted store (seq " + std::to_string(rec.seq) + ")");
    else if (rec.observed)
      harness->fail(where + " returns to an older value " + hex(new_value));
    else if (reset_between(core, rec.commit_cycle, cycle + 1))
      harness->fail(where + " carries a store (seq " + std::to_string(rec.seq) + ") that a later reset of its core lost");
    else {
      rec.observed = true;
      state.observed.push_back(it->second);
    }
  }
}

void Checker::on_reset(int core, uint64_t cycle, Home& home) {
  reset_cycles[core].push_back(cycle);
  last_load_node[core] = last_store_node[core] = last_fence_node[core] = -1;
  own_last[core].clear();
  for (auto& entry : private_owner) {
    if (entry.second != core) continue;
    Line& data = home.mem(entry.first);
    for (int b = 0; b < 64; ++b) image[core][(entry.first << 6) + b] = data[b];
  }
  amo_checks = false;
}

bool Checker::reset_between(int core, uint64_t from, uint64_t until) const {
  for (uint64_t reset : reset_cycles[core])
    if (reset >= from && reset < until) return true;
  return false;
}

bool Checker::find_cycle(std::string& text) {
  size_t n = edges.size();
  std::vector<int> indegree(n, 0);
  for (auto& list : edges)
    for (int to : list) indegree[to]++;
  std::vector<int> ready;
  for (size_t i = 0; i < n; ++i)
    if (!indegree[i]) ready.push_back(static_cast<int>(i));
  size_t seen = 0;
  while (!ready.empty()) {
    int node = ready.back();
    ready.pop_back();
    seen++;
    for (int to : edges[node])
      if (--indegree[to] == 0) ready.push_back(to);
  }
  if (seen == n) return false;

  // every remaining node has a remaining predecessor, so walking backwards must repeat
  std::vector<int> predecessor(n, -1);
  std::vector<bool> left(n, false);
  for (size_t i = 0; i < n; ++i) left[i] = indegree[i] > 0;
  for (size_t from = 0; from < n; ++from) {
    if (!left[from]) continue;
    for (int to : edges[from])
      if (left[to]) predecessor[to] = static_cast<int>(from);
  }
  int start = -1;
  for (size_t i = 0; i < n; ++i)
    if (left[i]) {
      start = static_cast<int>(i);
      break;
    }
  std::vector<int> order;
  std::vector<int> position(n, -1);
  int node = start;
  while (node >= 0 && position[node] < 0) {
    position[node] = static_cast<int>(order.size());
    order.push_back(node);
    node = predecessor[node];
  }
  std::vector<int> loop;
  if (node >= 0)
    for (size_t i = static_cast<size_t>(position[node]); i < order.size(); ++i) loop.push_back(order[i]);
  std::reverse(loop.begin(), loop.end());
  order = loop;
  node = -1;
  std::ostringstream out;
  out << "tso happens-before cycle:";
  int shown = 0;
  for (size_t i = 0; i < order.size() && shown < 40; ++i, ++shown) out << " [" << node_names[order[i]] << "] ->";
  out << " back";
  text = out.str();
  return true;
}

void Checker::final_check(Home& home) {
  // private lines equal program order
  for (auto& entry : private_owner) {
    Line& data = home.mem(entry.first);
    for (int b = 0; b < 64; ++b) {
      uint64_t addr = (entry.first << 6) + b;
      auto it = image[entry.second].find(addr);
      uint8_t expect = it != image[entry.second].end() ? it->second
                                                        : static_cast<uint8_t>(init_value(addr >> 3) >> (8 * (addr & 7)));
      if (data[b] != expect) {
        harness->fail("final memory: byte " + hex(addr) + " of core " + std::to_string(entry.second) + " is " +
                      hex(data[b]) + ", expected " + hex(expect));
        return;
      }
    }
  }

  // amo words hold the sum of the adds
  if (amo_checks) {
    for (auto& entry : amo_count) {
      Line& data = home.mem(entry.first >> 3);
      uint64_t value = 0;
      for (int b = 7; b >= 0; --b) value = (value << 8) | data[(entry.first & 7) * 8 + b];
      uint64_t expect = init_value(entry.first) + entry.second;
      if (value != expect) {
        harness->fail("final memory: amo word " + hex(entry.first * 8) + " is " + hex(value) + ", expected " + hex(expect));
        return;
      }
      uint64_t first = init_value(entry.first);
      for (uint64_t result : amo_results[entry.first])
        if (result - first >= entry.second) {
          harness->fail("amo word " + hex(entry.first * 8) + " returned old value " + hex(result) + " outside the sequence");
          return;
        }
    }
  }

  // coherence order per word
  std::unordered_map<int, int> co_position;
  std::unordered_map<uint64_t, std::vector<int>> co_lists;
  for (auto& entry : words) {
    uint64_t word = entry.first;
    WordState& state = entry.second;
    std::array<std::vector<int>, kCores> own;
    for (size_t j = 1; j < state.writers.size(); ++j) {
      StoreRec& rec = stores[state.writers[j]];
      if (rec.committed && !rec.flushed) own[rec.core].push_back(state.writers[j]);
    }
    for (auto& list : own)
      std::sort(list.begin(), list.end(), [&](int a, int b) { return stores[a].seq < stores[b].seq; });
    std::array<size_t, kCores> cursor{};
    std::vector<int>& co = co_lists[word];
    co.push_back(state.writers[0]);
    for (int j : state.observed) {
      int ref = state.writers[j];
      int core = stores[ref].core;
      auto& list = own[core];
      auto found = std::find(list.begin() + static_cast<long>(cursor[core]), list.end(), ref);
      if (found == list.end()) {
        harness->fail("coherence order of " + hex(word * 8) + " contradicts program order of core " +
                      std::to_string(core) + " at seq " + std::to_string(stores[ref].seq));
        return;
      }

      // a store committed before a reset that precedes the commit of this one may have been lost, and no
      // observation places it, so it is left out of the order
      for (auto it = list.begin() + static_cast<long>(cursor[core]); it < found; ++it) {
        if (reset_between(core, stores[*it].commit_cycle, stores[ref].commit_cycle))
          harness->cover["store lost in a reset"]++;
        else
          co.push_back(*it);
      }
      co.push_back(ref);
      cursor[core] = static_cast<size_t>(found - list.begin()) + 1;
    }
    for (int core = 0; core < kCores; ++core)
      for (size_t i = cursor[core]; i < own[core].size(); ++i) {
        StoreRec& rec = stores[own[core][i]];
        if (reset_between(core, rec.commit_cycle, ~0ull)) {
          harness->cover["store lost in a reset"]++;
        } else {
          harness->fail("committed store of core " + std::to_string(core) + " to " + hex(word * 8) + " (seq " +
                        std::to_string(rec.seq) + ", value " + hex(rec.value) + ", committed at cycle " +
                        std::to_string(rec.commit_cycle) + ") never became visible");
          return;
        }
      }
    for (size_t i = 0; i < co.size(); ++i) co_position[co[i]] = static_cast<int>(i);
  }

  auto node_of = [&](int ref) {
    StoreRec& rec = stores[ref];
    if (rec.core >= 0) return rec.node;
    auto it = init_nodes.find(rec.word);
    if (it != init_nodes.end()) return it->second;
    int node = add_node("initial value of " + hex(rec.word * 8));
    init_nodes[rec.word] = node;
    return node;
  };
  for (auto& entry : co_lists) {
    std::vector<int>& co = entry.second;
    for (size_t i = 1; i < co.size(); ++i) add_edge(node_of(co[i - 1]), node_of(co[i]));
  }

  // reads-from and from-reads
  for (LoadRec& load : loads) {
    uint64_t word = load.addr >> 3;
    WordState& state = words[word];
    int offset = static_cast<int>(load.addr & 7);
    int bytes = 1 << load.size;
    std::vector<int> candidates;
    if (state.writers.empty()) {
      if (extract(init_value(word), offset, bytes) != load.value)
        harness->fail("core " + std::to_string(load.core) + ": load " + hex(load.addr) + " returned " + hex(load.value) +
                      ", which no store wrote");
      continue;
    }
    for (size_t j = 0; j < state.writers.size(); ++j)
      if (extract(stores[state.writers[j]].value, offset, bytes) == load.value) candidates.push_back(state.writers[j]);
    std::string where = "core " + std::to_string(load.core) + ": load " + hex(load.addr) + " seq " +
                        std::to_string(load.seq) + " returned " + hex(load.value);
    if (candidates.empty()) {
      harness->fail(where + ", which no store wrote");
      return;
    }
    if (candidates.size() > 1) {
      ambiguous_loads++;
      continue;
    }
    checked_loads++;
    int ref = candidates[0];
    StoreRec& source = stores[ref];
    if (source.flushed) {
      harness->fail(where + " from a flushed store");
      return;
    }
    if (source.core == load.core) {
      if (source.seq > load.seq) {
        harness->fail(where + " from a younger store of its own core");
        return;
      }
    } else if (source.core >= 0 && !source.observed) {
      harness->fail(where + " from a store of core " + std::to_string(source.core) + " that never reached the home");
      return;
    } else {
      add_edge(node_of(ref), load.node);
    }

    // an own store left out of the order was lost, so only a load before that reset can read it, and such a
    // load can read nothing else
    if (load.own_last >= 0 && load.own_last != ref && !co_position.count(load.own_last)) {
      harness->fail(where + ", not its own earlier store #" + std::to_string(stores[load.own_last].j) +
                    ", which a later reset lost");
      return;
    }
    auto position = co_position.find(ref);
    if (position == co_position.end()) {
      if (source.core == load.core && reset_between(load.core, source.commit_cycle, load.cycle)) {
        harness->fail(where + " from its own store lost in an earlier reset");
        return;
      }
      continue;
    }
    if (load.own_last >= 0) {
      auto own = co_position.find(load.own_last);
      if (own != co_position.end() && position->second < own->second) {
        harness->fail(where + ", older than its own earlier store #" + std::to_string(stores[load.own_last].j));
        return;
      }
    }
    std::vector<int>& co = co_lists[word];
    if (static_cast<size_t>(position->second) + 1 < co.size()) add_edge(load.node, node_of(co[position->second + 1]));
  }

  std::string cycle_text;
  if (find_cycle(cycle_text)) harness->fail(cycle_text);
}
