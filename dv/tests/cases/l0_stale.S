// Stale L0 exits: a linked entry followed to a block whose new instruction straddles the old exit

// Block site is reached from block head through a linked L0 entry and exits
// with a compressed indirect jump at halfword 6. After a FENCE.I the block is
// rewritten so that a 4-byte instruction covers halfwords 5 and 6, then 6
// and 7, then the jump becomes a nop with the exit further on, and finally a
// jump to another target. The stale entry keeps predicting the old exit, and
// no micro-op may start inside the new 4-byte instruction. A function called
// from two sites also returns first to a block that exits at halfword 6 and
// then to a block with a 4-byte instruction at halfwords 6 and 7.

#include "common.h"

#define ITERS 40

// Copy the 32-byte block at SRC over the block at DST
.macro COPY32 src, dst
  la t0, \src
  la t1, \dst
  ld t2, 0(t0)
  sd t2, 0(t1)
  ld t2, 8(t0)
  sd t2, 8(t1)
  ld t2, 16(t0)
  sd t2, 16(t1)
  ld t2, 24(t0)
  sd t2, 24(t1)
.endm

// Four-byte jumps, direct and through a register
.macro J4 dest
  .option push
  .option norvc
  j \dest
  .option pop
.endm

.macro JR4 base
  .option push
  .option norvc
  jalr x0, 0(\base)
  .option pop
.endm

TEST_BEGIN

  .text
main:
  la s6, target
  la s7, target_far

  // Train the original block, then run each rewrite
  call run_loop
  COPY32 variant_5_6, site
  fence.i
  call run_loop
  COPY32 variant_6_7, site
  fence.i
  call run_loop
  COPY32 variant_nop, site
  fence.i
  call run_loop
  COPY32 variant_far, site
  fence.i
  call run_loop
  COPY32 original, site
  fence.i
  call run_loop

  // One function, two return sites, each at halfword 0 of its block
  li s1, ITERS
1:
  .balign 32
  .fill 7, 4, 0x00000013
  jal ra, ret_fn
  addi a5, a5, 101
  addi a5, a5, 102
  addi a5, a5, 103
  c.j 2f
  .fill 9, 2, 0x0001
2:
  .fill 7, 4, 0x00000013
  jal ra, ret_fn
  addi a6, a6, 101
  addi a6, a6, 102
  addi a6, a6, 103
  addi a6, a6, 104
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  .balign 64
ret_fn:
  addi a7, a7, 101
  ret

run_loop:
  li s1, ITERS
  .balign 64
head:
  addi s1, s1, -1
  J4 site

  // Reached through the link of head's entry. Immediates above 31 keep each
  // addi at four bytes.
  .balign 64
site:
  addi a1, a1, 101
  addi a2, a2, 101
  addi a3, a3, 101
  c.jr s6
  .fill 9, 2, 0x0001

  .balign 64
target:
  bnez s1, head
  ret

  .balign 64
target_far:
  addi a4, a4, 109
  bnez s1, head
  ret

  // Rewrites of site, each 32 bytes. Their exits jump through s6 and s7, so
  // they reach the same targets once copied.
  .balign 32
original:
  addi a1, a1, 101
  addi a2, a2, 101
  addi a3, a3, 101
  c.jr s6
  .fill 9, 2, 0x0001
variant_5_6:
  addi a1, a1, 101
  addi a2, a2, 101
  c.addi a3, 1
  addi a4, a4, 101
  JR4 s6
  .fill 7, 2, 0x0001
variant_6_7:
  addi a1, a1, 101
  addi a2, a2, 101
  addi a3, a3, 101
  addi a4, a4, 101
  JR4 s6
  .fill 6, 2, 0x0001
variant_nop:
  addi a1, a1, 101
  addi a2, a2, 101
  addi a3, a3, 101
  c.nop
  .fill 8, 2, 0x0001
  c.jr s6
variant_far:
  addi a1, a1, 101
  addi a2, a2, 101
  addi a3, a3, 101
  c.jr s7
  .fill 9, 2, 0x0001

TEST_END
