// One hart gathers from a source group whose first register feeds every destination register,
// then loads new data into that group. The gather keeps its source group until its last
// destination register is written, so every destination element holds an old source byte.
#include "tri_test.h"

#define SOURCE (WINDOW_BASE + 0x2000)
#define FRESH (WINDOW_BASE + 0x2100)
#define OUT8 (WINDOW_BASE + 0x2200)
#define OUT1 (WINDOW_BASE + 0x2300)
#define BYTES 128

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    li s0, SOURCE
    li s1, FRESH

    // FILL: source byte i is 3i + 1, fresh byte i is 0xF0 ^ i
    li t0, 0
1:
    add t1, s0, t0
    slli t2, t0, 1
    add t2, t2, t0
    addi t2, t2, 1
    sb t2, 0(t1)
    add t1, s1, t0
    xori t2, t0, 0xF0
    sb t2, 0(t1)
    addi t0, t0, 1
    li t1, BYTES
    blt t0, t1, 1b

    // LMUL 8: destination register k reads only v8, then v8 to v15 are reloaded
    li t0, BYTES
    vsetvli zero, t0, e8, m8, tu, mu
    vle8.v v8, (s0)
    vid.v v24
    vand.vi v24, v24, 15
    vrgather.vv v16, v8, v24
    vle8.v v8, (s1)
    li s2, OUT8
    vse8.v v16, (s2)

    // LMUL 1
    vsetivli zero, 16, e8, m1, tu, mu
    vle8.v v1, (s0)
    vid.v v2
    vand.vi v2, v2, 3
    vrgather.vv v3, v1, v2
    vle8.v v1, (s1)
    li s3, OUT1
    vse8.v v3, (s3)

    // CHECK: element i of the gathers is source byte i mod 16 (LMUL 8) or i mod 4 (LMUL 1)
    li t0, 0
2:
    add t1, s2, t0
    lbu t2, 0(t1)
    andi t3, t0, 15
    slli t4, t3, 1
    add t4, t4, t3
    addi t4, t4, 1
    bne t2, t4, fail_8
    addi t0, t0, 1
    li t1, BYTES
    blt t0, t1, 2b
    li t0, 0
3:
    add t1, s3, t0
    lbu t2, 0(t1)
    andi t3, t0, 3
    slli t4, t3, 1
    add t4, t4, t3
    addi t4, t4, 1
    bne t2, t4, fail_1
    addi t0, t0, 1
    li t1, 16
    blt t0, t1, 3b

    // the younger loads landed
    vsetivli zero, 1, e8, m1, tu, mu
    vmv.x.s t2, v8
    li t4, 0xFFFFFFF0
    bne t2, t4, fail_load
    li a0, 0
    ret
fail_8:
    li a0, 1
    ret
fail_1:
    li a0, 2
    ret
fail_load:
    li a0, 3
    ret
