#include "tri_test.h"

// Hart 1 times vector accesses that are checked element by element, each followed by an
// unrelated scalar access, first with the other harts parked at barrier 0 and then while they
// hammer bank 5 with pairs of loads. Every access covers rows 0 to 31 of bank 5 and the scalar
// access goes to bank 2 or 3, so it overlaps no element. Each figure is t1 - t0 of
//   fence; csrr t0, mcycle; <vector access>; <scalar access>; [add]; csrr t1, mcycle
// and the hammered worst of forms 1 to 4 must stay within the idle worst plus the 40-cycle load
// bound:
//   1: vsuxei32.v then lw and a dependent add
//   2: vluxei32.v then sw
//   3: vluxei32.v then amoadd.w and a dependent add
//   4: vsse32.v with rows 0 to 15 under a locked PMP entry, so that it fails the fast check,
//      then lw and add
//   5: vsuxei32.v whose element 20 lies outside the window, to the trap handler's mcycle,
//      reported without a bound, because the trap waits until elements 0 to 19 are performed
//      and so for the hammered bank's bulk grants
//   6: vle32ff.v of row 0, one word of which lies in bank 5, then lw and add. Its clean report
//      releases the load, so the hammered worst must stay within the idle worst plus
//      FIRST_SLACK cycles, although the vle32ff.v itself ends later.
// Hart 1 reports both figures of every form (ACT_REPORT 20 to 31) and checks the loaded
// values, the gathered rows, the counter, vl and element 5 after the vle32ff.v and, after the
// trap, vstart, mtval, mepc and rows 0 to 31 of bank 5.
#define BANKX (WINDOW_BASE + 0x14)
#define LOAD_WORD (WINDOW_BASE + 128 * 3000 + 8)
#define LOAD_VALUE 0x600DF00D
#define STOP (WINDOW_BASE + 0x50 + 128 * 2000)
#define ROW_BASE 0x5A000000
#define FAULT_DELTA 0x800
#define FAULT_ELEMENT 20
#define FAULT_INDEX 0x10000000
#define IDLE_ROUNDS 3
#define HAMMER_ROUNDS 4
#define HAMMER_DELAY 800
#define LOAD_BOUND 40
#define FIRST_SLACK 4
#define PMP_NAPOT_2K ((WINDOW_BASE >> 2) | 0xFF)
#define PMP_LOCKED_RWX 0x9F

// Keeps the larger of a figure and a running worst
.macro worst reg, value
    bgeu \reg, \value, 1f
    mv \reg, \value
1:
.endm

// Fails with code unless the gather into v0 matches v16
.macro check_gather code
    vxor.vv v0, v0, v16
    vredor.vs v0, v0, v0
    vmv.x.s t2, v0
    li a0, \code
    bnez t2, fail
.endm

// Reports a figure (ACT_REPORT code, value register)
.macro report code, value
    li a0, ACT_REPORT
    li a1, \code
    mv a2, \value
    call tb_request
.endm

// Sets s3 to code if the hammered worst exceeds the idle worst plus the slack
.macro bound code, idle, hammered, slack=LOAD_BOUND
    addi t0, \idle, \slack
    bgeu t0, \hammered, 1f
    bnez s3, 1f
    li s3, \code
1:
.endm

    .text
    .globl main
main:
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    li t0, 1
    bne a0, t0, hammer

    // SETUP
    li a4, BANKX
    li s2, LOAD_WORD
    addi s1, s2, 128
    li t0, 32
    vsetvli zero, t0, e32, m8, ta, ma
    vid.v v8
    vsll.vi v8, v8, 7
    li t0, 128 * FAULT_ELEMENT
    vmseq.vx v0, v8, t0
    li t0, FAULT_INDEX
    vmerge.vxm v24, v8, t0, v0
    li t0, PMP_NAPOT_2K
    csrw pmpaddr0, t0
    li t0, PMP_LOCKED_RWX
    csrw pmpcfg0, t0

    // PARKED HAMMER
    li t0, SYNC_BAR_STATUS(0)
    li t2, 0xFFFD
1:
    lw t1, 0(t0)
    slli t1, t1, 16
    srli t1, t1, 16
    bne t1, t2, 1b

    // IDLE ROUNDS (round 0 warms the caches)
    li s0, 0
    call round
    li s4, 0
    li s5, 0
    li s6, 0
    li s7, 0
    li s8, 0
    li a7, 0
2:
    addi s0, s0, 1
    call round
    li t0, IDLE_ROUNDS
    bltu s0, t0, 2b
    mv s9, s4
    mv s10, s5
    mv s11, s6
    mv gp, s7
    mv tp, s8
    mv a6, a7
    li a7, 0
    li s4, 0
    li s5, 0
    li s6, 0
    li s7, 0
    li s8, 0

    // HAMMERED ROUNDS
    li t0, SYNC_BAR_ARRIVE(0)
    sw zero, 0(t0)
    csrr t0, mcycle
3:
    csrr t1, mcycle
    sub t1, t1, t0
    li t2, HAMMER_DELAY
    bltu t1, t2, 3b
4:
    addi s0, s0, 1
    call round
    li t0, IDLE_ROUNDS + HAMMER_ROUNDS
    bltu s0, t0, 4b
    li t0, STOP
    li t1, 1
    sw t1, 0(t0)
    fence

    // REPORTS
    mv s1, a6
    mv s2, a7
    report 20, s9
    report 21, s4
    report 22, s10
    report 23, s5
    report 24, s11
    report 25, s6
    report 26, gp
    report 27, s7
    report 28, tp
    report 29, s8
    report 30, s1
    report 31, s2
    li s3, 0
    bound 0x11, s9, s4
    bound 0x12, s10, s5
    bound 0x13, s11, s6
    bound 0x14, gp, s7
    bound 0x15, s1, s2, FIRST_SLACK
    mv a0, s3
    j tri_finish

// One round of the five forms with round number s0; the worsts are s4 to s8
round:
    li t2, ROW_BASE
    slli t3, s0, 12
    add t2, t2, t3
    vid.v v16
    vadd.vx v16, v16, t2
    li a3, 1
    li a5, 128

    // indexed store, then a load of another bank
    fence
    csrr t0, mcycle
    vsuxei32.v v16, (a4), v8
    lw a1, 0(s2)
    add a2, a1, a1
    csrr t1, mcycle
    sub t1, t1, t0
    worst s4, t1
    li t2, LOAD_VALUE
    li a0, 0x21
    bne a1, t2, fail

    // indexed load, then a store to another bank
    fence
    csrr t0, mcycle
    vluxei32.v v0, (a4), v8
    sw s0, 4(s2)
    csrr t1, mcycle
    sub t1, t1, t0
    worst s5, t1
    check_gather 0x22

    // indexed load, then an AMO on another bank
    fence
    csrr t0, mcycle
    vluxei32.v v0, (a4), v8
    amoadd.w a1, a3, (s1)
    add a2, a1, a1
    csrr t1, mcycle
    sub t1, t1, t0
    worst s6, t1
    li a0, 0x23
    bne a1, s0, fail
    check_gather 0x24

    // strided store half under the locked entry, then a load of another bank
    fence
    csrr t0, mcycle
    vsse32.v v16, (a4), a5
    lw a1, 0(s2)
    add a2, a1, a1
    csrr t1, mcycle
    sub t1, t1, t0
    worst s7, t1
    li t2, LOAD_VALUE
    li a0, 0x25
    bne a1, t2, fail

    // fault-only-first load of row 0, then a load of another bank
    addi t3, a4, -0x14
    fence
    csrr t0, mcycle
    vle32ff.v v0, (t3)
    lw a1, 0(s2)
    add a2, a1, a1
    csrr t1, mcycle
    sub t1, t1, t0
    worst a7, t1
    li t2, LOAD_VALUE
    li a0, 0x29
    bne a1, t2, fail

    // no trim, and element 5 is row 0 of bank 5 from the strided store
    csrr t3, vl
    li t4, 32
    li a0, 0x2A
    bne t3, t4, fail
    vsetivli zero, 4, e32, m1, ta, ma
    vslidedown.vi v2, v1, 1
    vmv.x.s t3, v2
    vsetvli zero, t4, e32, m8, ta, ma
    li t2, ROW_BASE
    slli t5, s0, 12
    add t2, t2, t5
    li a0, 0x2B
    bne t3, t2, fail

    // indexed store faulting at element 20; the handler reads t1 and returns to fault_back
    li t2, FAULT_DELTA
    vadd.vx v16, v16, t2
    li s3, 0
    fence
    csrr t0, mcycle
fault_access:
    vsuxei32.v v16, (a4), v24
    li a0, 0x26
    j fail
fault_back:
    sub t1, t1, t0
    worst s8, t1
    li a0, 0x27
    beqz s3, fail

    // rows 0 to 19 hold the faulting store's data, rows 20 to 31 the strided store's
    li t2, ROW_BASE
    slli t3, s0, 12
    add t2, t2, t3
    mv t3, a4
    li t4, 0
5:
    lw a1, 0(t3)
    add t5, t2, t4
    li t6, FAULT_ELEMENT
    bgeu t4, t6, 6f
    li t6, FAULT_DELTA
    add t5, t5, t6
6:
    li a0, 0x28
    bne a1, t5, fail
    addi t3, t3, 128
    addi t4, t4, 1
    li t6, 32
    bltu t4, t6, 5b
    ret

// HAMMER (every hart but hart 1)
// Parks at barrier 0 until hart 1 arrives, then loads its two words of bank 5 in pairs and
// reads the stop word every eight pairs.
hammer:
    li s0, BANKX + 128 * 100
    slli t0, a0, 8
    add s0, s0, t0
    slli s6, a0, 1
    addi s6, s6, 1
    li s1, STOP
    li s3, SYNC_BAR_STATUS(0)
    li s4, SYNC_BAR_ARRIVE(0)
    lw s5, 0(s3)
    srli s5, s5, 16
    sw zero, 0(s4)
1:
    wfi
    lw t0, 0(s3)
    srli t0, t0, 16
    beq t0, s5, 1b
2:
    .rept 8
    lw a1, 0(s0)
    lw a2, 128(s0)
    add a3, a1, a2
    bne a3, s6, hammer_fail
    .endr
    lw t0, 0(s1)
    beqz t0, 2b
    li a0, 0
    j tri_finish
hammer_fail:
    li a0, 0x31
fail:
    j tri_finish

// FAULT HANDLER
// The expected trap sets s3 and returns past the faulting store with vstart cleared. Any
// other trap ends the run with 0x100 plus its cause.
    .balign 4
    .globl trap_entry
trap_entry:
    csrr t1, mcycle
    csrr a0, mcause
    li t2, 7
    bne a0, t2, 1f
    csrr t2, mepc
    la t3, fault_access
    li a0, 0x41
    bne t2, t3, fail
    csrr t2, vstart
    li t3, FAULT_ELEMENT
    li a0, 0x42
    bne t2, t3, fail
    csrr t2, mtval
    li t3, BANKX + FAULT_INDEX
    li a0, 0x43
    bne t2, t3, fail
    csrw vstart, zero
    la t2, fault_back
    csrw mepc, t2
    li s3, 1
    mret
1:
    addi a0, a0, 0x100
    j tri_finish
