// config: vlsu
// vector: yes
// vcompare: no
// spike: no
// runs: | +dbg_halts=6 +dbg_halt_on_vmem +dbg_steps=1
// plusargs: +vlsu_delay_max=12 +hold_trace +expect_checked=1 +expect_unchecked=5
// Ranges that fail the fast check and then fault element by element: one byte past the end of
// the scratchpad, an address range that wraps, a misaligned base and a misaligned stride.
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  li t1, 0x66770001
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1

  // the last byte of the scratchpad passes, one word further faults at element 3
  li a0, SPM_END - 16
  vse32.v v8, (a0)
  li a0, SPM_END - 12
  EXPECT_TRAP
window_end:
  vse32.v v8, (a0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 1)
  CHECK(s9, SPM_END, 2)
  CHECK_ADDR(s8, window_end, 3)
  csrr t2, vstart
  CHECK(t2, 3, 4)
  lw t2, 8(a0)
  CHECK(t2, 0x66770001, 5)
  csrwi vstart, 0

  // the range wraps past the top of the address space
  li a0, 0xFFFFFFF8
  EXPECT_TRAP
wrap_load:
  vle32.v v9, (a0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_FAULT, 6)
  CHECK(s9, 0xFFFFFFF8, 7)
  CHECK_ADDR(s8, wrap_load, 8)
  csrr t2, vstart
  CHECK(t2, 0, 9)

  // misaligned base: element 0 raises address-misaligned
  li a0, 0x10004002
  EXPECT_TRAP
base_misaligned:
  vle32.v v9, (a0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 10)
  CHECK(s9, 0x10004002, 11)
  CHECK_ADDR(s8, base_misaligned, 12)
  csrr t2, vstart
  CHECK(t2, 0, 13)

  // aligned base and misaligned stride: element 1 raises address-misaligned, element 0 is
  // written
  li a0, 0x10004100
  li t3, 6
  EXPECT_TRAP
stride_misaligned:
  vsse32.v v8, (a0), t3
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_MISALIGNED, 14)
  CHECK(s9, 0x10004106, 15)
  CHECK_ADDR(s8, stride_misaligned, 16)
  csrr t2, vstart
  CHECK(t2, 1, 17)
  lw t2, 0(a0)
  CHECK(t2, 0x66770001, 18)
  csrwi vstart, 0

  // a misaligned stride that is aligned to the element width but not the base
  li a0, 0x10004202
  vsetivli a1, 4, e16, m1, ta, ma
  li t3, 4
  EXPECT_TRAP
half_misaligned:
  vlse32.v v10, (a0), t3
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 19)
  CHECK(s9, 0x10004202, 20)
  j pass
