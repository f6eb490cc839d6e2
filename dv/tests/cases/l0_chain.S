// Redirects into the middle of a linked L0 chain

// Five blocks run as a chain of taken jumps, each linked to the next in the
// L0 BTB. An indirect jump enters the chain at its head, at a later block or
// in the middle of a block, and a data-dependent branch leaves it early, so
// redirects land on blocks whose entries are reached by port 1 alone while
// their links stay in place.

#include "common.h"

TEST_BEGIN

  .text
main:
  la s2, entries
  li s1, 160
  li s3, 0x2d9b5a71

driver:
  // Step a linear congruential sequence and pick an entry point from a table of five
  slli t0, s3, 2
  add s3, s3, t0
  addi s3, s3, 1
  andi t0, s1, 7
  li t1, 5
  bltu t0, t1, 1f
  addi t0, t0, -3
1:
  slli t0, t0, 3
  add t0, t0, s2
  ld t1, 0(t0)
  jr t1

  .balign 64
chain_a:
  addi a0, a0, 1
  j chain_b
  .balign 64
  .fill 8, 4, 0x00000013
chain_b:
  addi a1, a1, 1
  andi t0, s3, 32
  bnez t0, chain_d
  j chain_c
  .balign 64
chain_c:
  addi a2, a2, 1
  addi a2, a2, 2
chain_c_mid:
  addi a2, a2, 3
  j chain_d
  .balign 64
  .fill 8, 4, 0x00000013
chain_d:
  addi a3, a3, 1
  j chain_e
  .balign 64
chain_e:
  addi a4, a4, 1
  addi s1, s1, -1
  bnez s1, driver

  TEST_PASS

TEST_END

  .data
  .balign 8
entries:
  .dword chain_a, chain_b, chain_c, chain_c_mid, chain_d
