#include "tri_test.h"

#define COUNTER (WINDOW_BASE + 0x114)
#define INCREMENTS 64

    .text
    .globl main
main:
    li s0, COUNTER
    li s1, INCREMENTS
    li s2, 1
1:
#ifdef USE_LRSC
2:
    lr.w t0, (s0)
    add t0, t0, s2
    sc.w t1, t0, (s0)
    bnez t1, 2b
#else
    amoadd.w t0, s2, (s0)
#endif
    addi s1, s1, -1
    bnez s1, 1b
    fence
    li a0, 0
    ret
