// Vector write monitor writing each dispatch to the vector unit and each change of a vector register.
`include "tri_defs.vh"

module tri_vec_commit_mon (
    input wire                clk,
    input wire                rst_n,
    input wire                dispatch_valid,
    input wire [        31:0] dispatch_instr,
    input wire [32*128-1:0]   state
);

  localparam int REGS = 32;
  localparam int VLEN = 128;

  int                 log_fd = 0;
  bit                 started = 0;
  logic [REGS*VLEN-1:0] last_state;

  // Hart number from the instance path: the last two generate indices are the tile and the core
  // in the cluster, and a unit or core testbench has none.
  function automatic int hart_from_path(string path);
    int indices[$];
    int value = -1;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "[") value = 0;
      else if (path[i] == "]" && value >= 0) begin
        indices.push_back(value);
        value = -1;
      end else if (value >= 0 && path[i] >= "0" && path[i] <= "9") value = value * 10 + (path[i] - "0");
    end
    if (indices.size() >= 2)
      return indices[indices.size()-2] * `TRI_CORES_PER_TILE + indices[indices.size()-1];
    if (indices.size() == 1) return indices[0];
    return 0;
  endfunction

  initial begin
    string prefix, name;
    if ($value$plusargs("vec_log=%s", prefix)) begin
      name = $sformatf("%s%0d.log", prefix, hart_from_path($sformatf("%m")));
      log_fd = $fopen(name, "w");
      if (log_fd == 0) $display("tri_vec_commit_mon: cannot open %s", name);
    end
  end

  // A register is logged in the cycle after its write lands, a dispatch in its own cycle.
  always @(posedge clk) begin
    if (rst_n && log_fd != 0) begin
      if (dispatch_valid) $fdisplay(log_fd, "d %0d %08x", $time, dispatch_instr);
      for (int r = 0; r < REGS; r++) begin
        if (!started || state[r*VLEN+:VLEN] != last_state[r*VLEN+:VLEN])
          $fdisplay(log_fd, "w %0d %0d %032x", $time, r, state[r*VLEN+:VLEN]);
      end
      started <= 1'b1;
    end
    last_state <= state;
  end

  final begin
    if (log_fd != 0) $fclose(log_fd);
  end

endmodule

// The dispatch port belongs to the enclosing tri_vec
bind tri_vec_regfile tri_vec_commit_mon u_vec_commit_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .dispatch_valid(tri_vec.s_vec_req_valid),
    .dispatch_instr(tri_vec.s_vec_req_instr),
    .state         (state)
);
