// Micro-op cache keys across privilege levels and address spaces at one virtual address

// With one satp value, machine-mode code at the physical address shared_x and
// supervisor code mapped at the same virtual address run in turn, entered and
// left by traps and xRET alone, so the micro-op cache is not cleared between
// them and only the privilege level tells their entries apart. The same is
// done for user code at shared_y. Each round then switches between two
// address spaces that map shared_x to different pages, which clears the
// cache. Every loop has the same layout, so the keys collide.

#include "common.h"
#include "paging.h"

#define ITERS 20
#define BACK_CALL 2

// A loop whose layout does not depend on the register it counts in
.macro BODY reg
  li t0, ITERS
1:
  addi \reg, \reg, 1
  addi \reg, \reg, 2
  addi t0, t0, -1
  bnez t0, 1b
.endm

// Point the root entry of 0x80000000 and level-1 entry 0 at the next tables
.macro PT_LINK root, l1, l0
  la a0, \root
  la a1, \l1
  la a2, \l0
  srli t0, a1, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 16(a0)
  srli t0, a2, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(a1)
.endm

// Leave supervisor or user mode for the machine-mode code at s9
.macro BACK
  li a7, BACK_CALL
  ecall
.endm

TEST_BEGIN

  .text
main:
  la t0, priv_trap
  csrw mtvec, t0

  // Space 1 maps shared_x to page_s1 and shared_y to the user page. Supervisor
  // and user code run only in those pages, so nothing else is mapped.
  PT_LINK pt1_root, pt1_l1, pt1_l0
  la a0, pt1_l0
  la a1, shared_x
  la a2, page_s1
  li a3, PTE_S_RWX
  call pt_set
  la a0, pt1_l0
  la a1, shared_y
  la a2, page_u
  li a3, PTE_U_RWX
  call pt_set

  // Space 2 maps shared_x to page_s2
  PT_LINK pt2_root, pt2_l1, pt2_l0
  la a0, pt2_l0
  la a1, shared_x
  la a2, page_s2
  li a3, PTE_S_RWX
  call pt_set
  la a0, pt2_l0
  la a1, shared_y
  la a2, page_u
  li a3, PTE_U_RWX
  call pt_set

  la a0, pt1_root
  call pt_satp
  mv s4, a0
  la a0, pt2_root
  call pt_satp
  mv s5, a0

  li s1, 4
round:
  // Pick the address space of this round
  andi t0, s1, 1
  mv t1, s4
  beqz t0, 1f
  mv t1, s5
1:
  csrw satp, t1
  sfence.vma

  // Machine, supervisor, machine and supervisor again at shared_x
  jal ra, shared_x
  la s9, 2f
  ENTER_MODE(1, shared_x)
2:
  jal ra, shared_x
  la s9, 3f
  ENTER_MODE(1, shared_x)
3:

  // User, machine and user again at shared_y
  la s9, 4f
  ENTER_MODE(0, shared_y)
4:
  jal ra, shared_y
  la s9, 5f
  ENTER_MODE(0, shared_y)
5:
  addi s1, s1, -1
  bnez s1, round

  csrw satp, zero
  sfence.vma
  TEST_PASS

  // Return to s9 in machine mode after BACK, else take the common handler
  .balign 64
priv_trap:
  csrr t5, mcause
  addi t5, t5, -8
  sltiu t5, t5, 2
  beqz t5, 1f
  li t5, BACK_CALL
  bne a7, t5, 1f
  jr s9
1:
  j trap_handler

  // Machine-mode code at the shared addresses
  .balign 4096
shared_x:
  BODY a0
  ret
  .balign 4096
shared_y:
  BODY a2
  ret

  // Pages mapped at the shared addresses
  .balign 4096
page_s1:
  BODY a1
  BACK
  .balign 4096
page_s2:
  BODY a3
  BACK
  .balign 4096
page_u:
  BODY a4
  BACK
  .balign 4096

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
