// Vector multiplier: four elements per cycle in three register stages.
module tri_vec_mul (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_valid,
    input  wire [  5:0] s_funct6,
    input  wire [  2:0] s_funct3,
    input  wire [  1:0] s_sew,
    input  wire [  1:0] s_vxrm,
    input  wire [127:0] s_vs2,
    input  wire [127:0] s_vs1,
    input  wire [127:0] s_vd,
    input  wire [  3:0] s_active,
    input  wire [  7:0] s_tag,
    output wire         m_valid,
    output wire [127:0] m_result,
    output wire [  3:0] m_sat,
    output wire [  7:0] m_tag
);

  // ELEMENT WIDTHS (vsew encoding)
  localparam [1:0] SEW_8 = 2'd0;
  localparam [1:0] SEW_16 = 2'd1;

  // OPERATIONS (funct6)
  localparam [5:0] F6_VMULHU = 6'b100100;
  localparam [5:0] F6_VMULHSU = 6'b100110;
  localparam [5:0] F6_VMULH = 6'b100111;
  localparam [5:0] F6_VSMUL = 6'b100111;
  localparam [5:0] F6_VMADD = 6'b101001;
  localparam [5:0] F6_VNMSUB = 6'b101011;
  localparam [5:0] F6_VMACC = 6'b101101;
  localparam [5:0] F6_VNMSAC = 6'b101111;
  localparam [5:0] F6_VWMULU = 6'b111000;
  localparam [5:0] F6_VWMULSU = 6'b111010;
  localparam [5:0] F6_VWMACCU = 6'b111100;
  localparam [5:0] F6_VWMACC = 6'b111101;
  localparam [5:0] F6_VWMACCUS = 6'b111110;
  localparam [5:0] F6_VWMACCSU = 6'b111111;

  // OPERAND CATEGORIES (funct3)
  localparam [2:0] F3_OPIVV = 3'b000;
  localparam [2:0] F3_OPIVX = 3'b100;

  // RESULT SELECTS
  localparam [2:0] SEL_LOW = 3'd0;
  localparam [2:0] SEL_HIGH = 3'd1;
  localparam [2:0] SEL_ADD = 3'd2;
  localparam [2:0] SEL_ROUND = 3'd3;

  // ROUNDING MODES (vxrm)
  localparam [1:0] RM_RNU = 2'd0;
  localparam [1:0] RM_RNE = 2'd1;
  localparam [1:0] RM_RDN = 2'd2;

  localparam SLOTS = 4;
  localparam SLOT_W = 32;
  localparam PART_W = 17;
  localparam PROD_W = 64;

  // DECODE
  wire is_opi = (s_funct3 == F3_OPIVV) || (s_funct3 == F3_OPIVX);
  wire is_vsmul = is_opi && (s_funct6 == F6_VSMUL);
  wire is_high = !is_opi && ((s_funct6 == F6_VMULH) || (s_funct6 == F6_VMULHU) ||
                              (s_funct6 == F6_VMULHSU));
  wire is_madd = (s_funct6 == F6_VMADD) || (s_funct6 == F6_VNMSUB);
  wire is_macc = (s_funct6 == F6_VMACC) || (s_funct6 == F6_VNMSAC) || is_madd ||
                 (s_funct6 == F6_VWMACCU) || (s_funct6 == F6_VWMACC) ||
                 (s_funct6 == F6_VWMACCUS) || (s_funct6 == F6_VWMACCSU);
  wire is_negate = (s_funct6 == F6_VNMSAC) || (s_funct6 == F6_VNMSUB);

  // vs2 (or vd for vmadd and vnmsub) is the left factor, vs1 the right factor
  wire left_unsigned = (s_funct6 == F6_VMULHU) || (s_funct6 == F6_VWMULU) ||
                       (s_funct6 == F6_VWMACCU) || (s_funct6 == F6_VWMACCSU);
  wire right_unsigned = (s_funct6 == F6_VMULHU) || (s_funct6 == F6_VMULHSU) ||
                        (s_funct6 == F6_VWMULU) || (s_funct6 == F6_VWMULSU) ||
                        (s_funct6 == F6_VWMACCU) || (s_funct6 == F6_VWMACCUS);

  reg [2:0] select;

  always @(*) begin
    if (is_vsmul) begin
      select = SEL_ROUND;
    end else if (is_high) begin
      select = SEL_HIGH;
    end else if (is_macc) begin
      select = SEL_ADD;
    end else begin
      select = SEL_LOW;
    end
  end

  // CONTROL PIPELINE
  reg       valid_a_reg;
  reg       valid_b_reg;
  reg       valid_c_reg;
  reg [2:0] select_a_reg;
  reg [2:0] select_b_reg;
  reg [1:0] sew_a_reg;
  reg [1:0] sew_b_reg;
  reg [1:0] vxrm_a_reg;
  reg [1:0] vxrm_b_reg;
  reg       negate_a_reg;
  reg       negate_b_reg;
  reg [3:0] active_a_reg;
  reg [3:0] active_b_reg;
  reg [7:0] tag_a_reg;
  reg [7:0] tag_b_reg;
  reg [7:0] tag_c_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_a_reg  <= 1'b0;
      valid_b_reg  <= 1'b0;
      valid_c_reg  <= 1'b0;
      select_a_reg <= SEL_LOW;
      select_b_reg <= SEL_LOW;
      sew_a_reg    <= SEW_8;
      sew_b_reg    <= SEW_8;
      vxrm_a_reg   <= RM_RNU;
      vxrm_b_reg   <= RM_RNU;
      negate_a_reg <= 1'b0;
      negate_b_reg <= 1'b0;
      active_a_reg <= 4'd0;
      active_b_reg <= 4'd0;
      tag_a_reg    <= 8'd0;
      tag_b_reg    <= 8'd0;
      tag_c_reg    <= 8'd0;
    end else begin
      valid_a_reg <= s_valid;
      valid_b_reg <= valid_a_reg;
      valid_c_reg <= valid_b_reg;
      if (s_valid) begin
        select_a_reg <= select;
        sew_a_reg    <= s_sew;
        vxrm_a_reg   <= s_vxrm;
        negate_a_reg <= is_negate;
        active_a_reg <= s_active;
        tag_a_reg    <= s_tag;
      end
      if (valid_a_reg) begin
        select_b_reg <= select_a_reg;
        sew_b_reg    <= sew_a_reg;
        vxrm_b_reg   <= vxrm_a_reg;
        negate_b_reg <= negate_a_reg;
        active_b_reg <= active_a_reg;
        tag_b_reg    <= tag_a_reg;
      end
      if (valid_b_reg) begin
        tag_c_reg <= tag_b_reg;
      end
    end
  end

  // SLOTS
  reg [SLOTS*SLOT_W-1:0] result_c_reg;
  reg [SLOTS-1:0] sat_c_reg;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : gen_slot
      wire [SLOT_W-1:0] vs2 = s_vs2[slot*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] vs1 = s_vs1[slot*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] vd = s_vd[slot*SLOT_W+:SLOT_W];

      // Operand roles
      wire [SLOT_W-1:0] left = is_madd ? vd : vs2;
      wire [SLOT_W-1:0] addend = is_madd ? vs2 : vd;

      // Extension to 33 bits
      reg [SLOT_W:0] left_ext;
      reg [SLOT_W:0] right_ext;
      reg both_min;

      always @(*) begin
        case (s_sew)
          SEW_8: begin
            left_ext  = {{(SLOT_W - 7) {!left_unsigned & left[7]}}, left[7:0]};
            right_ext = {{(SLOT_W - 7) {!right_unsigned & vs1[7]}}, vs1[7:0]};
            both_min  = (left[7:0] == 8'h80) && (vs1[7:0] == 8'h80);
          end
          SEW_16: begin
            left_ext  = {{(SLOT_W - 15) {!left_unsigned & left[15]}}, left[15:0]};
            right_ext = {{(SLOT_W - 15) {!right_unsigned & vs1[15]}}, vs1[15:0]};
            both_min  = (left[15:0] == 16'h8000) && (vs1[15:0] == 16'h8000);
          end
          default: begin
            left_ext  = {!left_unsigned & left[31], left};
            right_ext = {!right_unsigned & vs1[31], vs1};
            both_min  = (left == 32'h8000_0000) && (vs1 == 32'h8000_0000);
          end
        endcase
      end

      // Stage A: four 17x17 signed partial products
      wire signed [PART_W-1:0] left_low = {1'b0, left_ext[15:0]};
      wire signed [PART_W-1:0] left_high = left_ext[32:16];
      wire signed [PART_W-1:0] right_low = {1'b0, right_ext[15:0]};
      wire signed [PART_W-1:0] right_high = right_ext[32:16];
      wire signed [2*PART_W-1:0] part_ll = left_low * right_low;
      wire signed [2*PART_W-1:0] part_lh = left_low * right_high;
      wire signed [2*PART_W-1:0] part_hl = left_high * right_low;
      wire signed [PROD_W-33:0] part_hh = left_high * right_high;

      reg [2*PART_W-1:0] part_ll_a_reg;
      reg [2*PART_W-1:0] part_lh_a_reg;
      reg [2*PART_W-1:0] part_hl_a_reg;
      reg [PROD_W-33:0] part_hh_a_reg;
      reg [SLOT_W-1:0] addend_a_reg;
      reg both_min_a_reg;

      always @(posedge clk) begin
        if (s_valid) begin
          part_ll_a_reg  <= part_ll;
          part_lh_a_reg  <= part_lh;
          part_hl_a_reg  <= part_hl;
          part_hh_a_reg  <= part_hh;
          addend_a_reg   <= addend;
          both_min_a_reg <= both_min;
        end
      end

      // Stage B: sum of the partial products, modulo 2^64
      wire [PROD_W-1:0] sum_ll = {
        {(PROD_W - 2 * PART_W) {part_ll_a_reg[2*PART_W-1]}}, part_ll_a_reg
      };
      wire [PROD_W-1:0] sum_lh = {
        {(PROD_W - 2 * PART_W - 16) {part_lh_a_reg[2*PART_W-1]}}, part_lh_a_reg, 16'd0
      };
      wire [PROD_W-1:0] sum_hl = {
        {(PROD_W - 2 * PART_W - 16) {part_hl_a_reg[2*PART_W-1]}}, part_hl_a_reg, 16'd0
      };
      wire [PROD_W-1:0] sum_hh = {part_hh_a_reg, 32'd0};
      wire [PROD_W-1:0] product = sum_ll + sum_lh + sum_hl + sum_hh;

      reg [PROD_W-1:0] product_b_reg;
      reg [SLOT_W-1:0] addend_b_reg;
      reg both_min_b_reg;

      always @(posedge clk) begin
        if (valid_a_reg) begin
          product_b_reg  <= product;
          addend_b_reg   <= addend_a_reg;
          both_min_b_reg <= both_min_a_reg;
        end
      end

      // Stage C: high part, accumulation and rounding
      wire [SLOT_W-1:0] product_low = product_b_reg[SLOT_W-1:0];
      wire [SLOT_W-1:0] signed_term = negate_b_reg ? ~product_low : product_low;
      wire [SLOT_W-1:0] carry_in = {{(SLOT_W - 1) {1'b0}}, negate_b_reg};
      wire [SLOT_W-1:0] accumulated = addend_b_reg + signed_term + carry_in;

      reg [SLOT_W-1:0] high;
      reg [SLOT_W-1:0] scaled;
      reg lsb;
      reg half;
      reg sticky;
      reg [SLOT_W-1:0] maximum;

      always @(*) begin
        case (sew_b_reg)
          SEW_8: begin
            high    = {24'd0, product_b_reg[15:8]};
            scaled  = {24'd0, product_b_reg[14:7]};
            lsb     = product_b_reg[7];
            half    = product_b_reg[6];
            sticky  = |product_b_reg[5:0];
            maximum = 32'h0000_007f;
          end
          SEW_16: begin
            high    = {16'd0, product_b_reg[31:16]};
            scaled  = {16'd0, product_b_reg[30:15]};
            lsb     = product_b_reg[15];
            half    = product_b_reg[14];
            sticky  = |product_b_reg[13:0];
            maximum = 32'h0000_7fff;
          end
          default: begin
            high    = product_b_reg[63:32];
            scaled  = product_b_reg[62:31];
            lsb     = product_b_reg[31];
            half    = product_b_reg[30];
            sticky  = |product_b_reg[29:0];
            maximum = 32'h7fff_ffff;
          end
        endcase
      end

      reg round_up;

      always @(*) begin
        case (vxrm_b_reg)
          RM_RNU:  round_up = half;
          RM_RNE:  round_up = half && (sticky || lsb);
          RM_RDN:  round_up = 1'b0;
          default: round_up = !lsb && (half || sticky);
        endcase
      end

      wire [SLOT_W-1:0] rounded = scaled + {{(SLOT_W - 1) {1'b0}}, round_up};
      wire saturate = both_min_b_reg && (select_b_reg == SEL_ROUND);

      reg [SLOT_W-1:0] result;

      always @(*) begin
        case (select_b_reg)
          SEL_HIGH:  result = high;
          SEL_ADD:   result = accumulated;
          SEL_ROUND: result = both_min_b_reg ? maximum : rounded;
          default:   result = product_low;
        endcase
      end

      always @(posedge clk) begin
        if (valid_b_reg) begin
          result_c_reg[slot*SLOT_W+:SLOT_W] <= result;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          sat_c_reg[slot] <= 1'b0;
        end else begin
          sat_c_reg[slot] <= valid_b_reg && saturate && active_b_reg[slot];
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign m_valid  = valid_c_reg;
  assign m_result = result_c_reg;
  assign m_sat    = sat_c_reg;
  assign m_tag    = tag_c_reg;

endmodule
