// Setup, byte range and issue walker of the vector load-store unit.
`include "tri_vec_defs.vh"

module tri_vlsu_agen (
    input  wire                         clk,
    input  wire                         rst_n,
    // instruction, held while it runs
    input  wire                         start,
    input  wire                         launch,
    input  wire                         launch_direct,
    input  wire                         launch_pending,
    input  wire [                 31:0] launch_addr,
    input  wire [    `TRI_VEC_VL_W-1:0] launch_elem,
    input  wire                         kill,
    input  wire [                 31:0] base,
    input  wire [                 31:0] stride,
    input  wire [    `TRI_VEC_VL_W-1:0] vstart,
    input  wire [    `TRI_VEC_VL_W-1:0] evl,
    input  wire                         store,
    input  wire                         masked,
    input  wire                         strided,
    input  wire                         indexed,
    input  wire                         packing,
    input  wire [                  2:0] fields,
    input  wire [                  1:0] eew_log,
    input  wire [                  1:0] index_eew_log,
    input  wire [                  1:0] field_regs_log,
    // operand copies
    input  wire [        `TRI_VLEN-1:0] mask,
    input  wire                         mask_valid,
    input  wire [`TRI_VLSU_GROUP_W-1:0] index_copy,
    input  wire [                  7:0] index_valid,
    input  wire [`TRI_VLSU_GROUP_W-1:0] data_copy,
    input  wire [                  7:0] data_valid,
    // step toward the check stage
    input  wire                         step_allowed,
    input  wire                         issue_ready,
    output wire                         step_fire,
    output wire                         step_valid,
    output wire [                 31:0] step_addr,
    output wire [                 31:0] step_first_addr,
    output wire [                  2:0] step_reg,
    output wire [                  3:0] step_reg_offset,
    output wire [                  2:0] step_bytes,
    output wire [                  3:0] step_be,
    output wire [                 31:0] step_wdata,
    output wire                         step_reg_last,
    output wire                         seq_done,
    output wire                         seq_last,
    // byte range for the core
    output wire                         range_valid,
    output wire                         range_empty,
    output wire                         range_wrap,
    output wire [                 31:0] range_low,
    output wire [                 31:0] range_high
);

  localparam integer VLEN = `TRI_VLEN;
  localparam integer VLW = `TRI_VEC_VL_W;

  // SETUP
  // Cycle 1 multiplies the element stride by vstart and by evl - 1, cycle 2 adds the base and
  // cycle 3 orders the ends. The sums are kept in 42 bits so that a wrap shows in the top bits.
  wire [5:0] span = {2'b00, {1'b0, fields} + 4'd1} << eew_log;
  wire [31:0] element_stride = strided ? stride : {26'd0, span};
  wire empty = (vstart >= evl);
  wire [VLW-1:0] evl_minus_one = evl - {{(VLW - 1) {1'b0}}, 1'b1};
  wire signed [41:0] start_product = $signed({1'b0, vstart}) * $signed(element_stride);
  wire signed [41:0] end_product = $signed({1'b0, evl_minus_one}) * $signed(element_stride);

  reg setup1_reg;
  reg setup2_reg;
  reg range_valid_reg;
  reg signed [41:0] start_product_reg;
  reg signed [41:0] end_product_reg;
  reg signed [41:0] start_sum_reg;
  reg signed [41:0] end_sum_reg;
  reg [41:0] low_reg;
  reg [41:0] high_reg;
  reg empty_reg;

  wire signed [41:0] base_wide = $signed({10'd0, base});
  wire stride_negative = strided && stride[31];
  wire signed [41:0] low_sum = stride_negative ? end_sum_reg : start_sum_reg;
  wire signed [41:0] high_sum = (stride_negative ? start_sum_reg : end_sum_reg) + $signed(
      {36'd0, span}
  ) - 42'sd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup1_reg      <= 1'b0;
      setup2_reg      <= 1'b0;
      range_valid_reg <= 1'b0;
      empty_reg       <= 1'b0;
    end else begin
      setup1_reg      <= start;
      setup2_reg      <= setup1_reg;
      range_valid_reg <= setup2_reg;
      if (start) begin
        empty_reg <= empty;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      start_product_reg <= start_product;
      end_product_reg   <= end_product;
    end
    if (setup1_reg) begin
      start_sum_reg <= base_wide + start_product_reg;
      end_sum_reg   <= base_wide + end_product_reg;
    end
    if (setup2_reg) begin
      low_reg  <= low_sum;
      high_reg <= high_sum;
    end
  end

  assign range_valid = range_valid_reg;
  assign range_empty = empty_reg;
  assign range_wrap  = (low_reg[41:32] != 10'd0) || (high_reg[41:32] != 10'd0);
  assign range_low   = low_reg[31:0];
  assign range_high  = high_reg[31:0];

  // ISSUE WALKER
  wire [           3:0] step_rotate;
  wire [`TRI_VEC_VL_W-1:0] step_first_elem;

  tri_vlsu_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .launch         (launch),
      .launch_direct  (launch_direct),
      .launch_pending (launch_pending),
      .launch_addr    (launch_addr),
      .launch_elem    (launch_elem),
      .kill           (kill),
      .base           (base),
      .element_stride (element_stride),
      .vstart         (vstart),
      .evl            (evl),
      .store          (store),
      .masked         (masked),
      .indexed        (indexed),
      .packing        (packing),
      .fields         (fields),
      .eew_log        (eew_log),
      .index_eew_log  (index_eew_log),
      .field_regs_log (field_regs_log),
      .setup_ready    (setup2_reg),
      .setup_addr     (start_sum_reg[31:0]),
      .mask           (mask),
      .mask_valid     (mask_valid),
      .index_copy     (index_copy),
      .index_valid    (index_valid),
      .data_valid     (data_valid),
      .step_allowed   (step_allowed),
      .issue_ready    (issue_ready),
      .step_fire      (step_fire),
      .step_valid     (step_valid),
      .step_addr      (step_addr),
      .step_first_addr(step_first_addr),
      .step_first_elem(step_first_elem),
      .step_reg       (step_reg),
      .step_reg_offset(step_reg_offset),
      .step_rotate    (step_rotate),
      .step_bytes     (step_bytes),
      .step_be        (step_be),
      .step_reg_last  (step_reg_last),
      .seq_done       (seq_done),
      .seq_last       (seq_last)
  );

  // STORE DATA
  // Register bytes are rotated into the word lanes they are stored from.
  wire [  VLEN-1:0] data_word = data_copy[step_reg*VLEN+:VLEN];
  wire [2*VLEN-1:0] data_twice = {data_word, data_word} >> {step_rotate, 3'b000};

  assign step_wdata = data_twice[31:0];

  /* verilator lint_off UNUSEDSIGNAL */  // the sums stay below 2^41, and the check walker names faults
  wire unused_agen = ^{start_sum_reg[41:32], end_sum_reg[41:32], data_twice[2*VLEN-1:32],
                       step_first_elem};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
