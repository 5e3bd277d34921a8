#include "tri_test.h"

// Every hart streams strided vector loads down one bank of quad group 1,
// hart h down bank 4 + (h mod 4), and sums them, while the DMA moves rows
// over the quads of banks 4 to 7. Hart 0 sets the start word after its first
// pass. The sums are stored at the end and the run is compared with Spike.
#define START (MBOX_ARG + 8)
#define ROWS 32
#define PASSES 40

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    andi t1, a0, 3
    slli t1, t1, 2
    la s0, rows
    addi s0, s0, 16
    add s0, s0, t1
    li s2, 128
    li s3, PASSES
    li t0, ROWS
    vsetvli zero, t0, e32, m8, ta, ma
    vmv.v.i v16, 0
1:
    vlse32.v v8, (s0), s2
    vadd.vv v16, v16, v8
    addi s3, s3, -1
    bnez a0, 2f
    li t2, START
    li t3, 1
    sw t3, 0(t2)
2:
    bnez s3, 1b

    slli t1, a0, 7
    la t2, sums
    add t2, t2, t1
    vse32.v v16, (t2)
    fence
    li a0, 0
    ret

    .data
    .balign 128
rows:
    .set value, 0x13579bdf
    .rept ROWS * 32
    .word value
    .set value, (value * 5 + 0x2468ace1) & 0xffffffff
    .endr
    .balign 128
sums:
    .space 16 * 128
