#include "tri_test.h"

// The line after "trigger" is prefetched when trigger misses. The testbench
// holds that read until the hart has executed FENCE.I, after the code in the
// line has been rewritten, and the stale beats return only then. The new
// code must run. A first pass runs the same lines without trigger and
// FENCE.I, so that nothing between the two misses and queues behind the held
// read (the tile's refills share one AXI ID).
    .text
    .globl main
main:
    addi sp, sp, -16
    sw ra, 0(sp)
    sw s0, 4(sp)
    li s0, 0                  // pass
pass:
    li a0, ACT_NONE
    beqz s0, 1f
    li a0, ACT_MEM_HOLD
1:
    la a1, patch
    li a2, 0
    call tb_request

    // Wait in one line until every fetch in flight has finished, so the
    // miss on trigger finds the tile's prefetch slot free.
    .balign 32
    li t0, 300
2:
    addi t0, t0, -1
    bnez t0, 2b
    beqz s0, 3f
    call trigger
3:
    li a0, ACT_NONE
    beqz s0, 4f
    li a0, ACT_CHECK_HELD
4:
    la a1, patch
    call tb_request
    li a0, ACT_NONE
    beqz s0, 5f
    li a0, ACT_MEM_WRITE
5:
    la a1, patch
    li a2, 0x00200513         // addi a0, zero, 2
    call tb_request
    beqz s0, 6f
    fence.i
6:
    addi s0, s0, 1
    li t0, 2
    blt s0, t0, pass

    call patch
    lw ra, 0(sp)
    lw s0, 4(sp)
    addi sp, sp, 16
    li t0, 2
    bne a0, t0, 7f
    li a0, 0
    ret
7:
    addi a0, a0, 0x10
    ret

    .section .farcode, "ax", @progbits
    .option push
    .option norvc
    .balign 32
trigger:
    ret
    .balign 32
patch:
    addi a0, zero, 1
    ret
    .option pop
