// Abstract commands of the debug module: data, progbuf, command checks, program area and fetches.
`include "tri_defs.vh"

module tri_dbg_cmd #(
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT
) (
    input wire clk,
    input wire rst_n,
    input wire clear,  // registers take their reset values

    // HOST ACCESS
    input  wire        access_valid,      // host access while the module is active
    input  wire        access_write,
    input  wire        hit_data,          // data0 or data1
    input  wire        hit_progbuf,
    input  wire        hit_abstractcs,
    input  wire        hit_command,
    input  wire        hit_abstractauto,
    input  wire [ 2:0] access_index,      // data or progbuf word
    input  wire [31:0] write_value,
    output wire [31:0] read_value,

    // HART AND MODULE STATE
    input  wire [                 3:0] hart_select,   // hartsel, existing harts only
    input  wire                        hart_ready,    // hartsel names a halted, available hart
    input  wire                        abort_request, // dmactive written to 0
    input  wire                        stop_request,  // debug reset under way
    input  wire [`TRI_NUM_HARTS-1:0]   hart_stopped,
    output wire                        busy,
    output wire [                 3:0] hart,          // hart of the running command

    // LINK INPUTS (registered in tri_dbg)
    input wire [   `TRI_NUM_TILES-1:0] fetch_valid,
    input wire [ `TRI_NUM_TILES*2-1:0] fetch_core,
    input wire [`TRI_NUM_TILES*27-1:0] fetch_addr,
    input wire [   `TRI_NUM_TILES-1:0] done_valid,
    input wire [ `TRI_NUM_TILES*2-1:0] done_core,
    input wire [   `TRI_NUM_TILES-1:0] done_exception,
    input wire [`TRI_NUM_TILES*32-1:0] done_data0,
    input wire [`TRI_NUM_TILES*32-1:0] done_data1,

    // LINK OUTPUTS
    output wire [`TRI_NUM_TILES-1:0] m_dbg_cmd_start,
    output wire [`TRI_NUM_TILES-1:0] m_dbg_cmd_abort,
    output wire [               1:0] m_dbg_cmd_core,
    output wire [              31:0] m_dbg_cmd_data0,
    output wire [              31:0] m_dbg_cmd_data1,
    output wire [`TRI_NUM_TILES-1:0] m_dbg_fetch_valid,
    output wire [               1:0] m_dbg_fetch_core,
    output wire                      m_dbg_fetch_err,
    output wire [   `TRI_LINE_W-1:0] m_dbg_fetch_data
);

  localparam NUM_TILES = `TRI_NUM_TILES;
  localparam PROGBUF_WORDS = `TRI_DBG_PROGBUF_WORDS;
  localparam LINE_ADDR_W = 27;

  // CMDERR VALUES
  localparam [2:0] CMDERR_NONE = 3'd0;
  localparam [2:0] CMDERR_BUSY = 3'd1;
  localparam [2:0] CMDERR_NOT_SUPPORTED = 3'd2;
  localparam [2:0] CMDERR_EXCEPTION = 3'd3;
  localparam [2:0] CMDERR_HALT_RESUME = 3'd4;

  // REGISTER FIELDS
  localparam [4:0] PROGBUF_SIZE = 5'd8;
  localparam [3:0] DATA_COUNT = 4'd2;
  localparam [2:0] AARSIZE_32 = 3'd2;
  localparam CMDTYPE_LSB = 24;
  localparam AARSIZE_LSB = 20;
  localparam POSTINCREMENT = 19;
  localparam POSTEXEC = 18;
  localparam TRANSFER = 17;
  localparam WRITE = 16;
  localparam CMDERR_LSB = 8;
  localparam AUTOEXEC_PROGBUF_LSB = 16;

  // INSTRUCTIONS
  localparam [31:0] INSN_NOP = 32'h0000_0013;
  localparam [31:0] INSN_EBREAK = 32'h0010_0073;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;
  localparam [2:0] FUNCT3_CSRRW = 3'b001;
  localparam [2:0] FUNCT3_CSRRS = 3'b010;
  localparam [11:0] CSR_DDATA0 = `TRI_CSR_DDATA0;

  // PROGRAM AREA LINES
  localparam [31:0] PROG_BASE = {WINDOW_BASE[31:20], `TRI_DBG_PROG_OFFSET};
  localparam [LINE_ADDR_W-2:0] PROG_PAIR = PROG_BASE[31:6];

  // STATE
  reg [31:0] data0_reg;
  reg [31:0] data1_reg;
  reg [31:0] progbuf_reg[0:PROGBUF_WORDS-1];
  reg [7:0] command_type_reg;
  reg [22:0] command_reg;  // access register fields
  reg [1:0] autoexec_data_reg;
  reg [PROGBUF_WORDS-1:0] autoexec_progbuf_reg;
  reg [2:0] cmderr_reg;

  reg busy_reg;
  reg launch_reg;  // accepted, start goes out next
  reg running_reg;  // started, waiting for the hart to end
  reg [3:0] hart_reg;
  reg [31:0] word0_reg;
  reg [31:0] word1_reg;

  reg [NUM_TILES-1:0] start_reg;
  reg [NUM_TILES-1:0] abort_reg;
  reg [1:0] core_reg;
  reg [31:0] start_data0_reg;
  reg [31:0] start_data1_reg;
  reg [NUM_TILES-1:0] fetch_valid_reg;
  reg [1:0] fetch_core_reg;
  reg fetch_err_reg;
  reg [`TRI_LINE_W-1:0] fetch_data_reg;

  wire [1:0] hart_tile = hart_reg[3:2];
  wire [1:0] hart_core = hart_reg[1:0];

  // ACCESS DECODE
  wire data_or_progbuf = hit_data || hit_progbuf;
  wire busy_guarded = data_or_progbuf || (access_write && (hit_abstractcs || hit_command ||
                                                            hit_abstractauto));
  wire busy_access = access_valid && busy_reg && busy_guarded;
  wire free_write = access_valid && !busy_reg && access_write;
  wire autoexec_hit = (hit_data && autoexec_data_reg[access_index[0]]) ||
                      (hit_progbuf && autoexec_progbuf_reg[access_index]);
  wire command_written = free_write && hit_command && (cmderr_reg == CMDERR_NONE);
  wire autoexec = access_valid && !busy_reg && autoexec_hit && (cmderr_reg == CMDERR_NONE);

  // COMMAND CHECKS
  // Bit 23 of a command is reserved and neither checked nor kept.
  wire [7:0] exec_type = command_written ? write_value[31:CMDTYPE_LSB] : command_type_reg;
  wire [2:0] exec_aarsize = command_written ? write_value[AARSIZE_LSB+:3] :
                                              command_reg[AARSIZE_LSB+:3];
  wire exec_transfer = command_written ? write_value[TRANSFER] : command_reg[TRANSFER];
  wire [15:5] exec_regno_high = command_written ? write_value[15:5] : command_reg[15:5];
  wire regno_csr = (exec_regno_high[15:12] == 4'd0);
  wire regno_gpr = (exec_regno_high == 11'h080);
  wire exec_unsupported = (exec_type != 8'd0) ||
      (exec_transfer && (exec_aarsize != AARSIZE_32)) ||
      (exec_transfer && !regno_csr && !regno_gpr);
  wire exec_request = command_written || autoexec;
  wire accept = exec_request && !exec_unsupported && hart_ready;

  // PROGRAM WORDS 0 AND 1
  wire [15:0] regno = command_reg[15:0];
  wire [4:0] gpr = regno[4:0];
  reg [31:0] transfer_word;
  always @(*) begin
    if (!command_reg[TRANSFER]) begin
      transfer_word = INSN_NOP;
    end else if (regno[12] && command_reg[WRITE]) begin
      transfer_word = {CSR_DDATA0, 5'd0, FUNCT3_CSRRS, gpr, OPC_SYSTEM};
    end else if (regno[12]) begin
      transfer_word = {CSR_DDATA0, gpr, FUNCT3_CSRRW, 5'd0, OPC_SYSTEM};
    end else if (command_reg[WRITE]) begin
      transfer_word = {regno[11:0], 5'd0, `TRI_DMOVE_TO_CSR, 5'd0, `TRI_OPC_CUSTOM0};
    end else begin
      transfer_word = {regno[11:0], 5'd0, `TRI_DMOVE_FROM_CSR, 5'd0, `TRI_OPC_CUSTOM0};
    end
  end
  wire [31:0] end_word = command_reg[POSTEXEC] ? INSN_NOP : INSN_EBREAK;

  // LAUNCH
  // An accepted command that has not gone out yet is dropped by a stop or an
  // abort, so a start never meets either on the link.
  wire cancel = launch_reg && (stop_request || abort_request);
  wire launch = launch_reg && !cancel;
  reg [NUM_TILES-1:0] launch_tile;
  always @(*) begin
    launch_tile = {NUM_TILES{1'b0}};
    launch_tile[hart_tile] = launch;
  end

  // FETCH ANSWER
  wire [LINE_ADDR_W-1:0] request_line = fetch_addr[hart_tile*LINE_ADDR_W+:LINE_ADDR_W];
  wire fetch_match = running_reg && fetch_valid[hart_tile] &&
                     (fetch_core[hart_tile*2+:2] == hart_core);
  wire request_outside = (request_line[LINE_ADDR_W-1:1] != PROG_PAIR);
  wire [`TRI_LINE_W-1:0] line_low = {
    progbuf_reg[5],
    progbuf_reg[4],
    progbuf_reg[3],
    progbuf_reg[2],
    progbuf_reg[1],
    progbuf_reg[0],
    word1_reg,
    word0_reg
  };
  wire [`TRI_LINE_W-1:0] line_high = {{6{INSN_EBREAK}}, progbuf_reg[7], progbuf_reg[6]};
  reg [NUM_TILES-1:0] answer_tile;
  always @(*) begin
    answer_tile = {NUM_TILES{1'b0}};
    answer_tile[hart_tile] = fetch_match;
  end

  // COMPLETION
  wire done_match = running_reg && done_valid[hart_tile] &&
                    (done_core[hart_tile*2+:2] == hart_core);
  wire stopped_end = running_reg && hart_stopped[hart_reg];
  wire finish = done_match || stopped_end;
  wire finish_normal = finish && !stop_request;
  wire finish_exception = finish_normal && done_exception[hart_tile];

  reg [NUM_TILES-1:0] abort_tile;
  always @(*) begin
    abort_tile = {NUM_TILES{1'b0}};
    abort_tile[hart_tile] = running_reg && !finish && abort_request && !stop_request;
  end

  // REGISTER UPDATE
  reg [31:0] data0_next;
  reg [31:0] data1_next;
  reg [31:0] progbuf_next[0:PROGBUF_WORDS-1];
  reg [7:0] command_type_next;
  reg [22:0] command_next;
  reg [1:0] autoexec_data_next;
  reg [PROGBUF_WORDS-1:0] autoexec_progbuf_next;
  reg [2:0] cmderr_next;
  reg [2:0] error_raised;

  integer w;
  always @(*) begin
    data0_next = data0_reg;
    data1_next = data1_reg;
    for (w = 0; w < PROGBUF_WORDS; w = w + 1) begin
      progbuf_next[w] = progbuf_reg[w];
    end
    command_type_next = command_type_reg;
    command_next = command_reg;
    autoexec_data_next = autoexec_data_reg;
    autoexec_progbuf_next = autoexec_progbuf_reg;

    if (free_write && hit_data && !access_index[0]) begin
      data0_next = write_value;
    end
    if (free_write && hit_data && access_index[0]) begin
      data1_next = write_value;
    end
    if (free_write && hit_progbuf) begin
      progbuf_next[access_index] = write_value;
    end
    if (command_written) begin
      command_type_next = write_value[31:CMDTYPE_LSB];
      command_next = write_value[22:0];
    end
    if (free_write && hit_abstractauto) begin
      autoexec_data_next = write_value[1:0];
      autoexec_progbuf_next = write_value[AUTOEXEC_PROGBUF_LSB+:PROGBUF_WORDS];
    end

    // Errors in order of precedence, the first one of a cycle is kept
    error_raised = CMDERR_NONE;
    if (busy_access) begin
      error_raised = CMDERR_BUSY;
    end else if (exec_request && exec_unsupported) begin
      error_raised = CMDERR_NOT_SUPPORTED;
    end else if (exec_request && !hart_ready) begin
      error_raised = CMDERR_HALT_RESUME;
    end else if (cancel && stop_request) begin
      error_raised = CMDERR_HALT_RESUME;
    end else if (finish && stop_request) begin
      error_raised = CMDERR_HALT_RESUME;
    end else if (finish_exception) begin
      error_raised = CMDERR_EXCEPTION;
    end

    cmderr_next = cmderr_reg;
    if (free_write && hit_abstractcs) begin
      cmderr_next = cmderr_reg & ~write_value[CMDERR_LSB+:3];
    end
    if (cmderr_reg == CMDERR_NONE) begin
      cmderr_next = error_raised;
    end

    if (done_match && finish_normal) begin
      data0_next = done_data0[hart_tile*32+:32];
      data1_next = done_data1[hart_tile*32+:32];
      if (command_reg[POSTINCREMENT] && (cmderr_next == CMDERR_NONE)) begin
        command_next[15:0] = regno + 16'd1;
      end
    end

    if (clear) begin
      data0_next = 32'd0;
      data1_next = 32'd0;
      for (w = 0; w < PROGBUF_WORDS; w = w + 1) begin
        progbuf_next[w] = 32'd0;
      end
      command_type_next = 8'd0;
      command_next = 23'd0;
      autoexec_data_next = 2'd0;
      autoexec_progbuf_next = {PROGBUF_WORDS{1'b0}};
      cmderr_next = CMDERR_NONE;
    end
  end

  // REGISTERS
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      data0_reg            <= 32'd0;
      data1_reg            <= 32'd0;
      for (r = 0; r < PROGBUF_WORDS; r = r + 1) begin
        progbuf_reg[r] <= 32'd0;
      end
      command_type_reg     <= 8'd0;
      command_reg          <= 23'd0;
      autoexec_data_reg    <= 2'd0;
      autoexec_progbuf_reg <= {PROGBUF_WORDS{1'b0}};
      cmderr_reg           <= CMDERR_NONE;
      busy_reg             <= 1'b0;
      launch_reg           <= 1'b0;
      running_reg          <= 1'b0;
      hart_reg             <= 4'd0;
      word0_reg            <= INSN_NOP;
      word1_reg            <= INSN_EBREAK;
      start_reg            <= {NUM_TILES{1'b0}};
      abort_reg            <= {NUM_TILES{1'b0}};
      core_reg             <= 2'd0;
      start_data0_reg      <= 32'd0;
      start_data1_reg      <= 32'd0;
      fetch_valid_reg      <= {NUM_TILES{1'b0}};
      fetch_core_reg       <= 2'd0;
      fetch_err_reg        <= 1'b0;
      fetch_data_reg       <= {`TRI_LINE_W{1'b0}};
    end else begin
      data0_reg            <= data0_next;
      data1_reg            <= data1_next;
      for (r = 0; r < PROGBUF_WORDS; r = r + 1) begin
        progbuf_reg[r] <= progbuf_next[r];
      end
      command_type_reg     <= command_type_next;
      command_reg          <= command_next;
      autoexec_data_reg    <= autoexec_data_next;
      autoexec_progbuf_reg <= autoexec_progbuf_next;
      cmderr_reg           <= cmderr_next;

      // Engine
      if (accept) begin
        busy_reg   <= 1'b1;
        launch_reg <= 1'b1;
        hart_reg   <= hart_select;
      end else if (cancel || finish) begin
        busy_reg <= 1'b0;
      end
      if (launch_reg) begin
        launch_reg <= 1'b0;
      end
      if (launch) begin
        running_reg <= 1'b1;
        word0_reg   <= transfer_word;
        word1_reg   <= end_word;
      end else if (finish) begin
        running_reg <= 1'b0;
      end

      // Link outputs
      start_reg <= launch_tile;
      abort_reg <= abort_tile;
      if (launch) begin
        core_reg        <= hart_core;
        start_data0_reg <= data0_reg;
        start_data1_reg <= data1_reg;
      end
      fetch_valid_reg <= answer_tile;
      if (fetch_match) begin
        fetch_core_reg <= hart_core;
        fetch_err_reg  <= request_outside;
        fetch_data_reg <= request_line[0] ? line_high : line_low;
      end
    end
  end

  // READ MUX
  wire [31:0] data_value = access_index[0] ? data1_reg : data0_reg;
  wire [31:0] abstractcs_value = {
    3'd0, PROGBUF_SIZE, 11'd0, busy_reg, 1'b0, cmderr_reg, 4'd0, DATA_COUNT
  };
  wire [31:0] abstractauto_value = {
    8'd0, autoexec_progbuf_reg, 14'd0, autoexec_data_reg
  };

  assign read_value = ({32{hit_data}} & data_value) |
      ({32{hit_progbuf}} & progbuf_reg[access_index]) |
      ({32{hit_abstractcs}} & abstractcs_value) | ({32{hit_abstractauto}} & abstractauto_value);

  // OUTPUTS
  assign busy = busy_reg;
  assign hart = hart_reg;
  assign m_dbg_cmd_start = start_reg;
  assign m_dbg_cmd_abort = abort_reg;
  assign m_dbg_cmd_core = core_reg;
  assign m_dbg_cmd_data0 = start_data0_reg;
  assign m_dbg_cmd_data1 = start_data1_reg;
  assign m_dbg_fetch_valid = fetch_valid_reg;
  assign m_dbg_fetch_core = fetch_core_reg;
  assign m_dbg_fetch_err = fetch_err_reg;
  assign m_dbg_fetch_data = fetch_data_reg;

endmodule
