// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=12 +vlsu_done_min=80 +expect_probe_hits=2 +expect_probe_misses=2 +expect_probe_released=2
// A scalar access behind an indexed vector access asks the unit whether it overlaps the
// elements once the range is reported. A miss lets it go ahead of the vector access, a hit
// keeps it behind, even when the index register was overwritten in between.
#include "core_test.h"

#define BUF 0x10004000

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  vsetivli a1, 4, e32, m1, ta, ma
  li a0, BUF
  la s2, offsets
  li t1, 0x11223344
  vmv.v.x v8, t1
  vle32.v v4, (s2)
  li t1, 0x5566
  sw t1, 4(a0)

  // indexed store to offsets 0, 16, 32 and 48, then a load beside the elements
  vsoxei32.v v8, (a0), v4
  vmv.v.i v4, 0
  lw t2, 4(a0)
  CHECK(t2, 0x5566, 1)
  fence

  // the same with a load of an element
  vle32.v v4, (s2)
  li t1, 0x77
  vmv.v.x v8, t1
  vsoxei32.v v8, (a0), v4
  vmv.v.i v4, 0
  lw t2, 32(a0)
  CHECK(t2, 0x77, 2)
  fence

  // a store beside an indexed load goes ahead of it
  vle32.v v4, (s2)
  li t1, 0x99
  vluxei32.v v9, (a0), v4
  sw t1, 8(a0)
  lw t2, 8(a0)
  CHECK(t2, 0x99, 3)
  fence

  // a store to an element of an indexed load waits for it
  li t1, 0xab
  vluxei32.v v9, (a0), v4
  sw t1, 48(a0)
  lw t2, 48(a0)
  CHECK(t2, 0xab, 4)
  fence

  // a load behind an indexed load neither waits nor asks
  vluxei32.v v9, (a0), v4
  lw t2, 16(a0)
  CHECK(t2, 0x77, 5)
  fence

  // a unit-stride store and a load with and without overlapping bytes
  li t1, 0x3c
  vmv.v.x v8, t1
  vse32.v v8, (a0)
  lw t2, 64(a0)
  lw t2, 12(a0)
  CHECK(t2, 0x3c, 6)
  fence
  j pass

  .data
  .align 4
offsets:
  .word 0, 16, 32, 48
