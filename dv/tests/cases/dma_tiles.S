#include "tri_test.h"

// In every tile t three harts load the lane 0, 1 and 2 banks of quad group 2t
// in bursts of the lengths in the table below, while the DMA reads quads.
// Barrier 0 starts the bursts of all 16 harts in the same cycle, so in every
// tile the lane 2 bank frees first, then the lane 1 bank, then the lane 0
// bank, and the lane 0 banks of the four tiles free together. A burst takes
// its bank ahead of the DMA words, and the loads are compressed so that a
// hart changes fetch lines only every 16 loads.
//
// Hart 0 sets the start word after its first burst. Once the testbench sets
// the stop word, hart 0 names a turn two turns ahead in the quit word, and
// every hart leaves after its burst of that turn, so none is left waiting at
// the barrier.
#define AREA (WINDOW_BASE + 0x60000)
#define STOP MBOX_ARG
#define START (MBOX_ARG + 8)
#define READY (MBOX_ARG + 16)
#define QUIT (MBOX_ARG + 24)
#define HARTS 16

    .text
    .globl main
main:
    // Bank and burst length of this hart
    la t0, pattern
    slli t1, a0, 1
    add t0, t0, t1
    lbu t1, 0(t0)
    lbu t2, 1(t0)
    slli t1, t1, 2
    li s0, AREA
    add s0, s0, t1
    // Burst entry: the last t2 loads of the unrolled block
    la s5, burst_end
    slli t2, t2, 1
    sub s5, s5, t2
    li s1, SYNC_BAR_ARRIVE(0)
    li s2, QUIT
    li s4, 0                  // turn

    // The loaded word holds its own address
    sw s0, 0(s0)
    mv a1, s0
    mv a2, s0
    mv a3, s0
    mv a4, s0
    bnez a0, 1f
    li t0, SYNC_BAR_MASK(0)
    li t1, 0xFFFF
    sw t1, 0(t0)
    sw zero, 0(s2)
1:
    fence
    li t4, READY
    li t5, 1
    amoadd.w zero, t5, (t4)
2:
    li t4, READY
    lw t4, 0(t4)
    li t5, HARTS
    bne t4, t5, 2b
    j arrive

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
    lw s3, 0(s2)
    beq s3, s4, done
    bnez a0, arrive

    // Hart 0: start word after the first burst, quit turn after the stop word
    li t0, 1
    bne s4, t0, 3f
    li t0, START
    sw t0, 0(t0)
3:
    bnez s3, arrive
    li t0, STOP
    lw t0, 0(t0)
    beqz t0, arrive
    addi t0, s4, 2
    sw t0, 0(s2)
    fence

    // No fence between the arrival and the WFI, so that every hart waits in
    // WFI for the barrier event and all retire it in the same cycle.
arrive:
    sw zero, 0(s1)
    wfi
    addi s4, s4, 1
    j burst

done:
    li a0, 0
    ret
fail:
    li a0, 1
    ret

    // Bank and burst length (0 to 64 loads) of each hart. A burst of 32 loads
    // starts on a fetch line and one of 16 or fewer lies in the last line, so
    // only the lane 0 bursts change lines, all at the same point.
    .section .rodata
pattern:
    .byte 0, 32
    .byte 1, 16
    .byte 2, 8
    .byte 0, 0
    .byte 8, 32
    .byte 9, 16
    .byte 10, 8
    .byte 8, 0
    .byte 16, 32
    .byte 17, 16
    .byte 18, 8
    .byte 16, 0
    .byte 24, 32
    .byte 25, 16
    .byte 26, 8
    .byte 24, 0
