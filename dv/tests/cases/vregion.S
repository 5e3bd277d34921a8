#include "tri_test.h"

// Region 0 (0x2_0000 to 0x2_0400, pitch 512 bytes) and region 1 (0x2_0400 to
// 0x2_0800, pitch 32 bytes) are set by the testbench before the start. Each
// vector access below has a region boundary between two of its elements: the
// start of region 0, the change from region 0 to region 1, or the end of
// region 1. The words around them are first written with scalar stores, and
// everything is read back with scalar loads at the end.
#define LOW (WINDOW_BASE + 0x1FF00)
#define HIGH (WINDOW_BASE + 0x20900)
#define RESULT (WINDOW_BASE + 0x30000)

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    li s1, RESULT

    // FILL, word at offset o holds 0xC000_0000 | o
    li t1, LOW
    li t2, HIGH
    li t3, 0xC0000000 - WINDOW_BASE
1:
    add t4, t1, t3
    sw t4, 0(t1)
    addi t1, t1, 4
    bne t1, t2, 1b

    // LOADS
    vsetvli t0, x0, e32, m8, tu, mu
    li t1, WINDOW_BASE + 0x1FFC0
    vle32.v v8, (t1)
    vse32.v v8, (s1)
    li t1, WINDOW_BASE + 0x203A0
    li t2, 20
    vlse32.v v16, (t1), t2
    addi t3, s1, 0x80
    vse32.v v16, (t3)
    li t0, 128
    vsetvli t0, t0, e8, m8, tu, mu
    li t1, WINDOW_BASE + 0x207C1
    vle8.v v8, (t1)
    addi t3, s1, 0x100
    vse8.v v8, (t3)
    vsetivli t0, 16, e32, m4, tu, mu
    la t1, offsets
    vle32.v v12, (t1)
    li s2, LOW
    vluxei32.v v4, (s2), v12
    addi t3, s1, 0x180
    vse32.v v4, (t3)

    // STORES
    vsetvli t0, x0, e32, m8, tu, mu
    vid.v v16
    li t1, 0xE0000000
    vor.vx v16, v16, t1
    li t1, WINDOW_BASE + 0x1FFE0
    vse32.v v16, (t1)
    vsetivli t0, 16, e16, m2, tu, mu
    vid.v v4
    li t1, 0xF000
    vor.vx v4, v4, t1
    li t1, WINDOW_BASE + 0x20418
    li t2, -6
    vsse16.v v4, (t1), t2
    li t0, 40
    vsetvli t0, t0, e8, m4, tu, mu
    vid.v v8
    vor.vi v8, v8, -16
    li t1, WINDOW_BASE + 0x207F3
    vse8.v v8, (t1)
    vsetivli t0, 16, e32, m4, tu, mu
    vid.v v20
    li t1, 0x48000000
    vor.vx v20, v20, t1
    vsoxei32.v v20, (s2), v12

    // READBACK
    li t1, LOW
    li t2, HIGH
    li t4, 0
2:
    lw t3, 0(t1)
    add t4, t4, t3
    addi t1, t1, 4
    bne t1, t2, 2b
    mv t1, s1
    addi t2, s1, 0x1C0
3:
    lw t3, 0(t1)
    add t4, t4, t3
    addi t1, t1, 4
    bne t1, t2, 3b
    li a0, 0
    ret

    .data
    .balign 16
// from LOW: below region 0, region 0, region 1 and above it; 0x104 twice
offsets:
    .word 0x0F0, 0x100, 0x104, 0x1FC, 0x300, 0x4FC, 0x500, 0x5FC
    .word 0x600, 0x7FC, 0x800, 0x9FC, 0x404, 0x104, 0x3F8, 0x000
