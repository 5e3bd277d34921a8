#include "tri_test.h"

// Every hart runs PASSES passes of remote scalar stores and loads over its own
// 64 words of SCALAR, and indexed vector stores and loads over its own 16 words
// of VECTOR, all of which sit in one bank. Each pass writes new values and
// checks them. The last pass's values and the RESULT words are the final image
// that the testbench checks, and every word of it is written from scratch, so
// the program can be restarted at any point.
#define SCALAR (WINDOW_BASE + 0x20000)
#define VECTOR (WINDOW_BASE + 0x28000)
#define RESULT (WINDOW_BASE + 0x30000)
#define PASSES 12
#define WORDS 64
#define ELEMENTS 16

    .text
    .globl main
main:
    mv s0, a0
    li s1, 0                  // mismatches
    li s2, SCALAR
    slli t0, s0, 8
    add s2, s2, t0
    li s3, VECTOR
    slli t0, s0, 11
    add s3, s3, t0
    li s4, 0                  // pass
#ifdef __riscv_vector
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    vsetivli zero, ELEMENTS, e32, m4, ta, ma
    vid.v v16
    vsll.vi v16, v16, 7
#endif

pass:
    // SCALAR STORES AND LOADS
    // value = hart << 16 | pass << 8 | word
    slli s5, s0, 16
    slli t0, s4, 8
    or s5, s5, t0
    li t1, 0
1:
    or t2, s5, t1
    slli t3, t1, 2
    add t3, t3, s2
    sw t2, 0(t3)
    addi t1, t1, 1
    li t0, WORDS
    bltu t1, t0, 1b
    li t1, 0
2:
    slli t3, t1, 2
    add t3, t3, s2
    lw t2, 0(t3)
    or t4, s5, t1
    beq t2, t4, 3f
    addi s1, s1, 1
3:
    addi t1, t1, 1
    li t0, WORDS
    bltu t1, t0, 2b

#ifdef __riscv_vector
    // VECTOR STORES AND LOADS
    // element i = i + hart << 8 + pass << 16, at VECTOR + 0x800 hart + 128 i
    slli t0, s0, 8
    slli t1, s4, 16
    add t0, t0, t1
    vid.v v8
    vadd.vx v8, v8, t0
    .globl dbgr_vector_store
dbgr_vector_store:
    vsuxei32.v v8, (s3), v16
    vluxei32.v v12, (s3), v16
    vmsne.vv v0, v12, v8
    vcpop.m t0, v0
    add s1, s1, t0
#endif

    addi s4, s4, 1
    li t0, PASSES
    bltu s4, t0, pass

    // RESULT WORDS
    // word i of hart h = h << 24 | 0x1111 i, sixteen words from RESULT + 0x40 h
    li t0, RESULT
    slli t1, s0, 6
    add t0, t0, t1
    slli t1, s0, 24
    li t2, 0x1111
    li t3, 0
4:
    sw t1, 0(t0)
    add t1, t1, t2
    addi t0, t0, 4
    addi t3, t3, 1
    li t4, 16
    bltu t3, t4, 4b

    fence
    mv a0, s1
    ret
