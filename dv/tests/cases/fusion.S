// Fusion pairs at every halfword offset of a block

#include "common.h"

#define C_NOPS(N) .fill N, 2, 0x0001

  .macro pairs_at n
  .option push
  .option norvc
  .balign 32
  C_NOPS(\n)
  lui a0, 0x12345
  addi a0, a0, 0x678
  .balign 32
  C_NOPS(\n)
  auipc t0, 0
  jalr t0, 8(t0)
  .balign 32
  C_NOPS(\n)
  auipc a5, 0
  jalr a5, 8(a5)
  .balign 32
  C_NOPS(\n)
  .option rvc
  c.lui a1, 5
  .option norvc
  .option rvc
  c.addi a1, 3
  .option norvc
  .balign 32
  C_NOPS(\n)
  lui a2, 0x7
  .option rvc
  c.addi a2, -1
  .option norvc
  .balign 32
  C_NOPS(\n)
  .option rvc
  c.lui a3, 9
  .option norvc
  addi a3, a3, 17
  .balign 32
  C_NOPS(\n)
  lui a4, 0x1
  addi s2, a4, 1
  auipc s3, 0
  addi s3, s3, 4
  .option pop
  .endm

TEST_BEGIN

  .text
main:
  li s1, 2
loop:
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  pairs_at \n
  .endr
  addi s1, s1, -1
  beqz s1, done
  j loop
done:
  TEST_PASS

TEST_END
