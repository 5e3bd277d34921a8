#include "tri_test.h"

#define AREA (WINDOW_BASE + 0x1000)
#define WORDS 64

    .text
    .globl main
main:
    li s0, AREA
    li s1, WORDS
    li s2, 0x5A5A0000

    // FILL
    li t0, 0
1:
    slli t1, t0, 2
    add t1, s0, t1
    add t2, s2, t0
    sw t2, 0(t1)
    addi t0, t0, 1
    blt t0, s1, 1b

    // READ BACK
    li t0, 0
2:
    slli t1, t0, 2
    add t1, s0, t1
    lw t3, 0(t1)
    add t2, s2, t0
    bne t3, t2, fail_read
    addi t0, t0, 1
    blt t0, s1, 2b

    // SUB-WORD STORES AND LOADS
    li t1, 0x11223344
    sw t1, 256(s0)
    li t2, 0xAB
    sb t2, 257(s0)
    li t2, 0xCDEF
    sh t2, 258(s0)
    lw t3, 256(s0)
    li t4, 0xCDEFAB44
    bne t3, t4, fail_sub
    lb t3, 257(s0)
    li t4, -85
    bne t3, t4, fail_sub
    lbu t3, 257(s0)
    li t4, 0xAB
    bne t3, t4, fail_sub
    lh t3, 258(s0)
    li t4, 0xFFFFCDEF
    bne t3, t4, fail_sub
    lhu t3, 258(s0)
    li t4, 0xCDEF
    bne t3, t4, fail_sub

    li a0, 0
    ret
fail_read:
    li a0, 1
    ret
fail_sub:
    li a0, 2
    ret
