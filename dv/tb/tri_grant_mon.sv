// Logs the scalar requests granted at the banks of one tile, bound to tri_tilexbar.
`include "tri_defs.vh"
module tri_grant_mon #(
    parameter int TILE_ID = 0
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [  `TRI_BANKS_PER_TILE-1:0]                m_bank_req_valid,
    input logic [  `TRI_BANKS_PER_TILE-1:0]                m_bank_req_ready,
    input logic [`TRI_BANKS_PER_TILE*`TRI_REQ_W-1:0] m_bank_req
);
  import tri_tb_pkg::*;

  localparam int BANKS = `TRI_BANKS_PER_TILE;
  localparam int REQ_W = `TRI_REQ_W;

  // The crossbar can hand a core's request to a local bank in the cycle the
  // core presents it, so the slot address is looked up half a cycle later,
  // once every core monitor has recorded its handshake.
  grant_t pending[$];
  logic [`TRI_ROW_W-1:0] pending_row[$];
  int pending_slot[$];

  always @(posedge clk) begin
    if (rst_n && census_on && TILE_ID == census_tile) begin
      for (int b = 0; b < BANKS; b++) begin
        logic [REQ_W-1:0] req;
        req = m_bank_req[b*REQ_W+:REQ_W];
        if (m_bank_req_valid[b] && m_bank_req_ready[b] && req[`TRI_REQ_CLS_LSB] == `TRI_CLS_SCALAR)
        begin
          grant_t g;
          g.cycle = cycle;
          g.bank = TILE_ID * BANKS + b;
          g.hart = int'(req[`TRI_REQ_SRC_LSB+:`TRI_SRC_W]);
          g.op = req[`TRI_REQ_OP_LSB+:`TRI_OP_W];
          g.addr = '0;
          pending.push_back(g);
          pending_row.push_back(req[`TRI_REQ_ROW_LSB+:`TRI_ROW_W]);
          pending_slot.push_back(int'(req[`TRI_REQ_TAG_LSB]));
        end
      end
    end
  end

  always @(negedge clk) begin
    while (pending.size() > 0) begin
      grant_t g;
      logic [`TRI_ROW_W-1:0] row;
      int slot;
      g = pending.pop_front();
      row = pending_row.pop_front();
      slot = pending_slot.pop_front();
      if (g.hart >= `TRI_NUM_HARTS) begin
        tb_error($sformatf("census: scalar grant at bank %0d from source %0d", g.bank, g.hart));
        continue;
      end
      g.addr = core_slot_addr[g.hart][slot];
      // The row is the same under every mapping, so it must match the core's address
      if (g.addr[18:7] != row)
        tb_error($sformatf("census: bank %0d row %0d granted to hart %0d slot %0d, whose address is %h",
                           g.bank, row, g.hart, slot, g.addr));
      census_grants.push_back(g);
    end
  end

endmodule
