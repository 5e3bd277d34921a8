#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  // minstret counts every retired instruction, the reading one included
  csrr a1, minstret
  nop
  nop
  nop
  nop
  nop
  addi a4, a4, 1
  csrr a2, minstret
  sub a3, a2, a1
  CHECK(a3, 7, 1)

  // a written value is seen by the next instruction
  li t1, 1000
  csrw minstret, t1
  csrr a1, minstret
  CHECK(a1, 1000, 2)

  // carry into minstreth
  csrw minstreth, zero
  li t1, -3
  csrw minstret, t1
  nop
  nop
  nop
  csrr a1, minstreth
  CHECK(a1, 1, 3)

  // mcountinhibit stops minstret and mcycle
  csrwi mcountinhibit, 5
  csrr a1, minstret
  csrr a5, mcycle
  nop
  nop
  csrr a2, minstret
  csrr a6, mcycle
  csrwi mcountinhibit, 0
  sub a3, a2, a1
  CHECK(a3, 0, 4)
  sub a3, a6, a5
  CHECK(a3, 0, 5)
  csrr a1, mcountinhibit
  CHECK(a1, 0, 6)

  // the user-level aliases read the same counters
  csrr a1, minstret
  rdinstret a2
  sub a3, a2, a1
  CHECK(a3, 1, 7)
  j pass
