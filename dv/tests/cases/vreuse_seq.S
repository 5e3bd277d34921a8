#include "tri_test.h"

// Loads and stores of one register group back to back, with arithmetic between, so that
// several writers and readers of the group are in flight together. Every hart reads the
// shared table and writes its own area, and each sequence runs at three vtypes.
#define AREA_BASE (WINDOW_BASE + 0x20000)
#define AREA_SIZE 0x400

.macro SEQUENCES sew, shift
    // a multiply between the load and the store
    addi t1, s1, 32
    vle\sew\().v v4, (t1)
    vmul.vx v4, v4, s5
    vse\sew\().v v4, (s3)
    vle\sew\().v v4, (s1)
    vadd.vv v8, v4, v4
    vse\sew\().v v8, (s3)

    // a slide between them, the second load reading what the store wrote
    vle\sew\().v v4, (s1)
    vslidedown.vi v12, v4, 1
    vse\sew\().v v4, (s0)
    vle\sew\().v v4, (s0)
    vslideup.vi v16, v4, 2
    vadd.vv v8, v4, v12
    vse\sew\().v v16, (s4)
    vse\sew\().v v8, (s2)

    // four loads of one group, then a store of it
    vle\sew\().v v4, (s1)
    addi t1, s1, 16
    vle\sew\().v v4, (t1)
    addi t1, s1, 48
    vle\sew\().v v4, (t1)
    addi t1, s1, 80
    vle\sew\().v v4, (t1)
    vse\sew\().v v4, (s3)

    // stores and loads alternating on one group and one address
    vse\sew\().v v4, (s0)
    vle\sew\().v v4, (s2)
    vse\sew\().v v4, (s0)
    vle\sew\().v v4, (s0)
    vse\sew\().v v4, (s4)
    vadd.vi v4, v4, 1
    vse\sew\().v v4, (s0)
    vle\sew\().v v4, (s0)
    vmul.vv v8, v4, v4
    vse\sew\().v v8, (s2)

    // strided and indexed forms on the same group, the index group rewritten between
    li t2, 3 << \shift
    vlse\sew\().v v4, (s1), t2
    vsse\sew\().v v4, (s0), t2
    vid.v v12
    vsll.vi v12, v12, \shift
    vsuxei\sew\().v v4, (s4), v12
    vle\sew\().v v12, (s2)
    vand.vi v12, v12, 7
    vsll.vi v12, v12, \shift
    vluxei\sew\().v v4, (s4), v12
    vadd.vv v8, v4, v12
    vse\sew\().v v8, (s3)
.endm

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    li s0, AREA_BASE
    slli t0, a0, 10
    add s0, s0, t0
    la s1, table
    addi s2, s0, 0x100
    addi s3, s0, 0x200
    addi s4, s0, 0x300
    addi s5, a0, 3

    // clear the area, since the scratchpad starts with random words
    mv t1, s0
    addi t2, s0, AREA_SIZE
1:
    sw zero, 0(t1)
    addi t1, t1, 4
    bne t1, t2, 1b

    // each group starts from a known value
    vsetvli t0, zero, e32, m8, tu, mu
    vid.v v0
    vadd.vx v8, v0, a0
    vadd.vi v16, v0, 7
    vadd.vi v24, v0, -3

    // LOAD, STORE, LOAD, THEN A READER
    vsetivli t0, 4, e32, m1, tu, mu
    vle32.v v4, (s1)
    vse32.v v4, (s0)
    addi t1, s1, 64
    vle32.v v4, (t1)
    vadd.vv v8, v4, v4
    vse32.v v8, (s2)

    vsetivli t0, 16, e32, m4, tu, mu
    vle32.v v4, (s1)
    vse32.v v4, (s0)
    addi t1, s1, 64
    vle32.v v4, (t1)
    vadd.vv v8, v4, v4
    vse32.v v8, (s2)

    // the same sequences at e32 m1 vl 4, e16 m2 vl 13 and e8 m4 vl 64
    vsetivli t0, 4, e32, m1, tu, mu
    SEQUENCES 32, 2
    li t0, 13
    vsetvli t0, t0, e16, m2, tu, mu
    SEQUENCES 16, 1
    li t0, 64
    vsetvli t0, t0, e8, m4, tu, mu
    SEQUENCES 8, 0

    // a widening multiply-add behind each load, as in the interpolation kernel
    vsetvli t3, zero, e8, m2, tu, mu
    vle8.v v4, (s1)
    vwmulu.vx v16, v4, s5
    vse8.v v4, (s0)
    addi t1, s1, 8
    vle8.v v4, (t1)
    vwmaccu.vx v16, s5, v4
    vse8.v v4, (s2)
    vle8.v v4, (s0)
    vwmaccu.vx v16, s5, v4
    vsetvli t3, zero, e16, m4, tu, mu
    vse16.v v16, (s4)

    // segments of the same groups
    vsetivli t3, 4, e32, m1, tu, mu
    vlseg2e32.v v4, (s1)
    vsseg2e32.v v4, (s0)
    addi t1, s1, 16
    vlseg2e32.v v4, (t1)
    vadd.vv v8, v4, v5
    vsseg2e32.v v4, (s3)
    vse32.v v8, (s2)

    // READ BACK
    fence
    vsetivli t0, 4, e32, m1, tu, mu
    .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
    vmv.x.s t1, v\n
    .endr
    .irp n, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
    vmv.x.s t1, v\n
    .endr
    mv t1, s0
    addi t2, s0, AREA_SIZE
    li t4, 0
4:
    lw t3, 0(t1)
    add t4, t4, t3
    addi t1, t1, 4
    bne t1, t2, 4b
    li a0, 0
    ret

    .data
    .balign 16
// bytes 7 k + 3 modulo 256
table:
    .set k, 0
    .rept 256
    .byte (7 * k + 3) & 0xFF
    .set k, k + 1
    .endr
