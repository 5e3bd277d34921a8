// Trigger unit test: CSR fields, WARL values, dmode, tcontrol and the match against a model.
module tb_trig;

  localparam int Triggers = 4;
  localparam int RandomCycles = 200000;
  localparam int Watchdog = 400000;

  localparam logic [11:0] CsrTselect = 12'h7A0;
  localparam logic [11:0] CsrTdata1 = 12'h7A1;
  localparam logic [11:0] CsrTdata2 = 12'h7A2;
  localparam logic [11:0] CsrTdata3 = 12'h7A3;
  localparam logic [11:0] CsrTinfo = 12'h7A4;
  localparam logic [11:0] CsrTcontrol = 12'h7A5;

  localparam logic [1:0] OpWrite = 2'd1;
  localparam logic [1:0] OpSet = 2'd2;
  localparam logic [1:0] OpClear = 2'd3;

  localparam logic [31:0] Disabled = 32'hF000_0000;
  localparam logic [31:0] Tinfo = 32'h0100_8040;

  // tdata1 values of type 6 (mcontrol6)
  localparam logic [31:0] Type6 = 32'h6000_0000;
  localparam logic [31:0] Dmode = 32'h0800_0000;
  localparam logic [31:0] Hit0 = 32'h0040_0000;
  localparam logic [31:0] ActionDebug = 32'h0000_1000;
  localparam logic [31:0] Chain = 32'h0000_0800;
  localparam logic [31:0] MatchEqual = 32'h0000_0000;
  localparam logic [31:0] MatchNapot = 32'h0000_0080;
  localparam logic [31:0] MatchGe = 32'h0000_0100;
  localparam logic [31:0] MatchLt = 32'h0000_0180;
  localparam logic [31:0] ModeM = 32'h0000_0040;
  localparam logic [31:0] ModeU = 32'h0000_0008;
  localparam logic [31:0] Execute = 32'h0000_0004;
  localparam logic [31:0] Store = 32'h0000_0002;
  localparam logic [31:0] Load = 32'h0000_0001;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [11:0] check_addr;
  logic check_hit;
  logic access_valid;
  logic [11:0] access_addr;
  logic [1:0] access_op;
  logic access_write;
  logic [31:0] access_wdata;
  logic [31:0] access_rdata;
  logic debug_mode;
  logic machine;
  logic trap_to_machine;
  logic mret;
  logic [31:0] exec_addr;
  logic [31:0] data_addr;
  logic data_load;
  logic data_store;
  logic match_valid;
  logic match_action;
  logic match_exec;
  logic [Triggers-1:0] match_hit;
  logic hit_valid;
  logic [Triggers-1:0] hit_set;

  tri_core_trig u_trig (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_addr     (check_addr),
      .check_hit      (check_hit),
      .access_valid   (access_valid),
      .access_addr    (access_addr),
      .access_op      (access_op),
      .access_write   (access_write),
      .access_wdata   (access_wdata),
      .access_rdata   (access_rdata),
      .debug_mode     (debug_mode),
      .machine        (machine),
      .trap_to_machine(trap_to_machine),
      .mret           (mret),
      .exec_addr      (exec_addr),
      .data_addr      (data_addr),
      .data_load      (data_load),
      .data_store     (data_store),
      .match_valid    (match_valid),
      .match_action   (match_action),
      .match_exec     (match_exec),
      .match_hit      (match_hit),
      .hit_valid      (hit_valid),
      .hit_set        (hit_set)
  );

  always #5 clk = ~clk;

  // REFERENCE MODEL
  typedef struct {
    bit enabled;
    bit dmode;
    bit hit;
    bit action;
    bit chain;
    bit [1:0] match_type;
    bit m;
    bit u;
    bit execute;
    bit store;
    bit load;
    bit [31:0] tdata2;
  } trigger_t;

  typedef struct {
    bit valid;
    bit action;
    bit exec;
    bit [Triggers-1:0] hit;
  } match_t;

  trigger_t model[Triggers];
  bit [1:0] model_tselect;
  bit model_mte;
  bit model_mpte;

  // CHECKS
  int passed = 0;
  int failed = 0;
  int shown = 0;
  int case_failures = 0;
  string case_name = "reset";

  int coverage_match[2][2];  // exec, action
  int coverage_chain = 0;
  int coverage_refused = 0;

  // TEST SEQUENCES
  // The model, the checks and the steps are methods of a class, so that Verilator compiles
  // each of them once. As module tasks they would be inlined into every call.
  class trig_tests;

    function automatic void model_reset();
      for (int i = 0; i < Triggers; i++) begin
        model[i] = '{default: 0};
      end
      model_tselect = 0;
      model_mte = 0;
      model_mpte = 0;
    endfunction

    function automatic logic [31:0] model_tdata1(int i);
      logic [31:0] value;
      if (!model[i].enabled) return Disabled | (model[i].dmode ? Dmode : 0);
      value = Type6;
      if (model[i].dmode) value |= Dmode;
      if (model[i].hit) value |= Hit0;
      if (model[i].action) value |= ActionDebug;
      if (model[i].chain) value |= Chain;
      value |= 32'(model[i].match_type) << 7;
      if (model[i].m) value |= ModeM;
      if (model[i].u) value |= ModeU;
      if (model[i].execute) value |= Execute;
      if (model[i].store) value |= Store;
      if (model[i].load) value |= Load;
      return value;
    endfunction

    function automatic bit model_names(logic [11:0] addr);
      return addr >= CsrTselect && addr <= CsrTcontrol;
    endfunction

    function automatic logic [31:0] model_read(logic [11:0] addr);
      case (addr)
        CsrTselect: return 32'(model_tselect);
        CsrTdata1: return model_tdata1(model_tselect);
        CsrTdata2: return model[model_tselect].tdata2;
        CsrTinfo: return Tinfo;
        CsrTcontrol: return {24'd0, model_mpte, 3'd0, model_mte, 3'd0};
        default: return 32'd0;
      endcase
    endfunction

    // tdata1 write of the interface table: type 6 or disabled, action 0 or 1, match 0 to 3,
    // chain only in triggers 0 and 2 and never into a successor with dmode 1.
    function automatic void model_write_tdata1(int i, logic [31:0] value, bit in_debug);
      bit new_dmode;
      logic [31:0] tdata2;
      new_dmode = in_debug ? value[27] : 1'b0;
      tdata2 = model[i].tdata2;
      model[i] = '{default: 0};
      model[i].tdata2 = tdata2;
      model[i].dmode = new_dmode;
      if (value[31:28] != 4'd6) return;
      model[i].enabled = 1;
      model[i].hit = value[22];
      model[i].action = (value[15:12] == 4'd1);
      model[i].chain = value[11] && (i % 2 == 0) && !(model[i+1].dmode && !new_dmode);
      model[i].match_type = (value[10:7] <= 4'd3) ? value[8:7] : 2'd0;
      model[i].m = value[6];
      model[i].u = value[3];
      model[i].execute = value[2];
      model[i].store = value[1];
      model[i].load = value[0];
    endfunction

    // NAPOT: tdata2's trailing ones and the bit above them are left out of the compare
    function automatic bit napot_covers(logic [31:0] addr, logic [31:0] base);
      int ones;
      logic [63:0] ignored;
      ones = 0;
      while (ones < 32 && base[ones]) ones++;
      ignored = (64'd1 << (ones + 1)) - 1;
      return ((addr ^ base) & ~ignored[31:0]) == 32'd0;
    endfunction

    function automatic bit compare(int i, logic [31:0] addr);
      case (model[i].match_type)
        2'd0: return addr == model[i].tdata2;
        2'd1: return napot_covers(addr, model[i].tdata2);
        2'd2: return addr >= model[i].tdata2;
        default: return addr < model[i].tdata2;
      endcase
    endfunction

    // kind 0 execute, 1 load, 2 store
    function automatic bit single_match(int i, int kind);
      bit mode;
      if (!model[i].enabled) return 0;
      case (kind)
        0: begin
          mode = machine ? model[i].m : model[i].u;
          return model[i].execute && mode && compare(i, exec_addr);
        end
        1: begin
          mode = machine ? model[i].m : model[i].u;
          return model[i].load && data_load && mode && compare(i, data_addr);
        end
        default: begin
          mode = machine ? model[i].m : model[i].u;
          return model[i].store && data_store && mode && compare(i, data_addr);
        end
      endcase
    endfunction

    function automatic bit may_fire(bit action);
      return action || !machine || model_mte;
    endfunction

    function automatic match_t model_match();
      match_t result;
      result = '{default: 0};
      if (debug_mode) return result;
      // Execute candidates first, then data, each in trigger order
      for (int pass = 0; pass < 2; pass++) begin
        for (int i = 0; i < Triggers; i++) begin
          bit fires;
          bit action;
          bit [Triggers-1:0] names;
          if (i % 2 == 1 && model[i-1].chain) continue;
          if (model[i].chain) begin
            bit both_load;
            bit both_store;
            both_load  = single_match(i, 1) && single_match(i + 1, 1);
            both_store = single_match(i, 2) && single_match(i + 1, 2);
            if (pass == 0) fires = single_match(i, 0) && single_match(i + 1, 0);
            else fires = both_load || both_store;
            action = model[i+1].action;
            names = Triggers'(3) << i;
          end else begin
            if (pass == 0) fires = single_match(i, 0);
            else fires = single_match(i, 1) || single_match(i, 2);
            action = model[i].action;
            names = Triggers'(1) << i;
          end
          if (fires && may_fire(action)) begin
            result.valid = 1;
            result.action = action;
            result.exec = (pass == 0);
            result.hit = names;
            return result;
          end
        end
      end
      return result;
    endfunction

    // Clock edge: the access, tcontrol and hit bits of the cycle
    function automatic void model_clock();
      logic [31:0] old_value;
      logic [31:0] new_value;
      bit write;
      bit [Triggers-1:0] enabled_before;
      for (int i = 0; i < Triggers; i++) enabled_before[i] = model[i].enabled;
      write = access_valid && access_write && !trap_to_machine;
      old_value = model_read(access_addr);
      case (access_op)
        OpWrite: new_value = access_wdata;
        OpSet: new_value = old_value | access_wdata;
        default: new_value = old_value & ~access_wdata;
      endcase
      if (trap_to_machine) begin
        model_mpte = model_mte;
        model_mte = 0;
      end else if (mret) begin
        model_mte = model_mpte;
      end
      if (write) begin
        case (access_addr)
          CsrTselect: if (new_value < Triggers) model_tselect = new_value[1:0];
          CsrTdata1:
          if (!model[model_tselect].dmode || debug_mode)
            model_write_tdata1(model_tselect, new_value, debug_mode);
          CsrTdata2:
          if (!model[model_tselect].dmode || debug_mode) model[model_tselect].tdata2 = new_value;
          CsrTcontrol:
          if (!trap_to_machine && !mret) begin
            model_mpte = new_value[7];
            model_mte  = new_value[3];
          end
          default: ;
        endcase
      end
      if (hit_valid)
        for (int i = 0; i < Triggers; i++) if (hit_set[i] && enabled_before[i]) model[i].hit = 1;
    endfunction


    function automatic void fail(string text);
      failed++;
      case_failures++;
      if (shown < 30) begin
        shown++;
        $display("%0t %s: %s", $time, case_name, text);
      end
    endfunction

    // Outputs of the current inputs against the model
    function automatic void compare_outputs();
      match_t expected;
      match_t got;
      logic [31:0] value;
      bit ok;
      ok = 1;
      if (check_hit !== model_names(check_addr)) begin
        ok = 0;
        fail($sformatf("check_hit %b for %h", check_hit, check_addr));
      end
      value = model_read(access_addr);
      if (model_names(access_addr) && access_rdata !== value) begin
        ok = 0;
        fail($sformatf("rdata of %h is %h, expected %h", access_addr, access_rdata, value));
      end
      expected = model_match();
      got = '{valid: match_valid, action: match_action, exec: match_exec, hit: match_hit};
      if (match_valid !== expected.valid ||
          (expected.valid && (match_action !== expected.action || match_exec !== expected.exec ||
                              match_hit !== expected.hit))) begin
        ok = 0;
        fail($sformatf("match %p, expected %p", got, expected));
        fail($sformatf(
             "at pc %h data %h load %b store %b", exec_addr, data_addr, data_load, data_store));
      end
      if (ok) passed++;
    endfunction

    task automatic idle_inputs();
      check_addr = 12'h000;
      access_valid = 0;
      access_addr = 12'h000;
      access_op = OpWrite;
      access_write = 0;
      access_wdata = 0;
      trap_to_machine = 0;
      mret = 0;
      exec_addr = 32'h8000_0000;
      data_addr = 32'h1000_0000;
      data_load = 0;
      data_store = 0;
      hit_valid = 0;
      hit_set = 0;
    endtask

    // One cycle with the inputs set by the caller: compare, then clock the model
    task automatic cycle();
      #1;
      compare_outputs();
      @(posedge clk);
      model_clock();
      @(negedge clk);
    endtask

    // DIRECTED STEPS
    task automatic csr(logic [1:0] op, logic [11:0] addr, logic [31:0] wdata, bit write = 1);
      idle_inputs();
      access_valid = 1;
      access_addr = addr;
      access_op = op;
      access_write = write;
      access_wdata = wdata;
      cycle();
      idle_inputs();
    endtask

    task automatic expect_read(logic [11:0] addr, logic [31:0] value);
      idle_inputs();
      access_addr = addr;
      check_addr = addr;
      #1;
      if (access_rdata !== value)
        fail($sformatf("read %h gives %h, expected %h", addr, access_rdata, value));
      if (!check_hit) fail($sformatf("check_hit 0 for %h", addr));
      cycle();
    endtask

    task automatic arm(int index, logic [31:0] tdata1, logic [31:0] tdata2);
      csr(OpWrite, CsrTselect, index);
      csr(OpWrite, CsrTdata2, tdata2);
      csr(OpWrite, CsrTdata1, tdata1);
    endtask

    task automatic clear_all();
      bit saved;
      saved = debug_mode;
      debug_mode = 1;
      for (int i = 0; i < Triggers; i++) arm(i, 32'd0, 32'd0);
      csr(OpWrite, CsrTselect, 0);
      csr(OpWrite, CsrTcontrol, 0);
      debug_mode = saved;
    endtask

    // Expected match of one probe, also checked against the model by cycle()
    task automatic expect_match(logic [31:0] pc, logic [31:0] address, bit load, bit store, bit valid,
                                bit action = 0, bit exec = 0, logic [Triggers-1:0] hit = 0);
      match_t expected;
      match_t got;
      idle_inputs();
      exec_addr = pc;
      data_addr = address;
      data_load = load;
      data_store = store;
      expected = '{valid: valid, action: action, exec: exec, hit: hit};
      #1;
      got = '{valid: match_valid, action: match_action, exec: match_exec, hit: match_hit};
      if (got.valid !== valid || (valid && got !== expected))
        fail($sformatf("pc %h data %h: match %p, expected %p", pc, address, got, expected));
      cycle();
    endtask

    task automatic begin_case(string name);
      case_name = name;
      case_failures = 0;
    endtask

    task automatic end_case();
      $display("CASE %s: %s", case_name, case_failures == 0 ? "PASS" : "FAIL");
    endtask

    task automatic run_directed();
      begin_case("reset_values");
      for (int i = 0; i < Triggers; i++) begin
        csr(OpWrite, CsrTselect, i);
        expect_read(CsrTselect, i);
        expect_read(CsrTdata1, Disabled);
        expect_read(CsrTdata2, 0);
        expect_read(CsrTdata3, 0);
        expect_read(CsrTinfo, Tinfo);
      end
      csr(OpWrite, CsrTselect, 0);
      expect_read(CsrTcontrol, 0);
      end_case();

      begin_case("check_hit");
      for (int a = 'h79E; a <= 'h7A7; a++) begin
        idle_inputs();
        check_addr = 12'(a);
        #1;
        if (check_hit !== (a >= 'h7A0 && a <= 'h7A5)) fail($sformatf("check_hit for %h", a));
        cycle();
      end
      end_case();

      begin_case("tselect_range");
      csr(OpWrite, CsrTselect, 2);
      csr(OpWrite, CsrTselect, 4);
      expect_read(CsrTselect, 2);
      csr(OpWrite, CsrTselect, 32'hFFFF_FFFF);
      expect_read(CsrTselect, 2);
      csr(OpWrite, CsrTselect, 32'h0000_0103);
      expect_read(CsrTselect, 2);
      csr(OpWrite, CsrTselect, 3);
      expect_read(CsrTselect, 3);
      csr(OpSet, CsrTselect, 4);
      expect_read(CsrTselect, 3);
      csr(OpClear, CsrTselect, 1);
      expect_read(CsrTselect, 2);
      end_case();

      begin_case("warl_tdata1");
      debug_mode = 0;
      machine = 1;
      csr(OpWrite, CsrTselect, 0);
      csr(OpWrite, CsrTdata1, 32'h6FFF_FFFF);
      expect_read(CsrTdata1, 32'h6040_084F);
      csr(OpWrite, CsrTdata1, Type6 | 32'h0000_2000 | 32'h0000_0200 | ModeM | Execute);
      expect_read(CsrTdata1, Type6 | ModeM | Execute);
      csr(OpWrite, CsrTdata1, Type6 | ActionDebug | MatchLt | ModeU | Store);
      expect_read(CsrTdata1, Type6 | ActionDebug | MatchLt | ModeU | Store);
      csr(OpWrite, CsrTdata1, Type6 | Dmode | ModeM | Load);
      expect_read(CsrTdata1, Type6 | ModeM | Load);
      csr(OpWrite, CsrTdata1, 32'h0000_0044);
      expect_read(CsrTdata1, Disabled);
      csr(OpWrite, CsrTdata1, 32'h2000_0044);
      expect_read(CsrTdata1, Disabled);
      csr(OpWrite, CsrTdata1, 32'hF7FF_FFFF);
      expect_read(CsrTdata1, Disabled);
      csr(OpWrite, CsrTselect, 1);
      csr(OpWrite, CsrTdata1, 32'h6FFF_FFFF);
      expect_read(CsrTdata1, 32'h6040_004F);
      csr(OpWrite, CsrTselect, 3);
      csr(OpWrite, CsrTdata1, Type6 | Chain | ModeM | Execute);
      expect_read(CsrTdata1, Type6 | ModeM | Execute);
      csr(OpWrite, CsrTselect, 2);
      csr(OpWrite, CsrTdata1, Type6 | Chain | ModeM | Execute);
      expect_read(CsrTdata1, Type6 | Chain | ModeM | Execute);
      csr(OpClear, CsrTdata1, Chain | Execute);
      expect_read(CsrTdata1, Type6 | ModeM);
      csr(OpSet, CsrTdata1, MatchNapot | Load);
      expect_read(CsrTdata1, Type6 | MatchNapot | ModeM | Load);
      csr(OpSet, CsrTdata1, Hit0, 0);
      expect_read(CsrTdata1, Type6 | MatchNapot | ModeM | Load);
      debug_mode = 1;
      csr(OpWrite, CsrTdata1, 32'h6FFF_FFFF);
      expect_read(CsrTdata1, 32'h6840_084F);
      csr(OpWrite, CsrTdata1, 32'h0800_0000);
      expect_read(CsrTdata1, Disabled | Dmode);
      csr(OpWrite, CsrTdata1, 32'h0000_0000);
      expect_read(CsrTdata1, Disabled);
      debug_mode = 0;
      clear_all();
      end_case();

      begin_case("tdata_registers");
      csr(OpWrite, CsrTselect, 1);
      csr(OpWrite, CsrTdata2, 32'h1234_5678);
      expect_read(CsrTdata2, 32'h1234_5678);
      csr(OpSet, CsrTdata2, 32'h8000_0001);
      expect_read(CsrTdata2, 32'h9234_5679);
      csr(OpClear, CsrTdata2, 32'h0000_0078);
      expect_read(CsrTdata2, 32'h9234_5601);
      csr(OpWrite, CsrTdata2, 32'hFFFF_FFFF, 0);
      expect_read(CsrTdata2, 32'h9234_5601);
      csr(OpWrite, CsrTdata3, 32'hFFFF_FFFF);
      expect_read(CsrTdata3, 0);
      csr(OpWrite, CsrTinfo, 32'h0);
      expect_read(CsrTinfo, Tinfo);
      csr(OpWrite, CsrTselect, 0);
      expect_read(CsrTdata2, 0);
      clear_all();
      end_case();

      begin_case("dmode");
      debug_mode = 1;
      arm(1, Type6 | Dmode | ActionDebug | ModeM | Execute, 32'h8000_0100);
      expect_read(CsrTdata1, Type6 | Dmode | ActionDebug | ModeM | Execute);
      debug_mode = 0;
      csr(OpWrite, CsrTdata1, Type6 | ModeM | Load);
      expect_read(CsrTdata1, Type6 | Dmode | ActionDebug | ModeM | Execute);
      csr(OpWrite, CsrTdata2, 32'h0);
      expect_read(CsrTdata2, 32'h8000_0100);
      csr(OpWrite, CsrTdata1, 32'h0);
      expect_read(CsrTdata1, Type6 | Dmode | ActionDebug | ModeM | Execute);
      // A trigger ahead of a dmode trigger cannot chain into it without dmode
      arm(0, Type6 | Chain | ModeM | Execute, 32'h8000_0100);
      expect_read(CsrTdata1, Type6 | ModeM | Execute);
      debug_mode = 1;
      csr(OpWrite, CsrTdata1, Type6 | Chain | ModeM | Execute);
      expect_read(CsrTdata1, Type6 | ModeM | Execute);
      csr(OpWrite, CsrTdata1, Type6 | Dmode | Chain | ModeM | Execute);
      expect_read(CsrTdata1, Type6 | Dmode | Chain | ModeM | Execute);
      debug_mode = 0;
      csr(OpWrite, CsrTdata1, Type6 | ModeM | Load);
      expect_read(CsrTdata1, Type6 | Dmode | Chain | ModeM | Execute);
      csr(OpWrite, CsrTselect, 2);
      csr(OpWrite, CsrTdata1, Type6 | Chain | ModeM | Execute);
      expect_read(CsrTdata1, Type6 | Chain | ModeM | Execute);
      // dmode triggers still fire outside debug mode, and never inside it
      expect_match(32'h8000_0100, 0, 0, 0, 1, 1, 1, 4'b0011);
      debug_mode = 1;
      expect_match(32'h8000_0100, 0, 0, 0, 0);
      clear_all();
      debug_mode = 0;
      end_case();

      begin_case("match_equal");
      machine = 1;
      csr(OpWrite, CsrTcontrol, 32'h8);
      arm(0, Type6 | ModeM | Execute, 32'h8000_1234);
      expect_match(32'h8000_1234, 0, 0, 0, 1, 0, 1, 4'b0001);
      expect_match(32'h8000_1236, 0, 0, 0, 0);
      expect_match(32'h8000_1232, 32'h8000_1234, 1, 1, 0);
      arm(0, Type6 | ModeM | Load, 32'h1000_0042);
      expect_match(32'h1000_0042, 32'h1000_0042, 0, 0, 0);
      expect_match(0, 32'h1000_0042, 0, 1, 0);
      expect_match(0, 32'h1000_0042, 1, 0, 1, 0, 0, 4'b0001);
      expect_match(0, 32'h1000_0040, 1, 0, 0);
      arm(0, Type6 | ModeM | Store, 32'h1000_0042);
      expect_match(0, 32'h1000_0042, 1, 0, 0);
      expect_match(0, 32'h1000_0042, 0, 1, 1, 0, 0, 4'b0001);
      expect_match(0, 32'h1000_0042, 1, 1, 1, 0, 0, 4'b0001);
      clear_all();
      end_case();

      begin_case("match_napot");
      csr(OpWrite, CsrTcontrol, 32'h8);
      arm(1, Type6 | MatchNapot | ModeM | Load, 32'h1000_00FF);
      expect_match(0, 32'h1000_0000, 1, 0, 1, 0, 0, 4'b0010);
      expect_match(0, 32'h1000_01FF, 1, 0, 1, 0, 0, 4'b0010);
      expect_match(0, 32'h1000_0200, 1, 0, 0);
      expect_match(0, 32'h0FFF_FFFF, 1, 0, 0);
      arm(1, Type6 | MatchNapot | ModeM | Load, 32'h1000_0002);
      expect_match(0, 32'h1000_0002, 1, 0, 1, 0, 0, 4'b0010);
      expect_match(0, 32'h1000_0003, 1, 0, 1, 0, 0, 4'b0010);
      expect_match(0, 32'h1000_0001, 1, 0, 0);
      arm(1, Type6 | MatchNapot | ModeM | Load, 32'h3FFF_FFFF);
      expect_match(0, 32'h7FFF_FFFF, 1, 0, 1, 0, 0, 4'b0010);
      expect_match(0, 32'h8000_0000, 1, 0, 0);
      arm(1, Type6 | MatchNapot | ModeM | Load, 32'h7FFF_FFFF);
      expect_match(0, 32'h0000_0000, 1, 0, 1, 0, 0, 4'b0010);
      expect_match(0, 32'hFFFF_FFFF, 1, 0, 1, 0, 0, 4'b0010);
      arm(1, Type6 | MatchNapot | ModeM | Load, 32'hFFFF_FFFF);
      expect_match(0, 32'h1234_5678, 1, 0, 1, 0, 0, 4'b0010);
      clear_all();
      end_case();

      begin_case("match_compare");
      csr(OpWrite, CsrTcontrol, 32'h8);
      arm(2, Type6 | MatchGe | ModeM | Store, 32'h1000_0100);
      expect_match(0, 32'h1000_0100, 0, 1, 1, 0, 0, 4'b0100);
      expect_match(0, 32'hFFFF_FFFF, 0, 1, 1, 0, 0, 4'b0100);
      expect_match(0, 32'h1000_00FF, 0, 1, 0);
      arm(2, Type6 | MatchLt | ModeM | Execute, 32'h8000_0000);
      expect_match(32'h7FFF_FFFE, 0, 0, 0, 1, 0, 1, 4'b0100);
      expect_match(32'h8000_0000, 0, 0, 0, 0);
      expect_match(32'h0000_0000, 0, 0, 0, 1, 0, 1, 4'b0100);
      clear_all();
      end_case();

      begin_case("mode_bits");
      csr(OpWrite, CsrTcontrol, 32'h8);
      arm(0, Type6 | ModeU | Execute | Load, 32'h1000_0010);
      machine = 1;
      expect_match(32'h1000_0010, 32'h1000_0010, 1, 0, 0);
      machine = 0;
      expect_match(32'h1000_0010, 32'h1000_0010, 1, 0, 1, 0, 1, 4'b0001);
      expect_match(32'h1000_0014, 32'h1000_0010, 1, 0, 1, 0, 0, 4'b0001);
      arm(0, Type6 | ModeM | Execute | Load, 32'h1000_0010);
      expect_match(32'h1000_0014, 32'h1000_0010, 1, 0, 0);
      machine = 1;
      expect_match(32'h1000_0014, 32'h1000_0010, 1, 0, 1, 0, 0, 4'b0001);
      expect_match(32'h1000_0010, 32'h1000_0014, 1, 0, 1, 0, 1, 4'b0001);
      clear_all();
      end_case();

      begin_case("chain_range");
      csr(OpWrite, CsrTcontrol, 32'h8);
      arm(1, Type6 | ActionDebug | MatchLt | ModeM | Execute, 32'h8000_0200);
      arm(0, Type6 | Chain | MatchGe | ModeM | Execute, 32'h8000_0100);
      expect_match(32'h8000_00FE, 0, 0, 0, 0);
      expect_match(32'h8000_0100, 0, 0, 0, 1, 1, 1, 4'b0011);
      expect_match(32'h8000_01FE, 0, 0, 0, 1, 1, 1, 4'b0011);
      expect_match(32'h8000_0200, 0, 0, 0, 0);
      // The chain takes the second trigger's action
      arm(0, Type6 | ActionDebug | Chain | MatchGe | ModeM | Execute, 32'h8000_0100);
      arm(1, Type6 | MatchLt | ModeM | Execute, 32'h8000_0200);
      expect_match(32'h8000_0180, 0, 0, 0, 1, 0, 1, 4'b0011);
      // Both must match the same kind of access
      arm(1, Type6 | MatchLt | ModeM | Load, 32'h8000_0200);
      expect_match(32'h8000_0180, 32'h8000_0180, 1, 0, 0);
      arm(0, Type6 | Chain | MatchGe | ModeM | Load | Store, 32'h8000_0100);
      arm(1, Type6 | MatchLt | ModeM | Store, 32'h8000_0200);
      expect_match(0, 32'h8000_0180, 1, 0, 0);
      expect_match(0, 32'h8000_0180, 0, 1, 1, 0, 0, 4'b0011);
      // Second pair
      arm(3, Type6 | MatchEqual | ModeM | Execute, 32'h8000_0300);
      arm(2, Type6 | Chain | MatchNapot | ModeM | Execute, 32'h8000_03FF);
      expect_match(32'h8000_0300, 0, 0, 0, 1, 0, 1, 4'b1100);
      expect_match(32'h8000_0302, 0, 0, 0, 0);
      clear_all();
      end_case();

      begin_case("priority");
      csr(OpWrite, CsrTcontrol, 32'h8);
      arm(0, Type6 | ModeM | Load, 32'h1000_0000);
      arm(1, Type6 | ActionDebug | ModeM | Load, 32'h1000_0000);
      arm(3, Type6 | ModeM | Execute, 32'h8000_0000);
      expect_match(32'h8000_0000, 32'h1000_0000, 1, 0, 1, 0, 1, 4'b1000);
      expect_match(32'h8000_0004, 32'h1000_0000, 1, 0, 1, 0, 0, 4'b0001);
      arm(0, 32'h0, 32'h0);
      expect_match(32'h8000_0004, 32'h1000_0000, 1, 0, 1, 1, 0, 4'b0010);
      arm(2, Type6 | ActionDebug | ModeM | Execute, 32'h8000_0000);
      expect_match(32'h8000_0000, 32'h1000_0000, 1, 0, 1, 1, 1, 4'b0100);
      clear_all();
      end_case();

      begin_case("machine_breakpoint");
      machine = 1;
      arm(0, Type6 | ModeM | ModeU | Execute, 32'h8000_0040);
      csr(OpWrite, CsrTcontrol, 32'h0);
      expect_match(32'h8000_0040, 0, 0, 0, 0);
      machine = 0;
      expect_match(32'h8000_0040, 0, 0, 0, 1, 0, 1, 4'b0001);
      machine = 1;
      csr(OpWrite, CsrTcontrol, 32'h8);
      expect_match(32'h8000_0040, 0, 0, 0, 1, 0, 1, 4'b0001);
      // A trap clears mte, so the handler runs without breakpoints until mret
      idle_inputs();
      trap_to_machine = 1;
      hit_valid = 1;
      hit_set = 4'b0001;
      cycle();
      expect_read(CsrTcontrol, 32'h80);
      expect_match(32'h8000_0040, 0, 0, 0, 0);
      csr(OpWrite, CsrTselect, 0);
      expect_read(CsrTdata1, Type6 | Hit0 | ModeM | ModeU | Execute);
      idle_inputs();
      mret = 1;
      cycle();
      expect_read(CsrTcontrol, 32'h88);
      expect_match(32'h8000_0040, 0, 0, 0, 1, 0, 1, 4'b0001);
      idle_inputs();
      trap_to_machine = 1;
      cycle();
      idle_inputs();
      trap_to_machine = 1;
      cycle();
      expect_read(CsrTcontrol, 32'h00);
      idle_inputs();
      mret = 1;
      cycle();
      expect_read(CsrTcontrol, 32'h00);
      // Action 1 ignores mte
      arm(0, Type6 | ActionDebug | ModeM | Execute, 32'h8000_0040);
      expect_match(32'h8000_0040, 0, 0, 0, 1, 1, 1, 4'b0001);
      // The write of a trapping access is dropped
      idle_inputs();
      access_valid = 1;
      access_write = 1;
      access_addr = CsrTcontrol;
      access_wdata = 32'h88;
      trap_to_machine = 1;
      cycle();
      expect_read(CsrTcontrol, 32'h00);
      csr(OpSet, CsrTcontrol, 32'hFFFF_FFFF);
      expect_read(CsrTcontrol, 32'h88);
      csr(OpClear, CsrTcontrol, 32'h8);
      expect_read(CsrTcontrol, 32'h80);
      clear_all();
      end_case();

      begin_case("hit_bits");
      csr(OpWrite, CsrTcontrol, 32'h8);
      arm(2, Type6 | ModeM | Load, 32'h1000_0000);
      idle_inputs();
      hit_valid = 1;
      hit_set = 4'b1111;
      cycle();
      for (int i = 0; i < Triggers; i++) begin
        csr(OpWrite, CsrTselect, i);
        expect_read(CsrTdata1, (i == 2) ? (Type6 | Hit0 | ModeM | Load) : Disabled);
      end
      csr(OpWrite, CsrTselect, 2);
      csr(OpClear, CsrTdata1, Hit0);
      expect_read(CsrTdata1, Type6 | ModeM | Load);
      idle_inputs();
      hit_set = 4'b0100;
      cycle();
      expect_read(CsrTdata1, Type6 | ModeM | Load);
      clear_all();
      end_case();

      begin_case("debug_mode_quiet");
      csr(OpWrite, CsrTcontrol, 32'h8);
      arm(0, Type6 | ActionDebug | ModeM | ModeU | Execute | Load | Store, 32'h1000_0000);
      debug_mode = 1;
      expect_match(32'h1000_0000, 32'h1000_0000, 1, 1, 0);
      debug_mode = 0;
      expect_match(32'h1000_0000, 32'h1000_0000, 1, 1, 1, 1, 1, 4'b0001);
      clear_all();
      end_case();
    endtask


    // RANDOM PHASE
    function automatic logic [31:0] random_tdata1();
      logic [31:0] value;
      int pick;
      value = $urandom();
      pick = $urandom_range(0, 9);
      case (pick)
        0: value[31:28] = 4'($urandom_range(0, 15));
        1: value[31:28] = 4'd15;
        default: begin
          value[31:28] = 4'd6;
          if ($urandom_range(0, 3) != 0) value[15:12] = 4'($urandom_range(0, 1));
          if ($urandom_range(0, 3) != 0) value[10:7] = 4'($urandom_range(0, 3));
          if ($urandom_range(0, 2) != 0) value[27] = 0;
        end
      endcase
      return value;
    endfunction

    function automatic logic [31:0] random_tdata2();
      logic [31:0] value;
      int pick;
      value = $urandom();
      pick = $urandom_range(0, 3);
      case (pick)
        0: value = value | ((32'd1 << $urandom_range(0, 12)) - 1);
        1: value = {value[31:8], 8'd0};
        default: ;
      endcase
      return value;
    endfunction

    // Addresses near a trigger's tdata2 make every compare outcome likely
    function automatic logic [31:0] random_address();
      logic [31:0] base;
      int pick;
      pick = $urandom_range(0, Triggers - 1);
      base = model[pick].tdata2;
      pick = $urandom_range(0, 7);
      case (pick)
        0: return $urandom();
        1: return base;
        2: return base + 32'($urandom_range(0, 4)) - 32'd2;
        3: return base ^ (32'd1 << $urandom_range(0, 31));
        4: return base ^ 32'($urandom_range(0, 255));
        5: return {base[31:16], 16'($urandom())};
        default: return base + 32'($urandom_range(0, 8)) - 32'd4;
      endcase
    endfunction

    task automatic run_random();
      begin_case("random");
      for (int n = 0; n < RandomCycles; n++) begin
        int pick;
        bit refused;
        idle_inputs();
        if ($urandom_range(0, 99) < 2) debug_mode = !debug_mode;
        if ($urandom_range(0, 99) < 10) machine = $urandom();
        check_addr = ($urandom_range(0, 3) == 0) ? 12'($urandom()) :
            12'h79E + 12'($urandom_range(0, 9));
        exec_addr = random_address();
        data_addr = random_address();
        data_load = $urandom();
        data_store = $urandom();
        access_addr = ($urandom_range(0, 9) == 0) ? 12'($urandom()) :
            CsrTselect + 12'($urandom_range(0, 5));
        pick = $urandom_range(0, 19);
        case (pick)
          0, 1, 2, 3, 4, 5: begin
            access_valid = 1;
            access_write = ($urandom_range(0, 5) != 0);
            access_op = ($urandom_range(0, 1) == 0) ? OpWrite : 2'($urandom_range(2, 3));
            case (access_addr)
              CsrTselect:
              access_wdata = ($urandom_range(0, 7) == 0) ? $urandom() : $urandom_range(0, 3);
              CsrTdata1: access_wdata = random_tdata1();
              CsrTdata2: access_wdata = random_tdata2();
              default: access_wdata = $urandom();
            endcase
            refused = access_write && !debug_mode && model[model_tselect].dmode;
            if (access_addr == CsrTdata1 && refused) coverage_refused++;
            trap_to_machine = ($urandom_range(0, 19) == 0);
          end
          6: trap_to_machine = 1;
          7: mret = 1;
          8, 9: begin
            hit_valid = 1;
            hit_set = 4'($urandom());
          end
          default: ;
        endcase
        #1;
        if (match_valid) begin
          coverage_match[match_exec][match_action]++;
          if ($countones(match_hit) == 2) coverage_chain++;
        end
        cycle();
      end
      for (int e = 0; e < 2; e++) begin
        for (int a = 0; a < 2; a++) begin
          if (coverage_match[e][a] == 0)
            fail($sformatf("coverage: no match with exec %0d action %0d", e, a));
        end
      end
      if (coverage_chain == 0) fail("coverage: no chain fired");
      if (coverage_refused == 0) fail("coverage: no dmode write refused");
      $display("random: %0d chains, matches exec/data by action %0d %0d %0d %0d, %0d refused",
               coverage_chain, coverage_match[1][0], coverage_match[1][1], coverage_match[0][0],
               coverage_match[0][1], coverage_refused);
      end_case();
    endtask

    task automatic run();
      model_reset();
      idle_inputs();
      debug_mode = 0;
      machine = 1;
      repeat (3) @(posedge clk);
      rst_n <= 1;
      @(negedge clk);

      run_directed();
      run_random();

      // Reset in the middle of use returns every register to its reset value
      begin_case("reset_again");
      arm(1, Type6 | ModeM | Execute, 32'h8000_0000);
      csr(OpWrite, CsrTcontrol, 32'h88);
      rst_n = 0;
      @(posedge clk);
      model_reset();
      @(negedge clk);
      rst_n = 1;
      for (int i = 0; i < Triggers; i++) begin
        csr(OpWrite, CsrTselect, i);
        expect_read(CsrTdata1, Disabled);
        expect_read(CsrTdata2, 0);
      end
      expect_read(CsrTcontrol, 0);
      end_case();
    endtask

  endclass

  trig_tests tests;

  initial begin
    int seed;
    seed = 23;
    void'($urandom(seed));
    tests = new();
    tests.run();

    $display("trig: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "trig: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("CASE watchdog: FAIL simulation ran past %0d cycles", Watchdog);
    $display("trig: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "trig: watchdog");
  end

endmodule