// Trigger CSRs and the address match of the four mcontrol6 triggers of one hart.
`include "tri_defs.vh"

module tri_core_trig (
    input  wire                         clk,
    input  wire                         rst_n,
    // CSR number of the instruction in decode
    input  wire [                 11:0] check_addr,
    output wire                         check_hit,
    // CSR access from execute
    input  wire                         access_valid,
    input  wire [                 11:0] access_addr,
    input  wire [                  1:0] access_op,
    input  wire                         access_write,
    input  wire [                 31:0] access_wdata,
    output reg  [                 31:0] access_rdata,
    // hart state
    input  wire                         debug_mode,
    input  wire                         machine,
    input  wire                         trap_to_machine,
    input  wire                         mret,
    // instruction in decode
    input  wire [                 31:0] exec_addr,
    input  wire [                 31:0] data_addr,
    input  wire                         data_load,
    input  wire                         data_store,
    output wire                         match_valid,
    output wire                         match_action,
    output wire                         match_exec,
    output wire [`TRI_NUM_TRIGGERS-1:0] match_hit,
    // match acted on in execute
    input  wire                         hit_valid,
    input  wire [`TRI_NUM_TRIGGERS-1:0] hit_set
);

  localparam integer TRIGGERS = `TRI_NUM_TRIGGERS;
  localparam integer PAIRS = TRIGGERS / 2;
  localparam integer SELECT_W = $clog2(TRIGGERS);

  // CSR OPERATIONS (funct3[1:0])
  localparam [1:0] OP_WRITE = 2'b01;
  localparam [1:0] OP_SET = 2'b10;

  // TDATA1 FIELDS (mcontrol6)
  localparam integer TDATA1_TYPE = 28;
  localparam integer TDATA1_DMODE = 27;
  localparam integer TDATA1_HIT0 = 22;
  localparam integer TDATA1_ACTION = 12;
  localparam integer TDATA1_CHAIN = 11;
  localparam integer TDATA1_MATCH = 7;
  localparam integer TDATA1_M = 6;
  localparam integer TDATA1_U = 3;
  localparam integer TDATA1_EXECUTE = 2;
  localparam integer TDATA1_STORE = 1;
  localparam integer TDATA1_LOAD = 0;
  localparam [3:0] TYPE_MCONTROL6 = 4'd6;
  localparam [3:0] TYPE_DISABLED = 4'd15;
  localparam [3:0] ACTION_DEBUG_MODE = 4'd1;
  localparam [3:0] MATCH_LAST = 4'd3;

  // MATCH TYPES
  localparam [1:0] MATCH_EQUAL = 2'd0;
  localparam [1:0] MATCH_NAPOT = 2'd1;
  localparam [1:0] MATCH_GREATER_EQUAL = 2'd2;

  // OTHER CSRS
  localparam [31:0] TINFO_VALUE = 32'h0100_8040;
  localparam integer TCONTROL_MTE = 3;
  localparam integer TCONTROL_MPTE = 7;

  // STATE
  reg  [  SELECT_W-1:0] tselect_reg;
  reg                   mte_reg;
  reg                   mpte_reg;
  reg  [  TRIGGERS-1:0] enabled_reg;  // type 6, otherwise type 15
  reg  [  TRIGGERS-1:0] dmode_reg;
  reg  [  TRIGGERS-1:0] hit_reg;
  reg  [  TRIGGERS-1:0] action_reg;  // 1 enters debug mode
  reg  [  TRIGGERS-1:0] chain_reg;  // odd triggers hold 0
  reg  [2*TRIGGERS-1:0] match_type_reg;
  reg  [  TRIGGERS-1:0] machine_enable_reg;
  reg  [  TRIGGERS-1:0] user_enable_reg;
  reg  [  TRIGGERS-1:0] execute_reg;
  reg  [  TRIGGERS-1:0] store_reg;
  reg  [  TRIGGERS-1:0] load_reg;
  reg  [          31:0] tdata2_reg       [0:TRIGGERS-1];

  // READ VIEW
  wire [          31:0] tdata1_view      [0:TRIGGERS-1];

  genvar g;
  generate
    for (g = 0; g < TRIGGERS; g = g + 1) begin : g_view
      assign tdata1_view[g] = {
        enabled_reg[g] ? TYPE_MCONTROL6 : TYPE_DISABLED,
        dmode_reg[g],
        4'd0,
        hit_reg[g],
        9'd0,
        action_reg[g],
        chain_reg[g],
        2'd0,
        match_type_reg[2*g+:2],
        machine_enable_reg[g],
        2'd0,
        user_enable_reg[g],
        execute_reg[g],
        store_reg[g],
        load_reg[g]
      };
    end
  endgenerate

  wire [31:0] selected_tdata1 = tdata1_view[tselect_reg];
  wire [31:0] selected_tdata2 = tdata2_reg[tselect_reg];
  wire [31:0] tcontrol_value = ({31'd0, mpte_reg} << TCONTROL_MPTE) |
                               ({31'd0, mte_reg} << TCONTROL_MTE);

  always @(*) begin
    case (access_addr)
      `TRI_CSR_TSELECT: access_rdata = {{(32 - SELECT_W) {1'b0}}, tselect_reg};
      `TRI_CSR_TDATA1: access_rdata = selected_tdata1;
      `TRI_CSR_TDATA2: access_rdata = selected_tdata2;
      `TRI_CSR_TINFO: access_rdata = TINFO_VALUE;
      `TRI_CSR_TCONTROL: access_rdata = tcontrol_value;
      default: access_rdata = 32'd0;
    endcase
  end

  assign check_hit = (check_addr >= `TRI_CSR_TSELECT) && (check_addr <= `TRI_CSR_TCONTROL);

  // WRITE VALUE
  reg [31:0] new_value;

  always @(*) begin
    case (access_op)
      OP_WRITE: new_value = access_wdata;
      OP_SET:   new_value = access_rdata | access_wdata;
      default:  new_value = access_rdata & ~access_wdata;
    endcase
  end

  // A trap in the cycle of the access cancels the write, as in tri_core_csr.
  wire write_enable = access_valid && access_write && !trap_to_machine;
  wire tdata_writable = !dmode_reg[tselect_reg] || debug_mode;
  wire tdata1_write = write_enable && access_addr == `TRI_CSR_TDATA1 && tdata_writable;
  wire tdata2_write = write_enable && access_addr == `TRI_CSR_TDATA2 && tdata_writable;

  // Only debug mode writes dmode. Any type but 6 disables the trigger and clears its fields.
  wire written_dmode = debug_mode && new_value[TDATA1_DMODE];
  wire written_enabled = (new_value[TDATA1_TYPE+:4] == TYPE_MCONTROL6);
  wire written_action = written_enabled &&
                        (new_value[TDATA1_ACTION+:4] == ACTION_DEBUG_MODE);
  wire [1:0] written_match_type = (written_enabled && new_value[TDATA1_MATCH+:4] <= MATCH_LAST) ?
                                  new_value[TDATA1_MATCH+:2] : MATCH_EQUAL;

  // TRIGGER REGISTERS
  reg [TRIGGERS-1:0] enabled_next;
  reg [TRIGGERS-1:0] dmode_next;
  reg [TRIGGERS-1:0] hit_next;
  reg [TRIGGERS-1:0] action_next;
  reg [TRIGGERS-1:0] chain_next;
  reg [2*TRIGGERS-1:0] match_type_next;
  reg [TRIGGERS-1:0] machine_enable_next;
  reg [TRIGGERS-1:0] user_enable_next;
  reg [TRIGGERS-1:0] execute_next;
  reg [TRIGGERS-1:0] store_next;
  reg [TRIGGERS-1:0] load_next;
  integer t;

  // A trigger whose successor has dmode 1 keeps chain only if it gets dmode 1 itself, so a
  // trigger that M mode can write never holds back a debugger's trigger.
  always @(*) begin
    enabled_next        = enabled_reg;
    dmode_next          = dmode_reg;
    hit_next            = hit_reg;
    action_next         = action_reg;
    chain_next          = chain_reg;
    match_type_next     = match_type_reg;
    machine_enable_next = machine_enable_reg;
    user_enable_next    = user_enable_reg;
    execute_next        = execute_reg;
    store_next          = store_reg;
    load_next           = load_reg;
    for (t = 0; t < TRIGGERS; t = t + 1) begin
      if (tdata1_write && tselect_reg == t[SELECT_W-1:0]) begin
        enabled_next[t]          = written_enabled;
        dmode_next[t]            = written_dmode;
        hit_next[t]              = written_enabled && new_value[TDATA1_HIT0];
        action_next[t]           = written_action;
        chain_next[t]            = written_enabled && new_value[TDATA1_CHAIN] && (t % 2 == 0) &&
                                   !(dmode_reg[t|1] && !written_dmode);
        match_type_next[2*t+:2]  = written_match_type;
        machine_enable_next[t]   = written_enabled && new_value[TDATA1_M];
        user_enable_next[t]      = written_enabled && new_value[TDATA1_U];
        execute_next[t]          = written_enabled && new_value[TDATA1_EXECUTE];
        store_next[t]            = written_enabled && new_value[TDATA1_STORE];
        load_next[t]             = written_enabled && new_value[TDATA1_LOAD];
      end
      if (hit_valid && hit_set[t] && enabled_reg[t]) begin
        hit_next[t] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enabled_reg        <= {TRIGGERS{1'b0}};
      dmode_reg          <= {TRIGGERS{1'b0}};
      hit_reg            <= {TRIGGERS{1'b0}};
      action_reg         <= {TRIGGERS{1'b0}};
      chain_reg          <= {TRIGGERS{1'b0}};
      match_type_reg     <= {2 * TRIGGERS{1'b0}};
      machine_enable_reg <= {TRIGGERS{1'b0}};
      user_enable_reg    <= {TRIGGERS{1'b0}};
      execute_reg        <= {TRIGGERS{1'b0}};
      store_reg          <= {TRIGGERS{1'b0}};
      load_reg           <= {TRIGGERS{1'b0}};
    end else begin
      enabled_reg        <= enabled_next;
      dmode_reg          <= dmode_next;
      hit_reg            <= hit_next;
      action_reg         <= action_next;
      chain_reg          <= chain_next;
      match_type_reg     <= match_type_next;
      machine_enable_reg <= machine_enable_next;
      user_enable_reg    <= user_enable_next;
      execute_reg        <= execute_next;
      store_reg          <= store_next;
      load_reg           <= load_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < TRIGGERS; t = t + 1) begin
        tdata2_reg[t] <= 32'd0;
      end
    end else if (tdata2_write) begin
      tdata2_reg[tselect_reg] <= new_value;
    end
  end

  // TSELECT AND TCONTROL
  // A trap saves mte in mpte and clears it, so an action-0 trigger cannot fire again inside
  // its own M-mode handler. mret restores it.
  always @(posedge clk) begin
    if (!rst_n) begin
      tselect_reg <= {SELECT_W{1'b0}};
      mte_reg     <= 1'b0;
      mpte_reg    <= 1'b0;
    end else begin
      if (write_enable && access_addr == `TRI_CSR_TSELECT && new_value < TRIGGERS) begin
        tselect_reg <= new_value[SELECT_W-1:0];
      end

      if (trap_to_machine) begin
        mpte_reg <= mte_reg;
        mte_reg  <= 1'b0;
      end else if (mret) begin
        mte_reg <= mpte_reg;
      end else if (write_enable && access_addr == `TRI_CSR_TCONTROL) begin
        mpte_reg <= new_value[TCONTROL_MPTE];
        mte_reg  <= new_value[TCONTROL_MTE];
      end
    end
  end

  // ADDRESS COMPARE
  // Per trigger one compare set on the PC and one on the data address. The NAPOT span is
  // the trailing ones of tdata2 and the bit above them, taken from registers only.
  wire [TRIGGERS-1:0] exec_match;
  wire [TRIGGERS-1:0] load_match;
  wire [TRIGGERS-1:0] store_match;
  wire [TRIGGERS-1:0] allowed;

  generate
    for (g = 0; g < TRIGGERS; g = g + 1) begin : g_compare
      wire [31:0] napot_span = tdata2_reg[g] ^ (tdata2_reg[g] + 32'd1);
      wire [ 1:0] match_type = match_type_reg[2*g+:2];

      wire        exec_equal = (exec_addr == tdata2_reg[g]);
      wire        exec_napot = (((exec_addr ^ tdata2_reg[g]) & ~napot_span) == 32'd0);
      wire        exec_above = (exec_addr >= tdata2_reg[g]);
      wire        data_equal = (data_addr == tdata2_reg[g]);
      wire        data_napot = (((data_addr ^ tdata2_reg[g]) & ~napot_span) == 32'd0);
      wire        data_above = (data_addr >= tdata2_reg[g]);

      reg         exec_compare;
      reg         data_compare;

      always @(*) begin
        case (match_type)
          MATCH_EQUAL: begin
            exec_compare = exec_equal;
            data_compare = data_equal;
          end
          MATCH_NAPOT: begin
            exec_compare = exec_napot;
            data_compare = data_napot;
          end
          MATCH_GREATER_EQUAL: begin
            exec_compare = exec_above;
            data_compare = data_above;
          end
          default: begin
            exec_compare = !exec_above;
            data_compare = !data_above;
          end
        endcase
      end

      wire mode_enabled = machine ? machine_enable_reg[g] : user_enable_reg[g];

      assign exec_match[g]  = execute_reg[g] && mode_enabled && exec_compare;
      assign load_match[g]  = load_reg[g] && data_load && mode_enabled && data_compare;
      assign store_match[g] = store_reg[g] && data_store && mode_enabled && data_compare;

      // Action 0 in M mode waits for tcontrol.mte
      assign allowed[g] = !debug_mode && (action_reg[g] || !machine || mte_reg);
    end
  endgenerate

  // CHAINS
  // A chain is reported at its second trigger and takes that trigger's action. Both
  // triggers must match the same kind of access.
  wire [TRIGGERS-1:0] exec_fire;
  wire [TRIGGERS-1:0] data_fire;
  wire [TRIGGERS-1:0] data_match = load_match | store_match;

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_chain
      wire chained = chain_reg[2*g];
      wire chain_exec = exec_match[2*g] && exec_match[2*g+1];
      wire chain_data = (load_match[2*g] && load_match[2*g+1]) ||
                        (store_match[2*g] && store_match[2*g+1]);

      assign exec_fire[2*g]   = !chained && exec_match[2*g] && allowed[2*g];
      assign data_fire[2*g]   = !chained && data_match[2*g] && allowed[2*g];
      assign exec_fire[2*g+1] = (chained ? chain_exec : exec_match[2*g+1]) && allowed[2*g+1];
      assign data_fire[2*g+1] = (chained ? chain_data : data_match[2*g+1]) && allowed[2*g+1];
    end
  endgenerate

  // PRIORITY
  // An execute match wins over data matches, then the lowest trigger.
  wire                exec_any = |exec_fire;
  wire [TRIGGERS-1:0] fire = exec_any ? exec_fire : data_fire;
  wire [TRIGGERS-1:0] winner = fire & (~fire + {{(TRIGGERS - 1) {1'b0}}, 1'b1});

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_hit
      assign match_hit[2*g]   = winner[2*g] || (winner[2*g+1] && chain_reg[2*g]);
      assign match_hit[2*g+1] = winner[2*g+1];
    end
  endgenerate

  assign match_valid  = |fire;
  assign match_exec   = exec_any;
  assign match_action = |(winner & action_reg);

endmodule
