// Data response slots, load scoreboard entries and late register writes.
module tri_core_lsu (
    input  wire        clk,
    input  wire        rst_n,
    // request presented from execute
    input  wire        request_valid,
    input  wire        interrupt,
    input  wire        request_lr,
    input  wire        request_sc_done,
    output wire        m_data_req_valid,
    input  wire        m_data_req_ready,
    output wire        m_data_req_tag,
    output wire        request_held,
    output wire        issue_valid,
    // SC address compare in decode
    input  wire [31:2] check_addr,
    output wire        lr_match,
    // request details
    input  wire        issue_two_slots,
    input  wire        issue_writes,
    input  wire [ 4:0] issue_rd,
    input  wire [ 1:0] issue_size,
    input  wire        issue_unsigned,
    input  wire [ 1:0] issue_offset,
    input  wire [31:0] issue_addr,
    input  wire        issue_debug,
    // responses
    input  wire [ 1:0] m_data_rsp_valid,
    input  wire [63:0] m_data_rsp_data,
    input  wire [ 1:0] m_data_rsp_err,
    // slot state
    output wire [ 1:0] slot_busy,
    output wire [ 1:0] pending_valid,
    output wire [ 9:0] pending_rd,
    // late register writes, also bypassed into decode
    output wire [ 1:0] late_we,
    output wire [ 9:0] late_rd,
    output wire [63:0] late_data,
    // bus error report, and error responses to requests of a command program
    output reg         buserr_valid,
    output reg  [31:0] buserr_addr,
    output wire        debug_error,
    // trace of the late writes, one cycle after the register write
    output reg  [ 1:0] trace_lwb_valid,
    output reg  [ 9:0] trace_lwb_rd,
    output reg  [63:0] trace_lwb_data
);

  localparam integer SLOTS = 2;

  // SIZES
  localparam [1:0] SIZE_BYTE = 2'd0;
  localparam [1:0] SIZE_HALF = 2'd1;

  reg  [ 1:0] busy_reg;
  reg  [ 1:0] two_reg;
  reg  [ 1:0] writes_reg;
  reg  [ 1:0] debug_reg;
  reg  [ 4:0] rd_reg                                                                  [0:SLOTS-1];
  reg  [ 1:0] size_reg                                                                [0:SLOTS-1];
  reg  [ 1:0] unsigned_reg;
  reg  [ 1:0] offset_reg                                                              [0:SLOTS-1];
  reg  [31:0] addr_reg                                                                [0:SLOTS-1];

  wire [ 1:0] response = m_data_rsp_valid & busy_reg;

  // REQUEST
  // A request that was presented and not accepted stays presented with the same tag, so an
  // interrupt waits for its acceptance instead of withdrawing it.
  reg         held_reg;
  reg         held_tag_reg;
  wire        slot_ok = issue_two_slots ? (busy_reg == 2'b00) : (busy_reg != 2'b11);
  wire        issue_tag = held_reg ? held_tag_reg : (!issue_two_slots && busy_reg[0]);

  assign m_data_req_valid = request_valid && slot_ok && (!interrupt || held_reg);
  assign m_data_req_tag   = issue_tag;
  assign issue_valid      = m_data_req_valid && m_data_req_ready;
  assign request_held     = held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 1'b0;
    end else begin
      held_reg <= m_data_req_valid && !m_data_req_ready;
    end
  end

  always @(posedge clk) begin
    held_tag_reg <= issue_tag;
  end

  // LR ADDRESS
  // The compare in decode uses the value the register takes at the end of this cycle. Every
  // SC that leaves execute clears it.
  reg         lr_valid_reg;
  reg  [31:2] lr_addr_reg;
  wire        lr_set = issue_valid && request_lr;
  wire        lr_valid_next = lr_set || (lr_valid_reg && !request_sc_done);
  wire [31:2] lr_addr_next = lr_set ? issue_addr[31:2] : lr_addr_reg;

  assign lr_match = lr_valid_next && (lr_addr_next == check_addr);

  always @(posedge clk) begin
    if (!rst_n) begin
      lr_valid_reg <= 1'b0;
    end else begin
      lr_valid_reg <= lr_valid_next;
    end
  end

  always @(posedge clk) begin
    if (lr_set) begin
      lr_addr_reg <= issue_addr[31:2];
    end
  end

  // EXTRACTION
  reg     [31:0] extracted[0:SLOTS-1];
  reg     [31:0] shifted;
  integer        s;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      shifted = m_data_rsp_data[s*32+:32] >> {offset_reg[s], 3'b000};
      case (size_reg[s])
        SIZE_BYTE: extracted[s] = {{24{!unsigned_reg[s] & shifted[7]}}, shifted[7:0]};
        SIZE_HALF: extracted[s] = {{16{!unsigned_reg[s] & shifted[15]}}, shifted[15:0]};
        default:   extracted[s] = shifted;
      endcase
    end
  end

  // SLOT STATE
  // A two-slot access answers on lane 0 and frees both slots.
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 2'b00;
      two_reg    <= 2'b00;
      writes_reg <= 2'b00;
      debug_reg  <= 2'b00;
    end else begin
      for (t = 0; t < SLOTS; t = t + 1) begin
        if (response[t]) begin
          busy_reg[t]   <= 1'b0;
          writes_reg[t] <= 1'b0;
          if (two_reg[t]) begin
            busy_reg[1-t] <= 1'b0;
          end
          two_reg[t] <= 1'b0;
        end
      end
      if (issue_valid) begin
        busy_reg[issue_tag]   <= 1'b1;
        two_reg[issue_tag]    <= issue_two_slots;
        writes_reg[issue_tag] <= issue_writes;
        debug_reg[issue_tag]  <= issue_debug;
        if (issue_two_slots) begin
          busy_reg[!issue_tag] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      rd_reg[issue_tag]       <= issue_rd;
      size_reg[issue_tag]     <= issue_size;
      unsigned_reg[issue_tag] <= issue_unsigned;
      offset_reg[issue_tag]   <= issue_offset;
      addr_reg[issue_tag]     <= issue_addr;
    end
  end

  // OUTPUTS
  assign slot_busy     = busy_reg;
  assign pending_valid = writes_reg & busy_reg;
  assign pending_rd    = {rd_reg[1], rd_reg[0]};
  assign late_we       = response & writes_reg;
  assign late_rd       = {rd_reg[1], rd_reg[0]};
  assign late_data     = {extracted[1], extracted[0]};

  // BUS ERROR AND TRACE
  // When both lanes report an error in one cycle, lane 1 is reported one cycle after lane 0.
  // No response can arrive in that next cycle, because both slots have just been freed.
  // Responses to a command program are neither reported nor traced.
  wire [1:0] error_lanes = response & m_data_rsp_err & ~debug_reg;

  assign debug_error = |(response & m_data_rsp_err & debug_reg);
  reg         spill_valid_reg;
  reg  [31:0] spill_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buserr_valid    <= 1'b0;
      spill_valid_reg <= 1'b0;
      trace_lwb_valid <= 2'b00;
    end else begin
      buserr_valid    <= spill_valid_reg || (error_lanes != 2'b00);
      spill_valid_reg <= (error_lanes == 2'b11);
      trace_lwb_valid <= late_we & ~debug_reg;
    end
  end

  always @(posedge clk) begin
    if (spill_valid_reg) begin
      buserr_addr <= spill_addr_reg;
    end else if (error_lanes[0]) begin
      buserr_addr <= addr_reg[0];
    end else if (error_lanes[1]) begin
      buserr_addr <= addr_reg[1];
    end
    spill_addr_reg <= addr_reg[1];
    trace_lwb_rd   <= late_rd;
    trace_lwb_data <= late_data;
  end

endmodule
