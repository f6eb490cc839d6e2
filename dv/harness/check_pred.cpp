// Prediction check against the reference model

#include <cstdio>
#include <string>

#include "ref_pred.h"
#include "svdpi.h"
#include "tb.h"

#ifndef TB_DUAL_TAKEN_EN
#define TB_DUAL_TAKEN_EN 1
#endif

namespace {

using afref::FtqWrite;
using afref::L0Cycle;
using afref::L0Request;
using afref::UpdateRecord;

// Cycles of a run after which a monitor that never reported is taken as not bound
constexpr unsigned kMonitorGrace = 200;

uint64_t bits(const svBitVecVal *vector, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned position = low + bit;
    value |= uint64_t((vector[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "%llx", (unsigned long long)value);
  return text;
}

class PredCheck : public TbCheck {
 public:
  PredCheck() : model_(TB_DUAL_TAKEN_EN != 0) {}

  void begin(const RunConfig &, Memory &) override {
    error_.clear();
    cycle_ = 0;
    polls_ = 0;
    calls_ = 0;
    in_reset_ = true;
    compared_ = pairs_ = writes_ = allocs_ = restarts_ = checkpoints_ = dual_disabled_ = 0;
    model_.entries = model_.pairs = model_.hits1 = model_.hits2 = 0;
  }

  void reset() override { in_reset_ = true; }

  bool failed(std::string &message) override {
    polls_++;
    if (error_.empty() && calls_ == 0 && polls_ > kMonitorGrace)
      error_ = "prediction check: no cycle reported by the af_bpu monitor";
    if (error_.empty()) return false;
    message = error_;
    return true;
  }

  std::string summary() override {
    char text[320];
    snprintf(text, sizeof text,
             "prediction: %lu entries compared (%lu pairs), %lu port-1 and %lu port-2 L0 hits, %lu L0 writes "
             "(%lu allocations), %lu restarts, %lu checkpoints, %lu P1 writes with CTRL bit 1 set",
             compared_, pairs_, model_.hits1, model_.hits2, writes_, allocs_, restarts_, checkpoints_,
             dual_disabled_);
    return text;
  }

  struct Sample {
    bool rst_n;
    uint64_t reset_pc;
    bool rs_valid, rs_flush;
    unsigned rs_pc_off;
    bool rs_taken;
    uint64_t rs_target;
    bool ctrl_dual_dis;
    unsigned ftq_tail;
    uint64_t ftq_rs_start_pc, ftq_rs_hist;
    unsigned wr_valid;
    FtqWrite written[2];
    bool ovr_valid;
    unsigned upd_valid;
    const svBitVecVal *upd_rec;
    unsigned upd_take;
    unsigned l0_valid;
    unsigned l0_idx[2];
    unsigned l0_alloc;
  };

  void cycle(const Sample &sample) {
    calls_++;
    cycle_++;
    if (!error_.empty()) return;
    if (!sample.rst_n) {
      in_reset_ = true;
      return;
    }
    if (in_reset_) {
      model_.reset(sample.reset_pc);
      pending_checkpoint_ = false;
      for (bool &slot : slot_written_) slot = false;
      in_reset_ = false;
    }
    if (sample.ovr_valid) fail("override seen, which the model has no rule for");
    if (!sample.rs_valid) compare_writes(sample);
    train(sample);
    if (sample.rs_valid) restart(sample);
  }

 private:
  afref::RefPredictor model_;
  std::string error_;
  unsigned long cycle_ = 0, polls_ = 0, calls_ = 0;
  bool in_reset_ = true;
  unsigned long compared_ = 0, pairs_ = 0, writes_ = 0, allocs_ = 0, restarts_ = 0, checkpoints_ = 0;
  unsigned long dual_disabled_ = 0;
  bool slot_written_[afref::kFtqSlots] = {};

  // Checkpoint read at the last restart, compared at the first write after it
  bool pending_checkpoint_ = false;
  bool pending_flush_ = false;
  uint64_t pending_hist_ = 0;

  void fail(const std::string &what) {
    if (error_.empty()) error_ = "prediction check, monitor cycle " + std::to_string(cycle_) + ": " + what;
  }

  void compare_writes(const Sample &sample) {
    if (!sample.wr_valid) return;
    if (sample.wr_valid == 2) {
      fail("FTQ write of entry 1 without entry 0");
      return;
    }

    // Restored checkpoint against the one the model saw written
    if (pending_checkpoint_) {
      pending_checkpoint_ = false;
      const unsigned slot = (sample.ftq_tail + (pending_flush_ ? 0 : afref::kFtqSlots - 1)) % afref::kFtqSlots;
      if (slot_written_[slot]) {
        checkpoints_++;
        if (model_.checkpoint(slot) != pending_hist_)
          fail("restart checkpoint of FTQ slot " + std::to_string(slot) + ": expected " +
               hex(model_.checkpoint(slot)) + ", read " + hex(pending_hist_));
      }
    }

    FtqWrite expected[2];
    const unsigned count = model_.predict(sample.ctrl_dual_dis, expected);
    const unsigned seen = sample.wr_valid == 3 ? 2 : 1;
    if (seen != count) {
      fail("P1 at " + hex(model_.pc()) + " wrote " + std::to_string(seen) + " entries, expected " +
           std::to_string(count) + " (entry 0 expected " + expected[0].str() + ", seen " +
           sample.written[0].str() + ")");
      return;
    }
    for (unsigned i = 0; i < count; i++) {
      if (sample.written[i] != expected[i]) {
        fail("FTQ write " + std::to_string(i) + " at tail " + std::to_string(sample.ftq_tail) + ": expected " +
             expected[i].str() + ", seen " + sample.written[i].str());
        return;
      }
    }
    model_.advance(expected, count, sample.ftq_tail);
    for (unsigned i = 0; i < count; i++) slot_written_[(sample.ftq_tail + i) % afref::kFtqSlots] = true;
    compared_ += count;
    pairs_ += count == 2;
    dual_disabled_ += sample.ctrl_dual_dis;
  }

  void train(const Sample &sample) {
    // Take rule: record 0 always, record 1 only when record 0 changes nothing
    L0Request offered[3];
    for (unsigned i = 0; i < 2; i++)
      if ((sample.upd_valid >> i) & 1)
        offered[i] = afref::training_request(UpdateRecord::unpack(sample.upd_rec, i * afref::kUpdateBits));
    unsigned expected_take = 0;
    if (sample.upd_valid & 1)
      expected_take = (sample.upd_valid & 2) && !model_.l0.would_change(offered[0]) ? 2 : 1;
    if (sample.upd_take != expected_take) {
      fail("update records taken: expected " + std::to_string(expected_take) + ", seen " +
           std::to_string(sample.upd_take) + " (valid " + std::to_string(sample.upd_valid) + ")");
      return;
    }

    L0Request requests[3];
    for (unsigned i = 0; i < sample.upd_take && i < 2; i++) requests[i] = offered[i];
    const L0Cycle expected = model_.l0.evaluate(requests);
    const bool valid = sample.l0_valid & 1;
    if (valid != expected.write[0].valid ||
        (valid && (sample.l0_idx[0] != expected.write[0].index || bool(sample.l0_alloc & 1) != expected.write[0].alloc))) {
      const int source = expected.update_source;
      fail("L0 update write: expected valid " + std::to_string(expected.write[0].valid) + " entry " +
           std::to_string(expected.write[0].index) + " alloc " + std::to_string(expected.write[0].alloc) +
           (source >= 0 ? " for " + requests[source].str() : std::string()) + ", seen valid " +
           std::to_string(valid) + " entry " + std::to_string(sample.l0_idx[0]) + " alloc " +
           std::to_string(sample.l0_alloc & 1));
      return;
    }
    if (sample.l0_valid & 2) {
      fail("L0 write on the P2 port, which has no source yet");
      return;
    }
    model_.l0.step(requests);
    if (expected.write[0].valid) {
      writes_++;
      allocs_ += expected.write[0].alloc;
    }
  }

  void restart(const Sample &sample) {
    restarts_++;
    if (sample.rs_flush)
      model_.flush(sample.rs_target, sample.ftq_rs_hist, 0);
    else
      model_.redirect(sample.rs_target, sample.ftq_rs_hist, 0, sample.ftq_rs_start_pc, sample.rs_pc_off, 1, 0,
                      sample.rs_taken);
    pending_checkpoint_ = model_.written();
    pending_flush_ = sample.rs_flush;
    pending_hist_ = sample.ftq_rs_hist;
  }
};

PredCheck g_check;
[[maybe_unused]] const bool g_registered = tb_register_check(&g_check);

}  // namespace

extern "C" void af_bpu_mon_cycle(svBit rst_n, const svBitVecVal *reset_pc, svBit rs_valid, svBit rs_flush,
                                 const svBitVecVal *rs_pc_off, svBit rs_taken, const svBitVecVal *rs_target,
                                 svBit ctrl_dual_dis, const svBitVecVal *ftq_tail,
                                 const svBitVecVal *ftq_rs_start_pc, const svBitVecVal *ftq_rs_hist,
                                 const svBitVecVal *bpu_wr_valid, const svBitVecVal *bpu_wr_start_pc,
                                 const svBitVecVal *bpu_wr_end_off, const svBitVecVal *bpu_wr_taken,
                                 const svBitVecVal *bpu_wr_kind, const svBitVecVal *bpu_wr_target,
                                 const svBitVecVal *bpu_wr_meta, const svBitVecVal *bpu_wr_hist,
                                 svBit bpu_ovr_valid, const svBitVecVal *ftq_upd_valid,
                                 const svBitVecVal *ftq_upd_rec, const svBitVecVal *bpu_upd_take,
                                 const svBitVecVal *l0_wr_valid, const svBitVecVal *l0_wr_idx,
                                 const svBitVecVal *l0_wr_alloc) {
  PredCheck::Sample sample;
  sample.rst_n = rst_n;
  sample.reset_pc = bits(reset_pc, 0, 39);
  sample.rs_valid = rs_valid;
  sample.rs_flush = rs_flush;
  sample.rs_pc_off = unsigned(bits(rs_pc_off, 0, 4));
  sample.rs_taken = rs_taken;
  sample.rs_target = bits(rs_target, 0, 39);
  sample.ctrl_dual_dis = ctrl_dual_dis;
  sample.ftq_tail = unsigned(bits(ftq_tail, 0, 6));
  sample.ftq_rs_start_pc = bits(ftq_rs_start_pc, 0, 39);
  sample.ftq_rs_hist = bits(ftq_rs_hist, 0, 64);
  sample.wr_valid = unsigned(bits(bpu_wr_valid, 0, 2));
  for (unsigned i = 0; i < 2; i++) {
    FtqWrite &write = sample.written[i];
    write.start_pc = bits(bpu_wr_start_pc, 39 * i, 39);
    write.end_off = unsigned(bits(bpu_wr_end_off, 4 * i, 4));
    write.taken = bits(bpu_wr_taken, i, 1);
    write.kind = unsigned(bits(bpu_wr_kind, 3 * i, 3));
    write.target = bits(bpu_wr_target, 39 * i, 39);
    write.meta = uint32_t(bits(bpu_wr_meta, 32 * i, 32));
    write.hist = bits(bpu_wr_hist, 64 * i, 64);
    sample.l0_idx[i] = unsigned(bits(l0_wr_idx, 6 * i, 6));
  }
  sample.ovr_valid = bpu_ovr_valid;
  sample.upd_valid = unsigned(bits(ftq_upd_valid, 0, 2));
  sample.upd_rec = ftq_upd_rec;
  sample.upd_take = unsigned(bits(bpu_upd_take, 0, 2));
  sample.l0_valid = unsigned(bits(l0_wr_valid, 0, 2));
  sample.l0_alloc = unsigned(bits(l0_wr_alloc, 0, 2));
  g_check.cycle(sample);
}
