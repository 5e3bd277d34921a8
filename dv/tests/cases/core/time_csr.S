// spike: no
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  // time and timeh follow the mtime input across a carry
  li t0, TB_MTIME_HI
  li t1, 7
  sw t1, 0(t0)
  li t0, TB_MTIME_LO
  li t1, 0xffffff00
  sw t1, 0(t0)
  fence
  rdtimeh a1
  rdtime a2
  li t1, 0xffffff00
  bltu a2, t1, time_fail
  CHECK(a1, 7, 1)
  li t2, 200
1:
  addi t2, t2, -1
  bnez t2, 1b
  rdtimeh a1
  rdtime a2
  CHECK(a1, 8, 2)
  li t1, 0x1000
  bgeu a2, t1, time_fail

  // time keeps counting while mcycle is inhibited
  csrwi mcountinhibit, 1
  rdtime a1
  nop
  nop
  rdtime a2
  csrwi mcountinhibit, 0
  beq a1, a2, time_fail
  j pass

time_fail:
  li a0, 3
  j fail
