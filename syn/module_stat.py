#!/usr/bin/env python3
import re
import sys

SECTION = re.compile(r"^=== (.+) ===$")
CELL = re.compile(r"^\s+(\d+)\s+([0-9.Ee+]+)\s+(\S+)$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
AREA = re.compile(r"^\s+Chip area for module '\\?(.+)': ([0-9.]+)$")
MACRO = re.compile(r"^fake")


# Cells and area of every module of a hierarchical synthesis with its
# submodules, from the flow's synth_stat.txt, whose sections give only each
# module's own cells and its submodule instances
def main():
    if len(sys.argv) != 3:
        sys.exit("usage: module_stat.py <synth_stat.txt> <top>")
    path, top = sys.argv[1], sys.argv[2]
    own_cells, own_macros, own_area, children = {}, {}, {}, {}
    name, in_sub = None, False
    with open(path) as text:
        for line in text:
            line = line.rstrip("\n")
            match = SECTION.match(line)
            if match:
                name = match.group(1)
                if name == "design hierarchy":
                    break
                own_cells[name], own_macros[name], children[name] = 0, 0, {}
                in_sub = False
                continue
            if name is None:
                continue
            if re.match(r"^\s+\d+\s+-\s+submodules$", line):
                in_sub = True
                continue
            match = SUBMODULE.match(line)
            if match and in_sub:
                children[name][match.group(2)] = int(match.group(1))
                continue
            match = CELL.match(line)
            if match and match.group(3) != "cells":
                own_cells[name] += int(match.group(1))
                if MACRO.match(match.group(3)):
                    own_macros[name] += int(match.group(1))
                continue
            match = AREA.match(line)
            if match:
                own_area[match.group(1)] = float(match.group(2))
    if top not in own_cells:
        sys.exit("module_stat: no section for %s in %s" % (top, path))
    missing = [m for m in own_cells if m not in own_area]
    if missing:
        sys.exit("module_stat: no area line for %s" % ", ".join(missing))

    totals = {}

    def total(module):
        if module not in totals:
            if module not in own_cells:
                sys.exit("module_stat: submodule %s has no section" % module)
            cells, macros, area = own_cells[module], own_macros[module], own_area[module]
            for child, count in children[module].items():
                c, m, a = total(child)
                cells, macros, area = cells + count * c, macros + count * m, area + count * a
            totals[module] = (cells, macros, area)
        return totals[module]

    parents = {}
    for module, subs in children.items():
        for child, count in subs.items():
            parents.setdefault(child, []).append((module, count))
    instances = {}

    def instance_count(module):
        if module not in instances:
            if module == top:
                instances[module] = 1
            else:
                instances[module] = sum(count * instance_count(parent)
                                        for parent, count in parents.get(module, []))
        return instances[module]

    order = [m for m in own_cells if m == top or instance_count(m) > 0]
    print("%-70s %9s %10s %7s %12s" % ("module", "instances", "cells", "macros", "area_um2"))
    for module in sorted(order, key=lambda m: -total(m)[0]):
        cells, macros, area = total(module)
        print("%-70s %9d %10d %7d %12.1f" % (module, instance_count(module), cells, macros, area))


if __name__ == "__main__":
    main()
