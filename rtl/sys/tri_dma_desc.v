// DMA descriptor slots of one channel: reads ahead, checks in chain order and the prefetch wait.
`include "tri_defs.vh"

module tri_dma_desc #(
    parameter [31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter        FIELDS_W    = 191                        // fixed, see SLOT FIELDS
) (
    input wire        clk,
    input wire        rst_n,
    input wire        active,       // chain running
    input wire        start,
    input wire [13:0] start_ptr,
    input wire        stop,         // error or abort
    input wire        stop_read,    // begin no read
    input wire        release_head, // oldest slot done or discarded

    // DESCRIPTOR READS
    output wire         read_valid,
    output wire [ 15:0] read_quad,   // window offset bits [19:4]
    output wire [  3:0] read_words,
    input  wire         read_taken,
    input  wire         quad_valid,
    input  wire [127:0] quad_data,
    input  wire         quad_err,

    // SLOTS
    output wire [           1:0] head,
    output wire [           1:0] count,
    output wire                  busy,         // a read or a check under way
    output wire [           2:0] slot_ready,   // checked, to be transferred
    output wire [           2:0] slot_failed,  // not transferred, slot_code says why
    output wire [       3*8-1:0] slot_code,
    output wire [3*FIELDS_W-1:0] slot_fields
);

  localparam NUM_SLOTS = 3;

  // SLOT STATES
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_CHECK = 3'd2;
  localparam [2:0] ST_READY = 3'd3;
  localparam [2:0] ST_FAILED = 3'd4;

  // STATUS CODES
  localparam [7:0] CODE_NONE = 8'h00;
  localparam [7:0] CODE_SPM_ERR = 8'h06;
  localparam [7:0] CODE_BAD_DESC = 8'h07;
  localparam [7:0] CODE_ABORTED = 8'h08;

  // CHECK SEQUENCE
  localparam [4:0] CHECK_MULTIPLY_END = 5'd16;
  localparam [4:0] CHECK_SUM = 5'd17;
  localparam [4:0] CHECK_RANGE = 5'd18;
  localparam [4:0] CHECK_DECIDE = 5'd19;
  localparam [48:0] SPM_LAST = 49'h7_FFFF;

  // SLOT RING
  function automatic [1:0] ring_next;
    input [1:0] slot;
    ring_next = (slot == 2'd2) ? 2'd0 : slot + 2'd1;
  endfunction

  function automatic [1:0] ring_prev;
    input [1:0] slot;
    ring_prev = (slot == 2'd0) ? 2'd2 : slot - 2'd1;
  endfunction

  // SLOT FIELDS
  reg [2:0] state_reg[0:NUM_SLOTS-1];
  reg [31:0] src_reg[0:NUM_SLOTS-1];
  reg [31:0] dst_reg[0:NUM_SLOTS-1];
  reg [31:0] size_reg[0:NUM_SLOTS-1];
  reg [31:0] src_stride_reg[0:NUM_SLOTS-1];
  reg [31:0] dst_stride_reg[0:NUM_SLOTS-1];
  reg dir_reg[0:NUM_SLOTS-1];
  reg irq_reg[0:NUM_SLOTS-1];
  reg link_reg[0:NUM_SLOTS-1];
  reg next_bad_reg[0:NUM_SLOTS-1];
  reg [13:0] next_ptr_reg[0:NUM_SLOTS-1];
  reg [13:0] addr_reg[0:NUM_SLOTS-1];
  reg fetch_err_reg[0:NUM_SLOTS-1];
  reg [7:0] code_reg[0:NUM_SLOTS-1];
  reg [13:0] span_low_reg[0:NUM_SLOTS-1];  // DIR 0 destination span, 32-byte units
  reg [13:0] span_high_reg[0:NUM_SLOTS-1];

  reg [1:0] head_reg;
  reg [1:0] tail_reg;
  reg [1:0] count_reg;

  // READ SEQUENCE
  reg want_reg;  // a descriptor is to be read at want_ptr_reg
  reg [13:0] want_ptr_reg;
  reg reading_reg;
  reg [1:0] read_slot_reg;
  reg [1:0] read_issued_reg;
  reg read_got_reg;

  // PREFETCH WAIT
  // The next descriptor waits for the status of a slot still under way when
  // that slot's destination span covers it or when it is that slot.
  wire [1:0] newest = ring_prev(tail_reg);
  wire [1:0] older = ring_prev(newest);

  function automatic hazard;
    input [13:0] ptr;
    input dir;
    input [13:0] low;
    input [13:0] high;
    input [13:0] addr;
    hazard = (!dir && (ptr >= low) && (ptr <= high)) || (ptr == addr);
  endfunction

  wire newest_hazard = (count_reg != 2'd0) && hazard(
      want_ptr_reg, dir_reg[newest], span_low_reg[newest], span_high_reg[newest], addr_reg[newest]
  );
  wire older_hazard = (count_reg[1]) && hazard(
      want_ptr_reg, dir_reg[older], span_low_reg[older], span_high_reg[older], addr_reg[older]
  );

  wire begin_read = active && want_reg && !reading_reg && !stop_read &&
                    (count_reg != 2'd3) && !newest_hazard && !older_hazard;

  // CHECKER
  reg check_busy_reg;
  reg [1:0] check_slot_reg;
  reg [4:0] check_step_reg;
  reg [47:0] multiplicand_reg;
  reg [15:0] multiplier_reg;
  reg [47:0] product_reg;
  reg [48:0] first_reg;
  reg [48:0] last_reg;
  reg range_bad_reg;

  wire [1:0] cs = check_slot_reg;
  wire check_dir = dir_reg[cs];
  wire [15:0] check_row_bytes = size_reg[cs][15:0];
  wire [15:0] check_rows = size_reg[cs][31:16];
  wire [15:0] check_row_bytes_m1 = check_row_bytes - 16'd1;
  wire [31:0] spm_addr = check_dir ? src_reg[cs] : dst_reg[cs];
  wire [31:0] spm_stride = check_dir ? src_stride_reg[cs] : dst_stride_reg[cs];

  wire [48:0] window_base_wide = {17'd0, WINDOW_BASE};
  wire [48:0] spm_offset = {17'd0, spm_addr} - window_base_wide;
  wire [48:0] low_start = ($signed(first_reg) < $signed(last_reg)) ? first_reg : last_reg;
  wire [48:0] high_start = ($signed(first_reg) < $signed(last_reg)) ? last_reg : first_reg;
  wire [48:0] high_end = high_start + {33'd0, check_row_bytes_m1};
  wire range_bad = low_start[48] || ($signed(high_end) > $signed(SPM_LAST));
  wire fields_bad = (check_row_bytes == 16'd0) || (check_rows == 16'd0) || next_bad_reg[cs];
  wire check_start = !check_busy_reg && (state_reg[cs] == ST_CHECK);
  wire check_done = check_busy_reg && (check_step_reg == CHECK_DECIDE);

  // SEQUENCE
  wire [31:0] next_word = quad_data[95:64];
  wire [1:0] count_next = count_reg + {1'b0, begin_read} - {1'b0, release_head};
  integer s;

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      head_reg        <= 2'd0;
      tail_reg        <= 2'd0;
      count_reg       <= 2'd0;
      want_reg        <= 1'b0;
      want_ptr_reg    <= 14'd0;
      reading_reg     <= 1'b0;
      read_slot_reg   <= 2'd0;
      read_issued_reg <= 2'd0;
      read_got_reg    <= 1'b0;
      check_busy_reg  <= 1'b0;
      check_slot_reg  <= 2'd0;
      check_step_reg  <= 5'd0;
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        state_reg[s] <= ST_FREE;
      end
      if (rst_n && start) begin
        want_reg     <= 1'b1;
        want_ptr_reg <= start_ptr;
      end
    end else begin
      count_reg <= count_next;

      // Release of the oldest slot
      if (release_head) begin
        state_reg[head_reg] <= ST_FREE;
        head_reg            <= ring_next(head_reg);
      end

      // Read of the next descriptor
      if (begin_read) begin
        want_reg                <= 1'b0;
        reading_reg             <= 1'b1;
        read_slot_reg           <= tail_reg;
        read_issued_reg         <= 2'd0;
        read_got_reg            <= 1'b0;
        tail_reg                <= ring_next(tail_reg);
        state_reg[tail_reg]     <= ST_READ;
        addr_reg[tail_reg]      <= want_ptr_reg;
        fetch_err_reg[tail_reg] <= 1'b0;
        code_reg[tail_reg]      <= CODE_NONE;
      end
      if (read_taken) begin
        read_issued_reg <= read_issued_reg + 2'd1;
      end
      if (quad_valid) begin
        read_got_reg <= 1'b1;
        fetch_err_reg[read_slot_reg] <= fetch_err_reg[read_slot_reg] | quad_err;
        if (read_got_reg) begin
          dst_stride_reg[read_slot_reg] <= quad_data[31:0];
          dir_reg[read_slot_reg] <= quad_data[32];
          irq_reg[read_slot_reg] <= quad_data[33];
          link_reg[read_slot_reg] <= next_word[0];
          next_ptr_reg[read_slot_reg] <= next_word[18:5];
          next_bad_reg[read_slot_reg]   <= next_word[0] && ((next_word[31:19] != 13'd0) ||
                                                            (next_word[4:1] != 4'd0));
          reading_reg <= 1'b0;
          state_reg[read_slot_reg] <= ST_CHECK;
        end else begin
          src_reg[read_slot_reg]        <= quad_data[31:0];
          dst_reg[read_slot_reg]        <= quad_data[63:32];
          size_reg[read_slot_reg]       <= quad_data[95:64];
          src_stride_reg[read_slot_reg] <= quad_data[127:96];
        end
      end

      // Check, one slot at a time in chain order
      if (check_start) begin
        check_busy_reg <= 1'b1;
        check_step_reg <= 5'd0;
      end
      if (check_busy_reg) begin
        check_step_reg <= check_step_reg + 5'd1;
        if (check_step_reg == 5'd0) begin
          multiplicand_reg <= {{16{spm_stride[31]}}, spm_stride};
          multiplier_reg   <= check_rows - 16'd1;
          product_reg      <= 48'd0;
        end else if (check_step_reg <= CHECK_MULTIPLY_END) begin
          if (multiplier_reg[0]) begin
            product_reg <= product_reg + multiplicand_reg;
          end
          multiplicand_reg <= {multiplicand_reg[46:0], 1'b0};
          multiplier_reg   <= {1'b0, multiplier_reg[15:1]};
        end else if (check_step_reg == CHECK_SUM) begin
          first_reg <= spm_offset;
          last_reg  <= spm_offset + {product_reg[47], product_reg};
        end else if (check_step_reg == CHECK_RANGE) begin
          range_bad_reg     <= range_bad;
          span_low_reg[cs]  <= low_start[18:5];
          span_high_reg[cs] <= high_end[18:5];
        end
      end
      if (check_done) begin
        check_busy_reg <= 1'b0;
        check_slot_reg <= ring_next(cs);
        if (fetch_err_reg[cs]) begin
          state_reg[cs] <= ST_FAILED;
          code_reg[cs]  <= CODE_SPM_ERR;
        end else if (stop) begin
          state_reg[cs] <= ST_FAILED;
          code_reg[cs]  <= CODE_ABORTED;
        end else if (fields_bad || range_bad_reg) begin
          state_reg[cs] <= ST_FAILED;
          code_reg[cs]  <= CODE_BAD_DESC;
        end else begin
          state_reg[cs] <= ST_READY;
          if (link_reg[cs]) begin
            want_reg     <= 1'b1;
            want_ptr_reg <= next_ptr_reg[cs];
          end
        end
      end
    end
  end

  // OUTPUTS
  assign read_valid = reading_reg && (read_issued_reg != 2'd2);
  assign read_quad = {1'b0, addr_reg[read_slot_reg], read_issued_reg[0]};
  assign read_words = read_issued_reg[0] ? 4'b0111 : 4'b1111;
  assign head = head_reg;
  assign count = count_reg;
  assign busy       = reading_reg || check_busy_reg || (state_reg[cs] == ST_CHECK) ||
                      (want_reg && (count_reg == 2'd0) && !stop_read);

  genvar g;
  generate
    for (g = 0; g < NUM_SLOTS; g = g + 1) begin : gen_slot
      assign slot_ready[g] = (state_reg[g] == ST_READY);
      assign slot_failed[g] = (state_reg[g] == ST_FAILED);
      assign slot_code[g*8+:8] = code_reg[g];
      assign slot_fields[g*FIELDS_W+:FIELDS_W] = {
        addr_reg[g],
        next_ptr_reg[g],
        link_reg[g],
        irq_reg[g],
        dir_reg[g],
        dst_stride_reg[g],
        src_stride_reg[g],
        size_reg[g],
        dst_reg[g],
        src_reg[g]
      };
    end
  endgenerate

  wire unused_bits = &{1'b0, low_start[47:19], low_start[4:0], high_end[48:19], high_end[4:0],
                       quad_data[127:96] & 32'd0, quad_data[63:34]};

endmodule
