// External debug module: DMI registers, hart control, debug reset and the tile debug links.
`include "tri_defs.vh"

module tri_dbg #(
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT
) (
    input wire clk,
    input wire rst_n,

    // REGISTER PORT
    input  wire                        s_reg_valid,
    input  wire                        s_reg_write,
    input  wire [                 3:0] s_reg_be,
    input  wire [                31:0] s_reg_wdata,
    input  wire [`TRI_BLOCK_OFS_W-3:0] s_reg_addr,
    output wire [                31:0] s_reg_rdata,

    // DEBUG LINK TO THE TILES
    output wire [`TRI_NUM_HARTS-1:0] m_dbg_halt_req,
    output wire [`TRI_NUM_HARTS-1:0] m_dbg_resume_req,
    output wire [`TRI_NUM_HARTS-1:0] m_dbg_reset_halt,
    output wire                      m_dbg_stop,
    output wire                      m_dbg_hart_reset,
    output wire                      m_dbg_cache_inval,
    output wire [`TRI_NUM_TILES-1:0] m_dbg_cmd_start,
    output wire [`TRI_NUM_TILES-1:0] m_dbg_cmd_abort,
    output wire [               1:0] m_dbg_cmd_core,
    output wire [              31:0] m_dbg_cmd_data0,
    output wire [              31:0] m_dbg_cmd_data1,
    output wire [`TRI_NUM_TILES-1:0] m_dbg_fetch_valid,
    output wire [               1:0] m_dbg_fetch_core,
    output wire                      m_dbg_fetch_err,
    output wire [   `TRI_LINE_W-1:0] m_dbg_fetch_data,

    // DEBUG LINK FROM THE TILES
    input wire [   `TRI_NUM_HARTS-1:0] s_dbg_halted,
    input wire [   `TRI_NUM_HARTS-1:0] s_dbg_running,
    input wire [   `TRI_NUM_HARTS-1:0] s_dbg_stopped,
    input wire [   `TRI_NUM_HARTS-1:0] s_dbg_resume_ack,
    input wire [   `TRI_NUM_TILES-1:0] s_dbg_fetch_valid,
    input wire [ `TRI_NUM_TILES*2-1:0] s_dbg_fetch_core,
    input wire [`TRI_NUM_TILES*27-1:0] s_dbg_fetch_addr,
    input wire [   `TRI_NUM_TILES-1:0] s_dbg_done_valid,
    input wire [ `TRI_NUM_TILES*2-1:0] s_dbg_done_core,
    input wire [   `TRI_NUM_TILES-1:0] s_dbg_done_exception,
    input wire [`TRI_NUM_TILES*32-1:0] s_dbg_done_data0,
    input wire [`TRI_NUM_TILES*32-1:0] s_dbg_done_data1,

    // SYSTEM BUS
    output wire         m_sba_ar_valid,
    input  wire         m_sba_ar_ready,
    output wire [ 31:0] m_sba_ar_addr,
    output wire [  2:0] m_sba_ar_size,
    input  wire         s_sba_r_valid,
    input  wire [127:0] s_sba_r_data,
    input  wire [  1:0] s_sba_r_resp,
    output wire         m_sba_aw_valid,
    input  wire         m_sba_aw_ready,
    output wire [ 31:0] m_sba_aw_addr,
    output wire [  2:0] m_sba_aw_size,
    output wire [127:0] m_sba_w_data,
    output wire [ 15:0] m_sba_w_strb,
    input  wire         s_sba_b_valid,
    input  wire [  1:0] s_sba_b_resp
);

  localparam NUM_HARTS = `TRI_NUM_HARTS;
  localparam NUM_TILES = `TRI_NUM_TILES;
  localparam ADDR_W = `TRI_BLOCK_OFS_W - 2;
  localparam DMI_W = `TRI_DBG_ADDR_W;
  localparam LINE_ADDR_W = 27;

  // DMI ADDRESSES
  localparam [DMI_W-1:0] DMI_DATA0 = 7'h04;
  localparam [DMI_W-1:0] DMI_DMCONTROL = 7'h10;
  localparam [DMI_W-1:0] DMI_DMSTATUS = 7'h11;
  localparam [DMI_W-1:0] DMI_HARTINFO = 7'h12;
  localparam [DMI_W-1:0] DMI_HAWINDOW = 7'h15;
  localparam [DMI_W-1:0] DMI_ABSTRACTCS = 7'h16;
  localparam [DMI_W-1:0] DMI_COMMAND = 7'h17;
  localparam [DMI_W-1:0] DMI_ABSTRACTAUTO = 7'h18;
  localparam [DMI_W-1:0] DMI_PROGBUF0 = 7'h20;
  localparam [DMI_W-1:0] DMI_SBCS = 7'h38;
  localparam [DMI_W-1:0] DMI_SBADDRESS0 = 7'h39;
  localparam [DMI_W-1:0] DMI_SBDATA0 = 7'h3C;
  localparam [DMI_W-1:0] DMI_HALTSUM0 = 7'h40;

  // DMCONTROL FIELDS
  localparam DMC_HALTREQ = 31;
  localparam DMC_RESUMEREQ = 30;
  localparam DMC_ACKHAVERESET = 28;
  localparam DMC_HASEL = 26;
  localparam DMC_HARTSEL_LSB = 16;
  localparam DMC_SETRESETHALTREQ = 3;
  localparam DMC_CLRRESETHALTREQ = 2;
  localparam DMC_NDMRESET = 1;
  localparam DMC_DMACTIVE = 0;

  // CONSTANT FIELDS
  localparam [3:0] DM_VERSION = 4'd3;
  localparam [31:0] HARTINFO_VALUE = {8'd0, 4'd2, 3'd0, 1'b0, 4'd2, `TRI_CSR_DDATA0};

  // DEBUG RESET SEQUENCE
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_STOP = 2'd1;
  localparam [1:0] SEQ_HOLD = 2'd2;
  localparam [1:0] SEQ_RELEASE = 2'd3;
  localparam [4:0] RESET_CYCLES = `TRI_DBG_RESET_CYCLES;
  // The stopped inputs answer the stop only after the round trip through the
  // output register, the tile registers and the input register.
  localparam [4:0] STOP_SETTLE = 5'd4;
  // The release reaches the harts through the output and tile registers.
  localparam [4:0] LINK_DEPTH = 5'd2;

  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] be;
    integer lane;
    begin
      merge_bytes = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (be[lane]) begin
          merge_bytes[lane*8+:8] = new_value[lane*8+:8];
        end
      end
    end
  endfunction

  function [NUM_HARTS-1:0] hart_bit;
    input [4:0] number;
    begin
      hart_bit = {NUM_HARTS{1'b0}};
      hart_bit[number[3:0]] = !number[4];
    end
  endfunction

  function any_of;
    input [NUM_HARTS-1:0] state;
    input [NUM_HARTS-1:0] mask;
    any_of = |(state & mask);
  endfunction

  function all_of;
    input [NUM_HARTS-1:0] state;
    input [NUM_HARTS-1:0] mask;
    input missing;
    all_of = !missing && (&(state | ~mask));
  endfunction

  // LINK INPUT REGISTERS
  reg [NUM_HARTS-1:0] halted_in_reg;
  reg [NUM_HARTS-1:0] running_in_reg;
  reg [NUM_HARTS-1:0] stopped_in_reg;
  reg [NUM_HARTS-1:0] resume_ack_in_reg;
  reg [NUM_TILES-1:0] fetch_valid_in_reg;
  reg [NUM_TILES*2-1:0] fetch_core_in_reg;
  reg [NUM_TILES*LINE_ADDR_W-1:0] fetch_addr_in_reg;
  reg [NUM_TILES-1:0] done_valid_in_reg;
  reg [NUM_TILES*2-1:0] done_core_in_reg;
  reg [NUM_TILES-1:0] done_exception_in_reg;
  reg [NUM_TILES*32-1:0] done_data0_in_reg;
  reg [NUM_TILES*32-1:0] done_data1_in_reg;

  // MODULE STATE
  reg dmactive_reg;  // reads 1 while a deactivation waits
  reg deactivating_reg;
  reg ndmreset_reg;
  reg hasel_reg;
  reg [4:0] hartsel_reg;
  reg [NUM_HARTS-1:0] hawindow_reg;
  reg [NUM_HARTS-1:0] haltreq_reg;
  reg [NUM_HARTS-1:0] reset_halt_reg;
  reg [NUM_HARTS-1:0] havereset_reg;
  reg [NUM_HARTS-1:0] resuming_reg;
  reg [NUM_HARTS-1:0] resumeack_reg;
  reg [NUM_HARTS-1:0] resume_pulse_reg;
  reg cache_inval_reg;
  reg sba_written_reg;  // a bus write since the last invalidation
  reg [1:0] seq_state_reg;
  reg [4:0] seq_count_reg;
  reg stop_reg;
  reg hart_reset_reg;

  wire cmd_busy;
  wire [3:0] cmd_hart;
  wire sba_busy;
  wire sba_write_started;
  wire sba_write_pending;
  wire [31:0] cmd_read_value;
  wire [31:0] sba_read_value;

  // ACCESS DECODE
  wire in_dmi = (s_reg_addr[ADDR_W-1:DMI_W] == {(ADDR_W - DMI_W) {1'b0}});
  wire [DMI_W-1:0] dmi_addr = s_reg_addr[DMI_W-1:0];
  wire hit_data = in_dmi && (dmi_addr[DMI_W-1:1] == DMI_DATA0[DMI_W-1:1]);
  wire hit_dmcontrol = in_dmi && (dmi_addr == DMI_DMCONTROL);
  wire hit_dmstatus = in_dmi && (dmi_addr == DMI_DMSTATUS);
  wire hit_hartinfo = in_dmi && (dmi_addr == DMI_HARTINFO);
  wire hit_hawindow = in_dmi && (dmi_addr == DMI_HAWINDOW);
  wire hit_abstractcs = in_dmi && (dmi_addr == DMI_ABSTRACTCS);
  wire hit_command = in_dmi && (dmi_addr == DMI_COMMAND);
  wire hit_abstractauto = in_dmi && (dmi_addr == DMI_ABSTRACTAUTO);
  wire hit_progbuf = in_dmi && (dmi_addr[DMI_W-1:3] == DMI_PROGBUF0[DMI_W-1:3]);
  wire hit_sbcs = in_dmi && (dmi_addr == DMI_SBCS);
  wire hit_sbaddress = in_dmi && (dmi_addr == DMI_SBADDRESS0);
  wire hit_sbdata = in_dmi && (dmi_addr == DMI_SBDATA0);
  wire hit_haltsum0 = in_dmi && (dmi_addr == DMI_HALTSUM0);

  wire [31:0] write_value = merge_bytes(s_reg_rdata, s_reg_wdata, s_reg_be);
  wire live = dmactive_reg && !deactivating_reg;
  wire access_live = s_reg_valid && live;
  wire control_write = s_reg_valid && s_reg_write && hit_dmcontrol;
  wire control_live = control_write && live && write_value[DMC_DMACTIVE];

  // DMACTIVE
  // A deactivation waits for the running command and the bus access, and the
  // registers reset once both are over.
  wire module_idle = !cmd_busy && !sba_busy;
  wire deactivate_write = control_write && live && !write_value[DMC_DMACTIVE];
  wire deactivate_done = (deactivate_write || deactivating_reg) && module_idle;
  wire clear = !dmactive_reg || deactivate_done;

  // HART VIEW
  wire unavailable = (seq_state_reg != SEQ_IDLE);
  wire [NUM_HARTS-1:0] halted_view = halted_in_reg & ~resuming_reg & {NUM_HARTS{!unavailable}};
  wire [NUM_HARTS-1:0] running_view = ~halted_in_reg & ~resuming_reg & {NUM_HARTS{!unavailable}};
  wire [NUM_HARTS-1:0] command_hart = hart_bit({1'b0, cmd_hart}) & {NUM_HARTS{cmd_busy}};
  wire hart_ready = !hartsel_reg[4] && halted_view[hartsel_reg[3:0]];

  // SELECTION
  wire [NUM_HARTS-1:0] write_select = hart_bit(write_value[DMC_HARTSEL_LSB+:5]) |
      (hawindow_reg & {NUM_HARTS{write_value[DMC_HASEL]}});
  wire [NUM_HARTS-1:0] selected = hart_bit(hartsel_reg) |
      (hawindow_reg & {NUM_HARTS{hasel_reg}});

  // RESUME
  wire resume_write = control_live && write_value[DMC_RESUMEREQ] && !write_value[DMC_HALTREQ];
  wire [NUM_HARTS-1:0] resume_set = write_select & halted_view & ~running_in_reg &
      ~command_hart & {NUM_HARTS{resume_write}};
  wire [NUM_HARTS-1:0] resume_seen = resume_ack_in_reg & resuming_reg;

  // DEBUG RESET SEQUENCE
  wire seq_start = control_live && write_value[DMC_NDMRESET] && (seq_state_reg == SEQ_IDLE);
  wire stop_settled = (seq_state_reg == SEQ_STOP) && (seq_count_reg >= STOP_SETTLE);
  wire all_stopped = stop_settled && (&stopped_in_reg);
  wire hold_done = (seq_state_reg == SEQ_HOLD) && (seq_count_reg >= RESET_CYCLES - 5'd1) &&
      !ndmreset_reg;
  wire release_done = (seq_state_reg == SEQ_RELEASE) && (seq_count_reg >= LINK_DEPTH - 5'd1);
  wire stop_request = seq_start || unavailable;
  wire [NUM_HARTS-1:0] hart_stopped = stopped_in_reg & {NUM_HARTS{stop_settled}};

  reg [1:0] seq_state_next;
  reg [4:0] seq_count_next;
  always @(*) begin
    seq_state_next = seq_state_reg;
    seq_count_next = seq_count_reg;
    if (seq_count_reg != 5'h1f) begin
      seq_count_next = seq_count_reg + 5'd1;
    end
    case (seq_state_reg)
      SEQ_IDLE: begin
        if (seq_start) begin
          seq_state_next = SEQ_STOP;
          seq_count_next = 5'd0;
        end
      end
      SEQ_STOP: begin
        if (all_stopped) begin
          seq_state_next = SEQ_HOLD;
          seq_count_next = 5'd0;
        end
      end
      SEQ_HOLD: begin
        if (hold_done) begin
          seq_state_next = SEQ_RELEASE;
          seq_count_next = 5'd0;
        end
      end
      default: begin
        if (release_done) begin
          seq_state_next = SEQ_IDLE;
        end
      end
    endcase
  end

  // CACHE INVALIDATION
  // Every resume pulse that follows a bus write carries an invalidation, and
  // the flag stays up while a write is still on the bus.
  wire cache_inval_next = all_stopped || (sba_written_reg && (hold_done || (|resume_set)));
  wire sba_written_next = sba_write_started ||
      (sba_written_reg && !(cache_inval_next && !sba_write_pending));

  // HART STATE
  reg [NUM_HARTS-1:0] haltreq_next;
  reg [NUM_HARTS-1:0] reset_halt_next;
  reg [NUM_HARTS-1:0] havereset_next;
  reg [NUM_HARTS-1:0] resuming_next;
  reg [NUM_HARTS-1:0] resumeack_next;

  always @(*) begin
    haltreq_next = haltreq_reg;
    reset_halt_next = reset_halt_reg;
    havereset_next = havereset_reg;
    resuming_next = (resuming_reg & ~resume_seen) | resume_set;
    resumeack_next = (resumeack_reg | resume_seen) & ~resume_set;

    if (control_live) begin
      if (write_value[DMC_HALTREQ]) begin
        haltreq_next = haltreq_reg | write_select;
      end else begin
        haltreq_next = haltreq_reg & ~write_select;
      end
      if (write_value[DMC_SETRESETHALTREQ]) begin
        reset_halt_next = reset_halt_reg | write_select;
      end else if (write_value[DMC_CLRRESETHALTREQ]) begin
        reset_halt_next = reset_halt_reg & ~write_select;
      end
      if (write_value[DMC_ACKHAVERESET]) begin
        havereset_next = havereset_reg & ~write_select;
      end
    end

    if (release_done) begin
      havereset_next = {NUM_HARTS{1'b1}};
      resuming_next  = {NUM_HARTS{1'b0}};
    end

    if (clear) begin
      haltreq_next = {NUM_HARTS{1'b0}};
      reset_halt_next = {NUM_HARTS{1'b0}};
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      halted_in_reg         <= {NUM_HARTS{1'b0}};
      running_in_reg        <= {NUM_HARTS{1'b0}};
      stopped_in_reg        <= {NUM_HARTS{1'b0}};
      resume_ack_in_reg     <= {NUM_HARTS{1'b0}};
      fetch_valid_in_reg    <= {NUM_TILES{1'b0}};
      fetch_core_in_reg     <= {(NUM_TILES * 2) {1'b0}};
      fetch_addr_in_reg     <= {(NUM_TILES * LINE_ADDR_W) {1'b0}};
      done_valid_in_reg     <= {NUM_TILES{1'b0}};
      done_core_in_reg      <= {(NUM_TILES * 2) {1'b0}};
      done_exception_in_reg <= {NUM_TILES{1'b0}};
      done_data0_in_reg     <= {(NUM_TILES * 32) {1'b0}};
      done_data1_in_reg     <= {(NUM_TILES * 32) {1'b0}};
      dmactive_reg          <= 1'b0;
      deactivating_reg      <= 1'b0;
      ndmreset_reg          <= 1'b0;
      hasel_reg             <= 1'b0;
      hartsel_reg           <= 5'd0;
      hawindow_reg          <= {NUM_HARTS{1'b0}};
      haltreq_reg           <= {NUM_HARTS{1'b0}};
      reset_halt_reg        <= {NUM_HARTS{1'b0}};
      havereset_reg         <= {NUM_HARTS{1'b1}};
      resuming_reg          <= {NUM_HARTS{1'b0}};
      resumeack_reg         <= {NUM_HARTS{1'b0}};
      resume_pulse_reg      <= {NUM_HARTS{1'b0}};
      cache_inval_reg       <= 1'b0;
      sba_written_reg       <= 1'b0;
      seq_state_reg         <= SEQ_IDLE;
      seq_count_reg         <= 5'd0;
      stop_reg              <= 1'b0;
      hart_reset_reg        <= 1'b0;
    end else begin
      halted_in_reg         <= s_dbg_halted;
      running_in_reg        <= s_dbg_running;
      stopped_in_reg        <= s_dbg_stopped;
      resume_ack_in_reg     <= s_dbg_resume_ack;
      fetch_valid_in_reg    <= s_dbg_fetch_valid;
      fetch_core_in_reg     <= s_dbg_fetch_core;
      fetch_addr_in_reg     <= s_dbg_fetch_addr;
      done_valid_in_reg     <= s_dbg_done_valid;
      done_core_in_reg      <= s_dbg_done_core;
      done_exception_in_reg <= s_dbg_done_exception;
      done_data0_in_reg     <= s_dbg_done_data0;
      done_data1_in_reg     <= s_dbg_done_data1;

      // Control fields
      if (control_write && !dmactive_reg) begin
        dmactive_reg <= write_value[DMC_DMACTIVE];
      end else if (deactivate_done) begin
        dmactive_reg <= 1'b0;
      end
      deactivating_reg <= (deactivating_reg || deactivate_write) && !module_idle;
      if (clear) begin
        ndmreset_reg <= 1'b0;
        hasel_reg    <= 1'b0;
        hartsel_reg  <= 5'd0;
        hawindow_reg <= {NUM_HARTS{1'b0}};
      end else begin
        if (control_live) begin
          ndmreset_reg <= write_value[DMC_NDMRESET];
          hasel_reg    <= write_value[DMC_HASEL];
          hartsel_reg  <= write_value[DMC_HARTSEL_LSB+:5];
        end
        if (access_live && s_reg_write && hit_hawindow) begin
          hawindow_reg <= write_value[NUM_HARTS-1:0];
        end
      end

      // Harts
      haltreq_reg      <= haltreq_next;
      reset_halt_reg   <= reset_halt_next;
      havereset_reg    <= havereset_next;
      resuming_reg     <= resuming_next;
      resumeack_reg    <= resumeack_next;
      resume_pulse_reg <= resume_set;
      cache_inval_reg  <= cache_inval_next;
      sba_written_reg  <= sba_written_next;

      // Debug reset
      seq_state_reg    <= seq_state_next;
      seq_count_reg    <= seq_count_next;
      if (seq_start) begin
        stop_reg <= 1'b1;
      end else if (hold_done) begin
        stop_reg <= 1'b0;
      end
      if (all_stopped) begin
        hart_reset_reg <= 1'b1;
      end else if (hold_done) begin
        hart_reset_reg <= 1'b0;
      end
    end
  end

  // DMSTATUS
  wire any_nonexistent = hartsel_reg[4];
  wire all_nonexistent = any_nonexistent && (selected == {NUM_HARTS{1'b0}});

  wire [NUM_HARTS-1:0] unavailable_view = {NUM_HARTS{unavailable}};

  wire [31:0] dmstatus_value = {
    7'd0,
    unavailable,
    1'b0,
    1'b1,
    2'd0,
    all_of(havereset_reg, selected, any_nonexistent),
    any_of(havereset_reg, selected),
    all_of(resumeack_reg, selected, any_nonexistent),
    any_of(resumeack_reg, selected),
    all_nonexistent,
    any_nonexistent,
    all_of(unavailable_view, selected, any_nonexistent),
    any_of(unavailable_view, selected),
    all_of(running_view, selected, any_nonexistent),
    any_of(running_view, selected),
    all_of(halted_view, selected, any_nonexistent),
    any_of(halted_view, selected),
    1'b1,
    1'b0,
    1'b1,
    1'b0,
    DM_VERSION
  };

  wire [31:0] dmcontrol_value = {
    5'd0, hasel_reg, 5'd0, hartsel_reg, 10'd0, 4'd0, ndmreset_reg, dmactive_reg
  };

  // READ MUX
  assign s_reg_rdata = ({32{hit_dmcontrol}} & dmcontrol_value) |
      ({32{hit_dmstatus}} & dmstatus_value) | ({32{hit_hartinfo}} & HARTINFO_VALUE) |
      ({32{hit_hawindow}} & {16'd0, hawindow_reg}) | ({32{hit_haltsum0}} & {16'd0, halted_view}) |
      cmd_read_value | sba_read_value;

  // ABSTRACT COMMANDS
  tri_dbg_cmd #(
      .WINDOW_BASE(WINDOW_BASE)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .access_valid     (access_live),
      .access_write     (s_reg_write),
      .hit_data         (hit_data),
      .hit_progbuf      (hit_progbuf),
      .hit_abstractcs   (hit_abstractcs),
      .hit_command      (hit_command),
      .hit_abstractauto (hit_abstractauto),
      .access_index     (dmi_addr[2:0]),
      .write_value      (write_value),
      .read_value       (cmd_read_value),
      .hart_select      (hartsel_reg[3:0]),
      .hart_ready       (hart_ready),
      .abort_request    (deactivate_write),
      .stop_request     (stop_request),
      .hart_stopped     (hart_stopped),
      .busy             (cmd_busy),
      .hart             (cmd_hart),
      .fetch_valid      (fetch_valid_in_reg),
      .fetch_core       (fetch_core_in_reg),
      .fetch_addr       (fetch_addr_in_reg),
      .done_valid       (done_valid_in_reg),
      .done_core        (done_core_in_reg),
      .done_exception   (done_exception_in_reg),
      .done_data0       (done_data0_in_reg),
      .done_data1       (done_data1_in_reg),
      .m_dbg_cmd_start  (m_dbg_cmd_start),
      .m_dbg_cmd_abort  (m_dbg_cmd_abort),
      .m_dbg_cmd_core   (m_dbg_cmd_core),
      .m_dbg_cmd_data0  (m_dbg_cmd_data0),
      .m_dbg_cmd_data1  (m_dbg_cmd_data1),
      .m_dbg_fetch_valid(m_dbg_fetch_valid),
      .m_dbg_fetch_core (m_dbg_fetch_core),
      .m_dbg_fetch_err  (m_dbg_fetch_err),
      .m_dbg_fetch_data (m_dbg_fetch_data)
  );

  // SYSTEM BUS ACCESS
  tri_dbg_sba u_sba (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .access_valid  (access_live),
      .access_write  (s_reg_write),
      .hit_sbcs      (hit_sbcs),
      .hit_sbaddress (hit_sbaddress),
      .hit_sbdata    (hit_sbdata),
      .write_value   (write_value),
      .read_value    (sba_read_value),
      .busy          (sba_busy),
      .write_started (sba_write_started),
      .write_pending (sba_write_pending),
      .m_sba_ar_valid(m_sba_ar_valid),
      .m_sba_ar_ready(m_sba_ar_ready),
      .m_sba_ar_addr (m_sba_ar_addr),
      .m_sba_ar_size (m_sba_ar_size),
      .s_sba_r_valid (s_sba_r_valid),
      .s_sba_r_data  (s_sba_r_data),
      .s_sba_r_resp  (s_sba_r_resp),
      .m_sba_aw_valid(m_sba_aw_valid),
      .m_sba_aw_ready(m_sba_aw_ready),
      .m_sba_aw_addr (m_sba_aw_addr),
      .m_sba_aw_size (m_sba_aw_size),
      .m_sba_w_data  (m_sba_w_data),
      .m_sba_w_strb  (m_sba_w_strb),
      .s_sba_b_valid (s_sba_b_valid),
      .s_sba_b_resp  (s_sba_b_resp)
  );

  // OUTPUTS
  assign m_dbg_halt_req    = haltreq_reg;
  assign m_dbg_resume_req  = resume_pulse_reg;
  assign m_dbg_reset_halt  = reset_halt_reg;
  assign m_dbg_stop        = stop_reg;
  assign m_dbg_hart_reset  = hart_reset_reg;
  assign m_dbg_cache_inval = cache_inval_reg;

endmodule
