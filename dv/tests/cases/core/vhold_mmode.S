// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=12 +hold_trace +expect_checked=5 +expect_unchecked=1 +expect_checked_hold_max=0
// runs: | +dbg_halts=6 +dbg_halt_on_vmem +dbg_steps=1
// M mode with every PMP entry off: unit-stride accesses pass the fast check and never hold
// the next instruction, an indexed access holds it until the load-store unit reports it.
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
  li t1, 0x33440001
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1
  vse32.v v8, (a0)
  addi t2, t2, 1
  vle32.v v9, (a0)
  addi t2, t2, 1
  addi a2, a0, 16
  vse32.v v9, (a2)
  addi t2, t2, 1
  vsetivli a1, 16, e8, m1, ta, ma
  vle8.v v10, (a0)
  addi t2, t2, 1
  addi a2, a0, 32
  vse8.v v10, (a2)
  addi t2, t2, 1
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.i v4, 4
  vluxei32.v v11, (a0), v4
  addi t2, t2, 1
  lw t3, 44(a0)
  CHECK(t3, 0x33440001, 1)
  j pass
