// L2 and ITLB models

#include "Vaf_ifu.h"
#include "tb.h"

std::string RunConfig::mode_name() const {
  std::string name = measure ? "measure" : fast ? "fast" : "random";
  if (ctrl_toggle) name += "+ctrl-toggle";
  if (rand_init) name += "+rand-init";
  if (mid_reset) name += "+mid-reset";
  if (boot_flush) name += "+boot-flush";
  if (refill_align) name += "+refill-align";
  if (walk) name += "+walk";
  if (stall) name += "+stall";
  return name;
}

void L2Model::reset() {
  bursts_.clear();
  lines_.clear();
  fenced_ = false;
  presented_ = -1;
  arready_ = false;
  ar_waiting_ = false;
}

// Restart classification. A line counts as present in the instruction cache at
// a restart in cycle R only when all of these hold:
//   its latest burst ended without error, with the last beat at R - 24 or
//   earlier. A half line waits at most four cycles once offered, but offers
//   of several finished lines queue on the one fill port, and demand reads
//   win right after a restart, so the ports give no exact bound; 24 cycles
//   keeps a refill still being written out of the hit class;
//   that burst was accepted after the latest FENCE.I flush, which clears the
//   cache and bars every refill outstanding at that time;
//   no burst for the line is outstanding and no AR for it is waiting at R.
// The table is cleared at reset together with the cache.
static const uint64_t REFILL_SLACK = 24;

bool L2Model::line_present(uint64_t line, uint64_t cycle) const {
  if (ar_waiting_ && ar_waiting_line_ == line) return false;
  auto it = lines_.find(line);
  if (it == lines_.end()) return false;
  const LineState &state = it->second;
  return state.filled && state.outstanding == 0 && state.filled_cycle + REFILL_SLACK <= cycle;
}

std::string L2Model::line_story(uint64_t line) const {
  auto it = lines_.find(line);
  std::string text = "[";
  if (it == lines_.end() || !it->second.filled)
    text += "not filled";
  else
    text += "filled at " + std::to_string(it->second.filled_cycle);
  if (it != lines_.end() && it->second.outstanding) text += ", burst outstanding";
  if (ar_waiting_ && ar_waiting_line_ == line) text += ", AR waiting";
  if (fenced_) text += ", FENCE.I at " + std::to_string(fence_cycle_);
  return text + "]";
}

void L2Model::fence(uint64_t cycle) {
  fenced_ = true;
  fence_cycle_ = cycle;
  for (auto &entry : lines_) entry.second.filled = false;
}

bool L2Model::last_beat_next() const {
  return presented_ >= 0 && bursts_[presented_].beat == 3;
}

void L2Model::drive(Vaf_ifu *top, uint64_t cycle) {
  arready_ = config_.fast ? true : rng_.chance(0.7);
  top->m_axi_arready = arready_;

  // Pick a ready burst, any ID, unless a beat is still waiting
  if (presented_ < 0 && !bursts_.empty() && (config_.fast || rng_.chance(0.8))) {
    std::vector<int> ready;
    for (size_t i = 0; i < bursts_.size(); i++)
      if (bursts_[i].ready <= cycle) ready.push_back(int(i));
    if (!ready.empty()) presented_ = ready[rng_.below(unsigned(ready.size()))];
  }
  top->m_axi_rvalid = presented_ >= 0;
  if (presented_ >= 0) {
    const Burst &burst = bursts_[presented_];
    top->m_axi_rid = burst.id;
    for (unsigned w = 0; w < 4; w++) {
      uint32_t word = 0;
      for (unsigned b = 0; b < 4; b++) word |= uint32_t(burst.data[burst.beat * 16 + w * 4 + b]) << (8 * b);
      top->m_axi_rdata[w] = word;
    }
    top->m_axi_rresp = burst.resp[burst.beat];
    top->m_axi_rlast = burst.beat == 3;
  } else {
    top->m_axi_rid = 0;
    for (unsigned w = 0; w < 4; w++) top->m_axi_rdata[w] = 0;
    top->m_axi_rresp = 0;
    top->m_axi_rlast = 0;
  }
}

void L2Model::observe(Vaf_ifu *top, uint64_t cycle) {
  // Read data beat
  if (presented_ >= 0 && top->m_axi_rready) {
    Burst &burst = bursts_[presented_];
    if (burst.resp[burst.beat] != 0) burst.failed = true;
    burst.beat++;
    if (burst.beat == 4) {
      LineState &state = lines_[burst.addr >> 6];
      if (state.outstanding) state.outstanding--;
      const bool barred = fenced_ && burst.ar_cycle <= fence_cycle_;
      if (burst.failed) {
        state.filled = false;
      } else if (!barred) {
        state.filled = true;
        state.filled_cycle = cycle;
      }
      last_beat_cycle = cycle;
      bursts_.erase(bursts_.begin() + presented_);
    }
    presented_ = -1;
  }

  // Address request
  ar_waiting_ = top->m_axi_arvalid && !arready_;
  ar_waiting_line_ = top->m_axi_araddr >> 6;
  if (top->m_axi_arvalid && arready_) {
    Burst burst;
    burst.id = top->m_axi_arid;
    burst.addr = top->m_axi_araddr;
    burst.beat = 0;
    burst.ar_cycle = cycle;
    burst.failed = false;
    burst.ready = cycle + (config_.fast ? 4 : config_.stall ? rng_.range(3, 40) : rng_.range(2, 40));
    if (top->m_axi_arlen != 3 || top->m_axi_arsize != 4 || top->m_axi_arburst != 1 || (burst.addr & 63))
      error = "AXI request with a bad burst shape at 0x" + std::to_string(burst.addr);
    for (const Burst &other : bursts_)
      if (other.id == burst.id) error = "AXI ID " + std::to_string(burst.id) + " reused while outstanding";
    const uint64_t line = burst.addr >> 6;
    const bool in_ram = memory_.in_ram(burst.addr);
    for (unsigned i = 0; i < 64; i++) burst.data[i] = in_ram ? memory_.read8(burst.addr + i) : 0;
    unsigned error_beat = rng_.below(4);
    for (unsigned b = 0; b < 4; b++) {
      burst.resp[b] = 0;
      if (!in_ram) burst.resp[b] = 3;
      if (slverr_lines.count(line) && b == error_beat) burst.resp[b] = 2;
      if (decerr_lines.count(line) && b == error_beat) burst.resp[b] = 3;
    }
    bursts_.push_back(burst);
    accepted_lines.push_back(line);
    lines_[line].outstanding++;
  }
}

void ItlbModel::reset() {
  pipe_.clear();
  miss_until_.clear();
  answers.clear();
  satp = 0;
}

unsigned ItlbModel::walk_with(uint64_t root, uint64_t vpn, unsigned priv, uint64_t &ppn) const {
  ppn = 0;
  if (priv == 3 || (root >> 60) != 8) {
    uint64_t pa = vpn << 12;
    if (!memory_.in_ram(pa)) return 3;
    ppn = vpn;
    return 0;
  }
  uint64_t table = root & ((1ull << 44) - 1);
  for (int level = 2; level >= 0; level--) {
    uint64_t addr = (table << 12) + ((vpn >> (9 * level)) & 511) * 8;
    if (!memory_.in_ram(addr)) return 3;
    uint64_t pte = memory_.read(addr, 8);
    bool v = pte & 1, r = pte & 2, w = pte & 4, x = pte & 8, u = pte & 16, a = pte & 64;
    if (!v || (!r && w)) return 2;
    uint64_t next = (pte >> 10) & ((1ull << 44) - 1);
    if (!r && !x) {
      table = next;
      continue;
    }
    if (!x || !a) return 2;
    if (priv == 0 && !u) return 2;
    if (priv == 1 && u) return 2;
    uint64_t low_mask = (1ull << (9 * level)) - 1;
    if (next & low_mask) return 2;
    ppn = (next & ~low_mask) | (vpn & low_mask);
    if (!memory_.in_ram(ppn << 12)) return 3;
    return 0;
  }
  return 2;
}

void ItlbModel::drive(Vaf_ifu *top, uint64_t cycle) {
  top->itlb_resp_valid = 0;
  top->itlb_resp_status = 0;
  top->itlb_resp_ppn = 0;
  if (!pipe_.empty() && pipe_.front().due == cycle) {
    top->itlb_resp_valid = 1;
    top->itlb_resp_status = pipe_.front().status;
    top->itlb_resp_ppn = uint32_t(pipe_.front().ppn & ((1u << 28) - 1));
    answers.push_back({pipe_.front().asked, pipe_.front().vpn, pipe_.front().status});
    pipe_.pop_front();
  }
}

void ItlbModel::observe(Vaf_ifu *top, uint64_t cycle) {
  if (!top->itlb_req_valid) return;
  const uint64_t vpn = top->itlb_req_vpn;
  const unsigned priv = top->itlb_req_priv;
  Response response{cycle + uint64_t(latency_), 0, 0, vpn, cycle};

  // A missed page hits again only after its refill time
  auto it = miss_until_.find(vpn);
  if (it != miss_until_.end() && cycle < it->second) {
    response.status = 1;
  } else if (!config_.fast && rng_.chance(0.04)) {
    miss_until_[vpn] = cycle + rng_.range(2, 10);
    response.status = 1;
  } else {
    if (it != miss_until_.end()) miss_until_.erase(it);
    response.status = walk(vpn, priv, response.ppn);
  }
  pipe_.push_back(response);
}
