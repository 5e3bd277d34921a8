// System bus access of the debug module: sbcs, sbaddress0, sbdata0 and one access on the bus.
`include "tri_defs.vh"

module tri_dbg_sba (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,          // registers take their reset values
    input  wire        access_valid,   // host access while the module is active
    input  wire        access_write,
    input  wire        hit_sbcs,
    input  wire        hit_sbaddress,
    input  wire        hit_sbdata,
    input  wire [31:0] write_value,
    output wire [31:0] read_value,
    output wire        busy,
    output wire        write_started,
    output wire        write_pending,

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

  // SBACCESS SIZES
  localparam [2:0] SIZE_BYTE = 3'd0;
  localparam [2:0] SIZE_HALF = 3'd1;
  localparam [2:0] SIZE_WORD = 3'd2;

  // SBERROR CODES
  localparam [2:0] ERROR_NONE = 3'd0;
  localparam [2:0] ERROR_ADDRESS = 3'd2;
  localparam [2:0] ERROR_ALIGNMENT = 3'd3;
  localparam [2:0] ERROR_SIZE = 3'd4;
  localparam [2:0] ERROR_OTHER = 3'd7;

  // SBCS FIELDS
  localparam [2:0] SB_VERSION = 3'd1;
  localparam [6:0] SB_ASIZE = 7'd32;
  localparam [4:0] SB_ACCESS_SIZES = 5'b00111;  // 32, 16 and 8 bits
  localparam SBCS_BUSYERROR = 22;
  localparam SBCS_READONADDR = 20;
  localparam SBCS_ACCESS_LSB = 17;
  localparam SBCS_AUTOINCREMENT = 16;
  localparam SBCS_READONDATA = 15;
  localparam SBCS_ERROR_LSB = 12;

  // STATE
  reg busyerror_reg;
  reg readonaddr_reg;
  reg [2:0] access_reg;
  reg autoincrement_reg;
  reg readondata_reg;
  reg [2:0] error_reg;
  reg [31:0] address_reg;
  reg [31:0] data_reg;

  reg busy_reg;
  reg read_reg;  // the access in flight is a read
  reg ar_valid_reg;
  reg aw_valid_reg;
  reg [31:0] op_addr_reg;
  reg [2:0] op_size_reg;
  reg [127:0] op_wdata_reg;
  reg [15:0] op_strb_reg;

  // ACCESS DECODE
  wire write_sbcs = access_valid && access_write && hit_sbcs;
  wire write_address = access_valid && access_write && hit_sbaddress;
  wire write_data = access_valid && access_write && hit_sbdata;
  wire read_data = access_valid && !access_write && hit_sbdata;
  wire busy_error = busy_reg && (write_address || write_data || read_data);

  // ACCESS START
  wire want_read = !busy_reg && ((write_address && readonaddr_reg) ||
                                 (read_data && readondata_reg));
  wire want_write = !busy_reg && write_data;
  wire blocked = busyerror_reg || (error_reg != ERROR_NONE);
  wire [31:0] start_addr = write_address ? write_value : address_reg;
  wire size_bad = (access_reg > SIZE_WORD);
  wire misaligned = ((access_reg == SIZE_HALF) && start_addr[0]) ||
                    ((access_reg == SIZE_WORD) && (start_addr[1:0] != 2'd0));
  wire start_try = (want_read || want_write) && !blocked;
  wire start = start_try && !size_bad && !misaligned;

  // Write data is replicated across the beat, so only the strobes follow the address.
  reg [127:0] start_wdata;
  reg [ 15:0] start_strb;
  always @(*) begin
    case (access_reg)
      SIZE_BYTE: begin
        start_wdata = {16{write_value[7:0]}};
        start_strb  = 16'h0001 << start_addr[3:0];
      end
      SIZE_HALF: begin
        start_wdata = {8{write_value[15:0]}};
        start_strb  = 16'h0003 << start_addr[3:0];
      end
      default: begin
        start_wdata = {4{write_value}};
        start_strb  = 16'h000f << start_addr[3:0];
      end
    endcase
  end

  // RESPONSE
  wire rsp_valid = busy_reg && (read_reg ? s_sba_r_valid : s_sba_b_valid);
  wire [1:0] rsp_code = read_reg ? s_sba_r_resp : s_sba_b_resp;
  wire rsp_failed = rsp_code[1];
  wire [2:0] rsp_error = rsp_code[0] ? ERROR_ADDRESS : ERROR_OTHER;

  wire [31:0] lane_word = s_sba_r_data[{op_addr_reg[3:2], 5'd0}+:32];
  wire [31:0] lane_value = lane_word >> {op_addr_reg[1:0], 3'd0};
  reg  [31:0] rsp_value;
  always @(*) begin
    case (op_size_reg)
      SIZE_BYTE: rsp_value = {24'd0, lane_value[7:0]};
      SIZE_HALF: rsp_value = {16'd0, lane_value[15:0]};
      default:   rsp_value = lane_value;
    endcase
  end

  wire [31:0] size_bytes = 32'd1 << op_size_reg;

  // NEXT STATE
  reg busyerror_next;
  reg readonaddr_next;
  reg [2:0] access_next;
  reg autoincrement_next;
  reg readondata_next;
  reg [2:0] error_next;
  reg [31:0] address_next;
  reg [31:0] data_next;

  always @(*) begin
    busyerror_next = busyerror_reg;
    readonaddr_next = readonaddr_reg;
    access_next = access_reg;
    autoincrement_next = autoincrement_reg;
    readondata_next = readondata_reg;
    error_next = error_reg;
    address_next = address_reg;
    data_next = data_reg;

    if (write_sbcs) begin
      busyerror_next = busyerror_reg && !write_value[SBCS_BUSYERROR];
      readonaddr_next = write_value[SBCS_READONADDR];
      access_next = write_value[SBCS_ACCESS_LSB+:3];
      autoincrement_next = write_value[SBCS_AUTOINCREMENT];
      readondata_next = write_value[SBCS_READONDATA];
      error_next = error_reg & ~write_value[SBCS_ERROR_LSB+:3];
    end
    if (busy_error) begin
      busyerror_next = 1'b1;
    end
    if (write_address && !busy_reg) begin
      address_next = write_value;
    end
    if (write_data && !busy_reg) begin
      data_next = write_value;
    end
    if (start_try && size_bad) begin
      error_next = ERROR_SIZE;
    end else if (start_try && misaligned) begin
      error_next = ERROR_ALIGNMENT;
    end

    if (rsp_valid && rsp_failed) begin
      error_next = rsp_error;
    end else if (rsp_valid) begin
      if (read_reg) begin
        data_next = rsp_value;
      end
      if (autoincrement_reg) begin
        address_next = address_reg + size_bytes;
      end
    end

    if (clear) begin
      busyerror_next = 1'b0;
      readonaddr_next = 1'b0;
      access_next = SIZE_WORD;
      autoincrement_next = 1'b0;
      readondata_next = 1'b0;
      error_next = ERROR_NONE;
      address_next = 32'd0;
      data_next = 32'd0;
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      busyerror_reg     <= 1'b0;
      readonaddr_reg    <= 1'b0;
      access_reg        <= SIZE_WORD;
      autoincrement_reg <= 1'b0;
      readondata_reg    <= 1'b0;
      error_reg         <= ERROR_NONE;
      address_reg       <= 32'd0;
      data_reg          <= 32'd0;
      busy_reg          <= 1'b0;
      read_reg          <= 1'b0;
      ar_valid_reg      <= 1'b0;
      aw_valid_reg      <= 1'b0;
      op_addr_reg       <= 32'd0;
      op_size_reg       <= SIZE_WORD;
      op_wdata_reg      <= 128'd0;
      op_strb_reg       <= 16'd0;
    end else begin
      busyerror_reg     <= busyerror_next;
      readonaddr_reg    <= readonaddr_next;
      access_reg        <= access_next;
      autoincrement_reg <= autoincrement_next;
      readondata_reg    <= readondata_next;
      error_reg         <= error_next;
      address_reg       <= address_next;
      data_reg          <= data_next;

      if (start) begin
        busy_reg     <= 1'b1;
        read_reg     <= want_read;
        ar_valid_reg <= want_read;
        aw_valid_reg <= want_write;
        op_addr_reg  <= start_addr;
        op_size_reg  <= access_reg;
        op_wdata_reg <= start_wdata;
        op_strb_reg  <= start_strb;
      end else begin
        if (rsp_valid) begin
          busy_reg <= 1'b0;
        end
        if (m_sba_ar_ready) begin
          ar_valid_reg <= 1'b0;
        end
        if (m_sba_aw_ready) begin
          aw_valid_reg <= 1'b0;
        end
      end
    end
  end

  // OUTPUTS
  assign read_value = ({32{hit_sbcs}} & {
    SB_VERSION,
    6'd0,
    busyerror_reg,
    busy_reg,
    readonaddr_reg,
    access_reg,
    autoincrement_reg,
    readondata_reg,
    error_reg,
    SB_ASIZE,
    SB_ACCESS_SIZES
  }) | ({32{hit_sbaddress}} & address_reg) | ({32{hit_sbdata}} & data_reg);

  assign busy = busy_reg;
  assign write_started = start && want_write;
  assign write_pending = busy_reg && !read_reg;

  assign m_sba_ar_valid = ar_valid_reg;
  assign m_sba_ar_addr = op_addr_reg;
  assign m_sba_ar_size = op_size_reg;
  assign m_sba_aw_valid = aw_valid_reg;
  assign m_sba_aw_addr = op_addr_reg;
  assign m_sba_aw_size = op_size_reg;
  assign m_sba_w_data = op_wdata_reg;
  assign m_sba_w_strb = op_strb_reg;

endmodule
