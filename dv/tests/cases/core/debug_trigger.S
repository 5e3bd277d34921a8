#include "core_test.h"

// Triggers with action 0 in U mode: an execute match, a load match and a chained store range.
// Each raises a breakpoint exception before the instruction runs, so the load leaves its
// register and the store leaves memory unchanged. The trap handler does not read mtval for a
// breakpoint, so it is read after the return. A trigger for U mode does not match the
// same accesses in M mode.

#define MCONTROL6       (6 << 28)
#define MATCH_GE        (2 << 7)
#define MATCH_LT        (3 << 7)
#define CHAIN           (1 << 11)
#define ON_U            (1 << 3)
#define ON_EXECUTE      (1 << 2)
#define ON_STORE        (1 << 1)
#define ON_LOAD         (1 << 0)

  .text
  .option norvc
  .globl test_main
test_main:
  la s2, trig_data

  // execute match
  csrwi tselect, 0
  la t1, user_exec
  csrw tdata2, t1
  li t1, MCONTROL6 | ON_U | ON_EXECUTE
  csrw tdata1, t1
  la s11, 1f
  TO_USER(user_start)
1:
  csrr s9, mtval
  CHECK_CAUSE(CAUSE_BREAKPOINT, 1)
  CHECK_ADDR(s9, user_exec, 2)
  CHECK_ADDR(s8, user_exec, 3)
  CHECK(a5, 2, 4)
  // the same instruction in M mode does not match
  la s11, 1f
  j user_exec
1:
  CHECK_CAUSE(CAUSE_ECALL_M, 5)
  CHECK(a5, 1, 16)
  csrw tdata1, zero

  // load match
  csrwi tselect, 1
  csrw tdata2, s2
  li t1, MCONTROL6 | ON_U | ON_LOAD
  csrw tdata1, t1
  li t1, 0x77
  sw t1, 0(s2)
  lw a4, 0(s2)
  CHECK(a4, 0x77, 6)
  li a4, 0x11
  la s11, 1f
  TO_USER(user_load)
1:
  csrr s9, mtval
  CHECK_CAUSE(CAUSE_BREAKPOINT, 7)
  CHECK_ADDR(s9, trig_data, 9)
  CHECK(a4, 0x11, 10)
  csrw tdata1, zero

  // chained store range [trig_data + 0x10, trig_data + 0x20)
  csrwi tselect, 2
  addi t1, s2, 0x10
  csrw tdata2, t1
  li t1, MCONTROL6 | MATCH_GE | CHAIN | ON_U | ON_STORE
  csrw tdata1, t1
  csrwi tselect, 3
  addi t1, s2, 0x20
  csrw tdata2, t1
  li t1, MCONTROL6 | MATCH_LT | ON_U | ON_STORE
  csrw tdata1, t1
  la s11, 1f
  TO_USER(user_store)
1:
  csrr s9, mtval
  CHECK_CAUSE(CAUSE_BREAKPOINT, 11)
  addi t1, s2, 0x14
  bne s9, t1, 3f
  lw t1, 8(s2)
  CHECK(t1, 0x55, 12)
  lw t1, 0x20(s2)
  CHECK(t1, 0x55, 13)
  lw t1, 0x14(s2)
  CHECK(t1, 0, 14)
  csrw tdata1, zero
  csrwi tselect, 2
  csrw tdata1, zero
  j pass
3:
  li a0, 15
  j fail

user_start:
  li a5, 2
user_exec:
  li a5, 1
  ecall

user_load:
  lw a4, 0(s2)
  ecall

user_store:
  li t2, 0x55
  sw t2, 8(s2)
  sw t2, 0x20(s2)
  sw t2, 0x14(s2)
  ecall

  .data
  .align 6
trig_data:
  .space 64
