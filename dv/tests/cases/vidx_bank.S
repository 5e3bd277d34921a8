#include "tri_test.h"

// Every hart gathers 32 words of its own that all sit in bank 7 (word offset
// 0x1C in each of 32 rows), with unordered and ordered indexed loads at SEW 32,
// then halfwords of the same words at SEW 16 and bytes of two rows at SEW 8.
// The gathered registers are stored to a result area outside bank 7 and read
// back with scalar loads.
#define DATA (WINDOW_BASE + 0x10000)
#define RESULT (WINDOW_BASE + 0x30000)
#define BANK_OFFSET 0x1C
#define ROWS 32

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    li s1, DATA
    slli t0, a0, 12
    add s1, s1, t0
    li s2, RESULT
    slli t0, a0, 9
    add s2, s2, t0

    // FILL
    // word k holds (hart << 24) | (k << 8) | 0xC3
    slli s3, a0, 24
    addi s4, s1, BANK_OFFSET
    li t1, 0
    li t2, ROWS
1:
    slli t3, t1, 8
    or t3, t3, s3
    ori t3, t3, 0xC3
    sw t3, 0(s4)
    addi s4, s4, 128
    addi t1, t1, 1
    bne t1, t2, 1b

    // SEW 32
    vsetvli t0, x0, e32, m8, tu, mu
    la t1, index32
    vle32.v v16, (t1)
    vluxei32.v v8, (s1), v16
    vse32.v v8, (s2)
    li t1, 0x5555aaaa
    vmv.s.x v0, t1
    vmv.v.i v24, 0
    vloxei32.v v24, (s1), v16, v0.t
    addi t1, s2, 128
    vse32.v v24, (t1)

    // SEW 16, upper halfwords
    vsetvli t0, x0, e16, m4, tu, mu
    la t1, index16
    vle16.v v4, (t1)
    vluxei16.v v8, (s1), v4
    addi t1, s2, 256
    vse16.v v8, (t1)

    // SEW 8, the four bytes of two rows, each twice
    vsetivli t0, 16, e8, m1, tu, mu
    la t1, index8
    vle8.v v2, (t1)
    vloxei8.v v3, (s1), v2
    addi t1, s2, 320
    vse8.v v3, (t1)

    // READBACK
    mv t1, s2
    li t2, 84
    li t4, 0
2:
    lw t3, 0(t1)
    add t4, t4, t3
    addi t1, t1, 4
    addi t2, t2, -1
    bnez t2, 2b
    li a0, 0
    ret

    .data
    .balign 16
// row (7k + 3) mod 32 for element k
index32:
    .set k, 0
    .rept ROWS
    .word 128 * ((7 * k + 3) % ROWS) + BANK_OFFSET
    .set k, k + 1
    .endr
index16:
    .set k, 0
    .rept ROWS
    .half 128 * ((5 * k + 1) % ROWS) + BANK_OFFSET + 2
    .set k, k + 1
    .endr
index8:
    .set k, 0
    .rept 16
    .byte 128 * ((k / 4) % 2) + BANK_OFFSET + (k % 4)
    .set k, k + 1
    .endr
