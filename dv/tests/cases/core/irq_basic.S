// spike: no
#include "core_test.h"

#define MIE_MSI   (1 << 3)
#define MIE_MTI   (1 << 7)
#define MIE_MEI   (1 << 11)
#define MIE_DMA   (1 << 17)
#define MIE_BUSERR (1 << 16)

// wait until irq_count[cause] reaches count, or fail
#define WAIT_IRQ(cause, count, code)   \
  li t2, 2000;                         \
3:                                     \
  la t0, irq_count;                    \
  lw t1, 4 * cause(t0);                \
  li t0, count;                        \
  beq t1, t0, 4f;                      \
  addi t2, t2, -1;                     \
  bnez t2, 3b;                         \
  li a0, code;                         \
  j fail;                              \
4:

  .text
  .option norvc
  .globl test_main
test_main:
  li t0, MIE_MSI | MIE_MTI | MIE_MEI | MIE_DMA
  csrw mie, t0
  csrsi mstatus, 8

  // software interrupt
  li t0, TB_MSIP
  li t1, 1
  sw t1, 0(t0)
  WAIT_IRQ(3, 1, 1)

  // timer interrupt from mtimecmp
  li t0, TB_MTIME_LO
  sw zero, 0(t0)
  sw zero, 4(t0)
  li t0, TB_MTIMECMP_HI
  sw zero, 0(t0)
  li t1, 300
  sw t1, -4(t0)
  WAIT_IRQ(7, 1, 2)

  // external interrupt
  li t0, TB_IRQ_EXT
  li t1, 1
  sw t1, 0(t0)
  WAIT_IRQ(11, 1, 3)

  // DMA local interrupt
  li t0, TB_IRQ_DMA
  li t1, 1
  sw t1, 0(t0)
  WAIT_IRQ(17, 1, 4)

  // a masked source stays pending in mip and is not taken
  li t0, MIE_MEI
  csrc mie, t0
  li t0, TB_IRQ_EXT
  li t1, 1
  sw t1, 0(t0)
  fence
  li t2, 50
1:
  addi t2, t2, -1
  bnez t2, 1b
  csrr t1, mip
  li t0, MIE_MEI
  and t1, t1, t0
  CHECK(t1, MIE_MEI, 5)
  la t0, irq_count
  lw t1, 44(t0)
  CHECK(t1, 1, 6)
  li t0, MIE_MEI
  csrs mie, t0
  WAIT_IRQ(11, 2, 7)

  // with MIE clear, three sources are raised together; they are taken one
  // at a time in priority order MEI, MSI, MTI once MIE is set
  csrci mstatus, 8
  la t0, irq_log_index
  sw zero, 0(t0)
  li t0, TB_MSIP
  li t1, 1
  sw t1, 0(t0)
  li t0, TB_IRQ_EXT
  sw t1, 0(t0)
  li t0, TB_MTIME_LO
  sw zero, 0(t0)
  li t0, TB_MTIMECMP_HI
  sw zero, 0(t0)
  sw zero, -4(t0)
  fence
  li t2, 50
1:
  addi t2, t2, -1
  bnez t2, 1b
  la t0, irq_count
  lw t1, 12(t0)
  CHECK(t1, 1, 8)
  csrsi mstatus, 8
  WAIT_IRQ(7, 2, 9)
  la s2, irq_log_index
  lw t1, 0(s2)
  CHECK(t1, 3, 10)
  lw t1, 4(s2)
  CHECK(t1, 11, 11)
  lw t1, 8(s2)
  CHECK(t1, 3, 12)
  lw t1, 12(s2)
  CHECK(t1, 7, 13)

  // vectored mode: cause c enters at base + 4c
  la t0, vector_table
  ori t0, t0, 1
  csrw mtvec, t0
  li t0, TB_MSIP
  li t1, 1
  sw t1, 0(t0)
  WAIT_IRQ(3, 3, 14)
  li t0, TB_IRQ_DMA
  sw t1, 0(t0)
  WAIT_IRQ(17, 2, 15)
  la t0, vector_hits
  lw t1, 0(t0)
  CHECK(t1, 2, 16)

  // exceptions still enter at the base in vectored mode
  EXPECT_TRAP
  ecall
  TRAP_DONE
  CHECK_CAUSE(CAUSE_ECALL_M, 17)
  la t0, trap_entry
  csrw mtvec, t0

  // WFI with MIE clear wakes on a pending enabled interrupt without taking it
  csrci mstatus, 8
  li t0, TB_EXT_DELAY
  li t1, 40
  sw t1, 0(t0)
  wfi
  csrr t1, mip
  li t0, MIE_MEI
  and t1, t1, t0
  CHECK(t1, MIE_MEI, 18)
  la t0, irq_count
  lw t1, 44(t0)
  CHECK(t1, 3, 19)
  csrsi mstatus, 8
  WAIT_IRQ(11, 4, 20)

  // WFI with MIE set: the interrupt is taken after the WFI
  li t0, TB_EXT_DELAY
  li t1, 40
  sw t1, 0(t0)
  fence
wfi_taken:
  wfi
  WAIT_IRQ(11, 5, 21)
  la t0, irq_last_epc
  lw t1, 0(t0)
  la t0, wfi_taken
  beq t1, t0, 1f
  addi t0, t0, 4
  beq t1, t0, 1f
  li a0, 22
  j fail
1:

  // local interrupts rank above the standard ones: bus error, DMA, external
  csrci mstatus, 8
  la s2, irq_log_index
  sw zero, 0(s2)
  li t0, MIE_BUSERR
  csrs mie, t0
  li t1, 1
  li t0, TB_IRQ_EXT
  sw t1, 0(t0)
  li t0, TB_IRQ_DMA
  sw t1, 0(t0)
  li t0, SPM_ERR_BASE
  lw t1, 0(t0)
  fence
  li t2, 50
1:
  addi t2, t2, -1
  bnez t2, 1b
  csrsi mstatus, 8
  WAIT_IRQ(11, 6, 23)
  lw t1, 0(s2)
  CHECK(t1, 3, 24)
  lw t1, 4(s2)
  CHECK(t1, 16, 25)
  lw t1, 8(s2)
  CHECK(t1, 17, 26)
  lw t1, 12(s2)
  CHECK(t1, 11, 27)
  j pass

  .align 6
vector_table:
  .rept 32
  j vector_entry
  .endr
vector_entry:
  csrw mscratch, t0
  la t0, vector_hits
  sw t1, 4(t0)
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  lw t1, 4(t0)
  csrr t0, mscratch
  j trap_entry

  .data
  .align 4
vector_hits:
  .word 0, 0
