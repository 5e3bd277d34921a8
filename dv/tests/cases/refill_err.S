#include "tri_test.h"

// Hart 0 calls into a line the memory answers with SLVERR, hart 1 into one it
// answers with DECERR. Each must take an instruction access fault at the
// line's first instruction.
    .text
    .globl main
main:
    mv t0, a0
    la s0, bad_slverr
    li a0, ACT_MEM_SLVERR
    beqz t0, 1f
    la s0, bad_decerr
    li a0, ACT_MEM_DECERR
1:
    mv a1, s0
    li a2, 0
    call tb_request
    jalr s0
    li a0, 3
    j tri_finish

    .globl trap_entry
    .balign 4
trap_entry:
    csrr t0, mcause
    li t1, MCAUSE_INSN_FAULT
    bne t0, t1, 1f
    csrr t0, mepc
    bne t0, s0, 2f
    li a0, 0
    j tri_finish
1:
    li a0, 1
    j tri_finish
2:
    li a0, 2
    j tri_finish

    .section .farcode, "ax", @progbits
    .balign 256
bad_slverr:
    li a0, 4
    ret
    .balign 256
bad_decerr:
    li a0, 5
    ret
