// FENCE.I while micro-op cache hits are in flight

// The loop body is resident in the micro-op cache after its first pass. Each
// pass rewrites an instruction in the block after the FENCE.I and one two
// blocks later, so the younger blocks fetched from the cache behind the
// FENCE.I hold the old code and must be discarded. A short inner loop gives
// the fills of each pass time to be written before the next one. The second
// loop runs FENCE.I without changing the code.

#include "common.h"

// addi a0, a0, IMM and addi a1, a1, IMM
#define ADDI_A0(IMM) (((IMM) << 20) | (10 << 15) | (10 << 7) | 0x13)
#define ADDI_A1(IMM) (((IMM) << 20) | (11 << 15) | (11 << 7) | 0x13)

TEST_BEGIN

  .text
  // Ask the testbench for the cover point of this program
  .globl af_cover_fencei_hits
  .set af_cover_fencei_hits, 1
main:
  li s1, 1
  la s2, patch_near
  la s3, patch_far
  li s4, 40
  j loop

  .balign 32
loop:
  slli t0, s1, 20
  li t1, ADDI_A0(0)
  or t1, t1, t0
  sw t1, 0(s2)
  li t1, ADDI_A1(0)
  or t1, t1, t0
  sw t1, 0(s3)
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
  addi a2, a2, 8
  addi a2, a2, 9
  addi a2, a2, 10
  addi a2, a2, 11
patch_far:
  addi a1, a1, 0
  .option pop

  // Inner loop in one block
  li t2, 6
  .balign 32
1:
  addi a3, a3, 1
  addi t2, t2, -1
  bnez t2, 1b

  addi s1, s1, 1
  blt s1, s4, loop

  // FENCE.I over unchanged code
  li s1, 40
  .balign 32
2:
  addi a4, a4, 1
  fence.i
  addi a5, a5, 1
  addi a5, a5, 2
  .balign 32
  addi a6, a6, 1
  li t2, 4
3:
  addi t2, t2, -1
  bnez t2, 3b
  addi s1, s1, -1
  bnez s1, 2b

  TEST_PASS

TEST_END
