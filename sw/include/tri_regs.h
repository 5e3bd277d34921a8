#ifndef TRI_REGS_H
#define TRI_REGS_H

#include <stdint.h>

/* CLUSTER WINDOW */
#ifndef TRI_WINDOW_BASE
#define TRI_WINDOW_BASE 0x10000000u
#endif

#define TRI_SPM_OFFSET  0x00000u
#define TRI_SPM_SIZE    0x80000u
#define TRI_CTRL_OFFSET 0x80000u
#define TRI_SYNC_OFFSET 0x81000u
#define TRI_DMA_OFFSET  0x82000u
#define TRI_DBG_OFFSET  0x83000u

#define TRI_NUM_HARTS   16u
#define TRI_NUM_BANKS   32u
#define TRI_NUM_REGIONS 4u
#define TRI_NUM_BARRIERS 8u
#define TRI_NUM_PERF_EVENTS 8u

#define TRI_SPM_BASE  (TRI_WINDOW_BASE + TRI_SPM_OFFSET)
#define TRI_REG(offset) (*(volatile uint32_t *)(uintptr_t)(TRI_WINDOW_BASE + (offset)))

/* TRI_CTRL OFFSETS (inside the block) */
#define TRI_CTRL_ID_OFS            0x000u
#define TRI_CTRL_CONFIG_OFS        0x004u
#define TRI_CTRL_FETCH_EN_OFS      0x008u
#define TRI_CTRL_ERR_STATUS_OFS    0x00Cu
#define TRI_CTRL_ERR_IRQ_EN_OFS    0x010u
#define TRI_CTRL_ECC_CE_COUNT_OFS  0x014u
#define TRI_CTRL_ECC_UE_COUNT_OFS  0x018u
#define TRI_CTRL_ECC_LAST_ADDR_OFS 0x01Cu
#define TRI_CTRL_BUSERR_ADDR_OFS   0x020u
#define TRI_CTRL_BUSERR_HART_OFS   0x024u
#define TRI_CTRL_ECC_INJ_CTRL_OFS  0x028u
#define TRI_CTRL_ECC_INJ_MASK_OFS  0x02Cu
#define TRI_CTRL_ECC_INJ_CHECK_OFS 0x030u
#define TRI_CTRL_BOOT_ADDR_OFS(h)    (0x040u + 4u * (uint32_t)(h))
#define TRI_CTRL_REGION_BASE_OFS(r)  (0x080u + 16u * (uint32_t)(r))
#define TRI_CTRL_REGION_LIMIT_OFS(r) (0x084u + 16u * (uint32_t)(r))
#define TRI_CTRL_REGION_CTRL_OFS(r)  (0x088u + 16u * (uint32_t)(r))
#define TRI_CTRL_PERF_LO_OFS(h, e)   (0x400u + 64u * (uint32_t)(h) + 8u * (uint32_t)(e))
#define TRI_CTRL_PERF_HI_OFS(h, e)   (0x404u + 64u * (uint32_t)(h) + 8u * (uint32_t)(e))

/* TRI_CTRL REGISTERS */
#define TRI_CTRL_ID            TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ID_OFS)
#define TRI_CTRL_CONFIG        TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_CONFIG_OFS)
#define TRI_CTRL_FETCH_EN      TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_FETCH_EN_OFS)
#define TRI_CTRL_ERR_STATUS    TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ERR_STATUS_OFS)
#define TRI_CTRL_ERR_IRQ_EN    TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ERR_IRQ_EN_OFS)
#define TRI_CTRL_ECC_CE_COUNT  TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ECC_CE_COUNT_OFS)
#define TRI_CTRL_ECC_UE_COUNT  TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ECC_UE_COUNT_OFS)
#define TRI_CTRL_ECC_LAST_ADDR TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ECC_LAST_ADDR_OFS)
#define TRI_CTRL_BUSERR_ADDR   TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_BUSERR_ADDR_OFS)
#define TRI_CTRL_BUSERR_HART   TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_BUSERR_HART_OFS)
#define TRI_CTRL_ECC_INJ_CTRL  TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ECC_INJ_CTRL_OFS)
#define TRI_CTRL_ECC_INJ_MASK  TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ECC_INJ_MASK_OFS)
#define TRI_CTRL_ECC_INJ_CHECK TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_ECC_INJ_CHECK_OFS)
#define TRI_CTRL_BOOT_ADDR(h)    TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_BOOT_ADDR_OFS(h))
#define TRI_CTRL_REGION_BASE(r)  TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_REGION_BASE_OFS(r))
#define TRI_CTRL_REGION_LIMIT(r) TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_REGION_LIMIT_OFS(r))
#define TRI_CTRL_REGION_CTRL(r)  TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_REGION_CTRL_OFS(r))
#define TRI_CTRL_PERF_LO(h, e)   TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_PERF_LO_OFS(h, e))
#define TRI_CTRL_PERF_HI(h, e)   TRI_REG(TRI_CTRL_OFFSET + TRI_CTRL_PERF_HI_OFS(h, e))

/* TRI_CTRL FIELDS */
#define TRI_CTRL_ID_VALUE 0x54524931u

#define TRI_CONFIG_VECTOR         (1u << 0)
#define TRI_CONFIG_SECDED         (1u << 1)
#define TRI_CONFIG_PMP            (1u << 2)
#define TRI_CONFIG_TILES_SHIFT    4u
#define TRI_CONFIG_TILES_MASK     (0xFu << 4)
#define TRI_CONFIG_CORES_SHIFT    8u
#define TRI_CONFIG_CORES_MASK     (0xFu << 8)
#define TRI_CONFIG_BANKS_SHIFT    12u
#define TRI_CONFIG_BANKS_MASK     (0xFFu << 12)

#define TRI_ERR_CORRECTED     (1u << 0)
#define TRI_ERR_UNCORRECTABLE (1u << 1)
#define TRI_ERR_BUS           (1u << 2)

#define TRI_ECC_LAST_BANK_SHIFT 0u
#define TRI_ECC_LAST_BANK_MASK  (0x1Fu << 0)
#define TRI_ECC_LAST_ROW_SHIFT  5u
#define TRI_ECC_LAST_ROW_MASK   (0xFFFu << 5)

#define TRI_BUSERR_HART_MASK 0xFu

#define TRI_ECC_INJ_ARM        (1u << 0)
#define TRI_ECC_INJ_BANK_SHIFT 8u
#define TRI_ECC_INJ_BANK_MASK  (0x1Fu << 8)
#define TRI_ECC_INJ_CHECK_MASK 0x7Fu

#define TRI_REGION_ADDR_MASK  0x0007FF80u
#define TRI_REGION_CTRL_EN    (1u << 0)
#define TRI_REGION_CTRL_K_SHIFT 4u
#define TRI_REGION_CTRL_K_MASK  (0xFu << 4)
#define TRI_REGION_K_MIN 4u
#define TRI_REGION_K_MAX 14u

/* Performance events, the e of PERF[h][e] */
#define TRI_PERF_CYCLES     0u
#define TRI_PERF_RETIRED    1u
#define TRI_PERF_LOADS      2u
#define TRI_PERF_STORES     3u
#define TRI_PERF_AMOS       4u
#define TRI_PERF_MEM_STALLS 5u
#define TRI_PERF_FETCH_MISSES 6u
#define TRI_PERF_VECTOR     7u

/* TRI_SYNC OFFSETS (inside the block) */
#define TRI_SYNC_MTIME_LO_OFS         0x000u
#define TRI_SYNC_MTIME_HI_OFS         0x004u
#define TRI_SYNC_EVENT_SEND_OFS       0x010u
#define TRI_SYNC_MSIP_OFS(h)          (0x100u + 4u * (uint32_t)(h))
#define TRI_SYNC_MTIMECMP_LO_OFS(h)   (0x200u + 8u * (uint32_t)(h))
#define TRI_SYNC_MTIMECMP_HI_OFS(h)   (0x204u + 8u * (uint32_t)(h))
#define TRI_SYNC_BAR_MASK_OFS(b)      (0x400u + 16u * (uint32_t)(b))
#define TRI_SYNC_BAR_ARRIVE_OFS(b)    (0x404u + 16u * (uint32_t)(b))
#define TRI_SYNC_BAR_STATUS_OFS(b)    (0x408u + 16u * (uint32_t)(b))

/* TRI_SYNC REGISTERS */
#define TRI_SYNC_MTIME_LO       TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_MTIME_LO_OFS)
#define TRI_SYNC_MTIME_HI       TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_MTIME_HI_OFS)
#define TRI_SYNC_EVENT_SEND     TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_EVENT_SEND_OFS)
#define TRI_SYNC_MSIP(h)        TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_MSIP_OFS(h))
#define TRI_SYNC_MTIMECMP_LO(h) TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_MTIMECMP_LO_OFS(h))
#define TRI_SYNC_MTIMECMP_HI(h) TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_MTIMECMP_HI_OFS(h))
#define TRI_SYNC_BAR_MASK(b)    TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_BAR_MASK_OFS(b))
#define TRI_SYNC_BAR_ARRIVE(b)  TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_BAR_ARRIVE_OFS(b))
#define TRI_SYNC_BAR_STATUS(b)  TRI_REG(TRI_SYNC_OFFSET + TRI_SYNC_BAR_STATUS_OFS(b))

/* TRI_SYNC FIELDS */
#define TRI_MSIP_PENDING (1u << 0)
#define TRI_EVENT_HARTS_MASK 0xFFFFu
#define TRI_BAR_MASK_HARTS   0xFFFFu
#define TRI_BAR_STATUS_ARRIVED_MASK 0x0000FFFFu
#define TRI_BAR_STATUS_GEN_SHIFT    16u
#define TRI_BAR_STATUS_GEN_MASK     0xFFFF0000u

/* ACCESSORS */
/* TRI_DMA OFFSETS (inside the block, channel c) */
#define TRI_DMA_NUM_CHANNELS        2u
#define TRI_DMA_DESC_PTR_OFS(c)     (0x000u + 0x40u * (uint32_t)(c))
#define TRI_DMA_CTRL_OFS(c)         (0x004u + 0x40u * (uint32_t)(c))
#define TRI_DMA_STATUS_OFS(c)       (0x008u + 0x40u * (uint32_t)(c))
#define TRI_DMA_CUR_DESC_OFS(c)     (0x00Cu + 0x40u * (uint32_t)(c))
#define TRI_DMA_IRQ_EN_OFS(c)       (0x010u + 0x40u * (uint32_t)(c))
#define TRI_DMA_IRQ_STATUS_OFS(c)   (0x014u + 0x40u * (uint32_t)(c))

#define TRI_DMA_DESC_PTR(c)   TRI_REG(TRI_DMA_OFFSET + TRI_DMA_DESC_PTR_OFS(c))
#define TRI_DMA_CTRL(c)       TRI_REG(TRI_DMA_OFFSET + TRI_DMA_CTRL_OFS(c))
#define TRI_DMA_STATUS(c)     TRI_REG(TRI_DMA_OFFSET + TRI_DMA_STATUS_OFS(c))
#define TRI_DMA_CUR_DESC(c)   TRI_REG(TRI_DMA_OFFSET + TRI_DMA_CUR_DESC_OFS(c))
#define TRI_DMA_IRQ_EN(c)     TRI_REG(TRI_DMA_OFFSET + TRI_DMA_IRQ_EN_OFS(c))
#define TRI_DMA_IRQ_STATUS(c) TRI_REG(TRI_DMA_OFFSET + TRI_DMA_IRQ_STATUS_OFS(c))

#define TRI_DMA_CTRL_START        0x1u
#define TRI_DMA_CTRL_ABORT        0x2u
#define TRI_DMA_STATUS_BUSY       0x1u
#define TRI_DMA_STATUS_ABORTING   0x2u
#define TRI_DMA_STATUS_CODE_SHIFT 8u
#define TRI_DMA_STATUS_CODE_MASK  0xFF00u
#define TRI_DMA_PTR_MASK          0x7FFE0u
#define TRI_DMA_IRQ_DONE          0x1u
#define TRI_DMA_IRQ_ERROR         0x2u

/* DEBUG MODULE (host side only; DMI register a at TRI_DBG_OFFSET + 4a) */
#define TRI_DMI_OFS(a)            (TRI_DBG_OFFSET + 4u * (uint32_t)(a))
#define TRI_DMI_DATA0             0x04u
#define TRI_DMI_DATA1             0x05u
#define TRI_DMI_DMCONTROL         0x10u
#define TRI_DMI_DMSTATUS          0x11u
#define TRI_DMI_HARTINFO          0x12u
#define TRI_DMI_HAWINDOWSEL       0x14u
#define TRI_DMI_HAWINDOW          0x15u
#define TRI_DMI_ABSTRACTCS        0x16u
#define TRI_DMI_COMMAND           0x17u
#define TRI_DMI_ABSTRACTAUTO      0x18u
#define TRI_DMI_PROGBUF(i)        (0x20u + (uint32_t)(i))
#define TRI_DMI_SBCS              0x38u
#define TRI_DMI_SBADDRESS0        0x39u
#define TRI_DMI_SBDATA0           0x3Cu
#define TRI_DMI_HALTSUM0          0x40u
#define TRI_DBG_PROGBUF_WORDS     8u
#define TRI_DBG_PROG_OFFSET       0x83800u

#define TRI_DMCONTROL_HALTREQ         0x80000000u
#define TRI_DMCONTROL_RESUMEREQ       0x40000000u
#define TRI_DMCONTROL_ACKHAVERESET    0x10000000u
#define TRI_DMCONTROL_HASEL           0x04000000u
#define TRI_DMCONTROL_HARTSEL(h)      (((uint32_t)(h) & 0x1Fu) << 16)
#define TRI_DMCONTROL_SETRESETHALTREQ 0x00000008u
#define TRI_DMCONTROL_CLRRESETHALTREQ 0x00000004u
#define TRI_DMCONTROL_NDMRESET        0x00000002u
#define TRI_DMCONTROL_DMACTIVE        0x00000001u

#define TRI_DMSTATUS_NDMRESETPENDING  0x01000000u
#define TRI_DMSTATUS_ALLHAVERESET     0x00080000u
#define TRI_DMSTATUS_ANYHAVERESET     0x00040000u
#define TRI_DMSTATUS_ALLRESUMEACK     0x00020000u
#define TRI_DMSTATUS_ANYRESUMEACK     0x00010000u
#define TRI_DMSTATUS_ALLNONEXISTENT   0x00008000u
#define TRI_DMSTATUS_ANYNONEXISTENT   0x00004000u
#define TRI_DMSTATUS_ALLUNAVAIL       0x00002000u
#define TRI_DMSTATUS_ANYUNAVAIL       0x00001000u
#define TRI_DMSTATUS_ALLRUNNING       0x00000800u
#define TRI_DMSTATUS_ANYRUNNING       0x00000400u
#define TRI_DMSTATUS_ALLHALTED        0x00000200u
#define TRI_DMSTATUS_ANYHALTED        0x00000100u

#define TRI_ABSTRACTCS_BUSY           0x00001000u
#define TRI_ABSTRACTCS_CMDERR_SHIFT   8u
#define TRI_ABSTRACTCS_CMDERR_MASK    0x00000700u
#define TRI_CMDERR_NONE               0u
#define TRI_CMDERR_BUSY               1u
#define TRI_CMDERR_NOT_SUPPORTED      2u
#define TRI_CMDERR_EXCEPTION          3u
#define TRI_CMDERR_HALT_RESUME        4u

/* Access Register command */
#define TRI_AR_SIZE32                 (2u << 20)
#define TRI_AR_POSTINCREMENT          (1u << 19)
#define TRI_AR_POSTEXEC               (1u << 18)
#define TRI_AR_TRANSFER               (1u << 17)
#define TRI_AR_WRITE                  (1u << 16)
#define TRI_AR_REGNO_GPR(n)           (0x1000u + (uint32_t)(n))

#define TRI_SBCS_SBBUSYERROR          0x00400000u
#define TRI_SBCS_SBBUSY               0x00200000u
#define TRI_SBCS_SBREADONADDR         0x00100000u
#define TRI_SBCS_SBACCESS_SHIFT       17u
#define TRI_SBCS_SBAUTOINCREMENT      0x00010000u
#define TRI_SBCS_SBREADONDATA         0x00008000u
#define TRI_SBCS_SBERROR_SHIFT        12u
#define TRI_SBCS_SBERROR_MASK         0x00007000u

/* Debug CSRs and the debug-mode CSR moves through ddata0 (custom-0) */
#define TRI_CSR_TSELECT   0x7A0u
#define TRI_CSR_TDATA1    0x7A1u
#define TRI_CSR_TDATA2    0x7A2u
#define TRI_CSR_TINFO     0x7A4u
#define TRI_CSR_TCONTROL  0x7A5u
#define TRI_CSR_DCSR      0x7B0u
#define TRI_CSR_DPC       0x7B1u
#define TRI_CSR_DSCRATCH0 0x7B2u
#define TRI_CSR_DSCRATCH1 0x7B3u
#define TRI_CSR_DDATA0    0x7C0u
#define TRI_CSR_DDATA1    0x7C1u
#define TRI_DMOVE_TO_CSR(csr)   (((uint32_t)(csr) << 20) | (1u << 12) | 0x0Bu)
#define TRI_DMOVE_FROM_CSR(csr) (((uint32_t)(csr) << 20) | (2u << 12) | 0x0Bu)

/* DMA DESCRIPTOR */
#define TRI_DMA_DIR_TO_SPM   0u
#define TRI_DMA_DIR_FROM_SPM 1u
#define TRI_DMA_DESC_IRQ     0x2u
#define TRI_DMA_NEXT_LINK    0x1u

#define TRI_DMA_CODE_NONE      0x00u
#define TRI_DMA_CODE_OK        0x01u
#define TRI_DMA_CODE_RD_SLVERR 0x02u
#define TRI_DMA_CODE_RD_DECERR 0x03u
#define TRI_DMA_CODE_WR_SLVERR 0x04u
#define TRI_DMA_CODE_WR_DECERR 0x05u
#define TRI_DMA_CODE_SPM_ERR   0x06u
#define TRI_DMA_CODE_BAD_DESC  0x07u
#define TRI_DMA_CODE_ABORTED   0x08u

typedef struct {
    uint32_t src;
    uint32_t dst;
    uint32_t size;       /* [15:0] row bytes, [31:16] rows */
    int32_t src_stride;
    int32_t dst_stride;
    uint32_t ctrl;       /* [0] direction, [1] interrupt */
    uint32_t next;       /* [18:5] offset, [0] link */
    uint32_t status;
} tri_dma_desc_t;

#define TRI_DMA_SIZE(row_bytes, rows) (((uint32_t)(rows) << 16) | ((uint32_t)(row_bytes) & 0xFFFFu))

static inline uint64_t tri_perf_read(uint32_t hart, uint32_t event)
{
    uint32_t high = TRI_CTRL_PERF_HI(hart, event);
    uint32_t low = TRI_CTRL_PERF_LO(hart, event);
    uint32_t high_again = TRI_CTRL_PERF_HI(hart, event);

    /* The low word wrapped between the two reads of the high word */
    if (high_again != high)
        low = TRI_CTRL_PERF_LO(hart, event);
    return ((uint64_t)high_again << 32) | low;
}

static inline uint64_t tri_mtime_read(void)
{
    uint32_t high = TRI_SYNC_MTIME_HI;
    uint32_t low = TRI_SYNC_MTIME_LO;
    uint32_t high_again = TRI_SYNC_MTIME_HI;

    if (high_again != high)
        low = TRI_SYNC_MTIME_LO;
    return ((uint64_t)high_again << 32) | low;
}

static inline void tri_mtimecmp_write(uint32_t hart, uint64_t value)
{
    /* Keep the compare value above mtime while the two words change */
    TRI_SYNC_MTIMECMP_HI(hart) = 0xFFFFFFFFu;
    TRI_SYNC_MTIMECMP_LO(hart) = (uint32_t)value;
    TRI_SYNC_MTIMECMP_HI(hart) = (uint32_t)(value >> 32);
}

static inline uint32_t tri_region_ctrl(uint32_t k)
{
    return TRI_REGION_CTRL_EN | ((k << TRI_REGION_CTRL_K_SHIFT) & TRI_REGION_CTRL_K_MASK);
}

#endif
