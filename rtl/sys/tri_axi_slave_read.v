// Read side of the host port: walks bursts, issues word reads and assembles R beats.
module tri_axi_slave_read #(
    parameter ID_W = 4
) (
    input wire clk,
    input wire rst_n,

    // ADDRESS
    input  wire            s_ar_valid,
    output wire            s_ar_ready,
    input  wire [ID_W-1:0] s_ar_id,
    input  wire [    19:0] s_ar_addr,
    input  wire [     7:0] s_ar_len,
    input  wire [     1:0] s_ar_size,
    input  wire [     1:0] s_ar_burst,

    // WORD REQUESTS
    output wire        m_req_valid,
    input  wire        m_req_grant,
    output wire [19:0] m_req_addr,
    output wire [ 3:0] m_req_be,
    output wire [ 4:0] m_req_tag,

    // WORD RESPONSES
    input wire        s_rsp_valid,
    input wire [ 3:0] s_rsp_index,  // {slot, word} of the read tag
    input wire [31:0] s_rsp_data,
    input wire        s_rsp_err,

    // READ DATA
    output wire            m_r_valid,
    input  wire            m_r_ready,
    output wire [ID_W-1:0] m_r_id,
    output wire [    63:0] m_r_data,
    output wire [     1:0] m_r_resp,
    output wire            m_r_last
);

  localparam SLOT_W = 3;
  localparam NUM_SLOTS = 1 << SLOT_W;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  // BURST STATE
  reg                     active_reg;
  reg                     active_next;
  reg     [     ID_W-1:0] id_reg;
  reg     [         19:0] addr_reg;
  reg     [         19:0] addr_next;
  reg     [          7:0] len_reg;
  reg     [          1:0] size_reg;
  reg     [          1:0] burst_reg;
  reg     [          7:0] beats_left_reg;  // beats after the current one
  reg     [          7:0] beats_left_next;
  reg                     fresh_reg;  // current beat has no slot yet
  reg                     fresh_next;
  reg     [          1:0] words_reg;  // words of the current beat still to issue
  reg     [          1:0] words_next;
  reg     [   SLOT_W-1:0] beat_slot_reg;
  reg     [   SLOT_W-1:0] beat_slot_next;

  // BEAT BUFFER
  reg     [NUM_SLOTS-1:0] slot_valid_reg;
  reg     [NUM_SLOTS-1:0] slot_valid_next;
  reg     [          1:0] slot_pending_reg                                       [0:NUM_SLOTS-1];
  reg     [          1:0] slot_pending_next                                      [0:NUM_SLOTS-1];
  reg     [NUM_SLOTS-1:0] slot_err_reg;
  reg     [NUM_SLOTS-1:0] slot_err_next;
  reg     [NUM_SLOTS-1:0] slot_decerr_reg;
  reg     [NUM_SLOTS-1:0] slot_last_reg;
  reg     [     ID_W-1:0] slot_id_reg                                            [0:NUM_SLOTS-1];
  reg     [         63:0] slot_data_reg                                          [0:NUM_SLOTS-1];
  reg     [   SLOT_W-1:0] head_reg;
  reg     [   SLOT_W-1:0] tail_reg;
  reg     [     SLOT_W:0] count_reg;
  reg     [     SLOT_W:0] count_next;

  wire    [          7:0] beat_lanes;
  wire                    beat_decerr;
  wire    [         19:0] beat_next_addr;
  wire    [          1:0] beat_words;
  wire    [          1:0] words_open;
  wire                    slot_free;
  wire                    can_work;
  wire                    issue_word;
  wire                    fire;
  wire    [          1:0] words_left;
  wire                    beat_done;
  wire                    burst_done;
  wire                    allocate;
  wire                    load;
  wire    [   SLOT_W-1:0] issue_slot;
  wire                    pop;
  wire    [   SLOT_W-1:0] rsp_slot;
  wire                    rsp_word;

  integer                 i;

  // BEAT DECODE
  tri_axi_beat beat (
      .addr     (addr_reg),
      .size     (size_reg),
      .len      (len_reg),
      .burst    (burst_reg),
      .lanes    (beat_lanes),
      .decerr   (beat_decerr),
      .next_addr(beat_next_addr)
  );

  assign beat_words  = beat_decerr ? 2'b00 : {|beat_lanes[7:4], |beat_lanes[3:0]};
  assign words_open  = fresh_reg ? beat_words : words_reg;

  // ISSUE
  // A beat takes its slot together with its first word, so a two-word beat
  // issues in two cycles without a separate allocation cycle.
  assign slot_free   = (count_reg != NUM_SLOTS[SLOT_W:0]);
  assign can_work    = active_reg && (!fresh_reg || slot_free);
  assign issue_word  = words_open[0] ? 1'b0 : 1'b1;
  assign issue_slot  = fresh_reg ? tail_reg : beat_slot_reg;
  assign m_req_valid = can_work && (words_open != 2'b00);
  assign m_req_addr  = {addr_reg[19:3], issue_word, 2'b00};
  assign m_req_be    = issue_word ? beat_lanes[7:4] : beat_lanes[3:0];
  assign m_req_tag   = {1'b0, issue_slot, issue_word};

  assign fire        = m_req_valid && m_req_grant;
  assign words_left  = fire ? (words_open & (issue_word ? 2'b01 : 2'b10)) : words_open;
  assign beat_done   = can_work && (words_left == 2'b00);
  assign burst_done  = beat_done && (beats_left_reg == 8'd0);
  assign allocate    = can_work && fresh_reg && (fire || (words_open == 2'b00));
  assign load        = s_ar_valid && (!active_reg || burst_done);
  assign s_ar_ready  = !active_reg || burst_done;

  always @* begin
    active_next     = active_reg;
    addr_next       = addr_reg;
    beats_left_next = beats_left_reg;
    fresh_next      = fresh_reg;
    words_next      = words_reg;
    beat_slot_next  = beat_slot_reg;
    if (allocate) begin
      fresh_next     = 1'b0;
      beat_slot_next = tail_reg;
    end
    if (can_work) begin
      words_next = words_left;
    end
    if (beat_done) begin
      fresh_next      = 1'b1;
      addr_next       = beat_next_addr;
      beats_left_next = beats_left_reg - 1'b1;
      if (burst_done) begin
        active_next = 1'b0;
      end
    end
    if (load) begin
      active_next     = 1'b1;
      addr_next       = s_ar_addr;
      beats_left_next = s_ar_len;
      fresh_next      = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      fresh_reg      <= 1'b1;
      words_reg      <= 2'b00;
      beats_left_reg <= 8'd0;
      beat_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      active_reg     <= active_next;
      fresh_reg      <= fresh_next;
      words_reg      <= words_next;
      beats_left_reg <= beats_left_next;
      beat_slot_reg  <= beat_slot_next;
    end
  end

  always @(posedge clk) begin
    addr_reg <= addr_next;
    if (load) begin
      id_reg    <= s_ar_id;
      len_reg   <= s_ar_len;
      size_reg  <= s_ar_size;
      burst_reg <= s_ar_burst;
    end
  end

  // BEAT BUFFER
  assign pop      = m_r_valid && m_r_ready;
  assign rsp_slot = s_rsp_index[3:1];
  assign rsp_word = s_rsp_index[0];

  always @* begin
    slot_valid_next = slot_valid_reg;
    slot_err_next   = slot_err_reg;
    count_next      = count_reg;
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      slot_pending_next[i] = slot_pending_reg[i];
    end
    if (allocate) begin
      slot_valid_next[tail_reg]   = 1'b1;
      slot_err_next[tail_reg]     = 1'b0;
      slot_pending_next[tail_reg] = words_open;
    end
    if (s_rsp_valid) begin
      slot_pending_next[rsp_slot][rsp_word] = 1'b0;
      slot_err_next[rsp_slot] = slot_err_reg[rsp_slot] | s_rsp_err;
    end
    if (pop) begin
      slot_valid_next[head_reg] = 1'b0;
    end
    if (allocate && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !allocate) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {NUM_SLOTS{1'b0}};
      slot_err_reg   <= {NUM_SLOTS{1'b0}};
      head_reg       <= {SLOT_W{1'b0}};
      tail_reg       <= {SLOT_W{1'b0}};
      count_reg      <= {(SLOT_W + 1) {1'b0}};
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        slot_pending_reg[i] <= 2'b00;
      end
    end else begin
      slot_valid_reg <= slot_valid_next;
      slot_err_reg   <= slot_err_next;
      count_reg      <= count_next;
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        slot_pending_reg[i] <= slot_pending_next[i];
      end
      if (allocate) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  // Words that are not requested read as zero.
  always @(posedge clk) begin
    if (allocate) begin
      slot_decerr_reg[tail_reg] <= beat_decerr;
      slot_last_reg[tail_reg]   <= (beats_left_reg == 8'd0);
      slot_id_reg[tail_reg]     <= id_reg;
      slot_data_reg[tail_reg]   <= 64'd0;
    end
    if (s_rsp_valid && !rsp_word) begin
      slot_data_reg[rsp_slot][31:0] <= s_rsp_data;
    end
    if (s_rsp_valid && rsp_word) begin
      slot_data_reg[rsp_slot][63:32] <= s_rsp_data;
    end
  end

  // READ DATA
  assign m_r_valid = slot_valid_reg[head_reg] && (slot_pending_reg[head_reg] == 2'b00);
  assign m_r_id = slot_id_reg[head_reg];
  assign m_r_data = slot_data_reg[head_reg];
  assign m_r_last = slot_last_reg[head_reg];
  assign m_r_resp  = slot_decerr_reg[head_reg] ? RESP_DECERR :
                     slot_err_reg[head_reg] ? RESP_SLVERR : RESP_OKAY;

endmodule
