#include "core_test.h"

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  li x\reg, 0
  .endr
  .irp reg, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  li x\reg, 0
  .endr
  la t0, trap_entry
  csrw mtvec, t0

#ifndef NO_PMP
  // PMP entry 7 grants everything to U mode; the others are off. The
  // reference simulator opens entry 0 at reset instead, so both are set here.
  li t0, 0x1fffffff
  csrw pmpaddr7, t0
  csrw pmpcfg0, zero
  li t0, 0x1f000000
  csrw pmpcfg1, t0
#endif
  li s11, 0
  li s10, 0
  li s9, 0
  li s8, 0
  j test_main

// TRAP HANDLER
// Exceptions with s11 set resume there in M mode; any other exception fails.
// Interrupts count per cause, log their order and clear their source.
  .align 6
  .globl trap_entry
trap_entry:
  csrw mscratch, t0
  la t0, trap_save
  sw t1, 0(t0)
  sw t2, 4(t0)
  lw t1, 8(t0)
  bnez t1, trap_nested
  li t1, 1
  sw t1, 8(t0)
  csrr t1, mcause
  bltz t1, trap_irq

  // exception
  mv s10, t1
  csrr s8, mepc
  li s9, 0
  li t2, CAUSE_ILLEGAL
  beq t1, t2, 1f
  li t2, CAUSE_BREAKPOINT
  beq t1, t2, 1f
  li t2, CAUSE_ECALL_U
  bgeu t1, t2, 1f
  csrr s9, mtval
1:
  beqz s11, trap_unexpected
  csrw mepc, s11
  li s11, 0
  li t1, 0x1800
  csrs mstatus, t1
  j trap_return

trap_irq:
  la t0, irq_last_epc
  csrr t2, mepc
  sw t2, 0(t0)
  slli t1, t1, 1
  srli t1, t1, 1
  la t0, irq_count
  slli t2, t1, 2
  add t0, t0, t2
  lw t2, 0(t0)
  addi t2, t2, 1
  sw t2, 0(t0)
  la t0, irq_log_index
  lw t2, 0(t0)
  andi t2, t2, 63
  addi t2, t2, 1
  sw t2, 0(t0)
  slli t2, t2, 2
  add t0, t0, t2
  sw t1, 0(t0)

  li t2, 3
  bne t1, t2, 1f
  li t0, TB_MSIP
  sw zero, 0(t0)
1:
  li t2, 7
  bne t1, t2, 1f
  li t0, TB_MTIMECMP_HI
  li t2, -1
  sw t2, 0(t0)
  sw t2, -4(t0)
1:
  li t2, 11
  bne t1, t2, 1f
  li t0, TB_IRQ_EXT
  sw zero, 0(t0)
1:
  li t2, 16
  bne t1, t2, 1f
  li t0, 0x10000
  csrc mip, t0
1:
  li t2, 17
  bne t1, t2, 1f
  li t0, TB_IRQ_DMA
  sw zero, 0(t0)
1:
  // the source must be low before mret
  fence

trap_return:
  la t0, trap_save
  sw zero, 8(t0)
  lw t1, 0(t0)
  lw t2, 4(t0)
  csrr t0, mscratch
  mret

trap_nested:
  li a0, 0x3e
  j fail

trap_unexpected:
  li a0, 0x3f
  j fail

// VECTOR TABLE
// For vectored mode: every cause enters the common handler.
  .align 7
  .globl trap_vector
trap_vector:
  .rept 32
  j trap_entry
  .endr

// END OF TEST
  .globl pass
pass:
  fence
  li a0, 0
  .globl fail
fail:
  fence
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sw a0, 0(t0)
1:
  j 1b

  .data
  .align 4
  .globl trap_save
trap_save:
  .word 0, 0, 0, 0
  .globl irq_count
irq_count:
  .fill 32, 4, 0
  .globl irq_last_epc
irq_last_epc:
  .word 0
  .globl irq_log_index
irq_log_index:
  .word 0
irq_log:
  .fill 64, 4, 0

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0
