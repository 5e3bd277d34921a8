#include "tri_test.h"

// Every hart keeps bank 6 busy with scalar loads, two in flight, so that DMA
// words for bank 6 wait for their lane while the channels write the quads of
// banks 4 to 7. Hart 0 sets the start word after its first pass, and all loop
// until the testbench sets the stop word.
#define BANK6 (WINDOW_BASE + 0x18)
#define STOP MBOX_ARG
#define START (MBOX_ARG + 8)
#define ROWS 16

    .text
    .globl main
main:
    slli t0, a0, 11
    li s0, BANK6 + 128 * 64
    add s0, s0, t0
    li s1, STOP
    li s2, 0
1:
    mv t2, s0
    li t3, ROWS / 2
2:
    lw a1, 0(t2)
    lw a2, 128(t2)
    add s2, s2, a1
    add s2, s2, a2
    addi t2, t2, 256
    addi t3, t3, -1
    bnez t3, 2b

    bnez a0, 3f
    li t0, START
    li t1, 1
    sw t1, 0(t0)
3:
    lw t0, 0(s1)
    beqz t0, 1b
    li a0, 0
    ret
