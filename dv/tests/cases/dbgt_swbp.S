#include "tri_test.h"

// A loop whose two sites the debugger patches in external memory by system
// bus access, swbp_word with ebreak and swbp_half with c.ebreak, and restores
// after each halt. Every pass must still run the original instructions.
#define PASSES 10

    .text
    .globl main
main:
    li s0, 0
    li s1, 0
    li t0, PASSES
1:
    .globl swbp_word
swbp_word:
    .option push
    .option norvc
    addi s0, s0, 3
    .option pop
    .globl swbp_half
swbp_half:
    c.addi s1, 5
    addi t0, t0, -1
    bnez t0, 1b
    li a0, 1
    li t0, 3 * PASSES
    bne s0, t0, 9f
    li a0, 2
    li t0, 5 * PASSES
    bne s1, t0, 9f
    li a0, 0
9:
    ret
