#!/usr/bin/env python3

import argparse
import re
import sys

SPIKE_EXCEPTIONS = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_machine_ecall": 11,
}

COMMIT_RE = re.compile(r"^core\s+(\d+): (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
TRAP_RE = re.compile(r"^core\s+(\d+): exception (\S+), epc 0x([0-9a-f]+)")


# LOGS

def parse_commit_log(path, from_spike, entry=0x80000000, hart=None):
    """Entries (kind, pc, instr, priv, writes, stores, vector writes) in program order."""
    entries = []
    started = not from_spike
    with open(path, errors="replace") as f:
        for line in f:
            line = line.rstrip("\n")
            m = COMMIT_RE.match(line)
            if m and hart is not None and int(m.group(1)) != hart:
                continue
            if m:
                pc = int(m.group(3), 16)
                if not started:
                    if pc != entry:
                        continue
                    started = True
                tokens = m.group(5).split()
                writes, stores, vwrites = [], [], []
                i = 0
                while i < len(tokens):
                    tok = tokens[i]
                    if re.fullmatch(r"x\d+", tok) and i + 1 < len(tokens):
                        writes.append((int(tok[1:]), tokens[i + 1]))
                        i += 2
                    elif re.fullmatch(r"v\d+", tok) and i + 1 < len(tokens):
                        vwrites.append((int(tok[1:]), int(tokens[i + 1], 16)))
                        i += 2
                    elif tok == "mem" and i + 1 < len(tokens):
                        addr = int(tokens[i + 1], 16)
                        if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                            stores.append((addr, tokens[i + 2][2:]))
                            i += 3
                        else:
                            i += 2
                    else:
                        i += 1
                entries.append(("commit", pc, m.group(4), int(m.group(2)), writes, stores,
                                vwrites))
                continue
            m = TRAP_RE.match(line)
            if m and hart is not None and int(m.group(1)) != hart:
                continue
            if m and started:
                name = m.group(2)
                if from_spike:
                    cause = SPIKE_EXCEPTIONS.get(name, name)
                else:
                    cause = int(name, 16)
                entries.append(("trap", int(m.group(3), 16), cause, None, [], [], []))
    return entries


def spike_stores(entries):
    """Word-lane form of every store the reference performed: (word, be, data)."""
    out = []
    for e in entries:
        for addr, value in e[5]:
            size = len(value) // 2
            lane = addr & 3
            be = ((1 << size) - 1) << lane
            data = (int(value, 16) << (8 * lane)) & 0xFFFFFFFF
            out.append("W %08x %x %08x" % (addr & ~3, be, data))
    return out


def cut_at_tohost(entries, tohost):
    for n, e in enumerate(entries):
        if any((a & ~7) == tohost for a, _ in e[5]):
            return entries[:n + 1]
    return None


def show(e):
    if e is None:
        return "(nothing)"
    if e[0] == "trap":
        return "trap cause %s at pc 0x%08x" % (e[2], e[1])
    w = " ".join("x%d=%s" % (r, v) for r, v in e[4])
    return "pc 0x%08x instr 0x%s priv %d %s" % (e[1], e[2], e[3], w)


# Counter and mip reads differ from the reference by design: only the
# register number is compared for them.
UNCOMPARED_CSRS = {0xC00, 0xC01, 0xC02, 0xC80, 0xC81, 0xC82, 0xB00, 0xB02, 0xB80, 0xB82, 0x344}


def value_compared(instr):
    word = int(instr, 16)
    if word & 0x7F == 0x73 and (word >> 12) & 7 != 0:
        return (word >> 20) not in UNCOMPARED_CSRS
    return True


def writes(entry, compare_values):
    out = []
    for reg, value in entry[4]:
        if reg == 0:
            continue
        if value == "pending":
            out.append((reg, None))
        else:
            out.append((reg, int(value, 16) if compare_values else "any"))
    return out


def compare(ref, dut):
    for n, r in enumerate(ref):
        d = dut[n] if n < len(dut) else None
        if d is None:
            return "log ends after %d entries, expected %s" % (n, show(r))
        same = r[0] == d[0] and r[1] == d[1]
        if same and r[0] == "commit":
            full = value_compared(r[2])
            same = (int(r[2], 16) == int(d[2], 16) and r[3] == d[3] and
                    writes(r, full) == writes(d, full))
        if same and r[0] == "trap":
            same = r[2] == d[2]
        if not same:
            return "entry %d: expected %s, observed %s" % (n, show(r), show(d))
    return None


# VECTOR REGISTER WRITES
# The vector write monitor logs one line per dispatched instruction, in
# dispatch order: vec N 0xINSTR followed by the final value of every register
# the instruction wrote (vN 0xVALUE). An instruction still in flight at the end
# carries "pending", and a trace error is logged as "error TEXT".

VEC_RE = re.compile(r"^vec\s+(\d+) 0x([0-9a-f]+)((?: v\d+ 0x[0-9a-f]+)*)( pending)?\s*$")


def is_vector_dispatch(instr):
    """An instruction the core hands to the vector unit: OP-V except vset*, and the vector
    loads and stores (LOAD-FP and STORE-FP with widths 8, 16, 32 and 64)."""
    word = int(instr, 16)
    if word & 0x7F == 0x57:
        return (word >> 12) & 7 != 7
    return word & 0x7F in (0x07, 0x27) and (word >> 12) & 7 in (0, 5, 6, 7)


def parse_vector_log(path):
    """Entries (instr, [(register, value)], finished) of the vector write monitor."""
    entries = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("error "):
                raise ValueError("%s line %d: vector trace %s" % (path, number, line))
            m = VEC_RE.match(line)
            if not m:
                raise ValueError("%s line %d not understood: %s" % (path, number, line))
            tokens = m.group(3).split()
            writes = [(int(tokens[i][1:]), int(tokens[i + 1], 16))
                      for i in range(0, len(tokens), 2)]
            entries.append((int(m.group(2), 16), writes, m.group(4) is None))
    return entries


def compare_vector(ref, dut):
    """Compare the vector register writes of each vector instruction.

    The reference logs only registers in which it wrote an element, while the
    design may also write a register of the group whose elements all stay
    undisturbed. Both sides therefore keep a copy of the register file, and
    after every instruction each register written by either side must hold the
    same value in both copies."""
    ref_file, dut_file = [0] * 32, [0] * 32
    count = 0
    for r in ref:
        if r[0] != "commit" or not is_vector_dispatch(r[2]):
            continue
        if count >= len(dut):
            return "vector log ends after %d instructions, expected %s" % (count, show(r)), count
        instr, writes, finished = dut[count]
        if instr != int(r[2], 16):
            return ("vector instruction %d: expected 0x%s at pc 0x%08x, observed 0x%08x" %
                    (count, r[2], r[1], instr)), count
        if not finished:
            return ("vector instruction %d (0x%s at pc 0x%08x) never finished" %
                    (count, r[2], r[1])), count
        touched = set()
        for reg, value in r[6]:
            ref_file[reg] = value
            touched.add(reg)
        for reg, value in writes:
            dut_file[reg] = value
            touched.add(reg)
        for reg in sorted(touched):
            if ref_file[reg] != dut_file[reg]:
                return ("vector instruction %d (0x%s at pc 0x%08x): v%d expected 0x%032x, "
                        "observed 0x%032x" % (count, r[2], r[1], reg, ref_file[reg],
                                              dut_file[reg])), count
        count += 1
    if count < len(dut):
        return "vector log has %d instructions, expected %d" % (len(dut), count), count
    return None, count


MRET = 0x30200073


def strip_interrupts(entries):
    """Drop every interrupt and its handler, up to and including its mret.

    A program whose interrupt handler restores everything it touches must
    then match a reference run without interrupts."""
    out, skipping, taken = [], False, 0
    for e in entries:
        if skipping:
            if e[0] == "commit" and int(e[2], 16) == MRET:
                skipping = False
            continue
        if e[0] == "trap" and isinstance(e[2], int) and e[2] & 0x80000000:
            skipping = True
            taken += 1
            continue
        out.append(e)
    return out, taken


def outside(line, exclude):
    word = int(line.split()[1], 16)
    return not any(lo <= word < hi for lo, hi in exclude)


def compare_stores(ref, rtl_store_log, exclude=()):
    """Compare the stores of the reference entries with the testbench store log,
    leaving out the word address ranges in exclude."""
    with open(rtl_store_log) as f:
        rtl = [line.strip() for line in f if line.strip() and outside(line, exclude)]
    expected = [line for line in spike_stores(ref) if outside(line, exclude)]
    for n, s in enumerate(expected):
        o = rtl[n] if n < len(rtl) else "(nothing)"
        if s != o:
            return "store %d: expected %s, observed %s" % (n, s, o), len(expected)
    return None, len(expected)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--spike", required=True, help="spike log from --log-commits -l")
    ap.add_argument("--rtl", required=True, help="log written by tri_commit_mon")
    ap.add_argument("--tohost", required=True, help="tohost address (hex); the comparison "
                    "ends with the store to it")
    ap.add_argument("--hart", type=int, default=None, help="hart number in the spike log")
    ap.add_argument("--entry", default="80000000", help="first pc of the program (hex)")
    ap.add_argument("--stores", help="store log of the data responder, W <word> <be> <data>")
    ap.add_argument("--vector", help="log of the vector write monitor")
    args = ap.parse_args()
    ref = cut_at_tohost(parse_commit_log(args.spike, True, int(args.entry, 16), args.hart),
                        int(args.tohost, 16))
    if ref is None:
        print("FAIL spike log has no store to tohost")
        return 1
    diff = compare(ref, parse_commit_log(args.rtl, False))
    if diff is None and args.stores:
        diff, _ = compare_stores(ref, args.stores)
    if diff is None and args.vector:
        diff, _ = compare_vector(ref, parse_vector_log(args.vector))
    if diff:
        print("FAIL " + diff)
        return 1
    print("PASS %d entries match" % len(ref))
    return 0


if __name__ == "__main__":
    sys.exit(main())
