// Vector load-store unit against its mutant from reset, every output compared in every cycle.
`include "tri_defs.vh"
`include "tri_vec_defs.vh"

module tri_mutant_miter (
    input logic clk,
    input logic rst_n,
    input logic s_req_valid,
    input logic [31:0] s_req_instr,
    input logic [31:0] s_req_rs1,
    input logic [31:0] s_req_rs2,
    input logic [31:0] s_req_vtype,
    input logic [`TRI_VEC_VL_W-1:0] s_req_vl,
    input logic [`TRI_VEC_VL_W-1:0] s_req_vstart,
    input logic s_req_checked,
    input logic s_issue,
    input logic s_rd_grant,
    input logic [`TRI_VLEN-1:0] s_rd_data,
    input logic s_wr_grant,
    input logic s_probe_valid,
    input logic [29:0] s_probe_word,
    input logic s_probe_store,
    input logic [63:0] pmp_cfg,
    input logic [255:0] pmp_addr,
    input logic pmp_machine,
    input logic [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,
    input logic debug_mode,
    input logic m_mem_req_ready,
    input logic [`TRI_VLSU_RSP_LANES-1:0] s_mem_rsp_valid,
    input logic [`TRI_VLSU_RSP_LANES*`TRI_RSP_W-1:0] s_mem_rsp
);
  localparam integer OutW = 1 + 1 + `TRI_VEC_REG_W + 1 + 1 + `TRI_VEC_REG_W + `TRI_VLEN + `TRI_VEC_BYTES
      + 1 + 1 + 1 + 1 + 1 + 1 + 1 + 32 + 32 + 1 + 1 + 1 + 32 + 32 + 1 + 1 + 1 + `TRI_DEST_W
      + `TRI_REQ_W + 1 + 32 + 3 * `TRI_VLSU_SLOT_W;
  localparam integer SlotLsb = 332 + `TRI_DEST_W + `TRI_REQ_W;

`define VLSU_PORTS(out) \
      .clk(clk), .rst_n(rst_n), .s_req_valid(s_req_valid), .s_req_ready(out[0]), \
      .s_req_instr(s_req_instr), .s_req_rs1(s_req_rs1), .s_req_rs2(s_req_rs2), \
      .s_req_vtype(s_req_vtype), .s_req_vl(s_req_vl), .s_req_vstart(s_req_vstart), \
      .s_req_checked(s_req_checked), .s_issue(s_issue), .m_rd_slot(out[SlotLsb+:2]), \
      .m_wr_slot(out[SlotLsb+2+:2]), \
      .m_done_slot(out[SlotLsb+4+:2]), \
      .m_rd_valid(out[1]), .s_rd_grant(s_rd_grant), .m_rd_reg(out[2+:5]), .m_rd_last(out[7]), \
      .s_rd_data(s_rd_data), .m_wr_valid(out[8]), .s_wr_grant(s_wr_grant), .m_wr_reg(out[9+:5]), \
      .m_wr_data(out[14+:128]), .m_wr_be(out[142+:16]), .m_wr_last(out[158]), .m_done(out[159]), \
      .m_check_valid(out[160]), .m_done_valid(out[161]), .m_check_fault(out[162]), \
      .m_check_trim(out[163]), .m_check_misaligned(out[164]), .m_check_vstart(out[165+:32]), \
      .m_check_tval(out[197+:32]), .m_range_valid(out[229]), .m_range_store(out[230]), \
      .m_range_indexed(out[231]), .m_range_first(out[232+:32]), .m_range_last(out[264+:32]), \
      .s_probe_valid(s_probe_valid), .s_probe_word(s_probe_word), .s_probe_store(s_probe_store), \
      .m_probe_done(out[296]), .m_probe_hit(out[297]), \
      .pmp_cfg(pmp_cfg), .pmp_addr(pmp_addr), .pmp_machine(pmp_machine), .region_cfg(region_cfg), \
      .debug_mode(debug_mode), \
      .m_mem_req_valid(out[298]), .m_mem_req_ready(m_mem_req_ready), \
      .m_mem_req_dest(out[299+:`TRI_DEST_W]), .m_mem_req(out[299+`TRI_DEST_W+:`TRI_REQ_W]), \
      .s_mem_rsp_valid(s_mem_rsp_valid), .s_mem_rsp(s_mem_rsp), \
      .buserr_valid(out[299+`TRI_DEST_W+`TRI_REQ_W]), .buserr_addr(out[300+`TRI_DEST_W+`TRI_REQ_W+:32])

  logic [OutW-1:0] gold_out;
  logic [OutW-1:0] gate_out;

  tri_vlsu u_gold (`VLSU_PORTS(gold_out));
  tri_vlsu_gate u_gate (`VLSU_PORTS(gate_out));

  logic init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;

  always @(*) begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) assert (gold_out == gate_out);
  end
endmodule
