// A spilling micro-op cache entry with its successor on the other path, both ways

// Each loop has a 4-byte instruction at halfword 15 of an even block that
// straddles into the odd block of the same line. In the first loop the even
// block fits the micro-op cache and spills, while its successor holds more
// than twelve micro-ops and runs on the decode path from halfword 1. In the
// second loop the even block is too large to fill and runs on the decode path,
// while its successor is resident: it is entered directly at halfword 1 on
// odd passes and behind the straddler on even ones, where it goes to the
// decode path without a lookup. In the third loop both blocks fit, so the
// successor of a spilling hit is looked up with key start 1. Immediates
// above 31 keep each addi at four bytes.

#include "common.h"

#define ITERS 60

TEST_BEGIN

  .text
  // Ask the testbench for the cover point of this program
  .globl af_cover_spill_hit
  .set af_cover_spill_hit, 1
main:
  la s2, scratch

  // Spilling hit, successor on the decode path
  li s1, ITERS
  j spill_a
  .balign 64
spill_a:
  addi a0, a0, 100
  addi a1, a1, 101
  addi a2, a2, 102
  addi a3, a3, 103
  addi a4, a4, 104
  addi a5, a5, 105
  addi a6, a6, 106
  c.addi s1, -1
  addi a7, a7, 107
  sd a0, 0(s2)
  sd a1, 8(s2)
  sd a2, 16(s2)
  sd a3, 24(s2)
  sd a4, 32(s2)
  sd a5, 40(s2)
  c.addi a6, 1
  c.bnez s1, spill_a
  c.j 1f
  .balign 64
1:

  // Straddler on the decode path, successor resident
  li s1, ITERS
2:
  andi t0, s1, 1
  bnez t0, 3f
  j straddle_a
3:
  j straddle_b1
  .balign 64
straddle_a:
  .rept 13
  c.addi a0, 1
  .endr
  addi a1, a1, 110
  addi a2, a2, 111
straddle_b1:
  addi a3, a3, 112
  c.addi s1, -1
  c.bnez s1, 2b
  c.j 4f
  .balign 64
4:

  // Spilling hit, successor also resident
  li s1, ITERS
  j both_a
  .balign 64
both_a:
  addi a0, a0, 120
  addi a1, a1, 121
  addi a2, a2, 122
  addi a3, a3, 123
  addi a4, a4, 124
  addi a5, a5, 125
  addi a6, a6, 126
  c.addi a7, 1
  addi a7, a7, 127
  addi a4, a4, 128
  c.addi s1, -1
  c.bnez s1, both_a

  TEST_PASS

TEST_END

  .data
  .balign 8
scratch:
  .dword 0, 0, 0, 0, 0, 0
