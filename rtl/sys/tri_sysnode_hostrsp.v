// Host response merge: a small FIFO per bank lane, drained one response per cycle.
`include "tri_defs.vh"

module tri_sysnode_hostrsp #(
    parameter DEPTH = 2
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [           `TRI_NUM_BANKS-1:0] s_sys_rsp_valid,
    input  wire [`TRI_NUM_BANKS*`TRI_RSP_W-1:0] s_sys_rsp,
    input  wire                                 s_reg_rsp_valid,
    input  wire [               `TRI_RSP_W-1:0] s_reg_rsp,
    output wire [           `TRI_NUM_BANKS-1:0] bank_drained,
    output wire                                 s_host_rsp_valid,
    output wire [               `TRI_TAG_W-1:0] s_host_rsp_tag,
    output wire [                         31:0] s_host_rsp_data,
    output wire                                 s_host_rsp_err
);

  localparam NUM_BANKS = `TRI_NUM_BANKS;
  localparam BANK_W = `TRI_BANK_W;
  localparam RSP_W = `TRI_RSP_W;
  localparam TAG_W = `TRI_TAG_W;
  localparam ENTRY_W = TAG_W + 1 + 32;  // tag, err, data
  localparam PTR_W = (DEPTH > 2) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = PTR_W + 1;
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;

  // BANK FIFOS
  // The host path keeps at most DEPTH requests per bank between issue and
  // drain, so a bank FIFO never overflows and the lanes need no ready.
  // Lanes may also carry responses for the DMA channels, which are not taken here.
  wire [NUM_BANKS-1:0] fifo_valid;
  reg [NUM_BANKS-1:0] pop;
  wire [NUM_BANKS*ENTRY_W-1:0] fifo_head;

  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : gen_bank
      wire push = s_sys_rsp_valid[g] &&
          (s_sys_rsp[g*RSP_W+`TRI_RSP_SRC_LSB+:`TRI_SRC_W] == `TRI_SRC_HOST);
      wire [ENTRY_W-1:0] incoming = {
        s_sys_rsp[g*RSP_W+`TRI_RSP_TAG_LSB+:TAG_W],
        s_sys_rsp[g*RSP_W+`TRI_RSP_ERR_LSB],
        s_sys_rsp[g*RSP_W+`TRI_RSP_DATA_LSB+:32]
      };
      reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
      reg [PTR_W-1:0] write_ptr_reg;
      reg [PTR_W-1:0] read_ptr_reg;
      reg [COUNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_ptr_reg <= {PTR_W{1'b0}};
          read_ptr_reg  <= {PTR_W{1'b0}};
          count_reg     <= {COUNT_W{1'b0}};
        end else begin
          count_reg <= count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop[g]};
          if (push) begin
            write_ptr_reg <= (write_ptr_reg == LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
          end
          if (pop[g]) begin
            read_ptr_reg <= (read_ptr_reg == LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
          end
        end
      end

      // Entry payloads hold no control state and need no reset
      always @(posedge clk) begin
        if (push) begin
          entry_reg[write_ptr_reg] <= incoming;
        end
      end

      assign fifo_valid[g] = (count_reg != {COUNT_W{1'b0}});

      assign fifo_head[g*ENTRY_W+:ENTRY_W] = entry_reg[read_ptr_reg];
    end
  endgenerate

  // DRAIN
  // A register response goes straight to the output register, because
  // it has no buffer, and the bank FIFOs are served round-robin otherwise.
  reg [BANK_W-1:0] last_pick_reg;
  reg [BANK_W-1:0] pick;
  reg pick_found;
  reg [BANK_W-1:0] pick_after;
  reg pick_after_found;
  integer bank;
  always @(*) begin
    pick = {BANK_W{1'b0}};
    pick_found = 1'b0;
    pick_after = {BANK_W{1'b0}};
    pick_after_found = 1'b0;
    for (bank = NUM_BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (fifo_valid[bank]) begin
        pick = bank[BANK_W-1:0];
        pick_found = 1'b1;
      end
      if (fifo_valid[bank] && bank[BANK_W-1:0] > last_pick_reg) begin
        pick_after = bank[BANK_W-1:0];
        pick_after_found = 1'b1;
      end
    end
    if (pick_after_found) begin
      pick = pick_after;
    end

    pop = {NUM_BANKS{1'b0}};
    pop[pick] = pick_found && !s_reg_rsp_valid;
  end

  wire [ENTRY_W-1:0] reg_entry = {
    s_reg_rsp[`TRI_RSP_TAG_LSB+:TAG_W],
    s_reg_rsp[`TRI_RSP_ERR_LSB],
    s_reg_rsp[`TRI_RSP_DATA_LSB+:32]
  };

  // OUTPUT REGISTER
  reg out_valid_reg;
  reg [ENTRY_W-1:0] out_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_pick_reg <= {BANK_W{1'b0}};
      out_valid_reg <= 1'b0;
      out_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      out_valid_reg <= s_reg_rsp_valid || pick_found;
      if (s_reg_rsp_valid) begin
        out_entry_reg <= reg_entry;
      end else if (pick_found) begin
        out_entry_reg <= fifo_head[pick*ENTRY_W+:ENTRY_W];
        last_pick_reg <= pick;
      end
    end
  end

  // The banks copy source and class back, and only tag, error and data are kept.
  wire [NUM_BANKS*RSP_W-1:0] unused_sys_rsp = s_sys_rsp;
  wire [RSP_W-1:0] unused_reg_rsp = s_reg_rsp;

  assign bank_drained = pop;
  assign s_host_rsp_valid = out_valid_reg;
  assign s_host_rsp_tag = out_entry_reg[ENTRY_W-1-:TAG_W];
  assign s_host_rsp_err = out_entry_reg[32];
  assign s_host_rsp_data = out_entry_reg[31:0];

endmodule
