// Micro-op cache check

#include <cstdio>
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
using afref::UcWord;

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
    if (!follower_) follower_.reset(new UcFollower(afref::uc_monitor_link().config));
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

  // Compare an offered entry with the decode of the bytes at its address
  void check_offer(const UcOffer &offer) {
    const uint64_t block = offer.pc & ~uint64_t(31);
    uint64_t block_pa = 0;
    if (!translate(block, offer.priv, block_pa)) {
      error_ = "micro-op cache offered entry " + std::to_string(offer.ftq_idx) + " at " + afref::uc_hex(offer.pc) +
               ", whose page does not translate";
      return;
    }
    unsigned offset = unsigned(offer.pc >> 1) & 15;
    size_t index = 0;
    std::string mismatch;
    unsigned end_byte = 2 * offset;
    while (index < offer.uops.size() && mismatch.empty()) {
      const uint32_t low = uint32_t(memory_->read(block_pa + 2 * offset, 2));
      uint32_t raw = low;
      unsigned length = 1;
      if ((low & 3) == 3) {
        raw |= uint32_t(memory_->read(block_pa + 2 * offset + 2, 2)) << 16;
        length = 2;
      }
      afref::Uop expected[2];
      int count = afref::decode_inst(raw, offset, expected);

      // A pair inside the requested end is always fused, one that leaves it may be
      const unsigned next = offset + length;
      if (count == 1 && afref::fusible_head(raw) && next <= 15) {
        const uint32_t next_low = uint32_t(memory_->read(block_pa + 2 * next, 2));
        uint32_t next_raw = next_low;
        unsigned next_length = 1;
        if ((next_low & 3) == 3) {
          next_raw |= uint32_t(memory_->read(block_pa + 2 * next + 2, 2)) << 16;
          next_length = 2;
        }
        afref::Uop fused;
        const bool fits = next + next_length <= 16;
        if (fits && afref::try_fuse(raw, next_raw, offset, &fused) &&
            (next <= offer.end_off || offer.uops[index].fused())) {
          expected[0] = fused;
          length += next_length;
        }
      }
      for (int k = 0; k < count && mismatch.empty(); k++, index++) {
        if (index >= offer.uops.size()) {
          mismatch = "entry ends inside the instruction at offset " + std::to_string(offset);
          break;
        }
        const afref::Uop seen = offer.uops[index].uop();
        if (seen != expected[k])
          mismatch = "micro-op " + std::to_string(index) + "\n      expected " + expected[k].str() +
                     "\n      seen     " + seen.str();
      }
      offset += length;
      end_byte = 2 * offset;
      if (offset > 16) break;
    }
    if (mismatch.empty() && index < offer.uops.size()) mismatch = "micro-ops left after the block end";
    if (mismatch.empty()) {
      compared_ += offer.uops.size();
      return;
    }

    // Code written by the program since the last FENCE.I may still be cached
    const uint64_t first_byte = block_pa + 2 * ((offer.pc >> 1) & 15);
    for (uint64_t address = first_byte; address < block_pa + end_byte + 2; address++)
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
