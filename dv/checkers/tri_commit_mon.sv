// Commit monitor writing a per-hart log in the form of the reference simulator's commit log.
module tri_commit_mon (
    input wire        clk,
    input wire [ 3:0] hart_id,
    input wire        rst_n,
    input wire        trace_valid,
    input wire [31:0] trace_pc,
    input wire [31:0] trace_instr,
    input wire        trace_trap,
    input wire [31:0] trace_cause,
    input wire        trace_rd_we,
    input wire [ 4:0] trace_rd,
    input wire [31:0] trace_rd_data,
    input wire        trace_load,
    input wire [ 1:0] trace_lwb_valid,
    input wire [ 9:0] trace_lwb_rd,
    input wire [63:0] trace_lwb_data,
    input wire        trace_vwb_valid,
    input wire [ 4:0] trace_vwb_rd,
    input wire [31:0] trace_vwb_data,
    input wire        trace_priv
);

  typedef struct {
    logic [31:0] pc;
    logic [31:0] instr;
    logic [31:0] cause;
    logic [31:0] data;
    logic [4:0]  rd;
    logic        trap;
    logic        has_rd;
    logic        done;
    logic        priv;
  } entry_t;

  typedef struct {
    logic [4:0]  rd;
    logic [31:0] data;
  } write_t;

  entry_t pending[$];
  write_t early[$];
  int log_fd = 0;
  logic priv_now = 1'b1;

  int hart;
  assign hart = int'(hart_id);

  // The log is opened at the first clock edge, while reset holds the core,
  // since the hart number is a port and not known at time zero.
  string log_prefix;
  logic log_wanted = 1'b0;
  logic log_tried = 1'b0;

  initial log_wanted = $value$plusargs("commit_log=%s", log_prefix);

  always @(posedge clk) begin
    if (log_wanted && !log_tried) begin
      log_tried <= 1'b1;
      log_fd = $fopen($sformatf("%s%0d.log", log_prefix, hart), "w");
      if (log_fd == 0) $display("tri_commit_mon: cannot open %s%0d.log", log_prefix, hart);
    end
  end

  // destination of an instruction whose register is written by a response
  function automatic logic [4:0] late_rd(logic [31:0] instr);
    if (instr[1:0] != 2'b11) begin
      // c.lw writes rd' in [4:2], c.lwsp writes rd in [11:7]
      if (instr[1:0] == 2'b00) return {2'b01, instr[4:2]};
      return instr[11:7];
    end
    return instr[11:7];
  endfunction

  function automatic string entry_text(entry_t entry);
    string text;
    if (entry.trap) begin
      return $sformatf("core %3d: exception 0x%08x, epc 0x%08x", hart, entry.cause, entry.pc);
    end
    if (entry.instr[1:0] != 2'b11)
      text = $sformatf(
          "core %3d: %0d 0x%08x (0x%04x)", hart, entry.priv ? 3 : 0, entry.pc, entry.instr[15:0]
      );
    else
      text = $sformatf(
          "core %3d: %0d 0x%08x (0x%08x)", hart, entry.priv ? 3 : 0, entry.pc, entry.instr
      );
    if (entry.has_rd) begin
      // register name padded to three characters
      text = {text, $sformatf(" x%0d", entry.rd), (entry.rd < 10) ? "  " : " "};
      if (entry.done) text = {text, $sformatf("0x%08x", entry.data)};
      else text = {text, "pending"};
    end
    return text;
  endfunction

  function automatic void drain();
    while (pending.size() != 0 && pending[0].done) begin
      if (log_fd != 0) $fdisplay(log_fd, "%s", entry_text(pending[0]));
      void'(pending.pop_front());
    end
  endfunction

  // complete the oldest waiting entry for rd, or keep the write for a load
  // that has not retired yet
  function automatic void late_write(logic [4:0] rd, logic [31:0] data);
    write_t write;
    foreach (pending[i]) begin
      if (!pending[i].done && pending[i].rd == rd) begin
        pending[i].data = data;
        pending[i].done = 1'b1;
        return;
      end
    end
    write.rd   = rd;
    write.data = data;
    early.push_back(write);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (trace_lwb_valid[lane]) late_write(trace_lwb_rd[lane*5+:5], trace_lwb_data[lane*32+:32]);
      end
      if (trace_vwb_valid) late_write(trace_vwb_rd, trace_vwb_data);

      if (trace_valid) begin
        entry_t entry;
        entry.pc = trace_pc;
        entry.instr = trace_instr;
        entry.cause = trace_cause;
        entry.trap = trace_trap;
        entry.priv = priv_now;
        entry.rd = 5'd0;
        entry.data = 32'd0;
        entry.has_rd = 1'b0;
        entry.done = 1'b1;
        if (trace_trap) begin
          // nothing written
        end else if (trace_rd_we) begin
          if (trace_rd != 5'd0) begin
            entry.has_rd = 1'b1;
            entry.rd = trace_rd;
            entry.data = trace_rd_data;
          end
        end else if (trace_load && late_rd(trace_instr) != 5'd0) begin
          entry.has_rd = 1'b1;
          entry.rd = late_rd(trace_instr);
          entry.done = 1'b0;
          foreach (early[i]) begin
            if (!entry.done && early[i].rd == entry.rd) begin
              entry.data = early[i].data;
              entry.done = 1'b1;
              early.delete(i);
              break;
            end
          end
        end
        pending.push_back(entry);
        priv_now = trace_priv;
      end

      drain();
    end else begin
      // accesses in flight are abandoned by a reset
      foreach (pending[i]) if (log_fd != 0) $fdisplay(log_fd, "%s", entry_text(pending[i]));
      pending.delete();
      early.delete();
      priv_now = 1'b1;
    end
  end

  final begin
    if (log_fd != 0) begin
      foreach (pending[i]) $fdisplay(log_fd, "%s", entry_text(pending[i]));
      $fclose(log_fd);
    end
    if (pending.size() != 0 && !pending[0].done)
      $display(
          "tri_commit_mon: hart %0d ended with %0d entries waiting on a load",
          hart,
          pending.size()
      );
    if (early.size() != 0)
      $display(
          "tri_commit_mon: hart %0d saw %0d late writes without a load", hart, early.size()
      );
  end

endmodule

bind tri_core tri_commit_mon u_commit_mon (
    .clk(clk),
    .hart_id(hart_id),
    .rst_n(rst_n),
    .trace_valid(trace_valid),
    .trace_pc(trace_pc),
    .trace_instr(trace_instr),
    .trace_trap(trace_trap),
    .trace_cause(trace_cause),
    .trace_rd_we(trace_rd_we),
    .trace_rd(trace_rd),
    .trace_rd_data(trace_rd_data),
    .trace_load(trace_load),
    .trace_lwb_valid(trace_lwb_valid),
    .trace_lwb_rd(trace_lwb_rd),
    .trace_lwb_data(trace_lwb_data),
    .trace_vwb_valid(trace_vwb_valid),
    .trace_vwb_rd(trace_vwb_rd),
    .trace_vwb_data(trace_vwb_data),
    .trace_priv(trace_priv)
);
