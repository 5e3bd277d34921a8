#include "tri_test.h"

#define LOCAL_AREA (WINDOW_BASE + 0x4000)
#define REMOTE_AREA (WINDOW_BASE + 0x6000)
#define LINKS 8

// One hart alone chases two pointer chains, each load taking its address from
// the load before it. Chain words of the local chain sit in banks 0 to 7
// (tile 0), those of the remote chain in banks 8 to 15 (tile 1). Word k of a
// chain is at area + 128 k + 4 (k mod 8) and holds the address of word k + 1.
    .text
    .globl main
main:
    li s0, LOCAL_AREA
    jal a1, build
    li s0, REMOTE_AREA + 32
    jal a1, build
    fence

    li a0, LOCAL_AREA
    // one cache line of loads, so no fetch miss falls inside the chain
    .option push
    .option norvc
    .balign 32
    .rept LINKS
    lw a0, 0(a0)
    .endr
    .option pop
    li t0, LOCAL_AREA + 128 * LINKS
    bne a0, t0, fail

    .rept 20
    nop
    .endr

    li a0, REMOTE_AREA + 32
    .option push
    .option norvc
    .balign 32
    .rept LINKS
    lw a0, 0(a0)
    .endr
    .option pop
    li t0, REMOTE_AREA + 32 + 128 * LINKS
    bne a0, t0, fail
    li a0, 0
    ret
fail:
    li a0, 1
    ret

// s0: first word of the chain, a1: return address; t0 counts the words
build:
    li t0, 0
1:
    slli t1, t0, 7
    andi t2, t0, 7
    slli t2, t2, 2
    add t1, t1, t2
    add t1, t1, s0
    addi t3, t0, 1
    slli t4, t3, 7
    andi t5, t3, 7
    slli t5, t5, 2
    add t4, t4, t5
    add t4, t4, s0
    sw t4, 0(t1)
    mv t0, t3
    li t6, LINKS
    blt t0, t6, 1b
    jr a1
