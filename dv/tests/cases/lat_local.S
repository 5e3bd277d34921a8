#include "tri_test.h"

#define AREA (WINDOW_BASE + 0x4000)

// One hart alone: each load to every bank is followed by a dependent add,
// with quiet cycles between them so every load is uncontended.
    .text
    .globl main
main:
    li s0, AREA
    li t0, 0
    li t1, 32
1:
    slli t2, t0, 2
    add t2, s0, t2
    sw t0, 0(t2)
    addi t0, t0, 1
    blt t0, t1, 1b
    fence

    li s1, 0
    li s3, 0
2:
    li t0, 0
3:
    slli t2, t0, 2
    add t2, s0, t2
    .rept 8
    nop
    .endr
    lw a1, 0(t2)
    add s3, s3, a1
    .rept 8
    nop
    .endr
    addi t0, t0, 1
    li t1, 32
    blt t0, t1, 3b
    addi s1, s1, 1
    li t1, 4
    blt s1, t1, 2b

    // 4 passes over 0..31
    li t1, 4 * 496
    bne s3, t1, 4f
    li a0, 0
    ret
4:
    li a0, 1
    ret
