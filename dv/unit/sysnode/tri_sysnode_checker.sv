// Bound assertions on the host path, response buffer and register port of the system node.
`include "tri_defs.vh"

module tri_sysnode_host_checker #(
    parameter int LANE_DEPTH = `TRI_QUAD_LANE_DEPTH,
    parameter int CREDIT_W   = $clog2(LANE_DEPTH + 1)
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_host_req_valid,
    input logic        s_host_req_ready,
    input logic [19:0] s_host_req_addr,
    input logic [ 1:0] count_reg,
    input logic [CREDIT_W-1:0] credit_reg[32],
    input logic [15:0] lane_valid_reg,
    input logic        issue,
    input logic [ 4:0] head_bank,
    input logic [ 2:0] pending_reg     [32]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HOST STREAM
  a_request_held :
  assert property (s_host_req_valid && !s_host_req_ready |=> s_host_req_valid && $stable(
      s_host_req_addr
  ));

  a_buffer_bound :
  assert property (count_reg <= 2'd2);

  a_one_lane :
  assert property ($onehot0(lane_valid_reg));

  wire [CREDIT_W-1:0] head_credit = credit_reg[head_bank];

  a_issue_has_credit :
  assert property (issue |-> head_credit != '0);

  genvar b;
  generate
    for (b = 0; b < 32; b++) begin : gen_bank
      wire [CREDIT_W-1:0] credit = credit_reg[b];

      wire [2:0] pending = pending_reg[b];

      a_credit_bound :
      assert property (credit <= LANE_DEPTH);

      a_pending_bound :
      assert property (pending <= 3'd2);
    end
  endgenerate

endmodule

module tri_sysnode_hostrsp_checker #(
    parameter int DEPTH = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [     31:0] s_sys_rsp_valid,
    input logic [32*45-1:0] s_sys_rsp,
    input logic             s_reg_rsp_valid,
    input logic [     31:0] fifo_valid,
    input logic [     31:0] pop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_one_pop :
  assert property ($onehot0(pop) && (pop & ~fifo_valid) == 32'd0);

  a_register_response_first :
  assert property (s_reg_rsp_valid |-> pop == 32'd0);

  // A shadow count per bank FIFO, from the lanes and the pops
  genvar b;
  generate
    for (b = 0; b < 32; b++) begin : gen_bank
      wire push = s_sys_rsp_valid[b] && s_sys_rsp[b*45+5+:6] == 6'd32;
      int  count;

      always_ff @(posedge clk) begin
        if (!rst_n) count <= 0;
        else count <= count + int'(push) - int'(pop[b]);
      end

      a_fifo_bound :
      assert property (count <= DEPTH && (count != 0) == fifo_valid[b]);
    end
  endgenerate

endmodule

module tri_sysnode_regbus_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] s_sysreg_req_valid,
    input logic [  3:0] s_sysreg_req_ready,
    input logic [275:0] s_sysreg_req,
    input logic [  4:0] grant,
    input logic         access_valid_reg,
    input logic [  4:0] rsp_valid_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ARBITER AND STAGES
  a_one_grant :
  assert property ($onehot0(grant));

  a_one_response_per_access :
  assert property (access_valid_reg |=> $onehot(rsp_valid_reg));

  a_no_response_without_access :
  assert property (!access_valid_reg |=> rsp_valid_reg == 5'd0);

  genvar t;
  generate
    for (t = 0; t < 4; t++) begin : gen_link
      wire  [68:0] request = s_sysreg_req[t*69+:69];
      logic [68:0] request_prev;
      logic        waiting;

      always_ff @(posedge clk) begin
        request_prev <= request;
        waiting <= s_sysreg_req_valid[t] && !s_sysreg_req_ready[t];
      end

      a_link_held :
      assert property (##1 waiting |-> s_sysreg_req_valid[t] && request == request_prev);
    end
  endgenerate

endmodule

bind tri_sysnode_host tri_sysnode_host_checker u_tri_sysnode_host_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_host_req_valid(s_host_req_valid),
    .s_host_req_ready(s_host_req_ready),
    .s_host_req_addr (s_host_req_addr),
    .count_reg       (count_reg),
    .credit_reg      (credit_reg),
    .lane_valid_reg  (lane_valid_reg),
    .issue           (issue),
    .head_bank       (head_bank),
    .pending_reg     (pending_reg)
);

bind tri_sysnode_hostrsp tri_sysnode_hostrsp_checker #(
    .DEPTH(DEPTH)
) u_tri_sysnode_hostrsp_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_sys_rsp_valid(s_sys_rsp_valid),
    .s_sys_rsp      (s_sys_rsp),
    .s_reg_rsp_valid(s_reg_rsp_valid),
    .fifo_valid     (fifo_valid),
    .pop            (pop)
);

bind tri_sysnode_regbus tri_sysnode_regbus_checker u_tri_sysnode_regbus_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_sysreg_req_valid(s_sysreg_req_valid),
    .s_sysreg_req_ready(s_sysreg_req_ready),
    .s_sysreg_req      (s_sysreg_req),
    .grant             (grant),
    .access_valid_reg  (access_valid_reg),
    .rsp_valid_reg     (rsp_valid_reg)
);
