#include "tri_test.h"

// Each hart records a few CSRs, loads every register with a known value and spins until the
// debugger moves its dpc to dump, which stores the registers and finishes. The testbench
// derives every expected value from this file's constants.
#define INFO (WINDOW_BASE + 0x6000)  // 64 bytes per hart
#define DUMP (WINDOW_BASE + 0x7000)  // 128 bytes per hart, x1 to x31 at 4 x n
#define INFO_MISA 0
#define INFO_MSTATUS 4
#define INFO_MTVEC 8
#define INFO_MHARTID 12
#define INFO_SPIN 16
#define INFO_DUMP 20
#define INFO_READY 24
#define READY 0x600D

    .text
    .globl main
main:
    // CSRS AS THE PROGRAM SEES THEM
    csrr t0, mhartid
    slli t0, t0, 6
    li t1, INFO
    add t1, t1, t0
    csrr t2, misa
    sw t2, INFO_MISA(t1)
    csrr t2, mstatus
    sw t2, INFO_MSTATUS(t1)
    csrr t2, mtvec
    sw t2, INFO_MTVEC(t1)
    csrr t2, mhartid
    sw t2, INFO_MHARTID(t1)
    la t2, spin
    sw t2, INFO_SPIN(t1)
    la t2, dump
    sw t2, INFO_DUMP(t1)
    fence
    li t2, READY
    sw t2, INFO_READY(t1)
    fence

    // KNOWN REGISTER VALUES
    .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
    li x\reg, 0x5A5A0000 + 0x101 * \reg
    .endr
spin:
    j spin

// x1 and x2 are kept in mscratch and mtval while the area's address is formed.
    .balign 4
dump:
    csrw mscratch, x1
    csrw mtval, x2
    csrr x1, mhartid
    slli x1, x1, 7
    li x2, DUMP
    add x1, x1, x2
    .irp reg, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
    sw x\reg, 4 * \reg(x1)
    .endr
    csrr x2, mscratch
    sw x2, 4(x1)
    csrr x2, mtval
    sw x2, 8(x1)
    fence

    // FINISH
    csrr t0, mhartid
    la sp, __stack_top
    slli t1, t0, 11
    sub sp, sp, t1
    li a0, 0
    j tri_finish
