#!/usr/bin/env python3
"""Compares the registers that the debugger read at each stop of hart 0 with Spike."""

import argparse
import os
import re
import struct
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))
import tri_spike  # noqa: E402

ABI_NAMES = ["zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "s0", "s1", "a0", "a1", "a2", "a3",
             "a4", "a5", "a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11",
             "t3", "t4", "t5", "t6"]
SCALAR_CSRS = ["mstatus", "mie", "mtvec", "mscratch", "mepc", "mcause", "mtval"]
VECTOR_CSRS = ["vstart", "vxsat", "vxrm", "vcsr", "vl", "vtype", "vlenb"]
MSTATUS_VS = 0x600

# dcsr as the specification gives it for a stop in M mode: debugver 4, stopcount 1, the cause,
# and the step bit that the debugger set for the steps
CAUSES = {"halt": 3, "step": 4}
DCSR_FIXED = (4 << 28) | (1 << 10) | 3

# Spike is asked for its state right after the commit count and after one and two more steps,
# because a hart that halts just after taking a trap has the same count as before the trap.
SNAPSHOTS = 3
SPIKE_TIMEOUT = 120
PLANTED = ["x5", "mcause"]


def read_log(path):
    stops = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            values = {}
            try:
                if fields[0] not in CAUSES:
                    raise ValueError
                for field in fields[1:]:
                    name, value = field.split("=")
                    values[name] = None if value == "-" else int(value, 16)
            except ValueError:
                sys.exit("%s line %d: cannot read %r" % (path, number, line.rstrip("\n")))
            wanted = ["minstret", "dpc", "dcsr"] + SCALAR_CSRS + VECTOR_CSRS + \
                ["x%d" % r for r in range(1, 32)]
            missing = [name for name in wanted if name not in values]
            if missing:
                sys.exit("%s line %d: no %s" % (path, number, " ".join(missing)))
            stops.append((fields[0], values))
    return stops


def entry_point(elf):
    with open(elf, "rb") as source:
        header = source.read(28)
    if header[:5] != b"\x7fELF\x01":
        sys.exit("%s is not a 32-bit ELF file" % elf)
    return struct.unpack_from("<I", header, 24)[0]


def run_spike(elf, blob, workdir, lines):
    """Values that Spike prints for a list of interactive commands, None after a timeout."""
    commands = os.path.join(workdir, "commands")
    with open(commands, "w") as out:
        out.write("".join(line + "\n" for line in lines + ["q"]))
    args = [tri_spike.spike_binary()] + tri_spike.common_args(1) + \
        ["--dtb=" + blob, "-d", "--debug-cmd=" + commands, elf]
    try:
        result = subprocess.run(args, capture_output=True, text=True, timeout=SPIKE_TIMEOUT)
    except subprocess.TimeoutExpired:
        return None
    return [int(v, 16) for v in re.findall(r"^:?\s*0x([0-9a-fA-F]{8})\s*$", result.stderr, re.M)]


def boot_commits(elf, blob, workdir):
    """Spike's minstret when it reaches the program's entry. Its boot code runs first, while the
    hart starts at the entry, so this count is added to the hart's minstret."""
    values = run_spike(elf, blob, workdir, ["until pc 0 0x%x" % entry_point(elf), "reg 0 minstret"])
    if not values or len(values) != 1:
        sys.exit("spike did not report its minstret at the entry")
    return values[0]


def spike_snapshots(elf, count, blob, workdir):
    """Spike's pc, minstret, CSRs and GPRs after count commits and after one and two more steps."""
    names = ["minstret"] + SCALAR_CSRS + VECTOR_CSRS + ABI_NAMES[1:]
    lines = ["until reg 0 minstret 0x%x" % count]
    for snapshot in range(SNAPSHOTS):
        if snapshot:
            lines.append("rs 1")
        lines.append("pc 0")
        lines += ["reg 0 %s" % name for name in names]
    values = run_spike(elf, blob, workdir, lines)
    if values is None:
        return None
    per = 1 + len(names)
    if len(values) != SNAPSHOTS * per:
        sys.exit("spike printed %d values for %d" % (len(values), SNAPSHOTS * per))
    snapshots = []
    for snapshot in range(SNAPSHOTS):
        chunk = values[snapshot * per:(snapshot + 1) * per]
        state = dict(zip(["pc"] + names, chunk))
        for r in range(1, 32):
            state["x%d" % r] = state.pop(ABI_NAMES[r])
        snapshots.append(state)
    return snapshots


def compare(kind, stop, snapshots):
    """Problems of one stop and the number of register values compared."""
    count = stop["minstret"]
    matching = [state for state in snapshots if state["minstret"] == count and state["pc"] == stop["dpc"]]
    if not matching:
        first = snapshots[0]
        return ["dpc %08x, spike's pc after %d commits %08x" % (stop["dpc"], count, first["pc"])], 0
    spike = matching[0]
    problems = []
    compared = 0
    dcsr = DCSR_FIXED | (CAUSES[kind] << 6) | ((kind == "step") << 2)
    if stop["dcsr"] != dcsr:
        problems.append("dcsr %08x, expected %08x" % (stop["dcsr"], dcsr))
    names = list(SCALAR_CSRS)
    vector_off = (spike["mstatus"] & MSTATUS_VS) == 0
    for name in VECTOR_CSRS:
        if stop[name] is None:
            if not vector_off:
                problems.append("%s not readable with spike's mstatus %08x" % (name, spike["mstatus"]))
        elif vector_off:
            problems.append("%s readable with spike's mstatus %08x" % (name, spike["mstatus"]))
        else:
            names.append(name)
    # The start-up code clears x1 to x31 in order, one per commit, and Spike starts them at zero.
    names += ["x%d" % r for r in range(1, 32) if r <= count]
    for name in names:
        compared += 1
        if stop[name] != spike[name]:
            problems.append("%s %08x, spike %08x" % (name, stop[name], spike[name]))
    return problems, compared


def check_planted(kind, stop, snapshots):
    """A changed GPR and a changed CSR of a matching stop must both be reported."""
    missed = []
    for name in PLANTED:
        planted = dict(stop)
        planted[name] ^= 1
        problems, _ = compare(kind, planted, snapshots)
        if not any(problem.startswith(name + " ") for problem in problems):
            missed.append(name)
    if missed:
        print("halts: a change planted in %s of the first stop was not reported" % " and ".join(missed))
        return 1
    print("halts: a change planted in %s of the first stop is reported" % " and ".join(PLANTED))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elf")
    parser.add_argument("halt_log")
    parser.add_argument("--name", default="dbg_gate")
    parser.add_argument("--vector", action="store_true", help="run Spike with Zve32x and VLEN 128")
    parser.add_argument("--min-stops", type=int, default=1, help="fewer logged stops fail the check")
    args = parser.parse_args()
    tri_spike.USE_VECTOR = args.vector

    if not os.path.exists(args.halt_log):
        print("CASE %s_halts: FAIL (no halt log %s)" % (args.name, args.halt_log))
        return 1
    stops = read_log(args.halt_log)
    errors = 0
    compared = 0
    kinds = {kind: 0 for kind in CAUSES}
    with tempfile.TemporaryDirectory() as workdir:
        blob = tri_spike.make_dtb(1, args.elf, workdir)
        boot = boot_commits(args.elf, blob, workdir)
        for number, (kind, stop) in enumerate(stops):
            kinds[kind] += 1
            snapshots = spike_snapshots(args.elf, stop["minstret"] + boot, blob, workdir)
            for state in snapshots or []:
                state["minstret"] -= boot
            if snapshots is None:
                problems, values = ["spike did not reach minstret %d in %d s" % (stop["minstret"], SPIKE_TIMEOUT)], 0
            else:
                problems, values = compare(kind, stop, snapshots)
            compared += values
            if problems:
                errors += 1
                print("stop %d (%s) at minstret %d: %s" % (number, kind, stop["minstret"], "; ".join(problems)))
            elif number == 0:
                errors += check_planted(kind, stop, snapshots)
    if len(stops) < args.min_stops:
        print("%d stops logged, at least %d wanted" % (len(stops), args.min_stops))
        errors += 1
    print("halts: %d stops compared with spike (%d halts, %d steps), %d register values" % (
        len(stops), kinds["halt"], kinds["step"], compared))
    print("CASE %s_halts: %s" % (args.name, "PASS" if errors == 0 else "FAIL"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
