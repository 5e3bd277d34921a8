// Vector permutation, reduction and mask unit working on whole register groups.
module tri_vec_perm (
    input  wire         clk,
    input  wire         rst_n,
    // instruction
    input  wire         s_valid,
    output wire         s_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the major opcode was decoded by the core
    input  wire [ 31:0] s_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] s_sew,
    input  wire [  2:0] s_lmul,
    input  wire [  7:0] s_vl,
    input  wire [  7:0] s_vstart,
    input  wire [ 31:0] s_scalar,
    // register read
    output wire         m_rd_valid,
    input  wire         s_rd_grant,
    output reg  [  4:0] m_rd_reg,
    output reg          m_rd_last,
    input  wire [127:0] s_rd_data,
    // register write
    output wire         m_wr_valid,
    input  wire         s_wr_grant,
    output wire [  4:0] m_wr_reg,
    output wire [127:0] m_wr_data,
    output wire [ 15:0] m_wr_be,
    // scalar result
    output wire         m_scalar_valid,
    output wire [ 31:0] m_scalar_data,
    output wire         m_done
);

  localparam VLEN = 128;
  localparam GROUP_BITS = 1024;
  localparam SLOTS = 4;
  localparam INDEX_W = 7;
  localparam POS_W = 8;
  localparam REG_BYTES = 16;
  // Four destination registers in the output window let a slot group be issued before the
  // writes of the three registers ahead of it are granted
  localparam [3:0] WINDOW_REGS = 4'd4;
  localparam WINDOW_BITS = WINDOW_REGS * VLEN;
  localparam WINDOW_BYTES = WINDOW_REGS * REG_BYTES;

  // ENCODING FIELDS
  localparam F3_OPIVV = 3'b000;
  localparam F3_OPMVV = 3'b010;
  localparam F3_OPIVI = 3'b011;
  localparam F3_OPIVX = 3'b100;
  localparam F3_OPMVX = 3'b110;
  localparam F6_RGATHER = 6'b001100;
  localparam F6_SLIDEUP = 6'b001110;
  localparam F6_SLIDEDOWN = 6'b001111;
  localparam F6_WXUNARY0 = 6'b010000;
  localparam F6_MUNARY0 = 6'b010100;
  localparam F6_COMPRESS = 6'b010111;
  localparam F6_WREDSUMU = 6'b110000;
  localparam F6_WREDSUM = 6'b110001;
  localparam VS1_VMV_X_S = 5'b00000;
  localparam VS1_VCPOP = 5'b10000;
  localparam VS1_VFIRST = 5'b10001;
  localparam VS1_VMSBF = 5'b00001;
  localparam VS1_VMSOF = 5'b00010;
  localparam VS1_VMSIF = 5'b00011;
  localparam VS1_VIOTA = 5'b10000;
  localparam VS1_VID = 5'b10001;

  // OPERATIONS
  localparam OP_W = 5;
  localparam OP_NONE = 5'd0;
  localparam OP_GATHER_VV = 5'd1;
  localparam OP_GATHER_EI16 = 5'd2;
  localparam OP_GATHER_X = 5'd3;
  localparam OP_SLIDEUP = 5'd4;
  localparam OP_SLIDEDOWN = 5'd5;
  localparam OP_SLIDE1UP = 5'd6;
  localparam OP_SLIDE1DOWN = 5'd7;
  localparam OP_COMPRESS = 5'd8;
  localparam OP_IOTA = 5'd9;
  localparam OP_ID = 5'd10;
  localparam OP_RED = 5'd11;
  localparam OP_MASK_LOGIC = 5'd12;
  localparam OP_CPOP = 5'd13;
  localparam OP_FIRST = 5'd14;
  localparam OP_MSBF = 5'd15;
  localparam OP_MSIF = 5'd16;
  localparam OP_MSOF = 5'd17;
  localparam OP_MV_X_S = 5'd18;
  localparam OP_MV_S_X = 5'd19;

  // Mask unit operations, as tri_vec_perm_mask decodes them
  localparam MASK_LOGIC = 3'd0;
  localparam MASK_SBF = 3'd1;
  localparam MASK_SIF = 3'd2;
  localparam MASK_SOF = 3'd3;
  localparam MASK_CPOP = 3'd4;
  localparam MASK_FIRST = 3'd5;

  localparam RED_SUM = 3'd0;
  localparam RED_MIN = 3'd5;
  localparam RED_MAX = 3'd7;

  // STATES
  localparam ST_IDLE = 3'd0;
  localparam ST_READ = 3'd1;
  localparam ST_RUN = 3'd2;
  localparam ST_MASK = 3'd3;
  localparam ST_FINAL = 3'd4;
  localparam ST_WRITE = 3'd5;
  localparam ST_DONE = 3'd6;

  // Read phases in order
  localparam PH_MASK = 3'd0;
  localparam PH_SOURCE = 3'd1;
  localparam PH_ONE = 3'd2;
  localparam PH_OLD = 3'd3;
  localparam PH_END = 3'd4;
  localparam READ_V0 = 0;
  localparam READ_SOURCE = 1;
  localparam READ_ONE = 2;
  localparam READ_OLD = 3;

  localparam SEW_8 = 2'd0;
  localparam SEW_16 = 2'd1;
  localparam SEW_32 = 2'd2;

  // INSTRUCTION STATE
  reg  [              2:0] state_reg;
  reg  [              2:0] state_next;
  reg  [         OP_W-1:0] op_reg;
  reg  [              1:0] sew_reg;
  reg  [              1:0] index_sew_reg;  // element width of vrgather indices
  reg  [              2:0] elem_log_reg;  // log2 of elements per register
  reg                      vm_reg;
  reg  [              4:0] vd_reg;
  reg  [              4:0] vs1_reg;
  reg  [              4:0] vs2_reg;
  reg  [              7:0] vl_reg;
  reg  [              7:0] vstart_reg;
  reg  [              7:0] vlmax_reg;
  reg  [             31:0] scalar_reg;
  reg  [              7:0] offset_reg;  // slide offset, clipped to 255
  reg  [              2:0] function_reg;
  reg                      wide_reg;
  reg                      signed_reg;
  reg  [              3:0] source_regs_reg;
  reg  [              3:0] dest_regs_reg;
  reg  [              4:0] last_group_reg;
  reg  [              3:0] read_enable_reg;

  // READ SEQUENCE
  reg  [              2:0] phase_reg;
  reg  [              2:0] phase_next;
  reg  [              3:0] read_count_reg;
  reg  [   GROUP_BITS-1:0] group_reg;
  reg  [         VLEN-1:0] v0_reg;
  reg  [         VLEN-1:0] one_reg;  // vs1 register or the current index register
  reg  [         VLEN-1:0] old_reg;
  reg                      index_loaded_reg;
  reg  [              2:0] index_number_reg;

  // ELEMENT ENGINE
  reg  [              4:0] group_count_reg;
  reg                      issue_done_reg;
  reg  [        POS_W-1:0] count_reg;
  reg                      e1_valid_reg;
  reg  [SLOTS*INDEX_W-1:0] e1_index_reg;
  reg  [        SLOTS-1:0] e1_zero_reg;
  reg  [        SLOTS-1:0] e1_scalar_reg;
  reg  [        SLOTS-1:0] e1_direct_reg;
  reg  [  SLOTS*POS_W-1:0] e1_direct_value_reg;
  reg  [        SLOTS-1:0] e1_write_reg;
  reg  [  SLOTS*POS_W-1:0] e1_position_reg;
  reg  [        POS_W-1:0] e1_mark_reg;
  reg                      e2_valid_reg;
  reg  [        SLOTS-1:0] e2_write_reg;
  reg  [  SLOTS*POS_W-1:0] e2_position_reg;
  reg  [        POS_W-1:0] e2_mark_reg;
  wire [     SLOTS*32-1:0] e2_value;

  // OUTPUT WINDOW
  reg  [  WINDOW_BITS-1:0] window_reg;
  reg  [ WINDOW_BYTES-1:0] window_be_reg;
  reg  [              3:0] write_index_reg;
  reg  [        POS_W-1:0] mark_reg;  // every position below is final
  reg                      flush_reg;
  reg  [             31:0] result_reg;

  // DECODE
  wire [              5:0] in_funct6 = s_instr[31:26];
  wire                     in_vm = s_instr[25];
  wire [              4:0] in_vs2 = s_instr[24:20];
  wire [              4:0] in_vs1 = s_instr[19:15];
  wire [              2:0] in_funct3 = s_instr[14:12];
  reg  [         OP_W-1:0] in_op;
  reg  [              3:0] in_lmul_regs;
  reg  [              7:0] in_vlmax;
  reg  [              3:0] in_source_regs;
  reg  [              3:0] in_dest_regs;
  reg  [              3:0] in_read_enable;
  reg  [              2:0] in_elem_log;

  always @(*) begin
    in_op = OP_NONE;
    case (in_funct3)
      F3_OPIVV: begin
        if (in_funct6 == F6_RGATHER) in_op = OP_GATHER_VV;
        else if (in_funct6 == F6_SLIDEUP) in_op = OP_GATHER_EI16;
        else if (in_funct6 == F6_WREDSUMU || in_funct6 == F6_WREDSUM) in_op = OP_RED;
      end
      F3_OPIVX, F3_OPIVI: begin
        if (in_funct6 == F6_RGATHER) in_op = OP_GATHER_X;
        else if (in_funct6 == F6_SLIDEUP) in_op = OP_SLIDEUP;
        else if (in_funct6 == F6_SLIDEDOWN) in_op = OP_SLIDEDOWN;
      end
      F3_OPMVV: begin
        if (in_funct6[5:3] == 3'b000) in_op = OP_RED;
        else if (in_funct6[5:3] == 3'b011) in_op = OP_MASK_LOGIC;
        else if (in_funct6 == F6_COMPRESS) in_op = OP_COMPRESS;
        else if (in_funct6 == F6_WXUNARY0) begin
          if (in_vs1 == VS1_VMV_X_S) in_op = OP_MV_X_S;
          else if (in_vs1 == VS1_VCPOP) in_op = OP_CPOP;
          else if (in_vs1 == VS1_VFIRST) in_op = OP_FIRST;
        end else if (in_funct6 == F6_MUNARY0) begin
          if (in_vs1 == VS1_VMSBF) in_op = OP_MSBF;
          else if (in_vs1 == VS1_VMSIF) in_op = OP_MSIF;
          else if (in_vs1 == VS1_VMSOF) in_op = OP_MSOF;
          else if (in_vs1 == VS1_VIOTA) in_op = OP_IOTA;
          else if (in_vs1 == VS1_VID) in_op = OP_ID;
        end
      end
      F3_OPMVX: begin
        if (in_funct6 == F6_SLIDEUP) in_op = OP_SLIDE1UP;
        else if (in_funct6 == F6_SLIDEDOWN) in_op = OP_SLIDE1DOWN;
        else if (in_funct6 == F6_WXUNARY0 && in_vs2 == 5'd0) in_op = OP_MV_S_X;
      end
      default: in_op = OP_NONE;
    endcase

    // Group sizes: fractional LMUL (vlmul 5, 6, 7 for 1/8, 1/4, 1/2) occupies one register
    in_elem_log  = 3'd4 - {1'b0, s_sew};
    in_lmul_regs = s_lmul[2] ? 4'd1 : (4'd1 << s_lmul[1:0]);
    if (s_lmul[2]) in_vlmax = (8'd16 >> s_sew) >> (3'd4 - {1'b0, s_lmul[1:0]});
    else in_vlmax = (8'd16 >> s_sew) << s_lmul[1:0];

    case (in_op)
      OP_GATHER_VV, OP_GATHER_EI16, OP_GATHER_X, OP_SLIDEUP, OP_SLIDEDOWN, OP_SLIDE1UP,
          OP_SLIDE1DOWN, OP_COMPRESS, OP_RED:
      in_source_regs = in_lmul_regs;
      OP_ID, OP_MV_S_X, OP_NONE: in_source_regs = 4'd0;
      default: in_source_regs = 4'd1;
    endcase
    case (in_op)
      OP_RED, OP_MASK_LOGIC, OP_MSBF, OP_MSIF, OP_MSOF, OP_MV_S_X: in_dest_regs = 4'd1;
      OP_CPOP, OP_FIRST, OP_MV_X_S, OP_NONE: in_dest_regs = 4'd0;
      default: in_dest_regs = in_lmul_regs;
    endcase

    // Read phases: v0, vs2 group, vs1, old vd
    in_read_enable[READ_V0] = !in_vm && in_op != OP_NONE && in_op != OP_COMPRESS
        && in_op != OP_MASK_LOGIC && in_op != OP_MV_X_S && in_op != OP_MV_S_X;
    in_read_enable[READ_SOURCE] = in_source_regs != 4'd0;
    in_read_enable[READ_ONE] = in_op == OP_COMPRESS || in_op == OP_RED || in_op == OP_MASK_LOGIC;
    in_read_enable[READ_OLD] = in_op == OP_MASK_LOGIC || in_op == OP_MSBF || in_op == OP_MSIF
        || in_op == OP_MSOF;
  end

  function [2:0] first_phase;
    input [3:0] enable;
    input [2:0] from;
    integer p;
    begin
      first_phase = PH_END;
      for (p = 3; p >= 0; p = p - 1) begin
        if (enable[p] && p >= from) first_phase = p[2:0];
      end
    end
  endfunction

  // INSTRUCTION REGISTERS
  wire accept = s_valid && state_reg == ST_IDLE;
  // A fractional group stops at VLMAX, so vrgatherei16 reads no index register past its
  // group. A full group of 32 slot groups wraps to 0 and the subtraction brings it back to 31.
  wire [4:0] in_vlmax_groups = in_vlmax[6:2] + {4'd0, in_vlmax[1:0] != 2'd0};
  wire [4:0] in_last_group = s_lmul[2] ? in_vlmax_groups - 5'd1
      : ({1'b0, in_lmul_regs} << (in_elem_log - 3'd2)) - 5'd1;

  always @(posedge clk) begin
    if (accept) begin
      op_reg <= in_op;
      sew_reg <= s_sew;
      index_sew_reg <= (in_op == OP_GATHER_EI16) ? SEW_16 : s_sew;
      elem_log_reg <= in_elem_log;
      vm_reg <= in_vm;
      vd_reg <= s_instr[11:7];
      vs1_reg <= in_vs1;
      vs2_reg <= in_vs2;
      vl_reg <= s_vl;
      vstart_reg <= s_vstart;
      vlmax_reg <= in_vlmax;
      scalar_reg <= s_scalar;
      offset_reg <= (s_scalar[31:8] != 24'd0) ? 8'hff : s_scalar[7:0];
      function_reg <= (in_funct3 == F3_OPIVV) ? RED_SUM : in_funct6[2:0];
      wide_reg <= in_funct3 == F3_OPIVV;
      signed_reg      <= (in_funct3 == F3_OPIVV) ? in_funct6[0]
          : (in_funct6[2:0] == RED_MIN || in_funct6[2:0] == RED_MAX);
      source_regs_reg <= in_source_regs;
      dest_regs_reg <= in_dest_regs;
      last_group_reg <= in_last_group;
      read_enable_reg <= in_read_enable;
    end
  end

  // MAIN SEQUENCE
  wire engine_empty = issue_done_reg && !e1_valid_reg && !e2_valid_reg;
  wire red_busy;
  wire mask_valid;
  wire [VLEN-1:0] mask_vd;
  wire [31:0] mask_scalar;
  wire [31:0] red_result;
  wire is_red = op_reg == OP_RED;
  wire is_mask_op = op_reg == OP_MASK_LOGIC || op_reg == OP_CPOP || op_reg == OP_FIRST
      || op_reg == OP_MSBF || op_reg == OP_MSIF || op_reg == OP_MSOF;
  wire is_final_op = op_reg == OP_MV_X_S || op_reg == OP_MV_S_X || op_reg == OP_NONE;
  wire is_scalar_op = op_reg == OP_MV_X_S || op_reg == OP_CPOP || op_reg == OP_FIRST;
  wire stream_index = op_reg == OP_GATHER_VV || op_reg == OP_GATHER_EI16;
  wire reads_done = phase_reg == PH_END;
  wire writes_done = write_index_reg == dest_regs_reg;
  wire read_grant = m_rd_valid && s_rd_grant;
  wire write_grant = m_wr_valid && s_wr_grant;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:  if (s_valid) state_next = ST_READ;
      ST_READ: begin
        if (reads_done) begin
          if (is_mask_op) state_next = ST_MASK;
          else if (is_final_op) state_next = ST_FINAL;
          else state_next = ST_RUN;
        end
      end
      ST_RUN: begin
        if (engine_empty) begin
          if (!is_red) state_next = ST_WRITE;
          else if (!red_busy) state_next = ST_FINAL;
        end
      end
      ST_MASK: begin
        if (mask_valid) state_next = (dest_regs_reg == 4'd0) ? ST_DONE : ST_WRITE;
      end
      ST_FINAL: state_next = (dest_regs_reg == 4'd0) ? ST_DONE : ST_WRITE;
      ST_WRITE: if (writes_done) state_next = ST_DONE;
      default:  state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) state_reg <= ST_IDLE;
    else state_reg <= state_next;
  end

  // REGISTER READS
  reg [2:0] index_needed;

  always @(*) begin
    case (index_sew_reg)
      SEW_8:   index_needed = group_count_reg[4:2];
      SEW_16:  index_needed = group_count_reg[3:1];
      default: index_needed = group_count_reg[2:0];
    endcase
  end

  wire index_ready = index_loaded_reg && index_number_reg == index_needed;
  wire index_read = state_reg == ST_RUN && stream_index && !issue_done_reg && !index_ready;

  assign m_rd_valid = (state_reg == ST_READ && !reads_done) || index_read;

  always @(*) begin
    case (phase_reg)
      PH_MASK:   m_rd_reg = 5'd0;
      PH_SOURCE: m_rd_reg = vs2_reg + {1'b0, read_count_reg};
      PH_ONE:    m_rd_reg = vs1_reg;
      PH_OLD:    m_rd_reg = vd_reg;
      default:   m_rd_reg = vs1_reg + {2'b00, index_needed};
    endcase
  end

  // LAST READ OF A REGISTER
  // A read releases its register unless a later phase reads it again. The index group of
  // vrgather.vv counts as read after vs2, one register at a time, so an index read is always
  // the last of its register. The vs2 group of a gather stays reserved until done, because
  // any destination element can read any source element.
  reg [2:0] index_last;

  always @(*) begin
    case (index_sew_reg)
      SEW_8:   index_last = last_group_reg[4:2];
      SEW_16:  index_last = last_group_reg[3:1];
      default: index_last = last_group_reg[2:0];
    endcase
  end

  function automatic in_group(input [4:0] r, input [4:0] first, input [3:0] count);
    begin
      in_group = ({1'b0, r} >= {1'b0, first}) && ({1'b0, r} < {1'b0, first} + {2'b00, count});
    end
  endfunction

  wire is_gather = op_reg == OP_GATHER_VV || op_reg == OP_GATHER_EI16 || op_reg == OP_GATHER_X;
  wire later_source = read_enable_reg[READ_SOURCE] && in_group(m_rd_reg, vs2_reg, source_regs_reg);
  wire later_one = read_enable_reg[READ_ONE] && m_rd_reg == vs1_reg;
  wire later_old = read_enable_reg[READ_OLD] && m_rd_reg == vd_reg;
  wire later_index = stream_index && in_group(m_rd_reg, vs1_reg, {1'b0, index_last} + 4'd1);

  always @(*) begin
    if (index_read) begin
      m_rd_last = 1'b1;
    end else begin
      case (phase_reg)
        PH_MASK:   m_rd_last = !(later_source || later_one || later_old || later_index);
        PH_SOURCE: m_rd_last = !is_gather && !(later_one || later_old || later_index);
        PH_ONE:    m_rd_last = !later_old;
        default:   m_rd_last = 1'b1;
      endcase
    end
  end

  always @(*) begin
    phase_next = phase_reg;
    if (accept) phase_next = first_phase(in_read_enable, PH_MASK);
    else if (state_reg == ST_READ && read_grant) begin
      if (phase_reg != PH_SOURCE || read_count_reg == source_regs_reg - 4'd1) begin
        phase_next = first_phase(read_enable_reg, phase_reg + 3'd1);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg        <= PH_END;
      read_count_reg   <= 4'd0;
      index_loaded_reg <= 1'b0;
      index_number_reg <= 3'd0;
    end else begin
      phase_reg <= phase_next;
      if (accept) begin
        read_count_reg   <= 4'd0;
        index_loaded_reg <= 1'b0;
      end else if (state_reg == ST_READ && read_grant && phase_reg == PH_SOURCE) begin
        read_count_reg <= read_count_reg + 4'd1;
      end
      if (index_read && s_rd_grant) begin
        index_loaded_reg <= 1'b1;
        index_number_reg <= index_needed;
      end
    end
  end

  always @(posedge clk) begin
    if (read_grant) begin
      if (index_read) begin
        one_reg <= s_rd_data;
      end else begin
        case (phase_reg)
          PH_MASK:   v0_reg <= s_rd_data;
          PH_SOURCE: group_reg[VLEN*read_count_reg[2:0]+:VLEN] <= s_rd_data;
          PH_ONE:    one_reg <= s_rd_data;
          default:   old_reg <= s_rd_data;
        endcase
      end
    end
  end

  // ELEMENT ENGINE ISSUE
  wire [POS_W-1:0] base = {1'b0, group_count_reg, 2'b00};
  wire [3:0] v0_bits = v0_reg[base[6:0]+:SLOTS];
  wire [VLEN-1:0] source_mask = group_reg[VLEN-1:0];
  wire [3:0] source_bits = source_mask[base[6:0]+:SLOTS];
  wire [3:0] select_bits = one_reg[base[6:0]+:SLOTS];
  wire [POS_W-1:0] fill_base = (op_reg == OP_COMPRESS) ? count_reg : base;
  wire [POS_W:0] window_end = {5'd0, write_index_reg + WINDOW_REGS} << elem_log_reg;
  wire fits = is_red || ({1'b0, fill_base} + 9'd3 < window_end);
  wire issue = state_reg == ST_RUN && !issue_done_reg && fits && (!stream_index || index_ready);

  reg [SLOTS*INDEX_W-1:0] slot_index;
  reg [SLOTS-1:0] slot_zero;
  reg [SLOTS-1:0] slot_scalar;
  reg [SLOTS-1:0] slot_direct;
  reg [SLOTS*POS_W-1:0] slot_direct_value;
  reg [SLOTS-1:0] slot_write;
  reg [SLOTS*POS_W-1:0] slot_position;
  reg [SLOTS-1:0] count_bits;
  reg [POS_W-1:0] count_next;
  reg [POS_W-1:0] prefix;
  reg [POS_W-1:0] element;
  reg active;
  reg below_vl;
  reg [31:0] index_value;
  reg [POS_W:0] down_index;
  integer k;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      element  = base + k[POS_W-1:0];
      below_vl = element < vl_reg;
      active   = element >= vstart_reg && below_vl && (vm_reg || v0_bits[k]);
      if (op_reg == OP_IOTA) count_bits[k] = source_bits[k] && below_vl && (vm_reg || v0_bits[k]);
      else count_bits[k] = select_bits[k] && below_vl;
    end

    prefix = count_reg;
    for (k = 0; k < SLOTS; k = k + 1) begin
      element  = base + k[POS_W-1:0];
      below_vl = element < vl_reg;
      active   = element >= vstart_reg && below_vl && (vm_reg || v0_bits[k]);
      case (index_sew_reg)
        SEW_8:   index_value = {24'd0, one_reg[8*{base[3:2], k[1:0]}+:8]};
        SEW_16:  index_value = {16'd0, one_reg[16*{base[2], k[1:0]}+:16]};
        default: index_value = one_reg[32*k[1:0]+:32];
      endcase
      down_index = {1'b0, element} + {1'b0, offset_reg};

      slot_index[INDEX_W*k+:INDEX_W] = element[INDEX_W-1:0];
      slot_zero[k] = 1'b0;
      slot_scalar[k] = 1'b0;
      slot_direct[k] = 1'b0;
      slot_direct_value[POS_W*k+:POS_W] = element;
      slot_write[k] = active;
      slot_position[POS_W*k+:POS_W] = element;
      case (op_reg)
        OP_GATHER_VV, OP_GATHER_EI16: begin
          slot_index[INDEX_W*k+:INDEX_W] = index_value[INDEX_W-1:0];
          slot_zero[k] = index_value >= {24'd0, vlmax_reg};
        end
        OP_GATHER_X: begin
          slot_index[INDEX_W*k+:INDEX_W] = scalar_reg[INDEX_W-1:0];
          slot_zero[k] = scalar_reg >= {24'd0, vlmax_reg};
        end
        OP_SLIDEUP: begin
          slot_index[INDEX_W*k+:INDEX_W] = element[INDEX_W-1:0] - offset_reg[INDEX_W-1:0];
          slot_write[k] = active && element >= offset_reg;
        end
        OP_SLIDEDOWN: begin
          slot_index[INDEX_W*k+:INDEX_W] = down_index[INDEX_W-1:0];
          slot_zero[k] = down_index >= {1'b0, vlmax_reg};
        end
        OP_SLIDE1UP: begin
          slot_index[INDEX_W*k+:INDEX_W] = element[INDEX_W-1:0] - 7'd1;
          slot_scalar[k] = element == 8'd0;
        end
        OP_SLIDE1DOWN: begin
          slot_index[INDEX_W*k+:INDEX_W] = element[INDEX_W-1:0] + 7'd1;
          slot_scalar[k] = element == vl_reg - 8'd1;
        end
        OP_COMPRESS: begin
          slot_write[k] = count_bits[k];
          slot_position[POS_W*k+:POS_W] = prefix;
        end
        OP_IOTA: begin
          slot_direct[k] = 1'b1;
          slot_direct_value[POS_W*k+:POS_W] = prefix;
        end
        OP_ID:   slot_direct[k] = 1'b1;
        default: slot_write[k] = active;
      endcase
      prefix = prefix + {7'd0, count_bits[k]};
    end
    count_next = prefix;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      group_count_reg <= 5'd0;
      issue_done_reg  <= 1'b0;
      count_reg       <= {POS_W{1'b0}};
      e1_valid_reg    <= 1'b0;
      e2_valid_reg    <= 1'b0;
    end else begin
      if (accept) begin
        group_count_reg <= 5'd0;
        issue_done_reg  <= 1'b0;
        count_reg       <= {POS_W{1'b0}};
      end else if (issue) begin
        group_count_reg <= group_count_reg + 5'd1;
        issue_done_reg  <= group_count_reg == last_group_reg;
        count_reg       <= count_next;
      end
      e1_valid_reg <= issue;
      e2_valid_reg <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      e1_index_reg        <= slot_index;
      e1_zero_reg         <= slot_zero;
      e1_scalar_reg       <= slot_scalar;
      e1_direct_reg       <= slot_direct;
      e1_direct_value_reg <= slot_direct_value;
      e1_write_reg        <= slot_write;
      e1_position_reg     <= slot_position;
      e1_mark_reg         <= (op_reg == OP_COMPRESS) ? count_next : base + 8'd4;
    end
    if (e1_valid_reg) begin
      e2_write_reg    <= e1_write_reg;
      e2_position_reg <= e1_position_reg;
      e2_mark_reg     <= e1_mark_reg;
    end
  end

  // GATHER
  tri_vec_perm_gather u_gather (
      .clk           (clk),
      .s_valid       (e1_valid_reg),
      .s_sew         (sew_reg),
      .s_index       (e1_index_reg),
      .s_zero        (e1_zero_reg),
      .s_scalar      (e1_scalar_reg),
      .s_direct      (e1_direct_reg),
      .s_direct_value(e1_direct_value_reg),
      .s_scalar_value(scalar_reg),
      .s_group       (group_reg),
      .m_value       (e2_value)
  );

  // REDUCTION
  reg [31:0] red_init;

  always @(*) begin
    red_init = one_reg[31:0];
    if (sew_reg == SEW_8 && !wide_reg) red_init = {{24{signed_reg && one_reg[7]}}, one_reg[7:0]};
    else if (sew_reg != SEW_32 && !(sew_reg == SEW_16 && wide_reg)) begin
      red_init = {{16{signed_reg && one_reg[15]}}, one_reg[15:0]};
    end
  end

  tri_vec_perm_red u_red (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_init      (state_reg == ST_READ),
      .s_init_value(red_init),
      .s_valid     (e2_valid_reg && is_red),
      .s_value     (e2_value),
      .s_active    (e2_write_reg),
      .s_sew       (sew_reg),
      .s_function  (function_reg),
      .s_signed    (signed_reg),
      .m_result    (red_result),
      .m_busy      (red_busy)
  );

  // MASK INSTRUCTIONS
  reg [2:0] mask_op;

  always @(*) begin
    case (op_reg)
      OP_MSBF:  mask_op = MASK_SBF;
      OP_MSIF:  mask_op = MASK_SIF;
      OP_MSOF:  mask_op = MASK_SOF;
      OP_CPOP:  mask_op = MASK_CPOP;
      OP_FIRST: mask_op = MASK_FIRST;
      default:  mask_op = MASK_LOGIC;
    endcase
  end

  tri_vec_perm_mask u_mask (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (state_reg == ST_READ && reads_done && is_mask_op),
      .s_op      (mask_op),
      .s_function(function_reg),
      .s_vm      (vm_reg),
      .s_vl      (vl_reg),
      .s_vstart  (vstart_reg),
      .s_vs2     (group_reg[VLEN-1:0]),
      .s_vs1     (one_reg),
      .s_v0      (v0_reg),
      .s_old     (old_reg),
      .m_valid   (mask_valid),
      .m_vd      (mask_vd),
      .m_scalar  (mask_scalar)
  );

  // OUTPUT WINDOW
  reg     [ WINDOW_BITS-1:0] window_fill;
  reg     [WINDOW_BYTES-1:0] window_be_fill;
  reg     [       POS_W-1:0] window_base;
  reg     [       POS_W-1:0] slot_offset;
  reg     [            31:0] slot_value;
  reg     [             1:0] byte_in_element;
  reg     [            31:0] result_value;
  reg     [            15:0] result_be;
  reg     [            31:0] move_value;
  reg                        byte_hit;
  integer                    b;
  integer                    s;

  wire    [         POS_W:0] register_end = {5'd0, write_index_reg + 4'd1} << elem_log_reg;
  wire                       write_state = state_reg == ST_RUN || state_reg == ST_WRITE;

  assign m_wr_valid = write_state && !writes_done
      && (flush_reg || {1'b0, mark_reg} >= register_end);
  assign m_wr_reg = vd_reg + {1'b0, write_index_reg};
  assign m_wr_data = window_reg[VLEN-1:0];
  assign m_wr_be = window_be_reg[REG_BYTES-1:0];

  always @(*) begin
    window_fill = window_reg;
    window_be_fill = window_be_reg;
    window_base = {4'd0, write_index_reg} << elem_log_reg;
    for (b = 0; b < WINDOW_BYTES; b = b + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_offset = e2_position_reg[POS_W*s+:POS_W] - window_base;
        slot_value = e2_value[32*s+:32];
        byte_in_element = b[1:0] & ((2'd1 << sew_reg) - 2'd1);
        byte_hit = e2_valid_reg && !is_red && e2_write_reg[s]
            && slot_offset == (b[POS_W-1:0] >> sew_reg);
        if (byte_hit) begin
          window_fill[8*b+:8] = slot_value[8*byte_in_element+:8];
          window_be_fill[b]   = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    result_value = red_result;
    result_be = 16'd0;
    case (op_reg)
      OP_RED: begin
        result_be = (vl_reg == 8'd0) ? 16'd0 : ((16'd1 << (4'd1 << (sew_reg + {1'b0, wide_reg})))
            - 16'd1);
      end
      OP_MV_S_X: begin
        result_value = scalar_reg;
        result_be = (vl_reg == 8'd0 || vstart_reg >= vl_reg) ? 16'd0
            : ((16'd1 << (4'd1 << sew_reg)) - 16'd1);
      end
      default: result_value = red_result;
    endcase
    case (sew_reg)
      SEW_8:   move_value = {{24{group_reg[7]}}, group_reg[7:0]};
      SEW_16:  move_value = {{16{group_reg[15]}}, group_reg[15:0]};
      default: move_value = group_reg[31:0];
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_index_reg <= 4'd0;
      mark_reg        <= {POS_W{1'b0}};
      flush_reg       <= 1'b0;
      window_be_reg   <= {WINDOW_BYTES{1'b0}};
    end else if (accept) begin
      write_index_reg <= 4'd0;
      mark_reg        <= {POS_W{1'b0}};
      flush_reg       <= 1'b0;
      window_be_reg   <= {WINDOW_BYTES{1'b0}};
    end else if (state_reg == ST_FINAL) begin
      flush_reg     <= 1'b1;
      window_be_reg <= {{(WINDOW_BYTES - REG_BYTES) {1'b0}}, result_be};
    end else if (state_reg == ST_MASK && mask_valid) begin
      flush_reg     <= 1'b1;
      window_be_reg <= {{(WINDOW_BYTES - REG_BYTES) {1'b0}}, {REG_BYTES{1'b1}}};
    end else begin
      if (state_reg == ST_RUN && engine_empty && !is_red) flush_reg <= 1'b1;
      if (e2_valid_reg && !is_red) mark_reg <= e2_mark_reg;
      if (write_grant) begin
        write_index_reg <= write_index_reg + 4'd1;
        window_be_reg   <= {{REG_BYTES{1'b0}}, window_be_fill[WINDOW_BYTES-1:REG_BYTES]};
      end else begin
        window_be_reg <= window_be_fill;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_FINAL) begin
      window_reg <= {{(WINDOW_BITS - 32) {1'b0}}, result_value};
    end else if (state_reg == ST_MASK && mask_valid) begin
      window_reg <= {{(WINDOW_BITS - VLEN) {1'b0}}, mask_vd};
    end else if (write_grant) begin
      window_reg <= {{VLEN{1'b0}}, window_fill[WINDOW_BITS-1:VLEN]};
    end else begin
      window_reg <= window_fill;
    end
    if (state_reg == ST_FINAL) result_reg <= move_value;
    else if (state_reg == ST_MASK && mask_valid) result_reg <= mask_scalar;
  end

  // HANDSHAKES
  assign s_ready        = state_reg == ST_IDLE;
  assign m_done         = state_reg == ST_DONE;
  assign m_scalar_valid = state_reg == ST_DONE && is_scalar_op;
  assign m_scalar_data  = result_reg;

endmodule
