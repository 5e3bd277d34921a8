// spike: no
// plusargs: +remote_min=4 +remote_max=20
// runs: | +dbg_halts=15 +dbg_steps=2 +dbg_gap_min=50 +dbg_gap_max=600 | +dbg_halts=15 +dbg_steps=3 +dbg_stepie +dbg_gap_min=50 +dbg_gap_max=600
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  la s0, area
  li t0, 1 << 11
  csrs mie, t0
  csrsi mstatus, 8

  li s2, 0             // iteration
  li s3, 0             // running sum of loads
  li s4, 300           // iterations
loop:
  // arm an external interrupt 1 to 29 cycles ahead
  li t0, 29
  remu t1, s2, t0
  addi t1, t1, 1
  li t0, TB_EXT_DELAY
  sw t1, 0(t0)

  addi s5, s0, 0x20
  amoadd.w zero, s4, (s5)
  lw a1, 0x40(s0)
  lw a2, 0x04(s0)
  add s3, s3, a1
  add s3, s3, a2
  sb s2, 0x64(s0)
  addi a3, s2, 7
  divu a4, a3, s4
  add s3, s3, a4
  andi t1, s2, 1
  beqz t1, 1f
  addi s5, s0, 0x60
  amoadd.w a5, s4, (s5)
1:
  lw a1, 0x44(s0)
  add s3, s3, a1
  sw s2, 0x44(s0)
  addi s2, s2, 1
  bne s2, s4, loop

  // wait for the last interrupt
  li t2, 100
1:
  addi t2, t2, -1
  bnez t2, 1b

  // the counters moved once per access
  lw a1, 0x20(s0)
  li t0, 300 * 300
  bne a1, t0, stress_fail
  lw a1, 0x60(s0)
  li t0, 0x100 + 150 * 300
  bne a1, t0, stress_fail
  lbu a2, 0x64(s0)
  li t0, 299 & 0xff
  bne a2, t0, stress_fail
  // sum of the two fixed words, the words stored at 0x44 one iteration
  // earlier, and the seven quotients of one
  li t0, 300 * (1000 + 2000) + 44551 + 7 + 5
  bne s3, t0, stress_fail
  la t0, irq_count
  lw t1, 44(t0)
  beqz t1, stress_fail
  j pass

stress_fail:
  li a0, 1
  j fail

  .data
  .align 7
area:
  .word 0, 2000, 0, 0, 0, 0, 0, 0
  .word 0, 0, 0, 0, 0, 0, 0, 0
  .word 1000, 5, 0, 0, 0, 0, 0, 0
  .word 0x100, 0, 0, 0, 0, 0, 0, 0
