// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=12 +hold_trace +expect_checked=4 +expect_unchecked=2 +expect_checked_hold_max=0
// U mode: ranges inside one entry that grants them pass the fast check, unit-stride and
// strided ones alike, without holding the next instruction. A range straddling
// two entries and an indexed access hold it until the load-store unit reports them.
#include "core_test.h"

#define BUF 0x10004000

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  li t0, BUF >> 2
  csrw pmpaddr0, t0
  li t0, (BUF + 0x100) >> 2
  csrw pmpaddr1, t0
  li t0, 0x0b00
  csrw pmpcfg0, t0
  li t1, 0x33440003
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1
  TO_USER(user_part)

user_part:
  li a0, BUF + 0x10
  vse32.v v8, (a0)
  addi t2, t2, 1
  vle32.v v9, (a0)
  addi t2, t2, 1
  li a2, BUF + 0x300
  vse32.v v9, (a2)
  addi t2, t2, 1
  li t3, 8
  vlse32.v v10, (a0), t3
  addi t2, t2, 1
  li a0, BUF + 0xF8
  vse32.v v8, (a0)
  addi t2, t2, 1
  vmv.v.i v4, 8
  vluxei32.v v11, (a0), v4
  addi t2, t2, 1
  lw t3, 12(a0)
  CHECK(t3, 0x33440003, 1)
  j pass
