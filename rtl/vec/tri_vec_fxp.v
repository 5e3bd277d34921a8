// Vector fixed-point unit: one register per cycle, SIMD at SEW, one register stage.
module tri_vec_fxp (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_valid,
    input  wire [  5:0] s_funct6,
    input  wire [  2:0] s_funct3,
    input  wire [  1:0] s_sew,
    input  wire [  1:0] s_vxrm,
    input  wire [127:0] s_vs2,
    input  wire [127:0] s_vs1,
    input  wire [ 15:0] s_active,
    input  wire [  7:0] s_tag,
    output wire         m_valid,
    output wire [127:0] m_result,
    output wire         m_sat,
    output wire [  7:0] m_tag
);

  // ELEMENT WIDTHS (vsew encoding)
  localparam [1:0] SEW_8 = 2'd0;
  localparam [1:0] SEW_16 = 2'd1;

  // OPERAND CATEGORIES (funct3)
  localparam [2:0] F3_OPMVV = 3'b010;
  localparam [2:0] F3_OPMVX = 3'b110;

  // OPERATIONS (funct6, OPIVV/OPIVX/OPIVI)
  localparam [5:0] F6_VSADD = 6'b100001;
  localparam [5:0] F6_VSSUBU = 6'b100010;
  localparam [5:0] F6_VSSUB = 6'b100011;
  localparam [5:0] F6_VSSRL = 6'b101010;
  localparam [5:0] F6_VSSRA = 6'b101011;
  localparam [5:0] F6_VNCLIPU = 6'b101110;
  localparam [5:0] F6_VNCLIP = 6'b101111;

  // OPERATIONS (funct6, OPMVV/OPMVX)
  localparam [5:0] F6_VAADD = 6'b001001;
  localparam [5:0] F6_VASUBU = 6'b001010;
  localparam [5:0] F6_VASUB = 6'b001011;

  // LANE KINDS
  localparam [1:0] KIND_SAT = 2'd0;
  localparam [1:0] KIND_AVERAGE = 2'd1;
  localparam [1:0] KIND_SHIFT = 2'd2;

  localparam LANES_8 = 16;
  localparam LANES_16 = 8;
  localparam LANES_32 = 4;

  // DECODE
  wire is_opm = (s_funct3 == F3_OPMVV) || (s_funct3 == F3_OPMVX);
  wire is_narrow = !is_opm && ((s_funct6 == F6_VNCLIPU) || (s_funct6 == F6_VNCLIP));
  wire is_shift = !is_opm && ((s_funct6 == F6_VSSRL) || (s_funct6 == F6_VSSRA) || is_narrow);
  wire is_subtract = is_opm ? ((s_funct6 == F6_VASUBU) || (s_funct6 == F6_VASUB))
                            : ((s_funct6 == F6_VSSUBU) || (s_funct6 == F6_VSSUB));
  wire is_signed = is_opm ? ((s_funct6 == F6_VAADD) || (s_funct6 == F6_VASUB))
                          : ((s_funct6 == F6_VSADD) || (s_funct6 == F6_VSSUB) ||
                             (s_funct6 == F6_VSSRA) || (s_funct6 == F6_VNCLIP));

  reg [1:0] kind;

  always @(*) begin
    if (is_opm) begin
      kind = KIND_AVERAGE;
    end else if (is_shift) begin
      kind = KIND_SHIFT;
    end else begin
      kind = KIND_SAT;
    end
  end

  // LANES
  // A narrowing clip at SEW runs the scaling shift in the lanes of twice the width, with the
  // shift amounts taken from the low half of vs1 at SEW.
  wire [127:0] result_8;
  wire [127:0] result_16;
  wire [127:0] result_32;
  wire [LANES_8-1:0] sat_8;
  wire [LANES_16-1:0] sat_16;
  wire [LANES_32-1:0] sat_32;
  wire [63:0] clip_8;
  wire [63:0] clip_16;
  wire [LANES_16-1:0] clip_sat_8;
  wire [LANES_32-1:0] clip_sat_16;

  genvar lane;
  generate
    for (lane = 0; lane < LANES_8; lane = lane + 1) begin : gen_lane_8
      tri_vec_fxp_lane #(
          .WIDTH  (8),
          .SHIFT_W(3)
      ) u_lane (
          .a        (s_vs2[lane*8+:8]),
          .b        (s_vs1[lane*8+:8]),
          .kind     (kind),
          .subtract (is_subtract),
          .is_signed(is_signed),
          .vxrm     (s_vxrm),
          .result   (result_8[lane*8+:8]),
          .sat      (sat_8[lane])
      );
    end

    for (lane = 0; lane < LANES_16; lane = lane + 1) begin : gen_lane_16
      wire [15:0] amount = is_narrow ? {8'd0, s_vs1[lane*8+:8]} : s_vs1[lane*16+:16];
      wire [15:0] value;

      tri_vec_fxp_lane #(
          .WIDTH  (16),
          .SHIFT_W(4)
      ) u_lane (
          .a        (s_vs2[lane*16+:16]),
          .b        (amount),
          .kind     (kind),
          .subtract (is_subtract),
          .is_signed(is_signed),
          .vxrm     (s_vxrm),
          .result   (value),
          .sat      (sat_16[lane])
      );

      // Clip to 8 bits
      wire unsigned_over = (value[15:8] != 8'd0);
      wire signed_over = (value[15:7] != {9{value[15]}});

      assign result_16[lane*16+:16] = value;
      assign clip_sat_8[lane] = is_signed ? signed_over : unsigned_over;
      assign clip_8[lane*8+:8] = !clip_sat_8[lane] ? value[7:0] :
                                 !is_signed ? 8'hff : value[15] ? 8'h80 : 8'h7f;
    end

    for (lane = 0; lane < LANES_32; lane = lane + 1) begin : gen_lane_32
      wire [31:0] amount = is_narrow ? {16'd0, s_vs1[lane*16+:16]} : s_vs1[lane*32+:32];
      wire [31:0] value;

      tri_vec_fxp_lane #(
          .WIDTH  (32),
          .SHIFT_W(5)
      ) u_lane (
          .a        (s_vs2[lane*32+:32]),
          .b        (amount),
          .kind     (kind),
          .subtract (is_subtract),
          .is_signed(is_signed),
          .vxrm     (s_vxrm),
          .result   (value),
          .sat      (sat_32[lane])
      );

      // Clip to 16 bits
      wire unsigned_over = (value[31:16] != 16'd0);
      wire signed_over = (value[31:15] != {17{value[31]}});

      assign result_32[lane*32+:32] = value;
      assign clip_sat_16[lane] = is_signed ? signed_over : unsigned_over;
      assign clip_16[lane*16+:16] = !clip_sat_16[lane] ? value[15:0] :
                                    !is_signed ? 16'hffff : value[31] ? 16'h8000 : 16'h7fff;
    end
  endgenerate

  // RESULT SELECT
  reg [127:0] result;
  reg sat;

  always @(*) begin
    case (s_sew)
      SEW_8: begin
        if (is_narrow) begin
          result = {64'd0, clip_8};
          sat    = |(clip_sat_8 & s_active[LANES_16-1:0]);
        end else begin
          result = result_8;
          sat    = |(sat_8 & s_active[LANES_8-1:0]);
        end
      end
      SEW_16: begin
        if (is_narrow) begin
          result = {64'd0, clip_16};
          sat    = |(clip_sat_16 & s_active[LANES_32-1:0]);
        end else begin
          result = result_16;
          sat    = |(sat_16 & s_active[LANES_16-1:0]);
        end
      end
      default: begin
        result = result_32;
        sat    = |(sat_32 & s_active[LANES_32-1:0]);
      end
    endcase
  end

  // OUTPUT REGISTER
  reg valid_reg;
  reg [127:0] result_reg;
  reg sat_reg;
  reg [7:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      sat_reg   <= 1'b0;
      tag_reg   <= 8'd0;
    end else begin
      valid_reg <= s_valid;
      sat_reg   <= s_valid && sat;
      if (s_valid) begin
        tag_reg <= s_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      result_reg <= result;
    end
  end

  assign m_valid  = valid_reg;
  assign m_result = result_reg;
  assign m_sat    = sat_reg;
  assign m_tag    = tag_reg;

endmodule
