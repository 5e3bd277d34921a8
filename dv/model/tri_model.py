#!/usr/bin/env python3

import argparse
import sys

WINDOW_BASE = 0x1000_0000
WINDOW_SIZE = 1 << 20
SPM_SIZE = 512 << 10
NUM_BANKS = 32
NUM_ROWS = 4096
NUM_REGIONS = 4
NUM_HARTS = 16
K_MIN, K_MAX = 4, 14

AMO_FUNCS = {
    "swap": lambda old, op: op,
    "add": lambda old, op: (old + op) & 0xFFFF_FFFF,
    "xor": lambda old, op: old ^ op,
    "and": lambda old, op: old & op,
    "or": lambda old, op: old | op,
    "min": lambda old, op: old if signed(old) <= signed(op) else op,
    "max": lambda old, op: old if signed(old) >= signed(op) else op,
    "minu": lambda old, op: min(old, op),
    "maxu": lambda old, op: max(old, op),
}


def signed(value):
    return value - (1 << 32) if value & 0x8000_0000 else value


class ModelError(Exception):
    pass


class Region:
    def __init__(self, base=0, limit=0, k=0, enable=False):
        self.base = base  # window offset, 128-byte aligned
        self.limit = limit  # exclusive
        self.k = k
        self.enable = enable

    def matches(self, offset):
        if not self.enable or not K_MIN <= self.k <= K_MAX:
            return False
        field = (offset >> 7) & 0xFFF
        return (self.base >> 7) & 0xFFF <= field < (self.limit >> 7) & 0xFFF


class Word:
    def __init__(self, value):
        self.value = value
        self.data_flips = 0
        self.check_flips = 0

    def errors(self):
        return bin(self.data_flips).count("1") + bin(self.check_flips).count("1")


class Model:
    def __init__(self):
        self.regions = [Region() for _ in range(NUM_REGIONS)]
        self.words = {}  # (bank, row) -> Word
        self.reservation = [None] * NUM_HARTS  # (bank, row) or None
        self.armed = {}  # bank -> (data mask, check mask)
        self.ce_count = 0
        self.ue_count = 0
        self.last_error = None
        self.directives = []
        self.expected = {}  # address -> None until resolved

    # ADDRESS MAP
    def set_region(self, index, base, limit, k, enable=True):
        if base & 0x7F or limit & 0x7F:
            raise ModelError("region base and limit are 128-byte aligned")
        self.regions[index] = Region(base, limit, k, enable)
        self.directives.append(
            "region %x %08x %08x %08x" % (index, base & 0x7FF80, limit & 0x7FF80, (k << 4) | int(enable))
        )

    def offset(self, addr):
        offset = addr - WINDOW_BASE if addr >= WINDOW_BASE else addr
        if not 0 <= offset < SPM_SIZE:
            raise ModelError("address %08x is outside the scratchpad" % addr)
        return offset

    def map(self, addr):
        offset = self.offset(addr)
        w = (offset >> 2) & 0x1FFFF
        bank = w & 31
        row = w >> 5
        for region in self.regions:
            if region.matches(offset):
                rs = region.k - 2
                bank = (w & 31) ^ ((w >> rs) & 31)
                break
        return bank, row

    # BANK ACCESS
    def _word(self, addr):
        key = self.map(addr)
        if key not in self.words:
            raise ModelError("read of %08x before any write (undefined after power-up)" % addr)
        return key, self.words[key]

    def _store(self, key, value):
        word = Word(value & 0xFFFF_FFFF)
        mask = self.armed.pop(key[0], None)
        if mask is not None:
            word.data_flips, word.check_flips = mask
        self.words[key] = word
        for hart in range(NUM_HARTS):
            if self.reservation[hart] == key:
                self.reservation[hart] = None

    def _check(self, key, word):
        errors = word.errors()
        if errors == 0:
            return "ok"
        self.last_error = key
        if errors == 1:
            self.ce_count += 1
            return "corrected"
        self.ue_count += 1
        return "uncorrectable"

    def write(self, addr, value, be=0xF):
        """Write from any source; a sub-word write is a read-modify-write."""
        key = self.map(addr)
        if be == 0xF:
            self._store(key, value)
            return "ok"
        key, word = self._word(addr)
        status = self._check(key, word)
        if status == "uncorrectable":
            return status
        merged = word.value
        for byte in range(4):
            if be >> byte & 1:
                merged = (merged & ~(0xFF << 8 * byte)) | (value & (0xFF << 8 * byte))
        self._store(key, merged)
        return status

    def read(self, addr):
        key, word = self._word(addr)
        status = self._check(key, word)
        if status == "uncorrectable":
            return None, status
        return word.value, status

    def amo(self, hart, func, addr, operand):
        key, word = self._word(addr)
        status = self._check(key, word)
        if status == "uncorrectable":
            return None
        old = word.value
        self._store(key, AMO_FUNCS[func](old, operand & 0xFFFF_FFFF))
        return old

    def lr(self, hart, addr):
        key, word = self._word(addr)
        if self._check(key, word) == "uncorrectable":
            return None
        self.reservation[hart] = key
        return word.value

    def sc(self, hart, addr, value):
        """Returns 0 on success and 1 on failure, as the SC's rd."""
        key = self.map(addr)
        success = self.reservation[hart] == key
        self.reservation[hart] = None
        if not success:
            return 1
        self._store(key, value)
        return 0

    def arm_inject(self, bank, data_mask, check_mask=0):
        self.armed[bank] = (data_mask & 0xFFFF_FFFF, check_mask & 0x7F)

    # TESTBENCH DIRECTIVES
    def fill(self, addr, value):
        """Host write before the harts start."""
        self.write(addr, value)
        self.directives.append("fill %08x %08x" % (addr, value & 0xFFFF_FFFF))

    def expect(self, addr):
        """The testbench compares this word with the model at the end."""
        self.expected[addr] = True

    def probe(self, addr):
        bank, row = self.map(addr)
        self.directives.append("probe %08x %d %d" % (addr, bank, row))

    def tb_inject(self, addr, data_mask, check_mask, count):
        bank, _ = self.map(addr)
        self.directives.append("inject %d %08x %08x %d" % (bank, data_mask, check_mask, count))

    def image(self):
        lines = list(self.directives)
        for addr in sorted(self.expected):
            value, status = self.read(addr)
            if status == "uncorrectable":
                raise ModelError("expected word %08x is uncorrectable" % addr)
            lines.append("word %08x %08x" % (addr, value))
        return lines


# MAPPING PROPERTIES
def check_mapping():
    """The properties the 2D map relies on, for every pitch."""
    failures = 0
    for k in range(K_MIN, K_MAX + 1):
        model = Model()
        limit = SPM_SIZE - 128  # the largest limit REGION_LIMIT can hold
        model.set_region(0, 0, limit, k)
        seen = set()
        for w in range(0, limit // 4):
            key = model.map(WINDOW_BASE + 4 * w)
            if key in seen:
                print("pitch 2^%d: word %d collides" % (k, w))
                failures += 1
                break
            seen.add(key)
        pitch_words = 1 << (k - 2)
        for column in (0, 1, 5, pitch_words - 1):
            for start in range(0, 64):
                banks = set()
                for row in range(start, start + 32):
                    w = row * pitch_words + column
                    if 4 * w >= limit:
                        break
                    banks.add(model.map(WINDOW_BASE + 4 * w)[0])
                else:
                    if len(banks) != 32:
                        print("pitch 2^%d: column %d from row %d hits %d banks" % (k, column, start, len(banks)))
                        failures += 1
        for quad in range(0, 4096, 4):
            banks = {model.map(WINDOW_BASE + 4 * (quad + i))[0] for i in range(4)}
            if len({b >> 2 for b in banks}) != 1 or len(banks) != 4:
                print("pitch 2^%d: quad %d splits" % (k, quad))
                failures += 1
                break
    return failures


def main():
    parser = argparse.ArgumentParser(description="Expected scratchpad image from an operation list")
    parser.add_argument("ops", nargs="?", help="operation list (Python, the model is bound to m)")
    parser.add_argument("-o", "--output", help="expectation file for the testbench")
    parser.add_argument("--check-mapping", action="store_true", help="check the 2D map properties")
    args = parser.parse_args()

    if args.check_mapping:
        failures = check_mapping()
        print("mapping: %s" % ("ok" if failures == 0 else "%d failures" % failures))
        return 1 if failures else 0

    if not args.ops:
        parser.error("an operation list is needed")
    model = Model()
    namespace = {"m": model, "WINDOW_BASE": WINDOW_BASE}
    with open(args.ops) as source:
        exec(compile(source.read(), args.ops, "exec"), namespace)
    lines = model.image()
    text = "\n".join(lines) + "\n"
    if args.output:
        with open(args.output, "w") as out:
            out.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
