#!/usr/bin/env python3
import argparse
import collections
import hashlib
import re
import sys

NUMBER = re.compile(r"(?<=\$)\d+")
NAME = re.compile(r"[$\\][^\s]*")


class Module:
    def __init__(self, name, head, body):
        self.name = name
        self.head = head    # attribute lines before the module line
        self.body = body    # lines between the module line and its end
        self.children = set()


def parse(path):
    """Return the lines before the first module, and the modules in order."""
    preamble, modules = [], []
    head, body, name = [], None, None
    with open(path) as text:
        for line in text:
            if name is None:
                if line.startswith("module "):
                    name = line.split()[1]
                    body = []
                elif line.startswith("attribute "):
                    head.append(line)
                else:
                    if head:
                        sys.exit("share_modules: attribute outside a module before: " + line.strip())
                    preamble.append(line)
            elif line.rstrip("\n") == "end":
                modules.append(Module(name, head, body))
                head, body, name = [], None, None
            else:
                body.append(line)
    if name is not None:
        sys.exit("share_modules: module %s has no end" % name)
    return preamble, modules


def statements(lines):
    """Split a module body into statements: a statement is a run of attribute
    lines with the wire, memory or connect line they describe, or a whole cell
    or process with its attributes."""
    out, cur, depth = [], [], 0
    for line in lines:
        word = line.split(None, 1)[0] if line.strip() else ""
        cur.append(line)
        if word in ("cell", "process", "switch"):
            depth += 1
        elif word == "end":
            depth -= 1
        if depth == 0 and word not in ("attribute", ""):
            out.append("".join(cur))
            cur = []
    if cur:
        out.append("".join(cur))
    return out


# Two copies of a source module (the name before the first '$') are merged
# when their canonical texts are equal. The frontend numbers its internal
# objects from counters that differ between copies, so the numbers are taken
# out of the comparison, and source locations with them.
def canonical(module, kept):
    numbers = sorted({int(n) for line in module.body for n in NUMBER.findall(line)})
    rank = {str(n): str(i) for i, n in enumerate(numbers)}
    lines = []
    for line in module.body:
        stripped = line.lstrip()
        if stripped.startswith("attribute \\src ") or stripped.startswith("attribute \\hdlname "):
            continue
        if stripped.startswith("cell "):
            parts = line.split()
            parts[1] = kept.get(parts[1], parts[1])
            line = " ".join(parts) + "\n"
        lines.append(NUMBER.sub(lambda m: rank[m.group(0)], line))
    # The numbers are first replaced by their ranks, which orders statements
    # that differ only in their numbers alike in modules whose numbers come in
    # the same order. The statements are then sorted on their text with the
    # numbers left out, and each distinct name holding a number is renumbered
    # by its first use. Both steps keep distinct names distinct, so equal
    # texts mean equal netlists.
    text = "".join(sorted(statements(lines), key=lambda s: (NUMBER.sub("#", s), s)))
    table = {}

    def rename(match):
        name = match.group(0)
        if not NUMBER.search(name):
            return name
        return NUMBER.sub("#", name) + "%" + str(table.setdefault(name, len(table)))

    return NAME.sub(rename, text)


# The renaming would reach a port that a parent connects by name.
def check_ports(module):
    for line in module.body:
        parts = line.split()
        if parts and parts[0] == "wire" and ("input" in parts or "output" in parts or "inout" in parts):
            if "$" in parts[-1]:
                sys.exit("share_modules: port %s of %s holds a '$'" % (parts[-1], module.name))


def base_name(name):
    return name.split("$", 1)[0] if not name.startswith("$") else name


def main():
    parser = argparse.ArgumentParser(description="merge identical module copies of an RTLIL design")
    parser.add_argument("design", help="RTLIL written by the flow's canonicalize step")
    parser.add_argument("out", help="RTLIL with the shared modules")
    parser.add_argument("--report", required=True, help="table of copies found and kept")
    parser.add_argument("--keep", action="append", default=[],
                        help="source module kept as a level of the netlist whatever its size")
    args = parser.parse_args()

    preamble, modules = parse(args.design)
    by_name = {m.name: m for m in modules}
    if len(by_name) != len(modules):
        sys.exit("share_modules: a module name appears twice")
    for m in modules:
        check_ports(m)
        for line in m.body:
            stripped = line.lstrip()
            if stripped.startswith("cell ") and stripped.split()[1] in by_name:
                m.children.add(stripped.split()[1])

    # Children before parents, so that a parent is compared with its
    # children's kept copies in place.
    order, state = [], {}

    def visit(name):
        if state.get(name) == "open":
            sys.exit("share_modules: %s instantiates itself" % name)
        if name not in state:
            state[name] = "open"
            for child in sorted(by_name[name].children):
                visit(child)
            state[name] = "done"
            order.append(name)

    for module in modules:
        visit(module.name)

    kept = {}                        # module name -> name of its kept copy
    groups = collections.OrderedDict()  # (base, digest) -> module names
    for name in order:
        module = by_name[name]
        digest = hashlib.sha256(canonical(module, kept).encode()).hexdigest()
        key = (base_name(name), digest)
        groups.setdefault(key, []).append(name)
        kept[name] = groups[key][0]

    # A source module with one kept copy takes its plain name, and one with
    # several (parameter variants) keeps the instance path names.
    variants = collections.Counter(base for base, _ in groups)
    final = {}
    for (base, _), names in groups.items():
        final[names[0]] = base if variants[base] == 1 else names[0]
    taken = set(by_name) - set(final)
    for rep, new in final.items():
        if new != rep and new in taken:
            sys.exit("share_modules: %s is already a module name" % new)

    with open(args.out, "w") as out:
        out.writelines(preamble)
        for m in modules:
            if kept[m.name] != m.name:
                continue
            out.writelines(m.head)
            if base_name(m.name).lstrip("\\") in args.keep:
                out.write("attribute \\keep_hierarchy 1\n")
            out.write("module %s\n" % final[m.name])
            for line in m.body:
                stripped = line.lstrip()
                if stripped.startswith("cell "):
                    parts = stripped.split()
                    if parts[1] in kept:
                        indent = line[: len(line) - len(stripped)]
                        parts[1] = final[kept[parts[1]]]
                        line = indent + " ".join(parts) + "\n"
                out.write(line)
            out.write("end\n")

    found = collections.Counter(base_name(m.name) for m in modules)
    with open(args.report, "w") as report:
        report.write("# source module, copies in the elaborated design, copies kept\n")
        for base in sorted(found, key=lambda b: (-found[b], b)):
            report.write("%s %d %d\n" % (base.lstrip("\\"), found[base], variants[base]))
        cells = sum(1 for m in modules if "attribute \\liberty_cell 1\n" in m.head)
        report.write("# total %d modules, %d kept, of which %d Liberty cells and macros\n"
                     % (len(modules), len(final), cells))
    print("share_modules: %d modules, %d kept (report %s)" % (len(modules), len(final), args.report))


if __name__ == "__main__":
    main()
