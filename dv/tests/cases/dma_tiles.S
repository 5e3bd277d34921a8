#include "tri_test.h"

// Every hart runs bursts of back-to-back scalar loads on one bank, with the
// bank, burst length and pause of the table below. A burst keeps its bank
// from the DMA words until the burst ends or the hart changes fetch lines, so
// each burst delays the DMA quad reads of that bank. The loads are compressed,
// so a hart changes lines only every 16 loads. Hart 0 sets the start word
// after its first burst, and all loop until the testbench sets the stop word.
#define AREA (WINDOW_BASE + 0x60000)
#define STOP MBOX_ARG
#define START (MBOX_ARG + 8)
#define READY (MBOX_ARG + 16)
#define HARTS 16
// Bursts between two reads of the stop word
#define POLL 4

    .text
    .globl main
main:
    // Bank, burst and pause of this hart
    la t0, pattern
    slli t1, a0, 2
    add t0, t0, t1
    lbu t1, 0(t0)
    lbu s3, 1(t0)
    lbu s4, 2(t0)
    slli t1, t1, 2
    li s0, AREA
    add s0, s0, t1
    li s1, STOP
    // Burst entry: the last s3 loads of the unrolled block
    la s5, burst_end
    slli t1, s3, 1
    sub s5, s5, t1

    // The loaded word holds its own address
    sw s0, 0(s0)
    mv a1, s0
    mv a2, s0
    mv a3, s0
    mv a4, s0
    fence
    li t4, READY
    li t5, 1
    amoadd.w zero, t5, (t4)
1:
    li t4, READY
    lw t4, 0(t4)
    li t5, HARTS
    bne t4, t5, 1b

    li s6, POLL
    beqz s3, pause

    // Loads of one burst, four destinations in turn
burst:
    jr s5
    .balign 32
    .rept 16
    c.lw a1, 0(s0)
    c.lw a2, 0(s0)
    c.lw a3, 0(s0)
    c.lw a4, 0(s0)
    .endr
burst_end:
    bne a4, s0, fail

    // First burst done: hart 0 lets the testbench start the chains
    bnez a0, pause
    li t0, START
    li t1, 1
    sw t1, 0(t0)

pause:
    mv t3, s4
    beqz t3, 3f
2:
    addi t3, t3, -1
    bnez t3, 2b
3:
    addi s6, s6, -1
    bnez s6, 4f
    li s6, POLL
    lw t0, 0(s1)
    bnez t0, done
4:
    beqz s3, pause
    j burst

done:
    li a0, 0
    ret
fail:
    li a0, 1
    ret

    // Bank, burst length (0 to 64 loads) and pause (loop turns) of each hart
    .section .rodata
    .balign 4
pattern:
    .byte 0, 64, 0, 0
    .byte 1, 32, 0, 0
    .byte 2, 16, 0, 0
    .byte 0, 0, 64, 0
    .byte 8, 64, 0, 0
    .byte 9, 32, 0, 0
    .byte 10, 16, 0, 0
    .byte 8, 0, 64, 0
    .byte 16, 64, 0, 0
    .byte 17, 32, 0, 0
    .byte 18, 16, 0, 0
    .byte 16, 0, 64, 0
    .byte 24, 0, 64, 0
    .byte 25, 0, 64, 0
    .byte 26, 0, 64, 0
    .byte 24, 0, 64, 0
