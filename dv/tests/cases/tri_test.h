#ifndef TRI_TEST_H
#define TRI_TEST_H

/* WINDOW */
#define WINDOW_BASE 0x10000000
#define CTRL_BASE (WINDOW_BASE + 0x80000)
#define SYNC_BASE (WINDOW_BASE + 0x81000)

#define CTRL_ERR_STATUS (CTRL_BASE + 0x00C)
#define CTRL_ECC_CE_COUNT (CTRL_BASE + 0x014)
#define CTRL_BUSERR_ADDR (CTRL_BASE + 0x020)
#define CTRL_BUSERR_HART (CTRL_BASE + 0x024)
#define SYNC_MTIME_LO (SYNC_BASE + 0x000)
#define SYNC_MTIME_HI (SYNC_BASE + 0x004)
#define SYNC_EVENT_SEND (SYNC_BASE + 0x010)
#define SYNC_MSIP(h) (SYNC_BASE + 0x100 + 4 * (h))
#define SYNC_MTIMECMP_LO(h) (SYNC_BASE + 0x200 + 8 * (h))
#define SYNC_MTIMECMP_HI(h) (SYNC_BASE + 0x204 + 8 * (h))
#define SYNC_BAR_MASK(b) (SYNC_BASE + 0x400 + 16 * (b))
#define SYNC_BAR_ARRIVE(b) (SYNC_BASE + 0x404 + 16 * (b))
#define SYNC_BAR_STATUS(b) (SYNC_BASE + 0x408 + 16 * (b))

/* MAILBOX (shared with the testbench) */
#define MBOX (WINDOW_BASE + 0x7F000)
#define MBOX_STATUS (MBOX + 0x000)
#define MBOX_VALUE (MBOX + 0x040)
#define MBOX_REQ (MBOX + 0x080)
#define MBOX_ACK (MBOX + 0x0C0)
#define MBOX_REQ_ADDR (MBOX + 0x140)
#define MBOX_REQ_DATA (MBOX + 0x180)
#define MBOX_ARG (MBOX + 0x100)
#define MBOX_SEQ (MBOX + 0x1C0)
#define MBOX_PASS 0x600D
#define MBOX_FAIL 0x0BAD0000
#define MBOX_TRAP 0x0BADC000

/* FINAL STATE (one area per hart, written by tri_finish) */
#define STATE_BASE (WINDOW_BASE + 0x78000)
#define STATE_STRIDE 0x400
#define STATE_CSR 0x080 /* mstatus, mepc, mcause, mtval */
#define STATE_VCSR 0x090 /* vtype, vl, vstart, vxsat */
#define STATE_VREG 0x100 /* v0 to v31 */
#define STATE_BYTES 0x300

/* TESTBENCH REQUESTS */
#define ACT_HOST_WRITE32 1
#define ACT_HOST_WRITE8 2
#define ACT_MEM_HOLD 3
#define ACT_MEM_WRITE 4
#define ACT_CHECK_HELD 5
#define ACT_MEM_SLVERR 7
#define ACT_MEM_DECERR 8
#define ACT_IRQ_SET 9
#define ACT_INJECT 10
#define ACT_NONE 11
#define ACT_REPORT 12

#define MSTATUS_VS 0x600
#define MSTATUS_VS_INITIAL 0x200

#define MCAUSE_INSN_FAULT 1
#define MCAUSE_MSI 0x80000003
#define MCAUSE_MTI 0x80000007
#define MCAUSE_MEI 0x8000000B
#define MCAUSE_BUSERR 0x80000010

#ifndef __ASSEMBLER__
#include <stdint.h>

void tb_request(uint32_t action, uint32_t addr, uint32_t data);
void tri_finish(uint32_t code) __attribute__((noreturn));

static inline uint32_t read_csr_mhartid(void)
{
    uint32_t value;
    __asm__ volatile("csrr %0, mhartid" : "=r"(value));
    return value;
}

static inline void fence(void)
{
    __asm__ volatile("fence" ::: "memory");
}

static inline uint32_t load_reserved(volatile uint32_t *addr)
{
    uint32_t value;
    __asm__ volatile("lr.w %0, (%1)" : "=r"(value) : "r"(addr) : "memory");
    return value;
}

static inline uint32_t store_conditional(volatile uint32_t *addr, uint32_t value)
{
    uint32_t fail;
    __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(fail) : "r"(addr), "r"(value) : "memory");
    return fail;
}

static inline uint32_t amo_add(volatile uint32_t *addr, uint32_t value)
{
    uint32_t old;
    __asm__ volatile("amoadd.w %0, %2, (%1)" : "=r"(old) : "r"(addr), "r"(value) : "memory");
    return old;
}
#endif

#endif
