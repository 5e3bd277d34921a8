// Vector dispatch of the core: queue credits, the vxsat wait and the payload to writeback.
module tri_core_vdisp (
    input  wire        clk,
    input  wire        rst_n,
    // instruction leaving execute
    input  wire        e_fire,
    input  wire        e_is_vector,
    input  wire        e_is_vmem,
    input  wire        e_is_vset,
    input  wire        e_vec_scalar,
    input  wire        e_vec_sync,
    input  wire        e_checked,
    input  wire [31:0] e_rs1_value,
    input  wire [31:0] e_rs2_value,
    input  wire [31:0] vtype,
    input  wire [ 7:0] vl,
    input  wire [ 6:0] vstart,
    input  wire [ 1:0] vxrm,
    // encoding in writeback
    input  wire [31:0] w_raw,
    // vector unit
    input  wire        vec_credit,
    input  wire        vec_idle,
    output wire        credit_wait,
    output wire        quiet,
    output wire        w_vector,
    output wire        w_vec_scalar,
    output wire        m_vec_req_valid,
    output wire [31:0] m_vec_req_instr,
    output wire [31:0] m_vec_req_rs1,
    output wire [31:0] m_vec_req_rs2,
    output wire [31:0] m_vec_req_vtype,
    output wire [31:0] m_vec_req_vl,
    output wire [31:0] m_vec_req_vstart,
    output wire [ 1:0] m_vec_req_vxrm,
    output wire        m_vec_req_checked
);

  localparam [2:0] VEC_CREDITS = 3'd4;

  // CREDITS
  // A credit is taken when the instruction leaves execute, so dispatch from writeback is
  // never refused. Vector loads and stores take none: tri_vec keeps an entry for each of the
  // four the core lets pend, so they never wait behind arithmetic that holds the credits.
  reg  [2:0] credit_reg;
  reg        quiet_reg;
  wire       takes_credit = e_is_vector && !e_is_vmem;
  wire       take_credit = e_fire && takes_credit;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= VEC_CREDITS;
    end else begin
      credit_reg <= credit_reg - {2'd0, take_credit} + {2'd0, vec_credit};
    end
  end

  // The idle flag is registered in the vector unit, so it must stay high for two cycles with
  // every credit back before vxsat is read or written.
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_reg <= 1'b0;
    end else begin
      quiet_reg <= vec_idle && (credit_reg == VEC_CREDITS);
    end
  end

  wire vec_quiet = quiet_reg && vec_idle && (credit_reg == VEC_CREDITS);

  assign credit_wait = (takes_credit && credit_reg == 3'd0) ||
                       (e_vec_sync && !vec_quiet);
  assign quiet = vec_quiet;

  // PAYLOAD
  // vtype, vl, vstart and vxrm are taken as the instruction leaves execute, since a younger
  // vset or CSR write may change them before it reaches writeback.
  reg        mv_valid_reg;
  reg        mv_checked_reg;
  reg        mv_vector_reg;
  reg        mv_scalar_reg;
  reg [31:0] mv_rs1_reg;
  reg [31:0] mv_rs2_reg;
  reg [ 8:0] mv_vtype_reg;
  reg [ 7:0] mv_vl_reg;
  reg [ 6:0] mv_vstart_reg;
  reg [ 1:0] mv_vxrm_reg;
  reg        wv_valid_reg;
  reg        wv_checked_reg;
  reg        wv_vector_reg;
  reg        wv_scalar_reg;
  reg [31:0] wv_rs1_reg;
  reg [31:0] wv_rs2_reg;
  reg [ 8:0] wv_vtype_reg;
  reg [ 7:0] wv_vl_reg;
  reg [ 6:0] wv_vstart_reg;
  reg [ 1:0] wv_vxrm_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mv_valid_reg   <= 1'b0;
      mv_checked_reg <= 1'b0;
      mv_vector_reg  <= 1'b0;
      mv_scalar_reg  <= 1'b0;
      wv_valid_reg   <= 1'b0;
      wv_checked_reg <= 1'b0;
      wv_vector_reg  <= 1'b0;
      wv_scalar_reg  <= 1'b0;
    end else begin
      mv_valid_reg   <= e_fire && (e_is_vector || e_is_vmem);
      mv_checked_reg <= e_fire && e_is_vmem && e_checked;
      mv_vector_reg  <= e_fire && (e_is_vector || e_is_vmem || e_is_vset);
      mv_scalar_reg  <= e_fire && e_vec_scalar;
      wv_valid_reg   <= mv_valid_reg;
      wv_checked_reg <= mv_checked_reg;
      wv_vector_reg  <= mv_vector_reg;
      wv_scalar_reg  <= mv_scalar_reg;
    end
  end

  always @(posedge clk) begin
    mv_rs1_reg    <= e_rs1_value;
    mv_rs2_reg    <= e_rs2_value;
    mv_vtype_reg  <= {vtype[31], vtype[7:0]};
    mv_vl_reg     <= vl;
    mv_vstart_reg <= vstart;
    mv_vxrm_reg   <= vxrm;
    wv_rs1_reg    <= mv_rs1_reg;
    wv_rs2_reg    <= mv_rs2_reg;
    wv_vtype_reg  <= mv_vtype_reg;
    wv_vl_reg     <= mv_vl_reg;
    wv_vstart_reg <= mv_vstart_reg;
    wv_vxrm_reg   <= mv_vxrm_reg;
  end

  assign m_vec_req_valid   = wv_valid_reg;
  assign m_vec_req_instr   = w_raw;
  assign m_vec_req_rs1     = wv_rs1_reg;
  assign m_vec_req_rs2     = wv_rs2_reg;
  assign m_vec_req_vtype   = {wv_vtype_reg[8], 23'd0, wv_vtype_reg[7:0]};
  assign m_vec_req_vl      = {24'd0, wv_vl_reg};
  assign m_vec_req_vstart  = {25'd0, wv_vstart_reg};
  assign m_vec_req_vxrm    = wv_vxrm_reg;
  assign m_vec_req_checked = wv_checked_reg;
  assign w_vector          = wv_vector_reg;
  assign w_vec_scalar      = wv_scalar_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // vtype bits between vma and vill are reserved and 0
  wire unused_vtype = ^vtype[30:8];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
