// Restarts around the clear walk after reset

// The program starts with a taken jump, which no table predicts after the
// walk, so its redirect is the earliest that the back end can send. The
// start-up code of TEST_BEGIN follows the jump.

#include "common.h"

  .section .text.init, "ax"
  .globl _start
_start:
  j start_up

  .balign 64
start_up:
  la t0, trap_handler
  csrw mtvec, t0
  csrw mscratch, zero
  csrw satp, zero
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1f
  slli t0, t0, 56
  csrw pmpcfg0, t0
  li t0, MSTATUS_FS
  csrs mstatus, t0
  csrwi fcsr, 0
  la sp, stack_top
  j main

  .text
main:
  // A loop with a call, long enough for the tables to take their first
  // training after the walk
  li s1, 40
1:
  call leaf
  andi t0, s1, 3
  bnez t0, 2f
  addi a1, a1, 1
2:
  addi s1, s1, -1
  bnez s1, 1b
  TEST_PASS

  .balign 32
leaf:
  addi a2, a2, 1
  ret

TEST_END
