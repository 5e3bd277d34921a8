#!/usr/bin/env python3
"""Random Zve32x program generator for the core-level comparison with Spike.

The program enables the vector unit, fills every vector register without
vector loads, runs random arithmetic, mask, permutation and CSR items over
every SEW and LMUL, and ends with a dump of every register. vstart is written
and read back but never left nonzero in front of an arithmetic instruction,
because the reference simulator traps those (the V extension allows either).

With --mem the body also runs every vector load and store form inside a data
area of its own hart, and the dump reads the whole area back with scalar
loads, so the comparison of the loaded values covers the stores."""

import argparse
import os
import random
import sys
from fractions import Fraction

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from vec_isa import (ELEN, LMUL_NAME, LMULS, OPS, SEWS, SPECIAL, Picker,  # noqa: E402
                     legal_vtype, vlmax, vtype_value)

# x1 link, x24-x27 trap handler, x5-x7 saved by the handler
FREE = list(range(10, 24)) + [28, 29, 30, 31]
COMBOS = [(s, l) for s in SEWS for l in LMULS if legal_vtype(s, l)]

# instruction classes and their weights in the body
WEIGHTS = {"alu": 30, "fxp": 10, "mul": 14, "div": 5, "perm": 16}

# DATA AREAS
# Hart h owns AREA_SIZE bytes at AREA_BASE + h * AREA_SIZE, so the harts share
# no written word. x8 holds the area and x9 is the address scratch register.
AREA_BASE = 0x1004_0000
AREA_SIZE = 0x800
AREA_REG = 8
SCRATCH = 9
# The V extension reserves memory EMUL only below 1/8 and above 8.
EMUL_MIN_DEN = 8
MEM_FORMS = {"unit": 16, "strided": 16, "indexed": 18, "segment": 22, "mask": 6, "whole": 8,
             "ff": 8}


class Generator:
    def __init__(self, seed, length, top=False, mem=False):
        self.top = top
        self.mem = mem
        self.tables = []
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

    # MEMORY
    def area_init(self):
        # a Weyl sequence seeded with the hart number fills the area, four words a step
        self.emit("li x%d, 0x%x" % (AREA_REG, AREA_BASE))
        self.emit("slli x%d, a0, %d" % (SCRATCH, AREA_SIZE.bit_length() - 1))
        self.emit("add x%d, x%d, x%d" % (AREA_REG, AREA_REG, SCRATCH))
        self.emit("mv x5, x%d" % AREA_REG)
        self.emit("li x6, %d" % (AREA_SIZE // 16))
        self.emit("li x7, 0x2545f491")
        self.emit("add x7, x7, a0")
        self.emit("li x%d, 0x9e3779b9" % SCRATCH)
        self.lines.append("1:")
        for word in range(4):
            self.emit("add x7, x7, x%d" % SCRATCH)
            self.emit("sw x7, %d(x5)" % (4 * word))
        self.emit("addi x5, x5, 16")
        self.emit("addi x6, x6, -1")
        self.emit("bnez x6, 1b")

    def area_readback(self):
        # every word of the area goes through a compared scalar load
        self.emit("mv x5, x%d" % AREA_REG)
        self.emit("li x6, %d" % (AREA_SIZE // 16))
        self.emit("li x7, 0")
        self.lines.append("2:")
        for word in range(4):
            self.emit("lw x%d, %d(x5)" % (SCRATCH, 4 * word))
            self.emit("add x7, x7, x%d" % SCRATCH)
        self.emit("addi x5, x5, 16")
        self.emit("addi x6, x6, -1")
        self.emit("bnez x6, 2b")

    def data_emul(self, eew):
        """Registers per field of a data group at this EEW, or None if EMUL is reserved."""
        num, den = eew * self.lmul[0], self.sew * self.lmul[1]
        if num * EMUL_MIN_DEN < den or num > 8 * den:
            return None
        return max(1, num // den)

    def base_reg(self, offset, avoid=()):
        reg = self.rnd.choice([r for r in FREE if r not in avoid])
        if -2048 <= offset < 2048:
            self.emit("addi x%d, x%d, %d" % (reg, AREA_REG, offset))
        else:
            self.emit("li x%d, %d" % (SCRATCH, offset))
            self.emit("add x%d, x%d, x%d" % (reg, AREA_REG, SCRATCH))
        return reg

    def place(self, offsets, size):
        """A base offset that keeps every element inside the area."""
        low, high = min(offsets), max(offsets) + size
        first, last = -low, AREA_SIZE - high
        if last < first:
            return None
        return first + size * self.rnd.randrange((last - first) // size + 1)

    def data_group(self, regs, count, masked, avoid=None):
        for _ in range(100):
            base = self.rnd.randrange(0, 32, regs)
            if base + regs * count > 32 or (masked and base == 0):
                continue
            if avoid and base < avoid[0] + avoid[1] and avoid[0] < base + regs * count:
                continue
            return base
        return None

    def memory_sweep(self):
        """Every form once, loads and stores, masked and unmasked, each at a
        random vtype that allows it."""
        sweep = []
        for load in (True, False):
            for masked in (False, True):
                sweep += [(load, "unit", masked, None), (load, "strided", masked, None)]
                sweep += [(load, "indexed", masked, order) for order in "uo"]
                sweep += [(load, "segment", masked, variant)
                          for variant in ("unit", "strided", "u", "o")]
                if load:
                    sweep += [(load, "ff", masked, variant) for variant in ("unit", "segment")]
            sweep += [(load, "mask", False, None), (load, "whole", False, None)]
        for load, form, masked, variant in sweep:
            for _ in range(20):
                self.random_vtype()
                if masked:
                    self.mask_refresh()
                if self.memory(load, form, masked, variant):
                    break
        # the main forms at every SEW and LMUL
        for sew, lmul in COMBOS:
            self.set_vtype(sew, lmul)
            for load, form, variant in [(True, "unit", None), (False, "unit", None),
                                        (True, "strided", None), (False, "strided", None),
                                        (True, "indexed", "u"), (False, "indexed", "o"),
                                        (True, "segment", "unit"), (False, "segment", "strided"),
                                        (True, "ff", "unit"), (True, "mask", None)]:
                self.memory(load, form, form != "mask" and self.rnd.random() < 0.3, variant)

    def memory(self, load=None, form=None, masked=None, variant=None):
        """One vector load or store; False when the vtype does not allow the form."""
        if form is None:
            load = self.rnd.random() < 0.55
            form = self.rnd.choices(list(MEM_FORMS), list(MEM_FORMS.values()))[0]
            if form == "ff":
                load = True
            masked = self.rnd.random() < 0.3 and form not in ("mask", "whole")
            if form == "segment":
                variant = self.rnd.choice(["unit", "strided", "u", "o"])
            elif form == "indexed":
                variant = self.rnd.choice("uo")
            elif form == "ff":
                variant = "segment" if self.rnd.random() < 0.3 else "unit"
        top = vlmax(self.sew, self.lmul)
        suffix = ", v0.t" if masked else ""
        if form == "mask":
            d = self.rnd.randrange(32)
            start = self.place([0], (top + 7) // 8)
            reg = self.base_reg(start)
            self.emit("%s v%d, (x%d)" % ("vlm.v" if load else "vsm.v", d, reg))
            self.after_access(start, start + (top + 7) // 8)
            return True
        if form == "whole":
            nr = self.rnd.choice([1, 2, 4, 8])
            eew = self.rnd.choice([8, 16, 32])
            d = self.rnd.randrange(0, 32, nr)
            start = self.place([0], 16 * nr)
            reg = self.base_reg(start)
            if load:
                self.emit("vl%dre%d.v v%d, (x%d)" % (nr, eew, d, reg))
            else:
                self.emit("vs%dr.v v%d, (x%d)" % (nr, d, reg))
            self.after_access(start, start + 16 * nr)
            return True
        if variant in ("u", "o"):
            return self.indexed(load, form == "segment", masked, suffix, top, variant)
        nf = self.rnd.randrange(2, 9) if "segment" in (form, variant) else 1
        strided = form == "strided" or variant == "strided"
        choices = [e for e in (8, 16, 32) if self.data_emul(e) and self.data_emul(e) * nf <= 8]
        if not choices:
            return False
        eew = self.rnd.choice(choices)
        regs = self.data_emul(eew)
        size = eew // 8
        d = self.data_group(regs, nf, masked)
        if d is None:
            return False
        stride = nf * size
        if strided:
            bound = (AREA_SIZE - nf * size) // max(1, top - 1) // size
            stride = size * self.rnd.choice([0, nf, -nf, 1, -1, self.rnd.randrange(-bound, bound + 1),
                                             bound, -bound] + ([128 // size] if bound >= 128 // size
                                                               else []))
        offsets = [i * stride + f * size for i in (0, top - 1) for f in range(nf)]
        start = self.place(offsets, size)
        if start is None:
            return False
        reg = self.base_reg(start)
        name = ("vl" if load else "vs") + ("s" if strided else "")
        name += ("seg%de%d" % (nf, eew)) if nf > 1 else ("e%d" % eew)
        name += "ff.v" if form == "ff" else ".v"
        if strided:
            sreg = self.rnd.choice([r for r in FREE if r != reg])
            self.li(sreg, stride)
            self.emit("%s v%d, (x%d), x%d%s" % (name, d, reg, sreg, suffix))
        else:
            self.emit("%s v%d, (x%d)%s" % (name, d, reg, suffix))
        self.after_access(start + min(offsets), start + max(offsets) + size)
        return True

    def indexed(self, load, segment, masked, suffix, top, order):
        regs = max(1, self.lmul[0] // self.lmul[1])
        size = self.sew // 8
        nf = self.rnd.randrange(2, 9) if segment else 1
        if regs * nf > 8:
            return False
        choices = [e for e in (8, 16, 32) if self.data_emul(e)]
        index_eew = self.rnd.choice(choices)
        index_regs = self.data_emul(index_eew)
        for _ in range(50):
            i = self.rnd.randrange(0, 32, index_regs)
            d = self.data_group(regs, nf, masked, (i, index_regs))
            if d is not None and not (masked and i == 0):
                break
        else:
            return False
        reach = min(AREA_SIZE, 1 << index_eew) - nf * size
        start = self.place([0], reach + nf * size) if reach < AREA_SIZE - nf * size else 0
        offsets = [size * self.rnd.randrange(reach // size + 1) for _ in range(top)]
        if top > 1 and self.rnd.random() < 0.3:
            # repeated indices, performed in element order
            offsets[self.rnd.randrange(top)] = offsets[0]
        label = "vec_index_%d" % len(self.tables)
        self.tables.append((label, index_eew, offsets))

        # the indices are loaded at their own EEW with the same vl
        count, vtype = self.rnd.sample(FREE, 2)
        self.emit("csrr x%d, vl" % count)
        self.emit("csrr x%d, vtype" % vtype)
        emul = max(Fraction(index_eew * self.lmul[0], self.sew * self.lmul[1]),
                   Fraction(index_eew, ELEN))
        lmul = LMUL_NAME[(emul.numerator, emul.denominator)]
        self.emit("vsetvli x0, x%d, e%d, %s, tu, mu" % (count, index_eew, lmul))
        self.emit("la x%d, %s" % (SCRATCH, label))
        self.emit("vle%d.v v%d, (x%d)" % (index_eew, i, SCRATCH))
        self.emit("vsetvl x0, x%d, x%d" % (count, vtype))

        reg = self.base_reg(start)
        name = ("vl" if load else "vs") + order + "x"
        name += ("seg%dei%d.v" % (nf, index_eew)) if nf > 1 else ("ei%d.v" % index_eew)
        self.emit("%s v%d, (x%d), v%d%s" % (name, d, reg, i, suffix))
        self.after_access(start + min(offsets), start + max(offsets) + nf * size)
        return True

    def after_access(self, low, high):
        # a scalar access to a word the vector access may have touched
        if self.rnd.random() < 0.3:
            offset = (low + self.rnd.randrange(high - low)) & ~3
            other = self.rnd.choice(FREE)
            if offset >= 2048:
                self.emit("li x%d, %d" % (SCRATCH, offset))
                self.emit("add x%d, x%d, x%d" % (SCRATCH, SCRATCH, AREA_REG))
                base, offset = SCRATCH, 0
            else:
                base = AREA_REG
            self.emit("%s x%d, %d(x%d)" % (self.rnd.choice(["lw", "sw"]), other, offset, base))

    def table_section(self):
        out = ["", "  .data", "  .balign 16"]
        directive = {8: ".byte", 16: ".half", 32: ".word"}
        for label, eew, offsets in self.tables:
            out.append("%s:" % label)
            for n in range(0, len(offsets), 8):
                out.append("  %s %s" % (directive[eew],
                                        ", ".join(str(v) for v in offsets[n:n + 8])))
            out.append("  .balign 16")
        return out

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
        if self.mem:
            self.area_init()
        for r in FREE:
            self.li(r, self.value())
        self.fill()
        if self.mem:
            self.memory_sweep()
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
            elif self.mem and self.rnd.random() < 0.4:
                self.memory()
            else:
                self.arithmetic()
        self.dump()
        if self.mem:
            self.area_readback()
        if self.top:
            self.emit("li a0, 0")
            self.emit("ret")
        else:
            self.emit("j pass")
        return "\n".join(self.lines + self.table_section() if self.tables else self.lines) + "\n"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, required=True)
    ap.add_argument("--length", type=int, default=400, help="number of random items")
    ap.add_argument("--out", required=True)
    ap.add_argument("--top", action="store_true",
                    help="a main function for the cluster start-up code instead of a core test")
    ap.add_argument("--mem", action="store_true",
                    help="vector loads and stores in a data area per hart (needs --top)")
    args = ap.parse_args()
    if args.mem and not args.top:
        ap.error("--mem needs --top, because the core testbench has no vector load-store unit")
    text = Generator(args.seed, args.length, args.top, args.mem).program()
    with open(args.out, "w") as f:
        f.write("// Generated by dv/tests/gen/gen_vec.py --seed %d --length %d%s%s\n"
                "// vector: yes\n// minimal: no\n" % (args.seed, args.length,
                                                      " --top" if args.top else "",
                                                      " --mem" if args.mem else ""))
        f.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
