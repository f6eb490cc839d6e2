// Block entered past its taken exit, then at its start

// Block X exits with a jump at halfword 2 and holds a second jump at
// halfword 12. Each pass enters X at halfword 8, which lies past the first
// exit, so the L0 entry of X (start range 0 to 3) misses and P2 decides the
// entry from halfword 8 with the second jump as its exit. The pass then
// enters X at halfword 0, where the only correct exit is the first jump.
//
// The L0 holds one entry per block, so it can keep only one of the two
// exits. A decision made from halfword 8 knows nothing of the branches below
// it, and an L0 entry written from it would cover halfwords 0 to 13 and hide
// the first jump, so that the entry at halfword 0 is overridden in every
// pass. The first jump is marked af_l0_exit_at_early, and the testbench
// fails the check when the prediction model sees an L0 write hide it once
// the L0 has held it. Its note says how often each of the two exits was lost.

#include "common.h"

#define PASSES 40

TEST_BEGIN

  .text
  .option push
  .option norvc
main:
  li s1, PASSES
  j enter_mid

  .balign 64
block_x:
  addi a1, a1, 1
  .globl af_l0_exit_at_early
af_l0_exit_at_early:
  j from_start
  addi a2, a2, 1
  addi a2, a2, 1
x_mid:
  addi a3, a3, 1
  addi a3, a3, 1
  j from_mid
  addi a2, a2, 1

  // Enter X at halfword 8 from a block of the other parity
  .balign 64
  .skip 32
enter_mid:
  addi a4, a4, 1
  j x_mid

  // Enter X at halfword 0
  .balign 64
from_mid:
  addi a5, a5, 1
  j block_x

  .balign 64
  .skip 32
from_start:
  addi s1, s1, -1
  bnez s1, enter_mid
  TEST_PASS
  .option pop

TEST_END
