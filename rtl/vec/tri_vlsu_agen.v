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
    output wire                         seq_last
);

  localparam integer VLEN = `TRI_VLEN;
  localparam integer VLW = `TRI_VEC_VL_W;

  // SETUP
  // Cycle 1 multiplies the element stride by vstart and cycle 2 adds the base, for an access
  // that starts above element 0. A start cancels the setup of the instruction before it, which
  // may leave the sequencer at once when it has no element.
  wire [5:0] span = {2'b00, {1'b0, fields} + 4'd1} << eew_log;
  wire [31:0] element_stride = strided ? stride : {26'd0, span};
  wire [31:0] start_offset = {{(32 - VLW) {1'b0}}, vstart} * element_stride;

  reg        setup1_reg;
  reg        setup2_reg;
  reg [31:0] start_offset_reg;
  reg [31:0] start_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup1_reg <= 1'b0;
      setup2_reg <= 1'b0;
    end else begin
      setup1_reg <= start && ~launch;
      setup2_reg <= setup1_reg && ~launch;
    end
  end

  // The sums carry no reset, because the walker takes them only with setup2.
  always @(posedge clk) begin
    if (start) begin
      start_offset_reg <= start_offset;
    end
    if (setup1_reg) begin
      start_sum_reg <= base + start_offset_reg;
    end
  end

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
      .setup_addr     (start_sum_reg),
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

  /* verilator lint_off UNUSEDSIGNAL */  // the check walker names the faulting element
  wire unused_agen = ^{data_twice[2*VLEN-1:32], step_first_elem};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
