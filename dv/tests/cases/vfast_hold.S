#include "tri_test.h"

// Retirement hold of a vector load that passes the fast check, in M mode with
// every PMP entry off and in U mode under one granting NAPOT entry. The hold is
// the extra time of "rdcycle; vle32.v; addi x4; rdcycle" over the same lines
// with vadd.vv in place of the load, the lowest of eight passes. vluxei32.v,
// which always waits for its element check, is measured the same way to show
// what a hold looks like. The figures are reported, and a fast-checked load
// must hold nothing.
#define AREA (WINDOW_BASE + 0x10000)
#define RESULT (WINDOW_BASE + 0x10800)
#define PASSES 8
#define PMP_NAPOT 0x18
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
// entry 0 the data area (4 KiB), entry 1 the code
#define PMP_USER ((PMP_NAPOT | PMP_R | PMP_X) << 8 | (PMP_NAPOT | PMP_R | PMP_W))

// One timed pass: \insn between two cycle reads, elapsed time into \out. The fetch stage
// holds one 32-byte line, and an instruction that crosses into the next line waits a cycle
// longer for it than one that starts there. Each pass therefore starts a line and stays in
// it (20 bytes), so every form is fetched alike.
.macro timed out, insn:vararg
    .balign 32
    rdcycle t5
    \insn
    addi t1, t1, 1
    addi t2, t2, 1
    addi t3, t3, 1
    addi t4, t4, 1
    rdcycle t6
    sub \out, t6, t5
.endm

// Lowest time of PASSES passes of each form into s1 (vadd.vv), s2 (vle32.v)
// and s3 (vluxei32.v)
.macro measure
    li s1, -1
    li s2, -1
    li s3, -1
    li s4, PASSES
1:
    timed a1, vadd.vv v12, v12, v12
    bgeu a1, s1, 2f
    mv s1, a1
2:
    timed a1, vle32.v v8, (s0)
    bgeu a1, s2, 3f
    mv s2, a1
3:
    timed a1, vluxei32.v v16, (s0), v4
    bgeu a1, s3, 4f
    mv s3, a1
4:
    addi s4, s4, -1
    bnez s4, 1b
.endm

    .text
    .globl main
main:
    addi sp, sp, -16
    sw ra, 0(sp)
    li t0, 0x200
    csrs mstatus, t0
    li t0, 1
    csrs mcounteren, t0
    csrw pmpcfg0, zero
    csrw pmpcfg1, zero
    li s0, AREA

    // Data and indices
    mv t1, s0
    li t2, 64
1:
    sw t1, 0(t1)
    addi t1, t1, 4
    addi t2, t2, -1
    bnez t2, 1b
    fence
    vsetivli zero, 8, e32, m2, ta, ma
    vid.v v4
    vsll.vi v4, v4, 2
    vmv.v.i v12, 0

    // M mode, PMP off
    measure
    li t0, RESULT
    sw s1, 0(t0)
    sw s2, 4(t0)
    sw s3, 8(t0)

    // U mode under entry 0
    li t0, (AREA >> 2) | 0x1FF
    csrw pmpaddr0, t0
    li t0, (0x80000000 >> 2) | 0x1FFFF
    csrw pmpaddr1, t0
    li t0, PMP_USER
    csrw pmpcfg0, t0
    li t0, 0x1800
    csrc mstatus, t0
    la t0, user
    csrw mepc, t0
    mret
user:
    measure
    li t0, RESULT
    sw s1, 12(t0)
    sw s2, 16(t0)
    sw s3, 20(t0)
    ecall

    .balign 4
back:
    // M mode again: report every hold, then check them
    csrw pmpcfg0, zero
    li s5, RESULT
    li s6, 6
5:
    lw t1, 0(s5)
    lw t2, 4(s5)
    lw t3, 8(s5)
    li a0, ACT_REPORT
    mv a1, s6
    sub a2, t2, t1            // hold of the fast-checked load
    call tb_request
    lw t1, 0(s5)
    lw t3, 8(s5)
    li a0, ACT_REPORT
    addi a1, s6, 1
    sub a2, t3, t1            // hold of the indexed load
    call tb_request
    addi s5, s5, 12
    addi s6, s6, 2
    li t0, 10
    bne s6, t0, 5b

    li s5, RESULT
    li s7, 0
6:
    lw t1, 0(s5)
    lw t2, 4(s5)
    lw t3, 8(s5)
    sub s8, t2, t1
    sub s9, t3, t1
    bgtz s8, 7f
    blez s9, 8f
    addi s5, s5, 12
    addi s7, s7, 1
    li t0, 2
    bne s7, t0, 6b
    li a0, 0
    j 9f
7:
    addi a0, s7, 1            // 1 M mode, 2 U mode: the fast-checked load held retirement
    j 9f
8:
    addi a0, s7, 3            // 3 M mode, 4 U mode: no hold seen even for the indexed load
9:
    lw ra, 0(sp)
    addi sp, sp, 16
    ret

// The ecall from U mode returns to M mode at back
    .balign 4
    .globl trap_entry
trap_entry:
    csrr t0, mcause
    li t1, 8
    bne t0, t1, 1f
    la t0, back
    csrw mepc, t0
    li t0, 0x1800
    csrs mstatus, t0
    mret
1:
    csrr t0, mhartid
    slli t0, t0, 2
    csrr t1, mepc
    li t2, MBOX_VALUE
    add t2, t2, t0
    sw t1, 0(t2)
    csrr t1, mcause
    andi t3, t1, 0xFF
    li t1, MBOX_TRAP
    or t3, t3, t1
    fence
    li t2, MBOX_STATUS
    add t2, t2, t0
    sw t3, 0(t2)
2:
    wfi
    j 2b
