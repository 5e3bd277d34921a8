#include "tri_test.h"

// One hart mixes arithmetic, branches, multiplies, divides and local and
// remote loads and stores over a table for ROUNDS rounds, then checks the sum
// against the one it computes again without the table. The program has no
// waits on other harts, so its commits compare with Spike while the debugger
// halts and steps it.
#define TABLE (WINDOW_BASE + 0x20000)
#define ROUNDS 120
#define ENTRIES 16

    .text
    .globl main
main:
    li s0, TABLE
    li s1, 0                  // round
    li s2, 0                  // sum
    li s3, 0x9e3779b1
    sw zero, 64(s0)
    li t0, 0
1:
    slli t1, t0, 2
    add t1, t1, s0
    mul t2, t0, s3
    sw t2, 0(t1)
    addi t0, t0, 1
    li t3, ENTRIES
    bltu t0, t3, 1b

    // ROUNDS
round:
    andi t0, s1, ENTRIES - 1
    slli t1, t0, 2
    add t1, t1, s0
    lw t2, 0(t1)
    lw t3, 64(s0)
    xor t2, t2, s1
    add s2, s2, t2
    mul t4, s2, s3
    srli t4, t4, 7
    addi t5, s1, 3
    divu t6, t4, t5
    add s2, s2, t6
    c.addi s2, 1
    andi t4, s1, 3
    bnez t4, 2f
    sw s2, 64(s0)
2:
    add s2, s2, t3
    addi s1, s1, 1
    li t0, ROUNDS
    bltu s1, t0, round

    // CHECK
    // The table entry is entry i times the constant, xored with the round, and
    // word 16 holds the sum stored in the last round divisible by four.
    li a1, 0                  // round
    li a2, 0                  // sum
    li a3, 0                  // word 16
3:
    andi t0, a1, ENTRIES - 1
    mul t2, t0, s3
    xor t2, t2, a1
    add a2, a2, t2
    mul t4, a2, s3
    srli t4, t4, 7
    addi t5, a1, 3
    divu t6, t4, t5
    add a2, a2, t6
    addi a2, a2, 1
    andi t4, a1, 3
    mv t3, a3
    bnez t4, 4f
    mv a3, a2
4:
    add a2, a2, t3
    addi a1, a1, 1
    li t0, ROUNDS
    bltu a1, t0, 3b
    li a0, 1
    bne a2, s2, 5f
    li a0, 0
5:
    ret
