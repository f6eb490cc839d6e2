// Two taken branches back to the first block

// Once trained, the L0 BTB predicts each pair in one cycle through its second
// port. These loops check the stream, and perf_taken measures the rate.

#include "common.h"

TEST_BEGIN

  .text
main:
  // Jump to the next block, branch back to the first
  li s1, 60
  .balign 32
1:
  addi s1, s1, -1
  j 2f
  .balign 32
2:
  addi s2, s2, 1
  bnez s1, 1b

  // Second target in the middle of the first block
  li s1, 50
  j 3f
  .balign 32
  nop
  nop
3:
  addi s1, s1, -1
  j 4f
  .balign 32
  nop
  nop
  nop
4:
  addi s3, s3, 2
  bnez s1, 3b

  // Compressed pair, the first block far from the second
  li s1, 40
  .balign 32
5:
  c.addi s1, -1
  c.j 6f
  .rept 40
  nop
  .endr
6:
  c.addi s4, 1
  c.bnez s1, 5b

  // Both branches in one block and the second target is that block
  li s1, 45
  .balign 32
7:
  addi s1, s1, -1
  j 8f
  nop
8:
  addi s5, s5, 1
  bnez s1, 7b

  // The pair exits on alternating iterations
  li s1, 48
  .balign 32
9:
  addi s1, s1, -1
  andi t0, s1, 1
  beqz t0, 10f
  .balign 32
10:
  addi s6, s6, 1
  bnez s1, 9b

  TEST_PASS

TEST_END
