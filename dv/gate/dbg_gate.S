#include "tri_test.h"

// Hart 0 runs passes of scalar, vector and trapping code that Spike runs the same, while the
// debugger halts it and reads its registers. Each pass loads, divides, multiplies and adds
// words spread over all 32 banks, runs a vector add on a window of them and stores the
// result, and every third pass takes a trap: an ecall, a misaligned load or an access to a
// CSR that does not exist. The handler folds mcause and mtval into s6 and s7 and returns past
// the trapping instruction, which is 4 bytes long. Halfway the passes switch mtvec to
// vectored mode. The program reads no counter, so every register it writes can be compared.
#define AREA (WINDOW_BASE + 0x24000)
#define OUTPUT (WINDOW_BASE + 0x24400)
#define WORDS 32
#define PASSES 36
#define TRAPS (PASSES / 3)
#define SEED 0x9E3779B9
#define MIE_SOFTWARE_EXTERNAL 0x808

    .text
    .globl main
main:
    la t0, gate_trap
    csrw mtvec, t0
    li t0, MIE_SOFTWARE_EXTERNAL
    csrw mie, t0
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    li s1, AREA
    li s5, OUTPUT
    li s6, 0                  // sum of mcause
    li s7, 0                  // xor of mtval
    li s8, 0                  // traps taken

    // FILL
    li t2, SEED
    li t0, 0
1:
    slli t1, t0, 2
    add t1, s1, t1
    mul t3, t0, t2
    sw t3, 0(t1)
    addi t0, t0, 1
    li t4, WORDS
    blt t0, t4, 1b

    // PASSES
    li s2, 0                  // pass
    li s3, 1                  // accumulator
    li s4, 5                  // word index
2:
    csrw mscratch, s2

    // SCALAR
    andi t0, s4, WORDS - 1
    slli t0, t0, 2
    add t0, s1, t0
    lw t1, 0(t0)
    ori t2, s2, 3
    mul t3, t1, t2
    divu t4, t3, t2
    remu t5, t1, t2
    add s3, s3, t4
    xor s3, s3, t5
    amoadd.w t6, s3, (t0)
    add s3, s3, t6
    andi t1, s4, WORDS - 2
    slli t1, t1, 2
    add t1, s1, t1
    sw s3, 4(t1)
    addi s4, s4, 11

    // VECTOR
    andi a5, s2, 3
    addi a5, a5, 1
    andi t0, s2, 3
    csrw vxrm, t0
    vsetvli a4, a5, e32, m1, ta, ma
    andi t0, s2, 15
    slli t0, t0, 2
    add t0, s1, t0
    vle32.v v1, (t0)
    vadd.vx v2, v1, s3
    vsaddu.vv v3, v2, v1
    vmv.v.i v4, 0
    vredsum.vs v4, v3, v4
    vmv.x.s a3, v4
    add s3, s3, a3
    slli t0, s2, 5
    andi t0, t0, 0x3E0
    add t0, s5, t0
    vse32.v v3, (t0)

    // TRAP EVERY THIRD PASS
    li t0, 3
    remu t1, s2, t0
    bnez t1, 5f
    divu t1, s2, t0
    remu t1, t1, t0
    .option push
    .option norvc
    beqz t1, 3f
    addi t1, t1, -1
    beqz t1, 4f
    csrr a2, satp
    j 5f
3:
    ecall
    j 5f
4:
    lw a2, 2(s1)
    .option pop
5:

    // MTVEC MODE
    li t0, PASSES / 2
    bne s2, t0, 6f
    la t0, gate_trap
    ori t0, t0, 1
    csrw mtvec, t0
6:
    addi s2, s2, 1
    li t0, PASSES
    blt s2, t0, 2b

    // CHECK
    li a0, 1
    li t0, TRAPS
    bne s8, t0, 9f
    li a0, 0
9:
    ret

// Exceptions enter at the base in both mtvec modes.
    .balign 64
gate_trap:
    csrr t0, mcause
    add s6, s6, t0
    csrr t0, mtval
    xor s7, s7, t0
    csrr t0, mepc
    addi t0, t0, 4
    csrw mepc, t0
    addi s8, s8, 1
    mret
