#include "tri_test.h"

// Every hart, in user mode, runs a segment load that faults on a PMP hole at
// segment 5 and then an amoadd.w to a shared counter, eight times. The handler
// counts the faults, checks mcause, mtval and vstart, opens the hole and
// returns to the load, and an ecall with a7 = 1 closes the hole again. The
// AMO waits until the load is reported, so it is performed once per round and
// the counter ends at 16 x 8.
#define AREA (WINDOW_BASE + 0x10000)
#define COUNTER (WINDOW_BASE + 0x2F000)
#define FAULTS (WINDOW_BASE + 0x2F100)
#define ROUNDS 8
#define PMP_NAPOT 0x18
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_CLOSED ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 16 | (PMP_NAPOT | PMP_R | PMP_W) << 8 | PMP_NAPOT)
#define PMP_OPEN (PMP_CLOSED | PMP_R | PMP_W)

    .text
    .globl main
main:
    csrw mscratch, ra
    li t0, 0x200
    csrs mstatus, t0
    li s1, AREA
    slli t0, a0, 8
    add s1, s1, t0
    addi t0, s1, 0x40
    srli t0, t0, 2
    ori t0, t0, 0x3
    csrw pmpaddr0, t0
    li t0, (WINDOW_BASE >> 2) | 0x1FFFF
    csrw pmpaddr1, t0
    li t0, (0x80000000 >> 2) | 0x1FFFF
    csrw pmpaddr2, t0
    li t0, PMP_CLOSED
    csrw pmpcfg0, t0

    // FILL, word at window offset o holds 0xA000_0000 | o
    mv t1, s1
    li t2, 0xA0000000 - WINDOW_BASE
    li t3, 64
1:
    add t4, t1, t2
    sw t4, 0(t1)
    addi t1, t1, 4
    addi t3, t3, -1
    bnez t3, 1b
    li t1, FAULTS
    slli t0, a0, 2
    add s11, t1, t0
    sw zero, 0(s11)

    li t0, 0x1800
    csrc mstatus, t0
    la t0, user
    csrw mepc, t0
    mret

user:
    li s3, 1
    li s4, COUNTER
    li s5, ROUNDS
    vsetivli t0, 8, e32, m2, tu, mu
2:
    li a7, 1
    ecall
    addi t1, s1, 0x18
    vlseg2e32.v v8, (t1)
    amoadd.w x0, s3, (s4)
    addi s5, s5, -1
    bnez s5, 2b
    li a7, 0
    ecall

user_done:
    csrr ra, mscratch
    li a0, 0
    ret

// TRAP HANDLER (s8 to s11 are not used by the user code)
    .globl trap_entry
    .balign 4
trap_entry:
    csrr s8, mcause
    li s9, 8
    beq s8, s9, 5f
    li s9, 5
    bne s8, s9, trap_fail
    csrr s9, mtval
    addi s10, s1, 0x40
    bne s9, s10, trap_fail
    csrr s9, vstart
    li s10, 5
    bne s9, s10, trap_fail
    lw s9, 0(s11)
    addi s9, s9, 1
    sw s9, 0(s11)
    li s9, PMP_OPEN
    csrw pmpcfg0, s9
    mret
5:
    beqz a7, user_done
    li s9, PMP_CLOSED
    csrw pmpcfg0, s9
    csrr s9, mepc
    addi s9, s9, 4
    csrw mepc, s9
    mret

trap_fail:
    csrr a0, mcause
    ori a0, a0, 0x100
    csrr ra, mscratch
    ret
