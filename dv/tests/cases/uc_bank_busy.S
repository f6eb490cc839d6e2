// One-block loops that keep their micro-op cache bank busy every cycle

// A one-block loop is looked up in its own bank in nearly every cycle, so its
// fill is written only once it has waited four cycles and takes the bank
// ahead of the lookups. Loops in an even and an odd block, and one that
// starts in the middle of its block, run long enough to reach delivery from
// the micro-op cache. The first starts right after a translation-change
// flush.

#include "common.h"

#define ITERS 300

TEST_BEGIN

  .text
main:
  // Even block, right after a translation-change flush
  sfence.vma
  li s1, ITERS
  j 1f
  .balign 64
1:
  addi a0, a0, 1
  addi a1, a1, 2
  xor a2, a0, a1
  addi s1, s1, -1
  bnez s1, 1b

  // Odd block
  li s1, ITERS
  j 2f
  .balign 64
  .fill 8, 4, 0x00000013
2:
  addi a3, a3, 1
  add a4, a4, a3
  addi s1, s1, -1
  bnez s1, 2b

  // Middle of an even block, with a store cracked into two micro-ops
  la s2, scratch
  li s1, ITERS
  j 3f
  .balign 64
  .fill 3, 4, 0x00000013
3:
  addi a5, a5, 1
  sd a5, 0(s2)
  addi s1, s1, -1
  bnez s1, 3b

  TEST_PASS

TEST_END

  .data
  .balign 8
scratch:
  .dword 0
