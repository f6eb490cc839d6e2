// Call and return in one block with a full return stack

// Deep call chains overflow the return stack, so the oldest returns
// mispredict and every redirect of them is checked in the stream.

#include "common.h"

TEST_BEGIN

  .text
main:
  // Recursion to depth 36, twice, with a short call at every level
  li s1, 2
1:
  li a0, 36
  call recurse
  addi s1, s1, -1
  bnez s1, 1b

  // Recursion to depth 48 with the short call only at the bottom
  li a0, 48
  call deep
  TEST_PASS

recurse:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  call near_pair
  addi a0, a0, -1
  beqz a0, 2f
  call recurse
2:
  ld a0, 0(sp)
  ld ra, 8(sp)
  addi sp, sp, 16
  add a1, a1, a0
  ret

deep:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 3f
  call deep
  j 4f
3:
  // Three call and return pairs at depth 48
  call near_pair
  call near_pair_rvc
  call near_pair
4:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // The call, the callee and its return sit in one block, linked through t0
  .balign 32
near_pair:
  jal t0, 5f
  addi a2, a2, 1
  ret
5:
  addi a3, a3, 1
  jr t0

  .balign 32
near_pair_rvc:
  c.mv t2, ra
  jal ra, 6f
  c.mv ra, t2
  c.jr ra
6:
  c.addi a4, 1
  c.jr ra

TEST_END
