#!/usr/bin/env python3
"""Check a flushed DRAM image against the testbench's flat memory image."""

import argparse
import sys

import lz4.block

LINE = 64
PAGE_LINES = 64
CLASS_BYTES = [64 << c for c in range(7)]
ENCODING_SIZE = {0x01: 9, 0x02: 16, 0x03: 20, 0x04: 23, 0x05: 30}
SLOT_BYTES = [0, 16, 32, 64]


class Report:
    def __init__(self, limit):
        self.limit = limit
        self.problems = 0
        self.first = None
        self.not_run = []
        self.messages = []

    def fail(self, text):
        self.problems += 1
        if len(self.messages) < 1000:
            self.messages.append(text)
        if self.first is None:
            self.first = text
        if self.problems <= self.limit:
            print(f"  {text}", file=sys.stderr)


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def sext(value, bits):
    sign = 1 << (bits - 1)
    return (value & (sign - 1)) - (value & sign)


def words(line, size):
    return [int.from_bytes(line[i:i + size], "little") for i in range(0, LINE, size)]


# Line encoding
def deltas_fit(values, base, bits, width):
    mask = (1 << width) - 1
    for value in values[1:]:
        delta = (value - base) & mask
        if sext(delta, bits) & mask != delta:
            return False
    return True


def encode(line):
    w = words(line, 8)
    v = words(line, 4)
    if all(x == w[0] for x in w):
        return 0x01
    if deltas_fit(w, w[0], 8, 64):
        return 0x02
    if deltas_fit(v, v[0], 8, 32):
        return 0x03
    if deltas_fit(w, w[0], 16, 64):
        return 0x04
    if deltas_fit(w, w[0], 24, 64):
        return 0x05
    return None


def decode(slot):
    header = slot[0]
    body = slot[1:]
    if header == 0x01:
        word = body[0:8]
        return word * 8
    if header in (0x02, 0x04, 0x05):
        base = int.from_bytes(body[0:8], "little")
        step = {0x02: 1, 0x04: 2, 0x05: 3}[header]
        out = base.to_bytes(8, "little")
        for j in range(7):
            raw = int.from_bytes(body[8 + step * j:8 + step * (j + 1)], "little")
            out += ((base + sext(raw, 8 * step)) & (2**64 - 1)).to_bytes(8, "little")
        return out
    if header == 0x03:
        base = int.from_bytes(body[0:4], "little")
        out = base.to_bytes(4, "little")
        for j in range(15):
            out += ((base + sext(body[4 + j], 8)) & (2**32 - 1)).to_bytes(4, "little")
        return out
    return None


# Images
class Dram:
    def __init__(self, path):
        self.beats = {}
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                parts = text.split()
                if not parts:
                    continue
                if len(parts) != 2:
                    raise ValueError(f"{path}:{number}: cannot parse '{text.strip()}'")
                self.beats[int(parts[0], 16)] = int(parts[1], 16).to_bytes(LINE, "little")

    def read(self, addr, length, report, what, required=True):
        out = bytearray()
        missing = False
        for beat in range(addr & ~63, addr + length, LINE):
            data = self.beats.get(beat)
            if data is None:
                missing = True
                data = bytes(LINE)
            out += data
        if missing and required:
            report.fail(f"{what}: DRAM at {addr:#x} (+{length}) was never written")
        start = addr & 63
        return bytes(out[start:start + length])


class Model:
    def __init__(self, path):
        self.partitions = {}
        self.expectations = []
        self.usage_register = {}
        self.lines = {}
        self.unknown = {}
        self.layout = None
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                parts = text.split()
                if not parts:
                    continue
                if parts[0] == "layout" and len(parts) == 6:
                    self.layout = [int(x, 16) for x in parts[1:]]
                elif parts[0] == "partition" and len(parts) == 4:
                    self.partitions[int(parts[1])] = (int(parts[2], 16), int(parts[3], 16))
                elif parts[0] == "usage" and len(parts) == 4:
                    self.usage_register[int(parts[1])] = (int(parts[2]), int(parts[3]))
                elif parts[0] == "expect" and len(parts) == 7:
                    self.expectations.append((int(parts[1]), int(parts[2], 16), parts[3],
                                              int(parts[4]), int(parts[5]), int(parts[6])))
                elif parts[0] == "line" and len(parts) == 6:
                    key = (int(parts[1]), int(parts[2], 16), int(parts[3], 16))
                    self.lines[key] = int(parts[4], 16).to_bytes(LINE, "little")
                    self.unknown[key] = int(parts[5], 16)
                else:
                    raise ValueError(f"{path}:{number}: cannot parse '{text.strip()}'")
        if self.layout is None:
            raise ValueError(f"{path}: no layout line")

    def line(self, tenant, hpn, index):
        key = (tenant, hpn, index)
        return self.lines.get(key, bytes(LINE)), self.unknown.get(key, 0)


# Pages
class Checker:
    def __init__(self, dram, model, report):
        self.dram = dram
        self.model = model
        self.report = report
        map_base, rec_base, ctrl_base, data_base, data_limit = model.layout
        self.map_base = map_base << 12
        self.rec_base = rec_base << 12
        self.ctrl_base = ctrl_base << 12
        self.data_base = data_base << 12
        self.data_limit = data_limit << 12
        self.chunks = []
        self.lines_checked = 0
        self.pages = {"zero": 0, "hot": 0, "cold": 0}
        self.line_checks = True
        self.after_errors = False
        self.free_chunks = 0

    def chunk(self, addr, size, owner, what):
        if addr % size:
            self.report.fail(f"{what}: chunk {addr:#x} of {size} B is not aligned to its size")
        if addr < self.data_base or addr + size > self.data_limit:
            self.report.fail(f"{what}: chunk {addr:#x} of {size} B outside the data area")
        self.chunks.append((addr, size, owner, what))

    def compare(self, tenant, hpn, index, data, what):
        expected, unknown = self.model.line(tenant, hpn, index)
        self.lines_checked += 1
        for b in range(LINE):
            if not (unknown >> b) & 1 and data[b] != expected[b]:
                self.report.fail(f"{what} line {index}: byte {b} is {data[b]:02x}, "
                                 f"expected {expected[b]:02x}")
                return

    def line_unknown(self, tenant, hpn, index):
        return self.model.line(tenant, hpn, index)[1] != 0

    def page(self, tenant, hpn):
        what = f"tenant {tenant} page {hpn:#x}"
        addr = self.map_base + 32 * hpn
        raw = self.dram.read(addr, 32, self.report, f"{what} entry")
        entry = int.from_bytes(raw, "little")
        kind = field(entry, 0, 2)
        owner = field(entry, 2, 2)
        zero_map = field(entry, 8, 64)
        if kind == 0:
            self.pages["zero"] += 1
            if entry:
                self.report.fail(f"{what}: ZERO entry is not all zero ({entry:#066x})")
            if self.line_checks:
                for index in range(PAGE_LINES):
                    self.compare(tenant, hpn, index, bytes(LINE), what)
            return
        if kind == 3:
            self.report.fail(f"{what}: entry type 3")
            return
        if owner != tenant:
            self.report.fail(f"{what}: owner {owner}")
        if field(entry, 4, 4) or field(entry, 232, 24):
            self.report.fail(f"{what}: reserved entry bits set ({entry:#066x})")
        if kind == 1:
            self.pages["hot"] += 1
            self.hot_page(tenant, hpn, entry, zero_map, what)
        else:
            self.pages["cold"] += 1
            self.cold_page(tenant, hpn, entry, zero_map, what)

    def hot_page(self, tenant, hpn, entry, zero_map, what):
        pointer = field(entry, 72, 29)
        cclass = field(entry, 101, 3)
        slot = SLOT_BYTES[field(entry, 104, 2)]
        capacity = field(entry, 106, 4)
        count = field(entry, 110, 4)
        exceptions = [field(entry, 114 + 6 * k, 6) for k in range(8)]
        if cclass > 6:
            self.report.fail(f"{what}: chunk class {cclass}")
            return
        size = CLASS_BYTES[cclass]
        base = pointer * 64
        if capacity > 8 or count > capacity:
            self.report.fail(f"{what}: exception count {count} of capacity {capacity}")
            count = min(count, 8)
        if 64 * slot > size or capacity != min(8, (size - 64 * slot) // 64):
            self.report.fail(f"{what}: capacity {capacity} with {slot} B slots in {size} B, the "
                             f"layout rule gives {min(8, max(0, size - 64 * slot) // 64)}")
        if field(entry, 162, 70) or any(exceptions[count:]):
            self.report.fail(f"{what}: unused HOT layout bits set")
        held = exceptions[:count]
        if len(set(held)) != len(held):
            self.report.fail(f"{what}: one line holds two exceptions {held}")
        self.chunk(base, size, tenant, what)
        if not self.line_checks:
            return
        for index in range(PAGE_LINES):
            unknown = self.line_unknown(tenant, hpn, index)
            if (zero_map >> index) & 1:
                data = bytes(LINE)
            elif index in held:
                k = held.index(index)
                data = self.dram.read(base + 64 * slot + 64 * k, LINE, self.report, what,
                                      not unknown)
            elif slot == 64:
                data = self.dram.read(base + 64 * index, LINE, self.report, what, not unknown)
            elif slot == 0:
                if not unknown:
                    self.report.fail(f"{what} line {index}: S = 0 with no exception or zero bit")
                continue
            else:
                stored = self.dram.read(base + slot * index, slot, self.report, what, not unknown)
                data = decode(stored)
                if data is None:
                    if not unknown:
                        self.report.fail(f"{what} line {index}: slot header {stored[0]:#04x}")
                    continue
                header = encode(data)
                if not unknown:
                    if header != stored[0]:
                        self.report.fail(f"{what} line {index}: header {stored[0]:#04x} where the "
                                         f"encoder picks {header}")
                    elif any(stored[ENCODING_SIZE[header]:]):
                        self.report.fail(f"{what} line {index}: slot bytes after the encoding")
            if not unknown and not (zero_map >> index) & 1 and not any(data):
                self.report.fail(f"{what} line {index}: all-zero line stored with its zero bit clear")
            self.compare(tenant, hpn, index, data, what)

    def cold_page(self, tenant, hpn, entry, zero_map, what):
        for block in range(4):
            pointer = field(entry, 72 + 40 * block, 29)
            length = field(entry, 101 + 40 * block, 11)
            where = f"{what} block {block}"
            content = self.cold_block(tenant, pointer, length, where)
            if content is None:
                continue
            if length == 1024 and not any(content):
                self.report.fail(f"{where}: an all-zero block stored raw instead of length 0")
            for line in range(16):
                index = 16 * block + line
                data = content[64 * line:64 * line + 64]
                zero_bit = (zero_map >> index) & 1
                if zero_bit and any(data):
                    self.report.fail(f"{where} line {index}: zero bit set, the block holds data")
                elif not zero_bit and not any(data) and not self.line_unknown(tenant, hpn, index):
                    self.report.fail(f"{where} line {index}: all-zero line with its zero bit clear")
                self.compare(tenant, hpn, index, data, where)

    def cold_block(self, tenant, pointer, length, where):
        """The 1,024 bytes of a cold block, or None when it cannot or need not be decoded."""
        if length == 0:
            if pointer:
                self.report.fail(f"{where}: length 0 with chunk pointer {pointer:#x}")
            return None if not self.line_checks else bytes(1024)
        if length > 512 and length != 1024:
            self.report.fail(f"{where}: length {length}")
            return None
        size = next(s for s in CLASS_BYTES[:5] if s >= length)
        self.chunk(pointer * 64, size, tenant, where)
        if not self.line_checks:
            return None
        stored = self.dram.read(pointer * 64, length, self.report, where)
        if length == 1024:
            return stored
        try:
            content = lz4.block.decompress(stored, uncompressed_size=1024)
        except Exception as error:  # the library raises several types
            self.report.fail(f"{where}: LZ4 stream does not decode ({error})")
            return None
        if len(content) != 1024:
            self.report.fail(f"{where}: LZ4 stream decodes to {len(content)} B")
            return None
        return content

    def overlaps(self):
        ordered = sorted(self.chunks)
        for (addr, size, _, what), (next_addr, _, _, next_what) in zip(ordered, ordered[1:]):
            if next_addr < addr + size:
                self.report.fail(f"chunk {addr:#x} of {what} overlaps {next_addr:#x} of {next_what}")


# Layouts a test knows in advance
def check_expectations(dram, checker, report):
    for tenant, hpn, kind, slot, cclass, capacity in checker.model.expectations:
        what = f"tenant {tenant} page {hpn:#x}"
        entry = int.from_bytes(dram.read(checker.map_base + 32 * hpn, 32, report, what), "little")
        if kind == "zero":
            if entry:
                report.fail(f"{what}: expected a ZERO entry, found type {field(entry, 0, 2)}")
            continue
        if kind == "cold" or (kind == "hot" and slot < 0):
            wanted = 2 if kind == "cold" else 1
            if field(entry, 0, 2) != wanted:
                report.fail(f"{what}: expected a {kind.upper()} entry, found type "
                            f"{field(entry, 0, 2)}")
            continue
        found = (field(entry, 0, 2), SLOT_BYTES[field(entry, 104, 2)], field(entry, 101, 3),
                 field(entry, 106, 4))
        if found != (1, slot, cclass, capacity):
            report.fail(f"{what}: chooser should give HOT, S = {slot}, class {cclass}, capacity "
                        f"{capacity}; found type {found[0]}, S = {found[1]}, class {found[2]}, "
                        f"capacity {found[3]}")


# Allocator state
MAGIC = 0x41434D49
NUM_LISTS = 25
SHARED_LIST = 24
SHARED_OWNER = 0xFF


def list_of(index):
    """Class and owner of list L: 6 * tenant + class below 4 KB, and the shared 4 KB list."""
    if index == SHARED_LIST:
        return 6, SHARED_OWNER
    return index % 6, index // 6


def node_of(offset_units, cclass):
    return (1 << (6 - cclass)) - 1 + (offset_units >> cclass)


def check_allocator(dram, checker, report):
    block = dram.read(checker.ctrl_base, 5 * LINE, report, "control block")
    magic = int.from_bytes(block[0:4], "little")
    frontier = int.from_bytes(block[4:8], "little")
    free_bytes = int.from_bytes(block[8:16], "little")
    usage = [int.from_bytes(block[16 + 8 * t:24 + 8 * t], "little") for t in range(4)]
    charge = [int.from_bytes(block[264 + 8 * t:272 + 8 * t], "little") for t in range(4)]
    if magic != MAGIC:
        report.fail(f"control block: magic {magic:#010x}")
        return
    reserved = [i for i in list(range(48, 64)) + list(range(296, 5 * LINE)) if block[i]]
    if reserved:
        report.fail(f"control block: reserved bytes {reserved[:8]} set")
    frames = (checker.data_limit - checker.data_base) >> 12
    if frontier > frames:
        report.fail(f"control block: frontier {frontier} beyond the {frames} frames")
        frontier = frames
    carved_end = checker.data_base + (frontier << 12)

    # Used chunks must lie in carved frames
    for addr, size, _, what in checker.chunks:
        if addr + size > carved_end:
            report.fail(f"{what}: chunk {addr:#x} beyond the frontier frame {frontier}")

    # Walk every list from its head
    free_chunks = []
    for index in range(NUM_LISTS):
        head = int.from_bytes(block[64 + 8 * index:68 + 8 * index], "little")
        count = int.from_bytes(block[68 + 8 * index:72 + 8 * index], "little")
        cclass, owner = list_of(index)
        size = CLASS_BYTES[cclass]
        pointer = head
        previous = 0
        seen = set()
        walked = 0
        while pointer and walked <= count:
            what = f"list {index} node {walked} ({pointer * 64:#x})"
            if pointer in seen:
                report.fail(f"{what}: list loops")
                break
            seen.add(pointer)
            header = dram.read(pointer * 64, 16, report, f"{what} header")
            following = int.from_bytes(header[0:4], "little")
            back = int.from_bytes(header[4:8], "little")
            if back != previous:
                report.fail(f"{what}: prev {back:#x}, expected {previous:#x}")
            if header[8] != cclass or header[9] != owner or any(header[10:16]):
                report.fail(f"{what}: header class {header[8]} owner {header[9]:#x}, expected "
                            f"class {cclass} owner {owner:#x}")
            addr = pointer * 64
            if addr % size or addr < checker.data_base or addr + size > carved_end:
                report.fail(f"{what}: free chunk of {size} B misplaced")
            free_chunks.append((addr, size, owner, f"free list {index}"))
            previous = pointer
            pointer = following
            walked += 1
        if walked != count or pointer:
            report.fail(f"list {index}: count {count}, walked {walked} nodes")

    # Frame records: carved bit and one free bit per free chunk
    expected_bits = {}
    for addr, size, _, _ in free_chunks:
        frame = (addr - checker.data_base) >> 12
        offset = ((addr - checker.data_base) & 0xFFF) >> 6
        cclass = CLASS_BYTES.index(size)
        expected_bits.setdefault(frame, set()).add(node_of(offset, cclass))
    for frame in range(frontier):
        raw = dram.read(checker.rec_base + 16 * frame, 16, report, f"record of frame {frame}")
        record = int.from_bytes(raw, "little")
        if not (record >> 127) & 1:
            report.fail(f"record of frame {frame}: carved bit clear below the frontier")
        bits = {n for n in range(127) if (record >> n) & 1}
        wanted = expected_bits.get(frame, set())
        # A free whose record read failed lists its chunk without the chunk's bit
        if checker.after_errors and bits <= wanted:
            continue
        if bits != wanted:
            report.fail(f"record of frame {frame}: free nodes {sorted(bits)}, lists hold "
                        f"{sorted(wanted)}")

    # A free chunk whose buddy is free too should have merged with it, unless a header read failed
    for frame, bits in sorted(expected_bits.items() if not checker.after_errors else []):
        for node in range(63):
            if node * 2 + 2 in bits and node * 2 + 1 in bits:
                report.fail(f"frame {frame}: free buddies {2 * node + 1} and {2 * node + 2} "
                            f"not merged")

    # One tenant per split frame
    tenants = {}
    for addr, size, owner, _ in checker.chunks + free_chunks:
        if size < 4096:
            tenants.setdefault((addr - checker.data_base) >> 12, set()).add(owner)
    for frame, owners in sorted(tenants.items()):
        if len(owners) > 1:
            report.fail(f"frame {frame}: split frame serves tenants {sorted(owners)}")

    # Chunk bytes and charges (4 KB per frame with a chunk or an own free chunk of the tenant)
    held = [0] * 4
    frames_held = [set() for _ in range(4)]
    for addr, size, owner, _ in checker.chunks:
        held[owner] += size
        frames_held[owner].add((addr - checker.data_base) >> 12)
    for addr, size, owner, _ in free_chunks:
        if owner != SHARED_OWNER:
            frames_held[owner].add((addr - checker.data_base) >> 12)
    for tenant in range(4):
        if usage[tenant] != held[tenant]:
            report.fail(f"tenant {tenant}: chunk bytes {usage[tenant]} in the control block, "
                        f"chunks hold {held[tenant]}")
        frames_charge = 4096 * len(frames_held[tenant])
        if charge[tenant] != frames_charge:
            report.fail(f"tenant {tenant}: charge {charge[tenant]} in the control block, it holds "
                        f"{len(frames_held[tenant])} frames")
        # The registers were read at the end of the test, so only the final image has them
        register = checker.model.usage_register.get(tenant) if checker.line_checks else None
        if register is not None and register != (frames_charge, held[tenant]):
            report.fail(f"tenant {tenant}: USAGE and CHUNK_BYTES registers {register}, expected "
                        f"{(frames_charge, held[tenant])}")
    listed = sum(size for _, size, _, _ in free_chunks)
    if free_bytes != listed + ((frames - frontier) << 12):
        report.fail(f"control block: free bytes {free_bytes}, lists and frames beyond the "
                    f"frontier hold {listed + ((frames - frontier) << 12)}")
    # Every 64 B unit of a carved frame lies in a chunk that an entry holds or a list holds
    covered = {}
    for addr, size, _, _ in checker.chunks + free_chunks:
        if checker.data_base <= addr and addr + size <= carved_end:
            frame, offset = divmod(addr - checker.data_base, 4096)
            covered[frame] = covered.get(frame, 0) | ((1 << (size // 64)) - 1) << (offset // 64)
    full = (1 << 64) - 1
    for frame in range(frontier):
        mask = covered.get(frame, 0)
        unit = 0
        while mask != full and unit < 64:
            if (mask >> unit) & 1:
                unit += 1
                continue
            end = unit
            while end + 1 < 64 and not (mask >> (end + 1)) & 1:
                end += 1
            report.fail(f"frame {frame}: 64 B units {unit} to {end} are neither used nor on a list")
            unit = end + 1
    checker.chunks.extend(free_chunks)
    checker.free_chunks = len(free_chunks)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dram", required=True, help="DRAM image written by the testbench")
    parser.add_argument("--model", required=True, help="reference model image")
    parser.add_argument("--no-data", action="store_true",
                        help="check structure only, for images flushed with requests in flight")
    parser.add_argument("--after-errors", action="store_true",
                        help="allow the unmerged chunks that failed allocator reads leave")
    parser.add_argument("--limit", type=int, default=30, help="problems printed in detail")
    args = parser.parse_args()

    report = Report(args.limit)
    try:
        dram = Dram(args.dram)
        model = Model(args.model)
    except (OSError, ValueError) as error:
        print(f"check_image: FAIL cannot read the images ({error})")
        return 1

    checker = Checker(dram, model, report)
    checker.line_checks = not args.no_data
    checker.after_errors = args.after_errors
    for tenant, (first, limit) in sorted(model.partitions.items()):
        for hpn in range(first, limit):
            checker.page(tenant, hpn)
    check_expectations(dram, checker, report)
    check_allocator(dram, checker, report)
    checker.overlaps()

    summary = (f"{sum(checker.pages.values())} pages ({checker.pages['zero']} zero, "
               f"{checker.pages['hot']} hot, {checker.pages['cold']} cold), "
               f"{checker.lines_checked} lines, {len(checker.chunks)} chunks "
               f"({checker.free_chunks} free)")
    if report.not_run:
        print(f"check_image: FAIL {report.problems} problems in {summary}; "
              f"not run: {', '.join(report.not_run)}")
        return 1
    if report.problems:
        print(f"check_image: FAIL {report.problems} problems in {summary}; first: {report.first}")
        return 1
    print(f"check_image: PASS {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
