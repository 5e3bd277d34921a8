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

    def image(self, either=()):
        """Directives and expected words; words listed in either are left to
        the DMA model's old-or-new lines."""
        lines = list(self.directives)
        for addr in sorted(set(self.expected) - set(either)):
            value, status = self.read(addr)
            if status == "uncorrectable":
                raise ModelError("expected word %08x is uncorrectable" % addr)
            lines.append("word %08x %08x" % (addr, value))
        return lines


# DMA
DMA_OK = 0x01
DMA_RD_SLVERR = 0x02
DMA_RD_DECERR = 0x03
DMA_WR_SLVERR = 0x04
DMA_WR_DECERR = 0x05
DMA_SPM_ERR = 0x06
DMA_BAD_DESC = 0x07
DMA_ABORTED = 0x08
DESC_BYTES = 32
# Status of a descriptor that had issued writes when an earlier one failed or
# the channel was aborted
DMA_STARTED_CODE = DMA_ABORTED


class Descriptor:
    def __init__(self, words):
        self.src, self.dst = words[0], words[1]
        self.row_bytes = words[2] & 0xFFFF
        self.rows = words[2] >> 16
        self.src_stride = signed(words[3])
        self.dst_stride = signed(words[4])
        self.to_external = bool(words[5] & 1)
        self.irq = bool(words[5] & 2)
        self.next = words[6]

    def spm_side(self):
        if self.to_external:
            return self.src, self.src_stride
        return self.dst, self.dst_stride

    def bad(self):
        if self.row_bytes == 0 or self.rows == 0:
            return True
        if self.next & 1 and (self.next >> 19 or self.next & 0x1E):
            return True
        start, stride = self.spm_side()
        for row in (0, self.rows - 1):
            first = start + row * stride
            if first < WINDOW_BASE or first + self.row_bytes > WINDOW_BASE + SPM_SIZE:
                return True
        return False


class DmaModel:
    """Channel behaviour of the interface specification over a Model's
    scratchpad and a byte map of external memory."""

    def __init__(self, model):
        self.model = model
        self.ext = {}  # byte address -> value
        self.ext_expected = set()  # word addresses
        self.slverr = []  # (lo, hi) byte ranges of the memory model
        self.decerr = []
        self.status = {}  # channel -> (code, last descriptor offset, done irq)
        self.ext_either = {}  # byte address -> new value, the old one is in ext
        self.spm_either = {}  # byte address -> new value, the old one is in the model

    def ext_fill(self, addr, value):
        for byte in range(4):
            self.ext[addr + byte] = (value >> 8 * byte) & 0xFF
        self.model.directives.append("extfill %08x %08x" % (addr, value & 0xFFFF_FFFF))

    def ext_word(self, addr):
        return sum(self.ext.get(addr + byte, 0) << 8 * byte for byte in range(4))

    def ext_expect(self, addr):
        self.ext_expected.add(addr & ~3)

    def descriptor(self, offset, src, dst, row_bytes, rows, src_stride=0, dst_stride=0,
                   to_external=False, irq=False, next_offset=None):
        """Writes a descriptor into the scratchpad before the start."""
        if offset % DESC_BYTES:
            raise ModelError("descriptor %05x is not 32-byte aligned" % offset)
        next_word = 0 if next_offset is None else (next_offset & 0x7FFE0) | 1
        words = [src, dst, (rows << 16) | row_bytes, src_stride & 0xFFFF_FFFF,
                 dst_stride & 0xFFFF_FFFF, int(to_external) | int(irq) << 1, next_word, 0]
        for index, word in enumerate(words):
            self.model.fill(WINDOW_BASE + offset + 4 * index, word)

    def _spm_byte(self, addr):
        value, status = self.model.read(addr & ~3)
        if status == "uncorrectable":
            return None
        return (value >> 8 * (addr & 3)) & 0xFF

    def _ext_error(self, beat):
        for lo, hi in self.decerr:
            if lo <= beat < hi:
                return DMA_RD_DECERR
        for lo, hi in self.slverr:
            if lo <= beat < hi:
                return DMA_RD_SLVERR
        return None

    def set_slverr(self, lo, hi):
        """External range answered with SLVERR by the memory model."""
        self.slverr = [(lo, hi)]
        self.model.directives.append("slverr %08x %08x" % (lo, hi))

    def _rows(self, desc):
        """Source and destination byte addresses of every row, in transfer order."""
        for row in range(desc.rows):
            src = (desc.src + row * desc.src_stride) & 0xFFFF_FFFF
            dst = (desc.dst + row * desc.dst_stride) & 0xFFFF_FFFF
            yield [((src + i) & 0xFFFF_FFFF, (dst + i) & 0xFFFF_FFFF) for i in range(desc.row_bytes)]

    def _read_row(self, desc, pairs):
        """Source bytes of one row, or the code of the first failing source beat."""
        data = []
        for index, (src, _) in enumerate(pairs):
            if desc.to_external:
                value = self._spm_byte(src)
                if value is None:
                    return DMA_SPM_ERR
            else:
                if index == 0 or src & 15 == 0:
                    error = self._ext_error(src & ~15)
                    if error is not None:
                        return error
                value = self.ext.get(src, 0)
            data.append(value)
        return data

    def _either_byte(self, desc, dst, value):
        """A destination byte that may hold its old or its new value."""
        if desc.to_external:
            if self.ext.get(dst, 0) != value:
                self.ext_either[dst] = value
            self.ext_expect(dst)
            return
        old, _ = self.model.read(dst & ~3)
        if old is None:
            raise ModelError("destination word %08x of an interrupted descriptor is uncorrectable" % dst)
        if (old >> 8 * (dst & 3)) & 0xFF != value:
            self.spm_either[dst] = value
        self.model.expect(dst & ~3)

    def _transfer(self, desc, exact=True):
        """Copies every row in order and returns the code. With exact False the
        descriptor was interrupted after its first write, so every destination
        byte may hold its old or its new value."""
        for pairs in self._rows(desc):
            data = self._read_row(desc, pairs)
            if not isinstance(data, list):
                # the row of the failing source beat may be partly written
                for (_, dst), value in zip(pairs, self._peek_row(desc, pairs)):
                    self._either_byte(desc, dst, value)
                return data
            if not exact:
                for (_, dst), value in zip(pairs, data):
                    self._either_byte(desc, dst, value)
            elif desc.to_external:
                for index, ((_, dst), value) in enumerate(zip(pairs, data)):
                    if index == 0 or dst & 15 == 0:
                        error = self._ext_error(dst & ~15)
                        if error is not None:
                            # the failing burst and every later write of the descriptor
                            # may have been performed
                            self._either_from(desc, dst)
                            return error + 2
                    self.ext[dst] = value
                    self.ext_expect(dst)
            else:
                words = {}
                for (_, addr), value in zip(pairs, data):
                    word_value, be = words.get(addr & ~3, (0, 0))
                    words[addr & ~3] = (word_value | value << 8 * (addr & 3), be | 1 << (addr & 3))
                for addr, (value, be) in sorted(words.items()):
                    if self.model.write(addr, value, be) == "uncorrectable":
                        return DMA_SPM_ERR
                    self.model.expect(addr)
        return DMA_OK

    def _peek_row(self, desc, pairs):
        """Source bytes that exist of a failing row (undefined ones read as their old value)."""
        values = []
        for src, dst in pairs:
            if desc.to_external:
                value = self._spm_byte(src)
                values.append(self.ext.get(dst, 0) if value is None else value)
            else:
                values.append(self.ext.get(src, 0))
        return values

    def _either_from(self, desc, first_dst):
        """Every destination byte from first_dst on, in transfer order, becomes old or new."""
        started = False
        for pairs in self._rows(desc):
            data = self._peek_row(desc, pairs)
            for (_, dst), value in zip(pairs, data):
                started = started or dst == first_dst
                if started:
                    self._either_byte(desc, dst, value)

    def _fetch(self, offset):
        words = []
        code = None
        for index in range(7):
            value, status = self.model.read(WINDOW_BASE + offset + 4 * index)
            if status == "uncorrectable":
                code = DMA_SPM_ERR
            words.append(value or 0)
        return Descriptor(words + [0]), code

    def _finish(self, offset, code):
        status_addr = WINDOW_BASE + offset + 0x1C
        self.model.write(status_addr, code)
        self.model.expect(status_addr)

    def run(self, channel, offset, window=None):
        """Walks the chain from offset as the channel does and records its start.

        window names an error or abort that the test provokes while later
        descriptors of the chain have started, as a dict: "at" is the chain
        position of the descriptor whose writes have all been issued and wait
        for their acknowledges, "started" the number of descriptors after it
        that have issued a write but not all of them, "prefetched" whether the
        one after those has been read ahead, and "abort" True for an abort.
        With "issued" False the abort comes while descriptor "at" still has
        writes to issue, and no later descriptor has started.
        An error comes from the memory ranges of the model and must fall on
        descriptor "at". The statuses follow the DMA specification: the
        descriptor at "at" gets its own code (OK after an abort once all its
        writes were issued, else ABORTED), every started one ABORTED, and a
        descriptor read ahead keeps its words. The final code is the failing
        descriptor's, or ABORTED, and CUR_DESC names the last descriptor that
        got a status.
        """
        self.model.directives.append("dma %d %05x" % (channel, offset))
        done_irq = False
        position = 0
        chain = []
        for _ in range(4096):
            desc, code = self._fetch(offset)
            if code is None:
                code = DMA_BAD_DESC if desc.bad() else None
            chain.append(offset)
            if window is not None and position == window["at"]:
                code = self._window(offset, desc, code, window)
                code, offset, irq = code
                done_irq = done_irq or irq
                break
            if code is None:
                code = self._transfer(desc)
            self._finish(offset, code)
            if code == DMA_OK and desc.irq:
                done_irq = True
            if code != DMA_OK or not desc.next & 1:
                break
            offset = desc.next & 0x7FFE0
            position += 1
        else:
            raise ModelError("descriptor chain does not end")
        self.status[channel] = (code, offset, done_irq)
        self.model.directives.append("dmadone %d %02x %05x %d" % (channel, code, offset, int(done_irq)))

    def _window(self, offset, desc, code, window):
        """Statuses in chain order for an error or abort while later descriptors
        have started: returns the channel's final code, CUR_DESC and DONE."""
        if code is not None:
            raise ModelError("the descriptor at the window failed before its transfer")
        if window.get("abort") and not window.get("issued", True):
            if window["started"]:
                raise ModelError("no descriptor starts before the current one has issued its writes")
            code = self._transfer(desc, exact=False)
            if code != DMA_OK:
                raise ModelError("an abort window needs a descriptor without errors")
            self._finish(offset, DMA_ABORTED)
            if window.get("prefetched") and not desc.next & 1:
                raise ModelError("no descriptor follows to be read ahead")
            return DMA_ABORTED, offset, False
        code = self._transfer(desc)
        if window.get("abort"):
            if code != DMA_OK:
                raise ModelError("an abort window needs a descriptor that completes")
        elif code == DMA_OK:
            raise ModelError("no error falls on the descriptor at the window")
        self._finish(offset, code)
        done_irq = code == DMA_OK and desc.irq
        last_code = code
        for _ in range(window["started"]):
            if not desc.next & 1:
                raise ModelError("the chain ends before its started descriptors")
            offset = desc.next & 0x7FFE0
            desc, fetch_code = self._fetch(offset)
            if fetch_code is not None or desc.bad():
                raise ModelError("a started descriptor must be good")
            self._transfer(desc, exact=False)
            last_code = DMA_STARTED_CODE
            self._finish(offset, last_code)
        # a descriptor read ahead with no write issued keeps its words, status included
        if window.get("prefetched") and not desc.next & 1:
            raise ModelError("no descriptor follows the started ones to be read ahead")
        final = DMA_ABORTED if window.get("abort") else code
        return final, offset, done_irq

    def window_marks(self, hold_lo, hold_hi, next_lo, next_hi, prefetched):
        """Tells the testbench which B to hold (the finishing descriptor's last
        burst), where the next descriptor writes and which descriptor must have
        been read before the window closes (a scratchpad offset)."""
        self.model.probe(WINDOW_BASE + prefetched)
        self.model.directives.append("dmawindow %08x %08x %08x %08x %08x" % (
            hold_lo, hold_hi, next_lo, next_hi, WINDOW_BASE + prefetched))

    def either_image(self):
        """Words with bytes that may hold the old or the new value, as
        (kind, address, old word, new word)."""
        lines = []
        words = sorted({addr & ~3 for addr in self.spm_either})
        for word in words:
            old, _ = self.model.read(word)
            new = old
            for byte in range(4):
                if word + byte in self.spm_either:
                    new = (new & ~(0xFF << 8 * byte)) | self.spm_either[word + byte] << 8 * byte
            lines.append("wordor %08x %08x %08x" % (word, old, new))
        words = sorted({addr & ~3 for addr in self.ext_either})
        for word in words:
            old = self.ext_word(word)
            new = old
            for byte in range(4):
                if word + byte in self.ext_either:
                    new = (new & ~(0xFF << 8 * byte)) | self.ext_either[word + byte] << 8 * byte
            lines.append("extor %08x %08x %08x" % (word, old, new))
        return lines

    def image(self):
        either = {addr & ~3 for addr in self.ext_either}
        lines = ["ext %08x %08x" % (addr, self.ext_word(addr))
                 for addr in sorted(self.ext_expected) if addr not in either]
        return lines + self.either_image()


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
    parser.add_argument("ops", nargs="*",
                        help="operation lists (Python, the model is bound to m), run in order in one namespace")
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
    dma = DmaModel(model)
    namespace = {"m": model, "dma": dma, "WINDOW_BASE": WINDOW_BASE}
    for path in args.ops:
        with open(path) as source:
            exec(compile(source.read(), path, "exec"), namespace)
    lines = model.image(either={addr & ~3 for addr in dma.spm_either}) + dma.image()
    text = "\n".join(lines) + "\n"
    if args.output:
        with open(args.output, "w") as out:
            out.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
