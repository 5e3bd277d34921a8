// RV32IMAC core with five in-order stages (fetch, decode, execute, memory, writeback).
`include "tri_defs.vh"

module tri_core #(
    parameter         [31:0] WINDOW_BASE   = `TRI_WINDOW_BASE_DEFAULT,
    parameter                ENABLE_PMP    = 1,
    parameter                ENABLE_VECTOR = 1,
    parameter                ENABLE_VLSU   = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // the hart's number, fixed by the tile and read through mhartid
    input  wire [ `TRI_HART_W-1:0] hart_id,
    // start
    input  wire [            31:0] boot_addr,
    input  wire                    fetch_enable,
    // instruction fetch
    output wire                    m_fetch_req_valid,
    input  wire                    m_fetch_req_ready,
    output wire [            31:0] m_fetch_req_addr,
    input  wire                    m_fetch_rsp_valid,
    input  wire [ `TRI_LINE_W-1:0] m_fetch_rsp_data,
    input  wire                    m_fetch_rsp_err,
    output wire                    fence_i,
    // data
    output wire                    m_data_req_valid,
    input  wire                    m_data_req_ready,
    output wire [            31:0] m_data_req_addr,
    output wire [   `TRI_OP_W-1:0] m_data_req_op,
    output wire [             3:0] m_data_req_be,
    output wire [            31:0] m_data_req_wdata,
    output wire                    m_data_req_tag,
    output wire [ `TRI_DEST_W-1:0] m_data_req_dest,
    output wire [`TRI_INDEX_W-1:0] m_data_req_index,
    // decode-stage mapping
    output wire [            31:0] m_map_addr,
    input  wire [ `TRI_DEST_W-1:0] m_map_dest,
    input  wire [`TRI_INDEX_W-1:0] m_map_index,
    input  wire [             1:0] m_data_rsp_valid,
    input  wire [            63:0] m_data_rsp_data,
    input  wire [             1:0] m_data_rsp_err,
    // interrupts and events
    input  wire                    irq_software,
    input  wire                    irq_timer,
    input  wire                    irq_external,
    input  wire                    irq_dma,
    input  wire                    event_pulse,
    input  wire [            63:0] mtime,
    // status
    output wire [ `TRI_PERF_W-1:0] perf_event,
    output wire                    buserr_valid,
    output wire [            31:0] buserr_addr,
    // vector dispatch at writeback
    output wire                    m_vec_req_valid,
    output wire [            31:0] m_vec_req_instr,
    output wire [            31:0] m_vec_req_rs1,
    output wire [            31:0] m_vec_req_rs2,
    output wire [            31:0] m_vec_req_vtype,
    output wire [            31:0] m_vec_req_vl,
    output wire [            31:0] m_vec_req_vstart,
    output wire [             1:0] m_vec_req_vxrm,
    output wire                    m_vec_req_checked,
    input  wire                    m_vec_credit,
    // vector scalar result, saturation and idle
    input  wire                    m_vec_rsp_valid,
    input  wire [            31:0] m_vec_rsp_data,
    input  wire                    m_vec_sat,
    input  wire                    m_vec_idle,
    // vector memory instruction checked and completed
    input  wire                    m_vec_check_valid,
    input  wire                    m_vec_check_fault,
    input  wire                    m_vec_check_trim,
    input  wire                    m_vec_check_misaligned,
    input  wire [            31:0] m_vec_check_vstart,
    input  wire [            31:0] m_vec_check_tval,
    input  wire                    m_vec_done_valid,
    // vector memory byte range
    input  wire                    m_vec_range_valid,
    input  wire                    m_vec_range_store,
    input  wire                    m_vec_range_indexed,
    input  wire [            31:0] m_vec_range_first,
    input  wire [            31:0] m_vec_range_last,
    // overlap probe of indexed vector accesses
    output wire                    m_vec_probe_valid,
    output wire [            29:0] m_vec_probe_word,
    output wire                    m_vec_probe_store,
    input  wire                    m_vec_probe_done,
    input  wire                    m_vec_probe_hit,
    // vector bus error
    input  wire                    m_vec_buserr_valid,
    input  wire [            31:0] m_vec_buserr_addr,
    // permission state for the vector load-store unit
    output wire [            63:0] pmp_cfg,
    output wire [           255:0] pmp_addr,
    output wire                    pmp_machine,
    // external debug: requests from the debug module
    input  wire                    dbg_halt_req,
    input  wire                    dbg_resume_req,
    input  wire                    dbg_reset_halt,
    input  wire                    dbg_stop,
    input  wire                    dbg_cmd_start,
    input  wire                    dbg_cmd_abort,
    input  wire [            31:0] dbg_cmd_data0,
    input  wire [            31:0] dbg_cmd_data1,
    // external debug: hart state and program end
    output wire                    dbg_halted,
    output wire                    dbg_running,
    output wire                    dbg_stopped,
    output wire                    dbg_resume_ack,
    output wire                    dbg_done_valid,
    output wire                    dbg_done_exception,
    output wire [            31:0] dbg_done_data0,
    output wire [            31:0] dbg_done_data1,
    // external debug: program area fetch
    output wire                    dbg_fetch_valid,
    output wire [            26:0] dbg_fetch_addr,
    input  wire                    dbg_fetch_rsp_valid,
    input  wire                    dbg_fetch_rsp_err,
    input  wire [ `TRI_LINE_W-1:0] dbg_fetch_rsp_data
);

  // OPERAND SELECTS
  localparam [1:0] A_PC = 2'd1;
  localparam [1:0] A_ZERO = 2'd2;
  localparam [1:0] B_RS2 = 2'd0;
  localparam [1:0] B_IMM = 2'd1;

  // EXCEPTION CODES
  localparam [4:0] EXC_FETCH_FAULT = 5'd1;
  localparam [4:0] EXC_ILLEGAL = 5'd2;
  localparam [4:0] EXC_BREAKPOINT = 5'd3;
  localparam [4:0] EXC_LOAD_MISALIGNED = 5'd4;
  localparam [4:0] EXC_LOAD_FAULT = 5'd5;
  localparam [4:0] EXC_STORE_MISALIGNED = 5'd6;
  localparam [4:0] EXC_STORE_FAULT = 5'd7;
  localparam [4:0] EXC_ECALL_U = 5'd8;
  localparam [4:0] EXC_ECALL_M = 5'd11;

  // ACCESS SIZES
  localparam [1:0] SIZE_BYTE = 2'd0;
  localparam [1:0] SIZE_HALF = 2'd1;
  localparam [1:0] SIZE_WORD = 2'd2;

  // PMP ACCESS TYPES
  localparam [2:0] ACCESS_READ = 3'b001;
  localparam [2:0] ACCESS_WRITE = 3'b010;
  localparam [2:0] ACCESS_EXECUTE = 3'b100;

  // WINDOW OFFSETS
  localparam [3:0] REGS_BLOCK = 4'h8;
  localparam [3:0] REGS_LAST_USED = 4'h2;

  // ---------------------------------------------------------------------------------------
  // FETCH
  // ---------------------------------------------------------------------------------------
  wire        fetch_started;
  wire        fetch_idle;
  wire        fd_valid;
  wire [31:0] fd_pc;
  wire [31:0] fd_instr;
  wire [31:0] fd_raw;
  wire        fd_compressed;
  wire        fd_illegal;
  wire        fd_fault;
  wire        fd_fault_upper;
  wire        fd_pred_taken;
  wire [31:0] fd_pred_target;

  wire        e_redirect;
  wire [31:0] e_redirect_pc;
  wire        e_flush_line;
  wire        train_valid;
  wire        train_taken;
  wire        train_forget;
  wire        decode_hold;

  // debug control of fetch and execute
  wire        debug_mode;
  wire        debug_kill;
  wire        debug_hold;
  wire        boot_block;
  wire        fetch_start;
  wire        fetch_start_debug;
  wire [31:0] fetch_start_pc;
  wire        fetch_debug;

  reg         e_valid;
  reg  [31:0] e_pc;
  reg  [31:0] e_target;
  reg         e_is_branch;
  reg         e_is_jal;
  reg         e_is_jalr;

  tri_core_fetch u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_enable       (fetch_enable),
      .boot_addr          (boot_addr),
      .boot_block         (boot_block),
      .started            (fetch_started),
      .idle               (fetch_idle),
      .start_valid        (fetch_start),
      .start_debug        (fetch_start_debug),
      .start_pc           (fetch_start_pc),
      .stop_valid         (debug_kill),
      .debug_path         (fetch_debug),
      .m_fetch_req_valid  (m_fetch_req_valid),
      .m_fetch_req_ready  (m_fetch_req_ready),
      .m_fetch_req_addr   (m_fetch_req_addr),
      .m_fetch_rsp_valid  (m_fetch_rsp_valid),
      .m_fetch_rsp_data   (m_fetch_rsp_data),
      .m_fetch_rsp_err    (m_fetch_rsp_err),
      .dbg_fetch_valid    (dbg_fetch_valid),
      .dbg_fetch_addr     (dbg_fetch_addr),
      .dbg_fetch_rsp_valid(dbg_fetch_rsp_valid),
      .dbg_fetch_rsp_err  (dbg_fetch_rsp_err),
      .dbg_fetch_rsp_data (dbg_fetch_rsp_data),
      .redirect_valid     (e_redirect),
      .redirect_pc        (e_redirect_pc),
      .flush_line         (e_flush_line),
      .train_valid        (train_valid),
      .train_pc           (e_pc[31:1]),
      .train_branch       (e_is_branch),
      .train_taken        (train_taken),
      .train_jump         (e_is_jal || e_is_jalr),
      .train_target       (e_target[31:1]),
      .train_forget       (train_forget),
      .decode_hold        (decode_hold),
      .fd_valid           (fd_valid),
      .fd_pc              (fd_pc),
      .fd_instr           (fd_instr),
      .fd_raw             (fd_raw),
      .fd_compressed      (fd_compressed),
      .fd_illegal         (fd_illegal),
      .fd_fault           (fd_fault),
      .fd_fault_upper     (fd_fault_upper),
      .fd_pred_taken      (fd_pred_taken),
      .fd_pred_target     (fd_pred_target)
  );

  // ---------------------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------------------
  wire        dec_illegal;
  wire        dec_uses_rs1;
  wire        dec_uses_rs2;
  wire        dec_writes_rd;
  wire [ 3:0] dec_alu_op;
  wire [ 1:0] dec_a_sel;
  wire [ 1:0] dec_b_sel;
  wire [31:0] dec_imm;
  wire        dec_is_branch;
  wire        dec_is_jal;
  wire        dec_is_jalr;
  wire        dec_is_load;
  wire        dec_is_store;
  wire        dec_is_amo;
  wire        dec_is_lr;
  wire        dec_is_sc;
  wire [ 3:0] dec_mem_op;
  wire [ 1:0] dec_mem_size;
  wire        dec_mem_unsigned;
  wire        dec_is_mul;
  wire        dec_is_div;
  wire        dec_is_csr;
  wire        dec_is_dmove;
  wire        dec_is_ecall;
  wire        dec_is_ebreak;
  wire        dec_is_mret;
  wire        dec_is_wfi;
  wire        dec_is_fence;
  wire        dec_is_fence_i;

  tri_core_decode u_decode (
      .instr       (fd_instr),
      .illegal     (dec_illegal),
      .uses_rs1    (dec_uses_rs1),
      .uses_rs2    (dec_uses_rs2),
      .writes_rd   (dec_writes_rd),
      .alu_op      (dec_alu_op),
      .a_sel       (dec_a_sel),
      .b_sel       (dec_b_sel),
      .imm         (dec_imm),
      .is_branch   (dec_is_branch),
      .is_jal      (dec_is_jal),
      .is_jalr     (dec_is_jalr),
      .is_load     (dec_is_load),
      .is_store    (dec_is_store),
      .is_amo      (dec_is_amo),
      .is_lr       (dec_is_lr),
      .is_sc       (dec_is_sc),
      .mem_op      (dec_mem_op),
      .mem_size    (dec_mem_size),
      .mem_unsigned(dec_mem_unsigned),
      .is_mul      (dec_is_mul),
      .is_div      (dec_is_div),
      .is_csr      (dec_is_csr),
      .is_dmove    (dec_is_dmove),
      .is_ecall    (dec_is_ecall),
      .is_ebreak   (dec_is_ebreak),
      .is_mret     (dec_is_mret),
      .is_wfi      (dec_is_wfi),
      .is_fence    (dec_is_fence),
      .is_fence_i  (dec_is_fence_i)
  );

  wire [4:0] d_rs1 = fd_instr[19:15];
  wire [4:0] d_rs2 = fd_instr[24:20];
  wire [4:0] d_rd = fd_instr[11:7];
  wire       d_is_mem = dec_is_load || dec_is_store || dec_is_amo;
  wire       d_uses_agu = d_is_mem || dec_is_jalr;

  // VECTOR DECODE
  wire       vs_off;
  wire       vtype_vill;
  wire [1:0] vtype_vsew;
  wire [2:0] vtype_vlmul;
  wire       vstart_zero;
  wire [7:0] vec_vl;
  wire       vdec_vector;
  wire       vdec_illegal;
  wire       vdec_config;
  wire       vdec_memory;
  wire       vdec_mem_store;
  wire       vdec_mem_indexed;
  wire       vdec_mem_strided;
  wire       vdec_mem_whole;
  wire       vdec_mem_mask;
  wire       vdec_mem_first;
  wire       vdec_uses_rs1;
  wire       vdec_uses_rs2;
  wire       vdec_writes_rd;
  wire       vdec_scalar_result;

  reg        e_is_vector;
  reg        e_is_vset;
  reg        e_is_vmem;
  reg        e_vec_scalar;

  // A vector instruction in execute clears vstart as it leaves, so the one behind it in decode
  // checks its vstart rules against zero.
  wire       d_vstart_zero = vstart_zero || (e_valid && e_is_vector);

  tri_core_vdec #(
      .ENABLE_VECTOR(ENABLE_VECTOR),
      .ENABLE_VLSU  (ENABLE_VLSU)
  ) u_vdec (
      .instr        (fd_instr),
      .vs_off       (vs_off),
      .vill         (vtype_vill),
      .vsew         (vtype_vsew),
      .vlmul        (vtype_vlmul),
      .vstart_zero  (d_vstart_zero),
      .vector       (vdec_vector),
      .illegal      (vdec_illegal),
      .vset         (vdec_config),
      .memory       (vdec_memory),
      .mem_store    (vdec_mem_store),
      .mem_indexed  (vdec_mem_indexed),
      .mem_strided  (vdec_mem_strided),
      .mem_whole    (vdec_mem_whole),
      .mem_mask     (vdec_mem_mask),
      .mem_first    (vdec_mem_first),
      .uses_rs1     (vdec_uses_rs1),
      .uses_rs2     (vdec_uses_rs2),
      .writes_rd    (vdec_writes_rd),
      .scalar_result(vdec_scalar_result)
  );

  wire        d_illegal = vdec_vector ? vdec_illegal : dec_illegal;
  wire        d_uses_rs1 = dec_uses_rs1 || vdec_uses_rs1;
  wire        d_uses_rs2 = dec_uses_rs2 || vdec_uses_rs2;
  wire        d_writes_rd = dec_writes_rd || vdec_writes_rd;
  wire        d_dispatch = vdec_vector && !vdec_illegal && !vdec_config;

  // REGISTER READ
  wire [31:0] rf_rs1_data;
  wire [31:0] rf_rs2_data;
  wire [ 1:0] late_we;
  wire [ 9:0] late_rd;
  wire [63:0] late_data;

  wire        vector_we;
  wire [ 4:0] vector_rd;
  wire [31:0] vector_data;
  wire        w_vector;
  wire        w_vec_scalar;

  reg         w_valid;
  reg         w_trap;
  reg         w_rd_we;
  reg  [ 4:0] w_rd;
  reg  [31:0] w_value;

  tri_core_regfile u_regfile (
      .clk        (clk),
      .rst_n      (rst_n),
      .rs1        (d_rs1),
      .rs2        (d_rs2),
      .rs1_data   (rf_rs1_data),
      .rs2_data   (rf_rs2_data),
      .retire_we  (w_valid && w_rd_we && !w_trap),
      .retire_rd  (w_rd),
      .retire_data(w_value),
      .late_we    (late_we),
      .late_rd    (late_rd),
      .late_data  (late_data),
      .vector_we  (vector_we),
      .vector_rd  (vector_rd),
      .vector_data(vector_data)
  );

  // HAZARDS AND BYPASS
  reg         e_rd_we;
  reg  [ 4:0] e_rd;
  reg         e_late;
  reg         e_is_mul;
  reg         e_vmem_first;
  wire [31:0] e_result;
  reg         m_valid;
  reg         m_rd_we;
  reg  [ 4:0] m_rd;
  reg         m_is_mul;
  reg  [31:0] m_result;
  wire [31:0] mul_result;
  wire [31:0] m_value = m_is_mul ? mul_result : m_result;
  wire        w_bypass = w_valid && w_rd_we && !w_trap;

  wire [ 1:0] pending_valid;
  wire [ 9:0] pending_rd;
  wire [ 1:0] slot_busy;
  wire [31:0] d_rs1_value;
  wire [31:0] d_rs2_value;
  wire [31:0] d_base;
  wire [31:0] d_stride;
  wire        d_hazard;
  wire        e_fire;
  wire        vmem_first_pending;

  tri_core_hazard u_hazard (
      .clk               (clk),
      .rst_n             (rst_n),
      .fd_fault          (fd_fault),
      .d_rs1             (d_rs1),
      .d_rs2             (d_rs2),
      .d_rd              (d_rd),
      .d_uses_rs1        (d_uses_rs1),
      .d_uses_rs2        (d_uses_rs2),
      .d_uses_agu        (d_uses_agu),
      .d_writes_rd       (d_writes_rd),
      .d_is_mem          (d_is_mem),
      .d_vector          (vdec_vector),
      .d_vmem            (vdec_memory),
      .d_vec_scalar      (vdec_scalar_result),
      .d_strided         ((ENABLE_VLSU != 0) && vdec_mem_strided),
      .rf_rs1_data       (rf_rs1_data),
      .rf_rs2_data       (rf_rs2_data),
      .e_valid           (e_valid),
      .e_rd_we           (e_rd_we),
      .e_rd              (e_rd),
      .e_late            (e_late),
      .e_is_mul          (e_is_mul),
      .e_result          (e_result),
      .e_is_vset         (e_is_vset),
      .e_is_vmem         (e_is_vmem),
      .e_vmem_first      (e_vmem_first),
      .e_vec_scalar      (e_vec_scalar),
      .e_fire            (e_fire),
      .m_valid           (m_valid),
      .m_rd_we           (m_rd_we),
      .m_rd              (m_rd),
      .m_is_mul          (m_is_mul),
      .m_result          (m_result),
      .m_value           (m_value),
      .w_bypass          (w_bypass),
      .w_rd              (w_rd),
      .w_value           (w_value),
      .pending_valid     (pending_valid),
      .pending_rd        (pending_rd),
      .late_we           (late_we),
      .late_rd           (late_rd),
      .late_data         (late_data),
      .vmem_first_pending(vmem_first_pending),
      .vec_rsp_valid     (m_vec_rsp_valid),
      .vec_result_we     (vector_we),
      .vec_result_rd     (vector_rd),
      .d_rs1_value       (d_rs1_value),
      .d_rs2_value       (d_rs2_value),
      .d_base            (d_base),
      .d_stride          (d_stride),
      .d_hazard          (d_hazard)
  );

  wire d_scoreboard_stall = fd_valid && d_hazard;

  // ADDRESSES AND TARGETS
  wire [31:0] d_agu = d_base + dec_imm;
  wire [31:0] d_pc_target = fd_pc + dec_imm;
  wire [31:0] d_target = dec_is_jalr ? {d_agu[31:1], 1'b0} : d_pc_target;
  wire [31:0] d_link = fd_pc + (fd_compressed ? 32'd2 : 32'd4);

  // CSR LEGALITY
  wire [11:0] d_csr_addr = fd_instr[31:20];
  wire d_csr_write = (fd_instr[13:12] == 2'b01) || (d_rs1 != 5'd0);
  wire csr_check_illegal;
  wire vcsr_check_vector;
  wire vcsr_check_sync;
  wire trig_check_hit;
  wire debug_check_hit;
  wire machine;
  // Trigger CSRs exist in M mode and debug CSRs in debug mode only.
  wire d_csr_illegal = vcsr_check_vector ?
                       (vs_off || (d_csr_write && d_csr_addr[11:10] == 2'b11)) :
                       trig_check_hit ? !machine : debug_check_hit ? !debug_mode :
                       csr_check_illegal;
  wire data_machine;
  wire wfi_trapped;

  // FETCH PERMISSION
  wire [31:0] d_pc_upper = fd_pc + 32'd2;
  wire d_spans_words = !fd_compressed && fd_pc[1];
  wire pmp_fetch_low_fault;
  wire pmp_fetch_high_fault;

  tri_pmp #(
      .ENABLE(ENABLE_PMP)
  ) u_pmp_fetch_low (
      .pmp_cfg (pmp_cfg),
      .pmp_addr(pmp_addr),
      .addr    (fd_pc[31:2]),
      .machine (machine),
      .access  (ACCESS_EXECUTE),
      .fault   (pmp_fetch_low_fault)
  );

  tri_pmp #(
      .ENABLE(ENABLE_PMP)
  ) u_pmp_fetch_high (
      .pmp_cfg (pmp_cfg),
      .pmp_addr(pmp_addr),
      .addr    (d_pc_upper[31:2]),
      .machine (machine),
      .access  (ACCESS_EXECUTE),
      .fault   (pmp_fetch_high_fault)
  );

  // DATA PERMISSION AND WINDOW
  wire d_writes_memory = dec_is_store || (dec_is_amo && !dec_is_lr);
  wire pmp_data_fault;

  tri_pmp #(
      .ENABLE(ENABLE_PMP)
  ) u_pmp_data (
      .pmp_cfg (pmp_cfg),
      .pmp_addr(pmp_addr),
      .addr    (d_agu[31:2]),
      .machine (data_machine),
      .access  (d_writes_memory ? ACCESS_WRITE : ACCESS_READ),
      .fault   (pmp_data_fault)
  );

  wire d_in_window = (d_agu[31:`TRI_WINDOW_OFS_W] == WINDOW_BASE[31:`TRI_WINDOW_OFS_W]);
  wire d_in_spm = !d_agu[`TRI_WINDOW_OFS_W-1];
  wire d_in_regs = (d_agu[19:16] == REGS_BLOCK) && (d_agu[15:12] <= REGS_LAST_USED);
  wire d_window_fault = !d_in_window || !(d_in_spm || d_in_regs) || (dec_is_amo && d_in_regs);
  wire d_misaligned = ((dec_mem_size == SIZE_WORD) && (d_agu[1:0] != 2'b00)) ||
                      ((dec_mem_size == SIZE_HALF) && d_agu[0]);

  // An SC fails locally, without a request, unless it matches the last LR address.
  wire lr_match;
  wire d_sc_fail = dec_is_sc && !lr_match;
  reg [31:0] e_mem_addr;
  reg [`TRI_DEST_W-1:0] e_mem_dest;
  reg [`TRI_INDEX_W-1:0] e_mem_index;

  // The tile maps the adder output in this cycle and the result is registered with the request.
  assign m_map_addr = d_agu;

  // TRIGGERS
  // The compares run beside the PMP checks on the PC and the address adder. A match is
  // registered with the instruction and acted on in execute.
  wire [31:0] trig_rdata;
  wire        trig_match_valid;
  wire        trig_match_action;
  wire        trig_match_exec;
  wire [ 3:0] trig_match_hit;
  wire        trig_hit_valid;
  wire        e_trap;
  reg         e_is_mret;
  reg  [ 3:0] e_trig_hit;
  reg  [ 2:0] e_funct3;
  reg  [11:0] e_csr_addr;
  reg         e_csr_write;
  reg         e_is_csr;
  wire [31:0] e_csr_wdata;

  tri_core_trig u_trig (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_addr     (d_csr_addr),
      .check_hit      (trig_check_hit),
      .access_valid   (e_fire && e_is_csr),
      .access_addr    (e_csr_addr),
      .access_op      (e_funct3[1:0]),
      .access_write   (e_csr_write),
      .access_wdata   (e_csr_wdata),
      .access_rdata   (trig_rdata),
      .debug_mode     (debug_mode),
      .machine        (machine),
      .trap_to_machine(e_trap),
      .mret           (e_fire && e_is_mret),
      .exec_addr      (fd_pc),
      .data_addr      (d_agu),
      .data_load      (dec_is_load || (dec_is_amo && !dec_is_sc)),
      .data_store     (d_writes_memory),
      .match_valid    (trig_match_valid),
      .match_action   (trig_match_action),
      .match_exec     (trig_match_exec),
      .match_hit      (trig_match_hit),
      .hit_valid      (trig_hit_valid),
      .hit_set        (e_trig_hit)
  );

  wire d_trig_exec = trig_match_valid && trig_match_exec;
  wire d_trig_data = trig_match_valid && !trig_match_exec;

  // EXCEPTIONS
  // A trigger match takes the place of a breakpoint exception in the order of the privileged
  // specification: an execute match above every fetch fault, a data match above the
  // misaligned and access faults.
  reg d_exc;
  reg [4:0] d_exc_code;
  reg [31:0] d_exc_tval;
  reg d_trig;
  reg d_ebreak;

  always @(*) begin
    d_exc      = 1'b1;
    d_exc_code = EXC_FETCH_FAULT;
    d_exc_tval = fd_pc;
    d_trig     = 1'b0;
    d_ebreak   = 1'b0;
    if (d_trig_exec) begin
      d_exc_code = EXC_BREAKPOINT;
      d_trig     = 1'b1;
    end else if ((fd_fault && !fd_fault_upper) || pmp_fetch_low_fault) begin
      d_exc_tval = fd_pc;
    end else if ((fd_fault && fd_fault_upper) || (d_spans_words && pmp_fetch_high_fault)) begin
      d_exc_tval = d_pc_upper;
    end else if (fd_illegal || d_illegal || (dec_is_csr && d_csr_illegal) ||
                 (dec_is_dmove && !debug_mode) || (dec_is_mret && !machine) ||
                 (dec_is_wfi && wfi_trapped)) begin
      d_exc_code = EXC_ILLEGAL;
      d_exc_tval = fd_raw;
    end else if (dec_is_ecall) begin
      d_exc_code = machine ? EXC_ECALL_M : EXC_ECALL_U;
      d_exc_tval = 32'd0;
    end else if (dec_is_ebreak) begin
      d_exc_code = EXC_BREAKPOINT;
      d_exc_tval = fd_pc;
      d_ebreak   = 1'b1;
    end else if (d_trig_data) begin
      d_exc_code = EXC_BREAKPOINT;
      d_exc_tval = d_agu;
      d_trig     = 1'b1;
    end else if (d_is_mem && d_misaligned) begin
      d_exc_code = d_writes_memory ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
      d_exc_tval = d_agu;
    end else if (d_is_mem && (d_window_fault || pmp_data_fault)) begin
      d_exc_code = d_writes_memory ? EXC_STORE_FAULT : EXC_LOAD_FAULT;
      d_exc_tval = d_agu;
    end else begin
      d_exc      = 1'b0;
      d_exc_tval = 32'd0;
    end
  end

  // STORE LANES
  wire [ 1:0] d_offset_low = d_agu[1:0];
  wire [31:0] d_store_data = d_rs2_value << {d_offset_low, 3'b000};
  reg  [ 3:0] d_be;

  always @(*) begin
    case (dec_mem_size)
      SIZE_BYTE: d_be = 4'b0001 << d_offset_low;
      SIZE_HALF: d_be = 4'b0011 << d_offset_low;
      default:   d_be = 4'b1111;
    endcase
  end

  // OPERANDS
  wire [31:0] d_op_a = (dec_a_sel == A_PC) ? fd_pc : (dec_a_sel == A_ZERO) ? 32'd0 : d_rs1_value;
  wire [31:0] d_op_b = (dec_b_sel == B_RS2) ? d_rs2_value :
                       (dec_b_sel == B_IMM) ? dec_imm : (fd_compressed ? 32'd2 : 32'd4);

  // ---------------------------------------------------------------------------------------
  // DECODE TO EXECUTE REGISTER
  // ---------------------------------------------------------------------------------------
  wire d_go = fd_valid && !d_hazard && (!e_valid || e_fire) && !e_redirect;

  assign decode_hold = fd_valid && !d_go;

  reg [31:0] e_raw;
  reg [31:0] e_link;
  reg        e_target_match;
  reg        e_pred_taken;
  reg [ 3:0] e_alu_op;
  reg [31:0] e_op_a;
  reg [31:0] e_op_b;
  reg [31:0] e_rs1_value;
  reg [31:0] e_rs2_value;
  reg [ 4:0] e_csr_zimm;
  reg        e_is_div;
  reg        e_is_wfi;
  reg        e_is_fence;
  reg        e_is_fence_i;
  reg        e_mem_req;
  reg [ 3:0] e_mem_op;
  reg [ 3:0] e_mem_be;
  reg [31:0] e_mem_wdata;
  reg        e_mem_two;
  reg [ 1:0] e_mem_size;
  reg        e_mem_unsigned;
  reg [ 1:0] e_mem_offset;
  reg        e_is_load;
  reg        e_is_store;
  reg        e_is_amo;
  reg        e_is_lr;
  reg        e_is_sc;
  reg        e_sc_fail;
  reg        e_exc;
  reg [ 4:0] e_exc_code;
  reg [31:0] e_exc_tval;
  reg        e_trig;
  reg        e_trig_debug;
  reg        e_ebreak;
  reg        e_dmove;
  reg        e_dmove_from;
  reg        e_csr_trig;

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else if (d_go) begin
      e_valid <= 1'b1;
    end else if (e_fire || e_trap || debug_kill) begin
      e_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (d_go) begin
      e_pc           <= fd_pc;
      e_raw          <= fd_raw;
      e_link         <= d_link;
      e_target       <= d_target;
      e_target_match <= (fd_pred_target == d_target);
      e_pred_taken   <= fd_pred_taken;
      e_rd           <= d_rd;
      e_rd_we        <= (dec_writes_rd || vdec_config) && (d_rd != 5'd0) && !d_exc;
      e_late         <= (dec_is_load || dec_is_amo) && !d_sc_fail;
      e_alu_op       <= dec_alu_op;
      e_op_a         <= d_op_a;
      e_op_b         <= d_op_b;
      e_rs1_value    <= d_rs1_value;
      e_rs2_value    <= d_rs2_value;
      e_funct3       <= fd_instr[14:12];
      e_csr_addr     <= d_csr_addr;
      e_csr_write    <= d_csr_write;
      e_csr_zimm     <= d_rs1;
      e_is_branch    <= dec_is_branch && !d_exc;
      e_is_jal       <= dec_is_jal && !d_exc;
      e_is_jalr      <= dec_is_jalr && !d_exc;
      e_is_mul       <= dec_is_mul && !d_exc;
      e_is_div       <= dec_is_div && !d_exc;
      e_is_csr       <= dec_is_csr && !d_exc;
      e_is_mret      <= dec_is_mret && !d_exc;
      e_is_wfi       <= dec_is_wfi && !d_exc;
      e_is_fence     <= dec_is_fence && !d_exc;
      e_is_fence_i   <= dec_is_fence_i && !d_exc;
      e_mem_req      <= d_is_mem && !d_exc && !d_sc_fail;
      e_mem_op       <= dec_mem_op;
      e_mem_addr     <= {d_agu[31:2], 2'b00};
      e_mem_dest     <= m_map_dest;
      e_mem_index    <= m_map_index;
      e_mem_be       <= d_be;
      e_mem_wdata    <= dec_is_amo ? d_rs2_value : d_store_data;
      e_mem_two      <= dec_is_amo || (dec_is_store && dec_mem_size != SIZE_WORD);
      e_mem_size     <= dec_mem_size;
      e_mem_unsigned <= dec_mem_unsigned;
      e_mem_offset   <= d_offset_low;
      e_is_load      <= dec_is_load && !d_exc;
      e_is_store     <= dec_is_store && !d_exc;
      e_is_amo       <= dec_is_amo && !d_exc;
      e_is_lr        <= dec_is_lr && !d_exc;
      e_is_sc        <= dec_is_sc && !d_exc;
      e_sc_fail      <= d_sc_fail && !d_exc;
      e_exc          <= d_exc;
      e_exc_code     <= d_exc_code;
      e_exc_tval     <= d_exc_tval;
      e_trig         <= d_trig;
      e_trig_debug   <= d_trig && trig_match_action;
      e_trig_hit     <= trig_match_hit;
      e_ebreak       <= d_ebreak;
      e_dmove        <= dec_is_dmove;
      e_dmove_from   <= dec_is_dmove && (fd_instr[14:12] == `TRI_DMOVE_FROM_CSR) && !d_exc;
      e_csr_trig     <= trig_check_hit;
    end
  end

  // VECTOR DECODE TO EXECUTE
  // Vector memory instructions carry the offsets of the first and the last byte of their
  // range from rs1. A strided access multiplies its stride by vl - 1 here, so execute checks
  // every form alike.
  localparam [2:0] WIDTH_8 = 3'b000;
  localparam [2:0] WIDTH_16 = 3'b101;

  wire [3:0] d_vmem_fields = {1'b0, fd_instr[31:29]} + 4'd1;
  wire [ 1:0] d_vmem_eew = (fd_instr[14:12] == WIDTH_8) ? 2'd0 :
                           (fd_instr[14:12] == WIDTH_16) ? 2'd1 : 2'd2;
  wire [11:0] d_vmem_elements = vec_vl * d_vmem_fields;
  wire [12:0] d_vmem_bytes = vdec_mem_whole ? {5'd0, d_vmem_fields, 4'd0} :
                             vdec_mem_mask ? {8'd0, vec_vl[7:3]} + {12'd0, vec_vl[2:0] != 3'd0} :
                             {1'b0, d_vmem_elements} << d_vmem_eew;
  wire [12:0] d_vmem_span = d_vmem_bytes - 13'd1;

  // STRIDED RANGE
  // The stride product spans from the lowest to the highest element, and the last element
  // adds its bytes and fields.
  wire [ 5:0] d_vmem_element = {2'd0, d_vmem_fields} << d_vmem_eew;
  wire [ 7:0] d_vmem_count = vec_vl - 8'd1;
  wire [40:0] d_stride_span = $signed(d_stride) * $signed({1'b0, d_vmem_count});
  wire        d_stride_negative = d_stride[31];
  wire [40:0] d_stride_low = d_stride_negative ? d_stride_span : 41'd0;
  wire [40:0] d_stride_high = (d_stride_negative ? 41'd0 : d_stride_span) +
                              {35'd0, d_vmem_element} - 41'd1;

  wire d_is_rl = dec_is_amo && fd_instr[25];
  wire [3:0] vmem_match_any;
  wire [3:0] vmem_match_store;

  reg e_vmem_store;
  reg e_vmem_indexed;
  reg [1:0] e_vmem_eew;
  reg e_vmem_known;
  reg e_vmem_empty;
  reg [40:0] e_vmem_low;
  reg [40:0] e_vmem_high;
  reg e_vmem_strided;
  reg [3:0] e_vmem_match;
  reg e_vcsr;
  reg e_vec_sync;
  reg e_is_rl;

  always @(posedge clk) begin
    if (d_go) begin
      e_is_vector    <= d_dispatch && !d_exc;
      e_is_vset      <= vdec_config && !d_exc;
      e_is_vmem      <= vdec_memory && !d_exc;
      e_vec_scalar   <= vdec_scalar_result && !d_exc;
      e_vmem_store   <= vdec_mem_store;
      e_vmem_indexed <= vdec_mem_indexed;
      e_vmem_first   <= vdec_mem_first;
      e_vmem_eew     <= d_vmem_eew;
      e_vmem_known   <= !vdec_mem_indexed;
      e_vmem_empty   <= (d_vmem_bytes == 13'd0);
      e_vmem_low     <= vdec_mem_strided ? d_stride_low : 41'd0;
      e_vmem_high    <= vdec_mem_strided ? d_stride_high : {28'd0, d_vmem_span};
      e_vmem_strided <= vdec_mem_strided;
      e_vmem_match   <= dec_is_load ? vmem_match_store : vmem_match_any;
      e_vcsr         <= dec_is_csr && vcsr_check_vector;
      e_vec_sync     <= dec_is_csr && vcsr_check_sync && !d_exc;
      e_is_rl        <= d_is_rl && !d_exc;
    end
  end

  // ---------------------------------------------------------------------------------------
  // EXECUTE
  // ---------------------------------------------------------------------------------------
  wire [31:0] alu_result;
  wire        branch_taken;

  tri_core_alu u_alu (
      .alu_op      (e_alu_op),
      .op_a        (e_op_a),
      .op_b        (e_op_b),
      .branch_op   (e_funct3),
      .cmp_a       (e_rs1_value),
      .cmp_b       (e_rs2_value),
      .result      (alu_result),
      .branch_taken(branch_taken)
  );

  // MULTIPLY AND DIVIDE
  wire        div_busy;
  wire        div_done;
  wire [31:0] div_result;
  wire        irq_pending;

  tri_core_mul u_mul (
      .clk   (clk),
      .rst_n (rst_n),
      .start (e_fire && e_is_mul),
      .op    (e_funct3[1:0]),
      .op_a  (e_rs1_value),
      .op_b  (e_rs2_value),
      .result(mul_result)
  );

  tri_core_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (e_valid && e_is_div && !div_busy && !div_done && !e_trap),
      .kill    (e_trap || debug_kill),
      .ack     (e_fire && e_is_div),
      .op      (e_funct3[1:0]),
      .dividend(e_rs1_value),
      .divisor (e_rs2_value),
      .busy    (div_busy),
      .done    (div_done),
      .result  (div_result)
  );

  // CSR ACCESS
  wire [31:0] csr_rdata;
  wire [31:0] trap_vector;
  wire [31:0] mepc;
  wire [ 4:0] irq_code;
  wire        wfi_wake;
  wire        event_bit;
  wire        lsu_buserr_valid;
  wire [31:0] lsu_buserr_addr;
  wire        lsu_debug_error;
  wire        program_running;
  wire        debug_mprven;
  wire        mode_write;
  wire        mode_machine;

  // Vector errors met while a command program runs end that program and are not reported.
  wire        vec_error = (ENABLE_VLSU != 0) && m_vec_buserr_valid;
  wire        vec_buserr_valid = vec_error && !program_running;

  wire [31:0] vcsr_rdata;
  wire [31:0] vset_vl;
  wire [31:0] debug_rdata;
  wire [31:0] ddata0;

  // Every CSR block but the trigger block reads zero for an address it does not hold.
  wire [31:0] csr_value = e_vcsr ? vcsr_rdata :
                          (csr_rdata | debug_rdata | (e_csr_trig ? trig_rdata : 32'd0));

  assign e_csr_wdata = e_dmove ? ddata0 : e_funct3[2] ? {27'd0, e_csr_zimm} : e_rs1_value;
  assign e_result = e_is_csr ? csr_value : e_is_vset ? vset_vl :
                    e_is_div ? div_result : e_sc_fail ? 32'd1 : alu_result;

  // DATA REQUEST
  wire slots_empty = (slot_busy == 2'b00);
  wire data_issue;
  wire request_held;

  assign m_data_req_addr  = e_mem_addr;
  assign m_data_req_dest  = e_mem_dest;
  assign m_data_req_index = e_mem_index;
  assign m_data_req_op    = e_mem_op;
  assign m_data_req_be    = e_mem_be;
  assign m_data_req_wdata = e_mem_wdata;

  // STALLS AND TRAPS
  wire wait_memory = e_mem_req && !data_issue;
  wire wait_fence = (e_is_fence || e_is_fence_i) && !slots_empty;
  wire wait_divide = e_is_div && !div_done;
  wire wfi_noop;
  wire break_pending;
  wire wait_event = e_is_wfi && !wfi_wake && !wfi_noop;

  wire wait_vector;
  wire vmem_hold;
  wire vmem_unclean;
  wire vmem_fault;

  // An older vector memory access that faults is taken first, and no interrupt is taken while
  // one is still unchecked, because its fault could not be precise afterwards. Debug entries
  // and command programs flush execute without a trap.
  wire irq_enable;
  wire trap_enable;
  wire e_interrupt = irq_pending && irq_enable && !request_held && !vmem_unclean && !vmem_fault;

  assign e_trap = e_valid && trap_enable && !debug_kill && !debug_hold &&
                  (e_interrupt || e_exc || vmem_fault);
  assign e_fire = e_valid && !e_trap && !debug_kill && !debug_hold && !wait_memory &&
                  !wait_fence && !wait_divide && !wait_event && !wait_vector;

  // REDIRECTS
  wire e_control = e_is_branch || e_is_jal || e_is_jalr;
  wire e_taken = e_is_branch ? branch_taken : (e_is_jal || e_is_jalr);
  wire e_predicted_right = e_control ? (e_taken ? (e_pred_taken && e_target_match) : !e_pred_taken) :
                                       !e_pred_taken;
  wire e_refetch = e_is_fence_i || (e_is_csr && e_csr_write);

  assign e_redirect = e_trap || debug_kill ||
                      (e_fire && (e_is_mret || !e_predicted_right || e_refetch));
  assign e_redirect_pc = e_trap ? trap_vector : e_is_mret ? mepc : e_taken ? e_target : e_link;
  assign e_flush_line = e_fire && e_is_fence_i;
  assign fence_i = e_flush_line;

  assign train_valid = e_fire && (e_control || e_pred_taken);
  assign train_taken = e_taken;
  assign train_forget = !e_control;

  // TRAP RECORD
  wire vmem_fault_store;
  wire vmem_fault_misaligned;
  wire [ 4:0] vmem_fault_code = vmem_fault_misaligned ?
                                (vmem_fault_store ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED) :
                                (vmem_fault_store ? EXC_STORE_FAULT : EXC_LOAD_FAULT);
  wire [31:0] vmem_fault_pc;
  wire [31:0] vmem_fault_tval;
  wire vs_dirty;

  wire [4:0] e_trap_code = vmem_fault ? vmem_fault_code : e_interrupt ? irq_code : e_exc_code;
  wire [31:0] e_trap_pc = vmem_fault ? vmem_fault_pc : e_pc;
  wire [31:0] e_trap_tval = vmem_fault ? vmem_fault_tval : e_interrupt ? 32'd0 : e_exc_tval;

  tri_core_csr #(
      .ENABLE_PMP   (ENABLE_PMP),
      .ENABLE_VECTOR(ENABLE_VECTOR)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .hart_id       (hart_id),
      .check_addr    (d_csr_addr),
      .check_write   (d_csr_write),
      .check_illegal (csr_check_illegal),
      .access_valid  (e_fire && e_is_csr),
      .access_addr   (e_csr_addr),
      .access_op     (e_funct3[1:0]),
      .access_write  (e_csr_write),
      .access_wdata  (e_csr_wdata),
      .access_rdata  (csr_rdata),
      .trap_valid    (e_trap),
      .trap_interrupt(e_interrupt),
      .trap_code     (e_trap_code),
      .trap_pc       (e_trap_pc[31:1]),
      .trap_tval     (e_trap_tval),
      .trap_vector   (trap_vector),
      .mret_valid    (e_fire && e_is_mret),
      .mepc          (mepc),
      .retire        (e_fire && !debug_mode),
      .irq_software  (irq_software),
      .irq_timer     (irq_timer),
      .irq_external  (irq_external),
      .irq_dma       (irq_dma),
      .buserr_set    (lsu_buserr_valid || vec_buserr_valid),
      .event_pulse   (event_pulse),
      .wfi_done      (e_fire && e_is_wfi && !wfi_noop),
      .wfi_wake      (wfi_wake),
      .event_bit     (event_bit),
      .irq_pending   (irq_pending),
      .irq_code      (irq_code),
      .debug_mode    (debug_mode),
      .debug_mprven  (debug_mprven),
      .mode_write    (mode_write),
      .mode_machine  (mode_machine),
      .mtime         (mtime),
      .machine       (machine),
      .data_machine  (data_machine),
      .wfi_trapped   (wfi_trapped),
      .pmp_cfg       (pmp_cfg),
      .pmp_addr      (pmp_addr),
      .vs_dirty      (vs_dirty),
      .vs_off        (vs_off)
  );

  // RESPONSE SLOTS
  wire [ 1:0] lsu_trace_lwb_valid;
  wire [ 9:0] lsu_trace_lwb_rd;
  wire [63:0] lsu_trace_lwb_data;

  tri_core_lsu u_lsu (
      .clk             (clk),
      .rst_n           (rst_n),
      .request_valid   (e_valid && e_mem_req && !vmem_hold),
      .interrupt       ((irq_pending && irq_enable) || break_pending),
      .request_lr      (e_is_lr),
      .request_sc_done (e_fire && e_is_sc),
      .m_data_req_valid(m_data_req_valid),
      .m_data_req_ready(m_data_req_ready),
      .m_data_req_tag  (m_data_req_tag),
      .request_held    (request_held),
      .issue_valid     (data_issue),
      .check_addr      (d_agu[31:2]),
      .lr_match        (lr_match),
      .issue_two_slots (e_mem_two),
      .issue_writes    (e_rd_we && e_late),
      .issue_rd        (e_rd),
      .issue_size      (e_mem_size),
      .issue_unsigned  (e_mem_unsigned),
      .issue_offset    (e_mem_offset),
      .issue_addr      (e_mem_addr),
      .issue_debug     (program_running),
      .m_data_rsp_valid(m_data_rsp_valid),
      .m_data_rsp_data (m_data_rsp_data),
      .m_data_rsp_err  (m_data_rsp_err),
      .slot_busy       (slot_busy),
      .pending_valid   (pending_valid),
      .pending_rd      (pending_rd),
      .late_we         (late_we),
      .late_rd         (late_rd),
      .late_data       (late_data),
      .buserr_valid    (lsu_buserr_valid),
      .buserr_addr     (lsu_buserr_addr),
      .debug_error     (lsu_debug_error),
      .trace_lwb_valid (lsu_trace_lwb_valid),
      .trace_lwb_rd    (lsu_trace_lwb_rd),
      .trace_lwb_data  (lsu_trace_lwb_data)
  );

  // BUS ERROR REPORT
  // One address is reported per cycle. A vector error that meets a scalar report waits in a
  // register for the first free cycle, and a newer vector error replaces a waiting one.
  reg        vec_buserr_wait_reg;
  reg [31:0] vec_buserr_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vec_buserr_wait_reg <= 1'b0;
      vec_buserr_addr_reg <= 32'd0;
    end else begin
      if (vec_buserr_valid && (lsu_buserr_valid || vec_buserr_wait_reg)) begin
        vec_buserr_wait_reg <= 1'b1;
        vec_buserr_addr_reg <= m_vec_buserr_addr;
      end else if (!lsu_buserr_valid) begin
        vec_buserr_wait_reg <= 1'b0;
      end
    end
  end

  assign buserr_valid = lsu_buserr_valid || vec_buserr_wait_reg || vec_buserr_valid;
  assign buserr_addr  = lsu_buserr_valid ? lsu_buserr_addr :
                        vec_buserr_wait_reg ? vec_buserr_addr_reg : m_vec_buserr_addr;

  // ---------------------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------------------
  reg        m_trap;
  reg [31:0] m_cause;
  reg [31:0] m_pc;
  reg [31:0] m_raw;
  reg        m_late;
  reg        m_debug;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
      m_rd_we <= 1'b0;
    end else begin
      m_valid <= e_fire || e_trap;
      m_rd_we <= e_fire && e_rd_we && !e_late;
    end
  end

  always @(posedge clk) begin
    m_trap   <= e_trap;
    m_debug  <= debug_mode;
    m_cause  <= {e_interrupt, 26'd0, e_trap_code};
    m_pc     <= e_trap_pc;
    m_raw    <= e_raw;
    m_late   <= e_fire && e_late;
    m_rd     <= e_rd;
    m_is_mul <= e_is_mul;
    m_result <= e_result;
  end

  // ---------------------------------------------------------------------------------------
  // WRITEBACK
  // ---------------------------------------------------------------------------------------
  reg [31:0] w_cause;
  reg [31:0] w_pc;
  reg [31:0] w_raw;
  reg        w_late;
  reg        w_machine;
  reg        w_debug;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      w_rd_we <= 1'b0;
    end else begin
      w_valid <= m_valid;
      w_rd_we <= m_valid && m_rd_we;
    end
  end

  // The privilege seen while an instruction is in memory is the one it left behind, because
  // the next instruction can change it only from execute one cycle later.
  always @(posedge clk) begin
    w_trap    <= m_trap;
    w_debug   <= m_debug;
    w_cause   <= m_cause;
    w_pc      <= m_pc;
    w_raw     <= m_raw;
    w_late    <= m_late;
    w_rd      <= m_rd;
    w_value   <= m_value;
    w_machine <= machine;
  end

  // ---------------------------------------------------------------------------------------
  // TRACE
  // ---------------------------------------------------------------------------------------
  // Instructions of command programs are left out, so the trace holds only the program's own.
  wire w_program = w_valid && !w_debug;

  /* verilator lint_off UNUSEDSIGNAL */  // trace wires are read by bound monitors
  wire trace_valid = w_program;
  wire [31:0] trace_pc = w_pc;
  wire [31:0] trace_instr = w_raw;
  wire trace_trap = w_program && w_trap;
  wire [31:0] trace_cause = w_cause;
  wire trace_rd_we = w_program && w_rd_we && !w_trap;
  wire [4:0] trace_rd = w_rd;
  wire [31:0] trace_rd_data = w_value;
  wire trace_load = w_program && (w_late || w_vec_scalar) && !w_trap;
  wire [1:0] trace_lwb_valid = lsu_trace_lwb_valid;
  wire [9:0] trace_lwb_rd = lsu_trace_lwb_rd;
  wire [63:0] trace_lwb_data = lsu_trace_lwb_data;
  wire trace_priv = w_machine;
  wire trace_wfi_wait = e_valid && e_is_wfi && !e_trap && wait_event;
  wire trace_wfi_exec = e_valid && e_is_wfi && !e_trap;
  wire trace_event_bit = event_bit;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // PERFORMANCE EVENTS
  // ---------------------------------------------------------------------------------------
  wire memory_stall = (e_valid && !e_trap && (wait_memory || wait_fence)) ||
                      (d_scoreboard_stall && (!e_valid || e_fire));

  assign perf_event[`TRI_PERF_CYCLE]      = fetch_started;
  assign perf_event[`TRI_PERF_RETIRED]    = w_program && !w_trap;
  assign perf_event[`TRI_PERF_LOAD]       = data_issue && e_is_load;
  assign perf_event[`TRI_PERF_STORE]      = data_issue && e_is_store;
  assign perf_event[`TRI_PERF_AMO]        = e_fire && e_is_amo;
  assign perf_event[`TRI_PERF_MEM_STALL]  = memory_stall;
  assign perf_event[`TRI_PERF_FETCH_MISS] = 1'b0;
  assign perf_event[`TRI_PERF_VECTOR]     = w_program && !w_trap && w_vector;

  // ---------------------------------------------------------------------------------------
  // VECTOR STATE
  // ---------------------------------------------------------------------------------------
  wire [31:0] vec_vtype;
  wire [ 6:0] vec_vstart;
  wire [ 1:0] vec_vxrm;
  wire        vmem_fault_taken = e_trap && vmem_fault;
  wire        vmem_fault_drop;
  wire        vmem_trim = (ENABLE_VLSU != 0) && m_vec_check_valid && m_vec_check_trim;
  wire [ 6:0] vmem_fault_vstart;

  tri_core_vcfg #(
      .ENABLE_VECTOR(ENABLE_VECTOR)
  ) u_vcfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .vill         (vtype_vill),
      .vsew         (vtype_vsew),
      .vlmul        (vtype_vlmul),
      .vstart_zero  (vstart_zero),
      .check_addr   (d_csr_addr),
      .check_vector (vcsr_check_vector),
      .check_sync   (vcsr_check_sync),
      .access_valid (e_fire && e_is_csr && e_vcsr),
      .access_addr  (e_csr_addr),
      .access_op    (e_funct3[1:0]),
      .access_write (e_csr_write),
      .access_wdata (e_csr_wdata),
      .access_rdata (vcsr_rdata),
      .config_valid (e_fire && e_is_vset),
      .config_instr (e_raw),
      .config_rs1   (e_rs1_value),
      .config_rs2   (e_rs2_value),
      .config_vl    (vset_vl),
      .vector_done  (e_fire && (e_is_vector || e_is_vmem)),
      .fault_valid  (vmem_fault_taken),
      .fault_vstart (vmem_fault_vstart),
      .fault_restore(vmem_fault_drop),
      .trim_valid   (vmem_trim),
      .trim_vl      (m_vec_check_vstart[7:0]),
      .saturated    (m_vec_sat),
      .vtype        (vec_vtype),
      .vl           (vec_vl),
      .vstart       (vec_vstart),
      .vxrm         (vec_vxrm)
  );

  assign vs_dirty = e_fire && (e_is_vector || e_is_vset || (e_is_csr && e_vcsr && e_csr_write));

  // ---------------------------------------------------------------------------------------
  // VECTOR MEMORY ORDERING
  // ---------------------------------------------------------------------------------------
  wire vmem_empty;
  wire vmem_full;
  wire [3:0] vmem_block;

  // RANGE
  // A range that reaches outside the address space wraps, and its entry covers every address
  // until the unit reports its range.
  wire [41:0] e_vmem_start = {10'd0, e_rs1_value} + {e_vmem_low[40], e_vmem_low};
  wire [41:0] e_vmem_end = {10'd0, e_rs1_value} + {e_vmem_high[40], e_vmem_high};
  wire e_vmem_wrap = (e_vmem_start[41:32] != 10'd0) || (e_vmem_end[41:32] != 10'd0);
  wire e_vmem_range_known = e_vmem_known && (e_vmem_empty || !e_vmem_wrap);

  // FAST CHECK
  wire [1:0] e_vmem_size_mask = {e_vmem_eew[1], e_vmem_eew != 2'd0};
  wire        e_vmem_aligned = ((e_rs1_value[1:0] & e_vmem_size_mask) == 2'b00) &&
                               (!e_vmem_strided || ((e_rs2_value[1:0] & e_vmem_size_mask) == 2'b00));
  wire vcheck_pass;

  tri_core_vcheck #(
      .WINDOW_BASE(WINDOW_BASE),
      .ENABLE_PMP (ENABLE_PMP)
  ) u_vcheck (
      .pmp_cfg (pmp_cfg),
      .pmp_addr(pmp_addr),
      .machine (data_machine),
      .store   (e_vmem_store),
      .empty   (e_vmem_empty),
      .wrap    (e_vmem_wrap),
      .aligned (e_vmem_aligned),
      .first   (e_vmem_start[31:0]),
      .last    (e_vmem_end[31:0]),
      .pass    (vcheck_pass)
  );

  wire e_vmem_checked = vcheck_pass && !e_vmem_indexed && !e_vmem_first;

  tri_core_vmem #(
      .ENABLE_VLSU(ENABLE_VLSU)
  ) u_vmem (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (e_fire && e_is_vmem),
      .alloc_store        (e_vmem_store),
      .alloc_indexed      (e_vmem_indexed),
      .alloc_first_only   (e_vmem_first),
      .alloc_range_known  (e_vmem_range_known),
      .alloc_clean        (e_vmem_checked),
      .alloc_first        (e_vmem_empty ? 32'hFFFF_FFFF : e_vmem_start[31:0]),
      .alloc_last         (e_vmem_empty ? 32'd0 : e_vmem_end[31:0]),
      .alloc_pc           (e_pc),
      .check_word         (d_agu[31:2]),
      .match_any          (vmem_match_any),
      .match_store        (vmem_match_store),
      .exec_load          (d_go),
      .exec_valid         (e_valid && e_mem_req && !e_is_rl),
      .exec_match         (e_vmem_match),
      .exec_word          (e_mem_addr[31:2]),
      .exec_store         (!e_is_load),
      .exec_block         (vmem_block),
      .probe_valid        (m_vec_probe_valid),
      .probe_word         (m_vec_probe_word),
      .probe_store        (m_vec_probe_store),
      .probe_done         (m_vec_probe_done),
      .probe_hit          (m_vec_probe_hit),
      .unclean            (vmem_unclean),
      .empty              (vmem_empty),
      .full               (vmem_full),
      .first_pending      (vmem_first_pending),
      .check_valid        (m_vec_check_valid),
      .check_fault        (m_vec_check_fault),
      .check_misaligned   (m_vec_check_misaligned),
      .check_vstart       (m_vec_check_vstart),
      .check_tval         (m_vec_check_tval),
      .range_valid        (m_vec_range_valid),
      .range_first        (m_vec_range_first),
      .range_last         (m_vec_range_last),
      .done_valid         (m_vec_done_valid),
      .fault_taken        (vmem_fault_taken || vmem_fault_drop),
      .fault_valid        (vmem_fault),
      .fault_store        (vmem_fault_store),
      .fault_misaligned   (vmem_fault_misaligned),
      .fault_pc           (vmem_fault_pc),
      .fault_tval         (vmem_fault_tval),
      .fault_vstart       (vmem_fault_vstart)
  );

  // Execute holds a scalar access that overlaps an older pending vector access (a load only
  // behind stores), an AMO, LR or SC with rl while any is pending, and every instruction while
  // an older vector access is not yet checked. A probe miss removes reported indexed accesses
  // from the overlap.
  assign vmem_hold   = vmem_unclean || (|vmem_block) || (e_is_rl && !vmem_empty);

  assign pmp_machine = data_machine;

  wire wait_vmem = vmem_unclean ||
                   ((e_is_fence || e_is_fence_i || e_is_rl) && !vmem_empty) ||
                   (e_is_vmem && (!slots_empty || vmem_full));

  // ---------------------------------------------------------------------------------------
  // VECTOR DISPATCH
  // ---------------------------------------------------------------------------------------
  wire credit_wait;
  wire vec_quiet;

  tri_core_vdisp u_vdisp (
      .clk              (clk),
      .rst_n            (rst_n),
      .e_fire           (e_fire),
      .e_is_vector      (e_is_vector),
      .e_is_vmem        (e_is_vmem),
      .e_is_vset        (e_is_vset),
      .e_vec_scalar     (e_vec_scalar),
      .e_vec_sync       (e_vec_sync),
      .e_checked        (e_vmem_checked),
      .e_rs1_value      (e_rs1_value),
      .e_rs2_value      (e_rs2_value),
      .vtype            (vec_vtype),
      .vl               (vec_vl),
      .vstart           (vec_vstart),
      .vxrm             (vec_vxrm),
      .w_raw            (w_raw),
      .vec_credit       (m_vec_credit),
      .vec_idle         (m_vec_idle),
      .credit_wait      (credit_wait),
      .quiet            (vec_quiet),
      .w_vector         (w_vector),
      .w_vec_scalar     (w_vec_scalar),
      .m_vec_req_valid  (m_vec_req_valid),
      .m_vec_req_instr  (m_vec_req_instr),
      .m_vec_req_rs1    (m_vec_req_rs1),
      .m_vec_req_rs2    (m_vec_req_rs2),
      .m_vec_req_vtype  (m_vec_req_vtype),
      .m_vec_req_vl     (m_vec_req_vl),
      .m_vec_req_vstart (m_vec_req_vstart),
      .m_vec_req_vxrm   (m_vec_req_vxrm),
      .m_vec_req_checked(m_vec_req_checked)
  );

  assign wait_vector = wait_vmem || credit_wait;
  assign vector_data = m_vec_rsp_data;

  /* verilator lint_off UNUSEDSIGNAL */  // the core knows the kind of every pending access
  wire        unused_range_kind = ^{m_vec_range_store, m_vec_range_indexed};
  /* verilator lint_on UNUSEDSIGNAL */

  // TRACE OF THE SCALAR RESULT WRITE
  /* verilator lint_off UNUSEDSIGNAL */  // trace wires are read by bound monitors
  reg         trace_vwb_valid;
  reg  [ 4:0] trace_vwb_rd;
  reg  [31:0] trace_vwb_data;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      trace_vwb_valid <= 1'b0;
    end else begin
      trace_vwb_valid <= vector_we && !program_running;
    end
    trace_vwb_rd   <= vector_rd;
    trace_vwb_data <= vector_data;
  end

  // ---------------------------------------------------------------------------------------
  // DEBUG MODE
  // ---------------------------------------------------------------------------------------
  // Every older instruction has retired, every request has its answer, and no line fetch is
  // held or outstanding on either path.
  wire pipe_quiet = slots_empty && !m_valid && !w_valid && vmem_empty && !vmem_fault &&
                    vec_quiet && fetch_idle;
  wire trigger_taken;

  assign trig_hit_valid = trigger_taken || (e_trap && e_trig && !e_interrupt && !vmem_fault);

  tri_core_debug #(
      .WINDOW_BASE(WINDOW_BASE)
  ) u_debug (
      .clk               (clk),
      .rst_n             (rst_n),
      .boot_addr         (boot_addr[31:1]),
      .dbg_halt_req      (dbg_halt_req),
      .dbg_resume_req    (dbg_resume_req),
      .dbg_reset_halt    (dbg_reset_halt),
      .dbg_stop          (dbg_stop),
      .dbg_cmd_start     (dbg_cmd_start),
      .dbg_cmd_abort     (dbg_cmd_abort),
      .dbg_cmd_data0     (dbg_cmd_data0),
      .dbg_cmd_data1     (dbg_cmd_data1),
      .dbg_halted        (dbg_halted),
      .dbg_running       (dbg_running),
      .dbg_stopped       (dbg_stopped),
      .dbg_resume_ack    (dbg_resume_ack),
      .dbg_done_valid    (dbg_done_valid),
      .dbg_done_exception(dbg_done_exception),
      .dbg_done_data0    (dbg_done_data0),
      .dbg_done_data1    (dbg_done_data1),
      .check_addr        (d_csr_addr),
      .check_hit         (debug_check_hit),
      .access_valid      (e_fire && e_is_csr),
      .access_addr       (e_csr_addr),
      .access_op         (e_funct3[1:0]),
      .access_write      (e_csr_write),
      .access_wdata      (e_csr_wdata),
      .access_rdata      (debug_rdata),
      .move_valid        (e_fire && e_dmove_from),
      .move_data         (csr_value),
      .ddata0            (ddata0),
      .e_valid           (e_valid),
      .e_pc              (e_pc[31:1]),
      .e_exc             (e_exc),
      .e_ebreak          (e_ebreak),
      .e_trigger         (e_trig_debug),
      .e_wfi             (e_is_wfi),
      .e_leave           (e_fire || e_trap),
      .machine           (machine),
      .request_held      (request_held),
      .vmem_unclean      (vmem_unclean),
      .vmem_fault        (vmem_fault),
      .access_error      (lsu_debug_error || (vec_error && program_running)),
      .quiet             (pipe_quiet),
      .fetch_started     (fetch_started),
      .debug_mode        (debug_mode),
      .program_running   (program_running),
      .kill              (debug_kill),
      .hold              (debug_hold),
      .trap_enable       (trap_enable),
      .irq_enable        (irq_enable),
      .break_pending     (break_pending),
      .wfi_noop          (wfi_noop),
      .fault_drop        (vmem_fault_drop),
      .trigger_taken     (trigger_taken),
      .mprven            (debug_mprven),
      .mode_write        (mode_write),
      .mode_machine      (mode_machine),
      .boot_block        (boot_block),
      .fetch_start       (fetch_start),
      .fetch_start_debug (fetch_start_debug),
      .fetch_start_pc    (fetch_start_pc),
      .fetch_debug       (fetch_debug)
  );

endmodule
