// spike: no
#include "core_test.h"

#define AMO_FAULT(address, cause, code, ...)  \
  li t1, address;                             \
  EXPECT_TRAP;                                \
  __VA_ARGS__;                                \
  TRAP_DONE;                                  \
  CHECK_CAUSE(cause, code);                   \
  CHECK_TVAL(address, code + 1)

  .text
  .option norvc
  .globl test_main
test_main:
  li a1, 1
  AMO_FAULT(0x10080000, CAUSE_STORE_FAULT, 1, amoadd.w a2, a1, (t1))
  AMO_FAULT(0x10081100, CAUSE_STORE_FAULT, 3, amoswap.w a2, a1, (t1))
  AMO_FAULT(0x10082ffc, CAUSE_STORE_FAULT, 5, amoor.w zero, a1, (t1))
  AMO_FAULT(0x10081000, CAUSE_LOAD_FAULT, 7, lr.w a2, (t1))
  AMO_FAULT(0x10081000, CAUSE_STORE_FAULT, 9, sc.w a2, a1, (t1))

  // plain loads and stores to the register block are accepted
  li t1, 0x10080ff0
  sw a1, 0(t1)
  lw a2, 0(t1)
  CHECK(a2, 0, 11)

  // data accesses to external memory
  AMO_FAULT(0x80000000, CAUSE_LOAD_FAULT, 12, lw a2, 0(t1))
  AMO_FAULT(0x80001000, CAUSE_STORE_FAULT, 14, sw a1, 0(t1))
  AMO_FAULT(0x8007f003, CAUSE_LOAD_FAULT, 16, lbu a2, 0(t1))
  j pass
