// Micro-op cache model self-check

#include <cstdio>
#include <string>
#include <vector>

#include "ref_uc.h"

using namespace afref;

static unsigned g_passed = 0, g_failed = 0;

static void expect(bool condition, const std::string &what) {
  if (condition) {
    g_passed++;
  } else {
    g_failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

static UcWord word(unsigned pc_off, unsigned hw_len, bool fused = false, unsigned exc = 0, uint32_t inst = 0x13) {
  Uop uop;
  uop.inst = inst;
  uop.pc_off = pc_off;
  uop.hw_len = hw_len;
  uop.fused = fused;
  uop.last = true;
  uop.exc = exc;
  UcWord result;
  uop.pack(result.w);
  return result;
}

// One 2-halfword instruction at each listed offset
static UcFill fill_of(uint64_t block, std::vector<unsigned> offsets, unsigned end_off, unsigned ic_way = 0) {
  std::vector<UcWord> uops;
  for (unsigned offset : offsets) uops.push_back(word(offset, 2, false, 0, 0x13 + (offset << 7)));
  UcFill fill;
  std::string reason;
  UcFillBuilder::finish(block, ic_way, uops, end_off, fill, reason);
  return fill;
}

static UcConfig config_of(bool coarse, unsigned epoch_fills, unsigned hold_epochs) {
  UcConfig config;
  config.coarse_built = coarse;
  config.epoch_fills = epoch_fills;
  config.hold_epochs = hold_epochs;
  return config;
}

// Keys of one set: same bank and set, tags 1 to n
static uint64_t block_of(unsigned tag, unsigned set = 3, unsigned bank = 0) {
  return (uint64_t(tag) << 11) | (uint64_t(set) << 6) | (uint64_t(bank) << 5);
}

static void check_lookup_rules() {
  std::printf("== lookup rules\n");
  UcArrays arrays(config_of(true, 256, 8));
  const uint64_t block = block_of(6);

  // Instructions at 2, 4, a fused pair at 6 and 7, and one at 8, end offset 9
  std::vector<UcWord> uops = {word(2, 2), word(4, 2), word(6, 2, true), word(8, 2)};
  UcFill fill;
  std::string reason;
  expect(UcFillBuilder::finish(block, 1, uops, 9, fill, reason) == UcFillBuilder::COMPLETE, "fill accepted");
  expect(fill.pc == (block | 4) && fill.end_off == 9 && fill.count() == 4 && !fill.spill, "fill key and fields");
  arrays.write(fill, 1, true);

  UcLookup hit = arrays.lookup(block | 4, 9, 1);
  expect(hit.hit && hit.way == 0 && hit.uops.size() == 4, "full range hits with four micro-ops");
  hit = arrays.lookup(block | 4, 5, 1);
  expect(hit.hit && hit.uops.size() == 2, "end 5 hits with two micro-ops");
  hit = arrays.lookup(block | 4, 6, 1);
  expect(!hit.hit && hit.reason == UcLookup::FUSED_PAIR, "end 6 inside the fused pair misses");
  hit = arrays.lookup(block | 4, 7, 1);
  expect(hit.hit && hit.uops.size() == 3, "end 7 after the fused pair hits with three");
  hit = arrays.lookup(block | 4, 10, 1);
  expect(!hit.hit && hit.reason == UcLookup::RANGE, "end above end_off misses");
  hit = arrays.lookup(block | 4, 9, 3);
  expect(!hit.hit && hit.reason == UcLookup::PRIV, "other privilege misses");
  hit = arrays.lookup(block | 6, 9, 1);
  expect(!hit.hit && hit.reason == UcLookup::NO_KEY, "other start offset misses");
  hit = arrays.lookup(block_of(8) | 4, 9, 1);
  expect(!hit.hit, "other tag misses");

  // Spill is reported only for a requested end of 15
  UcArrays spilling(config_of(true, 256, 8));
  std::vector<UcWord> straddle = {word(11, 2), word(13, 2), word(15, 2)};
  expect(UcFillBuilder::finish(block, 0, straddle, 15, fill, reason) == UcFillBuilder::COMPLETE && fill.spill,
         "straddling fill spills");
  spilling.write(fill, 1, true);
  expect(spilling.lookup(block | 22, 15, 1).spill, "end 15 reports spill");
  hit = spilling.lookup(block | 22, 13, 1);
  expect(hit.hit && !hit.spill && hit.uops.size() == 2, "end 13 hits without spill");

  // The notice names the line (set bits 4:0, line_hi, way)
  expect(arrays.invalidate_line(3 | 32, 1) == 0, "notice of the other line_hi leaves the entry");
  expect(arrays.invalidate_line(3, 2) == 0, "notice of another way leaves the entry");
  expect(arrays.invalidate_line(3, 1) == 1, "notice of the line invalidates the entry");
  expect(!arrays.lookup(block | 4, 9, 1).hit, "invalidated entry misses");
}

static void check_fill_rules() {
  std::printf("== fill rules\n");
  const uint64_t even = block_of(9, 4, 0), odd = block_of(9, 4, 1);
  UcFill fill;
  std::string reason;

  std::vector<UcWord> uops = {word(3, 2), word(5, 2), word(7, 1)};
  expect(UcFillBuilder::finish(even, 0, uops, 5, fill, reason) == UcFillBuilder::COMPLETE && fill.count() == 2,
         "micro-ops above the end are cut");
  expect(UcFillBuilder::finish(even, 0, uops, 2, fill, reason) == UcFillBuilder::REJECTED, "nothing left is rejected");

  std::vector<UcWord> many;
  for (unsigned k = 0; k < 13; k++) many.push_back(word(k, 1));
  expect(UcFillBuilder::finish(even, 0, many, 15, fill, reason) == UcFillBuilder::REJECTED, "thirteen are rejected");
  expect(UcFillBuilder::finish(even, 0, many, 11, fill, reason) == UcFillBuilder::COMPLETE && fill.count() == 12,
         "twelve after the cut are kept");

  std::vector<UcWord> faulty = {word(0, 2), word(2, 2, false, 1)};
  expect(UcFillBuilder::finish(even, 0, faulty, 15, fill, reason) == UcFillBuilder::REJECTED,
         "exception tag is rejected");
  expect(UcFillBuilder::finish(even, 0, faulty, 1, fill, reason) == UcFillBuilder::COMPLETE,
         "exception tag beyond the cut is not part of the fill");

  std::vector<UcWord> fused_last = {word(0, 2), word(2, 3, true)};
  expect(UcFillBuilder::finish(even, 0, fused_last, 3, fill, reason) == UcFillBuilder::REJECTED,
         "fused pair past the end is rejected");
  expect(UcFillBuilder::finish(even, 0, fused_last, 4, fill, reason) == UcFillBuilder::COMPLETE,
         "fused pair inside the end is kept");

  std::vector<UcWord> straddle = {word(13, 2), word(15, 2)};
  expect(UcFillBuilder::finish(even, 0, straddle, 15, fill, reason) == UcFillBuilder::COMPLETE && fill.spill,
         "straddler of an even block spills");
  expect(UcFillBuilder::finish(odd, 0, straddle, 15, fill, reason) == UcFillBuilder::REJECTED,
         "straddler of an odd block is rejected");
  std::vector<UcWord> end15 = {word(13, 2), word(15, 1)};
  expect(UcFillBuilder::finish(odd, 0, end15, 15, fill, reason) == UcFillBuilder::COMPLETE && !fill.spill,
         "16-bit instruction at 15 does not spill");

  // Groups of one entry, and a group of the next entry
  UcFillBuilder builder;
  UcFillBuilder::Group group;
  group.ftq_idx = 7;
  group.pc = even | 6;
  group.uops = {word(3, 2), word(5, 2)};
  group.end_off = 15;
  expect(builder.accept(group, true, fill, reason) == UcFillBuilder::NONE, "first group waits for entry_done");
  group.pc = even + 32;
  group.uops = {word(15, 2)};
  group.entry_done = true;
  expect(builder.accept(group, true, fill, reason) == UcFillBuilder::COMPLETE && fill.count() == 3 &&
             fill.pc == (even | 6) && fill.spill,
         "tail group completes the entry in its own block");
  group.ftq_idx = 8;
  group.uops = {word(1, 2)};
  expect(builder.accept(group, false, fill, reason) == UcFillBuilder::REJECTED, "group while disabled is not filled");
}

static void check_replacement() {
  std::printf("== replacement\n");
  UcArrays arrays(config_of(true, 1024, 8));
  for (unsigned tag = 1; tag <= 8; tag++) {
    const UcWriteResult written = arrays.write(fill_of(block_of(tag), {0}, 0), 3, true);
    expect(written.way[0] == tag - 1, "empty set fills the lowest invalid way " + std::to_string(tag - 1));
  }
  const UcArrays::Set &set = arrays.set(0, 3);
  bool stack_ok = true;
  for (unsigned way = 0; way < 8; way++) stack_ok &= set.pos[way] == 7 - way && set.rank[way] == 7 - way;
  expect(stack_ok, "after eight fills way 7 is on top and MRU");

  // A hit on way 3 sets its hit bit and makes it MRU
  const UcLookup hit = arrays.lookup(block_of(4), 0, 3);
  expect(hit.hit && hit.way == 3, "tag 4 hits way 3");
  arrays.apply_hit(block_of(4), 3);
  expect(set.hit[3] && set.rank[3] == 0 && set.rank[7] == 1 && set.rank[0] == 7, "hit touches way 3");

  // Escape point 0 takes the top of the stack, way 7
  expect(arrays.victim(set, 0, true) == 7, "escape 0 victim is way 7");
  expect(arrays.victim(set, 0, false) == 0, "plain LRU victim is way 0");
  expect(arrays.victim(set, 1, false) == 1, "LRU with way 0 excluded is way 1");

  // Eight fills at two fills per epoch leave position 4 under training. Positions
  // 4 to 7 hold ways 3, 2, 1, 0, and way 3 has hit, so way 2 is the victim
  UcArrays four(config_of(true, 2, 8));
  for (unsigned tag = 1; tag <= 8; tag++) four.write(fill_of(block_of(tag), {0}, 0), 3, true);
  expect(four.controller.training() && four.controller.escape() == 4, "escape point 4 after four epochs");
  four.apply_hit(block_of(4), 3);
  expect(four.victim(four.set(0, 3), 0, true) == 2, "escape 4 skips way 3 (hit) and takes way 2");
  expect(four.victim(four.set(0, 3), 1u << 2, true) == 1, "with way 2 excluded the next is way 1");
  const UcArrays::Set copy = four.set(0, 3);

  // Moving to the top clears the hit bits of the ways that move down
  UcArrays::Set moved = copy;
  UcArrays::move_to_top(moved, 0);
  expect(moved.pos[0] == 0 && moved.pos[7] == 1 && !moved.hit[3] && moved.pos[3] == 5,
         "moving way 0 to the top pushes the others down and clears way 3's hit bit");

  // A hit on a way below the moved way keeps its bit
  UcArrays::Set kept = copy;
  UcArrays::move_to_top(kept, 5);
  expect(kept.hit[3] && kept.pos[3] == 4, "ways below the moved way keep position and hit bit");
}

static void check_two_way() {
  std::printf("== two-way entries\n");
  UcArrays arrays(config_of(false, 256, 8));
  std::vector<unsigned> offsets = {0, 1, 2, 3, 4, 5, 6, 7, 8};
  const UcWriteResult written = arrays.write(fill_of(block_of(1), offsets, 15), 3, false);
  const UcArrays::Set &set = arrays.set(0, 3);
  expect(written.way[0] == 0 && written.way[1] == 1, "nine micro-ops take ways 0 and 1");
  expect(set.pos[0] == 0 && set.pos[1] == 1 && set.rank[0] == 0 && set.rank[1] == 1,
         "first way ends on top and MRU, second below it");
  const UcLookup hit = arrays.lookup(block_of(1), 15, 3);
  expect(hit.hit && hit.way == 0 && hit.uops.size() == 9, "two-way entry hits through its first way");

  // Fill six one-way entries, then hit the two-way entry
  for (unsigned tag = 2; tag <= 7; tag++) arrays.write(fill_of(block_of(tag), {0}, 0), 3, false);
  arrays.apply_hit(block_of(1), 0);
  expect(set.rank[0] == 0 && set.rank[1] == 1 && set.hit[0] && set.hit[1], "hit touches second way, then first");

  // LRU is now way 2 (tag 2); the two-way fill takes 2 then 3
  const UcWriteResult second = arrays.write(fill_of(block_of(9), offsets, 15), 3, false);
  expect(second.way[0] == 2 && second.way[1] == 3, "LRU ways 2 then 3 for the next two-way fill");

  // Evicting way 1 of the first entry also invalidates way 0
  UcArrays lone(config_of(false, 256, 8));
  lone.write(fill_of(block_of(1), offsets, 15), 3, false);
  for (unsigned tag = 2; tag <= 7; tag++) lone.write(fill_of(block_of(tag), {0}, 0), 3, false);
  lone.apply_hit(block_of(1), 0);
  for (unsigned tag = 2; tag <= 7; tag++) lone.apply_hit(block_of(tag), tag);
  // Ranks now: ways 7..2 MRU order, way 0 then way 1 oldest, so way 1 has rank 7
  const UcWriteResult evict = lone.write(fill_of(block_of(20), {0}, 0), 3, false);
  expect(evict.way[0] == 1, "way 1 has rank 7 and is the victim");
  expect(!lone.lookup(block_of(1), 15, 3).hit, "evicting the second way invalidates the entry");
  expect(!lone.set(0, 3).way[0].valid, "first way of the evicted entry is invalid");

  // A fill of a present key invalidates it first and reuses the lowest invalid way
  UcArrays again(config_of(false, 256, 8));
  for (unsigned tag = 1; tag <= 8; tag++) again.write(fill_of(block_of(tag), {0}, 0), 3, false);
  const UcWriteResult refill = again.write(fill_of(block_of(5), {0}, 3), 3, false);
  expect(refill.replaced_key && refill.way[0] == 4, "refill of tag 5 reuses its own way 4");
  expect(again.lookup(block_of(5), 3, 3).hit, "refilled entry has the new end");
}

static void check_controller() {
  std::printf("== escape-point controller\n");
  UcEscapeController control(config_of(true, 4, 2));
  expect(control.training() && control.escape() == 0 && control.epoch() == 0, "reset trains position 0");

  // Hits count only once three of the four fills are seen
  const unsigned hits_per_position[8] = {5, 5, 6, 0, 2, 6, 0, 1};
  for (unsigned position = 0; position < 8; position++) {
    expect(control.escape() == position && control.epoch() == position, "training position " + std::to_string(position));
    control.fill();
    control.hits(100);
    control.fill();
    control.hits(100);
    control.fill();
    control.hits(hits_per_position[position]);
    control.fill();
  }
  expect(!control.training() && control.escape() == 2 && control.best_count() == 6,
         "position 2 wins with 6 (5 ties do not replace, a later 6 does not replace)");
  for (unsigned epoch = 0; epoch < 2; epoch++) {
    expect(!control.training() && control.epoch() == epoch && control.escape() == 2,
           "hold epoch " + std::to_string(epoch));
    control.hits(50);
    for (unsigned k = 0; k < 4; k++) control.fill();
  }
  expect(control.training() && control.escape() == 0 && control.best_count() == 0, "training restarts at 0");

  // Counts saturate at 16 bits
  UcEscapeController busy(config_of(true, 4, 2));
  for (unsigned k = 0; k < 3; k++) busy.fill();
  busy.hits(70000);
  busy.hits(70000);
  expect(busy.count() == 0xffff, "count saturates at 65535");

  // No hits at all leaves position 0
  UcEscapeController idle(config_of(true, 4, 2));
  for (unsigned k = 0; k < 32; k++) idle.fill();
  expect(!idle.training() && idle.escape() == 0, "no hits keeps position 0");
}

static void check_follower() {
  std::printf("== trace follower\n");
  UcFollower follower(config_of(true, 256, 8));
  UcCycle idle;
  idle.rst_n = true;
  idle.st_train = true;
  UcCycle reset = idle;
  reset.rst_n = false;
  expect(follower.step(reset), "reset cycle");

  // Entry 3 of block 0x1000 arrives in one group, then is written two cycles later
  UcCycle group = idle;
  group.dec_valid = group.dec_take = group.dec_done = group.dec_entry_done = true;
  group.dec_idx = 3;
  group.dec_pc = 0x1000 | 4;
  group.dec_uop_valid = 3;
  group.dec_uop[0] = word(2, 2);
  group.dec_uop[1] = word(4, 2);
  group.align_end = 5;
  group.dec_way = 6;
  expect(follower.step(group), "group accepted");
  expect(follower.step(idle), "fill waits");
  UcCycle write = idle;
  write.fill_valid = true;
  write.fill_pc = 0x1000 | 4;
  write.fill_end = 5;
  write.fill_count = 2;
  write.fill_way[0] = 0;
  write.fill_ic_way = 6;
  write.fill_priv = 3;
  expect(follower.step(write), "fill written to way 0");

  // Lookup taken, then its compare and result
  UcCycle ask = idle;
  ask.fetch_valid = 1;
  ask.fetch_ready = true;
  ask.fetch_pc[0] = 0x1000 | 4;
  ask.fetch_end[0] = 5;
  ask.fetch_idx[0] = 9;
  expect(follower.step(ask), "lookup taken");
  UcCycle result = idle;
  result.lk_valid = 1;
  result.lk_pc[0] = 0x1000 | 4;
  result.lk_end[0] = 5;
  result.lk_hit = 1;
  result.lk_priv = 3;
  result.fetch_hit = 1;
  expect(follower.step(result), "lookup hits way 0");
  UcCycle offer = idle;
  offer.uq_valid = 1;
  offer.uq_take = true;
  offer.uq_idx[0] = 9;
  offer.uq_pc[0] = 0x1000 | 4;
  offer.uq_uop_valid = 3;
  offer.uq_uop[0] = word(2, 2);
  offer.uq_uop[1] = word(4, 2);
  expect(follower.step(offer) && follower.new_offers.size() == 1, "offer matches the hit");

  // A wrong way is caught
  UcFollower strict(config_of(true, 256, 8));
  strict.step(reset);
  strict.step(group);
  strict.step(idle);
  UcCycle wrong = write;
  wrong.fill_way[0] = 5;
  expect(!strict.step(wrong), "wrong fill way fails the run");
  std::printf("   caught: %s\n", strict.message().c_str());
}

// Decode-path group of an entry with instructions at offsets 2 and 4: the
// first half, the second half, or both when whole
static UcCycle group_of(const UcCycle &idle, unsigned ftq_idx, bool first, bool entry_done, bool whole = false) {
  UcCycle group = idle;
  group.dec_valid = group.dec_take = true;
  group.dec_done = group.dec_entry_done = entry_done;
  group.dec_first = first;
  group.dec_idx = ftq_idx;
  group.dec_pc = 0x2000 | 4;
  group.dec_uop_valid = whole ? 3 : 1;
  group.dec_uop[0] = word(entry_done && !whole ? 4 : 2, 2);
  group.dec_uop[1] = word(4, 2);
  group.align_end = 5;
  group.dec_way = 1;
  return group;
}

static UcCycle fill_write(const UcCycle &idle) {
  UcCycle write = idle;
  write.fill_valid = true;
  write.fill_pc = 0x2000 | 4;
  write.fill_end = 5;
  write.fill_count = 2;
  write.fill_way[0] = 0;
  write.fill_ic_way = 1;
  write.fill_priv = 3;
  return write;
}

// First lookup after a restart, of a block in bank 1 that holds no entry,
// and its compare in the next cycle. Fills may be written again from the
// cycle after the cycle after that lookup.
static const uint64_t kOtherBlock = 0x4020;

static UcCycle with_lookup(const UcCycle &base, bool first = true) {
  UcCycle ask = base;
  ask.fetch_valid = 1;
  ask.fetch_ready = true;
  ask.fetch_first = first;
  ask.fetch_pc[0] = kOtherBlock;
  ask.fetch_end[0] = 7;
  ask.fetch_idx[0] = 20;
  return ask;
}

static UcCycle with_compare(const UcCycle &base) {
  UcCycle result = base;
  result.lk_valid = 1;
  result.lk_pc[0] = kOtherBlock;
  result.lk_end[0] = 7;
  result.lk_priv = base.cur_priv;
  return result;
}

static void check_first_override() {
  std::printf("== override of the first entry after a restart\n");
  UcCycle idle;
  idle.rst_n = true;
  idle.st_train = true;
  UcCycle reset = idle;
  reset.rst_n = false;
  UcCycle restart = idle;
  restart.rs_valid = true;
  UcCycle override = idle;
  override.ovr_valid = true;
  override.ovr_idx = 5;

  // Override between the groups of the first entry: no fill and no drop
  {
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset) && follower.step(restart) && follower.step(group_of(idle, 5, true, false)) &&
              follower.step(override) && follower.step(group_of(idle, 5, true, true));
    for (unsigned k = 0; k < 30 && ok; k++) ok = follower.step(idle);
    expect(ok && follower.waiting() == 0 && follower.counts.lost_first_override == 1,
           "overridden first entry is not filled and raises no drop " + follower.message());
  }

  // Groups that all arrive after the override are lost as well
  {
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset) && follower.step(restart) && follower.step(idle) && follower.step(override) &&
              follower.step(idle) && follower.step(group_of(idle, 5, true, false)) &&
              follower.step(group_of(idle, 5, true, true));
    for (unsigned k = 0; k < 30 && ok; k++) ok = follower.step(idle);
    expect(ok && follower.waiting() == 0 && follower.counts.lost_first_override == 1,
           "first entry overridden before its groups is not filled " + follower.message());
  }

  // A group taken in the override's cycle is lost too
  {
    UcFollower follower(config_of(true, 256, 8));
    UcCycle both = group_of(idle, 5, true, true);
    both.ovr_valid = true;
    both.ovr_idx = 5;
    bool ok = follower.step(reset) && follower.step(restart) && follower.step(group_of(idle, 5, true, false)) &&
              follower.step(both);
    for (unsigned k = 0; k < 30 && ok; k++) ok = follower.step(idle);
    expect(ok && follower.counts.lost_first_override == 1, "group in the override's cycle is lost " + follower.message());
  }

  // A drop for the lost fill fails the run
  {
    UcFollower follower(config_of(true, 256, 8));
    UcCycle dropped = idle;
    dropped.fill_drop = true;
    follower.step(reset);
    follower.step(restart);
    follower.step(override);
    follower.step(group_of(idle, 5, true, true));
    expect(!follower.step(dropped), "uc_fill_drop for the overridden first entry fails the run");
    std::printf("   caught: %s\n", follower.message().c_str());
  }

  // A write of the lost fill fails the run
  {
    UcFollower follower(config_of(true, 256, 8));
    follower.step(reset);
    follower.step(restart);
    follower.step(with_lookup(override));
    follower.step(with_compare(group_of(idle, 5, true, false)));
    follower.step(group_of(idle, 5, true, true));
    follower.step(idle);
    expect(!follower.step(fill_write(idle)), "write of the overridden first entry fails the run");
    std::printf("   caught: %s\n", follower.message().c_str());
  }

  // Only the first override after a restart is kept: an override of a later
  // entry leaves the first entry's fill, once its own drop has passed
  {
    UcFollower follower(config_of(true, 256, 8));
    UcCycle later = override;
    later.ovr_idx = 6;
    bool ok = follower.step(reset) && follower.step(restart) && follower.step(with_lookup(later)) &&
              follower.step(with_compare(override)) && follower.step(group_of(idle, 5, true, false)) &&
              follower.step(group_of(idle, 5, true, true)) && follower.step(idle) && follower.step(fill_write(idle));
    expect(ok && follower.counts.fills == 1 && follower.counts.lost_first_override == 0,
           "first entry is filled after an override of a later entry " + follower.message());

    // Without its write the fill is caught waiting
    UcFollower waiting(config_of(true, 256, 8));
    ok = waiting.step(reset) && waiting.step(restart) && waiting.step(with_lookup(later)) &&
         waiting.step(with_compare(override)) && waiting.step(group_of(idle, 5, true, false)) &&
         waiting.step(group_of(idle, 5, true, true));
    for (unsigned k = 0; k < 30 && ok; k++) ok = waiting.step(idle);
    expect(!ok, "first entry's fill that is never written fails the run");
    std::printf("   caught: %s\n", waiting.message().c_str());
  }

  // An override in a restart's cycle is not kept, and a restart forgets the kept index
  {
    UcFollower follower(config_of(true, 256, 8));
    UcCycle both = restart;
    both.ovr_valid = true;
    both.ovr_idx = 5;
    bool ok = follower.step(reset) && follower.step(both) &&
              follower.step(with_lookup(group_of(idle, 5, true, true, true))) && follower.step(with_compare(idle)) &&
              follower.step(fill_write(idle));
    expect(ok && follower.counts.fills == 1, "override in the restart's cycle is not kept " + follower.message());

    UcFollower again(config_of(true, 256, 8));
    ok = again.step(reset) && again.step(restart) && again.step(override) && again.step(restart) &&
         again.step(with_lookup(group_of(idle, 5, true, true, true))) && again.step(with_compare(idle)) &&
         again.step(fill_write(idle));
    expect(ok && again.counts.fills == 1, "next restart forgets the kept index " + again.message());
  }

  // Groups of the same index without dec_uq_first are collected
  {
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset) && follower.step(restart) && follower.step(with_lookup(override)) &&
              follower.step(with_compare(group_of(idle, 5, false, true, true))) && follower.step(idle) &&
              follower.step(fill_write(idle));
    expect(ok && follower.counts.fills == 1, "group without dec_uq_first is collected " + follower.message());
  }
}

// Lookup of the key that fill_write writes, taken, then its hit
static UcCycle key_lookup(const UcCycle &idle) {
  UcCycle ask = idle;
  ask.fetch_valid = 1;
  ask.fetch_ready = true;
  ask.fetch_pc[0] = 0x2000 | 4;
  ask.fetch_end[0] = 5;
  ask.fetch_idx[0] = 12;
  return ask;
}

static UcCycle key_hit(const UcCycle &idle) {
  UcCycle result = idle;
  result.lk_valid = 1;
  result.lk_pc[0] = 0x2000 | 4;
  result.lk_end[0] = 5;
  result.lk_priv = 3;
  result.lk_hit = 1;
  result.fetch_hit = 1;
  return result;
}

static void check_kept_fills() {
  std::printf("== complete fills over restarts and overrides\n");
  UcCycle idle;
  idle.rst_n = true;
  idle.st_train = true;
  UcCycle reset = idle;
  reset.rst_n = false;
  UcCycle override = idle;
  override.ovr_valid = true;
  override.ovr_idx = 9;
  UcCycle restart = idle;
  restart.rs_valid = true;
  UcCycle clear = restart;
  clear.rs_flush = true;
  clear.rs_flush_kind = 1;
  const UcCycle whole = group_of(idle, 5, false, true, true);

  // Override of a younger entry while the fill waits: written, then hit
  {
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset) && follower.step(whole) && follower.step(idle) && follower.step(override) &&
              follower.step(fill_write(idle)) && follower.step(key_lookup(idle)) && follower.step(key_hit(idle));
    expect(ok && follower.counts.kept_override == 1 && follower.counts.kept_written == 1 && follower.counts.hits == 1,
           "fill waiting at an override is written and its key hits " + follower.message());

    UcFollower dropped(config_of(true, 256, 8));
    UcCycle with_drop = override;
    with_drop.fill_drop = true;
    dropped.step(reset);
    dropped.step(whole);
    dropped.step(idle);
    expect(!dropped.step(with_drop), "uc_fill_drop at an override with only a complete fill waiting fails the run");
    std::printf("   caught: %s\n", dropped.message().c_str());

    UcFollower lost(config_of(true, 256, 8));
    ok = lost.step(reset) && lost.step(whole) && lost.step(idle) && lost.step(override);
    for (unsigned k = 0; k < 30 && ok; k++) ok = lost.step(idle);
    expect(!ok, "fill kept at an override and never written fails the run");
    std::printf("   caught: %s\n", lost.message().c_str());
  }

  // Redirect while the fill waits: held up to the cycle after the next
  // lookup, then written, then hit
  {
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset) && follower.step(whole) && follower.step(idle) && follower.step(restart) &&
              follower.step(with_lookup(idle)) && follower.step(with_compare(idle)) &&
              follower.step(fill_write(idle)) && follower.step(key_lookup(idle)) && follower.step(key_hit(idle));
    expect(ok && follower.counts.kept_restart == 1 && follower.counts.kept_written == 1 && follower.counts.hits == 1,
           "fill waiting at a redirect is written after the hold and its key hits " + follower.message());

    UcFollower early(config_of(true, 256, 8));
    early.step(reset);
    early.step(whole);
    early.step(idle);
    early.step(restart);
    expect(!early.step(fill_write(with_lookup(idle))), "write in the first lookup's cycle fails the run");
    std::printf("   caught: %s\n", early.message().c_str());

    UcFollower late(config_of(true, 256, 8));
    late.step(reset);
    late.step(whole);
    late.step(idle);
    late.step(restart);
    late.step(with_lookup(idle));
    expect(!late.step(fill_write(with_compare(idle))), "write in the cycle after the first lookup fails the run");
    std::printf("   caught: %s\n", late.message().c_str());

    // A write in the redirect's own cycle is allowed
    UcFollower same(config_of(true, 256, 8));
    UcCycle both = fill_write(idle);
    both.rs_valid = true;
    ok = same.step(reset) && same.step(whole) && same.step(idle) && same.step(idle) && same.step(both);
    expect(ok && same.counts.fills == 1, "fill written in the redirect's own cycle " + same.message());

    // No lookup after the redirect, as while CTRL bit 0 is set: the fill waits
    UcFollower waits(config_of(true, 256, 8));
    ok = waits.step(reset) && waits.step(whole) && waits.step(idle) && waits.step(restart);
    for (unsigned k = 0; k < 40 && ok; k++) ok = waits.step(idle);
    ok = ok && waits.step(with_lookup(idle)) && waits.step(with_compare(idle)) && waits.step(fill_write(idle));
    expect(ok && waits.counts.fills == 1, "fill waits for the first lookup after a redirect " + waits.message());
  }

  // A trap flush changes cur_priv from the next cycle; the fill keeps the
  // privilege of the cycle in which it became complete
  {
    UcCycle trap = restart;
    trap.rs_flush = true;
    trap.rs_flush_kind = 0;
    UcCycle user = idle;
    user.cur_priv = 1;
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset) && follower.step(whole) && follower.step(idle) && follower.step(trap) &&
              follower.step(with_lookup(user)) && follower.step(with_compare(user));
    UcCycle write = fill_write(user);
    UcFollower wrong = follower;
    ok = ok && follower.step(write);
    expect(ok && follower.counts.fills == 1, "fill kept over a trap flush keeps privilege 3 " + follower.message());
    write.fill_priv = 1;
    expect(!wrong.step(write), "fill written with the privilege after the flush fails the run");
    std::printf("   caught: %s\n", wrong.message().c_str());
  }

  // A clear drops the waiting fill and raises uc_fill_drop
  {
    UcFollower follower(config_of(true, 256, 8));
    UcCycle with_drop = clear;
    with_drop.fill_drop = true;
    bool ok = follower.step(reset) && follower.step(whole) && follower.step(idle) && follower.step(with_drop);
    for (unsigned k = 0; k < 30 && ok; k++) ok = follower.step(idle);
    expect(ok && follower.counts.dropped_clear == 1 && follower.waiting() == 0,
           "clear drops the waiting fill " + follower.message());

    UcFollower silent(config_of(true, 256, 8));
    silent.step(reset);
    silent.step(whole);
    silent.step(idle);
    expect(!silent.step(clear), "clear without uc_fill_drop fails the run");
    std::printf("   caught: %s\n", silent.message().c_str());
  }

  // The fill still being collected at an override of its own entry is
  // dropped without uc_fill_drop, and its last group completes nothing
  {
    UcCycle own = override;
    own.ovr_idx = 5;
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset) && follower.step(group_of(idle, 5, false, false)) && follower.step(own) &&
              follower.step(group_of(idle, 5, false, true));
    for (unsigned k = 0; k < 30 && ok; k++) ok = follower.step(idle);
    expect(ok && follower.counts.dropped_collecting == 1 && follower.counts.fills == 0 && follower.waiting() == 0,
           "fill being collected at an override of its entry is dropped " + follower.message());

    UcFollower dropped(config_of(true, 256, 8));
    UcCycle with_drop = own;
    with_drop.fill_drop = true;
    dropped.step(reset);
    dropped.step(group_of(idle, 5, false, false));
    expect(!dropped.step(with_drop), "uc_fill_drop for a fill being collected fails the run");
    std::printf("   caught: %s\n", dropped.message().c_str());
  }
}

// Add an override of the given entry to a cycle
static UcCycle overriding(const UcCycle &base, unsigned overridden) {
  UcCycle cycle = base;
  cycle.ovr_valid = true;
  cycle.ovr_idx = overridden;
  return cycle;
}

static void check_override_order() {
  std::printf("== overrides keep the fills of older entries\n");
  UcCycle idle;
  idle.rst_n = true;
  idle.st_train = true;
  UcCycle reset = idle;
  reset.rst_n = false;

  // Check the order on the six-bit pointers
  expect(UcFillBuilder::older(5, 9) && UcFillBuilder::older(62, 3) && UcFillBuilder::older(6, 37),
         "older entries, with wrap and at distance 31");
  expect(!UcFillBuilder::older(5, 5) && !UcFillBuilder::older(10, 9) && !UcFillBuilder::older(1, 62) &&
             !UcFillBuilder::older(5, 37),
         "overridden, younger, wrapped younger and distance 32 are not older");

  // Take the last group of an older entry in the override's cycle
  struct Kept {
    unsigned entry, overridden;
    bool whole;
    const char *what;
  };
  const Kept kept_cases[] = {
      {5, 9, false, "last group of entry 5 at an override of 9"},
      {5, 9, true, "only group of entry 5 at an override of 9"},
      {62, 3, false, "last group of entry 62 at an override of 3 (wrap)"},
      {62, 3, true, "only group of entry 62 at an override of 3 (wrap)"},
      {6, 37, true, "only group of entry 6 at an override of 37"},
  };
  for (const Kept &test : kept_cases) {
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset);
    if (!test.whole) ok = ok && follower.step(group_of(idle, test.entry, false, false));
    ok = ok && follower.step(overriding(group_of(idle, test.entry, false, true, test.whole), test.overridden)) &&
         follower.step(idle) && follower.step(fill_write(idle)) && follower.step(key_lookup(idle)) &&
         follower.step(key_hit(idle));
    expect(ok && follower.counts.fills == 1 && follower.counts.hits == 1 && follower.counts.dropped_collecting == 0,
           std::string(test.what) + " is written and hits " + follower.message());

    // Without its write the run fails
    UcFollower unwritten(config_of(true, 256, 8));
    ok = unwritten.step(reset);
    if (!test.whole) ok = ok && unwritten.step(group_of(idle, test.entry, false, false));
    ok = ok && unwritten.step(overriding(group_of(idle, test.entry, false, true, test.whole), test.overridden));
    for (unsigned k = 0; k < 30 && ok; k++) ok = unwritten.step(idle);
    expect(!ok, std::string(test.what) + " never written fails the run");
    std::printf("   caught: %s\n", unwritten.message().c_str());
  }

  // Keep an older entry being collected over an override with no group
  {
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset) && follower.step(group_of(idle, 62, false, false)) &&
              follower.step(overriding(idle, 3)) && follower.step(group_of(idle, 62, false, true)) &&
              follower.step(idle) && follower.step(fill_write(idle));
    expect(ok && follower.counts.fills == 1 && follower.counts.kept_collecting == 1,
           "older entry collected over an override is written " + follower.message());
  }

  // Lose the group of the overridden or a younger entry
  struct Lost {
    unsigned entry, overridden;
    bool whole;
    const char *what;
  };
  const Lost lost_cases[] = {
      {5, 5, false, "last group of the overridden entry 5"},
      {5, 5, true, "only group of the overridden entry 5"},
      {10, 9, false, "last group of entry 10 at an override of 9"},
      {1, 62, false, "last group of entry 1 at an override of 62 (wrap)"},
      {1, 62, true, "only group of entry 1 at an override of 62 (wrap)"},
      {5, 37, true, "only group of entry 5 at an override of 37"},
  };
  for (const Lost &test : lost_cases) {
    UcFollower follower(config_of(true, 256, 8));
    bool ok = follower.step(reset);
    if (!test.whole) ok = ok && follower.step(group_of(idle, test.entry, false, false));
    ok = ok && follower.step(overriding(group_of(idle, test.entry, false, true, test.whole), test.overridden));
    for (unsigned k = 0; k < 30 && ok; k++) ok = follower.step(idle);
    expect(ok && follower.counts.fills == 0 && follower.waiting() == 0 && follower.counts.rejected == 1,
           std::string(test.what) + " is lost " + follower.message());

    // A write of the lost fill fails the run
    UcFollower written(config_of(true, 256, 8));
    ok = written.step(reset);
    if (!test.whole) ok = ok && written.step(group_of(idle, test.entry, false, false));
    ok = ok && written.step(overriding(group_of(idle, test.entry, false, true, test.whole), test.overridden)) &&
         written.step(idle) && written.step(fill_write(idle));
    expect(!ok, std::string(test.what) + " written fails the run");
    std::printf("   caught: %s\n", written.message().c_str());
  }
}

static uint16_t g_block[18];
static uint16_t read_block(unsigned index, void *) { return index < 18 ? g_block[index] : 0; }

static UcWord packed(const Uop &uop) {
  UcWord word;
  uop.pack(word.w);
  return word;
}

static void check_decode_compare() {
  std::printf("== comparison with the reference decoder\n");
  // c.addi x1, 1; lui x5, 0x12345; addi x5, x5, 0x678; sd x5, 8(x2); c.nop to the end
  const uint32_t lui = 0x123452b7, addi = 0x67828293, sd = 0x00513423;
  for (unsigned k = 0; k < 18; k++) g_block[k] = 0x0001;
  g_block[0] = 0x0085;
  g_block[1] = lui & 0xffff;
  g_block[2] = lui >> 16;
  g_block[3] = addi & 0xffff;
  g_block[4] = addi >> 16;
  g_block[5] = sd & 0xffff;
  g_block[6] = sd >> 16;

  Uop single[2], store[2], fused, head[2];
  decode_inst(0x0085, 0, single);
  decode_inst(sd, 5, store);
  decode_inst(lui, 1, head);
  expect(try_fuse(lui, addi, 1, &fused), "lui/addi fuse");
  UcOffer offer;
  offer.pc = 0x80001000;
  offer.end_off = 15;
  offer.uops = {packed(single[0]), packed(fused), packed(store[0]), packed(store[1])};
  for (unsigned offset = 7; offset <= 15; offset++) {
    Uop nop[2];
    decode_inst(0x0001, offset, nop);
    offer.uops.push_back(packed(nop[0]));
  }
  expect(uc_decode_mismatch(offer, read_block, nullptr, nullptr).empty(), "whole block matches");

  UcOffer wrong = offer;
  Uop changed = wrong.uops[2].uop();
  changed.imm ^= 4;
  wrong.uops[2] = packed(changed);
  expect(!uc_decode_mismatch(wrong, read_block, nullptr, nullptr).empty(), "changed immediate is caught");

  UcOffer split = offer;
  split.uops = {packed(single[0]), packed(head[0])};
  split.end_off = 2;
  expect(uc_decode_mismatch(split, read_block, nullptr, nullptr).empty(), "pair leaving the end may stay unfused");
  split.end_off = 3;
  expect(!uc_decode_mismatch(split, read_block, nullptr, nullptr).empty(), "pair inside the end must be fused");

  UcOffer late = offer;
  late.pc = 0x80001000 | (5 << 1);
  late.uops = {packed(store[0])};
  expect(!uc_decode_mismatch(late, read_block, nullptr, nullptr).empty(), "entry ending inside a cracked store is caught");
}

int main() {
  check_lookup_rules();
  check_fill_rules();
  check_replacement();
  check_two_way();
  check_controller();
  check_follower();
  check_first_override();
  check_kept_fills();
  check_override_order();
  check_decode_compare();
  std::printf("%u passed, %u failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
