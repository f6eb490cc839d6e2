// Redirects while refills are in flight

// uc_redirect_fill adds micro-op cache fills to these redirects.
// The testbench holds restarts of this program until a burst's last beat.

#include "common.h"

// One line per step: a branch on a bit of s2 that skips to the next line
#define STEP(BIT)                                    \
  .balign 64;                                        \
  srli t0, s2, BIT;                                  \
  andi t0, t0, 1;                                    \
  beqz t0, 1f;                                       \
  addi a0, a0, BIT;                                  \
  .balign 32;                                        \
1:                                                   \
  addi a1, a1, 1;                                    \
  j 2f;                                              \
  .balign 64;                                        \
2:                                                   \
  addi a2, a2, BIT

TEST_BEGIN

  .text
main:
  // Walk cold lines with data-dependent branches
  li s2, 0x5a3c96e1
  li s1, 3
walk:
  STEP(0)
  STEP(1)
  STEP(2)
  STEP(3)
  STEP(4)
  STEP(5)
  STEP(6)
  STEP(7)
  STEP(8)
  STEP(9)
  STEP(10)
  STEP(11)
  srli s2, s2, 3
  addi s1, s1, -1
  bnez s1, walk

  // Indirect jumps to lines of a table, which miss on their first visit
  la s3, targets
  li s4, 32
3:
  andi t0, s4, 7
  slli t0, t0, 3
  add t0, t0, s3
  ld t1, 0(t0)
  jalr t1
  addi s4, s4, -1
  bnez s4, 3b
  TEST_PASS

  .balign 64
far0:
  addi a3, a3, 1
  ret
  .balign 64
far1:
  addi a3, a3, 2
  ret
  .balign 64
far2:
  addi a3, a3, 3
  ret
  .balign 64
far3:
  addi a3, a3, 4
  ret
  .balign 4096
far4:
  addi a3, a3, 5
  ret
  .balign 64
far5:
  addi a3, a3, 6
  ret
  .balign 64
far6:
  addi a3, a3, 7
  ret
  .balign 64
far7:
  addi a3, a3, 8
  ret

TEST_END

  .data
  .balign 8
targets:
  .dword far0, far1, far2, far3, far4, far5, far6, far7
