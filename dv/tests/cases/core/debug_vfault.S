// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +dbg_halts=2 +dbg_vfault +dbg_gap_min=400 +dbg_gap_max=900
#include "core_test.h"

// A scalar loop with the vector state set up first, halted twice. At the first halt the
// testbench runs a faulting vector load in a command and checks the vector CSRs after it.

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  vsetivli a1, 4, e32, m1, ta, ma
  li s2, 0
  li s3, 600
1:
  addi s2, s2, 3
  xori s2, s2, 0x55
  addi s3, s3, -1
  bnez s3, 1b
  la t0, result
  sw s2, 0(t0)
  j pass

  .data
  .align 2
result:
  .word 0
