// Taken predictions per cycle on a four-block loop held in the L0 BTB

// Every block ends in a taken jump or branch and the blocks alternate in
// parity, so each P1 cycle can predict a pair. The testbench measures FTQ
// writes with taken set over 10,000 cycles after the warm-up iterations.

#include "common.h"

#define TAKEN_ITERS 6000

TEST_BEGIN

  .text
main:
  li s1, TAKEN_ITERS
  j block_a

  // Even, odd, even, odd
  .balign 64
  .globl af_perf_taken_head
af_perf_taken_head:
block_a:
  addi a0, a0, 1
  j block_b
  .balign 64
  .skip 32
block_b:
  addi a1, a1, 1
  j block_c
  .balign 64
block_c:
  addi a2, a2, 1
  j block_d
  .balign 64
  .skip 32
block_d:
  addi s1, s1, -1
  bnez s1, block_a

  TEST_PASS

TEST_END
