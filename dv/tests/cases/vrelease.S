#include "tri_test.h"

// Hart 0 writes a buffer of 16 words in bank 5 with vsse32.v and releases it
// with amoswap.w.rl on a flag, six times, while harts 2 to 15 keep bank 5 busy.
// Hart 1 takes each flag value with amoor.w.aq and must then read the new
// buffer contents.
#define BANK5 (WINDOW_BASE + 0x14)
#define BUFFER(r) (BANK5 + 128 * 16 * (r))
#define FLAG (WINDOW_BASE + 0x2F000)
#define BUSY (BANK5 + 128 * 256)
#define ROUNDS 6
#define BUSY_ROUNDS 300

    .text
    .globl main
main:
    li t0, 0x200
    csrs mstatus, t0
    li t0, 1
    beq a0, t0, reader
    bnez a0, busy

    // WRITER
    li s1, 1
    li s2, 128
    vsetivli t0, 16, e32, m4, tu, mu
1:
    li t1, BUFFER(0)
    slli t2, s1, 11
    add t1, t1, t2
    vid.v v8
    slli t2, s1, 24
    vor.vx v8, v8, t2
    vsse32.v v8, (t1), s2
    li t3, FLAG
    amoswap.w.rl x0, s1, (t3)
    addi s1, s1, 1
    li t0, ROUNDS + 1
    bne s1, t0, 1b
    li a0, 0
    ret

    // READER
reader:
    li s1, 1
    li s3, FLAG
2:
    amoor.w.aq t0, x0, (s3)
    blt t0, s1, 2b
    li t1, BUFFER(0)
    slli t2, s1, 11
    add t1, t1, t2
    slli t3, s1, 24
    li t4, 16
3:
    lw t5, 0(t1)
    bne t5, t3, fail
    addi t1, t1, 128
    addi t3, t3, 1
    addi t4, t4, -1
    bnez t4, 3b
    addi s1, s1, 1
    li t0, ROUNDS + 1
    bne s1, t0, 2b
    li a0, 0
    ret
fail:
    mv a0, s1
    ret

// Harts 2 to 15 load and store words of their own in bank 5.
busy:
    li s1, BUSY
    slli t0, a0, 10
    add s1, s1, t0
    li s2, BUSY_ROUNDS
    sw a0, 0(s1)
    sw a0, 128(s1)
4:
    lw t1, 0(s1)
    lw t2, 128(s1)
    add t3, t1, t2
    sw t3, 256(s1)
    sw t1, 0(s1)
    addi s2, s2, -1
    bnez s2, 4b
    li a0, 0
    ret
