// plusargs: +dbg_halt_early +fetch_enable_delay=1000000 +dbg_halts=3 +dbg_gap_min=100 +dbg_gap_max=400
#include "core_test.h"

// The hart is halted before its fetch enable rises and is started by the resume alone. Its
// first line request comes in the cycle of the resume acknowledgement, and fetch enable stays
// low for the whole run.

  .text
  .option norvc
  .globl test_main
test_main:
  li s2, 0
  li s3, 300
1:
  addi s2, s2, 7
  slli t0, s2, 3
  xor s2, s2, t0
  addi s3, s3, -1
  bnez s3, 1b
  la t0, result
  sw s2, 0(t0)
  j pass

  .data
  .align 2
result:
  .word 0
