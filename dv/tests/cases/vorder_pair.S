#include "tri_test.h"

// Hart 0 runs the review sequences on scalar and vector accesses of one hart,
// each with and without overlapping bytes, while harts 1 to 15 keep banks 8
// to 15 busy with loads and stores of their own words:
//   vse32.v v8,(a0); lw t0,0(a1)
//   vsoxei32.v v8,(a0),v4; vmv.v.i v4,0; lw t0,0(a1)
//   vle32.v v16,(a0); sw t1,0(a1)
//   vle32.v v16,(a0); amoadd.w t2,t1,(a1)
// and then vse32.v v8 followed by vmv.v.i v8,0, and vle32.v v8 followed by
// vadd.vv v8. Spike gives every loaded value and vector register.
#define BUFFER (WINDOW_BASE + 0x10020)
#define BUSY (WINDOW_BASE + 0x20020)
#define BUSY_ROUNDS 400

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    bnez a0, busy

    // FILL eight rows of banks 8 to 23
    li t1, BUFFER
    li t2, 8 * 16
    li t3, 0x5A000000
1:
    sw t3, 0(t1)
    sw t3, 32(t1)
    addi t3, t3, 1
    addi t1, t1, 4
    andi t4, t1, 0x3F
    bnez t4, 2f
    addi t1, t1, 128 - 32
2:
    addi t2, t2, -1
    bnez t2, 1b

    li s0, BUFFER
    li s6, 0
    vsetivli t0, 8, e32, m2, tu, mu
    vid.v v8
    li t1, 0x3C000000
    vor.vx v8, v8, t1
    la s7, cases
    la s8, cases_end

    // STORE THEN LOAD
3:
    lw t2, 0(s7)
    add a1, s0, t2
    vadd.vi v8, v8, 1
    vse32.v v8, (s0)
    lw t0, 0(a1)
    add s6, s6, t0
    addi s7, s7, 4
    bne s7, s8, 3b

    // INDEXED STORE, INDEX OVERWRITTEN, THEN LOAD
    la s7, cases
    la s9, index
4:
    lw t2, 0(s7)
    add a1, s0, t2
    vle32.v v4, (s9)
    vadd.vi v8, v8, 1
    vsoxei32.v v8, (s0), v4
    vmv.v.i v4, 0
    lw t0, 0(a1)
    add s6, s6, t0
    addi s7, s7, 4
    bne s7, s8, 4b

    // LOAD THEN STORE
    la s7, cases
    li t1, 0x77000000
5:
    lw t2, 0(s7)
    add a1, s0, t2
    vle32.v v16, (s0)
    addi t1, t1, 1
    sw t1, 0(a1)
    vadd.vv v20, v16, v20
    addi s7, s7, 4
    bne s7, s8, 5b

    // LOAD THEN AMO
    la s7, cases
6:
    lw t2, 0(s7)
    add a1, s0, t2
    vle32.v v16, (s0)
    amoadd.w t2, t1, (a1)
    add s6, s6, t2
    vadd.vv v20, v16, v20
    addi s7, s7, 4
    bne s7, s8, 6b

    // VECTOR STORE THEN OVERWRITE, VECTOR LOAD THEN USE
    li s7, 4
9:
    vadd.vi v8, v8, 3
    vse32.v v8, (s0)
    vmv.v.i v8, 0
    vle32.v v8, (s0)
    vadd.vv v8, v8, v8
    addi s7, s7, -1
    bnez s7, 9b

    // READBACK
    li t1, BUFFER
    li t2, 16
7:
    lw t3, 0(t1)
    add s6, s6, t3
    addi t1, t1, 4
    addi t2, t2, -1
    bnez t2, 7b
    li a0, 0
    ret

// Harts 1 to 15 load and store words of their own in banks 8 to 15.
busy:
    li s1, BUSY
    slli t0, a0, 10
    add s1, s1, t0
    andi t0, a0, 7
    slli t0, t0, 2
    add s1, s1, t0
    li s2, BUSY_ROUNDS
    sw a0, 0(s1)
    sw a0, 128(s1)
8:
    lw t1, 0(s1)
    lw t2, 128(s1)
    add t3, t1, t2
    sw t3, 256(s1)
    sw t1, 0(s1)
    addi s2, s2, -1
    bnez s2, 8b
    li a0, 0
    ret

    .data
    .balign 16
// a1 - a0, inside and outside each access. For the indexed store the index
// register is zero when the load issues, so offset 0 overlaps the zeroed
// indices but none of the element addresses.
cases:
    .word 0, 12, 28, 36, 32, 0x80, 16, 0x100
cases_end:
index:
    .word 8, 20, 36, 60, 4, 44, 28, 12
