// spike: no
#include "core_test.h"

// a WFI that must wait for an event sent after delay cycles
#define WFI_WAITS(delay, code)  \
  li t0, TB_EVENT_DELAY;        \
  li t1, delay;                 \
  sw t1, 0(t0);                 \
  csrr a4, mcycle;              \
  wfi;                          \
  csrr a5, mcycle;              \
  sub a5, a5, a4;               \
  li t1, delay / 2;             \
  bltu a5, t1, 5f;              \
  j 6f;                         \
5:                              \
  li a0, code;                  \
  j fail;                       \
6:

  .text
  .option norvc
  .globl test_main
test_main:
  // event sent well before the WFI
  li t0, TB_EVENT_SEND
  li t1, 1
  sw t1, 0(t0)
  fence
  li t2, 20
1:
  addi t2, t2, -1
  bnez t2, 1b
  wfi
  WFI_WAITS(200, 1)

  // an event arriving in the cycles around the WFI: each delay from 1 to 16
  // moves the pulse by one cycle against the WFI
  li s2, 1
sweep:
  li t0, TB_EVENT_DELAY
  sw s2, 0(t0)
  wfi
  WFI_WAITS(200, 2)
  addi s2, s2, 1
  li t0, 17
  bne s2, t0, sweep

  // the same with one instruction between the store and the WFI
  li s2, 1
sweep2:
  li t0, TB_EVENT_DELAY
  sw s2, 0(t0)
  nop
  wfi
  WFI_WAITS(200, 3)
  addi s2, s2, 1
  li t0, 17
  bne s2, t0, sweep2

  // two events before one WFI release only that WFI
  li t0, TB_EVENT_SEND
  li t1, 1
  sw t1, 0(t0)
  sw t1, 0(t0)
  fence
  nop
  nop
  nop
  nop
  wfi
  WFI_WAITS(200, 4)

  // a pending enabled interrupt also releases WFI and leaves the event bit alone
  li t0, TB_EVENT_SEND
  li t1, 1
  sw t1, 0(t0)
  fence
  li t0, 1 << 11
  csrs mie, t0
  li t0, TB_EXT_DELAY
  li t1, 30
  sw t1, 0(t0)
  csrsi mstatus, 8
  li t2, 100
1:
  addi t2, t2, -1
  bnez t2, 1b
  la t0, irq_count
  lw t1, 44(t0)
  CHECK(t1, 1, 5)
  wfi
  WFI_WAITS(200, 6)
  j pass
