// Vector state of the hart: vtype, vl, vstart, vxrm, vxsat and the vset instructions.
module tri_core_vcfg #(
    parameter ENABLE_VECTOR = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // view for decode
    output wire        vill,
    output wire [ 1:0] vsew,
    output wire [ 2:0] vlmul,
    output wire        vstart_zero,
    // CSR legality for the instruction in decode
    input  wire [11:0] check_addr,
    output reg         check_vector,
    output reg         check_sync,
    // CSR access from execute
    input  wire        access_valid,
    input  wire [11:0] access_addr,
    input  wire [ 1:0] access_op,
    input  wire        access_write,
    input  wire [31:0] access_wdata,
    output reg  [31:0] access_rdata,
    // vsetvl, vsetvli, vsetivli in execute
    input  wire        config_valid,
    input  wire [31:0] config_instr,
    input  wire [31:0] config_rs1,
    input  wire [31:0] config_rs2,
    output wire [31:0] config_vl,
    // a vector instruction leaves execute
    input  wire        vector_done,
    // a vector memory access faulted at an element
    input  wire        fault_valid,
    input  wire [ 6:0] fault_vstart,
    // a vector memory access of a command program faulted, and no trap is taken
    input  wire        fault_restore,
    // a fault-only-first load stopped early and vl becomes its element count
    input  wire        trim_valid,
    input  wire [ 7:0] trim_vl,
    // saturation reported by the vector unit
    input  wire        saturated,
    // state for dispatch
    output wire [31:0] vtype,
    output wire [ 7:0] vl,
    output wire [ 6:0] vstart,
    output wire [ 1:0] vxrm
);

  // CSR ADDRESSES
  localparam [11:0] CSR_VSTART = 12'h008;
  localparam [11:0] CSR_VXSAT = 12'h009;
  localparam [11:0] CSR_VXRM = 12'h00A;
  localparam [11:0] CSR_VCSR = 12'h00F;
  localparam [11:0] CSR_VL = 12'hC20;
  localparam [11:0] CSR_VTYPE = 12'hC21;
  localparam [11:0] CSR_VLENB = 12'hC22;

  // CSR OPERATIONS (funct3[1:0])
  localparam [1:0] OP_WRITE = 2'b01;
  localparam [1:0] OP_SET = 2'b10;

  // VTYPE FIELDS
  localparam integer VTYPE_VILL = 31;
  localparam integer VTYPE_VMA = 7;
  localparam integer VTYPE_VTA = 6;
  localparam [2:0] LMUL_RESERVED = 3'b100;
  localparam [2:0] LMUL_EIGHTH = 3'b101;
  localparam [2:0] LMUL_QUARTER = 3'b110;
  localparam [2:0] LMUL_HALF = 3'b111;

  // SIZES
  localparam [31:0] VLENB = 32'd16;
  localparam [7:0] ELEMENTS_SEW8 = 8'd16;
  localparam integer VSTART_W = 7;
  localparam integer VL_W = 8;

  // STATE
  reg vill_reg;
  reg vma_reg;
  reg vta_reg;
  reg [1:0] vsew_reg;
  reg [2:0] vlmul_reg;
  reg [VL_W-1:0] vl_reg;
  reg [VSTART_W-1:0] vstart_reg;
  reg [1:0] vxrm_reg;
  reg vxsat_reg;

  wire [       31:0] vtype_value = vill_reg ? (32'd1 << VTYPE_VILL) :
                                   {24'd0, vma_reg, vta_reg, 1'b0, vsew_reg, vlmul_reg};

  // CSR LEGALITY
  always @(*) begin
    check_vector = 1'b0;
    check_sync   = 1'b0;
    case (check_addr)
      CSR_VSTART, CSR_VXRM, CSR_VL, CSR_VTYPE, CSR_VLENB: check_vector = (ENABLE_VECTOR != 0);
      CSR_VXSAT, CSR_VCSR: begin
        check_vector = (ENABLE_VECTOR != 0);
        check_sync   = (ENABLE_VECTOR != 0);
      end
      default: ;
    endcase
  end

  // CSR ACCESS
  always @(*) begin
    case (access_addr)
      CSR_VSTART: access_rdata = {{(32 - VSTART_W) {1'b0}}, vstart_reg};
      CSR_VXSAT:  access_rdata = {31'd0, vxsat_reg};
      CSR_VXRM:   access_rdata = {30'd0, vxrm_reg};
      CSR_VCSR:   access_rdata = {29'd0, vxrm_reg, vxsat_reg};
      CSR_VL:     access_rdata = {{(32 - VL_W) {1'b0}}, vl_reg};
      CSR_VTYPE:  access_rdata = vtype_value;
      CSR_VLENB:  access_rdata = VLENB;
      default:    access_rdata = 32'd0;
    endcase
  end

  reg [31:0] new_value;

  always @(*) begin
    case (access_op)
      OP_WRITE: new_value = access_wdata;
      OP_SET:   new_value = access_rdata | access_wdata;
      default:  new_value = access_rdata & ~access_wdata;
    endcase
  end

  wire write_enable = access_valid && access_write && (ENABLE_VECTOR != 0);

  wire unused_fields = ^{new_value[31:VSTART_W], config_instr[14:12], config_instr[6:0]};

  // NEW VTYPE
  wire [31:0] request_vtype = !config_instr[31] ? {21'd0, config_instr[30:20]} :
                              config_instr[30] ? {22'd0, config_instr[29:20]} : config_rs2;
  wire [2:0] request_vsew = request_vtype[5:3];
  wire [2:0] request_vlmul = request_vtype[2:0];

  // VLMAX = LMUL * VLEN / SEW
  function automatic [7:0] vlmax(input [1:0] sew, input [2:0] lmul);
    reg [7:0] elements;
    begin
      elements = ELEMENTS_SEW8 >> sew;
      vlmax = lmul[2] ? (elements >> (3'd4 - {1'b0, lmul[1:0]})) : (elements << lmul[1:0]);
    end
  endfunction

  wire [7:0] request_vlmax = vlmax(request_vsew[1:0], request_vlmul);
  wire [7:0] current_vlmax = vill_reg ? 8'd0 : vlmax(vsew_reg, vlmul_reg);

  // NEW VL
  wire [4:0] config_rs1_index = config_instr[19:15];
  wire [4:0] config_rd_index = config_instr[11:7];
  wire immediate_avl = config_instr[31] && config_instr[30];
  wire keep_vl = !immediate_avl && config_rs1_index == 5'd0 && config_rd_index == 5'd0;
  wire max_vl = !immediate_avl && config_rs1_index == 5'd0 && config_rd_index != 5'd0;

  // SEW may not exceed LMUL * ELEN, so LMUL 1/8 is always reserved with ELEN 32. Keeping vl
  // while VLMAX changes is reserved, and we set vill for it.
  wire request_vill = (request_vtype[30:8] != 23'd0) || request_vtype[VTYPE_VILL] ||
                      (keep_vl && request_vlmax != current_vlmax) ||
                      (request_vsew > 3'd2) || (request_vlmul == LMUL_RESERVED) ||
                      (request_vlmul == LMUL_EIGHTH) ||
                      (request_vlmul == LMUL_QUARTER && request_vsew != 3'd0) ||
                      (request_vlmul == LMUL_HALF && request_vsew == 3'd2);

  wire [31:0] avl = immediate_avl ? {27'd0, config_rs1_index} :
                    keep_vl ? {{(32 - VL_W) {1'b0}}, vl_reg} : config_rs1;
  wire [ 7:0] new_vl = request_vill ? 8'd0 : (max_vl || avl >= {24'd0, request_vlmax}) ?
                       request_vlmax : avl[7:0];

  assign config_vl = {24'd0, new_vl};

  // REGISTERS
  // The vset instructions win over CSR writes; both leave execute one at a time.
  always @(posedge clk) begin
    if (!rst_n) begin
      vill_reg  <= 1'b1;
      vma_reg   <= 1'b0;
      vta_reg   <= 1'b0;
      vsew_reg  <= 2'd0;
      vlmul_reg <= 3'd0;
      vl_reg    <= {VL_W{1'b0}};
    end else if (trim_valid && ENABLE_VECTOR != 0) begin
      vl_reg <= trim_vl;
    end else if (config_valid && ENABLE_VECTOR != 0) begin
      vill_reg  <= request_vill;
      vma_reg   <= !request_vill && request_vtype[VTYPE_VMA];
      vta_reg   <= !request_vill && request_vtype[VTYPE_VTA];
      vsew_reg  <= request_vill ? 2'd0 : request_vsew[1:0];
      vlmul_reg <= request_vill ? 3'd0 : request_vlmul;
      vl_reg    <= new_vl;
    end
  end

  // VSTART
  // A vector memory access leaves execute before its elements are checked, and it clears
  // vstart then. Every younger instruction waits until the access is checked, so when one
  // faults in debug mode it is the last to have left execute, and vstart goes back to the
  // value it had before that access.
  reg [VSTART_W-1:0] vstart_prior_reg;

  always @(posedge clk) begin
    if (vector_done) begin
      vstart_prior_reg <= vstart_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      vstart_reg <= {VSTART_W{1'b0}};
    end else if (fault_valid && ENABLE_VECTOR != 0) begin
      vstart_reg <= fault_vstart;
    end else if (fault_restore && ENABLE_VECTOR != 0) begin
      vstart_reg <= vstart_prior_reg;
    end else if ((config_valid || vector_done || trim_valid) && ENABLE_VECTOR != 0) begin
      vstart_reg <= {VSTART_W{1'b0}};
    end else if (write_enable && access_addr == CSR_VSTART) begin
      vstart_reg <= new_value[VSTART_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      vxrm_reg  <= 2'd0;
      vxsat_reg <= 1'b0;
    end else begin
      if (write_enable && access_addr == CSR_VXRM) begin
        vxrm_reg <= new_value[1:0];
      end else if (write_enable && access_addr == CSR_VCSR) begin
        vxrm_reg <= new_value[2:1];
      end

      if (saturated && ENABLE_VECTOR != 0) begin
        vxsat_reg <= 1'b1;
      end else if (write_enable && access_addr == CSR_VXSAT) begin
        vxsat_reg <= new_value[0];
      end else if (write_enable && access_addr == CSR_VCSR) begin
        vxsat_reg <= new_value[0];
      end
    end
  end

  // OUTPUTS
  assign vill        = vill_reg;
  assign vsew        = vsew_reg;
  assign vlmul       = vlmul_reg;
  assign vstart_zero = (vstart_reg == {VSTART_W{1'b0}});
  assign vtype       = vtype_value;
  assign vl          = vl_reg;
  assign vstart      = vstart_reg;
  assign vxrm        = vxrm_reg;

endmodule
