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
  localparam NUM_SLOTS = 3;
  localparam FIELDS_W = 191;

  // STATUS CODES
  localparam [7:0] CODE_NONE = 8'h00;
  localparam [7:0] CODE_OK = 8'h01;
  localparam [7:0] CODE_RD_SLVERR = 8'h02;
  localparam [7:0] CODE_RD_DECERR = 8'h03;
  localparam [7:0] CODE_WR_SLVERR = 8'h04;
  localparam [7:0] CODE_WR_DECERR = 8'h05;
  localparam [7:0] CODE_SPM_ERR = 8'h06;
  localparam [7:0] CODE_ABORTED = 8'h08;

  // STAGING ERROR KINDS
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_SLVERR = 2'd1;
  localparam [1:0] KIND_DECERR = 2'd2;
  localparam [1:0] KIND_SPM = 2'd3;

  // QUAD KINDS
  localparam [1:0] QUAD_STATUS = 2'd0;
  localparam [1:0] QUAD_WRITE = 2'd1;
  localparam [1:0] QUAD_DESC = 2'd2;
  localparam [1:0] QUAD_READ = 2'd3;

  // SLOT RING
  function automatic [1:0] ring_next;
    input [1:0] slot;
    ring_next = (slot == 2'd2) ? 2'd0 : slot + 2'd1;
  endfunction

  // CHANNEL STATE
  reg         busy_reg;
  reg         abort_reg;
  reg  [ 7:0] last_code_reg;
  reg  [13:0] cur_desc_reg;
  reg         stop_reg;  // error or abort, issue nothing new
  reg         stop_abort_reg;
  reg  [ 1:0] stop_slot_reg;  // slot whose error stopped the channel
  reg  [ 7:0] stop_code_reg;
  reg  [ 1:0] stop_head_reg;  // current slot when the channel stopped
  reg         stop_head_done_reg;  // its status write was already issued
  reg         passed_stop_reg;
  reg         status_busy_reg;  // status write issued, not yet acknowledged
  reg  [ 1:0] status_slot_reg;
  reg  [ 7:0] status_code_reg;

  wire        abort_now = abort_reg || abort;
  reg         stop_empty_reg;  // the current descriptor was not yet read at the stop
  wire        stop_read;

  // DESCRIPTOR SLOTS
  wire                  desc_read_valid;
  wire [          15:0] desc_read_quad;
  wire [           3:0] desc_read_words;
  wire                  desc_read_taken;
  wire [           1:0] head;
  wire [           1:0] count;
  wire                  desc_busy;
  wire [NUM_SLOTS-1:0] slot_ready;
  wire [NUM_SLOTS-1:0] slot_failed;
  wire [           23:0] slot_code;
  wire [3*FIELDS_W-1:0] slot_fields;
  wire                  release_head;
  wire                  rsp_quad_valid;
  wire [         127:0] rsp_quad_data;
  wire                  rsp_quad_err;
  wire                  rsp_quad_desc;

  tri_dma_desc #(
      .WINDOW_BASE(WINDOW_BASE),
      .FIELDS_W   (FIELDS_W)
  ) u_desc (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (busy_reg),
      .start       (start && !busy_reg && !abort),
      .start_ptr   (desc_ptr),
      .stop        (stop_reg || abort_now),
      .stop_read   (stop_read),
      .release_head(release_head),
      .read_valid  (desc_read_valid),
      .read_quad   (desc_read_quad),
      .read_words  (desc_read_words),
      .read_taken  (desc_read_taken),
      .quad_valid  (rsp_quad_valid && rsp_quad_desc),
      .quad_data   (rsp_quad_data),
      .quad_err    (rsp_quad_err),
      .head        (head),
      .count       (count),
      .busy        (desc_busy),
      .slot_ready  (slot_ready),
      .slot_failed (slot_failed),
      .slot_code   (slot_code),
      .slot_fields (slot_fields)
  );

  // Fields of every slot
  wire [31:0] f_src       [0:NUM_SLOTS-1];
  wire [31:0] f_dst       [0:NUM_SLOTS-1];
  wire [15:0] f_row_bytes [0:NUM_SLOTS-1];
  wire [15:0] f_rows      [0:NUM_SLOTS-1];
  wire [31:0] f_src_stride[0:NUM_SLOTS-1];
  wire [31:0] f_dst_stride[0:NUM_SLOTS-1];
  wire        f_dir       [0:NUM_SLOTS-1];
  wire        f_irq       [0:NUM_SLOTS-1];
  wire        f_link      [0:NUM_SLOTS-1];
  wire [13:0] f_next      [0:NUM_SLOTS-1];
  wire [13:0] f_addr      [0:NUM_SLOTS-1];
  wire [ 7:0] f_code      [0:NUM_SLOTS-1];

  genvar g;
  generate
    for (g = 0; g < NUM_SLOTS; g = g + 1) begin : gen_fields
      wire [FIELDS_W-1:0] fields = slot_fields[g*FIELDS_W+:FIELDS_W];
      assign f_src[g]        = fields[31:0];
      assign f_dst[g]        = fields[63:32];
      assign f_row_bytes[g]  = fields[79:64];
      assign f_rows[g]       = fields[95:80];
      assign f_src_stride[g] = fields[127:96];
      assign f_dst_stride[g] = fields[159:128];
      assign f_dir[g]        = fields[160];
      assign f_irq[g]        = fields[161];
      assign f_link[g]       = fields[162];
      assign f_next[g]       = fields[176:163];
      assign f_addr[g]       = fields[190:177];
      assign f_code[g]       = slot_code[g*8+:8];
    end
  endgenerate

  // WALKER SLOTS
  reg  [ 1:0] src_slot_reg;
  reg         src_active_reg;
  reg         src_dir_reg;  // 1: scratchpad reads
  reg  [ 1:0] dst_slot_reg;
  reg         dst_active_reg;
  reg         dst_dir_reg;  // 1: AXI writes
  reg  [15:0] dst_row_bytes_m1_reg;

  wire        stage_filled;
  wire [ 1:0] ss = src_slot_reg;
  wire [ 1:0] ds = dst_slot_reg;

  // The source side changes direction only once every earlier beat is in the
  // staging buffer, so beats enter it in chain order.
  reg  [NUM_SLOTS-1:0] src_taken_reg;  // loaded into the source walker
  reg  [NUM_SLOTS-1:0] dst_taken_reg;
  wire        src_load = busy_reg && !stop_reg && !src_active_reg && slot_ready[ss] &&
                         !src_taken_reg[ss] && ((f_dir[ss] == src_dir_reg) || stage_filled);
  wire        dst_load = busy_reg && !stop_reg && !dst_active_reg && slot_ready[ds] &&
                         !dst_taken_reg[ds];

  // WALKERS
  wire        walk_clear = !busy_reg;

  wire        src_valid;
  wire        src_done;
  wire [27:0] src_beat;
  wire [ 4:0] src_burst;
  wire        src_first;
  wire        src_last;
  wire [ 3:0] src_first_byte;
  wire [ 3:0] src_last_byte;
  wire        src_step;
  wire [ 3:0] unused_src_aux;

  wire        dst_valid;
  wire        dst_done;
  wire [27:0] dst_beat;
  wire        dst_first;
  wire        dst_last;
  wire [ 3:0] dst_first_byte;
  wire [ 3:0] dst_last_byte;
  wire [ 3:0] dst_aux;
  wire        dst_step;
  wire [ 4:0] unused_dst_burst;

  wire        aw_valid;
  wire        aw_done;
  wire [27:0] aw_beat;
  wire [ 4:0] aw_burst;
  wire        aw_step;
  wire        unused_aw_first;
  wire        unused_aw_last;
  wire [ 3:0] unused_aw_first_byte;
  wire [ 3:0] unused_aw_last_byte;
  wire [ 3:0] unused_aw_aux;

  tri_dma_walk u_src_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (src_load),
      .clear       (walk_clear),
      .start_addr  (f_src[ss]),
      .stride      (f_src_stride[ss]),
      .row_bytes_m1(f_row_bytes[ss] - 16'd1),
      .rows_m1     (f_rows[ss] - 16'd1),
      .aux_start   (4'd0),
      .aux_stride  (4'd0),
      .step        (src_step),
      .step_burst  (!src_dir_reg),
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
      .load        (dst_load),
      .clear       (walk_clear),
      .start_addr  (f_dst[ds]),
      .stride      (f_dst_stride[ds]),
      .row_bytes_m1(f_row_bytes[ds] - 16'd1),
      .rows_m1     (f_rows[ds] - 16'd1),
      .aux_start   (f_src[ds][3:0]),
      .aux_stride  (f_src_stride[ds][3:0]),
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
      .load        (dst_load && f_dir[ds]),
      .clear       (walk_clear),
      .start_addr  (f_dst[ds]),
      .stride      (f_dst_stride[ds]),
      .row_bytes_m1(f_row_bytes[ds] - 16'd1),
      .rows_m1     (f_rows[ds] - 16'd1),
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

  wire src_finish = src_active_reg && src_done;
  wire dst_finish = dst_active_reg && dst_done && (!dst_dir_reg || aw_done);

  // RESPONSES
  wire                      rsp_issue;
  wire [               2:0] rsp_issue_group;
  wire [               3:0] rsp_issue_lanes;
  wire [               1:0] rsp_issue_swap;
  wire                      rsp_issue_desc;
  wire [               7:0] group_busy;
  wire                      reads_idle;
  wire [              17:0] ack_count;
  wire [     NUM_SLOTS-1:0] ack_err;
  wire                      status_ack;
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
      .issue_desc     (rsp_issue_desc),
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
      .status_ack     (status_ack),
      .ack_idle       (ack_idle)
  );

  // STAGING BUFFER
  wire                  stage_drain = busy_reg && stop_reg;
  wire                  stage_discard;
  wire                  stage_reserve;
  wire [           4:0] stage_reserve_beats;
  wire [STAGE_ADDR_W:0] stage_space;
  wire                  stage_empty;
  wire                  stage_push;
  wire [         127:0] stage_push_data;
  wire [           1:0] stage_push_err;
  wire                  stage_error;
  wire [           1:0] stage_error_kind;
  wire                  stage_out_valid;
  wire                  stage_out_ready;
  wire [         127:0] stage_out_data;
  wire [          15:0] stage_out_strb;
  wire [          27:0] stage_out_beat;
  wire [           2:0] stage_out_tag;
  wire [           2:0] stage_held_slots;
  wire                  stage_held;
  wire                  stage_out_dir = stage_out_tag[2];
  wire [           1:0] stage_out_slot = stage_out_tag[1:0];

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
      .dest_valid       (dst_active_reg && dst_valid && !stop_reg),
      .dest_first       (dst_first),
      .dest_last        (dst_last),
      .dest_first_byte  (dst_first_byte),
      .dest_last_byte   (dst_last_byte),
      .dest_beat        (dst_beat),
      .source_first_byte(dst_aux),
      .row_bytes_m1     (dst_row_bytes_m1_reg),
      .dest_tag         ({dst_dir_reg, ds}),
      .dest_step        (dst_step),
      .error_valid      (stage_error),
      .error_kind       (stage_error_kind),
      .m_valid          (stage_out_valid),
      .m_ready          (stage_out_ready),
      .m_data           (stage_out_data),
      .m_strb           (stage_out_strb),
      .m_beat           (stage_out_beat),
      .m_tag            (stage_out_tag),
      .held_slots       (stage_held_slots),
      .held             (stage_held),
      .filled           (stage_filled)
  );

  // Read beats and rebuilt quads arrive only into reserved entries, and never
  // in one cycle, because the source side changes direction only when filled.
  wire [1:0] r_kind = s_r_decerr ? KIND_DECERR : KIND_SLVERR;
  wire       spm_push = rsp_quad_valid && !rsp_quad_desc;
  assign stage_push      = s_r_valid || spm_push;
  assign stage_push_data = s_r_valid ? s_r_data : rsp_quad_data;
  assign stage_push_err  = s_r_valid ? (s_r_err ? r_kind : KIND_NONE) :
                                       (rsp_quad_err ? KIND_SPM : KIND_NONE);

  // AXI READ BURSTS
  // A presented request stays up through an error or abort until it is taken
  assign m_ar_valid = busy_reg && src_active_reg && !src_dir_reg && src_valid &&
                      ((!stop_reg && ({{(STAGE_ADDR_W - 4) {1'b0}}, src_burst} <= stage_space)) ||
                       ar_hold);
  assign m_ar_addr = {src_beat, 4'h0};
  assign m_ar_len = {3'd0, src_burst - 5'd1};

  wire ar_accept = m_ar_valid && m_ar_ready;

  // AXI WRITE BURSTS
  assign m_aw_valid = busy_reg && dst_active_reg && dst_dir_reg && aw_valid &&
                      (!stop_reg || aw_hold);
  assign m_aw_addr = {aw_beat, 4'h0};
  assign m_aw_len = {3'd0, aw_burst - 5'd1};
  assign aw_step = m_aw_valid && m_aw_ready;

  assign m_w_valid = stage_out_valid && stage_out_dir;
  assign m_w_data = stage_out_data;
  assign m_w_strb = stage_out_strb;
  // Beats already built still go out with their data, so a presented W beat
  // never changes. Zero-strobe beats follow once none is left.
  assign draining = stage_drain && !stage_held;

  // QUAD CANDIDATE
  // One quad register carries status writes, data writes, descriptor reads
  // and data reads, in that order of priority.
  reg  [  1:0] cand_kind;
  reg          cand_valid;
  reg  [ 15:0] cand_quad;  // window offset bits [19:4]
  reg  [  3:0] cand_words;
  reg  [127:0] cand_data;
  reg  [ 15:0] cand_be;

  wire         status_req;
  wire [  1:0] status_slot;
  wire [  7:0] status_code;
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

  wire data_read_valid = src_active_reg && src_dir_reg && src_valid && !stop_reg &&
                         (stage_space != {(STAGE_ADDR_W + 1) {1'b0}});

  always @(*) begin
    cand_kind  = QUAD_READ;
    cand_valid = 1'b1;
    cand_quad  = src_beat[15:0];
    cand_words = read_words;
    cand_data  = 128'd0;
    cand_be    = 16'hFFFF;
    if (status_req) begin
      cand_kind  = QUAD_STATUS;
      cand_quad  = {1'b0, f_addr[status_slot], 1'b1};
      cand_words = 4'b1000;
      cand_data  = {24'd0, status_code, 96'd0};
    end else if (stage_out_valid && !stage_out_dir) begin
      cand_kind  = QUAD_WRITE;
      cand_quad  = stage_out_beat[15:0];
      cand_words = write_words;
      cand_data  = stage_out_data;
      cand_be    = stage_out_strb;
    end else if (desc_read_valid) begin
      cand_kind  = QUAD_DESC;
      cand_quad  = desc_read_quad;
      cand_words = desc_read_words;
    end else begin
      cand_valid = data_read_valid;
    end
  end

  wire cand_write = (cand_kind == QUAD_STATUS) || (cand_kind == QUAD_WRITE);

  // MAPPING
  // The four words of an aligned quad share tile, bank bits [4:2] and row, and
  // word k lands on lane k ^ swap.
  wire                    unused_is_spm;
  wire                    unused_is_reg;
  wire                    unused_is_reserved;
  wire [ `TRI_BANK_W-1:0] quad_bank;
  wire [  `TRI_ROW_W-1:0] quad_row;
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

  // TAGS
  // A read is tagged with its bank group, a data write with its descriptor
  // slot and the status write with its own kind.
  reg  [`TRI_TAG_W-1:0] cand_tag;
  always @(*) begin
    case (cand_kind)
      QUAD_STATUS: cand_tag = 5'b10000;
      QUAD_WRITE:  cand_tag = {3'b010, stage_out_slot};
      default:     cand_tag = {2'b00, quad_group};
    endcase
  end

  reg  [        3:0] lane_valid;
  reg  [4*REQ_W-1:0] lane_req;
  reg  [        1:0] lane_word;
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

  // A read waits while its bank group has a read in flight
  wire cand_ok = cand_valid && quad_free && (cand_write || !group_busy[quad_group]);
  wire quad_load = cand_ok;
  wire status_issue = quad_load && (cand_kind == QUAD_STATUS);
  wire write_issue = quad_load && (cand_kind == QUAD_WRITE);
  wire data_read_issue = quad_load && (cand_kind == QUAD_READ);

  assign desc_read_taken = quad_load && (cand_kind == QUAD_DESC);
  assign rsp_issue = quad_load && !cand_write;
  assign rsp_issue_group = quad_group;
  assign rsp_issue_lanes = lane_valid;
  assign rsp_issue_swap = quad_swap;
  assign rsp_issue_desc = (cand_kind == QUAD_DESC);
  assign stage_reserve = data_read_issue || ar_accept;
  assign stage_reserve_beats = ar_accept ? src_burst : 5'd1;
  assign src_step = data_read_issue || ar_accept;
  assign stage_out_ready = stage_out_dir ? m_w_ready : write_issue;

  // W BEATS OWED
  // Beats of accepted AWs not yet sent, zero-strobe beats included. During a
  // drain an output beat that no accepted AW covers is dropped, because its AW
  // will never be issued.
  reg  [7:0] w_owed_reg;
  wire       w_taken = ((stage_out_valid && stage_out_dir) || draining) && m_w_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_owed_reg <= 8'd0;
    end else begin
      w_owed_reg <= w_owed_reg + (aw_step ? {3'd0, aw_burst} : 8'd0) - {7'd0, w_taken};
    end
  end

  assign stage_discard = stage_drain && stage_out_dir && (w_owed_reg == 8'd0);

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

  // SLOT TRANSFER STATE
  reg  [NUM_SLOTS-1:0] started_reg;  // first write presented
  reg  [NUM_SLOTS-1:0] walk_done_reg;  // every destination beat built
  reg  [NUM_SLOTS-1:0] issued_at_stop_reg;
  reg  [          7:0] err_code_reg [0:NUM_SLOTS-1];  // first error of the slot
  reg  [          9:0] writes_out_reg[0:NUM_SLOTS-1];
  reg  [          3:0] bursts_out_reg[0:NUM_SLOTS-1];

  wire [          2:0] load_words = {2'd0, lane_valid[0]} + {2'd0, lane_valid[1]} +
                                    {2'd0, lane_valid[2]} + {2'd0, lane_valid[3]};

  // B responses of the channel come in AW order, so each belongs to the
  // oldest slot with a write burst in flight.
  wire [          1:0] head_1 = ring_next(head);
  wire [          1:0] head_2 = ring_next(head_1);
  wire [          1:0] b_slot = (bursts_out_reg[head] != 4'd0) ? head :
                                (bursts_out_reg[head_1] != 4'd0) ? head_1 : head_2;

  // Every write of a slot presented: its beats are built and none waits in
  // the realignment register or the quad FIFO
  reg  [NUM_SLOTS-1:0] all_issued;
  reg  [NUM_SLOTS-1:0] slot_idle;  // no write of the slot in flight
  integer k;
  always @(*) begin
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      all_issued[k] = walk_done_reg[k] && !stage_held_slots[k];
      slot_idle[k]  = (writes_out_reg[k] == 10'd0) && (bursts_out_reg[k] == 4'd0);
    end
  end

  // Slots older than the one whose error stopped the channel
  reg [NUM_SLOTS-1:0] ahead_of_stop;
  always @(*) begin
    ahead_of_stop = {NUM_SLOTS{1'b0}};
    if (stop_slot_reg == head_1) begin
      ahead_of_stop[head] = 1'b1;
    end
    if (stop_slot_reg == head_2) begin
      ahead_of_stop[head]   = 1'b1;
      ahead_of_stop[head_1] = 1'b1;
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

  // The lowest code wins when several errors of one slot meet in one cycle
  reg  [7:0] new_error [0:NUM_SLOTS-1];
  reg  [NUM_SLOTS-1:0] error_seen;
  reg  [NUM_SLOTS-1:0] error_allowed;
  always @(*) begin
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      new_error[k] = CODE_NONE;
      if (ack_err[k]) begin
        new_error[k] = CODE_SPM_ERR;
      end
      if (b_error && (b_slot == k[1:0]) &&
          ((new_error[k] == CODE_NONE) || (b_code < new_error[k]))) begin
        new_error[k] = b_code;
      end
      if (stage_error && (ds == k[1:0]) &&
          ((new_error[k] == CODE_NONE) || (stage_code < new_error[k]))) begin
        new_error[k] = stage_code;
      end
      error_seen[k] = (new_error[k] != CODE_NONE);
      // After a stop a slot keeps its own error when its writes were all
      // presented before it, or when it is ahead of the slot that stopped
      // the channel on an error
      error_allowed[k] = stop_reg ?
          (issued_at_stop_reg[k] || (!stop_abort_reg && ahead_of_stop[k])) :
          (!abort_now || all_issued[k]);
    end
  end

  // Oldest slot with an error in this cycle
  wire        stop_by_error = !stop_reg && !abort_now && (|error_seen);
  wire [ 1:0] error_slot = error_seen[head] ? head : error_seen[head_1] ? head_1 : head_2;

  // STATUS SEQUENCE
  // In a run the oldest slot writes its status once every write of it is
  // acknowledged, or at once when it failed its read or check. After a stop
  // and the drain, the oldest slots are written or dropped one by one.
  // A presented AR or AW stays up until it is taken, so it is waited for too
  wire        drained = !m_ar_valid && !m_aw_valid &&
                        stage_empty && !stage_held && !quad_valid_reg && ack_idle &&
                        reads_idle && !desc_busy && slot_idle[0] && slot_idle[1] && slot_idle[2];
  wire        used = (count != 2'd0);
  wire        head_complete = slot_ready[head] && all_issued[head] && slot_idle[head];
  wire        head_current = (head == stop_head_reg) && !stop_head_done_reg;
  wire        head_gets_status = head_current || started_reg[head] ||
                                 (!stop_abort_reg && (head == stop_slot_reg));
  wire        head_ok = (!stop_abort_reg && !passed_stop_reg && (head != stop_slot_reg)) ||
                        (stop_abort_reg && issued_at_stop_reg[head]);
  wire [ 7:0] stopped_code = slot_failed[head] ? f_code[head] :
                             (err_code_reg[head] != CODE_NONE) ? err_code_reg[head] :
                             head_ok ? CODE_OK : CODE_ABORTED;
  wire        sequence_ready = used && !status_busy_reg && !status_ack;
  wire        stopped_turn = stop_reg && drained && sequence_ready;
  wire        run_turn = !stop_reg && sequence_ready && (slot_failed[head] || head_complete);

  assign status_req  = run_turn || (stopped_turn && head_gets_status);
  assign status_slot = head;
  assign status_code = stop_reg ? stopped_code : (slot_failed[head] ? f_code[head] : CODE_OK);

  wire        discard = stopped_turn && !head_gets_status;
  wire        stopped_finish = stop_reg && drained && !used && !status_busy_reg && !status_ack;

  // After a status acknowledge in a run the chain goes on unless the slot
  // failed or was the last one
  wire        run_last = (status_code_reg != CODE_OK) || !f_link[status_slot_reg];
  wire        run_finish = !stop_reg && status_ack && run_last;
  wire [ 1:0] after_status = ring_next(status_slot_reg);
  wire        next_gets_status = count[1] &&
                                 (started_reg[after_status] ||
                                  (!stop_abort_reg && (after_status == stop_slot_reg)));
  wire        move_cur = status_ack && (stop_reg ? next_gets_status : !run_last);

  assign release_head = status_ack || discard;

  // After a stop only the current descriptor is still read, when its read
  // had not begun
  wire keep_current = (count == 2'd0) && (stop_reg ? stop_empty_reg : 1'b1);
  assign stop_read = (stop_reg || abort_now) && !keep_current;

  // SEQUENCER
  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg             <= 1'b0;
      abort_reg            <= 1'b0;
      last_code_reg        <= CODE_NONE;
      cur_desc_reg         <= 14'd0;
      stop_reg             <= 1'b0;
      stop_abort_reg       <= 1'b0;
      stop_slot_reg        <= 2'd0;
      stop_code_reg        <= CODE_NONE;
      stop_head_reg        <= 2'd0;
      stop_head_done_reg   <= 1'b0;
      stop_empty_reg       <= 1'b0;
      passed_stop_reg      <= 1'b0;
      status_busy_reg      <= 1'b0;
      status_slot_reg      <= 2'd0;
      status_code_reg      <= CODE_NONE;
      src_slot_reg         <= 2'd0;
      src_active_reg       <= 1'b0;
      src_dir_reg          <= 1'b0;
      dst_slot_reg         <= 2'd0;
      dst_active_reg       <= 1'b0;
      dst_dir_reg          <= 1'b0;
      dst_row_bytes_m1_reg <= 16'd0;
      started_reg          <= {NUM_SLOTS{1'b0}};
      walk_done_reg        <= {NUM_SLOTS{1'b0}};
      issued_at_stop_reg   <= {NUM_SLOTS{1'b0}};
      src_taken_reg        <= {NUM_SLOTS{1'b0}};
      dst_taken_reg        <= {NUM_SLOTS{1'b0}};
      for (t = 0; t < NUM_SLOTS; t = t + 1) begin
        err_code_reg[t]   <= CODE_NONE;
        writes_out_reg[t] <= 10'd0;
        bursts_out_reg[t] <= 4'd0;
      end
    end else begin
      // Start
      if (!busy_reg) begin
        abort_reg <= 1'b0;
        if (start && !abort) begin
          busy_reg           <= 1'b1;
          cur_desc_reg       <= desc_ptr;
          stop_reg           <= 1'b0;
          passed_stop_reg    <= 1'b0;
          src_slot_reg       <= 2'd0;
          src_active_reg     <= 1'b0;
          dst_slot_reg       <= 2'd0;
          dst_active_reg     <= 1'b0;
          started_reg        <= {NUM_SLOTS{1'b0}};
          walk_done_reg      <= {NUM_SLOTS{1'b0}};
          issued_at_stop_reg <= {NUM_SLOTS{1'b0}};
          src_taken_reg      <= {NUM_SLOTS{1'b0}};
          dst_taken_reg      <= {NUM_SLOTS{1'b0}};
          for (t = 0; t < NUM_SLOTS; t = t + 1) begin
            err_code_reg[t] <= CODE_NONE;
          end
        end
      end else if (abort) begin
        abort_reg <= 1'b1;
      end

      // Walker slots
      if (src_load) begin
        src_active_reg    <= 1'b1;
        src_taken_reg[ss] <= 1'b1;
        src_dir_reg    <= f_dir[ss];
      end else if (src_finish) begin
        src_active_reg <= 1'b0;
        src_slot_reg   <= ring_next(ss);
      end
      if (dst_load) begin
        dst_active_reg       <= 1'b1;
        dst_taken_reg[ds]    <= 1'b1;
        dst_dir_reg          <= f_dir[ds];
        dst_row_bytes_m1_reg <= f_row_bytes[ds] - 16'd1;
      end else if (dst_finish) begin
        dst_active_reg    <= 1'b0;
        dst_slot_reg      <= ring_next(ds);
        walk_done_reg[ds] <= 1'b1;
      end

      // Writes in flight, starts and errors of every slot
      for (t = 0; t < NUM_SLOTS; t = t + 1) begin
        writes_out_reg[t] <= writes_out_reg[t] +
                             ((write_issue && (stage_out_slot == t[1:0])) ? {7'd0, load_words} :
                                                                            10'd0) -
                             {4'd0, ack_count[t*6+:6]};
        bursts_out_reg[t] <= bursts_out_reg[t] + {3'd0, aw_step && (ds == t[1:0])} -
                             {3'd0, s_b_valid && (b_slot == t[1:0])};
        if ((write_issue && (stage_out_slot == t[1:0])) || (aw_step && (ds == t[1:0]))) begin
          started_reg[t] <= 1'b1;
        end
        if (error_seen[t] && error_allowed[t] && (err_code_reg[t] == CODE_NONE)) begin
          err_code_reg[t] <= new_error[t];
        end
      end

      // Stop
      if (busy_reg && !stop_reg && (abort_now || stop_by_error)) begin
        stop_reg           <= 1'b1;
        stop_abort_reg     <= !stop_by_error;
        stop_slot_reg      <= error_slot;
        stop_code_reg      <= new_error[error_slot];
        // A status acknowledged in this cycle makes the next slot current
        stop_head_reg      <= status_ack ? head_1 : head;
        stop_head_done_reg <= status_busy_reg && !status_ack;
        stop_empty_reg     <= (count == {1'b0, status_ack});
        issued_at_stop_reg <= all_issued;
      end

      // Status writes
      if (status_issue) begin
        status_busy_reg <= 1'b1;
        status_slot_reg <= head;
        status_code_reg <= status_code;
      end
      if (status_ack) begin
        status_busy_reg <= 1'b0;
        last_code_reg   <= status_code_reg;
      end
      if (move_cur) begin
        cur_desc_reg <= f_next[status_slot_reg];
      end
      if (release_head) begin
        if (stop_reg && (head == stop_slot_reg)) begin
          passed_stop_reg <= 1'b1;
        end
        started_reg[head]        <= 1'b0;
        src_taken_reg[head]      <= 1'b0;
        dst_taken_reg[head]      <= 1'b0;
        walk_done_reg[head]      <= 1'b0;
        issued_at_stop_reg[head] <= 1'b0;
        err_code_reg[head]       <= CODE_NONE;
      end

      // End of the chain
      if (run_finish || stopped_finish) begin
        src_active_reg <= 1'b0;
        dst_active_reg <= 1'b0;
      end
      if (run_finish) begin
        busy_reg      <= 1'b0;
        abort_reg     <= 1'b0;
        last_code_reg <= abort_reg ? CODE_ABORTED : status_code_reg;
      end
      if (stopped_finish) begin
        busy_reg      <= 1'b0;
        abort_reg     <= 1'b0;
        stop_reg      <= 1'b0;
        last_code_reg <= stop_abort_reg ? CODE_ABORTED : stop_code_reg;
      end
    end
  end


  wire in_xfer = busy_reg;

  assign busy        = busy_reg;
  assign aborting    = abort_reg;
  assign code        = last_code_reg;
  assign cur_desc    = cur_desc_reg;
  // The interrupt bits change in the same cycle as BUSY and CODE
  assign done_pulse  = status_ack && (status_code_reg == CODE_OK) && f_irq[status_slot_reg];
  assign error_pulse = (run_finish && (abort_reg || (status_code_reg != CODE_OK))) ||
                       stopped_finish;

  wire unused_signals = &{1'b0, src_first_byte[1:0], src_last_byte[1:0], stage_out_beat[27:16],
                          unused_index, unused_is_spm, unused_is_reg, unused_is_reserved,
                          unused_region_match, unused_region_index, in_xfer};

endmodule
