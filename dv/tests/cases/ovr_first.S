// Override of the first entry after a redirect

// A random branch R is mispredicted about half the time, so its taken and
// its fall-through successors are often the first entry after a redirect.
// In the first phase each successor holds a branch C that follows an earlier
// random branch P. The L0 keeps C's last outcome, the tagged tables learn C
// from the history, and P2 overrides the first entry, on the micro-op cache
// path when the L0's end finds a resident entry and on the decode path
// otherwise. In the second phase a chain of 72 taken jumps evicts every L0
// entry, so P1 predicts each successor as a fall-through to halfword 15 and
// P2 ends it earlier from the main BTB. The taken successor then has illegal
// encodings beyond its new end, and the fall-through successor a 4-byte
// instruction at halfword 15 whose tail is fetched from the next block.

#include "common.h"

#define PHASE1_ITERATIONS 200
#define PHASE2_ITERATIONS 32

// Advance the 16-bit Fibonacci LFSR in s3 (taps 16, 14, 13, 11)
#define LFSR_STEP         \
  srli t1, s3, 2;         \
  xor t0, s3, t1;         \
  srli t1, s3, 3;         \
  xor t0, t0, t1;         \
  srli t1, s3, 5;         \
  xor t0, t0, t1;         \
  andi t0, t0, 1;         \
  srli s3, s3, 1;         \
  slli t0, t0, 15;        \
  or s3, s3, t0

TEST_BEGIN

  .text
main:
  li s3, 0x6b35
  li s1, 0
  li s2, PHASE1_ITERATIONS
  j p1_loop

  // Phase 1: P takes bit 0, R bit 1, C in either successor follows P
  .balign 32
p1_loop:
  LFSR_STEP
  j p1_p

  .balign 32
p1_p:
  andi t0, s3, 1
  beqz t0, 1f
  addi a1, a1, 1
1:
  j p1_r

  // R ends its block, so its fall-through successor starts a block
  .balign 32
  .option push
  .option norvc
p1_r:
  andi t1, s3, 2
  nop
  nop
  nop
  nop
  nop
  nop
  bnez t1, p1_taken
p1_fall:
  andi t0, s3, 1
  bnez t0, p1_c_taken
  addi a2, a2, 1
  addi a2, a2, 2
  addi a2, a2, 3
  j p1_next

  .balign 32
p1_taken:
  andi t0, s3, 1
  bnez t0, p1_c_taken
  addi a3, a3, 1
  addi a3, a3, 2
  addi a3, a3, 3
  j p1_next
  .option pop

  .balign 32
p1_c_taken:
  addi a4, a4, 1
  j p1_next

  .balign 32
p1_next:
  addi s1, s1, 1
  bne s1, s2, p1_loop

  // Phase 2
  li s1, 0
  li s2, PHASE2_ITERATIONS
  j p2_loop

  .balign 32
p2_loop:
  LFSR_STEP
  j thrash

  // One taken jump per block, more blocks than the L0 holds
  .balign 32
thrash:
  .rept 72
  j 2f
  .balign 32
2:
  .endr
  j p2_r

  .balign 32
  .option push
  .option norvc
p2_r:
  andi t1, s3, 2
  nop
  nop
  nop
  nop
  nop
  nop
  bnez t1, p2_taken

  // Fall-through successor: a jump at halfword 2 and, never reached, a
  // 4-byte instruction at halfword 15 that straddles into the next block
p2_fall:
  addi a5, a5, 1
  j p2_next
  nop
  nop
  nop
  nop
  nop
  .hword 0x0001
  .hword 0x0513
  .hword 0x0015
  .rept 15
  .hword 0x0001
  .endr

  // Taken successor: a jump at halfword 2 and illegal encodings after it
  .balign 32
p2_taken:
  addi a6, a6, 1
  j p2_next
  .rept 12
  .hword 0x0000
  .endr
  .option pop

  .balign 32
p2_next:
  addi s1, s1, 1
  bne s1, s2, p2_loop
  TEST_PASS

  // Marks the program as one that must cause overrides, and asks for first
  // entry overrides on both paths
  .globl af_expect_override
  .set af_expect_override, 1
  .globl af_cover_first_ovr_uc
  .set af_cover_first_ovr_uc, 1
  .globl af_cover_first_ovr_dec
  .set af_cover_first_ovr_dec, 1

  // Asks for first-entry overrides at both successors of the second phase
  .globl af_first_ovr_at_illegal
  .set af_first_ovr_at_illegal, p2_taken
  .globl af_first_ovr_at_straddle
  .set af_first_ovr_at_straddle, p2_fall

TEST_END
