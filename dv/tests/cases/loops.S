// Nested and single-block loops

#include "common.h"

TEST_BEGIN

  .text
main:
  // Tight loop inside one block
  li a0, 40
  .balign 32
1:
  addi a0, a0, -1
  bnez a0, 1b

  // Loop spanning three blocks
  li a0, 25
  li a1, 0
2:
  addi a1, a1, 3
  xor a2, a1, a0
  .rept 10
  addi a2, a2, 1
  .endr
  addi a0, a0, -1
  bnez a0, 2b

  // Nested loops with a data-dependent branch
  li s1, 12
3:
  li s2, 9
4:
  andi a3, s2, 1
  beqz a3, 5f
  addi a4, a4, 7
  j 6f
5:
  addi a4, a4, -3
6:
  addi s2, s2, -1
  bgtz s2, 4b
  addi s1, s1, -1
  bnez s1, 3b

  // Two taken branches in alternating blocks
  li a0, 30
  .balign 32
7:
  addi a0, a0, -1
  j 8f
  .balign 32
  nop
8:
  bnez a0, 7b

  // Compressed loop body with the branch at the block end
  li a0, 20
  .balign 32
9:
  .rept 14
  c.addi a1, 1
  .endr
  c.addi a0, -1
  c.bnez a0, 9b

  TEST_PASS

TEST_END
