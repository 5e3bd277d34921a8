// minimal: no
#include "core_test.h"

#define CFG_R     0x01
#define CFG_W     0x02
#define CFG_X     0x04
#define CFG_TOR   0x08
#define CFG_NA4   0x10
#define CFG_NAPOT 0x18
#define CFG_L     0x80

// run a U-mode snippet that ends in ecall or traps
#define RUN_USER(label, cause, code) \
  la s11, 1f;                        \
  TO_USER(label);                    \
1:                                   \
  CHECK_CAUSE(cause, code)

  .text
  .option norvc
  .globl test_main
test_main:
  la s0, area

  // entry 1: TOR [area, area+64) read only
  // entry 2: NA4 at area+128, no access
  // entry 3: NAPOT 32 bytes at area+256, execute only
  // entry 4: NAPOT 64 bytes over user_noexec, read only
  srli t1, s0, 2
  csrw pmpaddr0, t1
  addi t1, s0, 64
  srli t1, t1, 2
  csrw pmpaddr1, t1
  addi t1, s0, 128
  srli t1, t1, 2
  csrw pmpaddr2, t1
  addi t1, s0, 256
  srli t1, t1, 2
  ori t1, t1, 0x3
  csrw pmpaddr3, t1
  la t1, user_noexec
  srli t1, t1, 2
  ori t1, t1, 0x7
  csrw pmpaddr4, t1
  li t1, ((CFG_NAPOT | CFG_X) << 24) | (CFG_NA4 << 16) | ((CFG_TOR | CFG_R) << 8)
  csrw pmpcfg0, t1
  li t1, ((CFG_NAPOT | CFG_R | CFG_W | CFG_X) << 24) | (CFG_NAPOT | CFG_R)
  csrw pmpcfg1, t1
  csrr a1, pmpcfg0
  csrr a2, pmpcfg1
  csrr a3, pmpaddr3

  // TOR: read allowed, write and AMO refused ahead of entry 7
  RUN_USER(user_tor_read, CAUSE_ECALL_U, 1)
  CHECK(a4, 0x0badcafe, 2)
  RUN_USER(user_tor_write, CAUSE_STORE_FAULT, 3)
  addi t1, s0, 8
  bne s9, t1, pmp_fail
  RUN_USER(user_tor_amo, CAUSE_STORE_FAULT, 4)
  RUN_USER(user_tor_above, CAUSE_ECALL_U, 5)

  // NA4: exactly one word
  RUN_USER(user_na4, CAUSE_LOAD_FAULT, 6)
  addi t1, s0, 128
  bne s9, t1, pmp_fail
  RUN_USER(user_na4_next, CAUSE_ECALL_U, 7)

  // NAPOT: 32 bytes
  RUN_USER(user_napot, CAUSE_LOAD_FAULT, 8)
  RUN_USER(user_napot_last, CAUSE_LOAD_FAULT, 9)
  RUN_USER(user_napot_next, CAUSE_ECALL_U, 10)

  // fetch from a region without X
  RUN_USER(user_noexec, CAUSE_FETCH_FAULT, 11)
  CHECK_ADDR(s9, user_noexec, 12)
  RUN_USER(user_call_noexec, CAUSE_FETCH_FAULT, 13)

  // M mode ignores unlocked entries
  lw a4, 128(s0)
  sw a4, 8(s0)
  lw a4, 256(s0)

  // MPRV with MPP = U applies U permissions to M-mode data accesses
  li t1, 0x1800
  csrc mstatus, t1
  li t1, 1 << 17
  csrs mstatus, t1
  EXPECT_TRAP
  lw a4, 128(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_LOAD_FAULT, 14)
  li t1, 1 << 17
  csrc mstatus, t1

  // entry 5: locked NA4 at area+512, read only, also for M mode
  addi t1, s0, 512
  srli t1, t1, 2
  csrw pmpaddr5, t1
  li t1, ((CFG_NAPOT | CFG_R | CFG_W | CFG_X) << 24) | ((CFG_L | CFG_NA4 | CFG_R) << 8) | \
         (CFG_NAPOT | CFG_R)
  csrw pmpcfg1, t1
  lw a4, 512(s0)
  EXPECT_TRAP
  sw a4, 512(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 15)
  sw a4, 516(s0)

  // a locked entry ignores writes to its configuration and address
  csrw pmpaddr5, zero
  csrr a5, pmpaddr5
  addi t1, s0, 512
  srli t1, t1, 2
  bne a5, t1, pmp_fail
  li t1, (CFG_NAPOT | CFG_R | CFG_W | CFG_X) << 24
  csrw pmpcfg1, t1
  csrr a5, pmpcfg1
  li t1, ((CFG_NAPOT | CFG_R | CFG_W | CFG_X) << 24) | ((CFG_L | CFG_NA4 | CFG_R) << 8)
  bne a5, t1, pmp_fail
  EXPECT_TRAP
  sw a4, 512(s0)
  TRAP_DONE
  CHECK_CAUSE(CAUSE_STORE_FAULT, 16)
  RUN_USER(user_locked, CAUSE_STORE_FAULT, 17)
  j pass

pmp_fail:
  li a0, 18
  j fail

user_tor_read:
  lw a4, 8(s0)
  ecall
user_tor_write:
  sw a4, 8(s0)
  ecall
user_tor_amo:
  addi t2, s0, 60
  amoadd.w a5, a4, (t2)
  ecall
user_tor_above:
  sw a4, 64(s0)
  lw a5, 64(s0)
  ecall
user_na4:
  lw a5, 128(s0)
  ecall
user_na4_next:
  lw a5, 132(s0)
  lw a5, 124(s0)
  sb a5, 133(s0)
  ecall
user_napot:
  lw a5, 256(s0)
  ecall
user_napot_last:
  lbu a5, 287(s0)
  ecall
user_napot_next:
  lw a5, 288(s0)
  lw a5, 252(s0)
  ecall
user_call_noexec:
  jal ra, user_noexec
  ecall
user_locked:
  sw a4, 516(s0)
  lw a5, 512(s0)
  sw a4, 512(s0)
  ecall

  .align 6
user_noexec:
  li a5, 1
  ecall

  .data
  .align 10
area:
  .word 0, 0, 0x0badcafe, 0
  .fill 252, 4, 0
