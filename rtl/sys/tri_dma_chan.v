// One DMA channel: descriptor sequencer, checks, walkers, staging and scratchpad requests.
`include "tri_defs.vh"

module tri_dma_chan #(
    parameter [          31:0] WINDOW_BASE = `TRI_WINDOW_BASE_DEFAULT,
    parameter [`TRI_SRC_W-1:0] SOURCE      = `TRI_SRC_DMA0
) (
    input  wire                                      clk,
    input  wire                                      rst_n,

    // CONTROL
    input  wire                                      start,
    input  wire                                      abort,
    input  wire [                              13:0] desc_ptr,      // offset bits [18:5]
    output wire                                      busy,
    output wire                                      aborting,
    output wire [                               7:0] code,
    output wire [                              13:0] cur_desc,
    output wire                                      done_pulse,
    output wire                                      error_pulse,
    input  wire [`TRI_NUM_REGIONS*`TRI_REGION_W-1:0] region_cfg,

    // AXI READ
    output wire                                      m_ar_valid,
    input  wire                                      m_ar_ready,
    input  wire                                      ar_hold,       // AR presented, not yet taken
    output wire [                              31:0] m_ar_addr,
    output wire [                               7:0] m_ar_len,
    input  wire                                      s_r_valid,
    input  wire [                             127:0] s_r_data,
    input  wire                                      s_r_err,
    input  wire                                      s_r_decerr,

    // AXI WRITE
    output wire                                      m_aw_valid,
    input  wire                                      m_aw_ready,
    input  wire                                      aw_hold,
    output wire [                              31:0] m_aw_addr,
    output wire [                               7:0] m_aw_len,
    output wire                                      m_w_valid,
    input  wire                                      m_w_ready,
    output wire [                             127:0] m_w_data,
    output wire [                              15:0] m_w_strb,
    output wire                                      draining,
    input  wire                                      s_b_valid,
    input  wire                                      s_b_err,
    input  wire                                      s_b_decerr,

    // SCRATCHPAD
    output wire                                      m_quad_valid,
    input  wire                                      m_quad_ready,
    output wire [                               1:0] m_quad_tile,
    output wire [                               3:0] m_quad_lane_valid,
    output wire [                  4*`TRI_REQ_W-1:0] m_quad_req,
    input  wire [                `TRI_NUM_BANKS-1:0] s_sys_rsp_valid,
    input  wire [     `TRI_NUM_BANKS*`TRI_RSP_W-1:0] s_sys_rsp
);

  localparam REQ_W = `TRI_REQ_W;
  localparam STAGE_DEPTH = 128;
  localparam STAGE_ADDR_W = 7;

  // STATES
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_FETCH = 3'd1;
  localparam [STATE_W-1:0] S_CHECK = 3'd2;
  localparam [STATE_W-1:0] S_XFER = 3'd3;
  localparam [STATE_W-1:0] S_STATUS = 3'd4;
  localparam [STATE_W-1:0] S_STATUS_WAIT = 3'd5;

  // STATUS CODES
  localparam [7:0] CODE_NONE = 8'h00;
  localparam [7:0] CODE_OK = 8'h01;
  localparam [7:0] CODE_RD_SLVERR = 8'h02;
  localparam [7:0] CODE_RD_DECERR = 8'h03;
  localparam [7:0] CODE_WR_SLVERR = 8'h04;
  localparam [7:0] CODE_WR_DECERR = 8'h05;
  localparam [7:0] CODE_SPM_ERR = 8'h06;
  localparam [7:0] CODE_BAD_DESC = 8'h07;
  localparam [7:0] CODE_ABORTED = 8'h08;

  // STAGING ERROR KINDS
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_SLVERR = 2'd1;
  localparam [1:0] KIND_DECERR = 2'd2;
  localparam [1:0] KIND_SPM = 2'd3;

  // CHECK SEQUENCE
  localparam [4:0] CHECK_MULTIPLY_END = 5'd16;
  localparam [4:0] CHECK_SUM = 5'd17;
  localparam [4:0] CHECK_RANGE = 5'd18;
  localparam [4:0] CHECK_DECIDE = 5'd19;
  localparam [48:0] SPM_LAST = 49'h7_FFFF;


  reg  [STATE_W-1:0] state_reg;
  reg  [       13:0] cur_desc_reg;
  reg  [        7:0] code_reg;  // code of the current descriptor, NONE while it runs
  reg  [        7:0] last_code_reg;
  reg                abort_reg;

  // DESCRIPTOR FIELDS
  reg  [       31:0] desc_src_reg;
  reg  [       31:0] desc_dst_reg;
  reg  [       31:0] desc_size_reg;
  reg  [       31:0] desc_src_stride_reg;
  reg  [       31:0] desc_dst_stride_reg;
  reg  [       31:0] desc_ctrl_reg;
  reg  [       31:0] desc_next_reg;
  reg                fetch_err_reg;
  reg  [        1:0] fetch_issued_reg;
  reg  [        1:0] fetch_got_reg;
  reg                status_issued_reg;

  wire               dir_from_spm = desc_ctrl_reg[0];
  wire               desc_irq = desc_ctrl_reg[1];
  wire               next_link = desc_next_reg[0];
  wire [       15:0] row_bytes = desc_size_reg[15:0];
  wire [       15:0] rows = desc_size_reg[31:16];
  wire [       15:0] row_bytes_m1 = row_bytes - 16'd1;
  wire [       15:0] rows_m1 = rows - 16'd1;
  wire [       31:0] spm_addr = dir_from_spm ? desc_src_reg : desc_dst_reg;
  wire [       31:0] spm_stride = dir_from_spm ? desc_src_stride_reg : desc_dst_stride_reg;

  // IN-FLIGHT COUNTS
  reg  [        9:0] writes_out_reg;
  reg  [        3:0] bursts_out_reg;
  reg                stop_reg;  // error or abort, issue nothing new

  // WALKERS
  wire               walk_load;
  wire               walk_clear = (state_reg == S_IDLE);

  wire               src_valid;
  wire               src_done;
  wire [       27:0] src_beat;
  wire [        4:0] src_burst;
  wire               src_first;
  wire               src_last;
  wire [        3:0] src_first_byte;
  wire [        3:0] src_last_byte;
  wire               src_step;
  wire [        3:0] unused_src_aux;

  wire               dst_valid;
  wire               dst_done;
  wire [       27:0] dst_beat;
  wire               dst_first;
  wire               dst_last;
  wire [        3:0] dst_first_byte;
  wire [        3:0] dst_last_byte;
  wire [        3:0] dst_aux;
  wire               dst_step;
  wire [        4:0] unused_dst_burst;

  wire               aw_valid;
  wire               aw_done;
  wire [       27:0] aw_beat;
  wire [        4:0] aw_burst;
  wire               aw_step;
  wire               unused_aw_first;
  wire               unused_aw_last;
  wire [        3:0] unused_aw_first_byte;
  wire [        3:0] unused_aw_last_byte;
  wire [        3:0] unused_aw_aux;

  tri_dma_walk u_src_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (walk_load),
      .clear       (walk_clear),
      .start_addr  (desc_src_reg),
      .stride      (desc_src_stride_reg),
      .row_bytes_m1(row_bytes_m1),
      .rows_m1     (rows_m1),
      .aux_start   (4'd0),
      .aux_stride  (4'd0),
      .step        (src_step),
      .step_burst  (!dir_from_spm),
      .valid       (src_valid),
      .done        (src_done),
      .beat        (src_beat),
      .burst_beats (src_burst),
      .first       (src_first),
      .last        (src_last),
      .first_byte  (src_first_byte),
      .last_byte   (src_last_byte),
      .aux         (unused_src_aux)
  );

  tri_dma_walk u_dst_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (walk_load),
      .clear       (walk_clear),
      .start_addr  (desc_dst_reg),
      .stride      (desc_dst_stride_reg),
      .row_bytes_m1(row_bytes_m1),
      .rows_m1     (rows_m1),
      .aux_start   (desc_src_reg[3:0]),
      .aux_stride  (desc_src_stride_reg[3:0]),
      .step        (dst_step),
      .step_burst  (1'b0),
      .valid       (dst_valid),
      .done        (dst_done),
      .beat        (dst_beat),
      .burst_beats (unused_dst_burst),
      .first       (dst_first),
      .last        (dst_last),
      .first_byte  (dst_first_byte),
      .last_byte   (dst_last_byte),
      .aux         (dst_aux)
  );

  tri_dma_walk u_aw_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (walk_load && dir_from_spm),
      .clear       (walk_clear),
      .start_addr  (desc_dst_reg),
      .stride      (desc_dst_stride_reg),
      .row_bytes_m1(row_bytes_m1),
      .rows_m1     (rows_m1),
      .aux_start   (4'd0),
      .aux_stride  (4'd0),
      .step        (aw_step),
      .step_burst  (1'b1),
      .valid       (aw_valid),
      .done        (aw_done),
      .beat        (aw_beat),
      .burst_beats (aw_burst),
      .first       (unused_aw_first),
      .last        (unused_aw_last),
      .first_byte  (unused_aw_first_byte),
      .last_byte   (unused_aw_last_byte),
      .aux         (unused_aw_aux)
  );

  // RESPONSES
  wire                      rsp_issue;
  wire [               2:0] rsp_issue_group;
  wire [               3:0] rsp_issue_lanes;
  wire [               1:0] rsp_issue_swap;
  wire [               7:0] group_busy;
  wire                      reads_idle;
  wire                      rsp_quad_valid;
  wire [             127:0] rsp_quad_data;
  wire                      rsp_quad_err;
  wire                      rsp_quad_desc;
  wire [               5:0] ack_count;
  wire                      ack_err;
  wire                      ack_idle;

  tri_dma_rsp #(
      .SOURCE(SOURCE)
  ) u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue          (rsp_issue),
      .issue_group    (rsp_issue_group),
      .issue_lanes    (rsp_issue_lanes),
      .issue_swap     (rsp_issue_swap),
      .issue_desc     (state_reg == S_FETCH),
      .group_busy     (group_busy),
      .reads_idle     (reads_idle),
      .s_sys_rsp_valid(s_sys_rsp_valid),
      .s_sys_rsp      (s_sys_rsp),
      .m_quad_valid   (rsp_quad_valid),
      .m_quad_data    (rsp_quad_data),
      .m_quad_err     (rsp_quad_err),
      .m_quad_desc    (rsp_quad_desc),
      .ack_count      (ack_count),
      .ack_err        (ack_err),
      .ack_idle       (ack_idle)
  );

  // STAGING BUFFER
  wire         in_xfer = (state_reg == S_XFER);
  wire         stage_drain = in_xfer && stop_reg;
  wire         stage_discard;
  wire         stage_reserve;
  wire [  4:0] stage_reserve_beats;
  wire [STAGE_ADDR_W:0] stage_space;
  wire         stage_empty;
  wire         stage_push;
  wire [127:0] stage_push_data;
  wire [  1:0] stage_push_err;
  wire         stage_error;
  wire [  1:0] stage_error_kind;
  wire         stage_out_valid;
  wire         stage_out_ready;
  wire [127:0] stage_out_data;
  wire [ 15:0] stage_out_strb;
  wire [ 27:0] stage_out_beat;

  tri_dma_stage #(
      .DEPTH (STAGE_DEPTH),
      .ADDR_W(STAGE_ADDR_W)
  ) u_stage (
      .clk              (clk),
      .rst_n            (rst_n),
      .drain            (stage_drain),
      .discard          (stage_discard),
      .reserve          (stage_reserve),
      .reserve_beats    (stage_reserve_beats),
      .space            (stage_space),
      .empty            (stage_empty),
      .push             (stage_push),
      .push_data        (stage_push_data),
      .push_err         (stage_push_err),
      .dest_valid       (dst_valid && in_xfer && !stop_reg),
      .dest_first       (dst_first),
      .dest_last        (dst_last),
      .dest_first_byte  (dst_first_byte),
      .dest_last_byte   (dst_last_byte),
      .dest_beat        (dst_beat),
      .source_first_byte(dst_aux),
      .row_bytes_m1     (row_bytes_m1),
      .dest_step        (dst_step),
      .error_valid      (stage_error),
      .error_kind       (stage_error_kind),
      .m_valid          (stage_out_valid),
      .m_ready          (stage_out_ready),
      .m_data           (stage_out_data),
      .m_strb           (stage_out_strb),
      .m_beat           (stage_out_beat)
  );

  // Read beats and rebuilt quads arrive only into reserved entries
  wire [1:0] r_kind = s_r_decerr ? KIND_DECERR : KIND_SLVERR;
  assign stage_push = dir_from_spm ? (rsp_quad_valid && !rsp_quad_desc) : s_r_valid;
  assign stage_push_data = dir_from_spm ? rsp_quad_data : s_r_data;
  assign stage_push_err = dir_from_spm ? (rsp_quad_err ? KIND_SPM : KIND_NONE) :
                                         (s_r_err ? r_kind : KIND_NONE);

  // AXI READ BURSTS
  // A presented request stays up through an error or abort until it is taken
  assign m_ar_valid = in_xfer && !dir_from_spm && src_valid &&
                      ((!stop_reg && ({{(STAGE_ADDR_W - 4) {1'b0}}, src_burst} <= stage_space)) || ar_hold);
  assign m_ar_addr = {src_beat, 4'h0};
  assign m_ar_len = {3'd0, src_burst - 5'd1};

  wire ar_accept = m_ar_valid && m_ar_ready;

  // AXI WRITE BURSTS
  assign m_aw_valid = in_xfer && dir_from_spm && aw_valid && (!stop_reg || aw_hold);
  assign m_aw_addr = {aw_beat, 4'h0};
  assign m_aw_len = {3'd0, aw_burst - 5'd1};
  assign aw_step = m_aw_valid && m_aw_ready;

  assign m_w_valid = in_xfer && dir_from_spm && stage_out_valid;
  assign m_w_data = stage_out_data;
  assign m_w_strb = stage_out_strb;
  // A beat already in the output register still goes out with its data, so a
  // presented W beat never changes. Zero-strobe beats follow once it is gone.
  assign draining = stage_drain && !stage_out_valid;

  // QUAD CANDIDATE
  // One quad register carries descriptor reads, data reads, data writes and
  // the status write, since the phases never overlap.
  reg          cand_valid;
  reg          cand_write;
  reg  [ 15:0] cand_quad;  // window offset bits [19:4]
  reg  [  3:0] cand_words;
  reg  [127:0] cand_data;
  reg  [ 15:0] cand_be;
  reg          cand_is_data_read;

  wire         quad_valid_reg_out;
  wire         quad_free = !quad_valid_reg_out || m_quad_ready;

  // Words of a read that hold row bytes
  wire [  1:0] read_low_word = src_first ? src_first_byte[3:2] : 2'd0;
  wire [  1:0] read_high_word = src_last ? src_last_byte[3:2] : 2'd3;
  reg  [  3:0] read_words;
  reg  [  3:0] write_words;
  integer w;
  always @(*) begin
    for (w = 0; w < 4; w = w + 1) begin
      read_words[w]  = (w[1:0] >= read_low_word) && (w[1:0] <= read_high_word);
      write_words[w] = |stage_out_strb[w*4+:4];
    end
  end


  always @(*) begin
    cand_valid = 1'b0;
    cand_write = 1'b0;
    cand_quad = {1'b0, cur_desc_reg, fetch_issued_reg[0]};
    cand_words = 4'hF;
    cand_data = 128'd0;
    cand_be = 16'hFFFF;
    cand_is_data_read = 1'b0;
    case (state_reg)
      S_FETCH: begin
        cand_valid = (fetch_issued_reg != 2'd2);
        cand_words = fetch_issued_reg[0] ? 4'b0111 : 4'b1111;
      end
      S_XFER: begin
        if (dir_from_spm) begin
          cand_valid = !stop_reg && src_valid && (stage_space != {(STAGE_ADDR_W + 1) {1'b0}});
          cand_quad = src_beat[15:0];
          cand_words = read_words;
          cand_is_data_read = 1'b1;
        end else begin
          cand_valid = stage_out_valid;
          cand_write = 1'b1;
          cand_quad = stage_out_beat[15:0];
          cand_words = write_words;
          cand_data = stage_out_data;
          cand_be = stage_out_strb;
        end
      end
      S_STATUS: begin
        cand_valid = !status_issued_reg;
        cand_write = 1'b1;
        cand_quad = {1'b0, cur_desc_reg, 1'b1};
        cand_words = 4'b1000;
        cand_data = {24'd0, code_reg, 96'd0};
      end
      default: begin
        cand_valid = 1'b0;
      end
    endcase
  end

  // TAGS
  // A read is tagged with its bank group, a write with its kind.
  localparam [`TRI_TAG_W-1:0] TAG_DATA_WRITE = 5'b01000;
  localparam [`TRI_TAG_W-1:0] TAG_STATUS_WRITE = 5'b10000;

  // MAPPING
  // The four words of an aligned quad share tile, bank bits [4:2] and row, and
  // word k lands on lane k ^ swap.
  wire                    unused_is_spm;
  wire                    unused_is_reg;
  wire                    unused_is_reserved;
  wire [`TRI_BANK_W-1:0]  quad_bank;
  wire [ `TRI_ROW_W-1:0]  quad_row;
  wire [`TRI_INDEX_W-1:0] unused_index;
  wire                    unused_region_match;
  wire [             1:0] unused_region_index;

  tri_addr_map u_map (
      .word_offset ({cand_quad, 2'b00}),
      .region_cfg  (region_cfg),
      .is_spm      (unused_is_spm),
      .is_reg      (unused_is_reg),
      .is_reserved (unused_is_reserved),
      .bank        (quad_bank),
      .row         (quad_row),
      .index       (unused_index),
      .region_match(unused_region_match),
      .region_index(unused_region_index)
  );

  wire [2:0] quad_group = quad_bank[4:2];
  wire [1:0] quad_swap = quad_bank[1:0];
  wire [`TRI_TAG_W-1:0] cand_tag = !cand_write ? {2'b00, quad_group} :
                                   (state_reg == S_STATUS) ? TAG_STATUS_WRITE : TAG_DATA_WRITE;

  reg  [3:0] lane_valid;
  reg  [4*REQ_W-1:0] lane_req;
  reg  [1:0] lane_word;
  integer l;
  always @(*) begin
    for (l = 0; l < 4; l = l + 1) begin
      lane_word = l[1:0] ^ quad_swap;
      lane_valid[l] = cand_words[lane_word];
      lane_req[l*REQ_W+:REQ_W] = {
        cand_write ? `TRI_OP_WRITE : `TRI_OP_READ,
        quad_row,
        quad_group,
        l[1:0],
        cand_be[lane_word*4+:4],
        cand_data[lane_word*32+:32],
        `TRI_CLS_BULK,
        SOURCE,
        cand_tag
      };
    end
  end

  // A read reserves its bank response slots before it is registered
  wire group_free = !group_busy[quad_group];
  wire cand_ok = cand_valid && quad_free && (cand_write || group_free);
  wire quad_load = cand_ok;

  assign rsp_issue = quad_load && !cand_write;
  assign rsp_issue_group = quad_group;
  assign rsp_issue_lanes = lane_valid;
  assign rsp_issue_swap = quad_swap;
  assign stage_reserve = (quad_load && cand_is_data_read) || ar_accept;
  assign stage_reserve_beats = ar_accept ? src_burst : 5'd1;
  assign src_step = (quad_load && cand_is_data_read) || ar_accept;
  assign stage_out_ready = dir_from_spm ? m_w_ready : quad_free;

  // W BEATS OWED
  // Beats of accepted AWs not yet sent, zero-strobe beats included. During a
  // drain an output beat that no accepted AW covers is dropped, because its AW
  // will never be issued.
  reg  [7:0] w_owed_reg;
  wire       w_taken = dir_from_spm && (stage_out_valid || draining) && m_w_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_owed_reg <= 8'd0;
    end else begin
      w_owed_reg <= w_owed_reg + (aw_step ? {3'd0, aw_burst} : 8'd0) - {7'd0, w_taken};
    end
  end

  assign stage_discard = stage_drain && dir_from_spm && (w_owed_reg == 8'd0);

  // QUAD REGISTER
  reg               quad_valid_reg;
  reg [        1:0] quad_tile_reg;
  reg [        3:0] quad_lane_valid_reg;
  reg [4*REQ_W-1:0] quad_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_valid_reg      <= 1'b0;
      quad_tile_reg       <= 2'd0;
      quad_lane_valid_reg <= 4'd0;
      quad_req_reg        <= {4 * REQ_W{1'b0}};
    end else if (quad_free) begin
      quad_valid_reg <= quad_load;
      if (quad_load) begin
        quad_tile_reg       <= quad_bank[4:3];
        quad_lane_valid_reg <= lane_valid;
        quad_req_reg        <= lane_req;
      end
    end
  end

  assign quad_valid_reg_out = quad_valid_reg;
  assign m_quad_valid = quad_valid_reg;
  assign m_quad_tile = quad_tile_reg;
  assign m_quad_lane_valid = quad_lane_valid_reg;
  assign m_quad_req = quad_req_reg;

  // WRITE AND BURST COUNTS
  wire [2:0] load_words = {2'd0, lane_valid[0]} + {2'd0, lane_valid[1]} +
                          {2'd0, lane_valid[2]} + {2'd0, lane_valid[3]};
  wire       write_load = quad_load && cand_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_out_reg <= 10'd0;
      bursts_out_reg <= 4'd0;
    end else begin
      writes_out_reg <= writes_out_reg + (write_load ? {7'd0, load_words} : 10'd0) -
                        {4'd0, ack_count};
      bursts_out_reg <= bursts_out_reg + {3'd0, aw_step} - {3'd0, s_b_valid};
    end
  end

  // ERRORS
  reg [7:0] stage_code;
  always @(*) begin
    case (stage_error_kind)
      KIND_SLVERR: stage_code = CODE_RD_SLVERR;
      KIND_DECERR: stage_code = CODE_RD_DECERR;
      default:     stage_code = CODE_SPM_ERR;
    endcase
  end

  wire       b_error = s_b_valid && s_b_err;
  wire [7:0] b_code = s_b_decerr ? CODE_WR_DECERR : CODE_WR_SLVERR;
  // The lowest code wins when several errors meet in one cycle
  reg  [7:0] new_error;
  always @(*) begin
    new_error = CODE_NONE;
    if (ack_err) begin
      new_error = CODE_SPM_ERR;
    end
    if (b_error && ((new_error == CODE_NONE) || (b_code < new_error))) begin
      new_error = b_code;
    end
    if (stage_error && ((new_error == CODE_NONE) || (stage_code < new_error))) begin
      new_error = stage_code;
    end
  end

  // MULTIPLY AND RANGE CHECK
  // The last row start is found by shift and add, one bit of the row count
  // per cycle, since the check is not on the transfer path.
  reg  [ 4:0] check_step_reg;
  reg  [47:0] multiplicand_reg;
  reg  [15:0] multiplier_reg;
  reg  [47:0] product_reg;
  reg  [48:0] first_reg;
  reg  [48:0] last_reg;
  reg         range_bad_reg;

  wire [48:0] window_base_wide = {17'd0, WINDOW_BASE};
  wire [48:0] spm_offset = {17'd0, spm_addr} - window_base_wide;
  wire [48:0] low_start = ($signed(first_reg) < $signed(last_reg)) ? first_reg : last_reg;
  wire [48:0] high_start = ($signed(first_reg) < $signed(last_reg)) ? last_reg : first_reg;
  wire [48:0] high_end = high_start + {33'd0, row_bytes_m1};
  wire        range_bad = low_start[48] || ($signed(high_end) > $signed(SPM_LAST));
  wire        fields_bad = (row_bytes == 16'd0) || (rows == 16'd0) ||
                           (next_link && ((desc_next_reg[31:19] != 13'd0) ||
                                          (desc_next_reg[4:1] != 4'd0)));
  wire        desc_bad = fields_bad || range_bad_reg;
  wire        check_done = (check_step_reg == CHECK_DECIDE);

  // SEQUENCER
  wire        xfer_drained = stage_empty && !stage_out_valid && !quad_valid_reg &&
                             (writes_out_reg == 10'd0) && ack_idle &&
                             (bursts_out_reg == 4'd0) && reads_idle;
  wire        xfer_complete = src_done && dst_done && (!dir_from_spm || aw_done) && xfer_drained;
  wire        status_acked = status_issued_reg && !quad_valid_reg &&
                             (writes_out_reg == 10'd0) && ack_idle;
  wire        fetch_complete = (fetch_got_reg == 2'd2);
  wire [ 7:0] final_code = (code_reg == CODE_NONE) ? CODE_OK : code_reg;
  wire        follow = (code_reg == CODE_OK) && next_link && !abort_reg;

  assign walk_load = (state_reg == S_CHECK) && check_done && !desc_bad &&
                     !fetch_err_reg && !abort_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg           <= S_IDLE;
      cur_desc_reg        <= 14'd0;
      code_reg            <= CODE_NONE;
      last_code_reg       <= CODE_NONE;
      abort_reg           <= 1'b0;
      stop_reg            <= 1'b0;
      fetch_err_reg       <= 1'b0;
      fetch_issued_reg    <= 2'd0;
      fetch_got_reg       <= 2'd0;
      status_issued_reg   <= 1'b0;
      check_step_reg      <= 5'd0;
      desc_src_reg        <= 32'd0;
      desc_dst_reg        <= 32'd0;
      desc_size_reg       <= 32'd0;
      desc_src_stride_reg <= 32'd0;
      desc_dst_stride_reg <= 32'd0;
      desc_ctrl_reg       <= 32'd0;
      desc_next_reg       <= 32'd0;
      multiplicand_reg    <= 48'd0;
      multiplier_reg      <= 16'd0;
      product_reg         <= 48'd0;
      first_reg           <= 49'd0;
      last_reg            <= 49'd0;
      range_bad_reg       <= 1'b0;
    end else begin
      if (abort && (state_reg != S_IDLE)) begin
        abort_reg <= 1'b1;
      end

      case (state_reg)
        S_IDLE: begin
          abort_reg <= 1'b0;
          if (start && !abort) begin
            cur_desc_reg      <= desc_ptr;
            state_reg         <= S_FETCH;
            code_reg          <= CODE_NONE;
            stop_reg          <= 1'b0;
            fetch_err_reg     <= 1'b0;
            fetch_issued_reg  <= 2'd0;
            fetch_got_reg     <= 2'd0;
            status_issued_reg <= 1'b0;
          end
        end

        S_FETCH: begin
          if (quad_load) begin
            fetch_issued_reg <= fetch_issued_reg + 2'd1;
          end
          if (rsp_quad_valid && rsp_quad_desc) begin
            fetch_got_reg <= fetch_got_reg + 2'd1;
            fetch_err_reg <= fetch_err_reg | rsp_quad_err;
            if (fetch_got_reg[0]) begin
              desc_dst_stride_reg <= rsp_quad_data[31:0];
              desc_ctrl_reg       <= rsp_quad_data[63:32];
              desc_next_reg       <= rsp_quad_data[95:64];
            end else begin
              desc_src_reg        <= rsp_quad_data[31:0];
              desc_dst_reg        <= rsp_quad_data[63:32];
              desc_size_reg       <= rsp_quad_data[95:64];
              desc_src_stride_reg <= rsp_quad_data[127:96];
            end
          end
          if (fetch_complete) begin
            state_reg      <= S_CHECK;
            check_step_reg <= 5'd0;
          end
        end

        S_CHECK: begin
          check_step_reg <= check_step_reg + 5'd1;
          if (check_step_reg == 5'd0) begin
            multiplicand_reg <= {{16{spm_stride[31]}}, spm_stride};
            multiplier_reg   <= rows_m1;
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
            range_bad_reg <= range_bad;
          end
          if (check_done) begin
            if (fetch_err_reg) begin
              code_reg <= CODE_SPM_ERR;
            end else if (abort_reg) begin
              code_reg <= CODE_ABORTED;
            end else if (desc_bad) begin
              code_reg <= CODE_BAD_DESC;
            end
            if (fetch_err_reg || abort_reg || desc_bad) begin
              state_reg         <= S_STATUS;
              status_issued_reg <= 1'b0;
            end else begin
              state_reg <= S_XFER;
              stop_reg  <= 1'b0;
            end
          end
        end

        S_XFER: begin
          if (!stop_reg && (abort || abort_reg)) begin
            stop_reg <= 1'b1;
            code_reg <= CODE_ABORTED;
          end else if (!stop_reg && (new_error != CODE_NONE)) begin
            stop_reg <= 1'b1;
            code_reg <= new_error;
          end
          if ((stop_reg && xfer_drained) || (!stop_reg && xfer_complete)) begin
            state_reg         <= S_STATUS;
            status_issued_reg <= 1'b0;
            code_reg          <= final_code;
          end
        end

        S_STATUS: begin
          if (abort && (code_reg == CODE_OK)) begin
            code_reg <= CODE_ABORTED;
          end
          if (quad_load) begin
            status_issued_reg <= 1'b1;
            state_reg         <= S_STATUS_WAIT;
          end
        end

        S_STATUS_WAIT: begin
          if (status_acked) begin
            if (follow) begin
              cur_desc_reg      <= desc_next_reg[18:5];
              last_code_reg     <= code_reg;
              state_reg         <= S_FETCH;
              code_reg          <= CODE_NONE;
              stop_reg          <= 1'b0;
              fetch_err_reg     <= 1'b0;
              fetch_issued_reg  <= 2'd0;
              fetch_got_reg     <= 2'd0;
              status_issued_reg <= 1'b0;
            end else begin
              last_code_reg <= abort_reg ? CODE_ABORTED : code_reg;
              abort_reg     <= 1'b0;
              state_reg     <= S_IDLE;
            end
          end
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  assign busy        = (state_reg != S_IDLE);
  assign aborting    = abort_reg;
  assign code        = last_code_reg;
  assign cur_desc    = cur_desc_reg;
  // The interrupt bits change in the same cycle as BUSY and CODE
  wire finishing = (state_reg == S_STATUS_WAIT) && status_acked;
  assign done_pulse  = finishing && (code_reg == CODE_OK) && desc_irq;
  assign error_pulse = finishing && !follow && (abort_reg || (code_reg != CODE_OK));

  wire unused_signals = &{1'b0, src_first_byte[1:0], src_last_byte[1:0], stage_out_beat[27:16],
                          low_start[47:0], unused_index, unused_is_spm, unused_is_reg,
                          unused_is_reserved, unused_region_match, unused_region_index,
                          desc_ctrl_reg[31:2]};

endmodule
