#include "tri_test.h"

// ebreak and c.ebreak in M mode and then in U mode, each a halt for the
// debugger, which moves dpc past it. At the last U-mode halt the debugger
// clears ebreakm, so the M-mode ebreak that follows the return from U mode is
// a breakpoint exception again.
    .text
    .globl main
main:
    la t0, ebk_trap
    csrw mtvec, t0
    li s0, 0                  // breakpoint exceptions
    li s1, 0                  // ecalls from U mode
    li s2, 0

    .globl ebk_m
ebk_m:
    .option push
    .option norvc
    ebreak
    .option pop
    addi s2, s2, 1
    .globl ebk_mc
ebk_mc:
    c.ebreak
    addi s2, s2, 1

    // USER MODE
    li t0, 0x1FFFFFFF
    csrw pmpaddr0, t0
    li t0, 0x1F
    csrw pmpcfg0, t0
    li t0, 0x1800
    csrc mstatus, t0
    la t0, ebk_user
    csrw mepc, t0
    mret

after_user:
    .globl ebk_trap_m
ebk_trap_m:
    .option push
    .option norvc
    ebreak
    .option pop
    li a0, 1
    li t0, 1
    bne s0, t0, 9f
    li a0, 2
    bne s1, t0, 9f
    li a0, 3
    li t0, 4
    bne s2, t0, 9f
    li a0, 0
9:
    j tri_finish

ebk_user:
    .globl ebk_u
ebk_u:
    .option push
    .option norvc
    ebreak
    .option pop
    addi s2, s2, 1
    .globl ebk_uc
ebk_uc:
    c.ebreak
    addi s2, s2, 1
    ecall

// A breakpoint exception steps over its 4-byte ebreak, and the ecall from U
// mode goes on in M mode. Every other trap ends the test.
    .balign 4
ebk_trap:
    csrr t0, mcause
    li t1, 3
    bne t0, t1, 1f
    addi s0, s0, 1
    csrr t0, mepc
    addi t0, t0, 4
    csrw mepc, t0
    mret
1:
    li t1, 8
    bne t0, t1, 2f
    addi s1, s1, 1
    li t0, 0x1800
    csrs mstatus, t0
    la t0, after_user
    csrw mepc, t0
    mret
2:
    j trap_entry
