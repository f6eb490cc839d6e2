// Prediction model self-check on hand-worked cases

#include <cstdio>
#include <string>

#include "ref_pred.h"

using namespace afref;

namespace {

unsigned passed = 0, failed = 0;

void check(bool condition, const char *what) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", what);
  }
}

UpdateRecord record(uint64_t start_pc, unsigned off, unsigned hw_len, unsigned kind, bool taken, uint64_t target) {
  UpdateRecord result;
  result.start_pc = start_pc;
  result.off = off;
  result.hw_len = hw_len;
  result.kind = kind;
  result.taken = taken;
  result.target = target;
  return result;
}

// Present requests in one cycle and make their writes in the next, with the
// change flags of the request cycle
L0Cycle write_now(RefL0 &l0, const L0Request requests[3]) {
  const bool change[2] = {l0.would_change(requests[0]), l0.would_change(requests[1])};
  const L0Request none[3];
  l0.step(requests);
  L0Cycle cycle = l0.step(none);
  cycle.change[0] = change[0];
  cycle.change[1] = change[1];
  return cycle;
}

L0Cycle train(RefL0 &l0, const UpdateRecord &first, const UpdateRecord *second = nullptr) {
  L0Request requests[3];
  requests[0] = training_request(first);
  if (second) requests[1] = training_request(*second);
  return write_now(l0, requests);
}

L0Request request(uint64_t block, unsigned end_off, bool taken, uint64_t target) {
  L0Request result;
  result.valid = true;
  result.block = block;
  result.end_off = end_off;
  result.hw_len = taken ? 2 : 1;
  result.next_off = taken ? (end_off + 1) & 15 : 0;
  result.kind = taken ? 2 : 0;
  result.taken = taken;
  result.target = target;
  return result;
}

// History fold: pc 0x80000010 has bit 4 (pair 4:3 gives 2) and bit 31 (pair 32:31 gives 1)
void history_cases() {
  printf("== history\n");
  check(history_shift(1, 0x80000010) == 7, "fold of 0x80000010 onto history 1");
  check(history_shift(0, 0x2) == 1, "fold of bit 1 alone");
  check(history_shift(0, 0x4) == 2, "fold of bit 2 alone");
  check(history_shift(0, 0x6) == 3, "fold of bits 2:1");
  check(history_shift(0, 1ull << 38) == 2, "fold of bit 38");
  check(history_shift(0xc000000000000000ull, 0) == 0, "top bits shift out");
}

void training_cases() {
  printf("== training requests\n");
  L0Request taken = training_request(record(0x80000004, 6, 2, 1, true, 0x80000120));
  check(taken.valid && taken.block == 0x4000000 && taken.end_off == 7 && taken.hw_len == 2 && taken.next_off == 8 &&
            taken.taken && taken.kind == 1 && taken.target == 0x80000120,
        "taken record at offset 6, 2 halfwords");
  L0Request straddle = training_request(record(0x80000000, 15, 2, 2, true, 0x80000400));
  check(straddle.valid && straddle.end_off == 15 && straddle.hw_len == 1 && straddle.next_off == 1,
        "taken exit at offset 15 clips end_off to 15, trains hw_len 1 and next_off 1");
  L0Request last_two = training_request(record(0x80000000, 14, 2, 1, true, 0x80000400));
  check(last_two.valid && last_two.end_off == 15 && last_two.hw_len == 2 && last_two.next_off == 0,
        "taken exit at offset 14 ends at 15 with next_off 0");
  RefL0 l0;
  l0.reset();
  L0Request requests[3] = {straddle, L0Request(), L0Request()};
  write_now(l0, requests);
  check(exit_pc(l0.entry(0)) == 0x8000001e, "straddling exit folds the history at halfword 15");
  L0Request through = training_request(record(0x80000000, 14, 2, 1, false, 0x80000020));
  check(through.valid && through.end_off == 15 && !through.taken && through.kind == 0 && through.next_off == 0 &&
            through.target == 0x80000020,
        "not-taken record reaching the block end is a fall-through entry");
  L0Request spill = training_request(record(0x8000001e, 15, 2, 0, false, 0x80000022));
  check(spill.valid && spill.target == 0x80000020, "fall-through target is the next block at offset 0");
  L0Request short_one = training_request(record(0x80000000, 13, 2, 1, false, 0x8000001e));
  check(!short_one.valid, "not-taken record short of the block end writes nothing");
  L0Request wrap = training_request(record(0x7fffffffe0ull, 15, 1, 0, false, 0));
  check(wrap.valid && wrap.target == 0, "fall-through target wraps at the top of the address space");
}

void l0_cases() {
  printf("== L0 writes, links and victims\n");
  RefL0 l0;
  l0.reset();

  // A at 0x80000000 jumps to B at 0x80000120 (odd parity), B jumps back to A
  const UpdateRecord to_b = record(0x80000000, 6, 2, 2, true, 0x80000120);
  const UpdateRecord to_a = record(0x80000120, 3, 1, 2, true, 0x80000000);
  L0Cycle cycle = train(l0, to_b);
  check(cycle.write[0].valid && cycle.write[0].index == 0 && cycle.write[0].alloc, "first write allocates entry 0");
  check(!l0.entry(0).link_valid, "no link while B is absent");
  cycle = train(l0, to_b);
  check(!cycle.write[0].valid && !cycle.change[0], "same record again writes nothing");
  cycle = train(l0, to_a);
  check(cycle.write[0].valid && cycle.write[0].index == 1 && cycle.write[0].alloc, "B allocates entry 1");
  check(l0.entry(1).link_valid && l0.entry(1).link == 0, "B links to A");
  cycle = train(l0, to_b);
  check(cycle.write[0].valid && cycle.write[0].index == 0 && !cycle.write[0].alloc && l0.entry(0).link_valid &&
            l0.entry(0).link == 1,
        "A retrained gains its link, a write on change of link alone");

  // Lookups
  check(l0.lookup(0x4000000, 7).hit && l0.lookup(0x4000000, 7).index == 0, "port 1 hit at end_off");
  check(!l0.lookup(0x4000000, 8).hit, "port 1 misses above end_off");
  check(!l0.read(1, 0x4000000, 0).hit, "indexed read compares the block");
  L0Lookup second = l0.follow(l0.lookup(0x4000000, 0), true);
  check(second.hit && second.index == 1, "port 2 follows A's link to B");
  check(!l0.follow(l0.lookup(0x4000000, 0), false).hit, "port 2 disabled");

  // Pair of different parity. Start at B, whose compare of all blocks writes one entry.
  RefPredictor predictor(true);
  predictor.reset(0x80000120);
  predictor.l0 = l0;
  FtqWrite pair[2];
  unsigned count = predictor.predict(false, pair);
  check(count == 1 && pair[0].start_pc == 0x80000120 && pair[0].meta == 3,
        "a compare of all blocks writes B alone");
  predictor.advance(pair, count, 29);
  // B's exit at halfword 3: pc 0x80000126 folds 2:1 = 3, 4:3 = 0, 6:5 = 1, 8:7 = 2, 32:31 = 1, so 1
  check(predictor.follows_link() && predictor.pc() == 0x80000000 && predictor.history() == 1,
        "B's link is followed next, from A with B's exit in the history");
  count = predictor.predict(false, pair);
  check(count == 2, "A and B form a pair");
  check(pair[0].start_pc == 0x80000000 && pair[0].end_off == 7 && pair[0].taken && pair[0].kind == 2 &&
            pair[0].target == 0x80000120 && pair[0].meta == 1 && pair[0].hist == 1,
        "first entry of the pair");
  // The exit of A starts at halfword 6: pc 0x8000000c folds to pair 4:3 = 1, 2:1 = 2, 32:31 = 1, so 2
  check(pair[1].start_pc == 0x80000120 && pair[1].end_off == 3 && pair[1].target == 0x80000000 &&
            pair[1].meta == (3 | kMetaHistAdj) && pair[1].hist == ((1ull << 2) | 2),
        "second entry starts at A's target with A's exit in its checkpoint");
  predictor.advance(pair, count, 30);
  check(predictor.pc() == 0x80000000, "next P1 PC is the last target");
  check(predictor.history() == ((6ull << 2) | 1), "history after the pair");
  check(predictor.checkpoint(30) == 1 && predictor.checkpoint(31) == 6, "checkpoints at the tail slots");
  count = predictor.predict(true, pair);
  check(count == 1 && pair[0].meta == 1 && predictor.follows_link(), "CTRL bit 1 leaves one entry");
  RefPredictor single(false);
  single.reset(0x80000120);
  single.l0 = l0;
  count = single.predict(false, pair);
  single.advance(pair, count, 0);
  count = single.predict(false, pair);
  check(count == 1 && single.follows_link(), "build without the second port leaves one entry");

  // Miss and the flush before the first write
  RefPredictor fresh(true);
  fresh.reset(0x8000004a);
  fresh.flush(0x80000046, 0x1234, 0);
  check(fresh.history() == 0, "flush before the first write restores nothing");
  count = fresh.predict(false, pair);
  check(count == 1 && pair[0].start_pc == 0x80000046 && pair[0].end_off == 15 && !pair[0].taken &&
            pair[0].target == 0x80000060 && pair[0].meta == 0,
        "miss gives a fall-through entry to the next block");
  fresh.advance(pair, 1, 0);
  fresh.flush(0x80000000, 0x1234, 0);
  check(fresh.history() == 0x1234, "flush after a write restores the checkpoint");
  fresh.redirect(0x80000100, 0x10, 0, 0x80000040, 3, 2, kKindCond, true);
  check(fresh.history() == history_shift(0x10, 0x80000046) && fresh.pc() == 0x80000100,
        "redirect restores and shifts with the resolving instruction");
  fresh.redirect(0x80000100, 0x10, 0, 0x80000040, 3, 2, kKindCond, false);
  check(fresh.history() == 0x10, "not-taken redirect restores alone");
}

void pair_cases() {
  printf("== pair formation\n");
  RefPredictor predictor(true);
  predictor.reset(0x80000044);

  // One-block loop: C at 0x80000040 jumps to its own offset 2
  L0Request requests[3];
  requests[0] = request(0x4000002, 9, true, 0x80000044);
  write_now(predictor.l0, requests);
  check(!predictor.l0.entry(0).link_valid, "a new loop block has no link");
  write_now(predictor.l0, requests);
  check(predictor.l0.entry(0).link_valid && predictor.l0.entry(0).link == 0, "retrained loop links to itself");
  FtqWrite pair[2];
  unsigned count = predictor.predict(false, pair);
  check(count == 1, "the first lookup compares all blocks and writes one entry");
  predictor.advance(pair, count, 0);
  count = predictor.predict(false, pair);
  check(count == 2 && pair[1].start_pc == 0x80000044 && pair[1].meta == (1 | kMetaHistAdj), "same block twice gives two entries");

  // Equal parity: D (block 0x4000004) jumps to E (block 0x4000006), and F
  // (block 0x4000003) jumps to D so that D is read through a link
  requests[0] = request(0x4000006, 15, false, 0x800000e0);
  write_now(predictor.l0, requests);
  requests[0] = request(0x4000004, 4, true, 0x800000c0);
  write_now(predictor.l0, requests);
  check(predictor.l0.entry(2).link_valid && predictor.l0.entry(2).link == 1, "D links to E");
  requests[0] = request(0x4000003, 4, true, 0x80000080);
  write_now(predictor.l0, requests);
  predictor.flush(0x80000060, 0, 0);
  count = predictor.predict(false, pair);
  predictor.advance(pair, count, 1);
  count = predictor.predict(false, pair);
  check(predictor.follows_link() && count == 1 && pair[0].target == 0x800000c0, "equal parity blocks give one entry");

  // Port 2 misses when the target offset is above the linked entry's end. G
  // (block 0x4000005) targets E at offset 4, and F now jumps to G.
  requests[0] = request(0x4000006, 2, true, 0x80000000);
  write_now(predictor.l0, requests);
  requests[0] = request(0x4000005, 0, true, 0x800000c8);
  write_now(predictor.l0, requests);
  requests[0] = request(0x4000003, 4, true, 0x800000a0);
  write_now(predictor.l0, requests);
  predictor.flush(0x80000060, 0, 0);
  count = predictor.predict(false, pair);
  predictor.advance(pair, count, 2);
  count = predictor.predict(false, pair);
  check(predictor.follows_link() && count == 1 && pair[0].meta == ((4u << 1) | 1),
        "target offset above the linked end misses port 2");
}

// L0 written at the end of the cycle after each request
void write_timing_cases() {
  printf("== L0 write timing\n");
  RefL0 l0;
  l0.reset();
  const L0Request none[3];

  // A request writes at the end of the next cycle, and a lookup in between sees the old entries
  L0Request requests[3];
  requests[0] = request(0x4000000, 3, true, 0x80000040);
  L0Cycle cycle = l0.outcome(requests);
  check(cycle.change[0] && !cycle.write[0].valid, "request cycle reports the change and writes nothing");
  l0.step(requests);
  check(!l0.lookup(0x4000000, 0).hit, "lookup in the write cycle misses");
  cycle = l0.outcome(none);
  check(cycle.write[0].valid && cycle.write[0].alloc && cycle.write[0].index == 0, "write cycle allocates entry 0");
  l0.step(none);
  check(l0.lookup(0x4000000, 0).hit, "entry held after the write cycle");

  // Fill the L0 with blocks 0x100 to 0x13f, so victims come from the pointer
  l0.reset();
  for (unsigned i = 0; i < kL0Entries; i++) {
    L0Request fill[3];
    fill[0] = request(0x100 + i, 5, true, block_pc(0x100 + (i + 1) % kL0Entries, 0));
    l0.step(fill);
  }
  l0.step(none);
  check(l0.entry(63).valid && l0.pointer() == 0, "L0 full, pointer at 0");

  // Record for block 0x100 (entry 0) taken while P2's earlier request replaces entry 0
  L0Request p2[3];
  p2[2] = request(0x200, 4, true, block_pc(0x101, 0));
  l0.step(p2);
  L0Request update[3];
  update[0] = request(0x100, 9, true, block_pc(0x101, 0));
  cycle = l0.outcome(update);
  check(cycle.write[1].valid && cycle.write[1].index == 0 && cycle.change[0],
        "P2 replaces entry 0 while the record for its old block is taken");
  l0.step(update);
  cycle = l0.outcome(none);
  check(cycle.write[0].valid && cycle.write[0].alloc && cycle.write[0].index == 1,
        "record whose entry was replaced in between allocates its own victim");
  l0.step(none);
  check(l0.lookup(0x100, 8).hit && l0.lookup(0x100, 8).index == 1 && l0.lookup(0x200, 0).index == 0,
        "both blocks held after the two writes");

  // Record taken for a block that an earlier record allocates in between hits that entry
  L0Request first[3];
  first[0] = request(0x300, 2, true, block_pc(0x200, 0));
  l0.step(first);
  L0Request again[3];
  again[0] = request(0x300, 6, true, block_pc(0x200, 0));
  cycle = l0.outcome(again);
  check(cycle.write[0].valid && cycle.write[0].alloc && cycle.write[0].index == 2, "block 0x300 allocated entry 2");
  l0.step(again);
  cycle = l0.outcome(none);
  check(cycle.write[0].valid && !cycle.write[0].alloc && cycle.write[0].index == 2,
        "record for a block allocated in between hits the new entry");
  l0.step(none);
  check(l0.entry(2).end_off == 6 && l0.entry(2).link_valid && l0.entry(2).link == 0,
        "rewritten entry links to the entry allocated two cycles before");

  // Record whose entry was rewritten to the same contents in between changes nothing
  l0.step(again);
  l0.step(again);
  cycle = l0.outcome(none);
  check(!cycle.write[0].valid, "record judged against contents written in between makes no write");
  l0.step(none);

  // Record 1 is not written when record 0 changes the L0 in its write cycle
  L0Request same[3];
  same[0] = request(0x300, 6, true, block_pc(0x200, 0));
  same[1] = request(0x400, 3, true, block_pc(0x300, 0));
  L0Request change[3];
  change[0] = request(0x300, 7, true, block_pc(0x200, 0));
  l0.step(change);
  cycle = l0.outcome(same);
  check(!cycle.change[0] && cycle.change[1], "record 0 unchanged at take time, record 1 changes");
  l0.step(same);
  cycle = l0.outcome(none);
  check(cycle.write[0].valid && cycle.update_source == 0 && cycle.write[0].index == 2,
        "record 0 changes in its write cycle, so record 1 is not written");
  l0.step(none);
  check(!l0.lookup(0x400, 0).hit, "record 1's block not written");

  // A new link to an entry replaced in between is none
  const uint64_t at_pointer = l0.entry(l0.pointer()).block;
  check(l0.entry(l0.pointer()).valid && at_pointer >= 0x100 && at_pointer < 0x140, "pointer names a filled block");
  L0Request to_victim[3];
  to_victim[0] = request(0x500, 1, true, block_pc(at_pointer, 0));
  L0Request replace[3];
  replace[2] = request(0x600, 1, true, block_pc(0x100, 0));
  l0.step(replace);
  l0.step(to_victim);
  l0.step(none);
  const L0Lookup source = l0.lookup(0x500, 0);
  check(source.hit && !l0.entry(source.index).link_valid, "link to an entry replaced in between is none");

  // Port 2 follows only a port-1 read through the last entry's link
  RefPredictor predictor(true);
  predictor.reset(0x80000000);
  L0Request loop[3];
  loop[0] = request(0x4000000, 3, true, 0x80000020);
  predictor.l0.step(loop);
  loop[0] = request(0x4000001, 3, true, 0x80000000);
  predictor.l0.step(loop);
  loop[0] = request(0x4000000, 3, true, 0x80000020);
  predictor.l0.step(loop);
  predictor.l0.step(none);
  predictor.l0.step(none);
  check(predictor.l0.entry(0).link_valid && predictor.l0.entry(1).link_valid, "two blocks linked to each other");
  predictor.flush(0x80000000, 0, 0);
  FtqWrite pair[2];
  unsigned count = predictor.predict(false, pair);
  check(count == 1, "a cycle that compares all blocks writes one entry");
  predictor.advance(pair, count, 0);
  count = predictor.predict(false, pair);
  check(count == 2 && predictor.follows_link(), "the next cycle follows the link and writes a pair");
  predictor.advance(pair, count, 1);
  predictor.note_l0_write();
  count = predictor.predict(false, pair);
  check(count == 1, "after an L0 write the lookup compares all blocks and writes one entry");
}

void victim_cases() {
  printf("== victims and two ports\n");
  RefL0 l0;
  l0.reset();
  L0Request requests[3];

  // Fill every entry, block i at entry i, each linked to block i + 1
  for (unsigned i = 0; i < kL0Entries; i++) {
    requests[0] = request(0x100 + i, 5, true, block_pc(0x100 + i + 1, 0));
    write_now(l0, requests);
  }
  for (unsigned i = 0; i < kL0Entries; i++) {
    requests[0] = request(0x100 + i, 5, true, block_pc(0x100 + i + 1, 0));
    write_now(l0, requests);
  }
  check(l0.entry(10).link_valid && l0.entry(10).link == 11, "links after retraining");
  check(!l0.entry(63).link_valid, "the last block has nothing to link to");
  requests[0] = request(0x13f, 5, true, block_pc(0x100, 0));
  write_now(l0, requests);
  check(l0.entry(63).link_valid && l0.entry(63).link == 0, "the last block links back to the first");
  requests[0] = request(0x200, 5, true, block_pc(0x100, 0));
  L0Cycle cycle = write_now(l0, requests);
  check(cycle.write[0].alloc && cycle.write[0].index == 0 && l0.pointer() == 1, "full L0 replaces at the pointer");
  check(!l0.entry(63).link_valid, "link to the victim cleared");
  check(l0.entry(0).block == 0x200 && !l0.entry(0).link_valid, "new link to the victim itself is none");
  requests[0] = request(0x201, 5, true, block_pc(0x200, 0));
  cycle = write_now(l0, requests);
  check(cycle.write[0].index == 1 && l0.pointer() == 2 && l0.entry(1).link_valid && l0.entry(1).link == 0,
        "second replacement links to the first");

  // Two records: record 0 without a change lets record 1 write
  requests[0] = request(0x201, 5, true, block_pc(0x200, 0));
  requests[1] = request(0x105, 7, true, block_pc(0x106, 0));
  cycle = write_now(l0, requests);
  check(!cycle.change[0] && cycle.change[1] && cycle.update_source == 1 && cycle.write[0].index == 5,
        "record 1 writes when record 0 changes nothing");
  requests[0] = request(0x105, 8, true, block_pc(0x106, 0));
  requests[1] = request(0x106, 8, true, block_pc(0x107, 0));
  cycle = write_now(l0, requests);
  check(cycle.change[0] && cycle.change[1] && cycle.update_source == 0 && l0.entry(6).end_off == 5,
        "record 1 waits when record 0 writes");
  requests[1] = L0Request();

  // P2 beats an update of the same block, both apply on different blocks
  requests[0] = request(0x107, 9, true, block_pc(0x108, 0));
  requests[2] = request(0x107, 10, true, block_pc(0x108, 0));
  cycle = write_now(l0, requests);
  check(cycle.update_lost && !cycle.write[0].valid && cycle.write[1].valid && l0.entry(7).end_off == 10,
        "P2 wins on the same block");
  requests[0] = request(0x108, 11, true, block_pc(0x109, 0));
  requests[2] = request(0x109, 11, true, block_pc(0x10a, 0));
  cycle = write_now(l0, requests);
  check(cycle.write[0].index == 8 && cycle.write[1].index == 9 && !cycle.conflict, "both apply on two blocks");

  // Placement of two writes in a full L0, pointer at 2: P2 first, then the update
  requests[0] = request(0x102, 9, true, block_pc(0x103, 0));
  requests[2] = request(0x300, 9, true, block_pc(0x103, 0));
  cycle = write_now(l0, requests);
  check(cycle.write[0].index == 2 && !cycle.write[0].alloc && cycle.write[1].index == 3 && cycle.write[1].alloc &&
            l0.pointer() == 4,
        "P2 victim skips the pointer entry that the update hits");
  check(!l0.entry(2).link_valid, "a new link that names the other port's victim is none");
  requests[0] = request(0x301, 9, true, block_pc(0x103, 0));
  requests[2] = request(0x302, 9, true, block_pc(0x103, 0));
  cycle = write_now(l0, requests);
  check(cycle.write[1].index == 4 && cycle.write[0].index == 5 && l0.pointer() == 6,
        "two victims from the pointer, P2 first");
  requests[0] = request(0x303, 9, true, block_pc(0x107, 0));
  requests[2] = request(0x106, 9, true, block_pc(0x107, 0));
  cycle = write_now(l0, requests);
  check(cycle.write[1].index == 6 && !cycle.write[1].alloc && cycle.write[0].index == 7 && l0.pointer() == 8,
        "update victim skips the pointer entry that P2 hits");
  check(!l0.entry(6).link_valid, "P2's new link to the update's victim is none");
  requests[0] = request(0x109, 9, true, block_pc(0x10a, 0));
  requests[2] = request(0x304, 9, true, block_pc(0x10a, 0));
  cycle = write_now(l0, requests);
  check(cycle.write[1].index == 8 && cycle.write[0].index == 9 && !cycle.write[0].alloc && l0.pointer() == 9,
        "pointer ends one past the last victim it supplied");

  // Two allocations with invalid entries left
  RefL0 small;
  small.reset();
  requests[2] = L0Request();
  for (unsigned i = 0; i < 2; i++) {
    requests[0] = request(0x400 + i, 3, true, block_pc(0x500, 0));
    write_now(small, requests);
  }
  requests[0] = request(0x402, 3, true, block_pc(0x500, 0));
  requests[2] = request(0x403, 3, true, block_pc(0x500, 0));
  cycle = write_now(small, requests);
  check(cycle.write[1].index == 2 && cycle.write[0].index == 3 && small.pointer() == 0,
        "P2 takes the lowest invalid entry, the update the next");
}


// Block 0x4000002 (pc 0x80000040, bank 0) with history bits 0, 8 and 9 set
constexpr uint64_t kBlock = 0x4000002;
constexpr uint64_t kHistory = 0x301;

BtbWay way(unsigned off, unsigned len, unsigned kind, uint64_t target) {
  BtbWay result;
  result.valid = true;
  result.tag = 0x10000;
  result.off = off;
  result.len = len;
  result.kind = kind;
  result.target = target;
  return result;
}

TagSlot slot(unsigned tag, unsigned off, unsigned ctr) {
  TagSlot result;
  result.valid = true;
  result.tag = tag;
  result.off = off;
  result.ctr = ctr;
  return result;
}

void index_cases() {
  printf("== table indexes\n");
  check(fold(0x301, 16, 7) == 7 && fold(0x301, 8, 7) == 1 && fold(0x301, 16, 8) == 2, "history folds");
  // Nine full chunks give 0x7f, bit 63 alone gives 1
  check(fold(0xffffffffffffffffull, 64, 7) == 0x7e, "last 7-bit chunk padded with zeros");
  const TableIndex index = table_index(kBlock, kHistory);
  check(index.bank == 0 && index.set == 1 && index.btb_tag == 0x10000 && index.bim_row == 1, "BTB set and tag");
  check(index.tag_row[0] == 0 && index.tag_row[1] == 3 && index.tag_row[3] == 3, "tagged rows");
  check(index.tag_tag[0] == 2 && index.tag_tag[1] == 0xe && index.tag_tag[3] == 0xe, "tagged tags");
  check(index.itt_row == 6 && index.itt_tag == 2, "indirect row and tag");
  BtbWay ways[4];
  ways[1] = way(15, 2, kKindJump, 0x80000402);
  uint32_t words[9];
  pack_btb_row(ways, words);
  // Way 1 starts at bit 72: valid, tag 0x10000 at 73, off 15 at 97, kind 2 at 101, len code 1 at 104
  check(words[2] == (1u << 8 | 0x10000u << 9) && words[3] == (15u << 1 | 2u << 5 | 1u << 8 | 0x40000201u << 10),
        "BTB row packing of way 1");
  TagSlot slots[2] = {TagSlot(), slot(0xe, 3, 5)};
  check(pack_tag_row(slots) == (1u | 0xeu << 1 | 3u << 9 | 5u << 13) << 16, "tagged row packing");
}

// Conditional branch at 3 (2 halfwords) and a jump at 9, tagged table 2 provides at 3
void decision_cases() {
  printf("== P2 decisions\n");
  RefTables tables;
  tables.reset();
  tables.set_way(0, 1, 0, way(3, 2, kKindCond, 0x80000100));
  tables.set_way(0, 1, 2, way(9, 2, kKindJump, 0x80000200));
  tables.set_bimodal(0, 1, 1u << 6);
  tables.set_slot(0, 1, 3, 1, slot(0xe, 3, 5), false);
  TableRows rows = tables.read(kBlock, kHistory);
  Direction direction = tables.direction(rows, 3);
  check(direction.provider == 1 && direction.slot == 1 && direction.taken && !direction.alt_taken,
        "table 2 provides taken, the bimodal alternate says not taken");
  Decision decision = decide(tables, rows, 0, 0);
  check(decision.exit && decision.end_off == 4 && decision.kind == kKindCond && decision.target == 0x80000100,
        "exit at the conditional branch");
  check(!decision.quiet, "counter 5 is not quiet");
  decision = decide(tables, rows, 4, 0);
  check(decision.end_off == 10 && decision.kind == kKindJump && decision.target == 0x80000200 && decision.quiet,
        "from offset 4 the jump is the exit, quiet");

  // Saturated counter: quiet only once the useful bit would not change
  tables.set_slot(0, 1, 3, 1, slot(0xe, 3, 7), false);
  rows = tables.read(kBlock, kHistory);
  check(!decide(tables, rows, 0, 0).quiet, "saturated provider with a clear useful bit and a disagreeing alternate");
  tables.set_slot(0, 1, 3, 1, slot(0xe, 3, 7), true);
  rows = tables.read(kBlock, kHistory);
  check(decide(tables, rows, 0, 0).quiet, "saturated provider with its useful bit set");

  // Another history misses the tagged slot, so the bimodal counter decides
  rows = tables.read(kBlock, 0);
  decision = decide(tables, rows, 0, 0);
  check(decision.end_off == 10 && decision.kind == kKindJump, "bimodal not taken, the jump exits");

  // Indirect table hit replaces the jump's target
  IttRow itt;
  itt.valid = true;
  itt.tag = 2;
  itt.target = 0x80000300;
  itt.conf = 3;
  tables.set_itt(0, 6, itt);
  tables.set_slot(0, 1, 3, 1, slot(0xe, 3, 2), false);
  rows = tables.read(kBlock, kHistory);
  decision = decide(tables, rows, 0, 0);
  check(decision.end_off == 10 && decision.target == 0x80000300 && !decision.quiet,
        "indirect table target, not quiet because the BTB target differs");

  // Indirect jump with an indirect-table miss and its target in the BTB is quiet
  RefTables missing;
  missing.reset();
  missing.set_way(0, 1, 0, way(6, 2, kKindInd, 0x80000800));
  rows = missing.read(kBlock, kHistory);
  decision = decide(missing, rows, 0, 0);
  check(decision.end_off == 7 && decision.kind == kKindInd && decision.target == 0x80000800 && decision.quiet,
        "indirect jump missing in the indirect table with the BTB target is quiet");

  // Return takes the return-stack top
  tables.set_way(0, 1, 3, way(1, 1, kKindRet, 0x80000600));
  rows = tables.read(kBlock, kHistory);
  decision = decide(tables, rows, 0, 0x80001234);
  check(decision.end_off == 1 && decision.kind == kKindRet && decision.target == 0x80001234 && decision.quiet,
        "return exit from the stack top");
  check(decide(tables, rows, 12, 0).exit == false && decide(tables, rows, 12, 0).target == 0x80000060,
        "no branch at or after the start offset falls through");
}

FtqWrite entry(unsigned start_off, unsigned end_off, unsigned kind, uint64_t target) {
  FtqWrite result;
  result.start_pc = block_pc(kBlock, start_off);
  result.end_off = end_off;
  result.taken = true;
  result.kind = kind;
  result.target = target;
  result.meta = 1u;
  return result;
}

// Jump at 9 is quiet from offset 4, the conditional branch at 3 has counter 5 and is not
void pair_verify_cases() {
  printf("== P2 on a pair\n");
  RefTables tables;
  tables.reset();
  tables.set_way(0, 1, 0, way(3, 2, kKindCond, 0x80000100));
  tables.set_way(0, 1, 2, way(9, 2, kKindJump, 0x80000200));
  tables.set_slot(0, 1, 3, 1, slot(0xe, 3, 5), false);
  const TableRows rows[2] = {tables.read(kBlock, kHistory), tables.read(kBlock, kHistory)};

  // Pass both entries
  FtqWrite entries[2] = {entry(4, 10, kKindJump, 0x80000200), entry(0, 4, kKindCond, 0x80000100)};
  PairVerdict result = verify_pair(tables, entries, rows, 2);
  check(!result.override && result.verify == 2 && result.verify_quiet == 1,
        "both passed, QUIET of entry 0 alone in bit 0");
  check(verify_pair(tables, entries, rows, 1).verify == 1 && verify_pair(tables, entries, rows, 1).verify_quiet == 1,
        "a single entry passed with its QUIET");

  // Override of entry 1 after a passed entry 0
  entries[1] = entry(0, 10, kKindJump, 0x80000200);
  result = verify_pair(tables, entries, rows, 2);
  check(result.override && result.entry == 1 && result.verify == 1 && result.verify_quiet == 1,
        "entry 0 passed with QUIET before the override of entry 1");
  check(result.verdict.end_off == 4 && result.meta == 1u, "override metadata with QUIET clear for counter 5");

  // Override of entry 0 decides nothing of entry 1
  entries[0] = entry(0, 10, kKindJump, 0x80000200);
  entries[1] = entry(4, 10, kKindJump, 0x80000200);
  result = verify_pair(tables, entries, rows, 2);
  check(result.override && result.entry == 0 && result.verify == 0 && result.verify_quiet == 0,
        "override of entry 0 passes nothing");

  // Quiet override: a fall-through entry passes the quiet jump
  entries[0] = entry(4, 15, kKindNone, block_pc(kBlock + 1, 0));
  entries[0].taken = false;
  result = verify_pair(tables, entries, rows, 1);
  check(result.override && result.verdict.end_off == 10 && result.meta == (1u | kMetaQuiet),
        "override to the quiet jump sets QUIET in its metadata");

  // Removed exit: QUIET is set, although the jump's decision is not quiet
  tables.set_slot(0, 1, 3, 1, slot(0xe, 3, 1), false);
  IttRow itt;
  itt.valid = true;
  itt.tag = 2;
  itt.target = 0x80000300;
  itt.conf = 3;
  tables.set_itt(0, 6, itt);
  const TableRows not_taken[2] = {tables.read(kBlock, kHistory), tables.read(kBlock, kHistory)};
  entries[0] = entry(0, 4, kKindCond, 0x80000100);
  result = verify_pair(tables, entries, not_taken, 1);
  check(result.override && result.verdict.end_off == 4 && !result.verdict.taken && !result.decision.quiet &&
            result.meta == (1u | kMetaQuiet),
        "override that removes a taken exit sets QUIET");
}

void compare_cases() {
  printf("== compare and override\n");
  const uint64_t start = block_pc(kBlock, 0);
  Decision decision;
  decision.exit = true;
  decision.off = 3;
  decision.len = 2;
  decision.end_off = 4;
  decision.taken = true;
  decision.kind = kKindCond;
  decision.target = 0x80000100;

  // Stale L0 entry exits later: truncate
  Verdict verdict = compare(start, 10, true, kKindJump, 0x80000200, decision);
  check(!verdict.pass && verdict.end_off == 4 && verdict.taken && verdict.kind == kKindCond &&
            verdict.target == 0x80000100,
        "override truncates at the earlier exit");
  check(verdict.l0.valid && verdict.l0.block == kBlock && verdict.l0.end_off == 4 && verdict.l0.hw_len == 2 &&
            verdict.l0.next_off == 5 && verdict.l0.taken,
        "L0 request 2 with the decision");
  check(compare(start, 4, true, kKindCond, 0x80000100, decision).pass, "equal entry passes");
  verdict = compare(start, 4, true, kKindCond, 0x80000104, decision);
  check(!verdict.pass && verdict.target == 0x80000100, "same end, other target: override");

  // Entry exits taken at 4, the decision has its exit at 10: the taken exit is removed
  Decision later = decision;
  later.off = 9;
  later.end_off = 10;
  later.kind = kKindJump;
  later.target = 0x80000200;
  verdict = compare(start, 4, true, kKindCond, 0x80000100, later);
  check(!verdict.pass && verdict.end_off == 4 && !verdict.taken && verdict.kind == 0 && verdict.target == 0x8000004a,
        "override removes the taken exit and continues at halfword 5");
  check(verdict.l0.end_off == 10 && verdict.l0.kind == kKindJump, "L0 request 2 still writes the decision");

  // Fall-through entry and no exit: compare on end_off alone
  Decision none;
  none.target = 0x80000060;
  check(compare(start, 15, false, 0, 0x80000060, none).pass, "fall-through entry passes");
  verdict = compare(start, 15, false, 0, 0x80000060, decision);
  check(!verdict.pass && verdict.end_off == 4 && verdict.taken, "fall-through entry with a new exit");

  // Straddling exit keeps its first halfword in the L0
  Decision straddle = decision;
  straddle.off = 15;
  straddle.end_off = 15;
  verdict = compare(start, 15, false, 0, 0x80000060, straddle);
  check(verdict.l0.end_off == 15 && verdict.l0.hw_len == 1 && verdict.l0.next_off == 1,
        "straddling exit trains hw_len 1 and next_off 1");

  // Fused auipc/jalr call of four halfwords at 12, which ends at the block end
  Decision fused = decision;
  fused.off = 12;
  fused.len = 4;
  fused.end_off = 15;
  fused.kind = kKindCall;
  verdict = compare(start, 15, false, 0, 0x80000060, fused);
  check(verdict.l0.end_off == 15 && verdict.l0.hw_len == 4 && verdict.l0.next_off == 0,
        "fused call ending at 15 trains hw_len 4 and next_off 0");
  verdict = compare(start, 15, false, 0, 0x80000060, none);
  check(verdict.pass, "no exit at end 15 passes");
  verdict = compare(start, 4, true, kKindCond, 0x80000100, none);
  check(!verdict.pass && verdict.l0.hw_len == 1 && verdict.l0.next_off == 0, "decision without exit has next_off 0");
}

UpdateRecord main_record(unsigned off, unsigned hw_len, unsigned kind, bool taken, uint64_t target) {
  UpdateRecord result = record(block_pc(kBlock, 0), off, hw_len, kind, taken, target);
  result.hist = kHistory;
  return result;
}

void return_way_cases() {
  printf("== BTB ways of returns\n");
  RefTables tables;
  tables.reset();
  TableRows rows = tables.read(kBlock, kHistory);
  TrainWrite write = tables.train(rows, record_exit(main_record(1, 1, kKindRet, true, 0x80000600)));
  check(write.btb && write.ways[0] == way(1, 1, kKindRet, 0x80000600), "a new return way takes the target");
  tables.write(write);
  rows = tables.read(kBlock, kHistory);
  write = tables.train(rows, record_exit(main_record(1, 1, kKindRet, true, 0x80000700)));
  check(!write.btb, "a return way keeps its old target");
}

void table_training_cases() {
  printf("== training of the main tables\n");
  RefTables tables;
  tables.reset();
  tables.set_way(0, 1, 0, way(3, 2, kKindCond, 0x80000100));
  tables.set_bimodal(0, 1, 1u << 6);
  tables.set_slot(0, 0, 0, 0, slot(0x55, 7, 4), true);
  tables.set_slot(0, 0, 0, 1, slot(0x56, 7, 4), true);
  tables.set_slot(0, 1, 3, 0, slot(0x57, 7, 4), false);

  // Bimodal provider wrong: table 1 is full of useful slots, table 2 takes its invalid slot
  TableRows rows = tables.read(kBlock, kHistory);
  TrainWrite write = tables.train(rows, record_exit(main_record(3, 2, kKindCond, true, 0x80000100)));
  check(!write.btb && write.bim && write.bim_data == 2u << 6, "bimodal counter 1 to 2, BTB unchanged");
  check(!write.tag[0] && write.tag[1] && !write.tag[2] && write.slots[1][1] == slot(0xe, 3, 4) &&
            write.slots[1][0] == slot(0x57, 7, 4),
        "allocation in table 2, invalid slot, counter 4");
  check(!write.useful[0] && !write.useful[1] && !write.itt && !write.useful_clear, "no useful bit changes");
  tables.write(write);

  // Provider table 2 now wrong with a disagreeing alternate: useful bit clear stays, counter down
  rows = tables.read(kBlock, kHistory);
  write = tables.train(rows, record_exit(main_record(3, 2, kKindCond, false, 0x80000008)));
  check(write.tag[1] && write.slots[1][1].ctr == 3 && !write.bim, "provider counter 4 to 3");
  check(write.tag[2] && write.slots[2][0] == slot(0xe, 3, 3), "allocation in table 3, counter 3");
  tables.write(write);

  // Bimodal provider wrong again, only table 4 has a slot with a clear useful bit
  RefTables full;
  full.reset();
  full.set_way(0, 1, 0, way(3, 2, kKindCond, 0x80000100));
  full.set_bimodal(0, 1, 1u << 6);
  const unsigned rows_of[4] = {0, 3, 3, 3};
  for (unsigned t = 0; t < 4; t++)
    for (unsigned s = 0; s < 2; s++) full.set_slot(0, t, rows_of[t], s, slot(0x50 + 2 * t + s, 7, 4), true);
  full.set_slot(0, 3, 3, 0, slot(0x56, 7, 4), false);
  rows = full.read(kBlock, kHistory);
  write = full.train(rows, record_exit(main_record(3, 2, kKindCond, true, 0x80000100)));
  check(write.tag[3] && write.slots[3][0] == slot(0xe, 3, 4) && write.slots[3][1] == slot(0x57, 7, 4) &&
            !write.tag[0] && !write.tag[1] && !write.tag[2],
        "table 4 slot 0 has its useful bit clear");

  // No table above has one: clear the useful bits of every row above the bimodal provider
  full.set_slot(0, 3, 3, 0, slot(0x56, 7, 4), true);
  rows = full.read(kBlock, kHistory);
  write = full.train(rows, record_exit(main_record(3, 2, kKindCond, true, 0x80000100)));
  check(!write.tag[0] && !write.tag[1] && !write.tag[2] && !write.tag[3] && write.useful[0] && write.useful[3] &&
            !write.useful_bits[0][0] && !write.useful_bits[3][1] && write.bim,
        "useful bits of all four rows cleared, no allocation");

  // Taken jump into a full set: round-robin victim, no indirect row for a new direct jump
  for (unsigned w = 0; w < 4; w++) {
    BtbWay other = way(w, 1, kKindJump, 0x80000800);
    other.tag = 0x20000 + w;
    tables.set_way(0, 1, w, other);
  }
  rows = tables.read(kBlock, kHistory);
  write = tables.train(rows, record_exit(main_record(6, 2, kKindJump, true, 0x80000900)));
  check(write.btb && write.ways[0] == way(6, 2, kKindJump, 0x80000900) && write.rr_advance, "way 0 from the pointer");
  check(!write.itt && !write.itt_data.valid, "jump without a BTB way allocates no indirect row");
  tables.write(write);
  check(tables.round_robin(0) == 1, "pointer advances");

  // Retarget the jump: its way holds another target, so the indirect table allocates
  rows = tables.read(kBlock, kHistory);
  write = tables.train(rows, record_exit(main_record(6, 2, kKindJump, true, 0x80000a00)));
  check(write.btb && write.ways[0].target == 0x80000a00 && !write.rr_advance, "way 0 takes the new target");
  check(write.itt && write.itt_row == 6 && write.itt_data.valid && write.itt_data.tag == 2 &&
            write.itt_data.target == 0x80000a00 && write.itt_data.conf == 0,
        "retargeted jump allocates an indirect row");
  tables.write(write);
  rows = tables.read(kBlock, kHistory);
  write = tables.train(rows, record_exit(main_record(6, 2, kKindJump, true, 0x80000b00)));
  check(write.itt && write.itt_data.target == 0x80000b00 && write.itt_data.conf == 0,
        "confidence 0: the target is replaced");
  tables.write(write);
  rows = tables.read(kBlock, kHistory);
  write = tables.train(rows, record_exit(main_record(6, 2, kKindJump, true, 0x80000b00)));
  check(!write.btb && write.itt && write.itt_data.conf == 1, "same target raises the confidence");
  write = tables.train(rows, record_exit(main_record(6, 2, kKindJump, false, 0x80000048)));
  check(write.btb && !write.ways[0].valid && !write.itt, "not-taken jump clears its way");

  // Allocate on an indirect-table miss for retargeted ways and indirect jumps without a way
  RefTables fresh;
  fresh.reset();
  rows = fresh.read(kBlock, kHistory);
  write = fresh.train(rows, record_exit(main_record(6, 2, kKindJump, true, 0x80000900)));
  check(write.btb && !write.itt, "direct jump missing in the BTB allocates nothing");
  write = fresh.train(rows, record_exit(main_record(6, 2, kKindCall, true, 0x80000900)));
  check(write.btb && !write.itt, "call missing in the BTB allocates nothing");
  write = fresh.train(rows, record_exit(main_record(6, 2, kKindInd, true, 0x80000900)));
  check(write.btb && write.itt && write.itt_row == 6 && write.itt_data.valid && write.itt_data.tag == 2 &&
            write.itt_data.target == 0x80000900 && write.itt_data.conf == 0,
        "indirect jump missing in the BTB allocates");
  fresh.set_way(0, 1, 0, way(6, 2, kKindCall, 0x80000800));
  rows = fresh.read(kBlock, kHistory);
  write = fresh.train(rows, record_exit(main_record(6, 2, kKindCall, true, 0x80000900)));
  check(write.btb && write.itt && write.itt_data.valid && write.itt_data.tag == 2 &&
            write.itt_data.target == 0x80000900 && write.itt_data.conf == 0,
        "call whose way holds another target allocates");
  write = fresh.train(rows, record_exit(main_record(6, 2, kKindCall, true, 0x80000800)));
  check(!write.btb && !write.itt, "call whose way holds its target allocates nothing");
  fresh.set_way(0, 1, 0, way(6, 2, kKindInd, 0x80000800));
  rows = fresh.read(kBlock, kHistory);
  write = fresh.train(rows, record_exit(main_record(6, 2, kKindInd, true, 0x80000800)));
  check(!write.btb && !write.itt && !write.itt_data.valid, "indirect jump whose way holds its target allocates nothing");
  write = fresh.train(rows, record_exit(main_record(6, 2, kKindInd, true, 0x80000900)));
  check(write.btb && write.itt && write.itt_data.valid && write.itt_data.tag == 2 &&
            write.itt_data.target == 0x80000900 && write.itt_data.conf == 0,
        "indirect jump whose way holds another target allocates");

  // Indirect jump with no way of its own in an occupied set allocates
  write = fresh.train(rows, record_exit(main_record(9, 2, kKindInd, true, 0x80000900)));
  check(write.btb && write.itt && write.itt_data.valid && write.itt_data.tag == 2 &&
            write.itt_data.target == 0x80000900 && write.itt_data.conf == 0,
        "indirect jump with no BTB way allocates");

  // Skip rule
  UpdateRecord quiet = main_record(3, 2, kKindCond, true, 0x80000100);
  quiet.meta = kMetaQuiet;
  quiet.end_off = 4;
  quiet.pred_taken = true;
  quiet.pred_kind = kKindCond;
  quiet.pred_target = 0x80000100;
  check(training_skipped(quiet), "quiet record resolved as predicted is skipped");
  quiet.end_off = 5;
  check(!training_skipped(quiet), "other end offset trains");
  quiet.meta = kMetaHistAdj | 2u << kMetaHistTop;
  quiet.hist = 0x5;
  check(lookup_history(quiet) == (1ull | 2ull << 62), "adjusted lookup history");
}

void return_stack_cases() {
  printf("== return stack\n");
  RefRas ras;
  ras.reset();
  ras.state = ras.apply(ras.state, kRasPush, 0x100);
  ras.state = ras.apply(ras.state, kRasPush, 0x200);
  check(ras.top() == 0x200 && ras.second() == 0x100 && ras.state.sp == 2 && ras.state.wptr == 2, "two pushes");
  ras.state = ras.apply(ras.state, kRasPop, 0);
  check(ras.top() == 0x100 && ras.state.top == 0, "pop follows the link");
  ras.state = ras.apply(ras.state, kRasPop, 0);
  check(ras.top() == 0 && ras.state.top == 2 && ras.state.sp == 0, "pop of the last live slot reads the stack");

  // 33 calls, all committed: the stack wraps onto its oldest address
  RefRas full;
  full.reset();
  for (unsigned i = 1; i <= 33; i++) full.state = full.apply(full.state, kRasPush, 0x1000 * i);
  check(full.top() == 0x21000 && full.state.sp == 1 && full.state.wptr == 33, "33 speculative pushes");
  for (unsigned i = 1; i <= 33; i++) full.commit(kRasPush, 0x1000 * i);
  check(!full.live(full.state.top) && full.top() == 0x21000 && full.committed[1] == 0x21000,
        "committed stack holds the 33rd call at position 1");
  for (unsigned i = 0; i < 31; i++) full.state = full.apply(full.state, kRasPop, 0);
  check(full.top() == 0x2000 && full.second() == 0x21000, "31 pops reach the second call, the wrapped one below it");
  full.state = full.apply(full.state, kRasPop, 0);
  check(full.top() == 0x21000, "pop below the bottom reads the wrapped position");

  // Call and return in one pair while the stack is full
  RefPredictor predictor;
  predictor.reset(block_pc(0x201, 0));
  for (unsigned i = 1; i <= 32; i++) predictor.ras.commit(kRasPush, 0x1000 * i);
  predictor.ras.state.sp = 0;
  L0Request requests[3];
  requests[0] = request(0x202, 5, true, block_pc(0x300, 0));
  requests[0].kind = kKindRet;
  write_now(predictor.l0, requests);
  requests[0] = request(0x201, 3, true, block_pc(0x202, 2));
  requests[0].kind = kKindCall;
  write_now(predictor.l0, requests);

  // Reach the call block through the link of a jump from block 0x200
  requests[0] = request(0x200, 3, true, block_pc(0x201, 0));
  write_now(predictor.l0, requests);
  predictor.flush(block_pc(0x200, 0), 0, 0);
  FtqWrite out[2];
  predictor.advance(out, predictor.predict(false, out), 31);
  check(predictor.follows_link() && predictor.pc() == block_pc(0x201, 0) && predictor.ras.state.pack() == 0,
        "jump to the call block leaves the stack as it was");
  check(predictor.predict(false, out) == 2, "call block and return block form a pair");
  check(out[0].kind == kKindCall && out[0].ras == 0 && out[1].ras == RasCheckpoint{0, 1, 1}.pack(),
        "entry 1 checkpoint after the push");
  check(out[1].kind == kKindRet && out[1].target == block_pc(0x201, 4), "return takes the address after the call");
  predictor.advance(out, 2, 0);
  check(predictor.ras.state.sp == 0 && predictor.ras.top() == 0x20000 && predictor.pc() == block_pc(0x201, 4),
        "back at position 0, which holds the 32nd call");

  // Return whose stored target differs from the top uses one port
  predictor.reset(block_pc(0x202, 0));
  requests[0] = request(0x301, 5, true, block_pc(0x302, 0));
  write_now(predictor.l0, requests);
  requests[0] = request(0x202, 5, true, block_pc(0x301, 0));
  requests[0].kind = kKindRet;
  write_now(predictor.l0, requests);
  requests[0] = request(0x200, 3, true, block_pc(0x202, 0));
  write_now(predictor.l0, requests);
  predictor.flush(block_pc(0x200, 0), 0, 0);
  predictor.advance(out, predictor.predict(false, out), 0);
  check(predictor.follows_link() && predictor.pc() == block_pc(0x202, 0), "return block read through a link");
  check(predictor.predict(false, out) == 1 && out[0].target == 0, "return to the stack top, port 2 off");
  predictor.ras.committed[0] = block_pc(0x301, 0);
  check(predictor.predict(false, out) == 2 && out[0].target == block_pc(0x301, 0), "stored target equals the top");
  check((out[1].meta & kMetaHistAdj) && ((out[1].meta >> kMetaHistTop) & 3) == 0, "second entry marks HIST_ADJ");
  check(!(out[0].meta & kMetaQuiet) && !(out[1].meta & kMetaQuiet), "P1 writes QUIET as 0");
}

// Calls that end at or past the block end push the address after the whole call
void straddling_call_cases() {
  printf("== straddling calls\n");
  const L0Request call15 = training_request(record(block_pc(0x401, 0), 15, 2, kKindCall, true, block_pc(0x500, 0)));
  const L0Request fused4 = training_request(record(block_pc(0x601, 0), 12, 4, kKindCall, true, block_pc(0x500, 0)));
  const L0Request fused3 = training_request(record(block_pc(0x603, 0), 13, 3, kKindCall, true, block_pc(0x500, 0)));
  check(call15.end_off == 15 && call15.hw_len == 1 && call15.next_off == 1, "4-byte call at 15 trains next_off 1");
  check(fused4.end_off == 15 && fused4.hw_len == 4 && fused4.next_off == 0,
        "auipc and jalr at 12 train end 15, hw_len 4, next_off 0");
  check(fused3.end_off == 15 && fused3.hw_len == 3 && fused3.next_off == 0,
        "auipc at 13 and c.jalr at 15 train end 15, hw_len 3, next_off 0");

  // Exit and return address of each entry
  RefL0 l0;
  l0.reset();
  L0Request requests[3];
  requests[0] = call15;
  write_now(l0, requests);
  requests[0] = fused4;
  write_now(l0, requests);
  requests[0] = fused3;
  write_now(l0, requests);
  check(exit_pc(l0.entry(0)) == block_pc(0x401, 15) && after_exit(l0.entry(0)) == block_pc(0x402, 1),
        "4-byte call at 15 exits at 15 and returns to halfword 1 of the next block");
  check(exit_pc(l0.entry(1)) == block_pc(0x601, 12) && after_exit(l0.entry(1)) == block_pc(0x602, 0),
        "fused call at 12 exits at 12 and returns to halfword 0 of the next block");
  check(exit_pc(l0.entry(2)) == block_pc(0x603, 13) && after_exit(l0.entry(2)) == block_pc(0x604, 0),
        "fused call at 13 exits at 13 and returns to halfword 0 of the next block");
  requests[0] = training_request(record(block_pc(0x401, 0), 15, 1, kKindCall, true, block_pc(0x500, 0)));
  const L0Cycle cycle = write_now(l0, requests);
  check(cycle.change[0] && cycle.write[0].valid && l0.entry(0).next_off == 0 && after_exit(l0.entry(0)) == block_pc(0x402, 0),
        "a 2-byte call at 15 changes next_off alone and returns to halfword 0");

  // Call in entry 0, return in entry 1: Q jumps to C, whose call at 15 goes to F
  RefPredictor predictor;
  predictor.reset(block_pc(0x400, 0));
  requests[0] = training_request(record(block_pc(0x500, 0), 1, 2, kKindRet, true, block_pc(0x402, 1)));
  write_now(predictor.l0, requests);
  requests[0] = call15;
  write_now(predictor.l0, requests);
  requests[0] = request(0x400, 3, true, block_pc(0x401, 0));
  write_now(predictor.l0, requests);
  predictor.flush(block_pc(0x400, 0), 0, 0);
  FtqWrite out[2];
  predictor.advance(out, predictor.predict(false, out), 0);
  check(predictor.follows_link() && predictor.predict(false, out) == 2, "call block and return block form a pair");
  check(out[0].exit == block_pc(0x401, 15) && out[0].push == block_pc(0x402, 1) && out[1].ras_top == block_pc(0x402, 1) &&
            out[1].target == block_pc(0x402, 1),
        "the return in entry 1 takes halfword 1 of the block after the call");
  predictor.advance(out, 2, 1);
  check(predictor.pc() == block_pc(0x402, 1) && predictor.ras.state.sp == 0, "P1 continues at halfword 1");

  // Call in entry 1: S jumps to R, which jumps to C
  predictor.reset(block_pc(0x420, 0));
  requests[0] = call15;
  write_now(predictor.l0, requests);
  requests[0] = request(0x410, 3, true, block_pc(0x401, 0));
  write_now(predictor.l0, requests);
  requests[0] = request(0x420, 3, true, block_pc(0x410, 0));
  write_now(predictor.l0, requests);
  predictor.flush(block_pc(0x420, 0), 0, 0);
  predictor.advance(out, predictor.predict(false, out), 0);
  check(predictor.follows_link() && predictor.predict(false, out) == 2 && out[1].kind == kKindCall,
        "the call block is entry 1 of a pair");
  check(out[1].push == block_pc(0x402, 1), "entry 1 pushes halfword 1 of the block after the call");
  predictor.advance(out, 2, 1);
  check(predictor.ras.top() == block_pc(0x402, 1) && predictor.ras.state.sp == 1 && predictor.pc() == block_pc(0x500, 0),
        "the stack top after the pair is halfword 1 of the block after the call");

  // Fused call ending at 15 in entry 0
  predictor.reset(block_pc(0x600, 0));
  requests[0] = fused4;
  write_now(predictor.l0, requests);
  predictor.flush(block_pc(0x601, 0), 0, 0);
  check(predictor.predict(false, out) == 1 && out[0].exit == block_pc(0x601, 12) && out[0].push == block_pc(0x602, 0),
        "fused call at 12 pushes halfword 0 of the next block");
}

}  // namespace

int main() {
  history_cases();
  training_cases();
  l0_cases();
  pair_cases();
  write_timing_cases();
  victim_cases();
  index_cases();
  decision_cases();
  compare_cases();
  pair_verify_cases();
  table_training_cases();
  return_way_cases();
  return_stack_cases();
  straddling_call_cases();
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
