#include "tri_test.h"

// Accesses that end before their last element group, each followed at once by a writer and
// a reader of the groups they left unwritten. In user mode PMP entry 0 denies a 32-byte hole
// at AREA + 0x40, so an access across it is checked element by element and faults there. The
// handler opens the hole and resumes the access from vstart (a7 = 2), or skips it with vstart
// cleared (a7 = 3). An ecall with a7 = 1 closes the hole again and a7 = 0 leaves user mode.
#define AREA (WINDOW_BASE + 0x10000)
#define RESULT (WINDOW_BASE + 0x30000)
#define RESULT_SIZE 0x600
#define LOG (RESULT + RESULT_SIZE)
#define HOLE (AREA + 0x40)
#define PMP_NAPOT 0x18
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
// entry 0 the hole, entry 1 the window, entry 2 the code
#define PMP_CLOSED ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 16 | (PMP_NAPOT | PMP_R | PMP_W) << 8 | PMP_NAPOT)
#define PMP_OPEN (PMP_CLOSED | PMP_R | PMP_W)

#define CLOSE_HOLE li a7, 1; ecall
#define RESUME li a7, 2
#define SKIP li a7, 3

    .text
    .globl main
main:
    csrw mscratch, ra
    li t0, 0x200
    csrs mstatus, t0
    li t0, (HOLE >> 2) | 0x3
    csrw pmpaddr0, t0
    li t0, (WINDOW_BASE >> 2) | 0x1FFFF
    csrw pmpaddr1, t0
    li t0, (0x80000000 >> 2) | 0x1FFFF
    csrw pmpaddr2, t0
    li t0, PMP_CLOSED
    csrw pmpcfg0, t0
    li s10, LOG

    // FILL, word at offset o of the area holds 0xA000_0000 | o
    li t1, AREA
    li t2, 0xA0000000
    li t3, 128
1:
    sw t2, 0(t1)
    addi t1, t1, 4
    addi t2, t2, 4
    addi t3, t3, -1
    bnez t3, 1b

    li t1, RESULT
    li t2, LOG + 0x100
2:
    sw zero, 0(t1)
    addi t1, t1, 4
    bne t1, t2, 2b

    // every register starts from a known value
    vsetvli t0, zero, e32, m8, tu, mu
    vid.v v0
    vadd.vi v8, v0, 1
    vadd.vi v16, v0, 2
    vadd.vi v24, v0, 3

    li t0, 0x1800
    csrc mstatus, t0
    la t0, user
    csrw mepc, t0
    mret

user:
    li s1, AREA
    li s2, RESULT
    li s3, 3

    // SEGMENT LOAD, FAULT AT ELEMENT 5, RESUMED
    // Element 5 of vlseg2e32 at AREA + 0x18 starts at AREA + 0x40.
    vsetivli t0, 8, e32, m2, tu, mu
    addi t1, s1, 0x18
    RESUME
    vlseg2e32.v v4, (t1)
    vadd.vv v4, v4, v6
    vmul.vx v6, v6, s3
    vse32.v v4, (s2)
    addi t2, s2, 0x20
    vse32.v v6, (t2)
    CLOSE_HOLE

    // the same, skipped, so groups 5 to 7 of both fields are never loaded
    addi t1, s1, 0x18
    SKIP
    vlseg2e32.v v12, (t1)
    vadd.vv v12, v12, v14
    vse32.v v12, (t2)
    addi t2, s2, 0x40
    vse32.v v14, (t2)

    // the same with a load behind the faulting one as the writer
    addi t1, s1, 0x18
    SKIP
    vlseg2e32.v v20, (t1)
    vle32.v v22, (s1)
    vadd.vv v24, v20, v22
    addi t2, s2, 0x60
    vse32.v v24, (t2)

    // strided segment store, fault at element 5, skipped, then a load into its data groups
    addi t1, s1, 4
    li t3, 12
    SKIP
    vssseg2e32.v v4, (t1), t3
    addi t1, s1, 0xC0
    vle32.v v4, (t1)
    vadd.vv v8, v4, v6
    addi t2, s2, 0x80
    vse32.v v8, (t2)

    // indexed load, element 5 in the hole, resumed, then a writer of its index group
    la t1, hole_index
    vle32.v v16, (t1)
    RESUME
    vluxei32.v v20, (s1), v16
    vle32.v v16, (s1)
    vadd.vv v24, v20, v16
    addi t2, s2, 0xA0
    vse32.v v24, (t2)
    CLOSE_HOLE

    // FAULT-ONLY-FIRST TRIMS
    // vl 16 trimmed to 8 at the hole, then vl 16 again for a writer and a reader of the
    // trimmed groups v18 and v19
    vsetivli t0, 16, e32, m4, tu, mu
    addi t1, s1, 0x20
    vle32ff.v v16, (t1)
    csrr t3, vl
    sw t3, 0x100(s2)
    vsetivli t0, 16, e32, m4, tu, mu
    vadd.vv v16, v16, v8
    addi t2, s2, 0x140
    vse32.v v16, (t2)

    // trimmed to 2 at e8 and masked, followed by a load into the same group
    vsetivli t0, 16, e8, m1, tu, mu
    li t3, 0x5555
    vmv.s.x v0, t3
    addi t1, s1, 0x3E
    vle8ff.v v12, (t1), v0.t
    csrr t3, vl
    sw t3, 0x104(s2)
    vsetivli t0, 16, e8, m1, tu, mu
    vle8.v v12, (s1), v0.t
    vadd.vv v13, v12, v12
    addi t2, s2, 0x180
    vse8.v v12, (t2)
    vse8.v v13, (t2)

    // a trimmed segment load, then a multiply into both fields
    vsetivli t0, 8, e16, m1, tu, mu
    addi t1, s1, 0x30
    vlseg2e16ff.v v20, (t1)
    csrr t3, vl
    sw t3, 0x108(s2)
    vsetivli t0, 8, e16, m1, tu, mu
    vmul.vv v20, v20, v21
    vmul.vv v21, v21, v20
    addi t2, s2, 0x190
    vse16.v v20, (t2)
    addi t2, s2, 0x1A0
    vse16.v v21, (t2)

    // VL OF ZERO
    // loads, stores and a fault-only-first load with vl 0, then a writer and a reader
    vsetivli t0, 0, e32, m2, tu, mu
    vle32.v v4, (s1)
    vse32.v v6, (s1)
    vlseg2e32.v v4, (s1)
    vle32ff.v v6, (s1)
    li t3, 0
    vsetvli t0, t3, e32, m4, tu, mu
    vlse32.v v8, (s1), t3
    vsetivli t0, 8, e32, m2, tu, mu
    vadd.vv v4, v4, v6
    vmul.vv v6, v6, v4
    addi t2, s2, 0x200
    vse32.v v4, (t2)
    addi t2, s2, 0x220
    vse32.v v6, (t2)
    vsetivli t0, 16, e32, m4, tu, mu
    vadd.vi v8, v8, 1
    addi t2, s2, 0x240
    vse32.v v8, (t2)

    // TAIL AND MASKED-OFF GROUPS
    // vl 5 at m4 leaves v10 and v11 as tail, and the mask turns off element 4, so v9 is
    // masked off whole
    vsetivli t0, 5, e32, m4, tu, mu
    li t3, 0xF
    vmv.s.x v0, t3
    addi t1, s1, 0x80
    vle32.v v8, (t1), v0.t
    vsetivli t0, 16, e32, m4, tu, mu
    vadd.vv v8, v8, v12
    addi t2, s2, 0x280
    vse32.v v8, (t2)

    // a segment load with vl 3 at m2 leaves v5 and v7 as tail
    vsetivli t0, 3, e32, m2, tu, mu
    addi t1, s1, 0x90
    vlseg2e32.v v4, (t1)
    vsetivli t0, 8, e32, m2, tu, mu
    vadd.vv v4, v6, v4
    addi t2, s2, 0x2C0
    vse32.v v4, (t2)

    // a masked store that skips whole groups, then a load into them
    vsetivli t0, 16, e32, m4, tu, mu
    li t3, 0xF00F
    vmv.s.x v0, t3
    addi t2, s2, 0x300
    vse32.v v8, (t2), v0.t
    vle32.v v8, (s1)
    vse32.v v8, (t2), v0.t
    vse32.v v8, (s1)
    li a7, 0
    ecall

user_done:
    csrwi vstart, 0
    vsetivli t0, 4, e32, m1, tu, mu
    .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
    vmv.x.s t1, v\n
    .endr
    .irp n, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
    vmv.x.s t1, v\n
    .endr
    li t1, AREA
    li t2, AREA + 0x200
    li t4, 0
3:
    lw t3, 0(t1)
    add t4, t4, t3
    addi t1, t1, 4
    bne t1, t2, 3b
    li t1, RESULT
    li t2, LOG + 0x100
4:
    lw t3, 0(t1)
    add t4, t4, t3
    addi t1, t1, 4
    bne t1, t2, 4b
    // five faults logged, each at element 5
    li t1, LOG
    li t5, 5
    li t6, 5
5:
    lw t3, 8(t1)
    bne t3, t5, fail
    addi t1, t1, 12
    addi t6, t6, -1
    bnez t6, 5b
    lw t3, 8(t1)
    bnez t3, fail
    csrr ra, mscratch
    li a0, 0
    ret

fail:
    csrr ra, mscratch
    li a0, 1
    ret

// TRAP HANDLER (s8 to s10 are not used by the user code)
    .globl trap_entry
    .balign 4
trap_entry:
    csrr s8, mcause
    li s9, 8
    beq s8, s9, 7f
    addi s9, s8, -5
    beqz s9, 6f
    addi s9, s8, -7
    bnez s9, tri_trap_fail
6:
    sw s8, 0(s10)
    csrr s9, mtval
    sw s9, 4(s10)
    csrr s9, vstart
    sw s9, 8(s10)
    addi s10, s10, 12
    li s9, 3
    beq a7, s9, 8f
    li s9, PMP_OPEN
    csrw pmpcfg0, s9
    mret
8:
    csrwi vstart, 0
    j 9f
7:
    beqz a7, user_done_m
    li s9, PMP_CLOSED
    csrw pmpcfg0, s9
9:
    csrr s9, mepc
    addi s9, s9, 4
    csrw mepc, s9
    mret
user_done_m:
    li s9, 0x1800
    csrs mstatus, s9
    la s9, user_done
    csrw mepc, s9
    mret

tri_trap_fail:
    csrr a0, mcause
    ori a0, a0, 0x100
    csrr ra, mscratch
    ret

    .data
    .balign 16
// element 5 lands in the hole
hole_index:
    .word 0x00, 0x04, 0x08, 0x0C, 0x10, 0x44, 0x18, 0x1C
