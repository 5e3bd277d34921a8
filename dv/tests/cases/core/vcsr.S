// vector: yes
// vcompare: no
// minimal: no
// Vector CSRs, mstatus.VS and SD against the reference.
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  // VS is off after reset: vector CSRs and instructions are illegal
  csrr a0, mstatus
  EXPECT_TRAP
  csrr a1, vl
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 1)
  EXPECT_TRAP
  vsetvli a1, x0, e8, m1, ta, ma
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 2)
  EXPECT_TRAP
  csrwi vxrm, 1
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 3)

  // Initial: reads leave it, a vector CSR write makes it dirty with SD
  li t0, 0x200
  csrs mstatus, t0
  csrr a0, mstatus
  csrr a1, vl
  csrr a2, vtype
  csrr a3, vlenb
  csrr a4, vstart
  csrr a5, vxrm
  csrr a6, vxsat
  csrr a7, vcsr
  csrr a0, mstatus
  csrwi vxrm, 3
  csrr a0, mstatus
  csrr a5, vxrm
  csrr a7, vcsr

  // Clean, then a vset makes it dirty
  li t0, 0x600
  csrc mstatus, t0
  li t0, 0x400
  csrs mstatus, t0
  csrr a0, mstatus
  vsetivli a1, 4, e32, m1, ta, ma
  csrr a0, mstatus

  // Clean, then an arithmetic instruction makes it dirty
  li t0, 0x200
  csrc mstatus, t0
  csrr a0, mstatus
  vadd.vv v1, v2, v3
  csrr a0, mstatus

  // vcsr holds vxrm and vxsat
  csrwi vcsr, 7
  csrr a5, vxrm
  csrr a6, vxsat
  csrwi vxsat, 0
  csrr a7, vcsr
  csrwi vxrm, 2
  csrr a7, vcsr
  li t0, -1
  csrw vcsr, t0
  csrr a7, vcsr
  csrw vxrm, t0
  csrr a5, vxrm
  csrci vcsr, 1
  csrr a7, vcsr
  csrwi vcsr, 0

  // saturation sets vxsat once the vector unit has finished
  vsetivli a1, 4, e8, m1, ta, ma
  vmv.v.i v4, -1
  vsaddu.vi v5, v4, 3
  csrr a6, vxsat
  csrwi vxsat, 0
  vsaddu.vi v5, v4, 0
  csrr a6, vxsat

  // read-only vector CSRs
  EXPECT_TRAP
  csrw vl, a1
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 4)
  EXPECT_TRAP
  csrw vtype, a1
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 5)
  EXPECT_TRAP
  csrwi vlenb, 0
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 6)
  csrr a1, misa

  // user mode may use the vector unit
  la s11, 1f
  TO_USER(user_vector)
1:
  csrr a1, vl
  csrr a5, vxrm

  // off again: everything vector traps, mstatus reads 0 in VS and SD
  li t0, 0x600
  csrc mstatus, t0
  csrr a0, mstatus
  EXPECT_TRAP
  vadd.vv v1, v2, v3
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 7)
  EXPECT_TRAP
  csrr a1, vlenb
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ILLEGAL, 8)
  j pass

user_vector:
  vsetivli a1, 6, e16, m2, ta, ma
  csrwi vxrm, 1
  ecall
