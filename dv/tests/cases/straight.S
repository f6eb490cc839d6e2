// Straight-line integer, floating-point and memory code

#include "common.h"

TEST_BEGIN

  .text
main:
  la s0, buffer
  li a0, 0x1234
  li a1, -77
  .rept 12
  add a2, a0, a1
  sub a3, a2, a0
  xor a4, a3, a1
  slli a5, a4, 3
  srai a5, a5, 1
  addiw a0, a0, 371
  mul a2, a2, a1
  mulh a3, a2, a0
  divu a4, a2, a0
  remw a5, a1, a0
  sd a2, 0(s0)
  sw a3, 8(s0)
  sh a4, 12(s0)
  sb a5, 14(s0)
  ld a1, 0(s0)
  lw a2, 8(s0)
  lhu a3, 12(s0)
  lbu a4, 14(s0)
  fcvt.d.l fa0, a2
  fcvt.d.l fa1, a3
  fadd.d fa2, fa0, fa1
  fmul.d fa3, fa2, fa0
  fmadd.d fa4, fa0, fa1, fa2
  fsd fa4, 16(s0)
  fld fa5, 16(s0)
  fcvt.l.d a5, fa5, rtz
  feq.d a4, fa4, fa5
  csrr a3, mscratch
  lui a2, 0x12345
  auipc a3, 0
  sltu a4, a2, a3
  .endr
  TEST_PASS

TEST_END

  .data
  .balign 64
buffer:
  .zero 64
