#include "tri_test.h"

// Vector work with vl 5 that the debugger interrupts at pbvec_halt to run a
// program-buffer load that faults at element 2. The program then goes on as
// if nothing had happened and is compared with Spike, vector registers, vl
// and vstart included.
#define SRC (WINDOW_BASE + 0x23000)
#define DST (WINDOW_BASE + 0x23100)

    .text
    .globl main
main:
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0

    // FILL, word k of SRC holds 0x100 + 3k
    li t1, SRC
    li t2, 0x100
    li t3, 16
1:
    sw t2, 0(t1)
    addi t1, t1, 4
    addi t2, t2, 3
    addi t3, t3, -1
    bnez t3, 1b

    vsetivli t0, 5, e32, m2, ta, ma
    li a0, SRC
    li a1, DST
    vle32.v v8, (a0)
    .globl pbvec_halt
pbvec_halt:
    vadd.vv v10, v8, v8
    vse32.v v10, (a1)
    csrr s0, vl
    csrr s1, vstart
    csrr s2, vtype
    addi a2, a0, 8
    vle32.v v12, (a2)
    vsub.vv v14, v12, v8
    addi a3, a1, 0x40
    vse32.v v14, (a3)
    li t1, 8
    vlse32.v v16, (a0), t1
    vredsum.vs v18, v16, v8
    vmv.x.s s3, v18
    vle32.v v20, (a1)
    vmv.x.s s4, v20
    li a0, 0
    j tri_finish
