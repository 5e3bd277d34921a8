// spike: no
// plusargs: +dbg_halt_early +fetch_enable_delay=30 +dbg_ebreaks=3
#include "core_test.h"

// With dcsr.ebreakm and ebreaku set, ebreak enters debug mode in M and U mode. The debugger
// moves dpc past each one and steps the next instruction, a WFI whose event never comes,
// a nop and an ecall.

  .text
  .option norvc
  .globl test_main
test_main:
  ebreak
  wfi
  li a1, 5
  la s11, 1f
  TO_USER(user)
1:
  CHECK_CAUSE(CAUSE_ECALL_U, 1)
  CHECK(a1, 6, 2)
  ebreak
  addi a1, a1, 1
  CHECK(a1, 7, 3)
  j pass

user:
  ebreak
  addi a1, a1, 1
  ecall
