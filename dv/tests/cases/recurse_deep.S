// Recursion deeper than the return stack

// Below depth 32 the return stack has wrapped and lost the oldest return
// addresses, so those returns are mispredicted and redirected. Two call
// sites alternate by level, so a lost address differs from the one that the
// wrapped stack gives.

#include "common.h"

TEST_BEGIN

  .text
main:
  // One pass at each depth
  la s1, depths
1:
  lw a0, 0(s1)
  beqz a0, 2f
  call walk
  call leaf
  call leaf
  addi s1, s1, 4
  j 1b
2:

  // Mutual recursion to depth 70, twice
  li s2, 2
3:
  li a0, 70
  call ping
  addi s2, s2, -1
  bnez s2, 3b

  // Shallow calls after the deep ones
  li s2, 8
4:
  call leaf
  call shallow
  addi s2, s2, -1
  bnez s2, 4b
  TEST_PASS

walk:
  beqz a0, 7f
  addi sp, sp, -16
  sd ra, 8(sp)
  andi t0, a0, 1
  addi a0, a0, -1
  beqz t0, 5f
  call walk
  addi a1, a1, 1
  j 6f
5:
  call walk
  addi a1, a1, 3
6:
  ld ra, 8(sp)
  addi sp, sp, 16
7:
  ret

  .balign 32
ping:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 8f
  call pong
8:
  ld ra, 8(sp)
  addi sp, sp, 16
  addi a2, a2, 1
  ret

  .balign 32
pong:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 9f
  call ping
9:
  ld ra, 8(sp)
  addi sp, sp, 16
  addi a3, a3, 1
  ret

  .balign 32
shallow:
  addi sp, sp, -16
  sd ra, 8(sp)
  call leaf
  call leaf
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 32
leaf:
  addi a4, a4, 1
  ret

  .data
  .balign 4
depths:
  .word 33, 40, 64, 100, 32, 33, 0

TEST_END
