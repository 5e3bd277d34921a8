#include "tri_test.h"

// Every hart hammers bank 5 with two loads in flight, an AMO, LR/SC, a
// sub-word store and full-word stores, as the hammer test does, until the
// testbench sets the stop word. Both DMA channels work on bank 5 meanwhile.
#define BANK5 (WINDOW_BASE + 0x14)
#define COUNTER (BANK5 + 128 * 1000)
#define STOP MBOX_ARG

    .text
    .globl main
main:
    mv s5, a0
    slli t0, a0, 10           // 8 rows per hart, from row 64
    li s0, BANK5 + 128 * 64
    add s0, s0, t0
    li s1, COUNTER
    addi s2, s0, 512          // sub-word and LR/SC word
    li s7, STOP
    sw a0, 0(s0)
    addi t0, a0, 1
    sw t0, 128(s0)
    sw zero, 0(s2)
    fence
    li s3, 1
    slli s6, a0, 1
    addi s6, s6, 1            // expected sum of the two loads
1:
    lw a1, 0(s0)
    lw a2, 128(s0)
    amoadd.w a4, s3, (s1)
    add a3, a1, a2
    bne a3, s6, fail
    addi t1, s5, 0x10
    sb t1, 1(s2)
    sw a3, 256(s0)
    sw a3, 384(s0)
    lr.w t0, (s2)
    sc.w t2, t0, (s2)
    lw t0, 0(s7)
    beqz t0, 1b
    fence
    li a0, 0
    ret
fail:
    li a0, 1
    ret
