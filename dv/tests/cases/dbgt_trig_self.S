#include "tri_test.h"

// The hart programs its own action-0 triggers and is compared with Spike
// commit by commit, so the trap handler reads mcause, mtval, mepc and tcontrol
// into registers. Only what Spike and the specification agree on is used:
// tinfo is not read, and the vector accesses stay outside every data range
// because Spike matches vector element addresses and the cluster does not.
// Every trigger target is a 4-byte instruction, which the handler skips.
#define AREA (WINDOW_BASE + 0x22000)
#define VEC_AREA (AREA + 0x400)

#define MC6 (6 << 28)
#define CHAIN (1 << 11)
#define NAPOT (1 << 7)
#define GE (2 << 7)
#define LT (3 << 7)
#define MODE_M (1 << 6)
#define MODE_U (1 << 3)
#define EXECUTE (1 << 2)
#define STORE (1 << 1)
#define LOAD (1 << 0)
#define MTE 8

    .text
    .globl main
main:
    la t0, ts_trap
    csrw mtvec, t0
    li s10, 0
    li s11, AREA

    // FILL, word at offset o of the area holds 0x6000_0000 | o
    li t1, AREA
    li t2, 0x60000000
    li t3, 0x140
1:
    sw t2, 0(t1)
    addi t1, t1, 4
    addi t2, t2, 4
    addi t3, t3, -1
    bnez t3, 1b
    fence

    .option push
    .option norvc

    // EXECUTE, fires only with mte set
    li s0, 0
    csrw tselect, zero
    la t0, ts_exec_off
    csrw tdata2, t0
    li t0, MC6 | MODE_M | EXECUTE
    csrw tdata1, t0
    csrr a1, tdata1
    csrw tcontrol, zero
ts_exec_off:
    addi s0, s0, 1
    la t0, ts_exec_on
    csrw tdata2, t0
    li t0, MTE
    csrw tcontrol, t0
ts_exec_on:
    addi s0, s0, 2
    csrr a2, tcontrol
    csrr a3, tdata1
    csrw tdata1, zero
    csrr a4, tdata1
    li t0, 3
    csrw tselect, t0
    li t0, 9
    csrw tselect, t0
    csrr a5, tselect
    csrw tselect, zero

    // LOAD NAPOT over AREA + 0x100 to 0x11F
    li t0, AREA + 0x100 + 0xF
    csrw tdata2, t0
    li t0, MC6 | NAPOT | MODE_M | LOAD
    csrw tdata1, t0
    lw s1, 0xFC(s11)
    lw s1, 0x120(s11)
    sw s1, 0x110(s11)
    lw s1, 0x11C(s11)
    li s2, 1
    addi t1, s11, 0x104
    amoadd.w s3, s2, (t1)
    addi t1, s11, 0x108
    lr.w s4, (t1)
    lh s5, 0x111(s11)
    csrr a6, tdata1

    // EXECUTE AND LOAD on one instruction: the execute match is taken
    li t0, 1
    csrw tselect, t0
    la t0, ts_both
    csrw tdata2, t0
    li t0, MC6 | MODE_M | EXECUTE
    csrw tdata1, t0
ts_both:
    lw s6, 0x100(s11)
    csrw tdata1, zero
    csrw tselect, zero
    csrw tdata1, zero

    // STORE RANGE, chained greater-or-equal and less-than
    li t0, 2
    csrw tselect, t0
    addi t0, s11, 0x200
    csrw tdata2, t0
    li t0, MC6 | CHAIN | GE | MODE_M | STORE
    csrw tdata1, t0
    li t0, 3
    csrw tselect, t0
    addi t0, s11, 0x220
    csrw tdata2, t0
    li t0, MC6 | LT | MODE_M | STORE
    csrw tdata1, t0
    li s7, 0x5A5A
    sw s7, 0x1FC(s11)
    sw s7, 0x220(s11)
    lw s8, 0x200(s11)
    sh s7, 0x21E(s11)
    addi t1, s11, 0x200
    amoswap.w s8, s7, (t1)
    addi t1, s11, 0x210
    lr.w s9, (t1)
    sc.w s9, s7, (t1)
    csrr a7, tdata1
    li t0, 2
    csrw tselect, t0
    csrr t2, tdata1

    // VECTOR, the execute match on the PC only, data outside the ranges
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    li t1, VEC_AREA
    vsetivli t0, 4, e32, m1, ta, ma
    vle32.v v1, (t1)
    addi t2, t1, 0x40
    vse32.v v1, (t2)
    li t0, 1
    csrw tselect, t0
    la t0, ts_vec
    csrw tdata2, t0
    li t0, MC6 | MODE_M | EXECUTE
    csrw tdata1, t0
ts_vec:
    vle32.v v2, (t2)
    vadd.vv v3, v1, v1
    addi t2, t1, 0x80
    vse32.v v3, (t2)
    csrw tdata1, zero
    li t0, 2
    csrw tselect, t0
    csrw tdata1, zero
    li t0, 3
    csrw tselect, t0
    csrw tdata1, zero

    // USER MODE, with mte clear
    csrw tcontrol, zero
    csrw tselect, zero
    addi t0, s11, 0x300
    csrw tdata2, t0
    li t0, MC6 | MODE_U | LOAD
    csrw tdata1, t0
    li t0, 1
    csrw tselect, t0
    addi t0, s11, 0x304
    csrw tdata2, t0
    li t0, MC6 | MODE_M | LOAD
    csrw tdata1, t0
    li t0, 0x1FFFFFFF
    csrw pmpaddr0, t0
    li t0, 0x1F
    csrw pmpcfg0, t0
    li t0, 0x1800
    csrc mstatus, t0
    la t0, ts_user
    csrw mepc, t0
    mret
ts_user:
    lw s1, 0x300(s11)
    lw s2, 0x304(s11)
    lw s3, 0x308(s11)
    ecall
ts_back:
    csrr a1, tcontrol
    csrw tdata1, zero
    csrw tselect, zero
    csrr a2, tdata1
    csrw tdata1, zero
    .option pop

    // Traps: ts_exec_on, three loads, the misaligned load, ts_both, three
    // stores, ts_vec, the user load and the ecall
    li a0, 12
    sub a0, s10, a0
    j tri_finish

    .balign 4
ts_trap:
    csrr t3, mcause
    csrr t4, mtval
    csrr t5, mepc
    csrr t6, tcontrol
    addi s10, s10, 1
    li t0, 8
    bne t3, t0, 1f
    li t0, 0x1800
    csrs mstatus, t0
    la t5, ts_back
    csrw mepc, t5
    mret
1:
    addi t5, t5, 4
    csrw mepc, t5
    mret
