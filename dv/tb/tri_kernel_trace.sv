// Cycle classes of each hart's vector unit for the kernel's rate trace (+kernel_trace).
`include "tri_vec_defs.vh"

package tri_kernel_trace_pkg;

  // CLASSES
  // Listed in priority order: a cycle takes the first class that applies.
  typedef enum int {
    KT_MUL,
    KT_MD_ISSUE,
    KT_WAIT_LOAD,
    KT_WAIT_STORE,
    KT_WAIT_SLIDE,
    KT_WAIT_ALU,
    KT_WAIT_MUL,
    KT_NO_TAG,
    KT_UNIT_MUL,
    KT_UNIT_SLIDE,
    KT_UNIT_VLSU,
    KT_UNIT_ALU,
    KT_BANK,
    KT_CORE_CREDIT,
    KT_CORE_FETCH,
    KT_CORE_LOAD_USE,
    KT_CORE_VMEM,
    KT_CORE_MEM,
    KT_CORE_FENCE,
    KT_CORE_SCALAR,
    KT_CORE_VSET,
    KT_CORE_VECTOR,
    KT_CORE_OTHER,
    KT_BARRIER,
    KT_FINISHED,
    KT_UNLOGGED,
    KT_COUNT
  } kt_class_e;

  localparam int HARTS = 16;
  localparam int WINDOWS = 5;

  function automatic string class_name(int c);
    case (c)
      KT_MUL:           return "multiplier busy";
      KT_MD_ISSUE:      return "multiply-add issues to the idle sequencer";
      KT_WAIT_LOAD:     return "multiply-add waits on load data";
      KT_WAIT_STORE:    return "multiply-add waits on a store read";
      KT_WAIT_SLIDE:    return "multiply-add waits on a slide";
      KT_WAIT_ALU:      return "multiply-add waits on the ALU";
      KT_WAIT_MUL:      return "multiply-add waits on a multiply";
      KT_NO_TAG:        return "no free in-flight tag";
      KT_UNIT_MUL:      return "head waits for the multiplier slot";
      KT_UNIT_SLIDE:    return "head waits for the permutation unit";
      KT_UNIT_VLSU:     return "head waits for tri_vlsu";
      KT_UNIT_ALU:      return "head waits for the ALU";
      KT_BANK:          return "load-store request not granted";
      KT_CORE_CREDIT:   return "core waits for a queue credit";
      KT_CORE_FETCH:    return "core fetch stall";
      KT_CORE_LOAD_USE: return "core load-use stall";
      KT_CORE_VMEM:     return "core holds on vector memory order";
      KT_CORE_MEM:      return "core scalar access not accepted";
      KT_CORE_FENCE:    return "core FENCE drain";
      KT_CORE_SCALAR:   return "core scalar instruction";
      KT_CORE_VSET:     return "core vsetvli";
      KT_CORE_VECTOR:   return "core vector instruction";
      KT_CORE_OTHER:    return "core other";
      KT_BARRIER:       return "barrier wait";
      KT_FINISHED:      return "finished, the run goes on";
      KT_UNLOGGED:      return "not classified";
      default:          return "unknown class";
    endcase
  endfunction

  // The simulator keeps class methods as one body, so the log and its report live in a class.
  class kernel_trace;
    static bit enabled;
    static byte unsigned class_log[HARTS][int unsigned];  // class of each hart by mtime

    // Windows from the run's first start to its last finish, split at the hart's own stamps.
    // Outside the passes a cycle that the core holds counts as barrier wait, unless it is the
    // FENCE drain, because the vector unit has nothing left to do then. After its finish the
    // hart only waits for the others.
    static function void report_hart(string run, int hart, logic [31:0] stamp[4],
                                      logic [31:0] first, logic [31:0] last);
      int counts[WINDOWS][KT_COUNT];
      logic [31:0] bound[WINDOWS+1];
      string window[WINDOWS];
      bound  = '{first, stamp[0], stamp[1], stamp[2], stamp[3], last};
      window = '{"before start", "horizontal", "between passes", "vertical", "after finish"};
      for (int w = 0; w < WINDOWS; w++) begin
        for (int c = 0; c < KT_COUNT; c++) counts[w][c] = 0;
        for (logic [31:0] t = bound[w]; t < bound[w+1]; t++) begin
          int c;
          c = class_log[hart].exists(t) ? int'(class_log[hart][t]) : int'(KT_UNLOGGED);
          if ((w == 0 || w == 2) && c >= KT_CORE_CREDIT && c < KT_BARRIER && c != KT_CORE_FENCE)
            c = KT_BARRIER;
          if (w == WINDOWS - 1 && c != KT_UNLOGGED) c = KT_FINISHED;
          counts[w][c]++;
        end
      end
      $display("KTRACE %shart %0d cycles: %s %0d, %s %0d, %s %0d, %s %0d, %s %0d", run, hart,
               window[0], bound[1] - bound[0], window[1], bound[2] - bound[1], window[2],
               bound[3] - bound[2], window[3], bound[4] - bound[3], window[4],
               bound[5] - bound[4]);
      if (counts[1][KT_UNLOGGED] + counts[2][KT_UNLOGGED] + counts[3][KT_UNLOGGED] != 0)
        tri_tb_pkg::tb_error($sformatf("kernel trace: hart %0d has cycles without a class", hart));
      for (int c = 0; c < KT_COUNT; c++) begin
        if (counts[0][c] + counts[1][c] + counts[2][c] + counts[3][c] + counts[4][c] == 0)
          continue;
        $display("KTRACE %shart %0d | %-42s | %5d | %5d | %5d | %5d | %5d", run, hart,
                 class_name(c), counts[0][c], counts[1][c], counts[2][c], counts[3][c],
                 counts[4][c]);
      end
    endfunction
  endclass

endpackage

module tri_kernel_trace_mon #(
    parameter int HART = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] mtime
);
  import tri_kernel_trace_pkg::*;

  localparam int TILE = HART / 4;
  localparam int CORE = HART % 4;

`define KT_HART tb_cluster.dut.gen_tile[TILE].u_tile.gen_core[CORE]
`define KT_VEC `KT_HART.g_vec.u_vec
`define KT_MD `KT_VEC.u_md
`define KT_ISSUE `KT_VEC.u_issue
`define KT_CORE `KT_HART.u_core

  // UNIT OF EVERY TAG
  typedef enum int {
    UNIT_ALU,
    UNIT_MD,
    UNIT_PERM,
    UNIT_LOAD,
    UNIT_STORE
  } unit_e;

  localparam int TAGS = 8;
  localparam logic [6:0] OPCODE_LOAD_FP = 7'b0000111;

  unit_e tag_unit[TAGS];

  always @(posedge clk) begin
    if (`KT_ISSUE.tag_take) begin
      if (`KT_ISSUE.alu_take) tag_unit[`KT_ISSUE.new_tag] <= UNIT_ALU;
      else if (`KT_ISSUE.md_take) tag_unit[`KT_ISSUE.new_tag] <= UNIT_MD;
      else if (`KT_ISSUE.perm_take) tag_unit[`KT_ISSUE.new_tag] <= UNIT_PERM;
      else if (`KT_VEC.cand_instr[6:0] == OPCODE_LOAD_FP) tag_unit[`KT_ISSUE.new_tag] <= UNIT_LOAD;
      else tag_unit[`KT_ISSUE.new_tag] <= UNIT_STORE;
    end
  end

  // MULTIPLY-ADD STALL
  // The older tag that holds a register the sequencer's read step needs, by its unit
  function automatic kt_class_e md_blocker();
    logic [31:0] reads;
    logic [31:0] writes;
    logic [ 2:0] tag;
    bit          found[UNIT_STORE+1];
    reads  = 32'd1 << `KT_VEC.md_rd_a_reg;
    writes = 32'd1 << `KT_VEC.md_rd_d_reg;
    if (`KT_MD.use_vs1_reg) reads |= 32'd1 << `KT_VEC.md_rd_b_reg;
    if (`KT_MD.mask_en_reg) reads |= 32'd1;
    tag = `KT_ISSUE.md_sb_tag;
    for (int u = 0; u <= UNIT_STORE; u++) found[u] = 0;
    for (int k = 0; k < TAGS; k++) begin
      if (!`KT_ISSUE.tag_older_reg[tag][k]) continue;
      if (|(`KT_ISSUE.pend_write_reg[k] & (reads | writes)) ||
          |(`KT_ISSUE.pend_read_reg[k] & writes))
        found[tag_unit[k]] = 1;
    end
    if (found[UNIT_LOAD]) return KT_WAIT_LOAD;
    if (found[UNIT_PERM]) return KT_WAIT_SLIDE;
    if (found[UNIT_ALU]) return KT_WAIT_ALU;
    if (found[UNIT_MD]) return KT_WAIT_MUL;
    if (found[UNIT_STORE]) return KT_WAIT_STORE;
    return KT_UNLOGGED;
  endfunction

  // CORE STATE WHEN NO MULTIPLY-ADD IS WAITING IN THE UNIT
  function automatic kt_class_e core_class();
    if (`KT_CORE.e_valid && !`KT_CORE.e_fire) begin
      if (`KT_CORE.e_is_fence) return KT_CORE_FENCE;
      if (`KT_CORE.credit_wait) return KT_CORE_CREDIT;
      if (`KT_CORE.wait_vmem) return KT_CORE_VMEM;
      if (`KT_CORE.wait_memory) return `KT_CORE.vmem_hold ? KT_CORE_VMEM : KT_CORE_MEM;
      return KT_CORE_OTHER;
    end
    if (`KT_CORE.e_valid) begin
      if (`KT_CORE.e_is_vset) return KT_CORE_VSET;
      if (`KT_CORE.e_is_vector || `KT_CORE.e_is_vmem) return KT_CORE_VECTOR;
      return KT_CORE_SCALAR;
    end
    if (`KT_CORE.d_scoreboard_stall) return KT_CORE_LOAD_USE;
    return KT_CORE_FETCH;
  endfunction

  // CLASS OF THE CYCLE
  function automatic kt_class_e cycle_class();
    logic head;
    head = `KT_ISSUE.cand_valid && !`KT_ISSUE.issue_fire;
    if (`KT_MD.fire) return KT_MUL;
    if (`KT_MD.busy_reg) return md_blocker();
    if (`KT_ISSUE.md_take) return KT_MD_ISSUE;
    if (head && !`KT_ISSUE.dec_no_work) begin
      if (!`KT_ISSUE.tag_free) return KT_NO_TAG;
      case (`KT_ISSUE.dec_unit)
        `TRI_VEC_UNIT_MD:   return KT_UNIT_MUL;
        `TRI_VEC_UNIT_PERM: return KT_UNIT_SLIDE;
        `TRI_VEC_UNIT_VLSU: return KT_UNIT_VLSU;
        `TRI_VEC_UNIT_ALU:  return KT_UNIT_ALU;
        default:            return KT_NO_TAG;
      endcase
    end
    if (`KT_HART.g_vec.u_vlsu.m_mem_req_valid && !`KT_HART.g_vec.u_vlsu.m_mem_req_ready)
      return KT_BANK;
    return core_class();
  endfunction

  initial begin
    if ($test$plusargs("kernel_trace")) kernel_trace::enabled = 1;
  end

  always @(posedge clk) begin
    if (kernel_trace::enabled && rst_n)
      kernel_trace::class_log[HART][mtime[31:0]] = 8'(cycle_class());
  end

`undef KT_CORE
`undef KT_ISSUE
`undef KT_MD
`undef KT_VEC
`undef KT_HART

endmodule
