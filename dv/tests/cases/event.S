#include "tri_test.h"

#define TOKEN (WINDOW_BASE + 0x9000)
#define LAPS 8

// A token goes round the 16 harts. Each hart waits in WFI for an event from
// the previous hart, checks the token it was sent, writes the next value and
// sends an event to the next hart through EVENT_SEND.
    .text
    .globl main
main:
    mv s0, a0
    li s1, TOKEN
    li s2, SYNC_EVENT_SEND
    addi t0, s0, 1
    andi t0, t0, 15
    li s3, 1
    sll s3, s3, t0            // next hart's bit
    li s4, 0                  // lap
    bnez s0, 2f
    li t0, 1
    sw t0, 0(s1)
    fence
    sw s3, 0(s2)              // hart 0 starts the first lap
2:
    wfi
    lw t0, 0(s1)
    // expected token: lap * 16 + hart, and hart 0 sees the previous lap's end
    slli t1, s4, 4
    add t1, t1, s0
    beqz s0, 3f
    j 4f
3:
    addi t1, t1, 16
4:
    bne t0, t1, fail
    addi t0, t0, 1
    sw t0, 0(s1)
    fence
    addi s4, s4, 1
    li t2, LAPS
    bnez s0, 5f
    beq s4, t2, done          // hart 0 ends after the last lap
5:
    sw s3, 0(s2)
    blt s4, t2, 2b
done:
    li a0, 0
    ret
fail:
    addi a0, s4, 0x100
    ret
