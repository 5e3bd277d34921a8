#include "tri_test.h"

// Harts 1 to 15 keep bank 5 busy with loads so that a correction queued in
// its write FIFO waits. Hart 0 waits for the go word, loads the word that
// holds a single-bit error, which queues the correction, and aborts DMA
// channel 0 as soon as the data is back, while the channel's reads are held
// in memory.
#define BANK5 (WINDOW_BASE + 0x14)
#define FLIPPED (BANK5 + 128 * 300)
#define STOP MBOX_ARG
#define GO (MBOX_ARG + 4)
#define LOADED (MBOX_ARG + 8)
#define DMA_CTRL0 (WINDOW_BASE + 0x82004)
#define DMA_ABORT 2

    .text
    .globl main
main:
    li s1, STOP
    beqz a0, hart0
    slli t0, a0, 7
    li s0, BANK5 + 128 * 200
    add s0, s0, t0
1:
    lw a1, 0(s0)
    lw a2, 128 * 15(s0)
    lw t0, 0(s1)
    beqz t0, 1b
    li a0, 0
    ret

hart0:
    li s2, GO
    li s3, FLIPPED
    li s4, DMA_CTRL0
    li s5, DMA_ABORT
2:
    lw t0, 0(s2)
    beqz t0, 2b
    lw a1, 0(s3)
    and t2, a1, zero          // the abort waits for the load's data
    or t2, t2, s5
    sw t2, 0(s4)
    li t1, LOADED
    sw a1, 0(t1)
    fence
    li a0, 0
    ret
