// Micro-op cache reference model

#ifndef AFREF_REF_UC_H
#define AFREF_REF_UC_H

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "ref_decode.h"

namespace afref {

// One 109-bit micro-op as packed on the ports
struct UcWord {
  uint32_t w[4] = {0, 0, 0, 0};
  Uop uop() const { return Uop::unpack(w); }
  unsigned pc_off() const { return (w[3] >> 6) & 15; }
  unsigned hw_len() const { return (w[3] >> 3) & 7; }
  bool fused() const { return w[3] & 1; }
  unsigned exc() const { return (w[3] >> 10) & 3; }
  bool operator==(const UcWord &other) const {
    return w[0] == other.w[0] && w[1] == other.w[1] && w[2] == other.w[2] &&
           (w[3] & 0x1fff) == (other.w[3] & 0x1fff);
  }
  bool operator!=(const UcWord &other) const { return !(*this == other); }
};

struct UcConfig {
  bool coarse_built = true;
  unsigned epoch_fills = 256;
  unsigned hold_epochs = 8;
};

// Address fields of a block and key start
struct UcKey {
  static unsigned bank(uint64_t pc) { return (pc >> 5) & 1; }
  static unsigned set(uint64_t pc) { return (pc >> 6) & 31; }
  static uint64_t tag(uint64_t pc) { return (pc >> 11) & ((1ull << 28) - 1); }
  static unsigned start(uint64_t pc) { return (pc >> 1) & 15; }
  static unsigned line_hi(uint64_t pc) { return (pc >> 11) & 1; }
  static uint64_t block(uint64_t pc) { return pc & ~uint64_t(31); }
};

// A fill as it leaves the fill buffer
struct UcFill {
  uint64_t pc = 0;
  unsigned end_off = 0;
  bool spill = false;
  unsigned ic_way = 0;
  std::vector<UcWord> uops;
  unsigned count() const { return unsigned(uops.size()); }
};

// Escape-point controller
class UcEscapeController {
 public:
  static constexpr unsigned kCountMax = 0xffff;
  explicit UcEscapeController(const UcConfig &config) : config_(config) { reset(); }
  void reset();
  void hits(unsigned count);
  void fill();
  unsigned escape() const { return training_ ? epoch_ : best_pos_; }
  bool training() const { return training_; }
  unsigned epoch() const { return epoch_; }
  unsigned fills() const { return fills_; }
  unsigned count() const { return count_; }
  unsigned best_count() const { return best_count_; }
  unsigned best_pos() const { return best_pos_; }
  uint64_t epochs_ended = 0, holds_started = 0, trainings_started = 0;

 private:
  UcConfig config_;
  bool training_ = true;
  unsigned epoch_ = 0, fills_ = 0, count_ = 0, best_count_ = 0, best_pos_ = 0;
};

struct UcLookup {
  bool hit = false;
  unsigned way = 0;
  bool spill = false;
  std::vector<UcWord> uops;
  // Why the nearest candidate missed, for cover counts
  enum Reason { NONE, NO_KEY, PRIV, RANGE, FUSED_PAIR } reason = NO_KEY;
};

struct UcWriteResult {
  unsigned way[2] = {0, 0};
  bool replaced_key = false;
  unsigned evicted_valid = 0;
};

// Contents and replacement state of both banks
class UcArrays {
 public:
  static const unsigned kBanks = 2, kSets = 32, kWays = 8, kWayUops = 6, kEntryUops = 12;

  struct Way {
    bool valid = false;
    uint64_t tag = 0;
    unsigned start_off = 0, end_off = 0, priv = 0, ic_way = 0, line_hi = 0, count = 0;
    bool spill = false, two_way = false, second = false;
    unsigned partner = 0;
    std::vector<UcWord> uops;  // the whole entry, kept in its first way
  };
  struct Set {
    Way way[kWays];
    unsigned pos[kWays], rank[kWays];
    bool hit[kWays];
  };

  explicit UcArrays(const UcConfig &config) : config_(config), controller(config) { reset(); }
  void reset();
  UcLookup lookup(uint64_t pc, unsigned end_off, unsigned priv) const;
  void apply_hit(uint64_t pc, unsigned way);
  unsigned invalidate_line(unsigned ic_set, unsigned ic_way);
  void clear();
  UcWriteResult write(const UcFill &fill, unsigned priv, bool coarse_on);
  unsigned victim(const Set &set, unsigned excluded_mask, bool coarse_on) const;
  const Set &set(unsigned bank, unsigned index) const { return sets_[bank][index]; }
  unsigned valid_entries() const;
  std::string dump_set(unsigned bank, unsigned index) const;

  // Fill-stack and LRU moves, public for the self-check
  static void move_to_top(Set &set, unsigned way);
  static void touch(Set &set, unsigned way);

  UcConfig config_;
  UcEscapeController controller;

 private:
  Set sets_[kBanks][kSets];
  void invalidate_entry(Set &set, unsigned way);
};

// Collects the decode path's accepted groups into fills
class UcFillBuilder {
 public:
  enum Outcome { NONE, COMPLETE, REJECTED };
  static const char *const kLostGroup;
  static const char *const kOverriddenFirst;
  static const char *const kDroppedCollecting;
  struct Group {
    unsigned ftq_idx = 0;
    uint64_t pc = 0;
    std::vector<UcWord> uops;
    bool entry_done = false;
    bool first = false;
    unsigned way = 0;
    unsigned end_off = 0;
  };
  Outcome accept(const Group &group, bool collecting, UcFill &fill, std::string &reason);
  void abort() { active_ = false; }
  bool active() const { return active_; }
  // The entry being collected is of the named line; its later groups are ignored
  bool on_line(unsigned ic_set, unsigned ic_way) const {
    return active_ && ((block_ >> 6) & 63) == ic_set && way_ == ic_way;
  }
  void poison() { poisoned_ = true; }
  // A restart, or an override of the entry being collected or an older one,
  // drops that entry. It never completes, its later groups are ignored and
  // it raises no fill drop.
  void drop_collecting() {
    poisoned_ = true;
    quiet_ = true;
  }
  bool starts_new(unsigned ftq_idx) const { return !active_ || ftq_idx != idx_; }
  unsigned collecting_index() const { return idx_; }

  // FTQ order on the six-bit pointers
  static bool older(unsigned entry, unsigned overridden) {
    const unsigned distance = (overridden - entry) & 63;
    return distance >= 1 && distance <= 31;
  }
  uint64_t abandoned = 0;

  // The first override after a restart makes every first-entry group of its
  // entry a lost group that raises no fill drop
  void restart() {
    abort();
    armed_ = true;
    kept_ = false;
  }
  void forget_override() {
    armed_ = false;
    kept_ = false;
  }
  void note_override(unsigned ftq_idx) {
    if (!armed_) return;
    armed_ = false;
    kept_ = true;
    kept_idx_ = ftq_idx;
  }
  bool overridden(unsigned ftq_idx, bool first) const { return first && kept_ && ftq_idx == kept_idx_; }
  bool collecting_overridden() const { return active_ && overridden(idx_, first_); }
  void silence() { silenced_ = true; }

  // Rejection rules on a finished entry
  static Outcome finish(uint64_t block, unsigned ic_way, const std::vector<UcWord> &uops, unsigned end_off,
                        UcFill &fill, std::string &reason);

 private:
  bool active_ = false, poisoned_ = false, silenced_ = false, quiet_ = false, first_ = false;
  bool armed_ = false, kept_ = false;
  unsigned idx_ = 0, way_ = 0, kept_idx_ = 0;
  uint64_t block_ = 0;
  std::vector<UcWord> uops_;
};

// One cycle of the micro-op cache's ports and trace points
struct UcCycle {
  bool rst_n = false;
  bool rs_valid = false, rs_flush = false;
  unsigned rs_flush_kind = 0;
  bool ovr_valid = false;
  unsigned ovr_idx = 0;
  unsigned cur_priv = 3;
  bool ctrl_uc_dis = false, ctrl_coarse_dis = false;

  unsigned fetch_valid = 0;
  bool fetch_ready = false, fetch_first = false;
  uint64_t fetch_pc[2] = {0, 0};
  unsigned fetch_end[2] = {0, 0}, fetch_idx[2] = {0, 0};
  unsigned fetch_hit = 0, fetch_spill = 0;

  unsigned uq_valid = 0;
  bool uq_take = false;
  unsigned uq_idx[2] = {0, 0};
  uint64_t uq_pc[2] = {0, 0};
  unsigned uq_uop_valid = 0, uq_uop_ent = 0;
  UcWord uq_uop[16];

  bool dec_valid = false, dec_take = false, dec_done = false, dec_entry_done = false, dec_first = false;
  bool dec_evicted = false;
  unsigned dec_uop_valid = 0, dec_idx = 0, dec_way = 0, align_end = 0;
  uint64_t dec_pc = 0;
  UcWord dec_uop[8];

  bool inv_valid = false;
  unsigned inv_set = 0, inv_way = 0;

  unsigned st_escape = 0, st_epoch = 0;
  bool st_train = false;

  unsigned lk_valid = 0, lk_priv = 0, lk_hit = 0;
  uint64_t lk_pc[2] = {0, 0};
  unsigned lk_end[2] = {0, 0}, lk_way[2] = {0, 0};

  bool fill_valid = false, fill_drop = false;
  uint64_t fill_pc = 0;
  unsigned fill_end = 0, fill_count = 0, fill_priv = 0, fill_ic_way = 0, fill_way[2] = {0, 0};
};

// An entry offered to the queue, with what the lookup read
struct UcOffer {
  unsigned ftq_idx = 0;
  uint64_t pc = 0;
  unsigned end_off = 0, priv = 0;
  std::vector<UcWord> uops;
};

// Follows the trace of the design cycle by cycle, keeps the model in step and
// compares every result that the trace shows
class UcFollower {
 public:
  explicit UcFollower(const UcConfig &config) : arrays(config) { reset(); }
  void reset();
  bool step(const UcCycle &cycle);
  const std::string &message() const { return message_; }
  size_t waiting() const { return buffer_.size(); }
  std::string summary() const;

  UcArrays arrays;
  uint64_t cycle = 0;

  // Print one line per cycle
  bool trace = false;

  // Entries offered in this cycle for the first time, each with its micro-ops
  std::vector<UcOffer> new_offers;

  // Bound on the cycles from a fill's completion to its write: a fill whose
  // bank is held is written seven cycles after it became complete, a fill of
  // the set and bank of an older one in flight follows it four cycles later
  // (up to three are ahead), and a choice waits up to two cycles while the
  // escape point changes (Replacement). Each restart adds its hold, from its
  // cycle to the cycle after the next lookup, and four cycles more, because
  // that lookup may take the fill's bank and start its four cycles again.
  unsigned fill_wait_limit = 21;
  static const unsigned kRestartAllowance = 4;

  struct Counts {
    uint64_t lookups = 0, hits = 0, miss_key = 0, miss_priv = 0, miss_range = 0, miss_fused = 0;
    uint64_t dual_lookups = 0, same_block_lookups = 0, first_lookups = 0, spill_keys = 0;
    uint64_t fills = 0, two_way_fills = 0, replaced_keys = 0, evictions = 0, spill_fills = 0;
    uint64_t rejected = 0, lost_first_override = 0, dropped_full = 0, dropped_clear = 0, dropped_inval = 0;
    uint64_t dropped_collecting = 0, kept_collecting = 0, kept_older_groups = 0, kept_restart = 0, kept_override = 0, kept_written = 0;
    uint64_t inval_notices = 0, inval_ways = 0, clears = 0, restarts = 0, overrides = 0;
    uint64_t offers = 0, offered_uops = 0, pair_offers = 0, held_offers = 0;
    uint64_t escape_seen[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    uint64_t max_fill_wait = 0, forced_fills = 0, resets = 0, ambiguous_full = 0;
    uint64_t evicted_groups = 0;
  } counts;

 private:
  struct Pending {
    UcFill fill;
    uint64_t done_cycle;
    unsigned priv;
    uint64_t allowance;
    bool kept;
  };
  struct Expected {
    UcOffer offer;
    bool optional = false;
  };
  std::deque<Pending> buffer_;
  UcFillBuilder builder_;
  static bool on_line(const UcFill &fill, unsigned ic_set, unsigned ic_way) {
    return ((fill.pc >> 6) & 63) == ic_set && fill.ic_way == ic_way;
  }
  std::deque<Expected> offers_;
  bool prev_valid_ = false;
  UcCycle prev_;
  bool prev_offer_ = false;
  unsigned prev_status_ = 0;
  UcFill staged_;
  bool staged_valid_ = false;

  // No fill is chosen from a restart up to the next lookup, so none is
  // written from the cycle after the restart up to the cycle after that lookup
  enum Hold { HOLD_NONE, HOLD_TO_LOOKUP, HOLD_LAST } hold_ = HOLD_NONE;
  std::string message_;

  bool fail(const std::string &text);
  bool check_offers(const UcCycle &c);
};

// Compare an offered entry with the reference decoder's output for the bytes
// of its block. halfword(k) reads halfword k of the block (k up to 16 for a
// straddler). A pair inside the requested end must be fused, and a pair that
// leaves it may be fused or not. Returns an empty string on a match.
std::string uc_decode_mismatch(const UcOffer &offer, uint16_t (*halfword)(unsigned index, void *context),
                               void *context, unsigned *last_halfword);

// The bound monitor's DPI calls gather one UcCycle per clock edge and hand it
// to the sink that a testbench attached
struct UcMonitorLink {
  bool configured = false;
  UcConfig config;
  uint64_t cycles = 0;
  void (*sink)(const UcCycle &cycle, void *context) = nullptr;
  void *context = nullptr;
  UcCycle cycle;
};
UcMonitorLink &uc_monitor_link();

std::string uc_hex(uint64_t value);

}  // namespace afref

#endif
