// Dense compressed code, hints included

#include "common.h"

TEST_BEGIN

  .text
main:
  la s0, buffer
  la s1, buffer
  li a0, 5
  li a1, 9
  .rept 6
  c.addi a0, 3
  c.li a2, -4
  c.mv a3, a0
  c.add a3, a1
  c.sub a3, a2
  c.xor a2, a0
  c.or a2, a1
  c.and a2, a3
  c.addw a2, a0
  c.subw a3, a1
  c.slli a3, 2
  c.srli a3, 1
  c.srai a2, 1
  c.andi a2, 13
  c.addiw a0, 1
  c.lui a4, 3
  c.sw a0, 0(s0)
  c.sd a1, 8(s0)
  c.lw a4, 0(s0)
  c.ld a5, 8(s0)
  c.fsd fa0, 16(s0)
  c.fld fa1, 16(s0)
  c.swsp a0, 0(sp)
  c.lwsp a2, 0(sp)
  c.sdsp a1, 8(sp)
  c.ldsp a3, 8(sp)
  c.fsdsp fa1, 16(sp)
  c.fldsp fa2, 16(sp)
  c.addi4spn a4, sp, 16
  c.addi16sp sp, -32
  c.addi16sp sp, 32
  c.nop
  .endr

  // Hint encodings: c.nop with an immediate, c.addi x0, c.li x0, c.mv x0, c.add x0, c.slli x0
  .half 0x0005
  .half 0x0015
  .half 0x4015
  .half 0x802a
  .half 0x902a
  .half 0x0012

  // Compressed branches and jumps
  li a0, 12
1:
  c.beqz a0, 2f
  c.addi a0, -1
  c.j 1b
2:
  la a5, 3f
  c.jr a5
3:
  la a5, 4f
  c.jalr a5
  j 5f
4:
  c.jr ra
5:
  TEST_PASS

TEST_END

  .data
  .balign 64
buffer:
  .zero 64
