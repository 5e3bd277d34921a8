#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import sys

def fail(message):
    sys.exit(f"gate_top: {message}")


def read(path):
    if not os.path.isfile(path):
        fail(f"no file {path}")
    with open(path) as handle:
        return handle.read()


def file_list(path):
    """Source files and include folders of a Verilator file list."""
    files, includes = [], []
    for line in read(path).split("\n"):
        line = line.split("//")[0].strip()
        if line.startswith("+incdir+"):
            includes.append(os.path.abspath(line[len("+incdir+"):]))
        elif line:
            files.append(os.path.abspath(line))
    return files, includes


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group()), text, flags=re.S)
    return re.sub(r"//[^\n]*", lambda m: " " * len(m.group()), text)


def matching(text, index, opening="(", closing=")"):
    """Index just past the bracket that closes the one at index."""
    depth = 0
    for position in range(index, len(text)):
        if text[position] == opening:
            depth += 1
        elif text[position] == closing:
            depth -= 1
            if depth == 0:
                return position + 1
    fail("unbalanced brackets")


# RTL HIERARCHY
def modules_of(files):
    """Module name to (file, text without comments)."""
    modules = {}
    for path in files:
        text = strip_comments(read(path))
        for match in re.finditer(r"\bmodule\s+(\w+)", text):
            modules[match.group(1)] = (path, text)
    return modules


def instances(text, known):
    """Instances in a module text as (module, instance, start, end)."""
    found = []
    for match in re.finditer(r"\b([A-Za-z_]\w*)\s*(#\s*\()?", text):
        module = match.group(1)
        if module not in known:
            continue
        index = match.end()
        if match.group(2):
            index = matching(text, index - 1)
        name = re.compile(r"\s*(\w+)\s*\(").match(text, index)
        if not name:
            continue
        end = matching(text, name.end() - 1)
        semicolon = re.compile(r"\s*;").match(text, end)
        if not semicolon:
            continue
        found.append((module, name.group(1), match.start(), semicolon.end()))
    return found


def reachable(modules, start, avoid=None):
    seen = set()
    stack = [start]
    while stack:
        module = stack.pop()
        if module in seen or module == avoid:
            continue
        seen.add(module)
        stack += [m for m, *_ in instances(modules[module][1], modules)]
    return seen


# BOUND CHECKERS
def filter_binds(text, drop, rename):
    """Drops the bind statements whose target is in drop, and repeats those whose
    target is in rename for the renamed copy. Returns the text and the targets dropped."""
    out, index, dropped = [], 0, []
    plain = strip_comments(text)
    for match in re.finditer(r"(?m)^\s*bind\s+(\w+)\b", plain):
        if match.start() < index:
            continue
        end = plain.index(";", matching(plain, plain.index("(", match.end())))
        # A parameter list comes before the port list
        after = plain.find("(", match.end())
        if plain[match.end():after].rstrip().endswith("#"):
            ports = plain.index("(", matching(plain, after))
            end = plain.index(";", matching(plain, ports))
        statement = text[match.start() : end + 1]
        target = match.group(1)
        out.append(text[index : match.start()])
        if target in drop:
            dropped.append(target)
            out.append(re.sub(r"[^\n]", "", statement))
        else:
            out.append(statement)
            if target in rename:
                out.append("\n" + re.sub(r"\bbind\s+" + target + r"\b",
                                         "bind " + rename[target], statement, count=1))
        index = end + 1
    out.append(text[index:])
    return "".join(out), dropped


# INSTANCE REPLACEMENT
def split_path(path):
    return [(m.group(1), m.group(2)) for m in re.finditer(r"(\w+)(?:\[(\d+)\])?", path)]


def loop_variable(text, block, before):
    """Generate-loop variable of the named block that encloses position before."""
    variable = None
    pattern = (r"\bfor\s*\(\s*(?:genvar\s+)?(\w+)\s*=[^;]*;[^;]*;[^)]*\)\s*begin\s*:\s*"
               + re.escape(block) + r"\b")
    for match in re.finditer(pattern, text):
        if match.start() < before:
            variable = match.group(1)
    return variable


# PARAMETERS OF A REPLACED MODULE
# The instances keep their parameter values, so the netlist module declares the
# parameters of the RTL module. Any value other than the one the netlist was
# synthesized with, the RTL default unless given, stops the simulation at time
# zero.
def split_top_level(text):
    items, depth, start = [], 0, 0
    for position, character in enumerate(text):
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
        elif character == "," and depth == 0:
            items.append(text[start:position])
            start = position + 1
    items.append(text[start:])
    return [item.strip() for item in items if item.strip()]


def rtl_parameters(rtl, module):
    header = re.search(r"\bmodule\s+" + re.escape(module) + r"\s*#\s*\(", rtl)
    if not header:
        return []
    found = []
    for item in split_top_level(rtl[header.end() : matching(rtl, header.end() - 1) - 1]):
        match = re.fullmatch(r"(?:parameter\s+)?(?:(?:integer|signed)\s+|\[[^\]]*\]\s*)*"
                             r"(\w+)\s*=\s*(.+)", item, re.S)
        if not match:
            fail(f"cannot read the parameter {item!r} of {module}")
        found.append((match.group(1), " ".join(match.group(2).split())))
    return found


def with_parameters(netlist, name, rtl, module, given):
    found = rtl_parameters(rtl, module)
    unknown = set(given) - {p for p, _ in found}
    if unknown:
        fail(f"{module} has no parameter {' '.join(sorted(unknown))}")
    if not found:
        return netlist
    lines = ["", "  // RTL PARAMETERS"]
    lines += [f"  parameter {p} = {given.get(p, v)};" for p, v in found]
    lines += ["", "  initial begin"]
    for p, v in found:
        value = given.get(p, v)
        lines += [f"    if ({p} != {value})",
                  f'      $fatal(1, "%m: {p} is %0d, the netlist was synthesized with %0d", '
                  f"{p}, {value});"]
    lines += ["  end", ""]
    header = re.search(r"\bmodule\s+" + re.escape(name) + r"\s*\(", netlist)
    end = netlist.index(";", matching(netlist, header.end() - 1)) + 1
    includes = "".join(m.group() + "\n" for m in re.finditer(r"(?m)^`include\s+\S+", rtl))
    return includes + netlist[:end] + "\n".join(lines) + netlist[end:]


# HARTS WITHOUT A MONITOR
# The commit monitor is bound to tri_core and the vector write monitor to
# tri_vec, and both read internal signals, so a hart whose tri_core or tri_vec
# is the netlist has no commit log or no vector write log. The comparison with
# Spike is told to leave out the commits or the vector register writes of
# those harts, which are then compared through the final state that their
# programs store.
NETLIST_OPTIONS = {
    "tri_core": ("--core-netlist", "commits"),
    "tri_vec": ("--vector-netlist", "vector register writes"),
}


def define_value(includes, name):
    for folder in includes:
        for file_name in sorted(os.listdir(folder)):
            if file_name.endswith(".vh"):
                match = re.search(r"(?m)^`define\s+" + name + r"\s+(\d+)\s*$",
                                  strip_comments(read(os.path.join(folder, file_name))))
                if match:
                    return int(match.group(1))
    fail(f"no `define {name} in {' '.join(includes)}")


def netlist_option(replaces, replaced, elements, includes):
    """Spike comparison option naming the harts whose core or vector unit is the netlist."""
    if replaced not in NETLIST_OPTIONS:
        return ""
    option, left_out = NETLIST_OPTIONS[replaced]
    if elements is None:
        harts = range(define_value(includes, "TRI_NUM_HARTS"))
    else:
        # The tile and core loop indexes on the path, as the monitor numbers its hart
        indexes = [int(index) for _, index in elements if index is not None]
        if len(indexes) != 2:
            fail(f"cannot tell the hart of {replaces}")
        harts = [indexes[0] * define_value(includes, "TRI_CORES_PER_TILE") + indexes[1]]
    mask = sum(1 << hart for hart in harts)
    plural = len(harts) > 1
    print(f"gate_top: {'harts' if plural else 'hart'} {' '.join(str(h) for h in harts)} compared "
          f"through {'their' if plural else 'its'} stored state, without {left_out}")
    return f"{option} {mask:04x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--sim", required=True, help="file list of the RAM models")
    parser.add_argument("--tb", required=True, help="file list of the testbench")
    parser.add_argument("--checker", action="append", default=[])
    parser.add_argument("--top", required=True, help="design module under the testbench")
    parser.add_argument("--netlist", required=True, help="flattened netlist")
    parser.add_argument("--name", required=True, help="module of the flattened netlist")
    parser.add_argument("--replaces", required=True, help="RTL module or instance path")
    parser.add_argument("--param", action="append", default=[],
                        help="NAME=VALUE the netlist was synthesized with, if not the default")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)

    given = {}
    for item in args.param:
        match = re.fullmatch(r"(\w+)=(.+)", item)
        if not match:
            fail(f"cannot read the parameter setting {item!r}")
        given[match.group(1)] = match.group(2)
    rtl_files, rtl_includes = file_list(args.rtl)
    sim_files, _ = file_list(args.sim)
    tb_files, tb_includes = file_list(args.tb)
    modules = modules_of(rtl_files)
    if args.top not in modules:
        fail(f"no module {args.top} in {args.rtl}")
    netlist = read(args.netlist)
    if not re.search(r"\bmodule\s+" + re.escape(args.name) + r"\b", netlist):
        fail(f"no module {args.name} in {args.netlist}")
    source = os.path.join(args.out, "src")
    shutil.rmtree(source, ignore_errors=True)
    os.makedirs(source)

    drop_files, copies, drop_binds, rename = set(), {}, set(), {}
    replaces = args.replaces
    if re.fullmatch(r"\w+", replaces):
        # MODULE REPLACEMENT
        # The netlist takes the module's name, and the RTL of the module and of
        # the modules only it instantiates leaves the build.
        if replaces not in modules:
            fail(f"no RTL module {replaces}")
        if args.name != replaces:
            fail(f"the netlist module must be named {replaces} to replace that module")
        kept = reachable(modules, args.top, avoid=replaces)
        removed = reachable(modules, replaces) - kept
        drop_files = {modules[m][0] for m in removed}
        drop_binds = removed
        netlist = with_parameters(netlist, args.name, modules[replaces][1], replaces, given)
        print(f"gate_top: every {replaces} is the netlist, RTL left out: {' '.join(sorted(removed))}")
        spike_option = netlist_option(replaces, replaces, None, rtl_includes)
    else:
        # INSTANCE REPLACEMENT
        # Each module on the path gets a copy that differs at the one instance on
        # the path, selected by the generate-loop indexes on the way. The copy of
        # the top keeps its name, the others are renamed.
        if args.name in modules:
            fail(f"the netlist module {args.name} has the name of an RTL module")
        elements = split_path(re.sub(r"^dut\.", "", replaces))
        module, conditions, chain = args.top, [], []
        for name, index in elements:
            text = modules[module][1]
            found = [i for i in instances(text, modules) if i[1] == name]
            if not found:
                if not re.search(r"begin\s*:\s*" + name + r"\b", text):
                    fail(f"no block or instance {name} in {module}")
                conditions.append((name, index))
                continue
            if len(found) > 1:
                fail(f"instance {name} appears {len(found)} times in {module}")
            if index is not None:
                fail(f"instance {name} in {module} is not an array")
            chain.append((module, found[0], conditions))
            module, conditions = found[0][0], []
        if not chain or conditions:
            fail(f"the path {replaces} does not end at an instance")
        replaced = chain[-1][1][0]
        names = {}
        for depth, (parent, _, _) in enumerate(chain):
            names[parent] = parent if depth == 0 else f"{parent}_gate_path"
        for depth, (parent, (child, instance, start, end), conditions) in enumerate(chain):
            path, text = modules[parent]
            original = read(path)
            if strip_comments(original) != text:
                fail(f"cannot edit {path}")
            if depth + 1 < len(chain):
                statement = names[chain[depth + 1][0]] + original[start + len(child) : end]
            else:
                statement = args.name + original[start + len(child) : end]
            tests = []
            for block, index in conditions:
                if index is None:
                    continue
                variable = loop_variable(text, block, start)
                if not variable:
                    fail(f"no generate loop {block} around {instance} in {parent}")
                tests.append(f"{variable} == {index}")
            if tests:
                statement = (f"if ({' && '.join(tests)}) begin : gen_gate\n        {statement}\n"
                             f"      end else begin : gen_rtl\n        {original[start:end]}\n      end")
            edited = original[:start] + statement + original[end:]
            edited = re.sub(r"\bmodule\s+" + parent + r"\b", "module " + names[parent], edited,
                            count=1)
            copy = os.path.join(source, os.path.basename(path).replace(".v", "") +
                                ("" if depth == 0 else "_gate_path") + ".v")
            with open(copy, "w") as out:
                out.write(edited)
            copies[path if depth == 0 else copy] = copy
            if names[parent] != parent:
                rename[parent] = names[parent]
        netlist = with_parameters(netlist, args.name, modules[replaced][1], replaced, given)
        print(f"gate_top: {replaces} ({replaced}) is the netlist {args.name}, copies "
              + " ".join(os.path.basename(c) for c in copies.values()))
        spike_option = netlist_option(replaces, replaced, elements, rtl_includes)

    # FILE LIST
    dropped_binds = []
    tb_source = os.path.join(source, "tb")
    os.makedirs(tb_source)
    tb_sources = set(os.path.dirname(f) for f in tb_files) | set(tb_includes)
    for folder in sorted(tb_sources):
        for name in sorted(os.listdir(folder)):
            if name.endswith((".sv", ".svh", ".v", ".vh", ".vlt")):
                text, dropped = filter_binds(read(os.path.join(folder, name)), drop_binds, rename)
                dropped_binds += dropped
                with open(os.path.join(tb_source, name), "w") as out:
                    out.write(text)
    checkers = []
    for path in args.checker:
        text, dropped = filter_binds(read(path), drop_binds, rename)
        dropped_binds += dropped
        copy = os.path.join(source, "checkers", os.path.basename(path))
        os.makedirs(os.path.dirname(copy), exist_ok=True)
        with open(copy, "w") as out:
            out.write(text)
        checkers.append(copy)
    if dropped_binds:
        print(f"gate_top: binds left out for {' '.join(sorted(set(dropped_binds)))} "
              f"({len(dropped_binds)} statements)")

    lines = [f"+incdir+{d}" for d in rtl_includes]
    lines += [f"+incdir+{tb_source}"]
    for path in rtl_files:
        if path in drop_files:
            continue
        lines.append(copies.get(path, path))
    lines += [c for p, c in copies.items() if p == c]
    lines += sim_files
    netlist_copy = os.path.join(source, os.path.basename(args.netlist))
    with open(netlist_copy, "w") as out:
        out.write(netlist)
    lines.append(netlist_copy)
    lines += [os.path.join(tb_source, os.path.basename(f)) for f in tb_files]
    lines += checkers
    with open(os.path.join(args.out, "gate.f"), "w") as out:
        out.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "spike_options.txt"), "w") as out:
        out.write(spike_option + "\n")


if __name__ == "__main__":
    main()
