// Vector write monitor logging the final value of each register every dispatched instruction wrote.
`include "tri_defs.vh"

// Vector instructions that a hart dispatched in debug mode, by dispatch number. A command
// program's instructions are not program instructions, so the write log leaves them out.
package tri_vec_debug_pkg;
  bit debug_dispatch[int][int];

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
      end else if (value >= 0 && path[i] >= "0" && path[i] <= "9")
        value = value * 10 + (path[i] - "0");
    end
    if (indices.size() >= 2)
      return indices[indices.size()-2] * `TRI_CORES_PER_TILE + indices[indices.size()-1];
    if (indices.size() == 1) return indices[0];
    return 0;
  endfunction
endpackage

module tri_vec_commit_mon (
    input wire           clk,
    input wire           rst_n,
    input wire           dispatch_valid,
    input wire [   31:0] dispatch_instr,
    input wire [   31:0] dispatch_rs1,
    input wire [   31:0] dispatch_vtype,
    input wire [   31:0] dispatch_vl,
    input wire [   31:0] dispatch_vstart,
    input wire [    1:0] dispatch_vxrm,
    input wire [    3:0] wr_valid,
    input wire [ 4*5-1:0] wr_reg,
    input wire [4*128-1:0] wr_value,
    input wire [ 4*8-1:0] wr_seq,
    input wire [    8:0] done_valid,
    input wire [  9*8-1:0] done_seq
);

  localparam int PORTS = 4;
  localparam int DONE_LANES = 9;
  localparam int VLEN = 128;

  typedef struct {
    int              number;
    logic [7:0]      seq;
    logic [31:0]     instr;
    logic            done;
    logic [VLEN-1:0] value[int];
  } entry_t;

  entry_t pending[$];
  int     log_fd = 0;
  int     count = 0;
  int     errors = 0;
  bit     detail = 0;
  logic [7:0] next_seq = 8'd0;
  int     dispatched = 0;
  int     hart;

  initial begin
    string prefix, name;
    // +vec_log_detail adds a comment line with the operands of every dispatch
    detail = $test$plusargs("vec_log_detail");
    hart   = tri_vec_debug_pkg::hart_from_path($sformatf("%m"));
    if ($value$plusargs("vec_log=%s", prefix)) begin
      name   = $sformatf("%s%0d.log", prefix, hart);
      log_fd = $fopen(name, "w");
      if (log_fd == 0) $display("tri_vec_commit_mon: cannot open %s", name);
    end
  end

  function automatic string entry_text(entry_t entry, int number);
    string text = $sformatf("vec %0d 0x%08x", number, entry.instr);
    foreach (entry.value[r]) text = {text, $sformatf(" v%0d 0x%032x", r, entry.value[r])};
    return text;
  endfunction

  // A trace error goes into the log too, so the comparison fails on it
  function automatic void report(string text);
    errors++;
    $display("tri_vec_commit_mon: %m: %s", text);
    if (log_fd != 0) $fdisplay(log_fd, "error %s", text);
  endfunction

  function automatic int find(logic [7:0] seq);
    foreach (pending[i]) if (pending[i].seq == seq && !pending[i].done) return i;
    return -1;
  endfunction

  // The last write of a register by an instruction is its final value, because a younger
  // writer waits until every older one is done with that register.
  always @(posedge clk) begin
    int i;
    if (!rst_n) begin
      pending.delete();
      next_seq   = 8'd0;
      dispatched = 0;
    end else begin
      if (dispatch_valid) begin
        entry_t entry;
        entry.value.delete();
        entry.number = dispatched;
        entry.seq   = next_seq;
        entry.instr = dispatch_instr;
        entry.done  = 1'b0;
        pending.push_back(entry);
        next_seq = next_seq + 8'd1;
        dispatched++;
        if (detail && log_fd != 0)
          $fdisplay(log_fd, "# %0t dispatch %0d 0x%08x rs1 %08x vtype %08x vl %0d vstart %0d vxrm %0d",
                    $time, entry.seq, dispatch_instr, dispatch_rs1, dispatch_vtype, dispatch_vl,
                    dispatch_vstart, dispatch_vxrm);
      end
      for (int port = 0; port < PORTS; port++) begin
        if (wr_valid[port]) begin
          i = find(wr_seq[port*8+:8]);
          if (i < 0) begin
            report($sformatf("write of v%0d by unknown dispatch %0d", wr_reg[port*5+:5],
                             wr_seq[port*8+:8]));
          end else pending[i].value[wr_reg[port*5+:5]] = wr_value[port*VLEN+:VLEN];
        end
      end
      // Instructions end in any order and are logged in dispatch order
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done_valid[lane]) begin
          i = find(done_seq[lane*8+:8]);
          if (i < 0) report($sformatf("end of unknown dispatch %0d", done_seq[lane*8+:8]));
          else pending[i].done = 1'b1;
        end
      end
      while (pending.size() != 0 && pending[0].done) begin
        if (tri_vec_debug_pkg::debug_dispatch[hart].exists(pending[0].number)) begin
          tri_vec_debug_pkg::debug_dispatch[hart].delete(pending[0].number);
        end else begin
          if (log_fd != 0) $fdisplay(log_fd, "%s", entry_text(pending[0], count));
          count++;
        end
        void'(pending.pop_front());
      end
    end
  end

  // Instructions still in flight at the end are logged as they stand, so the comparison sees
  // them as missing or incomplete.
  final begin
    if (log_fd != 0) begin
      foreach (pending[i]) $fdisplay(log_fd, "%s pending", entry_text(pending[i], count + i));
      $fclose(log_fd);
    end
    if (errors != 0) $display("tri_vec_commit_mon: %m: %0d trace errors", errors);
  end

endmodule

bind tri_vec tri_vec_commit_mon u_vec_commit_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .dispatch_valid(s_vec_req_valid),
    .dispatch_instr(s_vec_req_instr),
    .dispatch_rs1  (s_vec_req_rs1),
    .dispatch_vtype(s_vec_req_vtype),
    .dispatch_vl   (s_vec_req_vl),
    .dispatch_vstart(s_vec_req_vstart),
    .dispatch_vxrm (s_vec_req_vxrm),
    .wr_valid      (trace_wr_valid),
    .wr_reg        (trace_wr_reg),
    .wr_value      (trace_wr_value),
    .wr_seq        (trace_wr_seq),
    .done_valid    (trace_done_valid),
    .done_seq      (trace_done_seq)
);

// Debug-mode dispatches, seen at the core. A vector instruction leaves the core in writeback,
// so its mode is the one that stage carries.
module tri_vec_debug_mon (
    input wire clk,
    input wire rst_n,
    input wire dispatch_valid,
    input wire debug_mode
);

  int hart;
  int dispatched = 0;

  initial hart = tri_vec_debug_pkg::hart_from_path($sformatf("%m"));

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatched = 0;
      tri_vec_debug_pkg::debug_dispatch[hart].delete();
    end else if (dispatch_valid) begin
      if (debug_mode) tri_vec_debug_pkg::debug_dispatch[hart][dispatched] = 1'b1;
      dispatched++;
    end
  end

endmodule

bind tri_core tri_vec_debug_mon u_vec_debug_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .dispatch_valid(m_vec_req_valid),
    .debug_mode    (w_debug)
);
