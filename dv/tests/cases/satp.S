// Two address spaces at one virtual address, and user and supervisor code at one address

#include "common.h"
#include "paging.h"

TEST_BEGIN

  .text
main:
  // Space 1 maps everything one to one for supervisor mode
  la a0, pt1_root
  la a1, pt1_l1
  la a2, pt1_l0
  li a3, PTE_S_RWX
  call pt_build

  // Space 2 maps shared_va to page_b
  la a0, pt2_root
  la a1, pt2_l1
  la a2, pt2_l0
  li a3, PTE_S_RWX
  call pt_build
  la a0, pt2_l0
  la a1, page_a
  la a2, page_b
  li a3, PTE_S_RWX
  call pt_set

  // Space 3 maps user_va to a user page holding other code
  la a0, pt3_root
  la a1, pt3_l1
  la a2, pt3_l0
  li a3, PTE_S_RWX
  call pt_build
  la a0, pt3_l0
  la a1, user_va
  la a2, page_u
  li a3, PTE_U_RWX
  call pt_set

  la a0, pt1_root
  call pt_satp
  mv s4, a0
  la a0, pt2_root
  call pt_satp
  mv s5, a0
  la a0, pt3_root
  call pt_satp
  mv s8, a0
  csrw satp, s4
  sfence.vma
  ENTER_MODE(1, s_entry)

s_entry:
  li s1, 3
  la s6, s_back
1:
  // Switch space in the middle of page_a and come back through page_b
  la t0, page_a
  jr t0
s_back:
  addi s1, s1, -1
  bnez s1, 1b

  // Supervisor code at user_va, then user code at the same address
  la s7, s_after_user_va
  la t0, user_va
  jr t0
s_after_user_va:
  csrw satp, s8
  sfence.vma
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  la t0, user_va
  csrw sepc, t0
  sret

  .option push
  .option norvc
  .balign 4096
page_a:
  csrw satp, s5
  nop
  nop
  addi a2, a2, 33
  sfence.vma
  jr s6
  .balign 4096
page_b:
  nop
  addi a1, a1, 22
  csrw satp, s4
  nop
  nop
  nop
  .balign 4096
user_va:
  addi a3, a3, 1
  addi a4, a4, 2
  jr s7
  .balign 4096
page_u:
  addi a3, a3, 5
  addi a5, a5, 7
  li a7, EXIT_CALL
  ecall
  .balign 4096
  .option pop

TEST_END

  .bss
  .balign 4096
pt1_root:
  .zero 4096
pt1_l1:
  .zero 4096
pt1_l0:
  .zero 4096
pt2_root:
  .zero 4096
pt2_l1:
  .zero 4096
pt2_l0:
  .zero 4096
pt3_root:
  .zero 4096
pt3_l1:
  .zero 4096
pt3_l0:
  .zero 4096
