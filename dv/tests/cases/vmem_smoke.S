// One hart copies a block with vle32/vse32, then runs a strided and an indexed load.
#include "tri_test.h"

#define SOURCE (WINDOW_BASE + 0x2000)
#define COPY (WINDOW_BASE + 0x3000)
#define WORDS 16

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    li s0, SOURCE
    li s1, COPY

    // FILL
    li t0, 0
    li t2, 0x3C000000
1:
    slli t1, t0, 2
    add t1, s0, t1
    add t3, t2, t0
    sw t3, 0(t1)
    addi t0, t0, 1
    li t1, WORDS
    blt t0, t1, 1b

    // COPY
    vsetivli zero, WORDS, e32, m4, tu, mu
    vle32.v v8, (s0)
    vse32.v v8, (s1)

    // CHECK THE COPY
    li t0, 0
2:
    slli t1, t0, 2
    add t1, s1, t1
    lw t3, 0(t1)
    add t4, t2, t0
    bne t3, t4, fail_copy
    addi t0, t0, 1
    li t1, WORDS
    blt t0, t1, 2b

    // STRIDED LOAD OF EVERY THIRD WORD
    vsetivli zero, 4, e32, m1, tu, mu
    li t5, 12
    vlse32.v v4, (s0), t5
    vslidedown.vi v5, v4, 3
    vmv.x.s t3, v5
    addi t4, t2, 9
    bne t3, t4, fail_strided

    // INDEXED LOAD OF WORDS 0, 14, 1 AND 5 OF THE COPY
    li t3, 20
    vmv.s.x v12, t3
    li t3, 4
    vslide1up.vx v13, v12, t3
    li t3, 56
    vslide1up.vx v12, v13, t3
    vslide1up.vx v13, v12, zero
    vluxei32.v v16, (s1), v13
    vmv.x.s t3, v16
    bne t3, t2, fail_indexed
    vslidedown.vi v17, v16, 1
    vmv.x.s t3, v17
    addi t4, t2, 14
    bne t3, t4, fail_indexed

    li a0, 0
    ret
fail_copy:
    li a0, 1
    ret
fail_strided:
    li a0, 2
    ret
fail_indexed:
    li a0, 3
    ret
