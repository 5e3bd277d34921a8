// config: vlsu
// vector: yes
// vcompare: no
// spike: no
// plusargs: +vlsu_delay_max=16
// A vector element whose address is not a multiple of its size raises address-misaligned
// (mcause 4 for a load, 6 for a store) precisely: the elements before it are done, vstart is
// its index and mtval its address.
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
  li t1, 0x01020304
  sw t1, 0(a0)
  sw t1, 4(a0)

  // a unit-stride load from a half-word boundary faults at element 0
  addi a2, a0, 2
  EXPECT_TRAP
load_misaligned:
  vle32.v v9, (a2)
  li s1, 99
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 1)
  CHECK(s9, BUF + 2, 2)
  CHECK_ADDR(s8, load_misaligned, 3)
  CHECK(s1, 0, 4)
  csrr t2, vstart
  CHECK(t2, 0, 5)

  // a half-word store from an odd address
  csrwi vstart, 0
  vsetivli a1, 4, e16, m1, ta, ma
  addi a2, a0, 17
  EXPECT_TRAP
store_misaligned:
  vse16.v v9, (a2)
  li s1, 98
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_MISALIGNED, 6)
  CHECK(s9, BUF + 17, 7)
  CHECK_ADDR(s8, store_misaligned, 8)
  CHECK(s1, 0, 9)

  // a stride of 6 bytes misaligns element 1, element 0 is loaded
  csrwi vstart, 0
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.i v10, 0
  li t3, 6
  EXPECT_TRAP
strided_misaligned:
  vlse32.v v10, (a0), t3
  li s1, 97
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_MISALIGNED, 10)
  CHECK(s9, BUF + 6, 11)
  CHECK_ADDR(s8, strided_misaligned, 12)
  CHECK(s1, 0, 13)
  csrr t2, vstart
  CHECK(t2, 1, 14)
  csrwi vstart, 0
  vmv.x.s t2, v10
  CHECK(t2, 0x01020304, 15)

  // a strided store that misaligns element 1, element 0 is stored
  li t1, 0x0a0b0c0d
  vmv.v.x v11, t1
  sw zero, 64(a0)
  addi a2, a0, 64
  li t4, 7
  EXPECT_TRAP
strided_store:
  vsse16.v v11, (a2), t4
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_MISALIGNED, 16)
  CHECK(s9, BUF + 71, 17)
  csrr t2, vstart
  CHECK(t2, 1, 18)
  csrwi vstart, 0
  lw t2, 64(a0)
  CHECK(t2, 0x0c0d, 19)
  j pass
