// minimal: no
#include "core_test.h"

#define CFG_R     0x01
#define CFG_W     0x02
#define CFG_X     0x04
#define CFG_NA4   0x10
#define CFG_NAPOT 0x18
#define CFG_L     0x80

// Each CSR write below is followed at once by a data access that its new
// value governs, so the access sits in decode while the write executes.
  .text
  .option norvc
  .globl test_main
test_main:
  la s0, area

  // entry 0: NA4 at area+128, no access for U
  // entry 1: NA4 at area+256, off until it is locked read-only below
  // entry 2: NAPOT over the whole address space, RWX
  addi t1, s0, 128
  srli t1, t1, 2
  csrw pmpaddr0, t1
  addi t1, s0, 256
  srli t1, t1, 2
  csrw pmpaddr1, t1
  li t1, -1
  csrw pmpaddr2, t1
  li t1, ((CFG_NAPOT | CFG_R | CFG_W | CFG_X) << 16) | CFG_NA4
  csrw pmpcfg0, t1

  // MPRV set with MPP = U: the next load is checked as a U-mode access
  li t1, 0x1800
  csrc mstatus, t1
  li t2, 1 << 17
  EXPECT_TRAP
  csrs mstatus, t2
  lw a4, 128(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_FAULT, 1)
  addi t1, s0, 128
  bne s9, t1, pmp_fail
  csrc mstatus, t2

  // MPRV cleared: the next load is an M-mode access again
  li t1, 0x1800
  csrc mstatus, t1
  csrs mstatus, t2
  csrc mstatus, t2
  lw a4, 128(s0)
  CHECK(a4, 0x5a5a0080, 3)

  // MPRV set by a CSR write with MPP = U: a store right behind it faults
  li t1, 0x1800
  csrc mstatus, t1
  EXPECT_TRAP
  csrs mstatus, t2
  sw a4, 128(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 4)
  csrc mstatus, t2

  // locking entry 1 read-only makes the store right behind it fault in M mode
  sw zero, 256(s0)
  li t1, (CFG_L | CFG_NA4 | CFG_R) << 8
  EXPECT_TRAP
  csrs pmpcfg0, t1
  sw a4, 256(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 5)
  addi t1, s0, 256
  bne s9, t1, pmp_fail
  lw a5, 256(s0)
  CHECK(a5, 0, 7)
  j pass

pmp_fail:
  li a0, 8
  j fail

  .data
  .align 10
area:
  .fill 32, 4, 0
  .word 0x5a5a0080
  .fill 95, 4, 0
