// spike: no
// runs: +reset_at=150 +reset_len=1 | +reset_at=420
// runs: +reset_at=777 +reset_len=6 +remote_max=30 | +reset_at=1500 +data_ready_low=50
// runs: +dbg_stop_at=300 | +dbg_stop_at=1000 +dbg_stop_program | +dbg_stop_at=700 +dbg_stop_reset_halt
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  la s0, area

  // set up 32 words and a counter
  li t1, 0
1:
  slli t2, t1, 2
  add t2, t2, s0
  addi a1, t1, 100
  sw a1, 0(t2)
  addi t1, t1, 1
  li t0, 32
  bne t1, t0, 1b
  sw zero, 0x80(s0)
  fence

  // sum the words, copy them, count with an AMO and divide on the way
  li t1, 0
  li a3, 0
  addi s1, s0, 0x100
2:
  slli t2, t1, 2
  add t2, t2, s0
  lw a1, 0(t2)
  add a3, a3, a1
  slli t2, t1, 2
  add t2, t2, s1
  sh a1, 0(t2)
  addi t2, s0, 0x80
  amoadd.w zero, t1, (t2)
  li t0, 3
  divu a4, a1, t0
  add a3, a3, a4
  addi t1, t1, 1
  li t0, 32
  bne t1, t0, 2b
  fence

  // 32 words of 100 to 131 and their thirds
  li t0, 3696 + 1221
  bne a3, t0, restart_fail
  lw a1, 0x80(s0)
  li t0, 496
  bne a1, t0, restart_fail
  lhu a1, 0x17c(s0)
  li t0, 131
  bne a1, t0, restart_fail
  j pass

restart_fail:
  li a0, 1
  j fail

  .data
  .align 7
area:
  .fill 128, 4, 0
