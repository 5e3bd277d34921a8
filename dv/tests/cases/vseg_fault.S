#include "tri_test.h"

// In user mode, PMP entry 0 denies a 32-byte hole at AREA + 0x40 while entry 1
// grants the window and entry 2 the code. A segment load faults on the third
// field of segment 3, a fault-only-first load stops at the hole with vl
// trimmed, and a strided segment store faults at segment 5. The handler logs
// mcause, mtval and vstart, opens the hole and returns, so each access resumes
// from vstart. Last, a strided load whose stride of 0x8000_0000 wraps its
// element 1 out of the window faults there, and the handler skips it. An ecall
// with a7 = 1 closes the hole again, a7 = 0 leaves user mode.
#define AREA (WINDOW_BASE + 0x10000)
#define RESULT (WINDOW_BASE + 0x30000)
#define HOLE (AREA + 0x40)
#define PMP_NAPOT 0x18
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
// entry 0 the hole, entry 1 the window, entry 2 the code
#define PMP_CLOSED ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 16 | (PMP_NAPOT | PMP_R | PMP_W) << 8 | PMP_NAPOT)
#define PMP_OPEN (PMP_CLOSED | PMP_R | PMP_W)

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
    li s10, RESULT + 0x180

    // FILL, word at offset o of the area holds 0xA000_0000 | o
    li t1, AREA
    li t2, 0xA0000000
    li t3, 64
1:
    sw t2, 0(t1)
    addi t1, t1, 4
    addi t2, t2, 4
    addi t3, t3, -1
    bnez t3, 1b

    li t1, RESULT
    li t2, RESULT + 0x1C0
2:
    sw zero, 0(t1)
    addi t1, t1, 4
    bne t1, t2, 2b

    li t0, 0x1800
    csrc mstatus, t0
    la t0, user
    csrw mepc, t0
    mret

user:
    li s1, AREA
    li s2, RESULT

    // segment load, fault at element 3
    vsetivli t0, 8, e32, m2, tu, mu
    addi t1, s1, 8
    vlseg4e32.v v8, (t1)
    vs8r.v v8, (s2)
    li a7, 1
    ecall

    // fault-only-first, vl trimmed to 8
    vsetivli t0, 16, e32, m4, tu, mu
    vmv.v.i v16, 0
    addi t1, s1, 0x20
    vle32ff.v v16, (t1)
    csrr t2, vl
    sw t2, 0x80(s2)
    addi t1, s2, 0x100
    vse32.v v16, (t1)

    // strided segment store, fault at element 5
    vsetivli t0, 8, e16, m1, tu, mu
    vid.v v20
    vid.v v21
    li t1, 0x1100
    vor.vx v20, v20, t1
    li t1, 0x2200
    vor.vx v21, v21, t1
    addi t1, s1, 4
    li t2, 12
    vssseg2e16.v v20, (t1), t2

    // strided load that wraps out of the window at element 1
    vsetivli t0, 3, e32, m1, tu, mu
    vmv.v.i v24, 0
    li t2, 0x80000000
    vlse32.v v24, (s1), t2
    addi t1, s2, 0x140
    vse32.v v24, (t1)
    li a7, 0
    ecall

user_done:
    li t1, AREA
    li t2, AREA + 0x100
    li t4, 0
2:
    lw t3, 0(t1)
    add t4, t4, t3
    addi t1, t1, 4
    bne t1, t2, 2b
    li t1, RESULT
    li t2, RESULT + 0x1C0
3:
    lw t3, 0(t1)
    add t4, t4, t3
    addi t1, t1, 4
    bne t1, t2, 3b
    csrr ra, mscratch
    li a0, 0
    ret

// TRAP HANDLER (s8 to s10 are not used by the user code)
    .globl trap_entry
    .balign 4
trap_entry:
    csrr s8, mcause
    li s9, 8
    beq s8, s9, 5f
    addi s9, s8, -5
    beqz s9, 4f
    addi s9, s8, -7
    bnez s9, tri_trap_fail
4:
    sw s8, 0(s10)
    csrr s9, mtval
    sw s9, 4(s10)
    csrr s9, vstart
    sw s9, 8(s10)
    addi s10, s10, 12
    csrr s9, mtval
    li s8, HOLE
    bne s9, s8, 7f
    li s9, PMP_OPEN
    csrw pmpcfg0, s9
    mret
7:
    csrwi vstart, 0
    csrr s9, mepc
    addi s9, s9, 4
    csrw mepc, s9
    mret
5:
    beqz a7, 6f
    li s9, PMP_CLOSED
    csrw pmpcfg0, s9
    csrr s9, mepc
    addi s9, s9, 4
    csrw mepc, s9
    mret
6:
    j user_done

tri_trap_fail:
    csrr a0, mcause
    ori a0, a0, 0x100
    csrr ra, mscratch
    ret
