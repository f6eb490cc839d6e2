// Returns from calls that straddle a block end

// Each case runs a loop whose call is a 4-byte jal at halfword 15, so the
// call ends two bytes into the next block and its return address is
// halfword 1 of that block. The L0 and the main BTB cut the exit at the block
// end, and the return stack must still get the address after the whole
// call. Blocks of equal parity in a row end a pair, which places the call:
//
//   slot0  Q, C and F of one parity: C starts a pair and F starts the next.
//   pair   C starts a pair and F of the other parity is its second entry, so
//          the return takes the address that entry 0 pushed in that cycle.
//   slot1  Q and R of one parity, C of the other, so C is entry 1 of (R, C).
//
// Each return is marked af_ret_at_NAME, and the testbench fails the check
// when it resolves against its prediction after its warm-up. The passes keep
// each call block in the micro-op cache when it is built, and every build
// without it delivers the same blocks on the decode path.

#include "common.h"

#define PASSES 16

// Seven 4-byte instructions and a compressed nop, so the next one is at halfword 15
#define FILL_TO_HALFWORD_15 \
  .rept 7;                  \
  addi a3, a3, 1;           \
  .endr;                    \
  .2byte 0x0001

TEST_BEGIN

  .text
  .option push
  .option norvc
main:
  li s1, PASSES
  j q_slot0

  // Call in entry 0, return in the next pair
  .balign 64
q_slot0:
  addi a1, a1, 1
  j c_slot0
  .balign 64
c_slot0:
  FILL_TO_HALFWORD_15
  jal ra, f_slot0
  addi s1, s1, -1
  bnez s1, q_slot0
  li s1, PASSES
  j q_pair

  .balign 64
f_slot0:
  addi a2, a2, 1
  .globl af_ret_at_slot0
af_ret_at_slot0:
  ret

  // Call in entry 0, return in entry 1 of the same pair
  .balign 64
q_pair:
  addi a1, a1, 1
  j c_pair
  .balign 64
c_pair:
  FILL_TO_HALFWORD_15
  jal ra, f_pair
  addi s1, s1, -1
  bnez s1, q_pair
  li s1, PASSES
  j q_slot1

  .balign 64
  .skip 32
f_pair:
  addi a2, a2, 1
  .globl af_ret_at_pair
af_ret_at_pair:
  ret

  // Call in entry 1
  .balign 64
q_slot1:
  addi a1, a1, 1
  j r_slot1
  .balign 64
r_slot1:
  addi a1, a1, 1
  j c_slot1
  .balign 64
  .skip 32
c_slot1:
  FILL_TO_HALFWORD_15
  jal ra, f_slot1
  addi s1, s1, -1
  bnez s1, q_slot1
  j done

  .balign 64
  .skip 32
f_slot1:
  addi a2, a2, 1
  .globl af_ret_at_slot1
af_ret_at_slot1:
  ret

done:
  TEST_PASS
  .option pop

  .globl af_cover_spill_hit
  .set af_cover_spill_hit, 1
  .globl af_straddling_calls
  .set af_straddling_calls, 1

TEST_END
