#ifndef CORE_TEST_H
#define CORE_TEST_H

// WINDOW
#define WINDOW_BASE     0x10000000
#define SPM_ERR_BASE    0x1007E000
#define SPM_END         0x10080000
#define REG_BASE        0x10080000

// TESTBENCH REGISTERS (tri_sync offsets and spare tri_ctrl offsets)
#define TB_MTIME_LO     0x10081000
#define TB_MTIME_HI     0x10081004
#define TB_EVENT_SEND   0x10081010
#define TB_MSIP         0x10081100
#define TB_MTIMECMP_LO  0x10081200
#define TB_MTIMECMP_HI  0x10081204
#define TB_IRQ_EXT      0x10080F00
#define TB_IRQ_DMA      0x10080F04
#define TB_EVENT_DELAY  0x10080F08
#define TB_EXT_DELAY    0x10080F0C
#define TB_PATCH_ADDR   0x10080F10
#define TB_PATCH_DATA   0x10080F14

// FETCH ERROR LINES
#define FETCH_ERR_BASE  0x8007F000

// CAUSES
#define CAUSE_FETCH_MISALIGNED  0
#define CAUSE_FETCH_FAULT       1
#define CAUSE_ILLEGAL           2
#define CAUSE_BREAKPOINT        3
#define CAUSE_LOAD_MISALIGNED   4
#define CAUSE_LOAD_FAULT        5
#define CAUSE_STORE_MISALIGNED  6
#define CAUSE_STORE_FAULT       7
#define CAUSE_ECALL_U           8
#define CAUSE_ECALL_M           11

// Expect a trap from the instruction that follows. The handler returns to
// label 1 in M mode with mcause in s10, mtval in s9 and mepc in s8.
#define EXPECT_TRAP         la s11, 1f
#define TRAP_DONE           1:

// Check a register against a constant, fail with the given code.
#define CHECK(reg, value, code) \
  li t6, value;                 \
  beq reg, t6, 2f;              \
  li a0, code;                  \
  j fail;                       \
2:

// Check a register against the address of a label.
#define CHECK_ADDR(reg, label, code) \
  la t6, label;                 \
  beq reg, t6, 2f;              \
  li a0, code;                  \
  j fail;                       \
2:

#define CHECK_CAUSE(value, code) CHECK(s10, value, code)
#define CHECK_TVAL(value, code)  CHECK(s9, value, code)
#define CHECK_EPC(value, code)   CHECK(s8, value, code)

// Continue at a label in U mode.
#define TO_USER(label)          \
  li t0, 0x1800;                \
  csrc mstatus, t0;             \
  la t0, label;                 \
  csrw mepc, t0;                \
  mret

#endif
