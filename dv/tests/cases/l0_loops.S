// Loops of one, two and three blocks in every parity mix, trained into the L0 BTB

// Each block ends in a taken jump or branch, so every block has its own L0
// entry, linked to the next. Pairs of different parity, the same block twice
// and equal-parity blocks that split the pair are all formed. Some loops
// start in the middle of their first block.

#include "common.h"

#define ITERS 48

// Place the next block at an even or odd 32-byte block, padded with nops
.macro BLOCK parity
  .balign 64
  .if \parity
  .fill 8, 4, 0x00000013
  .endif
.endm

// Pad with compressed nops
.macro PAD bytes
  .fill (\bytes) / 2, 2, 0x0001
.endm

.macro LOOP1 parity, skip
  li s1, ITERS
  j 1f
  BLOCK \parity
  PAD \skip
1:
  addi a0, a0, 1
  addi s1, s1, -1
  bnez s1, 1b
.endm

.macro LOOP2 p1, p2
  li s1, ITERS
  j 1f
  BLOCK \p1
1:
  addi a1, a1, 1
  j 2f
  BLOCK \p2
2:
  addi s1, s1, -1
  bnez s1, 1b
.endm

.macro LOOP3 p1, p2, p3
  li s1, ITERS
  j 1f
  BLOCK \p1
  PAD 6
1:
  addi a2, a2, 1
  j 2f
  BLOCK \p2
2:
  addi a3, a3, 3
  j 3f
  BLOCK \p3
  PAD 12
3:
  addi s1, s1, -1
  bnez s1, 1b
.endm

TEST_BEGIN

  .text
main:
  // One block
  LOOP1 0, 0
  LOOP1 1, 0
  LOOP1 0, 20
  LOOP1 1, 26

  // Two blocks
  LOOP2 0, 1
  LOOP2 1, 0
  LOOP2 0, 0
  LOOP2 1, 1

  // Three blocks
  LOOP3 0, 0, 0
  LOOP3 0, 0, 1
  LOOP3 0, 1, 0
  LOOP3 0, 1, 1
  LOOP3 1, 0, 0
  LOOP3 1, 0, 1
  LOOP3 1, 1, 0
  LOOP3 1, 1, 1

  // Two blocks, the second reached by a branch that falls through once
  li s1, ITERS
  BLOCK 0
4:
  addi a4, a4, 1
  li t0, 20
  bne s1, t0, 5f
  addi a5, a5, 1
  BLOCK 1
5:
  addi s1, s1, -1
  bnez s1, 4b

  TEST_PASS

TEST_END
