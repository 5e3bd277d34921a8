// Element check of the vector load-store unit.
`include "tri_defs.vh"

module tri_vlsu_check #(
    parameter         [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter integer        ENABLE_PMP  = 1
) (
    // protection and mapping state
    input  wire [                   `TRI_TILE_W-1:0] tile_id,
    input  wire [                              63:0] pmp_cfg,
    input  wire [                             255:0] pmp_addr,
    input  wire                                      pmp_machine,
    input  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    input  wire                                      store,
    input  wire [                               1:0] eew_log,
    // element in the sequencer
    input  wire [                              31:0] elem_addr,
    output wire [                   `TRI_DEST_W-1:0] elem_dest,
    output wire [                  `TRI_INDEX_W-1:0] elem_index,
    output wire                                      elem_misaligned,
    output wire                                      elem_fault
);

  // CONFIGURATION FIELDS
  localparam integer CfgR = 0;
  localparam integer CfgW = 1;

  wire [2:0] access = store ? (3'b001 << CfgW) : (3'b001 << CfgR);

  // ELEMENT CHECK
  wire [1:0] size_mask = (2'd1 << eew_log) - 2'd1;
  wire       pmp_fault;

  tri_xbar_core_map #(
      .WINDOW_BASE(WINDOW_BASE)
  ) u_map (
      .tile_id   (tile_id),
      .addr      (elem_addr),
      .region_cfg(region_cfg),
      .dest      (elem_dest),
      .index     (elem_index)
  );

  tri_pmp #(
      .ENABLE(ENABLE_PMP)
  ) u_pmp (
      .pmp_cfg (pmp_cfg),
      .pmp_addr(pmp_addr),
      .addr    (elem_addr[31:2]),
      .machine (pmp_machine),
      .access  (access),
      .fault   (pmp_fault)
  );

  assign elem_misaligned = (elem_addr[1:0] & size_mask) != 2'b00;
  assign elem_fault = pmp_fault || (elem_dest == `TRI_DEST_FAULT) || (elem_dest == `TRI_DEST_REG);

endmodule
