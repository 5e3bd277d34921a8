#include "tri_test.h"

// Loads the banks of quad group 2t of every tile t unevenly while the DMA reads
// quads. Hart 4t runs scalar loads over the lane 0 bank (8t), which take the
// bank ahead of bulk requests until these reach the age limit, harts 4t + 1 and
// 4t + 2 run strided vector loads over the lane 1 bank (8t + 1) and hart
// 4t + 3 over the lane 2 bank (8t + 2). The lane 3 bank stays free, so the
// words of a quad tend to come back in reverse lane order. Hart 4t first writes
// the words of the three banks, every hart starts loading once the four writers
// have counted in, and all loop until the testbench sets the stop word.
#define AREA (WINDOW_BASE + 0x60000)
#define STOP MBOX_ARG
#define READY (MBOX_ARG + 16)
#define ROWS 32

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    // Bank of this hart: 8 (h / 4) + lane
    srli t1, a0, 2
    slli t1, t1, 3
    andi t2, a0, 3
    beqz t2, 1f
    addi t2, t2, -1
    bnez t2, 1f
    li t2, 1
1:
    add t1, t1, t2
    slli t1, t1, 2
    li s0, AREA
    add s0, s0, t1
    li s1, STOP
    li s2, 128

    // Hart 4t writes its tile's words, each holding its own address
    andi t0, a0, 3
    bnez t0, 3f
    li t3, 0
2:
    slli t4, t3, 7
    add t4, t4, s0
    sw t4, 0(t4)
    addi t5, t4, 4
    sw t5, 4(t4)
    addi t5, t4, 8
    sw t5, 8(t4)
    addi t3, t3, 1
    li t5, ROWS
    bne t3, t5, 2b
    fence
    li t4, READY
    li t5, 1
    amoadd.w zero, t5, (t4)
3:
    li t4, READY
    lw t4, 0(t4)
    li t5, 4
    bne t4, t5, 3b

    andi t0, a0, 3
    beqz t0, 6f

    // Strided vector loads down the bank
    li t0, ROWS
    vsetvli zero, t0, e32, m8, ta, ma
4:
    vlse32.v v8, (s0), s2
    vlse32.v v16, (s0), s2
    lw t0, 0(s1)
    beqz t0, 4b
    li a0, 0
    ret

    // Scalar loads, two in flight
6:
    mv t2, s0
    li t3, ROWS / 2
7:
    lw a1, 0(t2)
    lw a2, 128(t2)
    bne a1, t2, fail
    addi t4, t2, 128
    bne a2, t4, fail
    addi t2, t2, 256
    addi t3, t3, -1
    bnez t3, 7b
    lw t0, 0(s1)
    beqz t0, 6b
    li a0, 0
    ret
fail:
    li a0, 1
    ret
