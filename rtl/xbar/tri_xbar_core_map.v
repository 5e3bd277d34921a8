// Decode-stage mapper of one core: window check, bank mapping and destination.
`include "tri_defs.vh"

module tri_xbar_core_map #(
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT
) (
    input  wire [                       `TRI_TILE_W-1:0] tile_id,
    input  wire [                              31:0] addr,
    input  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    output wire [                   `TRI_DEST_W-1:0] dest,
    output wire [                  `TRI_INDEX_W-1:0] index
);

  localparam integer TopW = 32 - `TRI_WINDOW_OFS_W;
  localparam [TopW-1:0] WindowTop = WINDOW_BASE[31:`TRI_WINDOW_OFS_W];

  // MAPPING
  wire                    is_spm;
  wire                    is_reg;
  wire                    is_reserved;
  wire [ `TRI_BANK_W-1:0] bank;
  wire [  `TRI_ROW_W-1:0] row;
  wire                    region_match;
  wire [             1:0] region_index;

  tri_addr_map u_map (
      .word_offset (addr[`TRI_WINDOW_OFS_W-1:2]),
      .region_cfg  (region_cfg),
      .is_spm      (is_spm),
      .is_reg      (is_reg),
      .is_reserved (is_reserved),
      .bank        (bank),
      .row         (row),
      .index       (index),
      .region_match(region_match),
      .region_index(region_index)
  );

  // DESTINATION
  wire in_window = (addr[31:`TRI_WINDOW_OFS_W] == WindowTop);
  wire own_tile = (bank[`TRI_BANK_W-1:`TRI_LOCAL_BANK_W] == tile_id);

  assign dest = (!in_window || is_reserved) ? `TRI_DEST_FAULT :
                is_reg ? `TRI_DEST_REG :
                own_tile ? `TRI_DEST_BANK : `TRI_DEST_REMOTE;

  // The byte offset stays with the core, and bank and row are already in the index.
  wire unused_map = &{1'b0, addr[1:0], bank[`TRI_LOCAL_BANK_W-1:0], is_spm, row, region_match, region_index};

endmodule
