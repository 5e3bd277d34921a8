// config: vlsu
// vector: yes
// vcompare: no
// plusargs: +vlsu_delay_max=12
// The core's fast check of vector accesses at its boundaries, compared with Spike: ranges
// ending on the last byte of the scratchpad and of a TOR and a NAPOT entry, ranges straddling
// two entries, a store denied past an entry boundary, vl changed by a vset between two
// accesses and right before a store and a load with overlapping scalar accesses behind them,
// and a pmpcfg write and an MPRV change right before an access.
#include "core_test.h"

#define BUF     0x10004000
#define OUT     0x10006000
#define SPM_TOP 0x1007FFF0

// entry 1: TOR from BUF to BUF + 0x100, read and write
// entry 2: NAPOT BUF + 0x100 to BUF + 0x1FF, read only
#define CFG_RW  0x00190B00
#define CFG_R   0x00190900

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  li t0, BUF >> 2
  csrw pmpaddr0, t0
  li t0, (BUF + 0x100) >> 2
  csrw pmpaddr1, t0
  li t0, ((BUF + 0x100) >> 2) | 0x1f
  csrw pmpaddr2, t0
  li t0, CFG_RW
  csrw pmpcfg0, t0

  // fill the buffer with a known pattern
  li a0, BUF
  li t1, 0x01000000
  li t2, 0x90
  li t3, 0
1:
  add t4, t1, t3
  sw t4, 0(a0)
  addi a0, a0, 4
  addi t3, t3, 1
  blt t3, t2, 1b

  li t1, 0x5a5a0001
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1

  // M mode: the range ends on the last byte of the scratchpad
  li a0, SPM_TOP
  vse32.v v8, (a0)
  lw t2, 12(a0)
  CHECK(t2, 0x5a5a0001, 1)
  vle32.v v9, (a0)
  li a2, OUT
  vse32.v v9, (a2)
  lw t2, 12(a2)
  CHECK(t2, 0x5a5a0001, 2)

  // vl changes between two accesses: 2 words, then 4
  li a0, BUF + 0x20
  vsetivli a1, 2, e32, m1, ta, ma
  vse32.v v8, (a0)
  li t1, 0x5a5a0002
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1
  li a0, BUF + 0x30
  vsetivli a1, 1, e32, m1, ta, ma
  vse32.v v8, (a0)
  vsetivli a1, 3, e32, m1, ta, ma
  vse32.v v8, (a0)
  lw t2, 8(a0)
  CHECK(t2, 0x5a5a0002, 3)

  TO_USER(user_part)

user_part:
  vsetivli a1, 4, e32, m1, ta, ma
  // U mode: the range ends on the last byte of the TOR entry, then of the NAPOT entry
  li a0, BUF + 0xF0
  vle32.v v10, (a0)
  vse32.v v8, (a0)
  lw t2, 12(a0)
  CHECK(t2, 0x5a5a0002, 4)
  li a0, BUF + 0x1F0
  vle32.v v11, (a0)
  li a2, OUT + 0x10
  vse32.v v11, (a2)

  // a load straddling the TOR and the NAPOT entry fails the check and passes element by
  // element, and so does one straddling the NAPOT entry and entry 7
  li a0, BUF + 0xF8
  vle32.v v12, (a0)
  li a2, OUT + 0x20
  vse32.v v12, (a2)
  lw t2, 8(a2)
  lw t3, 8(a0)
  bne t2, t3, 9f
  li a0, BUF + 0x1F8
  vle32.v v13, (a0)
  li a2, OUT + 0x30
  vse32.v v13, (a2)

  // vl 1 from the last strip, then vsetvli right before a store whose new range crosses into
  // the read-only entry: element 1 faults, element 0 is written
  vsetivli a1, 1, e32, m1, ta, ma
  li a3, 4
  li a0, BUF + 0xFC
  EXPECT_TRAP
  vsetvli a1, a3, e32, m1, ta, ma
store_cross:
  vse32.v v8, (a0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 5)
  CHECK(s9, BUF + 0x100, 6)
  CHECK_ADDR(s8, store_cross, 7)
  csrr t2, vstart
  CHECK(t2, 1, 8)
  lw t2, 0(a0)
  CHECK(t2, 0x5a5a0002, 9)
  csrwi vstart, 0
  j after_user
9:
  li a0, 10
  j fail

after_user:
  // back in M mode: vl 1, then vsetvli right before a store and an overlapping load behind it
  li a0, BUF + 0x40
  li t1, 0x5a5a0003
  vsetivli a1, 4, e32, m1, ta, ma
  vmv.v.x v8, t1
  vsetivli a1, 1, e32, m1, ta, ma
  vsetvli a1, a3, e32, m1, ta, ma
  vse32.v v8, (a0)
  lw t2, 12(a0)
  CHECK(t2, 0x5a5a0003, 11)

  // and right before a load with an overlapping store behind it
  li a0, BUF + 0x50
  li t1, 0x0badcafe
  vsetivli a1, 1, e32, m1, ta, ma
  vsetvli a1, a3, e32, m1, ta, ma
  vle32.v v14, (a0)
  sw t1, 12(a0)
  li a2, OUT + 0x40
  vse32.v v14, (a2)
  lw t2, 12(a2)
  CHECK(t2, 0x01000017, 12)

  // MPRV with MPP = U makes the next store a user store into the read-only NAPOT entry
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x20000
  li a0, BUF + 0x100
  EXPECT_TRAP
  csrs mstatus, t0
mprv_store:
  vse32.v v8, (a0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 13)
  CHECK(s9, BUF + 0x100, 14)
  CHECK_ADDR(s8, mprv_store, 15)
  csrr t2, vstart
  CHECK(t2, 0, 16)
  li t0, 0x20000
  csrc mstatus, t0

  // MPRV cleared right before the store: M mode passes the unlocked entry
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x20000
  csrs mstatus, t0
  csrc mstatus, t0
  vse32.v v8, (a0)
  lw t2, 4(a0)
  CHECK(t2, 0x5a5a0003, 17)

  // a pmpcfg write right before the store makes the TOR entry read-only for it (MPRV, U)
  li a0, BUF + 0x10
  li t1, CFG_R
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x20000
  csrs mstatus, t0
  EXPECT_TRAP
  csrw pmpcfg0, t1
pmp_store:
  vse32.v v8, (a0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 18)
  CHECK(s9, BUF + 0x10, 19)
  CHECK_ADDR(s8, pmp_store, 20)
  li t0, 0x20000
  csrc mstatus, t0

  // and a pmpcfg write that grants write again right before the next one
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x20000
  csrs mstatus, t0
  li t1, CFG_RW
  csrw pmpcfg0, t1
  vse32.v v8, (a0)
  csrc mstatus, t0
  lw t2, 12(a0)
  CHECK(t2, 0x5a5a0003, 21)
  j pass
