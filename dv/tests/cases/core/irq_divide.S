// spike: no
#include "core_test.h"

// A software interrupt taken while a divide waits in execute abandons the divide, which runs
// again after mret. The handler runs a divide of its own, which must get its own quotient.

#define MIE_MSI   (1 << 3)
#define DIVIDEND  0x7ffffff1
#define DIVISOR   3
#define QUOTIENT  0x2aaaaaa5
#define ROUNDS    4

  .text
  .option norvc
  .globl test_main
test_main:
  la t0, divide_handler
  csrw mtvec, t0
  li t0, MIE_MSI
  csrw mie, t0
  csrsi mstatus, 8
  li s2, 0
  li s3, 0

round:
  la t0, handled
  sw zero, 0(t0)
  li a1, DIVIDEND
  li a2, DIVISOR
  li a3, 0
  li a4, 0
  li a5, 0
  li a6, 0
  li t0, TB_MSIP
  li t1, 1
  sw t1, 0(t0)
  // the interrupt arrives while the first divide waits for its quotient
divide_first:
  div a3, a1, a2
  div a4, a1, a2
  div a5, a1, a2
  div a6, a1, a2
divide_end:

  // the interrupt must have been taken
  li t2, 2000
3:
  la t0, handled
  lw t1, 0(t0)
  bnez t1, 4f
  addi t2, t2, -1
  bnez t2, 3b
  li a0, 1
  j fail
4:
  CHECK(a3, QUOTIENT, 2)
  CHECK(a4, QUOTIENT, 3)
  CHECK(a5, QUOTIENT, 4)
  CHECK(a6, QUOTIENT, 5)
  addi s3, s3, 1
  li t0, ROUNDS
  bne s3, t0, round

  // at least one interrupt met a divide in execute
  bnez s2, 5f
  li a0, 6
  j fail
5:
  j pass

  .align 6
divide_handler:
  csrw mscratch, t0
  la t0, handler_save
  sw t1, 0(t0)
  sw t2, 4(t0)
  li t0, TB_MSIP
  sw zero, 0(t0)

  // the handler's own divide
  li t1, 1000
  li t2, 10
  div t1, t1, t2
  li t2, 100
  beq t1, t2, 1f
  li a0, 7
  j fail
1:
  // count the interrupts taken at a divide
  csrr t1, mepc
  la t2, divide_first
  bltu t1, t2, 2f
  la t2, divide_end
  bgeu t1, t2, 2f
  addi s2, s2, 1
2:
  // the source must be low before mret
  li t0, TB_MSIP
3:
  lw t1, 0(t0)
  bnez t1, 3b
  la t0, handled
  li t1, 1
  sw t1, 0(t0)
  la t0, handler_save
  lw t1, 0(t0)
  lw t2, 4(t0)
  csrr t0, mscratch
  mret

  .data
  .align 4
handled:
  .word 0
handler_save:
  .word 0, 0
