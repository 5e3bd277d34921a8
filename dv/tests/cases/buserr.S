#include "tri_test.h"

#define DOUBLE_WORD (WINDOW_BASE + 0x3000)
#define SINGLE_WORD (WINDOW_BASE + 0x3104)

// A load of a word with two flipped bits returns an error response, which
// arrives as the bus-error local interrupt with BUSERR_ADDR and BUSERR_HART
// set. A single flipped bit is corrected silently.
    .text
    .globl main
main:
    addi sp, sp, -16
    sw ra, 0(sp)
    li s0, DOUBLE_WORD
    li s1, SINGLE_WORD
    li t0, 0x12345678
    sw t0, 0(s0)
    li t0, 0x0BADF00D
    sw t0, 0(s1)
    fence
    li a0, ACT_INJECT
    mv a1, s1
    li a2, 0x00000100
    call tb_request
    li a0, ACT_INJECT
    mv a1, s0
    li a2, 0x00000003
    call tb_request

    // Single bit: corrected value, no interrupt
    li s2, 0                  // interrupts taken
    la t0, buserr_entry
    csrw mtvec, t0
    li t0, 1 << 16
    csrs mie, t0
    csrsi mstatus, 8
    lw t1, 0(s1)
    li t2, 0x0BADF00D
    bne t1, t2, fail_single
    li t0, 200
1:
    addi t0, t0, -1
    bnez t0, 1b
    bnez s2, fail_spurious

    // Double bit: the interrupt must come
    lw t1, 0(s0)
    li t0, 2000
2:
    bnez s2, 3f
    addi t0, t0, -1
    bnez t0, 2b
    j fail_missing
3:
    li t0, 1
    bne s2, t0, fail_count
    bnez s3, fail_handler
    lw ra, 0(sp)
    addi sp, sp, 16
    li a0, 0
    ret
fail_single:
    li a0, 1
    j 9f
fail_spurious:
    li a0, 2
    j 9f
fail_missing:
    li a0, 3
    j 9f
fail_count:
    li a0, 4
    j 9f
fail_handler:
    mv a0, s3
9:
    lw ra, 0(sp)
    addi sp, sp, 16
    ret

// Checks the cause and the error registers, then masks the interrupt.
    .balign 4
buserr_entry:
    csrr t3, mcause
    li t4, MCAUSE_BUSERR
    bne t3, t4, 5f
    li t4, CTRL_BUSERR_ADDR
    lw t3, 0(t4)
    li t4, 0x3000
    bne t3, t4, 6f
    li t4, CTRL_BUSERR_HART
    lw t3, 0(t4)
    andi t3, t3, 0xF
    bnez t3, 7f
    li t4, CTRL_ERR_STATUS
    lw t3, 0(t4)
    andi t3, t3, 6
    li t4, 6
    bne t3, t4, 8f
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
