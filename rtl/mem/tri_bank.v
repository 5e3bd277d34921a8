// Scratchpad bank: single-port RAM with write FIFO, AMO unit, reservations and SECDED.
`include "tri_defs.vh"

module tri_bank #(
    parameter ENABLE_SECDED = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_req_valid,
    output wire                   s_req_ready,
    input  wire [ `TRI_REQ_W-1:0] s_req,
    output wire                   m_rsp_valid,
    output wire [ `TRI_RSP_W-1:0] m_rsp,
    input  wire                   ecc_inject_arm,
    input  wire [`TRI_CODE_W-1:0] ecc_inject_mask,
    output wire                   ecc_inject_done,
    output wire                   ecc_corrected,
    output wire                   ecc_uncorrectable,
    output wire [ `TRI_ROW_W-1:0] ecc_row
);

  localparam DATA_W = `TRI_DATA_W;
  localparam CHECK_W = `TRI_CHECK_W;
  localparam CODE_W = `TRI_CODE_W;
  localparam ROW_W = `TRI_ROW_W;
  localparam OP_W = `TRI_OP_W;
  localparam TAG_W = `TRI_TAG_W;
  localparam SRC_W = `TRI_SRC_W;
  localparam HART_W = `TRI_HART_W;
  localparam BE_W = 4;

  // An uncorrectable word keeps this pattern flipped into its check bits when
  // a read-modify-write rewrites it, so it reads back as a double-bit error.
  localparam [CHECK_W-1:0] POISON_CHECK = 7'b000_0011;

  // REQUEST FIELDS
  wire [TAG_W-1:0] req_tag = s_req[`TRI_REQ_TAG_LSB+:TAG_W];
  wire [SRC_W-1:0] req_src = s_req[`TRI_REQ_SRC_LSB+:SRC_W];
  wire req_cls = s_req[`TRI_REQ_CLS_LSB];
  wire [DATA_W-1:0] req_data = s_req[`TRI_REQ_DATA_LSB+:DATA_W];
  wire [BE_W-1:0] req_be = s_req[`TRI_REQ_BE_LSB+:BE_W];
  wire [ROW_W-1:0] req_row = s_req[`TRI_REQ_ROW_LSB+:ROW_W];
  wire [OP_W-1:0] req_op = s_req[`TRI_REQ_OP_LSB+:OP_W];

  /* verilator lint_off UNUSEDSIGNAL */
  // The bank field was consumed by the crossbar.
  wire [`TRI_BANK_W-1:0] req_bank = s_req[`TRI_REQ_BANK_LSB+:`TRI_BANK_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // OPERATION CLASSES
  wire req_is_write = req_op == `TRI_OP_WRITE;
  wire req_is_sc = req_op == `TRI_OP_SC;
  wire req_is_lr = req_op == `TRI_OP_LR;
  wire req_is_amo = (req_op >= `TRI_OP_AMOSWAP) && (req_op <= `TRI_OP_AMOMAXU);
  wire req_full_write = req_is_write && (req_be == {BE_W{1'b1}});
  wire req_sub_write = req_is_write && (req_be != {BE_W{1'b1}});
  wire req_is_rmw = req_is_amo || req_sub_write;
  wire req_is_read = !req_is_write && !req_is_sc && !req_is_amo;  // read, LR, reserved codes
  wire req_uses_old = req_is_read || req_is_rmw;
  wire req_from_hart = req_src < `TRI_NUM_HARTS;
  wire [HART_W-1:0] req_hart = req_src[HART_W-1:0];

  // Reads of a command program are answered but never reported to tri_ctrl. The host and the
  // DMA channels use every tag bit, so the marker counts only for harts and vector units.
  wire req_debug = req_tag[`TRI_TAG_DEBUG_BIT] && (req_src < `TRI_SRC_HOST);

  wire resv_hit;
  wire sc_success = req_is_sc && req_from_hart && resv_hit;
  wire req_word_write = req_full_write || sc_success;
  wire req_modifies = req_is_write || req_is_amo || sc_success;

  // Operation classes that may claim the port in the cycle of acceptance. An SC
  // counts as a full-word write here, so the reservation lookup never steers
  // the port.
  wire req_word_class = req_full_write || req_is_sc;

  // PIPELINE STATE
  // Stage 1 holds the request accepted in the previous cycle while the RAM
  // answers. Stage 2 holds a read-modify-write whose result is computed and
  // written back one cycle later.
  reg p1_valid_reg;
  reg [TAG_W-1:0] p1_tag_reg;
  reg [SRC_W-1:0] p1_src_reg;
  reg p1_cls_reg;
  reg [ROW_W-1:0] p1_row_reg;
  reg [OP_W-1:0] p1_op_reg;
  reg [BE_W-1:0] p1_be_reg;
  reg [DATA_W-1:0] p1_operand_reg;
  reg p1_uses_old_reg;  // read, LR, AMO or sub-word write
  reg p1_returns_old_reg;  // read, LR or AMO
  reg p1_plain_read_reg;
  reg p1_rmw_reg;
  reg p1_sc_reg;  // successful SC on the read-modify-write path
  reg [DATA_W-1:0] p1_rsp_const_reg;  // response data of SC and writes
  reg p1_fwd_fifo_reg;
  reg p1_fwd_rmw_reg;
  reg p1_debug_reg;
  reg [DATA_W-1:0] p1_fwd_data_reg;

  reg wb_active_reg;
  reg [ROW_W-1:0] p2_row_reg;
  reg [OP_W-1:0] p2_op_reg;
  reg [BE_W-1:0] p2_be_reg;
  reg [DATA_W-1:0] p2_operand_reg;
  reg [DATA_W-1:0] p2_old_reg;
  reg p2_poison_reg;
  reg p2_sc_reg;

  reg ecc_corrected_reg;
  reg ecc_uncorrectable_reg;
  reg [ROW_W-1:0] ecc_row_reg;

  // Ready is low during reset and in the cycle a read-modify-write result is
  // written back, and depends on nothing else.
  assign s_req_ready = rst_n && !wb_active_reg;

  wire accept = s_req_valid && s_req_ready;

  // RESERVATIONS
  tri_bank_resv u_resv (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_hart       (req_hart),
      .req_row        (req_row),
      .set_valid      (accept && req_is_lr && req_from_hart),
      .own_clear_valid(accept && req_is_sc && req_from_hart),
      .row_clear_valid(accept && req_modifies),
      .hart_hit       (resv_hit)
  );

  // WRITE FIFO
  wire fifo_hit;
  wire [DATA_W-1:0] fifo_hit_data;
  wire fifo_full;
  wire fifo_check_hit;
  wire corr_valid;
  wire drain_valid;
  wire [ROW_W-1:0] drain_row;
  wire [DATA_W-1:0] drain_data;
  wire [DATA_W-1:0] old_data;

  // The drain decision looks at the operation class only, never at a FIFO hit,
  // so the draining entry is known before the lookup that must skip it.
  wire port_read = accept && req_uses_old;
  wire drain_enable = !wb_active_reg &&
      !(accept && (req_uses_old || (req_word_class && fifo_full)));
  wire port_through = accept && req_full_write && fifo_full && !fifo_hit;

  // An SC that finds the FIFO full and no entry for its word takes the
  // read-modify-write path. It leaves the port idle now and, if it succeeded,
  // writes its data in the write-back cycle, where a newer full-word write can
  // still cancel it.
  wire sc_late = req_is_sc && fifo_full && !fifo_hit;

  tri_bank_wfifo u_wfifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_row  (req_row),
      .lookup_hit  (fifo_hit),
      .lookup_data (fifo_hit_data),
      .write_valid (accept && req_word_write && !port_through && !sc_late),
      .write_data  (req_data),
      .take_valid  (accept && req_is_rmw && fifo_hit),
      .check_row   (p1_row_reg),
      .check_hit   (fifo_check_hit),
      .corr_valid  (corr_valid),
      .corr_data   (old_data),
      .drain_enable(drain_enable),
      .drain_valid (drain_valid),
      .drain_row   (drain_row),
      .drain_data  (drain_data),
      .full        (fifo_full)
  );

  // RAM PORT
  wire inject_now;
  wire [ DATA_W-1:0] rmw_result;
  wire [ DATA_W-1:0] write_data;
  wire [CHECK_W-1:0] write_check;
  wire [ CODE_W-1:0] ram_wdata;
  wire [ CODE_W-1:0] ram_rdata;
  wire [  ROW_W-1:0] ram_addr;
  wire               ram_write = wb_active_reg || port_through || drain_valid;
  wire               ram_ce = rst_n && (ram_write || port_read);

  // Data and address select a write-through by class alone. A full-word write
  // that hits the FIFO leaves the port idle in that cycle, so only the enable
  // waits for the word match.
  wire through_class = accept && req_full_write && fifo_full;

  assign write_data = wb_active_reg ? rmw_result : through_class ? req_data : drain_data;
  assign ram_addr = wb_active_reg ? p2_row_reg : (port_read || through_class) ? req_row : drain_row;

  generate
    if (ENABLE_SECDED != 0) begin : g_check_write
      // Each write source is encoded on its own and the check bits are selected
      // with the data, so the encoder stays off the path from the port decision.
      wire [CHECK_W-1:0] rmw_check;
      wire [CHECK_W-1:0] through_check;
      wire [CHECK_W-1:0] drain_check;

      tri_secded_enc u_enc_rmw (
          .data (rmw_result),
          .check(rmw_check)
      );

      tri_secded_enc u_enc_through (
          .data (req_data),
          .check(through_check)
      );

      tri_secded_enc u_enc_drain (
          .data (drain_data),
          .check(drain_check)
      );

      wire [CHECK_W-1:0] encoded_check = wb_active_reg ? rmw_check :
          through_class ? through_check : drain_check;

      assign write_check = encoded_check ^
          ({CHECK_W{wb_active_reg && p2_poison_reg}} & POISON_CHECK) ^
          ({CHECK_W{inject_now}} & ecc_inject_mask[DATA_W+:CHECK_W]);
    end else begin : g_no_check_write
      /* verilator lint_off UNUSEDSIGNAL */
      // Without check bits only the data part of an injection mask applies.
      wire [CHECK_W-1:0] unused_inject = ecc_inject_mask[DATA_W+:CHECK_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign write_check = {CHECK_W{1'b0}};
    end
  endgenerate

  assign ram_wdata = {
    write_check, write_data ^ ({DATA_W{inject_now}} & ecc_inject_mask[DATA_W-1:0])
  };

  // ERROR INJECTION
  // The done pulse is registered, so the arm input is still high in the done
  // cycle. Injection is held off in that cycle only, so a re-arm written then
  // applies to the next write.
  reg  inject_done_reg;
  wire inject_write = inject_now && ram_ce && ram_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_done_reg <= 1'b0;
    end else begin
      inject_done_reg <= inject_write;
    end
  end

  assign inject_now = ecc_inject_arm && !inject_done_reg;
  assign ecc_inject_done = inject_done_reg;

  tri_sram_2048x39 u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ CORRECTION
  wire [DATA_W-1:0] ram_data;
  wire              ram_single;
  wire              ram_double;

  generate
    if (ENABLE_SECDED != 0) begin : g_check_read
      tri_secded_dec u_dec (
          .code        (ram_rdata),
          .data        (ram_data),
          .single_error(ram_single),
          .double_error(ram_double)
      );
    end else begin : g_no_check_read
      /* verilator lint_off UNUSEDSIGNAL */
      // Check bits are never written in this build.
      wire [CHECK_W-1:0] unused_check = ram_rdata[DATA_W+:CHECK_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign ram_data   = ram_rdata[DATA_W-1:0];
      assign ram_single = 1'b0;
      assign ram_double = 1'b0;
    end
  endgenerate

  // STAGE 1 OLD VALUE
  // A pending read-modify-write result has priority over the FIFO, because it
  // took over any entry of its word when it was accepted.
  wire p1_from_ram = p1_valid_reg && p1_uses_old_reg && !p1_fwd_fifo_reg && !p1_fwd_rmw_reg;
  wire old_poison = p1_fwd_rmw_reg ? p2_poison_reg : p1_fwd_fifo_reg ? 1'b0 : ram_double;

  assign old_data = p1_fwd_rmw_reg ? rmw_result : p1_fwd_fifo_reg ? p1_fwd_data_reg : ram_data;

  // RESPONSE
  wire [DATA_W-1:0] rsp_data = p1_returns_old_reg ? old_data : p1_rsp_const_reg;
  wire              rsp_err = p1_uses_old_reg && old_poison;

  assign m_rsp_valid = p1_valid_reg;
  assign m_rsp = {rsp_data, rsp_err, p1_cls_reg, p1_src_reg, p1_tag_reg};

  // CORRECTION WRITE-BACK
  // Dropped when the word was written in this cycle or already has an entry;
  // the FIFO drops it too when no slot is left after this cycle's write.
  assign corr_valid = (ENABLE_SECDED != 0) && p1_from_ram && p1_plain_read_reg && ram_single &&
      !fifo_check_hit && !(accept && req_modifies && (req_row == p1_row_reg));

  // READ-MODIFY-WRITE HAZARDS
  wire p1_rmw_live = p1_valid_reg && p1_rmw_reg;
  wire fwd_rmw_next = p1_rmw_live && req_uses_old && (req_row == p1_row_reg);
  wire cancel_next = p1_rmw_live && accept && req_word_write && (req_row == p1_row_reg);

  // STAGE 1 REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      p1_tag_reg         <= req_tag;
      p1_src_reg         <= req_src;
      p1_cls_reg         <= req_cls;
      p1_row_reg         <= req_row;
      p1_op_reg          <= req_op;
      p1_be_reg          <= req_be;
      p1_operand_reg     <= req_data;
      p1_uses_old_reg    <= req_uses_old;
      p1_returns_old_reg <= req_is_read || req_is_amo;
      p1_plain_read_reg  <= req_is_read;
      p1_rmw_reg         <= req_is_rmw || (sc_late && sc_success);
      p1_sc_reg          <= sc_late && sc_success;
      p1_rsp_const_reg   <= (req_is_sc && !sc_success) ? `TRI_SC_FAIL : `TRI_SC_SUCCESS;
      p1_fwd_rmw_reg     <= fwd_rmw_next;
      p1_fwd_fifo_reg    <= req_uses_old && fifo_hit && !fwd_rmw_next;
      p1_fwd_data_reg    <= fifo_hit_data;
      p1_debug_reg       <= req_debug;
    end
  end

  // STAGE 2 REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_active_reg <= 1'b0;
    end else begin
      wb_active_reg <= p1_rmw_live && !cancel_next;
    end
  end

  always @(posedge clk) begin
    if (p1_rmw_live) begin
      p2_row_reg     <= p1_row_reg;
      p2_op_reg      <= p1_op_reg;
      p2_be_reg      <= p1_be_reg;
      p2_operand_reg <= p1_operand_reg;
      p2_old_reg     <= old_data;
      p2_poison_reg  <= old_poison && !p1_sc_reg;
      p2_sc_reg      <= p1_sc_reg;
    end
  end

  // A late SC writes its whole word and ignores the data and check bits read.
  wire [DATA_W-1:0] alu_result;

  tri_amo_alu u_alu (
      .op      (p2_op_reg),
      .be      (p2_be_reg),
      .old_data(p2_old_reg),
      .operand (p2_operand_reg),
      .result  (alu_result)
  );

  assign rmw_result = p2_sc_reg ? p2_operand_reg : alu_result;

  // ERROR REPORT
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corrected_reg     <= 1'b0;
      ecc_uncorrectable_reg <= 1'b0;
    end else begin
      ecc_corrected_reg     <= p1_from_ram && ram_single && !p1_debug_reg;
      ecc_uncorrectable_reg <= p1_from_ram && ram_double && !p1_debug_reg;
    end
  end

  always @(posedge clk) begin
    if (p1_from_ram) begin
      ecc_row_reg <= p1_row_reg;
    end
  end

  assign ecc_corrected = ecc_corrected_reg;
  assign ecc_uncorrectable = ecc_uncorrectable_reg;
  assign ecc_row = ecc_row_reg;

endmodule
