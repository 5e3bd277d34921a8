// DMA row walker: steps through the 16-byte beats of every row of a descriptor.
module tri_dma_walk (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        load,
    input  wire        clear,
    input  wire [31:0] start_addr,
    input  wire [31:0] stride,
    input  wire [15:0] row_bytes_m1,
    input  wire [15:0] rows_m1,
    input  wire [ 3:0] aux_start,
    input  wire [ 3:0] aux_stride,
    input  wire        step,
    input  wire        step_burst,    // consume burst_beats beats instead of one
    output wire        valid,
    output wire        done,
    output wire [27:0] beat,          // address bits [31:4]
    output wire [ 4:0] burst_beats,   // 1 to 16, never past a 256-byte boundary
    output wire        first,
    output wire        last,
    output wire [ 3:0] first_byte,
    output wire [ 3:0] last_byte,
    output wire [ 3:0] aux
);

  localparam BEAT_W = 28;
  localparam [4:0] BURST_MAX = 5'd16;

  // ROW STATE
  reg               in_row_reg;
  reg  [      31:0] row_start_reg;
  reg  [      31:0] row_end_reg;  // address of the last byte
  reg  [BEAT_W-1:0] beat_reg;
  reg  [      16:0] rows_left_reg;  // rows not yet entered
  reg  [       3:0] aux_reg;

  // NEXT ROW PIPELINE
  // The next row's start is added once per row and its end one cycle later,
  // so a row change needs the end to have settled for a cycle.
  reg  [      31:0] next_start_reg;
  reg  [      31:0] next_end_reg;
  reg               settled_reg;
  reg  [       3:0] next_aux_reg;

  // BURST LENGTH
  wire              same_block = (row_end_reg[31:8] == beat_reg[BEAT_W-1:4]);
  wire [       4:0] to_boundary = BURST_MAX - {1'b0, beat_reg[3:0]};
  wire [       4:0] to_row_end = {1'b0, row_end_reg[7:4]} - {1'b0, beat_reg[3:0]} + 5'd1;
  wire              beat_is_last = (beat_reg == row_end_reg[31:4]);

  assign burst_beats = same_block ? to_row_end : to_boundary;

  wire row_finish = in_row_reg && step && (step_burst ? same_block : beat_is_last);
  wire rows_remain = (rows_left_reg != 17'd0);
  wire enter_row = settled_reg && rows_remain && (!in_row_reg || row_finish);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_row_reg     <= 1'b0;
      row_start_reg  <= 32'd0;
      row_end_reg    <= 32'd0;
      beat_reg       <= {BEAT_W{1'b0}};
      rows_left_reg  <= 17'd0;
      aux_reg        <= 4'd0;
      next_start_reg <= 32'd0;
      next_end_reg   <= 32'd0;
      settled_reg    <= 1'b0;
      next_aux_reg   <= 4'd0;
    end else if (load) begin
      in_row_reg     <= 1'b0;
      rows_left_reg  <= {1'b0, rows_m1} + 17'd1;
      next_start_reg <= start_addr;
      next_aux_reg   <= aux_start;
      settled_reg    <= 1'b0;
    end else begin
      next_end_reg <= next_start_reg + {16'd0, row_bytes_m1};
      settled_reg  <= !enter_row;

      if (enter_row) begin
        in_row_reg     <= 1'b1;
        row_start_reg  <= next_start_reg;
        row_end_reg    <= next_end_reg;
        beat_reg       <= next_start_reg[31:4];
        rows_left_reg  <= rows_left_reg - 17'd1;
        aux_reg        <= next_aux_reg;
        next_start_reg <= next_start_reg + stride;
        next_aux_reg   <= next_aux_reg + aux_stride;
      end else if (row_finish) begin
        in_row_reg <= 1'b0;
      end else if (in_row_reg && step) begin
        beat_reg <= beat_reg + (step_burst ? {{(BEAT_W - 5) {1'b0}}, burst_beats} :
                                             {{(BEAT_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

  assign valid      = in_row_reg;
  assign done       = !in_row_reg && !rows_remain;
  assign beat       = beat_reg;
  assign first      = (beat_reg == row_start_reg[31:4]);
  assign last       = beat_is_last;
  assign first_byte = row_start_reg[3:0];
  assign last_byte  = row_end_reg[3:0];
  assign aux        = aux_reg;

endmodule
