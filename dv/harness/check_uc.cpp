// Micro-op cache check

#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "ref_uc.h"
#include "tb.h"

#ifndef TB_UOP_CACHE_EN
#define TB_UOP_CACHE_EN 1
#endif
#ifndef TB_COARSE_REPLACE_EN
#define TB_COARSE_REPLACE_EN 1
#endif

using afref::UcArrays;
using afref::UcCycle;
using afref::UcFollower;
using afref::UcMonitorLink;
using afref::UcOffer;

namespace {

// Cycles from an eviction notice after which no valid entry may name its line
// (design specification, Invalidation and clear)
const uint64_t kEvictionBound = 2;

// A decode group of the evicted line taken this soon after the notice was read
// before the eviction, because a refill of the line takes longer
const uint64_t kRaceWindow = 12;

class UopCacheCheck : public TbCheck {
 public:
  UopCacheCheck() { tb_register_check(this); }

  void begin(const RunConfig &config, Memory &memory) override {
    (void)config;
    memory_ = &memory;
    itlb_ = nullptr;
    start();
  }

  void begin(const RunConfig &config, Memory &memory, const ItlbModel &itlb) override {
    begin(config, memory);
    itlb_ = &itlb;
  }

  void reset() override {
    if (memory_) fenced_ = *memory_;
    satp_ = 0;
    forget_restarts();
  }

  // Blocks at af_uc_restart_at_NAME symbols, whose restarts must hit
  void program(const Program &program) override {
    targets_.clear();
    for (const auto &symbol : program.symbols)
      if (symbol.first.compare(0, 17, "af_uc_restart_at_") == 0) {
        RestartTarget target;
        target.name = symbol.first.substr(17);
        target.pc = symbol.second & PC_MASK;
        targets_.push_back(target);
      }
  }

  void fault_checks(std::map<std::string, FaultCheck> &checks) override {
    if (!TB_UOP_CACHE_EN) return;
    for (const RestartTarget &target : targets_) {
      FaultCheck result = target.result;
      result.note = "restarts to " + afref::uc_hex(target.pc) + ": " + std::to_string(target.seen) + " seen, " +
                    std::to_string(target.hits) + " hit";
      checks["uc-restart:" + target.name] = result;
    }
  }

  bool failed(std::string &message) override {
    cycles_++;
    UcMonitorLink &link = afref::uc_monitor_link();
    if (error_.empty() && TB_UOP_CACHE_EN && !link.configured)
      error_ = "micro-op cache check: the monitor is not bound to af_uop_cache";
    if (error_.empty() && !TB_UOP_CACHE_EN && (link.configured || link.cycles))
      error_ = "micro-op cache check: monitor activity in a build without the micro-op cache";
    if (error_.empty() && link.configured && bool(link.config.coarse_built) != bool(TB_COARSE_REPLACE_EN))
      error_ = "micro-op cache check: COARSE_REPLACE_EN of the design differs from the build's";
    if (error_.empty()) return false;
    message = error_;
    return true;
  }

  std::string summary() override {
    if (!TB_UOP_CACHE_EN) return "micro-op cache not built, its monitor saw nothing";
    if (!follower_) return "micro-op cache check: no cycle seen";
    char text[320];
    std::snprintf(text, sizeof text,
                  "; %llu offered micro-ops equal the reference decoder, %llu from code written since the last "
                  "FENCE.I not compared; %llu eviction notices followed by no entry of their line, %llu decode groups "
                  "of an evicted line taken after its notice",
                  (unsigned long long)compared_, (unsigned long long)stale_, (unsigned long long)evictions_checked_,
                  (unsigned long long)evictions_racing_);
    return "micro-op cache: " + follower_->summary() + text;
  }

 private:
  Memory *memory_ = nullptr;
  const ItlbModel *itlb_ = nullptr;
  Memory fenced_;
  std::unique_ptr<UcFollower> follower_;
  std::string error_;
  uint64_t cycles_ = 0, compared_ = 0, stale_ = 0;
  uint64_t satp_ = 0;

  // Eviction notices waiting for their line check
  struct Eviction {
    uint64_t seen;
    unsigned set, way;
    uint64_t line;
    bool checked;
  };
  std::deque<Eviction> evictions_;
  std::map<unsigned, uint64_t> line_of_;
  std::map<unsigned, Eviction> evicted_;
  uint64_t evictions_checked_ = 0, evictions_racing_ = 0;

  // Restart targets. A restart is judged once its block has been restarted
  // to before with no event in between that may lose its entry.
  struct RestartTarget {
    std::string name;
    uint64_t pc = 0;
    unsigned since_loss = 0, seen = 0, hits = 0;
    FaultCheck result;
  };
  std::vector<RestartTarget> targets_;
  int looked_up_ = -1;

  void start() {
    UcMonitorLink &link = afref::uc_monitor_link();
    link.configured = false;
    link.cycles = 0;
    link.sink = &UopCacheCheck::sink;
    link.context = this;
    follower_.reset();
    error_.clear();
    cycles_ = compared_ = stale_ = 0;
    fenced_ = *memory_;
    satp_ = 0;
    evictions_.clear();
    line_of_.clear();
    evicted_.clear();
    evictions_checked_ = evictions_racing_ = 0;
    looked_up_ = -1;
    for (RestartTarget &target : targets_) {
      target.since_loss = target.seen = target.hits = 0;
      target.result = FaultCheck();
    }
  }

  void forget_restarts() {
    looked_up_ = -1;
    for (RestartTarget &target : targets_) target.since_loss = 0;
  }

  static void sink(const UcCycle &cycle, void *context) { static_cast<UopCacheCheck *>(context)->step(cycle); }

  void step(const UcCycle &cycle) {
    if (!error_.empty()) return;
    if (!follower_) {
      follower_.reset(new UcFollower(afref::uc_monitor_link().config));
      follower_->trace = std::getenv("UC_TRACE") != nullptr;
    }
    if (!follower_->step(cycle)) {
      error_ = follower_->message();
      return;
    }

    // Offers of this cycle were looked up under the translation in force before it
    for (const UcOffer &offer : follower_->new_offers) {
      check_offer(offer);
      if (!error_.empty()) return;
    }
    if (itlb_) satp_ = itlb_->satp;
    if (cycle.rst_n && cycle.rs_valid && cycle.rs_flush && cycle.rs_flush_kind == FLUSH_FENCEI) fenced_ = *memory_;
    check_evictions(cycle);
    check_restarts(cycle);
  }

  // Judge the first lookup after each restart to a named block by its result
  void check_restarts(const UcCycle &cycle) {
    if (targets_.empty()) return;

    // Take the result of the lookup of the previous cycle
    if (looked_up_ >= 0 && cycle.rst_n && (cycle.lk_valid & 1)) {
      RestartTarget &target = targets_[unsigned(looked_up_)];
      const bool hit = cycle.lk_hit & 1;
      target.seen++;
      target.hits += hit;
      if (++target.since_loss >= 2) {
        target.result.checked++;
        if (!hit) {
          target.result.faults++;
          if (target.result.first.empty())
            target.result.first = "cycle " + std::to_string(follower_->cycle) + ": restart " +
                                  std::to_string(target.since_loss) + " to " + afref::uc_hex(target.pc) +
                                  " missed in the micro-op cache";
        }
      }
    }
    looked_up_ = -1;

    // Forget the restarts seen before a reset, a clear or CTRL bit 0, and
    // those of a block whose line gets an eviction notice
    if (!cycle.rst_n || cycle.ctrl_uc_dis ||
        (cycle.rs_valid && cycle.rs_flush && (cycle.rs_flush_kind == FLUSH_FENCEI || cycle.rs_flush_kind == FLUSH_XLATE))) {
      forget_restarts();
      return;
    }
    for (RestartTarget &target : targets_)
      if (cycle.inv_valid && cycle.inv_set == (unsigned(target.pc >> 6) & 63)) target.since_loss = 0;

    // A first lookup taken this cycle is compared in the next
    if ((cycle.fetch_valid & 1) && cycle.fetch_first && cycle.fetch_ready && !cycle.rs_valid && !cycle.ovr_valid)
      for (unsigned index = 0; index < targets_.size(); index++)
        if (cycle.fetch_pc[0] == targets_[index].pc) looked_up_ = int(index);
  }

  // Look for entries that outlive their instruction cache line
  void check_evictions(const UcCycle &cycle) {
    if (!cycle.rst_n) {
      evictions_.clear();
      evicted_.clear();
      line_of_.clear();
      return;
    }
    const uint64_t now_cycle = follower_->cycle;

    // Count decode groups of an evicted line that reach the queue soon after
    // the notice. The new line of that way cannot have been refilled and read
    // by then, so such a group was read from the old line before the eviction.
    if (cycle.dec_valid && cycle.dec_take) {
      const unsigned set = unsigned(cycle.dec_pc >> 6) & 63;
      const uint64_t line = cycle.dec_pc >> 6;
      for (const Eviction &eviction : evictions_)
        if (eviction.set == set && eviction.way == cycle.dec_way && eviction.line == line &&
            now_cycle - eviction.seen <= kRaceWindow) {
          evictions_racing_++;
          tb_covers()["evict_race"]++;
          break;
        }
      const auto open = evicted_.find(set * 8 + cycle.dec_way);
      if (open == evicted_.end() || open->second.line != line) line_of_[set * 8 + cycle.dec_way] = line;
    }
    for (Eviction &eviction : evictions_) {
      if (eviction.checked || now_cycle - eviction.seen < kEvictionBound) continue;
      eviction.checked = true;
      evictions_checked_++;
      for (unsigned bank = 0; bank < UcArrays::kBanks; bank++) {
        const UcArrays::Set &set = follower_->arrays.set(bank, eviction.set & 31);
        for (unsigned way = 0; way < UcArrays::kWays; way++) {
          const UcArrays::Way &entry = set.way[way];
          if (!entry.valid || entry.second || entry.line_hi != ((eviction.set >> 5) & 1) ||
              entry.ic_way != eviction.way)
            continue;
          error_ = "micro-op cache entry in bank " + std::to_string(bank) + " set " +
                   std::to_string(eviction.set & 31) + " way " + std::to_string(way) + " (start offset " +
                   std::to_string(entry.start_off) + ", end " + std::to_string(entry.end_off) +
                   ") names instruction cache set " + std::to_string(eviction.set) + " way " +
                   std::to_string(eviction.way) + ", whose eviction notice came in cycle " +
                   std::to_string(eviction.seen) + ", " + std::to_string(now_cycle - eviction.seen) +
                   " cycles ago";
          return;
        }
      }
    }
    while (!evictions_.empty() && evictions_.front().checked &&
           now_cycle - evictions_.front().seen > kRaceWindow)
      evictions_.pop_front();
    // A fill of the evicted line into the evicted way, written after the
    // notice, was collected from groups read before the eviction. The window
    // ends at the next notice of that way, which may bring the line back.
    if (cycle.fill_valid) {
      const unsigned key = (unsigned(cycle.fill_pc >> 6) & 63) * 8 + cycle.fill_ic_way;
      const auto open = evicted_.find(key);
      if (open != evicted_.end() && open->second.line == (cycle.fill_pc >> 6) && now_cycle > open->second.seen) {
        error_ = "micro-op cache fill of " + afref::uc_hex(cycle.fill_pc) + " written in cycle " +
                 std::to_string(now_cycle) + " names instruction cache set " + std::to_string(key / 8) + " way " +
                 std::to_string(key % 8) + ", whose line was evicted " + std::to_string(now_cycle - open->second.seen) +
                 " cycles before, so the entry outlives its line";
        return;
      }
    }
    if (cycle.rs_valid && cycle.rs_flush && (cycle.rs_flush_kind == 1 || cycle.rs_flush_kind == 2)) {
      evicted_.clear();
      line_of_.clear();
    }
    if (cycle.inv_valid) {
      const unsigned key = cycle.inv_set * 8 + cycle.inv_way;
      const auto known = line_of_.find(key);
      const uint64_t line = known == line_of_.end() ? ~uint64_t(0) : known->second;
      evictions_.push_back(Eviction{now_cycle, cycle.inv_set, cycle.inv_way, line, false});
      evicted_[key] = Eviction{now_cycle, cycle.inv_set, cycle.inv_way, line, false};
      line_of_.erase(key);
    }
  }

  bool translate(uint64_t va, unsigned priv, uint64_t &pa) {
    uint64_t ppn = va >> 12;
    if (itlb_ && itlb_->walk_with(satp_, va >> 12, priv, ppn) != 0) return false;
    pa = (ppn << 12) | (va & 0xfff);
    return true;
  }

  struct BlockReader {
    const Memory *memory;
    uint64_t block_pa;
  };
  static uint16_t read_halfword(unsigned index, void *context) {
    const BlockReader *reader = static_cast<const BlockReader *>(context);
    return uint16_t(reader->memory->read(reader->block_pa + 2 * index, 2));
  }

  // Compare an offered entry with the decode of the bytes at its address
  void check_offer(const UcOffer &offer) {
    const uint64_t block = offer.pc & ~uint64_t(31);
    uint64_t block_pa = 0;
    if (!translate(block, offer.priv, block_pa)) {
      error_ = "micro-op cache offered entry " + std::to_string(offer.ftq_idx) + " at " + afref::uc_hex(offer.pc) +
               ", whose page does not translate";
      return;
    }
    BlockReader reader{memory_, block_pa};
    unsigned end = 0;
    const std::string mismatch = afref::uc_decode_mismatch(offer, &UopCacheCheck::read_halfword, &reader, &end);
    if (mismatch.empty()) {
      compared_ += offer.uops.size();
      return;
    }

    // Code written by the program since the last FENCE.I may still be cached
    const uint64_t first_byte = block_pa + 2 * ((offer.pc >> 1) & 15);
    for (uint64_t address = first_byte; address < block_pa + 2 * end + 4; address++)
      if (memory_->read8(address) != fenced_.read8(address)) {
        stale_ += offer.uops.size();
        return;
      }
    error_ = "micro-op cache offered entry " + std::to_string(offer.ftq_idx) + " at " + afref::uc_hex(offer.pc) +
             " (end " + std::to_string(offer.end_off) + ") that differs from the reference decoder: " + mismatch;
  }
};

UopCacheCheck g_uop_cache_check;

}  // namespace
