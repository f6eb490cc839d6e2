// Back-end model and the correct-path checker

#include <cstdio>
#include <sstream>

#include "Vaf_ifu.h"
#include "tb.h"

#ifndef TB_UOP_CACHE_EN
#define TB_UOP_CACHE_EN 1
#endif
#ifndef TB_DUAL_TAKEN_EN
#define TB_DUAL_TAKEN_EN 1
#endif
#ifndef TB_COARSE_REPLACE_EN
#define TB_COARSE_REPLACE_EN 1
#endif
#ifndef TB_LOG2_EPOCH_FILLS
#define TB_LOG2_EPOCH_FILLS 8
#endif
#ifndef TB_LOG2_HOLD_EPOCHS
#define TB_LOG2_HOLD_EPOCHS 3
#endif
#ifndef TB_ITLB_LATENCY
#define TB_ITLB_LATENCY 1
#endif

static const unsigned UOP_W = 109;
static const uint64_t WALK_CYCLES = 256;
static const unsigned PC_W = 39;

static uint64_t bits(const uint32_t *words, unsigned lo, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) value |= uint64_t((words[(lo + i) / 32] >> ((lo + i) % 32)) & 1) << i;
  return value;
}

static std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

void BackEnd::fail(uint64_t cycle, const std::string &what) {
  if (!error.empty()) return;
  std::ostringstream out;
  out << "cycle " << cycle << ": " << what;
  if (pos < stream_.size())
    out << " (oracle item " << pos << ", pc " << hex(stream_[pos].pc) << ", raw " << hex(stream_[pos].raw) << ")";
  error = out.str();
}

unsigned BackEnd::branch_kind(uint32_t inst) {
  const unsigned opcode = inst & 0x7f, rd = (inst >> 7) & 31, rs1 = (inst >> 15) & 31;
  const bool rd_link = rd == 1 || rd == 5, rs1_link = rs1 == 1 || rs1 == 5;
  if (opcode == 0x63) return 1;
  if (opcode == 0x6f) return rd_link ? 3 : 2;
  if (opcode == 0x67) {
    if (rd_link) return 3;
    if (rs1_link) return 4;
    return 5;
  }
  return 0;
}

uint32_t BackEnd::reg_expect(const RegOp &op, bool &err) const {
  err = !(op.addr == 0x0 || op.addr == 0x4 || op.addr == 0x8 || op.addr == 0xc);
  if (op.write || err) return 0;
  switch (op.addr) {
    case 0x0:
      return ctrl_;
    case 0x8:
      return TB_UOP_CACHE_EN | (TB_DUAL_TAKEN_EN << 1) | (TB_COARSE_REPLACE_EN << 2) | (TB_LOG2_EPOCH_FILLS << 4) |
             (TB_LOG2_HOLD_EPOCHS << 8) | (TB_ITLB_LATENCY << 12);
    case 0xc:
      return 0x41460001;
    default:
      return 0;
  }
}

void BackEnd::reset(uint64_t cycle) {
  mode_ = ON_PATH;
  pos = 0;
  sub_ = 0;
  entries_.clear();
  expect_idx_ = -1;
  pending_ = Restart();
  presented_ = false;
  reset_cycle_ = cycle;
  lat_active_ = false;
  reg_queue_.clear();
  reg_wait_ = false;
  ctrl_ = 0;
  last_progress = cycle;
  for (auto &marked : return_checks) marked.second.since_reset = 0;

  // Hold rename once fetch starts after the clear walk
  if (config_.stall) stall_until_ = cycle + WALK_CYCLES + rng_.range(150, 650);

  // Access the register port in the first cycle after reset
  reg_queue_.push_back({false, 0xc, 0});
  reg_queue_.push_back({false, 0x8, 0});
  next_reg_ = cycle + 200;
  first_open_ = false;

  // Boot flushes of a walk program. A harsh run presents three during the
  // clear walk, and only the last one names the program's entry and machine
  // level, because a flush during the walk only replaces the start address
  // and the privilege level. Any other run
  // presents one in the first cycle after the walk.
  walk_flushes_ = 0;
  if (config_.walk && boot_target_) {
    if (config_.rand_init) {
      walk_flush_at_[0] = cycle;
      walk_flush_at_[1] = cycle + rng_.range(1, 200);
      walk_flush_at_[2] = cycle + (rng_.chance(0.5) ? WALK_CYCLES - 1 : rng_.range(201, WALK_CYCLES - 2));
      walk_flush_target_[0] = walk_flush_target_[1] = 0;
      walk_flush_target_[2] = boot_target_;
      walk_flush_priv_[0] = 1;
      walk_flush_priv_[1] = 0;
      walk_flush_priv_[2] = 3;
      walk_flushes_ = 3;
    } else {
      walk_flush_at_[0] = cycle + WALK_CYCLES;
      walk_flush_target_[0] = boot_target_;
      walk_flush_priv_[0] = 3;
      walk_flushes_ = 1;
    }
  }
}

void BackEnd::drive(Vaf_ifu *top, uint64_t cycle) {
  // Rename readiness, held low after reset and FENCE.I in a stall run
  if (config_.stall)
    top->m_uop_ready = cycle >= stall_until_ && rng_.chance(0.35);
  else
    top->m_uop_ready = config_.fast ? 1 : rng_.chance(0.75);
  top->redir_valid = 0;
  top->flush_valid = 0;
  top->cmt_valid = 0;
  presented_ = false;

  // Boot flushes around the clear walk
  for (unsigned i = 0; i < walk_flushes_; i++) {
    if (cycle != walk_flush_at_[i]) continue;
    top->flush_valid = 1;
    top->flush_kind = FLUSH_TRAP;
    top->flush_ftq_idx = 0;
    top->flush_target = walk_flush_target_[i] & PC_MASK;
    top->flush_priv = walk_flush_priv_[i];
    lat_active_ = true;
    lat_boot_ = true;
    lat_start_ = cycle;
  }

  // Boot flush in the first cycle after reset
  if (cycle == reset_cycle_ && boot_target_ && !config_.walk) {
    top->flush_valid = 1;
    top->flush_kind = FLUSH_TRAP;
    top->flush_ftq_idx = 0;
    top->flush_target = boot_target_ & PC_MASK;
    top->flush_priv = 3;
    lat_active_ = true;
    lat_boot_ = true;
    lat_start_ = cycle;
  }

  // Hold a restart, when a burst is in flight, until a last beat is on the bus
  if (pending_.valid && pending_.ready <= cycle && config_.refill_align && !pending_.align_decided) {
    pending_.align_decided = true;
    pending_.align = l2_.burst_in_flight() && rng_.chance(0.5);
    pending_.align_deadline = cycle + 64;
  }
  const bool held = pending_.align && !l2_.last_beat_next() && cycle < pending_.align_deadline;

  // Redirect or flush
  if (pending_.valid && pending_.ready <= cycle && !held) {
    presented_ = true;
    if (l2_.last_beat_next()) on_last_beat++;
    if (pending_.flush) {
      top->flush_valid = 1;
      top->flush_kind = pending_.kind;
      top->flush_ftq_idx = pending_.idx;
      top->flush_target = pending_.target & PC_MASK;
      top->flush_priv = pending_.priv;
    } else {
      top->redir_valid = 1;
      top->redir_ftq_idx = pending_.idx;
      top->redir_pc_off = pending_.off;
      top->redir_hw_len = pending_.hw_len;
      top->redir_kind = pending_.kind;
      top->redir_taken = pending_.taken;
      top->redir_target = pending_.target & PC_MASK;
    }
  }

  // Commit records, two at most, in FTQ order
  unsigned count = 0;
  uint32_t idx = 0, off = 0, len = 0, kind = 0, taken = 0;
  uint32_t target_words[3] = {0, 0, 0};
  for (auto it = entries_.begin(); it != entries_.end() && count < 2; ++it, ++count) {
    if (!it->complete || it->ready > cycle) break;
    idx |= it->idx << (5 * count);
    off |= it->off << (4 * count);
    len |= it->hw_len << (3 * count);
    kind |= it->kind << (3 * count);
    taken |= uint32_t(it->taken) << count;
    for (unsigned b = 0; b < PC_W; b++)
      if ((it->target >> b) & 1) target_words[(count * PC_W + b) / 32] |= 1u << ((count * PC_W + b) % 32);
  }
  top->cmt_valid = (1u << count) - 1;
  top->cmt_ftq_idx = idx;
  top->cmt_pc_off = off;
  top->cmt_hw_len = len;
  top->cmt_kind = kind;
  top->cmt_taken = taken;
  for (unsigned w = 0; w < 3; w++) top->cmt_target[w] = target_words[w];
  for (unsigned i = 0; i < count; i++) entries_.pop_front();
  commits += count;

  // Register port
  if (cycle >= next_reg_ && reg_queue_.empty() && !reg_wait_ && config_.ctrl_toggle) {
    // Toggle CTRL bit 0 to switch paths in mid-loop
    reg_queue_.push_back({true, 0x0, ctrl_ ^ 1u});
    reg_queue_.push_back({false, 0x0, 0});
    next_reg_ = cycle + rng_.range(40, 400);
  } else if (cycle >= next_reg_ && reg_queue_.empty() && !reg_wait_ && config_.measure) {
    // Read only, so that CTRL keeps every unit enabled
    reg_queue_.push_back({false, 0x4 * rng_.range(0, 3), 0});
    next_reg_ = cycle + rng_.range(100, 1500);
  } else if (cycle >= next_reg_ && reg_queue_.empty() && !reg_wait_) {
    static const uint32_t ctrl_values[] = {0, 8, 1, 2, 4, 0xf};
    switch (rng_.below(6)) {
      case 0:
        reg_queue_.push_back({true, 0x0, ctrl_values[rng_.below(6)]});
        reg_queue_.push_back({false, 0x0, 0});
        break;
      case 1:
        reg_queue_.push_back({false, 0x4, 0});
        break;
      case 2:
        reg_queue_.push_back({false, unsigned(rng_.range(1, 3)) * 2 + 1, 0});
        break;
      case 3: {
        // Write a read-only register, which must keep its value
        static const unsigned read_only[] = {0x4, 0x8, 0xc};
        const unsigned addr = read_only[rng_.below(3)];
        reg_queue_.push_back({true, addr, 0x12345678});
        reg_queue_.push_back({false, addr, 0});
        break;
      }
      default:
        reg_queue_.push_back({false, 0x8, 0});
        break;
    }
    next_reg_ = cycle + rng_.range(100, 1500);
  }
  top->s_reg_valid = !reg_wait_ && !reg_queue_.empty();
  if (top->s_reg_valid) {
    top->s_reg_write = reg_queue_.front().write;
    top->s_reg_addr = reg_queue_.front().addr;
    top->s_reg_wdata = reg_queue_.front().wdata;
  }
}

void BackEnd::drive_reset_noise(Vaf_ifu *top, Rng &noise) {
  // Pick one to three of the inputs to assert this cycle
  const unsigned which = noise.range(1, 7);
  top->redir_valid = which & 1;
  top->redir_ftq_idx = noise.below(32);
  top->redir_pc_off = noise.below(16);
  top->redir_hw_len = noise.below(8);
  top->redir_kind = noise.below(8);
  top->redir_taken = noise.below(2);
  top->redir_target = noise.engine() & PC_MASK;
  top->flush_valid = (which >> 1) & 1;
  top->flush_kind = noise.below(4);
  top->flush_ftq_idx = noise.below(32);
  top->flush_target = noise.engine() & PC_MASK;
  top->flush_priv = noise.below(4);
  top->cmt_valid = (which & 4) ? noise.range(1, 3) : 0;
  top->cmt_ftq_idx = noise.below(1024);
  top->cmt_pc_off = noise.below(256);
  top->cmt_hw_len = noise.below(64);
  top->cmt_kind = noise.below(64);
  top->cmt_taken = noise.below(4);
  for (unsigned w = 0; w < 3; w++) top->cmt_target[w] = uint32_t(noise.engine());
  top->cmt_target[2] &= (1u << (2 * PC_W - 64)) - 1;
  reset_noise_cycles++;
}

void BackEnd::check_uop(Vaf_ifu *top, unsigned lane, uint64_t cycle) {
  uint32_t words[4] = {0, 0, 0, 0};
  for (unsigned b = 0; b < UOP_W; b++)
    words[b / 32] |= uint32_t(bits(top->m_uop_data.data(), lane * UOP_W + b, 1)) << (b % 32);
  const afref::Uop got = afref::Uop::unpack(words);
  const unsigned idx = unsigned((top->m_uop_ftq_idx >> (5 * lane)) & 31);
  const bool last = (top->m_uop_last >> lane) & 1;
  const bool taken = (top->m_uop_taken >> lane) & 1;

  // Entry fields from the group slots
  int slot = -1;
  for (unsigned s = 0; s < 4; s++)
    if (((top->m_grp_valid >> s) & 1) && ((top->m_grp_ftq_idx >> (5 * s)) & 31) == idx) slot = int(s);
  if (slot < 0) return fail(cycle, "lane " + std::to_string(lane) + " FTQ index " + std::to_string(idx) +
                                       " is in no group slot");
  const uint64_t start_pc = bits(top->m_grp_start_pc.data(), unsigned(slot) * PC_W, PC_W);
  const uint64_t grp_target = bits(top->m_grp_target.data(), unsigned(slot) * PC_W, PC_W);
  const uint64_t pc = ((start_pc & ~31ull) + 2 * got.pc_off) & PC_MASK;

  // Entry order
  if (entries_.empty() || entries_.back().closed || entries_.back().idx != idx) {
    if (!entries_.empty() && !entries_.back().closed)
      return fail(cycle, "entry " + std::to_string(entries_.back().idx) + " ended without m_uop_last");
    if (expect_idx_ >= 0 && int(idx) != expect_idx_)
      return fail(cycle, "correct-path entry " + std::to_string(idx) + ", expected " + std::to_string(expect_idx_));
    Entry entry;
    entry.idx = idx;
    entries_.push_back(entry);
    expect_idx_ = int((idx + 1) % 32);
  }
  Entry &entry = entries_.back();

  // Expected micro-op from the reference decoder
  const OracleInst &inst = stream_[pos];
  if (pc != (inst.pc & PC_MASK))
    return fail(cycle, "micro-op at " + hex(pc) + ", expected " + hex(inst.pc) + " [" + got.str() + "]");
  const unsigned off = unsigned((inst.pc >> 1) & 15);
  afref::Uop expected;
  unsigned consumed = 1;
  if (inst.fetch_exc) {
    expected = afref::fault_uop(inst.fetch_exc, inst.exc_hi, inst.exc_hi ? 15 : off);
  } else {
    afref::Uop out[2];
    const int count = afref::decode_inst(inst.raw, off, out);
    expected = out[sub_ < unsigned(count) ? sub_ : 0];
    if (sub_ == 0 && count == 1 && !inst.exception && inst.flush == FLUSH_NONE && pos + 1 < stream_.size()) {
      const OracleInst &next = stream_[pos + 1];
      const bool same_block = (inst.pc >> 5) == (next.pc >> 5) && off + (inst.len + next.len) / 2 <= 16;
      afref::Uop fused;
      if (!next.fetch_exc && next.pc == inst.pc + inst.len && same_block &&
          afref::try_fuse(inst.raw, next.raw, off, &fused) && (got.fused || !last)) {
        expected = fused;
        consumed = 2;
      }
    }
  }
  if (!(got == expected))
    return fail(cycle, "micro-op mismatch at " + hex(pc) + "\n      expected " + expected.str() + "\n      seen     " +
                           got.str());
  if (last && !got.last) return fail(cycle, "m_uop_last on a micro-op that does not end its instruction");
  if (taken && !last) return fail(cycle, "m_uop_taken without m_uop_last");
  if (perf && sub_ == 0) note_head(pc, cycle);
  uops++;
  last_progress = cycle;
  if (!expected.last) {
    sub_++;
    return;
  }

  // Instruction done: retire its stores and resolve it
  const OracleInst &final = stream_[pos + consumed - 1];
  for (unsigned k = 0; k < consumed; k++)
    for (const Store &store : stream_[pos + k].stores) memory_.write(store.addr, store.data, store.bytes);
  const uint64_t sequential = (pc + 2 * got.hw_len) & PC_MASK;
  const uint64_t predicted = (last && taken) ? grp_target : sequential;
  const uint64_t actual = final.next_pc & PC_MASK;
  entry.off = got.pc_off;
  entry.hw_len = got.hw_len;
  entry.kind = got.exc ? 0 : branch_kind(got.inst);
  entry.taken = actual != sequential;
  entry.target = actual;
  pos += consumed;
  sub_ = 0;

  // Returns that a program marks must resolve as predicted after their warm-up
  auto marked = return_checks.find(final.pc & PC_MASK);
  if (marked != return_checks.end() && !got.exc && ++marked->second.since_reset > RETURN_WARMUP) {
    FaultCheck &result = marked->second.result;
    result.checked++;
    if (predicted != actual) {
      result.faults++;
      if (result.first.empty())
        result.first = "cycle " + std::to_string(cycle) + ", execution " +
                       std::to_string(marked->second.since_reset) + " since reset: return at " + hex(pc) +
                       " predicted " + (last && taken ? "taken to " + hex(predicted) : "not taken") +
                       ", returns to " + hex(actual);
    }
  }
  if (done()) return;

  unsigned delay = config_.fast ? 1 : rng_.range(1, 12);

  // Redirect a marked jump also when it was predicted right
  static const unsigned kMarkedDelays[3] = {4, 16, 32};
  const auto mark = redirect_marks.find(final.pc & PC_MASK);
  const bool marked_redirect = mark != redirect_marks.end() && final.flush == FLUSH_NONE && !got.exc;
  if (marked_redirect) delay = kMarkedDelays[mark->second++ % 3];

  if (final.flush != FLUSH_NONE || got.exc) {
    pending_ = Restart();
    pending_.valid = true;
    pending_.flush = true;
    pending_.ready = cycle + delay;
    pending_.kind = final.flush == FLUSH_NONE ? unsigned(FLUSH_TRAP) : unsigned(final.flush);
    pending_.idx = idx;
    pending_.target = actual;
    pending_.priv = final.next_priv;
    pending_.satp_write = final.satp_write;
    pending_.satp = final.satp;
    mode_ = WAIT_FLUSH;
    entry.closed = true;
  } else if (predicted != actual || marked_redirect) {
    pending_ = Restart();
    pending_.valid = true;
    pending_.ready = cycle + delay;
    pending_.idx = idx;
    pending_.off = got.pc_off;
    pending_.hw_len = got.hw_len;
    pending_.kind = entry.kind;
    pending_.taken = entry.taken;
    pending_.target = actual;
    mode_ = WAIT_REDIRECT;
    entry.closed = true;
  } else if (last) {
    entry.closed = true;
    entry.complete = true;
    entry.ready = cycle + commit_delay();
  }
}

void BackEnd::observe(Vaf_ifu *top, uint64_t cycle) {
  // Register response, one cycle after acceptance
  if (reg_wait_) {
    bool err;
    const uint32_t expected = reg_expect(reg_current_, err);
    if (!top->s_reg_rvalid) {
      fail(cycle, "no register response one cycle after acceptance");
    } else {
      if (top->s_reg_err != err)
        fail(cycle, "register " + hex(reg_current_.addr) + " error flag " + std::to_string(top->s_reg_err));
      if (reg_current_.addr != 0x4 && top->s_reg_rdata != expected)
        fail(cycle, "register " + hex(reg_current_.addr) + " read " + hex(top->s_reg_rdata) + ", expected " +
                        hex(expected));
      reg_checks++;
    }
    if (reg_current_.write && reg_current_.addr == 0x0) ctrl_ = reg_current_.wdata;
    reg_wait_ = false;
  } else if (top->s_reg_rvalid) {
    fail(cycle, "register response without a request");
  }
  if (top->s_reg_valid) {
    if (top->s_reg_ready) {
      reg_current_ = reg_queue_.front();
      reg_queue_.pop_front();
      reg_wait_ = true;
    } else if (cycle == reset_cycle_) {
      fail(cycle, "register access in the first cycle after reset not accepted");
    }
  }

  // Restart latency
  if (lat_active_ && cycle > lat_start_ && (top->m_uop_valid & 1)) end_latency(cycle);

  // Micro-op group
  if ((top->m_uop_valid & 1) && top->m_uop_ready) {
    for (unsigned lane = 0; lane < 8 && ((top->m_uop_valid >> lane) & 1); lane++) {
      if (mode_ != ON_PATH || done()) {
        discarded++;
        continue;
      }
      check_uop(top, lane, cycle);
      if (!error.empty()) return;
    }
  }

  // Apply the redirect or flush presented this cycle
  if (presented_) {
    if (entries_.empty() || entries_.back().idx != pending_.idx) return fail(cycle, "restart entry lost");
    if (pending_.flush) {
      entries_.pop_back();
      expect_idx_ = int(pending_.idx);
      if (pending_.satp_write) itlb_.satp = pending_.satp;
      flushes++;
    } else {
      Entry &entry = entries_.back();
      entry.complete = true;
      entry.ready = cycle + commit_delay();
      expect_idx_ = int((pending_.idx + 1) % 32);
      redirects++;
    }
    pending_.valid = false;
    mode_ = ON_PATH;
    if (pending_.flush && pending_.kind == FLUSH_FENCEI) l2_.fence(cycle);

    // Hold rename again while fetch runs into the code after a FENCE.I
    if (config_.stall && pending_.flush && pending_.kind == FLUSH_FENCEI) stall_until_ = cycle + rng_.range(150, 650);

    // Cover point: micro-op cache entries offered in the cycle before a FENCE.I flush
    if (pending_.flush && pending_.kind == FLUSH_FENCEI && last_uc_offer + 1 >= cycle && last_uc_offer)
      cover_fencei_hits++;
    start_latency(cycle);
  }
}

// Note what the ports show about the restart target at the restart cycle
void BackEnd::start_latency(uint64_t cycle) {
  lat_active_ = true;
  lat_boot_ = false;
  lat_start_ = cycle;
  lat_ar_mark_ = l2_.accepted_lines.size();
  lat_itlb_mark_ = itlb_.answers.size();
  lat_present_ = false;
  lat_parts_ = 0;
  lat_uc_ = UC_NONE;
  if (done()) return;

  // The FTQ keeps two entries free for a restart, else the first access waits for commit
  lat_ftq_full_ = entries_.size() + 2 > 32;

  // Target block, and the tail block for a target at halfword 15
  const OracleInst &inst = stream_[pos];
  const uint64_t pc = inst.pc & PC_MASK;
  uint64_t blocks[2] = {pc, ((pc & ~31ull) + 32) & PC_MASK};
  lat_parts_ = ((pc >> 1) & 15) == 15 ? 2 : 1;
  lat_present_ = true;
  lat_story_.clear();
  for (unsigned i = 0; i < lat_parts_; i++) {
    uint64_t ppn;
    lat_vpns_[i] = blocks[i] >> 12;
    if (itlb_.walk(lat_vpns_[i], inst.priv, ppn) != 0) {
      lat_present_ = false;
      lat_lines_[i] = ~0ull;
      continue;
    }
    lat_lines_[i] = ((ppn << 12) | (blocks[i] & 0xfff)) >> 6;
    if (!l2_.line_present(lat_lines_[i], cycle)) lat_present_ = false;
    if (config_.restart_log) lat_story_ += " " + l2_.line_story(lat_lines_[i]);
  }
}

// Classify and record the restart at its first valid lane
void BackEnd::end_latency(uint64_t cycle) {
  unsigned latency = unsigned(cycle - lat_start_);
  lat_active_ = false;
  if (lat_boot_ || done()) return;
  const OracleInst &inst = stream_[pos];
  const std::string where = config_.program + " seed " + std::to_string(config_.seed) + " cycle " +
                            std::to_string(lat_start_) + " target " + hex(inst.pc);

  // A restart whose first lookup hit in the micro-op cache is of that class alone
  if (lat_uc_ == UC_HIT) {
    if (config_.restart_log)
      printf("  restart cycle %lu target %s: %u cycles, micro-op cache hit\n", (unsigned long)lat_start_,
             hex(inst.pc).c_str(), latency);
    latency_.all_count++;
    if (latency > latency_.all_worst) {
      latency_.all_worst = latency;
      latency_.all_where = where;
    }
    latency_.uc_count++;
    if (latency > latency_.uc_worst) {
      latency_.uc_worst = latency;
      latency_.uc_where = where;
    }
    if (latency > UC_LATENCY_LIMIT) {
      if (latency_.uc_over < 5) printf("  slow micro-op cache restart: %s, %u cycles\n", where.c_str(), latency);
      if (latency_.uc_over == 0) latency_.uc_first_over = where;
      latency_.uc_over++;
    }
    return;
  }
  if (lat_uc_ == UC_MISS) latency_.uc_misses++;
  bool hit = lat_present_ && !inst.fetch_exc;

  // Every lookup of a target page between the restart and the delivery must
  // hit, because the tail access of a straddler looks its page up again
  const char *reason = hit ? "hit" : inst.fetch_exc ? "fault" : "line absent";
  for (unsigned k = 0; k < lat_parts_ && hit; k++) {
    bool asked = false;
    for (size_t i = lat_itlb_mark_; i < itlb_.answers.size() && hit; i++) {
      const ItlbModel::Answer &answer = itlb_.answers[i];
      if (answer.asked <= lat_start_ || answer.asked >= cycle || answer.vpn != lat_vpns_[k]) continue;
      asked = true;
      if (answer.status != 0) {
        hit = false;
        reason = "itlb miss";
        latency_.itlb_nonhit++;
      }
    }
    if (!asked) {
      hit = false;
      reason = "no itlb lookup";
      latency_.itlb_unasked++;
    }
  }

  // A target line fetched again after the restart was evicted
  for (size_t i = lat_ar_mark_; i < l2_.accepted_lines.size(); i++)
    for (unsigned k = 0; k < lat_parts_; k++)
      if (hit && l2_.accepted_lines[i] == lat_lines_[k]) {
        hit = false;
        reason = "line fetched again";
        latency_.refetched++;
      }
  if (hit && lat_ftq_full_) {
    hit = false;
    reason = "ftq full";
    latency_.ftq_full++;
  }
  if (config_.restart_log)
    printf("  restart cycle %lu target %s lines %s%s%s%s: %u cycles, %s\n", (unsigned long)lat_start_,
           hex(inst.pc).c_str(), hex(lat_lines_[0] << 6).c_str(), lat_parts_ > 1 ? " and " : "",
           lat_parts_ > 1 ? hex(lat_lines_[1] << 6).c_str() : "", lat_story_.c_str(), latency, reason);

  latency_.all_count++;
  if (latency > latency_.all_worst) {
    latency_.all_worst = latency;
    latency_.all_where = where;
  }
  if (!hit) return;

  // Add the cycles that the negative run asks for
  latency += config_.hit_latency_add;
  latency_.hit_count++;
  if (latency > latency_.hit_worst) {
    latency_.hit_worst = latency;
    latency_.hit_where = where;
  }
  const unsigned target = lat_parts_ > 1 ? TARGET_HW15 : TARGET_OTHER;
  latency_.target_count[target]++;
  if (latency > latency_.target_worst[target]) {
    latency_.target_worst[target] = latency;
    latency_.target_where[target] = where;
  }
  if (latency > HIT_LATENCY_LIMIT) {
    if (latency_.over_limit < 5)
      printf("  slow hit restart: %s, %u cycles\n", where.c_str(), latency);
    if (latency_.over_limit == 0) latency_.first_over = where;
    latency_.over_limit++;
  }
  if (latency > latency_.bound[target]) {
    if (latency_.over_bound == 0) latency_.first_over_bound = where + ", " + std::to_string(latency) + " cycles";
    latency_.over_bound++;
  }
}

// Count a loop head of a measured kernel or of the taken-prediction loop
void BackEnd::note_head(uint64_t pc, uint64_t cycle) {
  for (Kernel &kernel : perf->kernels) {
    if (pc != kernel.head) continue;
    kernel.seen++;
    if (kernel.seen == KERNEL_WARM_ITERS + 1) {
      kernel.start_cycle = cycle;
      kernel.start_uops = uops;
      kernel.start_uc_uops = uc_uops;
    } else if (kernel.seen == KERNEL_WARM_ITERS + KERNEL_ITERS + 1) {
      kernel.end_cycle = cycle;
      kernel.end_uops = uops;
      kernel.end_uc_uops = uc_uops;
    }
  }
  if (perf->taken_loop && pc == perf->taken_head) {
    perf->taken_seen++;
    if (perf->taken_seen == TAKEN_WARM_ITERS + 1) {
      perf->taken_started = true;
      perf->taken_start = cycle;
    } else if (perf->taken_started && cycle >= perf->taken_start + TAKEN_WINDOW_CYCLES) {
      perf->taken_after = true;
    }
  }
}

// Follow the monitor: taken predictions in the window, micro-op cache lookups
// and the class of the restart being timed
void BackEnd::perf_cycle(const PerfSample &sample, uint64_t cycle) {
  if (perf && perf->taken_started && cycle >= perf->taken_start && cycle < perf->taken_start + TAKEN_WINDOW_CYCLES) {
    perf->taken_cycles++;
    perf->taken_count += __builtin_popcount(sample.wr_valid & sample.wr_taken & 3);
    perf->taken_writes += __builtin_popcount(sample.wr_valid & 3);
    perf->taken_l0_hits += __builtin_popcount(sample.wr_valid & sample.wr_l0_hit & 3);
    perf->taken_overrides += sample.ovr_valid & 1;
  }
  note_override(sample, cycle);

  // P1 waits while the clear walk writes the main tables
  if (config_.walk && (sample.wr_valid & 3) && cycle < reset_cycle_ + WALK_CYCLES)
    fail(cycle, "P1 wrote the FTQ in cycle " + std::to_string(cycle - reset_cycle_) + " after reset, inside the " +
                    std::to_string(WALK_CYCLES) + "-cycle clear walk");
  if (!sample.uc_seen) return;
  uc_lookups += __builtin_popcount(sample.uc_lookup & 3);
  uc_hits += __builtin_popcount(sample.uc_hit & 3);
  if (sample.uc_offer & sample.uc_take & 1) {
    uc_entries += (sample.uc_offer & 2) ? 2 : 1;
    uc_uops += __builtin_popcount(sample.uc_uops & 0xffff);
  }
  if (sample.uc_offer & 1) last_uc_offer = cycle;
  cover_spill_hits += __builtin_popcount(sample.uc_spill & 3);
  if (sample.ic_inv && (sample.uc_hit || (sample.uc_offer & 1))) cover_inv_reads++;
  if (!lat_active_ || lat_boot_ || cycle <= lat_start_) return;
  if (lat_uc_ == UC_NONE && (sample.uc_lookup & 1) && sample.uc_first) {
    lat_uc_ = UC_LOOKUP;
    lat_uc_cycle_ = cycle;
  } else if (lat_uc_ == UC_LOOKUP && cycle == lat_uc_cycle_ + 1) {
    lat_uc_ = (sample.uc_hit & 1) ? UC_HIT : UC_MISS;
  }
}

// Count overrides, and find those of the first entry after a restart, which
// is entry k after a flush for k and entry k+1 after a redirect for k
void BackEnd::note_override(const PerfSample &sample, uint64_t cycle) {
  if (!sample.ovr_seen) return;
  if (sample.ovr_valid & 1) overrides++;
  if (sample.restart) {
    first_open_ = true;
    first_idx_ = (sample.restart_idx + (sample.restart_flush ? 0 : 1)) & 31;
    first_cycle_ = cycle;
    first_uc_ = UC_NONE;
    first_target_ = presented_ ? pending_.target & PC_MASK : ~0ull;
    return;
  }
  if (!first_open_) return;

  // Path of the first entry, from its first lookup and that lookup's result
  if (sample.uc_seen && first_uc_ == UC_NONE && (sample.uc_lookup & 1) && sample.uc_first) {
    first_uc_ = UC_LOOKUP;
    first_uc_cycle_ = cycle;
  } else if (sample.uc_seen && first_uc_ == UC_LOOKUP && cycle == first_uc_cycle_ + 1) {
    first_uc_ = (sample.uc_hit & 1) ? UC_HIT : UC_MISS;
  }
  if ((sample.ovr_valid & 1) && (sample.ovr_idx & 31) == first_idx_) {
    (first_uc_ == UC_HIT ? first_overrides_uc : first_overrides_decode)++;
    auto target = first_override_targets.find(first_target_);
    if (target != first_override_targets.end()) target->second++;
    first_open_ = false;
  }

  // Stop looking once the first entry can no longer be the one overridden
  if (cycle > first_cycle_ + 16) first_open_ = false;
}
