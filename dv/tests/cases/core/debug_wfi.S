// spike: no
// plusargs: +dbg_halts=12 +dbg_steps=1 +dbg_gap_min=150 +dbg_gap_max=700 +dbg_expect_wfi_halts=4
#include "core_test.h"

// WFIs that wait a long time for their event, so most halts meet a waiting WFI. The WFI
// completes on the halt and dpc points after it. The reference waits in WFI for an interrupt,
// so the testbench checks dpc itself.

  .text
  .option norvc
  .globl test_main
test_main:
  li s2, 0
  li s3, 16
1:
  li t0, TB_EVENT_DELAY
  li t1, 400
  sw t1, 0(t0)
  wfi
  addi s2, s2, 1
  bne s2, s3, 1b
  CHECK(s2, 16, 1)
  j pass
