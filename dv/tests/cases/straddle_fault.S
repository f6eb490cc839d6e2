// Straddling instructions whose second half faults

#include "common.h"
#include "paging.h"

#define C_NOPS(N) .fill N, 2, 0x0001

TEST_BEGIN

  .text
main:
  // Deny execution of the error lines in every mode
  la t0, error_line0
  srli t0, t0, 2
  ori t0, t0, 7
  csrw pmpaddr0, t0
  la t0, error_line1
  srli t0, t0, 2
  ori t0, t0, 7
  csrw pmpaddr1, t0
  li t0, 0x9b9b
  csrs pmpcfg0, t0

  // Tail line answers SLVERR
  RESUME_AT(resume0)
  j strad0
resume0:
  // Tail line answers DECERR
  RESUME_AT(resume1)
  j strad1
resume1:

  // Supervisor mode with the page after the straddler unmapped
  la a0, pt_root
  la a1, pt_l1
  la a2, pt_l0
  li a3, PTE_S_RWX
  call pt_build
  la a0, pt_l0
  la a1, hole_page
  li a2, 0
  li a3, 0
  call pt_set
  la a0, pt_root
  call pt_satp
  csrw satp, a0
  sfence.vma
  RESUME_AT(s_resume)
  ENTER_MODE(1, s_code)

  .balign 64
  C_NOPS(31)
  .option push
  .option norvc
strad0:
  lui a0, 5
  .option pop
  C_NOPS(31)
  j resume0

  .balign 64
  C_NOPS(31)
  .option push
  .option norvc
strad1:
  lui a0, 6
  .option pop
  C_NOPS(31)
  j resume1

  .balign 4096
s_code:
  addi a1, a1, 1
  la t0, strad_page
  jr t0
s_resume:
  addi a1, a1, 2
  SET_RESUME(s_resume2)
  la t0, hole_page
  jr t0
s_resume2:
  TEST_PASS
  .balign 4096
  C_NOPS(2047)
  .option push
  .option norvc
strad_page:
  addi a1, a1, 3
  .option pop
  C_NOPS(2048)
  .set hole_page, strad_page + 2

TEST_END

  .set error_line0, strad0 + 2
  .set error_line1, strad1 + 2
  .globl af_l2_slverr_0
  .set af_l2_slverr_0, error_line0
  .globl af_l2_decerr_0
  .set af_l2_decerr_0, error_line1

  .bss
  .balign 4096
pt_root:
  .zero 4096
pt_l1:
  .zero 4096
pt_l0:
  .zero 4096
