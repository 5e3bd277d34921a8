// Cluster-wide constants and the word request and response formats.
`ifndef TRI_DEFS_VH
`define TRI_DEFS_VH

// CLUSTER SHAPE
`define TRI_NUM_TILES        4
`define TRI_TILE_W           2
`define TRI_CORES_PER_TILE   4
`define TRI_NUM_HARTS        16
`define TRI_HART_W           4
`define TRI_BANKS_PER_TILE   8
`define TRI_NUM_BANKS        32
`define TRI_BANK_W           5
`define TRI_LOCAL_BANK_W     3
`define TRI_BANK_ROWS        4096
`define TRI_ROW_W            12
`define TRI_LINK_LANES       4
`define TRI_NUM_REGIONS      4

// ADDRESS MAP (offsets inside the 1 MiB window)
`define TRI_WINDOW_BASE_DEFAULT 32'h1000_0000
`define TRI_WINDOW_OFS_W     20
`define TRI_SPM_OFS_W        19
`define TRI_REGS_OFFSET      20'h8_0000
`define TRI_REGS_OFS_W       16
`define TRI_CTRL_OFFSET      16'h0000
`define TRI_SYNC_OFFSET      16'h1000
`define TRI_DMA_OFFSET       16'h2000
`define TRI_BLOCK_OFS_W      12

// SOURCE IDS
`define TRI_SRC_W            6
`define TRI_SRC_HART_BASE    6'd0
`define TRI_SRC_VLSU_BASE    6'd16
`define TRI_SRC_HOST         6'd32
`define TRI_SRC_DMA0         6'd33
`define TRI_SRC_DMA1         6'd34
`define TRI_TAG_W            5
`define TRI_CORE_TAG_W       1
`define TRI_VLSU_TAG_W       4

// CLASSES
`define TRI_CLS_SCALAR       1'b0
`define TRI_CLS_BULK         1'b1

// OPERATIONS
`define TRI_OP_W             4
`define TRI_OP_READ          4'd0
`define TRI_OP_WRITE         4'd1
`define TRI_OP_LR            4'd2
`define TRI_OP_SC            4'd3
`define TRI_OP_AMOSWAP       4'd4
`define TRI_OP_AMOADD        4'd5
`define TRI_OP_AMOXOR        4'd6
`define TRI_OP_AMOAND        4'd7
`define TRI_OP_AMOOR         4'd8
`define TRI_OP_AMOMIN        4'd9
`define TRI_OP_AMOMAX        4'd10
`define TRI_OP_AMOMINU       4'd11
`define TRI_OP_AMOMAXU       4'd12

// WORD REQUEST FORMAT
// The index field carries {row, bank} for a scratchpad request and the
// word offset inside the register block for a register request.
`define TRI_INDEX_W          17
`define TRI_REQ_TAG_LSB      0
`define TRI_REQ_SRC_LSB      5
`define TRI_REQ_CLS_LSB      11
`define TRI_REQ_DATA_LSB     12
`define TRI_REQ_BE_LSB       44
`define TRI_REQ_INDEX_LSB    48
`define TRI_REQ_BANK_LSB     48
`define TRI_REQ_ROW_LSB      53
`define TRI_REQ_OP_LSB       65
`define TRI_REQ_W            69

// REQUEST DESTINATION (decode-stage mapper to core and crossbar)
`define TRI_DEST_W           2
`define TRI_DEST_BANK        2'd0
`define TRI_DEST_REMOTE      2'd1
`define TRI_DEST_REG         2'd2
`define TRI_DEST_FAULT       2'd3

// Response lanes seen by a vector load-store unit: local banks, then network lanes
`define TRI_VLSU_RSP_LANES   24

// WORD RESPONSE FORMAT
`define TRI_RSP_TAG_LSB      0
`define TRI_RSP_SRC_LSB      5
`define TRI_RSP_CLS_LSB      11
`define TRI_RSP_ERR_LSB      12
`define TRI_RSP_DATA_LSB     13
`define TRI_RSP_W            45

// SC RESULT (response data)
`define TRI_SC_SUCCESS       32'd0
`define TRI_SC_FAIL          32'd1

// 2D REGION FORMAT (tri_ctrl to every mapper)
// base and limit are offset bits [18:7]; the region covers [base, limit)
`define TRI_REGION_LIMIT_LSB 0
`define TRI_REGION_BASE_LSB  12
`define TRI_REGION_K_LSB     24
`define TRI_REGION_EN_LSB    28
`define TRI_REGION_W         29
`define TRI_REGION_K_MIN     4
`define TRI_REGION_K_MAX     14

// ARBITRATION AND BUFFERING
`define TRI_AGE_LIMIT_DEFAULT 40
`define TRI_BULK_AGE_LIMIT   2
`define TRI_LINK_BULK_DEPTH  8
`define TRI_QUAD_LANE_DEPTH  8
`define TRI_WFIFO_DEPTH      4

// SECDED
`define TRI_DATA_W           32
`define TRI_CHECK_W          7
`define TRI_CODE_W           39

// INSTRUCTION FETCH AND REFILL
`define TRI_LINE_BYTES       32
`define TRI_LINE_W           256
`define TRI_AXI_M_DATA_W     128
`define TRI_AXI_M_ID_W       4
`define TRI_AXI_S_DATA_W     64
`define TRI_AXI_ADDR_W       32

// LOCAL INTERRUPTS (mip bits)
`define TRI_IRQ_BUSERR_BIT   16
`define TRI_IRQ_DMA_BIT      17

// PERFORMANCE EVENTS (one pulse vector per hart)
`define TRI_PERF_W           8
`define TRI_PERF_CYCLE       0
`define TRI_PERF_RETIRED     1
`define TRI_PERF_LOAD        2
`define TRI_PERF_STORE       3
`define TRI_PERF_AMO         4
`define TRI_PERF_MEM_STALL   5
`define TRI_PERF_FETCH_MISS  6
`define TRI_PERF_VECTOR      7

// EXTERNAL DEBUG
// DMI register a sits at register block offset TRI_DBG_OFFSET + 4a and is reached by the
// host only. Harts fetch the program area in debug mode only.
`define TRI_DBG_OFFSET         16'h3000
`define TRI_DBG_ADDR_W         7
`define TRI_DBG_PROG_OFFSET    20'h8_3800
`define TRI_DBG_PROG_WORDS     16
`define TRI_DBG_PROGBUF_WORDS  8
`define TRI_DBG_RESET_CYCLES   16
`define TRI_NUM_TRIGGERS       4
`define TRI_AXI_ID_SBA         4'd8

// Tag bit of every request that a hart or its vector load-store unit issues while a command
// program runs. Neither numbers its requests that high, and the banks report no ECC error
// for a marked request of theirs.
`define TRI_TAG_DEBUG_BIT      4

// Debug CSRs (ddata0 and ddata1 are custom, debug mode only)
`define TRI_CSR_TSELECT        12'h7A0
`define TRI_CSR_TDATA1         12'h7A1
`define TRI_CSR_TDATA2         12'h7A2
`define TRI_CSR_TDATA3         12'h7A3
`define TRI_CSR_TINFO          12'h7A4
`define TRI_CSR_TCONTROL       12'h7A5
`define TRI_CSR_DCSR           12'h7B0
`define TRI_CSR_DPC            12'h7B1
`define TRI_CSR_DSCRATCH0      12'h7B2
`define TRI_CSR_DSCRATCH1      12'h7B3
`define TRI_CSR_DDATA0         12'h7C0
`define TRI_CSR_DDATA1         12'h7C1

// dcsr.cause
`define TRI_DBG_CAUSE_W        3
`define TRI_DBG_CAUSE_EBREAK   3'd1
`define TRI_DBG_CAUSE_TRIGGER  3'd2
`define TRI_DBG_CAUSE_HALTREQ  3'd3
`define TRI_DBG_CAUSE_STEP     3'd4
`define TRI_DBG_CAUSE_RESET    3'd5

// CSR moves through ddata0 (custom-0 opcode, rd and rs1 zero, CSR number in [31:20]),
// legal in debug mode only
`define TRI_OPC_CUSTOM0        7'b0001011
`define TRI_DMOVE_TO_CSR       3'b001
`define TRI_DMOVE_FROM_CSR     3'b010

`endif
