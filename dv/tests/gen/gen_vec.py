#!/usr/bin/env python3
"""Random Zve32x program generator for the core-level comparison with Spike.

The program enables the vector unit, fills every vector register without
vector loads, runs random arithmetic, mask, permutation and CSR items over
every SEW and LMUL, and ends with a dump of every register. Vector loads and
stores are not generated. vstart is written and read back but never left
nonzero in front of an arithmetic instruction, because the reference
simulator traps those (the V extension allows either)."""

import argparse
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from vec_isa import (LMUL_NAME, LMULS, OPS, SEWS, SPECIAL, Picker,  # noqa: E402
                     legal_vtype, vlmax, vtype_value)

# x1 link, x24-x27 trap handler, x5-x7 saved by the handler
FREE = list(range(10, 24)) + [28, 29, 30, 31]
COMBOS = [(s, l) for s in SEWS for l in LMULS if legal_vtype(s, l)]

# instruction classes and their weights in the body
WEIGHTS = {"alu": 30, "fxp": 10, "mul": 14, "div": 5, "perm": 16}


class Generator:
    def __init__(self, seed, length, top=False):
        self.top = top
        self.rnd = random.Random(seed)
        self.length = length
        self.lines = []
        # every third seed keeps most operands in a few registers, so that nearly every
        # instruction depends on a recent one
        hot = self.rnd.sample(range(32), 5) if seed % 3 == 0 else None
        self.picker = Picker(self.rnd, hot)
        self.sew, self.lmul, self.vl = 32, (1, 1), 4
        self.by_class = {}
        for op in OPS:
            cls = [c for c in WEIGHTS if c in op["flags"]][0]
            self.by_class.setdefault(cls, []).append(op)

    def emit(self, text):
        self.lines.append("  " + text)

    def reg(self):
        return self.rnd.choice(FREE)

    def value(self):
        if self.rnd.random() < 0.35:
            return self.rnd.choice(SPECIAL)
        if self.rnd.random() < 0.3:
            return self.rnd.getrandbits(self.rnd.choice([5, 8, 16]))
        return self.rnd.getrandbits(32)

    def li(self, reg, value):
        self.emit("li x%d, 0x%x" % (reg, value & 0xFFFFFFFF))

    # CONFIGURATION
    def set_vtype(self, sew, lmul, avl=None, form=None):
        form = form or self.rnd.choice(["vsetvli", "vsetvli", "vsetivli", "vsetvl", "vlmax"])
        ta, ma = self.rnd.randrange(2), self.rnd.randrange(2)
        top = vlmax(sew, lmul)
        if avl is None:
            avl = self.rnd.choice([0, 1, top - 1, top, top, top + 1, 2 * top, 0xFFFFFFFF,
                                   self.rnd.randrange(2 * top + 2)])
        name = "e%d, %s, %s, %s" % (sew, LMUL_NAME[lmul], "ta" if ta else "tu",
                                     "ma" if ma else "mu")
        rd = self.reg() if self.rnd.random() < 0.8 else 0
        if form == "vsetivli":
            avl = min(avl, 31)
            self.emit("vsetivli x%d, %d, %s" % (rd, avl, name))
        elif form == "vlmax":
            rd = self.reg()
            avl = top
            self.emit("vsetvli x%d, x0, %s" % (rd, name))
        elif form == "vsetvl":
            a, t = self.rnd.sample(FREE, 2)
            self.li(a, avl)
            self.li(t, vtype_value(sew, lmul, ta, ma))
            self.emit("vsetvl x%d, x%d, x%d" % (rd, a, t))
        else:
            a = self.reg()
            self.li(a, avl)
            self.emit("vsetvli x%d, x%d, %s" % (rd, a, name))
        self.sew, self.lmul, self.vl = sew, lmul, min(avl, top)

    def random_vtype(self):
        sew, lmul = self.rnd.choice(COMBOS)
        self.set_vtype(sew, lmul)

    def illegal_vtype(self):
        # vill: vl becomes 0 and the next vector instruction would trap, so a
        # legal vtype follows at once
        bad = self.rnd.choice([
            vtype_value(32, (1, 2)),               # SEW above LMUL*ELEN
            (3 << 3),                              # SEW 64
            5,                                     # LMUL 1/8
            4,                                     # reserved LMUL
            vtype_value(8, (1, 1)) | (1 << 8),     # reserved bit
        ])
        a, t = self.rnd.sample(FREE, 2)
        self.li(a, self.rnd.randrange(1, 40))
        self.li(t, bad)
        self.emit("vsetvl x%d, x%d, x%d" % (self.reg(), a, t))
        self.emit("csrr x%d, vtype" % self.reg())
        self.emit("csrr x%d, vl" % self.reg())
        self.random_vtype()

    # FILL
    def fill(self):
        # vmv.v.x with vl 4, 3, 2, 1 leaves word k from the move with vl k + 1
        for k in (3, 2, 1, 0):
            self.emit("vsetivli x0, %d, e32, m1, tu, mu" % (k + 1))
            for n in range(32):
                a = self.reg()
                self.li(a, self.value())
                self.emit("vmv.v.x v%d, x%d" % (n, a))
        self.emit("vsetivli x0, 4, e32, m1, tu, mu")
        self.sew, self.lmul, self.vl = 32, (1, 1), 4
        for n in self.rnd.sample(range(32), 4):
            a = self.reg()
            self.li(a, self.value())
            self.emit("vslide1down.vx v%d, v%d, x%d" % (n, n, a))
        # a few registers with element indices and merged patterns
        for n in self.rnd.sample(range(1, 32), 4):
            self.emit("vid.v v%d" % n)
        a = self.reg()
        self.li(a, self.value())
        self.emit("vmerge.vxm v%d, v%d, x%d, v0" % (self.rnd.randrange(1, 32),
                                                    self.rnd.randrange(32), a))

    # ITEMS
    def arithmetic(self):
        cls = self.rnd.choices(list(WEIGHTS), list(WEIGHTS.values()))[0]
        for _ in range(20):
            op = self.rnd.choice(self.by_class[cls])
            got = self.picker.pick(op, self.sew, self.lmul, FREE)
            if got is None:
                continue
            text, dest, _, _ = got
            for line in self.scalar_setup(text):
                self.emit(line)
            self.emit(text)
            if op["dest"][0] == "rd":
                rd = text.split()[1].rstrip(",")
                self.emit("add x%d, %s, x%d" % (self.reg(), rd, self.reg()))
            return

    def scalar_setup(self, text):
        # refresh a scalar operand now and then so special values reach it
        out = []
        for token in text.replace(",", " ").split()[2:]:
            if token.startswith("x") and token[1:].isdigit() and self.rnd.random() < 0.5:
                out.append("li %s, 0x%x" % (token, self.value()))
        return out

    def csr(self):
        choice = self.rnd.randrange(9)
        r = self.reg()
        if choice == 0:
            self.emit("csrwi vxrm, %d" % self.rnd.randrange(4))
        elif choice == 1:
            self.emit("csrr x%d, vxsat" % r)
        elif choice == 2:
            self.emit("csrwi vxsat, 0")
        elif choice == 3:
            self.emit("csrr x%d, vcsr" % r)
        elif choice == 4:
            self.li(r, self.rnd.randrange(8))
            self.emit("csrw vcsr, x%d" % r)
        elif choice == 5:
            self.emit("csrwi vstart, %d" % self.rnd.randrange(1, 32))
            self.emit("csrr x%d, vstart" % r)
            self.emit("csrwi vstart, 0")
        elif choice == 6:
            # a vset instruction resets vstart
            self.emit("csrwi vstart, %d" % self.rnd.randrange(1, 32))
            self.random_vtype()
            self.emit("csrr x%d, vstart" % r)
        elif choice == 7:
            self.emit("csrr x%d, %s" % (r, self.rnd.choice(["vl", "vtype", "vlenb"])))
        else:
            self.emit("csrr x%d, vxrm" % r)

    def mask_refresh(self):
        a = self.reg()
        self.li(a, self.value())
        if self.rnd.random() < 0.5:
            regs = max(1, self.lmul[0] // self.lmul[1])
            self.emit("vmsltu.vx v0, v%d, x%d" % (self.rnd.randrange(0, 32, regs), a))
        else:
            self.emit("vmv.s.x v0, x%d" % a)

    def scalar(self):
        a, b, c = self.reg(), self.reg(), self.reg()
        self.emit("%s x%d, x%d, x%d" % (self.rnd.choice(["add", "xor", "sub", "mul"]), a, b, c))

    def dump(self):
        self.emit("vsetivli x0, 4, e32, m1, tu, mu")
        for n in range(32):
            self.emit("vor.vv v%d, v%d, v%d" % (n, n, n))
            self.emit("vmv.x.s x%d, v%d" % (self.reg(), n))
        for r in FREE:
            self.emit("add x%d, x%d, x0" % (r, r))
        self.emit("csrr x10, vxsat")
        self.emit("csrr x11, vcsr")

    def program(self):
        if self.top:
            self.lines += ['#include "tri_test.h"', "", "  .text", "  .globl main", "main:"]
        else:
            self.lines += ['#include "core_test.h"', "", "  .text", "  .globl test_main",
                           "test_main:"]
        self.emit("li t0, 0x200")
        self.emit("csrs mstatus, t0")
        for r in FREE:
            self.li(r, self.value())
        self.fill()
        self.random_vtype()
        for _ in range(self.length):
            p = self.rnd.random()
            if p < 0.08:
                self.random_vtype()
            elif p < 0.09:
                self.illegal_vtype()
            elif p < 0.15:
                self.csr()
            elif p < 0.18:
                self.mask_refresh()
            elif p < 0.22:
                self.scalar()
            else:
                self.arithmetic()
        self.dump()
        if self.top:
            self.emit("li a0, 0")
            self.emit("ret")
        else:
            self.emit("j pass")
        return "\n".join(self.lines) + "\n"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, required=True)
    ap.add_argument("--length", type=int, default=400, help="number of random items")
    ap.add_argument("--out", required=True)
    ap.add_argument("--top", action="store_true",
                    help="a main function for the cluster start-up code instead of a core test")
    args = ap.parse_args()
    text = Generator(args.seed, args.length, args.top).program()
    with open(args.out, "w") as f:
        f.write("// Generated by dv/tests/gen/gen_vec.py --seed %d --length %d%s\n"
                "// vector: yes\n// minimal: no\n" % (args.seed, args.length,
                                                      " --top" if args.top else ""))
        f.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
