// config: vlsu
// vector: yes
// vcompare: no
// spike: no
// plusargs: +vlsu_delay_max=12 +vlsu_done_min=30 +vlsu_buserr_collide +expect_buserr_beside_scalar
// A vector response with a bus error sets mip bit 16 and is passed on to the bus error
// report. A scalar error in the same cycle is reported instead, and the vector one still sets
// mip. The loaded element takes the returned data.
#include "core_test.h"

#define MIE_BUSERR (1 << 16)
#define SPM_VERR_BASE (SPM_ERR_BASE - 0x2000)

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  vsetivli a1, 4, e32, m1, ta, ma
  li s0, SPM_VERR_BASE
  li s1, SPM_ERR_BASE
  li t0, MIE_BUSERR

  // a vector load alone
  li t1, 0x1234
  sw t1, 0(s0)
  csrr t1, mip
  and t1, t1, t0
  CHECK(t1, 0, 1)
  vle32.v v9, (s0)
  fence
  vmv.x.s t2, v9
  CHECK(t2, 0x1234, 2)
  csrr t1, mip
  and t1, t1, t0
  CHECK(t1, MIE_BUSERR, 3)
  csrc mip, t0
  csrr t1, mip
  and t1, t1, t0
  CHECK(t1, 0, 4)

  // a vector store alone
  vse32.v v9, (s0)
  fence
  csrr t1, mip
  and t1, t1, t0
  CHECK(t1, MIE_BUSERR, 5)
  csrc mip, t0

  // vector and scalar errors close together, some in the same cycle
  li s2, 8
1:
  vle32.v v9, (s0)
  lw t2, 0x40(s1)
  fence
  addi s2, s2, -1
  bnez s2, 1b
  csrr t1, mip
  and t1, t1, t0
  CHECK(t1, MIE_BUSERR, 6)
  csrc mip, t0
  j pass
