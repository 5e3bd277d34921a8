// The interpolation kernel of kernel_spin.S, called again and again on all 16
// harts until the testbench sets the stop word. Every barrier here polls a
// scratchpad word. Between calls the harts meet at a barrier of their own,
// and hart 0 clears the kernel's arrival counts and publishes whether to go
// on. The warm word is set once the first call is done.
#define main kernel_main
#include "kernel_spin.S"
#undef main

#define STOP MBOX_ARG
#define WARM (MBOX_ARG + 8)
#define CALLS (MBOX_ARG + 12)

    .data
    .balign 4
call_arrivals:
    .word 0
decision:
    .word 0

    .text
    .globl main
main:
    addi sp, sp, -16
    sw ra, 0(sp)
    sw a0, 4(sp)
    sw zero, 8(sp)
1:
    lw a0, 4(sp)
    call kernel_main
    bnez a0, 9f

    // Barrier of the calls
    lw t0, 8(sp)
    addi t0, t0, 1
    sw t0, 8(sp)
    fence
    la t1, call_arrivals
    li t2, 1
    amoadd.w zero, t2, (t1)
    slli t3, t0, 4
2:
    lw t2, 0(t1)
    blt t2, t3, 2b

    // Hart 0 clears the kernel's counts and decides
    lw t1, 4(sp)
    bnez t1, 3f
    la t4, arrivals
    sw zero, 0(t4)
    sw zero, 4(t4)
    sw zero, 8(t4)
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
    fence
    la t4, decision
    sw t6, 0(t4)
3:
    la t4, decision
4:
    lw t6, 0(t4)
    srli t5, t6, 1
    bne t5, t0, 4b
    andi t6, t6, 1
    beqz t6, 1b
    li a0, 0
9:
    lw ra, 0(sp)
    addi sp, sp, 16
    ret
