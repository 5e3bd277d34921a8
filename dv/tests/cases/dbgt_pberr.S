#include "tri_test.h"

// The hart reports at READY that its bus-error interrupt is enabled and waits
// until the testbench writes its argument word. Meanwhile the debugger halts
// it and runs program buffers that get error responses, none of which may
// reach this program as an interrupt.
#define READY (WINDOW_BASE + 0x24800)
#define SETTLE 400

    .text
    .globl main
main:
    la t0, pberr_trap
    csrw mtvec, t0
    li s9, 0
    li t0, 1 << 16
    csrs mie, t0
    csrsi mstatus, 8
    li t0, READY
    li t1, 1
    sw t1, 0(t0)
    slli t1, a0, 2
    li t0, MBOX_ARG
    add s0, t0, t1
1:
    lw t0, 0(s0)
    beqz t0, 1b

    li t0, SETTLE
2:
    addi t0, t0, -1
    bnez t0, 2b
    csrci mstatus, 8
    mv a0, s9
    ret

    .balign 4
pberr_trap:
    csrr t0, mcause
    li t1, MCAUSE_BUSERR
    bne t0, t1, 1f
    addi s9, s9, 1
    li t0, 1 << 16
    csrc mie, t0
    mret
1:
    j trap_entry
