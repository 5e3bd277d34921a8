#include "tri_test.h"

// The testbench raises the hart's irq_external line on request. With
// interrupts enabled the hart takes a machine external interrupt; with
// mstatus.MIE clear a WFI still wakes on the pending interrupt.
    .text
    .globl main
main:
    addi sp, sp, -16
    sw ra, 0(sp)
    li s0, 1
    sll s0, s0, a0            // own line
    li s2, 0
    li s3, 0
    la t0, irq_entry
    csrw mtvec, t0
    li t0, 1 << 11
    csrs mie, t0
    csrsi mstatus, 8

    li a0, ACT_IRQ_SET
    mv a1, s0
    li a2, 1
    call tb_request
    li t0, 2000
1:
    bnez s2, 2f
    addi t0, t0, -1
    bnez t0, 1b
    li a0, 1
    j 9f
2:
    bnez s3, 8f
    li a0, ACT_IRQ_SET
    mv a1, s0
    li a2, 0
    call tb_request

    // WFI wake with interrupts globally off
    csrci mstatus, 8
    li t0, 1 << 11
    csrs mie, t0
    li a0, ACT_IRQ_SET
    mv a1, s0
    li a2, 1
    call tb_request
    wfi
    csrr t0, mip
    li t1, 1 << 11
    and t0, t0, t1
    beqz t0, 7f
    li t0, 1 << 11
    csrc mie, t0
    li a0, ACT_IRQ_SET
    mv a1, s0
    li a2, 0
    call tb_request
    li t0, 1
    bne s2, t0, 6f
    li a0, 0
    j 9f
6:
    li a0, 4
    j 9f
7:
    li a0, 3
    j 9f
8:
    mv a0, s3
9:
    lw ra, 0(sp)
    addi sp, sp, 16
    ret

    .balign 4
irq_entry:
    csrr t3, mcause
    li t4, MCAUSE_MEI
    beq t3, t4, 1f
    li s3, 2
1:
    addi s2, s2, 1
    li t3, 1 << 11
    csrc mie, t3
    mret
