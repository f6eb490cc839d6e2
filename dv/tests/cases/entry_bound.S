// Entry boundary check on both delivery paths

// A straddle block ends with a 4-byte addi at halfword 15 whose upper half,
// the first halfword of the next block, is also a c.j. One path jumps
// straight to that c.j, so the BTB and the L0 learn a taken jump that ends
// the next block at offset 0. The other path runs through the straddle
// block, so its successor entry starts after the straddler at halfword 1 but
// is predicted to end at offset 0. That entry holds no instruction and fails
// the queue's entry boundary check.
//
// Block pair A starts a line, so both of its entries are filled and the
// check fails on the micro-op cache path. Block pair B starts in the odd
// half of a line, so its straddler crosses into the next line, its entry is
// never filled, and the check fails on the decode path.

#include "common.h"

#define WARM 3
#define ITERS 60

// Low half of addi t3, rs1, imm, whose upper half is the c.j that follows
#define STRADDLE_LOW 0x0e13

// Nine instructions up to a straddler at halfword 15, then the c.j
.macro STRADDLE_PAIR name, back
\name\()_block:
  .option push
  .option norvc
  addi a1, a1, 1
  addi a2, a2, 2
  addi a3, a3, 3
  addi a4, a4, 4
  addi a1, a1, 5
  addi a2, a2, 6
  addi a3, a3, 7
  .option pop
  c.addi a4, 1
  .2byte STRADDLE_LOW
\name\()_half:
  c.j \name\()_jump_back
  addi a5, a5, 1
  j \back
.endm

TEST_BEGIN

  .text
  // Ask the testbench for the cover points of this program
  .globl af_cover_bnd_dec
  .set af_cover_bnd_dec, 1
  .globl af_cover_bnd_uc
  .set af_cover_bnd_uc, 1
main:
  // Run pair A before its c.j is known, so that both of its entries fill
  li s1, WARM
  li s2, 0
warm:
  j a_block
warm_back:
  addi s1, s1, -1
  bnez s1, warm

  li s1, ITERS
  li s2, 1
loop:
  // Take both c.j instructions
  j a_half
a_jump_back:
  j b_half
b_jump_back:

  // Let the jumps commit and train the predictors
  li t0, 24
1:
  addi t0, t0, -1
  bnez t0, 1b

  // Run through both straddlers
  j a_block
a_back:
  j b_block
b_back:
  addi s1, s1, -1
  bnez s1, loop
  TEST_PASS

  // Pair A in one line, at its start
  .balign 64
  STRADDLE_PAIR a, a_back_select

  // Pair B from the odd half of a line into the next
  .balign 64
  .skip 32
  STRADDLE_PAIR b, b_back

  // Pair A returns to the warm-up loop until the main loop starts
a_back_select:
  beqz s2, warm_back
  j a_back

TEST_END
