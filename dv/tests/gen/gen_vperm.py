#!/usr/bin/env python3
"""Writes dv/tests/cases/vperm_spike.txt, the expected results of the permutation unit's
instructions as Spike computes them.

Every case fills the 32 vector registers from a xorshift32 stream, sets vtype and vl and runs
one instruction. Spike raises an illegal-instruction exception for vector arithmetic with a
nonzero vstart, so every case here runs from vstart 0; tb_vperm tests vstart against its own
model. Spike runs all cases in one program and its commit log gives the
registers that the instruction wrote. tb_vperm rebuilds the same register contents from the
seed and compares the unit's results with the file. Run it again after changing the case
list: python3 dv/tests/gen/gen_vperm.py --spike spike
"""

import argparse
import os
import random
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
OUT = os.path.join(ROOT, "dv", "tests", "cases", "vperm_spike.txt")
ISA = "rv32imac_zicsr_zifencei_zve32x_zvl128b"
CC = "riscv64-unknown-elf-gcc"
CFLAGS = ["-march=rv32imac_zicsr_zifencei_zve32x", "-mabi=ilp32", "-nostdlib",
          "-nostartfiles", "-static"]
BASE = 0x80000000
NREGS = 32
CASES_PER_CONFIG = 2

F3_OPIVV, F3_OPMVV, F3_OPIVI, F3_OPIVX, F3_OPMVX = 0, 2, 3, 4, 6

# name, funct6, funct3, fixed vs1 or vs2 field (None: a register), kind
OPS = [
    ("vrgather_vv", 0b001100, F3_OPIVV, None, "gather_vv"),
    ("vrgatherei16_vv", 0b001110, F3_OPIVV, None, "gather_ei16"),
    ("vrgather_vx", 0b001100, F3_OPIVX, None, "scalar"),
    ("vrgather_vi", 0b001100, F3_OPIVI, None, "imm"),
    ("vslideup_vx", 0b001110, F3_OPIVX, None, "scalar"),
    ("vslideup_vi", 0b001110, F3_OPIVI, None, "imm"),
    ("vslidedown_vx", 0b001111, F3_OPIVX, None, "scalar"),
    ("vslidedown_vi", 0b001111, F3_OPIVI, None, "imm"),
    ("vslide1up_vx", 0b001110, F3_OPMVX, None, "scalar"),
    ("vslide1down_vx", 0b001111, F3_OPMVX, None, "scalar"),
    ("vcompress_vm", 0b010111, F3_OPMVV, None, "compress"),
    ("vredsum_vs", 0b000000, F3_OPMVV, None, "red"),
    ("vredand_vs", 0b000001, F3_OPMVV, None, "red"),
    ("vredor_vs", 0b000010, F3_OPMVV, None, "red"),
    ("vredxor_vs", 0b000011, F3_OPMVV, None, "red"),
    ("vredminu_vs", 0b000100, F3_OPMVV, None, "red"),
    ("vredmin_vs", 0b000101, F3_OPMVV, None, "red"),
    ("vredmaxu_vs", 0b000110, F3_OPMVV, None, "red"),
    ("vredmax_vs", 0b000111, F3_OPMVV, None, "red"),
    ("vwredsumu_vs", 0b110000, F3_OPIVV, None, "wred"),
    ("vwredsum_vs", 0b110001, F3_OPIVV, None, "wred"),
    ("vmandn_mm", 0b011000, F3_OPMVV, None, "mlogic"),
    ("vmand_mm", 0b011001, F3_OPMVV, None, "mlogic"),
    ("vmor_mm", 0b011010, F3_OPMVV, None, "mlogic"),
    ("vmxor_mm", 0b011011, F3_OPMVV, None, "mlogic"),
    ("vmorn_mm", 0b011100, F3_OPMVV, None, "mlogic"),
    ("vmnand_mm", 0b011101, F3_OPMVV, None, "mlogic"),
    ("vmnor_mm", 0b011110, F3_OPMVV, None, "mlogic"),
    ("vmxnor_mm", 0b011111, F3_OPMVV, None, "mlogic"),
    ("vcpop_m", 0b010000, F3_OPMVV, 0b10000, "xres"),
    ("vfirst_m", 0b010000, F3_OPMVV, 0b10001, "xres"),
    ("vmsbf_m", 0b010100, F3_OPMVV, 0b00001, "mset"),
    ("vmsof_m", 0b010100, F3_OPMVV, 0b00010, "mset"),
    ("vmsif_m", 0b010100, F3_OPMVV, 0b00011, "mset"),
    ("viota_m", 0b010100, F3_OPMVV, 0b10000, "iota"),
    ("vid_v", 0b010100, F3_OPMVV, 0b10001, "id"),
    ("vmv_x_s", 0b010000, F3_OPMVV, 0b00000, "xres"),
    ("vmv_s_x", 0b010000, F3_OPMVX, 0b00000, "mvsx"),
]

# vlmul encoding and (numerator, denominator)
LMULS = {6: (1, 4), 7: (1, 2), 0: (1, 1), 1: (2, 1), 2: (4, 1), 3: (8, 1)}
LMUL_NAME = {6: "mf4", 7: "mf2", 0: "m1", 1: "m2", 2: "m4", 3: "m8"}

UNMASKED = {"compress", "mlogic", "mvsx"}
ONE_REG_SOURCE = {"mlogic", "xres", "mset", "iota"}
ONE_REG_DEST = {"red", "wred", "mlogic", "mset", "mvsx"}


def xorshift(state):
    state ^= (state << 13) & 0xFFFFFFFF
    state ^= state >> 17
    state ^= (state << 5) & 0xFFFFFFFF
    return state


def registers(seed, sparse, index):
    """The register contents of a case, as tb_vperm builds them."""
    state = seed
    regs = []
    for _ in range(NREGS):
        value = 0
        for word in range(4):
            state = xorshift(state)
            w = state
            if sparse:
                for _ in range(3):
                    state = xorshift(state)
                    w &= state
            value |= w << (32 * word)
        regs.append(value)
    first, count, eew_bytes, modulus = index
    for r in range(first, first + count):
        per = 16 // eew_bytes
        bits = 8 * eew_bytes
        for e in range(per):
            v = (regs[r] >> (bits * e)) & ((1 << bits) - 1)
            if v % 16 != 0:
                v = v % modulus
            regs[r] = (regs[r] & ~(((1 << bits) - 1) << (bits * e))) | (v << (bits * e))
    return regs


def legal(kind, sew, lmul):
    num, den = LMULS[lmul]
    if (8 << sew) * den > 32 * num:
        return False
    if kind == "wred" and sew == 2:
        return False
    if kind == "gather_ei16":
        emul_num, emul_den = 16 * num, (8 << sew) * den
        if emul_num > 8 * emul_den or 8 * emul_num < emul_den:
            return False
    return True


def make_cases(rng):
    cases = []
    for name, funct6, funct3, fixed, kind in OPS:
        for sew in range(3):
            for lmul in LMULS:
                if not legal(kind, sew, lmul):
                    continue
                for variant in range(CASES_PER_CONFIG):
                    cases.append(make_case(rng, name, funct6, funct3, fixed, kind, sew, lmul,
                                           variant))
    return cases


def make_case(rng, name, funct6, funct3, fixed, kind, sew, lmul, variant):
    num, den = LMULS[lmul]
    ebytes = 1 << sew
    vlmax = num * (16 // ebytes) // den
    group = num if den == 1 else 1
    choice = rng.randrange(4) if variant else rng.choice([0, 1, 2])
    vl = [0, vlmax, rng.randint(1, vlmax), rng.randint(1, vlmax)][choice]
    vm = 1 if kind in UNMASKED or name == "vmv_x_s" else rng.randrange(2)
    sparse = rng.randrange(3) == 0

    # groups in separate regions, v0 holds the mask
    def pick(region, n):
        return 8 * region + n * rng.randrange(8 // n)

    regions = [1, 2, 3]
    rng.shuffle(regions)
    src_n = 1 if kind in ONE_REG_SOURCE else group
    idx_n = group
    if kind == "gather_ei16":
        idx_n = max(1, (2 * num) // (ebytes * den))
    if kind in ("compress", "red", "wred", "mlogic"):
        idx_n = 1
    vd = pick(regions[0], 1 if kind in ONE_REG_DEST else group)
    vs2 = pick(regions[1], src_n)
    vs1 = pick(regions[2], idx_n)
    if kind in ("red", "wred", "mlogic") and rng.randrange(4) == 0:
        vd = vs2

    x = rng.choice([rng.randrange(vlmax + 3), rng.randrange(5), rng.getrandbits(32), vlmax - 1,
                    0xFFFFFFF0])
    if kind == "imm":
        x = rng.randrange(32)

    field1 = vs1
    field2 = vs2
    rd = vd
    if fixed is not None:
        if kind == "mvsx":
            field2 = fixed
            field1 = 11
        else:
            field1 = fixed
    if kind == "scalar":
        field1 = 11
    if kind == "imm":
        field1 = x
    if kind == "id":
        field2 = 0
    if kind == "xres":
        rd = 10
    instr = (funct6 << 26) | (vm << 25) | (field2 << 20) | (field1 << 15) | (funct3 << 12) \
        | (rd << 7) | 0b1010111

    index = (0, 0, 1, 1)
    if kind == "gather_vv":
        index = (vs1, idx_n, ebytes, vlmax + 2)
    if kind == "gather_ei16":
        index = (vs1, idx_n, 2, vlmax + 2)
    seed = rng.getrandbits(32) | 1
    return {
        "name": "%s_e%d_%s_%d" % (name, 8 << sew, LMUL_NAME[lmul], variant),
        "instr": instr, "sew": sew, "lmul": lmul, "vl": vl, "x": x,
        "seed": seed, "sparse": int(sparse), "index": index,
        "scalar": kind == "xres",
        "regs": registers(seed, sparse, index),
    }


def program(cases):
    lines = ["  .section .text.init", "  .globl _start", "_start:", "  li t0, 0x600",
             "  csrs mstatus, t0"]
    for n, case in enumerate(cases):
        num, den = LMULS[case["lmul"]]
        lines += [
            "  la t0, init_%d" % n,
            "  vl8re8.v v0, (t0)", "  addi t0, t0, 128",
            "  vl8re8.v v8, (t0)", "  addi t0, t0, 128",
            "  vl8re8.v v16, (t0)", "  addi t0, t0, 128",
            "  vl8re8.v v24, (t0)",
            "  li a1, 0x%x" % case["x"],
            "  li a2, %d" % case["vl"],
            "  vsetvli t1, a2, e%d, %s, tu, mu" % (8 << case["sew"], LMUL_NAME[case["lmul"]]),
            "  .word 0x%08x" % case["instr"],
        ]
    lines += ["  li t0, 1", "  la t1, tohost", "  sw t0, 0(t1)", "1: j 1b", "  .data"]
    for n, case in enumerate(cases):
        lines.append("  .align 4")
        lines.append("init_%d:" % n)
        for value in case["regs"]:
            words = [(value >> (32 * w)) & 0xFFFFFFFF for w in range(4)]
            lines.append("  .word " + ", ".join("0x%08x" % w for w in words))
    lines += ["  .section .tohost, \"aw\"", "  .align 6", "  .globl tohost", "tohost: .word 0, 0",
              "  .globl fromhost", "fromhost: .word 0, 0"]
    return "\n".join(lines) + "\n"


LINK = """SECTIONS {
  . = 0x80000000;
  .text : { *(.text.init) *(.text) }
  . = ALIGN(64);
  .tohost : { *(.tohost) }
  .data : { *(.data) }
}
"""

COMMIT = re.compile(r"^core\s+0: 3 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")


def run_spike(spike, cases, work):
    src = os.path.join(work, "vperm.S")
    ld = os.path.join(work, "link.ld")
    elf = os.path.join(work, "vperm.elf")
    with open(src, "w") as f:
        f.write(program(cases))
    with open(ld, "w") as f:
        f.write(LINK)
    subprocess.run([CC] + CFLAGS + ["-T", ld, src, "-o", elf], check=True,
                   stderr=subprocess.DEVNULL)
    limit = 30 * len(cases) + 100
    log = os.path.join(work, "spike.log")
    with open(log, "w") as f:
        subprocess.run([spike, "--isa=" + ISA, "--priv=m", "-m0x80000000:0x400000",
                        "--instructions=%d" % limit, "--log-commits", "-l", elf],
                       stdout=subprocess.DEVNULL, stderr=f, timeout=600, check=True)
    results = []
    with open(log) as f:
        for line in f:
            if "exception" in line or "trap" in line:
                sys.exit("spike took a trap: " + line.strip())
            m = COMMIT.match(line)
            if not m:
                continue
            word = int(m.group(2), 16)
            if word & 0x7F != 0b1010111 or (word >> 12) & 7 == 7:
                continue
            writes = dict(re.findall(r"\b([vx]\d+)\s+0x([0-9a-f]+)", m.group(3)))
            results.append(writes)
    if len(results) != len(cases):
        sys.exit("spike committed %d test instructions for %d cases" % (len(results), len(cases)))
    return results


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--spike", default="spike")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--out", default=OUT)
    args = ap.parse_args()
    rng = random.Random(args.seed)
    cases = make_cases(rng)
    with tempfile.TemporaryDirectory() as work:
        results = run_spike(args.spike, cases, work)
    with open(args.out, "w") as f:
        f.write("# Generated by dv/tests/gen/gen_vperm.py from Spike commit logs. Do not edit.\n")
        f.write("# case name instr sew lmul vl x seed sparse index_reg index_count "
                "index_bytes index_modulus has_scalar scalar writes\n")
        f.write("# then one line per register the instruction wrote: v reg value\n")
        for case, writes in zip(cases, results):
            vwrites = sorted((int(k[1:]), int(v, 16)) for k, v in writes.items()
                             if k.startswith("v"))
            scalar = int(writes.get("x10", "0"), 16) if case["scalar"] else 0
            first, count, eew_bytes, modulus = case["index"]
            f.write("case %s %08x %d %d %d %08x %08x %d %d %d %d %d %d %08x %d\n" % (
                case["name"], case["instr"], case["sew"], case["lmul"], case["vl"],
                case["x"], case["seed"], case["sparse"], first, count,
                eew_bytes, modulus, int(case["scalar"]), scalar, len(vwrites)))
            for reg, value in vwrites:
                f.write("v %d %032x\n" % (reg, value))
    print("%d cases written to %s" % (len(cases), os.path.relpath(args.out, ROOT)))


if __name__ == "__main__":
    main()
