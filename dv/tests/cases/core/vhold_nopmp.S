// config: nopmp
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=12 +hold_trace +expect_checked=15 +expect_unchecked=1 +expect_checked_hold_max=0
// Build without PMP: unit-stride and strided accesses in M mode, in M mode with MPRV and MPP at
// U, and in U mode pass the fast check and never hold the next instruction. An indexed access
// holds it until the load-store unit reports it.
#include "core_test.h"

#define BUF 0x10004000

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  li t1, 0x33440004
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1
  li t3, 8

  // M mode
  li a0, BUF
  vse32.v v8, (a0)
  addi t2, t2, 1
  vle32.v v9, (a0)
  addi t2, t2, 1
  addi a2, a0, 0x40
  vsse32.v v9, (a2), t3
  addi t2, t2, 1
  vlse32.v v10, (a2), t3
  addi t2, t2, 1

  // M mode, data accesses at U through MPRV
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x20000
  csrs mstatus, t0
  addi a2, a0, 0x100
  vse32.v v10, (a2)
  addi t2, t2, 1
  vle32.v v11, (a2)
  addi t2, t2, 1
  addi a2, a0, 0x140
  vsse32.v v11, (a2), t3
  addi t2, t2, 1
  vlse32.v v12, (a2), t3
  addi t2, t2, 1
  li t0, 0x20000
  csrc mstatus, t0
  TO_USER(user_part)

user_part:
  li a0, BUF + 0x200
  vse32.v v12, (a0)
  addi t2, t2, 1
  vle32.v v13, (a0)
  addi t2, t2, 1
  addi a2, a0, 0x40
  vsse32.v v13, (a2), t3
  addi t2, t2, 1
  addi a3, a2, 24
  li t4, -8
  vlse32.v v14, (a3), t4
  addi t2, t2, 1
  vsetivli a1, 16, e8, m1, ta, ma
  vle8.v v15, (a0)
  addi t2, t2, 1
  addi a2, a0, 0x80
  vse8.v v15, (a2)
  addi t2, t2, 1
  vsetivli a1, 4, e32, m1, ta, ma
  addi a2, a0, 0xC0
  vse32.v v14, (a2)
  addi t2, t2, 1
  vmv.v.i v4, 8
  vluxei32.v v16, (a0), v4
  addi t2, t2, 1
  lw t5, 0x58(a0)
  CHECK(t5, 0x33440004, 1)
  lw t5, 0x8C(a0)
  CHECK(t5, 0x33440004, 2)
  lw t5, 0xCC(a0)
  CHECK(t5, 0x33440004, 3)
  j pass
