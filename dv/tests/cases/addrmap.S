#include "tri_test.h"

#define SRC (WINDOW_BASE + 0x1000)
#define DST (WINDOW_BASE + 0x20000)
#define SUM (WINDOW_BASE + 0x28000)
#define PER_HART 256

// Each hart copies its share of the region-mapped source to the default-mapped
// destination, two loads in flight, and stores the XOR of what it read.
    .text
    .globl main
main:
    slli t0, a0, 10
    li s0, SRC
    add s0, s0, t0
    li s1, DST
    add s1, s1, t0
    li s2, PER_HART / 2
    li s3, 0
1:
    lw t1, 0(s0)
    lw t2, 4(s0)
    sw t1, 0(s1)
    sw t2, 4(s1)
    xor s3, s3, t1
    xor s3, s3, t2
    addi s0, s0, 8
    addi s1, s1, 8
    addi s2, s2, -1
    bnez s2, 1b

    slli t0, a0, 2
    li t1, SUM
    add t1, t1, t0
    sw s3, 0(t1)
    fence
    li a0, 0
    ret
