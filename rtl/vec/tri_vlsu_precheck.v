// Element checks of an unchecked vector access, ahead of its requests.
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
    // instruction, held while it runs
    input  wire                                      launch,
    input  wire                                      launch_direct,
    input  wire                                      launch_pending,
    input  wire [                              31:0] launch_addr,
    input  wire [                 `TRI_VEC_VL_W-1:0] launch_elem,
    input  wire [                              31:0] base,
    input  wire [                              31:0] element_stride,
    input  wire [                 `TRI_VEC_VL_W-1:0] vstart,
    input  wire [                 `TRI_VEC_VL_W-1:0] evl,
    input  wire                                      store,
    input  wire                                      masked,
    input  wire                                      indexed,
    input  wire                                      packing,
    input  wire [                               2:0] fields,
    input  wire [                               1:0] eew_log,
    input  wire [                               1:0] index_eew_log,
    input  wire [                               1:0] field_regs_log,
    input  wire                                      setup_ready,
    input  wire [                              31:0] setup_addr,
    // operand copies
    input  wire [                     `TRI_VLEN-1:0] mask,
    input  wire                                      mask_valid,
    input  wire [             `TRI_VLSU_GROUP_W-1:0] index_copy,
    input  wire [                               7:0] index_valid,
    // issue walker
    input  wire                                      issue_fire,
    output wire                                      issue_allowed,
    output wire                                      issue_fault,
    output wire                                      fault_misaligned,
    // every step is checked and none faulted
    output wire                                      checks_done
);

  localparam integer VLW = `TRI_VEC_VL_W;
  localparam integer CountW = VLW + 1;

  // CHECK WALKER
  // The walker needs neither a tag nor store data, so it takes one step per cycle once its
  // mask and index registers are in the copies. A stop kills it.
  reg               stop_reg;
  reg               misaligned_reg;
  reg  [CountW-1:0] checked_count_reg;
  reg  [CountW-1:0] issue_count_reg;

  wire              walk_fire;
  wire              walk_valid;
  wire [      31:0] walk_addr;
  wire              walk_done;

  // The walker's placement outputs serve the issue walker only.
  wire [      31:0] spare_first_addr;
  wire [ VLW-1:0] spare_first_elem;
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
      .setup_ready    (setup_ready),
      .setup_addr     (setup_addr),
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
      .step_first_addr(spare_first_addr),
      .step_first_elem(spare_first_elem),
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
      .store          (store),
      .eew_log        (eew_log),
      .elem_addr      (walk_addr),
      .elem_dest      (spare_dest),
      .elem_index     (spare_index),
      .elem_misaligned(elem_misaligned),
      .elem_fault     (elem_fault)
  );

  // VERDICT
  // The walker and the issue walker take the same steps, so a step is named by its count. A
  // step without a request is always clean.
  wire   [CountW-1:0] one = {{(CountW - 1) {1'b0}}, 1'b1};
  wire                step_stops = walk_valid && (elem_misaligned || elem_fault);

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_reg          <= 1'b0;
      misaligned_reg    <= 1'b0;
      checked_count_reg <= {CountW{1'b0}};
      issue_count_reg   <= {CountW{1'b0}};
    end else if (launch) begin
      stop_reg          <= 1'b0;
      misaligned_reg    <= 1'b0;
      checked_count_reg <= {CountW{1'b0}};
      issue_count_reg   <= {CountW{1'b0}};
    end else begin
      if (step_stops) begin
        stop_reg       <= 1'b1;
        misaligned_reg <= elem_misaligned;
      end else if (walk_fire) begin
        checked_count_reg <= checked_count_reg + one;
      end
      if (issue_fire) begin
        issue_count_reg <= issue_count_reg + one;
      end
    end
  end

  assign issue_fault      = stop_reg && (issue_count_reg == checked_count_reg);
  assign issue_allowed    = (issue_count_reg < checked_count_reg) || issue_fault;
  assign fault_misaligned = misaligned_reg;
  assign checks_done      = walk_done && ~stop_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the requests take their placement from the issue walker
  wire unused_spare = ^{spare_first_addr, spare_first_elem, spare_reg, spare_reg_offset,
                        spare_rotate, spare_bytes, spare_be, spare_reg_last, spare_last,
                        spare_dest, spare_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
