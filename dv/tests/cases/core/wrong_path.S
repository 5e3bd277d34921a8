#include "core_test.h"

  .text
  .option norvc
  .globl test_main
test_main:
  la s0, buffer
  li s3, SPM_ERR_BASE
  li a1, 0x77
  li s2, 40
  li a3, 0
  li a4, 0
  csrw mscratch, zero

  // taken branches over faulting, storing and CSR-writing instructions;
  // the direction alternates to defeat the BHT
loop:
  andi t1, s2, 1
  beqz t1, even
  bnez t1, odd
  sw a1, 0(s0)
  .word 0
  lw a2, 0(zero)
  csrw mscratch, a1
  ecall
  lw a2, 0(s3)
  sb a1, 0x44(s0)
even:
  addi a3, a3, 1
  j next
  sw a1, 4(s0)
  ebreak
  mret
  lw a2, 0x10(s3)
odd:
  addi a4, a4, 1
next:
  jal t2, skip
  amoadd.w a2, a1, (s0)
  fence.i
  .word 0xffffffff
skip:
  addi s2, s2, -1
  bnez s2, loop

  // a branch taken only on the last pass leaves stores behind it the other times
  li s2, 10
1:
  li t1, 1
  beq s2, t1, 2f
  sw s2, 8(s0)
2:
  addi s2, s2, -1
  bnez s2, 1b

  // JALR targets that change on every pass
  li s2, 12
  li a5, 0
3:
  la t1, target_a
  andi t2, s2, 1
  beqz t2, 4f
  la t1, target_b
4:
  jalr ra, 0(t1)
  addi s2, s2, -1
  bnez s2, 3b
  CHECK(a5, 6 * 3 + 6 * 5, 1)

  // calls with rd equal to rs1
  la t1, target_c
  jalr t1, 0(t1)
  la ra, target_b
  jalr ra, 0(ra)
  CHECK(a5, 48 + 7 + 5, 10)

  // nothing was stored, written or faulted on the wrong paths
  lw a2, 0(s0)
  CHECK(a2, 0, 2)
  lw a2, 4(s0)
  CHECK(a2, 0, 3)
  lw a2, 0x44(s0)
  CHECK(a2, 0, 4)
  lw a2, 8(s0)
  CHECK(a2, 2, 5)
  csrr a2, mscratch
  CHECK(a2, 0, 6)
  csrr a2, mip
  li t1, 1 << 16
  and a2, a2, t1
  CHECK(a2, 0, 7)
  CHECK(a3, 20, 8)
  CHECK(a4, 20, 9)
  j pass

target_a:
  addi a5, a5, 3
  ret
target_b:
  addi a5, a5, 5
  .option rvc
  c.jr ra
  .option norvc
target_c:
  addi a5, a5, 7
  jr t1

  .data
  .align 7
buffer:
  .fill 32, 4, 0
