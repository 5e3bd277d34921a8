// Boot control, 2D regions, error status, ECC injection and performance counters.
`include "tri_defs.vh"

module tri_ctrl #(
    parameter ENABLE_VECTOR = 1,
    parameter ENABLE_SECDED = 1,
    parameter ENABLE_PMP    = 1,
    parameter PERF_HARTS    = `TRI_NUM_HARTS
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      s_reg_valid,
    input  wire                                      s_reg_write,
    input  wire [                               3:0] s_reg_be,
    input  wire [                              31:0] s_reg_wdata,
    input  wire [              `TRI_BLOCK_OFS_W-3:0] s_reg_addr,
    output reg  [                              31:0] s_reg_rdata,
    output wire [             `TRI_NUM_HARTS*32-1:0] boot_addr,
    output wire [                `TRI_NUM_HARTS-1:0] fetch_enable,
    output wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    output wire [                `TRI_NUM_BANKS-1:0] ecc_inject_arm,
    output wire [                   `TRI_CODE_W-1:0] ecc_inject_mask,
    input  wire [                `TRI_NUM_BANKS-1:0] ecc_inject_done,
    input  wire [                `TRI_NUM_BANKS-1:0] ecc_corrected,
    input  wire [                `TRI_NUM_BANKS-1:0] ecc_uncorrectable,
    input  wire [     `TRI_NUM_BANKS*`TRI_ROW_W-1:0] ecc_row,
    input  wire [    `TRI_NUM_HARTS*`TRI_PERF_W-1:0] perf_event,
    input  wire [                `TRI_NUM_HARTS-1:0] buserr_valid,
    input  wire [             `TRI_NUM_HARTS*32-1:0] buserr_addr,
    output wire                                      irq_host_err
);

  localparam NUM_HARTS = `TRI_NUM_HARTS;
  localparam NUM_BANKS = `TRI_NUM_BANKS;
  localparam NUM_REGIONS = `TRI_NUM_REGIONS;
  localparam PERF_W = `TRI_PERF_W;
  localparam NUM_COUNTERS = NUM_HARTS * PERF_W;
  localparam PERF_COUNTERS = PERF_HARTS * PERF_W;
  localparam PERF_INDEX_W = $clog2(PERF_COUNTERS);
  localparam PERF_EVENT_W = $clog2(PERF_W);
  localparam HART_W = `TRI_HART_W;
  localparam ROW_W = `TRI_ROW_W;
  localparam BANK_W = `TRI_BANK_W;
  localparam ADDR_W = `TRI_BLOCK_OFS_W - 2;
  localparam OFS_W = `TRI_WINDOW_OFS_W;
  localparam ERR_W = 3;
  localparam COUNT_INC_W = 6;

  localparam [31:0] ID_VALUE = 32'h5452_4931;
  localparam [7:0] CONFIG_BANKS = `TRI_NUM_BANKS;
  localparam [3:0] CONFIG_CORES = `TRI_CORES_PER_TILE;
  localparam [3:0] CONFIG_TILES = `TRI_NUM_TILES;
  localparam [0:0] CONFIG_PMP = (ENABLE_PMP != 0);
  localparam [0:0] CONFIG_SECDED = (ENABLE_SECDED != 0);
  localparam [0:0] CONFIG_VECTOR = (ENABLE_VECTOR != 0);
  localparam [31:0] CONFIG_VALUE = {
    12'd0, CONFIG_BANKS, CONFIG_CORES, CONFIG_TILES, 1'b0, CONFIG_PMP, CONFIG_SECDED, CONFIG_VECTOR
  };

  // REGISTER WORD OFFSETS
  localparam [ADDR_W-1:0] WORD_ID = 10'h000;
  localparam [ADDR_W-1:0] WORD_CONFIG = 10'h001;
  localparam [ADDR_W-1:0] WORD_FETCH_EN = 10'h002;
  localparam [ADDR_W-1:0] WORD_ERR_STATUS = 10'h003;
  localparam [ADDR_W-1:0] WORD_ERR_IRQ_EN = 10'h004;
  localparam [ADDR_W-1:0] WORD_ECC_CE_COUNT = 10'h005;
  localparam [ADDR_W-1:0] WORD_ECC_UE_COUNT = 10'h006;
  localparam [ADDR_W-1:0] WORD_ECC_LAST_ADDR = 10'h007;
  localparam [ADDR_W-1:0] WORD_BUSERR_ADDR = 10'h008;
  localparam [ADDR_W-1:0] WORD_BUSERR_HART = 10'h009;
  localparam [ADDR_W-1:0] WORD_ECC_INJ_CTRL = 10'h00A;
  localparam [ADDR_W-1:0] WORD_ECC_INJ_MASK = 10'h00B;
  localparam [ADDR_W-1:0] WORD_ECC_INJ_CHECK = 10'h00C;
  localparam [ADDR_W-1:0] WORD_BOOT_ADDR = 10'h010;
  localparam [ADDR_W-1:0] WORD_REGION = 10'h020;
  localparam [ADDR_W-1:0] WORD_PERF = 10'h100;
  localparam REGION_FIELD_BASE = 2'd0;
  localparam REGION_FIELD_LIMIT = 2'd1;
  localparam REGION_FIELD_CTRL = 2'd2;

  // ERR_STATUS BITS
  localparam ERR_CORRECTED = 0;
  localparam ERR_UNCORRECTABLE = 1;
  localparam ERR_BUS = 2;

  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] be;
    integer lane;
    begin
      merge_bytes = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (be[lane]) begin
          merge_bytes[lane*8+:8] = new_value[lane*8+:8];
        end
      end
    end
  endfunction

  // Balanced adder tree, so the count settles in five adder levels
  function [COUNT_INC_W-1:0] popcount32;
    input [31:0] value;
    reg [31:0] level1;
    reg [23:0] level2;
    reg [15:0] level3;
    reg [9:0] level4;
    integer k;
    begin
      for (k = 0; k < 16; k = k + 1) begin
        level1[k*2+:2] = {1'b0, value[2*k]} + {1'b0, value[2*k+1]};
      end
      for (k = 0; k < 8; k = k + 1) begin
        level2[k*3+:3] = {1'b0, level1[4*k+:2]} + {1'b0, level1[4*k+2+:2]};
      end
      for (k = 0; k < 4; k = k + 1) begin
        level3[k*4+:4] = {1'b0, level2[6*k+:3]} + {1'b0, level2[6*k+3+:3]};
      end
      for (k = 0; k < 2; k = k + 1) begin
        level4[k*5+:5] = {1'b0, level3[8*k+:4]} + {1'b0, level3[8*k+4+:4]};
      end
      popcount32 = {1'b0, level4[4:0]} + {1'b0, level4[9:5]};
    end
  endfunction

  // SIZE CHECK
  // A PERF_HARTS below the hart count is for block layout only. The harts
  // above it have no counters, and the cluster keeps the default.
  generate
    if ((PERF_HARTS < 1) || (PERF_HARTS > NUM_HARTS)) begin : gen_unsupported_perf_harts
      $error("tri_ctrl: PERF_HARTS must be 1 to 16");
    end
  endgenerate

  // ACCESS DECODE
  wire do_write = s_reg_valid && s_reg_write;
  wire [31:0] write_value = merge_bytes(s_reg_rdata, s_reg_wdata, s_reg_be);
  wire [ERR_W-1:0] clear_mask = s_reg_wdata[ERR_W-1:0] & {ERR_W{s_reg_be[0]}};

  wire hit_boot_addr = (s_reg_addr[ADDR_W-1:4] == WORD_BOOT_ADDR[ADDR_W-1:4]);
  wire hit_region = (s_reg_addr[ADDR_W-1:4] == WORD_REGION[ADDR_W-1:4]);
  wire hit_perf = (s_reg_addr[ADDR_W-1:8] == WORD_PERF[ADDR_W-1:8]);
  wire [3:0] boot_hart = s_reg_addr[3:0];
  wire [1:0] region_index = s_reg_addr[3:2];
  wire [1:0] region_field = s_reg_addr[1:0];
  wire [6:0] perf_counter = s_reg_addr[7:1];
  wire perf_high = s_reg_addr[0];
  wire [HART_W-1:0] perf_hart = perf_counter[PERF_EVENT_W+:HART_W];
  wire [PERF_INDEX_W-1:0] perf_index = perf_counter[PERF_INDEX_W-1:0];

  wire write_fetch_en = do_write && (s_reg_addr == WORD_FETCH_EN);
  wire write_err_status = do_write && (s_reg_addr == WORD_ERR_STATUS);
  wire write_err_irq_en = do_write && (s_reg_addr == WORD_ERR_IRQ_EN);
  wire write_ce_count = do_write && (s_reg_addr == WORD_ECC_CE_COUNT);
  wire write_ue_count = do_write && (s_reg_addr == WORD_ECC_UE_COUNT);
  wire write_inj_ctrl = do_write && (s_reg_addr == WORD_ECC_INJ_CTRL);
  wire write_inj_mask = do_write && (s_reg_addr == WORD_ECC_INJ_MASK);
  wire write_inj_check = do_write && (s_reg_addr == WORD_ECC_INJ_CHECK);
  wire write_boot_addr = do_write && hit_boot_addr;
  wire write_region = do_write && hit_region;
  wire write_perf = do_write && hit_perf;

  // ECC REPORT STAGE
  // The bank pulses arrive from all four tiles, so they are reduced to
  // counts and the lowest reporting bank in one stage and applied in the next.
  reg [COUNT_INC_W-1:0] ce_inc_reg;
  reg [COUNT_INC_W-1:0] ce_inc_next;
  reg [COUNT_INC_W-1:0] ue_inc_reg;
  reg [COUNT_INC_W-1:0] ue_inc_next;
  reg last_valid_reg;
  reg last_valid_next;
  reg [ROW_W+BANK_W-1:0] last_index_reg;
  reg [ROW_W+BANK_W-1:0] last_index_next;

  integer bank;
  always @(*) begin
    ce_inc_next = popcount32(ecc_corrected);
    ue_inc_next = popcount32(ecc_uncorrectable);
    last_valid_next = 1'b0;
    last_index_next = {(ROW_W + BANK_W) {1'b0}};
    for (bank = NUM_BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (ecc_corrected[bank] || ecc_uncorrectable[bank]) begin
        last_valid_next = 1'b1;
        last_index_next = {ecc_row[bank*ROW_W+:ROW_W], bank[BANK_W-1:0]};
      end
    end
  end

  // BUS ERROR REPORT STAGE
  // Lowest hart wins when several report in one cycle.
  reg buserr_any_reg;
  reg buserr_any_next;
  reg [`TRI_HART_W-1:0] buserr_hart_in_reg;
  reg [`TRI_HART_W-1:0] buserr_hart_in_next;
  reg [OFS_W-3:0] buserr_word_in_reg;
  reg [OFS_W-3:0] buserr_word_in_next;

  integer hart;
  always @(*) begin
    buserr_any_next = 1'b0;
    buserr_hart_in_next = {`TRI_HART_W{1'b0}};
    buserr_word_in_next = {(OFS_W - 2) {1'b0}};
    for (hart = NUM_HARTS - 1; hart >= 0; hart = hart - 1) begin
      if (buserr_valid[hart]) begin
        buserr_any_next = 1'b1;
        buserr_hart_in_next = hart[`TRI_HART_W-1:0];
        buserr_word_in_next = buserr_addr[hart*32+2+:OFS_W-2];
      end
    end
  end

  // Only the window offset of a bus error address is kept.
  wire [NUM_HARTS*32-1:0] unused_buserr_addr = buserr_addr;

  // ARCHITECTURAL REGISTERS
  reg [NUM_HARTS-1:0] fetch_en_reg;
  reg [NUM_HARTS-1:0] fetch_en_next;
  reg [ERR_W-1:0] err_status_reg;
  reg [ERR_W-1:0] err_status_next;
  reg [ERR_W-1:0] err_irq_en_reg;
  reg [ERR_W-1:0] err_irq_en_next;
  reg [31:0] ce_count_reg;
  reg [31:0] ce_count_next;
  reg [31:0] ue_count_reg;
  reg [31:0] ue_count_next;
  reg [ROW_W+BANK_W-1:0] ecc_last_reg;
  reg [ROW_W+BANK_W-1:0] ecc_last_next;
  reg [OFS_W-3:0] buserr_word_reg;
  reg [OFS_W-3:0] buserr_word_next;
  reg [`TRI_HART_W-1:0] buserr_hart_reg;
  reg [`TRI_HART_W-1:0] buserr_hart_next;
  reg inj_arm_reg;
  reg inj_arm_next;
  reg [BANK_W-1:0] inj_bank_reg;
  reg [BANK_W-1:0] inj_bank_next;
  reg [31:0] inj_mask_reg;
  reg [31:0] inj_mask_next;
  reg [`TRI_CHECK_W-1:0] inj_check_reg;
  reg [`TRI_CHECK_W-1:0] inj_check_next;
  reg [31:0] boot_addr_reg[0:NUM_HARTS-1];
  reg [31:0] boot_addr_next[0:NUM_HARTS-1];
  reg [11:0] region_base_reg[0:NUM_REGIONS-1];
  reg [11:0] region_base_next[0:NUM_REGIONS-1];
  reg [11:0] region_limit_reg[0:NUM_REGIONS-1];
  reg [11:0] region_limit_next[0:NUM_REGIONS-1];
  reg [3:0] region_k_reg[0:NUM_REGIONS-1];
  reg [3:0] region_k_next[0:NUM_REGIONS-1];
  reg region_en_reg[0:NUM_REGIONS-1];
  reg region_en_next[0:NUM_REGIONS-1];
  reg [PERF_W-1:0] perf_event_reg[0:PERF_HARTS-1];
  reg [63:0] perf_count_reg[0:PERF_COUNTERS-1];
  reg [63:0] perf_count_next[0:PERF_COUNTERS-1];

  // Saturating error counters. A write in the same cycle wins and drops
  // that cycle's increment.
  wire [32:0] ce_count_sum = {1'b0, ce_count_reg} + {27'd0, ce_inc_reg};
  wire [32:0] ue_count_sum = {1'b0, ue_count_reg} + {27'd0, ue_inc_reg};

  wire [ERR_W-1:0] err_set;
  assign err_set[ERR_CORRECTED] = (ce_inc_reg != 0);
  assign err_set[ERR_UNCORRECTABLE] = (ue_inc_reg != 0);
  assign err_set[ERR_BUS] = buserr_any_reg;

  integer i;
  always @(*) begin
    fetch_en_next   = write_fetch_en ? write_value[NUM_HARTS-1:0] : fetch_en_reg;
    err_irq_en_next = write_err_irq_en ? write_value[ERR_W-1:0] : err_irq_en_reg;

    // Write one to clear, and a new error in the same cycle stays set
    err_status_next = err_status_reg;
    if (write_err_status) begin
      err_status_next = err_status_reg & ~clear_mask;
    end
    err_status_next = err_status_next | err_set;

    if (write_ce_count) begin
      ce_count_next = write_value;
    end else begin
      ce_count_next = ce_count_sum[32] ? 32'hFFFF_FFFF : ce_count_sum[31:0];
    end
    if (write_ue_count) begin
      ue_count_next = write_value;
    end else begin
      ue_count_next = ue_count_sum[32] ? 32'hFFFF_FFFF : ue_count_sum[31:0];
    end

    ecc_last_next = last_valid_reg ? last_index_reg : ecc_last_reg;
    buserr_word_next = buserr_any_reg ? buserr_word_in_reg : buserr_word_reg;
    buserr_hart_next = buserr_any_reg ? buserr_hart_in_reg : buserr_hart_reg;

    // Injection arm clears when its bank reports the flip, unless rewritten
    inj_arm_next = inj_arm_reg && !ecc_inject_done[inj_bank_reg];
    inj_bank_next = inj_bank_reg;
    if (write_inj_ctrl) begin
      inj_arm_next  = write_value[0];
      inj_bank_next = write_value[8+:BANK_W];
    end
    inj_mask_next  = write_inj_mask ? write_value : inj_mask_reg;
    inj_check_next = write_inj_check ? write_value[`TRI_CHECK_W-1:0] : inj_check_reg;

    for (i = 0; i < NUM_HARTS; i = i + 1) begin
      boot_addr_next[i] = boot_addr_reg[i];
    end
    if (write_boot_addr) begin
      boot_addr_next[boot_hart] = write_value;
    end

    for (i = 0; i < NUM_REGIONS; i = i + 1) begin
      region_base_next[i]  = region_base_reg[i];
      region_limit_next[i] = region_limit_reg[i];
      region_k_next[i]     = region_k_reg[i];
      region_en_next[i]    = region_en_reg[i];
    end
    if (write_region) begin
      case (region_field)
        REGION_FIELD_BASE:  region_base_next[region_index] = write_value[18:7];
        REGION_FIELD_LIMIT: region_limit_next[region_index] = write_value[18:7];
        REGION_FIELD_CTRL: begin
          region_en_next[region_index] = write_value[0];
          region_k_next[region_index]  = write_value[7:4];
        end
        default: begin
        end
      endcase
    end
  end

  // PERFORMANCE COUNTERS
  // Events are counted one cycle after they are reported. A write to either
  // word of a counter wins over that cycle's event. The counters of harts
  // from PERF_HARTS up are not built, so they read as zero and ignore writes.

  // Built harts
  wire [NUM_HARTS-1:0] perf_hart_built;
  genvar ch;
  generate
    for (ch = 0; ch < NUM_HARTS; ch = ch + 1) begin : gen_perf_built
      assign perf_hart_built[ch] = (ch < PERF_HARTS);
    end
    if (PERF_HARTS < NUM_HARTS) begin : gen_perf_part
      wire [NUM_COUNTERS-PERF_COUNTERS-1:0] unused_perf_event;
      assign unused_perf_event = perf_event[NUM_COUNTERS-1:PERF_COUNTERS];
    end
  endgenerate
  wire perf_built = perf_hart_built[perf_hart];

  integer ph;
  integer pe;
  always @(*) begin
    for (ph = 0; ph < PERF_HARTS; ph = ph + 1) begin
      for (pe = 0; pe < PERF_W; pe = pe + 1) begin
        perf_count_next[ph*PERF_W+pe] = perf_count_reg[ph*PERF_W+pe] + {63'd0, perf_event_reg[ph][pe]};
      end
    end
    if (write_perf && perf_built) begin
      perf_count_next[perf_index] = perf_count_reg[perf_index];
      if (perf_high) begin
        perf_count_next[perf_index][63:32] = write_value;
      end else begin
        perf_count_next[perf_index][31:0] = write_value;
      end
    end
  end

  // READ MUX
  always @(*) begin
    s_reg_rdata = 32'd0;
    if (hit_perf) begin
      if (perf_built) begin
        s_reg_rdata = perf_high ? perf_count_reg[perf_index][63:32] :
            perf_count_reg[perf_index][31:0];
      end
    end else if (hit_boot_addr) begin
      s_reg_rdata = boot_addr_reg[boot_hart];
    end else if (hit_region) begin
      case (region_field)
        REGION_FIELD_BASE: s_reg_rdata = {13'd0, region_base_reg[region_index], 7'd0};
        REGION_FIELD_LIMIT: s_reg_rdata = {13'd0, region_limit_reg[region_index], 7'd0};
        REGION_FIELD_CTRL:
        s_reg_rdata = {24'd0, region_k_reg[region_index], 3'd0, region_en_reg[region_index]};
        default: s_reg_rdata = 32'd0;
      endcase
    end else begin
      case (s_reg_addr)
        WORD_ID:            s_reg_rdata = ID_VALUE;
        WORD_CONFIG:        s_reg_rdata = CONFIG_VALUE;
        WORD_FETCH_EN:      s_reg_rdata = {16'd0, fetch_en_reg};
        WORD_ERR_STATUS:    s_reg_rdata = {29'd0, err_status_reg};
        WORD_ERR_IRQ_EN:    s_reg_rdata = {29'd0, err_irq_en_reg};
        WORD_ECC_CE_COUNT:  s_reg_rdata = ce_count_reg;
        WORD_ECC_UE_COUNT:  s_reg_rdata = ue_count_reg;
        WORD_ECC_LAST_ADDR: s_reg_rdata = {15'd0, ecc_last_reg};
        WORD_BUSERR_ADDR:   s_reg_rdata = {12'd0, buserr_word_reg, 2'd0};
        WORD_BUSERR_HART:   s_reg_rdata = {28'd0, buserr_hart_reg};
        WORD_ECC_INJ_CTRL:  s_reg_rdata = {19'd0, inj_bank_reg, 7'd0, inj_arm_reg};
        WORD_ECC_INJ_MASK:  s_reg_rdata = inj_mask_reg;
        WORD_ECC_INJ_CHECK: s_reg_rdata = {25'd0, inj_check_reg};
        default:            s_reg_rdata = 32'd0;
      endcase
    end
  end

  // REGISTERS
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      ce_inc_reg         <= {COUNT_INC_W{1'b0}};
      ue_inc_reg         <= {COUNT_INC_W{1'b0}};
      last_valid_reg     <= 1'b0;
      last_index_reg     <= {(ROW_W + BANK_W) {1'b0}};
      buserr_any_reg     <= 1'b0;
      buserr_hart_in_reg <= {`TRI_HART_W{1'b0}};
      buserr_word_in_reg <= {(OFS_W - 2) {1'b0}};
      fetch_en_reg       <= {NUM_HARTS{1'b0}};
      err_status_reg     <= {ERR_W{1'b0}};
      err_irq_en_reg     <= {ERR_W{1'b0}};
      ce_count_reg       <= 32'd0;
      ue_count_reg       <= 32'd0;
      ecc_last_reg       <= {(ROW_W + BANK_W) {1'b0}};
      buserr_word_reg    <= {(OFS_W - 2) {1'b0}};
      buserr_hart_reg    <= {`TRI_HART_W{1'b0}};
      inj_arm_reg        <= 1'b0;
      inj_bank_reg       <= {BANK_W{1'b0}};
      inj_mask_reg       <= 32'd0;
      inj_check_reg      <= {`TRI_CHECK_W{1'b0}};
      for (r = 0; r < NUM_HARTS; r = r + 1) begin
        boot_addr_reg[r] <= 32'd0;
      end
      for (r = 0; r < PERF_HARTS; r = r + 1) begin
        perf_event_reg[r] <= {PERF_W{1'b0}};
      end
      for (r = 0; r < NUM_REGIONS; r = r + 1) begin
        region_base_reg[r]  <= 12'd0;
        region_limit_reg[r] <= 12'd0;
        region_k_reg[r]     <= 4'd0;
        region_en_reg[r]    <= 1'b0;
      end
      for (r = 0; r < PERF_COUNTERS; r = r + 1) begin
        perf_count_reg[r] <= 64'd0;
      end
    end else begin
      ce_inc_reg         <= ce_inc_next;
      ue_inc_reg         <= ue_inc_next;
      last_valid_reg     <= last_valid_next;
      last_index_reg     <= last_index_next;
      buserr_any_reg     <= buserr_any_next;
      buserr_hart_in_reg <= buserr_hart_in_next;
      buserr_word_in_reg <= buserr_word_in_next;
      fetch_en_reg       <= fetch_en_next;
      err_status_reg     <= err_status_next;
      err_irq_en_reg     <= err_irq_en_next;
      ce_count_reg       <= ce_count_next;
      ue_count_reg       <= ue_count_next;
      ecc_last_reg       <= ecc_last_next;
      buserr_word_reg    <= buserr_word_next;
      buserr_hart_reg    <= buserr_hart_next;
      inj_arm_reg        <= inj_arm_next;
      inj_bank_reg       <= inj_bank_next;
      inj_mask_reg       <= inj_mask_next;
      inj_check_reg      <= inj_check_next;
      for (r = 0; r < NUM_HARTS; r = r + 1) begin
        boot_addr_reg[r] <= boot_addr_next[r];
      end
      for (r = 0; r < PERF_HARTS; r = r + 1) begin
        perf_event_reg[r] <= perf_event[r*PERF_W+:PERF_W];
      end
      for (r = 0; r < NUM_REGIONS; r = r + 1) begin
        region_base_reg[r]  <= region_base_next[r];
        region_limit_reg[r] <= region_limit_next[r];
        region_k_reg[r]     <= region_k_next[r];
        region_en_reg[r]    <= region_en_next[r];
      end
      for (r = 0; r < PERF_COUNTERS; r = r + 1) begin
        perf_count_reg[r] <= perf_count_next[r];
      end
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : gen_boot
      assign boot_addr[g*32+:32] = boot_addr_reg[g];
    end
    for (g = 0; g < NUM_REGIONS; g = g + 1) begin : gen_region
      assign region_cfg[g*`TRI_REGION_W+:`TRI_REGION_W] = {
        region_en_reg[g], region_k_reg[g], region_base_reg[g], region_limit_reg[g]
      };
    end
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : gen_inject
      assign ecc_inject_arm[g] = inj_arm_reg && (inj_bank_reg == g);
    end
  endgenerate

  assign fetch_enable = fetch_en_reg;
  assign ecc_inject_mask = {inj_check_reg, inj_mask_reg};
  // Reset asserts asynchronously at the cluster input, so the line drops
  // before the first clock edge in reset
  assign irq_host_err = rst_n && (|(err_status_reg & err_irq_en_reg));

endmodule
