// plusargs: +remote_min=10 +remote_max=30
#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  la s0, buffer
  li a1, 0x1234

  // remote store, fence, load it back
  sw a1, 0x20(s0)
  fence
  lw a2, 0x20(s0)
  CHECK(a2, 0x1234, 1)

  // two remote loads outstanding at a fence
  lw a2, 0x20(s0)
  lw a3, 0x44(s0)
  fence rw, rw
  add a4, a2, a3
  CHECK(a4, 0x1234, 2)

  // sub-word stores and an AMO before fences of each kind
  sb a1, 0x61(s0)
  fence w, w
  sh a1, 0x62(s0)
  fence r, rw
  amoor.w a5, a1, (s0)
  fence
  lw a2, 0x60(s0)
  CHECK(a2, 0x12343400, 3)

  // fence.i behind a remote store
  sw a1, 0x24(s0)
  fence.i
  lw a2, 0x24(s0)
  CHECK(a2, 0x1234, 4)

  // a loop of stores and fences
  li t2, 20
  mv t1, s0
1:
  sw t2, 0x20(t1)
  fence
  lw a2, 0x20(t1)
  bne a2, t2, fence_fail
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 1b
  j pass

fence_fail:
  li a0, 5
  j fail

  .data
  .align 7
buffer:
  .fill 64, 4, 0
