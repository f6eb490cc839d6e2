// Sv39 page table routines, machine mode

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_S_RWX (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define PTE_U_RWX (PTE_S_RWX | PTE_U)
#define SATP_SV39 (8 << 60)

  .text
// Map 0x80000000 to 0x801fffff one to one with 4 KB pages
// a0 root, a1 level-1 table, a2 level-0 table, a3 leaf flags
pt_build:
  srli t0, a1, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 16(a0)
  srli t0, a2, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(a1)
  li t1, 0x80000000
  li t2, 512
  mv t3, a2
1:
  srli t0, t1, 12
  slli t0, t0, 10
  or t0, t0, a3
  sd t0, 0(t3)
  addi t3, t3, 8
  li t4, 4096
  add t1, t1, t4
  addi t2, t2, -1
  bnez t2, 1b
  ret

// Set the level-0 entry of virtual address a1 to physical address a2 with flags a3 (a2 zero unmaps)
// a0 level-0 table
pt_set:
  srli t0, a1, 12
  andi t0, t0, 511
  slli t0, t0, 3
  add t0, t0, a0
  srli t1, a2, 12
  slli t1, t1, 10
  or t1, t1, a3
  beqz a2, 1f
  sd t1, 0(t0)
  ret
1:
  sd zero, 0(t0)
  ret

// Return in a0 the satp value for root a0
pt_satp:
  srli a0, a0, 12
  li t0, 8
  slli t0, t0, 60
  or a0, a0, t0
  ret
