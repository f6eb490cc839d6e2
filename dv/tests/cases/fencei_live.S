// FENCE.I over code that is still in flight

// Stale copies can sit in the instruction cache, on the decode path and in
// the micro-op cache. uc_fencei aims at hits in flight behind the FENCE.I.

#include "common.h"

// addi a0, a0, IMM and addi a1, a1, IMM
#define ADDI_A0(IMM) (((IMM) << 20) | (10 << 15) | (10 << 7) | 0x13)
#define ADDI_A1(IMM) (((IMM) << 20) | (11 << 15) | (11 << 7) | 0x13)

TEST_BEGIN

  .text
main:
  li s1, 1
  la s2, patch_near
  la s3, patch_next
  la s4, patch_far
  la s5, far_line
loop:
  // Patch the instruction after the FENCE.I and two in the next blocks
  slli t0, s1, 20
  li t1, ADDI_A0(0)
  or t1, t1, t0
  sw t1, 0(s2)
  sw t1, 0(s3)
  li t1, ADDI_A1(0)
  or t1, t1, t0
  sw t1, 0(s4)
  fence.i
  .option push
  .option norvc
patch_near:
  addi a0, a0, 0
  addi a2, a2, 1
  addi a2, a2, 2
  addi a2, a2, 3
  addi a2, a2, 4
  addi a2, a2, 5
  addi a2, a2, 6
  addi a2, a2, 7
patch_next:
  addi a0, a0, 0
  addi a2, a2, 8
  addi a2, a2, 9
  addi a2, a2, 10
  addi a2, a2, 11
  addi a2, a2, 12
  addi a2, a2, 13
  addi a2, a2, 14
  addi a2, a2, 15
patch_far:
  addi a1, a1, 0
  .option pop

  // Patch a line not run yet, fence while its neighbours are fetched, then run it
  slli t0, s1, 20
  li t1, ADDI_A1(0)
  or t1, t1, t0
  sw t1, 0(s5)
  fence.i
  jalr s5

  addi s1, s1, 1
  li t0, 9
  blt s1, t0, loop

  // A FENCE.I right after a taken branch into a new block
  li s1, 6
1:
  j 2f
  .balign 32
2:
  fence.i
  addi s1, s1, -1
  bnez s1, 1b
  TEST_PASS

  .balign 64
far_line:
  .option push
  .option norvc
  addi a1, a1, 0
  .option pop
  addi a3, a3, 1
  ret

TEST_END
