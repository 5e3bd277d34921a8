// Write side of the host port: walks bursts, issues word writes and counts acknowledges for B.
module tri_axi_slave_write #(
    parameter ID_W = 4
) (
    input wire clk,
    input wire rst_n,

    // ADDRESS
    input  wire            s_aw_valid,
    output wire            s_aw_ready,
    input  wire [ID_W-1:0] s_aw_id,
    input  wire [    19:0] s_aw_addr,
    input  wire [     7:0] s_aw_len,
    input  wire [     1:0] s_aw_size,
    input  wire [     1:0] s_aw_burst,

    // WRITE DATA
    input  wire        s_w_valid,
    output wire        s_w_ready,
    input  wire [63:0] s_w_data,
    input  wire [ 7:0] s_w_strb,

    // WORD REQUESTS
    output wire        m_req_valid,
    input  wire        m_req_grant,
    output wire [19:0] m_req_addr,
    output wire [ 3:0] m_req_be,
    output wire [31:0] m_req_wdata,
    output wire [ 4:0] m_req_tag,

    // WORD RESPONSES
    input wire       s_rsp_valid,
    input wire [3:0] s_rsp_index,  // write tag without its direction bit
    input wire       s_rsp_err,

    // WRITE RESPONSE
    output wire            m_b_valid,
    input  wire            m_b_ready,
    output wire [ID_W-1:0] m_b_id,
    output wire [     1:0] m_b_resp
);

  localparam TAG_W = 4;
  localparam NUM_TAGS = 1 << TAG_W;
  localparam BURST_W = 2;
  localparam NUM_BURSTS = 1 << BURST_W;
  localparam COUNT_W = TAG_W + 1;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  // BURST STATE
  reg active_reg;
  reg active_next;
  reg [19:0] addr_reg;
  reg [19:0] addr_next;
  reg [7:0] len_reg;
  reg [1:0] size_reg;
  reg [1:0] burst_reg;
  reg [7:0] beats_left_reg;
  reg [7:0] beats_left_next;
  reg fresh_reg;  // words of the current beat not yet latched
  reg fresh_next;
  reg [1:0] words_reg;
  reg [1:0] words_next;
  reg [BURST_W-1:0] burst_slot_reg;  // B entry of the burst being walked

  // WRITE RESPONSE TABLE
  reg [NUM_BURSTS-1:0] entry_valid_reg;
  reg [NUM_BURSTS-1:0] entry_valid_next;
  reg [NUM_BURSTS-1:0] entry_issued_reg;  // every beat of the burst has issued
  reg [NUM_BURSTS-1:0] entry_issued_next;
  reg [NUM_BURSTS-1:0] entry_slverr_reg;
  reg [NUM_BURSTS-1:0] entry_slverr_next;
  reg [NUM_BURSTS-1:0] entry_decerr_reg;
  reg [NUM_BURSTS-1:0] entry_decerr_next;
  reg [COUNT_W-1:0] entry_count_reg[0:NUM_BURSTS-1];  // word writes not yet acknowledged
  reg [COUNT_W-1:0] entry_count_next[0:NUM_BURSTS-1];
  reg [ID_W-1:0] entry_id_reg[0:NUM_BURSTS-1];
  reg [BURST_W-1:0] entry_head_reg;
  reg [BURST_W-1:0] entry_tail_reg;

  // TAG TABLE
  reg [NUM_TAGS-1:0] tag_busy_reg;
  reg [NUM_TAGS-1:0] tag_busy_next;
  reg [BURST_W-1:0] tag_entry_reg[0:NUM_TAGS-1];
  reg [TAG_W-1:0] tag_tail_reg;

  wire [7:0] beat_lanes;
  wire beat_decerr;
  wire [19:0] beat_next_addr;
  wire [7:0] beat_be;
  wire [1:0] beat_words;
  wire [1:0] words_open;
  wire can_work;
  wire issue_word;
  wire fire;
  wire [1:0] words_left;
  wire beat_done;
  wire burst_done;
  wire entry_free;
  wire load;
  wire [BURST_W-1:0] rsp_entry;
  wire pop;

  integer i;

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

  // Strobes outside the beat's lanes are dropped, so a write never reaches
  // bytes that the burst does not address.
  assign beat_be     = beat_lanes & s_w_strb;
  assign beat_words  = beat_decerr ? 2'b00 : {|beat_be[7:4], |beat_be[3:0]};
  assign words_open  = fresh_reg ? beat_words : words_reg;

  // ISSUE
  assign can_work    = active_reg && s_w_valid;
  assign issue_word  = words_open[0] ? 1'b0 : 1'b1;
  assign m_req_valid = can_work && (words_open != 2'b00) && !tag_busy_reg[tag_tail_reg];
  assign m_req_addr  = {addr_reg[19:3], issue_word, 2'b00};
  assign m_req_be    = issue_word ? beat_be[7:4] : beat_be[3:0];
  assign m_req_wdata = issue_word ? s_w_data[63:32] : s_w_data[31:0];
  assign m_req_tag   = {1'b1, tag_tail_reg};

  assign fire        = m_req_valid && m_req_grant;
  assign words_left  = fire ? (words_open & (issue_word ? 2'b01 : 2'b10)) : words_open;
  assign beat_done   = can_work && (words_left == 2'b00);
  assign burst_done  = beat_done && (beats_left_reg == 8'd0);
  assign s_w_ready   = beat_done;

  assign entry_free  = !entry_valid_reg[entry_tail_reg];
  assign load        = s_aw_valid && entry_free && (!active_reg || burst_done);
  assign s_aw_ready  = entry_free && (!active_reg || burst_done);

  always @* begin
    active_next     = active_reg;
    addr_next       = addr_reg;
    beats_left_next = beats_left_reg;
    fresh_next      = fresh_reg;
    words_next      = words_reg;
    if (can_work) begin
      fresh_next = 1'b0;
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
      addr_next       = s_aw_addr;
      beats_left_next = s_aw_len;
      fresh_next      = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      fresh_reg      <= 1'b1;
      words_reg      <= 2'b00;
      beats_left_reg <= 8'd0;
      burst_slot_reg <= {BURST_W{1'b0}};
    end else begin
      active_reg     <= active_next;
      fresh_reg      <= fresh_next;
      words_reg      <= words_next;
      beats_left_reg <= beats_left_next;
      if (load) begin
        burst_slot_reg <= entry_tail_reg;
      end
    end
  end

  always @(posedge clk) begin
    addr_reg <= addr_next;
    if (load) begin
      len_reg   <= s_aw_len;
      size_reg  <= s_aw_size;
      burst_reg <= s_aw_burst;
    end
  end

  // TAGS
  assign rsp_entry = tag_entry_reg[s_rsp_index];

  always @* begin
    tag_busy_next = tag_busy_reg;
    if (s_rsp_valid) begin
      tag_busy_next[s_rsp_index] = 1'b0;
    end
    if (fire) begin
      tag_busy_next[tag_tail_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_busy_reg <= {NUM_TAGS{1'b0}};
      tag_tail_reg <= {TAG_W{1'b0}};
    end else begin
      tag_busy_reg <= tag_busy_next;
      if (fire) begin
        tag_tail_reg <= tag_tail_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      tag_entry_reg[tag_tail_reg] <= burst_slot_reg;
    end
  end

  // WRITE RESPONSE TABLE
  assign pop = m_b_valid && m_b_ready;

  always @* begin
    entry_valid_next  = entry_valid_reg;
    entry_issued_next = entry_issued_reg;
    entry_slverr_next = entry_slverr_reg;
    entry_decerr_next = entry_decerr_reg;
    for (i = 0; i < NUM_BURSTS; i = i + 1) begin
      entry_count_next[i] = entry_count_reg[i];
      if (fire && (burst_slot_reg == i[BURST_W-1:0])) begin
        entry_count_next[i] = entry_count_next[i] + 1'b1;
      end
      if (s_rsp_valid && (rsp_entry == i[BURST_W-1:0])) begin
        entry_count_next[i] = entry_count_next[i] - 1'b1;
      end
    end
    if (s_rsp_valid && s_rsp_err) begin
      entry_slverr_next[rsp_entry] = 1'b1;
    end
    if (beat_done && beat_decerr) begin
      entry_decerr_next[burst_slot_reg] = 1'b1;
    end
    if (burst_done) begin
      entry_issued_next[burst_slot_reg] = 1'b1;
    end
    if (pop) begin
      entry_valid_next[entry_head_reg] = 1'b0;
    end
    if (load) begin
      entry_valid_next[entry_tail_reg]  = 1'b1;
      entry_issued_next[entry_tail_reg] = 1'b0;
      entry_slverr_next[entry_tail_reg] = 1'b0;
      entry_decerr_next[entry_tail_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg  <= {NUM_BURSTS{1'b0}};
      entry_issued_reg <= {NUM_BURSTS{1'b0}};
      entry_slverr_reg <= {NUM_BURSTS{1'b0}};
      entry_decerr_reg <= {NUM_BURSTS{1'b0}};
      entry_head_reg   <= {BURST_W{1'b0}};
      entry_tail_reg   <= {BURST_W{1'b0}};
      for (i = 0; i < NUM_BURSTS; i = i + 1) begin
        entry_count_reg[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      entry_valid_reg  <= entry_valid_next;
      entry_issued_reg <= entry_issued_next;
      entry_slverr_reg <= entry_slverr_next;
      entry_decerr_reg <= entry_decerr_next;
      for (i = 0; i < NUM_BURSTS; i = i + 1) begin
        entry_count_reg[i] <= entry_count_next[i];
      end
      if (load) begin
        entry_tail_reg <= entry_tail_reg + 1'b1;
      end
      if (pop) begin
        entry_head_reg <= entry_head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      entry_id_reg[entry_tail_reg] <= s_aw_id;
    end
  end

  // WRITE RESPONSE
  assign m_b_valid = entry_valid_reg[entry_head_reg] && entry_issued_reg[entry_head_reg] &&
                     (entry_count_reg[entry_head_reg] == {COUNT_W{1'b0}});
  assign m_b_id = entry_id_reg[entry_head_reg];
  assign m_b_resp  = entry_decerr_reg[entry_head_reg] ? RESP_DECERR :
                     entry_slverr_reg[entry_head_reg] ? RESP_SLVERR : RESP_OKAY;

endmodule
