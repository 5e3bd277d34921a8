// vector: yes
// vcompare: no
// minimal: no
// vsetvl, vsetvli and vsetivli over every vtype encoding of SEW and LMUL, with both policy
// bits, reserved bits and AVL values around VLMAX, compared with the reference.
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0

  // vsetvl: vsew 0..7, vlmul 0..7, ta and ma, every AVL of the table
  li s0, 0
1:
  la s1, avl_table
  li s2, 9
2:
  lw a1, 0(s1)
  vsetvl a2, a1, s0
  csrr a3, vl
  csrr a4, vtype
  addi s1, s1, 4
  addi s2, s2, -1
  bnez s2, 2b
  addi s0, s0, 1
  li t0, 256
  bltu s0, t0, 1b

  // reserved vtype bits make vill
  li a1, 4
  li s0, 0x100
  vsetvl a2, a1, s0
  csrr a4, vtype
  li s0, 0x80000000
  vsetvl a2, a1, s0
  csrr a4, vtype
  li s0, 0x40000010
  vsetvl a2, a1, s0
  csrr a4, vtype

  // rs1 = x0: rd != x0 takes VLMAX, rd = x0 keeps vl (limited by the new VLMAX)
  vsetivli a2, 13, e8, m1, ta, ma
  vsetvli a2, x0, e16, m2, tu, mu
  csrr a3, vl
  vsetivli a2, 13, e8, m1, ta, ma
  vsetvli x0, x0, e16, m1, ta, ma
  csrr a3, vl
  vsetivli a2, 3, e8, m1, ta, ma
  vsetvli x0, x0, e32, m4, ta, ma
  csrr a3, vl
  vsetvli x0, x0, e32, mf2, ta, ma
  csrr a3, vl
  csrr a4, vtype

  // every immediate form
  .irp sew, e8, e16, e32
  .irp lmul, mf4, mf2, m1, m2, m4, m8
  li a1, 100
  vsetvli a2, a1, \sew, \lmul, ta, mu
  csrr a4, vtype
  vsetivli a2, 31, \sew, \lmul, tu, ma
  csrr a4, vtype
  vsetvli a2, x0, \sew, \lmul, ta, ma
  .endr
  .endr
  vsetvli a2, a1, e64, m1, ta, ma
  csrr a4, vtype
  vsetvli a2, a1, e8, mf8, ta, ma
  csrr a4, vtype

  // a vset clears vstart, and the value written is masked to seven bits
  li t0, -1
  csrw vstart, t0
  csrr a5, vstart
  vsetivli a2, 1, e8, m1, ta, ma
  csrr a5, vstart

  // back to back: each vset reads the vtype and vl of the one before
  vsetivli a2, 8, e8, m1, ta, ma
  vsetvli a3, x0, e32, m2, ta, ma
  vsetvli x0, x0, e16, m1, ta, ma
  csrr a4, vl
  csrr a5, vtype
  j pass

  .data
  .align 2
avl_table:
  .word 0, 1, 5, 16, 31, 32, 64, 128, 0xffffffff
