// Call and return in one fetch block with the return stack full

#include "common.h"

TEST_BEGIN

  .text
main:
  // Depths 30 to 34 around the stack size, each twice, with a call and its
  // return in one block at the bottom
  li s1, 30
1:
  li s2, 2
2:
  mv a0, s1
  call descend
  addi s2, s2, -1
  bnez s2, 2b
  addi s1, s1, 1
  li t0, 35
  bne s1, t0, 1b

  // Depth 32 with the pairs at every level on the way down
  li a0, 32
  call descend_pairs

  // Many passes through the pair at depth 32, so that the L0 and the main
  // tables both hold its block
  li s3, 12
3:
  li a0, 32
  call descend
  addi s3, s3, -1
  bnez s3, 3b

  // The pairs at depth 0 once the stack has unwound
  call same_block_pair
  call same_block_pair_rvc
  call backward_pair
  TEST_PASS

descend:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 4f
  call descend
  j 5f
4:
  call same_block_pair
  call same_block_pair_rvc
  call backward_pair
5:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

descend_pairs:
  addi sp, sp, -16
  sd ra, 8(sp)
  call same_block_pair
  addi a0, a0, -1
  beqz a0, 6f
  call descend_pairs
6:
  call backward_pair
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // The call, its target and the return sit in one block, so entry 0 of the
  // pair exits with the call and entry 1, in the same block, exits with the
  // return that takes entry 0's address
  .balign 32
same_block_pair:
  jal t0, 7f
  addi a2, a2, 1
  ret
7:
  addi a3, a3, 1
  jr t0

  // The same in compressed code, linked through ra
  .balign 32
same_block_pair_rvc:
  c.mv t2, ra
  jal ra, 8f
  c.mv ra, t2
  c.jr ra
8:
  c.addi a4, 1
  c.jr ra

  // Callee before the call in the same block
  .balign 32
backward_pair:
  j 9f
10:
  addi a5, a5, 1
  jr t0
9:
  jal t0, 10b
  ret

TEST_END
