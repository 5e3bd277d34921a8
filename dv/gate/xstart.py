#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

# Outputs that qualify or steer transfers, raise interrupts or hold configuration.
# Payload outputs (data, addresses, tags) may stay unknown until a transfer
# loads them. The inputs are unknown during reset, as the neighbouring blocks
# start from X as well, and idle afterwards, so only the reset can make the
# control outputs known in the first cycle after it.
CONTROL = re.compile(
    r"(valid|ready|credit|irq|drained|enable|inject|corrected|uncorrectable|pulse|region_cfg|"
    r"boot_addr|mtime)"
)

RESET_CYCLES = 8
CHECK_CYCLES = 32


def read_ports(netlist, top):
    """Ports of the top module as (direction, width, name), in netlist order."""
    text = open(netlist).read()
    match = re.search(r"\bmodule\s+" + re.escape(top) + r"\b(.*?)\bendmodule\b", text, re.S)
    if not match:
        sys.exit(f"xstart: no module {top} in {netlist}")
    ports = []
    for direction, msb, lsb, names in re.findall(
        r"^\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*([^;]+);", match.group(1), re.M
    ):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        for name in names.split(","):
            ports.append((direction, width, name.strip()))
    if not ports:
        sys.exit(f"xstart: no ports found in module {top}")
    return ports


def testbench(top, ports, pattern, label):
    inputs = [p for p in ports if p[0] == "input" and p[2] not in ("clk", "rst_n")]
    control = [p for p in ports if p[0] == "output" and pattern.search(p[2])]
    if not control:
        sys.exit(f"xstart: {top} has no {label}")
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
    for _, _, name in control:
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
        f'      $display("XSTART PASS {top}: {len(control)} {label}s known for {CHECK_CYCLES} cycles after reset");'
    )
    lines.append("    else")
    lines.append(f'      $display("XSTART FAIL {top}: %0d unknown {label} samples", errors);')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", control


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True, help="folder of the platform cell models")
    parser.add_argument("--model", action="append", default=[], help="RAM macro model")
    parser.add_argument("--work", required=True)
    parser.add_argument("--outputs", help="pattern of the outputs to check, for a block whose "
                        "outputs are all register state rather than control")
    args = parser.parse_args()
    pattern = re.compile(args.outputs) if args.outputs else CONTROL
    label = "checked output" if args.outputs else "control output"

    os.makedirs(args.work, exist_ok=True)
    ports = read_ports(args.netlist, args.top)
    text, control = testbench(args.top, ports, pattern, label)
    bench = os.path.join(args.work, "tb_xstart.v")
    with open(bench, "w") as out:
        out.write(text)
    print(f"xstart: {args.top}, {label}s: {' '.join(p[2] for p in control)}")

    cells = sorted(
        os.path.join(args.cells, name)
        for name in os.listdir(args.cells)
        if "RVT" in name and name.endswith(".v")
    )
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
