// vector: yes
// vcompare: no
// Turning mstatus.VS on in both builds: with the vector units the vector CSRs and a vset work,
// without them VS and SD stay 0 and every vector encoding and CSR is illegal.
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, 0x600
  csrs mstatus, t0
  csrr a0, mstatus
  li s1, 0
  la s11, 1f
  vsetivli a1, 3, e16, m1, ta, ma
  li s1, 1
1:
  mv a2, s10
  li s10, 0
  la s11, 1f
  csrr a1, vlenb
1:
  mv a3, s10
  li s10, 0
  la s11, 1f
  csrwi vxrm, 2
1:
  mv a4, s10
  li s10, 0
  la s11, 1f
  vadd.vi v2, v4, 5
1:
  mv a5, s10
  li s11, 0
  csrr a0, mstatus
  beqz s1, 2f
  csrr a1, vl
2:
  j pass
