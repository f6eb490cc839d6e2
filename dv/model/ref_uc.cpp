// Micro-op cache reference model

#include "ref_uc.h"

#include <algorithm>
#include <cstdio>

namespace afref {

std::string uc_hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// Escape-point controller

void UcEscapeController::reset() {
  training_ = true;
  epoch_ = 0;
  fills_ = 0;
  count_ = 0;
  best_count_ = 0;
  best_pos_ = 0;
}

void UcEscapeController::hits(unsigned count) {
  if (training_ && fills_ * 4 >= config_.epoch_fills * 3) count_ = std::min(count_ + count, kCountMax);
}

void UcEscapeController::fill() {
  if (++fills_ < config_.epoch_fills) return;
  fills_ = 0;
  epochs_ended++;
  if (training_) {
    if (count_ > best_count_) {
      best_count_ = count_;
      best_pos_ = epoch_;
    }
    count_ = 0;
    if (++epoch_ == 8) {
      training_ = false;
      epoch_ = 0;
      holds_started++;
    }
    return;
  }
  if (++epoch_ == config_.hold_epochs) {
    training_ = true;
    epoch_ = 0;
    best_count_ = 0;
    best_pos_ = 0;
    count_ = 0;
    trainings_started++;
  }
}

// Arrays and replacement state

void UcArrays::reset() {
  for (unsigned bank = 0; bank < kBanks; bank++)
    for (unsigned index = 0; index < kSets; index++) {
      Set &set = sets_[bank][index];
      for (unsigned way = 0; way < kWays; way++) {
        set.way[way] = Way();
        set.pos[way] = way;
        set.rank[way] = way;
        set.hit[way] = false;
      }
    }
  controller.reset();
}

UcLookup UcArrays::lookup(uint64_t pc, unsigned end_off, unsigned priv) const {
  UcLookup result;
  const Set &set = sets_[UcKey::bank(pc)][UcKey::set(pc)];
  const uint64_t tag = UcKey::tag(pc);
  const unsigned start = UcKey::start(pc);
  for (unsigned index = 0; index < kWays; index++) {
    const Way &way = set.way[index];
    if (!way.valid || way.second || way.tag != tag || way.start_off != start) continue;
    if (way.priv != priv) {
      result.reason = UcLookup::PRIV;
      continue;
    }
    if (way.end_off < end_off) {
      result.reason = UcLookup::RANGE;
      continue;
    }

    // Refuse a range that ends inside a fused pair
    bool split = false;
    for (const UcWord &word : way.uops)
      if (word.fused() && word.pc_off() <= end_off && word.pc_off() + word.hw_len() - 1 > end_off) split = true;
    if (split) {
      result.reason = UcLookup::FUSED_PAIR;
      continue;
    }

    result.hit = true;
    result.reason = UcLookup::NONE;
    result.way = index;
    result.spill = way.spill && end_off == 15;
    for (const UcWord &word : way.uops)
      if (word.pc_off() <= end_off) result.uops.push_back(word);
    return result;
  }
  return result;
}

void UcArrays::move_to_top(Set &set, unsigned way) {
  const unsigned old = set.pos[way];
  for (unsigned other = 0; other < kWays; other++)
    if (set.pos[other] < old) {
      set.pos[other]++;
      set.hit[other] = false;
    }
  set.pos[way] = 0;
  set.hit[way] = false;
}

void UcArrays::touch(Set &set, unsigned way) {
  const unsigned old = set.rank[way];
  for (unsigned other = 0; other < kWays; other++)
    if (set.rank[other] < old) set.rank[other]++;
  set.rank[way] = 0;
}

void UcArrays::apply_hit(uint64_t pc, unsigned way) {
  Set &set = sets_[UcKey::bank(pc)][UcKey::set(pc)];
  if (set.way[way].two_way) {
    const unsigned second = set.way[way].partner;
    touch(set, second);
    set.hit[second] = true;
  }
  touch(set, way);
  set.hit[way] = true;
}

void UcArrays::invalidate_entry(Set &set, unsigned way) {
  if (!set.way[way].valid) return;
  if (set.way[way].two_way) set.way[set.way[way].partner].valid = false;
  set.way[way].valid = false;
}

unsigned UcArrays::invalidate_line(unsigned ic_set, unsigned ic_way) {
  unsigned count = 0;
  for (unsigned bank = 0; bank < kBanks; bank++) {
    Set &set = sets_[bank][ic_set & 31];
    for (unsigned way = 0; way < kWays; way++) {
      const Way &entry = set.way[way];
      if (entry.valid && entry.line_hi == ((ic_set >> 5) & 1) && entry.ic_way == ic_way) {
        set.way[way].valid = false;
        count++;
      }
    }
  }
  return count;
}

void UcArrays::clear() {
  for (unsigned bank = 0; bank < kBanks; bank++)
    for (unsigned index = 0; index < kSets; index++)
      for (unsigned way = 0; way < kWays; way++) sets_[bank][index].way[way].valid = false;
}

unsigned UcArrays::victim(const Set &set, unsigned excluded_mask, bool coarse_on) const {
  for (unsigned way = 0; way < kWays; way++)
    if (!(excluded_mask >> way & 1) && !set.way[way].valid) return way;

  // Nearest the top at or below the escape point, not hit since it got there
  if (coarse_on) {
    const unsigned escape = controller.escape();
    int best = -1;
    for (unsigned way = 0; way < kWays; way++) {
      if (excluded_mask >> way & 1) continue;
      if (set.pos[way] < escape || set.hit[way]) continue;
      if (best < 0 || set.pos[way] < set.pos[best]) best = int(way);
    }
    if (best >= 0) return unsigned(best);
  }

  // Least recently used of the ways left
  int best = -1;
  for (unsigned way = 0; way < kWays; way++) {
    if (excluded_mask >> way & 1) continue;
    if (best < 0 || set.rank[way] > set.rank[best]) best = int(way);
  }
  return unsigned(best);
}

UcWriteResult UcArrays::write(const UcFill &fill, unsigned priv, bool coarse_on) {
  UcWriteResult result;
  Set &set = sets_[UcKey::bank(fill.pc)][UcKey::set(fill.pc)];
  const uint64_t tag = UcKey::tag(fill.pc);
  const unsigned start = UcKey::start(fill.pc);

  // Invalidate an entry of the same key first
  for (unsigned way = 0; way < kWays; way++) {
    const Way &entry = set.way[way];
    if (entry.valid && !entry.second && entry.tag == tag && entry.start_off == start) {
      invalidate_entry(set, way);
      result.replaced_key = true;
    }
  }

  // Choose the first way and evict it, so that a way it frees counts as
  // invalid for the second choice
  const bool two = fill.count() > kWayUops;
  for (unsigned k = 0; k < (two ? 2u : 1u); k++) {
    result.way[k] = victim(set, k ? 1u << result.way[0] : 0u, coarse_on);
    if (set.way[result.way[k]].valid) {
      result.evicted_valid++;
      invalidate_entry(set, result.way[k]);
    }
  }

  // Write the entry
  for (unsigned k = 0; k < (two ? 2u : 1u); k++) {
    Way &entry = set.way[result.way[k]];
    entry = Way();
    entry.valid = true;
    entry.tag = tag;
    entry.start_off = start;
    entry.end_off = fill.end_off;
    entry.priv = priv;
    entry.spill = fill.spill;
    entry.ic_way = fill.ic_way;
    entry.line_hi = UcKey::line_hi(fill.pc);
    entry.count = fill.count();
    entry.two_way = two;
    entry.second = k == 1;
    entry.partner = two ? result.way[1 - k] : result.way[k];
  }
  set.way[result.way[0]].uops = fill.uops;

  // Fill stack and LRU
  if (two) {
    move_to_top(set, result.way[1]);
    move_to_top(set, result.way[0]);
    touch(set, result.way[1]);
    touch(set, result.way[0]);
  } else {
    move_to_top(set, result.way[0]);
    touch(set, result.way[0]);
  }
  controller.fill();
  return result;
}

unsigned UcArrays::valid_entries() const {
  unsigned count = 0;
  for (unsigned bank = 0; bank < kBanks; bank++)
    for (unsigned index = 0; index < kSets; index++)
      for (unsigned way = 0; way < kWays; way++)
        if (sets_[bank][index].way[way].valid && !sets_[bank][index].way[way].second) count++;
  return count;
}

std::string UcArrays::dump_set(unsigned bank, unsigned index) const {
  const Set &set = sets_[bank][index];
  std::string text = "bank " + std::to_string(bank) + " set " + std::to_string(index) + ":";
  for (unsigned way = 0; way < kWays; way++) {
    const Way &entry = set.way[way];
    char part[96];
    std::snprintf(part, sizeof part, " w%u[%s pos %u rank %u%s]", way,
                  !entry.valid ? "-" : entry.second ? "2nd" : ("s" + std::to_string(entry.start_off)).c_str(),
                  set.pos[way], set.rank[way], set.hit[way] ? " hit" : "");
    text += part;
  }
  return text;
}

// Fill builder

const char *const UcFillBuilder::kLostGroup = "a group was not collected";
const char *const UcFillBuilder::kOverriddenFirst = "first entry overridden after its restart";
const char *const UcFillBuilder::kDroppedCollecting = "dropped by a restart or override while collected";

UcFillBuilder::Outcome UcFillBuilder::accept(const Group &group, bool collecting, UcFill &fill, std::string &reason) {
  if (!active_ || group.ftq_idx != idx_) {
    if (active_) abandoned++;
    active_ = true;
    idx_ = group.ftq_idx;
    block_ = UcKey::block(group.pc);
    way_ = group.way;
    uops_.clear();
    poisoned_ = false;
    silenced_ = false;
    quiet_ = false;
    first_ = group.first;
  }
  if (!collecting) poisoned_ = true;
  if (overridden(group.ftq_idx, group.first)) silenced_ = true;
  uops_.insert(uops_.end(), group.uops.begin(), group.uops.end());
  if (!group.entry_done) return NONE;
  active_ = false;
  if (silenced_) {
    reason = kOverriddenFirst;
    return REJECTED;
  }
  if (poisoned_) {
    reason = quiet_ ? kDroppedCollecting : kLostGroup;
    return REJECTED;
  }
  return finish(block_, way_, uops_, group.end_off, fill, reason);
}

UcFillBuilder::Outcome UcFillBuilder::finish(uint64_t block, unsigned ic_way, const std::vector<UcWord> &uops,
                                             unsigned end_off, UcFill &fill, std::string &reason) {
  fill = UcFill();
  for (const UcWord &word : uops)
    if (word.pc_off() <= end_off) fill.uops.push_back(word);
  if (fill.uops.empty()) {
    reason = "no micro-op";
    return REJECTED;
  }
  if (fill.uops.size() > UcArrays::kEntryUops) {
    reason = "more than twelve micro-ops";
    return REJECTED;
  }
  for (const UcWord &word : fill.uops)
    if (word.exc()) {
      reason = "exception tag";
      return REJECTED;
    }
  const UcWord &last = fill.uops.back();
  if (last.fused() && last.pc_off() + last.hw_len() - 1 > end_off) {
    reason = "last fused pair ends past the end offset";
    return REJECTED;
  }
  const bool crosses = last.pc_off() + last.hw_len() > 16;
  if (crosses && UcKey::bank(block)) {
    reason = "last instruction crosses into another line";
    return REJECTED;
  }
  fill.spill = crosses;
  fill.pc = block | (uint64_t(fill.uops.front().pc_off()) << 1);
  fill.end_off = end_off;
  fill.ic_way = ic_way;
  return COMPLETE;
}

// Decoder comparison

std::string uc_decode_mismatch(const UcOffer &offer, uint16_t (*halfword)(unsigned index, void *context),
                               void *context, unsigned *last_halfword) {
  auto fetch = [&](unsigned offset, unsigned &length) {
    uint32_t raw = halfword(offset, context);
    length = 1;
    if ((raw & 3) == 3) {
      raw |= uint32_t(halfword(offset + 1, context)) << 16;
      length = 2;
    }
    return raw;
  };
  unsigned offset = UcKey::start(offer.pc);
  size_t index = 0;
  if (last_halfword) *last_halfword = offset;
  while (index < offer.uops.size()) {
    if (offset > 15) return "micro-ops left after the block end";
    unsigned length = 0;
    const uint32_t raw = fetch(offset, length);
    Uop expected[2];
    const int count = decode_inst(raw, offset, expected);
    const unsigned next = offset + length;
    if (count == 1 && fusible_head(raw) && next <= 15) {
      unsigned next_length = 0;
      const uint32_t next_raw = fetch(next, next_length);
      Uop fused;
      if (next + next_length <= 16 && try_fuse(raw, next_raw, offset, &fused) &&
          (next <= offer.end_off || offer.uops[index].fused())) {
        expected[0] = fused;
        length += next_length;
      }
    }
    for (int k = 0; k < count; k++, index++) {
      if (index >= offer.uops.size())
        return "entry ends inside the instruction at offset " + std::to_string(offset);
      const Uop seen = offer.uops[index].uop();
      if (seen != expected[k])
        return "micro-op " + std::to_string(index) + "\n      expected " + expected[k].str() + "\n      seen     " +
               seen.str();
    }
    offset += length;
    if (last_halfword) *last_halfword = offset;
  }
  return "";
}

// Trace follower

void UcFollower::reset() {
  arrays.reset();
  buffer_.clear();
  builder_.abort();
  builder_.forget_override();
  offers_.clear();
  prev_valid_ = false;
  prev_offer_ = false;
  staged_valid_ = false;
  hold_ = HOLD_NONE;
  message_.clear();
}

bool UcFollower::fail(const std::string &text) {
  if (message_.empty()) message_ = "micro-op cache, cycle " + std::to_string(cycle) + ": " + text;
  return false;
}

// Compare the entries offered to the queue with what their lookups read
bool UcFollower::check_offers(const UcCycle &c) {
  if (!c.uq_valid) {
    prev_offer_ = false;
    return true;
  }
  if (c.uq_valid == 2) return fail("uc_uq_valid bit 1 without bit 0");
  const unsigned entries = c.uq_valid == 3 ? 2 : 1;

  // Split the lanes between the entries
  std::vector<UcWord> lanes[2];
  bool gap = false;
  for (unsigned lane = 0; lane < 16; lane++) {
    const bool valid = c.uq_uop_valid >> lane & 1;
    if (!valid) {
      gap = true;
      continue;
    }
    if (gap) return fail("uc_uq_uop_valid not contiguous from lane 0");
    const unsigned entry = c.uq_uop_ent >> lane & 1;
    if (entry >= entries) return fail("lane " + std::to_string(lane) + " names entry 1, which is not offered");
    if (entry == 0 && !lanes[1].empty()) return fail("entry 0's micro-ops after entry 1's");
    lanes[entry].push_back(c.uq_uop[lane]);
  }

  // Match against the hits not yet taken, in order
  const bool fresh = !prev_offer_ || prev_.uq_take || prev_.rs_valid || prev_.ovr_valid ||
                     prev_.uq_valid != c.uq_valid || prev_.uq_idx[0] != c.uq_idx[0] ||
                     prev_.uq_uop_valid != c.uq_uop_valid;
  size_t position = 0;
  for (unsigned entry = 0; entry < entries; entry++) {
    while (position < offers_.size() && offers_[position].optional &&
           (offers_[position].offer.ftq_idx != c.uq_idx[entry] || offers_[position].offer.pc != c.uq_pc[entry]))
      offers_.erase(offers_.begin() + long(position));
    if (position >= offers_.size())
      return fail("entry " + std::to_string(c.uq_idx[entry]) + " at " + uc_hex(c.uq_pc[entry]) +
                  " offered without a hit waiting for the queue");
    const UcOffer &expect = offers_[position].offer;
    if (expect.ftq_idx != c.uq_idx[entry] || expect.pc != c.uq_pc[entry])
      return fail("offered entry " + std::to_string(c.uq_idx[entry]) + " at " + uc_hex(c.uq_pc[entry]) +
                  ", expected entry " + std::to_string(expect.ftq_idx) + " at " + uc_hex(expect.pc));
    if (lanes[entry].size() != expect.uops.size())
      return fail("entry " + std::to_string(expect.ftq_idx) + " at " + uc_hex(expect.pc) + " offered with " +
                  std::to_string(lanes[entry].size()) + " micro-ops, expected " + std::to_string(expect.uops.size()));
    for (size_t k = 0; k < expect.uops.size(); k++)
      if (lanes[entry][k] != expect.uops[k])
        return fail("entry " + std::to_string(expect.ftq_idx) + " micro-op " + std::to_string(k) +
                    "\n      expected " + expect.uops[k].uop().str() + "\n      seen     " +
                    lanes[entry][k].uop().str());
    if (fresh) {
      new_offers.push_back(expect);
      counts.offers++;
      counts.offered_uops += expect.uops.size();
    }
    position++;
  }
  if (entries == 2 && c.uq_idx[1] != ((c.uq_idx[0] + 1) & 63))
    return fail("pair offered with entries " + std::to_string(c.uq_idx[0]) + " and " + std::to_string(c.uq_idx[1]));
  if (fresh && entries == 2) counts.pair_offers++;
  if (!fresh) counts.held_offers++;
  if (c.uq_take) offers_.erase(offers_.begin(), offers_.begin() + long(position));
  prev_offer_ = true;
  return true;
}

bool UcFollower::step(const UcCycle &c) {
  new_offers.clear();
  cycle++;
  if (trace)
    std::printf("  uc %llu: rst_n %d rs %d/%d/%u ovr %d lk %u/%u hit %u offer %u take %d dec %d/%d idx %u done %d "
                "fill %d %s drop %d inv %d waiting %zu staged %d\n",
                (unsigned long long)cycle, c.rst_n, c.rs_valid, c.rs_flush, c.rs_flush_kind, c.ovr_valid,
                c.fetch_valid, c.fetch_ready, c.lk_hit & c.lk_valid, c.uq_valid, c.uq_take, c.dec_valid, c.dec_take,
                c.dec_idx, c.dec_entry_done, c.fill_valid, uc_hex(c.fill_pc).c_str(), c.fill_drop, c.inv_valid,
                buffer_.size(), staged_valid_);
  if (!message_.empty()) return false;

  // Reset: no lookup is accepted, and the state returns to its reset values.
  // Registered outputs may still show the cycle before reset.
  if (!c.rst_n) {
    if (c.fetch_ready) return fail("uc_fetch_ready high in reset");
    if (prev_valid_) counts.resets++;
    const uint64_t keep = cycle;
    reset();
    cycle = keep;
    return true;
  }

  // STATUS shows the controller as it was a cycle earlier: a fill's effect
  // appears in the second cycle after its write
  const UcEscapeController &control = arrays.controller;
  const bool built = arrays.config_.coarse_built;
  const unsigned status = built ? (control.escape() | (control.training() ? 8u : 0u) | (control.epoch() << 8)) : 0;
  const unsigned seen_status = c.st_escape | (c.st_train ? 8u : 0u) | (c.st_epoch << 8);
  const unsigned expected_status = prev_valid_ ? prev_status_ : status;
  if (seen_status != expected_status) {
    char text[160];
    std::snprintf(text, sizeof text, "STATUS escape %u train %u epoch %u, expected %u %u %u", c.st_escape,
                  unsigned(c.st_train), c.st_epoch, expected_status & 7, expected_status >> 3 & 1,
                  expected_status >> 8);
    return fail(text);
  }
  prev_status_ = status;

  // Lookups taken in the previous cycle reach their compare now. Lookup 1 of
  // the block after lookup 0's, with key start 0, is compared with key start 1
  // when lookup 0 hits with spill.
  if (c.lk_valid == 2) return fail("uc_lk_valid bit 1 without bit 0");
  bool spill0 = false;
  if (c.lk_valid & 1) {
    const UcLookup first = arrays.lookup(c.lk_pc[0], c.lk_end[0], c.lk_priv);
    spill0 = first.hit && first.spill;
  }
  for (unsigned port = 0; port < 2; port++) {
    const bool compared = c.lk_valid >> port & 1;
    const bool taken = prev_valid_ && (prev_.fetch_valid >> port & 1) && prev_.fetch_ready;
    const bool killed = prev_valid_ && (prev_.rs_valid || prev_.ovr_valid);
    if (taken && !killed && !compared)
      return fail("lookup " + std::to_string(port) + " taken in the previous cycle reached no compare");
    if (compared && !taken) return fail("uc_lk_valid bit " + std::to_string(port) + " without a lookup taken");
    if (!compared) continue;
    uint64_t key = prev_.fetch_pc[port];
    if (port == 1 && UcKey::start(key) == 0 && UcKey::block(key) == UcKey::block(prev_.fetch_pc[0]) + 32 && spill0) {
      key |= 2;
      counts.spill_keys++;
    }
    if (!killed && c.lk_priv != prev_.cur_priv)
      return fail("uc_lk_priv " + std::to_string(c.lk_priv) + " differs from cur_priv " +
                  std::to_string(prev_.cur_priv) + " of the lookup cycle");
    if (c.lk_pc[port] != key || c.lk_end[port] != prev_.fetch_end[port])
      return fail("lookup " + std::to_string(port) + " compared " + uc_hex(c.lk_pc[port]) + " end " +
                  std::to_string(c.lk_end[port]) + ", expected " + uc_hex(key) + " end " +
                  std::to_string(prev_.fetch_end[port]));
  }
  for (unsigned port = 0; port < 2; port++)
    if ((c.fetch_hit >> port & 1) != ((c.lk_valid >> port & 1) && (c.lk_hit >> port & 1)))
      return fail("uc_fetch_hit bit " + std::to_string(port) + " differs from uc_lk_hit");

  // A first lookup is never held off
  if ((c.fetch_valid & 1) && c.fetch_first) {
    counts.first_lookups++;
    if (!c.fetch_ready) return fail("uc_fetch_ready low for a first lookup after a restart");
  }

  // Offers of this cycle, before this cycle's hits join them
  if (!check_offers(c)) return false;

  // Lookups see the entries as all earlier cycles left them
  UcLookup results[2];
  unsigned hits = 0;
  for (unsigned port = 0; port < 2; port++) {
    if (!(c.lk_valid >> port & 1)) continue;
    UcLookup &result = results[port];
    result = arrays.lookup(c.lk_pc[port], c.lk_end[port], c.lk_priv);
    counts.lookups++;
    const std::string what = "lookup " + std::to_string(port) + " of " + uc_hex(c.lk_pc[port]) + " end " +
                             std::to_string(c.lk_end[port]) + " priv " + std::to_string(c.lk_priv);
    const bool seen = c.lk_hit >> port & 1;
    if (seen != result.hit)
      return fail(what + ": design " + (seen ? "hit" : "missed") + ", model " + (result.hit ? "hit" : "missed") +
                  "\n      " + arrays.dump_set(UcKey::bank(c.lk_pc[port]), UcKey::set(c.lk_pc[port])));
    switch (result.reason) {
      case UcLookup::NO_KEY: counts.miss_key++; break;
      case UcLookup::PRIV: counts.miss_priv++; break;
      case UcLookup::RANGE: counts.miss_range++; break;
      case UcLookup::FUSED_PAIR: counts.miss_fused++; break;
      case UcLookup::NONE: break;
    }
    if (!result.hit) continue;
    hits++;
    if (c.lk_way[port] != result.way)
      return fail(what + ": hit way " + std::to_string(c.lk_way[port]) + ", model way " + std::to_string(result.way));
    if ((c.fetch_spill >> port & 1) != result.spill)
      return fail(what + ": uc_fetch_spill " + std::to_string(c.fetch_spill >> port & 1) + ", model " +
                  std::to_string(result.spill));
    if (c.rs_valid) continue;
    Expected expected;
    expected.offer.ftq_idx = prev_.fetch_idx[port];
    expected.offer.pc = c.lk_pc[port];
    expected.offer.end_off = c.lk_end[port];
    expected.offer.priv = c.lk_priv;
    expected.offer.uops = result.uops;
    expected.optional = prev_.rs_valid || prev_.ovr_valid || c.ovr_valid;
    offers_.push_back(expected);
  }
  if (c.lk_valid == 3) {
    counts.dual_lookups++;
    if (UcKey::block(c.lk_pc[0]) == UcKey::block(c.lk_pc[1])) counts.same_block_lookups++;
    else if (UcKey::bank(c.lk_pc[0]) == UcKey::bank(c.lk_pc[1]))
      return fail("two lookups of one bank and different blocks in one cycle");
  }
  for (unsigned port = 0; port < 2; port++)
    if (results[port].hit) arrays.apply_hit(c.lk_pc[port], results[port].way);
  counts.hits += hits;
  arrays.controller.hits(hits);

  bool drop_expected = false, drop_allowed = false;

  // A notice drops its line's fills in the cycle in which it is presented
  if (c.inv_valid) {
    counts.inval_notices++;
    for (auto it = buffer_.begin(); it != buffer_.end();) {
      if (on_line(it->fill, c.inv_set, c.inv_way)) {
        it = buffer_.erase(it);
        drop_expected = true;
        counts.dropped_inval++;
      } else {
        ++it;
      }
    }
    if (builder_.on_line(c.inv_set, c.inv_way)) {
      builder_.poison();
      drop_allowed = true;
    }
  }

  // Fill written at the end of this cycle
  const bool clear = c.rs_valid && c.rs_flush && (c.rs_flush_kind == 1 || c.rs_flush_kind == 2);
  if (c.fill_valid) {
    if (clear) return fail("fill written in the cycle of a clear");
    if (hold_ != HOLD_NONE)
      return fail(std::string("fill written ") +
                  (hold_ == HOLD_LAST ? "in the cycle after the first lookup after a restart"
                                      : "after a restart before the cycle after its next lookup"));
    auto match = buffer_.end();
    for (auto it = buffer_.begin(); it != buffer_.end(); ++it)
      if (it->fill.pc == c.fill_pc) {
        match = it;
        break;
      }
    const std::string what = "fill of " + uc_hex(c.fill_pc) + " end " + std::to_string(c.fill_end) + " count " +
                             std::to_string(c.fill_count);
    if (match == buffer_.end()) {
      std::string held;
      for (const Pending &pending : buffer_)
        held += " " + uc_hex(pending.fill.pc) + "/" + std::to_string(pending.fill.end_off) + "/" +
                std::to_string(pending.fill.count());
      return fail(what + " written, but the model holds no complete fill of that key (it holds" +
                  (held.empty() ? std::string(" none") : held) + ")");
    }
    const UcFill &fill = match->fill;
    if (fill.end_off != c.fill_end || fill.count() != c.fill_count || fill.ic_way != c.fill_ic_way)
      return fail(what + " ic_way " + std::to_string(c.fill_ic_way) + ": model end " + std::to_string(fill.end_off) +
                  " count " + std::to_string(fill.count()) + " ic_way " + std::to_string(fill.ic_way));
    if (c.fill_priv != match->priv)
      return fail(what + ": privilege " + std::to_string(c.fill_priv) + ", model " + std::to_string(match->priv) +
                  " (cur_priv when it became complete)");
    for (unsigned port = 0; port < 2; port++)
      if ((c.fetch_valid >> port & 1) && c.fetch_ready && UcKey::bank(c.fetch_pc[port]) == UcKey::bank(fill.pc))
        return fail(what + " in a cycle in which lookup " + std::to_string(port) + " of its bank is taken");
    const bool coarse_on = arrays.config_.coarse_built && !c.ctrl_coarse_dis;
    const unsigned bank = UcKey::bank(fill.pc), index = UcKey::set(fill.pc);
    const std::string before = arrays.dump_set(bank, index);
    const unsigned escape_now = arrays.controller.escape();
    const UcWriteResult written = arrays.write(fill, match->priv, coarse_on);
    const bool two = fill.count() > UcArrays::kWayUops;
    if (c.fill_way[0] != written.way[0] || (two && c.fill_way[1] != written.way[1]))
      return fail(what + ": ways " + std::to_string(c.fill_way[0]) + (two ? "," + std::to_string(c.fill_way[1]) : "") +
                  ", model " + std::to_string(written.way[0]) + (two ? "," + std::to_string(written.way[1]) : "") +
                  " (escape point " + std::to_string(escape_now) + (coarse_on ? "" : ", plain LRU") + ")\n      " +
                  before);
    counts.fills++;
    if (match->kept) counts.kept_written++;
    counts.escape_seen[escape_now]++;
    if (two) counts.two_way_fills++;
    if (fill.spill) counts.spill_fills++;
    if (written.replaced_key) counts.replaced_keys++;
    counts.evictions += written.evicted_valid;
    const uint64_t wait = cycle - match->done_cycle;
    if (wait > counts.max_fill_wait) counts.max_fill_wait = wait;
    buffer_.erase(match);
  }

  // The notice of the previous cycle takes effect after this cycle's fill,
  // whose ways were chosen from the entries as they were before this cycle
  if (prev_valid_ && prev_.inv_valid) counts.inval_ways += arrays.invalidate_line(prev_.inv_set, prev_.inv_way);

  // A fill completes in the cycle after its last group and finds room when a
  // slot is free after the fills that leave the buffer in this cycle
  if (staged_valid_) {
    staged_valid_ = false;
    if (c.inv_valid && on_line(staged_, c.inv_set, c.inv_way)) {
      drop_expected = true;
      counts.dropped_inval++;
    } else if (buffer_.size() >= 4) {
      drop_expected = true;
      counts.dropped_full++;
    } else {
      buffer_.push_back(Pending{staged_, cycle, c.cur_priv, 0, false});
    }
  }

  // A restart drops only the fill still being collected, which the groups of
  // earlier cycles started, and an override drops it only when its entry is
  // the overridden one or younger. The first override after a restart is
  // kept before this cycle's group, which is lost already when it is of the
  // first entry that the override names.
  if (c.ovr_valid && !c.rs_valid) builder_.note_override(c.ovr_idx);
  if (c.rs_valid) {
    if (builder_.active()) counts.dropped_collecting++;
    builder_.restart();
  } else if (c.ovr_valid && builder_.active()) {
    if (builder_.collecting_overridden()) {
      builder_.silence();
    } else if (!UcFillBuilder::older(builder_.collecting_index(), c.ovr_idx)) {
      builder_.drop_collecting();
      counts.dropped_collecting++;
    } else {
      counts.kept_collecting++;
    }
  }

  // Decode-path group into the fill buffer. A group taken with rs_valid is
  // ignored, and one taken in an override's cycle is lost, as for CTRL bit 0,
  // unless its entry is older than the overridden one.
  if (c.dec_valid && c.dec_take && !c.rs_valid) {
    UcFillBuilder::Group group;
    group.ftq_idx = c.dec_idx;
    group.pc = c.dec_pc;
    group.entry_done = c.dec_entry_done;
    group.first = c.dec_first;
    group.way = c.dec_way;
    group.end_off = c.align_end;
    for (unsigned lane = 0; lane < 8; lane++)
      if (c.dec_uop_valid >> lane & 1) group.uops.push_back(c.dec_uop[lane]);
    UcFill fill;
    std::string reason;
    bool notice_hits = c.inv_valid && builder_.starts_new(c.dec_idx) &&
                       ((UcKey::block(c.dec_pc) >> 6) & 63) == c.inv_set && c.dec_way == c.inv_way;

    // A group marked as read before its line's eviction counts as a group of
    // a notice's line
    if (c.dec_evicted) {
      notice_hits = true;
      counts.evicted_groups++;
    }
    if (notice_hits) drop_allowed = true;
    const bool spoiled = c.ovr_valid && !UcFillBuilder::older(c.dec_idx, c.ovr_idx);
    if (c.ovr_valid && !spoiled) counts.kept_older_groups++;
    const bool collecting = !c.ctrl_uc_dis && !notice_hits && !spoiled;
    const UcFillBuilder::Outcome outcome = builder_.accept(group, collecting, fill, reason);
    if (outcome == UcFillBuilder::REJECTED) {
      counts.rejected++;
      // An entry that lost a group to CTRL bit 0, a notice or an override's
      // cycle is dropped. An entry dropped while collected and a first entry
      // overridden after its restart raise no drop.
      if (reason == UcFillBuilder::kLostGroup) drop_allowed = true;
      if (reason == UcFillBuilder::kOverriddenFirst) counts.lost_first_override++;
    }
    if (outcome == UcFillBuilder::COMPLETE) {
      if (c.inv_valid && on_line(fill, c.inv_set, c.inv_way)) {
        drop_allowed = true;
        counts.dropped_inval++;
      } else {
        staged_ = fill;
        staged_valid_ = true;
      }
    }
  }

  // Complete fills stay over a restart or override, and a clear drops them
  if (c.rs_valid) {
    counts.restarts++;
    if (clear) {
      if (!buffer_.empty()) drop_expected = true;
      counts.dropped_clear += buffer_.size();
      buffer_.clear();
      arrays.clear();
      counts.clears++;
    } else {
      counts.kept_restart += buffer_.size();
    }
    for (Pending &pending : buffer_) {
      pending.kept = true;
      pending.allowance += kRestartAllowance;
    }
    offers_.clear();
  }
  if (c.ovr_valid) {
    counts.overrides++;
    if (!c.rs_valid) {
      counts.kept_override += buffer_.size();
      for (Pending &pending : buffer_) pending.kept = true;
    }
    for (Expected &expected : offers_) expected.optional = true;
  }
  if (drop_expected && !c.fill_drop) return fail("a complete fill was dropped, but uc_fill_drop is low");
  if (c.fill_drop && !drop_expected && !drop_allowed)
    return fail("uc_fill_drop high, but the model dropped no fill");

  // Hold fills from a restart to the cycle after the next lookup, and
  // excuse those cycles from the bound
  if (c.rs_valid) {
    hold_ = HOLD_TO_LOOKUP;
  } else if (hold_ == HOLD_TO_LOOKUP && (c.fetch_valid & 1)) {
    hold_ = HOLD_LAST;
  } else if (hold_ == HOLD_LAST) {
    hold_ = HOLD_NONE;
  }
  if (c.rs_valid || hold_ != HOLD_NONE)
    for (Pending &pending : buffer_) pending.allowance++;

  // Every waiting fill is written within the bound
  for (const Pending &pending : buffer_)
    if (cycle - pending.done_cycle > fill_wait_limit + pending.allowance)
      return fail("fill of " + uc_hex(pending.fill.pc) + " complete in cycle " + std::to_string(pending.done_cycle) +
                  " still waits after " + std::to_string(fill_wait_limit + pending.allowance) + " cycles (" +
                  std::to_string(pending.allowance) + " for restarts)");

  prev_ = c;
  prev_valid_ = true;
  return true;
}

std::string UcFollower::summary() const {
  char text[800];
  std::snprintf(text, sizeof text,
                "%llu lookups, %llu hits, misses by key %llu, priv %llu, range %llu, fused pair %llu; "
                "%llu fills (%llu two-way, %llu kept over a restart or override), %llu rejected (%llu of an "
                "overridden first entry), dropped %llu full, %llu clear, %llu invalidation, %llu while collected; "
                "kept %llu over restarts, %llu over overrides, %llu collected at an override of a younger entry, "
                "%llu groups of an older entry in an override's cycle; %llu entries offered, %llu micro-ops",
                (unsigned long long)counts.lookups, (unsigned long long)counts.hits,
                (unsigned long long)counts.miss_key, (unsigned long long)counts.miss_priv,
                (unsigned long long)counts.miss_range, (unsigned long long)counts.miss_fused,
                (unsigned long long)counts.fills, (unsigned long long)counts.two_way_fills,
                (unsigned long long)counts.kept_written, (unsigned long long)counts.rejected,
                (unsigned long long)counts.lost_first_override, (unsigned long long)counts.dropped_full,
                (unsigned long long)counts.dropped_clear, (unsigned long long)counts.dropped_inval,
                (unsigned long long)counts.dropped_collecting, (unsigned long long)counts.kept_restart,
                (unsigned long long)counts.kept_override, (unsigned long long)counts.kept_collecting,
                (unsigned long long)counts.kept_older_groups, (unsigned long long)counts.offers,
                (unsigned long long)counts.offered_uops);
  return text;
}

}  // namespace afref
