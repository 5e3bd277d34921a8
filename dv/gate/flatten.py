#!/usr/bin/env python3
import argparse
import gzip
import os
import re
import subprocess
import sys

# Cells without logic, dropped before flattening
PHYSICAL = ("TAPCELL", "FILLER", "DECAP")


def fail(message):
    sys.exit(f"flatten: {message}")


def read_text(path):
    if not os.path.isfile(path):
        fail(f"no file {path}")
    if path.endswith(".gz"):
        with gzip.open(path, "rt") as handle:
            return handle.read()
    with open(path) as handle:
        return handle.read()


# LIBERTY GROUPS
def group_end(text, index):
    """Index just past the brace that closes the group opened before index."""
    depth = 1
    brace = re.compile(r"[{}]")
    while depth:
        match = brace.search(text, index)
        if not match:
            fail("unbalanced braces in a Liberty file")
        depth += 1 if match.group() == "{" else -1
        index = match.end()
    return index


def top_level(body):
    """The attributes of a group without its nested groups."""
    out = []
    index = 0
    for match in re.finditer(r"\{", body):
        if match.start() < index:
            continue
        out.append(body[index : match.start()])
        index = group_end(body, match.end())
    out.append(body[index:])
    return "".join(out)


def cell_groups(text):
    """Each cell of a Liberty file as its name and body."""
    cells = {}
    for match in re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", text):
        cells[match.group(1)] = text[match.end() : group_end(text, match.end()) - 1]
    return cells


def attribute(body, name):
    match = re.search(r"\b" + name + r"\s*:\s*\"?([^;\"]*)\"?\s*;", body)
    return match.group(1).strip() if match else None


def sequential_group(body):
    """The ff group and pins of a cell, None for a combinational cell."""
    if re.search(r"\b(latch|statetable|ff_bank|latch_bank)\s*\(", body):
        return {"unsupported": True}
    match = re.search(r"\bff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)\s*\{", body)
    if not match:
        return None
    group = top_level(body[match.end() : group_end(body, match.end()) - 1])
    ff = {"state": match.group(1), "inverse": match.group(2), "pins": {}}
    for name in ("clocked_on", "next_state", "clear", "preset", "clear_preset_var1"):
        ff[name] = attribute(group, name)
    for pin in re.finditer(r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", body):
        pin_body = top_level(body[pin.end() : group_end(body, pin.end()) - 1])
        ff["pins"][pin.group(1)] = (attribute(pin_body, "direction"),
                                    attribute(pin_body, "function"))
    return ff


def verilog_expression(expression, names):
    """A Liberty Boolean function as a Verilog expression over names."""
    tokens = re.findall(r"\s*([\w]+|[!'()*&+|^]|\S)", expression)
    out = []
    for token in tokens:
        if re.fullmatch(r"\w+", token):
            if token not in names:
                fail(f"unknown name {token} in function {expression}")
            out.append(names[token])
        elif token in "!()^":
            out.append({"!": "~"}.get(token, token))
        elif token in "*&":
            out.append("&")
        elif token in "+|":
            out.append("|")
        else:
            fail(f"cannot read function {expression}")
    return " ".join(out)


# FLOP CHECK
# Each flop cell the netlist uses is simulated as Yosys read it from the
# Liberty file, against a model written here from the same ff group, on random
# data, clock, clear and preset sequences.
def flop_check(cell, ff, model, work):
    inputs = [p for p, (d, _) in ff["pins"].items() if d == "input"]
    outputs = [p for p, (d, f) in ff["pins"].items() if d == "output"]
    names = {p: f"in_{p}" for p in inputs}
    state = dict(names)
    state[ff["state"]] = "iq"
    state[ff["inverse"]] = "~iq"
    clock = verilog_expression(ff["clocked_on"], names)
    data = verilog_expression(ff["next_state"], names)
    clear = verilog_expression(ff["clear"], names) if ff["clear"] else "1'b0"
    preset = verilog_expression(ff["preset"], names) if ff["preset"] else "1'b0"
    both = {"L": "1'b0", "H": "1'b1", "N": "iq", "T": "~iq", "X": "1'bx"}.get(
        ff["clear_preset_var1"] or "X"
    )
    lines = [f"module tb_{cell};"]
    lines += [f"  reg in_{p};" for p in inputs]
    lines += [f"  wire out_{p};" for p in outputs]
    lines += ["  reg iq, clock_before, next_data;", "  integer step, errors;", ""]
    ports = ", ".join(f".{p}(in_{p})" for p in inputs) + ", " + ", ".join(
        f".{p}(out_{p})" for p in outputs
    )
    lines += [f"  {cell} u_cell ({ports});", ""]
    lines += ["  task settle;", "    begin", "      #1;"]
    lines += [f"      if ({clear} && {preset}) iq = {both};",
              f"      else if ({clear}) iq = 1'b0;",
              f"      else if ({preset}) iq = 1'b1;",
              f"      else if (!clock_before && ({clock})) iq = next_data;",
              f"      clock_before = {clock};",
              "      #1;"]
    for p in outputs:
        expected = verilog_expression(ff["pins"][p][1], state)
        lines += [f"      if (^({expected}) !== 1'bx && out_{p} !== ({expected})) begin",
                  f"        errors = errors + 1;",
                  f"        if (errors <= 5)",
                  f"          $display(\"step %0d: {p} = %b, Liberty gives %b\", step, out_{p}, {expected});",
                  "      end"]
    lines += ["    end", "  endtask", "", "  initial begin", "    errors = 0;"]
    lines += [f"    in_{p} = 1'b1;" for p in inputs]
    lines += [f"    clock_before = {clock};", "    iq = 1'bx;"]
    lines += ["    for (step = 0; step < 4000; step = step + 1) begin"]
    clock_pins = [p for p in inputs if re.search(r"\b" + p + r"\b", ff["clocked_on"])]
    other_pins = [p for p in inputs if p not in clock_pins]
    lines += ["      if (step % 2 == 0) begin"]
    for p in other_pins:
        # Clear and preset pins are mostly left inactive, so the clock decides
        lines += [f"        in_{p} = ($random % 8 == 0) ? ~in_{p} : in_{p};"
                  if re.search(r"\b" + p + r"\b", f"{ff['clear'] or ''} {ff['preset'] or ''}")
                  else f"        in_{p} = $random;"]
    lines += ["      end else begin"]
    lines += [f"        in_{p} = ~in_{p};" for p in clock_pins]
    lines += ["      end", f"      next_data = {data};", "      settle;", "    end"]
    lines += [f"    if (errors == 0) $display(\"FLOP PASS {cell}\");",
              f"    else $display(\"FLOP FAIL {cell}: %0d errors\", errors);",
              "    $finish;", "  end", "endmodule"]
    bench = os.path.join(work, f"tb_{cell}.v")
    with open(bench, "w") as out:
        out.write("\n".join(lines) + "\n")
    image = os.path.join(work, f"tb_{cell}.vvp")
    build = subprocess.run(["iverilog", "-g2005", "-o", image, "-s", f"tb_{cell}", bench, model])
    if build.returncode != 0:
        fail(f"the check of flop cell {cell} did not compile")
    run = subprocess.run(["vvp", "-n", image], capture_output=True, text=True)
    if run.returncode != 0 or f"FLOP PASS {cell}" not in run.stdout:
        print(run.stdout, end="")
        fail(f"flop cell {cell} does not follow its Liberty ff group")
    return (f"{cell}: {ff['state']} on {ff['clocked_on']} from {ff['next_state']}, clear "
            f"{ff['clear'] or 'none'}, preset {ff['preset'] or 'none'}, outputs "
            + ", ".join(f"{p} = {ff['pins'][p][1]}" for p in outputs))


# MACRO STUBS
def macro_stub(path):
    """Module header of a macro model as an empty module, so Yosys keeps it a black box."""
    text = read_text(path)
    match = re.search(r"\bmodule\s+(\w+)\s*(#\s*\(.*?\)\s*)?\((.*?)\)\s*;", text, re.S)
    if not match:
        fail(f"no module header in {path}")
    ports = re.sub(r"\boutput\s+reg\b", "output wire", match.group(3))
    return match.group(1), f"module {match.group(1)} ({ports});\nendmodule\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True, help="module of the netlist to flatten")
    parser.add_argument("--name", required=True, help="name of the flattened module")
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("--macro", action="append", default=[], help="RAM macro model")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    work = os.path.splitext(args.out)[0] + "_work"
    os.makedirs(work, exist_ok=True)
    module = args.module.lstrip("\\")
    if not re.fullmatch(r"[^\s]+", module):
        fail(f"cannot use module name {args.module!r}")
    netlist = read_text(args.netlist)
    if not re.search(r"\bmodule\s+\\?" + re.escape(module) + r"(?=[\s(;])", netlist):
        fail(f"no module {module} in {args.netlist}")

    # SEQUENTIAL CELLS OF THE LIBRARY
    cells = {}
    for path in args.liberty:
        cells.update(cell_groups(read_text(path)))
    flops, unsupported = {}, set()
    for cell, body in cells.items():
        ff = sequential_group(body)
        if ff and ff.get("unsupported"):
            unsupported.add(cell)
        elif ff:
            flops[cell] = ff

    # YOSYS
    # Read without -lib, each Liberty cell becomes a module with its logic,
    # flops from ff groups, which flatten then dissolves together with the
    # netlist's own submodules. Cells without a function on an output are
    # skipped, so a netlist using one stops at the hierarchy check. The top is
    # renamed through -top, because an escaped name such as
    # tri_tile$tri_cluster.gen_tile[0].u_tile is not a valid selection pattern.
    macros = []
    stubs = os.path.join(work, "macros.v")
    with open(stubs, "w") as out:
        for path in args.macro:
            name, stub = macro_stub(path)
            macros.append(name)
            out.write(stub)
    flop_models = os.path.join(work, "flop_cells.v")
    used_list = os.path.join(work, "modules.txt")
    script = [f"read_liberty -ignore_miss_func {path}" for path in args.liberty]
    script += [f"select {' '.join(sorted(flops))}",
               f"write_verilog -noattr -selected {flop_models}",
               "select -clear"]
    if macros:
        script += [f"read_verilog -lib {stubs}"]
    script += [
        f"read_verilog {args.netlist}",
        "delete " + " ".join(f"t:{p}*" for p in PHYSICAL),
        f"hierarchy -check -top {module}",
        f"tee -q -o {used_list} ls",
        # A hierarchical netlist marks its kept modules, which flatten would
        # otherwise leave as they are.
        "setattr -mod -unset keep_hierarchy",
        "flatten -noscopeinfo",
        f"rename -top {args.name}",
        f"hierarchy -top {args.name}",
        "opt_clean",
        f"select -assert-none {args.name}/t:* {args.name}/t:$* %d "
        + " ".join(f"{args.name}/t:{m} %d" for m in macros),
        "check -assert",
        "tee -o " + os.path.join(work, "stat.txt") + " stat",
        f"write_verilog -noattr {args.out}",
    ]
    script_path = os.path.join(work, "flatten.ys")
    with open(script_path, "w") as out:
        out.write("\n".join(script) + "\n")
    log = os.path.join(work, "yosys.log")
    run = subprocess.run(["yosys", "-q", "-l", log, "-s", script_path], capture_output=True,
                         text=True)
    if run.returncode != 0:
        print(run.stdout + run.stderr, end="")
        fail(f"Yosys failed, log {log}")

    # CELLS OF THE NETLIST
    listed = set(re.findall(r"^\s+(\S+)$", read_text(used_list), re.M))
    used = listed & set(cells)
    submodules = listed - set(cells) - set(macros) - {"\\" + module, module}
    if used & unsupported:
        fail("latch or state-table cells are not modelled: " + " ".join(sorted(used & unsupported)))
    used_flops = sorted(used & set(flops))
    print(f"flatten: {len(used)} cell types, {len(used_flops)} of them flops, "
          f"{len(submodules)} netlist submodules flattened")

    # FLOP POLARITY AND RESET PINS
    for cell in used_flops:
        print("flatten: " + flop_check(cell, flops[cell], flop_models, work))
    print(f"flatten: wrote {args.out}, module {args.name}")


if __name__ == "__main__":
    main()
