// Correlated branches that only the tagged tables predict

// Each branch sits in a block of its own. The L0 keeps the last outcome of
// a block, so it is wrong on every change of direction, and the bimodal
// counters are wrong on the minority direction. The global history decides
// every branch below, so once the tagged tables have learnt them, P2
// overrides the L0 on each change.

#include "common.h"

#define ITERATIONS 240

TEST_BEGIN

  .text
main:
  li s1, 0
  li s2, ITERATIONS
  li s3, 0x1d2b
  j loop

  .balign 32
loop:
  // Advance a 16-bit Fibonacci LFSR (taps 16, 14, 13, 11)
  srli t0, s3, 0
  srli t1, s3, 2
  xor t0, t0, t1
  srli t1, s3, 3
  xor t0, t0, t1
  srli t1, s3, 5
  xor t0, t0, t1
  andi t0, t0, 1
  srli s3, s3, 1
  slli t0, t0, 15
  or s3, s3, t0
  j block_a

  // A alternates
  .balign 32
block_a:
  andi t0, s1, 1
  beqz t0, 1f
  addi a1, a1, 1
1:
  j block_b

  // B is taken three times in four
  .balign 32
block_b:
  andi t0, s1, 3
  bnez t0, 2f
  addi a2, a2, 1
2:
  j block_c

  // C follows A
  .balign 32
block_c:
  andi t0, s1, 1
  bnez t0, 3f
  addi a3, a3, 1
3:
  j block_e

  // E and F take random bits, G their exclusive OR
  .balign 32
block_e:
  andi t0, s3, 1
  beqz t0, 4f
  addi a4, a4, 1
4:
  j block_f

  .balign 32
block_f:
  andi t1, s3, 2
  beqz t1, 5f
  addi a5, a5, 1
5:
  j block_g

  .balign 32
block_g:
  srli t1, t1, 1
  xor t2, t0, t1
  beqz t2, 6f
  addi a6, a6, 1
6:
  j chain_0

  // Eight taken jumps between A and H
  .balign 32
chain_0:
  j chain_1
  .balign 32
chain_1:
  j chain_2
  .balign 32
chain_2:
  j chain_3
  .balign 32
chain_3:
  j chain_4
  .balign 32
chain_4:
  j chain_5
  .balign 32
chain_5:
  j chain_6
  .balign 32
chain_6:
  j chain_7
  .balign 32
chain_7:
  j block_h

  // H follows A across the chain, which needs a longer history
  .balign 32
block_h:
  andi t0, s1, 1
  beqz t0, 7f
  addi a7, a7, 1
7:
  addi s1, s1, 1
  bne s1, s2, loop
  TEST_PASS

  // Marks the program as one that must cause overrides
  .globl af_expect_override
  .set af_expect_override, 1

TEST_END
