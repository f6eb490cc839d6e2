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

L0Cycle train(RefL0 &l0, const UpdateRecord &first, const UpdateRecord *second = nullptr) {
  L0Request requests[3];
  requests[0] = training_request(first);
  if (second) requests[1] = training_request(*second);
  return l0.step(requests);
}

L0Request request(uint64_t block, unsigned end_off, bool taken, uint64_t target) {
  L0Request result;
  result.valid = true;
  result.block = block;
  result.end_off = end_off;
  result.hw_len = taken ? 2 : 1;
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
  check(taken.valid && taken.block == 0x4000000 && taken.end_off == 7 && taken.hw_len == 2 && taken.taken &&
            taken.kind == 1 && taken.target == 0x80000120,
        "taken record at offset 6, 2 halfwords");
  L0Request straddle = training_request(record(0x80000000, 15, 2, 2, true, 0x80000400));
  check(straddle.valid && straddle.end_off == 15 && straddle.hw_len == 1,
        "taken exit at offset 15 clips end_off to 15 and trains hw_len 1");
  L0Request last_two = training_request(record(0x80000000, 14, 2, 1, true, 0x80000400));
  check(last_two.valid && last_two.end_off == 15 && last_two.hw_len == 2, "taken exit at offset 14 ends at 15");
  RefL0 l0;
  l0.reset();
  L0Request requests[3] = {straddle, L0Request(), L0Request()};
  l0.step(requests);
  check(exit_pc(l0.entry(0)) == 0x8000001e, "straddling exit folds the history at halfword 15");
  L0Request through = training_request(record(0x80000000, 14, 2, 1, false, 0x80000020));
  check(through.valid && through.end_off == 15 && !through.taken && through.kind == 0 &&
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

  // Pair of different parity, then a flush back to A
  RefPredictor predictor(true);
  predictor.reset(0x80000000);
  predictor.l0 = l0;
  FtqWrite pair[2];
  unsigned count = predictor.predict(false, pair);
  check(count == 2, "A and B form a pair");
  check(pair[0].start_pc == 0x80000000 && pair[0].end_off == 7 && pair[0].taken && pair[0].kind == 2 &&
            pair[0].target == 0x80000120 && pair[0].meta == 1 && pair[0].hist == 0,
        "first entry of the pair");
  // The exit of A starts at halfword 6: pc 0x8000000c folds to pair 4:3 = 1, 2:1 = 2, 32:31 = 1, so 2
  check(pair[1].start_pc == 0x80000120 && pair[1].end_off == 3 && pair[1].target == 0x80000000 &&
            pair[1].meta == 3 && pair[1].hist == 2,
        "second entry starts at A's target with A's exit in its checkpoint");
  predictor.advance(pair, count, 30);
  check(predictor.pc() == 0x80000000, "next P1 PC is the last target");
  // B's exit at halfword 3: pc 0x80000126 folds 2:1 = 3, 4:3 = 0, 6:5 = 1, 8:7 = 2, 32:31 = 1, so 1
  check(predictor.history() == ((2ull << 2) | 1), "history after the pair");
  check(predictor.checkpoint(30) == 0 && predictor.checkpoint(31) == 2, "checkpoints at the tail slots");
  count = predictor.predict(true, pair);
  check(count == 1 && pair[0].meta == 1, "CTRL bit 1 leaves one entry");
  RefPredictor single(false);
  single.reset(0x80000000);
  single.l0 = l0;
  count = single.predict(false, pair);
  check(count == 1, "build without the second port leaves one entry");

  // Miss and the flush before the first write
  RefPredictor fresh(true);
  fresh.reset(0x8000004a);
  fresh.flush(0x80000046, 0x1234);
  check(fresh.history() == 0, "flush before the first write restores nothing");
  count = fresh.predict(false, pair);
  check(count == 1 && pair[0].start_pc == 0x80000046 && pair[0].end_off == 15 && !pair[0].taken &&
            pair[0].target == 0x80000060 && pair[0].meta == 0,
        "miss gives a fall-through entry to the next block");
  fresh.advance(pair, 1, 0);
  fresh.flush(0x80000000, 0x1234);
  check(fresh.history() == 0x1234, "flush after a write restores the checkpoint");
  fresh.redirect(0x80000100, 0x10, 0x80000040, 3, true);
  check(fresh.history() == history_shift(0x10, 0x80000046) && fresh.pc() == 0x80000100,
        "redirect restores and shifts with the resolving instruction");
  fresh.redirect(0x80000100, 0x10, 0x80000040, 3, false);
  check(fresh.history() == 0x10, "not-taken redirect restores alone");
}

void pair_cases() {
  printf("== pair formation\n");
  RefPredictor predictor(true);
  predictor.reset(0x80000044);

  // One-block loop: C at 0x80000040 jumps to its own offset 2
  L0Request requests[3];
  requests[0] = request(0x4000002, 9, true, 0x80000044);
  predictor.l0.step(requests);
  check(!predictor.l0.entry(0).link_valid, "a new loop block has no link");
  predictor.l0.step(requests);
  check(predictor.l0.entry(0).link_valid && predictor.l0.entry(0).link == 0, "retrained loop links to itself");
  FtqWrite pair[2];
  unsigned count = predictor.predict(false, pair);
  check(count == 2 && pair[1].start_pc == 0x80000044 && pair[1].meta == 1, "same block twice gives two entries");

  // Equal parity: D (block 0x4000004) jumps to E (block 0x4000006)
  requests[0] = request(0x4000006, 15, false, 0x800000e0);
  predictor.l0.step(requests);
  requests[0] = request(0x4000004, 4, true, 0x800000c0);
  predictor.l0.step(requests);
  check(predictor.l0.entry(2).link_valid && predictor.l0.entry(2).link == 1, "D links to E");
  predictor.flush(0x80000080, 0);
  count = predictor.predict(false, pair);
  check(count == 1 && pair[0].target == 0x800000c0, "equal parity blocks give one entry");

  // Port 2 misses when the target offset is above the linked entry's end
  requests[0] = request(0x4000006, 2, true, 0x80000000);
  predictor.l0.step(requests);
  requests[0] = request(0x4000005, 0, true, 0x800000c8);
  predictor.l0.step(requests);
  predictor.flush(0x800000a0, 0);
  count = predictor.predict(false, pair);
  check(count == 1 && pair[0].meta == ((3u << 1) | 1), "target offset above the linked end misses port 2");
}

void victim_cases() {
  printf("== victims and two ports\n");
  RefL0 l0;
  l0.reset();
  L0Request requests[3];

  // Fill every entry, block i at entry i, each linked to block i + 1
  for (unsigned i = 0; i < kL0Entries; i++) {
    requests[0] = request(0x100 + i, 5, true, block_pc(0x100 + i + 1, 0));
    l0.step(requests);
  }
  for (unsigned i = 0; i < kL0Entries; i++) {
    requests[0] = request(0x100 + i, 5, true, block_pc(0x100 + i + 1, 0));
    l0.step(requests);
  }
  check(l0.entry(10).link_valid && l0.entry(10).link == 11, "links after retraining");
  check(!l0.entry(63).link_valid, "the last block has nothing to link to");
  requests[0] = request(0x13f, 5, true, block_pc(0x100, 0));
  l0.step(requests);
  check(l0.entry(63).link_valid && l0.entry(63).link == 0, "the last block links back to the first");
  requests[0] = request(0x200, 5, true, block_pc(0x100, 0));
  L0Cycle cycle = l0.step(requests);
  check(cycle.write[0].alloc && cycle.write[0].index == 0 && l0.pointer() == 1, "full L0 replaces at the pointer");
  check(!l0.entry(63).link_valid, "link to the victim cleared");
  check(l0.entry(0).block == 0x200 && !l0.entry(0).link_valid, "new link to the victim itself is none");
  requests[0] = request(0x201, 5, true, block_pc(0x200, 0));
  cycle = l0.step(requests);
  check(cycle.write[0].index == 1 && l0.pointer() == 2 && l0.entry(1).link_valid && l0.entry(1).link == 0,
        "second replacement links to the first");

  // Two records: record 0 without a change lets record 1 write
  requests[0] = request(0x201, 5, true, block_pc(0x200, 0));
  requests[1] = request(0x105, 7, true, block_pc(0x106, 0));
  cycle = l0.step(requests);
  check(!cycle.change[0] && cycle.change[1] && cycle.update_source == 1 && cycle.write[0].index == 5,
        "record 1 writes when record 0 changes nothing");
  requests[0] = request(0x105, 8, true, block_pc(0x106, 0));
  requests[1] = request(0x106, 8, true, block_pc(0x107, 0));
  cycle = l0.step(requests);
  check(cycle.change[0] && cycle.change[1] && cycle.update_source == 0 && l0.entry(6).end_off == 5,
        "record 1 waits when record 0 writes");
  requests[1] = L0Request();

  // P2 beats an update of the same block, both apply on different blocks
  requests[0] = request(0x107, 9, true, block_pc(0x108, 0));
  requests[2] = request(0x107, 10, true, block_pc(0x108, 0));
  cycle = l0.step(requests);
  check(cycle.update_lost && !cycle.write[0].valid && cycle.write[1].valid && l0.entry(7).end_off == 10,
        "P2 wins on the same block");
  requests[0] = request(0x108, 11, true, block_pc(0x109, 0));
  requests[2] = request(0x109, 11, true, block_pc(0x10a, 0));
  cycle = l0.step(requests);
  check(cycle.write[0].index == 8 && cycle.write[1].index == 9 && !cycle.conflict, "both apply on two blocks");

  // Placement of two writes in a full L0, pointer at 2: P2 first, then the update
  requests[0] = request(0x102, 9, true, block_pc(0x103, 0));
  requests[2] = request(0x300, 9, true, block_pc(0x103, 0));
  cycle = l0.step(requests);
  check(cycle.write[0].index == 2 && !cycle.write[0].alloc && cycle.write[1].index == 3 && cycle.write[1].alloc &&
            l0.pointer() == 4,
        "P2 victim skips the pointer entry that the update hits");
  check(!l0.entry(2).link_valid, "a new link that names the other port's victim is none");
  requests[0] = request(0x301, 9, true, block_pc(0x103, 0));
  requests[2] = request(0x302, 9, true, block_pc(0x103, 0));
  cycle = l0.step(requests);
  check(cycle.write[1].index == 4 && cycle.write[0].index == 5 && l0.pointer() == 6,
        "two victims from the pointer, P2 first");
  requests[0] = request(0x303, 9, true, block_pc(0x107, 0));
  requests[2] = request(0x106, 9, true, block_pc(0x107, 0));
  cycle = l0.step(requests);
  check(cycle.write[1].index == 6 && !cycle.write[1].alloc && cycle.write[0].index == 7 && l0.pointer() == 8,
        "update victim skips the pointer entry that P2 hits");
  check(!l0.entry(6).link_valid, "P2's new link to the update's victim is none");
  requests[0] = request(0x109, 9, true, block_pc(0x10a, 0));
  requests[2] = request(0x304, 9, true, block_pc(0x10a, 0));
  cycle = l0.step(requests);
  check(cycle.write[1].index == 8 && cycle.write[0].index == 9 && !cycle.write[0].alloc && l0.pointer() == 9,
        "pointer ends one past the last victim it supplied");

  // Two allocations with invalid entries left
  RefL0 small;
  small.reset();
  requests[2] = L0Request();
  for (unsigned i = 0; i < 2; i++) {
    requests[0] = request(0x400 + i, 3, true, block_pc(0x500, 0));
    small.step(requests);
  }
  requests[0] = request(0x402, 3, true, block_pc(0x500, 0));
  requests[2] = request(0x403, 3, true, block_pc(0x500, 0));
  cycle = small.step(requests);
  check(cycle.write[1].index == 2 && cycle.write[0].index == 3 && small.pointer() == 0,
        "P2 takes the lowest invalid entry, the update the next");
}

}  // namespace

int main() {
  history_cases();
  training_cases();
  l0_cases();
  pair_cases();
  victim_cases();
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
