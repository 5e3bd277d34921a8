// config: vlsu
// vector: yes
// vcompare: no
// spike: no
// plusargs: +vlsu_delay_max=16
// A vector access that faults at element i traps precisely: the elements before i are done,
// vstart is i, mepc and mtval name the access, and no younger instruction has run.
#include "core_test.h"

#define BUF 0x10004000

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  vsetivli a1, 4, e32, m1, ta, ma
  li t1, 0x01020304
  vmv.v.x v8, t1

  // store: elements 0 and 1 land in the last two words of the scratchpad
  li a0, SPM_END - 8
  li s1, 0
  la t5, amo_word
  li s2, 1
  EXPECT_TRAP
store_fault:
  vse32.v v8, (a0)
  li s1, 99
  amoadd.w zero, s2, (t5)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 1)
  CHECK(s9, SPM_END, 2)
  CHECK_ADDR(s8, store_fault, 3)
  CHECK(s1, 0, 4)
  csrr t2, vstart
  CHECK(t2, 2, 5)
  lw t2, 4(a0)
  CHECK(t2, 0x01020304, 6)
  lw t2, 0(t5)
  CHECK(t2, 0, 7)

  // resume from vstart after the handler: the AMO is performed once
  csrwi vstart, 0
  amoadd.w zero, s2, (t5)
  lw t2, 0(t5)
  CHECK(t2, 1, 8)

  // load: faults at element 3, elements 0 to 2 are written
  li a0, SPM_END - 12
  li t1, 0x77
  sw t1, 0(a0)
  vmv.v.i v9, 0
  EXPECT_TRAP
load_fault:
  vle32.v v9, (a0)
  li s1, 98
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_FAULT, 9)
  CHECK(s9, SPM_END, 10)
  CHECK_ADDR(s8, load_fault, 11)
  CHECK(s1, 0, 12)
  csrr t2, vstart
  CHECK(t2, 3, 13)
  vmv.x.s t2, v9
  CHECK(t2, 0x77, 14)
  csrr t2, vstart
  CHECK(t2, 0, 15)
  j pass

  .data
  .align 2
amo_word:
  .word 0
