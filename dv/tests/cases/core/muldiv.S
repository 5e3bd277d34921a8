#include "core_test.h"

#define OP(op, a, b, expect, code) \
  li t1, a;                        \
  li t2, b;                        \
  op a3, t1, t2;                   \
  CHECK(a3, expect, code)

  .text
  .option norvc
  .globl test_main
test_main:
  // divide by zero
  OP(div, 7, 0, -1, 1)
  OP(divu, 7, 0, 0xffffffff, 2)
  OP(rem, 7, 0, 7, 3)
  OP(remu, 7, 0, 7, 4)
  OP(div, -7, 0, -1, 5)
  OP(rem, -7, 0, -7, 6)
  // overflow
  OP(div, 0x80000000, -1, 0x80000000, 7)
  OP(rem, 0x80000000, -1, 0, 8)
  OP(divu, 0x80000000, -1, 0, 9)
  OP(remu, 0x80000000, -1, 0x80000000, 10)
  // signs
  OP(div, -7, 2, -3, 11)
  OP(rem, -7, 2, -1, 12)
  OP(div, 7, -2, -3, 13)
  OP(rem, 7, -2, 1, 14)
  OP(divu, 0xfffffff9, 2, 0x7ffffffc, 15)
  OP(remu, 0xfffffff9, 2, 1, 16)
  OP(div, 0x7fffffff, 0x7fffffff, 1, 17)
  OP(div, 0, 5, 0, 18)
  // multiplies
  OP(mul, 0x80000000, -1, 0x80000000, 19)
  OP(mulh, 0x80000000, -1, 0, 20)
  OP(mulh, 0x80000000, 0x80000000, 0x40000000, 21)
  OP(mulhu, 0xffffffff, 0xffffffff, 0xfffffffe, 22)
  OP(mulhsu, -1, 0xffffffff, 0xffffffff, 23)
  OP(mulhsu, 0x80000000, 0xffffffff, 0x80000000, 24)
  OP(mulh, -1, -1, 0, 25)
  OP(mulhu, 0x12345678, 0x9abcdef0, 0x0b00ea4e, 26)
  OP(mul, 0x12345678, 0x9abcdef0, 0x242d2080, 27)

  // results used at once, in chains, and with rd equal to a source
  li t1, 1000
  li t2, 7
  mul a3, t1, t2
  mul a3, a3, a3
  add a4, a3, t1
  CHECK(a4, 49001000, 28)
  div a3, a4, t2
  div a3, a3, t2
  rem a4, a3, t1
  CHECK(a4, 20, 29)
  CHECK(a3, 1000020, 30)
  divu t1, t1, t2
  mul t2, t1, t1
  CHECK(t2, 142 * 142, 31)

  // a divide with a load and a branch behind it
  la s0, buffer
  li t1, 99
  sw t1, 0(s0)
  li a1, 1000
  li a2, 3
  div a3, a1, a2
  lw a4, 0(s0)
  beq a3, a4, muldiv_fail
  add a5, a3, a4
  CHECK(a5, 432, 32)

  // compressed writes into a divide result register
  div a3, a1, a2
  .option rvc
  c.addi a3, 1
  .option norvc
  CHECK(a3, 334, 33)
  j pass

muldiv_fail:
  li a0, 34
  j fail

  .data
  .align 7
buffer:
  .fill 8, 4, 0
