// vector: yes
// vcompare: no
// spike: no
// minimal: no
// vstart rules: reductions, vcpop.m, vfirst.m, vmsbf.m, viota.m and vcompress need vstart 0,
// other instructions run from vstart, and every vector instruction leaves vstart at 0. The
// reference simulator traps any arithmetic instruction with vstart above 0, which the V
// extension allows but does not require, so this test checks itself.
#include "core_test.h"

#define ILLEGAL_AT_VSTART(code, ...)  \
  csrwi vstart, 1;                    \
  EXPECT_TRAP;                        \
  __VA_ARGS__;                        \
  TRAP_DONE;                          \
  CHECK_CAUSE(CAUSE_ILLEGAL, code);   \
  csrr t2, vstart;                    \
  CHECK(t2, 1, code + 40);            \
  li s10, 0

#define RUNS_AT_VSTART(code, ...)     \
  csrwi vstart, 1;                    \
  __VA_ARGS__;                        \
  csrr t2, vstart;                    \
  CHECK(t2, 0, code)

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  vsetivli a1, 8, e16, m1, ta, ma

  ILLEGAL_AT_VSTART(1, vredsum.vs v1, v2, v3)
  ILLEGAL_AT_VSTART(2, vwredsumu.vs v1, v2, v3)
  ILLEGAL_AT_VSTART(3, vcpop.m a2, v2)
  ILLEGAL_AT_VSTART(4, vfirst.m a2, v2)
  ILLEGAL_AT_VSTART(5, vmsbf.m v1, v2)
  ILLEGAL_AT_VSTART(6, vmsif.m v1, v2)
  ILLEGAL_AT_VSTART(7, vmsof.m v1, v2)
  ILLEGAL_AT_VSTART(8, viota.m v1, v2)
  ILLEGAL_AT_VSTART(9, vcompress.vm v1, v2, v3)

  // elements below vstart keep their value
  csrwi vstart, 0
  li t1, 5
  vmv.v.x v6, t1
  li t1, 9
  csrwi vstart, 3
  vmv.v.x v6, t1
  csrr t2, vstart
  CHECK(t2, 0, 10)
  vmv.x.s a2, v6
  CHECK(a2, 5, 11)
  vslidedown.vi v7, v6, 3
  vmv.x.s a2, v7
  CHECK(a2, 9, 12)

  RUNS_AT_VSTART(13, vadd.vv v1, v2, v3)
  RUNS_AT_VSTART(14, vmv.s.x v1, a1)
  RUNS_AT_VSTART(15, vmv.x.s a3, v1)
  RUNS_AT_VSTART(16, vid.v v1)
  RUNS_AT_VSTART(17, vmul.vx v1, v2, a1)
  RUNS_AT_VSTART(18, vslideup.vi v1, v2, 1)
  RUNS_AT_VSTART(19, vmv2r.v v2, v4)
  RUNS_AT_VSTART(20, vsetvli a1, a1, e8, m1, ta, ma)
  j pass
