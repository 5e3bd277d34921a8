#include "tri_test.h"

// Scalar load and store kernel that runs beside DMA transfers. Each hart
// writes a pattern over its own 512-byte buffer, which touches every bank,
// reads it back two loads at a time and checks it, until the testbench sets
// the stop word.
#define BUFFERS (WINDOW_BASE + 0x60000)
#define STOP MBOX_ARG
#define WORDS 128

    .text
    .globl main
main:
    slli t0, a0, 9
    li s0, BUFFERS
    add s0, s0, t0
    li s1, STOP
    li s2, 0                  // passes
    slli s3, a0, 24
1:
    // Fill
    slli t1, s2, 8
    or t1, t1, s3
    mv t2, s0
    li t3, WORDS
2:
    sw t1, 0(t2)
    addi t1, t1, 1
    addi t2, t2, 4
    addi t3, t3, -1
    bnez t3, 2b

    // Read back, two loads in flight
    slli t1, s2, 8
    or t1, t1, s3
    mv t2, s0
    li t3, WORDS / 2
3:
    lw a1, 0(t2)
    lw a2, 4(t2)
    bne a1, t1, fail
    addi t1, t1, 1
    bne a2, t1, fail
    addi t1, t1, 1
    addi t2, t2, 8
    addi t3, t3, -1
    bnez t3, 3b

    addi s2, s2, 1
    lw t0, 0(s1)
    beqz t0, 1b
    fence
    li a0, 0
    ret
fail:
    li a0, 1
    ret
