#include "tri_test.h"

// Bank traffic for reset_edge_ram. Hart h owns rows 0x800 + 4h to 0x803 + 4h of every bank and
// loops until reset over its 32 banks: a full-word store of tag | k to the first row, a load of
// the second row, a halfword store of k to the third and amoadd.w of 1 on the fourth, where
// the tag in bits 31:16 is the word's offset bits 17:2 and k counts the passes. The testbench
// writes every word as tag | 0 before the start, so the second row must never change.
#define AREA (WINDOW_BASE + 0x40000)

    .text
    .globl main
main:
    li s0, AREA
    slli t0, a0, 9
    add s0, s0, t0
    li s1, 1
    li s2, 1
1:
    mv a1, s0
    li a2, 32
2:
    slli t0, a1, 14
    or t0, t0, s1
    sw t0, 0(a1)
    lw t1, 128(a1)
    sh s1, 256(a1)
    addi t3, a1, 384
    amoadd.w zero, s2, (t3)
    addi t2, a1, 128
    slli t2, t2, 14
    bne t1, t2, fail
    addi a1, a1, 4
    addi a2, a2, -1
    bnez a2, 2b
    addi s1, s1, 1
    j 1b
fail:
    li a0, 1
    j tri_finish
