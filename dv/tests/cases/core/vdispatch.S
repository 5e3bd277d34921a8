// vector: yes
// vcompare: no
// minimal: no
// plusargs: +vec_delay_max=6
// Dispatch with credits: bursts longer than the queue, scalar results of vmv.x.s, vcpop.m and
// vfirst.m used at once and overwritten at once, at every SEW.
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0

  // a burst of twenty instructions fills the queue
  vsetivli a1, 16, e8, m1, ta, ma
  li a2, 0x11
  vmv.v.x v1, a2
  .rept 20
  vadd.vv v1, v1, v1
  .endr
  vmv.x.s a3, v1
  addi a4, a3, 1

  // scalar results at each SEW, read by the next instruction
  li s0, 0x80706050
  .irp sew, e8, e16, e32
  vsetivli a1, 8, \sew, m1, ta, ma
  vmv.s.x v2, s0
  vmv.x.s a3, v2
  add a4, a3, a3
  vmv.v.x v3, s0
  vadd.vx v3, v3, a4
  vmv.x.s a5, v3
  la t2, scratch
  sw a5, 0(t2)
  .endr

  // a write of the pending rd waits for the result
  vsetivli a1, 4, e32, m1, ta, ma
  li t1, 0x1234
  vmv.s.x v4, t1
  vmv.x.s a6, v4
  li a6, 5
  add a7, a6, a6

  // the result to x0 is dropped
  vmv.x.s x0, v4
  vmv.x.s a6, v4

  // back to back scalar results
  vmv.x.s a3, v4
  vmv.x.s a4, v4
  vmv.x.s a5, v4
  add a3, a3, a5

  // vcpop.m and vfirst.m over vl
  vsetivli a1, 16, e8, m1, ta, ma
  li t1, 0x00f0
  vmv.s.x v5, t1
  vcpop.m a3, v5
  vfirst.m a4, v5
  vsetivli a1, 4, e8, m1, ta, ma
  vcpop.m a3, v5
  vfirst.m a4, v5
  vsetivli a1, 0, e8, m1, ta, ma
  vcpop.m a3, v5
  vfirst.m a4, v5

  // a load into the same rd behind a scalar result
  vsetivli a1, 4, e32, m1, ta, ma
  la t2, scratch
  sw t1, 0(t2)
  vmv.x.s a3, v4
  lw a3, 0(t2)
  add a4, a3, a3
  j pass

  .data
  .align 2
scratch:
  .word 0
