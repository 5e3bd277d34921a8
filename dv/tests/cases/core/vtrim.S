// config: vlsu
// vector: yes
// vcompare: no
// spike: no
// plusargs: +vlsu_delay_max=16 +expect_trims=2
// A fault-only-first load that faults past element 0 sets vl to that element and takes no
// trap. Every younger instruction sees the new vl. A fault at element 0 traps as usual.
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  vsetivli a1, 4, e32, m1, ta, ma

  // elements 0 to 2 lie in the last words of the scratchpad, element 3 faults
  li a0, SPM_END - 12
  li t1, 0x11
  sw t1, 0(a0)
  li t1, 0x22
  sw t1, 4(a0)
  li t1, 0x33
  sw t1, 8(a0)
  vmv.v.i v9, 7
  vle32ff.v v9, (a0)
  csrr t2, vl
  CHECK(t2, 3, 1)
  csrr t2, vstart
  CHECK(t2, 0, 2)
  vmv.x.s t2, v9
  CHECK(t2, 0x11, 3)

  // the next vector instruction runs with vl 3, so element 3 keeps its value
  li t1, 0x55
  vmv.v.x v9, t1
  vsetivli a1, 4, e32, m1, ta, ma
  li a2, 0x10004000
  vse32.v v9, (a2)
  lw t2, 8(a2)
  CHECK(t2, 0x55, 4)
  lw t2, 12(a2)
  CHECK(t2, 7, 5)

  // a masked-off faulting element does not trim: v0 enables elements 0 and 1 only
  vmv.v.i v0, 3
  vle32ff.v v11, (a0), v0.t
  csrr t2, vl
  CHECK(t2, 4, 6)

  // byte elements, the first faulting one is element 5
  vsetivli a1, 16, e8, m1, ta, ma
  li a0, SPM_END - 5
  vle8ff.v v12, (a0)
  csrr t2, vl
  CHECK(t2, 5, 7)

  // element 0 faulting traps with vl unchanged
  vsetivli a1, 4, e32, m1, ta, ma
  li a0, SPM_END
  EXPECT_TRAP
first_fault:
  vle32ff.v v9, (a0)
  li s1, 99
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_FAULT, 8)
  CHECK(s9, SPM_END, 9)
  CHECK_ADDR(s8, first_fault, 10)
  csrr t2, vl
  CHECK(t2, 4, 11)
  csrr t2, vstart
  CHECK(t2, 0, 12)
  CHECK(s1, 0, 13)
  j pass
