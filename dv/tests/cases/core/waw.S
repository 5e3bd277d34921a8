// plusargs: +remote_min=12 +remote_max=24 +local_extra=0
#include "core_test.h"

// offsets with bits [6:5] zero are in the hart's own tile
#define LOCAL0   0x00
#define LOCAL1   0x84
#define REMOTE0  0x20
#define REMOTE1  0x64

  .text
  .option norvc
  .globl test_main
test_main:
  la s0, buffer
  li t1, 0x1111
  sw t1, LOCAL0(s0)
  li t1, 0x2222
  sw t1, LOCAL1(s0)
  li t1, 0x3333
  sw t1, REMOTE0(s0)
  li t1, 0x4444
  sw t1, REMOTE1(s0)
  fence

  // lw a5 remote, then lw a5 local
  lw a5, REMOTE0(s0)
  lw a5, LOCAL0(s0)
  mv a6, a5
  CHECK(a6, 0x1111, 1)
  fence
  CHECK(a5, 0x1111, 2)

  // lw a5 remote, then li a5, 1
  lw a5, REMOTE0(s0)
  li a5, 1
  mv a6, a5
  CHECK(a6, 1, 3)
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  CHECK(a5, 1, 4)

  // compressed forms
  lw a5, REMOTE1(s0)
  .option rvc
  c.li a5, 7
  .option norvc
  addi a6, a5, 0
  CHECK(a6, 7, 5)
  lw a5, REMOTE1(s0)
  .option rvc
  c.lw a5, 4(s0)
  .option norvc
  fence
  CHECK(a5, 0, 6)

  // an AMO and a load to the same register
  lw a5, REMOTE0(s0)
  addi t2, s0, LOCAL1
  amoadd.w a5, zero, (t2)
  fence
  CHECK(a5, 0x2222, 7)

  // two loads outstanding, the older one slow, each read
  lw a4, REMOTE1(s0)
  lw a5, LOCAL1(s0)
  add a6, a4, a5
  CHECK(a6, 0x6666, 8)

  // a slow load followed by a multiply and a divide into the same register
  lw a5, REMOTE0(s0)
  mul a5, t1, t1
  mv a6, a5
  li t0, 0x4444 * 0x4444
  bne a6, t0, waw_fail
  lw a5, REMOTE0(s0)
  li t2, 3
  divu a5, t1, t2
  mv a6, a5
  CHECK(a6, 0x16c1, 9)

  // a slow load whose register is written by a CSR read
  lw a5, REMOTE0(s0)
  csrr a5, mhartid
  mv a6, a5
  CHECK(a6, 0, 10)
  j pass

waw_fail:
  li a0, 11
  j fail

  .data
  .align 7
buffer:
  .fill 64, 4, 0
