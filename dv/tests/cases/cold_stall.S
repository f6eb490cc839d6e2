// Redirects to lines refilled while rename holds the lanes

// The testbench holds rename for 150 to 650 cycles once fetch starts after
// reset and after each FENCE.I, so fetch runs ahead into the cold lines of a
// round and waits on a full micro-op queue. No predictor has seen the call
// of a round, so the back end redirects it to its callee soon after rename
// is released, and the callee's line was refilled during the hold.

#include "common.h"

// One round: a cold call, then enough fall-through code to fill the
// micro-op queue and reach 4 to 11 lines ahead, where the callee sits
.macro ROUND n
  call callee_\n
  j done_\n
  .rept 112 + 32 * \n
  addi a2, a2, 1
  .endr
  .balign 64
callee_\n:
  addi a3, a3, \n
  ret
  .balign 64
done_\n:
  addi a1, a1, 1
  fence.i
.endm

TEST_BEGIN

  .text
main:
  fence.i
  ROUND 0
  ROUND 1
  ROUND 2
  ROUND 3
  ROUND 4
  ROUND 5
  ROUND 6
  ROUND 7
  TEST_PASS

TEST_END
