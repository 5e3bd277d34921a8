// The interpolation kernel of kernel.S, called again and again on all 16
// harts until the testbench sets the stop word. Between calls the harts meet
// at a hardware barrier of their own. Hart 0 publishes its decision, to go on
// or to stop, with the call number before it arrives, and every hart reads the
// decision once after the release. The warm word is set once the first call
// is done.
#define main kernel_main
#include "kernel.S"
#undef main

#define STOP MBOX_ARG
#define WARM (MBOX_ARG + 8)
#define CALLS (MBOX_ARG + 12)
#define CALL_BARRIER 3
#define WRONG_CALL 0xDEC

    .data
    .balign 4
decision:
    .word 0

    .text
    .globl main
main:
    addi sp, sp, -16
    sw ra, 0(sp)
    sw a0, 4(sp)
    sw zero, 8(sp)

    // Mask of the call barrier
    // No hart can arrive there before hart 0 has passed the first barrier of
    // the kernel, and hart 0 executes FENCE before it arrives at that one.
    bnez a0, 1f
    li t0, SYNC_BAR_MASK(CALL_BARRIER)
    li t1, 0xffff
    sw t1, 0(t0)
1:
    lw a0, 4(sp)
    call kernel_main
    bnez a0, 9f
    lw t0, 8(sp)
    addi t0, t0, 1
    sw t0, 8(sp)

    // Hart 0 decides
    lw t1, 4(sp)
    bnez t1, 3f
    li t4, CALLS
    sw t0, 0(t4)
    li t4, WARM
    li t5, 1
    sw t5, 0(t4)
    li t4, STOP
    lw t5, 0(t4)
    snez t5, t5
    slli t6, t0, 1
    or t6, t6, t5
    la t4, decision
    sw t6, 0(t4)

    // Barrier of the calls
3:
    li t1, SYNC_BAR_ARRIVE(CALL_BARRIER)
    lw t2, 4(t1)
    srli t2, t2, 16
    fence
    sw zero, 0(t1)
4:
    wfi
    lw t3, 4(t1)
    srli t3, t3, 16
    beq t3, t2, 4b

    // Decision of this call
    la t4, decision
    lw t6, 0(t4)
    srli t5, t6, 1
    bne t5, t0, 8f
    andi t6, t6, 1
    beqz t6, 1b
    li a0, 0
    j 9f
8:
    li a0, WRONG_CALL
9:
    lw ra, 0(sp)
    addi sp, sp, 16
    ret
