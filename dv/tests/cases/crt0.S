#include "tri_test.h"

// Stores a CSR at an offset of the state area in t0, through t1
.macro store_csr csr, offset
    csrr t1, \csr
    sw t1, \offset(t0)
.endm

    .section .text.init, "ax", @progbits
    .globl _start
_start:
    // REGISTER CLEAR
    // Spike starts every register at zero and the cluster does not, so those
    // that a program never writes are cleared for the final state comparison.
    .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
    li x\reg, 0
    .endr
#ifdef __riscv_vector
    // mstatus.VS resets to Off, and the program finds it Off again
    li t0, MSTATUS_VS_INITIAL
    csrs mstatus, t0
    vsetvli t0, zero, e32, m8, ta, ma
    vmv.v.i v0, 0
    vmv.v.i v8, 0
    vmv.v.i v16, 0
    vmv.v.i v24, 0
    li t0, MSTATUS_VS
    csrc mstatus, t0
    li t0, 0
#endif

    csrr t0, mhartid
    la sp, __stack_top
    slli t1, t0, 11
    sub sp, sp, t1
    la t1, trap_entry
    csrw mtvec, t1
    mv a0, t0
    call main
    j tri_finish

// Stores the hart's registers and CSRs in its state area, reports a0 (0 is a
// pass) in its mailbox words and parks the hart. t1 is kept below the stack
// pointer and t0 in mscratch while the area's address is formed.
    .globl tri_finish
tri_finish:
    csrw mscratch, t0
    sw t1, -4(sp)
    csrr t0, mhartid
    slli t0, t0, 10
    li t1, STATE_BASE
    add t0, t0, t1
    lw t1, -4(sp)

    // INTEGER REGISTERS
    .irp reg, 1, 2, 3, 4, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
    sw x\reg, 4 * \reg(t0)
    .endr
    csrr t1, mscratch
    sw t1, 20(t0)

    // MACHINE CSRS
    store_csr mstatus, STATE_CSR
    store_csr mepc, STATE_CSR + 4
    store_csr mcause, STATE_CSR + 8
    store_csr mtval, STATE_CSR + 12

    // AREA FILL
    // The rest of the area is cleared, because a scratchpad word that was
    // never written can hold an uncorrectable check code.
    sw zero, 0(t0)
    addi t1, t0, STATE_VCSR
    addi t2, t0, STATE_BYTES
1:
    sw zero, 0(t1)
    addi t1, t1, 4
    bltu t1, t2, 1b

#ifdef __riscv_vector
    // VECTOR STATE
    // mstatus.VS is set to Initial where the program left it Off, and vstart
    // is read first, because every vector instruction clears it.
    li t1, MSTATUS_VS_INITIAL
    csrs mstatus, t1
    store_csr vstart, STATE_VCSR + 8
    store_csr vtype, STATE_VCSR
    store_csr vl, STATE_VCSR + 4
    store_csr vxsat, STATE_VCSR + 12
    addi t1, t0, STATE_VREG
    .irp reg, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
    vs1r.v v\reg, (t1)
    addi t1, t1, 16
    .endr
#endif

    csrr t0, mhartid
    slli t0, t0, 2
    li t1, MBOX_VALUE
    add t1, t1, t0
    sw a0, 0(t1)
    li t2, MBOX_PASS
    beqz a0, 1f
    li t2, 0xFFFF
    and t2, a0, t2
    li t3, MBOX_FAIL
    or t2, t2, t3
1:
    fence
    li t1, MBOX_STATUS
    add t1, t1, t0
    sw t2, 0(t1)
    fence
2:
    wfi
    j 2b

// Posts a request (a0 action, a1 address, a2 data) and waits for the
// testbench to acknowledge its sequence number.
    .globl tb_request
tb_request:
    csrr t0, mhartid
    slli t0, t0, 2
    li t1, MBOX_SEQ
    add t1, t1, t0
    lw t2, 0(t1)
    addi t2, t2, 1
    andi t2, t2, 0xFF
    bnez t2, 1f
    li t2, 1
1:
    sw t2, 0(t1)
    li t1, MBOX_REQ_ADDR
    add t1, t1, t0
    sw a1, 0(t1)
    li t1, MBOX_REQ_DATA
    add t1, t1, t0
    sw a2, 0(t1)
    fence
    slli t3, t2, 24
    or t3, t3, a0
    li t1, MBOX_REQ
    add t1, t1, t0
    sw t3, 0(t1)
    li t1, MBOX_ACK
    add t1, t1, t0
2:
    lw t3, 0(t1)
    bne t3, t2, 2b
    ret

// Any trap the test does not expect ends it with the cause and mepc.
    .weak trap_entry
    .balign 4
trap_entry:
    csrr t0, mhartid
    slli t0, t0, 2
    csrr t1, mepc
    li t2, MBOX_VALUE
    add t2, t2, t0
    sw t1, 0(t2)
    csrr t1, mcause
    andi t3, t1, 0xFF
    srli t1, t1, 31
    slli t1, t1, 8
    or t3, t3, t1
    li t1, MBOX_TRAP
    or t3, t3, t1
    fence
    li t2, MBOX_STATUS
    add t2, t2, t0
    sw t3, 0(t2)
    fence
1:
    wfi
    j 1b
