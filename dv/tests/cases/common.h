// Test program start-up and exit

#define MSTATUS_MPP   0x1800
#define MSTATUS_SPP   0x100
#define MSTATUS_FS    0x2000
#define EXIT_CALL     93
#define RESUME_CALL   1

// Registers t5 and t6 belong to the trap handler
#define TEST_BEGIN                                   \
  .section .text.init, "ax";                        \
  .globl _start;                                     \
_start:                                              \
  la t0, trap_handler;                               \
  csrw mtvec, t0;                                    \
  csrw mscratch, zero;                               \
  csrw satp, zero;                                   \
  csrw medeleg, zero;                                \
  csrw mideleg, zero;                                \
  csrw mie, zero;                                    \
  li t0, -1;                                         \
  csrw pmpaddr7, t0;                                 \
  li t0, 0x1f;                                       \
  slli t0, t0, 56;                                   \
  csrw pmpcfg0, t0;                                  \
  li t0, MSTATUS_FS;                                 \
  csrs mstatus, t0;                                  \
  csrwi fcsr, 0;                                     \
  la sp, stack_top;                                  \
  j main

// Exit from any privilege level
#define TEST_PASS                                    \
  li a7, EXIT_CALL;                                  \
  ecall

// Enter mode MODE at LABEL from machine mode
#define ENTER_MODE(MODE, LABEL)                      \
  li t0, MSTATUS_MPP;                                \
  csrc mstatus, t0;                                  \
  li t0, ((MODE) << 11);                             \
  csrs mstatus, t0;                                  \
  la t0, LABEL;                                      \
  csrw mepc, t0;                                     \
  mret

// Resume at LABEL after the next trap
#define RESUME_AT(LABEL)                             \
  la t0, LABEL;                                      \
  csrw mscratch, t0

// Resume at LABEL after the next trap, from supervisor or user mode
#define SET_RESUME(LABEL)                            \
  la a0, LABEL;                                      \
  li a7, RESUME_CALL;                                \
  ecall

#define TEST_END                                     \
  .section .text.trap, "ax";                         \
  .balign 64;                                        \
trap_handler:                                        \
  csrr t5, mcause;                                   \
  addi t5, t5, -8;                                   \
  sltiu t5, t5, 4;                                   \
  bnez t5, 4f;                                       \
1:                                                   \
  csrr t6, mscratch;                                 \
  beqz t6, 2f;                                       \
  csrw mepc, t6;                                     \
  csrw mscratch, zero;                               \
  mret;                                              \
2:                                                   \
  csrr t6, mepc;                                     \
  addi t6, t6, 4;                                    \
  csrw mepc, t6;                                     \
  mret;                                              \
4:                                                   \
  li t6, EXIT_CALL;                                  \
  beq a7, t6, test_exit;                             \
  li t6, RESUME_CALL;                                \
  bne a7, t6, 2b;                                    \
  csrw mscratch, a0;                                 \
  j 2b;                                              \
test_exit:                                           \
  la t5, tohost;                                     \
  li t6, 1;                                          \
  sd t6, 0(t5);                                      \
3:                                                   \
  j 3b;                                              \
  .section .tohost, "aw";                            \
  .balign 64;                                        \
  .globl tohost;                                     \
tohost: .dword 0;                                    \
  .globl fromhost;                                   \
fromhost: .dword 0
