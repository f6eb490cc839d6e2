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
//
// The second part makes an entry that starts inside an instruction. Block Y
// first holds a taken c.beqz at halfword 4, which the L0 and the BTB learn.
// Eight blocks 32 KB apart then take the BTB set of block Y, so only the L0
// keeps the exit. The c.beqz is then rewritten behind FENCE.I into the low
// half of a 4-byte addi at halfwords 4 and 5. P2 finds no exit in block Y
// and keeps the L0's end at offset 4 without the taken bit, so the next
// entry starts at halfword 5, inside the addi, and the check restarts it at
// halfword 6. This part runs on the decode path only, because the FENCE.I
// clears the micro-op cache. Block Y and the evictors share one instruction
// cache set, so FENCE.I is also run among the evictors to keep that set from
// evicting valid lines. Block Y is called through a register, because the
// BTB learns no direct call, and an override of the call would make block Y
// the first entry after a restart, whose successor is not checked.

#include "common.h"

#define WARM 3
#define ITERS 60
#define ROUNDS 16
#define EVICTORS 8
#define BTB_STRIDE 0x8000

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
  .globl af_bnd_at_inside
  .set af_bnd_at_inside, inside_block + 12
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

  // Keep both halfwords that are rewritten at halfword 4 of block Y
  la s3, inside_block
  lhu s4, 8(s3)
  li s5, STRADDLE_LOW
  li s0, 0
  li s1, ROUNDS
round:
  // Run the taken c.beqz of block Y
  sh s4, 8(s3)
  fence.i
  nop
  jalr s3

  // Take the BTB set of block Y with the evictors' taken branches. Their
  // lines share the instruction cache set of block Y, so a FENCE.I halfway
  // keeps the set from evicting valid lines.
  li s2, EVICTORS
  li t1, BTB_STRIDE
  add t2, s3, t1
1:
  jalr t2
  add t2, t2, t1
  addi s2, s2, -1
  li t0, EVICTORS / 2
  bne s2, t0, 3f
  fence.i
3:
  bnez s2, 1b

  // Let the evictions commit and train the BTB
  li t0, 200
2:
  addi t0, t0, -1
  bnez t0, 2b

  // Rewrite the c.beqz into the low half of the addi and run block Y
  sh s5, 8(s3)
  fence.i
  nop
  jalr s3
  addi s1, s1, -1
  bnez s1, round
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

  // Block Y and its evictors share the BTB set and bank, PC bits 14:5
  .balign BTB_STRIDE
inside_block:
  .option push
  .option norvc
  addi a1, a1, 1
  addi a2, a2, 2
  .option pop
  c.beqz s0, inside_taken
  c.nop
  .option push
  .option norvc
  addi a3, a3, 3
  .option pop
  ret

  // The taken target sits in the next block, so that no later exit of block
  // Y trains the L0 over the c.beqz
  .balign 32
inside_taken:
  ret

  .rept EVICTORS
  .balign BTB_STRIDE
  beqz s0, 3f
3:
  ret
  .endr

TEST_END
