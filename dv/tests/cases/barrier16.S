#include "tri_test.h"

#define PASSES 128

// All 16 harts pass barrier 0 in every pass, each by a write of BAR_ARRIVE
// and a WFI. One hart per pass, (7 x pass) mod 16, holds back its arrival by
// (3 x pass) mod 32 nops, and every hart waits (5 x hart + 3 x pass) mod 16
// nops between its arrival and its WFI, so the release sweeps across the
// cycle in which the WFIs of the others start to wait. The generation must be
// the pass number before the arrival and exactly one more after the WFI.
    .text
    .globl main
main:
    mv s0, a0
    li s1, 0
    li s3, SYNC_BAR_STATUS(0)
    li s4, SYNC_BAR_ARRIVE(0)
    li s5, 1
    sll s5, s5, s0
1:
    // Generation and arrived mask before the arrival
    lw t0, 0(s3)
    srli t1, t0, 16
    bne t1, s1, fail_before
    and t1, t0, s5
    bnez t1, fail_before

    // Late hart of the pass
    li t3, 0
    slli t0, s1, 3
    sub t0, t0, s1
    andi t0, t0, 15
    bne t0, s0, 2f
    slli t3, s1, 1
    add t3, t3, s1
    andi t3, t3, 31
2:
    slli t3, t3, 2
    la t1, 3f
    sub t1, t1, t3
    jr t1
    .option push
    .option norvc
    .rept 31
    nop
    .endr
3:
    .option pop

    // Arrival, then the nops before the WFI
    slli t0, s0, 2
    add t0, t0, s0
    slli t1, s1, 1
    add t1, t1, s1
    add t0, t0, t1
    andi t0, t0, 15
    slli t0, t0, 2
    la t1, 4f
    sub t1, t1, t0
    sw zero, 0(s4)
    jr t1
    .option push
    .option norvc
    .rept 15
    nop
    .endr
4:
    .option pop
    wfi

    // Exactly one generation later
    lw t0, 0(s3)
    srli t1, t0, 16
    addi t2, s1, 1
    bne t1, t2, fail_after
    addi s1, s1, 1
    li t0, PASSES
    blt s1, t0, 1b
    li a0, 0
    ret
fail_before:
    li a0, 0x1000
    add a0, a0, s1
    ret
fail_after:
    li a0, 0x2000
    add a0, a0, s1
    ret
