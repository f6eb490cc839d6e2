// Restarts into blocks that only a redirect reaches

// Block D ends in an indirect jump that goes to b1 and b2 in turn. Both lie
// at offset 0x3c0 of two pages, so they share one micro-op cache set and the
// bank of D. The back-end model redirects every execution of the jump
// (af_redirect_at_dispatch), 4, 16 and 32 cycles after it reaches rename in
// turn, so every pass restarts at b1 or b2 while younger entries of the
// predicted path are still overridden. The micro-op cache check fails a
// restart to either block that misses once the block has been restarted to
// before (af_uc_restart_at_b1, af_uc_restart_at_b2). A warm-up pass reaches
// each block once by falling into it, so that the predictors know its jump
// before the first restart to it, whose entry then ends at the jump.

#include "common.h"

#define PASSES 240

TEST_BEGIN

  .text
  .option push
  .option norvc
main:
  la t0, b1
  la t1, b2
  xor s4, t0, t1
  li s1, PASSES
  j warm_1

  // Dispatcher, in bank 0
  .balign 64
dispatch:
  beqz s1, finish
  xor s3, s3, s4
  .globl af_redirect_at_dispatch
af_redirect_at_dispatch:
  jr s3

finish:
  TEST_PASS

  // Warm-up that falls into b1 and sends the next dispatch to warm_2
  .balign 4096
  .skip 0x3b4
warm_1:
  la t0, warm_2
  xor s3, t0, s4

  // Three ALU instructions and a jump back, then zero halfwords to the block end
b1:
  addi s1, s1, -1
  addi s2, s2, 1
  add s5, s5, s2
  j dispatch
  .skip 16

  // Warm-up that falls into b2, after which the dispatcher alternates
  .balign 4096
  .skip 0x3b4
warm_2:
  la s3, b2
  nop
b2:
  addi s1, s1, -1
  addi s6, s6, 1
  add s5, s5, s6
  j dispatch
  .skip 16
  .option pop

  .globl af_uc_restart_at_b1
  .set af_uc_restart_at_b1, b1
  .globl af_uc_restart_at_b2
  .set af_uc_restart_at_b2, b2

TEST_END
