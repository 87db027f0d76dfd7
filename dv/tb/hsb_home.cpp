#include <algorithm>
#include <sstream>

#include "hsb_bits.h"
#include "hsb_tb.h"

namespace {

enum Channel { kReq = 0, kSrsp = 1, kWdat = 2 };

// every MSHR keeps its own CompAck, so no grant waits on a stalled m_srsp below this many owed
constexpr int kCompAckSlots = kMshrs;

// Longer than any refusal stretch that a test configures, so only an L2 side that waits for the
// block to take a snoop or grant before it takes the block's response or beat reaches it.
constexpr int kMutualRefusalLimit = 1000;

const char* txn_name(HomeTxn::Type type) {
  switch (type) {
    case HomeTxn::Type::ReadShared: return "ReadShared";
    case HomeTxn::Type::ReadUnique: return "ReadUnique";
    case HomeTxn::Type::Upgrade: return "Upgrade";
    case HomeTxn::Type::Prefetch: return "ReadUniquePrefetch";
    case HomeTxn::Type::WriteBack: return "WriteBack";
    default: return "Evict";
  }
}

std::string who(int core) { return "core " + std::to_string(core) + ": "; }

const char* request_name(int opcode) {
  static const char* names[5] = {"ReadShared", "ReadUnique", "Upgrade", "ReadUniquePrefetch", "WriteBack"};
  return names[std::min(std::max(opcode, 0), 4)];
}

}  // namespace

Line& Home::mem(uint64_t line) {
  auto it = memory.find(line);
  if (it != memory.end()) return it->second;
  Line data{};
  harness->checker.init_line(line, data);
  return memory.emplace(line, data).first->second;
}

uint64_t Home::latency() { return static_cast<uint64_t>(rng.range(config.min_latency, config.max_latency)); }

// port sampling, protocol checks at every transfer
void Home::sample(int core, Vhsb_top* top, uint64_t cycle) {
  Port& port = ports[core];
  if (port.in_reset) return;

  // obligations of each side towards the other
  bool srsp_refused = top->m_srsp_valid && !port.srsp_ready;
  bool wdat_refused = top->m_wdat_valid && !port.wdat_ready;
  bool grant_offered = port.rdat_valid || (port.rsp_valid && port.rsp.front().opcode == 0);
  bool grant_refused =
      (port.rdat_valid && !top->m_rdat_ready) || (port.rsp_valid && port.rsp.front().opcode == 0 && !top->m_rsp_ready);
  bool inbound_refused = grant_refused || (port.rsp_valid && !top->m_rsp_ready) || (port.snp_valid && !top->m_snp_ready);
  port.srsp_refusal = srsp_refused && inbound_refused ? port.srsp_refusal + 1 : 0;
  port.wdat_refusal = wdat_refused && inbound_refused ? port.wdat_refusal + 1 : 0;
  if (port.srsp_refusal == kMutualRefusalLimit || port.wdat_refusal == kMutualRefusalLimit)
    harness->fail(who(core) + "the L2 side refused " + (port.srsp_refusal == kMutualRefusalLimit ? "m_srsp" : "m_wdat") + " for " +
                  std::to_string(kMutualRefusalLimit) +
                  " cycles while the block refused a snoop, a response or a data beat, so it waits on the block");
  if (srsp_refused && grant_offered) {
    int owed = 0;
    for (auto& entry : port.txns)
      if (entry.second.granted) owed++;
    harness->cover["grant offered with m_srsp stalled"]++;
    if (grant_refused) harness->cover["grant refused with m_srsp stalled and " + std::to_string(owed) + " CompAcks owed"]++;
    if (grant_refused && owed < kCompAckSlots)
      harness->fail(who(core) + "grant refused while m_srsp is stalled and only " + std::to_string(owed) + " of " +
                    std::to_string(kCompAckSlots) + " CompAck slots are taken");
  }

  // requests
  bool req_valid = top->m_req_valid;
  uint64_t req_payload[3] = {top->m_req_opcode, top->m_req_id, top->m_req_line};
  if (port.req_hold && (!req_valid || !std::equal(req_payload, req_payload + 3, port.req_hold_payload)))
    harness->fail(who(core) + "m_req payload changed or valid dropped before m_req_ready");
  if (req_valid && port.req_ready) {
    int opcode = static_cast<int>(req_payload[0]);
    int id = static_cast<int>(req_payload[1]);
    uint64_t line = req_payload[2];
    if (opcode > 4) harness->fail(who(core) + "request opcode " + std::to_string(opcode));
    bool wb = opcode == 4;
    if (wb && (id < kMshrs || id >= kMshrs + kWbBuffers))
      harness->fail(who(core) + "write-back with id " + std::to_string(id) + " outside the write-back buffers");
    if (!wb && id >= kMshrs) harness->fail(who(core) + "request with id " + std::to_string(id) + " outside the mshrs");
    if (port.txns.count(id)) harness->fail(who(core) + "transaction id " + std::to_string(id) + " reused before its end");
    for (auto& entry : port.txns)
      if (entry.second.line == line)
        harness->fail(who(core) + "second transaction on line " + hex(line) + " while id " + std::to_string(entry.first) +
                      " is outstanding");
    if (wb) line_lost(core, line);
    BlockTxn record;
    record.opcode = opcode;
    record.line = line;
    record.start_cycle = cycle;
    if (wb && port.given_to_snoop.erase(line)) record.snooped_with_data = true;
    port.txns[id] = record;
    if (wb) {
      size_t ordinary = 0;
      for (auto& entry : port.txns)
        if (entry.second.opcode == 4 && entry.first < kMshrs + kWbBuffers - 1) ordinary++;
      port.most_ordinary_writebacks = std::max(port.most_ordinary_writebacks, ordinary);
    }
    InMsg msg;
    msg.channel = kReq;
    msg.opcode = opcode;
    msg.id = id;
    msg.line = line;
    msg.when = port.last_in_when = std::max(port.last_in_when, cycle + latency());
    port.inbound.push_back(msg);
    harness->cover[std::string("request opcode ") + std::to_string(opcode)]++;
    if (opcode == 1 || opcode == 2) port.ordered_requests++;
    if (on_request) on_request(core, opcode, line, cycle);
  }
  port.req_hold = req_valid && !port.req_ready;
  std::copy(req_payload, req_payload + 3, port.req_hold_payload);

  // snoop responses and completion acknowledgements
  bool srsp_valid = top->m_srsp_valid;
  uint64_t srsp_payload[4] = {top->m_srsp_opcode, top->m_srsp_id, top->m_srsp_state, 0};
  if (port.srsp_hold && (!srsp_valid || !std::equal(srsp_payload, srsp_payload + 4, port.srsp_hold_payload)))
    harness->fail(who(core) + "m_srsp payload changed or valid dropped before m_srsp_ready");
  if (srsp_valid && !port.srsp_ready) port.srsp_stall_cycles++;
  if (srsp_valid && srsp_payload[0] < 2) {
    auto it = port.snoops.find(static_cast<int>(srsp_payload[1]));
    if (it != port.snoops.end() && it->second.accepted && !it->second.first_seen) {
      it->second.first_seen = true;
      uint64_t wait = cycle - it->second.accept_cycle;
      port.max_snoop_latency = std::max(port.max_snoop_latency, wait);
      if (it->second.clean_path && wait > port.max_snoop_latency_ready) {
        port.max_snoop_latency_ready = wait;
        port.slowest_snoop_line = it->second.line;
        port.slowest_snoop_accept = it->second.accept_cycle;
      }
    }
  }
  if (srsp_valid && port.srsp_ready) {
    int opcode = static_cast<int>(srsp_payload[0]);
    int id = static_cast<int>(srsp_payload[1]);
    int state = static_cast<int>(srsp_payload[2]);
    if (opcode == 3) {
      auto it = port.txns.find(id);
      if (it == port.txns.end() || !it->second.granted) {
        harness->fail(who(core) + "CompAck for id " + std::to_string(id) + " without a grant");
      } else {
        bool lost = port.lost_since_grant.count(id) != 0;
        auto present = port.present_at_grant.find(id);
        if (present != port.present_at_grant.end() && present->second && !lost) {
          port.fills_to_present_line++;
          harness->cover[std::string("fill to a line already present, ") + request_name(it->second.opcode)]++;
        }
        if (lost)
          port.installed.erase(it->second.line);
        else
          port.installed.insert(it->second.line);
        if (!lost && on_install) on_install(core, it->second.line, it->second.opcode, port.granted_state[id]);
        port.present_at_grant.erase(id);
        port.lost_since_grant.erase(id);
        port.txns.erase(it);
      }
    } else {
      auto it = port.snoops.find(id);
      if (it == port.snoops.end() || !it->second.accepted || it->second.responded) {
        harness->fail(who(core) + "snoop response for id " + std::to_string(id) + " with no snoop outstanding");
      } else {
        SnoopRec& snoop = it->second;
        snoop.responded = true;
        if (opcode == 2 && snoop.opcode != 2)
          harness->fail(who(core) + "SnpNack to a snoop other than SnpUniquePrefetch, line " + hex(snoop.line));
        if (opcode < 2 && snoop.opcode != 0 && state != 0)
          harness->fail(who(core) + "final state S after SnpUnique or SnpUniquePrefetch, line " + hex(snoop.line));
        snoop.transfer_opcode = opcode;
        if (opcode != 1 && snoop.data_seen)
          harness->fail(who(core) + "SnpResp without data after data beats, line " + hex(snoop.line));
        for (auto& entry : port.txns) {
          BlockTxn& txn = entry.second;
          if (txn.opcode != 4 || txn.line != snoop.line || snoop.accept_cycle <= txn.start_cycle) continue;
          if (txn.snooped_with_data && (opcode != 0 || state != 0))
            harness->fail(who(core) + "snoop to a line whose write-back data a snoop already took not answered SnpResp I, line " +
                          hex(snoop.line));
          if (!txn.snooped_with_data && (opcode != 1 || state != 0))
            harness->fail(who(core) + "snoop to a line waiting for write-back not answered SnpRespData I, line " +
                          hex(snoop.line));
          txn.snooped_with_data = true;
        }
        if (opcode == 1) {
          for (auto& entry : port.txns)
            if (entry.second.opcode == 4 && entry.second.line == snoop.line) entry.second.snooped_with_data = true;
        }
        if (opcode == 1 && state == 0) port.given_to_snoop.insert(snoop.line);
        if (opcode < 2 && state == 0) line_lost(core, snoop.line);
        if (opcode == 2) port.snoops_nacked++;
        else port.snoops_answered++;
        if (on_snoop_response) on_snoop_response(core, snoop, opcode, state, cycle);
        harness->cover[std::string("snoop response ") + std::to_string(opcode) + " to snoop " + std::to_string(snoop.opcode)]++;
      }
    }
    InMsg msg;
    msg.channel = kSrsp;
    msg.opcode = opcode;
    msg.id = id;
    msg.state = state;
    msg.when = port.last_in_when = std::max(port.last_in_when, cycle + latency());
    port.inbound.push_back(msg);
  }
  port.srsp_hold = srsp_valid && !port.srsp_ready;
  std::copy(srsp_payload, srsp_payload + 4, port.srsp_hold_payload);

  // outbound data
  bool wdat_valid = top->m_wdat_valid;
  uint64_t wdat_payload[6] = {top->m_wdat_kind, top->m_wdat_id, top->m_wdat_cancel, top->m_wdat_last,
                              get_field(top->m_wdat_data, 0, 64), get_field(top->m_wdat_data, 192, 64)};
  if (port.wdat_hold && (!wdat_valid || !std::equal(wdat_payload, wdat_payload + 6, port.wdat_hold_payload)))
    harness->fail(who(core) + "m_wdat payload changed or valid dropped before m_wdat_ready");
  if (wdat_valid && port.wdat_ready) {
    int kind = static_cast<int>(wdat_payload[0]);
    int id = static_cast<int>(wdat_payload[1]);
    bool cancel = wdat_payload[2];
    bool last = wdat_payload[3];
    if (port.wdat_beat == 0) {
      if (last) harness->fail(who(core) + "m_wdat_last on the first beat");
      port.wdat_kind = kind;
      port.wdat_id = id;
      port.wdat_cancel = cancel;
      get_beat(top->m_wdat_data, port.wdat_first);
      port.wdat_beat = 1;
    } else {
      if (!last) harness->fail(who(core) + "m_wdat_last low on the second beat");
      if (kind != port.wdat_kind || id != port.wdat_id || cancel != port.wdat_cancel)
        harness->fail(who(core) + "kind, id or cancel differ between the two data beats");
      InMsg msg;
      msg.channel = kWdat;
      msg.kind = kind;
      msg.id = id;
      msg.cancel = cancel;
      std::copy(port.wdat_first, port.wdat_first + 32, msg.data.begin());
      get_beat(top->m_wdat_data, msg.data.data() + 32);
      port.wdat_beat = 0;
      if (kind == 0) {
        auto it = port.snoops.find(id);
        if (it == port.snoops.end() || !it->second.accepted)
          harness->fail(who(core) + "snoop data for id " + std::to_string(id) + " with no snoop outstanding");
        else if (it->second.responded && it->second.transfer_opcode != 1)
          harness->fail(who(core) + "snoop data after a response without data, line " + hex(it->second.line));
        if (it != port.snoops.end()) it->second.data_seen = true;
        if (cancel) harness->fail(who(core) + "m_wdat_cancel on snoop data");
      } else {
        auto it = port.txns.find(id);
        if (it == port.txns.end() || it->second.opcode != 4 || !it->second.go_ahead) {
          harness->fail(who(core) + "write-back data for id " + std::to_string(id) + " before its go-ahead");
        } else {
          msg.line = it->second.line;
          if (cancel && !it->second.snooped_with_data)
            harness->fail(who(core) + "write-back data cancelled with no snoop answered from the buffer, line " +
                          hex(it->second.line));
          if (!cancel && it->second.snooped_with_data)
            harness->fail(who(core) + "write-back data not cancelled after a snoop took it, line " + hex(it->second.line));
          harness->cover[cancel ? "write-back cancelled" : "write-back data"]++;
          port.txns.erase(it);
        }
      }
      msg.when = port.last_in_when = std::max(port.last_in_when, cycle + latency());
      port.inbound.push_back(msg);
    }
  }
  port.wdat_hold = wdat_valid && !port.wdat_ready;
  std::copy(wdat_payload, wdat_payload + 6, port.wdat_hold_payload);

  // inbound transfers
  if (port.rsp_valid && top->m_rsp_ready) {
    OutMsg& msg = port.rsp.front();
    auto it = port.txns.find(msg.id);
    if (it != port.txns.end()) {
      if (msg.opcode == 0) {
        it->second.granted = true;
        port.given_to_snoop.erase(it->second.line);
        port.granted_state[msg.id] = 1;
        port.present_at_grant[msg.id] = false;
        port.lost_since_grant.erase(msg.id);
      }
      if (msg.opcode == 1) {
        if (it->second.opcode == 3) {
          port.nacked_prefetches.push_back({it->second.line, it->second.start_cycle, cycle});
          if (port.nacked_prefetches.size() > 64) port.nacked_prefetches.pop_front();
        }
        port.txns.erase(it);
      }
      if (msg.opcode == 2) {
        it->second.go_ahead = true;
        port.max_go_ahead = std::max(port.max_go_ahead, cycle - it->second.start_cycle - it->second.line_wait);
      }
    }
    port.rsp.pop_front();
    port.rsp_valid = false;
  }
  if (port.rdat_valid && top->m_rdat_ready) {
    OutMsg& msg = port.rdat.front();
    if (msg.beat == 1) {
      auto it = port.txns.find(msg.id);
      if (it != port.txns.end()) {
        it->second.granted = true;
        port.given_to_snoop.erase(it->second.line);
        port.granted_state[msg.id] = msg.state;
        port.present_at_grant[msg.id] = port.installed.count(it->second.line) != 0;
        port.lost_since_grant.erase(msg.id);
      }
    }
    port.rdat.pop_front();
    port.rdat_valid = false;
  }
  if (port.snp_valid && top->m_snp_ready) {
    OutMsg& msg = port.snp.front();
    SnoopRec& snoop = port.snoops[msg.id];
    snoop.accepted = true;
    snoop.accept_cycle = cycle;
    for (int i = 3; i > 0; --i) port.snoop_accepts[i] = port.snoop_accepts[i - 1];
    port.snoop_accepts[0] = cycle;
    if (port.snoop_accepts[3] != 0 && cycle - port.snoop_accepts[3] < 4)
      harness->fail(who(core) + "four snoops accepted in four consecutive cycles");
    port.snp.pop_front();
    port.snp_valid = false;
  }

  // snoops waiting on a stalled outbound channel do not count for the latency limit
  if (!port.srsp_ready || !port.wdat_ready)
    for (auto& entry : port.snoops)
      if (entry.second.accepted && !entry.second.first_seen) entry.second.clean_path = false;
}

void Home::send_rsp(int core, int opcode, int id, uint64_t cycle, uint64_t extra) {
  Port& port = ports[core];
  OutMsg msg;
  msg.opcode = opcode;
  msg.id = id;
  msg.when = port.last_rsp_when = std::max(port.last_rsp_when, cycle + latency() + extra);
  port.rsp.push_back(msg);
}

void Home::send_data(int core, int id, int state, const Line& data, uint64_t cycle, uint64_t extra) {
  Port& port = ports[core];
  for (int beat = 0; beat < 2; ++beat) {
    OutMsg msg;
    msg.id = id;
    msg.state = state;
    msg.beat = beat;
    msg.data = data;
    msg.when = port.last_rdat_when = std::max(port.last_rdat_when, cycle + (beat ? 0 : latency() + extra));
    port.rdat.push_back(msg);
  }
}

void Home::send_snoop(int core, int opcode, uint64_t line, int key, uint64_t cycle) {
  Port& port = ports[core];
  int sid = -1;
  int start = static_cast<int>(rng.below(256));
  for (int i = 0; i < 256; ++i) {
    int candidate = (start + i) & 255;
    if (!port.snoop_busy[candidate]) {
      sid = candidate;
      break;
    }
  }
  if (sid < 0) {
    harness->fail("home: no free snoop id");
    return;
  }
  port.snoop_busy[sid] = true;
  SnoopRec record;
  record.opcode = opcode;
  record.line = line;
  record.txn = key;
  port.snoops[sid] = record;
  OutMsg msg;
  msg.opcode = opcode;
  msg.id = sid;
  msg.line = line;
  msg.when = port.last_snp_when = std::max(port.last_snp_when, cycle + latency());
  port.snp.push_back(msg);
  txns[key].pending_snoops++;
}

void Home::write_memory(uint64_t line, const Line& data, int core, uint64_t cycle) {
  Line& stored = mem(line);
  harness->checker.on_home_write(line, stored, data, core, cycle);
  stored = data;
}

int Home::filter_set(uint64_t line) const { return static_cast<int>(line % static_cast<uint64_t>(config.filter_sets)); }

void Home::release_filter(uint64_t line) {
  LineDir& entry = dir[line];
  if (!entry.in_filter) return;
  auto& set = filter[filter_set(line)];
  set.erase(std::remove(set.begin(), set.end(), line), set.end());
  entry.in_filter = false;
}

// pending lines are visited oldest first, so the first request of a set to get here is its oldest waiter
bool Home::reserve_filter(uint64_t line, uint64_t cycle) {
  LineDir& entry = dir[line];
  if (entry.in_filter) return true;
  int index = filter_set(line);
  if (refused_sets.count(index)) return false;
  auto& set = filter[index];
  if (static_cast<int>(set.size()) < config.filter_ways) {
    set.push_back(line);
    entry.in_filter = true;
    return true;
  }
  refused_sets.insert(index);
  if (set_back_invalidation.count(index)) return false;

  // back-invalidate an idle line of the set, one at a time
  std::vector<uint64_t> idle;
  for (uint64_t other : set) {
    LineDir& other_entry = dir[other];
    if (other_entry.active < 0 && other_entry.waiting.empty()) idle.push_back(other);
  }
  uint64_t victim;
  if (!idle.empty()) {
    victim = idle[rng.below(idle.size())];
  } else {
    // no idle line: queue behind the shortest line queue so that the set still frees an entry
    size_t shortest = SIZE_MAX;
    std::vector<uint64_t> candidates;
    for (uint64_t other : set) {
      size_t length = dir[other].waiting.size();
      if (length < shortest) candidates.clear();
      if (length <= shortest) {
        shortest = length;
        candidates.push_back(other);
      }
    }
    victim = candidates[rng.below(candidates.size())];
    harness->cover["back-invalidation queued behind a busy line"]++;
  }
  back_invalidations++;
  harness->cover["back-invalidation"]++;
  int key = start_evict(victim, 1, 0, cycle, true);
  if (txns.count(key)) set_back_invalidation[index] = key;
  return false;
}

int Home::start_evict(uint64_t line, int opcode, uint32_t targets, uint64_t cycle, bool back_invalidation) {
  int key = next_key++;
  HomeTxn& txn = txns[key];
  txn.type = HomeTxn::Type::Evict;
  txn.line = line;
  txn.key = key;
  txn.evict_opcode = opcode;
  txn.evict_targets = targets;
  txn.back_invalidation = back_invalidation;
  txn.arrive_cycle = cycle;
  LineDir& entry = dir[line];
  if (entry.active >= 0 || !entry.waiting.empty()) {
    entry.waiting.push_back(key);
    pending_lines.insert(line);
    return key;
  }
  entry.active = key;
  txn.started = true;
  advance(txn, cycle);
  return key;
}

void Home::try_start(uint64_t line, uint64_t cycle) {
  LineDir& entry = dir[line];
  if (entry.active >= 0 || entry.waiting.empty()) return;
  HomeTxn& txn = txns[entry.waiting.front()];
  bool needs_entry = txn.type != HomeTxn::Type::WriteBack && txn.type != HomeTxn::Type::Evict;
  if (needs_entry && !reserve_filter(line, cycle)) return;
  entry.waiting.pop_front();
  entry.active = txn.key;
  txn.started = true;
  advance(txn, cycle);
}

void Home::advance(HomeTxn& txn, uint64_t cycle) {
  LineDir& entry = dir[txn.line];
  uint32_t bit = txn.core >= 0 ? (1u << txn.core) : 0;
  if (!txn.snoops_sent) {
    txn.snoops_sent = true;
    if (txn.aborted) {
      finish(txn, cycle);
      return;
    }
    switch (txn.type) {
      case HomeTxn::Type::ReadShared:
        if (entry.owner == txn.core) entry.owner = -1;
        entry.holders &= ~bit;
        if (entry.owner >= 0) send_snoop(entry.owner, 0, txn.line, txn.key, cycle);
        break;
      case HomeTxn::Type::ReadUnique:
      case HomeTxn::Type::Prefetch:
        if (txn.type == HomeTxn::Type::Prefetch && config.nack_prefetch_lines.count(txn.line)) {
          txn.nacked = true;
          harness->cover["prefetch nacked by the home node"]++;
          break;
        }
        if (entry.owner == txn.core) entry.owner = -1;
        entry.holders &= ~bit;
        for (int c = 0; c < kCores; ++c)
          if (entry.holders & (1u << c))
            send_snoop(c, txn.type == HomeTxn::Type::Prefetch ? 2 : 1, txn.line, txn.key, cycle);
        break;
      case HomeTxn::Type::Upgrade:
        txn.dataless = (entry.holders & bit) != 0;
        for (int c = 0; c < kCores; ++c)
          if (c != txn.core && (entry.holders & (1u << c))) send_snoop(c, 1, txn.line, txn.key, cycle);
        break;
      case HomeTxn::Type::WriteBack: {
        auto block_txn = ports[txn.core].txns.find(txn.id);
        if (block_txn != ports[txn.core].txns.end()) block_txn->second.line_wait = cycle - txn.arrive_cycle;
        txn.waiting_data = true;
        if (!hold_goahead(txn)) send_rsp(txn.core, 2, txn.id, cycle, config.goahead_extra);
        return;
      }
      case HomeTxn::Type::Evict:
        if (txn.back_invalidation) txn.evict_targets = entry.holders;
        for (int c = 0; c < kCores; ++c)
          if ((txn.evict_targets & (1u << c)) && !ports[c].in_reset) send_snoop(c, txn.evict_opcode, txn.line, txn.key, cycle);
        break;
    }
  }
  if (txn.pending_snoops > 0) return;
  if (txn.waiting_ack || txn.waiting_data) return;
  if (txn.aborted) {
    finish(txn, cycle);
    return;
  }

  // snoops answered, grant
  if (hold_grant(txn)) return;
  Line& data = mem(txn.line);
  uint64_t slow = config.slow_lines.count(txn.line) ? config.slow_extra : 0;
  switch (txn.type) {
    case HomeTxn::Type::ReadShared: {
      bool alone = (entry.holders & ~bit) == 0;
      bool exclusive = alone && !rng.chance(config.grant_shared_rate);
      send_data(txn.core, txn.id, exclusive ? 1 : 0, data, cycle);
      if (exclusive) {
        entry.owner = txn.core;
        entry.holders = bit;
      } else {
        entry.holders |= bit;
      }
      txn.waiting_ack = true;
      harness->cover[exclusive ? "grant E to ReadShared" : "grant S to ReadShared"]++;
      break;
    }
    case HomeTxn::Type::Prefetch:
      if (txn.nacked) {
        send_rsp(txn.core, 1, txn.id, cycle);
        nacks_forwarded++;
        harness->cover["prefetch nacked"]++;
        finish(txn, cycle);
        return;
      }
      [[fallthrough]];
    case HomeTxn::Type::ReadUnique: {
      bool prefetch = txn.type == HomeTxn::Type::Prefetch;
      int& shared_left = prefetch ? config.shared_grant_prefetch : config.shared_grant_unique;
      bool shared = txn.core == config.shared_grant_core && shared_left > 0;
      if (shared) {
        shared_left--;
        (prefetch ? shared_grants_prefetch : shared_grants_unique)++;
        harness->cover[prefetch ? "ReadUniquePrefetch granted S" : "ReadUnique granted S"]++;
      }
      send_data(txn.core, txn.id, shared ? 0 : 1, data, cycle, slow);
      entry.owner = txn.core;
      entry.holders = bit;
      txn.waiting_ack = true;
      break;
    }
    case HomeTxn::Type::Upgrade:
      if (txn.dataless && (entry.holders & bit)) {
        send_rsp(txn.core, 0, txn.id, cycle, config.upgrade_extra_delay + slow);
        harness->cover["upgrade dataless"]++;
      } else {
        send_data(txn.core, txn.id, 1, data, cycle, slow);
        upgrades_with_data++;
        harness->cover["upgrade answered with data"]++;
      }
      entry.owner = txn.core;
      entry.holders = bit;
      txn.waiting_ack = true;
      break;
    case HomeTxn::Type::WriteBack:
      break;
    case HomeTxn::Type::Evict: {
      // the freed entry stays free for the oldest request of the set, which takes it in the next walk
      if (txn.back_invalidation) {
        auto pending = set_back_invalidation.find(filter_set(txn.line));
        if (pending != set_back_invalidation.end() && pending->second == txn.key) set_back_invalidation.erase(pending);
      }
      if (entry.holders == 0 && (entry.waiting.empty() || txn.back_invalidation)) release_filter(txn.line);
      finish(txn, cycle);
      return;
    }
  }
}

void Home::finish(HomeTxn& txn, uint64_t cycle) {
  uint64_t line = txn.line;
  LineDir& entry = dir[line];
  if (entry.active == txn.key) entry.active = -1;
  completed_txns++;
  if (harness->collecting) harness->progress();
  txns.erase(txn.key);
  if (!entry.waiting.empty()) pending_lines.insert(line);
  else if (entry.holders == 0) release_filter(line);
  (void)cycle;
}

void Home::snoop_done(int core, int sid, uint64_t cycle) {
  Port& port = ports[core];
  SnoopRec snoop = port.snoops[sid];
  port.snoops.erase(sid);
  port.snoop_busy[sid] = false;
  auto it = txns.find(snoop.txn);
  LineDir& entry = dir[snoop.line];
  uint32_t bit = 1u << core;
  // The data is taken as the line's newest value before the owner is checked, as an L2 side that
  // trusts the protocol would, so that the reference model also sees stale data.
  if (snoop.resp_opcode == 1) {
    write_memory(snoop.line, snoop.data, core, cycle);
    if (entry.owner != core)
      harness->fail(who(core) + "dirty snoop data for line " + hex(snoop.line) + " that the block was not granted");
  }
  if (snoop.resp_opcode == 2) {
    if (it != txns.end()) it->second.nacked = true;
    harness->cover["snoop nacked"]++;
  } else if (snoop.resp_state == 0) {
    entry.holders &= ~bit;
    if (entry.owner == core) entry.owner = -1;
  } else {
    entry.holders |= bit;
    if (entry.owner == core) entry.owner = -1;
  }
  if (it == txns.end()) return;
  it->second.pending_snoops--;
  advance(it->second, cycle);
}

void Home::deliver(int core, InMsg& msg, uint64_t cycle) {
  Port& port = ports[core];
  if (msg.channel == kReq) {
    int key = next_key++;
    HomeTxn& txn = txns[key];
    static const HomeTxn::Type types[5] = {HomeTxn::Type::ReadShared, HomeTxn::Type::ReadUnique, HomeTxn::Type::Upgrade,
                                           HomeTxn::Type::Prefetch, HomeTxn::Type::WriteBack};
    txn.type = types[std::min(msg.opcode, 4)];
    txn.core = core;
    txn.id = msg.id;
    txn.line = msg.line;
    txn.key = key;
    txn.arrive_cycle = cycle;
    if (txn.type == HomeTxn::Type::WriteBack && config.held_writeback_lines.count(msg.line)) {
      held_writebacks.push_back(key);
      harness->cover["write-back held by the test"]++;
      return;
    }
    LineDir& entry = dir[msg.line];
    if (entry.active >= 0) requests_waited++;
    entry.waiting.push_back(key);
    pending_lines.insert(msg.line);
    return;
  }
  if (msg.channel == kSrsp) {
    if (msg.opcode == 3) {
      for (auto& entry : txns) {
        HomeTxn& txn = entry.second;
        if (txn.core == core && txn.id == msg.id && txn.waiting_ack) {
          finish(txn, cycle);
          return;
        }
      }
      harness->fail(who(core) + "CompAck reached the home with no grant waiting, id " + std::to_string(msg.id));
      return;
    }
    auto it = port.snoops.find(msg.id);
    if (it == port.snoops.end()) return;
    it->second.resp_opcode = msg.opcode;
    it->second.resp_state = msg.state;
    if (msg.opcode != 1 || it->second.beats == 2) snoop_done(core, msg.id, cycle);
    return;
  }
  if (msg.kind == 0) {
    auto it = port.snoops.find(msg.id);
    if (it == port.snoops.end()) return;
    it->second.data = msg.data;
    it->second.beats = 2;
    if (it->second.resp_opcode == 1) snoop_done(core, msg.id, cycle);
    return;
  }
  for (auto& entry : txns) {
    HomeTxn& txn = entry.second;
    if (txn.core != core || txn.id != msg.id || !txn.waiting_data) continue;
    if (msg.cancel) {
      cancelled_writebacks++;
    } else {
      LineDir& line_entry = dir[txn.line];
      if (line_entry.owner != core && mem(txn.line) != msg.data)
        harness->fail(who(core) + "write-back of line " + hex(txn.line) + " that the block did not own");
      write_memory(txn.line, msg.data, core, cycle);
      line_entry.holders &= ~(1u << core);
      if (line_entry.owner == core) line_entry.owner = -1;
    }
    txn.waiting_data = false;
    finish(txn, cycle);
    return;
  }
  harness->fail(who(core) + "write-back data reached the home with no write-back waiting");
}

void Home::step(uint64_t cycle) {
  for (int core = 0; core < kCores; ++core) {
    Port& port = ports[core];
    while (!port.inbound.empty() && port.inbound.front().when <= cycle) {
      InMsg msg = port.inbound.front();
      port.inbound.pop_front();
      deliver(core, msg, cycle);
    }
  }
  release_goaheads(cycle);
  release_grants(cycle);
  release_writebacks(cycle);

  // oldest front request first, so filter entries are granted in arrival order
  std::vector<std::pair<int, uint64_t>> lines;
  for (uint64_t line : pending_lines) {
    const LineDir& entry = dir[line];
    lines.push_back({entry.waiting.empty() ? INT32_MAX : entry.waiting.front(), line});
  }
  std::sort(lines.begin(), lines.end());
  pending_lines.clear();
  refused_sets.clear();
  for (auto& [key, line] : lines) {
    try_start(line, cycle);
    if (!dir[line].waiting.empty()) pending_lines.insert(line);
  }

  // home-originated snoops
  if (!config.snoop_lines.empty()) {
    if (config.snoop_storm) {
      for (int core = 0; core < kCores; ++core) {
        bool stormed = config.storm_core >= 0 ? core == config.storm_core : ((config.storm_mask >> core) & 1) != 0;
        if (!stormed || ports[core].snp.size() >= static_cast<size_t>(config.storm_depth) || ports[core].in_reset) continue;
        const std::vector<uint64_t>& pick = config.storm_lines[core].empty() ? config.snoop_lines : config.storm_lines[core];
        uint64_t line = pick[rng.below(pick.size())];
        if (dir[line].active < 0 && dir[line].waiting.empty()) start_evict(line, rng.chance(0.5) ? 0 : 1, 1u << core, cycle);
      }
    } else if (config.snoop_rate > 0.0 && rng.chance(config.snoop_rate)) {
      uint64_t line = config.snoop_lines[rng.below(config.snoop_lines.size())];
      LineDir& entry = dir[line];
      if (entry.active < 0 && entry.waiting.empty() && entry.holders)
        start_evict(line, rng.chance(0.4) ? 0 : 1, entry.holders, cycle);
    }
  }
}

void Home::drive(int core, Vhsb_top* top, uint64_t cycle) {
  Port& port = ports[core];
  if (port.in_reset) {
    top->m_rsp_valid = 0;
    top->m_rdat_valid = 0;
    top->m_snp_valid = 0;
    top->m_req_ready = 0;
    top->m_srsp_ready = 0;
    top->m_wdat_ready = 0;
    return;
  }
  bool force = port.force_valid;
  port.force_valid = false;
  if (!port.rsp_valid && !port.rsp.empty() && port.rsp.front().when <= cycle + 1 && (force || !rng.chance(config.valid_gap)))
    port.rsp_valid = true;
  if (!port.rdat_valid && !port.rdat.empty() && port.rdat.front().when <= cycle + 1 &&
      (force || !rng.chance(config.valid_gap)))
    port.rdat_valid = true;
  if (!port.snp_valid && !port.snp.empty() && port.snp.front().when <= cycle + 1 &&
      (force || config.snoop_storm || !rng.chance(config.valid_gap)))
    port.snp_valid = true;

  top->m_rsp_valid = port.rsp_valid;
  if (port.rsp_valid) {
    top->m_rsp_opcode = static_cast<uint8_t>(port.rsp.front().opcode);
    top->m_rsp_id = static_cast<uint8_t>(port.rsp.front().id);
  }
  top->m_rdat_valid = port.rdat_valid;
  if (port.rdat_valid) {
    OutMsg& msg = port.rdat.front();
    top->m_rdat_id = static_cast<uint8_t>(msg.id);
    top->m_rdat_state = static_cast<uint8_t>(msg.state);
    top->m_rdat_last = static_cast<uint8_t>(msg.beat);
    set_beat(top->m_rdat_data, msg.data.data() + 32 * msg.beat);
  }
  top->m_snp_valid = port.snp_valid;
  if (port.snp_valid) {
    OutMsg& msg = port.snp.front();
    top->m_snp_opcode = static_cast<uint8_t>(msg.opcode);
    set_field(top->m_snp_id, 0, kSnoopIdBits, static_cast<uint64_t>(msg.id));
    top->m_snp_line = msg.line;
  }
  bool srsp_was_ready = port.srsp_ready;
  bool wdat_was_ready = port.wdat_ready;
  port.req_ready = force || rng.chance(config.req_ready);
  if ((config.refused_requests >> core) & 1) port.req_ready = false;
  bool storm_ready = config.snoop_storm && config.storm_ready;
  port.srsp_ready = force || storm_ready || rng.chance(config.srsp_ready);
  port.wdat_ready = force || storm_ready || rng.chance(config.wdat_ready);
  if (config.outbound_stall_limit > 0) {
    if (port.srsp_low_run >= config.outbound_stall_limit) port.srsp_ready = true;
    if (port.wdat_low_run >= config.outbound_stall_limit) port.wdat_ready = true;
    port.srsp_low_run = port.srsp_ready ? 0 : port.srsp_low_run + 1;
    port.wdat_low_run = port.wdat_ready ? 0 : port.wdat_low_run + 1;
  }

  // stall stretches, where the low run counts down the cycles left. A stretch starts only after a
  // ready cycle, so two stretches never join into one longer than stretch_longest.
  auto stretch = [&](double rate, bool was_ready, int& left, bool& ready) {
    if (left == 0 && was_ready && rate > 0.0 && rng.chance(rate))
      left = rng.range(1, std::max(config.stretch_longest, 1));
    if (left == 0) return;
    left--;
    if (!force) ready = false;
  };
  if (config.outbound_stall_limit == 0) {
    stretch(config.srsp_stretch_rate, srsp_was_ready, port.srsp_low_run, port.srsp_ready);
    stretch(config.wdat_stretch_rate, wdat_was_ready, port.wdat_low_run, port.wdat_ready);
  }
  top->m_req_ready = port.req_ready;
  top->m_srsp_ready = port.srsp_ready;
  top->m_wdat_ready = port.wdat_ready;
}

void Home::block_reset(int core, uint64_t cycle) {
  Port& port = ports[core];

  // messages already accepted from the block are delivered first
  while (!port.inbound.empty()) {
    InMsg msg = port.inbound.front();
    port.inbound.pop_front();
    deliver(core, msg, cycle);
  }
  std::set<int> beats_owed;
  for (auto& entry : port.txns)
    if (entry.second.opcode == 4 && entry.second.go_ahead) beats_owed.insert(entry.first);
  port.rsp.clear();
  port.rdat.clear();
  port.snp.clear();
  port.nacked_prefetches.clear();
  port.rsp_valid = port.rdat_valid = port.snp_valid = false;
  port.req_hold = port.srsp_hold = port.wdat_hold = false;
  port.wdat_beat = 0;
  port.srsp_refusal = port.wdat_refusal = 0;
  port.txns.clear();
  port.installed.clear();
  port.present_at_grant.clear();
  port.lost_since_grant.clear();
  port.given_to_snoop.clear();
  port.granted_state.clear();
  port.in_reset = true;

  // Unanswered snoops count as SnpResp I. A snoop whose SnpRespData was taken before all of its data
  // closes the same way, without data, because the block will never send the rest.
  std::vector<int> open;
  for (auto& entry : port.snoops) open.push_back(entry.first);
  for (int sid : open) {
    SnoopRec& snoop = port.snoops[sid];
    if (snoop.responded && snoop.transfer_opcode == 1) {
      reset_snoops_without_data++;
      harness->cover["snoop with data owed closed at a block reset"]++;
    }
    snoop.resp_opcode = 0;
    snoop.resp_state = 0;
    snoop_done(core, sid, cycle);
  }

  // requests of the block end without a response, and a write-back owing beats ends as cancelled
  std::vector<int> keys;
  for (auto& entry : txns)
    if (entry.second.core == core) keys.push_back(entry.first);
  for (int key : keys) {
    auto it = txns.find(key);
    if (it == txns.end()) continue;
    HomeTxn& txn = it->second;
    LineDir& entry = dir[txn.line];
    if (!txn.started) {
      entry.waiting.erase(std::remove(entry.waiting.begin(), entry.waiting.end(), key), entry.waiting.end());
      txns.erase(it);
      continue;
    }
    if (txn.type == HomeTxn::Type::WriteBack && txn.waiting_data && beats_owed.count(txn.id)) {
      reset_writebacks_cancelled++;
      harness->cover["write-back with data owed cancelled at a block reset"]++;
    }
    txn.aborted = true;
    txn.waiting_ack = false;
    txn.waiting_data = false;
    if (txn.pending_snoops == 0) finish(txn, cycle);
  }

  // the block holds nothing after reset
  for (auto& entry : dir) {
    entry.second.holders &= ~(1u << core);
    if (entry.second.owner == core) entry.second.owner = -1;
    if (entry.second.holders == 0 && entry.second.active < 0 && entry.second.waiting.empty()) release_filter(entry.first);
    if (!entry.second.waiting.empty()) pending_lines.insert(entry.first);
  }
}

void Home::home_reset(uint64_t cycle) {
  for (int core = 0; core < kCores; ++core) block_reset(core, cycle);
  txns.clear();
  for (auto& entry : dir) {
    entry.second.active = -1;
    entry.second.waiting.clear();
    entry.second.holders = 0;
    entry.second.owner = -1;
    entry.second.in_filter = false;
  }
  filter.clear();
  set_back_invalidation.clear();
  pending_lines.clear();
  held_grants.clear();
  held_writebacks.clear();
}

void Home::collect_all(uint64_t cycle) { collect_more(cycle); }

// a block has 256 snoop ids, so lines are collected in rounds of at most 256 per block
bool Home::collect_more(uint64_t cycle) {
  std::array<int, kCores> budget;
  budget.fill(256);
  bool started = false;
  for (auto& entry : dir) {
    uint32_t holders = entry.second.holders;
    if (!holders) continue;
    bool fits = true;
    for (int c = 0; c < kCores; ++c)
      if ((holders & (1u << c)) && budget[c] == 0) fits = false;
    if (!fits) continue;
    for (int c = 0; c < kCores; ++c)
      if (holders & (1u << c)) budget[c]--;
    start_evict(entry.first, 1, holders, cycle);
    started = true;
  }
  return started;
}

bool Home::quiet() const {
  if (!txns.empty()) return false;
  for (const Port& port : ports) {
    if (!port.rsp.empty() || !port.rdat.empty() || !port.snp.empty() || !port.inbound.empty()) return false;
    if (!port.snoops.empty()) return false;
  }
  return true;
}

std::string Home::describe() const {
  std::ostringstream out;
  out << "home: " << txns.size() << " transactions";
  if (!held_goaheads.empty()) out << ", " << held_goaheads.size() << " write-back go-aheads held";
  if (!held_grants.empty()) out << ", " << held_grants.size() << " grants held by the test";
  int shown = 0;
  for (auto& entry : txns) {
    const HomeTxn& txn = entry.second;
    out << "; " << txn_name(txn.type) << " core " << txn.core << " id " << txn.id << " line " << hex(txn.line)
        << (txn.started ? " started" : " waiting") << " snoops " << txn.pending_snoops
        << (txn.waiting_ack ? " wait CompAck" : "") << (txn.waiting_data ? " wait data" : "");
    if (++shown == 6) break;
  }
  for (int c = 0; c < kCores; ++c) {
    const Port& port = ports[c];
    out << "; port " << c << " snoops open " << port.snoops.size() << " queued rsp/rdat/snp " << port.rsp.size() << "/"
        << port.rdat.size() << "/" << port.snp.size() << " block txns " << port.txns.size();
  }
  return out.str();
}

// the go-ahead waits while a named other core owes a CompAck
bool Home::goahead_blocked(int core) const {
  for (auto& pair : config.goahead_behind_ack) {
    if (pair.first != core) continue;
    for (auto& entry : txns)
      if (entry.second.core == pair.second && entry.second.waiting_ack) return true;
  }
  return false;
}

bool Home::hold_goahead(const HomeTxn& txn) {
  if (!goahead_blocked(txn.core)) return false;
  held_goaheads.push_back(txn.key);
  goaheads_held++;
  harness->cover["write-back go-ahead held behind another core's CompAck"]++;
  return true;
}

void Home::release_goaheads(uint64_t cycle) {
  for (size_t i = 0; i < held_goaheads.size();) {
    auto wb = txns.find(held_goaheads[i]);
    bool gone = wb == txns.end() || wb->second.aborted;
    if (!gone && goahead_blocked(wb->second.core)) {
      ++i;
      continue;
    }
    if (!gone) send_rsp(wb->second.core, 2, wb->second.id, cycle);
    held_goaheads.erase(held_goaheads.begin() + static_cast<long>(i));
  }
}

void Home::line_lost(int core, uint64_t line) {
  Port& port = ports[core];
  port.installed.erase(line);
  for (auto& entry : port.txns)
    if (entry.second.line == line && entry.second.opcode != 4) port.lost_since_grant.insert(entry.first);
}

void Home::on_notice(int core, uint64_t line) {
  if (!ports[core].in_reset) line_lost(core, line);
}

bool Home::hold_grant(const HomeTxn& txn) {
  bool grant = txn.type != HomeTxn::Type::WriteBack && txn.type != HomeTxn::Type::Evict && !txn.nacked;
  if (!grant || !config.held_grant_lines.count(txn.line)) return false;
  if (std::find(held_grants.begin(), held_grants.end(), txn.key) == held_grants.end()) {
    held_grants.push_back(txn.key);
    harness->cover["grant held by the test"]++;
  }
  return true;
}

void Home::release_grants(uint64_t cycle) {
  for (size_t i = 0; i < held_grants.size();) {
    auto it = txns.find(held_grants[i]);
    if (it != txns.end() && config.held_grant_lines.count(it->second.line) && !it->second.aborted) {
      ++i;
      continue;
    }
    held_grants.erase(held_grants.begin() + static_cast<long>(i));
    if (it != txns.end()) advance(it->second, cycle);
  }
}

// a released WriteBack joins its line's queue as if it arrived now
void Home::release_writebacks(uint64_t cycle) {
  for (size_t i = 0; i < held_writebacks.size();) {
    auto it = txns.find(held_writebacks[i]);
    if (it != txns.end() && config.held_writeback_lines.count(it->second.line)) {
      ++i;
      continue;
    }
    held_writebacks.erase(held_writebacks.begin() + static_cast<long>(i));
    if (it == txns.end()) continue;
    HomeTxn& txn = it->second;
    txn.arrive_cycle = cycle;
    LineDir& entry = dir[txn.line];
    if (entry.active >= 0) requests_waited++;
    entry.waiting.push_back(txn.key);
    pending_lines.insert(txn.line);
  }
}

bool Home::line_idle(uint64_t line) {
  const LineDir& entry = dir[line];
  return entry.active < 0 && entry.waiting.empty();
}
