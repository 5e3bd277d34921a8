#include "tri_test.h"

// Harts 0 to 7 run the corner loop and harts 8 to 15 load one word of tile 3 as
// fast as they can, both until the testbench sets the stop word. The loop gives
// every corner its own marker, a run of nops, and the instruction the halt
// request is timed against. The testbench finds them by symbol.
#define STOP MBOX_ARG
#define WORD_A (WINDOW_BASE + 0x60020)
#define WORD_B (WINDOW_BASE + 0x60044)
#define HAMMER (WINDOW_BASE + 0x60064)
#define ROW (WINDOW_BASE + 0x60000)
#define VECTOR_BASE (WINDOW_BASE + 0x61000)
#define DIVIDEND 1000003
#define DIVISOR 97
#define SLED 64

// A marker, then SLED nops that give the halt request room to land
.macro corner name
    .globl dbgr_mark_\name
dbgr_mark_\name:
    addi s11, s11, 1
    .rept SLED
    nop
    .endr
.endm

    .text
    .globl main
main:
    mv s0, a0
    li t0, 8
    bgeu s0, t0, hammer

    // REGISTERS OF THE LOOP
    li s1, SYNC_BASE + 0x200
    slli t0, s0, 3
    add s1, s1, t0
    li s7, SYNC_BASE + 0x100
    slli t0, s0, 2
    add s7, s7, t0
    li s2, WORD_A
    li s3, WORD_B
    li s4, DIVIDEND
    li s5, DIVISOR
    li s8, 0
    li s9, 0
    li s10, 0
    li s11, 0

    // The scratchpad words the loop and the program buffers read, written
    // first because their check bits are undefined after power-up
    li t0, ROW
    addi t1, t0, 128
1:
    sw zero, 0(t0)
    addi t0, t0, 4
    bltu t0, t1, 1b
    li t0, VECTOR_BASE
    sw zero, 0(t0)
    sw zero, 4(t0)
    sw zero, 8(t0)
    fence
#ifdef __riscv_vector
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    vsetivli zero, 4, e32, m1, ta, ma
    la t0, dbgr_index
    vle32.v v4, (t0)
    li s6, VECTOR_BASE
#endif

    // Machine timer and software interrupts
    li t0, 0x88
    csrs mie, t0
    csrsi mstatus, 8

loop:
    corner trap
    .globl dbgr_ecall
dbgr_ecall:
    ecall

    corner trigger
    .globl dbgr_target
dbgr_target:
    addi s9, s9, 1

    corner loads
    .globl dbgr_load1
dbgr_load1:
    lw a4, 0(s2)
    .globl dbgr_load2
dbgr_load2:
    lw a5, 0(s3)
    add a6, a4, a5

    corner divide
    .globl dbgr_divide
dbgr_divide:
    div a7, s4, s5
    add a3, a7, s11

#ifdef __riscv_vector
    corner vector
    .globl dbgr_vector
dbgr_vector:
    vluxei32.v v8, (s6), v4
    addi a2, a2, 1
#endif

    li t0, STOP
    lw t0, 0(t0)
    beqz t0, loop

    csrci mstatus, 8
    li t0, DIVIDEND / DIVISOR
    li a0, 1
    bne a7, t0, 1f
    li a0, 0
1:
    ret

// LOAD HAMMER
hammer:
    li t1, HAMMER
    li t2, STOP
    sw zero, 0(t1)
1:
    lw t0, 0(t1)
    lw t0, 0(t1)
    lw t0, 0(t1)
    lw t0, 0(t1)
    lw t3, 0(t2)
    beqz t3, 1b
    li a0, 0
    ret

// TRAPS
// An ecall or the vector access fault is skipped. Interrupts clear their
// source and wait until mip shows it gone, so each is taken once.
    .balign 4
    .globl trap_entry
trap_entry:
    sw t0, -4(sp)
    sw t1, -8(sp)
    csrr t0, mcause
    bltz t0, 2f
    addi s10, s10, 1
    li t1, 11
    beq t0, t1, 1f
    li t1, 5
    bne t0, t1, trap_fail
#ifdef __riscv_vector
    csrw vstart, zero
#endif
1:
    csrr t0, mepc
    addi t0, t0, 4
    csrw mepc, t0
    j 6f
2:
    addi s8, s8, 1
    slli t0, t0, 1
    srli t0, t0, 1
    li t1, 7
    beq t0, t1, 4f
    li t1, 3
    bne t0, t1, trap_fail
    sw zero, 0(s7)
3:
    csrr t0, mip
    andi t0, t0, 0x8
    bnez t0, 3b
    j 6f
4:
    li t1, -1
    sw t1, 4(s1)
    sw t1, 0(s1)
5:
    csrr t0, mip
    andi t0, t0, 0x80
    bnez t0, 5b
6:
    lw t1, -8(sp)
    lw t0, -4(sp)
    mret

trap_fail:
    csrr a0, mcause
    andi a0, a0, 0xFF
    ori a0, a0, 0x100
    j tri_finish

    .data
    .balign 16
// Element 3 lands on the first word of the register block
dbgr_index:
    .word 0, 4, 8, 0x80000 - 0x61000
