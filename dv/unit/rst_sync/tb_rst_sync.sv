module tb_rst_sync;

  localparam int HALF = 5;
  localparam int PULSES = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  wire  rst_n_sync;
  wire  port_rst_n;

  int   passed = 0;
  int   failed = 0;

  always #HALF clk = ~clk;

  tri_rst_sync dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync),
      .port_rst_n(port_rst_n)
  );

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // EDGE HISTORY
  // rst_n as sampled at the last two rising edges, and whether it fell since the last one
  realtime edge_time = 0.0;
  logic    sample_reg[2] = '{1'b0, 1'b0};
  bit      fell_since_edge = 1'b1;
  int      edges = 0;

  always @(posedge clk) begin
    edge_time = $realtime;
    sample_reg[1] = sample_reg[0];
    sample_reg[0] = rst_n;
    fell_since_edge = 1'b0;
    edges++;
  end

  always @(negedge rst_n) fell_since_edge = 1'b1;

  // INTERNAL RESET
  // Changes only at an edge, and follows rst_n two edges late
  always @(rst_n_sync) begin
    if (edges > 2) check($realtime == edge_time, "internal reset changed between edges");
  end

  always @(posedge clk) begin
    #1;
    if (edges > 2) begin
      check(rst_n_sync == sample_reg[1], "internal reset is not rst_n of two edges back");
    end
  end

  // PORT RESET
  realtime port_fall_time = 0.0;

  always @(negedge port_rst_n) port_fall_time = $realtime;

  always @(negedge rst_n) begin
    realtime fall_time;
    logic    was_open;
    fall_time = $realtime;
    was_open  = port_rst_n;
    #1;
    check(!port_rst_n && (!was_open || port_fall_time == fall_time),
          "port reset not asserted with rst_n");
  end

  always @(posedge port_rst_n) begin
    check($realtime == edge_time, "port reset released between edges");
  end

  // Never open while the internal reset is asserted or after a fall of rst_n in this cycle,
  // and released together with the internal reset
  always @(posedge clk) begin
    #1;
    if (edges > 2) begin
      check(!port_rst_n || rst_n_sync, "port open while the internal reset is asserted");
      check(!port_rst_n || !fell_since_edge, "port open after rst_n fell");
      check(port_rst_n == (rst_n_sync && sample_reg[0] && !fell_since_edge),
            "port reset differs from the internal reset with rst_n held high");
    end
  end

  // STIMULUS
  task automatic hold_low(int cycles, int offset);
    @(posedge clk);
    #(offset);
    rst_n = 1'b0;
    if (cycles > 0) repeat (cycles) @(posedge clk);
    #(offset);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // power-up reset
    repeat (4) @(posedge clk);
    #3 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    check(rst_n_sync && port_rst_n, "out of reset after power-up");

    // long assertion between edges
    hold_low(6, 3);
    repeat (4) @(posedge clk);

    // pulse inside one cycle, seen by no edge
    @(posedge clk);
    #2 rst_n = 1'b0;
    #4 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    check(rst_n_sync && port_rst_n, "out of reset after a pulse inside a cycle");

    // pulse across one edge
    hold_low(1, 7);
    repeat (4) @(posedge clk);

    // random pulses and gaps
    for (int i = 0; i < PULSES; i++) begin
      hold_low($urandom_range(0, 4), $urandom_range(1, 2 * HALF - 1));
      repeat ($urandom_range(0, 4)) @(posedge clk);
    end
    repeat (4) @(posedge clk);

    $display("rst_sync: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rst_sync: failures");
    $finish;
  end

endmodule
