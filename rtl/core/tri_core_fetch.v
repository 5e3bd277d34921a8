// Fetch stage: line buffer, alignment, branch prediction and the fetch-to-decode register.
`include "tri_defs.vh"

module tri_core_fetch (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   fetch_enable,
    input  wire [           31:0] boot_addr,
    input  wire                   boot_block,
    output wire                   started,
    output wire                   idle,
    // start and stop from the debug unit
    input  wire                   start_valid,
    input  wire                   start_debug,
    input  wire [           31:0] start_pc,
    input  wire                   stop_valid,
    input  wire                   debug_path,
    // line requests to the tile cache
    output wire                   m_fetch_req_valid,
    input  wire                   m_fetch_req_ready,
    output wire [           31:0] m_fetch_req_addr,
    input  wire                   m_fetch_rsp_valid,
    input  wire [`TRI_LINE_W-1:0] m_fetch_rsp_data,
    input  wire                   m_fetch_rsp_err,
    // line requests over the debug link, answered a fixed time later
    output reg                    dbg_fetch_valid,
    output reg  [           31:5] dbg_fetch_addr,
    input  wire                   dbg_fetch_rsp_valid,
    input  wire                   dbg_fetch_rsp_err,
    input  wire [`TRI_LINE_W-1:0] dbg_fetch_rsp_data,
    // redirect from execute
    input  wire                   redirect_valid,
    input  wire [           31:0] redirect_pc,
    input  wire                   flush_line,
    // predictor training from execute
    input  wire                   train_valid,
    input  wire [           31:1] train_pc,
    input  wire                   train_branch,
    input  wire                   train_taken,
    input  wire                   train_jump,
    input  wire [           31:1] train_target,
    input  wire                   train_forget,
    // decode handshake
    input  wire                   decode_hold,
    output reg                    fd_valid,
    output reg  [           31:0] fd_pc,
    output reg  [           31:0] fd_instr,
    output reg  [           31:0] fd_raw,
    output reg                    fd_compressed,
    output reg                    fd_illegal,
    output reg                    fd_fault,
    output reg                    fd_fault_upper,
    output reg                    fd_pred_taken,
    output reg  [           31:0] fd_pred_target
);

  localparam integer TAG_W = 27;
  localparam integer BHT_ENTRIES = 64;
  localparam integer BTB_ENTRIES = 16;
  localparam [3:0] LAST_HALF = 4'd15;

  // STATE
  reg started_reg;
  reg active_reg;
  reg [31:0] pc_reg;
  reg line_valid_reg;
  reg [TAG_W-1:0] line_tag_reg;
  reg [`TRI_LINE_W-1:0] line_data_reg;
  reg line_err_reg;
  reg pending_reg;
  reg [TAG_W-1:0] pending_tag_reg;
  reg discard_reg;
  reg hold_reg;
  reg [TAG_W-1:0] hold_tag_reg;
  reg half_valid_reg;
  reg [15:0] half_data_reg;
  reg debug_pending_reg;

  reg [1:0] bht_reg[0:BHT_ENTRIES-1];
  reg btb_valid_reg[0:BTB_ENTRIES-1];
  reg btb_jump_reg[0:BTB_ENTRIES-1];
  reg [TAG_W-1:0] btb_tag_reg[0:BTB_ENTRIES-1];
  reg [31:1] btb_target_reg[0:BTB_ENTRIES-1];

  // LINE SELECTION
  // A response that arrives this cycle is used at once, ahead of the line buffer.
  wire [TAG_W-1:0] pc_tag = pc_reg[31:5];
  wire [TAG_W-1:0] need_tag = half_valid_reg ? (pc_tag + 1'b1) : pc_tag;
  // A response in the cycle of a FENCE.I is not used either, because the redirect in that
  // cycle blocks delivery and the flush wins over the buffer write. Leaving the flush out
  // of this term keeps execute off the path to the line request.
  wire response_use = m_fetch_rsp_valid && pending_reg && !discard_reg;
  wire from_response = response_use && (pending_tag_reg == need_tag);
  wire from_buffer = line_valid_reg && (line_tag_reg == need_tag);
  wire line_ready = active_reg && (from_response || from_buffer);
  wire [`TRI_LINE_W-1:0] line_data = from_response ? m_fetch_rsp_data : line_data_reg;
  wire line_err = from_response ? m_fetch_rsp_err : line_err_reg;

  // A debug line goes through the line buffer, which keeps the link's response off the
  // decode path at the cost of one cycle per line in debug mode.
  wire debug_response = dbg_fetch_rsp_valid && debug_pending_reg;

  // ALIGNMENT
  wire [3:0] half_index = pc_reg[4:1];
  wire [3:0] next_index = half_index + 4'd1;
  wire [15:0] half_low = line_data[half_index*16+:16];
  wire [15:0] half_high = line_data[next_index*16+:16];
  wire low_is_full = (half_low[1:0] == 2'b11);
  wire crosses_line = (half_index == LAST_HALF);

  wire take_half = line_ready && !half_valid_reg && !line_err && low_is_full && crosses_line;
  wire deliver_ready = line_ready && !take_half;
  wire can_load = !fd_valid || !decode_hold;
  wire deliver = deliver_ready && can_load && !redirect_valid;

  wire [31:0] expanded;
  wire expand_illegal;

  tri_core_rvc u_rvc (
      .instr_c(half_low),
      .instr  (expanded),
      .illegal(expand_illegal)
  );

  reg [31:0] out_instr;
  reg [31:0] out_raw;
  reg        out_compressed;
  reg        out_illegal;
  reg        out_fault;
  reg        out_fault_upper;

  always @(*) begin
    out_instr       = {half_high, half_low};
    out_raw         = {half_high, half_low};
    out_compressed  = 1'b0;
    out_illegal     = 1'b0;
    out_fault       = 1'b0;
    out_fault_upper = 1'b0;
    if (half_valid_reg) begin
      out_instr       = {line_data[15:0], half_data_reg};
      out_raw         = {line_data[15:0], half_data_reg};
      out_fault       = line_err;
      out_fault_upper = line_err;
    end else if (line_err) begin
      out_fault = 1'b1;
    end else if (!low_is_full) begin
      out_instr      = expanded;
      out_raw        = {16'd0, half_low};
      out_compressed = 1'b1;
      out_illegal    = expand_illegal;
    end
  end

  // PREDICTION
  wire [5:0] bht_index = pc_reg[6:1];
  wire [3:0] btb_index = pc_reg[4:1];
  wire btb_hit = btb_valid_reg[btb_index] && (btb_tag_reg[btb_index] == pc_tag);
  wire predict_taken = btb_hit && (btb_jump_reg[btb_index] || bht_reg[bht_index][1]);
  wire [31:0] predict_target = {btb_target_reg[btb_index], 1'b0};
  wire [31:0] sequential_pc = pc_reg + (out_compressed ? 32'd2 : 32'd4);
  wire [31:0] next_pc = predict_taken ? predict_target : sequential_pc;

  // REQUESTS
  // A request that is not accepted at once is held with its address until it is, so that a
  // redirect never changes a presented request. The debug unit switches the path only while
  // no request is held or outstanding.
  wire want_line = active_reg && !line_ready && !hold_reg && !debug_pending_reg &&
                   (!pending_reg || m_fetch_rsp_valid);
  wire tile_want = want_line && !debug_path;
  wire debug_request = want_line && debug_path;
  assign m_fetch_req_valid = hold_reg || tile_want;
  assign m_fetch_req_addr  = {hold_reg ? hold_tag_reg : need_tag, 5'd0};
  wire request_fire = m_fetch_req_valid && m_fetch_req_ready;
  wire boot_start = !started_reg && fetch_enable && !boot_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg       <= 1'b0;
      active_reg        <= 1'b0;
      pc_reg            <= 32'd0;
      line_valid_reg    <= 1'b0;
      pending_reg       <= 1'b0;
      discard_reg       <= 1'b0;
      hold_reg          <= 1'b0;
      half_valid_reg    <= 1'b0;
      debug_pending_reg <= 1'b0;
      dbg_fetch_valid   <= 1'b0;
    end else begin
      // A command program does not start the hart: one halted before its first fetch still
      // waits for a resume.
      if (boot_start || start_valid) begin
        active_reg <= 1'b1;
      end else if (stop_valid) begin
        active_reg <= 1'b0;
      end

      if (boot_start || (start_valid && !start_debug)) begin
        started_reg <= 1'b1;
      end

      // Line buffer
      // The program area changes between commands, so every start empties the buffer.
      if (flush_line || start_valid) begin
        line_valid_reg <= 1'b0;
      end else if (response_use || debug_response) begin
        line_valid_reg <= 1'b1;
      end

      // Debug line request
      dbg_fetch_valid <= debug_request;
      if (debug_request) begin
        debug_pending_reg <= 1'b1;
      end else if (dbg_fetch_rsp_valid) begin
        debug_pending_reg <= 1'b0;
      end

      // Outstanding request
      if (request_fire) begin
        pending_reg <= 1'b1;
      end else if (m_fetch_rsp_valid) begin
        pending_reg <= 1'b0;
      end

      // A response to a request accepted before or with a FENCE.I carries old code.
      if (request_fire) begin
        discard_reg <= flush_line;
      end else if (m_fetch_rsp_valid) begin
        discard_reg <= 1'b0;
      end else if (flush_line && pending_reg) begin
        discard_reg <= 1'b1;
      end

      if (request_fire) begin
        hold_reg <= 1'b0;
      end else if (tile_want) begin
        hold_reg <= 1'b1;
      end

      // Program counter and alignment buffer
      if (start_valid) begin
        pc_reg         <= start_pc;
        half_valid_reg <= 1'b0;
      end else if (boot_start) begin
        pc_reg <= boot_addr;
      end else if (redirect_valid) begin
        pc_reg         <= redirect_pc;
        half_valid_reg <= 1'b0;
      end else if (take_half) begin
        half_valid_reg <= 1'b1;
      end else if (deliver) begin
        pc_reg         <= next_pc;
        half_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (response_use) begin
      line_tag_reg  <= pending_tag_reg;
      line_data_reg <= m_fetch_rsp_data;
      line_err_reg  <= m_fetch_rsp_err;
    end else if (debug_response) begin
      line_tag_reg  <= dbg_fetch_addr;
      line_data_reg <= dbg_fetch_rsp_data;
      line_err_reg  <= dbg_fetch_rsp_err;
    end
    if (debug_request) begin
      dbg_fetch_addr <= need_tag;
    end
    if (request_fire) begin
      pending_tag_reg <= m_fetch_req_addr[31:5];
    end
    if (tile_want && !request_fire) begin
      hold_tag_reg <= need_tag;
    end
    if (take_half && !redirect_valid) begin
      half_data_reg <= half_low;
    end
  end

  // FETCH TO DECODE REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      fd_valid <= 1'b0;
    end else if (redirect_valid) begin
      fd_valid <= 1'b0;
    end else if (can_load) begin
      fd_valid <= deliver;
    end
  end

  always @(posedge clk) begin
    if (deliver) begin
      fd_pc          <= pc_reg;
      fd_instr       <= out_instr;
      fd_raw         <= out_raw;
      fd_compressed  <= out_compressed;
      fd_illegal     <= out_illegal;
      fd_fault       <= out_fault;
      fd_fault_upper <= out_fault_upper;
      fd_pred_taken  <= predict_taken;
      fd_pred_target <= predict_target;
    end
  end

  // PREDICTOR TRAINING
  wire [5:0] train_bht_index = train_pc[6:1];
  wire [3:0] train_btb_index = train_pc[4:1];
  wire [1:0] train_counter = bht_reg[train_bht_index];
  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < BHT_ENTRIES; e = e + 1) begin
        bht_reg[e] <= 2'b01;
      end
    end else if (train_valid && train_branch) begin
      if (train_taken && train_counter != 2'b11) begin
        bht_reg[train_bht_index] <= train_counter + 2'b01;
      end else if (!train_taken && train_counter != 2'b00) begin
        bht_reg[train_bht_index] <= train_counter - 2'b01;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < BTB_ENTRIES; e = e + 1) begin
        btb_valid_reg[e] <= 1'b0;
      end
    end else if (train_valid && train_taken) begin
      btb_valid_reg[train_btb_index] <= 1'b1;
    end else if (train_valid && train_forget) begin
      btb_valid_reg[train_btb_index] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (train_valid && train_taken) begin
      btb_jump_reg[train_btb_index]   <= train_jump;
      btb_tag_reg[train_btb_index]    <= train_pc[31:5];
      btb_target_reg[train_btb_index] <= train_target;
    end
  end

  assign started = started_reg;
  assign idle    = !hold_reg && !pending_reg && !debug_pending_reg;

endmodule
