#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile

ISA = "rv32imac_zicsr_zifencei_zicntr"
# Spike takes VLEN from the zvl extension name
VECTOR_ISA = ISA + "_zve32x_zvl128b"
WINDOW_BASE = 0x1000_0000
EXT_BASE = 0x8000_0000
REGION_SIZE = 0x10_0000
MBOX_STATUS = WINDOW_BASE + 0x7F000
PASS = 0x600D

# FINAL STATE
# tri_finish stores each hart's registers and CSRs in an area of its own
# (tri_test.h), and the testbench writes those words to its state log.
STATE_BASE = WINDOW_BASE + 0x78000
STATE_STRIDE = 0x400
SCALAR_STATE = [("x%d" % n, 4 * n) for n in range(1, 32)] + \
    [("mstatus", 0x80), ("mepc", 0x84), ("mcause", 0x88), ("mtval", 0x8C)]
VECTOR_STATE = [("vtype", 0x90), ("vl", 0x94), ("vstart", 0x98), ("vxsat", 0x9C)] + \
    [("v%d[%d]" % (reg, word), 0x100 + 16 * reg + 4 * word) for reg in range(32) for word in range(4)]
PLANTED = {"scalar": "x5", "vector": "v1[0]"}


USE_VECTOR = False


def spike_binary():
    path = shutil.which("spike")
    if not path:
        sys.exit("spike not found on PATH")
    return path


def common_args(harts):
    return [
        "-p%d" % harts,
        "--isa=" + (VECTOR_ISA if USE_VECTOR else ISA),
        "--priv=mu",
        "--pmpregions=8",
        "-m0x%x:0x%x,0x%x:0x%x" % (WINDOW_BASE, REGION_SIZE, EXT_BASE, REGION_SIZE),
    ]


# Spike puts its UART at 0x1000_0000, on top of the cluster window. The
# device tree it would generate is taken with the window moved aside, the
# UART is removed, and the window is put back.
def make_dtb(harts, elf, workdir):
    spike = spike_binary()
    moved = 0x2000_0000
    args = common_args(harts)
    args[-1] = "-m0x%x:0x%x,0x%x:0x%x" % (moved, REGION_SIZE, EXT_BASE, REGION_SIZE)
    dts = subprocess.run([spike] + args + ["--dump-dts", elf], capture_output=True, text=True, check=True).stdout
    dts = re.sub(r"\n\s*stdout-path = [^\n]*\n", "\n", dts)
    dts = re.sub(r"\n\s*ns16550@10000000 \{.*?\n\s*\};", "", dts, flags=re.S)
    dts = dts.replace("memory@%x" % moved, "memory@%x" % WINDOW_BASE)
    dts = dts.replace("0x00 0x%x 0x00 0x%x" % (moved, REGION_SIZE), "0x00 0x%x 0x00 0x%x" % (WINDOW_BASE, REGION_SIZE))
    source = os.path.join(workdir, "cluster%d.dts" % harts)
    blob = os.path.join(workdir, "cluster%d.dtb" % harts)
    with open(source, "w") as out:
        out.write(dts)
    subprocess.run(["dtc", "-q", "-I", "dts", "-O", "dtb", "-o", blob, source], check=True)
    return blob


def run(elf, harts, steps, addresses, workdir, commit_log=None):
    """Runs the program for a number of steps and reads words back."""
    blob = make_dtb(harts, elf, workdir)
    commands = os.path.join(workdir, "commands")
    with open(commands, "w") as out:
        out.write("rs %d\n" % steps)
        for address in addresses:
            out.write("mem 0 0x%x\n" % address)
        out.write("q\n")
    args = [spike_binary()] + common_args(harts) + ["--dtb=" + blob, "-d", "--debug-cmd=" + commands]
    if commit_log:
        args += ["-l", "--log-commits", "--log=" + commit_log]
    result = subprocess.run(args + [elf], capture_output=True, text=True, timeout=600)
    values = [int(v, 16) for v in re.findall(r"0x([0-9a-fA-F]{8})\b", result.stdout + result.stderr)]
    if len(values) != len(addresses):
        sys.exit("spike returned %d words for %d addresses" % (len(values), len(addresses)))
    return values


def compare_commits(spike_log, rtl_prefix, harts, vec_prefix=None, netlist_harts=(), core_netlist_harts=()):
    """Compares each hart's commit log with Spike's up to its mailbox store, and the
    vector register values when the program ran vector instructions. The harts in
    netlist_harts have a vector unit netlist without the vector write monitor, so
    their vector register values are not compared. Those in core_netlist_harts have
    a core netlist without the commit monitor, so neither their commits nor their
    vector register values are compared."""
    sys.dont_write_bytecode = True
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
    import commit_compare

    errors = 0
    for hart in harts:
        ref = commit_compare.parse_commit_log(spike_log, True, EXT_BASE, hart)
        end = MBOX_STATUS + 4 * hart
        cut = None
        for n, entry in enumerate(ref):
            if any(address == end for address, _ in entry[5]):
                cut = ref[: n + 1]
                break
        if cut is None:
            print("hart %d: spike log has no mailbox store" % hart)
            errors += 1
            continue
        path = "%s%d.log" % (rtl_prefix, hart)
        if hart in core_netlist_harts:
            # A log here means the monitor is still bound, so the hart was named wrongly
            if os.path.exists(path):
                print("hart %d: commit log %s found, but the core is a netlist" % (hart, path))
                errors += 1
            else:
                print("hart %d: %d commits not compared, core is a netlist" % (hart, len(cut)))
            continue
        if not os.path.exists(path):
            print("hart %d: no commit log %s" % (hart, path))
            errors += 1
            continue
        dut = commit_compare.parse_commit_log(path, False)
        # Spike run from debug commands logs no exception lines. It logs a vector
        # memory instruction that takes an address or access fault, with the
        # elements before the fault, and nothing for other trapping instructions,
        # so the design's trap entries are turned into the same form.
        faulted = set()
        if not any(entry[0] == "trap" for entry in cut):
            commits = {entry[1]: entry for entry in dut + cut if entry[0] == "commit"}
            converted = []
            for entry in dut:
                if entry[0] != "trap":
                    converted.append(entry)
                elif converted and converted[-1][0] == "commit" and converted[-1][1] == entry[1]:
                    # the design logged the faulting instruction itself
                    faulted.add(len(converted) - 1)
                elif entry[2] in (4, 5, 6, 7) and entry[1] in commits and \
                        commit_compare.is_vector_memory(commits[entry[1]][2]):
                    faulted.add(len(converted))
                    converted.append(("commit", entry[1], commits[entry[1]][2], commits[entry[1]][3],
                                      [], [], []))
            dut = converted
        diff = commit_compare.compare(cut, dut)
        vectors = sum(1 for e in cut if e[0] == "commit" and commit_compare.is_vector_dispatch(e[2]))
        vec_path = "%s%d.log" % (vec_prefix, hart) if vec_prefix else None
        if hart in netlist_harts:
            # A log here means the monitor is still bound, so the hart was named wrongly
            if vec_path and os.path.exists(vec_path):
                diff = diff or "vector write log %s found, but the vector unit is a netlist" % vec_path
            print("hart %d: vector register writes of %d instructions not compared, vector unit is a netlist"
                  % (hart, vectors))
            vectors = 0
        if not diff and vectors:
            if not vec_path or not os.path.exists(vec_path):
                diff = "%d vector instructions but no vector write log" % vectors
            else:
                diff, _ = commit_compare.compare_vector(cut, commit_compare.parse_vector_log(vec_path),
                                                        faulted)
        if diff:
            print("hart %d: %s" % (hart, diff))
            errors += 1
        else:
            print("hart %d: %d entries match spike%s" % (
                hart, len(cut), ", %d vector instructions" % vectors if vectors else ""))
    return errors


def state_fields(harts, skip=()):
    fields = [(name, offset) for name, offset in SCALAR_STATE + (VECTOR_STATE if USE_VECTOR else [])
              if name not in skip]
    return [(hart, name, STATE_BASE + STATE_STRIDE * hart + offset) for hart in harts for name, offset in fields]


def read_state_log(path):
    """Address to value of the testbench's state log, None for a word with unknown bits."""
    words = {}
    with open(path) as source:
        for line in source:
            fields = line.split()
            if len(fields) != 3 or fields[0] != "word":
                sys.exit("%s: cannot read the line %r" % (path, line))
            try:
                words[int(fields[1], 16)] = int(fields[2], 16)
            except ValueError:
                words[int(fields[1], 16)] = None
    return words


def state_mismatches(fields, expected, design):
    """The fields whose design word differs from Spike's, as (hart, name, address, spike, design)."""
    found = []
    for (hart, name, address), value in zip(fields, expected):
        got = design.get(address, "missing")
        if got != value:
            found.append((hart, name, address, value, got))
    return found


def compare_state(fields, expected, state_log):
    """Compares the final state of each hart with Spike's, then checks that one
    planted change in a copy of Spike's values is reported."""
    design = read_state_log(state_log)
    found = state_mismatches(fields, expected, design)
    for hart, name, address, value, got in found[:10]:
        shown = "missing" if got == "missing" else "unknown" if got is None else "%08x" % got
        print("hart %d %s (%08x): spike %08x, design %s" % (hart, name, address, value, shown))
    errors = len(found)
    harts = sorted(set(hart for hart, _, _ in fields))
    failing = set(hart for hart, *_ in found)
    for hart in harts:
        if hart not in failing:
            print("hart %d: %d state words match spike" % (hart, sum(1 for h, _, _ in fields if h == hart)))
    names = set(name for _, name, _ in fields)
    for kind, name in PLANTED.items():
        if kind == "vector" and not USE_VECTOR:
            continue
        if name not in names:
            name = next(n for n, _ in SCALAR_STATE if n in names)
        planted = [value ^ 1 if (hart, field) == (harts[0], name) else value
                   for (hart, field, _), value in zip(fields, expected)]
        if (harts[0], name) not in set((hart, field) for hart, field, *_ in state_mismatches(fields, planted, design)):
            print("state: a change planted in %s of hart %d was not reported" % (name, harts[0]))
            errors += 1
        else:
            print("state: a change planted in %s of hart %d is reported" % (name, harts[0]))
    return errors


# HALTS
# The testbench logs every halt of a hart as "halt HART MINSTRET DPC DCSR x1 ... x31" in hex.
# Each is compared with Spike's registers after exactly MINSTRET commits of that hart. A
# register is left out while it holds a value from before the program's entry or from a
# counter read. Past the mailbox store a hart only parks (fence, wfi and a jump back), so a
# halt there is compared with the state at the store and its dpc must lie in that loop.
HALT_CAUSE = 3
DEBUG_VERSION = 4
PARK_BYTES = 16


def read_halt_log(path):
    halts = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] != "halt" or len(fields) != 36:
                    raise ValueError
                values = [int(field, 16) for field in fields[1:]]
            except ValueError:
                sys.exit("%s line %d: cannot read %r" % (path, number, line.rstrip("\n")))
            halts.append((values[0], values[1], values[2], values[3], [0] + values[4:]))
    return halts


def spike_states(entries, counts):
    """Registers (number to value, None for an uncompared value) after each of the commit
    counts, with the pc and privilege of the next commit, or None past the log."""
    sys.dont_write_bytecode = True
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
    import commit_compare

    commits = [entry for entry in entries if entry[0] == "commit"]
    states = {}
    registers = {}
    done = 0
    for count in sorted(set(counts)):
        while done < count and done < len(commits):
            entry = commits[done]
            compared = commit_compare.value_compared(entry[2])
            for reg, value in entry[4]:
                if reg != 0:
                    registers[reg] = int(value, 16) if compared else None
            done += 1
        following = commits[count] if count < len(commits) else None
        states[count] = (dict(registers), following)
    return states


def compare_halts(spike_log, halt_log, harts):
    sys.dont_write_bytecode = True
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
    import commit_compare

    if not os.path.exists(halt_log):
        print("halts: no halt log %s" % halt_log)
        return 1
    halts = read_halt_log(halt_log)
    if not halts:
        print("halts: %s holds no halt" % halt_log)
        return 1
    errors = 0
    before = after = registers_compared = 0
    for hart in sorted(set(halt[0] for halt in halts)):
        if hart not in harts:
            print("halt of hart %d, which is not compared" % hart)
            errors += 1
            continue
        entries = commit_compare.parse_commit_log(spike_log, True, EXT_BASE, hart)
        commits = [entry for entry in entries if entry[0] == "commit"]
        end = MBOX_STATUS + 4 * hart
        cut = next((n + 1 for n, entry in enumerate(commits)
                    if any(address == end for address, _ in entry[5])), None)
        if cut is None:
            print("hart %d: spike log has no mailbox store" % hart)
            errors += 1
            continue
        store_pc = commits[cut - 1][1]
        mine = [halt for halt in halts if halt[0] == hart]
        states = spike_states(entries, [min(halt[1], cut) for halt in mine])
        for number, (_, count, dpc, dcsr, values) in enumerate(mine):
            registers, following = states[min(count, cut)]
            problems = []
            if count < cut:
                before += 1
                if following is None or dpc != following[1]:
                    problems.append("dpc %08x, spike's next pc %s" % (
                        dpc, "%08x" % following[1] if following else "none"))
                prv = following[3] if following else 3
            else:
                after += 1
                if not store_pc < dpc < store_pc + PARK_BYTES:
                    problems.append("dpc %08x outside the parking loop after %08x" % (dpc, store_pc))
                prv = commits[cut - 1][3]
            if (dcsr >> 6) & 7 != HALT_CAUSE or dcsr & 3 != prv or dcsr >> 28 != DEBUG_VERSION:
                problems.append("dcsr %08x, expected cause %d, prv %d and debugver %d" % (
                    dcsr, HALT_CAUSE, prv, DEBUG_VERSION))
            for reg in range(1, 32):
                expected = registers.get(reg)
                if expected is None:
                    continue
                registers_compared += 1
                if values[reg] != expected:
                    problems.append("x%d %08x, spike %08x" % (reg, values[reg], expected))
            if problems:
                errors += 1
                if errors <= 10:
                    print("hart %d halt %d at minstret %d: %s" % (hart, number, count, "; ".join(problems)))
    print("halts: %d compared with spike, %d before the mailbox store and %d after, "
          "%d register values" % (len(halts), before, after, registers_compared))
    return errors


def read_expect(path):
    words = []
    with open(path) as source:
        for line in source:
            fields = line.split()
            if fields and fields[0] == "word":
                words.append((int(fields[1], 16), int(fields[2], 16)))
    return words


def main():
    parser = argparse.ArgumentParser(description="Run a test program on Spike and compare with the model")
    parser.add_argument("elf")
    parser.add_argument("--harts", type=int, default=1)
    parser.add_argument("--steps", type=int, default=2_000_000, help="Spike steps before the words are read")
    parser.add_argument("--expect", help="model expectation file")
    parser.add_argument("--commit-log", help="write Spike's commit log here")
    parser.add_argument("--rtl-prefix", help="compare with the cluster's commit logs <prefix><hart>.log")
    parser.add_argument("--hart-mask", type=lambda text: int(text, 16), default=None,
                        help="harts whose commit logs are compared (hex)")
    parser.add_argument("--name", default=None)
    parser.add_argument("--vector", action="store_true", help="run Spike with Zve32x and VLEN 128")
    parser.add_argument("--vec-prefix", help="vector write logs <prefix><hart>.log of the cluster")
    parser.add_argument("--vector-netlist", type=lambda text: int(text, 16), default=0,
                        help="harts whose vector unit is a netlist (hex), compared without their "
                        "vector register writes")
    parser.add_argument("--state-log", help="the cluster's final state of each compared hart")
    parser.add_argument("--state-skip", default="",
                        help="registers left out of the state comparison (comma-separated, as x14), "
                        "whose final value depends on the order in which the harts met")
    parser.add_argument("--state-only", action="store_true",
                        help="compare the final state but not the commits")
    parser.add_argument("--halt-log", help="the testbench's log of the registers at each halt, compared "
                        "with spike's state after as many commits as the hart's minstret")
    parser.add_argument("--core-netlist", type=lambda text: int(text, 16), default=0,
                        help="harts whose core is a netlist (hex), whose commits are not compared")
    args = parser.parse_args()
    global USE_VECTOR
    USE_VECTOR = args.vector

    name = args.name or os.path.splitext(os.path.basename(args.elf))[0]
    expected = read_expect(args.expect) if args.expect else []
    status_addresses = [MBOX_STATUS + 4 * hart for hart in range(args.harts)]
    mask = args.hart_mask if args.hart_mask is not None else (1 << args.harts) - 1
    harts_in = lambda bits: [h for h in range(args.harts) if bits >> h & 1]
    skip = [name for name in args.state_skip.split(",") if name]
    unknown = set(skip) - set(name for name, _ in SCALAR_STATE + VECTOR_STATE)
    if unknown:
        sys.exit("no state field %s" % " ".join(sorted(unknown)))
    fields = state_fields(harts_in(mask), skip) if args.state_log else []
    with tempfile.TemporaryDirectory() as workdir:
        commit_log = args.commit_log
        if (args.rtl_prefix or args.halt_log) and not commit_log:
            commit_log = os.path.join(workdir, "spike_commits.log")
        values = run(args.elf, args.harts, args.steps,
                     status_addresses + [a for a, _ in expected] + [a for _, _, a in fields], workdir, commit_log)
        errors = 0
        if args.rtl_prefix and not args.state_only:
            errors += compare_commits(commit_log, args.rtl_prefix, harts_in(mask), args.vec_prefix,
                                      harts_in(args.vector_netlist), harts_in(args.core_netlist))
        if args.halt_log:
            errors += compare_halts(commit_log, args.halt_log, harts_in(mask))
    if fields:
        errors += compare_state(fields, values[args.harts + len(expected) :], args.state_log)
    for hart, status in enumerate(values[: args.harts]):
        if status != PASS:
            print("hart %d reported %08x" % (hart, status))
            errors += 1
    for (address, value), got in zip(expected, values[args.harts : args.harts + len(expected)]):
        if got != value:
            if errors < 10:
                print("word %08x: spike %08x, model %08x" % (address, got, value))
            errors += 1
    print("CASE spike_%s: %s (%d words compared%s)" % (name, "PASS" if errors == 0 else "FAIL", len(expected),
                                                       ", %d state words" % len(fields) if fields else ""))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
