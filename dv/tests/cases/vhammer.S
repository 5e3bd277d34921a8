#include "tri_test.h"

// The bank 5 hammer with vector traffic from every hart: each round adds a
// strided load of the hart's four hammered words and a strided store of eight
// words of its own in bank 5. Hart 0 also runs vlse32.v over its eight vector
// words followed by a load from bank 20, and hart 1 an indexed store of 32
// words into bank 5 followed by an unrelated load from bank 20 and
// amoadd.w.aqrl on the counter. Both report their worst time from the vector
// instruction to the scalar result, and hart 1 also from the load alone and
// from the AMO alone, through the testbench.
//
// Built with WITH_DMA, harts 0 and 1 also report the cycle their last round
// ended, and every hart then waits for the stop word, which the testbench
// writes once both DMA channels have finished their chains on bank 5.
#define BANK5 (WINDOW_BASE + 0x14)
#define COUNTER (BANK5 + 128 * 1000)
#define VECTOR_ROWS (BANK5 + 128 * 256)
#define SCATTER (BANK5 + 128 * 512)
#define OTHER (WINDOW_BASE + 0x50 + 128 * 2000)
#define ITERATIONS 40
#define STOP MBOX_ARG

    .text
    .globl main
main:
    mv s5, a0
    li t0, 0x200
    csrs mstatus, t0
    slli t0, a0, 10           // 8 rows per hart, from row 64
    li s0, BANK5 + 128 * 64
    add s0, s0, t0
    li s1, COUNTER
    addi s2, s0, 512          // sub-word and LR/SC word
    li s7, VECTOR_ROWS
    add s7, s7, t0
    sw a0, 0(s0)
    addi t0, a0, 1
    sw t0, 128(s0)
    sw zero, 0(s2)
    bnez a0, 1f
    li t0, OTHER
    sw zero, 0(t0)
1:
    fence
    li s3, 1
    li s4, ITERATIONS
    slli s6, a0, 1
    addi s6, s6, 1            // expected sum of the two loads
    li s8, 128
    li s9, 0                  // worst vector-to-result time
    li s10, 0                 // worst AMO time (hart 1)
    li s11, 0                 // worst load time behind the indexed store (hart 1)
    la t0, scatter_index
    li t1, 32
    vsetvli x0, t1, e32, m8, tu, mu
    vle32.v v24, (t0)
    vid.v v16
    li t0, 1 << 20
    vor.vx v16, v16, t0
2:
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

    // VECTOR TRAFFIC
    vsetivli x0, 4, e32, m1, tu, mu
    vlse32.v v4, (s0), s8
    vmv.x.s t1, v4
    bne t1, s5, fail
    vsetivli x0, 8, e32, m2, tu, mu
    vid.v v8
    slli t1, s5, 16
    add t1, t1, s4
    vadd.vx v8, v8, t1
    vsse32.v v8, (s7), s8
    beqz s5, 3f
    li t1, 1
    beq s5, t1, 5f
    j 4f

    // hart 0: strided load into bank 5, then a load from bank 20
3:
    rdcycle t3
    vlse32.v v12, (s7), s8
    li t1, OTHER
    lw t2, 0(t1)
    add t2, t2, x0
    rdcycle t4
    bnez t2, fail
    sub t4, t4, t3
    bgeu s9, t4, 4f
    mv s9, t4
    j 4f

    // hart 1: indexed store into bank 5, then amoadd.w.aqrl
5:
    li t1, 32
    vsetvli x0, t1, e32, m8, tu, mu
    li t1, SCATTER
    rdcycle t3
    vsuxei32.v v16, (t1), v24
    rdcycle t5
    li t1, OTHER
    lw t2, 0(t1)
    add t2, t2, x0
    rdcycle t6
    bnez t2, fail
    sub t6, t6, t5
    bgeu s11, t6, 7f
    mv s11, t6
7:
    rdcycle t5
    amoadd.w.aqrl t2, s3, (s1)
    add t2, t2, x0
    rdcycle t4
    sub t6, t4, t5
    sub t4, t4, t3
    bgeu s9, t4, 6f
    mv s9, t4
6:
    bgeu s10, t6, 4f
    mv s10, t6
4:
    addi s4, s4, -1
    bnez s4, 2b
    fence
#ifdef WITH_DMA
    rdcycle a5
#endif

    // REPORTS
    li t1, 1
    bgtu s5, t1, 8f
    addi a1, s5, 1
    mv a2, s9
    li a0, ACT_REPORT
    call tb_request
#ifdef WITH_DMA
    li a0, ACT_REPORT
    li a1, 5
    mv a2, a5
    call tb_request
#endif
    beqz s5, 8f
    li a0, ACT_REPORT
    li a1, 3
    mv a2, s10
    call tb_request
    li a0, ACT_REPORT
    li a1, 4
    mv a2, s11
    call tb_request
8:
#ifdef WITH_DMA
    li t0, STOP
9:
    lw t1, 0(t0)
    beqz t1, 9b
#endif
    li a0, 0
    j tri_finish
fail:
    li a0, 1
    j tri_finish

    .data
    .balign 16
// element i goes to row (7i + 3) mod 32 of the scatter area
scatter_index:
    .set k, 0
    .rept 32
    .word 128 * ((7 * k + 3) % 32)
    .set k, k + 1
    .endr
