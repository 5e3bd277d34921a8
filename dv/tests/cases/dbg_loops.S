#include "tri_test.h"

// Every hart loops over 32 words of its own, one in each bank, with a load, a divide, a
// remainder, an AMO and a store in each pass, so a halt usually finds a divide or an access
// of another tile in flight. No hart reads another's words.
#define AREA (WINDOW_BASE + 0x3000)
#define RESULT (WINDOW_BASE + 0x3800)
#define WORDS 32
#define PASSES 128
#define SEED 0x9E3779B9

    .text
    .globl main
main:
    mv s0, a0
    slli t0, a0, 7
    li s1, AREA
    add s1, s1, t0

    // FILL
    li t2, SEED
    mul t3, s0, t2
    li t0, 0
    li t5, WORDS
1:
    slli t1, t0, 2
    add t1, s1, t1
    add t4, t3, t0
    sw t4, 0(t1)
    addi t0, t0, 1
    blt t0, t5, 1b

    // PASSES
    li s2, PASSES
    li s3, 0
    li s4, 7
2:
    andi t0, s4, WORDS - 1
    slli t0, t0, 2
    add t0, s1, t0
    lw t1, 0(t0)
    ori t2, s2, 1
    divu t3, t1, t2
    rem t4, t1, t2
    add s3, s3, t3
    xor s3, s3, t4
    amoadd.w t5, s3, (t0)
    add s3, s3, t5
    mul t6, s3, t2
    andi t1, s4, WORDS - 2
    slli t1, t1, 2
    add t1, s1, t1
    sw t6, 4(t1)
    addi s4, s4, 9
    addi s2, s2, -1
    bnez s2, 2b

    // RESULT
    slli t0, s0, 2
    li t1, RESULT
    add t1, t1, t0
    sw s3, 0(t1)
    li a0, 0
    ret
