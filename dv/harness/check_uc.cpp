// Micro-op cache check

#include <cstdio>
#include <cstdlib>
#include <memory>

#include "ref_uc.h"
#include "tb.h"

#ifndef TB_UOP_CACHE_EN
#define TB_UOP_CACHE_EN 1
#endif
#ifndef TB_COARSE_REPLACE_EN
#define TB_COARSE_REPLACE_EN 1
#endif

using afref::UcCycle;
using afref::UcFollower;
using afref::UcMonitorLink;
using afref::UcOffer;

namespace {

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
    char text[200];
    std::snprintf(text, sizeof text,
                  "; %llu offered micro-ops equal the reference decoder, %llu from code written since the last "
                  "FENCE.I not compared",
                  (unsigned long long)compared_, (unsigned long long)stale_);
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
