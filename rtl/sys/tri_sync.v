// Machine timer, software interrupts, event pulses and hardware barriers.
`include "tri_defs.vh"

module tri_sync (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_reg_valid,
    input  wire                        s_reg_write,
    input  wire [                 3:0] s_reg_be,
    input  wire [                31:0] s_reg_wdata,
    input  wire [`TRI_BLOCK_OFS_W-3:0] s_reg_addr,
    input  wire [      `TRI_SRC_W-1:0] s_reg_src,
    output reg  [                31:0] s_reg_rdata,
    output wire [                63:0] mtime,
    output wire [  `TRI_NUM_HARTS-1:0] irq_software,
    output wire [  `TRI_NUM_HARTS-1:0] irq_timer,
    output wire [  `TRI_NUM_HARTS-1:0] event_pulse
);

  localparam NUM_HARTS = `TRI_NUM_HARTS;
  localparam NUM_BARRIERS = 8;
  localparam ADDR_W = `TRI_BLOCK_OFS_W - 2;
  localparam GEN_W = 16;

  // REGISTER WORD OFFSETS
  localparam [ADDR_W-1:0] WORD_MTIME_LO = 10'h000;
  localparam [ADDR_W-1:0] WORD_MTIME_HI = 10'h001;
  localparam [ADDR_W-1:0] WORD_EVENT_SEND = 10'h004;
  localparam [ADDR_W-1:0] WORD_MSIP = 10'h040;
  localparam [ADDR_W-1:0] WORD_MTIMECMP = 10'h080;
  localparam [ADDR_W-1:0] WORD_BARRIER = 10'h100;
  localparam BAR_FIELD_MASK = 2'd0;
  localparam BAR_FIELD_ARRIVE = 2'd1;
  localparam BAR_FIELD_STATUS = 2'd2;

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

  // ACCESS DECODE
  wire do_write = s_reg_valid && s_reg_write;
  wire [31:0] write_value = merge_bytes(s_reg_rdata, s_reg_wdata, s_reg_be);

  wire hit_mtime_lo = (s_reg_addr == WORD_MTIME_LO);
  wire hit_mtime_hi = (s_reg_addr == WORD_MTIME_HI);
  wire hit_event_send = (s_reg_addr == WORD_EVENT_SEND);
  wire hit_msip = (s_reg_addr[ADDR_W-1:4] == WORD_MSIP[ADDR_W-1:4]);
  wire hit_mtimecmp = (s_reg_addr[ADDR_W-1:5] == WORD_MTIMECMP[ADDR_W-1:5]);
  wire hit_barrier = (s_reg_addr[ADDR_W-1:5] == WORD_BARRIER[ADDR_W-1:5]);
  wire [3:0] msip_hart = s_reg_addr[3:0];
  wire [3:0] mtimecmp_hart = s_reg_addr[4:1];
  wire mtimecmp_high = s_reg_addr[0];
  wire [2:0] barrier_index = s_reg_addr[4:2];
  wire [1:0] barrier_field = s_reg_addr[1:0];

  // An arrival counts only from a hart's scalar port.
  wire src_is_hart = (s_reg_src[`TRI_SRC_W-1:`TRI_HART_W] == 0);
  wire [`TRI_HART_W-1:0] src_hart = s_reg_src[`TRI_HART_W-1:0];

  // STATE
  reg [63:0] mtime_reg;
  reg [63:0] mtime_next;
  reg [NUM_HARTS-1:0] msip_reg;
  reg [NUM_HARTS-1:0] msip_next;
  reg [63:0] mtimecmp_reg[0:NUM_HARTS-1];
  reg [63:0] mtimecmp_next[0:NUM_HARTS-1];
  reg [NUM_HARTS-1:0] irq_timer_reg;
  reg [NUM_HARTS-1:0] irq_timer_next;
  reg [NUM_HARTS-1:0] event_pulse_reg;
  reg [NUM_HARTS-1:0] event_pulse_next;
  reg [NUM_HARTS-1:0] bar_mask_reg[0:NUM_BARRIERS-1];
  reg [NUM_HARTS-1:0] bar_mask_next[0:NUM_BARRIERS-1];
  reg [NUM_HARTS-1:0] bar_arrived_reg[0:NUM_BARRIERS-1];
  reg [NUM_HARTS-1:0] bar_arrived_next[0:NUM_BARRIERS-1];
  reg [GEN_W-1:0] bar_gen_reg[0:NUM_BARRIERS-1];
  reg [GEN_W-1:0] bar_gen_next[0:NUM_BARRIERS-1];

  // TIMER
  always @(*) begin
    mtime_next = mtime_reg + 64'd1;
    if (do_write && hit_mtime_lo) begin
      mtime_next = {mtime_reg[63:32], write_value};
    end else if (do_write && hit_mtime_hi) begin
      mtime_next = {write_value, mtime_reg[31:0]};
    end
  end

  // SOFTWARE INTERRUPTS AND COMPARATORS
  integer h;
  always @(*) begin
    msip_next = msip_reg;
    if (do_write && hit_msip) begin
      msip_next[msip_hart] = write_value[0];
    end

    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      mtimecmp_next[h]  = mtimecmp_reg[h];
      irq_timer_next[h] = (mtime_reg >= mtimecmp_reg[h]);
    end
    if (do_write && hit_mtimecmp) begin
      if (mtimecmp_high) begin
        mtimecmp_next[mtimecmp_hart][63:32] = write_value;
      end else begin
        mtimecmp_next[mtimecmp_hart][31:0] = write_value;
      end
    end
  end

  // BARRIERS AND EVENTS
  // One access per cycle reaches this block, so at most one barrier
  // changes in a cycle and arrivals never meet inside it.
  integer b;
  reg [NUM_HARTS-1:0] arrive_bit;
  reg [NUM_HARTS-1:0] arrived_after;
  reg [NUM_HARTS-1:0] barrier_release;
  always @(*) begin
    arrive_bit = {NUM_HARTS{1'b0}};
    arrive_bit[src_hart] = src_is_hart;
    arrived_after = bar_arrived_reg[barrier_index] | (arrive_bit & bar_mask_reg[barrier_index]);
    barrier_release = {NUM_HARTS{1'b0}};

    for (b = 0; b < NUM_BARRIERS; b = b + 1) begin
      bar_mask_next[b]    = bar_mask_reg[b];
      bar_arrived_next[b] = bar_arrived_reg[b];
      bar_gen_next[b]     = bar_gen_reg[b];
    end

    if (do_write && hit_barrier) begin
      case (barrier_field)
        BAR_FIELD_MASK: begin
          bar_mask_next[barrier_index] = write_value[NUM_HARTS-1:0];
          bar_arrived_next[barrier_index] = {NUM_HARTS{1'b0}};
        end
        BAR_FIELD_ARRIVE: begin
          if (bar_mask_reg[barrier_index] != 0 && arrived_after == bar_mask_reg[barrier_index]) begin
            bar_arrived_next[barrier_index] = {NUM_HARTS{1'b0}};
            bar_gen_next[barrier_index] = bar_gen_reg[barrier_index] + 1'b1;
            barrier_release = bar_mask_reg[barrier_index];
          end else begin
            bar_arrived_next[barrier_index] = arrived_after;
          end
        end
        default: begin
        end
      endcase
    end

    event_pulse_next = barrier_release;
    if (do_write && hit_event_send) begin
      event_pulse_next = event_pulse_next | write_value[NUM_HARTS-1:0];
    end
  end

  // READ MUX
  always @(*) begin
    s_reg_rdata = 32'd0;
    if (hit_mtime_lo) begin
      s_reg_rdata = mtime_reg[31:0];
    end else if (hit_mtime_hi) begin
      s_reg_rdata = mtime_reg[63:32];
    end else if (hit_msip) begin
      s_reg_rdata = {31'd0, msip_reg[msip_hart]};
    end else if (hit_mtimecmp) begin
      s_reg_rdata = mtimecmp_high ? mtimecmp_reg[mtimecmp_hart][63:32] :
          mtimecmp_reg[mtimecmp_hart][31:0];
    end else if (hit_barrier) begin
      case (barrier_field)
        BAR_FIELD_MASK: s_reg_rdata = {16'd0, bar_mask_reg[barrier_index]};
        BAR_FIELD_STATUS:
        s_reg_rdata = {bar_gen_reg[barrier_index], bar_arrived_reg[barrier_index]};
        default: s_reg_rdata = 32'd0;
      endcase
    end
  end

  // REGISTERS
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      mtime_reg       <= 64'd0;
      msip_reg        <= {NUM_HARTS{1'b0}};
      irq_timer_reg   <= {NUM_HARTS{1'b0}};
      event_pulse_reg <= {NUM_HARTS{1'b0}};
      for (r = 0; r < NUM_HARTS; r = r + 1) begin
        mtimecmp_reg[r] <= {64{1'b1}};
      end
      for (r = 0; r < NUM_BARRIERS; r = r + 1) begin
        bar_mask_reg[r]    <= {NUM_HARTS{1'b0}};
        bar_arrived_reg[r] <= {NUM_HARTS{1'b0}};
        bar_gen_reg[r]     <= {GEN_W{1'b0}};
      end
    end else begin
      mtime_reg       <= mtime_next;
      msip_reg        <= msip_next;
      irq_timer_reg   <= irq_timer_next;
      event_pulse_reg <= event_pulse_next;
      for (r = 0; r < NUM_HARTS; r = r + 1) begin
        mtimecmp_reg[r] <= mtimecmp_next[r];
      end
      for (r = 0; r < NUM_BARRIERS; r = r + 1) begin
        bar_mask_reg[r]    <= bar_mask_next[r];
        bar_arrived_reg[r] <= bar_arrived_next[r];
        bar_gen_reg[r]     <= bar_gen_next[r];
      end
    end
  end

  assign mtime        = mtime_reg;
  assign irq_software = msip_reg;
  assign irq_timer    = irq_timer_reg;
  assign event_pulse  = event_pulse_reg;

endmodule
