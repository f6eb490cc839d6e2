// Instruction cache evictions of a line whose micro-op cache entries are being read

// The loop body fills both blocks of one line and runs from the micro-op
// cache, so the instruction cache sees no reads of that line. Every pass
// calls one of nine functions whose lines map to the same instruction cache
// set, which keeps evicting lines of that set, the loop's own among them,
// while its entries are being read. The loop then drops to the decode path,
// refills its line and fills the micro-op cache again. While it runs on the
// decode path, a refill of a function line that chose the loop's way before
// the loop read its line can evict it with the loop's groups still in
// predecode or decode. Those groups must not fill an entry of the evicted
// line, and 600 passes give that race a few chances in each run.

#include "common.h"

#define ITERS 600
#define FUNCS 9

// A function at the start of its own page, so that its line maps to set 0
.macro FUNC reg
  .balign 4096
  addi \reg, \reg, 1
  ret
.endm

TEST_BEGIN

  .text
  // Ask the testbench for the cover points of this program
  .globl af_cover_evict_read
  .set af_cover_evict_read, 1
  .globl af_cover_evict_race
  .set af_cover_evict_race, 1
main:
  li s1, ITERS
  li s3, 0
  la s4, funcs
  j hot

  // Two blocks of one line, in instruction cache set 0. Immediates above 31
  // keep each addi at four bytes, so the body reaches the second block.
  .balign 4096
hot:
  addi s3, s3, 1
  li t0, FUNCS
  bltu s3, t0, 1f
  li s3, 0
1:
  slli t1, s3, 12
  add t1, t1, s4
  jalr t1
  addi a5, a5, 101
  addi a6, a6, 102
  addi a7, a7, 103
  addi a5, a5, 104
  addi a6, a6, 105
  addi a7, a7, 106
  addi s1, s1, -1
  bnez s1, hot
  TEST_PASS

  .balign 4096
funcs:
  FUNC a0
  FUNC a1
  FUNC a2
  FUNC a3
  FUNC a4
  FUNC a0
  FUNC a1
  FUNC a2
  FUNC a3

TEST_END
