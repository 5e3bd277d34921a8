  // VECTOR UNIT MODEL
  // Stands in for tri_vec on the core's vector ports: a four-entry queue drained after random
  // delays, a register file and the instructions whose effects the core-level programs read
  // back (vmv.v.*, vmv.s.x, vadd, vsaddu, vmv.x.s, vcpop.m, vfirst.m). Other instructions are
  // accepted and change nothing. With ENABLE_VLSU it also plays the load-store unit for
  // unit-stride and strided accesses without segments: it reports the range, the check result
  // and the completion after random delays, performs the access at completion, and faults on an
  // element in the error page of the scratchpad.
  localparam int VEC_QUEUE_DEPTH = 4;

  typedef struct {
    logic [31:0] instr;
    logic [31:0] rs1;
    logic [31:0] rs2;
    logic [31:0] vtype;
    logic [31:0] vl;
    logic [31:0] vstart;
  } vec_request_t;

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
  int vlsu_delay_max;
  longint unsigned vlsu_count = 0;
  longint unsigned vlsu_faults = 0;

  initial begin
    if (!$value$plusargs("vec_delay_max=%d", vec_delay_max)) vec_delay_max = 3;
    vec_trace = $test$plusargs("vec_trace");
    if (!$value$plusargs("vlsu_delay_max=%d", vlsu_delay_max)) vlsu_delay_max = 12;
    foreach (vec_regs[i]) vec_regs[i] = '0;
  end

  // ELEMENT ACCESS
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

  function automatic logic [31:0] vmem_address(vec_request_t req, int index);
    int stride;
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

  // first element that faults, or vl when none does
  function automatic int vmem_first_fault(vec_request_t req);
    for (int i = int'(req.vstart); i < int'(req.vl); i++)
      if (vec_active(req.instr, i) && vmem_faults(vmem_address(req, i))) return i;
    return int'(req.vl);
  endfunction

  task automatic vmem_perform(vec_request_t req, int last);
    int bits;
    logic [31:0] addr, word, value;
    logic [3:0] be;
    bits = vmem_bits(req.instr);
    for (int i = int'(req.vstart); i < last; i++) begin
      if (!vec_active(req.instr, i)) continue;
      addr = vmem_address(req, i);
      word = (addr - WINDOW_BASE) >> 2;
      if (req.instr[6:0] == OPC_STORE_FP) begin
        value = vec_get(req.instr[11:7], i, bits) << (8 * addr[1:0]);
        be = ((bits == 8) ? 4'b0001 : (bits == 16) ? 4'b0011 : 4'b1111) << addr[1:0];
        spm_mem[word] = (spm_mem[word] & ~byte_mask(be)) | (value & byte_mask(be));
        log_write({addr[31:2], 2'b00}, be, value);
      end else begin
        value = spm_mem[word] >> (8 * addr[1:0]);
        vec_set(req.instr[11:7], i, bits, value);
      end
    end
  endtask

  // QUEUE AND UNITS
  always @(posedge clk) begin
    if (!rst_n) begin
      m_vec_credit      <= 1'b0;
      m_vec_rsp_valid   <= 1'b0;
      m_vec_rsp_data    <= 32'd0;
      m_vec_sat         <= 1'b0;
      m_vec_idle        <= 1'b1;
      m_vec_clean_valid <= 1'b0;
      m_vec_done_valid  <= 1'b0;
      m_vec_done_fault  <= 1'b0;
      m_vec_done_store  <= 1'b0;
      m_vec_done_vstart <= 32'd0;
      m_vec_done_tval   <= 32'd0;
      m_vec_range_valid <= 1'b0;
      m_vec_range_first <= 32'd0;
      m_vec_range_last  <= 32'd0;
      vec_queue.delete();
      vlsu_busy = 1'b0;
      vec_wait = 0;
    end else begin
      m_vec_credit      <= 1'b0;
      m_vec_rsp_valid   <= 1'b0;
      m_vec_sat         <= 1'b0;
      m_vec_clean_valid <= 1'b0;
      m_vec_done_valid  <= 1'b0;
      m_vec_range_valid <= 1'b0;

      if (m_vec_req_valid) begin
        vec_request_t req;
        if (ENABLE_VECTOR == 0) begin
          $display("tb_core: ERROR cycle %0d vector dispatch without vector units", cycle);
          errors++;
        end
        if (vec_queue.size() >= VEC_QUEUE_DEPTH) begin
          $display("tb_core: ERROR cycle %0d vector dispatch into a full queue", cycle);
          errors++;
        end
        req.instr = m_vec_req_instr;
        req.rs1 = m_vec_req_rs1;
        req.rs2 = m_vec_req_rs2;
        req.vtype = m_vec_req_vtype;
        req.vl = m_vec_req_vl;
        req.vstart = m_vec_req_vstart;
        vec_queue.push_back(req);
        vec_dispatched++;
        if (vec_trace)
          $display("tb_core: cycle %0d vector dispatch %08x rs1 %08x vtype %08x vl %0d vstart %0d",
                   cycle, req.instr, req.rs1, req.vtype, req.vl, req.vstart);
      end
      if (vec_queue.size() >= VEC_QUEUE_DEPTH) vec_queue_full_cycles++;

      // the load-store unit reports range, check and completion of its access in order
      if (vlsu_busy) begin
        if (vlsu_range_wait > 0) vlsu_range_wait--;
        if (vlsu_clean_wait > 0) vlsu_clean_wait--;
        if (vlsu_done_wait > 0) vlsu_done_wait--;
        if (!vlsu_range_sent && vlsu_range_wait == 0) begin
          m_vec_range_valid <= 1'b1;
          m_vec_range_first <= vmem_address(vlsu_req, 0);
          m_vec_range_last  <= vmem_address(vlsu_req, int'(vlsu_req.vl)) - 1;
          vlsu_range_sent = 1'b1;
        end else if (vlsu_range_sent && !vlsu_clean_sent && vlsu_clean_wait == 0 &&
                     vlsu_fault_element == int'(vlsu_req.vl)) begin
          m_vec_clean_valid <= 1'b1;
          vlsu_clean_sent = 1'b1;
        end else if (vlsu_range_sent && (vlsu_clean_sent ||
                                         vlsu_fault_element != int'(vlsu_req.vl)) &&
                     vlsu_done_wait == 0) begin
          vmem_perform(vlsu_req, vlsu_fault_element);
          m_vec_done_valid  <= 1'b1;
          m_vec_done_fault  <= vlsu_fault_element != int'(vlsu_req.vl);
          m_vec_done_store  <= vlsu_req.instr[6:0] == OPC_STORE_FP;
          m_vec_done_vstart <= 32'(vlsu_fault_element);
          m_vec_done_tval   <= vmem_address(vlsu_req, vlsu_fault_element);
          if (vlsu_fault_element != int'(vlsu_req.vl)) vlsu_faults++;
          vlsu_busy = 1'b0;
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
          if (!vlsu_busy) begin
            void'(vec_queue.pop_front());
            m_vec_credit <= 1'b1;
            vlsu_req = req;
            vlsu_busy = 1'b1;
            vlsu_range_sent = 1'b0;
            vlsu_clean_sent = 1'b0;
            vlsu_range_wait = $urandom_range(vlsu_delay_max, 0);
            vlsu_clean_wait = vlsu_range_wait + $urandom_range(vlsu_delay_max, 1);
            vlsu_done_wait = vlsu_clean_wait + $urandom_range(vlsu_delay_max, 1);
            vlsu_fault_element = vmem_first_fault(req);
            vlsu_count++;
            vec_wait = $urandom_range(vec_delay_max, 0);
          end
        end else begin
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
    if (vec_dispatched != 0)
      $display("tb_core: %0d vector instructions dispatched, %0d cycles with the queue full",
               vec_dispatched, vec_queue_full_cycles);
    if (vlsu_count != 0)
      $display("tb_core: %0d vector memory accesses, %0d faulted", vlsu_count, vlsu_faults);
    if (vec_queue.size() != 0 || vlsu_busy) begin
      $display("tb_core: ERROR %0d vector instructions left in the queue", vec_queue.size());
      errors++;
    end
  endtask
