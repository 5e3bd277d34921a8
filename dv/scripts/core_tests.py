#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import struct
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from commit_compare import (compare, compare_stores, compare_vector,  # noqa: E402
                            cut_at_tohost, parse_commit_log, parse_vector_log,
                            strip_interrupts, value_compared)

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases", "core")
GEN = os.path.join(ROOT, "dv", "tests", "gen", "gen_core.py")
VEC_GEN = os.path.join(ROOT, "dv", "tests", "gen", "gen_vec.py")

CODE_BASE = 0x80000000
CODE_SIZE = 0x100000
WINDOW_BASE = 0x10000000
SPM_SIZE = 0x80000
ENTRY = CODE_BASE

# Spike places a UART on the first page of the window, so its memory starts
# one page in and the programs keep their data above that page.
SPIKE_ISA = "rv32imac_zicsr_zifencei_zicntr"
# Spike takes VLEN from the zvl extension name
SPIKE_VEC_ISA = SPIKE_ISA + "_zve32x_zvl128b"
SPIKE_MEM = "-m0x10001000:0x82000,0x80000000:0x100000"

CC = "riscv64-unknown-elf-gcc"
MARCH = "-march=rv32imac_zicsr_zifencei"
VEC_MARCH = "-march=rv32imac_zicsr_zifencei_zve32x"
CFLAGS = ["-mabi=ilp32", "-nostdlib", "-nostartfiles",
          "-static", "-I" + CASES, "-T", os.path.join(CASES, "link.ld")]


def run(cmd, timeout, **kw):
    return subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          timeout=timeout, **kw)


# PROGRAM IMAGES

def elf_segments(path):
    with open(path, "rb") as f:
        data = f.read()
    if data[:4] != b"\x7fELF" or data[4] != 1:
        raise RuntimeError("not a 32-bit ELF: " + path)
    phoff, = struct.unpack_from("<I", data, 28)
    phentsize, phnum = struct.unpack_from("<HH", data, 42)
    for i in range(phnum):
        p_type, p_offset, _, p_paddr, p_filesz, p_memsz, _, _ = struct.unpack_from(
            "<8I", data, phoff + i * phentsize)
        if p_type == 1 and p_memsz:
            body = data[p_offset:p_offset + p_filesz] + bytes(p_memsz - p_filesz)
            yield p_paddr, body


def write_hex(path, base, size, segments):
    words = {}
    for addr, body in segments:
        if not base <= addr < base + size:
            continue
        for i, byte in enumerate(body):
            a = addr + i - base
            words.setdefault(a // 4, [0, 0, 0, 0])[a % 4] = byte
    with open(path, "w") as f:
        last = None
        for index in sorted(words):
            if last is None or index != last + 1:
                f.write("@%x\n" % index)
            b = words[index]
            f.write("%02x%02x%02x%02x\n" % (b[3], b[2], b[1], b[0]))
            last = index


def symbol(elf, name):
    out = run(["riscv64-unknown-elf-nm", elf], 30).stdout
    for line in out.splitlines():
        parts = line.split()
        if len(parts) == 3 and parts[2] == name:
            return int(parts[0], 16)
    return None


# DEBUG HALTS
# The testbench's debug model logs every halt as "<kind> <entries> cause <c> dpc <pc> prv <p>"
# followed by the 31 registers it read. At a halt after n entries of the program, dpc and the
# mode are those of the reference's entry n and the registers hold the reference's values
# after n entries. Registers last written by a counter or mip read are not compared.

HALT_RE = re.compile(r"^(halt|step|ebreak|reset) (\d+) cause (\d+) dpc ([0-9a-f]+) prv (\d+)$")
GPR_RE = re.compile(r"^x(\d+) ([0-9a-f]+)$")


def read_debug_log(path):
    halts = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            m = HALT_RE.match(line)
            if m:
                halts.append({"kind": m.group(1), "entries": int(m.group(2)),
                              "dpc": int(m.group(4), 16), "prv": int(m.group(5)), "regs": {}})
                continue
            m = GPR_RE.match(line)
            if m and halts:
                halts[-1]["regs"][int(m.group(1))] = int(m.group(2), 16)
                continue
            raise ValueError("%s line %d not understood: %s" % (path, number, line))
    return halts


def check_halts(halts, ref):
    """Checks each halt against the reference and returns (error, halts compared)."""
    regs = {r: 0 for r in range(1, 32)}
    known = {r: True for r in range(1, 32)}
    done = 0
    compared = 0
    for halt in halts:
        n = halt["entries"]
        if n >= len(ref):
            continue
        while done < n:
            entry = ref[done]
            full = entry[0] != "commit" or value_compared(entry[2])
            for reg, value in entry[4]:
                if reg != 0:
                    regs[reg] = int(value, 16)
                    known[reg] = full
            done += 1
        if n < done:
            return "%s after %d entries logged after a later one" % (halt["kind"], n), compared
        nxt = ref[n]
        where = "%s after %d entries" % (halt["kind"], n)
        if halt["dpc"] != nxt[1]:
            return "%s: dpc 0x%08x, the reference continues at 0x%08x" % (
                where, halt["dpc"], nxt[1]), compared
        if nxt[0] == "commit" and halt["prv"] != nxt[3]:
            return "%s: dcsr.prv %d, the reference runs in mode %d" % (
                where, halt["prv"], nxt[3]), compared
        for reg in range(1, 32):
            if known[reg] and halt["regs"].get(reg) != regs[reg]:
                return "%s: x%d read 0x%08x, the reference holds 0x%08x" % (
                    where, reg, halt["regs"].get(reg, -1), regs[reg]), compared
        compared += 1
    return None, compared


# ONE TEST

HEADER_KEYS = ["spike", "minimal", "interrupts", "plusargs", "max_cycles", "runs", "vector",
               "vcompare", "config"]


def header_options(source):
    opts = {"spike": True, "plusargs": [], "max_cycles": None, "runs": None, "minimal": True,
            "interrupts": False, "vector": False, "vcompare": True, "config": "default"}
    with open(source) as f:
        for line in f:
            m = re.match(r"^\s*(?://|#)\s*(%s):\s*(.*)$" % "|".join(HEADER_KEYS), line)
            if not m:
                continue
            key, value = m.group(1), m.group(2).strip()
            if key in ("spike", "minimal", "interrupts", "vector", "vcompare"):
                opts[key] = value.lower() == "yes"
            elif key == "config":
                opts["config"] = value
            elif key == "plusargs":
                opts["plusargs"] += value.split()
            elif key == "runs":
                opts["runs"] = (opts["runs"] or []) + [run.split() for run in value.split("|")]
            else:
                opts["max_cycles"] = int(value)
    return opts


# Responder settings for the random programs, chosen by seed
PROFILES = [
    [],
    ["+data_ready_low=40", "+fetch_ready_low=40", "+fetch_miss=40", "+fetch_miss_max=40",
     "+local_extra=50", "+remote_max=40"],
    ["+data_ready_low=0", "+fetch_ready_low=0", "+fetch_miss=0", "+local_extra=0",
     "+remote_max=4"],
]
PROFILE = {}

# Debug model settings for the random programs it halts
DEBUG_PLUSARGS = ["+dbg_halts=8", "+dbg_steps=3", "+dbg_gap_min=300", "+dbg_gap_max=5000",
                  "+max_cycles=400000"]


# Shipped builds: the default one and the one with PMP and the vector units removed. The
# vlsu build adds the core's vector memory ordering and a behavioural vector unit in the
# testbench, for the ordering tests ahead of the vector load-store unit. The nopmp build is the
# vlsu build with PMP removed, the cluster built with ENABLE_PMP=0 and the vector units on.
CONFIGS = {
    "default": {"params": [], "pmp_regions": 8, "cflags": [], "vector": True},
    "minimal": {"params": ["-GENABLE_PMP=0", "-GENABLE_VECTOR=0"], "pmp_regions": 0,
                "cflags": ["-DNO_PMP"], "vector": False},
    "vlsu": {"params": ["-GENABLE_VLSU=1", "+define+TB_VEC_MODEL"], "pmp_regions": 8,
             "cflags": [], "vector": True},
    "nopmp": {"params": ["-GENABLE_PMP=0", "-GENABLE_VLSU=1", "+define+TB_VEC_MODEL"],
              "pmp_regions": 0, "cflags": ["-DNO_PMP"], "vector": True},
}


def run_test(name, source, work, config, spike, seed, extra=(), coverage=""):
    os.makedirs(work, exist_ok=True)
    tb = config["tb"]
    opts = header_options(source)
    opts["plusargs"] += PROFILE.get(name, []) + list(extra)
    elf = os.path.join(work, name + ".elf")
    march = VEC_MARCH if opts["vector"] else MARCH
    r = run([CC, march] + CFLAGS + config["cflags"] +
            [os.path.join(CASES, "crt.S"), source, "-o", elf], 120)
    if r.returncode != 0:
        return False, "build failed: " + " ".join(r.stdout.strip().splitlines()[-2:])
    with open(os.path.join(work, name + ".dis"), "w") as f:
        f.write(run(["riscv64-unknown-elf-objdump", "-d", elf], 60).stdout)
    segments = list(elf_segments(elf))
    code_hex = os.path.join(work, "code.hex")
    data_hex = os.path.join(work, "data.hex")
    write_hex(code_hex, CODE_BASE, CODE_SIZE, segments)
    write_hex(data_hex, WINDOW_BASE, SPM_SIZE, segments)
    tohost = symbol(elf, "tohost")

    ref = None
    if opts["spike"]:
        spike_log = os.path.join(work, "spike.log")
        with open(spike_log, "w") as log:
            try:
                isa = SPIKE_VEC_ISA if opts["vector"] and config["vector"] else SPIKE_ISA
                sp = subprocess.run([spike, "--isa=" + isa, "--priv=mu",
                                     "--pmpregions=%d" % config["pmp_regions"],
                                     SPIKE_MEM, "--log-commits", "-l", elf],
                                    stdout=subprocess.DEVNULL, stderr=log, timeout=120)
            except subprocess.TimeoutExpired:
                return False, "spike timed out"
        if sp.returncode != 0:
            return False, "spike run ended with code %d (program failure code %d)" % (
                sp.returncode, sp.returncode)
        ref = cut_at_tohost(parse_commit_log(spike_log, True, ENTRY), tohost)
        if ref is None:
            return False, "spike log has no store to tohost"

    plusargs = ["+name=" + name, "+code=" + code_hex, "+data=" + data_hex,
                "+tohost=%x" % tohost,
                "+commit_log=" + os.path.join(work, "rtl_hart"),
                "+store_log=" + os.path.join(work, "rtl_stores.log"),
                "+vec_log=" + os.path.join(work, "rtl_vec"),
                "+dbg_log=" + os.path.join(work, "debug.log"),
                "+verilator+seed+%d" % seed, "+verilator+rand+reset+2"] + opts["plusargs"]
    if coverage:
        plusargs.append("+verilator+coverage+file+%s%s.dat" % (coverage, name))
    if opts["max_cycles"]:
        plusargs.append("+max_cycles=%d" % opts["max_cycles"])
    try:
        r = run([tb] + plusargs, 300, cwd=work)
    except subprocess.TimeoutExpired:
        return False, "testbench timed out"
    with open(os.path.join(work, "tb.log"), "w") as f:
        f.write(r.stdout)
    if "tb_core: PASS" not in r.stdout:
        # a failed assertion stops the run before the testbench prints anything
        lines = [l for l in r.stdout.splitlines()
                 if ("tb_core:" in l and "cycles" not in l) or "Assertion failed" in l]
        return False, "; ".join(lines[-3:]) or "testbench ended without a result"

    if ref is not None:
        dut = parse_commit_log(os.path.join(work, "rtl_hart0.log"), False)
        exclude, note = [], ""
        if opts["interrupts"]:
            # handler entries and the handler's own stores are not in the reference
            dut, taken = strip_interrupts(dut)
            if taken == 0:
                return False, "no interrupt was taken"
            exclude = [(symbol(elf, "trap_save"), symbol(elf, "irq_log_index") + 4 * 65),
                       (WINDOW_BASE + 0x80000, WINDOW_BASE + 0x83000)]
            note = ", %d interrupts taken" % taken
        diff = compare(ref, dut)
        if diff:
            return False, "commit log: " + diff
        diff, stores = compare_stores(ref, os.path.join(work, "rtl_stores.log"), exclude)
        if diff:
            return False, diff
        if opts["vector"] and opts["vcompare"] and config["vector"]:
            vec_log = os.path.join(work, "rtl_vec0.log")
            if not os.path.exists(vec_log):
                return False, "no vector write log (is the vector write monitor bound?)"
            diff, count = compare_vector(ref, parse_vector_log(vec_log))
            if diff:
                return False, diff
            note += ", %d vector instructions" % count
        halts = read_debug_log(os.path.join(work, "debug.log"))
        if halts:
            diff, count = check_halts(halts, ref)
            if diff:
                return False, "debug: " + diff
            if count == 0:
                return False, "debug: no halt fell inside the reference log"
            note += ", %d halts and steps match" % count
        return True, "%d entries and %d stores match spike%s" % (len(ref), stores, note)
    return True, "self-checked"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "unit", "core"))
    ap.add_argument("--spike", default=shutil.which("spike") or "spike")
    ap.add_argument("--seeds", type=int, default=20)
    ap.add_argument("--length", type=int, default=4000)
    ap.add_argument("--irq-seeds", type=int, default=10,
                    help="random programs run with random interrupts")
    ap.add_argument("--minimal-seeds", type=int, default=5,
                    help="random seeds also run on the build without PMP and vector units")
    ap.add_argument("--vec-seeds", type=int, default=4,
                    help="random vector programs, default build only")
    ap.add_argument("--vec-length", type=int, default=300)
    ap.add_argument("--dbg-seeds", type=int, default=2,
                    help="random programs halted, read and stepped by the debug model")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--only", default="", help="regular expression on test names")
    ap.add_argument("--no-build", action="store_true")
    ap.add_argument("--build-only", action="store_true",
                    help="build the testbenches that the chosen tests use, run nothing")
    ap.add_argument("--coverage", default="",
                    help="coverage data file prefix; each test writes PREFIX<test>.dat")
    args = ap.parse_args()

    CONFIGS["default"]["tb"] = os.path.join(args.build, "tb_core")
    CONFIGS["minimal"]["tb"] = os.path.join(args.build, "minimal", "unit", "core", "tb_core")
    CONFIGS["vlsu"]["tb"] = os.path.join(args.build, "vlsu", "unit", "core", "tb_core")
    CONFIGS["nopmp"]["tb"] = os.path.join(args.build, "nopmp", "unit", "core", "tb_core")
    results = []

    def wanted(name):
        return not args.only or re.search(args.only, name)

    tests = []
    for f in sorted(os.listdir(CASES)):
        if f.endswith(".S") and f != "crt.S":
            path = os.path.join(CASES, f)
            opts = header_options(path)
            if opts["config"] != "default":
                configs = [opts["config"]]
            else:
                configs = ["default"] + (["minimal"] if opts["minimal"] else [])
            for config in configs:
                prefix = "" if config == "default" else config + "_"
                if opts["runs"]:
                    for n, plusargs in enumerate(opts["runs"], 1):
                        tests.append(("%s%s_%d" % (prefix, f[:-2], n), path, 1, plusargs, config))
                else:
                    tests.append((prefix + f[:-2], path, 1, [], config))
    if args.coverage:
        os.makedirs(os.path.dirname(os.path.abspath(args.coverage)), exist_ok=True)
    gen_dir = os.path.join(args.build, "gen")
    os.makedirs(gen_dir, exist_ok=True)
    for seed in range(1, args.seeds + 1):
        name = "random_%02d" % seed
        if not (wanted(name) or wanted("minimal_" + name)):
            continue
        src = os.path.join(gen_dir, name + ".S")
        r = run([sys.executable, GEN, "--seed", str(seed), "--length", str(args.length),
                 "--out", src], 120)
        if r.returncode != 0:
            results.append((name, False, "generator failed: " + r.stdout[-300:]))
            continue
        tests.append((name, src, seed, [], "default"))
        PROFILE[name] = PROFILES[seed % len(PROFILES)]
        if seed <= args.minimal_seeds:
            tests.append(("minimal_" + name, src, seed, [], "minimal"))
            PROFILE["minimal_" + name] = PROFILE[name]
    for seed in range(1, args.irq_seeds + 1):
        name = "random_irq_%02d" % seed
        if not wanted(name):
            continue
        src = os.path.join(gen_dir, name + ".S")
        r = run([sys.executable, GEN, "--seed", str(100 + seed), "--length", str(args.length),
                 "--interrupts", "--out", src], 120)
        if r.returncode != 0:
            results.append((name, False, "generator failed: " + r.stdout[-300:]))
            continue
        tests.append((name, src, 100 + seed, [], "default"))
        PROFILE[name] = PROFILES[seed % len(PROFILES)]
    for seed in range(1, args.vec_seeds + 1):
        name = "random_vec_%02d" % seed
        if not wanted(name):
            continue
        src = os.path.join(gen_dir, name + ".S")
        r = run([sys.executable, VEC_GEN, "--seed", str(seed), "--length", str(args.vec_length),
                 "--out", src], 120)
        if r.returncode != 0:
            results.append((name, False, "generator failed: " + r.stdout[-300:]))
            continue
        tests.append((name, src, seed, [], "default"))
        PROFILE[name] = PROFILES[seed % len(PROFILES)]
    for seed in range(1, args.dbg_seeds + 1):
        name = "random_dbg_%02d" % seed
        if not wanted(name):
            continue
        src = os.path.join(gen_dir, name + ".S")
        r = run([sys.executable, GEN, "--seed", str(200 + seed), "--length", str(args.length),
                 "--out", src], 120)
        if r.returncode != 0:
            results.append((name, False, "generator failed: " + r.stdout[-300:]))
            continue
        plusargs = DEBUG_PLUSARGS + (["+dbg_extra"] if seed == 1 else [])
        tests.append((name, src, 200 + seed, plusargs, "default"))
        PROFILE[name] = PROFILES[seed % len(PROFILES)]
    # one vector program halted in the same way
    name = "random_dbg_vec_01"
    if args.dbg_seeds and wanted(name):
        src = os.path.join(gen_dir, name + ".S")
        r = run([sys.executable, VEC_GEN, "--seed", "201", "--length", str(args.vec_length),
                 "--out", src], 120)
        if r.returncode != 0:
            results.append((name, False, "generator failed: " + r.stdout[-300:]))
        else:
            tests.append((name, src, 201, DEBUG_PLUSARGS, "default"))
            PROFILE[name] = PROFILES[1]
    tests = [t for t in tests if wanted(t[0])]

    # Only the testbench builds that the chosen tests use
    if not args.no_build:
        build_root = os.path.dirname(os.path.dirname(os.path.abspath(args.build)))
        vflags = run(["make", "-C", ROOT, "-s", "--no-print-directory", "--eval",
                      "print-vflags: ; @echo $(VFLAGS_TB)", "print-vflags"], 60).stdout.strip()
        builds = [("default", build_root),
                  ("minimal", os.path.join(os.path.abspath(args.build), "minimal")),
                  ("vlsu", os.path.join(os.path.abspath(args.build), "vlsu")),
                  ("nopmp", os.path.join(os.path.abspath(args.build), "nopmp"))]
        used = set(t[4] for t in tests)
        for config, root in [b for b in builds if b[0] in used]:
            cmd = ["make", "-C", ROOT, "--no-print-directory", "build-unit-core",
                   "BUILD=" + root]
            if CONFIGS[config]["params"]:
                cmd.append("VFLAGS_TB=" + " ".join([vflags] + CONFIGS[config]["params"]))
            r = run(cmd, 1200)
            if r.returncode != 0:
                print(r.stdout[-3000:])
                results.append(("build_" + config, False, "testbench build failed"))
    for name in set(t[4] for t in tests):
        if not os.access(CONFIGS[name]["tb"], os.X_OK):
            results.append(("build", False, "testbench %s missing" % CONFIGS[name]["tb"]))
    if any(not ok for _, ok, _ in results):
        for name, _, why in results:
            print("CASE %s: FAIL %s" % (name, why))
        print("core: 0 passed, %d failed" % len(results))
        return 1
    if args.build_only:
        print("core: testbenches built for %d tests" % len(tests))
        return 0
    if not tests:
        print("core: 0 passed, 1 failed (no test matches %s)" % args.only)
        return 1

    def one(t):
        name, src, seed, extra, config = t
        try:
            ok, why = run_test(name, src, os.path.join(args.build, "runs", name),
                               CONFIGS[config], args.spike, seed, extra, args.coverage)
        except Exception as exc:  # a crash of the flow is a failure
            ok, why = False, "flow error: %r" % exc
        return name, ok, why

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results += list(pool.map(one, tests))

    passed = sum(1 for _, ok, _ in results if ok)
    for name, ok, why in results:
        print("CASE %s: %s %s" % (name, "PASS" if ok else "FAIL", why))
    print("core: %d passed, %d failed" % (passed, len(results) - passed))
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
