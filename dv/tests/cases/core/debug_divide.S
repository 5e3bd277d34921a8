// plusargs: +dbg_halts=16 +dbg_halt_on_divide +dbg_expect_divide_halts=16 +max_cycles=400000
#include "core_test.h"

// Divides back to back, several of them overwriting a source register. The testbench raises
// haltreq while a divide is in flight, and each halt must abandon it with dpc at the divide,
// which then runs again in full after the resume.

  .text
  .option norvc
  .globl test_main
test_main:
  li s0, 0x12345679
  li s1, 97
  li s2, 0
  li s3, 64
  li s4, 1103515245
  li s5, 12345
1:
  mul s0, s0, s4
  add s0, s0, s5
  srli t1, s0, 7
  ori t1, t1, 3
  div t2, s0, t1
  divu t3, s0, s1
  add s2, s2, t2
  rem t1, s0, t1
  xor s2, s2, t1
  remu t3, t3, s1
  add s2, s2, t3
  divu s1, s0, s1
  andi s1, s1, 0x3ff
  ori s1, s1, 5
  addi s3, s3, -1
  bnez s3, 1b
  la t0, result
  sw s2, 0(t0)
  j pass

  .data
  .align 2
result:
  .word 0
