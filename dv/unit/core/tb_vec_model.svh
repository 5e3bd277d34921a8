  // VECTOR UNIT MODEL
  // Stands in for tri_vec on the core's vector ports: a four-entry queue drained after random
  // delays, a register file and the instructions whose effects the core-level programs read
  // back (vmv.v.*, vmv.s.x, vadd, vsaddu, vmv.x.s, vcpop.m, vfirst.m). Other instructions are
  // accepted and change nothing. With ENABLE_VLSU it also plays the load-store unit for
  // unit-stride, fault-only-first, strided and indexed accesses without segments. It copies the
  // element addresses, the mask and the store data when it starts an access, reports the
  // range, the check result and the completion after random delays, answers overlap probes,
  // and performs the access at completion. An element in the error page of the scratchpad
  // faults, a misaligned element raises address-misaligned, and an element two pages below
  // it comes back with a bus error. OP-V instructions wait behind a load in progress.
  localparam int VEC_QUEUE_DEPTH = 4;
  localparam int VLSU_ELEMENTS = 128;
  localparam logic [19:0] VERR_OFS = 20'h7_C000;
  localparam logic [19:0] VERR_END = 20'h7_D000;

  typedef struct {
    logic [31:0] instr;
    logic [31:0] rs1;
    logic [31:0] rs2;
    logic [31:0] vtype;
    logic [31:0] vl;
    logic [31:0] vstart;
    logic        checked;
    logic [63:0] pmp_cfg;
    logic [255:0] pmp_addr;
    logic        pmp_machine;
  } vec_request_t;

  // PMP state of each vector access as it left execute, taken at dispatch
  typedef struct {
    logic [63:0]  cfg;
    logic [255:0] addr;
    logic         machine;
  } pmp_snapshot_t;

  pmp_snapshot_t pmp_snapshots[$];

  vec_request_t vec_queue[$];
  logic [127:0] vec_regs[32];
  int vec_delay_max;
  logic vec_trace;
  int vec_wait = 0;
  longint unsigned vec_dispatched = 0;
  longint unsigned vec_queue_full_cycles = 0;

  // load-store unit state: one access at a time, reports counted down in cycles
  logic vlsu_busy = 1'b0;
  vec_request_t vlsu_req;
  int vlsu_range_wait, vlsu_clean_wait, vlsu_done_wait;
  logic vlsu_range_sent, vlsu_clean_sent;
  int vlsu_fault_element;
  logic vlsu_fault_misaligned;
  logic vlsu_store, vlsu_indexed, vlsu_trim;
  int vlsu_bits;
  logic [31:0] vlsu_addr[VLSU_ELEMENTS];
  logic [31:0] vlsu_data[VLSU_ELEMENTS];
  logic vlsu_active[VLSU_ELEMENTS];
  logic [31:0] vlsu_buserr_queue[$];
  int vlsu_buserr_wait;
  int vlsu_delay_max, vlsu_done_min, vlsu_probe_delay_max;
  logic vlsu_buserr_collide;
  longint unsigned vlsu_count = 0;
  longint unsigned vlsu_checked = 0;
  longint unsigned vlsu_faults = 0;
  longint unsigned vlsu_trims = 0;
  longint unsigned vlsu_misaligned = 0;

  // probe state: one question at a time, answered after a random delay
  logic probe_busy = 1'b0;
  int probe_wait;
  logic [29:0] probe_word_seen;
  logic probe_released_armed = 1'b0;
  logic [29:0] probe_released_word;
  longint unsigned probe_hits = 0;
  longint unsigned probe_misses = 0;
  longint unsigned probe_released = 0;

  longint unsigned vec_buserr_sent = 0;

  initial begin
    if (!$value$plusargs("vec_delay_max=%d", vec_delay_max)) vec_delay_max = 3;
    vec_trace = $test$plusargs("vec_trace");
    if (!$value$plusargs("vlsu_delay_max=%d", vlsu_delay_max)) vlsu_delay_max = 12;
    if (!$value$plusargs("vlsu_done_min=%d", vlsu_done_min)) vlsu_done_min = 1;
    if (!$value$plusargs("vlsu_probe_delay_max=%d", vlsu_probe_delay_max))
      vlsu_probe_delay_max = 4;
    vlsu_buserr_collide = $test$plusargs("vlsu_buserr_collide");
    foreach (vec_regs[i]) vec_regs[i] = '0;
  end

  // ELEMENT ACCESS
  function automatic int vec_queue_count(logic memory);
    vec_queue_count = 0;
    foreach (vec_queue[i]) begin
      if ((vec_queue[i].instr[6:0] != OPC_OP_V) == memory) vec_queue_count++;
    end
  endfunction

  function automatic int sew_bits(logic [31:0] vtype);
    return 8 << vtype[4:3];
  endfunction

  function automatic logic [31:0] vec_get(int group, int index, int bits);
    int per_reg, reg_index, offset;
    per_reg = 128 / bits;
    reg_index = group + index / per_reg;
    offset = (index % per_reg) * bits;
    return 32'(vec_regs[reg_index%32] >> offset) & ((bits == 32) ? 32'hFFFF_FFFF :
                                                      ((32'd1 << bits) - 1));
  endfunction

  function automatic void vec_set(int group, int index, int bits, logic [31:0] value);
    int per_reg, reg_index, offset;
    logic [127:0] mask;
    per_reg = 128 / bits;
    reg_index = (group + index / per_reg) % 32;
    offset = (index % per_reg) * bits;
    mask = ((bits == 32) ? 128'hFFFF_FFFF : ((128'd1 << bits) - 1)) << offset;
    vec_regs[reg_index] = (vec_regs[reg_index] & ~mask) | ((128'(value) << offset) & mask);
  endfunction

  function automatic logic vec_active(logic [31:0] instr, int index);
    return instr[25] || vec_regs[0][index];
  endfunction

  function automatic logic [31:0] sign_extend(logic [31:0] value, int bits);
    if (bits == 32) return value;
    return value[bits-1] ? (value | ~((32'd1 << bits) - 1)) : value;
  endfunction

  // EXECUTION OF ONE INSTRUCTION
  // Returns 1 with the value in result when the instruction returns a scalar.
  function automatic logic vec_execute(vec_request_t req, output logic [31:0] result,
                                       output logic saturated);
    logic [5:0] funct6;
    logic [2:0] funct3;
    logic [4:0] vd, vs1, vs2;
    int bits, vl, vstart;
    logic [31:0] scalar, a, b, sum, limit;
    logic [32:0] wide;
    funct6 = req.instr[31:26];
    funct3 = req.instr[14:12];
    vd = req.instr[11:7];
    vs1 = req.instr[19:15];
    vs2 = req.instr[24:20];
    bits = sew_bits(req.vtype);
    vl = int'(req.vl);
    vstart = int'(req.vstart);
    result = 32'd0;
    saturated = 1'b0;
    limit = (bits == 32) ? 32'hFFFF_FFFF : ((32'd1 << bits) - 1);
    scalar = (funct3 == 3'b011) ? sign_extend({27'd0, vs1}, 5) : req.rs1;
    if (req.vtype[31]) return 1'b0;

    case (funct3)
      3'b000, 3'b011, 3'b100: begin
        for (int i = vstart; i < vl; i++) begin
          if (!vec_active(req.instr, i)) continue;
          a = vec_get(vs2, i, bits);
          b = (funct3 == 3'b000) ? vec_get(vs1, i, bits) : (scalar & limit);
          case (funct6)
            6'b000000: vec_set(vd, i, bits, a + b);
            6'b010111: if (req.instr[25]) vec_set(vd, i, bits, b);
            6'b100000: begin
              wide = {1'b0, a} + {1'b0, b};
              if (wide > {1'b0, limit}) begin
                saturated = 1'b1;
                vec_set(vd, i, bits, limit);
              end else begin
                vec_set(vd, i, bits, wide[31:0]);
              end
            end
            default: ;
          endcase
        end
      end

      3'b010: begin
        if (funct6 == 6'b010000 && vs1 == 5'b00000) begin
          result = sign_extend(vec_get(vs2, 0, bits), bits);
          return 1'b1;
        end
        if (funct6 == 6'b010000 && (vs1 == 5'b10000 || vs1 == 5'b10001)) begin
          int count, first;
          count = 0;
          first = -1;
          for (int i = 0; i < vl; i++) begin
            if (vec_active(req.instr, i) && vec_regs[vs2][i]) begin
              count++;
              if (first < 0) first = i;
            end
          end
          result = (vs1 == 5'b10000) ? 32'(count) : 32'(first);
          return 1'b1;
        end
      end

      3'b110: begin
        if (funct6 == 6'b010000 && vstart < vl) vec_set(vd, 0, bits, req.rs1);
      end

      default: ;
    endcase
    return 1'b0;
  endfunction

  // VECTOR MEMORY ACCESS
  function automatic int vmem_bits(logic [31:0] instr);
    case (instr[14:12])
      3'b000:  return 8;
      3'b101:  return 16;
      default: return 32;
    endcase
  endfunction

  function automatic logic vmem_indexed(logic [31:0] instr);
    return instr[26];
  endfunction

  function automatic logic vmem_first_only(logic [31:0] instr);
    return instr[6:0] == OPC_LOAD_FP && instr[27:26] == 2'b00 && instr[24:20] == 5'b10000;
  endfunction

  // data element width: EEW from the encoding, SEW for indexed accesses
  function automatic int vmem_data_bits(vec_request_t req);
    return vmem_indexed(req.instr) ? sew_bits(req.vtype) : vmem_bits(req.instr);
  endfunction

  function automatic logic [31:0] vmem_address(vec_request_t req, int index);
    int stride;
    if (vmem_indexed(req.instr))
      return req.rs1 + vec_get(req.instr[24:20], index, vmem_bits(req.instr));
    stride = (req.instr[27:26] == 2'b10) ? int'(req.rs2) : vmem_bits(req.instr) / 8;
    return req.rs1 + 32'(index * stride);
  endfunction

  function automatic logic vmem_faults(logic [31:0] addr);
    logic [31:0] offset;
    offset = addr - WINDOW_BASE;
    if (addr[31:20] != WINDOW_BASE[31:20]) return 1'b1;
    if (offset[19:0] >= 20'h8_0000) return 1'b1;
    return offset[19:0] >= ERR_OFS && offset[19:0] < ERR_END;
  endfunction

  // PMP check of one aligned element, lowest matching entry first
  function automatic logic vmem_pmp_fault(vec_request_t req, logic [31:0] addr, logic store);
    logic [31:0] word, lower, upper, mask;
    logic [7:0] cfg;
    logic match;
    if (ENABLE_PMP == 0) return 1'b0;
    word = {2'b00, addr[31:2]};
    for (int r = 0; r < 8; r++) begin
      cfg = req.pmp_cfg[r*8+:8];
      upper = req.pmp_addr[r*32+:32];
      lower = (r == 0) ? 32'd0 : req.pmp_addr[(r-1)*32+:32];
      mask = upper ^ (upper + 32'd1);
      case (cfg[4:3])
        2'd0: match = 1'b0;
        2'd1: match = word >= lower && word < upper;
        2'd2: match = word == upper;
        default: match = ((word ^ upper) & ~mask) == 32'd0;
      endcase
      if (match) begin
        if (req.pmp_machine && !cfg[7]) return 1'b0;
        return store ? !cfg[1] : !cfg[0];
      end
    end
    return !req.pmp_machine;
  endfunction

  function automatic logic vmem_error_page(logic [31:0] addr);
    logic [31:0] offset;
    offset = addr - WINDOW_BASE;
    return addr[31:20] == WINDOW_BASE[31:20] && offset[19:0] >= ERR_OFS && offset[19:0] < ERR_END;
  endfunction

  function automatic logic vmem_bus_error(logic [31:0] addr);
    logic [31:0] offset;
    offset = addr - WINDOW_BASE;
    return addr[31:20] == WINDOW_BASE[31:20] && offset[19:0] >= VERR_OFS &&
           offset[19:0] < VERR_END;
  endfunction

  // Takes the element addresses, mask and store data of an access as it starts, and finds the
  // first element that is misaligned or faults (vl when none does).
  task automatic vlsu_start(vec_request_t req);
    int bytes;
    logic [31:0] last_word;
    vlsu_req = req;
    vlsu_store = req.instr[6:0] == OPC_STORE_FP;
    vlsu_indexed = vmem_indexed(req.instr);
    vlsu_bits = vmem_data_bits(req);
    bytes = vlsu_bits / 8;
    vlsu_fault_element = int'(req.vl);
    vlsu_fault_misaligned = 1'b0;
    vlsu_buserr_queue.delete();
    last_word = 32'hFFFF_FFFF;
    for (int i = 0; i < int'(req.vl); i++) begin
      vlsu_addr[i] = vmem_address(req, i);
      vlsu_active[i] = i >= int'(req.vstart) && vec_active(req.instr, i);
      vlsu_data[i] = vec_get(req.instr[11:7], i, vlsu_bits);
      if (!vlsu_active[i] || vlsu_fault_element != int'(req.vl)) continue;
      // The error page stands for a protection fault that the core's fast check cannot see,
      // so only an access that did not pass it faults there.
      if (vlsu_addr[i] % bytes != 0) begin
        vlsu_fault_element = i;
        vlsu_fault_misaligned = 1'b1;
      end else if ((vmem_faults(vlsu_addr[i]) && !(req.checked && vmem_error_page(vlsu_addr[i]))) ||
                   vmem_pmp_fault(req, vlsu_addr[i], vlsu_store)) begin
        vlsu_fault_element = i;
      end else if (vmem_bus_error(vlsu_addr[i]) && vlsu_addr[i][31:2] != last_word[31:2]) begin
        last_word = {vlsu_addr[i][31:2], 2'b00};
        vlsu_buserr_queue.push_back(last_word);
      end
    end
    vlsu_trim = vmem_first_only(req.instr) && vlsu_fault_element != int'(req.vl) &&
                vlsu_fault_element != 0;
    if (req.checked && vlsu_fault_element != int'(req.vl)) begin
      $display("tb_core: ERROR cycle %0d access %08x at 0x%08x passed the fast check and faults at element %0d",
               cycle, req.instr, req.rs1, vlsu_fault_element);
      errors++;
    end
    if (req.checked) vlsu_checked++;
  endtask

  function automatic logic [31:0] vlsu_first();
    logic [31:0] first;
    first = 32'hFFFF_FFFF;
    for (int i = 0; i < int'(vlsu_req.vl); i++) if (vlsu_addr[i] < first) first = vlsu_addr[i];
    return first;
  endfunction

  function automatic logic [31:0] vlsu_last();
    logic [31:0] last;
    last = 32'd0;
    for (int i = 0; i < int'(vlsu_req.vl); i++)
    if (vlsu_addr[i] + 32'(vlsu_bits / 8 - 1) > last) last = vlsu_addr[i] + 32'(vlsu_bits / 8 - 1);
    return last;
  endfunction

  // an element performed by the access in progress touches the word
  function automatic logic vlsu_touches(logic [29:0] word);
    for (int i = 0; i < vlsu_fault_element; i++) begin
      if (!vlsu_active[i]) continue;
      if (vlsu_addr[i][31:2] == word ||
          (vlsu_addr[i] + 32'(vlsu_bits / 8 - 1)) >> 2 == {2'b00, word})
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic vlsu_perform();
    logic [31:0] addr, word, value;
    logic [3:0] be;
    for (int i = 0; i < vlsu_fault_element; i++) begin
      if (!vlsu_active[i]) continue;
      addr = vlsu_addr[i];
      word = (addr - WINDOW_BASE) >> 2;
      if (vlsu_store) begin
        value = vlsu_data[i] << (8 * addr[1:0]);
        be = ((vlsu_bits == 8) ? 4'b0001 : (vlsu_bits == 16) ? 4'b0011 : 4'b1111) << addr[1:0];
        spm_mem[word] = (spm_mem[word] & ~byte_mask(be)) | (value & byte_mask(be));
        log_write({addr[31:2], 2'b00}, be, value);
      end else begin
        value = spm_mem[word] >> (8 * addr[1:0]);
        vec_set(vlsu_req.instr[11:7], i, vlsu_bits, value);
      end
    end
  endtask

  // QUEUE AND UNITS
  always @(posedge clk) begin
    if (!rst_n) begin
      m_vec_credit          <= 1'b0;
      m_vec_rsp_valid       <= 1'b0;
      m_vec_rsp_data        <= 32'd0;
      m_vec_sat             <= 1'b0;
      m_vec_idle            <= 1'b1;
      m_vec_check_valid      <= 1'b0;
      m_vec_check_fault      <= 1'b0;
      m_vec_check_trim       <= 1'b0;
      m_vec_check_misaligned <= 1'b0;
      m_vec_check_vstart     <= 32'd0;
      m_vec_check_tval       <= 32'd0;
      m_vec_done_valid       <= 1'b0;
      m_vec_range_valid     <= 1'b0;
      m_vec_range_first     <= 32'd0;
      m_vec_range_last      <= 32'd0;
      m_vec_buserr_valid    <= 1'b0;
      m_vec_buserr_addr     <= 32'd0;
      m_vec_probe_done      <= 1'b0;
      m_vec_probe_hit       <= 1'b0;
      vec_queue.delete();
      pmp_snapshots.delete();
      probe_busy = 1'b0;
      probe_released_armed = 1'b0;
      vlsu_busy = 1'b0;
      vec_wait = 0;
    end else begin
      m_vec_credit       <= 1'b0;
      m_vec_rsp_valid    <= 1'b0;
      m_vec_sat          <= 1'b0;
      m_vec_check_valid  <= 1'b0;
      m_vec_done_valid   <= 1'b0;
      m_vec_range_valid  <= 1'b0;
      m_vec_buserr_valid <= 1'b0;

      if (m_vec_req_valid) begin
        vec_request_t req;
        if (ENABLE_VECTOR == 0) begin
          $display("tb_core: ERROR cycle %0d vector dispatch without vector units", cycle);
          errors++;
        end
        // loads and stores have entries of their own beside the credited ones
        if (vec_queue_count(m_vec_req_instr[6:0] != OPC_OP_V) >= VEC_QUEUE_DEPTH) begin
          $display("tb_core: ERROR cycle %0d vector dispatch into a full queue", cycle);
          errors++;
        end
        req.instr = m_vec_req_instr;
        req.rs1 = m_vec_req_rs1;
        req.rs2 = m_vec_req_rs2;
        req.vtype = m_vec_req_vtype;
        req.vl = m_vec_req_vl;
        req.vstart = m_vec_req_vstart;
        req.checked = m_vec_req_checked;
        if (is_vector_encoding(req.instr) && req.instr[6:0] != OPC_OP_V) begin
          pmp_snapshot_t snap;
          snap = pmp_snapshots.pop_front();
          req.pmp_cfg = snap.cfg;
          req.pmp_addr = snap.addr;
          req.pmp_machine = snap.machine;
        end
        vec_queue.push_back(req);
        vec_dispatched++;
        if (vec_trace)
          $display("tb_core: cycle %0d vector dispatch %08x rs1 %08x vtype %08x vl %0d vstart %0d",
                   cycle, req.instr, req.rs1, req.vtype, req.vl, req.vstart);
      end
      if (vec_queue_count(1'b0) >= VEC_QUEUE_DEPTH) vec_queue_full_cycles++;
      if (u_dut.e_fire && u_dut.e_is_vmem) begin
        pmp_snapshot_t snap;
        snap.cfg = u_dut.pmp_cfg;
        snap.addr = u_dut.pmp_addr;
        snap.machine = u_dut.pmp_machine;
        pmp_snapshots.push_back(snap);
      end

      // scalar accesses never pass an overlapping element still to be performed
      if (vlsu_busy && m_data_req_valid && m_data_req_ready && vlsu_touches(m_data_req_addr[31:2]) &&
          (vlsu_store || (m_data_req_op != `TRI_OP_READ && m_data_req_op != `TRI_OP_LR))) begin
        $display("tb_core: ERROR cycle %0d scalar access to 0x%08x passed an overlapping vector access",
                 cycle, m_data_req_addr);
        errors++;
      end
      if (vlsu_busy && m_data_req_valid && m_data_req_ready && probe_released_armed &&
          m_data_req_addr[31:2] == probe_released_word) begin
        probe_released++;
        probe_released_armed = 1'b0;
      end

      // overlap probe, answered for the access in progress once its range is out
      m_vec_probe_done <= 1'b0;
      m_vec_probe_hit  <= 1'b0;
      if (probe_busy) begin
        if (probe_wait > 0) begin
          probe_wait--;
        end else begin
          logic hit;
          hit = vlsu_busy && vlsu_indexed && vlsu_range_sent &&
                (vlsu_store || m_vec_probe_store) && vlsu_touches(probe_word_seen);
          m_vec_probe_done <= 1'b1;
          m_vec_probe_hit <= hit;
          if (hit) probe_hits++;
          else probe_misses++;
          probe_released_armed = !hit && vlsu_busy;
          probe_released_word = probe_word_seen;
          probe_busy = 1'b0;
        end
      end else if (m_vec_probe_valid && !m_vec_probe_done) begin
        probe_busy = 1'b1;
        probe_word_seen = m_vec_probe_word;
        probe_wait = $urandom_range(vlsu_probe_delay_max, 0);
      end

      // the load-store unit reports range, check, bus errors and completion in order, and a
      // fault or trim in its check report, before the elements ahead of it are performed
      if (vlsu_busy) begin
        logic fault;
        fault = vlsu_fault_element != int'(vlsu_req.vl);
        if (vlsu_range_wait > 0) vlsu_range_wait--;
        if (vlsu_clean_wait > 0) vlsu_clean_wait--;
        if (vlsu_done_wait > 0) vlsu_done_wait--;
        if (vlsu_buserr_wait > 0) vlsu_buserr_wait--;
        if (!vlsu_range_sent && vlsu_range_wait == 0) begin
          m_vec_range_valid <= 1'b1;
          m_vec_range_first <= vlsu_first();
          m_vec_range_last  <= vlsu_last();
          vlsu_range_sent = 1'b1;
        end else if (vlsu_range_sent && !vlsu_clean_sent && vlsu_clean_wait == 0) begin
          m_vec_check_valid      <= 1'b1;
          m_vec_check_fault      <= fault && !vlsu_trim;
          m_vec_check_trim       <= vlsu_trim;
          m_vec_check_misaligned <= vlsu_fault_misaligned && !vlsu_trim;
          m_vec_check_vstart     <= 32'(vlsu_fault_element);
          m_vec_check_tval       <= fault ? vlsu_addr[vlsu_fault_element] : 32'd0;
          if (fault && !vlsu_trim) vlsu_faults++;
          if (vlsu_trim) vlsu_trims++;
          if (fault && !vlsu_trim && vlsu_fault_misaligned) vlsu_misaligned++;
          vlsu_clean_sent = 1'b1;
        end else if (vlsu_range_sent && vlsu_buserr_queue.size() != 0) begin
          // with collisions asked for, a report waits for a scalar error response
          if (vlsu_buserr_collide ? (|(m_data_rsp_valid & m_data_rsp_err) ||
                                     vlsu_buserr_wait == 0) : $urandom_range(1, 0) == 1) begin
            m_vec_buserr_valid <= 1'b1;
            m_vec_buserr_addr  <= vlsu_buserr_queue.pop_front();
            vec_buserr_sent++;
          end
        end else if (vlsu_range_sent && vlsu_clean_sent && vlsu_done_wait == 0) begin
          vlsu_perform();
          m_vec_done_valid <= 1'b1;
          vlsu_busy = 1'b0;
          probe_released_armed = 1'b0;
        end
      end

      if (vec_wait > 0) begin
        vec_wait--;
      end else if (vec_queue.size() != 0) begin
        vec_request_t req;
        logic [31:0] result;
        logic saturated;
        req = vec_queue[0];
        if (is_vector_encoding(req.instr) && req.instr[6:0] != OPC_OP_V) begin
          // loads and stores take no dispatch credit
          if (!vlsu_busy) begin
            void'(vec_queue.pop_front());
            vlsu_start(req);
            vlsu_busy = 1'b1;
            vlsu_range_sent = 1'b0;
            vlsu_clean_sent = 1'b0;
            vlsu_range_wait = $urandom_range(vlsu_delay_max, 0);
            vlsu_clean_wait = vlsu_range_wait + $urandom_range(vlsu_delay_max, 1);
            vlsu_done_wait = vlsu_clean_wait +
                             $urandom_range(vlsu_delay_max > vlsu_done_min ? vlsu_delay_max :
                                            vlsu_done_min, vlsu_done_min);
            vlsu_buserr_wait = vlsu_done_wait;
            vlsu_count++;
            vec_wait = $urandom_range(vec_delay_max, 0);
          end
        end else if (!(vlsu_busy && !vlsu_store)) begin
          void'(vec_queue.pop_front());
          m_vec_credit <= 1'b1;
          if (vec_execute(req, result, saturated)) begin
            m_vec_rsp_valid <= 1'b1;
            m_vec_rsp_data  <= result;
          end
          m_vec_sat <= saturated;
          vec_wait = $urandom_range(vec_delay_max, 0);
        end
      end

      m_vec_idle <= (vec_queue.size() == 0) && !vlsu_busy;
    end
  end

  task automatic vec_model_report();
    int expected;
    if (vec_dispatched != 0)
      $display("tb_core: %0d vector instructions dispatched, %0d cycles with the queue full",
               vec_dispatched, vec_queue_full_cycles);
    if (vlsu_count != 0)
      $display("tb_core: %0d vector memory accesses (%0d passed the fast check), %0d faulted (%0d misaligned), %0d trimmed",
               vlsu_count, vlsu_checked, vlsu_faults, vlsu_misaligned, vlsu_trims);
    if (probe_hits + probe_misses != 0)
      $display("tb_core: %0d probes hit, %0d missed, %0d scalar accesses released by a miss",
               probe_hits, probe_misses, probe_released);
    if (vec_buserr_sent != 0)
      $display("tb_core: %0d vector bus errors, %0d passed on, %0d beside a scalar one, %0d replaced",
               vec_buserr_sent, vec_buserr_passed, vec_buserr_dropped, vec_buserr_replaced);
    if (vec_queue.size() != 0 || vlsu_busy) begin
      $display("tb_core: ERROR %0d vector instructions left in the queue", vec_queue.size());
      errors++;
    end
    if (vec_buserr_passed + vec_buserr_replaced != vec_buserr_sent) begin
      $display("tb_core: ERROR %0d vector bus errors sent, %0d passed on", vec_buserr_sent,
               vec_buserr_passed + vec_buserr_replaced);
      errors++;
    end

    // counts a case asks for
    if ($value$plusargs("expect_probe_hits=%d", expected) && longint'(expected) != probe_hits) begin
      $display("tb_core: ERROR %0d probe hits, expected %0d", probe_hits, expected);
      errors++;
    end
    if ($value$plusargs("expect_probe_misses=%d", expected) &&
        longint'(expected) != probe_misses) begin
      $display("tb_core: ERROR %0d probe misses, expected %0d", probe_misses, expected);
      errors++;
    end
    if ($value$plusargs("expect_probe_released=%d", expected) &&
        longint'(expected) != probe_released) begin
      $display("tb_core: ERROR %0d scalar accesses released by a probe miss, expected %0d",
               probe_released, expected);
      errors++;
    end
    if ($value$plusargs("expect_trims=%d", expected) && longint'(expected) != vlsu_trims) begin
      $display("tb_core: ERROR %0d accesses trimmed, expected %0d", vlsu_trims, expected);
      errors++;
    end
    if ($test$plusargs("expect_buserr_beside_scalar") && vec_buserr_dropped == 0) begin
      $display("tb_core: ERROR no vector bus error arrived beside a scalar one");
      errors++;
    end
  endtask
