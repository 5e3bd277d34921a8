#include "core_test.h"

#define ILLEGAL(encoding, code)        \
  EXPECT_TRAP;                     \
  .word encoding;                      \
  TRAP_DONE;                       \
  CHECK_CAUSE(CAUSE_ILLEGAL, code)

  .text
  .option norvc
  .globl test_main
test_main:
  // AMO with the reserved funct5 00101 on a valid word
  la a0, word
  ILLEGAL(0x2805252f, 1)
  lw a1, 0(a0)
  CHECK(a1, 0x5a5a, 2)

  // MISC-MEM with funct3 010
  ILLEGAL(0x0000200f, 3)

  // SYSTEM with funct3 100
  ILLEGAL(0x00004073, 4)
  j pass

  .data
  .align 2
word:
  .word 0x5a5a
