// Window offset decode and scratchpad bank mapping with 2D regions.
`include "tri_defs.vh"

module tri_addr_map (
    input  wire [             `TRI_WINDOW_OFS_W-3:0] word_offset,   // window offset bits [19:2]
    input  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    output wire                                      is_spm,
    output wire                                      is_reg,
    output wire                                      is_reserved,
    output wire [                   `TRI_BANK_W-1:0] bank,
    output wire [                    `TRI_ROW_W-1:0] row,
    output wire [                  `TRI_INDEX_W-1:0] index,
    output wire                                      region_match,
    output wire [                               1:0] region_index
);

  localparam integer WordW = `TRI_SPM_OFS_W - 2;
  localparam integer BlockW = `TRI_SPM_OFS_W - 7;
  localparam integer KW = 4;
  localparam integer RegWordW = `TRI_REGS_OFS_W - 2;

  // DECODE
  localparam [`TRI_WINDOW_OFS_W-1:0] RegsOffset = `TRI_REGS_OFFSET;
  localparam [3:0] RegsTop = RegsOffset[`TRI_WINDOW_OFS_W-1:`TRI_WINDOW_OFS_W-4];

  wire [WordW-1:0] word = word_offset[WordW-1:0];
  wire [BlockW-1:0] block = word_offset[WordW-1:5];
  wire [3:0] top_nibble = word_offset[`TRI_WINDOW_OFS_W-3:`TRI_WINDOW_OFS_W-6];

  assign is_spm = ~word_offset[`TRI_WINDOW_OFS_W-3];
  assign is_reg = (top_nibble == RegsTop);
  assign is_reserved = ~is_spm & ~is_reg;

  // REGION MATCH
  reg     [`TRI_NUM_REGIONS-1:0] match;
  reg     [              KW-1:0] k_sel;
  reg     [                 1:0] hit_index;
  integer                        r;

  always @* begin
    for (r = 0; r < `TRI_NUM_REGIONS; r = r + 1) begin
      match[r] = region_cfg[r*`TRI_REGION_W+`TRI_REGION_EN_LSB] &&
          (region_cfg[r*`TRI_REGION_W+`TRI_REGION_K_LSB+:KW] >= `TRI_REGION_K_MIN) &&
          (region_cfg[r*`TRI_REGION_W+`TRI_REGION_K_LSB+:KW] <= `TRI_REGION_K_MAX) &&
          (block >= region_cfg[r*`TRI_REGION_W+`TRI_REGION_BASE_LSB+:BlockW]) &&
          (block < region_cfg[r*`TRI_REGION_W+`TRI_REGION_LIMIT_LSB+:BlockW]) && is_spm;
    end
  end

  // first match wins
  always @* begin
    k_sel = {KW{1'b0}};
    hit_index = 2'd0;
    for (r = `TRI_NUM_REGIONS - 1; r >= 0; r = r - 1) begin
      if (match[r]) begin
        k_sel = region_cfg[r*`TRI_REGION_W+`TRI_REGION_K_LSB+:KW];
        hit_index = r[1:0];
      end
    end
  end

  // BANK SWIZZLE
  // rs = k - 2 runs from 2 to 12, so word bits [rs+4:rs] never pass bit 16.
  reg [`TRI_BANK_W-1:0] row_bits;

  always @* begin
    case (k_sel)
      4'd4: row_bits = word[6:2];
      4'd5: row_bits = word[7:3];
      4'd6: row_bits = word[8:4];
      4'd7: row_bits = word[9:5];
      4'd8: row_bits = word[10:6];
      4'd9: row_bits = word[11:7];
      4'd10: row_bits = word[12:8];
      4'd11: row_bits = word[13:9];
      4'd12: row_bits = word[14:10];
      4'd13: row_bits = word[15:11];
      default: row_bits = word[16:12];
    endcase
  end

  wire any_match = |match;

  assign bank = any_match ? (word[`TRI_BANK_W-1:0] ^ row_bits) : word[`TRI_BANK_W-1:0];
  assign row = word[WordW-1:`TRI_BANK_W];
  assign region_match = any_match;
  assign region_index = hit_index;

  // REQUEST INDEX
  wire [RegWordW-1:0] reg_word = word_offset[RegWordW-1:0];

  assign index = is_spm ? {row, bank} : {{(`TRI_INDEX_W - RegWordW) {1'b0}}, reg_word};

endmodule
