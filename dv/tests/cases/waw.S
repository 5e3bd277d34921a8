#include "tri_test.h"

#define AREA (WINDOW_BASE + 0x2000)
#define LOCAL_VALUE 111
#define REMOTE_VALUE 222

// A remote load's late response must not overwrite a younger write of the
// same register, from a local load or from an ALU instruction.
    .text
    .globl main
main:
    srli s0, a0, 2            // own tile
    slli t0, a0, 7            // own row, 128 bytes per row
    li s1, AREA
    add s1, s1, t0
    slli t0, s0, 5            // first bank of the own tile
    add s2, s1, t0            // local word
    li t1, LOCAL_VALUE
    sw t1, 0(s2)
    li s4, 1
1:
    add t0, s0, s4            // another tile
    andi t0, t0, 3
    slli t0, t0, 5
    add s3, s1, t0            // remote word
    li t1, REMOTE_VALUE
    sw t1, 0(s3)
    fence

    // remote load, then local load to the same register
    lw a5, 0(s3)
    lw a5, 0(s2)
    mv t2, a5
    li t1, LOCAL_VALUE
    bne t2, t1, fail_local
    .rept 12
    nop
    .endr
    bne a5, t1, fail_local_late

    // remote load, then an ALU write of the same register
    lw a5, 0(s3)
    li a5, 1
    mv t2, a5
    li t1, 1
    bne t2, t1, fail_alu
    .rept 12
    nop
    .endr
    bne a5, t1, fail_alu_late

    // remote load, then a dependent use
    lw a5, 0(s3)
    addi t2, a5, 1
    li t1, REMOTE_VALUE + 1
    bne t2, t1, fail_raw

    addi s4, s4, 1
    li t0, 4
    blt s4, t0, 1b
    li a0, 0
    ret
fail_local:
    li a0, 1
    ret
fail_local_late:
    li a0, 2
    ret
fail_alu:
    li a0, 3
    ret
fail_alu_late:
    li a0, 4
    ret
fail_raw:
    li a0, 5
    ret
