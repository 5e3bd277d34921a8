#!/usr/bin/env python3
"""Case file of the tri_vec unit testbench, with expected values from Spike.

Every case loads the registers it reads, runs one or more instructions with
explicit vtype, vl, vstart, vxrm and x[rs1], and checks the registers it wrote
through scalar reads. The same instructions run in one program on Spike,
whose commit log gives the register values, scalar results and vxsat.

Spike traps arithmetic with vstart above 0 (the V extension allows it), so a
case with vstart k runs on Spike with vstart 0 and the expected destination
keeps its old elements below k, as the V extension requires of the design.

Output lines:
  case NAME MODE           MODE is burst (dispatch whenever a credit is free) or gap
  v REG W0 W1 W2 W3        load a register, word 0 first
  i INSTR RS1 VTYPE VL VSTART VXRM [IDLE CYCLES BEFORE DISPATCH]
  r VALUE                  scalar result of the instruction before
  s SAT                    vxsat after the case: 0, 1, or x when not checked
  m                        memory back to the fixed pattern before the case
  c REG W0 W1 W2 W3        expected register contents
  end"""

import argparse
import os
import random
import re
import struct
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from vec_isa import (BY_NAME, LMUL_NAME, LMULS, OPS, SEWS, SPECIAL, Picker,  # noqa: E402
                     emul, legal_vtype, vlmax, vtype_value)

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases", "core")
CC = "riscv64-unknown-elf-gcc"
SPIKE_ISA = "rv32imac_zicsr_zifencei_zve32x_zvl128b"
COMBOS = [(s, l) for s in SEWS for l in LMULS if legal_vtype(s, l)]
RS1 = 11
RD = 12
SAT = 13

# Memory of the load-store cases: a window whose bytes follow a fixed pattern,
# which the testbench's load-store model computes the same way.
MEM_BASE = 0x10010000
MEM_BYTES = 1024
MEM_OPS = {}
for eew in (8, 16, 32):
    MEM_OPS["vle%d.v" % eew] = {"name": "vle%d.v" % eew, "dest": ("vd", 1), "sources": [],
                                "scalar": "rs1", "maskable": True, "flags": {"vlsu"}}
    MEM_OPS["vse%d.v" % eew] = {"name": "vse%d.v" % eew, "dest": ("store", None),
                                "sources": [("vs3", 1)], "scalar": "rs1", "maskable": True,
                                "flags": {"vlsu"}}


def pattern(address):
    return ((address * 0x9E3779B1) & 0xFFFFFFFF) >> 11 & 0xFF


class Case:
    count = 0

    def __init__(self, name, mode="gap"):
        Case.count += 1
        self.fresh_memory = False
        self.name = "%s_%d" % (name, Case.count)
        self.mode = mode
        self.init = set()
        self.ops = []      # dicts: text, sew, lmul, vl, vstart, vxrm, rs1, vtype, dest, op
        self.checks = set()


def dest_group(op, text, sew, lmul):
    if op["dest"][0] != "vd":
        return None
    base = int(re.match(r"\S+\s+v(\d+)", text).group(1))
    eew, regs, _ = emul(op["dest"][1], sew, lmul)
    return base, regs, eew, op["dest"][1]


def source_groups(op, text, sew, lmul):
    regs = [int(r) for r in re.findall(r"\bv(\d+)\b", text.split(None, 1)[1])]
    if op["dest"][0] == "vd":
        regs = regs[1:]
    out = []
    for (role, width), base in zip(op["sources"], [r for r in regs if True]):
        _, n, _ = emul(width, sew, lmul)
        out.append((base, n))
    return out


class Builder:
    def __init__(self, seed):
        self.rnd = random.Random(seed)
        self.picker = Picker(self.rnd)
        self.cases = []

    def word(self):
        p = self.rnd.random()
        if p < 0.3:
            return self.rnd.choice(SPECIAL)
        if p < 0.45:
            b = self.rnd.choice([0x00, 0x7F, 0x80, 0xFF, 0x01, 0xFE])
            return b * 0x01010101
        if p < 0.55:
            h = self.rnd.choice([0x0000, 0x7FFF, 0x8000, 0xFFFF, 0x0001])
            return h * 0x00010001
        return self.rnd.getrandbits(32)

    def add_op(self, case, text, sew, lmul, vl=None, vstart=0, vxrm=None, rs1=None):
        name = text.split()[0]
        op = BY_NAME.get(name) or MEM_OPS[name]
        top = vlmax(sew, lmul)
        if vl is None:
            vl = self.rnd.choice([top, top, self.rnd.randrange(1, top + 1)])
        vtype = vtype_value(sew, lmul, self.rnd.randrange(2), self.rnd.randrange(2))
        entry = {"text": text, "sew": sew, "lmul": lmul, "vl": vl, "vstart": vstart,
                 "vxrm": self.rnd.randrange(4) if vxrm is None else vxrm,
                 "rs1": self.word() if rs1 is None else rs1, "vtype": vtype, "op": op,
                 "dest": dest_group(op, text, sew, lmul)}
        case.ops.append(entry)
        for base, n in source_groups(op, text, sew, lmul):
            case.init.update(range(base, base + n))
        if entry["dest"]:
            base, n = entry["dest"][0], entry["dest"][1]
            case.init.update(range(base, base + n))
            case.checks.update(range(base, base + n))
        # v0 is loaded in every case, masked or not
        case.init.add(0)

    # CASES
    def single(self, op, sew, lmul, tag, vl=None, vstart=0, mask_rate=0.3):
        got = self.picker.pick(op, sew, lmul, [RS1], mask_rate=mask_rate, rd_regs=[RD])
        if got is None:
            return False
        case = Case("%s_%s_e%d%s%s" % (op["name"].replace(".", "_"), tag, sew,
                                        LMUL_NAME[lmul], "" if not vstart else "_vs%d" % vstart),
                    self.rnd.choice(["burst", "gap"]))
        self.add_op(case, got[0], sew, lmul, vl, vstart)
        self.cases.append(case)
        return True

    def directed(self, full):
        # every instruction on a rotating vtype, and every class on every vtype
        rotate = 0
        for op in OPS:
            tried = 0
            combos = COMBOS if full else COMBOS[rotate:] + COMBOS[:rotate]
            for sew, lmul in combos:
                if self.single(op, sew, lmul, "t%d" % tried):
                    tried += 1
                    if not full and tried == 2:
                        break
            rotate = (rotate + 5) % len(COMBOS)
        if not full:
            classes = {}
            for op in OPS:
                cls = [c for c in ("alu", "fxp", "mul", "div", "perm") if c in op["flags"]][0]
                classes.setdefault(cls, []).append(op)
            for cls, ops in sorted(classes.items()):
                for sew, lmul in COMBOS:
                    for _ in range(10):
                        if self.single(self.rnd.choice(ops), sew, lmul, "cls"):
                            break

    def special(self):
        # vl 0, short vl, vstart above 0
        plain = [op for op in OPS if "novstart" not in op["flags"] and op["dest"][0] == "vd"
                 and op["dest"][1] in (1, 2, "mask") and "whole" not in op["flags"]]
        for op in self.rnd.sample(plain, 24):
            sew, lmul = self.rnd.choice(COMBOS)
            self.single(op, sew, lmul, "vl0", vl=0)
        for op in self.rnd.sample(plain, 40):
            for _ in range(10):
                sew, lmul = self.rnd.choice(COMBOS)
                top = vlmax(sew, lmul)
                if top < 2:
                    continue
                vl = self.rnd.randrange(2, top + 1)
                if self.single(op, sew, lmul, "vstart", vl=vl,
                               vstart=self.rnd.randrange(1, vl + 1)):
                    break
        for name in ("vmv.x.s", "vcpop.m", "vfirst.m", "vredsum.vs", "vmv.s.x", "vid.v"):
            for sew, lmul in ((8, (1, 1)), (32, (8, 1))):
                self.single(BY_NAME[name], sew, lmul, "vl0", vl=0)
        for sew, lmul in COMBOS:
            top = vlmax(sew, lmul)
            # tails: short vl on long groups, all four rounding modes
            for vxrm in range(4):
                case = Case("vxrm%d_e%d%s" % (vxrm, sew, LMUL_NAME[lmul]))
                for name in ("vaadd.vv", "vasubu.vx", "vssra.vi", "vsmul.vv"):
                    got = self.picker.pick(BY_NAME[name], sew, lmul, [RS1], rd_regs=[RD])
                    if got:
                        self.add_op(case, got[0], sew, lmul, max(1, top - 3), vxrm=vxrm)
                if case.ops:
                    self.cases.append(case)

    def immediates(self):
        # 5-bit immediates of 16 and above, which slides, vrgather and shifts take unsigned
        for sew, lmul in ((8, (2, 1)), (8, (4, 1)), (16, (4, 1))):
            top = vlmax(sew, lmul)
            for imm in (16, 21, 31):
                case = Case("imm%d_e%d%s" % (imm, sew, LMUL_NAME[lmul]))
                for text in ("vslidedown.vi v8, v16, %d" % imm,
                             "vslideup.vi v24, v16, %d" % imm,
                             "vrgather.vi v4, v16, %d" % imm,
                             "vsll.vi v12, v16, %d" % imm,
                             "vsra.vi v20, v16, %d" % imm):
                    self.add_op(case, text, sew, lmul, top)
                self.cases.append(case)

    def sequences(self):
        vtypes = [(8, (8, 1)), (16, (4, 1)), (32, (2, 1)), (32, (1, 1)), (16, (1, 2))]
        pairs = {
            "raw_alu_mul": ["vadd.vv D, A, B", "vmul.vv E, D, A"],
            "raw_mul_alu": ["vmul.vv D, A, B", "vadd.vv E, D, B"],
            "raw_div_alu": ["vdivu.vv D, A, B", "vxor.vv E, D, A"],
            "raw_alu_div": ["vor.vi D, A, 1", "vremu.vv E, B, D"],
            "raw_alu_perm": ["vsub.vv D, A, B", "vredsum.vs E, D, A"],
            "raw_perm_alu": ["vslidedown.vi D, A, 3", "vadd.vv E, D, B"],
            "raw_mul_perm": ["vmacc.vv D, A, B", "vrgather.vv E, D, A"],
            "raw_perm_mul": ["vslide1up.vx D, A, x11", "vmulhu.vv E, D, B"],
            "raw_div_perm": ["vrem.vv D, A, B", "vslidedown.vx E, D, x11"],
            "raw_fxp_mul": ["vsadd.vv D, A, B", "vsmul.vv E, D, B"],
            "war_div_alu": ["vdiv.vv E, A, B", "vadd.vv A, B, B"],
            "war_mul_alu": ["vmulh.vv E, A, B", "vsll.vi A, B, 3"],
            "war_perm_alu": ["vrgather.vv E, A, B", "vxor.vv A, B, B"],
            "war_div_mul": ["vdivu.vv E, A, B", "vmul.vv B, E, A"],
            "war_perm_div": ["vslideup.vi E, A, 2", "vdiv.vv A, B, B"],
            "waw_div_alu": ["vdiv.vv D, A, B", "vadd.vv D, B, A, v0.t"],
            "waw_mul_alu": ["vmul.vv D, A, B", "vsub.vv D, A, B, v0.t"],
            "waw_alu_mul": ["vadd.vv D, A, B", "vmul.vv D, B, A, v0.t"],
            "waw_perm_alu": ["vslidedown.vi D, A, 1", "vand.vv D, A, B, v0.t"],
            "waw_div_perm": ["vremu.vv D, A, B", "vslide1down.vx D, A, x11"],
            "waw_alu_div": ["vmv.v.i D, 5", "vdivu.vv D, A, B, v0.t"],
            # v0 as the mask of a slow instruction and the destination of a younger one
            "war_mask_div_alu": ["vdivu.vv D, A, B, v0.t", "vadd.vv v0, A, B"],
            "war_mask_mul_alu": ["vmul.vv D, A, B, v0.t", "vsub.vv v0, A, B"],
            "war_mask_fxp_alu": ["vsadd.vv D, A, B, v0.t", "vxor.vv v0, A, B"],
            "war_mask_perm_alu": ["vslidedown.vx D, A, x11, v0.t", "vor.vv v0, A, B"],
            "war_mask_div_perm": ["vremu.vv D, A, B, v0.t", "vmv.s.x v0, x11"],
            "war_mask_mul_div": ["vmacc.vv D, A, B, v0.t", "vdiv.vv v0, A, B"],
            "war_v0_div_alu": ["vdiv.vv D, v0, B, v0.t", "vadd.vv v0, A, B"],
            "war_v0_alu_perm": ["vadd.vv D, v0, B, v0.t", "vmv.s.x v0, x11"],
            "war_v0_cmp_mul": ["vmsne.vv E, v0, B, v0.t", "vmul.vv v0, A, B"],
            "war_v0_mul_perm": ["vmulhsu.vv D, A, v0, v0.t", "vmv.s.x v0, x11"],
            "raw_mask_alu_div": ["vmsltu.vv v0, A, B", "vdivu.vv D, A, B, v0.t"],
            "raw_mask_mul_alu": ["vmul.vv v0, A, B", "vadd.vv D, A, B, v0.t"],
            "raw_mask_perm_mul": ["vmsof.m v0, A", "vmulhu.vv D, A, B, v0.t"],
        }
        for sew, lmul in vtypes:
            n = max(1, lmul[0] // lmul[1])
            # v0 stays free for the mask except in groups of eight
            if n == 8:
                regs = {"A": 8, "B": 16, "D": 24, "E": 0}
            else:
                regs = {"A": n, "B": 2 * n, "D": 3 * n, "E": 4 * n}
            for name, seq in pairs.items():
                if n == 8 and any("v0.t" in s for s in seq):
                    continue
                for mode in ("burst", "gap"):
                    case = Case("%s_e%d%s_%s" % (name, sew, LMUL_NAME[lmul], mode), mode)
                    top = vlmax(sew, lmul)
                    vl = top if mode == "burst" else max(1, top - 1)
                    for text in seq:
                        t = text
                        for k, r in regs.items():
                            t = re.sub(r"\b%s\b" % k, "v%d" % r, t)
                        self.add_op(case, t, sew, lmul, vl)
                    self.cases.append(case)
        # v0 as a source group of eight and the mask, then a younger write of v0
        mask_groups = [
            ("war_v0_cmp8_mul", ["vmsne.vx v18, v0, x11, v0.t", "vmul.vv v0, v8, v16"]),
            ("war_v0_alu8_perm", ["vadd.vv v24, v0, v16, v0.t", "vmv.s.x v0, x11"]),
            ("war_v0_mul8_perm", ["vmulhsu.vv v24, v8, v0, v0.t", "vmv.s.x v0, x11"]),
            ("war_v0_div8_alu", ["vdivu.vv v24, v0, v8, v0.t", "vsub.vv v0, v8, v16"]),
        ]
        for sew in (8, 32):
            for name, seq in mask_groups:
                for mode in ("burst", "gap"):
                    case = Case("%s_e%dm8_%s" % (name, sew, mode), mode)
                    for text in seq:
                        self.add_op(case, text, sew, (8, 1), vlmax(sew, (8, 1)))
                    self.cases.append(case)

        # load-store unit model in both directions
        memory = {
            "raw_load_alu": ["vleS.v D, (x11)", "vadd.vv E, D, B"],
            "raw_load_mul": ["vleS.v D, (x11)", "vmul.vv E, D, B"],
            "raw_load_perm": ["vleS.v D, (x11)", "vredxor.vs E, D, B"],
            "raw_alu_store": ["vadd.vv D, A, B", "vseS.v D, (x11)", "vleS.v E, (x11)"],
            "raw_mul_store": ["vmul.vv D, A, B", "vseS.v D, (x11)", "vleS.v E, (x11)"],
            "raw_div_store": ["vdivu.vv D, A, B", "vseS.v D, (x11)", "vleS.v E, (x11)"],
            "war_store_alu": ["vseS.v A, (x11)", "vadd.vv A, B, B", "vleS.v E, (x11)"],
            "war_perm_load": ["vrgather.vv E, A, B", "vleS.v A, (x11)"],
            "waw_load_alu": ["vleS.v D, (x11)", "vadd.vv D, A, B, v0.t"],
            "waw_div_load": ["vdiv.vv D, A, B", "vleS.v D, (x11), v0.t"],
            "waw_mul_load": ["vmul.vv D, A, B", "vleS.v D, (x11)"],
        }
        for sew, lmul in vtypes:
            n = max(1, lmul[0] // lmul[1])
            regs = {"A": 8, "B": 16, "D": 24, "E": 0} if n == 8 else \
                {"A": n, "B": 2 * n, "D": 3 * n, "E": 4 * n}
            top = vlmax(sew, lmul)
            for name, seq in memory.items():
                if n == 8 and any("v0.t" in s for s in seq):
                    continue
                case = Case("%s_e%d%s" % (name, sew, LMUL_NAME[lmul]), "burst")
                address = MEM_BASE + self.rnd.randrange(0, MEM_BYTES - top * sew // 8,
                                                        sew // 8)
                for text in seq:
                    t = text.replace("S.v", "%d.v" % sew)
                    for k, r in regs.items():
                        t = re.sub(r"\b%s\b" % k, "v%d" % r, t)
                    self.add_op(case, t, sew, lmul, top if self.rnd.random() < 0.7 else
                                max(1, top - 2), rs1=address)
                self.cases.append(case)

        # queue full: long divides back to back, then dependent work
        for sew, lmul in ((32, (8, 1)), (8, (4, 1))):
            case = Case("queue_full_e%d%s" % (sew, LMUL_NAME[lmul]), "burst")
            n = lmul[0]
            for k in range(6):
                self.add_op(case, "vdivu.vv v%d, v%d, v%d" % ((k % 2 + 1) * 8 if n == 8 else
                                                               (k % 3 + 1) * 4, 0 if n == 8 else
                                                               16, 24 if n == 8 else 20),
                            sew, lmul, vlmax(sew, lmul))
            self.add_op(case, "vadd.vv v%d, v%d, v%d" % (24 if n == 8 else 28, 8, 16), sew, lmul,
                        vlmax(sew, lmul))
            self.add_op(case, "vmv.x.s x12, v8", sew, lmul, vlmax(sew, lmul))
            self.cases.append(case)

        # A gather whose last destination register reads the first source register, and a
        # younger load into the source group. The gather keeps its whole source group until its
        # last destination write, so the load must not land before.
        gathers = [
            ((8, (8, 1)), ["vid.v v16", "vand.vi v16, v16, 15", "vrgather.vv v24, v8, v16",
                           "vle8.v v8, (x11)"]),
            ((8, (1, 1)), ["vid.v v2", "vand.vi v2, v2, 3", "vrgather.vv v3, v1, v2",
                           "vle8.v v1, (x11)"]),
            ((32, (8, 1)), ["vid.v v16", "vand.vi v16, v16, 3", "vrgatherei16.vv v24, v8, v16",
                            "vle32.v v8, (x11)"]),
            ((32, (1, 1)), ["vid.v v2", "vand.vi v2, v2, 1", "vrgatherei16.vv v3, v1, v2",
                            "vle32.v v1, (x11)"]),
        ]
        for (sew, lmul), seq in gathers:
            case = Case("war_gather_load_e%d%s" % (sew, LMUL_NAME[lmul]), "burst")
            top = vlmax(sew, lmul)
            address = MEM_BASE + self.rnd.randrange(0, MEM_BYTES - top * sew // 8, sew // 8)
            for text in seq:
                # vid.v writes its index group at SEW 16 for the ei16 form
                op_sew = 16 if ("vrgatherei16" in seq[2] and text.split()[0] in ("vid.v",
                                                                                  "vand.vi")) \
                    else sew
                op_lmul = lmul
                if op_sew != sew:
                    op_lmul = (lmul[0] * op_sew // sew, lmul[1]) if lmul[0] * op_sew // sew >= 1 \
                        else (1, lmul[1] * sew // op_sew)
                self.add_op(case, text, op_sew, op_lmul, vlmax(op_sew, op_lmul), rs1=address)
            self.cases.append(case)

    def overlap(self):
        """Memory instructions in flight together with arithmetic that reads and writes their
        registers. Letters name register groups and addresses (P, Q, R)."""
        vtypes = [(32, (1, 1)), (16, (2, 1)), (8, (4, 1))]
        programs = {
            "mem_load_store_load": ["vleS.v D, (P)", "vseS.v D, (Q)", "vleS.v D, (R)",
                                    "vadd.vv E, D, D", "vleS.v F, (Q)"],
            "mem_load_mul_store_slide_load": ["vleS.v D, (P)", "vmul.vv G, D, B",
                                              "vseS.v D, (Q)", "vslidedown.vi H, D, 1",
                                              "vleS.v D, (R)", "vadd.vv E, D, D",
                                              "vleS.v F, (Q)"],
            "mem_four_in_flight": ["vleS.v D, (P)", "vadd.vv E, D, B", "vseS.v E, (Q)",
                                   "vmul.vv D, A, B", "vleS.v A, (R)", "vseS.v D, (P)",
                                   "vadd.vv B, A, D", "vleS.v F, (Q)", "vleS.v G, (P)",
                                   "vsub.vv H, F, G"],
            "mem_loads_then_chain": ["vleS.v A, (P)", "vleS.v B, (Q)", "vleS.v D, (R)",
                                     "vleS.v E, (P)", "vmacc.vv F, A, B", "vslide1down.vx G, D, x11",
                                     "vadd.vv H, E, G", "vseS.v H, (Q)", "vleS.v A, (Q)"],
            "mem_gather_reload": ["vleS.v A, (P)", "vid.v B", "vrsub.vi B, B, 3",
                                  "vand.vi B, B, 3", "vrgather.vv E, A, B", "vleS.v A, (Q)",
                                  "vadd.vv F, A, E"],
        }
        # A writer behind an older reader of the same group, for every pair of units. A long
        # divide ahead of each reader makes it wait, so the writer is held by the scoreboard.
        readers = {"alu": "vadd.vv E, A, B", "mul": "vmul.vv E, A, B",
                   "perm": "vslidedown.vi E, A, 1", "vlsu": "vseS.v A, (Q)"}
        writers = {"alu": "vxor.vv A, B, D", "mul": "vmul.vv A, B, D",
                   "perm": "vslideup.vi A, B, 1", "vlsu": "vleS.v A, (R)"}
        for rname, reader in readers.items():
            for wname, writer in writers.items():
                programs["war_%s_%s" % (rname, wname)] = [
                    "vdivu.vv B, D, B", reader, writer, "vleS.v F, (Q)", "vor.vv G, A, F"]
        for sew, lmul in vtypes:
            n = max(1, lmul[0] // lmul[1])
            regs = {"A": n, "B": 2 * n, "D": 3 * n, "E": 4 * n, "F": 5 * n, "G": 6 * n,
                    "H": 7 * n}
            top = vlmax(sew, lmul)
            size = top * sew // 8
            for name, seq in programs.items():
                case = Case("%s_e%d%s" % (name, sew, LMUL_NAME[lmul]), "burst")
                spots = self.rnd.sample(range(0, MEM_BYTES - size + 1, size), 3)
                places = {k: MEM_BASE + spot for k, spot in zip("PQR", spots)}
                for text in seq:
                    t = text.replace("S.v", "%d.v" % sew)
                    address = self.rnd.choice(list(places.values()))
                    m = re.search(r"\(([PQR])\)", t)
                    if m:
                        address = places[m.group(1)]
                        t = t.replace("(%s)" % m.group(1), "(x11)")
                    for k, r in regs.items():
                        t = re.sub(r"\b%s\b" % k, "v%d" % r, t)
                    self.add_op(case, t, sew, lmul, top, rs1=address)
                self.cases.append(case)

        # Loads and stores with vl 0 end at once and hold nothing, so the writer and the reader
        # of their group behind them go ahead
        for sew, lmul in vtypes:
            n = max(1, lmul[0] // lmul[1])
            top = vlmax(sew, lmul)
            case = Case("mem_vl0_e%d%s" % (sew, LMUL_NAME[lmul]), "burst")
            address = MEM_BASE + self.rnd.randrange(0, MEM_BYTES - top * sew // 8, sew // 8)
            for text, vl in (("vle%d.v v%d, (x11)" % (sew, 3 * n), 0),
                             ("vadd.vv v%d, v%d, v%d" % (3 * n, n, 2 * n), top),
                             ("vse%d.v v%d, (x11)" % (sew, 3 * n), 0),
                             ("vle%d.v v%d, (x11), v0.t" % (sew, n), 0),
                             ("vmul.vv v%d, v%d, v%d" % (4 * n, 3 * n, n), top),
                             ("vle%d.v v%d, (x11)" % (sew, 5 * n), top)):
                self.add_op(case, text, sew, lmul, vl, rs1=address)
            self.cases.append(case)

        # Reset while every unit and four memory instructions are in flight, then a load, a
        # store and a load of one register and arithmetic on it
        for sew, lmul in vtypes:
            n = max(1, lmul[0] // lmul[1])
            top = vlmax(sew, lmul)
            size = top * sew // 8
            case = Case("reset_busy_e%d%s" % (sew, LMUL_NAME[lmul]), "burst")
            spots = self.rnd.sample(range(0, MEM_BYTES - size + 1, size), 2)
            for text, spot in (("vle%d.v v%d, (x11)" % (sew, 4 * n), 0),
                               ("vse%d.v v%d, (x11)" % (sew, 4 * n), 1),
                               ("vle%d.v v%d, (x11)" % (sew, 4 * n), 0),
                               ("vadd.vv v%d, v%d, v%d" % (8 * n if n < 4 else 16, 4 * n, 4 * n),
                                0),
                               ("vle%d.v v%d, (x11)" % (sew, n), 1)):
                self.add_op(case, text, sew, lmul, top, rs1=MEM_BASE + spots[spot])
            self.cases.append(case)

    def tags(self):
        """Every tag held at once. A divide writes v0, so the four loads masked by it stay in
        the load-store unit, a slide waits for the first load, and two independent ALU
        instructions take the last two tags while the divide still runs."""
        for sew in (32, 8):
            top = vlmax(sew, (1, 1))
            size = top * sew // 8
            case = Case("tags_all_held_e%dm1" % sew, "burst")
            spots = self.rnd.sample(range(0, MEM_BYTES - size + 1, size), 4)
            self.add_op(case, "vdivu.vv v0, v5, v6", sew, (1, 1), top)
            for k in range(4):
                self.add_op(case, "vle%d.v v%d, (x11), v0.t" % (sew, k + 1), sew, (1, 1), top,
                            rs1=MEM_BASE + spots[k])
            for text in ("vslidedown.vi v8, v1, 1", "vadd.vv v16, v20, v21",
                         "vxor.vv v17, v22, v23"):
                self.add_op(case, text, sew, (1, 1), top)
            self.cases.append(case)

    def masks_ahead(self):
        """A load and a store masked by v0 handed over while an older instruction waits. In
        mask_wait_queue an ALU instruction that writes v0 waits in the queue behind a slide
        held by a busy permutation unit, and in mask_wait_alu it waits in the ALU for a divide,
        so the v0 reads of the element check wait for its write. In mask_ahead v0 is left
        alone behind the same held slide, so those reads go ahead of the issue. A load of the
        stored bytes ends each case. Each case starts from the memory pattern, so it can run
        alone."""
        programs = {
            "mask_wait_queue": ["vdivu.vv v4, v5, v6", "vslidedown.vi v8, v4, 1",
                                "vslideup.vi v9, v5, 1", "vadd.vv v0, v5, v6",
                                "vleS.v v10, (P), v0.t", "vseS.v v11, (Q), v0.t",
                                "vleS.v v12, (Q)"],
            "mask_wait_alu": ["vdivu.vv v4, v5, v6", "vadd.vv v0, v4, v6",
                              "vleS.v v10, (P), v0.t", "vseS.v v11, (Q), v0.t",
                              "vleS.v v12, (Q)"],
            "mask_ahead": ["vdivu.vv v4, v5, v6", "vslidedown.vi v8, v4, 1",
                           "vslideup.vi v9, v5, 1", "vadd.vv v13, v5, v6",
                           "vleS.v v10, (P), v0.t", "vseS.v v11, (Q), v0.t",
                           "vleS.v v12, (Q)"],
        }
        # The random state is put back afterwards, so the register values that the other cases
        # draw later stay as they were without these cases
        state = self.rnd.getstate()
        for sew in (32, 8):
            top = vlmax(sew, (1, 1))
            size = top * sew // 8
            for name, seq in programs.items():
                case = Case("%s_e%dm1" % (name, sew), "burst")
                case.fresh_memory = True
                spots = self.rnd.sample(range(0, MEM_BYTES - size + 1, size), 2)
                places = {"P": MEM_BASE + spots[0], "Q": MEM_BASE + spots[1]}
                for text in seq:
                    t = text.replace("S.v", "%d.v" % sew)
                    address = places["P"]
                    m = re.search(r"\(([PQ])\)", t)
                    if m:
                        address = places[m.group(1)]
                        t = t.replace("(%s)" % m.group(1), "(x11)")
                    self.add_op(case, t, sew, (1, 1), top, rs1=address)
                self.cases.append(case)
        self.rnd.setstate(state)

    # SPIKE
    def program(self, first, last):
        """One program for cases first to last - 1. It starts from the memory pattern, and so
        does the testbench's load-store model at the first of these cases and at every case
        that asks for fresh memory."""
        lines = ['#include "core_test.h"', "  .text", "  .option norvc", "  .globl test_main",
                 "test_main:", "  li t0, 0x600", "  csrs mstatus, t0", "  csrwi vxsat, 0"]
        self.cases[first].fresh_memory = True
        for c in range(first, last):
            case = self.cases[c]
            if case.fresh_memory:
                for address in range(MEM_BASE, MEM_BASE + MEM_BYTES, 4):
                    word = sum(pattern(address + b) << (8 * b) for b in range(4))
                    lines += ["  li t0, 0x%x" % address, "  li t1, 0x%x" % word,
                              "  sw t1, 0(t0)"]
            case.words = {}
            for reg in sorted(case.init):
                case.words[reg] = [self.word() for _ in range(4)]
            # word k is written last by the move with vl k + 1 (tail undisturbed)
            for k in (3, 2, 1, 0):
                lines.append("  vsetivli x0, %d, e32, m1, tu, mu" % (k + 1))
                for reg in sorted(case.init):
                    lines.append("  li x%d, 0x%x" % (RS1, case.words[reg][k]))
                    lines.append("  vmv.v.x v%d, x%d" % (reg, RS1))
            for o, op in enumerate(case.ops):
                lines.append("  li t0, %d" % op["vl"])
                lines.append("  li t1, 0x%x" % op["vtype"])
                lines.append("  vsetvl x0, t0, t1")
                lines.append("  csrwi vxrm, %d" % op["vxrm"])
                lines.append("  li x%d, 0x%x" % (RS1, op["rs1"]))
                lines.append("  .globl op_%d_%d" % (c, o))
                lines.append("op_%d_%d:" % (c, o))
                lines.append("  " + op["text"])
                lines.append("  csrr x%d, vxsat" % SAT)
                lines.append("  csrwi vxsat, 0")
        lines.append("  la t0, pass")
        lines.append("  jr t0")
        return "\n".join(lines) + "\n"

    def run_spike(self, spike, work):
        # programs of about 30,000 lines keep the code inside the test memory
        first, size = 0, 0
        for c, case in enumerate(self.cases):
            size += 8 * len(case.init) + 9 * len(case.ops) + (768 if case.fresh_memory else 0)
            if size > 30000:
                self.run_program(spike, work, first, c + 1)
                first, size = c + 1, 0
        if first < len(self.cases):
            self.run_program(spike, work, first, len(self.cases))

    def run_program(self, spike, work, first, last):
        src = os.path.join(work, "unit%d.S" % first)
        elf = os.path.join(work, "unit%d.elf" % first)
        with open(src, "w") as f:
            f.write(self.program(first, last))
        subprocess.run([CC, "-march=rv32imac_zicsr_zifencei_zve32x", "-mabi=ilp32", "-nostdlib",
                        "-nostartfiles", "-static", "-I" + CASES, "-T",
                        os.path.join(CASES, "link.ld"), os.path.join(CASES, "crt.S"), src, "-o",
                        elf], check=True)
        labels = {}
        nm = subprocess.run(["riscv64-unknown-elf-nm", elf], capture_output=True, text=True,
                            check=True).stdout
        for line in nm.splitlines():
            parts = line.split()
            if len(parts) == 3 and parts[2].startswith("op_"):
                c, o = parts[2][3:].split("_")
                labels[int(parts[0], 16)] = (int(c), int(o))
        log = os.path.join(work, "spike%d.log" % first)
        with open(log, "w") as f:
            r = subprocess.run([spike, "--isa=" + SPIKE_ISA, "--priv=mu", "--pmpregions=8",
                                "-m0x10001000:0x82000,0x80000000:0x100000", "--log-commits",
                                "-l", elf], stdout=subprocess.DEVNULL, stderr=f, timeout=600)
        if r.returncode != 0:
            raise RuntimeError("spike ended with code %d, see %s" % (r.returncode, log))
        commit = re.compile(r"^core\s+0: 3 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
        shadow = [0] * 32
        sat_pc = {}
        for line in open(log):
            m = commit.match(line)
            if not m:
                continue
            pc = int(m.group(1), 16)
            tokens = m.group(3).split()
            vwrites = [(int(tokens[i][1:]), int(tokens[i + 1], 16))
                       for i in range(len(tokens) - 1) if re.fullmatch(r"v\d+", tokens[i])]
            xwrites = {int(tokens[i][1:]): int(tokens[i + 1], 16)
                       for i in range(len(tokens) - 1) if re.fullmatch(r"x\d+", tokens[i])}
            if pc in labels:
                c, o = labels[pc]
                op = self.cases[c].ops[o]
                op["instr"] = int(m.group(2), 16)
                if RD in xwrites:
                    op["result"] = xwrites[RD]
                sat_pc[pc + 4] = op
                for reg, value in vwrites:
                    if op["vstart"]:
                        value = keep_prestart(shadow[reg], value, reg, op)
                    shadow[reg] = value
                op["after"] = list(shadow)
                continue
            if pc in sat_pc and SAT in xwrites:
                sat_pc[pc]["sat"] = xwrites[SAT]
            for reg, value in vwrites:
                shadow[reg] = value

    def write(self, path, seed):
        with open(path, "w") as f:
            f.write("# Generated by dv/tests/gen/gen_vec_unit.py --seed %d from Spike runs\n"
                    % seed)
            for case in self.cases:
                f.write("case %s %s\n" % (case.name, case.mode))
                if case.fresh_memory:
                    f.write("m\n")
                for reg in sorted(case.words):
                    f.write("v %d %s\n" % (reg, " ".join("%08x" % w for w in case.words[reg])))
                sat = "0"
                for op in case.ops:
                    if "instr" not in op:
                        raise RuntimeError("%s: %s did not run on spike" % (case.name,
                                                                            op["text"]))
                    f.write("i %08x %08x %08x %d %d %d  # %s\n" % (
                        op["instr"], op["rs1"], op["vtype"], op["vl"], op["vstart"],
                        op["vxrm"], op["text"]))
                    if op["op"]["dest"][0] == "rd":
                        f.write("r %08x\n" % op["result"])
                    if op.get("sat"):
                        sat = "1" if sat != "x" else sat
                    if op["vstart"] and "fxp" in op["op"]["flags"] or \
                            op["vstart"] and op["op"]["name"].startswith("vsmul"):
                        sat = "x"
                f.write("s %s\n" % sat)
                final = case.ops[-1]["after"]
                for reg in sorted(case.checks):
                    words = [(final[reg] >> (32 * k)) & 0xFFFFFFFF for k in range(4)]
                    f.write("c %d %s\n" % (reg, " ".join("%08x" % w for w in words)))
                f.write("end\n")


def keep_prestart(old, new, reg, op):
    """Destination value with the elements below vstart left as they were."""
    base, regs, eew, width = op["dest"]
    per_reg = 128 // eew
    out = new
    for i in range(op["vstart"]):
        if base + i // per_reg != reg:
            continue
        shift = (i % per_reg) * eew
        mask = ((1 << eew) - 1) << shift
        out = (out & ~mask) | (old & mask)
    return out


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--full", action="store_true",
                    help="every instruction on every vtype instead of two vtypes each")
    ap.add_argument("--spike", default="spike")
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    b = Builder(args.seed)
    b.directed(args.full)
    b.special()
    b.sequences()
    b.overlap()
    b.immediates()
    b.tags()
    b.masks_ahead()
    with tempfile.TemporaryDirectory() as work:
        b.run_spike(args.spike, work)
    b.write(args.out, args.seed)
    print("%d cases, %d instructions" % (len(b.cases), sum(len(c.ops) for c in b.cases)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
