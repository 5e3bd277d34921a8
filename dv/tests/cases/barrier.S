#include "tri_test.h"

#define ITERATIONS 48

// Harts arrive at barriers 0 and 1 in turn after staggered delays and wait
// in WFI. After each release the barrier's generation must have moved on,
// so a stale event cannot pass a hart early.
    .text
    .globl main
main:
    mv s0, a0
    li s1, 0                  // iteration
1:
    // delay (hart * 5 + iteration * 3) mod 32 loop turns
    slli t0, s0, 2
    add t0, t0, s0
    slli t1, s1, 1
    add t1, t1, s1
    add t0, t0, t1
    andi t0, t0, 31
2:
    beqz t0, 3f
    addi t0, t0, -1
    j 2b
3:
    andi s2, s1, 1            // barrier
    slli t0, s2, 4
    li s3, SYNC_BAR_STATUS(0)
    add s3, s3, t0
    li s4, SYNC_BAR_ARRIVE(0)
    add s4, s4, t0
    srli s5, s1, 1            // generations this barrier completed so far

    lw t0, 0(s3)
    srli t1, t0, 16
    bne t1, s5, fail_before
    li t2, 1
    sll t2, t2, s0
    and t1, t0, t2
    bnez t1, fail_before

    // Between the arrival and the WFI, wait (hart * 3 + iteration * 7) mod 16
    // single-cycle nops, so that across harts and iterations the release
    // lands before, in and after the cycle a WFI executes.
    slli t0, s0, 1
    add t0, t0, s0
    slli t1, s1, 3
    sub t1, t1, s1
    add t0, t0, t1
    andi t0, t0, 15
    slli t0, t0, 2
    la t1, 8f
    sub t1, t1, t0
    sw zero, 0(s4)
    jr t1
    .option push
    .option norvc
    .rept 15
    nop
    .endr
8:
    .option pop
    wfi
    lw t0, 0(s3)
    srli t1, t0, 16
    addi t2, s5, 1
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
