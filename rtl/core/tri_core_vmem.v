// Pending vector memory instructions of the hart, their byte ranges and their reports.
module tri_core_vmem #(
    parameter ENABLE_VLSU = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    // a vector memory instruction leaves execute
    input  wire        alloc_valid,
    input  wire        alloc_store,
    input  wire        alloc_indexed,
    input  wire        alloc_first_only,
    input  wire        alloc_range_known,
    input  wire        alloc_clean,
    input  wire [31:0] alloc_first,
    input  wire [31:0] alloc_last,
    input  wire [31:0] alloc_pc,
    // overlap with the scalar access in decode
    input  wire [31:2] check_word,
    output wire [ 3:0] match_any,
    output wire [ 3:0] match_store,
    // the scalar access in execute and the entries it still waits for
    input  wire        exec_load,
    input  wire        exec_valid,
    input  wire [ 3:0] exec_match,
    input  wire [31:2] exec_word,
    input  wire        exec_store,
    output wire [ 3:0] exec_block,
    // overlap probe of reported indexed accesses
    output wire        probe_valid,
    output wire [31:2] probe_word,
    output wire        probe_store,
    input  wire        probe_done,
    input  wire        probe_hit,
    // state seen by execute
    output wire        unclean,
    output wire        empty,
    output wire        full,
    output wire        first_pending,
    // reports from the vector load-store unit
    input  wire        check_valid,
    input  wire        check_fault,
    input  wire        check_misaligned,
    input  wire [31:0] check_vstart,
    input  wire [31:0] check_tval,
    input  wire        range_valid,
    input  wire [31:0] range_first,
    input  wire [31:0] range_last,
    input  wire        done_valid,
    // fault of the oldest entry, held until the trap is taken
    input  wire        fault_taken,
    output wire        fault_valid,
    output wire        fault_store,
    output wire        fault_misaligned,
    output wire [31:0] fault_pc,
    output wire [31:0] fault_tval,
    output wire [ 6:0] fault_vstart
);

  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;

  generate
    if (ENABLE_VLSU != 0) begin : g_table
      reg [DEPTH-1:0] valid_reg;
      reg [DEPTH-1:0] store_reg;
      reg [DEPTH-1:0] clean_reg;
      reg [DEPTH-1:0] known_reg;
      reg [DEPTH-1:0] indexed_reg;
      reg [DEPTH-1:0] first_only_reg;
      reg [31:0] first_reg[0:DEPTH-1];
      reg [31:0] last_reg[0:DEPTH-1];
      reg [31:0] pc_reg[0:DEPTH-1];
      reg [PTR_W-1:0] head_reg;
      reg [PTR_W-1:0] tail_reg;
      reg [PTR_W-1:0] clean_ptr_reg;
      reg [PTR_W-1:0] range_ptr_reg;
      reg fault_valid_reg;
      reg fault_store_reg;
      reg fault_misaligned_reg;
      reg [31:0] fault_pc_reg;
      reg [31:0] fault_tval_reg;
      reg [6:0] fault_vstart_reg;

      // POINTERS
      // Every entry gets exactly one check report, clean or with its first fault, and one
      // range, each no later than its done. With all four entries reported the range pointer
      // equals the head, so only a range report may move it.
      wire range_step = range_valid;

      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg      <= {PTR_W{1'b0}};
          tail_reg      <= {PTR_W{1'b0}};
          clean_ptr_reg <= {PTR_W{1'b0}};
          range_ptr_reg <= {PTR_W{1'b0}};
        end else begin
          if (alloc_valid) tail_reg <= tail_reg + 1'b1;
          if (done_valid) head_reg <= head_reg + 1'b1;
          if (check_valid) clean_ptr_reg <= clean_ptr_reg + 1'b1;
          if (range_step) range_ptr_reg <= range_ptr_reg + 1'b1;
        end
      end

      // ENTRIES
      // An entry whose range the core cannot compute covers every address until the unit
      // reports its range.
      integer i;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= {DEPTH{1'b0}};
          store_reg <= {DEPTH{1'b0}};
          clean_reg <= {DEPTH{1'b0}};
          known_reg <= {DEPTH{1'b0}};
          indexed_reg <= {DEPTH{1'b0}};
          first_only_reg <= {DEPTH{1'b0}};
          for (i = 0; i < DEPTH; i = i + 1) begin
            first_reg[i] <= 32'd0;
            last_reg[i]  <= 32'd0;
            pc_reg[i]    <= 32'd0;
          end
        end else begin
          for (i = 0; i < DEPTH; i = i + 1) begin
            if (alloc_valid && tail_reg == i[PTR_W-1:0]) begin
              valid_reg[i] <= 1'b1;
              store_reg[i] <= alloc_store;
              clean_reg[i] <= alloc_clean;
              known_reg[i] <= alloc_range_known;
              indexed_reg[i] <= alloc_indexed;
              first_only_reg[i] <= alloc_first_only;
              first_reg[i] <= alloc_range_known ? alloc_first : 32'd0;
              last_reg[i]  <= alloc_range_known ? alloc_last : 32'hFFFF_FFFF;
              pc_reg[i]    <= alloc_pc;
            end else begin
              if (done_valid && head_reg == i[PTR_W-1:0]) begin
                valid_reg[i] <= 1'b0;
              end
              if (check_valid && clean_ptr_reg == i[PTR_W-1:0]) begin
                clean_reg[i] <= 1'b1;
              end
              if (range_valid && range_ptr_reg == i[PTR_W-1:0] && !known_reg[i]) begin
                known_reg[i] <= 1'b1;
                first_reg[i] <= range_first;
                last_reg[i]  <= range_last;
              end
            end
          end
        end
      end

      // FAULT
      // The trap is taken at the report, while older entries and the elements before the
      // fault may still be in flight. The entry stays until done, so younger scalar accesses
      // still wait for those elements where they overlap.
      always @(posedge clk) begin
        if (!rst_n) begin
          fault_valid_reg      <= 1'b0;
          fault_store_reg      <= 1'b0;
          fault_misaligned_reg <= 1'b0;
          fault_pc_reg         <= 32'd0;
          fault_tval_reg       <= 32'd0;
          fault_vstart_reg     <= 7'd0;
        end else if (check_valid && check_fault) begin
          fault_valid_reg      <= 1'b1;
          fault_store_reg      <= store_reg[clean_ptr_reg];
          fault_misaligned_reg <= check_misaligned;
          fault_pc_reg         <= pc_reg[clean_ptr_reg];
          fault_tval_reg       <= check_tval;
          fault_vstart_reg     <= check_vstart[6:0];
        end else if (fault_taken) begin
          fault_valid_reg <= 1'b0;
        end
      end

      assign fault_valid      = fault_valid_reg;
      assign fault_store      = fault_store_reg;
      assign fault_misaligned = fault_misaligned_reg;
      assign fault_pc         = fault_pc_reg;
      assign fault_tval       = fault_tval_reg;
      assign fault_vstart     = fault_vstart_reg;

      // OVERLAP
      genvar e;
      for (e = 0; e < DEPTH; e = e + 1) begin : g_match
        wire hit = valid_reg[e] && (check_word >= first_reg[e][31:2]) &&
                   (check_word <= last_reg[e][31:2]);
        assign match_any[e]   = hit;
        assign match_store[e] = hit && store_reg[e];
      end

      // PROBE
      // A scalar access that waits only for indexed entries whose range was reported asks the
      // unit once. A miss releases it from the entries that were reported when it asked.
      reg probe_valid_reg;
      reg [31:2] probe_word_reg;
      reg probe_store_reg;
      reg [DEPTH-1:0] probe_set_reg;
      reg probe_live_reg;
      reg probe_asked_reg;
      reg [DEPTH-1:0] released_reg;

      wire [DEPTH-1:0] block = exec_match & valid_reg & ~released_reg;
      wire [DEPTH-1:0] probe_able = indexed_reg & known_reg;
      wire probe_issue = exec_valid && !probe_asked_reg && !probe_valid_reg &&
                         (block != {DEPTH{1'b0}}) && ((block & ~probe_able) == {DEPTH{1'b0}});

      always @(posedge clk) begin
        if (!rst_n) begin
          probe_valid_reg <= 1'b0;
          probe_live_reg  <= 1'b0;
          probe_asked_reg <= 1'b0;
          released_reg    <= {DEPTH{1'b0}};
        end else begin
          if (probe_issue) begin
            probe_valid_reg <= 1'b1;
          end else if (probe_done) begin
            probe_valid_reg <= 1'b0;
          end

          if (exec_load) begin
            probe_live_reg  <= 1'b0;
            probe_asked_reg <= 1'b0;
            released_reg    <= {DEPTH{1'b0}};
          end else begin
            if (probe_issue) begin
              probe_live_reg  <= 1'b1;
              probe_asked_reg <= 1'b1;
            end
            if (probe_done && probe_live_reg && !probe_hit) begin
              released_reg <= released_reg | probe_set_reg;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          probe_word_reg  <= 30'd0;
          probe_store_reg <= 1'b0;
          probe_set_reg   <= {DEPTH{1'b0}};
        end else if (probe_issue) begin
          probe_word_reg  <= exec_word;
          probe_store_reg <= exec_store;
          probe_set_reg   <= block;
        end
      end

      assign probe_valid   = probe_valid_reg;
      assign probe_word    = probe_word_reg;
      assign probe_store   = probe_store_reg;
      assign exec_block    = block;

      // A fault-only-first load that trims stops holding vl at its check report, which also
      // carries the new vl.
      assign unclean       = |(valid_reg & ~clean_reg) || fault_valid_reg;
      assign empty         = (valid_reg == {DEPTH{1'b0}});
      assign full          = valid_reg[tail_reg];
      assign first_pending = |(valid_reg & first_only_reg & ~clean_reg);

      /* verilator lint_off UNUSEDSIGNAL */  // the upper vstart bits are never set with VLEN 128
      wire unused_vstart = ^check_vstart[31:7];
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_none
      assign match_any          = 4'd0;
      assign match_store        = 4'd0;
      assign unclean            = 1'b0;
      assign empty              = 1'b1;
      assign full               = 1'b0;
      assign first_pending      = 1'b0;
      assign fault_valid        = 1'b0;
      assign fault_store        = 1'b0;
      assign fault_misaligned   = 1'b0;
      assign exec_block         = 4'd0;
      assign probe_valid        = 1'b0;
      assign probe_word         = 30'd0;
      assign probe_store        = 1'b0;
      assign fault_pc           = 32'd0;
      assign fault_tval         = 32'd0;
      assign fault_vstart       = 7'd0;

      /* verilator lint_off UNUSEDSIGNAL */  // nothing is pending without a load-store unit
      wire unused_inputs = ^{
        clk,
        rst_n,
        alloc_valid,
        alloc_store,
        alloc_indexed,
        alloc_first_only,
        alloc_range_known,
        alloc_clean,
        alloc_first,
        alloc_last,
        alloc_pc,
        check_word,
        exec_load,
        exec_valid,
        exec_match,
        exec_word,
        exec_store,
        probe_done,
        probe_hit,
        check_valid,
        check_fault,
        check_misaligned,
        check_vstart,
        check_tval,
        range_valid,
        range_first,
        range_last,
        done_valid,
        fault_taken
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
