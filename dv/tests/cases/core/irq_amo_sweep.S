// spike: no
// runs: +fetch_ready_low=0 +fetch_miss=0 +data_ready_low=0 +local_extra=0 +regs_min=6 +regs_max=6 +remote_min=4 +remote_max=4
// runs: +fetch_ready_low=0 +fetch_miss=0 +data_ready_low=0 +local_extra=0 +regs_min=6 +regs_max=6 +remote_min=11 +remote_max=11
// runs: +fetch_ready_low=0 +fetch_miss=0 +data_ready_low=0 +local_extra=0 +regs_min=9 +regs_max=9 +remote_min=7 +remote_max=7
#include "core_test.h"

// An external interrupt lands on every cycle offset of a block of amoadd
// instructions, one offset per iteration. The testbench latencies are fixed
// so that the offsets are exact. An interrupt must never drop or
// repeat an AMO, so each counter ends at exactly AMOS_PER_BLOCK / 2 times
// the number of iterations, and every armed interrupt is taken once. The
// sweep must also have taken an interrupt on each AMO of the block.

#define MIE_MEI         (1 << 11)
#define CAUSE_EXTERNAL  11
#define ITERATIONS      160
#define AMOS_PER_BLOCK  8
#define AMO_POSITIONS   0x6db  // instruction slots of the block holding an AMO
#define BLOCK_SLOTS     12

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, MIE_MEI
  csrw mie, t0
  csrsi mstatus, 8

  la s0, local_counter
  la s1, remote_counter
  li s2, 0             // iteration
  li s3, ITERATIONS
  li s4, 1
  li s6, 0             // sum of the old values of the remote counter
  li s7, 0             // block slots an interrupt was taken on
loop:
  // arm the interrupt 1 to ITERATIONS cycles after the register write
  addi t1, s2, 1
  li t0, TB_EXT_DELAY
  sw t1, 0(t0)

  // AMO BLOCK
amo_block:
  amoadd.w zero, s4, (s0)
  amoadd.w a5, s4, (s1)
  add s6, s6, a5
  amoadd.w zero, s4, (s0)
  amoadd.w a5, s4, (s1)
  add s6, s6, a5
  amoadd.w zero, s4, (s0)
  amoadd.w a5, s4, (s1)
  add s6, s6, a5
  amoadd.w zero, s4, (s0)
  amoadd.w a5, s4, (s1)
  add s6, s6, a5

  // wait for this iteration's interrupt
  addi s5, s2, 1
  li t2, 4000
1:
  la t0, irq_count
  lw t1, 4 * CAUSE_EXTERNAL(t0)
  beq t1, s5, 2f
  addi t2, t2, -1
  bnez t2, 1b
  li a0, 1
  j fail
2:
  // note the block slot the interrupt was taken on
  la t0, irq_last_epc
  lw t1, 0(t0)
  la t0, amo_block
  sub t1, t1, t0
  srli t1, t1, 2
  li t0, BLOCK_SLOTS
  bgeu t1, t0, 3f
  li t0, 1
  sll t0, t0, t1
  or s7, s7, t0
3:
  addi s2, s2, 1
  bne s2, s3, loop

  // every AMO performed exactly once
  lw t1, 0(s0)
  li t0, ITERATIONS * AMOS_PER_BLOCK / 2
  beq t1, t0, 1f
  li a0, 2
  j fail
1:
  lw t1, 0(s1)
  beq t1, t0, 1f
  li a0, 3
  j fail
1:
  // the old values returned were 0, 1, 2 and so on, once each
  li t0, (ITERATIONS * AMOS_PER_BLOCK / 2) * (ITERATIONS * AMOS_PER_BLOCK / 2 - 1) / 2
  beq s6, t0, 1f
  li a0, 4
  j fail
1:
  // one interrupt per iteration, no more
  la t0, irq_count
  lw t1, 4 * CAUSE_EXTERNAL(t0)
  beq t1, s3, 1f
  li a0, 5
  j fail
1:
  // an interrupt was taken on every AMO of the block
  andi t1, s7, AMO_POSITIONS
  li t0, AMO_POSITIONS
  beq t1, t0, pass
  li a0, 6
  j fail

  .data
  // The core testbench answers offsets with bits 6:5 clear as its own tile
  // and the others as a remote tile.
  .align 7
local_counter:
  .word 0
  .align 5
remote_counter:
  .word 0
