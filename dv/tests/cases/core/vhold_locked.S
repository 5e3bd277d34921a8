// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=12 +hold_trace +expect_checked=3 +expect_unchecked=1 +expect_checked_hold_max=0
// M mode with a locked entry: a range inside the locked entry passes because the entry grants
// it, a range that a locked entry only partly overlaps fails the fast check and holds the next
// instruction, and a range away from it passes.
#include "core_test.h"

#define BUF 0x10004000

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  li t0, (BUF >> 2) | 0x1f
  csrw pmpaddr0, t0
  li t0, 0x9b
  csrs pmpcfg0, t0

  li t1, 0x33440002
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1
  li a0, BUF + 0x10
  vse32.v v8, (a0)
  addi t2, t2, 1
  li a0, BUF + 0xF8
  vse32.v v8, (a0)
  addi t2, t2, 1
  li a0, BUF + 0x200
  vse32.v v8, (a0)
  addi t2, t2, 1
  vle32.v v9, (a0)
  addi t2, t2, 1
  li a0, BUF + 0xF8
  lw t3, 12(a0)
  CHECK(t3, 0x33440002, 1)
  j pass
