// Recursion deeper than the return stack, calls and indirect jumps

#include "common.h"

TEST_BEGIN

  .text
main:
  // Recursion to depth 40, twice
  li s1, 2
1:
  li a0, 40
  call recurse
  addi s1, s1, -1
  bnez s1, 1b

  // Call and return inside one block
  li s2, 16
  .balign 32
2:
  call leaf
  addi s2, s2, -1
  bnez s2, 2b

  // Indirect calls through a table
  la s3, table
  li s2, 24
3:
  andi t0, s2, 3
  slli t0, t0, 3
  add t0, t0, s3
  ld t1, 0(t0)
  jalr t1
  addi s2, s2, -1
  bnez s2, 3b

  // Tail call through an indirect jump
  la t1, tail_target
  jr t1
tail_return:
  TEST_PASS

recurse:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  beqz a0, 4f
  call recurse
4:
  ld a0, 0(sp)
  ld ra, 8(sp)
  addi sp, sp, 16
  add a1, a1, a0
  ret

  .balign 32
leaf:
  addi a2, a2, 1
  ret

func0:
  addi a3, a3, 1
  ret
func1:
  addi a3, a3, 2
  ret
  .balign 32
func2:
  c.addi a3, 3
  c.jr ra
func3:
  slli a3, a3, 1
  mv s4, ra
  call leaf
  mv ra, s4
  j func0

tail_target:
  addi a4, a4, 5
  j tail_return

TEST_END

  .data
  .balign 8
table:
  .dword func0, func1, func2, func3
