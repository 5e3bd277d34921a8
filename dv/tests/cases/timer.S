#include "tri_test.h"

// Each hart sets its mtimecmp a little ahead of mtime, waits in WFI for the
// machine timer interrupt and checks mtime in the handler. Then it raises
// its own software interrupt through MSIP and takes it. WFI runs with
// mstatus.MIE clear, so an interrupt that comes early is taken only after
// the WFI, and the wait can never miss it.
    .text
    .globl main
main:
    mv s0, a0
    li s5, 0                  // interrupts taken
    li s6, 0                  // handler failure code
    la t0, timer_entry
    csrw mtvec, t0
    slli t0, s0, 3
    li s1, SYNC_MTIMECMP_LO(0)
    add s1, s1, t0            // own mtimecmp

    // timer: mtimecmp = mtime + 300 + 16 * hart
    li t0, SYNC_MTIME_LO
    lw t1, 0(t0)
    addi t1, t1, 300
    slli t2, s0, 4
    add s2, t1, t2            // compare value, low word
    li t0, -1
    sw t0, 4(s1)
    sw s2, 0(s1)
    sw zero, 4(s1)
    li t0, 1 << 7
    csrs mie, t0
1:
    wfi
    csrsi mstatus, 8
    csrci mstatus, 8
    beqz s5, 1b
    bnez s6, fail_handler

    // software interrupt
    slli t0, s0, 2
    li s3, SYNC_MSIP(0)
    add s3, s3, t0
    li t0, 1 << 3
    csrs mie, t0
    li t0, 1
    sw t0, 0(s3)
2:
    wfi
    csrsi mstatus, 8
    csrci mstatus, 8
    li t0, 2
    blt s5, t0, 2b
    bnez s6, fail_handler
    li a0, 0
    ret
fail_handler:
    mv a0, s6
    ret

    .balign 4
timer_entry:
    csrr t3, mcause
    li t4, MCAUSE_MTI
    bne t3, t4, 1f
    // mtime has reached the compare value
    li t4, SYNC_MTIME_LO
    lw t3, 0(t4)
    sub t3, t3, s2
    bltz t3, 3f
    li t3, 1 << 7
    csrc mie, t3
    li t3, -1
    sw t3, 0(s1)              // compare value back to the maximum
    sw t3, 4(s1)
    addi s5, s5, 1
    mret
1:
    li t4, MCAUSE_MSI
    bne t3, t4, 2f
    sw zero, 0(s3)            // clear MSIP
    fence
    li t3, 1 << 3
    csrc mie, t3
    addi s5, s5, 1
    mret
2:
    li s6, 0x20
    addi s5, s5, 2
    mret
3:
    li s6, 0x21
    addi s5, s5, 1
    mret
