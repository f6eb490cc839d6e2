// Cracked stores, atomics and dense store groups

#include "common.h"

TEST_BEGIN

  .text
main:
  la s0, buffer
  li a0, 3
  li a1, 5
  fcvt.d.l fa0, a1
  fcvt.s.l fa1, a0
  .rept 4
  sb a0, 0(s0)
  sh a1, 2(s0)
  sw a0, 4(s0)
  sd a1, 8(s0)
  fsw fa1, 16(s0)
  fsd fa0, 24(s0)
  c.sw a0, 32(s0)
  c.sd a1, 40(s0)
  c.fsd fa0, 48(s0)
  c.swsp a0, 0(sp)
  c.sdsp a1, 8(sp)
  c.fsdsp fa0, 16(sp)
  amoswap.w a2, a0, (s0)
  amoadd.w a2, a0, (s0)
  amoxor.w a2, a1, (s0)
  amoand.w a2, a1, (s0)
  amoor.w a2, a1, (s0)
  amomin.w a2, a1, (s0)
  amomax.w a2, a1, (s0)
  amominu.w a2, a1, (s0)
  amomaxu.w a2, a1, (s0)
  addi s1, s0, 8
  amoswap.d.aq a2, a0, (s1)
  amoadd.d.rl a2, a0, (s1)
  amoxor.d a2, a1, (s1)
  amoand.d a2, a1, (s1)
  amoor.d.aqrl a2, a1, (s1)
  amomin.d a2, a1, (s1)
  amomax.d a2, a1, (s1)
  amominu.d a2, a1, (s1)
  amomaxu.d a2, a1, (s1)
  lr.w a3, (s0)
  sc.w a4, a0, (s0)
  lr.d a3, (s1)
  sc.d a4, a1, (s1)
  sc.d a4, a1, (s1)
  addi a0, a0, 1
  .endr
  TEST_PASS

TEST_END

  .data
  .balign 64
buffer:
  .zero 64
