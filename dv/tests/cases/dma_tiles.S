#include "tri_test.h"

// Keeps the lane 0, 1 and 2 banks of every tile busy while the DMA reads
// quads, so that the words of a quad come back out of lane order. Harts 0 to 7
// load from the lane 0 banks (4h), harts 8 to 11 from one lane 1 bank per tile
// and harts 12 to 15 from one lane 2 bank per tile, two loads in flight over
// 16 rows of their bank, until the testbench sets the stop word.
#define AREA (WINDOW_BASE + 0x60000)
#define STOP MBOX_ARG
#define ROWS 16

    .text
    .globl main
main:
    // Bank of this hart
    li t0, 8
    blt a0, t0, 1f
    li t0, 12
    blt a0, t0, 2f
    addi t1, a0, -12
    slli t1, t1, 3
    addi t1, t1, 2
    j 3f
1:
    slli t1, a0, 2
    j 3f
2:
    addi t1, a0, -8
    slli t1, t1, 3
    addi t1, t1, 1
3:
    // Word of row r of the bank at AREA + 4 bank + 128 r, holding its address
    slli t1, t1, 2
    li s0, AREA
    add s0, s0, t1
    mv t2, s0
    li t3, ROWS
4:
    sw t2, 0(t2)
    addi t2, t2, 128
    addi t3, t3, -1
    bnez t3, 4b
    fence
    li s1, STOP

5:
    mv t2, s0
    li t3, ROWS / 2
6:
    lw a1, 0(t2)
    lw a2, 128(t2)
    bne a1, t2, fail
    addi t4, t2, 128
    bne a2, t4, fail
    addi t2, t2, 256
    addi t3, t3, -1
    bnez t3, 6b
    lw t0, 0(s1)
    beqz t0, 5b
    li a0, 0
    ret
fail:
    li a0, 1
    ret
