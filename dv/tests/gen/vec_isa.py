"""Zve32x arithmetic instructions with the operand rules of the V extension.

Shared by the random program generator and the unit case generator. Every
instruction is described by its operands, each with an element width relative
to SEW, so that register group sizes, alignment and the overlap rules follow
from the descriptions."""

import random

VLEN = 128
ELEN = 32
SEWS = [8, 16, 32]
# LMUL as (numerator, denominator); 1/8 is reserved for ELEN 32
LMULS = [(1, 4), (1, 2), (1, 1), (2, 1), (4, 1), (8, 1)]
LMUL_NAME = {(1, 4): "mf4", (1, 2): "mf2", (1, 1): "m1", (2, 1): "m2", (4, 1): "m4",
             (8, 1): "m8"}
VLMUL_CODE = {(1, 4): 6, (1, 2): 7, (1, 1): 0, (2, 1): 1, (4, 1): 2, (8, 1): 3}
SEW_CODE = {8: 0, 16: 1, 32: 2}

SPECIAL = [0, 1, 0xFFFFFFFF, 2, 0x80000000, 0x7FFFFFFF, 0xFFFF, 0x8000, 0x7FFF, 0xFF, 0x80,
           0x7F, 0xFFFFFF80, 0xFFFF8000, 0x80000001, 0xFFFFFFFE]


def legal_vtype(sew, lmul):
    return sew * lmul[1] <= ELEN * lmul[0]


def vlmax(sew, lmul):
    return VLEN * lmul[0] // (sew * lmul[1])


def vtype_value(sew, lmul, ta=0, ma=0):
    return (ma << 7) | (ta << 6) | (SEW_CODE[sew] << 3) | VLMUL_CODE[lmul]


# OPERAND KINDS
# Each vector operand is (role, width): width is a factor of SEW (1, 2, 0.5,
# 0.25), "mask" (one register of mask bits), "scalar" (element 0 of one
# register at SEW), "wscalar" (element 0 at 2*SEW) or "e16" (EEW 16).
# Scalar operands are "rs1" or "imm" (simm5) or "uimm" (uimm5).

def f(mnemonic, dest, sources, scalar=None, maskable=True, flags=()):
    return {"name": mnemonic, "dest": dest, "sources": sources, "scalar": scalar,
            "maskable": maskable, "flags": set(flags)}


def int_ops():
    ops = []
    # single width, .vv .vx .vi
    table = [
        ("vadd", "vxi"), ("vsub", "vx"), ("vrsub", "xi"), ("vand", "vxi"), ("vor", "vxi"),
        ("vxor", "vxi"), ("vsll", "vxu"), ("vsrl", "vxu"), ("vsra", "vxu"), ("vminu", "vx"),
        ("vmin", "vx"), ("vmaxu", "vx"), ("vmax", "vx"), ("vmul", "vx"), ("vmulh", "vx"),
        ("vmulhu", "vx"), ("vmulhsu", "vx"), ("vdiv", "vx"), ("vdivu", "vx"), ("vrem", "vx"),
        ("vremu", "vx"), ("vsaddu", "vxi"), ("vsadd", "vxi"), ("vssubu", "vx"), ("vssub", "vx"),
        ("vaaddu", "vx"), ("vaadd", "vx"), ("vasubu", "vx"), ("vasub", "vx"), ("vsmul", "vx"),
        ("vssrl", "vxu"), ("vssra", "vxu"),
    ]
    for name, forms in table:
        cls = "alu"
        if name.startswith("vmul"):
            cls = "mul"
        elif name in ("vdiv", "vdivu", "vrem", "vremu"):
            cls = "div"
        elif name in ("vsaddu", "vsadd", "vssubu", "vssub", "vaaddu", "vaadd", "vasubu",
                      "vasub", "vssrl", "vssra"):
            cls = "fxp"
        elif name == "vsmul":
            cls = "mul"
        for form in forms:
            if form == "v":
                ops.append(f(name + ".vv", ("vd", 1), [("vs2", 1), ("vs1", 1)], flags=[cls]))
            elif form == "x":
                ops.append(f(name + ".vx", ("vd", 1), [("vs2", 1)], "rs1", flags=[cls]))
            elif form == "i":
                ops.append(f(name + ".vi", ("vd", 1), [("vs2", 1)], "imm", flags=[cls]))
            elif form == "u":
                ops.append(f(name + ".vi", ("vd", 1), [("vs2", 1)], "uimm", flags=[cls]))

    # multiply-add: vd is also a source, operand order vd, vs1/rs1, vs2
    for name in ("vmacc", "vnmsac", "vmadd", "vnmsub"):
        ops.append(f(name + ".vv", ("vd", 1), [("vs1", 1), ("vs2", 1)],
                     flags=["mul", "accumulate", "vs1first"]))
        ops.append(f(name + ".vx", ("vd", 1), [("vs2", 1)], "rs1",
                     flags=["mul", "accumulate", "rs1first"]))

    # widening
    for name in ("vwaddu", "vwadd", "vwsubu", "vwsub"):
        ops.append(f(name + ".vv", ("vd", 2), [("vs2", 1), ("vs1", 1)], flags=["alu"]))
        ops.append(f(name + ".vx", ("vd", 2), [("vs2", 1)], "rs1", flags=["alu"]))
        ops.append(f(name + ".wv", ("vd", 2), [("vs2", 2), ("vs1", 1)], flags=["alu"]))
        ops.append(f(name + ".wx", ("vd", 2), [("vs2", 2)], "rs1", flags=["alu"]))
    for name in ("vwmul", "vwmulu", "vwmulsu"):
        ops.append(f(name + ".vv", ("vd", 2), [("vs2", 1), ("vs1", 1)], flags=["mul"]))
        ops.append(f(name + ".vx", ("vd", 2), [("vs2", 1)], "rs1", flags=["mul"]))
    for name in ("vwmaccu", "vwmacc", "vwmaccsu"):
        ops.append(f(name + ".vv", ("vd", 2), [("vs1", 1), ("vs2", 1)],
                     flags=["mul", "accumulate", "vs1first"]))
        ops.append(f(name + ".vx", ("vd", 2), [("vs2", 1)], "rs1",
                     flags=["mul", "accumulate", "rs1first"]))
    ops.append(f("vwmaccus.vx", ("vd", 2), [("vs2", 1)], "rs1",
                 flags=["mul", "accumulate", "rs1first"]))

    # narrowing
    for name in ("vnsrl", "vnsra", "vnclipu", "vnclip"):
        cls = "fxp" if "clip" in name else "alu"
        ops.append(f(name + ".wv", ("vd", 1), [("vs2", 2), ("vs1", 1)], flags=[cls]))
        ops.append(f(name + ".wx", ("vd", 1), [("vs2", 2)], "rs1", flags=[cls]))
        ops.append(f(name + ".wi", ("vd", 1), [("vs2", 2)], "uimm", flags=[cls]))

    # carry and borrow
    for form, scalar in (("vvm", None), ("vxm", "rs1"), ("vim", "imm")):
        srcs = [("vs2", 1), ("vs1", 1)] if form == "vvm" else [("vs2", 1)]
        ops.append(f("vadc." + form, ("vd", 1), srcs, scalar, False, ["alu", "carry"]))
        ops.append(f("vmadc." + form, ("vd", "mask"), srcs, scalar, False, ["alu", "carry"]))
        if form != "vim":
            ops.append(f("vsbc." + form, ("vd", 1), srcs, scalar, False, ["alu", "carry"]))
            ops.append(f("vmsbc." + form, ("vd", "mask"), srcs, scalar, False,
                         ["alu", "carry"]))
    for form, scalar in (("vv", None), ("vx", "rs1"), ("vi", "imm")):
        srcs = [("vs2", 1), ("vs1", 1)] if form == "vv" else [("vs2", 1)]
        ops.append(f("vmadc." + form, ("vd", "mask"), srcs, scalar, False, ["alu"]))
        if form != "vi":
            ops.append(f("vmsbc." + form, ("vd", "mask"), srcs, scalar, False, ["alu"]))

    # compares
    for name, forms in (("vmseq", "vxi"), ("vmsne", "vxi"), ("vmsltu", "vx"), ("vmslt", "vx"),
                        ("vmsleu", "vxi"), ("vmsle", "vxi"), ("vmsgtu", "xi"),
                        ("vmsgt", "xi")):
        for form in forms:
            if form == "v":
                ops.append(f(name + ".vv", ("vd", "mask"), [("vs2", 1), ("vs1", 1)],
                             flags=["alu"]))
            else:
                ops.append(f(name + ".v" + form, ("vd", "mask"), [("vs2", 1)],
                             "rs1" if form == "x" else "imm", flags=["alu"]))

    # merge and move
    ops.append(f("vmerge.vvm", ("vd", 1), [("vs2", 1), ("vs1", 1)], None, False,
                 ["alu", "carry"]))
    ops.append(f("vmerge.vxm", ("vd", 1), [("vs2", 1)], "rs1", False, ["alu", "carry"]))
    ops.append(f("vmerge.vim", ("vd", 1), [("vs2", 1)], "imm", False, ["alu", "carry"]))
    ops.append(f("vmv.v.v", ("vd", 1), [("vs1", 1)], None, False, ["alu"]))
    ops.append(f("vmv.v.x", ("vd", 1), [], "rs1", False, ["alu"]))
    ops.append(f("vmv.v.i", ("vd", 1), [], "imm", False, ["alu"]))

    # integer extension
    for name in ("vzext", "vsext"):
        ops.append(f(name + ".vf2", ("vd", 1), [("vs2", 0.5)], flags=["alu"]))
        ops.append(f(name + ".vf4", ("vd", 1), [("vs2", 0.25)], flags=["alu"]))
    return ops


def perm_ops():
    ops = []
    for name in ("vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin", "vredmaxu",
                 "vredmax"):
        ops.append(f(name + ".vs", ("vd", "scalar"), [("vs2", 1), ("vs1", "scalar")],
                     flags=["perm", "novstart"]))
    for name in ("vwredsumu", "vwredsum"):
        ops.append(f(name + ".vs", ("vd", "wscalar"), [("vs2", 1), ("vs1", "wscalar")],
                     flags=["perm", "novstart", "widen"]))
    for name in ("vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor"):
        ops.append(f(name + ".mm", ("vd", "mask"), [("vs2", "mask"), ("vs1", "mask")], None,
                     False, ["perm"]))
    ops.append(f("vcpop.m", ("rd", None), [("vs2", "mask")], flags=["perm", "novstart"]))
    ops.append(f("vfirst.m", ("rd", None), [("vs2", "mask")], flags=["perm", "novstart"]))
    for name in ("vmsbf.m", "vmsif.m", "vmsof.m"):
        ops.append(f(name, ("vd", "mask"), [("vs2", "mask")],
                     flags=["perm", "novstart", "nooverlap"]))
    ops.append(f("viota.m", ("vd", 1), [("vs2", "mask")],
                 flags=["perm", "novstart", "nooverlap"]))
    ops.append(f("vid.v", ("vd", 1), [], flags=["perm"]))
    ops.append(f("vmv.x.s", ("rd", None), [("vs2", "scalar")], None, False, ["perm"]))
    ops.append(f("vmv.s.x", ("vd", "scalar"), [], "rs1", False, ["perm"]))
    ops.append(f("vslideup.vx", ("vd", 1), [("vs2", 1)], "rs1", flags=["perm", "nooverlap"]))
    ops.append(f("vslideup.vi", ("vd", 1), [("vs2", 1)], "uimm", flags=["perm", "nooverlap"]))
    ops.append(f("vslidedown.vx", ("vd", 1), [("vs2", 1)], "rs1", flags=["perm"]))
    ops.append(f("vslidedown.vi", ("vd", 1), [("vs2", 1)], "uimm", flags=["perm"]))
    ops.append(f("vslide1up.vx", ("vd", 1), [("vs2", 1)], "rs1", flags=["perm", "nooverlap"]))
    ops.append(f("vslide1down.vx", ("vd", 1), [("vs2", 1)], "rs1", flags=["perm"]))
    ops.append(f("vrgather.vv", ("vd", 1), [("vs2", 1), ("vs1", 1)],
                 flags=["perm", "nooverlap"]))
    ops.append(f("vrgather.vx", ("vd", 1), [("vs2", 1)], "rs1", flags=["perm", "nooverlap"]))
    ops.append(f("vrgather.vi", ("vd", 1), [("vs2", 1)], "uimm", flags=["perm", "nooverlap"]))
    ops.append(f("vrgatherei16.vv", ("vd", 1), [("vs2", 1), ("vs1", "e16")],
                 flags=["perm", "nooverlap"]))
    ops.append(f("vcompress.vm", ("vd", 1), [("vs2", 1), ("vs1", "mask")], None, False,
                 ["perm", "novstart", "nooverlap"]))
    for nr in (1, 2, 4, 8):
        ops.append(f("vmv%dr.v" % nr, ("vd", "whole%d" % nr), [("vs2", "whole%d" % nr)], None,
                     False, ["perm", "whole"]))
    return ops


OPS = int_ops() + perm_ops()
BY_NAME = {op["name"]: op for op in OPS}


# REGISTER GROUPS

def emul(width, sew, lmul):
    """(EEW, number of registers, legal) of an operand."""
    if width == "mask":
        return 1, 1, True
    if width == "scalar":
        return sew, 1, True
    if width == "wscalar":
        return 2 * sew, 1, 2 * sew <= ELEN
    if isinstance(width, str) and width.startswith("whole"):
        return sew, int(width[5:]), True
    if width == "e16":
        eew = 16
    else:
        eew = int(sew * width)
    num, den = lmul[0] * eew, lmul[1] * sew
    if eew > ELEN or eew < 8:
        return eew, 1, False
    # EMUL = num / den; fractional EMUL must still hold one element of ELEN
    if num >= den:
        regs = num // den
        return eew, regs, regs <= 8
    return eew, 1, eew * den <= ELEN * num


def emul_at_least_one(width, lmul):
    if width == "mask" or width in ("scalar", "wscalar") or width == "e16":
        return False
    return width * lmul[0] >= lmul[1]


def overlap(a, b):
    return a[0] < b[0] + b[1] and b[0] < a[0] + a[1]


def operand_ok(op, dest, sources, masked, lmul):
    """Overlap rules of the V extension for a chosen register assignment.

    dest and sources are (base, size, eew, width) tuples."""
    if dest is None:
        return True
    db, dn, de, dw = dest
    if masked or "carry" in op["flags"]:
        if db == 0 and dw != "scalar" and dw != "wscalar":
            return False
    for sb, sn, se, sw in sources:
        if not overlap((db, dn), (sb, sn)):
            continue
        if "nooverlap" in op["flags"]:
            return False
        if dw in ("scalar", "wscalar") or sw in ("scalar", "wscalar"):
            continue
        if de == se:
            continue
        if de < se:
            # destination in the lowest-numbered part of the source group
            if db != sb:
                return False
            continue
        # destination wider: a source of EMUL 1 or more in the highest-numbered
        # part of the destination group
        if not emul_at_least_one(sw, lmul) or sb + sn != db + dn:
            return False
    return True


class Picker:
    """Random legal instruction text for a given vtype."""

    def __init__(self, rnd, hot=None):
        self.rnd = rnd
        # registers preferred as group bases, to make hazards between neighbours likely
        self.hot = hot

    def legal_for(self, op, sew, lmul):
        widths = [op["dest"][1]] + [w for _, w in op["sources"]]
        for w in widths:
            if w is None:
                continue
            _, _, ok = emul(w, sew, lmul)
            if not ok:
                return False
        if op["dest"][1] == 2 and 2 * sew > ELEN:
            return False
        if op["name"].startswith("vwredsum") and 2 * sew > ELEN:
            return False
        return True

    def group(self, width, sew, lmul):
        eew, regs, _ = emul(width, sew, lmul)
        base = self.rnd.randrange(0, 32, regs)
        if self.hot and self.rnd.random() < 0.8:
            base = self.rnd.choice(self.hot)
            base -= base % regs
        return (base, regs, eew, width)

    def pick(self, op, sew, lmul, scalar_regs, mask_rate=0.3, tries=200, rd_regs=None):
        """Assembly text, the register groups written and read, or None."""
        if not self.legal_for(op, sew, lmul):
            return None
        for _ in range(tries):
            masked = op["maskable"] and self.rnd.random() < mask_rate
            dest = None
            rd = None
            if op["dest"][0] == "vd":
                dest = self.group(op["dest"][1], sew, lmul)
            else:
                rd = self.rnd.choice(rd_regs or scalar_regs)
            sources = {}
            for role, width in op["sources"]:
                # accumulators and .w sources often share the destination
                if dest is not None and width == op["dest"][1] and self.rnd.random() < 0.25:
                    sources[role] = dest
                elif dest is not None and self.rnd.random() < 0.15:
                    eew, regs, _ = emul(width, sew, lmul)
                    base = dest[0] if self.rnd.random() < 0.5 else dest[0] + dest[1] - regs
                    base -= base % regs
                    sources[role] = (max(0, base), regs, eew, width)
                else:
                    sources[role] = self.group(width, sew, lmul)
            if not operand_ok(op, dest, list(sources.values()), masked, lmul):
                continue
            return self.text(op, dest, rd, sources, masked, scalar_regs), dest, sources, masked
        return None

    def scalar_text(self, op, scalar_regs):
        kind = op["scalar"]
        if kind == "rs1":
            return "x%d" % self.rnd.choice(scalar_regs)
        if kind == "imm":
            return str(self.rnd.choice([-16, -1, 0, 1, 15, self.rnd.randrange(-16, 16)]))
        return str(self.rnd.choice([0, 1, 31, self.rnd.randrange(32)]))

    def text(self, op, dest, rd, sources, masked, scalar_regs):
        name = op["name"]
        v = lambda g: "v%d" % g[0]
        args = []
        args.append(v(dest) if dest is not None else "x%d" % rd)
        flags = op["flags"]
        if "vs1first" in flags:
            args += [v(sources["vs1"]), v(sources["vs2"])]
        elif "rs1first" in flags:
            args += [self.scalar_text(op, scalar_regs), v(sources["vs2"])]
        else:
            for role, _ in op["sources"]:
                args.append(v(sources[role]))
            if op["scalar"] is not None:
                args.append(self.scalar_text(op, scalar_regs))
        if name.endswith("m") and "carry" in flags:
            args.append("v0")
        text = "%s %s" % (name, ", ".join(args))
        if masked:
            text += ", v0.t"
        return text
