// Redirects in the cycle of a refill and of a micro-op cache fill

// Each step is a short loop in a line of its own that ends in a
// data-dependent branch. On the first pass every line is refilled and its
// blocks are collected into micro-op cache fills, while the mispredicted
// branches send redirects. Later passes hit in the micro-op cache and fill the
// entries that were dropped. The testbench holds the redirects of this
// program, in its random run and in every harsh run, until the cycle in which
// a burst's last beat is on the bus.

#include "common.h"

// A two-pass loop, then a branch on bit BIT of s2 over one block
#define STEP(BIT)                                    \
  .balign 64;                                        \
  li t1, 2;                                          \
1:                                                   \
  addi a0, a0, BIT;                                  \
  addi t1, t1, -1;                                   \
  bnez t1, 1b;                                       \
  srli t0, s2, BIT;                                  \
  andi t0, t0, 1;                                    \
  beqz t0, 2f;                                       \
  addi a1, a1, 1;                                    \
  .balign 32;                                        \
2:                                                   \
  addi a2, a2, BIT

TEST_BEGIN

  .text
main:
  li s2, 0x6b2f49d3
  li s1, 4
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
  STEP(12)
  STEP(13)
  STEP(14)
  STEP(15)
  srli s2, s2, 5
  addi s1, s1, -1
  bnez s1, walk
  TEST_PASS

TEST_END
