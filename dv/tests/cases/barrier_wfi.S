#include "tri_test.h"

#define ITERATIONS 160

// Harts 0 and 1 meet at barrier 0 in every iteration. Hart 1 arrives first
// and waits (iteration mod 16) nops before its WFI, hart 0 arrives
// (iteration / 16) nops later, so the sweep moves the release across the
// cycle in which hart 1's WFI starts to wait. The generation must move on by
// exactly one per release.
    .text
    .globl main
main:
    mv s0, a0
    li s1, 0
    li s3, SYNC_BAR_STATUS(0)
    li s4, SYNC_BAR_ARRIVE(0)
1:
    lw t0, 0(s3)
    srli t1, t0, 16
    andi t1, t1, 0xff
    andi t2, s1, 0xff
    bne t1, t2, fail_before
    bnez s0, 5f

    // hart 0: arrives last, after (iteration / 16) nops
    srli t0, s1, 4
    andi t0, t0, 15
    addi t0, t0, 4
    slli t0, t0, 2
    la t1, 8f
    sub t1, t1, t0
    jr t1
    .option push
    .option norvc
    .rept 20
    nop
    .endr
8:
    .option pop
    sw zero, 0(s4)
    wfi
    j 6f

5:
    // hart 1: arrives first, then (iteration mod 16) nops before its WFI
    andi t0, s1, 15
    slli t0, t0, 2
    la t1, 9f
    sub t1, t1, t0
    sw zero, 0(s4)
    jr t1
    .option push
    .option norvc
    .rept 15
    nop
    .endr
9:
    .option pop
    wfi

6:
    lw t0, 0(s3)
    srli t1, t0, 16
    andi t1, t1, 0xff
    addi t2, s1, 1
    andi t2, t2, 0xff
    bne t1, t2, fail_after
    addi s1, s1, 1
    li t0, ITERATIONS
    blt s1, t0, 1b
    li a0, 0
    ret
fail_before:
    addi a0, s1, 0x100
    ret
fail_after:
    addi a0, s1, 0x200
    ret
