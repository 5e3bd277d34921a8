// Mapper properties for the formal run: bijection, column walks, quads and first match.
`include "tri_defs.vh"

module addr_map_props (
    input logic [17:0] word_a,
    input logic [17:0] word_b,
    input logic [16:0] walk_start,
    input logic [4:0] walk_i,
    input logic [4:0] walk_j,
    input logic [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg
);

  localparam int RegionW = `TRI_REGION_W;

  // MAPPER COPIES
  logic spm_a, spm_b, reg_a, reg_b, rsv_a, rsv_b;
  logic [4:0] bank_a, bank_b;
  logic [11:0] row_a, row_b;
  logic [16:0] index_a, index_b;
  logic match_a, match_b;
  logic [1:0] region_a, region_b;

  tri_addr_map u_map_a (
      .word_offset (word_a),
      .region_cfg  (region_cfg),
      .is_spm      (spm_a),
      .is_reg      (reg_a),
      .is_reserved (rsv_a),
      .bank        (bank_a),
      .row         (row_a),
      .index       (index_a),
      .region_match(match_a),
      .region_index(region_a)
  );

  tri_addr_map u_map_b (
      .word_offset (word_b),
      .region_cfg  (region_cfg),
      .is_spm      (spm_b),
      .is_reg      (reg_b),
      .is_reserved (rsv_b),
      .bank        (bank_b),
      .row         (row_b),
      .index       (index_b),
      .region_match(match_b),
      .region_index(region_b)
  );

  // REGION 0 FIELDS
  logic [3:0] k0;
  logic [11:0] base0, limit0;
  logic en0;
  assign k0 = region_cfg[`TRI_REGION_K_LSB+:4];
  assign base0 = region_cfg[`TRI_REGION_BASE_LSB+:12];
  assign limit0 = region_cfg[`TRI_REGION_LIMIT_LSB+:12];
  assign en0 = region_cfg[`TRI_REGION_EN_LSB];

  // first match from the register fields, written independently of the mapper
  function automatic logic hits(input int r, input logic [17:0] w);
    logic [RegionW-1:0] c;
    logic [3:0] k;
    c = region_cfg[r*RegionW+:RegionW];
    k = c[`TRI_REGION_K_LSB+:4];
    return c[`TRI_REGION_EN_LSB] && (k >= 4) && (k <= 14) && !w[17] &&
        (w[16:5] >= c[`TRI_REGION_BASE_LSB+:12]) && (w[16:5] < c[`TRI_REGION_LIMIT_LSB+:12]);
  endfunction

  always_comb begin
    // two different scratchpad words never share a (bank, row) pair
    if (!word_a[17] && !word_b[17] && word_a != word_b) assert ({row_a, bank_a} != {row_b, bank_b});

    // aligned quads keep bank bits [4:2], aligned groups of eight keep bank bits [4:3]
    if (!word_a[17] && word_a[17:2] == word_b[17:2]) assert (bank_a[4:2] == bank_b[4:2]);
    if (!word_a[17] && word_a[17:3] == word_b[17:3]) assert (bank_a[4:3] == bank_b[4:3]);

    // the row is never changed by a region
    if (!word_a[17]) assert (row_a == word_a[16:5] && index_a == {row_a, bank_a});

    // the first matching region is reported
    if (hits(0, word_a))
      assert (match_a && region_a == 2'd0);
      else if (hits(1, word_a))
        assert (match_a && region_a == 2'd1);
        else if (hits(2, word_a))
          assert (match_a && region_a == 2'd2);
          else if (hits(3, word_a))
            assert (match_a && region_a == 2'd3);
            else assert (!match_a && (word_a[17] || bank_a == word_a[4:0]));
  end

  // COLUMN WALK
  // Words walk_i and walk_j rows below walk_start in one column of region 0.
  logic [17:0] walk_a, walk_b;
  logic walk_inside;
  logic [4:0] walk_bank_a, walk_bank_b;
  logic [16:0] pitch_words;

  assign pitch_words = 17'd1 << (k0 - 4'd2);
  assign walk_a = {1'b0, walk_start} + 18'(walk_i) * 18'(pitch_words);
  assign walk_b = {1'b0, walk_start} + 18'(walk_j) * 18'(pitch_words);
  assign walk_inside = en0 && k0 >= 4 && k0 <= 14 && !walk_a[17] && !walk_b[17] &&
      walk_a[16:5] >= base0 && walk_a[16:5] < limit0 && walk_b[16:5] >= base0 &&
      walk_b[16:5] < limit0;

  logic unused_walk_a, unused_walk_b;
  logic [11:0] walk_row_a, walk_row_b;
  logic [16:0] walk_index_a, walk_index_b;
  logic [1:0] walk_region_a, walk_region_b;
  logic walk_spm_a, walk_spm_b, walk_reg_a, walk_reg_b, walk_rsv_a, walk_rsv_b;

  tri_addr_map u_walk_a (
      .word_offset (walk_a),
      .region_cfg  (region_cfg),
      .is_spm      (walk_spm_a),
      .is_reg      (walk_reg_a),
      .is_reserved (walk_rsv_a),
      .bank        (walk_bank_a),
      .row         (walk_row_a),
      .index       (walk_index_a),
      .region_match(unused_walk_a),
      .region_index(walk_region_a)
  );

  tri_addr_map u_walk_b (
      .word_offset (walk_b),
      .region_cfg  (region_cfg),
      .is_spm      (walk_spm_b),
      .is_reg      (walk_reg_b),
      .is_reserved (walk_rsv_b),
      .bank        (walk_bank_b),
      .row         (walk_row_b),
      .index       (walk_index_b),
      .region_match(unused_walk_b),
      .region_index(walk_region_b)
  );

  always_comb begin
    if (walk_inside && walk_i != walk_j) assert (walk_bank_a != walk_bank_b);
  end

endmodule
