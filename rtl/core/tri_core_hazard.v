// Operand bypass, load scoreboard and decode interlocks of the core.
module tri_core_hazard (
    input  wire        clk,
    input  wire        rst_n,
    // instruction in decode
    input  wire        fd_fault,
    input  wire [ 4:0] d_rs1,
    input  wire [ 4:0] d_rs2,
    input  wire [ 4:0] d_rd,
    input  wire        d_uses_rs1,
    input  wire        d_uses_rs2,
    input  wire        d_uses_agu,
    input  wire        d_writes_rd,
    input  wire        d_is_mem,
    input  wire        d_vector,
    input  wire        d_vmem,
    input  wire        d_vec_scalar,
    input  wire        d_strided,
    input  wire [31:0] rf_rs1_data,
    input  wire [31:0] rf_rs2_data,
    // execute
    input  wire        e_valid,
    input  wire        e_rd_we,
    input  wire [ 4:0] e_rd,
    input  wire        e_late,
    input  wire        e_is_mul,
    input  wire [31:0] e_result,
    input  wire        e_is_vset,
    input  wire        e_is_vmem,
    input  wire        e_vmem_first,
    input  wire        e_vec_scalar,
    input  wire        e_fire,
    // memory
    input  wire        m_valid,
    input  wire        m_rd_we,
    input  wire [ 4:0] m_rd,
    input  wire        m_is_mul,
    input  wire [31:0] m_result,
    input  wire [31:0] m_value,
    // writeback
    input  wire        w_bypass,
    input  wire [ 4:0] w_rd,
    input  wire [31:0] w_value,
    // response slots
    input  wire [ 1:0] pending_valid,
    input  wire [ 9:0] pending_rd,
    input  wire [ 1:0] late_we,
    input  wire [ 9:0] late_rd,
    input  wire [63:0] late_data,
    // pending vector memory instructions
    input  wire        vmem_first_pending,
    // scalar result of the vector unit
    input  wire        vec_rsp_valid,
    output wire        vec_result_we,
    output wire [ 4:0] vec_result_rd,
    // operands and stall
    output wire [31:0] d_rs1_value,
    output wire [31:0] d_rs2_value,
    output wire [31:0] d_base,
    output wire [31:0] d_stride,
    output wire        d_hazard
);

  // BYPASS
  // Execute results are bypassed into the decode operand flops. The load and store address
  // adder and the stride multiplier take only flop-based sources, so a base or stride register
  // written by the instruction in execute costs one interlock cycle.
  wire e_bypass = e_valid && e_rd_we && !e_late && !e_is_mul;
  wire m_bypass = m_valid && m_rd_we;

  function automatic [31:0] bypass_full(input [4:0] r, input [31:0] rf_value);
    begin
      if (e_bypass && e_rd == r) begin
        bypass_full = e_result;
      end else if (m_bypass && m_rd == r) begin
        bypass_full = m_value;
      end else if (late_we[0] && late_rd[4:0] == r) begin
        bypass_full = late_data[31:0];
      end else if (late_we[1] && late_rd[9:5] == r) begin
        bypass_full = late_data[63:32];
      end else if (w_bypass && w_rd == r) begin
        bypass_full = w_value;
      end else begin
        bypass_full = rf_value;
      end
    end
  endfunction

  function automatic [31:0] bypass_flop(input [4:0] r, input [31:0] rf_value);
    begin
      if (m_bypass && !m_is_mul && m_rd == r) begin
        bypass_flop = m_result;
      end else if (w_bypass && w_rd == r) begin
        bypass_flop = w_value;
      end else begin
        bypass_flop = rf_value;
      end
    end
  endfunction

  assign d_rs1_value = bypass_full(d_rs1, rf_rs1_data);
  assign d_rs2_value = bypass_full(d_rs2, rf_rs2_data);
  assign d_base = bypass_flop(d_rs1, rf_rs1_data);
  assign d_stride = bypass_flop(d_rs2, rf_rs2_data);

  // LOAD SCOREBOARD
  wire pending0_rs1 = pending_valid[0] && pending_rd[4:0] == d_rs1;
  wire pending1_rs1 = pending_valid[1] && pending_rd[9:5] == d_rs1;
  wire pending0_rs2 = pending_valid[0] && pending_rd[4:0] == d_rs2;
  wire pending1_rs2 = pending_valid[1] && pending_rd[9:5] == d_rs2;
  wire pending0_rd = pending_valid[0] && pending_rd[4:0] == d_rd;
  wire pending1_rd = pending_valid[1] && pending_rd[9:5] == d_rd;

  wire e_slow = e_valid && e_rd_we && (e_late || e_is_mul);
  wire wait_rs1 = (e_slow && e_rd == d_rs1) || (pending0_rs1 && !late_we[0]) ||
                  (pending1_rs1 && !late_we[1]);
  wire wait_rs2 = (e_slow && e_rd == d_rs2) || (pending0_rs2 && !late_we[0]) ||
                  (pending1_rs2 && !late_we[1]);
  // a register that bypass_flop cannot supply yet
  function automatic flop_wait(input [4:0] r, input pending0, input pending1);
    begin
      flop_wait = (e_valid && e_rd_we && e_rd == r) ||
                  (m_valid && m_rd_we && m_is_mul && m_rd == r) || pending0 || pending1;
    end
  endfunction

  wire wait_base = flop_wait(d_rs1, pending0_rs1, pending1_rs1);
  wire wait_stride = flop_wait(d_rs2, pending0_rs2, pending1_rs2);
  wire wait_rd = d_writes_rd && (d_rd != 5'd0) &&
                 ((e_valid && e_rd_we && e_late && e_rd == d_rd) ||
                  (pending0_rd && !late_we[0]) || (pending1_rd && !late_we[1]));

  // VECTOR SCALAR RESULT
  // One vmv.x.s, vcpop.m or vfirst.m is outstanding at a time. Its rd is busy from decode
  // until the result is written.
  reg scalar_busy_reg;
  reg [4:0] scalar_rd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scalar_busy_reg <= 1'b0;
      scalar_rd_reg   <= 5'd0;
    end else if (e_fire && e_vec_scalar) begin
      scalar_busy_reg <= 1'b1;
      scalar_rd_reg   <= e_rd;
    end else if (vec_rsp_valid) begin
      scalar_busy_reg <= 1'b0;
    end
  end

  wire e_scalar_busy = e_valid && e_vec_scalar;

  function automatic scalar_pending(input [4:0] r);
    begin
      scalar_pending = (r != 5'd0) && ((scalar_busy_reg && scalar_rd_reg == r) ||
                                       (e_scalar_busy && e_rd == r));
    end
  endfunction

  assign vec_result_we = vec_rsp_valid && scalar_busy_reg && (scalar_rd_reg != 5'd0);
  assign vec_result_rd = scalar_rd_reg;

  // VECTOR INTERLOCKS
  // A vector instruction waits behind a vset in execute for the new vtype and vl. A vector
  // load or store also waits while an older fault-only-first load may still shorten vl,
  // because its byte range is sized from vl in decode.
  wire vec_wait_scalar = (d_uses_rs1 && scalar_pending(
      d_rs1
  )) || (d_uses_rs2 && scalar_pending(
      d_rs2
  )) || (d_writes_rd && scalar_pending(
      d_rd
  )) || (d_vec_scalar && (scalar_busy_reg || e_scalar_busy));
  wire vec_wait_config = (d_vector && e_valid && e_is_vset) ||
                         (d_vmem && ((e_valid && e_is_vmem && e_vmem_first) || vmem_first_pending));
  wire vec_wait_range = d_is_mem && e_valid && e_is_vmem;

  assign d_hazard = !fd_fault && ((d_uses_rs1 && (d_uses_agu ? wait_base : wait_rs1)) ||
                                  (d_uses_rs2 && wait_rs2) || (d_strided && wait_stride) ||
                                  wait_rd || vec_wait_scalar || vec_wait_config || vec_wait_range);

endmodule
