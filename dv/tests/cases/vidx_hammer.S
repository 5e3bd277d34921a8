#include "tri_test.h"

// Hart 1 times vector accesses that are checked element by element, each followed by an
// unrelated scalar access, first with the other harts parked at barrier 0 and then while they
// hammer bank 5 with pairs of loads. Forms 1 to 6 cover rows 0 to 31 of bank 5 and the scalar
// access goes to bank 2 or 3, so it overlaps no element. Forms 7 to 11 begin with a vsse32.v of
// rows 32 to 63 of bank 5, which passes the fast check, and put the element-checked accesses
// behind it into idle banks. Forms 12 to 17 begin with a vlse32.v of rows 32 to 63 of bank 5,
// which passes the fast check. In forms 12 to 16 an instruction on the loaded registers holds
// the next one at issue, and a vsuxei32.v of rows 0 to 31 of bank 6 waits behind both in
// tri_vec's queue. Each figure is t1 - t0 of
//   fence; csrr t0, mcycle; <vector instructions>; <scalar access>; [add]; csrr t1, mcycle
// and the hammered worst of forms 1 to 4, 7, 10 to 16 and 18 must stay within the idle worst
// plus the 40-cycle load bound, that of forms 5, 6, 8 and 9 within the idle worst plus
// FIRST_SLACK. Form 17 is measured against no bound:
//   1: vsuxei32.v then lw and a dependent add
//   2: vluxei32.v then sw
//   3: vluxei32.v then amoadd.w and a dependent add
//   4: vsse32.v with rows 0 to 15 under a locked PMP entry, so that it fails the fast check,
//      then lw and add
//   5: vsuxei32.v whose element 20 lies outside the window, to the trap handler's mcycle. The
//      trap is taken at the check's report, while elements 0 to 19 may still be in flight
//   6: vle32ff.v of row 0, one word of which lies in bank 5, then lw and add. Its clean report
//      releases the load, although the vle32ff.v itself ends later
//   7: vsse32.v, then vsuxei32.v of rows 0 to 31 of bank 6 in the second 16 KiB of the
//      scratchpad, then lw and add
//   8: vsse32.v, then vsuxei32.v into bank 6 faulting at element 20, to the trap handler's
//      mcycle
//   9: vsse32.v, then vle32ff.v of the last eight scratchpad words, which the register block
//      behind them trims to vl 8, then csrr of vl
//  10: vsse32.v, then a vle32.v of eight words in banks 8 to 15, which passes the fast check,
//      then vsuxei32.v of rows 0 to 31 of bank 6, then lw and add
//  11: vsse32.v, then vsuxei32.v of rows 0 to 31 of bank 6 and vsuxei32.v of rows 0 to 31 of
//      bank 7, then lw of row 40 of bank 6, which neither store writes, and add. The same
//      sequence follows untimed with lw of row 5 of bank 6, which must return the first
//      store's element 5
//  12: vlse32.v, vadd.vv on the loaded rows, vadd.vi waiting for the ALU, then vsuxei32.v, lw
//      and add
//  13: vlse32.v, four chained vmul.vx, the last three waiting for the multiply-divide
//      sequencer, then vsuxei32.v, lw and add
//  14: vlse32.v, vslideup.vi and vslidedown.vi of the loaded rows, the second waiting for the
//      permutation unit, then vsuxei32.v, lw and add
//  15: form 12 with sw to a word of bank 3 in place of lw and add
//  16: form 12 with four vadd.vi, which wait in tri_vec's queue and hold every dispatch
//      credit of the core
//  17: four vlse32.v, so that the vsuxei32.v is the fifth pending vector memory instruction
//      and waits in execute until the first load is done, then lw and add
//  18: vlse32.v of rows 0 to 31 of bank 6, of rows 32 to 63 of bank 5 and of bank 6 again,
//      vsuxei32.v into bank 6 and vsuxei32.v into bank 7, which enters once the first load is
//      done, then lw and add
// Hart 1 reports both figures of every form (ACT_REPORT 20 to 55) and checks the loaded
// values, the gathered rows, the counter, vl and element 5 after the untrimmed vle32ff.v, vl
// and element 7 after the trimmed one, vstart, mtval and mepc at both traps, the words of the
// vle32.v, the strided loads and what was computed from them, the stored word, and the rows
// every store wrote.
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
#define HIGH_ROWS (BANKX + 128 * 32)
#define BANKY (WINDOW_BASE + 0x4000 + 0x18)
#define FORM_DELTA 0x100
#define TRIM_LENGTH 8
#define TRIM_BASE (WINDOW_BASE + 0x80000 - 4 * TRIM_LENGTH)
#define TRIM_VALUE 0x0FF00000
#define UNIT_LENGTH 8
#define UNIT_WORDS (WINDOW_BASE + 128 * 1000 + 4 * 8)
#define UNIT_VALUE 0x0DD00000
#define BANKZ (WINDOW_BASE + 0x4000 + 0x1C)
#define BANKZ_DELTA 0x800
#define SPARE_WORD (BANKY + 128 * 40)
#define SPARE_VALUE 0x5AFE0006
#define SHARED_ROW 5
#define MUL_FACTOR 3
#define FRAME 112
#define IDLE(form) (4 * ((form) - 1))
#define WORST(form) (IDLE(19) + 4 * ((form) - 10))

// Keeps the larger of a figure and a running worst
.macro worst reg, value
    bgeu \reg, \value, 1f
    mv \reg, \value
1:
.endm

// Keeps the larger of a figure and the running worst in a stack slot
.macro worst_slot slot, value
    lw t2, \slot(sp)
    bgeu t2, \value, 1f
    sw \value, \slot(sp)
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

// Reports the idle worst of a form from its stack slot, then the hammered worst
.macro report_pair code, form, hammered
    lw s1, IDLE(\form)(sp)
    report \code, s1
    report \code + 1, \hammered
.endm

// Sets s3 to code if the hammered worst exceeds the idle worst plus the slack
.macro bound code, form, hammered, slack=LOAD_BOUND
    lw t0, IDLE(\form)(sp)
    addi t0, t0, \slack
    bgeu t0, \hammered, 1f
    bnez s3, 1f
    li s3, \code
1:
.endm

// Fails with code unless count rows from t3 on hold t4, t4 + 1 and so on
.macro check_rows code, count
    li t5, \count
    li a0, \code
1:
    lw a1, 0(t3)
    bne a1, t4, fail
    addi t3, t3, 128
    addi t4, t4, 1
    addi t5, t5, -1
    bnez t5, 1b
.endm

// Fails with code unless every element of v0 is zero
.macro check_zero code
    vredor.vs v0, v0, v0
    vmv.x.s t2, v0
    li a0, \code
    bnez t2, fail
.endm

// Fails with code unless v24 holds the strided rows as the last vsse32.v left them, which is
// v16 less steps times FORM_DELTA
.macro check_high_rows code, steps
    vsub.vv v0, v16, v24
    li t2, \steps * FORM_DELTA
    vsub.vx v0, v0, t2
    check_zero \code
.endm

// Sets t2 to element index of v0, through v8
.macro element index
    vslidedown.vi v8, v0, \index
    vmv.x.s t2, v8
.endm

// Rebuilds the indices in v8
.macro indices
    vid.v v8
    vsll.vi v8, v8, 7
.endm

// Fails with code or code + 1 unless the strided rows and the rows of bank 6 hold v16
// Adds FORM_DELTA to every element of v16, the data of the next form
.macro next_data
    li t2, FORM_DELTA
    vadd.vx v16, v16, t2
.endm

// Ends a timed form with lw of LOAD_WORD and a dependent add, keeps the figure in slot and
// fails with code unless the load returned LOAD_VALUE
.macro load_after slot, code
    lw a1, 0(s2)
    add a2, a1, a1
    csrr t1, mcycle
    sub t1, t1, t0
    worst_slot \slot, t1
    li t2, LOAD_VALUE
    li a0, \code
    bne a1, t2, fail
.endm

// Fails with code unless rows 0 to 31 of bank 6 hold v16
.macro check_bank6 code
    vmv.x.s t4, v16
    mv t3, gp
    check_rows \code, 32
.endm

.macro check_pair code
    vmv.x.s t4, v16
    mv t3, tp
    check_rows \code, 32
    vmv.x.s t4, v16
    mv t3, gp
    check_rows \code + 1, 32
.endm

// Fails with code to code + 2 unless the strided rows and the rows of bank 6 hold v16 and those
// of bank 7 hold v0
.macro check_three code
    check_pair \code
    vmv.x.s t4, v0
    li t3, BANKZ
    check_rows \code + 2, 32
.endm

    .text
    .globl main
main:
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    li t0, 1
    bne a0, t0, hammer

    // SETUP
    addi sp, sp, -FRAME
    .irp form, 10, 11, 12, 13, 14, 15, 16, 17, 18
    sw zero, WORST(\form)(sp)
    .endr
    li a4, BANKX
    li tp, HIGH_ROWS
    li gp, BANKY
    li a6, TRIM_BASE
    li s2, LOAD_WORD
    addi s1, s2, 128
    li t0, 32
    vsetvli zero, t0, e32, m8, ta, ma
    vid.v v8
    vsll.vi v8, v8, 7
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
    .irp reg, s4, s5, s6, s7, s8, a7, s9, s10, s11
    li \reg, 0
    .endr
    .irp form, 10, 11, 12, 13, 14, 15, 16, 17, 18
    sw zero, WORST(\form)(sp)
    .endr
2:
    addi s0, s0, 1
    call round
    li t0, IDLE_ROUNDS
    bltu s0, t0, 2b
    sw s4, IDLE(1)(sp)
    sw s5, IDLE(2)(sp)
    sw s6, IDLE(3)(sp)
    sw s7, IDLE(4)(sp)
    sw s8, IDLE(5)(sp)
    sw a7, IDLE(6)(sp)
    sw s9, IDLE(7)(sp)
    sw s10, IDLE(8)(sp)
    sw s11, IDLE(9)(sp)
    .irp form, 10, 11, 12, 13, 14, 15, 16, 17, 18
    lw t0, WORST(\form)(sp)
    sw t0, IDLE(\form)(sp)
    sw zero, WORST(\form)(sp)
    .endr
    .irp reg, s4, s5, s6, s7, s8, a7, s9, s10, s11
    li \reg, 0
    .endr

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
    mv s2, a7
    report_pair 20, 1, s4
    report_pair 22, 2, s5
    report_pair 24, 3, s6
    report_pair 26, 4, s7
    report_pair 28, 5, s8
    report_pair 30, 6, s2
    report_pair 32, 7, s9
    report_pair 34, 8, s10
    report_pair 36, 9, s11
    lw s0, WORST(10)(sp)
    report_pair 38, 10, s0
    lw s0, WORST(11)(sp)
    report_pair 40, 11, s0
    lw s0, WORST(12)(sp)
    report_pair 42, 12, s0
    lw s0, WORST(13)(sp)
    report_pair 44, 13, s0
    lw s0, WORST(14)(sp)
    report_pair 46, 14, s0
    lw s0, WORST(15)(sp)
    report_pair 48, 15, s0
    lw s0, WORST(16)(sp)
    report_pair 50, 16, s0
    lw s0, WORST(17)(sp)
    report_pair 52, 17, s0
    lw s0, WORST(18)(sp)
    report_pair 54, 18, s0
    li s3, 0
    bound 0x11, 1, s4
    bound 0x12, 2, s5
    bound 0x13, 3, s6
    bound 0x14, 4, s7
    bound 0x15, 6, s2, FIRST_SLACK
    bound 0x16, 5, s8, FIRST_SLACK
    bound 0x17, 7, s9
    bound 0x18, 8, s10, FIRST_SLACK
    bound 0x19, 9, s11, FIRST_SLACK
    lw s0, WORST(10)(sp)
    bound 0x1A, 10, s0
    lw s0, WORST(11)(sp)
    bound 0x1B, 11, s0
    lw s0, WORST(12)(sp)
    bound 0x1C, 12, s0
    lw s0, WORST(13)(sp)
    bound 0x1D, 13, s0
    lw s0, WORST(14)(sp)
    bound 0x1E, 14, s0
    lw s0, WORST(15)(sp)
    bound 0x1F, 15, s0
    lw s0, WORST(16)(sp)
    bound 0x20, 16, s0
    lw s0, WORST(18)(sp)
    bound 0x21, 18, s0
    mv a0, s3
    j tri_finish

// One round of the eighteen forms with round number s0. The worsts of forms 1 to 9 are s4 to
// s8, a7 and s9 to s11, those of forms 10 to 18 are in their stack slots.
round:
    // indices with element 20 outside the window, rebuilt because forms 12 to 18 load v24
    li t0, 128 * FAULT_ELEMENT
    vmseq.vx v0, v8, t0
    li t0, FAULT_INDEX
    vmerge.vxm v24, v8, t0, v0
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

    // strided store, indexed store to bank 6, then a load of another bank
    vid.v v16
    li t2, ROW_BASE + FORM_DELTA
    slli t3, s0, 12
    add t2, t2, t3
    vadd.vx v16, v16, t2
    fence
    csrr t0, mcycle
    vsse32.v v16, (tp), a5
    vsuxei32.v v16, (gp), v8
    lw a1, 0(s2)
    add a2, a1, a1
    csrr t1, mcycle
    sub t1, t1, t0
    worst s9, t1
    li t2, LOAD_VALUE
    li a0, 0x51
    bne a1, t2, fail
    check_pair 0x52

    // strided store, then an indexed store to bank 6 faulting at element 20
    next_data
    li s3, 0
    fence
    csrr t0, mcycle
    vsse32.v v16, (tp), a5
second_fault_access:
    vsuxei32.v v16, (gp), v24
    li a0, 0x54
    j fail
second_fault_back:
    sub t1, t1, t0
    worst s10, t1
    li a0, 0x55
    beqz s3, fail

    // rows 0 to 19 of bank 6 hold this form's data, rows 20 to 31 that of the form before
    vmv.x.s t4, v16
    mv t3, tp
    check_rows 0x56, 32
    vmv.x.s t4, v16
    mv t3, gp
    check_rows 0x57, FAULT_ELEMENT
    addi t4, t4, -FORM_DELTA
    check_rows 0x58, 32 - FAULT_ELEMENT

    // strided store, then a fault-only-first load trimmed by the register block
    next_data
    fence
    csrr t0, mcycle
    vsse32.v v16, (tp), a5
    vle32ff.v v0, (a6)
    csrr t3, vl
    csrr t1, mcycle
    sub t1, t1, t0
    worst s11, t1
    li t4, TRIM_LENGTH
    li a0, 0x59
    bne t3, t4, fail
    vsetivli zero, 4, e32, m1, ta, ma
    vslidedown.vi v2, v1, 3
    vmv.x.s t3, v2
    li t4, 32
    vsetvli zero, t4, e32, m8, ta, ma
    li t4, TRIM_VALUE + TRIM_LENGTH - 1
    li a0, 0x5A
    bne t3, t4, fail
    vmv.x.s t4, v16
    mv t3, tp
    check_rows 0x5B, 32

    // strided store, unit-stride load of banks 8 to 15, indexed store to bank 6, then a load
    next_data
    li t3, UNIT_WORDS
    li t4, 32
    fence
    csrr t0, mcycle
    vsse32.v v16, (tp), a5
    vsetivli zero, UNIT_LENGTH, e32, m2, ta, ma
    vle32.v v2, (t3)
    vsetvli zero, t4, e32, m8, ta, ma
    vsuxei32.v v16, (gp), v8
    load_after WORST(10), 0x61

    // words of the unit-stride load, then the rows of both stores
    vsetivli zero, UNIT_LENGTH, e32, m2, ta, ma
    vid.v v4
    li t2, UNIT_VALUE
    vadd.vx v4, v4, t2
    vxor.vv v4, v4, v2
    vredor.vs v4, v4, v4
    vmv.x.s t2, v4
    li t4, 32
    vsetvli zero, t4, e32, m8, ta, ma
    li a0, 0x62
    bnez t2, fail
    check_pair 0x63

    // strided store, indexed stores to banks 6 and 7, then a load of bank 6 that neither writes
    next_data
    li t2, BANKZ_DELTA
    vadd.vx v0, v16, t2
    li t3, BANKZ
    li t4, SPARE_WORD
    fence
    csrr t0, mcycle
    vsse32.v v16, (tp), a5
    vsuxei32.v v16, (gp), v8
    vsuxei32.v v0, (t3), v8
    lw a1, 0(t4)
    add a2, a1, a1
    csrr t1, mcycle
    sub t1, t1, t0
    worst_slot WORST(11), t1
    li t2, SPARE_VALUE
    li a0, 0x65
    bne a1, t2, fail
    check_three 0x67

    // the same with a load of row 5 of bank 6, which has to wait for the first indexed store
    next_data
    li t2, BANKZ_DELTA
    vadd.vx v0, v16, t2
    li t3, BANKZ
    fence
    vsse32.v v16, (tp), a5
    vsuxei32.v v16, (gp), v8
    vsuxei32.v v0, (t3), v8
    lw a1, 128 * SHARED_ROW(gp)
    vmv.x.s t2, v16
    addi t2, t2, SHARED_ROW
    li a0, 0x66
    bne a1, t2, fail
    check_three 0x6A

    // strided load of bank 5, two additions on it, indexed store to bank 6, then a load
    next_data
    fence
    csrr t0, mcycle
    vlse32.v v24, (tp), a5
    vadd.vv v0, v24, v24
    vadd.vi v0, v0, 1
    vsuxei32.v v16, (gp), v8
    load_after WORST(12), 0x71

    // v0 is twice v24 plus one
    vsub.vv v0, v0, v24
    vsub.vv v0, v0, v24
    vadd.vi v0, v0, -1
    check_zero 0x72
    check_high_rows 0x73, 1
    check_bank6 0x74

    // the same with multiplies on the load, the second waiting for the first to leave the
    // sequencer
    next_data
    li t4, MUL_FACTOR
    fence
    csrr t0, mcycle
    vlse32.v v24, (tp), a5
    vmul.vx v0, v24, t4
    vmul.vx v0, v0, t4
    vmul.vx v0, v0, t4
    vmul.vx v0, v0, t4
    vsuxei32.v v16, (gp), v8
    load_after WORST(13), 0x75

    // v0 is 81 times v24
    vsll.vi v8, v24, 6
    vsub.vv v0, v0, v8
    vsll.vi v8, v24, 4
    vsub.vv v0, v0, v8
    vsub.vv v0, v0, v24
    check_zero 0x76
    indices
    check_high_rows 0x77, 2
    check_bank6 0x78

    // the same with two slides of the load, the second waiting for the permutation unit
    next_data
    fence
    csrr t0, mcycle
    vlse32.v v24, (tp), a5
    vslideup.vi v0, v24, 1
    vslidedown.vi v0, v24, 1
    vsuxei32.v v16, (gp), v8
    load_after WORST(14), 0x79

    // v0 holds strided rows 1 to 31 and zero
    vmv.x.s t3, v16
    li t2, 3 * FORM_DELTA
    sub t3, t3, t2
    vmv.x.s t2, v0
    addi t4, t3, 1
    li a0, 0x7A
    bne t2, t4, fail
    element 30
    addi t4, t3, 31
    li a0, 0x7B
    bne t2, t4, fail
    element 31
    li a0, 0x7C
    bnez t2, fail
    indices
    check_high_rows 0x7D, 3
    check_bank6 0x7E

    // form 12 with a store to a word of bank 3 in place of the load
    next_data
    fence
    csrr t0, mcycle
    vlse32.v v24, (tp), a5
    vadd.vv v0, v24, v24
    vadd.vi v0, v0, 1
    vsuxei32.v v16, (gp), v8
    sw s0, 4(s1)
    csrr t1, mcycle
    sub t1, t1, t0
    worst_slot WORST(15), t1
    lw a1, 4(s1)
    li a0, 0x81
    bne a1, s0, fail

    // v0 is twice v24 plus one
    vsub.vv v0, v0, v24
    vsub.vv v0, v0, v24
    vadd.vi v0, v0, -1
    check_zero 0x82
    check_high_rows 0x83, 4
    check_bank6 0x84

    // form 12 with three more additions, so that four wait in tri_vec's queue and hold every
    // dispatch credit of the core
    next_data
    fence
    csrr t0, mcycle
    vlse32.v v24, (tp), a5
    vadd.vv v0, v24, v24
    vadd.vi v0, v0, 1
    vadd.vi v0, v0, 1
    vadd.vi v0, v0, 1
    vadd.vi v0, v0, 1
    vsuxei32.v v16, (gp), v8
    load_after WORST(16), 0x85

    // v0 is twice v24 plus four
    vsub.vv v0, v0, v24
    vsub.vv v0, v0, v24
    vadd.vi v0, v0, -4
    check_zero 0x86
    check_high_rows 0x87, 5
    check_bank6 0x88

    // four strided loads of bank 5, so that the indexed store is the fifth pending memory
    // instruction and waits in execute until the first load is done. This form has no bound.
    next_data
    fence
    csrr t0, mcycle
    vlse32.v v24, (tp), a5
    vlse32.v v24, (tp), a5
    vlse32.v v24, (tp), a5
    vlse32.v v24, (tp), a5
    vsuxei32.v v16, (gp), v8
    load_after WORST(17), 0x89
    check_high_rows 0x8A, 6
    check_bank6 0x8B

    // strided loads of bank 6, of bank 5 and of bank 6 again and an indexed store to bank 6
    // fill the four pending entries, and an indexed store to bank 7 takes the first load's
    // entry once that load is done, while the load of bank 5 still waits for its grants
    next_data
    li t3, BANKZ
    fence
    csrr t0, mcycle
    vlse32.v v24, (gp), a5
    vlse32.v v24, (tp), a5
    vlse32.v v24, (gp), a5
    vsuxei32.v v16, (gp), v8
    vsuxei32.v v16, (t3), v8
    load_after WORST(18), 0x8C

    // v24 holds the rows of bank 6 before this form's store
    check_high_rows 0x8D, 1
    check_bank6 0x8E
    vmv.x.s t4, v16
    li t3, BANKZ
    check_rows 0x8F, 32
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
// The expected traps set s3 and return past the faulting store with vstart cleared. Any
// other trap ends the run with 0x100 plus its cause.
    .balign 4
    .globl trap_entry
trap_entry:
    csrr t1, mcycle
    csrr a0, mcause
    li t2, 7
    bne a0, t2, 3f
    csrr t2, mepc
    la t3, fault_access
    beq t2, t3, 1f
    la t3, second_fault_access
    li a0, 0x41
    bne t2, t3, fail
    li t2, BANKY + FAULT_INDEX
    la t3, second_fault_back
    j 2f
1:
    li t2, BANKX + FAULT_INDEX
    la t3, fault_back
2:
    csrw mepc, t3
    csrr t3, mtval
    li a0, 0x43
    bne t3, t2, fail
    csrr t2, vstart
    li t3, FAULT_ELEMENT
    li a0, 0x42
    bne t2, t3, fail
    csrw vstart, zero
    li s3, 1
    mret
3:
    addi a0, a0, 0x100
    j tri_finish
