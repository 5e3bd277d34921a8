// plusargs: +dbg_halt_early +fetch_enable_delay=30 +dbg_trigger
#include "core_test.h"

// Triggers with action 1 set by the debugger: an execute trigger on every U-mode
// instruction, then a store trigger on the address in a0. Each halts before its instruction
// with cause 2, and the store reaches memory only after the resume.

  .text
  .option norvc
  .globl test_main
test_main:
  la a0, target
  li a1, 0x1234
  li a3, 0
  la s11, 1f
  TO_USER(user)
1:
  CHECK_CAUSE(CAUSE_ECALL_U, 1)
  CHECK(a3, 1, 2)
  la a0, target
  lw a2, 0(a0)
  CHECK(a2, 0x1234, 3)
  j pass

user:
  addi a3, a3, 1
  sw a1, 0(a0)
  ecall

  .data
  .align 4
target:
  .word 0
