#!/usr/bin/env python3

import argparse
import random

# REGISTERS
# x1 link, x2/x8/x9 data pointers, x4 jump target, x24-x27 trap handler,
# x30 loop counter, x31 atomic address
FREE = [3, 5, 6, 7] + list(range(10, 24)) + [28, 29]
CFREE = list(range(10, 16))
DATA_BYTES = 4096
SPECIAL = [0, 1, -1, 2, -2, 0x80000000, 0x7FFFFFFF, 0xFFFF, 0x8000, 0xFF, 0x80, 0x80000001]

ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_I = ["slli", "srli", "srai"]
MULDIV = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
AMO = ["amoswap.w", "amoadd.w", "amoxor.w", "amoand.w", "amoor.w", "amomin.w", "amomax.w",
       "amominu.w", "amomaxu.w"]
BRANCH = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
CSR_READ_ONLY = ["misa", "mhartid", "mvendorid", "mimpid"]
FENCES = ["fence", "fence rw, rw", "fence r, rw", "fence w, w", "fence.i"]


def x(n):
    return "x%d" % n


class Generator:
    def __init__(self, seed, length, interrupts=False):
        self.rnd = random.Random(seed)
        self.length = length
        self.interrupts = interrupts
        self.lines = []
        self.label_count = 0
        self.size = 0            # bytes emitted so far, an upper estimate
        self.functions = []      # (label, byte position)
        self.shadows = []        # [label, items left]

    # OUTPUT
    def label(self):
        self.label_count += 1
        return "L%d" % self.label_count

    def emit(self, text, size=4):
        self.lines.append("  " + text)
        self.size += size

    def emit_c(self, text):
        self.lines.append("  .option rvc")
        self.emit(text, 2)
        self.lines.append("  .option norvc")

    def place(self, name):
        self.lines.append(name + ":")

    def reg(self):
        return self.rnd.choice(FREE)

    def creg(self):
        return self.rnd.choice(CFREE)

    def value(self):
        if self.rnd.random() < 0.3:
            return self.rnd.choice(SPECIAL) & 0xFFFFFFFF
        return self.rnd.getrandbits(32)

    def li(self, reg, value):
        self.emit("li %s, 0x%x" % (x(reg), value), 8)

    # SIMPLE ITEMS (no control flow, safe inside a branch shadow)
    def alu_rr(self):
        self.emit("%s %s, %s, %s" % (self.rnd.choice(ALU_RR), x(self.reg()), x(self.reg()),
                                     x(self.reg())))

    def alu_ri(self):
        if self.rnd.random() < 0.3:
            self.emit("%s %s, %s, %d" % (self.rnd.choice(SHIFT_I), x(self.reg()), x(self.reg()),
                                         self.rnd.randrange(32)))
        else:
            self.emit("%s %s, %s, %d" % (self.rnd.choice(ALU_RI), x(self.reg()), x(self.reg()),
                                         self.rnd.randrange(-2048, 2048)))

    def upper(self):
        op = self.rnd.choice(["lui", "auipc"])
        self.emit("%s %s, 0x%x" % (op, x(self.reg()), self.rnd.randrange(1 << 20)))

    def compressed_alu(self):
        k = self.rnd.randrange(15)
        r, c = self.reg(), self.creg()
        if k == 0:
            self.emit_c("c.addi %s, %d" % (x(r), self.rnd.choice([-32, -1, 1, 7, 31])))
        elif k == 1:
            self.emit_c("c.li %s, %d" % (x(r), self.rnd.randrange(-32, 32)))
        elif k == 2:
            self.emit_c("c.lui %s, %d" % (x(r), self.rnd.randrange(1, 32)))
        elif k == 3:
            self.emit_c("c.slli %s, %d" % (x(r), self.rnd.randrange(1, 32)))
        elif k == 4:
            self.emit_c("%s %s, %d" % (self.rnd.choice(["c.srli", "c.srai"]), x(c),
                                       self.rnd.randrange(1, 32)))
        elif k == 5:
            self.emit_c("c.andi %s, %d" % (x(c), self.rnd.randrange(-32, 32)))
        elif k == 6:
            self.emit_c("c.mv %s, %s" % (x(r), x(self.reg())))
        elif k == 7:
            self.emit_c("c.add %s, %s" % (x(r), x(self.reg())))
        elif k in (8, 9):
            self.emit_c("%s %s, %s" % (self.rnd.choice(["c.sub", "c.xor", "c.or", "c.and"]), x(c),
                                       x(self.creg())))
        elif k == 10:
            self.emit_c("c.nop")
        elif k == 11:
            self.emit_c("c.addi4spn %s, sp, %d" % (x(c), 4 * self.rnd.randrange(1, 256)))
        elif k == 12:
            step = 16 * self.rnd.randrange(1, 8)
            self.emit_c("c.addi16sp sp, %d" % step)
            self.emit_c("c.addi16sp sp, %d" % -step)
        else:
            self.emit_c("c.addi %s, %d" % (x(c), self.rnd.randrange(1, 32)))

    def muldiv(self):
        a, b = self.reg(), self.reg()
        if self.rnd.random() < 0.4:
            self.li(a, self.rnd.choice(SPECIAL) & 0xFFFFFFFF)
            if a != b:
                self.li(b, self.rnd.choice([0, 1, -1, 0x80000000, 3, -3]) & 0xFFFFFFFF)
        self.emit("%s %s, %s, %s" % (self.rnd.choice(MULDIV), x(self.reg()), x(a), x(b)))

    def address(self, align):
        base = self.rnd.choice(["s0", "s1", "sp"])
        lo, hi = {"s0": (0, 2047), "s1": (-2048, 1023), "sp": (0, 1019)}[base]
        offset = self.rnd.randrange(lo, hi + 1)
        offset -= offset % align
        return "%d(%s)" % (offset, base)

    def load(self):
        op, align = self.rnd.choice([("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4),
                                     ("lw", 4)])
        self.emit("%s %s, %s" % (op, x(self.reg()), self.address(align)))

    def store(self):
        op, align = self.rnd.choice([("sb", 1), ("sh", 2), ("sw", 4), ("sw", 4)])
        self.emit("%s %s, %s" % (op, x(self.reg()), self.address(align)))

    def compressed_memory(self):
        k = self.rnd.randrange(4)
        if k == 0:
            self.emit_c("c.lw %s, %d(%s)" % (x(self.creg()), 4 * self.rnd.randrange(32),
                                             self.rnd.choice(["s0", "s1"])))
        elif k == 1:
            self.emit_c("c.sw %s, %d(%s)" % (x(self.creg()), 4 * self.rnd.randrange(32),
                                             self.rnd.choice(["s0", "s1"])))
        elif k == 2:
            self.emit_c("c.lwsp %s, %d(sp)" % (x(self.reg()), 4 * self.rnd.randrange(64)))
        else:
            self.emit_c("c.swsp %s, %d(sp)" % (x(self.reg()), 4 * self.rnd.randrange(64)))

    def amo(self):
        self.emit("addi x31, s0, %d" % (4 * self.rnd.randrange(512)))
        order = self.rnd.choice(["", ".aq", ".rl", ".aqrl"])
        rd = self.rnd.choice(FREE + [0])
        self.emit("%s%s %s, %s, (x31)" % (self.rnd.choice(AMO), order, x(rd), x(self.reg())))

    def csr(self):
        # the interrupt handler uses mscratch, so interrupted programs leave it alone
        k = 0 if self.interrupts else self.rnd.randrange(4)
        if k == 0:
            self.emit("csrr %s, %s" % (x(self.reg()), self.rnd.choice(CSR_READ_ONLY)))
        elif k == 1:
            self.emit("%s %s, mscratch, %s" % (self.rnd.choice(["csrrw", "csrrs", "csrrc"]),
                                               x(self.rnd.choice(FREE + [0])), x(self.reg())))
        elif k == 2:
            self.emit("%s %s, mscratch, %d" % (self.rnd.choice(["csrrwi", "csrrsi", "csrrci"]),
                                               x(self.rnd.choice(FREE + [0])),
                                               self.rnd.randrange(32)))
        else:
            self.emit("csrr %s, mscratch" % x(self.reg()))

    def fence(self):
        self.emit(self.rnd.choice(FENCES))

    def hazard(self):
        k = self.rnd.randrange(6)
        a, b = self.reg(), self.reg()
        base, lo = self.rnd.choice([("s0", 0), ("s1", -2048)])
        near = lo + 4 * self.rnd.randrange(4)
        far = lo + 32 + 4 * self.rnd.randrange(24)
        if k == 0:
            # load then use at once
            self.emit("lw %s, %d(%s)" % (x(a), far, base))
            self.emit("%s %s, %s, %s" % (self.rnd.choice(ALU_RR + MULDIV), x(b), x(a), x(a)))
        elif k == 1:
            # store then load of the same bytes
            op, lop, align = self.rnd.choice([("sw", "lw", 4), ("sh", "lh", 2), ("sb", "lbu", 1)])
            offset = far + self.rnd.randrange(0, 4, align)
            self.emit("%s %s, %d(%s)" % (op, x(a), offset, base))
            self.emit("%s %s, %d(%s)" % (lop, x(b), offset, base))
        elif k == 2:
            # slow load then a fast load or a write of the same register
            self.emit("lw %s, %d(%s)" % (x(a), far, base))
            if self.rnd.random() < 0.5:
                self.emit("lw %s, %d(%s)" % (x(a), near, base))
            else:
                self.emit("addi %s, %s, %d" % (x(a), x(b), self.rnd.randrange(-2048, 2048)))
            self.emit("add %s, %s, %s" % (x(b), x(a), x(b)))
        elif k == 3:
            # two loads in flight, both used
            self.emit("lw %s, %d(%s)" % (x(a), far, base))
            self.emit("lw %s, %d(%s)" % (x(b), near, base))
            self.emit("sub %s, %s, %s" % (x(self.reg()), x(a), x(b)))
        elif k == 4:
            # loads into x0 are performed and write nothing
            self.emit("%s x0, %d(%s)" % (self.rnd.choice(["lw", "lb", "lhu"]), far, base))
        else:
            # an AMO result used at once
            self.emit("addi x31, %s, %d" % (base, far))
            self.emit("%s %s, %s, (x31)" % (self.rnd.choice(AMO), x(a), x(b)))
            self.emit("xor %s, %s, %s" % (x(b), x(a), x(b)))

    SIMPLE = [("alu_rr", 10), ("alu_ri", 10), ("upper", 2), ("compressed_alu", 8),
              ("muldiv", 6), ("load", 10), ("store", 8), ("compressed_memory", 6), ("amo", 4),
              ("csr", 2), ("fence", 1), ("hazard", 8)]

    def simple(self, user=False):
        names = [n for n, _ in self.SIMPLE if not (user and n == "csr")]
        weights = [w for n, w in self.SIMPLE if not (user and n == "csr")]
        getattr(self, self.rnd.choices(names, weights)[0])()

    # CONTROL FLOW AND SEQUENCES
    def shadow(self, label):
        self.shadows.append([label, self.rnd.randrange(1, 5)])

    def branch(self):
        target = self.label()
        self.emit("%s %s, %s, %s" % (self.rnd.choice(BRANCH), x(self.reg()), x(self.reg()), target))
        self.shadow(target)

    def load_branch(self):
        target = self.label()
        a = self.reg()
        self.emit("lw %s, %s" % (x(a), self.address(4)))
        self.emit("%s %s, %s, %s" % (self.rnd.choice(BRANCH), x(a), x(self.reg()), target))
        self.shadow(target)

    def compressed_branch(self):
        target = self.label()
        self.emit_c("%s %s, %s" % (self.rnd.choice(["c.beqz", "c.bnez"]), x(self.creg()), target))
        self.shadow(target)

    def jump(self):
        target = self.label()
        k = self.rnd.randrange(5)
        if k == 0:
            self.emit("jal %s, %s" % (x(self.rnd.choice(FREE + [0, 1])), target))
        elif k == 1:
            self.emit_c("c.j %s" % target)
        elif k == 2:
            self.emit("la x4, %s" % target, 8)
            self.emit("jalr %s, 0(x4)" % x(self.rnd.choice(FREE + [0])))
        elif k == 3:
            self.emit("la x4, %s" % target, 8)
            self.emit_c(self.rnd.choice(["c.jr x4", "c.jalr x4"]))
        else:
            self.emit_c("c.jal %s" % target)
        self.shadow(target)

    def function(self):
        name = "F%d" % len(self.functions)
        skip = self.label()
        self.emit("j %s" % skip)
        self.place(name)
        position = self.size
        for _ in range(self.rnd.randrange(2, 6)):
            self.rnd.choice([self.alu_rr, self.alu_ri, self.compressed_alu, self.load])()
        if self.rnd.random() < 0.5:
            self.emit("ret")
        else:
            self.emit_c("c.jr ra")
        self.place(skip)
        self.functions.append((name, position))

    def call(self):
        if not self.functions:
            self.function()
        name, position = self.rnd.choice(self.functions)
        k = self.rnd.randrange(3)
        if k == 0 and self.size - position < 1500:
            self.emit_c("c.jal %s" % name)
        elif k == 1:
            self.emit("la x4, %s" % name, 8)
            self.emit("jalr ra, 0(x4)")
        else:
            self.emit("jal ra, %s" % name)

    def loop(self):
        top = self.label()
        self.li(30, self.rnd.randrange(2, 7))
        self.place(top)
        for _ in range(self.rnd.randrange(2, 7)):
            self.simple()
        self.emit("addi x30, x30, -1")
        self.emit(self.rnd.choice(["bnez x30, %s", "bne x30, x0, %s", "blt x0, x30, %s"]) % top)

    def lrsc(self):
        offset = 4 * self.rnd.randrange(512)
        order = self.rnd.choice(["", ".aq", ".rl", ".aqrl"])
        self.emit("addi x31, s0, %d" % offset)
        k = self.rnd.randrange(3)
        if k == 2:
            # no reservation left from an earlier pair
            self.emit("sc.w%s %s, %s, (x31)" % (order, x(self.reg()), x(self.reg())))
            return
        self.emit("lr.w%s %s, (x31)" % (order, x(self.reg())))
        for _ in range(self.rnd.randrange(4)):
            self.rnd.choice([self.alu_rr, self.alu_ri])()
        if k == 0:
            self.emit("sc.w%s %s, %s, (x31)" % (order, x(self.reg()), x(self.reg())))
        else:
            # LR A, SC B, SC A: both fail
            self.emit("addi x31, x31, 4")
            self.emit("sc.w %s, %s, (x31)" % (x(self.reg()), x(self.reg())))
            self.emit("addi x31, x31, -4")
            self.emit("sc.w %s, %s, (x31)" % (x(self.reg()), x(self.reg())))

    def trap(self):
        # an expected exception; the handler returns to label 1 in M mode
        self.emit("la s11, 1f", 8)
        k = self.rnd.randrange(7)
        if k == 0:
            self.emit("lw %s, %d(s0)" % (x(self.reg()), 4 * self.rnd.randrange(64) + 2))
        elif k == 1:
            self.emit("sh %s, %d(s0)" % (x(self.reg()), 2 * self.rnd.randrange(64) + 1))
        elif k == 2:
            self.emit("ecall")
        elif k == 3:
            self.emit_c("c.ebreak") if self.rnd.random() < 0.5 else self.emit("ebreak")
        elif k == 4:
            self.emit(".word 0")
        elif k == 5:
            self.li(4, self.rnd.choice([0x20000000, 0x10090000, 0x10083000, 0x40000004]))
            self.emit("%s %s, 0(x4)" % (self.rnd.choice(["lw", "sw", "lbu", "sb"]), x(self.reg())))
        else:
            self.emit("lw %s, %d(s1)" % (x(self.reg()), 32 + 4 * self.rnd.randrange(24)))
            self.emit("ecall")
        self.place("1")

    def pmp_setup(self):
        # entries 0 to 3 over the data buffer, random modes and permissions;
        # entry 7 from crt.S grants the rest
        self.lines.append("#ifndef NO_PMP")
        config = 0
        for entry in range(4):
            mode = self.rnd.choice(["off", "tor", "na4", "napot", "napot"])
            perms = self.rnd.choice([0, 1, 3, 4, 5, 7])
            if mode == "napot":
                size = 1 << self.rnd.randrange(3, 11)
                offset = self.rnd.randrange(DATA_BYTES // size) * size
                mask = (size >> 3) - 1
                field = (3 << 3) | perms
            else:
                offset = 4 * self.rnd.randrange(DATA_BYTES // 4)
                mask = 0
                field = {"off": 0, "tor": 1 << 3, "na4": 2 << 3}[mode] | perms
            self.emit("la x4, gen_data", 8)
            self.li(31, offset)
            self.emit("add x31, x31, x4")
            self.emit("srli x31, x31, 2")
            if mask:
                self.emit("ori x31, x31, %d" % mask)
            self.emit("csrw pmpaddr%d, x31" % entry)
            config |= field << (8 * entry)
        self.li(31, config)
        self.emit("csrw pmpcfg0, x31")
        self.lines.append("#endif")

    def user_block(self):
        # a stretch in U mode, left through ecall or a fault
        if self.rnd.random() < 0.7:
            self.pmp_setup()
        body = self.label()
        self.emit("la s11, 1f", 8)
        if self.interrupts:
            # an interrupt here would overwrite mepc
            self.emit("csrci mstatus, 8")
        self.emit("la x4, %s" % body, 8)
        self.emit("csrw mepc, x4")
        self.li(4, 0x1800)
        self.emit("csrc mstatus, x4")
        self.emit("mret")
        self.place(body)
        for _ in range(self.rnd.randrange(3, 12)):
            self.simple(user=True)
        self.emit("ecall")
        self.place("1")

    COMPLEX = [("trap", 2), ("user_block", 2), ("branch", 6), ("load_branch", 2),
               ("compressed_branch", 3), ("jump", 4), ("call", 2), ("function", 1), ("loop", 2),
               ("lrsc", 3)]

    # PROGRAM
    def body(self):
        names = [n for n, _ in self.COMPLEX]
        weights = [w for _, w in self.COMPLEX]
        for _ in range(self.length):
            if self.shadows or self.rnd.random() < 0.8:
                self.simple()
            else:
                getattr(self, self.rnd.choices(names, weights)[0])()
            for shadow in self.shadows:
                shadow[1] -= 1
            for shadow in [s for s in self.shadows if s[1] <= 0]:
                self.place(shadow[0])
                self.shadows.remove(shadow)
        for shadow in self.shadows:
            self.place(shadow[0])
        self.shadows = []

    def program(self):
        head = ['#include "core_test.h"', ""]
        if self.interrupts:
            head += ["// interrupts: yes", "// plusargs: +irq_random=150",
                     "// max_cycles: 800000", ""]
        head += ["  .text", "  .option norvc", "  .globl test_main",
                "test_main:"]
        self.lines = []
        self.emit("la s0, gen_data", 8)
        self.emit("addi s1, s0, 2047")
        self.emit("addi s1, s1, 1")
        self.emit("addi sp, s1, 1024")
        for r in FREE:
            self.li(r, self.value())
        self.li(30, 0)
        self.li(31, 0)
        if self.interrupts:
            # software, external and DMA interrupts; the reference raises none of them
            self.li(4, (1 << 3) | (1 << 11) | (1 << 17))
            self.emit("csrs mie, x4")
            if self.rnd.random() < 0.5:
                self.emit("la x4, trap_vector", 8)
                self.emit("ori x4, x4, 1")
                self.emit("csrw mtvec, x4")
            self.emit("csrsi mstatus, 8")
        self.body()
        self.emit("j pass")
        data = ["", "  .data", "  .align 7", "gen_data:"]
        for _ in range(DATA_BYTES // 16):
            data.append("  .word " + ", ".join("0x%08x" % self.value() for _ in range(4)))
        return "\n".join(head + self.lines + data) + "\n"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, required=True)
    ap.add_argument("--length", type=int, default=4000)
    ap.add_argument("--out", required=True)
    ap.add_argument("--interrupts", action="store_true",
                    help="enable interrupts that the testbench raises at random")
    args = ap.parse_args()
    with open(args.out, "w") as f:
        f.write(Generator(args.seed, args.length, args.interrupts).program())


if __name__ == "__main__":
    main()
