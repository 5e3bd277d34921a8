// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=20
// runs: | +dbg_halts=10 +dbg_steps=2 +dbg_gap_min=20 +dbg_gap_max=250
// Scalar accesses behind older vector accesses of the hart keep program order for overlapping
// bytes: loads behind stores, stores and AMOs behind loads and stores, rl AMOs, LR, SC and FENCE.
#include "core_test.h"

#define BUF 0x10004000

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  li a0, BUF
  li t1, 0x11223344
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1

  // a load overlapping an older vector store sees the stored data
  vse32.v v8, (a0)
  lw t2, 8(a0)
  CHECK(t2, 0x11223344, 1)
  fence

  // a load beside the store does not wait
  vse32.v v8, (a0)
  lw t2, 64(a0)
  fence

  // a store overlapping an older vector load comes after it
  li t1, 0x55667788
  vle32.v v9, (a0)
  sw t1, 0(a0)
  vmv.x.s t2, v9
  CHECK(t2, 0x11223344, 2)
  lw t2, 0(a0)
  CHECK(t2, 0x55667788, 3)
  fence

  // an AMO overlapping an older vector store
  vse32.v v8, (a0)
  li t1, 1
  amoadd.w t2, t1, (a0)
  CHECK(t2, 0x11223344, 4)
  fence

  // an rl AMO waits for every older vector access, and so do LR and SC with rl
  vse32.v v8, (a0)
  addi t3, a0, 128
  amoswap.w.rl t2, t1, (t3)
  vse32.v v8, (a0)
  lr.w.rl t2, (t3)
  sc.w.rl t4, t1, (t3)
  fence

  // a strided store, the load hits its third element
  li t3, 8
  li t1, 0x0badcafe
  vmv.v.x v10, t1
  vsse32.v v10, (a0), t3
  lw t2, 16(a0)
  CHECK(t2, 0x0badcafe, 5)
  fence

  // a negative stride, the load hits its third element, then a zero stride
  li t3, -8
  addi t4, a0, 64
  li t1, 0x600dbeef
  vmv.v.x v12, t1
  vsse32.v v12, (t4), t3
  lw t2, 48(a0)
  CHECK(t2, 0x600dbeef, 8)
  lw t2, 72(a0)
  vsse32.v v10, (t4), zero
  lw t2, 64(a0)
  CHECK(t2, 0x0badcafe, 9)
  fence

  // vl = 0 accesses nothing
  vsetivli a1, 0, e32, m1, ta, ma
  vse32.v v10, (a0)
  lw t2, 0(a0)
  vsetivli a1, 4, e32, m1, ta, ma
  fence

  // byte elements and a half-word load across them
  vsetivli a1, 8, e8, m1, ta, ma
  li t1, 0x5a
  vmv.v.x v11, t1
  vse8.v v11, (a0)
  lhu t2, 6(a0)
  CHECK(t2, 0x5a5a, 6)
  fence

  // FENCE after a vector store, then a store to the same word
  vse8.v v11, (a0)
  fence
  sw zero, 0(a0)
  lw t2, 0(a0)
  CHECK(t2, 0, 7)
  j pass
