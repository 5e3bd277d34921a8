#!/usr/bin/env python3
"""PC after each single step of hart 0 through a program region on Spike."""

import argparse
import os
import re
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))
import tri_spike  # noqa: E402


def symbols(elf, nm):
    table = {}
    listing = subprocess.run([nm, elf], capture_output=True, text=True, check=True).stdout
    for line in listing.splitlines():
        fields = line.split()
        if len(fields) == 3:
            table[fields[2]] = int(fields[0], 16)
    return table


def step_pcs(elf, start, steps, workdir):
    """Spike's PC at start and after each of the steps, from its interactive mode."""
    blob = tri_spike.make_dtb(1, elf, workdir)
    commands = os.path.join(workdir, "steps")
    with open(commands, "w") as out:
        out.write("until pc 0 0x%x\n" % start)
        for _ in range(steps):
            out.write("pc 0\nrs 1\n")
        out.write("pc 0\nq\n")
    args = [tri_spike.spike_binary()] + tri_spike.common_args(1) + ["--dtb=" + blob, "-d",
                                                                    "--debug-cmd=" + commands, elf]
    result = subprocess.run(args, capture_output=True, text=True, timeout=600)
    pcs = [int(v, 16) for v in re.findall(r"^:?\s*0x([0-9a-fA-F]+)\s*$", result.stderr, re.M)]
    if len(pcs) != steps + 1:
        sys.exit("spike printed %d PCs for %d steps" % (len(pcs), steps))
    return pcs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elf")
    parser.add_argument("--start", required=True, help="symbol where the stepping starts")
    parser.add_argument("--end", required=True, help="symbol where the Spike part ends")
    parser.add_argument("--symbols", default="", help="further symbols the testbench needs")
    parser.add_argument("--max-steps", type=int, default=200)
    parser.add_argument("--vector", action="store_true", help="run Spike with Zve32x and VLEN 128")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    tri_spike.USE_VECTOR = args.vector

    table = symbols(args.elf, os.environ.get("RISCV_NM", "riscv64-unknown-elf-nm"))
    names = [args.start, args.end] + [name for name in args.symbols.split(",") if name]
    missing = [name for name in names if name not in table]
    if missing:
        sys.exit("no symbol %s in %s" % (" ".join(missing), args.elf))

    with tempfile.TemporaryDirectory() as workdir:
        pcs = step_pcs(args.elf, table[args.start], args.max_steps, workdir)
    if pcs[0] != table[args.start]:
        sys.exit("spike stopped at %08x, not at %s" % (pcs[0], args.start))
    if table[args.end] not in pcs:
        sys.exit("%s not reached in %d steps" % (args.end, args.max_steps))
    pcs = pcs[: pcs.index(table[args.end]) + 1]

    with open(args.output, "w") as out:
        for name in names:
            out.write("sym %s %08x\n" % (name, table[name]))
        for pc in pcs:
            out.write("pc %08x\n" % pc)
    print("%s: %d steps from %s to %s" % (args.output, len(pcs) - 1, args.start, args.end))
    return 0


if __name__ == "__main__":
    sys.exit(main())
