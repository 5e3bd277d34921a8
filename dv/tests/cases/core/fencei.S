// spike: no
#include "core_test.h"

#define LI_A0_2   0x00200513
#define LI_A0_3   0x00300513
#define ADDI_A0_9 0x00950513

  .text
  .option norvc
  .globl test_main
test_main:
  jal ra, patched
  CHECK(a0, 1, 1)

  // rewrite the first instruction of the function while it sits in the line buffer
  li t0, TB_PATCH_ADDR
  la t1, patched
  sw t1, 0(t0)
  li t1, LI_A0_2
  sw t1, 4(t0)
  fence
  fence.i
  jal ra, patched
  CHECK(a0, 2, 2)

  // the same with the patched code in the current line
  li t0, TB_PATCH_ADDR
  la t1, inline_code
  sw t1, 0(t0)
  li t1, LI_A0_3
  sw t1, 4(t0)
  fence
  fence.i
inline_code:
  li a0, 1
  CHECK(a0, 3, 3)

  // a jump the predictor has learned, rewritten into an add
  li s2, 4
1:
  jal ra, jump_func
  CHECK(a0, 0, 4)
  addi s2, s2, -1
  bnez s2, 1b
  li t0, TB_PATCH_ADDR
  la t1, jump_site
  sw t1, 0(t0)
  li t1, ADDI_A0_9
  sw t1, 4(t0)
  fence
  fence.i
  jal ra, jump_func
  CHECK(a0, 10, 5)
  jal ra, jump_func
  CHECK(a0, 10, 6)
  j pass

  .align 5
jump_func:
  li a0, 0
jump_site:
  j 1f
  addi a0, a0, 1
1:
  ret

  .align 5
patched:
  li a0, 1
  ret
