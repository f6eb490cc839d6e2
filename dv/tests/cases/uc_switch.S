// Path switches in mid-loop: CTRL bit 0 toggled, and the loop body evicted and refilled

// The testbench writes CTRL bit 0 every 40 to 400 cycles while this program
// runs, so the loop below moves between the micro-op cache and the decode
// path in the middle of its passes. Every sixteenth pass also calls nine
// functions whose lines share the body's instruction cache set, which evicts
// the body's line and sends it back to the decode path until it is filled
// again.

#include "common.h"

#define ITERS 200
#define FUNCS 9

// A function at byte 0x100 of its own page, in the body's cache set
.macro FUNC reg
  .balign 4096
  .fill 64, 4, 0x00000013
  addi \reg, \reg, 1
  ret
.endm

TEST_BEGIN

  .text
main:
  li s1, ITERS
  la s4, funcs
  addi s4, s4, 0x100
  j body

  // Three blocks, the last two in one line
  .balign 4096
  .fill 56, 4, 0x00000013
body:
  addi a5, a5, 101
  addi a6, a6, 102
  xor a7, a5, a6
  add s5, s5, a7
  andi t0, s1, 15
  bnez t0, 2f

  // Evict the body's line
  li s3, 0
1:
  slli t1, s3, 12
  add t1, t1, s4
  jalr t1
  addi s3, s3, 1
  li t0, FUNCS
  bltu s3, t0, 1b
2:
  addi a5, a5, 103
  addi a6, a6, 104
  sub a7, a6, a5
  or s6, s6, a7
  addi a5, a5, 105
  addi a6, a6, 106
  addi s1, s1, -1
  bnez s1, body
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
