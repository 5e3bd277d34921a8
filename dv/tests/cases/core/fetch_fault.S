// spike: no
#include "core_test.h"

#define JUMP_FAULT(target, tval, code)   \
  la s11, 1f;                            \
  li t1, target;                         \
  jr t1;                                 \
1:                                       \
  CHECK_CAUSE(CAUSE_FETCH_FAULT, code);  \
  CHECK_EPC(target, code + 1);           \
  CHECK_TVAL(tval, code + 2)

  .text
  .option norvc
  .globl test_main
test_main:
  // inside the window
  JUMP_FAULT(0x10002000, 0x10002000, 1)
  JUMP_FAULT(0x10080000, 0x10080000, 4)

  // the error lines
  JUMP_FAULT(0x8007f000, 0x8007f000, 7)
  JUMP_FAULT(0x8007f7e4, 0x8007f7e4, 10)

  // a 32-bit instruction whose upper half lies in the error line: mepc
  // names the instruction and mtval the faulting half
  li a1, 0
  li a2, 7
  la s11, 1f
  li t1, 0x8007eff0
  jr t1
1:
  CHECK_CAUSE(CAUSE_FETCH_FAULT, 13)
  CHECK_EPC(0x8007effe, 14)
  CHECK_TVAL(0x8007f000, 15)
  CHECK(a1, 1, 16)
  CHECK(a2, 0, 17)

  // code from the previous line runs into the split instruction
  li a1, 0
  la s11, 1f
  li t1, 0x8007efe0
  jr t1
1:
  CHECK_CAUSE(CAUSE_FETCH_FAULT, 18)
  CHECK_EPC(0x8007effe, 19)
  CHECK(a1, 3, 20)

  // a call to the line below the error lines returns normally
  li a1, 0
  li t1, 0x8007efc0
  jalr ra, t1
  CHECK(a1, 5, 21)
  j pass

  .section .errline, "ax"
  .org 0xc0
  li a1, 5
  ret
  .org 0xe0
  addi a1, a1, 1
  addi a1, a1, 1
  .option rvc
  c.nop
  c.nop
  c.nop
  c.nop
  .option norvc
  .org 0xf0
  addi a1, a1, 1
  li a2, 0
  .option rvc
  c.nop
  c.nop
  c.nop
  .option norvc
  lw a2, 0(zero)
