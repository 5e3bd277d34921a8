// spike: no
#include "core_test.h"

#define MIE_BUSERR (1 << 16)

  .text
  .option norvc
  .globl test_main
test_main:
  li s0, SPM_ERR_BASE
  la s1, buffer

  // no trap: the error load completes and only sets mip bit 16
  li a1, 0x5a5a
  sw a1, 0(s1)
  lw a2, 0x40(s0)
  lw a3, 0(s1)
  CHECK(a3, 0x5a5a, 1)
  fence
  li t2, 20
1:
  addi t2, t2, -1
  bnez t2, 1b
  csrr t1, mip
  li t0, MIE_BUSERR
  and t1, t1, t0
  CHECK(t1, MIE_BUSERR, 2)

  // sticky until cleared by software
  li t2, 20
1:
  addi t2, t2, -1
  bnez t2, 1b
  csrr t1, mip
  and t1, t1, t0
  CHECK(t1, MIE_BUSERR, 3)
  csrc mip, t0
  csrr t1, mip
  and t1, t1, t0
  CHECK(t1, 0, 4)

  // taken as an interrupt when enabled, from a store and from an AMO
  csrs mie, t0
  csrsi mstatus, 8
  sw a1, 0x84(s0)
  fence
  li t2, 50
1:
  addi t2, t2, -1
  bnez t2, 1b
  la t0, irq_count
  lw t1, 64(t0)
  CHECK(t1, 1, 5)

  amoadd.w a2, a1, (s0)
  fence
  li t2, 50
1:
  addi t2, t2, -1
  bnez t2, 1b
  la t0, irq_count
  lw t1, 64(t0)
  CHECK(t1, 2, 6)

  // two error loads in flight together
  lw a2, 0x100(s0)
  lw a4, 0x124(s0)
  fence
  li t2, 50
1:
  addi t2, t2, -1
  bnez t2, 1b
  la t0, irq_count
  lw t1, 64(t0)
  li t0, 3
  bltu t1, t0, bad_count

  // later accesses work normally
  lw a3, 0(s1)
  CHECK(a3, 0x5a5a, 8)
  j pass

bad_count:
  li a0, 7
  j fail

  .data
  .align 7
buffer:
  .fill 8, 4, 0
