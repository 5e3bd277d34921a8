// Element checks of one unchecked vector access, ahead of its requests and of older accesses.
`include "tri_defs.vh"
`include "tri_vec_defs.vh"

module tri_vlsu_precheck #(
    parameter         [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter integer        ENABLE_PMP  = 1
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // protection and mapping state
    input  wire [                   `TRI_TILE_W-1:0] tile_id,
    input  wire [                              63:0] pmp_cfg,
    input  wire [                             255:0] pmp_addr,
    input  wire                                      pmp_machine,
    input  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    // instruction, taken at the launch
    input  wire                                      launch,
    input  wire                                      launch_direct,
    input  wire                                      launch_pending,
    input  wire [                              31:0] launch_addr,
    input  wire [                              31:0] launch_stride,
    input  wire [                 `TRI_VEC_VL_W-1:0] launch_elem,
    input  wire [                 `TRI_VEC_VL_W-1:0] launch_evl,
    input  wire                                      launch_store,
    input  wire                                      launch_masked,
    input  wire                                      launch_strided,
    input  wire                                      launch_indexed,
    input  wire                                      launch_packing,
    input  wire [                               2:0] launch_fields,
    input  wire [                               1:0] launch_eew_log,
    input  wire [                               1:0] launch_index_eew_log,
    input  wire [                               1:0] launch_field_regs_log,
    // operand copies of the instruction
    input  wire [                     `TRI_VLEN-1:0] mask,
    input  wire                                      mask_valid,
    input  wire [             `TRI_VLSU_GROUP_W-1:0] index_copy,
    input  wire [                               7:0] index_valid,
    // verdict
    output wire [                 `TRI_VEC_VL_W:0]   checked_count,
    output wire                                      stop,
    output wire                                      checks_done,
    output wire                                      fault_misaligned,
    output wire [                 `TRI_VEC_VL_W-1:0] fault_elem,
    output wire [                              31:0] fault_addr,
    // kind of the walked instruction
    output wire                                      store
);

  localparam integer VLW = `TRI_VEC_VL_W;
  localparam integer CountW = VLW + 1;

  // INSTRUCTION
  reg  [         31:0] base_reg;
  reg  [         31:0] stride_reg;
  reg  [      VLW-1:0] vstart_reg;
  reg  [      VLW-1:0] evl_reg;
  reg                  store_reg;
  reg                  masked_reg;
  reg                  strided_reg;
  reg                  indexed_reg;
  reg                  packing_reg;
  reg  [          2:0] fields_reg;
  reg  [          1:0] eew_log_reg;
  reg  [          1:0] index_eew_log_reg;
  reg  [          1:0] field_regs_log_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg           <= 32'd0;
      stride_reg         <= 32'd0;
      vstart_reg         <= {VLW{1'b0}};
      evl_reg            <= {VLW{1'b0}};
      store_reg          <= 1'b0;
      masked_reg         <= 1'b0;
      strided_reg        <= 1'b0;
      indexed_reg        <= 1'b0;
      packing_reg        <= 1'b0;
      fields_reg         <= 3'd0;
      eew_log_reg        <= 2'd0;
      index_eew_log_reg  <= 2'd0;
      field_regs_log_reg <= 2'd0;
    end else if (launch) begin
      base_reg           <= launch_addr;
      stride_reg         <= launch_stride;
      vstart_reg         <= launch_elem;
      evl_reg            <= launch_evl;
      store_reg          <= launch_store;
      masked_reg         <= launch_masked;
      strided_reg        <= launch_strided;
      indexed_reg        <= launch_indexed;
      packing_reg        <= launch_packing;
      fields_reg         <= launch_fields;
      eew_log_reg        <= launch_eew_log;
      index_eew_log_reg  <= launch_index_eew_log;
      field_regs_log_reg <= launch_field_regs_log;
    end
  end

  // SETUP
  // The address of element vstart takes three cycles, as in the issue walker's setup. A launch
  // cancels the setup of the instruction before it.
  wire [5:0] span = {2'b00, {1'b0, fields_reg} + 4'd1} << eew_log_reg;
  wire [31:0] element_stride = strided_reg ? stride_reg : {26'd0, span};
  wire [31:0] start_offset = {{(32 - VLW) {1'b0}}, vstart_reg} * element_stride;

  reg         launched_reg;
  reg         setup1_reg;
  reg         setup2_reg;
  reg  [31:0] start_offset_reg;
  reg  [31:0] start_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      launched_reg <= 1'b0;
      setup1_reg   <= 1'b0;
      setup2_reg   <= 1'b0;
    end else begin
      launched_reg <= launch;
      setup1_reg   <= launched_reg && ~launch;
      setup2_reg   <= setup1_reg && ~launch;
    end
  end

  always @(posedge clk) begin
    if (launched_reg) begin
      start_offset_reg <= start_offset;
    end
    if (setup1_reg) begin
      start_sum_reg <= base_reg + start_offset_reg;
    end
  end

  // CHECK WALKER
  // The walker needs neither a tag nor store data, so it takes one step per cycle once its
  // mask and index registers are in the copies. A stop kills it.
  reg               stop_reg;
  reg               misaligned_reg;
  reg  [CountW-1:0] checked_count_reg;
  reg  [   VLW-1:0] fault_elem_reg;
  reg  [      31:0] fault_addr_reg;

  wire              walk_fire;
  wire              walk_valid;
  wire [      31:0] walk_addr;
  wire [      31:0] walk_first_addr;
  wire [   VLW-1:0] walk_first_elem;
  wire              walk_done;

  // The walker's placement outputs serve the issue walker only.
  wire [       2:0] spare_reg;
  wire [       3:0] spare_reg_offset;
  wire [       3:0] spare_rotate;
  wire [       2:0] spare_bytes;
  wire [       3:0] spare_be;
  wire              spare_reg_last;
  wire              spare_last;

  tri_vlsu_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .launch         (launch),
      .launch_direct  (launch_direct),
      .launch_pending (launch_pending),
      .launch_addr    (launch_addr),
      .launch_elem    (launch_elem),
      .kill           (stop_reg),
      .base           (base_reg),
      .element_stride (element_stride),
      .vstart         (vstart_reg),
      .evl            (evl_reg),
      .store          (store_reg),
      .masked         (masked_reg),
      .indexed        (indexed_reg),
      .packing        (packing_reg),
      .fields         (fields_reg),
      .eew_log        (eew_log_reg),
      .index_eew_log  (index_eew_log_reg),
      .field_regs_log (field_regs_log_reg),
      .setup_ready    (setup2_reg),
      .setup_addr     (start_sum_reg),
      .mask           (mask),
      .mask_valid     (mask_valid),
      .index_copy     (index_copy),
      .index_valid    (index_valid),
      .data_valid     (8'hFF),
      .step_allowed   (1'b1),
      .issue_ready    (1'b1),
      .step_fire      (walk_fire),
      .step_valid     (walk_valid),
      .step_addr      (walk_addr),
      .step_first_addr(walk_first_addr),
      .step_first_elem(walk_first_elem),
      .step_reg       (spare_reg),
      .step_reg_offset(spare_reg_offset),
      .step_rotate    (spare_rotate),
      .step_bytes     (spare_bytes),
      .step_be        (spare_be),
      .step_reg_last  (spare_reg_last),
      .seq_done       (walk_done),
      .seq_last       (spare_last)
  );

  // ELEMENT CHECK
  wire elem_misaligned;
  wire elem_fault;
  wire [ `TRI_DEST_W-1:0] spare_dest;
  wire [`TRI_INDEX_W-1:0] spare_index;

  tri_vlsu_check #(
      .WINDOW_BASE(WINDOW_BASE),
      .ENABLE_PMP (ENABLE_PMP)
  ) u_check (
      .tile_id        (tile_id),
      .pmp_cfg        (pmp_cfg),
      .pmp_addr       (pmp_addr),
      .pmp_machine    (pmp_machine),
      .region_cfg     (region_cfg),
      .store          (store_reg),
      .eew_log        (eew_log_reg),
      .elem_addr      (walk_addr),
      .elem_dest      (spare_dest),
      .elem_index     (spare_index),
      .elem_misaligned(elem_misaligned),
      .elem_fault     (elem_fault)
  );

  // VERDICT
  // The walker and the issue walker take the same steps, so a step is named by its count and
  // the stopping step's element and first byte are those the issue walker would trap on. A
  // step without a request is always clean.
  wire [CountW-1:0] one = {{(CountW - 1) {1'b0}}, 1'b1};
  wire              step_stops = walk_valid && (elem_misaligned || elem_fault);

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_reg          <= 1'b0;
      misaligned_reg    <= 1'b0;
      checked_count_reg <= {CountW{1'b0}};
      fault_elem_reg    <= {VLW{1'b0}};
      fault_addr_reg    <= 32'd0;
    end else if (launch) begin
      stop_reg          <= 1'b0;
      misaligned_reg    <= 1'b0;
      checked_count_reg <= {CountW{1'b0}};
    end else if (step_stops) begin
      stop_reg       <= 1'b1;
      misaligned_reg <= elem_misaligned;
      fault_elem_reg <= walk_first_elem;
      fault_addr_reg <= walk_first_addr;
    end else if (walk_fire) begin
      checked_count_reg <= checked_count_reg + one;
    end
  end

  assign checked_count    = checked_count_reg;
  assign stop             = stop_reg;
  assign checks_done      = walk_done && ~stop_reg;
  assign fault_misaligned = misaligned_reg;
  assign fault_elem       = fault_elem_reg;
  assign fault_addr       = fault_addr_reg;

  assign store            = store_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the requests take their placement from the issue walker
  wire unused_spare = ^{spare_reg, spare_reg_offset, spare_rotate, spare_bytes, spare_be,
                        spare_reg_last, spare_last, spare_dest, spare_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
