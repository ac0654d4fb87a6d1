#!/usr/bin/env python3
"""Cases for the DRAM image checker, built from the layout rules by hand."""

import os
import random
import tempfile
import unittest

import lz4.block

import check_image as ci

MAP_BASE = 0
DATA_BASE = 0x28001 << 12


def entry_hot(owner, zero_map, pointer, cclass, slot_code, capacity, exceptions):
    value = 1 | owner << 2 | zero_map << 8 | pointer << 72 | cclass << 101 | slot_code << 104
    value |= capacity << 106 | len(exceptions) << 110
    for k, line in enumerate(exceptions):
        value |= line << (114 + 6 * k)
    return value


def entry_cold(owner, zero_map, blocks):
    value = 2 | owner << 2 | zero_map << 8
    for b, (pointer, length) in enumerate(blocks):
        value |= pointer << (72 + 40 * b) | length << (101 + 40 * b)
    return value


class Image:
    def __init__(self):
        self.bytes = {}
        self.lines = {}
        self.cold0 = 0
        self.cold1 = 0
        self.cold0_size = 0
        self.expects = []

    def put(self, addr, data):
        for i, value in enumerate(data):
            self.bytes[addr + i] = value

    def bytes_of(self, addr, length):
        return bytes(self.bytes.get(addr + i, 0) for i in range(length))

    def entry(self, hpn, value):
        self.put(MAP_BASE + 32 * hpn, value.to_bytes(32, "little"))

    def write(self, folder):
        beats = {}
        for addr, value in self.bytes.items():
            beats.setdefault(addr & ~63, bytearray(64))[addr & 63] = value
        dram = os.path.join(folder, "dram.img")
        model = os.path.join(folder, "model.img")
        with open(dram, "w") as handle:
            for addr in sorted(beats):
                handle.write(f"{addr:09x} {int.from_bytes(beats[addr], 'little'):0128x}\n")
        with open(model, "w") as handle:
            handle.write("layout 0 20000 28000 28001 800000\n")
            handle.write("partition 0 100 104\n")
            for text in self.expects:
                handle.write(f"expect 0 {text}\n")
            for (hpn, line), data in sorted(self.lines.items()):
                handle.write(f"line 0 {hpn:06x} {line:02x} "
                             f"{int.from_bytes(data, 'little'):0128x} {0:016x}\n")
        return dram, model


# Blocks 2 and 3 of the cold page are all zero
COLD_ZERO_MAP = ((1 << 32) - 1) << 32


def rep8(word):
    return word.to_bytes(8, "little") * 8


def build(image):
    rng = random.Random(5)

    # Page 0x100 stays ZERO
    image.entry(0x100, 0)

    # Page 0x101: S = 16, REP8 and B8D1 lines, line 3 zero, line 9 an exception
    chunk = DATA_BASE
    zero_map = 1 << 3
    image.entry(0x101, entry_hot(0, zero_map, chunk // 64, 5, 1, 8, [9]))
    for line in range(64):
        if line == 3:
            continue
        if line == 9:
            data = bytes(rng.randrange(256) for _ in range(64))
            image.put(chunk + 64 * 16, data)
        elif line % 2:
            word = rng.getrandbits(64)
            data = rep8(word)
            image.put(chunk + 16 * line, bytes([1]) + word.to_bytes(8, "little") + bytes(7))
        else:
            base = 0x1000 + line
            data = b"".join((base + 8 * j).to_bytes(8, "little") for j in range(8))
            image.put(chunk + 16 * line,
                      bytes([2]) + base.to_bytes(8, "little") + bytes(8 * j for j in range(1, 8)))
        image.lines[(0x101, line)] = data

    # Page 0x102: COLD, block 0 compressed, block 1 raw, blocks 2 and 3 all zero
    block0 = b"".join(rep8(0x55 + (i // 4)) for i in range(16))
    stream = lz4.block.compress(block0, store_size=False)
    block1 = bytes(rng.randrange(256) for _ in range(1024))
    cold0 = DATA_BASE + 0x2000
    cold1 = DATA_BASE + 0x2400
    image.put(cold0, stream)
    image.put(cold1, block1)
    image.entry(0x102, entry_cold(0, COLD_ZERO_MAP, [(cold0 // 64, len(stream)),
                                                     (cold1 // 64, 1024), (0, 0), (0, 0)]))
    for line in range(16):
        image.lines[(0x102, line)] = block0[64 * line:64 * line + 64]
        image.lines[(0x102, 16 + line)] = block1[64 * line:64 * line + 64]

    image.cold0_size = next(size for size in ci.CLASS_BYTES if size >= len(stream))
    image.cold0 = cold0
    image.cold1 = cold1

    # Page 0x103: S = 64, raw lines
    raw = DATA_BASE + 0x3000
    image.entry(0x103, entry_hot(0, 0, raw // 64, 6, 3, 0, []))
    for line in range(64):
        data = bytes(rng.randrange(1, 256) for _ in range(64))
        image.put(raw + 64 * line, data)
        image.lines[(0x103, line)] = data


REC_BASE = 0x20000 << 12
CTRL_BASE = 0x28000 << 12


def free_halves(offset, size, level):
    """Buddies left free when a chunk of size at offset is carved out of a block of level bytes."""
    halves = []
    while size < level:
        buddy = offset ^ size
        halves.append((buddy, size))
        offset &= ~size
        size *= 2
    return halves


def allocator_state(image, used, frontier, shared_frames, halved_frames=()):
    """Lists, records and control block for tenant 0 holding the used chunks."""
    lists = {index: [] for index in range(25)}
    records = {frame: 1 << 127 for frame in range(frontier)}
    for frame in shared_frames:
        lists[24].append(DATA_BASE + (frame << 12))
    for frame in halved_frames:
        lists[5] += [DATA_BASE + (frame << 12), DATA_BASE + (frame << 12) + 2048]
    taken = set()
    for addr, size in used:
        taken.add(addr)
    for addr, size in used:
        frame_base = addr & ~0xFFF
        for buddy, half in free_halves(addr - frame_base, size, 4096):
            candidate = frame_base + buddy
            if any(candidate <= a < candidate + half for a in taken):
                continue
            if candidate not in [c for l in lists.values() for c in l]:
                lists[ci.CLASS_BYTES.index(half)].append(candidate)
    free = 0
    for index, chunks in lists.items():
        cclass, owner = ci.list_of(index)
        for position, addr in enumerate(chunks):
            following = chunks[position + 1] // 64 if position + 1 < len(chunks) else 0
            previous = chunks[position - 1] // 64 if position else 0
            image.put(addr, following.to_bytes(4, "little") + previous.to_bytes(4, "little")
                      + bytes([cclass, owner]) + bytes(6))
            frame = (addr - DATA_BASE) >> 12
            records[frame] |= 1 << ci.node_of(((addr - DATA_BASE) & 0xFFF) >> 6, cclass)
            free += ci.CLASS_BYTES[cclass]
    for frame, record in records.items():
        image.put(REC_BASE + 16 * frame, record.to_bytes(16, "little"))
    frames = (0x800000 - 0x28001)
    block = bytearray(5 * 64)
    block[0:4] = ci.MAGIC.to_bytes(4, "little")
    block[4:8] = frontier.to_bytes(4, "little")
    block[8:16] = (free + ((frames - frontier) << 12)).to_bytes(8, "little")
    block[16:24] = sum(size for _, size in used).to_bytes(8, "little")
    charged = {(addr - DATA_BASE) >> 12 for addr, _ in used}
    charged |= {(addr - DATA_BASE) >> 12 for index in range(24) for addr in lists[index]}
    block[264:272] = (4096 * len(charged)).to_bytes(8, "little")
    for index, chunks in lists.items():
        head = chunks[0] // 64 if chunks else 0
        block[64 + 8 * index:72 + 8 * index] = (head.to_bytes(4, "little")
                                                + len(chunks).to_bytes(4, "little"))
    image.put(CTRL_BASE, bytes(block))


def field_length(image, block):
    """Length field of a block of the cold page as built."""
    entry = int.from_bytes(image.bytes_of(MAP_BASE + 32 * 0x102, 32), "little")
    return ci.field(entry, 101 + 40 * block, 11)


def run(image, allocator=False, expectations=False):
    with tempfile.TemporaryDirectory() as folder:
        dram_path, model_path = image.write(folder)
        report = ci.Report(0)
        checker = ci.Checker(ci.Dram(dram_path), ci.Model(model_path), report)
        for hpn in range(0x100, 0x104):
            checker.page(0, hpn)
        if expectations:
            ci.check_expectations(checker.dram, checker, report)
        if allocator:
            ci.check_allocator(checker.dram, checker, report)
        checker.overlaps()
        return report, checker


class CheckImageCases(unittest.TestCase):
    def test_clean_image(self):
        image = Image()
        build(image)
        report, checker = run(image)
        self.assertEqual(report.problems, 0, report.first)
        self.assertEqual(checker.lines_checked, 256)
        self.assertEqual(checker.pages, {"zero": 1, "hot": 2, "cold": 1})

    def test_wrong_byte(self):
        image = Image()
        build(image)
        image.bytes[DATA_BASE + 0x3000 + 70] ^= 1
        report, _ = run(image)
        self.assertGreater(report.problems, 0)

    def test_overlap(self):
        image = Image()
        build(image)
        image.entry(0x103, entry_hot(0, 0, (DATA_BASE + 0x2000) // 64, 6, 3, 0, []))
        report, _ = run(image)
        self.assertTrue(any("overlaps" in text for text in report.messages))

    def test_header_not_first_choice(self):
        image = Image()
        build(image)
        word = 0x77
        chunk = DATA_BASE
        image.put(chunk + 16 * 1, bytes([2]) + word.to_bytes(8, "little") + bytes(7))
        image.lines[(0x101, 1)] = rep8(word)
        report, _ = run(image)
        self.assertIn("encoder picks", report.first or "")

    def test_bad_stream(self):
        image = Image()
        build(image)
        image.put(DATA_BASE + 0x2000, bytes([0xff]) * 8)
        report, _ = run(image)
        self.assertGreater(report.problems, 0)

    def test_cold_stream_short(self):
        image = Image()
        build(image)
        short = lz4.block.compress(bytes(range(250)) * 4, store_size=False)
        image.put(image.cold0, short)
        image.entry(0x102, entry_cold(0, COLD_ZERO_MAP, [(image.cold0 // 64, len(short)),
                                                         (image.cold1 // 64, 1024), (0, 0),
                                                         (0, 0)]))
        report, _ = run(image)
        self.assertTrue(any("decodes to 1000 B" in text for text in report.messages),
                        report.messages)

    def test_cold_stream_trailing_byte(self):
        image = Image()
        build(image)
        length = field_length(image, 0) + 1
        image.entry(0x102, entry_cold(0, COLD_ZERO_MAP, [(image.cold0 // 64, length),
                                                         (image.cold1 // 64, 1024), (0, 0),
                                                         (0, 0)]))
        report, _ = run(image)
        self.assertTrue(any("does not decode" in text for text in report.messages),
                        report.messages)

    def test_cold_length_out_of_range(self):
        image = Image()
        build(image)
        image.entry(0x102, entry_cold(0, COLD_ZERO_MAP, [(image.cold0 // 64, 600),
                                                         (image.cold1 // 64, 1024), (0, 0),
                                                         (0, 0)]))
        report, _ = run(image)
        self.assertTrue(any("length 600" in text for text in report.messages), report.messages)

    def test_cold_zero_bits_missing(self):
        image = Image()
        build(image)
        stream_length = field_length(image, 0)
        image.entry(0x102, entry_cold(0, 0, [(image.cold0 // 64, stream_length),
                                             (image.cold1 // 64, 1024), (0, 0), (0, 0)]))
        report, _ = run(image)
        self.assertTrue(any("zero bit clear" in text for text in report.messages),
                        report.messages)

    def test_cold_zero_bit_over_data(self):
        image = Image()
        build(image)
        stream_length = field_length(image, 0)
        image.entry(0x102, entry_cold(0, COLD_ZERO_MAP | 1 << 17,
                                      [(image.cold0 // 64, stream_length),
                                       (image.cold1 // 64, 1024), (0, 0), (0, 0)]))
        report, _ = run(image)
        self.assertTrue(any("zero bit set" in text for text in report.messages), report.messages)

    def test_cold_empty_block_with_pointer(self):
        image = Image()
        build(image)
        stream_length = field_length(image, 0)
        image.entry(0x102, entry_cold(0, COLD_ZERO_MAP, [(image.cold0 // 64, stream_length),
                                                         (image.cold1 // 64, 1024),
                                                         ((DATA_BASE + 0x2800) // 64, 0), (0, 0)]))
        report, _ = run(image)
        self.assertTrue(any("length 0 with chunk pointer" in text for text in report.messages),
                        report.messages)

    def test_cold_zero_block_stored_raw(self):
        image = Image()
        build(image)
        stream_length = field_length(image, 0)
        spare = DATA_BASE + 0x2800
        image.put(spare, bytes(1024))
        image.entry(0x102, entry_cold(0, COLD_ZERO_MAP, [(image.cold0 // 64, stream_length),
                                                         (image.cold1 // 64, 1024),
                                                         (spare // 64, 1024), (0, 0)]))
        report, _ = run(image)
        self.assertTrue(any("stored raw" in text for text in report.messages), report.messages)

    def test_cold_chunk_overlaps_hot(self):
        image = Image()
        build(image)
        stream_length = field_length(image, 0)
        inside_hot = DATA_BASE + 0x3400
        image.put(inside_hot, image.bytes_of(image.cold0, stream_length))
        image.entry(0x102, entry_cold(0, COLD_ZERO_MAP, [(inside_hot // 64, stream_length),
                                                         (image.cold1 // 64, 1024), (0, 0),
                                                         (0, 0)]))
        report, _ = run(image)
        self.assertTrue(any("overlaps" in text for text in report.messages), report.messages)

    def test_expected_types(self):
        image = Image()
        build(image)
        image.expects = ["102 cold 0 0 0", "101 hot -1 -1 -1"]
        report, _ = run(image, expectations=True)
        self.assertEqual(report.problems, 0, report.messages)
        image.expects = ["101 cold 0 0 0", "102 hot -1 -1 -1"]
        report, _ = run(image, expectations=True)
        self.assertEqual(report.problems, 2, report.messages)

    def test_zero_entry_with_bits(self):
        image = Image()
        build(image)
        image.entry(0x100, 1 << 20)
        report, _ = run(image)
        self.assertIn("ZERO entry", report.first or "")


class AllocatorCases(unittest.TestCase):
    def setUp(self):
        self.image = Image()
        build(self.image)
        self.used = [(DATA_BASE, 2048), (self.image.cold0, self.image.cold0_size),
                     (self.image.cold1, 1024), (DATA_BASE + 0x3000, 4096)]

    def test_consistent(self):
        allocator_state(self.image, self.used, 4, [1])
        report, checker = run(self.image, True)
        self.assertEqual(report.problems, 0, report.messages)
        self.assertGreater(checker.free_chunks, 3)

    def test_record_bit_missing(self):
        allocator_state(self.image, self.used, 4, [1])
        self.image.put(REC_BASE + 16 * 1, (1 << 127).to_bytes(16, "little"))
        report, _ = run(self.image, True)
        self.assertTrue(any("record of frame 1" in text for text in report.messages))

    def test_usage_wrong(self):
        allocator_state(self.image, self.used[:-1], 4, [1])
        report, _ = run(self.image, True)
        self.assertTrue(any("chunk bytes" in text for text in report.messages))

    def test_free_chunk_in_use(self):
        allocator_state(self.image, self.used, 4, [1, 3])
        report, _ = run(self.image, True)
        self.assertTrue(any("overlaps" in text for text in report.messages))

    def test_unmerged_buddies(self):
        allocator_state(self.image, self.used, 4, [], [1])
        report, _ = run(self.image, True)
        self.assertTrue(any("not merged" in text for text in report.messages), report.messages)

    def test_leak(self):
        allocator_state(self.image, self.used, 5, [1])
        report, _ = run(self.image, True)
        self.assertTrue(any("neither used nor on a list" in text for text in report.messages))

    def test_chunk_on_no_list(self):
        # Page 0x101's 2 KB chunk is still counted while its entry reads ZERO
        allocator_state(self.image, self.used, 4, [1])
        self.image.entry(0x101, 0)
        for line in range(64):
            self.image.lines.pop((0x101, line), None)
        report, _ = run(self.image, True)
        self.assertIn("frame 0: 64 B units 0 to 31 are neither used nor on a list",
                      report.messages)
        self.assertTrue(any("chunk bytes" in text for text in report.messages), report.messages)


if __name__ == "__main__":
    unittest.main()
