// runs: | +dbg_reset_halt | +dbg_halt_early +fetch_enable_delay=40
// runs: +dbg_halts=12 +dbg_steps=2 +dbg_gap_min=20 +dbg_gap_max=300
#include "core_test.h"

// Debug CSRs, the ddata0 moves and dret outside debug mode, in M and in U mode. The runs
// halt the program at its first instruction and at random points, read the registers and step.

#define ILLEGAL(encoding, code)        \
  EXPECT_TRAP;                         \
  .word encoding;                      \
  TRAP_DONE;                           \
  CHECK_CAUSE(CAUSE_ILLEGAL, code)

#define ILLEGAL_CSR(csr, code)         \
  EXPECT_TRAP;                         \
  csrr a0, csr;                        \
  TRAP_DONE;                           \
  CHECK_CAUSE(CAUSE_ILLEGAL, code);    \
  EXPECT_TRAP;                         \
  csrw csr, a1;                        \
  TRAP_DONE;                           \
  CHECK_CAUSE(CAUSE_ILLEGAL, code + 1)

// moves through ddata0: funct3 1 to the CSR, funct3 2 from it
#define MOVE_TO(csr)    ((csr << 20) | (1 << 12) | 0x0b)
#define MOVE_FROM(csr)  ((csr << 20) | (2 << 12) | 0x0b)

  .text
  .option norvc
  .globl test_main
test_main:
  li a1, 0x5a5a
  ILLEGAL_CSR(0x7b0, 1)
  ILLEGAL_CSR(0x7b1, 3)
  ILLEGAL_CSR(0x7b2, 5)
  ILLEGAL_CSR(0x7b3, 7)
  ILLEGAL_CSR(0x7c1, 9)
  ILLEGAL(MOVE_FROM(0x341), 11)
  ILLEGAL(MOVE_TO(0x340), 12)
  ILLEGAL(MOVE_FROM(0x7b1), 13)
  // custom-0 with rd or rs1 set, or another funct3
  ILLEGAL(MOVE_FROM(0x341) | (1 << 7), 14)
  ILLEGAL(MOVE_TO(0x340) | (2 << 15), 15)
  ILLEGAL((0x341 << 20) | (3 << 12) | 0x0b, 16)
  // dret
  ILLEGAL(0x7b200073, 17)
  // ebreak with dcsr.ebreakm clear is a breakpoint exception
  EXPECT_TRAP
  ebreak
  TRAP_DONE
  CHECK_CAUSE(CAUSE_BREAKPOINT, 18)
  ILLEGAL(MOVE_TO(0x340), 19)

  // U mode
  la s11, 1f
  TO_USER(user_dcsr)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 21)
  la s11, 1f
  TO_USER(user_ddata)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 22)
  la s11, 1f
  TO_USER(user_move)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 23)
  la s11, 1f
  TO_USER(user_ebreak)
1:
  CHECK_CAUSE(CAUSE_BREAKPOINT, 24)

  // a short loop for the halts to land in
  li t1, 200
  li a2, 0
2:
  addi a2, a2, 3
  xori a3, a2, 0x55
  addi t1, t1, -1
  bnez t1, 2b
  j pass

user_dcsr:
  csrr a0, 0x7b0
user_ddata:
  csrw 0x7c0, a1
user_move:
  .word MOVE_FROM(0x7b1)
user_ebreak:
  addi a4, a4, 1
  ebreak
