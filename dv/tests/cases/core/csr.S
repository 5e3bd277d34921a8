#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  csrr a1, misa
  CHECK(a1, 0x40101105, 1)
  csrr a1, mhartid
  CHECK(a1, 0, 2)
  csrr a1, mvendorid
  csrr a1, mimpid

  // read-modify-write forms on mscratch
  li a1, 0x12345678
  csrw mscratch, a1
  csrrs a2, mscratch, zero
  CHECK(a2, 0x12345678, 3)
  li a3, 0xff
  csrrc a2, mscratch, a3
  csrrs a2, mscratch, a3
  CHECK(a2, 0x12345600, 4)
  csrrwi a2, mscratch, 21
  csrrsi a2, mscratch, 10
  csrrci a2, mscratch, 1
  csrr a2, mscratch
  CHECK(a2, 30, 5)
  csrrw zero, mscratch, a1
  csrr a2, mscratch
  CHECK(a2, 0x12345678, 6)

  // trap registers
  li a1, 0x80001234
  csrw mepc, a1
  csrr a2, mepc
  CHECK(a2, 0x80001234, 7)
  csrw mtval, a1
  csrr a2, mtval
  CHECK(a2, 0x80001234, 8)
  li a1, 0x7
  csrw mcause, a1
  csrr a2, mcause
  CHECK(a2, 7, 9)
  csrr t2, mtvec
  la a1, trap_entry
  bne t2, a1, csr_fail

  // mstatus: MPP holds M or U, MIE and MPIE
  li a1, 0x1800
  csrs mstatus, a1
  csrr a2, mstatus
  and a2, a2, a1
  CHECK(a2, 0x1800, 10)
  csrc mstatus, a1
  csrr a2, mstatus
  and a2, a2, a1
  CHECK(a2, 0, 11)
  csrr a2, mstatush
  CHECK(a2, 0, 12)

  // mret to U mode clears MPRV
  li a1, 1 << 17
  csrs mstatus, a1
  la s11, 1f
  TO_USER(user_ecall)
1:
  CHECK_CAUSE(CAUSE_ECALL_U, 18)
  csrr a2, mstatus
  li a1, 1 << 17
  and a2, a2, a1
  CHECK(a2, 0, 19)

  // mcounteren opens cycle, time and instret to U mode
  li a1, 7
  csrw mcounteren, a1
  csrr a2, mcounteren
  CHECK(a2, 7, 13)
  la s11, 1f
  TO_USER(user_counters)
1:
  CHECK_CAUSE(CAUSE_ECALL_U, 14)
  li a1, 2
  csrw mcounteren, a1
  la s11, 1f
  TO_USER(user_cycle)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 15)
  csrw mcounteren, zero
  la s11, 1f
  TO_USER(user_instret)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 16)
  j pass

csr_fail:
  li a0, 17
  j fail

user_ecall:
  ecall
user_counters:
  rdcycle t1
  rdtime t1
  rdinstret t1
  rdcycleh t1
  rdtimeh t1
  rdinstreth t1
  li t1, 0
  ecall
user_cycle:
  rdtime t1
  rdtimeh t1
  li t1, 0
  rdcycle t1
user_instret:
  rdinstret t1
