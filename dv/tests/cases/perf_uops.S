// Micro-ops per cycle on loop kernels resident in the micro-op cache

// Each kernel is a loop whose head carries an af_perf_uops_NAME symbol. The
// testbench skips the warm-up iterations and then counts micro-ops and
// cycles over a fixed number of iterations, with rename always ready.

#include "common.h"

#define KERNEL_ITERS 400

TEST_BEGIN

  .text
main:
  la s0, vertex
  la s1, out
  fld fs0, 0(s1)
  fld fs1, 8(s1)
  fld fs2, 16(s1)
  fld fs3, 24(s1)
  fld fs4, 32(s1)
  fld fs5, 40(s1)

  // Render: transform a vertex, two stores cracked into four micro-ops
  li a2, KERNEL_ITERS
  j af_perf_uops_render
  .balign 32
  .globl af_perf_uops_render
af_perf_uops_render:
  fld fa0, 0(s0)
  fld fa1, 8(s0)
  fld fa2, 16(s0)
  fmul.d ft0, fa0, fs0
  fmadd.d ft0, fa1, fs1, ft0
  fmadd.d ft0, fa2, fs2, ft0
  fmul.d ft1, fa0, fs3
  fmadd.d ft1, fa1, fs4, ft1
  fmadd.d ft1, fa2, fs5, ft1
  fsd ft0, 48(s1)
  fsd ft1, 56(s1)
  addi a2, a2, -1
  bnez a2, af_perf_uops_render

  // Render again, assembled without compression, so that no instruction
  // crosses a line
  li a2, KERNEL_ITERS
  j af_perf_uops_render_norvc
  .option push
  .option norvc
  .balign 32
  .globl af_perf_uops_render_norvc
af_perf_uops_render_norvc:
  fld fa0, 0(s0)
  fld fa1, 8(s0)
  fld fa2, 16(s0)
  fmul.d ft0, fa0, fs0
  fmadd.d ft0, fa1, fs1, ft0
  fmadd.d ft0, fa2, fs2, ft0
  fmul.d ft1, fa0, fs3
  fmadd.d ft1, fa1, fs4, ft1
  fmadd.d ft1, fa2, fs5, ft1
  fsd ft0, 48(s1)
  fsd ft1, 56(s1)
  addi a2, a2, -1
  bnez a2, af_perf_uops_render_norvc
  .option pop

  // Three blocks from a block of even parity: 8, 8 and 4 instructions
  li a2, KERNEL_ITERS
  j af_perf_uops_threeblock
  .option push
  .option norvc
  .balign 64
  .globl af_perf_uops_threeblock
af_perf_uops_threeblock:
  addi a3, a3, 1
  addi a4, a4, 2
  xor a5, a3, a4
  add a6, a6, a5
  slli a7, a3, 2
  or t1, t1, a7
  sub t2, a4, a3
  and t3, t1, t2
  addi a3, a3, 3
  addi a4, a4, 4
  xor a5, a5, a4
  add a6, a6, a3
  srli a7, a4, 1
  or t1, t1, a5
  sub t2, t2, a6
  and t3, t3, a7
  addi a4, a4, -1
  xor a5, a5, a3
  addi a2, a2, -1
  bnez a2, af_perf_uops_threeblock
  .option pop

  // Physics: integrate a particle, with a taken branch inside the body
  la s2, particle
  flw fs6, 8(s2)
  flw fs7, 12(s2)
  li a2, KERNEL_ITERS
  j af_perf_uops_physics
  .balign 32
  .globl af_perf_uops_physics
af_perf_uops_physics:
  flw fa0, 0(s2)
  flw fa1, 4(s2)
  fmadd.s fa0, fa1, fs6, fa0
  flt.s t0, fa0, fs7
  beqz t0, 1f
  fneg.s fa1, fa1
1:
  fsw fa0, 0(s2)
  fsw fa1, 4(s2)
  addi a3, a3, 1
  addi a2, a2, -1
  bnez a2, af_perf_uops_physics

  // Nine instructions from byte 24 of a block
  li a2, KERNEL_ITERS
  j af_perf_uops_nine24
  .option push
  .option norvc
  .balign 32
  .skip 24
  .globl af_perf_uops_nine24
af_perf_uops_nine24:
  addi a3, a3, 1
  addi a4, a4, 2
  xor a5, a3, a4
  add a6, a6, a5
  slli a7, a3, 2
  or t1, t1, a7
  sub t2, a4, a3
  addi a2, a2, -1
  bnez a2, af_perf_uops_nine24
  .option pop

  // One block, eight micro-ops, right after a translation-change flush
  sfence.vma
  li a2, KERNEL_ITERS
  j af_perf_uops_oneblock
  .option push
  .option norvc
  .balign 32
  .globl af_perf_uops_oneblock
af_perf_uops_oneblock:
  addi a3, a3, 1
  addi a4, a4, 3
  add a5, a5, a3
  xor a6, a6, a4
  sub a7, a7, a3
  andi t1, a5, 255
  addi a2, a2, -1
  bnez a2, af_perf_uops_oneblock
  .option pop

  // Four blocks of straight code
  li a2, KERNEL_ITERS
  j af_perf_uops_multiblock
  .option push
  .option norvc
  .balign 32
  .globl af_perf_uops_multiblock
af_perf_uops_multiblock:
  .rept 5
  addi a3, a3, 1
  add a4, a4, a3
  xor a5, a5, a4
  sub a6, a6, a3
  srli a7, a4, 1
  or t1, t1, a5
  .endr
  addi a2, a2, -1
  bnez a2, af_perf_uops_multiblock
  .option pop

  // Compressed code, twelve micro-ops in each block
  li a2, KERNEL_ITERS
  j af_perf_uops_compressed
  .balign 32
  .globl af_perf_uops_compressed
af_perf_uops_compressed:
  c.addi a3, 1
  c.addi a4, 2
  c.add a5, a3
  c.mv a6, a4
  .option push
  .option norvc
  add a7, a5, a6
  xor t1, a7, a3
  .option pop
  c.slli a3, 1
  c.srli a3, 1
  c.add a4, a5
  c.sub a5, a3
  .option push
  .option norvc
  sub t2, a4, a5
  or t3, t2, a3
  addi a4, a4, 1
  xori t4, a3, 5
  .option pop
  c.and a5, a3
  c.or a4, a5
  c.addi a2, -1
  c.bnez a2, af_perf_uops_compressed

  // Fused lui/addi pairs with compressed code between them
  li a2, KERNEL_ITERS
  j af_perf_uops_fused
  .balign 32
  .globl af_perf_uops_fused
af_perf_uops_fused:
  .option push
  .option norvc
  lui t1, 0x12345
  addi t1, t1, 0x678
  lui t2, 0x23456
  addi t2, t2, -0x789
  lui t3, 0x34567
  addi t3, t3, 0x111
  .option pop
  c.add a3, t1
  c.add a4, t2
  c.add a5, t3
  c.addi a6, 1
  .option push
  .option norvc
  lui t4, 0x45678
  addi t4, t4, 0x222
  lui s3, 0x56789
  addi s3, s3, 0x333
  lui t1, 0x6789a
  addi t1, t1, -0x444
  .option pop
  c.add a3, t4
  c.add a4, s3
  c.addi a2, -1
  c.bnez a2, af_perf_uops_fused

  TEST_PASS

TEST_END

  .data
  .balign 64
vertex:
  .double 1.5, -2.0, 0.25
  .balign 64
out:
  .double 0.5, 0.25, 0.125, -1.0, 2.0, 0.75
  .double 0, 0
particle:
  .float 100.0, 1.0, 0.01, 0.0
