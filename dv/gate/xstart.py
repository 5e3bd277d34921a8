#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

# Every output is checked unless it is payload, that is a field of a transfer
# that a valid or strobe of the same block qualifies, so a control output is
# checked whatever its name. The inputs are unknown during reset, as the
# neighbouring blocks start from X as well, and idle afterwards, so only the
# reset can make the checked outputs known in the first cycle after it.

# Names that always mark a control output, even where a payload field ends them
# (boot_addr, pmp_addr, ecc_inject_mask)
CONTROL = re.compile(
    r"(valid|ready|credit|irq|drained|enable|inject|corrected|uncorrectable|pulse|region_cfg|"
    r"boot_addr|pmp|mtime)"
)

# Payload fields by the last word of the name, with the AXI channel letters.
# A request or response bus X whose valid is the output X_valid is payload as
# well (m_rsp beside m_rsp_valid).
PAYLOAD = re.compile(
    r"(^|_)((aw|ar|w|r|b)?(addr|data\d*|strb|id|len|size|burst|lock|cache|prot|last|resp)|"
    r"be|tag|mask|instr|op|dest|dst|src|index)$|(rsp|_r|_b|fetch)_(err|decerr)$"
)

# Payload with a block's own field names
PAYLOAD_BY_BLOCK = {
    "tri_dbg": [
        (
            ["m_dbg_cmd_core", "m_dbg_fetch_core"],
            "hart of the command or fetch response, qualified by m_dbg_cmd_start or m_dbg_fetch_valid",
        ),
    ],
    "tri_core": [
        (
            ["m_vec_req_rs1", "m_vec_req_rs2", "m_vec_req_vtype", "m_vec_req_vl", "m_vec_req_vstart",
             "m_vec_req_vxrm", "m_vec_req_checked"],
            "operands and vector state of the request, qualified by m_vec_req_valid",
        ),
        (["m_vec_probe_word", "m_vec_probe_store"], "probe fields, qualified by m_vec_probe_valid"),
        (["dbg_done_exception"], "result of the debug command, qualified by dbg_done_valid"),
    ],
    "tri_bank": [
        (["ecc_row"], "row of the ECC event, qualified by ecc_corrected and ecc_uncorrectable"),
    ],
    "tri_net_req_link": [
        (["m_lane_req"], "requests of the lanes, qualified by m_lane_valid"),
    ],
    "tri_net_rsp_link": [
        (["m_lane_rsp"], "responses of the lanes, qualified by m_lane_valid"),
    ],
    "tri_net_sys_port": [
        (["m_quad"], "quad requests, qualified by m_quad_valid"),
    ],
    "tri_sysnode_regbus": [
        (["m_reg_write"], "direction of the register access, qualified by the m_reg valids"),
    ],
    "tri_axi": [
        (["m_host_req_write"], "direction of the host request, qualified by m_host_req_valid"),
    ],
    "tri_vec_perm": [
        (["m_rd_reg", "m_wr_reg"], "register numbers, qualified by m_rd_valid and m_wr_valid"),
    ],
    "tri_vec_alu_seq": [
        (["rd_a_reg", "rd_b_reg"], "register file read addresses, as a read has no side effect"),
        (["rel_wr_entry", "rel_wr_reg"], "released entry and register, qualified by rel_wr"),
        (["done_entry"], "finished entry, qualified by done_valid"),
        (["wr_reg"], "register number, qualified by wr_valid"),
    ],
    "tri_vec_md_seq": [
        (["rd_a_reg", "rd_b_reg", "rd_d_reg"], "register file read addresses, as a read has no side effect"),
        (["rel_wr_entry", "rel_wr_reg"], "released entry and register, qualified by rel_wr"),
        (["done_entry"], "finished entry, qualified by done_valid"),
        (["wr_reg"], "register number, qualified by wr_valid"),
    ],
    "tri_vlsu": [
        (["m_rd_slot", "m_rd_reg"], "read slot and register, qualified by m_rd_valid"),
        (["m_wr_slot", "m_wr_reg"], "write slot and register, qualified by m_wr_valid"),
        (["m_done_slot"], "finished slot, qualified by m_done"),
        (
            ["m_check_fault", "m_check_trim", "m_check_misaligned", "m_check_vstart",
             "m_check_tval"],
            "outcome of the element checks, qualified by m_check_valid",
        ),
        (
            ["m_range_store", "m_range_indexed", "m_range_first", "m_range_last"],
            "address range of the instruction, qualified by m_range_valid",
        ),
        (["m_probe_hit"], "probe result, qualified by m_probe_done"),
    ],
    "tri_dma_chan": [
        (["m_quad_tile", "m_quad_req"], "target tile and requests, qualified by m_quad_valid"),
    ],
    "tri_dma_ctrl": [
        (["ch_desc_ptr"], "first descriptor, qualified by ch_start"),
        (["m_aw_channel"], "channel of the write address, qualified by m_aw_valid"),
        (["m_quad_tile", "m_quad_req"], "target tile and requests, qualified by m_quad_valid"),
    ],
    "tri_vec_issue": [
        (
            ["cand_instr", "cand_sew", "cand_vlmul", "cand_vl", "cand_vstart", "cand_vxrm",
             "dec_alu_op", "dec_form", "dec_use_vs2", "dec_use_vs1", "dec_ext_signed",
             "dec_mask_en", "dec_v0_data", "dec_fxp", "dec_md_div", "dec_md_wide",
             "dec_md_vd_read", "dec_vl", "dec_scalar"],
            "instruction at the head of the queue and its decode, qualified by m_alu_valid, "
            "m_md_valid and m_perm_valid",
        ),
        (["m_alu_entry", "m_md_entry"], "issued entry, qualified by m_alu_valid and m_md_valid"),
        (
            ["trace_wr_seq", "trace_done_seq"],
            "sequence numbers for the trace, qualified by the write valids and trace_done_valid",
        ),
    ],
}

RESET_CYCLES = 8
CHECK_CYCLES = 32

DECLARATION = re.compile(r"^(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)$")


def read_ports(netlist, top):
    """Ports of the top module as (direction, width, name), in netlist order."""
    text = open(netlist).read()
    match = re.search(
        r"\bmodule\s+" + re.escape(top) + r"\s*\((.*?)\)\s*;(.*?)\bendmodule\b", text, re.S
    )
    if not match:
        sys.exit(f"xstart: no module {top} in {netlist}")
    header = [name.strip() for name in match.group(1).split(",") if name.strip()]
    body = re.sub(r"\(\*.*?\*\)", "", match.group(2), flags=re.S)
    ports = []
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        if not re.match(r"(input|output|inout)\b", statement):
            continue
        declaration = DECLARATION.match(statement)
        if not declaration:
            sys.exit(f"xstart: unparsed port declaration in {top}: {statement}")
        direction, msb, lsb, names = declaration.groups()
        if direction == "inout":
            sys.exit(f"xstart: inout port in {top}: {statement}")
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        for name in names.split(","):
            ports.append((direction, width, name.strip()))
    declared = [p[2] for p in ports]
    if not ports:
        sys.exit(f"xstart: no ports found in module {top}")
    if sorted(header) != sorted(declared):
        missing = sorted(set(header) ^ set(declared))
        sys.exit(f"xstart: ports of {top} in the header and the declarations differ: {' '.join(missing)}")
    return ports


def select(top, ports, pattern):
    """Checked and excluded outputs, the latter with the reason."""
    outputs = [p for p in ports if p[0] == "output"]
    if not outputs:
        sys.exit(f"xstart: {top} has no outputs")
    if pattern:
        checked = [p for p in outputs if pattern.search(p[2])]
        excluded = [(p, "not named by the pattern") for p in outputs if not pattern.search(p[2])]
        return checked, excluded

    names = {p[2] for p in outputs}
    listed = {}
    for group, reason in PAYLOAD_BY_BLOCK.get(top, []):
        for name in group:
            if name not in names:
                sys.exit(f"xstart: payload list of {top} names {name}, which is not an output")
            listed[name] = reason
    checked = []
    excluded = []
    for port in outputs:
        name = port[2]
        if CONTROL.search(name):
            checked.append(port)
        elif name in listed:
            excluded.append((port, listed[name]))
        elif PAYLOAD.search(name):
            excluded.append((port, "payload field by name"))
        elif re.search(r"_(req|rsp)$", name) and name + "_valid" in names:
            excluded.append((port, f"bus qualified by {name}_valid"))
        else:
            checked.append(port)
    return checked, excluded


def testbench(top, ports, checked):
    inputs = [p for p in ports if p[0] == "input" and p[2] not in ("clk", "rst_n")]
    names = {p[2] for p in ports}
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"xstart: {top} lacks clk or rst_n")

    lines = ["`timescale 1ns / 10ps", "module tb_xstart;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    for _, width, name in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {{{width}{{1'bx}}}};")
    for _, width, name in (p for p in ports if p[0] == "output"):
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  integer cycle;")
    lines.append("  integer errors = 0;")
    lines.append("")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines.append("  );")
    lines.append("")
    lines.append("  always #1.5 clk = ~clk;")
    lines.append("")
    lines.append("  task check_outputs;")
    lines.append("    begin")
    for _, _, name in checked:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f'        $display("cycle %0d: {name} = %b", cycle, {name});')
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f"    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) @(posedge clk);")
    lines.append("    @(negedge clk);")
    for _, width, name in inputs:
        lines.append(f"    {name} = {width}'d0;")
    lines.append("    rst_n = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      #1;")
    lines.append("      check_outputs;")
    lines.append("      @(negedge clk);")
    lines.append("    end")
    lines.append("    if (errors == 0)")
    lines.append(
        f'      $display("XSTART PASS {top}: {len(checked)} outputs known for {CHECK_CYCLES} cycles after reset");'
    )
    lines.append("    else")
    lines.append(f'      $display("XSTART FAIL {top}: %0d unknown output samples", errors);')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True, help="folder of the platform cell models")
    parser.add_argument("--model", action="append", default=[], help="RAM macro model")
    parser.add_argument("--work", required=True)
    parser.add_argument("--outputs", help="pattern of the outputs to check, for a block whose "
                        "outputs are all register state")
    args = parser.parse_args()
    pattern = re.compile(args.outputs) if args.outputs else None

    os.makedirs(args.work, exist_ok=True)
    ports = read_ports(args.netlist, args.top)
    checked, excluded = select(args.top, ports, pattern)
    if not checked:
        sys.exit(f"xstart: {args.top} has no output to check")
    print(f"xstart: {args.top}, checked: {' '.join(p[2] for p in checked)}")
    for port, reason in excluded:
        print(f"xstart: {args.top}, excluded {port[2]}: {reason}")

    bench = os.path.join(args.work, "tb_xstart.v")
    with open(bench, "w") as out:
        out.write(testbench(args.top, ports, checked))

    cells = sorted(
        os.path.join(args.cells, name)
        for name in os.listdir(args.cells)
        if "RVT" in name and name.endswith(".v")
    )
    if not cells:
        sys.exit(f"xstart: no RVT cell models in {args.cells}")
    cells.append(os.path.join(args.cells, "empty.v"))
    image = os.path.join(args.work, "xstart.vvp")
    subprocess.run(
        ["iverilog", "-g2005", "-o", image, "-s", "tb_xstart", bench, args.netlist, *args.model, *cells],
        check=True,
    )
    run = subprocess.run(["vvp", "-n", image], capture_output=True, text=True)
    print(run.stdout, end="")
    print(run.stderr, end="", file=sys.stderr)
    if run.returncode != 0 or f"XSTART PASS {args.top}" not in run.stdout:
        sys.exit(1)


if __name__ == "__main__":
    main()
