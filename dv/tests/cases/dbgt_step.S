#include "tri_test.h"

// Hart 0 is stepped by the debugger from step_start, which it enters with dpc
// written while it is halted before its first fetch. The code from step_start
// to step_wfi runs the same on Spike, so the PC after each step is taken from
// Spike. From the WFI on, the testbench applies the specification's rules: a
// stepped WFI is a no-op although hart 1, its barrier partner, is halted, and
// the software interrupt posted at step_irq is taken only with stepie set.
// Hart 1 starts once the stepping is over and releases the barrier.
#define REMOTE_WORD (WINDOW_BASE + 0x20060)
#define VEC_AREA (WINDOW_BASE + 0x20100)
#define LOAD_VALUE 0x1234

    .text
    .globl main
main:
    bnez a0, partner

    // SPIKE PART
    .globl step_start
step_start:
    la sp, __stack_top
    la t0, step_trap
    csrw mtvec, t0
    li s8, 0                  // addi count at step_irq
    li s9, 0                  // interrupts taken
    li s10, 0                 // ecalls taken
    li s0, REMOTE_WORD
    li t1, LOAD_VALUE
    sw t1, 0(s0)
    li s3, VEC_AREA
    li t1, 0x11
    sw t1, 0(s3)
    li t1, 0x22
    sw t1, 4(s3)
    li t1, 0x33
    sw t1, 8(s3)
    li t1, 0x44
    sw t1, 12(s3)
    lw s1, 0(s0)              // tile 3, hart 0 is in tile 0
    bnez s1, 1f
    li s1, 0
1:
    amoadd.w s2, s1, (s0)
    ecall
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    vsetivli t0, 4, e32, m1, ta, ma
    vle32.v v1, (s3)
    vmv.x.s s4, v1
    li s5, SYNC_BAR_STATUS(0)
    lw s6, 0(s5)
    srli s6, s6, 16
    andi s6, s6, 0xff
    li t0, SYNC_BAR_ARRIVE(0)
    sw zero, 0(t0)

    // SPECIFICATION PART
    .option push
    .option norvc
    .globl step_wfi
step_wfi:
    wfi
    li t0, 1 << 3
    csrs mie, t0
    csrsi mstatus, 8
    .globl step_irq
step_irq:
    addi s8, s8, 1
    addi s8, s8, 1
    addi s8, s8, 1
    addi s8, s8, 1
    .option pop

    // BARRIER WAIT
2:
    lw t0, 0(s5)
    srli t0, t0, 16
    andi t0, t0, 0xff
    bne t0, s6, 3f
    wfi
    j 2b
3:
    csrci mstatus, 8

    // CHECKS
    li a0, 1
    li t0, LOAD_VALUE
    bne s1, t0, 9f
    li a0, 2
    bne s2, t0, 9f
    lw t1, 0(s0)
    slli t0, t0, 1
    bne t1, t0, 9f
    li a0, 3
    li t0, 1
    bne s10, t0, 9f
    li a0, 4
    bne s9, t0, 9f
    li a0, 5
    li t0, 4
    bne s8, t0, 9f
    li a0, 6
    li t0, 0x11
    bne s4, t0, 9f
    li a0, 7
    vslidedown.vi v2, v1, 3
    vmv.x.s t1, v2
    li t0, 0x44
    bne t1, t0, 9f
    li a0, 0
9:
    j tri_finish

// Hart 1 arrives second and leaves once the generation has moved on.
partner:
    li s5, SYNC_BAR_STATUS(0)
    lw s6, 0(s5)
    srli s6, s6, 16
    andi s6, s6, 0xff
    li t0, SYNC_BAR_ARRIVE(0)
    sw zero, 0(t0)
1:
    lw t0, 0(s5)
    srli t0, t0, 16
    andi t0, t0, 0xff
    bne t0, s6, 2f
    wfi
    j 1b
2:
    li a0, 0
    ret

// The ecall returns past itself. The software interrupt clears MSIP and
// MSIE, so it is not taken again before MSIP has fallen, and returns to the
// interrupted instruction.
    .balign 4
    .globl step_trap
step_trap:
    csrr t0, mcause
    bltz t0, 1f
    csrr t0, mepc
    addi t0, t0, 4
    csrw mepc, t0
    addi s10, s10, 1
    mret
1:
    li t0, SYNC_MSIP(0)
    sw zero, 0(t0)
    li t0, 1 << 3
    csrc mie, t0
    addi s9, s9, 1
    mret
