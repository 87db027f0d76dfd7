#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "hsb_bits.h"
#include "hsb_tb.h"

namespace {

const bool kTrace = std::getenv("HSB_TRACE") != nullptr;

constexpr int kIndexMask = (1 << kIndexBits) - 1;

Instr orphan_slots[kCores][2];

bool is_queue_kind(Kind kind) { return kind != Kind::Load; }

}  // namespace

void Core::reset_state() {
  for (Instr& instr : rob)
    if (instr.store_ref >= 0 && !instr.committed) harness->checker.on_flush(instr.store_ref);
  rob.clear();
  fences_waiting.clear();
  amo_waiting = false;
  tags.fill(nullptr);
  tag_busy.fill(false);
  port_load.fill(nullptr);
  flush_now = false;
  final_fence_sent = false;
  drained = false;
  pending.reset();
}

bool Core::idle() const {
  if (pending || !rob.empty() || !fences_waiting.empty() || amo_waiting) return false;
  for (bool busy : tag_busy)
    if (busy) return false;
  for (int p = 0; p < kLoadPorts; ++p)
    if (port_load[p]) return false;
  return true;
}

int Core::alloc_tag() {
  int start = static_cast<int>(rng.below(256));
  for (int i = 0; i < 256; ++i) {
    int tag = (start + i) & 255;
    if (!tag_busy[tag]) return tag;
  }
  return -1;
}

void Core::handle_load_response(int tag, int reason, uint64_t data, uint64_t cycle, bool miss) {
  if (!tag_busy[tag]) {
    harness->fail("core " + std::to_string(id) + ": load response for tag " + std::to_string(tag) +
                  " with no load outstanding");
    return;
  }
  tag_busy[tag] = false;
  Instr* instr = tags[tag];
  tags[tag] = nullptr;
  counters.replay[reason & 7]++;
  if (miss) counters.mret++;

  // a miss accepted while a prefetch of its line was out, replayed after its nack
  if (miss && reason == 7)
    for (const NackedPrefetch& nack : harness->home.ports[id].nacked_prefetches)
      if (nack.line == tag_line[tag] && nack.request_cycle <= tag_accept_cycle[tag] &&
          tag_accept_cycle[tag] < nack.nack_cycle) {
        harness->cover["load waiting on a nacked prefetch replayed"]++;
        break;
      }
  if (!instr) return;
  instr->in_flight = false;
  if (reason == 0) {
    if (instr->size < 3 && (data >> (8 << instr->size)) != 0) {
      harness->fail("core " + std::to_string(id) + ": load " + hex(instr->addr) + " size " +
                    std::to_string(1 << instr->size) + " returned nonzero upper bits " + hex(data));
      return;
    }
    instr->completed = true;
    instr->value = data;
  } else {
    instr->replays++;
    instr->ready_cycle = cycle + rng.range(1, max_replay_delay);
  }
}

void Core::sample(uint64_t cycle) {
  if (!running || harness->in_reset[id]) return;

  // load port handshakes
  for (int p = 0; p < kLoadPorts; ++p) {
    if (!port_load[p]) continue;
    if (get_field(top->s_load_ready, p, 1)) {
      Instr* instr = port_load[p];
      if (kTrace)
        std::printf("%lu core %d port %d load accepted tag %d addr %lx size %d bound %d\n", (unsigned long)cycle, id, p,
                    port_tag[p], (unsigned long)instr->addr, instr->size, instr->sq_bound);
      tag_line[port_tag[p]] = instr->addr >> 6;
      tag_accept_cycle[port_tag[p]] = cycle;
      instr->on_port = false;
      instr->in_flight = true;
      port_load[p] = nullptr;
    }
  }

  // load responses
  for (int p = 0; p < kLoadPorts; ++p) {
    if (!get_field(top->s_load_resp_valid, p, 1)) continue;
    int tag = static_cast<int>(get_field(top->s_load_resp_id, p * kLoadIdBits, kLoadIdBits));
    int reason = static_cast<int>(get_field(top->s_load_resp_reason, p * 3, 3));
    uint64_t data = get_field(top->s_load_resp_data, p * 64, 64);
    if (kTrace)
      std::printf("%lu core %d port %d response tag %d reason %d data %lx\n", (unsigned long)cycle, id, p, tag, reason,
                  (unsigned long)data);
    handle_load_response(tag, reason, data, cycle, false);
  }
  if (kTrace && top->s_mret_valid)
    std::printf("%lu core %d mret tag %d reason %d data %lx\n", (unsigned long)cycle, id, (int)top->s_mret_id,
                (int)top->s_mret_reason, (unsigned long)top->s_mret_data);
  if (top->s_mret_valid)
    handle_load_response(static_cast<int>(top->s_mret_id), static_cast<int>(top->s_mret_reason), top->s_mret_data,
                         cycle, true);

  // fence and amo completion
  if (top->s_fence_done) {
    if (fences_waiting.empty()) {
      harness->fail("core " + std::to_string(id) + ": s_fence_done with no committed fence waiting");
      return;
    }
    fences_waiting.pop_front();
    if (final_fence_sent && !pending && rob.empty() && fences_waiting.empty()) drained = true;
    harness->progress();
  }
  if (top->s_amo_resp_valid) {
    if (!amo_waiting || rob.empty() || rob.front().kind != Kind::Amo || !rob.front().committed) {
      harness->fail("core " + std::to_string(id) + ": s_amo_resp_valid with no committed amo");
      return;
    }
    if (rob.front().amo_done) {
      harness->fail("core " + std::to_string(id) + ": second amo response for one amo");
      return;
    }
    rob.front().amo_done = true;
    rob.front().value = top->s_amo_resp_data;
    if (kTrace)
      std::printf("%lu core %d amo response %lx for sq %d\n", (unsigned long)cycle, id, (unsigned long)rob.front().value,
                  rob.front().sq_index);
  }

  // load queue squash on notices
  if (top->s_notice_valid) {
    counters.notices++;
    uint64_t line = top->s_notice_line;
    for (Instr& instr : rob) {
      if (instr.kind != Kind::Load || !instr.completed) continue;
      if ((instr.addr >> 6) != line) continue;
      instr.completed = false;
      instr.ready_cycle = cycle + 1;
      counters.squashes++;
    }
  }
}

void Core::retire_load(Instr& instr, uint64_t cycle) {
  counters.loads++;
  harness->checker.on_load(id, instr, cycle);
}

void Core::drive(uint64_t cycle) {
  top->s_alloc_valid = 0;
  top->s_sta_valid = 0;
  top->s_std_valid = 0;
  top->s_commit_valid = 0;
  top->s_flush_valid = 0;
  flush_now = false;
  if (!running || harness->in_reset[id]) {
    top->s_load_valid = 0;
    return;
  }

  // retire and commit
  int lanes = 0;
  int retired = 0;
  while (!rob.empty() && retired < 8) {
    Instr& head = rob.front();
    if (head.kind == Kind::Load) {
      if (!head.completed) break;
      retire_load(head, cycle);
    } else if (head.kind == Kind::Store) {
      if (lanes >= kCommitWidth || !head.sta_sent || !head.std_sent || head.sta_cycle > cycle ||
          head.std_cycle > cycle)
        break;
      lanes++;
      head.committed = true;
      counters.stores++;
      harness->checker.on_commit(id, head, cycle + 1);
    } else if (head.kind == Kind::Fence) {
      if (lanes >= kCommitWidth) break;
      lanes++;
      counters.fences++;
      fences_waiting.push_back(head.seq);
      harness->checker.on_fence(id);
    } else {
      if (head.committed) {
        if (!head.amo_done) break;
        amo_waiting = false;
        counters.amos++;
        harness->checker.on_amo(id, head, cycle);
      } else {
        if (lanes != 0 || amo_waiting || !head.sta_sent || !head.std_sent || head.sta_cycle > cycle ||
            head.std_cycle > cycle)
          break;
        lanes++;
        head.committed = true;
        amo_waiting = true;
        break;
      }
    }
    rob.pop_front();
    retired++;
    last_retire_cycle = cycle;
    harness->progress();
  }
  assign_port(top->s_commit_valid, (1u << lanes) - 1);
  if (kTrace && lanes) std::printf("%lu core %d commit %d lanes\n", (unsigned long)cycle + 1, id, lanes);

  // mispredict flush
  size_t first_free = (!rob.empty() && rob.front().committed) ? 1 : 0;
  if (flush_rate > 0.0 && rob.size() > first_free && rng.chance(flush_rate)) {
    size_t from = first_free + rng.below(rob.size() - first_free);
    int flush_index = -1;
    for (size_t i = from; i < rob.size(); ++i)
      if (is_queue_kind(rob[i].kind)) {
        flush_index = rob[i].sq_index;
        break;
      }
    if (flush_index >= 0) {
      top->s_flush_valid = 1;
      assign_port(top->s_flush_index, flush_index);
      flush_now = true;
    }
    while (rob.size() > from) {
      Instr& victim = rob.back();
      if (victim.store_ref >= 0) harness->checker.on_flush(victim.store_ref);
      for (int t = 0; t < 256; ++t)
        if (tags[t] == &victim) tags[t] = nullptr;
      for (int p = 0; p < kLoadPorts; ++p)
        if (port_load[p] == &victim) {
          orphan_slots[id][p] = victim;
          port_load[p] = &orphan_slots[id][p];
        }
      rob.pop_back();
    }
    counters.flushes++;
    if (lanes > 0) counters.flush_with_commit++;
    pending.reset();
  }

  // dispatch
  if (!flush_now) {
    bool alloc_ready = top->s_alloc_ready || harness->first_after_reset[id];
    int index = static_cast<int>(top->s_alloc_index);
    int allocs = 0;
    int dispatched = 0;
    while (static_cast<int>(rob.size()) < rob_size && dispatched < 4) {
      if (!pending) {
        Instr next;
        if (draining) {
          if (final_fence_sent || !rob.empty() || !fences_waiting.empty() || amo_waiting) break;
          next.kind = Kind::Fence;
          final_fence_sent = true;
        } else if (!inject.empty()) {
          next = inject.front();
          inject.pop_front();
        } else if (!generator || !generator(id, next)) {
          break;
        }
        pending = std::make_unique<Instr>(next);
      }
      Instr& instr = *pending;
      if (is_queue_kind(instr.kind)) {
        if (!alloc_ready || allocs >= kCommitWidth) break;
        instr.sq_index = (index + allocs) & kIndexMask;
        if (kTrace)
          std::printf("%lu core %d alloc lane %d sq %d kind %d addr %lx size %d data %lx op %d\n", (unsigned long)cycle + 1, id,
                      allocs, instr.sq_index, static_cast<int>(instr.kind), (unsigned long)instr.addr, instr.size,
                      (unsigned long)instr.data, instr.amo_op);
        set_field(top->s_alloc_kind, allocs * 2, 2, instr.kind == Kind::Store ? 0 : instr.kind == Kind::Fence ? 1 : 2);
        set_field(top->s_alloc_amo_op, allocs * 4, 4, static_cast<uint64_t>(instr.amo_op));
        allocs++;
      } else {
        instr.sq_bound = (index + allocs) & kIndexMask;
      }
      instr.seq = next_seq++;
      instr.dispatch_cycle = cycle + 1;
      if (instr.kind == Kind::Store && harness->checker.pool_of(instr.addr) == Pool::Shared)
        instr.store_ref = harness->checker.new_store(id, instr.seq, instr.addr, instr.data);
      rob.push_back(instr);
      pending.reset();
      dispatched++;
    }
    assign_port(top->s_alloc_valid, (1u << allocs) - 1);
    alloc_count_now = allocs;
  }

  // execution writes
  std::vector<Instr*> sta_ready;
  std::vector<Instr*> std_ready;
  for (Instr& instr : rob) {
    if (instr.kind != Kind::Store && instr.kind != Kind::Amo) continue;
    if (!instr.sta_sent && cycle >= instr.dispatch_cycle + static_cast<uint64_t>(instr.sta_delay)) sta_ready.push_back(&instr);
    if (!instr.std_sent && cycle >= instr.dispatch_cycle + static_cast<uint64_t>(instr.std_delay)) std_ready.push_back(&instr);
  }
  std::shuffle(sta_ready.begin(), sta_ready.end(), rng.engine);
  std::shuffle(std_ready.begin(), std_ready.end(), rng.engine);
  int sta_lanes = 0;
  for (Instr* instr : sta_ready) {
    if (sta_lanes >= kCommitWidth) break;
    if (rng.chance(exec_skip_rate)) continue;
    set_field(top->s_sta_index, sta_lanes * kIndexBits, kIndexBits, static_cast<uint64_t>(instr->sq_index));
    set_field(top->s_sta_addr, sta_lanes * 48, 48, instr->addr);
    set_field(top->s_sta_size, sta_lanes * 2, 2, static_cast<uint64_t>(instr->size));
    instr->sta_sent = true;
    instr->sta_cycle = cycle + 1;
    sta_lanes++;
  }
  int std_lanes = 0;
  for (Instr* instr : std_ready) {
    if (std_lanes >= kCommitWidth) break;
    if (rng.chance(exec_skip_rate)) continue;
    set_field(top->s_std_index, std_lanes * kIndexBits, kIndexBits, static_cast<uint64_t>(instr->sq_index));
    set_field(top->s_std_data, std_lanes * 64, 64, instr->data);
    instr->std_sent = true;
    instr->std_cycle = cycle + 1;
    std_lanes++;
  }
  assign_port(top->s_sta_valid, (1u << sta_lanes) - 1);
  assign_port(top->s_std_valid, (1u << std_lanes) - 1);

  // load issue, fences hold younger loads until done
  uint64_t valid = 0;
  for (int p = 0; p < kLoadPorts; ++p) {
    if (port_load[p]) {
      valid |= 1ull << p;
      continue;
    }
    if (!fences_waiting.empty() || !rng.chance(load_port_rate)) continue;
    Instr* chosen = nullptr;
    for (Instr& instr : rob) {
      if (instr.kind == Kind::Fence) break;
      if (instr.kind != Kind::Load || instr.completed || instr.in_flight || instr.on_port) continue;
      uint64_t now = cycle + (harness->first_after_reset[id] ? 1 : 0);
      if (instr.ready_cycle > cycle || now < instr.dispatch_cycle + static_cast<uint64_t>(instr.issue_delay)) continue;
      chosen = &instr;
      if (rng.chance(0.7)) break;
    }
    if (!chosen) continue;
    int tag = alloc_tag();
    if (tag < 0) continue;
    tag_busy[tag] = true;
    tags[tag] = chosen;
    chosen->on_port = true;
    port_load[p] = chosen;
    port_tag[p] = tag;
    valid |= 1ull << p;
  }
  for (int p = 0; p < kLoadPorts; ++p) {
    if (!port_load[p]) continue;
    Instr* instr = port_load[p];
    set_field(top->s_load_id, p * kLoadIdBits, kLoadIdBits, static_cast<uint64_t>(port_tag[p]));
    set_field(top->s_load_addr, p * 48, 48, instr->addr);
    set_field(top->s_load_size, p * 2, 2, static_cast<uint64_t>(instr->size));
    set_field(top->s_load_sq_bound, p * kIndexBits, kIndexBits, static_cast<uint64_t>(instr->sq_bound));
  }
  assign_port(top->s_load_valid, valid);
}

std::string Core::describe() const {
  std::ostringstream out;
  out << "core " << id << ": rob " << rob.size() << ", fences waiting " << fences_waiting.size()
      << (amo_waiting ? ", amo waiting" : "");
  if (!rob.empty()) {
    const Instr& head = rob.front();
    out << ", head kind " << static_cast<int>(head.kind) << " addr " << hex(head.addr) << " sq " << head.sq_index
        << (head.committed ? " committed" : "") << (head.completed ? " completed" : "")
        << (head.in_flight ? " in flight" : "") << " replays " << head.replays;
  }
  int busy = 0;
  for (bool b : tag_busy) busy += b;
  out << ", tags busy " << busy;
  return out.str();
}
