#!/usr/bin/env python3
"""Random vector programs dense in memory instructions on a few reused register groups.

Loads, stores and arithmetic keep returning to the same three register groups, with
several loads and stores of one group back to back and a multiply or a slide between
them, so that several writers and readers of one group are in flight at once. The
accesses stay in a data area of the hart's own and overlap each other.

With --core the program runs in the vlsu build of the core testbench, whose behavioural
vector unit executes unit-stride, strided, indexed and fault-only-first accesses without
segments, vadd, vsaddu and the moves, so only those are generated."""

import argparse
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_vec import AREA_REG, AREA_SIZE, FREE, SCRATCH, Generator  # noqa: E402
from vec_isa import LMUL_NAME, OPS, Picker, vlmax  # noqa: E402

# group bases before alignment to LMUL; v0 stays the mask
HOT = [4, 8, 12, 16, 20, 24, 28]
# base offsets in the area, few enough that accesses keep overlapping
SLOTS = [0x000, 0x040, 0x080, 0x0C0, 0x100, 0x180, 0x200, 0x300, 0x400, 0x600]

ARITH_CLASSES = {"alu": 10, "mul": 8, "perm": 6, "fxp": 2}
CORE_ARITH = ["vadd.vv {d}, {a}, {b}", "vadd.vx {d}, {a}, {x}", "vadd.vi {d}, {a}, {i}",
              "vsaddu.vv {d}, {a}, {b}", "vmv.v.v {d}, {a}", "vmv.v.x {d}, {x}",
              "vmv.v.i {d}, {i}"]
# memory forms and their weights
TOP_FORMS = {"unit": 30, "strided": 12, "indexed": 10, "segment": 10, "ff": 6, "whole": 4,
             "mask": 2}
CORE_FORMS = {"unit": 40, "strided": 14, "indexed": 10, "ff": 6}


class ReuseGenerator(Generator):
    def __init__(self, seed, length, core):
        super().__init__(seed, length, top=not core, mem=True)
        self.core = core
        self.forms = CORE_FORMS if core else TOP_FORMS
        self.arith_ops = [op for op in OPS
                          if any(c in op["flags"] for c in ARITH_CLASSES)
                          and op["dest"][0] == "vd"]
        self.hot = self.rnd.sample(HOT, 4)
        self.groups = []

    # CONFIGURATION
    def block(self):
        """A new vtype and vl, and the three data groups and the index group for it."""
        lmuls = [(1, 1), (2, 1), (4, 1)] if self.core else [(1, 2), (1, 1), (2, 1), (4, 1),
                                                            (8, 1)]
        while True:
            sew = self.rnd.choice([8, 16, 32])
            lmul = self.rnd.choice(lmuls)
            if sew * lmul[1] <= 32 * lmul[0]:
                break
        top = vlmax(sew, lmul)
        avl = self.rnd.choice([top, top, top, top - 1, 1, self.rnd.randrange(1, top + 1), 0])
        self.set_vtype(sew, lmul, avl, "vsetvli")
        regs = max(1, lmul[0] // lmul[1])
        bases = sorted({max(regs, h - h % regs) for h in self.hot})
        if len(bases) < 2:
            bases = list(range(regs, 32, regs))
        self.groups = self.rnd.sample(bases, min(3, len(bases)))
        self.regs = regs
        if self.rnd.random() < 0.3:
            self.mask_refresh()

    def mask_refresh(self):
        a = self.reg()
        self.li(a, self.value())
        if self.core:
            self.emit("vmv.s.x v0, x%d" % a)
        else:
            super().mask_refresh()

    def masked(self):
        return self.rnd.random() < 0.25

    # MEMORY
    def base_for(self, low, high):
        """A base offset from the slots that keeps [low, high) relative to it in the area."""
        fits = [s for s in SLOTS if s + low >= 0 and s + high <= AREA_SIZE]
        if fits:
            return self.rnd.choice(fits)
        return self.place([low, high - 1], 1)

    def access(self, load, group, form=None):
        form = form or self.rnd.choices(list(self.forms), list(self.forms.values()))[0]
        if form == "ff":
            load = True
        masked = self.masked() and form not in ("whole", "mask")
        suffix = ", v0.t" if masked else ""
        size = self.sew // 8
        top = vlmax(self.sew, self.lmul)
        if form == "whole":
            nr = self.regs if self.regs in (1, 2, 4, 8) else 1
            start = self.base_for(0, 16 * nr)
            reg = self.base_reg(start)
            if load:
                self.emit("vl%dre%d.v v%d, (x%d)" % (nr, self.sew, group, reg))
            else:
                self.emit("vs%dr.v v%d, (x%d)" % (nr, group, reg))
            self.after_access(start, start + 16 * nr)
            return
        if form == "mask":
            start = self.base_for(0, (top + 7) // 8)
            reg = self.base_reg(start)
            self.emit("%s v%d, (x%d)" % ("vlm.v" if load else "vsm.v", group, reg))
            return
        if form == "indexed":
            self.indexed_access(load, group, masked, suffix, top, size)
            return
        nf = 1
        if form == "segment":
            nf = 2 if group + 2 * self.regs <= 32 and 2 * self.regs <= 8 else 1
        stride = nf * size
        if form == "strided":
            stride = size * self.rnd.choice([0, 1, -1, 2, -2, nf + 2, 16 // size])
        offsets = [i * stride + f * size for i in (0, top - 1) for f in range(nf)]
        low, high = min(offsets), max(offsets) + size
        start = self.base_for(low, high)
        if start is None:
            return
        reg = self.base_reg(start, avoid=(SCRATCH,))
        strided = form == "strided"
        name = ("vl" if load else "vs") + ("s" if strided else "")
        name += ("seg%de%d" % (nf, self.sew)) if nf > 1 else ("e%d" % self.sew)
        name += "ff.v" if form == "ff" else ".v"
        if strided:
            sreg = self.rnd.choice([r for r in FREE if r != reg])
            self.li(sreg, stride)
            self.emit("%s v%d, (x%d), x%d%s" % (name, group, reg, sreg, suffix))
        else:
            self.emit("%s v%d, (x%d)%s" % (name, group, reg, suffix))
        self.after_access(start + low, start + high)

    def indexed_access(self, load, group, masked, suffix, top, size):
        # the index group is another hot group, loaded at SEW with the same vl
        others = [g for g in self.groups if g != group]
        index = self.rnd.choice(others) if others else None
        if index is None:
            return
        reach = min(AREA_SIZE, 1 << self.sew) - size
        start = self.base_for(0, reach + size) if reach < AREA_SIZE - size else 0
        offsets = [size * self.rnd.randrange(reach // size + 1) for _ in range(top)]
        if top > 1 and self.rnd.random() < 0.3:
            offsets[self.rnd.randrange(top)] = offsets[0]
        label = "vec_index_%d" % len(self.tables)
        self.tables.append((label, self.sew, offsets))
        self.emit("la x%d, %s" % (SCRATCH, label))
        self.emit("vle%d.v v%d, (x%d)" % (self.sew, index, SCRATCH))
        reg = self.base_reg(start, avoid=(SCRATCH,))
        order = self.rnd.choice("uo")
        name = "%s%sxei%d.v" % ("vl" if load else "vs", order, self.sew)
        self.emit("%s v%d, (x%d), v%d%s" % (name, group, reg, index, suffix))
        self.after_access(start + min(offsets), start + max(offsets) + size)

    def after_access(self, low, high):
        # The core lets a scalar store beside an indexed or strided access overtake it, which
        # changes the order of the testbench's store log, so the core program loads only.
        if not self.core:
            super().after_access(low, high)
        elif self.rnd.random() < 0.3:
            offset = (low + self.rnd.randrange(high - low)) & ~3
            self.li(SCRATCH, offset)
            self.emit("add x%d, x%d, x%d" % (SCRATCH, SCRATCH, AREA_REG))
            self.emit("lw x%d, 0(x%d)" % (self.rnd.choice(FREE), SCRATCH))

    # ARITHMETIC
    def arith(self, dest=None, source=None):
        """One arithmetic instruction, on the given groups when they are named."""
        if self.core:
            a = source if source is not None else self.rnd.choice(self.groups)
            b = self.rnd.choice(self.groups)
            d = dest if dest is not None else self.rnd.choice(self.groups)
            x = self.reg()
            if self.rnd.random() < 0.5:
                self.li(x, self.value())
            text = self.rnd.choice(CORE_ARITH).format(
                d="v%d" % d, a="v%d" % a, b="v%d" % b, x="x%d" % x,
                i=self.rnd.randrange(-16, 16))
            if self.masked() and not text.startswith("vmv"):
                text += ", v0.t"
            self.emit(text)
            return
        picker = Picker(self.rnd, [g for g in (dest, source) if g is not None] or self.groups)
        for _ in range(50):
            cls = self.rnd.choices(list(ARITH_CLASSES), list(ARITH_CLASSES.values()))[0]
            op = self.rnd.choice([o for o in self.arith_ops if cls in o["flags"]])
            got = picker.pick(op, self.sew, self.lmul, FREE, mask_rate=0.2)
            if got is None:
                continue
            text = got[0]
            for line in self.scalar_setup(text):
                self.emit(line)
            self.emit(text)
            return

    def slide(self, dest, source):
        if self.core or dest == source:
            self.arith(dest, source)
            return
        x = self.reg()
        form = self.rnd.choice(["vslidedown.vi v%d, v%d, %d", "vslideup.vi v%d, v%d, %d",
                                "vslide1down.vx v%d, v%d, x%d", "vslide1up.vx v%d, v%d, x%d"])
        arg = x if form.endswith("x%d") else self.rnd.randrange(1, 8)
        self.emit(form % (dest, source, arg))

    def multiply(self, dest, source):
        if self.core:
            self.arith(dest, source)
            return
        x = self.reg()
        self.li(x, self.value())
        form = self.rnd.choice(["vmul.vx v{d}, v{s}, x{x}", "vmul.vv v{d}, v{s}, v{s}",
                                "vmacc.vx v{d}, x{x}, v{s}", "vmulhu.vx v{d}, v{s}, x{x}"])
        self.emit(form.format(d=dest, s=source, x=x))

    # PATTERNS
    def load_store_load(self):
        # vle A; vse A; vle A; then a reader of A
        a, b = self.pick2()
        self.access(True, a, "unit")
        self.access(False, a, "unit")
        self.access(True, a)
        self.arith(b, a)

    def with_work_between(self):
        # a load, a multiply or slide, a store and another load of the same group
        a, b = self.pick2()
        self.access(True, a)
        if self.rnd.random() < 0.5:
            self.multiply(a, a)
        else:
            self.slide(b, a)
        self.access(False, a)
        self.access(True, a)
        if self.rnd.random() < 0.5:
            self.slide(b, a)
        else:
            self.multiply(b, a)
        self.access(False, b)

    def burst(self):
        # several loads and stores of one group back to back
        group = self.rnd.choice(self.groups)
        for _ in range(self.rnd.randrange(3, 7)):
            self.access(self.rnd.random() < 0.5, group)

    def mixed(self):
        for _ in range(self.rnd.randrange(2, 6)):
            group = self.rnd.choice(self.groups)
            choice = self.rnd.random()
            if choice < 0.6:
                self.access(self.rnd.random() < 0.5, group)
            else:
                self.arith()

    def zero_vl(self):
        # an access with vl 0 between a writer and a reader of its group
        group = self.rnd.choice(self.groups)
        self.arith(group, None)
        self.emit("vsetivli x0, 0, e%d, %s, tu, mu" % (self.sew, LMUL_NAME[self.lmul]))
        self.access(self.rnd.random() < 0.5, group, self.rnd.choice(["unit", "strided"]))
        count = self.reg()
        self.li(count, self.vl)
        self.emit("vsetvli x0, x%d, e%d, %s, tu, mu" % (count, self.sew, LMUL_NAME[self.lmul]))
        self.access(False, group, "unit")

    def pick2(self):
        if len(self.groups) < 2:
            return self.groups[0], self.groups[0]
        a, b = self.rnd.sample(self.groups, 2)
        return a, b

    def program(self):
        if self.top:
            self.lines += ['#include "tri_test.h"', "", "  .text", "  .globl main", "main:"]
        else:
            self.lines += ['#include "core_test.h"', "", "  .text", "  .globl test_main",
                           "test_main:"]
        self.emit("li t0, 0x200")
        self.emit("csrs mstatus, t0")
        self.area_init()
        for r in FREE:
            self.li(r, self.value())
        if self.core:
            self.emit("vsetivli x0, 4, e32, m1, tu, mu")
            for n in range(32):
                a = self.reg()
                self.li(a, self.value())
                self.emit("vmv.v.x v%d, x%d" % (n, a))
        else:
            self.fill()
        self.block()
        patterns = [(self.load_store_load, 5), (self.with_work_between, 5), (self.burst, 4),
                    (self.mixed, 4), (self.zero_vl, 1)]
        for item in range(self.length):
            if item % 8 == 7:
                self.block()
            choice = self.rnd.choices([p for p, _ in patterns], [w for _, w in patterns])[0]
            choice()
        self.final_dump()
        self.area_readback()
        if self.top:
            self.emit("li a0, 0")
            self.emit("ret")
        else:
            self.emit("j pass")
        return "\n".join(self.lines + (self.table_section() if self.tables else [])) + "\n"

    def final_dump(self):
        if self.top:
            self.dump()
            return
        # the behavioural unit keeps no vector write log, so every register is stored into
        # the area and read back with the rest of it
        self.emit("vsetvli x%d, x0, e32, m8, tu, mu" % SCRATCH)
        for n in range(0, 32, 8):
            self.emit("addi x%d, x%d, %d" % (SCRATCH, AREA_REG, 0x200 * (n // 8)))
            self.emit("vse32.v v%d, (x%d)" % (n, SCRATCH))
        self.emit("vsetivli x0, 4, e32, m1, tu, mu")
        for n in range(32):
            self.emit("vmv.x.s x%d, v%d" % (self.reg(), n))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, required=True)
    ap.add_argument("--length", type=int, default=120, help="number of patterns")
    ap.add_argument("--core", action="store_true",
                    help="a core test for the vlsu build instead of a cluster program")
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    text = ReuseGenerator(args.seed, args.length, args.core).program()
    header = "// Generated by dv/tests/gen/gen_vreuse.py --seed %d --length %d%s\n" % (
        args.seed, args.length, " --core" if args.core else "")
    if args.core:
        header += "// config: vlsu\n// vector: yes\n// vcompare: no\n// plusargs: +vlsu_delay_max=20\n"
    else:
        header += "// vector: yes\n// minimal: no\n"
    with open(args.out, "w") as f:
        f.write(header + text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
