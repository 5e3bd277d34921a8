#include "tri_test.h"

// Accesses for the debugger's action-1 triggers. Each labelled instruction is
// where the testbench expects a halt, and the accesses just outside each range
// must run on. The vector copy lies inside the load and store ranges of the
// vector step and must not match. The last pair of loads runs in U mode. The
// results are checked here once the debugger lets every access through.
#define AREA (WINDOW_BASE + 0x21000)
#define LOAD_WORD (AREA + 0x000)
#define STORE_WORD (AREA + 0x010)
#define AMO_WORD (AREA + 0x020)
#define AMO_SWAP_WORD (AREA + 0x030)
#define NAPOT_AREA (AREA + 0x100)
#define RANGE_AREA (AREA + 0x200)
#define VEC_AREA (AREA + 0x300)
#define USER_WORDS (AREA + 0x400)

    .text
    .globl main
main:
    la t0, trig_trap
    csrw mtvec, t0
    li s11, AREA

    // FILL, word at offset o of the area holds 0x5000_0000 | o
    li t1, AREA
    li t2, 0x50000000
    li t3, 0x120
1:
    sw t2, 0(t1)
    addi t1, t1, 4
    addi t2, t2, 4
    addi t3, t3, -1
    bnez t3, 1b
    fence

    li s0, 0
    li s1, 0
    li s2, 0x0C3
    li s3, 0
    li s4, 0x10
    li s5, 0
    li s6, 0x7777
    li s7, 0x0EE
    li t4, AMO_WORD
    li t5, AMO_SWAP_WORD
    .option push
    .option norvc
    .globl trig_exec
trig_exec:
    addi s0, zero, 5
    .globl trig_load
trig_load:
    lw s1, 0(s11)
    .globl trig_store
trig_store:
    sw s2, STORE_WORD - AREA(s11)
    .globl trig_amo
trig_amo:
    amoadd.w s3, s4, (t4)
    .globl trig_amo_swap
trig_amo_swap:
    amoswap.w s7, s7, (t5)
    lw t0, NAPOT_AREA - AREA + 0x40(s11)
    lw t0, NAPOT_AREA - AREA - 4(s11)
    .globl trig_napot_load
trig_napot_load:
    lw s5, NAPOT_AREA - AREA + 0x24(s11)
    sw zero, RANGE_AREA - AREA - 4(s11)
    sw zero, RANGE_AREA - AREA + 0x40(s11)
    .globl trig_range_store
trig_range_store:
    sh s6, RANGE_AREA - AREA + 0x3E(s11)
    .option pop

    // VECTOR COPY inside the matched ranges
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    li t1, VEC_AREA
    vsetivli t0, 8, e32, m2, ta, ma
    vle32.v v2, (t1)
    addi t2, t1, 0x20
    vse32.v v2, (t2)
    .option push
    .option norvc
    .globl trig_after_vec
trig_after_vec:
    addi t0, zero, 0
    .option pop

    // USER MODE
    li t0, 0x1FFFFFFF
    csrw pmpaddr0, t0
    li t0, 0x1F
    csrw pmpcfg0, t0
    li t0, 0x1800
    csrc mstatus, t0
    la t0, user_code
    csrw mepc, t0
    mret

    // CHECKS
after_user:
    li a0, 1
    li t0, 5
    bne s0, t0, 9f
    li a0, 2
    li t0, 0x50000000
    bne s1, t0, 9f
    li a0, 3
    lw t1, STORE_WORD - AREA(s11)
    bne t1, s2, 9f
    li a0, 4
    li t0, 0x50000020
    bne s3, t0, 9f
    lw t1, AMO_WORD - AREA(s11)
    addi t0, t0, 0x10
    bne t1, t0, 9f
    li a0, 5
    li t0, 0x50000030
    bne s7, t0, 9f
    lw t1, AMO_SWAP_WORD - AREA(s11)
    li t0, 0x0EE
    bne t1, t0, 9f
    li a0, 6
    li t0, 0x50000124
    bne s5, t0, 9f
    li a0, 7
    lw t1, RANGE_AREA - AREA + 0x3C(s11)
    li t0, 0x7777023C
    bne t1, t0, 9f
    li a0, 8
    lw t1, VEC_AREA - AREA + 0x3C(s11)
    li t0, 0x5000031C
    bne t1, t0, 9f
    li a0, 9
    li t0, 0x50000404
    bne s8, t0, 9f
    li t0, 0x50000408
    bne s9, t0, 9f
    li a0, 0
9:
    j tri_finish

    .option push
    .option norvc
user_code:
    li t0, USER_WORDS
    lw s8, 4(t0)
    .globl trig_user_load
trig_user_load:
    lw s9, 8(t0)
    ecall
    .option pop

// The U-mode ecall goes on in M mode at after_user. Every other trap ends the
// test with its cause.
    .balign 4
trig_trap:
    csrr t0, mcause
    li t1, 8
    bne t0, t1, 1f
    li t0, 0x1800
    csrs mstatus, t0
    la t0, after_user
    csrw mepc, t0
    mret
1:
    j trap_entry
