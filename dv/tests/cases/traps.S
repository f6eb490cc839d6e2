// Exceptions, environment calls and returns between privilege levels

#include "common.h"
#include "paging.h"

TEST_BEGIN

  .text
main:
  // Machine mode: ecall, ebreak and illegal encodings
  li a7, 0
  ecall
  .option push
  .option norvc
  ebreak
  .option pop
  RESUME_AT(1f)
  c.ebreak
1:
  .word 0x0000000b
  RESUME_AT(2f)
  .half 0x0000
2:
  RESUME_AT(3f)
  .half 0x6001
3:
  // Fetch from a hole in the physical map
  RESUME_AT(4f)
  li t0, 0x40000000
  jr t0
4:
  // Page tables for supervisor and user mode
  la a0, pt_root
  la a1, pt_l1
  la a2, pt_l0
  li a3, PTE_U_RWX
  call pt_build
  la a0, pt_l0
  la a1, s_page
  la a2, s_page
  li a3, PTE_S_RWX
  call pt_set
  la a0, pt_l0
  la a1, hole_page
  li a2, 0
  li a3, 0
  call pt_set
  la a0, pt_l0
  la a1, bad_pa_page
  li a2, 0x40000000
  li a3, PTE_S_RWX
  call pt_set
  la a0, pt_root
  call pt_satp
  csrw satp, a0
  sfence.vma
  ENTER_MODE(1, s_entry)

  .balign 4096
s_page:
s_entry:
  // Supervisor mode: ecall, page fault, access fault through the page table
  li a7, 0
  ecall
  SET_RESUME(5f)
  la t0, hole_page
  jr t0
5:
  SET_RESUME(6f)
  la t0, bad_pa_page
  jr t0
6:
  // Supervisor executing a user page faults
  SET_RESUME(7f)
  la t0, u_entry
  jr t0
7:
  // Return to user mode
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  la t0, u_entry
  csrw sepc, t0
  sret

  .balign 4096
u_entry:
  // User mode: ecall, privileged instructions, exit
  li a7, 0
  ecall
  SET_RESUME(8f)
  csrr a1, mstatus
8:
  SET_RESUME(9f)
  sret
9:
  SET_RESUME(10f)
  la t0, s_entry
  jr t0
10:
  TEST_PASS

  .balign 4096
hole_page:
  .fill 2048, 2, 0x0001
bad_pa_page:
  .fill 2048, 2, 0x0001

TEST_END

  .bss
  .balign 4096
pt_root:
  .zero 4096
pt_l1:
  .zero 4096
pt_l0:
  .zero 4096
