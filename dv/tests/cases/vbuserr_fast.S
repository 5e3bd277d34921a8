#include "tri_test.h"

// A vle32.v that passes the fast check (M mode, PMP off, aligned, inside the
// scratchpad) reads a word with two flipped bits at element 3. The error must
// come as the bus-error interrupt with BUSERR_ADDR naming the word, vstart must
// stay 0, no synchronous trap may be taken, and the other seven elements must
// hold their words.
#define AREA (WINDOW_BASE + 0x3000)
#define BAD_WORD (AREA + 12)
#define COPY (WINDOW_BASE + 0x3100)

    .text
    .globl main
main:
    addi sp, sp, -16
    sw ra, 0(sp)
    li t0, 0x200
    csrs mstatus, t0
    csrw pmpcfg0, zero
    csrw pmpcfg1, zero
    li s0, AREA
    li s1, COPY

    // Words 0xC0DE0000 + i
    li t1, 0xC0DE0000
    mv t2, s0
    li t3, 8
1:
    sw t1, 0(t2)
    addi t1, t1, 1
    addi t2, t2, 4
    addi t3, t3, -1
    bnez t3, 1b
    fence
    li a0, ACT_INJECT
    li a1, BAD_WORD
    li a2, 0x00000003
    call tb_request

    // Interrupt on, then the load and younger work
    li s2, 0                  // bus-error interrupts taken
    li s3, 0                  // handler findings
    la t0, buserr_entry
    csrw mtvec, t0
    li t0, 1 << 16
    csrs mie, t0
    csrsi mstatus, 8
    vsetivli zero, 8, e32, m2, ta, ma
    vmv.v.i v8, 0
    vle32.v v8, (s0)
    addi s4, zero, 1
    addi s5, s4, 2
    csrr s6, vstart
    li t0, 2000
2:
    bnez s2, 3f
    addi t0, t0, -1
    bnez t0, 2b
    li a0, 1                  // no interrupt
    j 9f
3:
    li t0, 1
    li a0, 2                  // more than one interrupt
    bne s2, t0, 9f
    mv a0, s3                 // handler finding
    bnez a0, 9f
    li a0, 3                  // vstart changed
    bnez s6, 9f
    csrr t0, vstart
    bnez t0, 9f
    li a0, 4                  // younger instructions lost
    li t0, 3
    bne s5, t0, 9f

    // Every element but 3 holds its word
    vse32.v v8, (s1)
    fence
    li t1, 0xC0DE0000
    li t3, 0
4:
    li t0, 3
    beq t3, t0, 5f
    slli t0, t3, 2
    add t0, t0, s1
    lw t2, 0(t0)
    li a0, 5
    bne t2, t1, 9f
5:
    addi t1, t1, 1
    addi t3, t3, 1
    li t0, 8
    bne t3, t0, 4b
    li a0, 0
9:
    lw ra, 0(sp)
    addi sp, sp, 16
    ret

// Checks the cause, vstart and the error registers, then masks the interrupt.
    .balign 4
buserr_entry:
    csrr t3, mcause
    li t4, MCAUSE_BUSERR
    bne t3, t4, 5f
    csrr t3, vstart
    bnez t3, 6f
    li t4, CTRL_BUSERR_ADDR
    lw t3, 0(t4)
    li t4, BAD_WORD - WINDOW_BASE
    bne t3, t4, 7f
    li t4, CTRL_BUSERR_HART
    lw t3, 0(t4)
    andi t3, t3, 0xF
    bnez t3, 8f
4:
    addi s2, s2, 1
    li t3, 1 << 16
    csrc mie, t3
    mret
5:
    li s3, 0x10
    j 4b
6:
    li s3, 0x11
    j 4b
7:
    li s3, 0x12
    j 4b
8:
    li s3, 0x13
    j 4b
