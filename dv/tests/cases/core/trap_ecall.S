#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  EXPECT_TRAP
  ecall
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ECALL_M, 1)
  CHECK_ADDR(s8, 1b - 4, 2)

  EXPECT_TRAP
  ebreak
  TRAP_DONE
  CHECK_CAUSE(CAUSE_BREAKPOINT, 3)

  EXPECT_TRAP
  .option rvc
  c.ebreak
  .option norvc
  TRAP_DONE
  CHECK_CAUSE(CAUSE_BREAKPOINT, 4)

  la s11, 1f
  TO_USER(user_code)
1:
  CHECK_CAUSE(CAUSE_ECALL_U, 5)
  CHECK_ADDR(s8, user_ecall, 6)
  CHECK(a1, 42, 7)

  la s11, 1f
  TO_USER(user_ebreak)
1:
  CHECK_CAUSE(CAUSE_BREAKPOINT, 8)
  j pass

user_code:
  li a1, 42
user_ecall:
  ecall
user_ebreak:
  ebreak
