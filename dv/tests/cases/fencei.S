// Self-modifying code made visible by FENCE.I

#include "common.h"

// addi a0, zero, IMM and addi a1, zero, IMM
#define ADDI_A0(IMM) (((IMM) << 20) | (10 << 7) | 0x13)
#define ADDI_A1(IMM) (((IMM) << 20) | (11 << 7) | 0x13)

TEST_BEGIN

  .text
main:
  li s1, 1
  la s2, patched_func
  la s3, after_fence
loop:
  // Run the old code so that it sits in the caches
  call patched_func
  call patched_func

  // Patch the function body with a new immediate
  slli t0, s1, 20
  li t1, ADDI_A0(0)
  or t0, t0, t1
  sw t0, 0(s2)
  fence.i
  call patched_func

  // Patch the instruction right after the FENCE.I, in the same block
  slli t0, s1, 20
  li t1, ADDI_A1(0)
  or t0, t0, t1
  sw t0, 0(s3)
  fence.i
  .option push
  .option norvc
  .balign 4
after_fence:
  addi a1, zero, 0
  .option pop
  add a2, a2, a1

  addi s1, s1, 1
  li t0, 6
  blt s1, t0, loop

  // Store without FENCE.I to code that is not run again
  li t1, ADDI_A0(99)
  sw t1, 0(s2)
  fence.i
  call patched_func
  TEST_PASS

  .balign 64
patched_func:
  .option push
  .option norvc
  addi a0, zero, 0
  .option pop
  add a3, a3, a0
  ret

TEST_END
