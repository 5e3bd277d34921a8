#include "tri_test.h"

    .section .text.init, "ax", @progbits
    .globl _start
_start:
    csrr t0, mhartid
    la sp, __stack_top
    slli t1, t0, 11
    sub sp, sp, t1
    la t1, trap_entry
    csrw mtvec, t1
    mv a0, t0
    call main
    j tri_finish

// Reports a0 (0 is a pass) in the hart's mailbox words and parks the hart.
    .globl tri_finish
tri_finish:
    csrr t0, mhartid
    slli t0, t0, 2
    li t1, MBOX_VALUE
    add t1, t1, t0
    sw a0, 0(t1)
    li t2, MBOX_PASS
    beqz a0, 1f
    li t2, 0xFFFF
    and t2, a0, t2
    li t3, MBOX_FAIL
    or t2, t2, t3
1:
    fence
    li t1, MBOX_STATUS
    add t1, t1, t0
    sw t2, 0(t1)
    fence
2:
    wfi
    j 2b

// Posts a request (a0 action, a1 address, a2 data) and waits for the
// testbench to acknowledge its sequence number.
    .globl tb_request
tb_request:
    csrr t0, mhartid
    slli t0, t0, 2
    li t1, MBOX_SEQ
    add t1, t1, t0
    lw t2, 0(t1)
    addi t2, t2, 1
    andi t2, t2, 0xFF
    bnez t2, 1f
    li t2, 1
1:
    sw t2, 0(t1)
    li t1, MBOX_REQ_ADDR
    add t1, t1, t0
    sw a1, 0(t1)
    li t1, MBOX_REQ_DATA
    add t1, t1, t0
    sw a2, 0(t1)
    fence
    slli t3, t2, 24
    or t3, t3, a0
    li t1, MBOX_REQ
    add t1, t1, t0
    sw t3, 0(t1)
    li t1, MBOX_ACK
    add t1, t1, t0
2:
    lw t3, 0(t1)
    bne t3, t2, 2b
    ret

// Any trap the test does not expect ends it with the cause and mepc.
    .weak trap_entry
    .balign 4
trap_entry:
    csrr t0, mhartid
    slli t0, t0, 2
    csrr t1, mepc
    li t2, MBOX_VALUE
    add t2, t2, t0
    sw t1, 0(t2)
    csrr t1, mcause
    andi t3, t1, 0xFF
    srli t1, t1, 31
    slli t1, t1, 8
    or t3, t3, t1
    li t1, MBOX_TRAP
    or t3, t3, t1
    fence
    li t2, MBOX_STATUS
    add t2, t2, t0
    sw t3, 0(t2)
    fence
1:
    wfi
    j 1b
