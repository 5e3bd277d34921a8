#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  la s0, buffer
  li a1, 0x11223344
  sw a1, 0(s0)

  EXPECT_TRAP
  lw a2, 1(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 1)
  addi t1, s0, 1
  bne s9, t1, bad_tval

  EXPECT_TRAP
  lh a2, 3(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 3)

  EXPECT_TRAP
  lhu a2, 5(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 4)

  EXPECT_TRAP
  lw a2, 2(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 5)

  EXPECT_TRAP
  sw a1, 2(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_MISALIGNED, 6)

  EXPECT_TRAP
  sh a1, 7(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_MISALIGNED, 7)

  // AMO, LR and SC report store/AMO misaligned, LR a load
  addi t2, s0, 6
  EXPECT_TRAP
  amoadd.w a2, a1, (t2)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_MISALIGNED, 8)

  EXPECT_TRAP
  lr.w a2, (t2)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 9)

  EXPECT_TRAP
  sc.w a2, a1, (t2)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_MISALIGNED, 10)

  // the memory is unchanged and a trapped load leaves rd alone
  li a2, 0x55
  EXPECT_TRAP
  lw a2, 1(s0)
  TRAP_DONE
  CHECK(a2, 0x55, 11)
  lw a3, 0(s0)
  CHECK(a3, 0x11223344, 12)
  lw a3, 4(s0)
  CHECK(a3, 0, 13)
  j pass

bad_tval:
  li a0, 2
  j fail

  .data
  .align 7
buffer:
  .fill 32, 4, 0
