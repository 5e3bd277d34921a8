// Machine CSRs, traps, interrupts, counters and the event bit.
`include "tri_defs.vh"

module tri_core_csr #(
    parameter         ENABLE_PMP    = 1,
    parameter         ENABLE_VECTOR = 1
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [`TRI_HART_W-1:0] hart_id,
    // legality check for the instruction in decode
    input  wire [ 11:0] check_addr,
    input  wire         check_write,
    output reg          check_illegal,
    // access from execute
    input  wire         access_valid,
    input  wire [ 11:0] access_addr,
    input  wire [  1:0] access_op,
    input  wire         access_write,
    input  wire [ 31:0] access_wdata,
    output reg  [ 31:0] access_rdata,
    // traps and returns
    input  wire         trap_valid,
    input  wire         trap_interrupt,
    input  wire [  4:0] trap_code,
    input  wire [ 31:1] trap_pc,
    input  wire [ 31:0] trap_tval,
    output wire [ 31:0] trap_vector,
    input  wire         mret_valid,
    output wire [ 31:0] mepc,
    input  wire         retire,
    // interrupts, events and WFI
    input  wire         irq_software,
    input  wire         irq_timer,
    input  wire         irq_external,
    input  wire         irq_dma,
    input  wire         buserr_set,
    input  wire         event_pulse,
    input  wire         wfi_done,
    output wire         wfi_wake,
    output wire         event_bit,
    output reg          irq_pending,
    output reg  [  4:0] irq_code,
    // debug mode runs in M mode and a resume restores the mode
    input  wire         debug_mode,
    input  wire         debug_mprven,
    input  wire         mode_write,
    input  wire         mode_machine,
    // state seen by the pipeline
    input  wire [ 63:0] mtime,
    output wire         machine,
    output wire         data_machine,
    output wire         wfi_trapped,
    output wire [ 63:0] pmp_cfg,
    output wire [255:0] pmp_addr,
    // vector context status
    input  wire         vs_dirty,
    output wire         vs_off
);

  // CSR ADDRESSES
  localparam [11:0] CSR_MSTATUS = 12'h300;
  localparam [11:0] CSR_MISA = 12'h301;
  localparam [11:0] CSR_MIE = 12'h304;
  localparam [11:0] CSR_MTVEC = 12'h305;
  localparam [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam [11:0] CSR_MENVCFG = 12'h30A;
  localparam [11:0] CSR_MSTATUSH = 12'h310;
  localparam [11:0] CSR_MENVCFGH = 12'h31A;
  localparam [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam [11:0] CSR_MSCRATCH = 12'h340;
  localparam [11:0] CSR_MEPC = 12'h341;
  localparam [11:0] CSR_MCAUSE = 12'h342;
  localparam [11:0] CSR_MTVAL = 12'h343;
  localparam [11:0] CSR_MIP = 12'h344;
  localparam [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam [11:0] CSR_PMPCFG1 = 12'h3A1;
  localparam [11:0] CSR_MCYCLE = 12'hB00;
  localparam [11:0] CSR_MINSTRET = 12'hB02;
  localparam [11:0] CSR_MCYCLEH = 12'hB80;
  localparam [11:0] CSR_MINSTRETH = 12'hB82;
  localparam [11:0] CSR_CYCLE = 12'hC00;
  localparam [11:0] CSR_TIME = 12'hC01;
  localparam [11:0] CSR_INSTRET = 12'hC02;
  localparam [11:0] CSR_CYCLEH = 12'hC80;
  localparam [11:0] CSR_TIMEH = 12'hC81;
  localparam [11:0] CSR_INSTRETH = 12'hC82;
  localparam [11:0] CSR_MVENDORID = 12'hF11;
  localparam [11:0] CSR_MARCHID = 12'hF12;
  localparam [11:0] CSR_MIMPID = 12'hF13;
  localparam [11:0] CSR_MHARTID = 12'hF14;
  localparam [11:0] CSR_MCONFIGPTR = 12'hF15;

  // CSR OPERATIONS (funct3[1:0])
  localparam [1:0] OP_WRITE = 2'b01;
  localparam [1:0] OP_SET = 2'b10;

  // FIELDS
  localparam integer MSTATUS_MIE = 3;
  localparam integer MSTATUS_MPIE = 7;
  localparam integer MSTATUS_VS = 9;
  localparam integer MSTATUS_MPP = 11;
  localparam integer MSTATUS_MPRV = 17;
  localparam integer MSTATUS_TW = 21;
  localparam integer MSTATUS_SD = 31;
  localparam [1:0] VS_OFF = 2'b00;
  localparam [1:0] VS_DIRTY = 2'b11;
  localparam integer IRQ_MSI = 3;
  localparam integer IRQ_MTI = 7;
  localparam integer IRQ_MEI = 11;
  localparam integer IRQ_BUSERR = `TRI_IRQ_BUSERR_BIT;
  localparam integer IRQ_DMA = `TRI_IRQ_DMA_BIT;
  localparam [31:0] MIE_MASK = (32'd1 << IRQ_MSI) | (32'd1 << IRQ_MTI) | (32'd1 << IRQ_MEI) |
                                (32'd1 << IRQ_BUSERR) | (32'd1 << IRQ_DMA);
  localparam [31:0] MISA_VALUE = 32'h4010_1105;
  localparam integer PMP_REGIONS = 8;

  // STATE
  reg machine_reg;
  reg mie_reg;
  reg mpie_reg;
  reg mpp_machine_reg;
  reg mprv_reg;
  reg tw_reg;
  reg [1:0] vs_reg;
  reg [31:0] mie_enable_reg;
  reg [31:0] mtvec_reg;
  reg [2:0] mcounteren_reg;
  reg [2:0] mcountinhibit_reg;
  reg [31:0] mscratch_reg;
  reg [31:0] mepc_reg;
  reg [31:0] mcause_reg;
  reg [31:0] mtval_reg;
  reg buserr_pending_reg;
  reg [63:0] mcycle_reg;
  reg [63:0] minstret_reg;
  reg event_bit_reg;
  reg [7:0] pmp_cfg_reg[0:PMP_REGIONS-1];
  reg [31:0] pmp_addr_reg[0:PMP_REGIONS-1];

  // Debug mode runs in M mode, and MPRV applies to its data accesses only with dcsr.mprven.
  wire machine_now = machine_reg || debug_mode;
  wire mprv_now = mprv_reg && (!debug_mode || debug_mprven);

  // READ VIEW
  wire [31:0] mstatus_value = (32'd0 | ({31'd0, mie_reg} << MSTATUS_MIE) |
                               ({31'd0, mpie_reg} << MSTATUS_MPIE) |
                               ({30'd0, {2{mpp_machine_reg}}} << MSTATUS_MPP) |
                               ({31'd0, mprv_reg} << MSTATUS_MPRV) |
                               ({31'd0, tw_reg} << MSTATUS_TW) |
                               ({30'd0, vs_reg} << MSTATUS_VS) |
                               ({31'd0, vs_reg == VS_DIRTY} << MSTATUS_SD));
  wire [31:0] mip_value = ({31'd0, irq_software} << IRQ_MSI) | ({31'd0, irq_timer} << IRQ_MTI) |
                          ({31'd0, irq_external} << IRQ_MEI) |
                          ({31'd0, buserr_pending_reg} << IRQ_BUSERR) |
                          ({31'd0, irq_dma} << IRQ_DMA);

  wire [31:0] pmpcfg0_value = {pmp_cfg_reg[3], pmp_cfg_reg[2], pmp_cfg_reg[1], pmp_cfg_reg[0]};
  wire [31:0] pmpcfg1_value = {pmp_cfg_reg[7], pmp_cfg_reg[6], pmp_cfg_reg[5], pmp_cfg_reg[4]};

  function automatic [31:0] read_value(input [11:0] addr);
    begin
      read_value = 32'd0;
      case (addr)
        CSR_MSTATUS: read_value = mstatus_value;
        CSR_MISA: read_value = MISA_VALUE;
        CSR_MIE: read_value = mie_enable_reg;
        CSR_MTVEC: read_value = mtvec_reg;
        CSR_MCOUNTEREN: read_value = {29'd0, mcounteren_reg};
        CSR_MCOUNTINHIBIT: read_value = {29'd0, mcountinhibit_reg};
        CSR_MSCRATCH: read_value = mscratch_reg;
        CSR_MEPC: read_value = mepc_reg;
        CSR_MCAUSE: read_value = mcause_reg;
        CSR_MTVAL: read_value = mtval_reg;
        CSR_MIP: read_value = mip_value;
        CSR_PMPCFG0: read_value = (ENABLE_PMP != 0) ? pmpcfg0_value : 32'd0;
        CSR_PMPCFG1: read_value = (ENABLE_PMP != 0) ? pmpcfg1_value : 32'd0;
        CSR_MCYCLE, CSR_CYCLE: read_value = mcycle_reg[31:0];
        CSR_MCYCLEH, CSR_CYCLEH: read_value = mcycle_reg[63:32];
        CSR_MINSTRET, CSR_INSTRET: read_value = minstret_reg[31:0];
        CSR_MINSTRETH, CSR_INSTRETH: read_value = minstret_reg[63:32];
        CSR_TIME: read_value = mtime[31:0];
        CSR_TIMEH: read_value = mtime[63:32];
        CSR_MHARTID: read_value = {{(32 - `TRI_HART_W) {1'b0}}, hart_id};
        default: begin
          if (addr[11:3] == 9'b0011_1011_0 && ENABLE_PMP != 0) begin
            read_value = pmp_addr_reg[addr[2:0]];
          end
        end
      endcase
    end
  endfunction

  // LEGALITY
  // Unimplemented PMP entries and hardware performance counters exist and read as zero.
  reg known;
  reg counter_gated;

  always @(*) begin
    known = 1'b0;
    counter_gated = 1'b0;
    case (check_addr)
      CSR_MSTATUS, CSR_MISA, CSR_MIE, CSR_MTVEC, CSR_MCOUNTEREN, CSR_MENVCFG, CSR_MSTATUSH,
      CSR_MENVCFGH, CSR_MCOUNTINHIBIT, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIP,
      CSR_MCYCLE, CSR_MINSTRET, CSR_MCYCLEH, CSR_MINSTRETH, CSR_MVENDORID, CSR_MARCHID,
      CSR_MIMPID, CSR_MHARTID, CSR_MCONFIGPTR:
      known = 1'b1;
      default: begin
        if (check_addr[11:4] == 8'h3A) begin
          known = 1'b1;
        end else if (check_addr >= 12'h3B0 && check_addr <= 12'h3EF) begin
          known = 1'b1;
        end else if (check_addr >= 12'h323 && check_addr <= 12'h33F) begin
          known = 1'b1;
        end else if ((check_addr[11:5] == 7'b1011_000 || check_addr[11:5] == 7'b1011_100) &&
                     check_addr[4:0] != 5'd1) begin
          known = 1'b1;
        end else if (check_addr[11:5] == 7'b1100_000 || check_addr[11:5] == 7'b1100_100) begin
          known = 1'b1;
          if (!machine_now) begin
            counter_gated = (check_addr[4:0] > 5'd2) || !mcounteren_reg[check_addr[1:0]];
          end
        end
      end
    endcase
    check_illegal = !known || counter_gated || (!machine_now && check_addr[9:8] != 2'b00) ||
                    (check_write && check_addr[11:10] == 2'b11);
  end

  // WRITE VALUE
  wire [31:0] old_value = read_value(access_addr);

  always @(*) begin
    access_rdata = old_value;
  end

  reg [31:0] new_value;

  always @(*) begin
    case (access_op)
      OP_WRITE: new_value = access_wdata;
      OP_SET:   new_value = old_value | access_wdata;
      default:  new_value = old_value & ~access_wdata;
    endcase
  end

  wire        write_enable = access_valid && access_write;

  // INTERRUPTS
  wire [31:0] enabled_pending = mip_value & mie_enable_reg;
  wire        global_enable = !machine_reg || mie_reg;

  reg  [ 4:0] pending_code;

  always @(*) begin
    pending_code = 5'd0;
    if (enabled_pending[IRQ_MTI]) pending_code = IRQ_MTI[4:0];
    if (enabled_pending[IRQ_MSI]) pending_code = IRQ_MSI[4:0];
    if (enabled_pending[IRQ_MEI]) pending_code = IRQ_MEI[4:0];
    if (enabled_pending[IRQ_DMA]) pending_code = IRQ_DMA[4:0];
    if (enabled_pending[IRQ_BUSERR]) pending_code = IRQ_BUSERR[4:0];
  end

  // The pending flag is registered and recomputed every cycle, so a CSR write or a trap
  // is reflected one cycle later, before the next instruction can reach execute.
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_pending <= 1'b0;
      irq_code    <= 5'd0;
    end else begin
      irq_pending <= (enabled_pending != 32'd0) && global_enable && !trap_valid && !mret_valid &&
                     !write_enable;
      irq_code <= pending_code;
    end
  end

  // WFI AND EVENT BIT
  // A WFI that completes consumes the event. A pulse that arrives while the bit is already
  // being consumed sets it again.
  assign wfi_wake  = (enabled_pending != 32'd0) || event_bit_reg || event_pulse;
  assign event_bit = event_bit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_bit_reg <= 1'b0;
    end else if (wfi_done) begin
      event_bit_reg <= event_bit_reg && event_pulse;
    end else if (event_pulse) begin
      event_bit_reg <= 1'b1;
    end
  end

  // STATUS AND TRAP REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      machine_reg        <= 1'b1;
      mie_reg            <= 1'b0;
      mpie_reg           <= 1'b0;
      mpp_machine_reg    <= 1'b0;
      mprv_reg           <= 1'b0;
      tw_reg             <= 1'b0;
      mie_enable_reg     <= 32'd0;
      mtvec_reg          <= 32'd0;
      mcounteren_reg     <= 3'd0;
      mcountinhibit_reg  <= 3'd0;
      mscratch_reg       <= 32'd0;
      mepc_reg           <= 32'd0;
      mcause_reg         <= 32'd0;
      mtval_reg          <= 32'd0;
      buserr_pending_reg <= 1'b0;
    end else begin
      if (trap_valid) begin
        mepc_reg        <= {trap_pc, 1'b0};
        mcause_reg      <= {trap_interrupt, 26'd0, trap_code};
        mtval_reg       <= trap_tval;
        mpie_reg        <= mie_reg;
        mie_reg         <= 1'b0;
        mpp_machine_reg <= machine_reg;
        machine_reg     <= 1'b1;
      end else if (mode_write) begin
        machine_reg <= mode_machine;
        if (!mode_machine) begin
          mprv_reg <= 1'b0;
        end
      end else if (mret_valid) begin
        machine_reg     <= mpp_machine_reg;
        mie_reg         <= mpie_reg;
        mpie_reg        <= 1'b1;
        mpp_machine_reg <= 1'b0;
        if (!mpp_machine_reg) begin
          mprv_reg <= 1'b0;
        end
      end else if (write_enable) begin
        case (access_addr)
          CSR_MSTATUS: begin
            mie_reg         <= new_value[MSTATUS_MIE];
            mpie_reg        <= new_value[MSTATUS_MPIE];
            mpp_machine_reg <= (new_value[MSTATUS_MPP+:2] == 2'b11);
            mprv_reg        <= new_value[MSTATUS_MPRV];
            tw_reg          <= new_value[MSTATUS_TW];
          end
          CSR_MIE: mie_enable_reg <= new_value & MIE_MASK;
          CSR_MTVEC: mtvec_reg <= {new_value[31:2], 1'b0, new_value[0]};
          CSR_MCOUNTEREN: mcounteren_reg <= new_value[2:0];
          CSR_MCOUNTINHIBIT: mcountinhibit_reg <= {new_value[2], 1'b0, new_value[0]};
          CSR_MSCRATCH: mscratch_reg <= new_value;
          CSR_MEPC: mepc_reg <= {new_value[31:1], 1'b0};
          CSR_MCAUSE: mcause_reg <= new_value;
          CSR_MTVAL: mtval_reg <= new_value;
          default: ;
        endcase
      end

      // Bus error is sticky until software clears it through mip.
      if (buserr_set) begin
        buserr_pending_reg <= 1'b1;
      end else if (write_enable && !trap_valid && access_addr == CSR_MIP) begin
        buserr_pending_reg <= new_value[IRQ_BUSERR];
      end
    end
  end

  // VECTOR CONTEXT STATUS
  // Every vector instruction and vector CSR write marks the state dirty. Without vector units
  // the field reads 0.
  always @(posedge clk) begin
    if (!rst_n) begin
      vs_reg <= VS_OFF;
    end else if (ENABLE_VECTOR == 0) begin
      vs_reg <= VS_OFF;
    end else if (vs_dirty) begin
      vs_reg <= VS_DIRTY;
    end else if (write_enable && !trap_valid && access_addr == CSR_MSTATUS) begin
      vs_reg <= new_value[MSTATUS_VS+:2];
    end
  end

  assign vs_off = (vs_reg == VS_OFF);

  // COUNTERS
  // A CSR write to a counter wins over the increment of the writing instruction.
  always @(posedge clk) begin
    if (!rst_n) begin
      mcycle_reg   <= 64'd0;
      minstret_reg <= 64'd0;
    end else begin
      if (write_enable && !trap_valid && access_addr == CSR_MCYCLE) begin
        mcycle_reg[31:0] <= new_value;
      end else if (write_enable && !trap_valid && access_addr == CSR_MCYCLEH) begin
        mcycle_reg[63:32] <= new_value;
      end else if (!mcountinhibit_reg[0] && !debug_mode) begin
        mcycle_reg <= mcycle_reg + 64'd1;
      end

      if (write_enable && !trap_valid && access_addr == CSR_MINSTRET) begin
        minstret_reg[31:0] <= new_value;
      end else if (write_enable && !trap_valid && access_addr == CSR_MINSTRETH) begin
        minstret_reg[63:32] <= new_value;
      end else if (retire && !mcountinhibit_reg[2]) begin
        minstret_reg <= minstret_reg + 64'd1;
      end
    end
  end

  // PMP REGISTERS
  // A locked entry ignores writes, and so does the address below a locked TOR entry.
  // W without R is reserved and is written as neither.
  localparam [1:0] PMP_TOR = 2'd1;
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < PMP_REGIONS; k = k + 1) begin
        pmp_cfg_reg[k]  <= 8'd0;
        pmp_addr_reg[k] <= 32'd0;
      end
    end else if (write_enable && !trap_valid && ENABLE_PMP != 0) begin
      for (k = 0; k < PMP_REGIONS; k = k + 1) begin
        if (access_addr == (CSR_PMPCFG0 + (k[11:0] >> 2)) && !pmp_cfg_reg[k][7]) begin
          pmp_cfg_reg[k] <= {
            new_value[(k%4)*8+7],
            2'b00,
            new_value[(k%4)*8+3+:2],
            new_value[(k%4)*8+2],
            new_value[(k%4)*8+1] & new_value[(k%4)*8],
            new_value[(k%4)*8]
          };
        end
        if (access_addr == (12'h3B0 + k[11:0]) && !pmp_cfg_reg[k][7] &&
            !((k < PMP_REGIONS - 1) && pmp_cfg_reg[(k+1)%PMP_REGIONS][7] &&
              pmp_cfg_reg[(k+1)%PMP_REGIONS][4:3] == PMP_TOR)) begin
          pmp_addr_reg[k] <= new_value;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < PMP_REGIONS; g = g + 1) begin : g_pmp_out
      assign pmp_cfg[g*8+:8]    = (ENABLE_PMP != 0) ? pmp_cfg_reg[g] : 8'd0;
      assign pmp_addr[g*32+:32] = (ENABLE_PMP != 0) ? pmp_addr_reg[g] : 32'd0;
    end
  endgenerate

  // OUTPUTS
  wire [31:0] vector_base = {mtvec_reg[31:2], 2'b00};

  assign trap_vector  = (trap_interrupt && mtvec_reg[0]) ?
                        (vector_base + {25'd0, trap_code, 2'b00}) : vector_base;
  assign mepc = mepc_reg;
  assign machine = machine_now;
  assign data_machine = mprv_now ? mpp_machine_reg : machine_now;
  assign wfi_trapped = !machine_now && tw_reg;

endmodule
