#include "core_test.h"

#define LOAD_FAULT(op, address, code)        \
  li t1, address;                            \
  EXPECT_TRAP;                               \
  op a2, 0(t1);                              \
  TRAP_DONE;                                 \
  CHECK_CAUSE(CAUSE_LOAD_FAULT, code);       \
  CHECK_TVAL(address, code + 1)

#define STORE_FAULT(op, address, code)       \
  li t1, address;                            \
  EXPECT_TRAP;                               \
  op a1, 0(t1);                              \
  TRAP_DONE;                                 \
  CHECK_CAUSE(CAUSE_STORE_FAULT, code);      \
  CHECK_TVAL(address, code + 1)

  .text
  .option norvc
  .globl test_main
test_main:
  li a1, 0x12345678
  li a2, 0x600d

  // reserved part of the register block and reserved window range
  LOAD_FAULT(lw, 0x10083000, 1)
  LOAD_FAULT(lw, 0x1008fffc, 3)
  LOAD_FAULT(lbu, 0x10090001, 5)
  STORE_FAULT(sw, 0x10083000, 7)
  STORE_FAULT(sh, 0x100ffffe, 9)

  // outside the window
  LOAD_FAULT(lw, 0x10100000, 11)
  LOAD_FAULT(lh, 0x20000000, 13)
  LOAD_FAULT(lw, 0x40000000, 15)
  LOAD_FAULT(lb, 0xfffffff3, 17)
  STORE_FAULT(sw, 0x20000000, 19)
  STORE_FAULT(sb, 0x0ffffff1, 21)

  // AMOs outside the window report store/AMO faults
  li t1, 0x10090000
  EXPECT_TRAP
  amoswap.w a2, a1, (t1)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 23)
  li t1, 0x20000000
  EXPECT_TRAP
  lr.w a2, (t1)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_FAULT, 24)

  // a faulting load leaves rd alone, and the window still works afterwards
  CHECK(a2, 0x600d, 25)
  la t1, buffer
  sw a1, 0(t1)
  lw a3, 0(t1)
  CHECK(a3, 0x12345678, 26)
  j pass

  .data
  .align 7
buffer:
  .fill 8, 4, 0
