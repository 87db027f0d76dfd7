#include <algorithm>

#include "hsb_bits.h"
#include "hsb_tb.h"

void SnoopOffers::sample(const Vhsb_top* top, uint64_t cycle) {
  bool srsp_refused = top->m_srsp_valid && !top->m_srsp_ready;
  bool wdat_refused = top->m_wdat_valid && !top->m_wdat_ready;

  // new offer
  if (top->m_snp_valid) {
    int id = static_cast<int>(get_field(top->m_snp_id, 0, kSnoopIdBits));
    if (!snoops.count(id)) {
      OfferedSnoop& snoop = snoops[id];
      snoop.id = id;
      snoop.line = top->m_snp_line;
      snoop.offer = cycle;
    }
    if (top->m_snp_ready && !snoops[id].accepted) {
      snoops[id].accepted = true;
      snoops[id].accept = cycle;
    }
  }

  // cycles left out: m_srsp refused before the response, m_wdat refused while a beat is owed
  for (auto& entry : snoops) {
    OfferedSnoop& snoop = entry.second;
    if (cycle <= snoop.offer) continue;
    bool response_waits = srsp_refused && !snoop.responded;
    bool either_waits = response_waits || (wdat_refused && !snoop.last_beat);
    snoop.left_out_offer[0] += response_waits;
    snoop.left_out_offer[1] += either_waits;
    if (snoop.accepted && cycle > snoop.accept) {
      snoop.left_out_accept[0] += response_waits;
      snoop.left_out_accept[1] += either_waits;
    }
  }

  // transfers
  std::vector<int> touched;
  if (top->m_srsp_valid && top->m_srsp_ready && top->m_srsp_opcode != 3) {
    int id = static_cast<int>(get_field(top->m_srsp_id, 0, kSnoopIdBits));
    auto it = snoops.find(id);
    if (it != snoops.end() && it->second.accepted) {
      it->second.responded = true;
      it->second.opcode = top->m_srsp_opcode;
      it->second.response = cycle;
      touched.push_back(id);
    }
  }
  if (top->m_wdat_valid && top->m_wdat_ready && top->m_wdat_kind == 0 && top->m_wdat_last) {
    int id = static_cast<int>(get_field(top->m_wdat_id, 0, kSnoopIdBits));
    auto it = snoops.find(id);
    if (it != snoops.end() && it->second.accepted) {
      it->second.last_beat = true;
      it->second.last = cycle;
      touched.push_back(id);
    }
  }

  // answered: the response, and for SnpRespData also the last beat
  for (int id : touched) {
    auto it = snoops.find(id);
    if (it == snoops.end()) continue;
    OfferedSnoop& snoop = it->second;
    if (!snoop.responded || (snoop.opcode == 1 && !snoop.last_beat)) continue;
    snoop.answer = snoop.opcode == 1 ? std::max(snoop.response, snoop.last) : snoop.response;
    if (on_answer) on_answer(snoop);
    snoops.erase(it);
  }
}

void OfferFigures::add(const OfferedSnoop& snoop) {
  count++;
  if (snoop.offer_time() > offer_time || count == 1) slowest = snoop;
  offer_time = std::max(offer_time, snoop.offer_time());
  port_wait = std::max(port_wait, snoop.port_wait());
  accept_time = std::max(accept_time, snoop.accept_time());
}

void OfferFigures::merge(const OfferFigures& other) {
  if (!other.count) return;
  if (!count || other.offer_time > offer_time) slowest = other.slowest;
  count += other.count;
  offer_time = std::max(offer_time, other.offer_time);
  port_wait = std::max(port_wait, other.port_wait);
  accept_time = std::max(accept_time, other.accept_time);
}

std::string OfferFigures::text() const {
  if (!count) return "no snoop answered";
  return "worst offer to answer " + std::to_string(offer_time) + " cycles, worst port wait " + std::to_string(port_wait) +
         ", worst acceptance to answer " + std::to_string(accept_time) + " over " + std::to_string(count) +
         " snoops (slowest offered at cycle " + std::to_string(slowest.offer) + ", accepted " +
         std::to_string(slowest.accept) + ", answered " + std::to_string(slowest.answer) + ")";
}

bool snoop_idle_line(Harness& h, const std::vector<uint64_t>& lines, size_t& next, uint64_t cycle) {
  for (size_t tries = 0; tries < lines.size(); ++tries) {
    uint64_t line = lines[next];
    next = (next + 1) % lines.size();
    if (!h.home.line_idle(line)) continue;
    h.home.start_evict(line, 0, 1u, cycle);
    return true;
  }
  return false;
}
