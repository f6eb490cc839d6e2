// Four-byte instructions straddling block, line, parity and page boundaries

#include "common.h"

#define C_NOPS(N) .fill N, 2, 0x0001

TEST_BEGIN

  .text
main:
  li s1, 3
again:
  // Fall through every straddler
  la t0, line_start
  jr t0
after_seq:
  // Restart on each straddler and on the instruction after it
  la t0, strad_block
  jalr t0
  la t0, strad_line
  jalr t0
  la t0, strad_page
  jalr t0
  la t0, after_block
  jalr t0
  beq zero, zero, page_near_call
page_back:
  addi s1, s1, -1
  bnez s1, again
  TEST_PASS

page_near_call:
  la t0, page_near
  jalr t0
  j page_back

  .balign 64
line_start:
  C_NOPS(15)
  .option push
  .option norvc
strad_block:
  addi a0, a0, 1
  .option pop
after_block:
  C_NOPS(14)
  .option push
  .option norvc
strad_line:
  addi a0, a0, 2
  .option pop
  c.addi a1, 1
  bnez ra, 1f
  la t0, page_near
  jr t0
1:
  ret

  .balign 4096
  C_NOPS(2044)
page_near:
  C_NOPS(3)
  .option push
  .option norvc
strad_page:
  addi a0, a0, 3
  .option pop
  c.addi a2, 1
  bnez ra, 2f
  j after_seq
2:
  ret

TEST_END
