// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=12 +hold_trace +expect_checked=5 +expect_unchecked=0 +expect_checked_hold_max=0
// Strided stores whose stride register is written just before them, by an ALU instruction, a
// load, a multiply and an instruction two ahead, and one with a negative stride, each followed
// by a scalar load of its last element. A range formed from the old stride (4) would miss
// that element and let the load pass the store. Every store passes the fast check and holds
// nothing.
#include "core_test.h"

#define BUF 0x10004000

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  csrw pmpcfg0, zero
  csrw pmpcfg1, zero

  li a0, BUF
  li t1, 64
  sw t1, 0x400(a0)
  vsetivli a1, 4, e32, m1, ta, ma

  // stride from the instruction in execute
  li t1, 0x55660001
  vmv.v.x v8, t1
  li t3, 4
  li t3, 64
  vsse32.v v8, (a0), t3
  lw t4, 192(a0)
  CHECK(t4, 0x55660001, 1)

  // stride from a load
  li t1, 0x55660002
  vmv.v.x v8, t1
  addi a2, a0, 4
  li t3, 4
  lw t3, 0x400(a0)
  vsse32.v v8, (a2), t3
  lw t4, 196(a0)
  CHECK(t4, 0x55660002, 2)

  // stride from a multiply
  li t1, 0x55660003
  vmv.v.x v8, t1
  addi a2, a0, 8
  li t3, 4
  li t5, 16
  li t6, 4
  mul t3, t5, t6
  vsse32.v v8, (a2), t3
  lw t4, 200(a0)
  CHECK(t4, 0x55660003, 3)

  // stride from the instruction in memory
  li t1, 0x55660004
  vmv.v.x v8, t1
  addi a2, a0, 12
  li t3, 4
  li t3, 64
  addi t2, t2, 1
  vsse32.v v8, (a2), t3
  lw t4, 204(a0)
  CHECK(t4, 0x55660004, 4)

  // negative stride, the last element lowest
  li t1, 0x55660005
  vmv.v.x v8, t1
  addi a2, a0, 0x2F0
  li t3, 4
  li t3, -64
  vsse32.v v8, (a2), t3
  lw t4, 0x230(a0)
  CHECK(t4, 0x55660005, 5)
  j pass
