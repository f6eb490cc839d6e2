// Prediction check against the reference model

#include <cstdio>
#include <string>

#include "ref_pred.h"
#include "svdpi.h"
#include "tb.h"

#ifndef TB_DUAL_TAKEN_EN
#define TB_DUAL_TAKEN_EN 1
#endif

#ifndef TB_TAGE_U_RESET_LOG
#define TB_TAGE_U_RESET_LOG 14
#endif

namespace {

using namespace afref;

// Cycles of a run after which a monitor that never reported is taken as not bound
constexpr unsigned kMonitorGrace = 200;
constexpr unsigned kWalkRows = 256;
constexpr unsigned kIttRows = 128;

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

std::string num(uint64_t value) { return std::to_string(value); }

struct Sample {
  bool rst_n;
  uint64_t reset_pc;
  bool rs_valid, rs_flush;
  unsigned rs_pc_off, rs_hw_len, rs_kind;
  bool rs_taken;
  uint64_t rs_target;
  bool ctrl_dual_dis;
  unsigned ftq_tail;
  uint64_t ftq_rs_start_pc, ftq_rs_hist;
  unsigned ftq_rs_ras;
  unsigned wr_valid;
  FtqWrite written[2];
  unsigned verify, verify_quiet;
  bool ovr_valid;
  unsigned ovr_idx, ovr_end_off, ovr_kind;
  bool ovr_taken;
  uint64_t ovr_target;
  uint32_t ovr_meta;
  unsigned upd_valid, upd_skip;
  UpdateRecord records[2];
  unsigned upd_take;
  unsigned l0_req;
  L0Request l0_request[3];
  unsigned l0_valid, l0_idx[2], l0_alloc;
  unsigned rd_en;
  uint64_t rd_block[2], rd_hist[2];
  bool walk_valid;
  unsigned walk_row;
  bool trn_valid;
  unsigned trn_bank;
  Exit trn;
  bool btb_need, tage_need, itt_need, trn_wr;
  unsigned btb_en, btb_set;
  uint32_t btb_data[9];
  unsigned bim_en, bim_row;
  uint32_t bim_data;
  unsigned tag_en, tag_row[4];
  uint32_t tag_data[4];
  unsigned useful_en, useful_row[4], useful_data[4];
  bool useful_clear;
  unsigned itt_en, itt_row;
  uint64_t itt_data;
  bool fix_valid;
  unsigned fix_ckpt, fix_op;
  uint64_t fix_addr;
  unsigned cmt_op[2];
  uint64_t cmt_addr[2];
};

// P1 entry waiting for its P2 decision
struct Pending {
  FtqWrite entry;
  unsigned slot = 0;
  TableRows rows;
};

// Override or verify count that P2 registered for the next cycle
struct Expected {
  bool valid = false;
  unsigned verify = 0, verify_quiet = 0;
  bool override = false;
  unsigned idx = 0;
  Verdict verdict;
  uint32_t meta = 0;
  std::string decision;
  unsigned first = 0;
  std::string passed;
};

class PredCheck : public TbCheck {
 public:
  PredCheck() : model_(TB_DUAL_TAKEN_EN != 0) {
    model_.tables = RefTables(TB_TAGE_U_RESET_LOG);
  }

  void begin(const RunConfig &, Memory &memory) override {
    memory_ = &memory;
    for (unsigned slot = 0; slot < 2; slot++) {
      straddling_calls_[slot] = short_pushes_[slot] = 0;
      first_short_push_[slot].clear();
    }
    error_.clear();
    cycle_ = 0;
    polls_ = 0;
    calls_ = 0;
    in_reset_ = true;
    compared_ = pairs_ = writes_ = allocs_ = restarts_ = checkpoints_ = dual_disabled_ = 0;
    restores_after_op_ = restores_after_op_empty_ = restores_after_op_deep_ = 0;
    override_on_read_ = writes_on_link_ = replaced_records_ = 0;
    verified_ = overrides_ = trainings_ = table_writes_ = skipped_ = 0;
    quiet_passed_ = quiet_records_ = target_reads_ = 0;
    model_.entries = model_.pairs = model_.hits1 = model_.hits2 = 0;
  }

  void reset() override { in_reset_ = true; }

  // Taken exits at af_l0_exit_at_NAME symbols, which no later L0 write may hide
  void program(const Program &program) override {
    exit_checks_.clear();
    cover_calls_ = program.symbols.count("af_straddling_calls") != 0;
    for (const auto &symbol : program.symbols) {
      if (symbol.first.compare(0, 14, "af_l0_exit_at_") != 0) continue;
      ExitCheck check;
      check.name = symbol.first.substr(14);
      check.pc = symbol.second & kPcMask;
      exit_checks_.push_back(check);
    }
  }

  void fault_checks(std::map<std::string, FaultCheck> &checks) override {
    for (ExitCheck &check : exit_checks_) {
      FaultCheck result = check.result;
      result.note = "exit at " + hex(check.pc) + " held after " + num(check.kept) + " of the " +
                    num(check.result.checked) + " later writes to its block, hidden from a start past it by " +
                    num(check.hidden_p2) + " P2 and " + num(check.hidden_update) +
                    " update writes, overwritten from a start at or before it " + num(check.overwritten) +
                    " times, displaced by an earlier exit " +
                    num(check.displaced) + " times, written back over the entry that hid it " +
                    num(check.regained) + " times, block entry at the end: " + block_entry(check.pc);
      checks["l0-exit:" + check.name] = result;
    }

    // P1 writes of straddling calls in each pair slot, the second only with the second port built. A push
    // other than the address after the call's last halfword in memory is a fault.
    for (unsigned slot = 0; cover_calls_ && slot < (TB_DUAL_TAKEN_EN ? 2u : 1u); slot++) {
      FaultCheck result;
      result.checked = straddling_calls_[slot];
      result.faults = short_pushes_[slot];
      result.first = first_short_push_[slot];
      checks["cover-call15-slot" + num(slot)] = result;
    }
  }

  bool failed(std::string &message) override {
    polls_++;
    if (error_.empty() && calls_ == 0 && polls_ > kMonitorGrace)
      error_ = "prediction check: no cycle reported by the af_bpu monitor";
    if (error_.empty()) return false;
    message = error_;
    return true;
  }

  std::string summary() override {
    char text[640];
    snprintf(text, sizeof text,
             "prediction: %lu entries compared (%lu pairs), %lu port-1 and %lu port-2 L0 hits, %lu L0 writes "
             "(%lu allocations), %lu single-entry reads of port 1's target, %lu restarts, %lu checkpoints, "
             "%lu P1 writes with CTRL bit 1 set, %lu entries "
             "verified (%lu QUIET), %lu overrides, %lu trainings (%lu records skipped, %lu records QUIET), %lu "
             "table writes",
             compared_, pairs_, model_.hits1, model_.hits2, writes_, allocs_, target_reads_, restarts_, checkpoints_,
             dual_disabled_, verified_, quiet_passed_, overrides_, trainings_, skipped_, quiet_records_,
             table_writes_);
    std::string line = text;
    line += "; hazards reached: " + num(restores_after_op_) + " restores after a P1 return-stack operation (" +
            num(restores_after_op_empty_) + " with the stack empty, " + num(restores_after_op_deep_) +
            " with 32 or more committed calls live), " + num(override_on_read_) + " P2 and update writes together with one on an " +
            "entry that P1 read, " + num(writes_on_link_) + " writes on P1's link path, " + num(replaced_records_) +
            " update writes of a block replaced a cycle before";
    return line;
  }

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
      for (ExitCheck &check : exit_checks_) check.held = check.ever_held = false;
      pending_checkpoint_ = false;
      for (bool &slot : slot_written_) slot = false;
      pending_count_ = 0;
      expected_ = Expected();
      trainer_ = Trainer();
      trainer_free_from_ = 0;
      walk_rows_ = 0;
      have_previous_ = false;
      tracking_ = false;
      head_ = end_ = 0;
      restart_seen_ = false;
      in_reset_ = false;
      ras_ops_last_ = false;
      committed_depth_ = 0;
      replaced_blocks_.clear();
    }
    truncate(sample);
    walk(sample);
    check_presented(sample);
    read_count_ = 0;

    // Count restores in the cycle after P1 applied return-stack operations
    if (sample.fix_valid && ras_ops_last_) {
      const unsigned live = (model_.ras.state.wptr - model_.ras.bos) & 127;
      restores_after_op_++;
      restores_after_op_empty_ += live == 0 && committed_depth_ == 0;
      restores_after_op_deep_ += committed_depth_ >= 32;
    }
    ras_ops_last_ = false;
    const unsigned count = compare_writes(sample);
    decide(sample, count);

    // Apply the restore ahead of the slots that the cycle's committed calls free
    if (sample.rs_valid) restart(sample);
    train(sample);
    previous_ = sample;
    have_previous_ = true;
  }

 private:
  struct Trainer {
    bool active = false, looked_up = false;
    UpdateRecord record;
    TrainWrite write;
  };

  RefPredictor model_;
  std::string error_;
  unsigned long cycle_ = 0, polls_ = 0, calls_ = 0;
  bool in_reset_ = true;
  unsigned long compared_ = 0, pairs_ = 0, writes_ = 0, allocs_ = 0, restarts_ = 0, checkpoints_ = 0;
  unsigned long quiet_passed_ = 0, target_reads_ = 0;
  unsigned long dual_disabled_ = 0, verified_ = 0, overrides_ = 0, trainings_ = 0, table_writes_ = 0, skipped_ = 0;
  bool slot_written_[kFtqSlots] = {};
  unsigned walk_rows_ = 0;

  // Checkpoint read at the last restart, compared at the first write after it
  bool pending_checkpoint_ = false;
  bool pending_flush_ = false;
  uint64_t pending_hist_ = 0;
  unsigned pending_ras_ = 0;

  Pending pending_[2];
  unsigned pending_count_ = 0;
  Expected expected_;
  Trainer trainer_;
  unsigned long trainer_free_from_ = 0;
  Sample previous_;
  bool have_previous_ = false;

  void fail(const std::string &what) {
    if (error_.empty()) error_ = "prediction check, monitor cycle " + num(cycle_) + ": " + what;
  }

  struct ExitCheck {
    std::string name;
    uint64_t pc = 0;
    bool held = false, ever_held = false;
    unsigned kept = 0, hidden_p2 = 0, hidden_update = 0, displaced = 0, overwritten = 0, regained = 0;
    FaultCheck result;
  };
  std::vector<ExitCheck> exit_checks_;
  Memory *memory_ = nullptr;
  unsigned straddling_calls_[2] = {0, 0}, short_pushes_[2] = {0, 0};
  bool cover_calls_ = false;
  std::string first_short_push_[2];
  uint64_t override_start_ = 0, pending_override_start_ = 0;
  bool ras_ops_last_ = false;
  unsigned committed_depth_ = 0;
  unsigned read_index_[2] = {0, 0}, read_count_ = 0;
  std::vector<uint64_t> replaced_blocks_;
  unsigned long restores_after_op_ = 0, restores_after_op_empty_ = 0, restores_after_op_deep_ = 0;
  unsigned long override_on_read_ = 0, writes_on_link_ = 0, replaced_records_ = 0;
  // Start PCs of the entries behind the L0 requests written in this cycle and registered for the next
  uint64_t writing_start_[3] = {0, 0, 0}, pending_start_[3] = {0, 0, 0};

  int block_index(uint64_t block) const {
    for (unsigned i = 0; i < kL0Entries; i++)
      if (model_.l0.entry(i).valid && model_.l0.entry(i).block == block) return int(i);
    return -1;
  }

  std::string block_entry(uint64_t pc) const {
    const int index = block_index(block_of(pc));
    return index < 0 ? std::string("none") : "entry " + num(index) + " " + model_.l0.entry(unsigned(index)).str();
  }

  // Judge every L0 write to the block of a marked exit once the model has held the exit
  void check_exits(const L0Cycle &cycle, const L0Request requests[3]) {
    for (ExitCheck &check : exit_checks_) {
      const uint64_t block = block_of(check.pc);
      const int index = block_index(block);
      int port = -1;
      for (unsigned p = 0; p < 2; p++)
        if (cycle.write[p].valid && int(cycle.write[p].index) == index) port = int(p);
      const L0Entry *entry = index < 0 ? nullptr : &model_.l0.entry(unsigned(index));
      const bool held = entry && entry->taken && exit_pc(*entry) == check.pc;
      const int source = port == 0 ? (cycle.update_source < 0 ? 0 : cycle.update_source) : 2;
      const uint64_t start = port == 1 ? writing_start_[2] : port == 0 ? writing_start_[source] : 0;
      if (port >= 0 && check.ever_held) {
        check.result.checked++;
        if (held) {
          check.kept++;
        } else if (entry->end_off < offset_of(check.pc)) {
          check.displaced++;
        } else if (offset_of(start) <= offset_of(check.pc)) {
          // A decision or record from a start at or before the exit may drop it, as when the BTB lacks it
          check.overwritten++;
        } else {
          check.result.faults++;
          (port ? check.hidden_p2 : check.hidden_update)++;
          if (check.result.first.empty())
            check.result.first =
                "monitor cycle " + num(cycle_) + ": " +
                (port ? "P2 override of the entry from " + hex(writing_start_[2]) + " wrote "
                      : std::string("an update record wrote ")) +
                (port ? requests[2] : requests[source]).str() +
                " over the exit at " + hex(check.pc);
        }
      }
      check.regained += held && !check.held && check.ever_held;
      check.held = held;
      check.ever_held |= held;
    }
  }

  // Count L0 writes that meet P1's reads of this cycle or a record's entry replaced a cycle before
  void count_l0_hazards(const L0Cycle &cycle, const L0Request written[3]) {
    bool on_read = false, on_link = false;
    for (unsigned port = 0; port < 2; port++) {
      if (!cycle.write[port].valid) continue;
      const unsigned index = cycle.write[port].index;
      for (unsigned i = 0; i < read_count_; i++) {
        const L0Entry &entry = model_.l0.entry(read_index_[i]);
        on_read |= index == read_index_[i];
        on_link |= (i > 0 && index == read_index_[i]) || (entry.link_valid && entry.link == index);
      }
    }
    override_on_read_ += cycle.write[0].valid && cycle.write[1].valid && on_read;
    writes_on_link_ += on_link;
    if (cycle.write[0].valid && cycle.write[0].alloc && cycle.update_source >= 0) {
      const uint64_t block = written[cycle.update_source].block & kBlockMask;
      for (uint64_t replaced : replaced_blocks_) replaced_records_ += replaced == block;
    }
    replaced_blocks_.clear();
    for (unsigned port = 0; port < 2; port++) {
      const L0Write &write = cycle.write[port];
      if (write.valid && write.alloc && model_.l0.entry(write.index).valid)
        replaced_blocks_.push_back(model_.l0.entry(write.index).block);
    }
  }

  // Count 4-byte calls at halfword 15 by pair slot, and those whose push is not the address after the call
  void note_push(const FtqWrite &entry, unsigned slot) {
    if (entry.op != kRasPush || offset_of(entry.exit) != 15 || !memory_ || !memory_->in_ram(entry.exit)) return;
    if ((memory_->read(entry.exit, 2) & 3) != 3) return;
    straddling_calls_[slot]++;
    if (entry.push == ((entry.exit + 4) & kPcMask)) return;
    if (short_pushes_[slot]++ == 0)
      first_short_push_[slot] = "monitor cycle " + num(cycle_) + ": call at " + hex(entry.exit) + " pushed " +
                                hex(entry.push);
  }

  bool any_table_write(const Sample &sample) const {
    return sample.btb_en || sample.bim_en || sample.tag_en || sample.useful_en || sample.itt_en || sample.useful_clear;
  }

  // Clear walk: 256 rows of zeros before P1 starts
  void walk(const Sample &sample) {
    if (!sample.walk_valid) {
      if (walk_rows_ < kWalkRows && (sample.wr_valid || sample.rd_en))
        fail("P1 runs after " + num(walk_rows_) + " rows of the clear walk, expected " + num(kWalkRows));
      return;
    }
    const unsigned row = walk_rows_;
    if (sample.walk_row != row) fail("clear walk row " + num(sample.walk_row) + ", expected " + num(row));

    // Check zeros in every RAM row of both banks, the indirect table only below row 128
    const bool itt_row = row < kIttRows;
    bool zero = sample.bim_data == 0 && (!itt_row || sample.itt_data == 0);
    for (unsigned i = 0; i < 9; i++) zero = zero && sample.btb_data[i] == 0;
    bool rows = sample.btb_set == (row & 0xff) && sample.bim_row == (row & 0xff) && (!itt_row || sample.itt_row == row);
    for (unsigned t = 0; t < 4; t++) {
      zero = zero && sample.tag_data[t] == 0;
      rows = rows && sample.tag_row[t] == row;
    }
    const unsigned itt_en = itt_row ? 3 : 0;
    if (sample.btb_en != 3 || sample.bim_en != 3 || sample.tag_en != 0xff || sample.itt_en != itt_en ||
        sample.useful_en != 0 || !zero || !rows)
      fail("clear walk row " + num(row) + ": expected enables BTB 3 bimodal 3 tagged ff useful 0 indirect " +
           num(itt_en) + ", rows " + num(row & 0xff) + " " + num(row & 0xff) + " " + num(row) +
           (itt_row ? " " + num(row) : std::string()) + " and zero data, seen enables " + num(sample.btb_en) + " " +
           num(sample.bim_en) + " " + hex(sample.tag_en) + " " + hex(sample.useful_en) + " " + num(sample.itt_en) +
           ", rows " + num(sample.btb_set) + " " + num(sample.bim_row) + " " + num(sample.tag_row[0]) + " " +
           num(sample.itt_row) + (zero ? "" : ", data not zero"));
    walk_rows_++;
  }

  // Verify and override that P2 registered in the cycle before
  void check_presented(const Sample &sample) {
    const Expected expected = expected_;
    expected_ = Expected();
    if (!expected.valid) {
      if (sample.ovr_valid) fail("override of FTQ index " + num(sample.ovr_idx) + " with no P2 decision before it");
      if (sample.verify && !sample.rs_valid) fail("bpu_verify " + num(sample.verify) + " with no P2 decision before it");
      return;
    }
    if (!sample.rs_valid && sample.verify != expected.verify)
      fail("bpu_verify: expected " + num(expected.verify) + ", seen " + num(sample.verify));

    // Compare QUIET of the passed entries only, because the other bits are free
    const unsigned passed_mask = (1u << expected.verify) - 1;
    if (!sample.rs_valid && (sample.verify_quiet & passed_mask) != expected.verify_quiet)
      fail("bpu_verify_quiet of " + num(expected.verify) + " passed entries from FTQ index " + num(expected.first) +
           ": expected " + num(expected.verify_quiet) + ", seen " + num(sample.verify_quiet & passed_mask) +
           " (decisions " + expected.passed + ")");
    if (sample.ovr_valid != expected.override) {
      fail("FTQ index " + num(expected.idx) + " override: expected " + num(expected.override) + ", seen " +
           num(sample.ovr_valid) + (expected.override ? " (decision " + expected.decision + ")" : std::string()));
      return;
    }
    if (!expected.override) return;
    const Verdict &verdict = expected.verdict;
    const std::string where = "FTQ index " + num(expected.idx) + " override ";
    if (sample.ovr_idx != expected.idx)
      fail(where + "index: expected " + num(expected.idx) + ", seen " + num(sample.ovr_idx));
    else if (sample.ovr_end_off != verdict.end_off)
      fail(where + "end_off: expected " + num(verdict.end_off) + ", seen " + num(sample.ovr_end_off));
    else if (sample.ovr_taken != verdict.taken)
      fail(where + "taken: expected " + num(verdict.taken) + ", seen " + num(sample.ovr_taken));
    else if (sample.ovr_kind != verdict.kind)
      fail(where + "kind: expected " + num(verdict.kind) + ", seen " + num(sample.ovr_kind));
    else if (sample.ovr_target != verdict.target)
      fail(where + "target: expected " + hex(verdict.target) + ", seen " + hex(sample.ovr_target));
    else if (sample.ovr_meta != expected.meta)
      fail(where + "meta: expected " + hex(expected.meta) + ", seen " + hex(sample.ovr_meta) + " (decision " +
           expected.decision + ")");
    overrides_++;
  }

  // P1's pair against the model, and the table reads for it
  unsigned compare_writes(const Sample &sample) {
    if (sample.rs_valid || !sample.wr_valid) return 0;
    if (sample.wr_valid == 2) {
      fail("FTQ write of entry 1 without entry 0");
      return 0;
    }
    const unsigned tail = sample.ovr_valid ? (sample.ovr_idx + 1) % (2 * kFtqSlots) : sample.ftq_tail;

    // Restored checkpoints against the ones the model saw written
    if (pending_checkpoint_) {
      pending_checkpoint_ = false;
      const unsigned slot = (sample.ftq_tail + (pending_flush_ ? 0 : kFtqSlots - 1)) % kFtqSlots;
      if (slot_written_[slot]) {
        checkpoints_++;
        if (model_.checkpoint(slot) != pending_hist_)
          fail("restart history checkpoint of FTQ slot " + num(slot) + ": expected " + hex(model_.checkpoint(slot)) +
               ", read " + hex(pending_hist_));
        else if (model_.ras_checkpoint(slot) != pending_ras_)
          fail("restart return-stack checkpoint of FTQ slot " + num(slot) + ": expected " +
               hex(model_.ras_checkpoint(slot)) + ", read " + hex(pending_ras_));
      }
    }

    FtqWrite expected[2];
    const unsigned count = model_.predict(sample.ctrl_dual_dis, expected);
    const unsigned seen = sample.wr_valid == 3 ? 2 : 1;
    if (seen != count) {
      fail("P1 at " + hex(model_.pc()) + " wrote " + num(seen) + " entries, expected " + num(count) +
           " (entry 0 expected " + expected[0].str() + ", seen " + sample.written[0].str() + ")");
      return 0;
    }
    for (unsigned i = 0; i < count; i++) {
      if (sample.written[i] != expected[i]) {
        fail("FTQ write " + num(i) + " at index " + num(tail) + ": expected " + expected[i].str() + ", seen " +
             sample.written[i].str());
        return 0;
      }
    }

    // Each block's bank is read with the history at the pair's start
    for (unsigned i = 0; i < count; i++) {
      const uint64_t block = block_of(expected[i].start_pc);
      const unsigned bank = unsigned(block & 1);
      if (!((sample.rd_en >> bank) & 1) || sample.rd_block[bank] != block || sample.rd_hist[bank] != expected[0].hist) {
        fail("P1 table read of entry " + num(i) + " at index " + num(tail) + ": expected bank " + num(bank) +
             " block " + hex(block) + " history " + hex(expected[0].hist) + ", seen enable " + num(sample.rd_en) +
             " block " + hex(sample.rd_block[bank]) + " history " + hex(sample.rd_hist[bank]));
        return 0;
      }
    }

    // Check the other bank's read of port 1's target, made also when no pair forms
    const uint64_t target_block = block_of(expected[0].target);
    const unsigned target_bank = unsigned(target_block & 1);
    if (count == 1 && (expected[0].meta & 1) && expected[0].op != kRasPop &&
        target_bank != unsigned(block_of(expected[0].start_pc) & 1) &&
        (!((sample.rd_en >> target_bank) & 1) || sample.rd_block[target_bank] != target_block ||
         sample.rd_hist[target_bank] != expected[0].hist)) {
      fail("P1 table read of port 1's target at index " + num(tail) + ": expected bank " + num(target_bank) +
           " block " + hex(target_block) + " history " + hex(expected[0].hist) + ", seen enable " +
           num(sample.rd_en) + " block " + hex(sample.rd_block[target_bank]) + " history " +
           hex(sample.rd_hist[target_bank]));
      return 0;
    }
    target_reads_ += count == 1 && (expected[0].meta & 1) && expected[0].op != kRasPop &&
                     target_bank != unsigned(block_of(expected[0].start_pc) & 1);

    for (unsigned i = 0; i < count; i++) {
      Pending &pending = pending_next_[i];
      pending.entry = expected[i];
      pending.slot = (tail + i) % (2 * kFtqSlots);
      pending.rows = model_.tables.read(block_of(expected[i].start_pc), expected[0].hist);
    }
    written_tail_ = tail;
    for (unsigned i = 0; i < count; i++) {
      written_[i] = expected[i];
      note_push(expected[i], i);
      if (expected[i].meta & 1) read_index_[read_count_++] = (expected[i].meta >> 1) & 63;
    }
    compared_ += count;
    pairs_ += count == 2;
    dual_disabled_ += sample.ctrl_dual_dis;
    return count;
  }

  Pending pending_next_[2];
  FtqWrite written_[2];
  unsigned written_tail_ = 0;
  L0Request override_request_;

  // P2 on last cycle's pair, then the new P1 state
  void decide(const Sample &sample, unsigned count) {
    override_request_ = L0Request();
    if (sample.ovr_valid) override_request_ = pending_override_request_;
    if (sample.ovr_valid) override_start_ = pending_override_start_;
    pending_override_request_ = L0Request();

    bool overridden = false;
    if (!sample.rs_valid && !sample.ovr_valid && pending_count_) {
      FtqWrite entries[2];
      TableRows rows[2];
      for (unsigned i = 0; i < pending_count_; i++) {
        entries[i] = pending_[i].entry;
        rows[i] = pending_[i].rows;
        model_.tables.take_useful(rows[i]);
      }
      const PairVerdict result = verify_pair(model_.tables, entries, rows, pending_count_);
      Expected &expected = expected_;
      expected.valid = true;
      expected.verify = result.verify;
      expected.verify_quiet = result.verify_quiet;
      expected.first = pending_[0].slot;
      for (unsigned i = 0; i < result.verify; i++) settle(pending_[i].slot, (result.verify_quiet >> i) & 1);
      for (unsigned i = 0; i < result.verify; i++) {
        const FtqWrite &entry = entries[i];
        expected.passed += (i ? "; " : "") +
                           afref::decide(model_.tables, rows[i], offset_of(entry.start_pc), entry.ras_top).str();
      }
      verified_ += result.verify;
      quiet_passed_ += __builtin_popcount(result.verify_quiet);
      if (result.override) {
        const FtqWrite &entry = entries[result.entry];
        const Decision &decision = result.decision;
        const Verdict &verdict = result.verdict;
        overridden = true;
        expected.override = true;
        expected.idx = pending_[result.entry].slot;
        expected.verdict = verdict;
        expected.meta = result.meta;
        expected.decision = decision.str();
        settle(expected.idx, (result.meta & kMetaQuiet) != 0);
        pending_override_request_ = verdict.l0;
        pending_override_start_ = entry.start_pc;

        // P1 restarts from the entry's checkpoints and its new exit
        const uint64_t exit = block_pc(block_of(entry.start_pc), decision.off);
        const unsigned op = ras_op(verdict.kind, verdict.taken);
        const uint64_t push = (exit + 2 * decision.len) & kPcMask;
        if (!sample.fix_valid || sample.fix_ckpt != entry.ras || sample.fix_op != op ||
            (op == kRasPush && sample.fix_addr != push))
          fail("return-stack restore in P2 for the override of FTQ index " + num(expected.idx) +
               ": expected checkpoint " + hex(entry.ras) + " operation " + num(op) + " address " + hex(push) +
               ", seen valid " + num(sample.fix_valid) + " checkpoint " + hex(sample.fix_ckpt) + " operation " +
               num(sample.fix_op) + " address " + hex(sample.fix_addr));
        model_.restore(verdict.target, entry.hist, entry.ras, exit, op, push, verdict.taken);
      }
    }
    if (!sample.rs_valid && !overridden && sample.fix_valid)
      fail("return-stack restore with no restart and no override in P2, checkpoint " + hex(sample.fix_ckpt));

    pending_count_ = 0;
    if (sample.rs_valid || overridden) return;
    if (count) {
      for (unsigned i = 0; i < count; i++) ras_ops_last_ |= written_[i].op != kRasNone;
      model_.advance(written_, count, written_tail_);
      track(written_tail_, count);
      for (unsigned i = 0; i < count; i++) {
        slot_written_[(written_tail_ + i) % kFtqSlots] = true;
        pending_[i] = pending_next_[i];
      }
      pending_count_ = count;
    }
  }

  L0Request pending_override_request_;

  // QUIET that the FTQ must hold for each live entry, by six-bit FTQ pointer
  struct Tracked {
    uint64_t start_pc = 0;
    bool settled = false, quiet = false;
  };
  Tracked tracked_[2 * kFtqSlots];
  unsigned head_ = 0, end_ = 0;
  bool tracking_ = false, restart_seen_ = false, restart_flush_ = false;
  unsigned long quiet_records_ = 0;

  static unsigned pointer(unsigned value) { return value & (2 * kFtqSlots - 1); }
  unsigned live() const { return pointer(end_ - head_); }

  // Track the entries that P1 wrote and the model kept
  void track(unsigned tail, unsigned count) {
    if (!tracking_) {
      head_ = end_ = tail;
      tracking_ = true;
    }
    if (pointer(tail - head_) > live()) {
      fail("FTQ write at pointer " + num(tail) + " outside the live entries " + num(head_) + " to " + num(end_));
      return;
    }
    for (unsigned i = 0; i < count; i++) tracked_[pointer(tail + i)] = Tracked{written_[i].start_pc, false, false};
    end_ = pointer(tail + count);
  }

  void settle(unsigned slot, bool quiet) {
    tracked_[pointer(slot)].settled = true;
    tracked_[pointer(slot)].quiet = quiet;
  }

  // Cut the live entries at the tail that follows a restart. A redirect keeps entry k and clears its
  // QUIET, and a flush drops k.
  void truncate(const Sample &sample) {
    if (!restart_seen_) return;
    restart_seen_ = false;
    if (!tracking_) return;
    const unsigned tail = pointer(sample.ftq_tail);
    if (pointer(tail - head_) > live()) {
      fail("FTQ tail " + num(tail) + " after a restart lies outside the live entries " + num(head_) + " to " +
           num(end_));
      return;
    }
    end_ = tail;
    if (!restart_flush_ && live()) tracked_[pointer(tail - 1)].quiet = false;
  }

  // Match a taken record with the entry at the head
  void retire(const UpdateRecord &record) {
    if (!tracking_) return;
    if (!live()) {
      fail("update record with no live FTQ entry: " + record.str());
      return;
    }
    const Tracked &entry = tracked_[head_];
    const bool quiet = (record.meta & kMetaQuiet) != 0;
    if ((entry.start_pc & kPcMask) != (record.start_pc & kPcMask))
      fail("update record of FTQ pointer " + num(head_) + ": expected start " + hex(entry.start_pc) + ", seen " +
           record.str());
    else if (!entry.settled)
      fail("update record of FTQ pointer " + num(head_) + " before P2 passed or overrode it: " + record.str());
    else if (quiet != entry.quiet)
      fail("update record of FTQ pointer " + num(head_) + " QUIET: expected " + num(entry.quiet) + ", seen " +
           num(quiet) + " for " + record.str());
    quiet_records_ += quiet;
    head_ = pointer(head_ + 1);
  }

  // Record takes, L0 writes, the training of the main tables and the committed return stack
  void train(const Sample &sample) {
    if (!error_.empty()) return;
    training_steps(sample);
    if (!error_.empty()) return;

    L0Request offered[3];
    bool skipped[2] = {false, false};
    for (unsigned i = 0; i < 2; i++) {
      if (!((sample.upd_valid >> i) & 1)) continue;
      offered[i] = training_request(sample.records[i]);

      // Judge the skip with the QUIET that the model gave the record's entry
      UpdateRecord judged = sample.records[i];
      const Tracked &entry = tracked_[pointer(head_ + i)];
      if (tracking_ && i < live() && entry.settled)
        judged.meta = (judged.meta & ~kMetaQuiet) | (entry.quiet ? kMetaQuiet : 0);
      skipped[i] = training_skipped(judged);
      if (bool((sample.upd_skip >> i) & 1) != skipped[i]) {
        fail("ftq_upd_skip of record " + num(i) + ": expected " + num(skipped[i]) + ", seen " +
             num((sample.upd_skip >> i) & 1) + " for " + sample.records[i].str());
        return;
      }
    }
    const bool first_change = model_.l0.would_change(offered[0]);
    if (sample.walk_valid && sample.upd_take) {
      fail("update record taken during the clear walk");
      return;
    }
    if (sample.upd_take > 2 || sample.upd_take > unsigned(__builtin_popcount(sample.upd_valid))) {
      fail("update records taken: " + num(sample.upd_take) + " of valid " + num(sample.upd_valid));
      return;
    }
    const bool both = sample.upd_valid == 3 && skipped[0] && skipped[1] && !first_change;
    if (sample.upd_take == 2 && !both) {
      fail("update records taken: 2, but record 0 " + std::string(first_change ? "changes the L0" : "needs training") +
           " or record 1 needs training");
      return;
    }
    if (!sample.walk_valid && (sample.upd_valid & 1) && skipped[0] && sample.upd_take == 0) {
      fail("update record 0 needs no training and is not taken");
      return;
    }

    // Start a record in the cycle after the trainer let the one before go
    const bool trainer_free = !trainer_.active && cycle_ >= trainer_free_from_;
    if (!sample.walk_valid && (sample.upd_valid & 1) && !skipped[0] && trainer_free && sample.upd_take == 0) {
      fail("update record 0 needs training, the trainer is free and the record is not taken: " +
           sample.records[0].str());
      return;
    }
    if (both && sample.upd_take == 1) {
      fail("update records taken: expected 2 (both skipped, record 0 changes nothing in the L0), seen 1");
      return;
    }

    for (unsigned i = 0; i < sample.upd_take; i++) {
      const UpdateRecord &record = sample.records[i];
      retire(record);
      if (!error_.empty()) return;
      if (skipped[i]) {
        skipped_++;
      } else if (!trainer_free) {
        fail("record taken for training while the record before it trains or in the cycle it is let go: " +
             record.str());
        return;
      } else {
        trainer_ = Trainer();
        trainer_.active = true;
        trainer_.record = record;
      }

      // Committed return stack
      const unsigned op = ras_op(record.pred_kind, record.pred_taken);
      const uint64_t address = block_pc(block_of(record.start_pc), record.off) + 2 * record.hw_len;
      const unsigned seen_op = sample.cmt_op[i];
      if (seen_op != op || (op == kRasPush && (sample.cmt_addr[i] & kPcMask) != (address & kPcMask))) {
        fail("committed return-stack operation of record " + num(i) + ": expected " + num(op) + " address " +
             hex(address & kPcMask) + ", seen " + num(seen_op) + " address " + hex(sample.cmt_addr[i]) + " for " +
             record.str());
        return;
      }
      model_.ras.commit(op, address);
      if (op == kRasPush) committed_depth_++;
      if (op == kRasPop && committed_depth_ > 0) committed_depth_--;
    }
    for (unsigned i = sample.upd_take; i < 2; i++)
      if (sample.cmt_op[i]) fail("committed return-stack operation for record " + num(i) + ", which is not taken");

    // L0 writes: the update port and P2's request 2
    L0Request requests[3];
    uint64_t starts[3] = {0, 0, override_start_};
    for (unsigned i = 0; i < sample.upd_take && i < 2; i++) {
      requests[i] = offered[i];
      starts[i] = sample.records[i].start_pc;
    }
    requests[2] = override_request_;

    // Fields of the update requests presented, where the record writes the L0
    for (unsigned i = 0; i < 2; i++) {
      const L0Request &seen = sample.l0_request[i];
      if (!((sample.l0_req >> i) & 1) || !offered[i].valid) continue;
      if (seen.block != offered[i].block || seen.end_off != offered[i].end_off || seen.hw_len != offered[i].hw_len ||
          seen.next_off != offered[i].next_off || seen.kind != offered[i].kind || seen.taken != offered[i].taken ||
          seen.target != offered[i].target) {
        fail("L0 write request " + num(i) + " of " + sample.records[i].str() + ": expected " + offered[i].str() +
             ", seen " + seen.str());
        return;
      }
    }
    if (bool((sample.l0_req >> 2) & 1) != requests[2].valid) {
      fail("L0 write request 2: expected " + num(requests[2].valid) + ", seen " + num((sample.l0_req >> 2) & 1) +
           (requests[2].valid ? " for " + requests[2].str() : std::string()));
      return;
    }
    if (requests[2].valid) {
      const L0Request &seen = sample.l0_request[2];
      if (seen.block != requests[2].block || seen.end_off != requests[2].end_off ||
          seen.hw_len != requests[2].hw_len || seen.next_off != requests[2].next_off ||
          seen.kind != requests[2].kind || seen.taken != requests[2].taken || seen.target != requests[2].target) {
        fail("L0 write request 2: expected " + requests[2].str() + ", seen " + seen.str());
        return;
      }
    }
    const L0Cycle expected = model_.l0.outcome(requests);
    for (unsigned port = 0; port < 2; port++) {
      const bool valid = (sample.l0_valid >> port) & 1;
      const L0Write &write = expected.write[port];
      if (valid != write.valid ||
          (valid && (sample.l0_idx[port] != write.index || bool((sample.l0_alloc >> port) & 1) != write.alloc))) {
        fail("L0 write port " + num(port) + ": expected valid " + num(write.valid) + " entry " + num(write.index) +
             " alloc " + num(write.alloc) + ", seen valid " + num(valid) + " entry " + num(sample.l0_idx[port]) +
             " alloc " + num((sample.l0_alloc >> port) & 1));
        return;
      }
    }
    L0Request written[3];
    for (unsigned i = 0; i < 3; i++) written[i] = model_.l0.writing()[i];
    count_l0_hazards(expected, written);
    for (unsigned i = 0; i < 3; i++) {
      writing_start_[i] = pending_start_[i];
      pending_start_[i] = starts[i];
    }
    model_.l0.step(requests);
    if (expected.write[0].valid || expected.write[1].valid) model_.note_l0_write();
    check_exits(expected, written);
    for (unsigned port = 0; port < 2; port++) {
      if (!expected.write[port].valid) continue;
      writes_++;
      allocs_ += expected.write[port].alloc;
    }
  }

  // Training lookup, new rows and their write, in the cycles the design chose
  void training_steps(const Sample &sample) {
    if (sample.trn_valid) {
      if (!trainer_.active || trainer_.looked_up) {
        fail("training read data with no record waiting for its lookup");
        return;
      }
      const UpdateRecord &record = trainer_.record;
      const uint64_t block = block_of(record.start_pc);
      const unsigned bank = unsigned(block & 1);
      const uint64_t history = lookup_history(record);
      const bool read = have_previous_ && ((previous_.rd_en >> bank) & 1) && previous_.rd_block[bank] == block &&
                        previous_.rd_hist[bank] == history;
      if (!read || sample.trn_bank != bank) {
        fail("training lookup of " + record.str() + ": expected bank " + num(bank) + " block " + hex(block) +
             " history " + hex(history) + " read in the cycle before, seen enable " +
             num(have_previous_ ? previous_.rd_en : 0) + " block " + hex(previous_.rd_block[bank]) + " history " +
             hex(previous_.rd_hist[bank]) + ", trn_bank " + num(sample.trn_bank));
        return;
      }
      const Exit exit = record_exit(record);
      if (sample.trn.off != exit.off || sample.trn.len != exit.len || sample.trn.kind != exit.kind ||
          sample.trn.taken != exit.taken || (sample.trn.target & kPcMask) != exit.target) {
        fail("training exit of " + record.str() + ": seen off " + num(sample.trn.off) + " len " + num(sample.trn.len) +
             " kind " + num(sample.trn.kind) + " taken " + num(sample.trn.taken) + " target " + hex(sample.trn.target));
        return;
      }
      trainer_.write = model_.tables.train(model_.tables.read(block, history), exit);
      trainer_.looked_up = true;
      trainings_++;
      if (!trainer_.write.any()) {
        model_.tables.write(trainer_.write);
        trainer_ = Trainer();
        trainer_free_from_ = cycle_ + 2;
      }
    }

    if (sample.walk_valid) return;
    if (!sample.trn_wr) {
      if (any_table_write(sample)) fail("table RAM write outside a training write and the clear walk");
      return;
    }
    if (!trainer_.active || !trainer_.looked_up) {
      fail("training write with no rows held");
      return;
    }
    const TrainWrite &write = trainer_.write;
    const std::string what = " of " + trainer_.record.str();
    const bool tage = write.bim || write.useful_clear || write.tag[0] || write.tag[1] || write.tag[2] ||
                      write.tag[3] || write.useful[0] || write.useful[1] || write.useful[2] || write.useful[3];
    if (sample.btb_need != write.btb || sample.tage_need != tage || sample.itt_need != write.itt) {
      fail("need flags" + what + ": expected BTB " + num(write.btb) + " TAGE " + num(tage) + " ITT " + num(write.itt) +
           ", seen " + num(sample.btb_need) + " " + num(sample.tage_need) + " " + num(sample.itt_need));
      return;
    }
    const unsigned bank = write.bank;
    if (sample.btb_en != (write.btb ? 1u << bank : 0u)) {
      fail("BTB write enable" + what + ": expected " + num(write.btb ? 1u << bank : 0) + ", seen " + num(sample.btb_en));
      return;
    }
    if (write.btb) {
      uint32_t words[9];
      pack_btb_row(write.ways, words);
      std::string expected_row, seen_row;
      bool equal = sample.btb_set == write.set;
      for (int i = 8; i >= 0; i--) {
        equal = equal && words[i] == sample.btb_data[i];
        expected_row += hex(words[i]) + (i ? "_" : "");
        seen_row += hex(sample.btb_data[i]) + (i ? "_" : "");
      }
      if (!equal) {
        fail("BTB row" + what + ": expected set " + num(write.set) + " " + expected_row + ", seen set " +
             num(sample.btb_set) + " " + seen_row);
        return;
      }
    }
    if (sample.bim_en != (write.bim ? 1u << bank : 0u) ||
        (write.bim && (sample.bim_row != write.bim_row || sample.bim_data != write.bim_data))) {
      fail("bimodal write" + what + ": expected enable " + num(write.bim ? 1u << bank : 0) + " row " +
           num(write.bim_row) + " data " + hex(write.bim_data) + ", seen " + num(sample.bim_en) + " row " +
           num(sample.bim_row) + " data " + hex(sample.bim_data));
      return;
    }
    for (unsigned t = 0; t < 4; t++) {
      const bool tag_en = (sample.tag_en >> (4 * bank + t)) & 1;
      const uint32_t data = pack_tag_row(write.slots[t]);
      if (tag_en != write.tag[t] || (write.tag[t] && (sample.tag_row[t] != write.tag_row[t] || sample.tag_data[t] != data))) {
        fail("tagged table " + num(t + 1) + " write" + what + ": expected enable " + num(write.tag[t]) + " row " +
             num(write.tag_row[t]) + " data " + hex(data) + ", seen " + num(tag_en) + " row " + num(sample.tag_row[t]) +
             " data " + hex(sample.tag_data[t]));
        return;
      }
      const bool useful_en = (sample.useful_en >> (4 * bank + t)) & 1;
      const unsigned useful = unsigned(write.useful_bits[t][0]) | unsigned(write.useful_bits[t][1]) << 1;
      if (useful_en != write.useful[t] ||
          (write.useful[t] && (sample.useful_row[t] != write.tag_row[t] || sample.useful_data[t] != useful))) {
        fail("useful bits of table " + num(t + 1) + what + ": expected enable " + num(write.useful[t]) + " row " +
             num(write.tag_row[t]) + " bits " + num(useful) + ", seen " + num(useful_en) + " row " +
             num(sample.useful_row[t]) + " bits " + num(sample.useful_data[t]));
        return;
      }
    }
    if ((sample.tag_en | sample.useful_en) & (0xfu << (4 * (1 - bank)))) {
      fail("tagged or useful write in the other bank" + what);
      return;
    }
    if (sample.useful_clear != write.useful_clear) {
      fail("useful clear" + what + ": expected " + num(write.useful_clear) + ", seen " + num(sample.useful_clear));
      return;
    }
    const uint64_t itt = pack_itt_row(write.itt_data);
    if (sample.itt_en != (write.itt ? 1u << bank : 0u) ||
        (write.itt && (sample.itt_row != write.itt_row || sample.itt_data != itt))) {
      fail("indirect table write" + what + ": expected enable " + num(write.itt ? 1u << bank : 0) + " row " +
           num(write.itt_row) + " data " + hex(itt) + ", seen " + num(sample.itt_en) + " row " + num(sample.itt_row) +
           " data " + hex(sample.itt_data));
      return;
    }
    model_.tables.write(write);
    table_writes_++;
    trainer_ = Trainer();
    trainer_free_from_ = cycle_ + 1;
  }

  void restart(const Sample &sample) {
    restarts_++;
    pending_count_ = 0;

    // Return-stack restore in the restart cycle, so that P1's operations of the cycle are ignored
    if (model_.written() || !sample.rs_flush) {
      const unsigned op = sample.rs_flush ? kRasNone : ras_op(sample.rs_kind, sample.rs_taken);
      const uint64_t push =
          (block_pc(block_of(sample.ftq_rs_start_pc), sample.rs_pc_off) + 2 * sample.rs_hw_len) & kPcMask;
      if (!sample.fix_valid || sample.fix_ckpt != sample.ftq_rs_ras || sample.fix_op != op ||
          (op == kRasPush && sample.fix_addr != push))
        fail("return-stack restore at the restart: expected checkpoint " + hex(sample.ftq_rs_ras) + " operation " +
             num(op) + " address " + hex(push) + ", seen valid " + num(sample.fix_valid) + " checkpoint " +
             hex(sample.fix_ckpt) + " operation " + num(sample.fix_op) + " address " + hex(sample.fix_addr));
    }
    if (sample.rs_flush)
      model_.flush(sample.rs_target, sample.ftq_rs_hist, sample.ftq_rs_ras);
    else
      model_.redirect(sample.rs_target, sample.ftq_rs_hist, sample.ftq_rs_ras, sample.ftq_rs_start_pc,
                      sample.rs_pc_off, sample.rs_hw_len, sample.rs_kind, sample.rs_taken);
    pending_checkpoint_ = model_.written();
    pending_flush_ = sample.rs_flush;
    restart_seen_ = true;
    restart_flush_ = sample.rs_flush;
    pending_hist_ = sample.ftq_rs_hist;
    pending_ras_ = sample.ftq_rs_ras;
  }
};

PredCheck g_check;
[[maybe_unused]] const bool g_registered = tb_register_check(&g_check);

L0Request l0_request(const svBitVecVal *block, const svBitVecVal *end_off, const svBitVecVal *hw_len,
                     const svBitVecVal *next_off, const svBitVecVal *kind, const svBitVecVal *taken,
                     const svBitVecVal *target, unsigned port) {
  L0Request request;
  request.valid = true;
  request.block = bits(block, 34 * port, 34);
  request.end_off = unsigned(bits(end_off, 4 * port, 4));
  request.hw_len = unsigned(bits(hw_len, 3 * port, 3));
  request.next_off = unsigned(bits(next_off, 4 * port, 4));
  request.kind = unsigned(bits(kind, 3 * port, 3));
  request.taken = bits(taken, port, 1);
  request.target = bits(target, 39 * port, 39);
  return request;
}

}  // namespace

extern "C" void af_bpu_mon_cycle(svBit rst_n, const svBitVecVal *reset_pc, svBit rs_valid, svBit rs_flush, const svBitVecVal *rs_pc_off, const svBitVecVal *rs_hw_len, const svBitVecVal *rs_kind, svBit rs_taken, const svBitVecVal *rs_target, svBit ctrl_dual_dis, const svBitVecVal *ftq_tail, const svBitVecVal *ftq_rs_start_pc, const svBitVecVal *ftq_rs_hist, const svBitVecVal *ftq_rs_ras, const svBitVecVal *bpu_wr_valid, const svBitVecVal *bpu_wr_start_pc, const svBitVecVal *bpu_wr_end_off, const svBitVecVal *bpu_wr_taken, const svBitVecVal *bpu_wr_kind, const svBitVecVal *bpu_wr_target, const svBitVecVal *bpu_wr_meta, const svBitVecVal *bpu_wr_hist, const svBitVecVal *bpu_wr_ras, const svBitVecVal *bpu_verify, const svBitVecVal *bpu_verify_quiet, svBit bpu_ovr_valid, const svBitVecVal *bpu_ovr_idx, const svBitVecVal *bpu_ovr_end_off, svBit bpu_ovr_taken, const svBitVecVal *bpu_ovr_kind, const svBitVecVal *bpu_ovr_target, const svBitVecVal *bpu_ovr_meta, const svBitVecVal *ftq_upd_valid, const svBitVecVal *ftq_upd_skip, const svBitVecVal *ftq_upd_rec, const svBitVecVal *bpu_upd_take, const svBitVecVal *l0_wr_req, const svBitVecVal *l0_wr_block, const svBitVecVal *l0_wr_end_off, const svBitVecVal *l0_wr_hw_len, const svBitVecVal *l0_wr_next_off, const svBitVecVal *l0_wr_kind, const svBitVecVal *l0_wr_taken, const svBitVecVal *l0_wr_target, const svBitVecVal *l0_wr_valid, const svBitVecVal *l0_wr_idx, const svBitVecVal *l0_wr_alloc, const svBitVecVal *tbl_rd_en, const svBitVecVal *tbl_rd_block, const svBitVecVal *tbl_rd_hist, svBit walk_valid, const svBitVecVal *walk_row, svBit trn_valid, svBit trn_bank, const svBitVecVal *trn_off, const svBitVecVal *trn_len, const svBitVecVal *trn_kind, svBit trn_taken, const svBitVecVal *trn_target, svBit btb_wr_need, svBit tage_wr_need, svBit itt_wr_need, svBit trn_wr, const svBitVecVal *btb_wr_en, const svBitVecVal *btb_wr_set, const svBitVecVal *btb_wr_data, const svBitVecVal *bim_wr_en, const svBitVecVal *bim_wr_row, const svBitVecVal *bim_wr_data, const svBitVecVal *tag_wr_en, const svBitVecVal *tag_wr_row, const svBitVecVal *tag_wr_data, const svBitVecVal *useful_wr_en, const svBitVecVal *useful_wr_row, const svBitVecVal *useful_wr_data, svBit useful_clear, const svBitVecVal *itt_wr_en, const svBitVecVal *itt_wr_row, const svBitVecVal *itt_wr_data, svBit ras_fix_valid, const svBitVecVal *ras_fix_ckpt, const svBitVecVal *ras_fix_op, const svBitVecVal *ras_fix_addr, const svBitVecVal *ras_cmt_op, const svBitVecVal *ras_cmt_addr) {
  Sample sample;
  sample.rst_n = rst_n;
  sample.reset_pc = bits(reset_pc, 0, 39);
  sample.rs_valid = rs_valid;
  sample.rs_flush = rs_flush;
  sample.rs_pc_off = unsigned(bits(rs_pc_off, 0, 4));
  sample.rs_hw_len = unsigned(bits(rs_hw_len, 0, 3));
  sample.rs_kind = unsigned(bits(rs_kind, 0, 3));
  sample.rs_taken = rs_taken;
  sample.rs_target = bits(rs_target, 0, 39);
  sample.ctrl_dual_dis = ctrl_dual_dis;
  sample.ftq_tail = unsigned(bits(ftq_tail, 0, 6));
  sample.ftq_rs_start_pc = bits(ftq_rs_start_pc, 0, 39);
  sample.ftq_rs_hist = bits(ftq_rs_hist, 0, 64);
  sample.ftq_rs_ras = unsigned(bits(ftq_rs_ras, 0, 19));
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
    write.ras = unsigned(bits(bpu_wr_ras, 19 * i, 19));
    sample.l0_idx[i] = unsigned(bits(l0_wr_idx, 6 * i, 6));
    sample.rd_block[i] = bits(tbl_rd_block, 34 * i, 34);
    sample.rd_hist[i] = bits(tbl_rd_hist, 64 * i, 64);
    sample.cmt_op[i] = unsigned(bits(ras_cmt_op, 2 * i, 2));
    sample.cmt_addr[i] = bits(ras_cmt_addr, 39 * i, 39);
  }
  sample.verify = unsigned(bits(bpu_verify, 0, 2));
  sample.verify_quiet = unsigned(bits(bpu_verify_quiet, 0, 2));
  sample.ovr_valid = bpu_ovr_valid;
  sample.ovr_idx = unsigned(bits(bpu_ovr_idx, 0, 6));
  sample.ovr_end_off = unsigned(bits(bpu_ovr_end_off, 0, 4));
  sample.ovr_taken = bpu_ovr_taken;
  sample.ovr_kind = unsigned(bits(bpu_ovr_kind, 0, 3));
  sample.ovr_target = bits(bpu_ovr_target, 0, 39);
  sample.ovr_meta = uint32_t(bits(bpu_ovr_meta, 0, 32));
  sample.upd_valid = unsigned(bits(ftq_upd_valid, 0, 2));
  sample.upd_skip = unsigned(bits(ftq_upd_skip, 0, 2));
  for (unsigned i = 0; i < 2; i++)
    if ((sample.upd_valid >> i) & 1) sample.records[i] = UpdateRecord::unpack(ftq_upd_rec, i * kUpdateBits);
  sample.upd_take = unsigned(bits(bpu_upd_take, 0, 2));
  sample.l0_req = unsigned(bits(l0_wr_req, 0, 3));
  for (unsigned port = 0; port < 3; port++)
    sample.l0_request[port] =
        l0_request(l0_wr_block, l0_wr_end_off, l0_wr_hw_len, l0_wr_next_off, l0_wr_kind, l0_wr_taken, l0_wr_target,
                   port);
  sample.l0_valid = unsigned(bits(l0_wr_valid, 0, 2));
  sample.l0_alloc = unsigned(bits(l0_wr_alloc, 0, 2));
  sample.rd_en = unsigned(bits(tbl_rd_en, 0, 2));
  sample.walk_valid = walk_valid;
  sample.walk_row = unsigned(bits(walk_row, 0, 8));
  sample.trn_valid = trn_valid;
  sample.trn_bank = trn_bank;
  sample.trn.off = unsigned(bits(trn_off, 0, 4));
  sample.trn.len = unsigned(bits(trn_len, 0, 3));
  sample.trn.kind = unsigned(bits(trn_kind, 0, 3));
  sample.trn.taken = trn_taken;
  sample.trn.target = bits(trn_target, 0, 39);
  sample.btb_need = btb_wr_need;
  sample.tage_need = tage_wr_need;
  sample.itt_need = itt_wr_need;
  sample.trn_wr = trn_wr;
  sample.btb_en = unsigned(bits(btb_wr_en, 0, 2));
  sample.btb_set = unsigned(bits(btb_wr_set, 0, 9));
  for (unsigned i = 0; i < 9; i++) sample.btb_data[i] = uint32_t(bits(btb_wr_data, 32 * i, 32));
  sample.bim_en = unsigned(bits(bim_wr_en, 0, 2));
  sample.bim_row = unsigned(bits(bim_wr_row, 0, 9));
  sample.bim_data = uint32_t(bits(bim_wr_data, 0, 32));
  sample.tag_en = unsigned(bits(tag_wr_en, 0, 8));
  sample.useful_en = unsigned(bits(useful_wr_en, 0, 8));
  for (unsigned t = 0; t < 4; t++) {
    sample.tag_row[t] = unsigned(bits(tag_wr_row, 8 * t, 8));
    sample.tag_data[t] = uint32_t(bits(tag_wr_data, 32 * t, 32));
    sample.useful_row[t] = unsigned(bits(useful_wr_row, 8 * t, 8));
    sample.useful_data[t] = unsigned(bits(useful_wr_data, 2 * t, 2));
  }
  sample.useful_clear = useful_clear;
  sample.itt_en = unsigned(bits(itt_wr_en, 0, 2));
  sample.itt_row = unsigned(bits(itt_wr_row, 0, 7));
  sample.itt_data = bits(itt_wr_data, 0, 49);
  sample.fix_valid = ras_fix_valid;
  sample.fix_ckpt = unsigned(bits(ras_fix_ckpt, 0, 19));
  sample.fix_op = unsigned(bits(ras_fix_op, 0, 2));
  sample.fix_addr = bits(ras_fix_addr, 0, 39);
  g_check.cycle(sample);
}
