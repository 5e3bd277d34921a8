// Two-entry pending buffer of one scalar requester, presented as its oldest and second position.
`include "tri_defs.vh"

module tri_xbar_srcq #(
    parameter integer PAY_W  = 58,
    parameter integer KIND_W = 2,
    parameter integer SEL_W  = 8
) (
    input wire clk,
    input wire rst_n,

    // arriving request, already registered by the sender
    input wire              s_in_valid,
    input wire [ PAY_W-1:0] s_in_pay,
    input wire [KIND_W-1:0] s_in_kind,
    input wire [ SEL_W-1:0] s_in_sel,    // one-hot local bank, zero for other kinds

    // position 0 is the oldest request, position 1 the next one
    output wire [       1:0] pos_valid,
    output wire [ PAY_W-1:0] pos0_pay,
    output wire [ PAY_W-1:0] pos1_pay,
    output wire [KIND_W-1:0] pos0_kind,
    output wire [KIND_W-1:0] pos1_kind,
    output wire [ SEL_W-1:0] pos0_sel,
    output wire [ SEL_W-1:0] pos1_sel,
    input  wire [       1:0] pos_take,

    output wire full,
    output wire overflow
);

  // ENTRIES
  reg [1:0] valid_reg;
  reg [PAY_W-1:0] pay_reg[0:1];
  reg [KIND_W-1:0] kind_reg[0:1];
  reg [SEL_W-1:0] sel_reg[0:1];

  wire [SEL_W-1:0] in_sel = s_in_valid ? s_in_sel : {SEL_W{1'b0}};

  // POSITIONS
  // The requester keeps at most two requests here, so the arriving request is
  // always the first position not held by an entry.
  assign pos_valid[0] = valid_reg[0] | s_in_valid;
  assign pos_valid[1] = valid_reg[0] & (valid_reg[1] | s_in_valid);
  assign pos0_pay = valid_reg[0] ? pay_reg[0] : s_in_pay;
  assign pos1_pay = valid_reg[1] ? pay_reg[1] : s_in_pay;
  assign pos0_kind = valid_reg[0] ? kind_reg[0] : s_in_kind;
  assign pos1_kind = valid_reg[1] ? kind_reg[1] : s_in_kind;
  assign pos0_sel = valid_reg[0] ? sel_reg[0] : in_sel;
  assign pos1_sel = valid_reg[0] ? (valid_reg[1] ? sel_reg[1] : in_sel) : {SEL_W{1'b0}};

  // COMPACTION
  wire [1:0] keep = pos_valid & ~pos_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
    end else begin
      valid_reg <= {keep[0] & keep[1], keep[0] | keep[1]};
    end
  end

  always @(posedge clk) begin
    pay_reg[0]  <= pos_take[0] ? pos1_pay : pos0_pay;
    kind_reg[0] <= pos_take[0] ? pos1_kind : pos0_kind;
    sel_reg[0]  <= pos_take[0] ? pos1_sel : pos0_sel;
    pay_reg[1]  <= pos1_pay;
    kind_reg[1] <= pos1_kind;
    sel_reg[1]  <= pos1_sel;
  end

  assign full = valid_reg[1];
  assign overflow = valid_reg[1] & s_in_valid;

endmodule
