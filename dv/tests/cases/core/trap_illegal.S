#include "core_test.h"

#define ILLEGAL(encoding, code)        \
  EXPECT_TRAP;                     \
  .word encoding;                      \
  TRAP_DONE;                       \
  CHECK_CAUSE(CAUSE_ILLEGAL, code)

#define ILLEGAL_C(encoding, code)      \
  EXPECT_TRAP;                     \
  .half encoding;                      \
  TRAP_DONE;                       \
  CHECK_CAUSE(CAUSE_ILLEGAL, code)

  .text
  .option norvc
  .globl test_main
test_main:
  ILLEGAL(0x00000000, 1)
  ILLEGAL(0xffffffff, 2)
  ILLEGAL_C(0x0000, 3)
  .align 2

  // vector encodings: vsetvli, vadd.vv, vle32.v, vse32.v, vsetvl, vmv.x.s
  ILLEGAL(0x0d0372d7, 4)
  ILLEGAL(0x022180d7, 5)
  ILLEGAL(0x02056087, 6)
  ILLEGAL(0x020560a7, 7)
  ILLEGAL(0x807372d7, 8)
  ILLEGAL(0x42102557, 9)

  // reserved compressed encodings: c.lui ra with zero immediate, c.jr x0
  ILLEGAL_C(0x6081, 10)
  .align 2
  ILLEGAL_C(0x8002, 11)
  .align 2

  // a CSR that does not exist, and a write to a read-only CSR
  EXPECT_TRAP
  csrr a0, 0x7c0
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 12)
  EXPECT_TRAP
  csrw mvendorid, a0
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 13)
  EXPECT_TRAP
  csrw mhartid, zero
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 14)

  // supervisor CSRs and instructions are absent
  EXPECT_TRAP
  csrr a0, sstatus
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 15)
  EXPECT_TRAP
  sret
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 16)

  // every vector major opcode, F and D loads, stores and arithmetic, custom
  // opcodes and RV64-only forms, with random fields
  .irp word, 0x52e68457, 0xf2a71dd7, 0x269e2d57, 0x65133757, 0xa6a3c457, 0x0c5c5fd7
  ILLEGAL(\word, 30)
  .endr
  .irp word, 0x128b6f57, 0xd23f7857, 0x892f8007, 0x18188827, 0x5d9da987, 0x9531a827
  ILLEGAL(\word, 31)
  .endr
  .irp word, 0x0ed93407, 0xe8e23da7, 0x81e75e87, 0x36f655a7, 0x09996087, 0x1600e327
  ILLEGAL(\word, 32)
  .endr
  .irp word, 0x6f037707, 0x6b0d74a7, 0x3d9c1753, 0x8d111ec3, 0x0f21ed8b, 0xf28c102b
  ILLEGAL(\word, 33)
  .endr
  .irp word, 0xa170b31b, 0x93bd04bb, 0x95e63a83, 0x658cba23
  ILLEGAL(\word, 34)
  .endr

  // compressed F and D loads and stores
  .irp half, 0x6194, 0xff3c, 0x6792, 0xe17e, 0x31d0, 0xbb78, 0x24c2, 0xa946
  ILLEGAL_C(\half, 35)
  .endr
  .align 2

  // a trapped instruction writes no register
  li a0, 77
  EXPECT_TRAP
  .word 0x42102557
  TRAP_DONE
  CHECK(a0, 77, 17)

  // machine CSRs and mret from U mode
  la s11, 1f
  TO_USER(user_mret)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 18)
  la s11, 1f
  TO_USER(user_csr)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 19)
  la s11, 1f
  TO_USER(user_cycle)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 20)

  // WFI in U mode with mstatus.TW set
  li t1, 1 << 21
  csrs mstatus, t1
  la s11, 1f
  TO_USER(user_wfi)
1:
  CHECK_CAUSE(CAUSE_ILLEGAL, 21)
  li t1, 1 << 21
  csrc mstatus, t1
  j pass

user_wfi:
  wfi
user_mret:
  mret
user_csr:
  csrr a0, mscratch
user_cycle:
  // mcounteren is zero after reset
  rdcycle a0
