#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  // an inhibited mcycle keeps the written words
  csrwi mcountinhibit, 1
  li t1, 0x12345678
  csrw mcycle, t1
  li t2, 0x9abc
  csrw mcycleh, t2
  csrr a1, mcycle
  CHECK(a1, 0x12345678, 1)
  csrr a1, mcycleh
  CHECK(a1, 0x9abc, 2)

  // the low word carries into mcycleh once counting resumes
  csrw mcycleh, zero
  li t1, -8
  csrw mcycle, t1
  csrwi mcountinhibit, 0
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  csrr a1, mcycleh
  CHECK(a1, 1, 3)

  // the user-level alias reads the same counter
  csrr a1, mcycle
  rdcycle a2
  sltu a3, a2, a1
  CHECK(a3, 0, 4)
  j pass
