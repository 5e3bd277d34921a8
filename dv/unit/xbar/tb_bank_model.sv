// Behavioral bank model that keeps the tri_bank port contract.
`include "tri_defs.vh"

module tb_bank_model #(
    parameter int BANK_ID = 0,
    parameter bit ENABLE_SECDED = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic                  s_req_valid,
    output logic                  s_req_ready,
    input  logic [`TRI_REQ_W-1:0] s_req,
    output logic                  m_rsp_valid,
    output logic [`TRI_RSP_W-1:0] m_rsp,

    input  logic                   ecc_inject_arm,
    input  logic [`TRI_CODE_W-1:0] ecc_inject_mask,
    output logic                   ecc_inject_done,
    output logic                   ecc_corrected,
    output logic                   ecc_uncorrectable,
    output logic [ `TRI_ROW_W-1:0] ecc_row
);

  logic [31:0] mem[`TRI_BANK_ROWS];
  logic busy_reg;
  logic wb_pending_reg;  // read-modify-write accepted in the last cycle
  logic rsp_valid_reg;
  logic [`TRI_RSP_W-1:0] rsp_reg;
  logic [`TRI_NUM_HARTS-1:0] resv_valid;
  logic [`TRI_ROW_W-1:0] resv_row[`TRI_NUM_HARTS];

  // statistics for the testbench
  int unsigned accepted;
  int unsigned port_cycles;

  initial begin
    for (int i = 0; i < `TRI_BANK_ROWS; i++) mem[i] = $urandom;
  end

  assign s_req_ready = rst_n & ~busy_reg;
  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp = rsp_reg;
  assign ecc_inject_done = 1'b0;
  assign ecc_corrected = 1'b0;
  assign ecc_uncorrectable = 1'b0;
  assign ecc_row = '0;

  function automatic logic [31:0] amo(input logic [3:0] op, input logic [31:0] a,
                                      input logic [31:0] b);
    case (op)
      `TRI_OP_AMOSWAP: return b;
      `TRI_OP_AMOADD: return a + b;
      `TRI_OP_AMOXOR: return a ^ b;
      `TRI_OP_AMOAND: return a & b;
      `TRI_OP_AMOOR: return a | b;
      `TRI_OP_AMOMIN: return ($signed(a) < $signed(b)) ? a : b;
      `TRI_OP_AMOMAX: return ($signed(a) > $signed(b)) ? a : b;
      `TRI_OP_AMOMINU: return (a < b) ? a : b;
      default: return (a > b) ? a : b;
    endcase
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] be);
    logic [31:0] r;
    for (int i = 0; i < 4; i++) r[i*8+:8] = be[i] ? data[i*8+:8] : old[i*8+:8];
    return r;
  endfunction

  task automatic clear_resv(input logic [`TRI_ROW_W-1:0] row);
    for (int h = 0; h < `TRI_NUM_HARTS; h++) if (resv_row[h] == row) resv_valid[h] = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      wb_pending_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
      resv_valid = '0;
    end else begin
      // As in tri_bank, a read-modify-write accepted in cycle t writes back
      // in t+2, the only cycle in which the port is not ready.
      rsp_valid_reg <= 1'b0;
      busy_reg <= wb_pending_reg;
      wb_pending_reg <= 1'b0;
      if (s_req_valid) begin
        logic [3:0] op;
        logic [`TRI_ROW_W-1:0] row;
        logic [31:0] data;
        logic [3:0] be;
        logic [5:0] src;
        logic [31:0] old;
        logic [31:0] result;
        logic two_cycles;
        op = s_req[`TRI_REQ_OP_LSB+:4];
        row = s_req[`TRI_REQ_ROW_LSB+:`TRI_ROW_W];
        data = s_req[`TRI_REQ_DATA_LSB+:32];
        be = s_req[`TRI_REQ_BE_LSB+:4];
        src = s_req[`TRI_REQ_SRC_LSB+:6];
        old = mem[row];
        result = 32'd0;
        two_cycles = 1'b0;
        assert (s_req_ready)
        else $error("bank %0d: request while not ready", BANK_ID);
        assert (s_req[`TRI_REQ_BANK_LSB+:5] == BANK_ID[4:0])
        else $error("bank %0d: request for bank %0d", BANK_ID, s_req[`TRI_REQ_BANK_LSB+:5]);
        accepted++;
        if ($test$plusargs("trace_bank"))
          $display(
              "bank %0d: op %0d row %0d src %0d tag %0d",
              BANK_ID,
              op,
              row,
              src,
              s_req[`TRI_REQ_TAG_LSB+:5]
          );
        port_cycles++;
        case (op)
          `TRI_OP_READ: result = old;
          `TRI_OP_WRITE: begin
            mem[row] = merge(old, data, be);
            clear_resv(row);
            two_cycles = (be != 4'hf);
          end
          `TRI_OP_LR: begin
            result = old;
            if (src < 16) begin
              resv_valid[src[3:0]] = 1'b1;
              resv_row[src[3:0]]   = row;
            end
          end
          `TRI_OP_SC: begin
            if (src < 16 && resv_valid[src[3:0]] && resv_row[src[3:0]] == row) begin
              mem[row] = data;
              clear_resv(row);
              result = `TRI_SC_SUCCESS;
            end else begin
              result = `TRI_SC_FAIL;
            end
            if (src < 16) resv_valid[src[3:0]] = 1'b0;
          end
          default: begin
            result   = old;
            mem[row] = amo(op, old, data);
            clear_resv(row);
            two_cycles = 1'b1;
          end
        endcase
        if (two_cycles) port_cycles++;
        wb_pending_reg <= two_cycles;
        rsp_valid_reg <= 1'b1;
        rsp_reg <= {
          result,
          1'b0,
          s_req[`TRI_REQ_CLS_LSB],
          s_req[`TRI_REQ_SRC_LSB+:6],
          s_req[`TRI_REQ_TAG_LSB+:5]
        };
      end
    end
  end

  wire unused_bank = &{1'b0, ecc_inject_arm, ecc_inject_mask, ENABLE_SECDED};

endmodule
