#include "tri_test.h"

#define REGION_BASE(r) (CTRL_BASE + 0x080 + 16 * (r))
#define REGION_LIMIT(r) (CTRL_BASE + 0x084 + 16 * (r))
#define REGION_CTRL(r) (CTRL_BASE + 0x088 + 16 * (r))

// Region 0 covers offsets 0x1_0000 to 0x1_0800 with a pitch of 128 bytes
// (k = 7, rs = 5). Word offset 0x1_0184 (w = 0x4061) maps to bank 1 by
// default and to bank 1 ^ 3 = 2 inside the region, in row 0x203 either way,
// which by default is the word at offset 0x1_0188. Each access right after a
// FENCE that follows a region write must use the new mapping.
#define WORD_A (WINDOW_BASE + 0x10184)
#define WORD_B (WINDOW_BASE + 0x10188)

    .text
    .globl main
main:
    li s0, WORD_A
    li s1, WORD_B
    li s2, REGION_CTRL(0)
    li t0, 0x11111111
    sw t0, 0(s0)
    li t0, 0x22222222
    sw t0, 0(s1)

    li t0, REGION_BASE(0)
    li t1, 0x10000
    sw t1, 0(t0)
    li t0, REGION_LIMIT(0)
    li t1, 0x10800
    sw t1, 0(t0)
    li t1, 0x71
    sw t1, 0(s2)
    fence
    lw a1, 0(s0)
    li a2, 0x33333333
    sw a2, 0(s0)

    sw zero, 0(s2)
    fence
    lw a3, 0(s1)
    lw a4, 0(s0)

    li t0, 0x22222222
    bne a1, t0, fail
    li t0, 0x33333333
    bne a3, t0, fail
    li t0, 0x11111111
    bne a4, t0, fail
    li a0, 0
    ret
fail:
    li a0, 1
    ret
