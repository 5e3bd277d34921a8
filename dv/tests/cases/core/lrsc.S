#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  la s0, buffer
  addi s1, s0, 4
  li a1, 100
  li a2, 200
  sw a1, 0(s0)
  sw a1, 0(s1)

  // LR A, SC A succeeds
  lr.w a3, (s0)
  CHECK(a3, 100, 1)
  sc.w a4, a2, (s0)
  CHECK(a4, 0, 2)
  lw a3, 0(s0)
  CHECK(a3, 200, 3)

  // SC with no LR fails
  sc.w a4, a1, (s0)
  CHECK(a4, 1, 4)

  // LR A, SC B, SC A: both SCs fail
  lr.w a3, (s0)
  sc.w a4, a1, (s1)
  CHECK(a4, 1, 5)
  sc.w a4, a1, (s0)
  CHECK(a4, 1, 6)
  lw a3, 0(s0)
  CHECK(a3, 200, 7)
  lw a3, 0(s1)
  CHECK(a3, 100, 8)

  // LR A, LR B, SC B succeeds, SC A fails
  lr.w a3, (s0)
  lr.w a3, (s1)
  sc.w a4, a2, (s1)
  CHECK(a4, 0, 9)
  lr.w a3, (s0)
  lr.w a3, (s1)
  sc.w a4, a2, (s0)
  CHECK(a4, 1, 10)

  // a remote word, and ordering bits
  addi s2, s0, 0x60
  sw a1, 0(s2)
  lr.w.aq a3, (s2)
  addi a3, a3, 1
  sc.w.rl a4, a3, (s2)
  CHECK(a4, 0, 11)
  lw a5, 0(s2)
  CHECK(a5, 101, 12)

  // an SC to the same register as a slow load
  lw a4, 0x40(s0)
  lr.w a3, (s2)
  sc.w a4, a2, (s2)
  CHECK(a4, 0, 13)

  // an increment loop
  li t2, 10
1:
  lr.w a3, (s2)
  addi a3, a3, 1
  sc.w a4, a3, (s2)
  bnez a4, 1b
  addi t2, t2, -1
  bnez t2, 1b
  lw a5, 0(s2)
  CHECK(a5, 210, 14)
  j pass

  .data
  .align 7
buffer:
  .fill 32, 4, 0
