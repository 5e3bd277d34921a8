// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=20 +vec_delay_max=6
// Loads and stores of one register group back to back with arithmetic between, as the core
// dispatches them: vle32 v4, vse32 v4, vle32 v4, vadd v8 and its variants. Scalar loads of
// what each store wrote and vmv.x.s of each group check the order.
#include "core_test.h"

#define BUF 0x10004000

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  li a0, BUF
  la s1, table
  li t1, 0x55
  vsetivli t0, 16, e32, m4, tu, mu
  vmv.v.x v4, t1
  vmv.v.x v8, t1
  vmv.v.x v12, t1

  // load, store, load, then a reader
  vsetivli t0, 4, e32, m1, tu, mu
  vle32.v v4, (s1)
  vse32.v v4, (a0)
  addi t1, s1, 16
  vle32.v v4, (t1)
  vadd.vv v8, v4, v4
  vse32.v v8, (a0)
  lw t2, 0(a0)
  CHECK(t2, 0x44, 1)
  vmv.x.s t2, v4
  CHECK(t2, 0x22, 2)

  // an add of the group between the load and the store, the second load reading what the
  // store wrote
  vle32.v v4, (s1)
  vadd.vi v4, v4, 1
  vse32.v v4, (a0)
  vle32.v v4, (a0)
  vadd.vv v8, v4, v4
  vmv.x.s t2, v8
  CHECK(t2, 0x24, 3)
  lw t2, 12(a0)
  CHECK(t2, 0x1B, 4)

  // four loads of one group, then a store of it and a scalar load
  vle32.v v4, (s1)
  addi t1, s1, 16
  vle32.v v4, (t1)
  addi t1, s1, 32
  vle32.v v4, (t1)
  addi t1, s1, 48
  vle32.v v4, (t1)
  vse32.v v4, (a0)
  lw t2, 4(a0)
  CHECK(t2, 0x47, 5)

  // stores and loads alternating on one address, a scalar store into the vector store
  vse32.v v4, (a0)
  li t1, 0x99
  sw t1, 8(a0)
  vle32.v v4, (a0)
  addi t4, a0, 16
  vse32.v v4, (t4)
  vle32.v v8, (t4)
  vadd.vx v8, v8, t1
  vse32.v v8, (a0)
  lw t2, 8(a0)
  CHECK(t2, 0x132, 6)

  // strided and indexed forms on the same group, the index group rewritten between
  vsetivli t0, 8, e32, m2, tu, mu
  li t3, 8
  vlse32.v v4, (s1), t3
  vsse32.v v4, (a0), t3
  la t1, offsets
  vle32.v v12, (t1)
  vsuxei32.v v4, (a0), v12
  addi t1, t1, 32
  vle32.v v12, (t1)
  vluxei32.v v4, (a0), v12
  vadd.vv v8, v4, v12
  addi t4, a0, 64
  vse32.v v8, (t4)
  lw t2, 64(a0)
  lw t2, 92(a0)

  // loads with vl 0 between a writer and a reader
  vsetivli t0, 0, e32, m2, tu, mu
  vle32.v v4, (s1)
  vse32.v v4, (a0)
  vle32ff.v v4, (s1)
  vsetivli t0, 8, e32, m2, tu, mu
  vadd.vi v4, v4, 3
  vse32.v v4, (a0)
  lw t2, 28(a0)

  // READ BACK
  vsetivli t0, 4, e32, m1, tu, mu
  .irp n, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13
  vmv.x.s t2, v\n
  .endr
  li t3, 32
1:
  lw t2, 0(a0)
  addi a0, a0, 4
  addi t3, t3, -1
  bnez t3, 1b
  j pass

  .data
  .balign 16
// word k holds 0x11 + 0x11 * (k / 4) + 3 * (k % 4)
table:
  .word 0x11, 0x14, 0x17, 0x1A, 0x22, 0x25, 0x28, 0x2B
  .word 0x33, 0x36, 0x39, 0x3C, 0x44, 0x47, 0x4A, 0x4D
offsets:
  .word 28, 0, 20, 4, 12, 8, 24, 16
  .word 0, 0, 4, 8, 28, 28, 12, 20
