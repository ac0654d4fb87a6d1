#!/usr/bin/env python3
"""Vectors and result checks of the cold codec testbench (tb_cold)."""

import argparse
import os
import random
import sys

import lz4.block

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "tests", "cases"))

import cold_model  # noqa: E402
import page_gen  # noqa: E402

BLOCK = cold_model.BLOCK_BYTES
LANES = 4

# Rate targets for a page, 4 B per cycle to compress and 16 B per cycle to decompress
PAGE_CYCLES = LANES * BLOCK // 4
DECOMPRESS_PAGE_CYCLES = LANES * BLOCK // 16


def rand_bytes(rng, count):
    return bytes(rng.randrange(256) for _ in range(count))


def fit(data, rng):
    """Cut or pad with random bytes to one block."""
    data = bytes(data[:BLOCK])
    return data + rand_bytes(rng, BLOCK - len(data))


# Compressor blocks

LIT_BINS = (14, 15, 16, 254, 255, 256, 269, 270, 271)
MATCH_BINS = (4, 18, 19, 20, 33, 34, 273, 274, 275)


def sequence_lengths(stream):
    """Offsets, literal lengths and match lengths of an LZ4 block."""
    offsets, literals, matches = set(), set(), set()
    pos = 0
    while pos < len(stream):
        token = stream[pos]
        pos += 1
        length = token >> 4
        if length == 15:
            while True:
                value = stream[pos]
                pos += 1
                length += value
                if value != 255:
                    break
        literals.add(length)
        pos += length
        if pos >= len(stream):
            break
        offsets.add(stream[pos] | (stream[pos + 1] << 8))
        pos += 2
        length = (token & 15) + 4
        if token & 15 == 15:
            while True:
                value = stream[pos]
                pos += 1
                length += value
                if value != 255:
                    break
        matches.add(length)
    return offsets, literals, matches


def literal_length_block(rng, target):
    """Random bytes then zeros, sized so that the first literal run is exactly target."""
    for _ in range(20):
        for head in (target - 1, target, target - 2, target + 1):
            data = rand_bytes(rng, head) + bytes(BLOCK - head)
            if target in sequence_lengths(cold_model.compress(data))[1]:
                return data
    raise SystemExit(f"no block with a literal run of {target}")


def period_block(rng, period):
    """A random pattern repeated; drawn again until the model shows the offset."""
    for _ in range(50):
        pattern = rand_bytes(rng, period)
        prefix = rand_bytes(rng, period % 8)
        data = fit(prefix + pattern * (BLOCK // period + 1), rng)
        if period in sequence_lengths(cold_model.compress(data))[0]:
            return data
    raise SystemExit(f"no block with offset {period}")


def match_length_block(rng, target):
    """A source, a marker byte and a copy of the source. A hash collision inside the source
    can shorten the match, so the block is drawn again until the model shows the length."""
    for _ in range(50):
        source = rand_bytes(rng, min(target, 120)) + bytes(max(0, target - 120))
        data = source + b"\x55" + source
        data += bytes(BLOCK - len(data))
        if target in sequence_lengths(cold_model.compress(data))[2]:
            return data
    raise SystemExit(f"no block with a match of {target}")

def compressor_blocks(rng, page_count, page_seed):
    blocks = []
    blocks.append(("all literal", rand_bytes(rng, BLOCK)))
    blocks.append(("all literal", bytes(range(256)) * 4))
    blocks.append(("all zero", bytes(BLOCK)))
    blocks.append(("one byte set", bytes(1023) + b"\x01"))
    for period in range(1, 65):
        blocks.append((f"offset {period}", period_block(rng, period)))
    for distance in (100, 255, 256, 500, 700, 1000):
        source = rand_bytes(rng, 16 + rng.randrange(8))
        data = bytearray(rand_bytes(rng, BLOCK))
        data[4:4 + len(source)] = source
        data[4 + distance:4 + distance + len(source)] = source
        blocks.append((f"long offset {distance}", fit(data, rng)))
    words = [rand_bytes(rng, 4) for _ in range(8)]
    data = bytearray()
    while len(data) < BLOCK:
        data += rng.choice(words) + rand_bytes(rng, 1)
    blocks.append(("minimum matches", fit(data, rng)))
    data = bytearray(rand_bytes(rng, 8))
    while len(data) < BLOCK:
        data += data[-8:-4] + rand_bytes(rng, 1)
    blocks.append(("minimum matches, no literals", fit(data, rng)))
    for target in LIT_BINS:
        blocks.append((f"literal length {target}", literal_length_block(rng, target)))
    for target in MATCH_BINS:
        blocks.append((f"match length {target}", match_length_block(rng, target)))
    for target in (508, 511, 512, 513, 514, 520):
        best = None
        for keep in range(440, 530):
            data = rand_bytes(random.Random(keep), keep) + bytes(BLOCK - keep)
            length = len(cold_model.compress(data))
            if length == target:
                best = data
                break
        if best is not None:
            blocks.append((f"threshold {target}", best))
    while len(blocks) % LANES:
        blocks.append(("all literal", rand_bytes(rng, BLOCK)))
    for kind, page in page_gen.generate(page_count, page_seed):
        for index in range(4):
            blocks.append((f"page {kind}", page[index * BLOCK:(index + 1) * BLOCK]))
    while len(blocks) % LANES:
        blocks.append(("all literal", rand_bytes(rng, BLOCK)))
    return blocks


# Decompressor cases: (name, stored length, stored bytes, expected block or None)

def library_case(name, stream):
    if len(stream) > cold_model.STORED_MAX:
        return None
    return (name, len(stream), stream, lz4.block.decompress(stream, uncompressed_size=BLOCK))


def directed_streams(rng):
    cases = []
    for offset in range(1, 65):
        head = rand_bytes(rng, offset)
        stream = cold_model.encode([(head, BLOCK - offset - 5, offset)], rand_bytes(rng, 5))
        cases.append((f"offset {offset}", stream))
    for offset in (65, 100, 255, 256, 511, 700, 945):
        sequences = [
            (rand_bytes(rng, 20), offset - 20, 1),
            (rand_bytes(rng, 5), 60, offset),
            (b"", BLOCK - offset - 75, 1),
        ]
        cases.append((f"long offset {offset}", cold_model.encode(sequences, rand_bytes(rng, 10))))
    sequences = [(rand_bytes(rng, 8), 4, 8)]
    produced = 12
    for _ in range(150):
        sequences.append((b"", 4, rng.randrange(1, 9)))
        produced += 4
    sequences.append((b"", BLOCK - produced - 5, 3))
    cases.append(("minimum sequences", cold_model.encode(sequences, rand_bytes(rng, 5))))
    sequences = [(rand_bytes(rng, 16), 4, 16)]
    produced = 20
    for _ in range(110):
        sequences.append((rand_bytes(rng, 1), 4, rng.randrange(1, 17)))
        produced += 5
    sequences.append((b"", BLOCK - produced - 5, 2))
    cases.append(("one literal and a minimum match", cold_model.encode(sequences, rand_bytes(rng, 5))))
    for lit_len in (15, 16, 9):
        sequences = [(rand_bytes(rng, lit_len), 4, rng.randrange(1, lit_len + 1))]
        produced = lit_len + 4
        while produced + lit_len + 4 <= 480:
            sequences.append((rand_bytes(rng, lit_len), 4, rng.randrange(1, produced)))
            produced += lit_len + 4
        sequences.append((b"", BLOCK - produced - 5, 1))
        cases.append((f"runs of {lit_len} literals and a minimum match",
                      cold_model.encode(sequences, rand_bytes(rng, 5))))
    for offset_low, offset_high in ((1, 8), (9, 24), (1, 40)):
        sequences = []
        produced = 0
        while True:
            lit = rand_bytes(rng, rng.randrange(0, 10)) if produced else rand_bytes(rng, 40)
            match = rng.randrange(4, 30)
            if produced + len(lit) + match > BLOCK - 12:
                break
            offset = rng.randrange(offset_low, offset_high + 1)
            sequences.append((lit, match, min(offset, produced + len(lit))))
            produced += len(lit) + match
        cases.append((f"mixed offsets {offset_low}-{offset_high}",
                      cold_model.encode(sequences, rand_bytes(rng, BLOCK - produced))))
    for lit_len in (14, 15, 16, 254, 255, 269, 270, 271, 300):
        for match_len in (18, 19, 20, 33, 34, 273, 274, 275):
            offset = min(lit_len, rng.choice((1, 3, 8, 17, 200)))
            sequences = [(rand_bytes(rng, lit_len), match_len, offset)]
            fill = BLOCK - lit_len - match_len - 5
            sequences.append((b"", fill, rng.choice((1, 2, 5))))
            cases.append((f"lengths {lit_len} {match_len}",
                          cold_model.encode(sequences, rand_bytes(rng, 5))))
    for final in (5, 14, 15, 16, 254, 255, 256, 270):
        sequences = [(rand_bytes(rng, 10), BLOCK - 10 - final, 10)]
        cases.append((f"final literals {final}", cold_model.encode(sequences, rand_bytes(rng, final))))
    for length, final in ((4, 8), (7, 5)):
        sequences = [(rand_bytes(rng, 20), BLOCK - 32, 1), (b"", length, 3)]
        cases.append((f"last match at byte 1012, {length} long",
                      cold_model.encode(sequences, rand_bytes(rng, final))))
    return cases


def malformed_streams(rng):
    def one_match(literals, match_len, offset, final=5):
        return cold_model.encode([(rand_bytes(rng, literals), match_len, offset)], rand_bytes(rng, final))

    good = cold_model.encode([(rand_bytes(rng, 20), 100, 7), (rand_bytes(rng, 3), 880, 50)],
                             rand_bytes(rng, 21))
    expect = lz4.block.decompress(good, uncompressed_size=BLOCK)
    assert cold_model.decode(len(good), good) == (expect, False)
    cases = [
        ("offset zero", one_match(20, 999, 0)),
        ("offset before the block", one_match(20, 999, 21)),
        ("offset before the block, later sequence",
         cold_model.encode([(rand_bytes(rng, 20), 500, 3), (b"", 499, 600)], rand_bytes(rng, 5))),
        ("output past the block by literals",
         bytes([0xF0, 255, 255, 255, 255, 30]) + rand_bytes(rng, 40)),
        ("output past the block by a match", one_match(10, 1020, 1)),
        ("output past the block by final literals", one_match(10, 1010, 1)),
        ("output past the block in a match head",
         cold_model.encode([(rand_bytes(rng, 8), 1000, 1), (b"", 19, 1)], rand_bytes(rng, 5))),
        ("output short of the block", one_match(10, 900, 1)),
        ("stream ends after a match", one_match(10, 1014, 1, final=0)[:-1]),
        ("match and an empty final token", one_match(10, 1014, 3, final=0)),
        ("4 final literals", one_match(10, 1010, 3, final=4)),
        ("1 final literal", one_match(10, 1013, 3, final=1)),
        ("4 final literals, short last match",
         cold_model.encode([(rand_bytes(rng, 20), 990, 1), (b"", 10, 3)], rand_bytes(rng, 4))),
        ("last match at byte 1013",
         cold_model.encode([(rand_bytes(rng, 20), 993, 1), (b"", 4, 2)], rand_bytes(rng, 7))),
        ("last match at byte 1013, 6 long",
         cold_model.encode([(rand_bytes(rng, 20), 993, 1), (b"", 6, 5)], rand_bytes(rng, 5))),
        ("last match at byte 1014 after a literal",
         cold_model.encode([(rand_bytes(rng, 20), 993, 1), (b"x", 4, 2)], rand_bytes(rng, 6))),
        ("long literal length run", bytes([0xF0]) + bytes([255] * 300)),
        ("long match length run", bytes([0x1F, 7, 1, 0]) + bytes([255] * 200)),
        ("trailing bytes", good + b"\x00\x01"),
    ]
    for offset in (1025, 4097, 4100, 0x8000, 0xFFFF):
        cases.append((f"offset {offset}", one_match(20, 999, offset)))
    for cut in (1, 2, 5, 21, 22, 23, 24, 25, 26, len(good) - 1, len(good) - 5):
        cases.append((f"truncated at {cut}", good[:cut]))
    for index in range(24):
        cases.append((f"random bytes {index}", rand_bytes(rng, rng.randrange(1, 513))))
    out = [(name, len(stream), stream, None) for name, stream in cases]
    for length in (513, 700, 1000, 1023, 1025, 2047):
        out.append((f"length {length}", length, rand_bytes(rng, length), None))
    return out


def damaged_cases(rng, cases, count):
    """Library streams with bytes overwritten or cut: the model decides whether each decodes."""
    out = []
    streams = [case for case in cases if 16 <= case[1] <= cold_model.STORED_MAX]
    for index in range(count):
        name, length, stored, _ = rng.choice(streams)
        damaged = bytearray(stored)
        for _ in range(rng.randrange(1, 4)):
            damaged[rng.randrange(length)] = rng.randrange(256)
        if rng.random() < 0.3:
            damaged = damaged[:rng.randrange(1, length)]
        damaged = bytes(damaged)
        model, error = cold_model.decode(len(damaged), damaged)
        if not error:
            try:
                library = lz4.block.decompress(damaged, uncompressed_size=BLOCK)
            except lz4.block.LZ4BlockError:
                library = None
            if library is not None and library != model:
                raise SystemExit(f"model and library disagree on damaged {name}")
        out.append((f"damaged {index}, {name}", len(damaged), damaged, None if error else model))
    return out


def decompressor_cases(rng, blocks):
    cases = []
    for name, block in blocks:
        stream = lz4.block.compress(block, store_size=False)
        if not any(block):
            cases.append((f"{name}, zero", 0, b"", bytes(BLOCK)))
        if len(stream) <= cold_model.STORED_MAX:
            cases.append(library_case(f"{name}, library", stream))
        else:
            cases.append((f"{name}, raw", BLOCK, block, block))
        high = lz4.block.compress(block, store_size=False, mode="high_compression")
        if len(high) <= cold_model.STORED_MAX and high != stream:
            cases.append(library_case(f"{name}, library high", high))
    for name, stream in directed_streams(rng):
        assert len(stream) <= cold_model.STORED_MAX, name
        cases.append(library_case(name, stream))
    checked = []
    for case in cases:
        name, length, stored, expect = case
        model, error = cold_model.decode(length, stored)
        assert not error and model == expect, f"model and library disagree on {name}"
        checked.append(case)
    for name, length, stored, expect in malformed_streams(rng):
        model, error = cold_model.decode(length, stored)
        if not error:
            raise SystemExit(f"malformed case {name} decodes in the model")
        if length <= cold_model.STORED_MAX:
            try:
                library = lz4.block.decompress(stored, uncompressed_size=BLOCK)
                if len(library) == BLOCK:
                    # The library takes some streams the format forbids, offset zero among them
                    print(f"note: malformed case '{name}' decodes in the library")
            except lz4.block.LZ4BlockError:
                pass
        checked.append((name, length, stored, None))
    checked += damaged_cases(rng, checked, 48)
    rng.shuffle(checked)
    while len(checked) % LANES:
        checked.append(("zero pad", 0, b"", bytes(BLOCK)))
    return checked


def hex_word(data):
    return data[::-1].hex()


def write_vectors(out_dir, blocks, cases):
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "cmp_in.hex"), "w") as handle:
        for _, block in blocks:
            for line in range(16):
                handle.write(hex_word(block[64 * line:64 * (line + 1)]) + "\n")
    with open(os.path.join(out_dir, "cmp_names.txt"), "w") as handle:
        for name, _ in blocks:
            handle.write(name + "\n")
    word_total = 0
    with open(os.path.join(out_dir, "dec_in.hex"), "w") as words, \
            open(os.path.join(out_dir, "dec_exp.hex"), "w") as expected, \
            open(os.path.join(out_dir, "dec_meta.txt"), "w") as meta, \
            open(os.path.join(out_dir, "dec_names.txt"), "w") as names:
        for name, length, stored, expect in cases:
            count = (length + 63) // 64
            padded = stored + bytes(count * 64 - len(stored))
            for index in range(count):
                words.write(hex_word(padded[64 * index:64 * (index + 1)]) + "\n")
            block = expect if expect is not None else bytes(BLOCK)
            for line in range(16):
                expected.write(hex_word(block[64 * line:64 * (line + 1)]) + "\n")
            meta.write(f"{length} {count} {word_total} {0 if expect is not None else 1}\n")
            names.write(name + "\n")
            word_total += count
        if word_total == 0:
            words.write("0" * 128 + "\n")
    with open(os.path.join(out_dir, "counts.txt"), "w") as handle:
        handle.write(f"{len(blocks)} {len(cases)}\n")


def read_results(path):
    results = []
    with open(path) as handle:
        current = None
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "B":
                current = {
                    "block": int(fields[1]),
                    "len": int(fields[2]),
                    "raw": int(fields[3]),
                    "zero": int(fields[4]),
                    "words": [],
                    "early": [],
                }
                results.append(current)
            elif fields[0] == "W":
                current["words"].append(bytes.fromhex(fields[1])[::-1])
            elif fields[0] == "E":
                current["early"].append(bytes.fromhex(fields[1])[::-1])
            else:
                raise SystemExit(f"unparsed result line: {line.strip()}")
    return results


def read_blocks(out_dir):
    lines = open(os.path.join(out_dir, "cmp_in.hex")).read().split()
    names = open(os.path.join(out_dir, "cmp_names.txt")).read().splitlines()
    blocks = []
    for index, name in enumerate(names):
        data = b"".join(bytes.fromhex(word)[::-1] for word in lines[16 * index:16 * (index + 1)])
        blocks.append((name, data))
    return blocks


def check(out_dir, full_coverage):
    blocks = read_blocks(out_dir)
    results = read_results(os.path.join(out_dir, "cmp_out.txt"))
    if len(results) != len(blocks):
        print(f"FAIL: {len(results)} results for {len(blocks)} blocks")
        return 1
    failures = 0
    for result in results:
        name, block = blocks[result["block"]]
        length, raw, zero, words = cold_model.stored_image(block)
        problems = []
        if (result["len"], result["raw"], result["zero"]) != (length, int(raw), int(zero)):
            problems.append(f"len/raw/zero {result['len']}/{result['raw']}/{result['zero']}, "
                            f"model {length}/{int(raw)}/{int(zero)}")
        if result["words"] != words:
            problems.append("stored image differs from the model")
        if not result["raw"] and not result["zero"]:
            stream = b"".join(result["words"])[:result["len"]]
            try:
                decoded = lz4.block.decompress(stream, uncompressed_size=BLOCK)
                if decoded != block:
                    problems.append("library decodes a different block")
            except lz4.block.LZ4BlockError as error:
                problems.append(f"library cannot decode: {error}")
            faults = cold_model.check_format(stream)
            if faults:
                problems.append("format: " + ", ".join(faults))
            if any(b"".join(result["words"])[result["len"]:]):
                problems.append("padding is not zero")
        if result["raw"] and b"".join(result["words"]) != block:
            problems.append("raw image differs from the block")
        # Stream words sent before a raw block's lines must be full words of the stream
        early = result["early"]
        if early and not result["raw"]:
            problems.append(f"{len(early)} words sent before the image of a block that is not raw")
        stream = cold_model.compress(block)
        for index, word in enumerate(early):
            if index >= cold_model.STORED_MAX // 64 or word != stream[64 * index:64 * (index + 1)]:
                problems.append(f"stream word {index} sent before the raw lines differs from the model")
        if problems:
            failures += 1
            print(f"FAIL block {result['block']} ({name}): " + "; ".join(problems))
    offsets, literals, matches = set(), set(), set()
    for result in results:
        if not result["raw"] and not result["zero"]:
            seen = sequence_lengths(b"".join(result["words"])[:result["len"]])
            offsets |= seen[0]
            literals |= seen[1]
            matches |= seen[2]
    missing = [f"offset {value}" for value in range(1, 65) if value not in offsets]
    missing += [f"literal length {value}" for value in LIT_BINS if value not in literals]
    missing += [f"match length {value}" for value in MATCH_BINS if value not in matches]
    lengths = sorted(result["len"] for result in results)
    for label, hit in (("length 511 or 512", any(511 <= value <= 512 for value in lengths)),
                       ("length 513 or 514", any(513 <= value <= 514 for value in lengths))):
        if not hit:
            missing.append(label)
    if full_coverage and missing:
        failures += 1
        print("FAIL: compressor output lacks " + ", ".join(missing))
    print(f"cold check: {len(results)} blocks, {failures} failing")
    return 1 if failures else 0


def size(out_dir, limit):
    blocks = read_blocks(out_dir)
    results = read_results(os.path.join(out_dir, "cmp_out.txt"))
    if len(results) != len(blocks) or not results:
        print(f"FAIL: {len(results)} results for {len(blocks)} blocks")
        return 1
    design = sum(result["len"] for result in results)
    library = sum(len(lz4.block.compress(block, store_size=False)) for _, block in blocks)
    pages = [b"".join(block for _, block in blocks[index:index + LANES])
             for index in range(0, len(blocks), LANES)]
    whole = sum(len(lz4.block.compress(page, store_size=False)) for page in pages)
    ratio = design / library
    print(f"cold size: {len(blocks)} blocks of {len(pages)} generated pages")
    print(f"cold size: compressor total {design} B, lz4.block.compress total {library} B "
          f"on the same 1 KB blocks")
    print(f"cold size: ratio {ratio:.4f} (target at most {limit:.2f})")
    print(f"cold size: for information, lz4.block.compress on whole 4 KB pages totals {whole} B "
          f"(ratio {design / whole:.4f})")
    return 0 if ratio <= limit else 1


def rates(out_dir):
    """Rate figures from the full-rate passes of tb_cold."""
    meta = [line.split() for line in open(os.path.join(out_dir, "dec_meta.txt"))]
    names = open(os.path.join(out_dir, "dec_names.txt")).read().splitlines()
    blocks = open(os.path.join(out_dir, "cmp_names.txt")).read().splitlines()
    lane, group, page, run = {}, {}, {}, {}
    for line in open(os.path.join(out_dir, "rates.txt")):
        fields = line.split()
        if fields and fields[0] == "B" and len(fields) == 4:
            run[int(fields[1])] = (int(fields[2]), int(fields[3]))
            continue
        table = {"L": lane, "D": group, "C": page}.get(fields[0] if fields else None)
        if table is None or len(fields) != 3:
            raise SystemExit(f"unparsed rate line: {line.strip()}")
        table[int(fields[1])] = int(fields[2])
    generated = [index for index in page
                 if all(blocks[index * LANES + lane_id].startswith("page ") for lane_id in range(LANES))]
    if not generated:
        raise SystemExit("no generated pages in the compressor rates")
    cycles = [page[index] for index in generated]
    mean = sum(cycles) / len(cycles)
    print(f"cold rate: compression one page at a time, {len(cycles)} generated pages, start to last "
          f"done, mean {mean:.1f} cycles per page, max {max(cycles)}")

    # The rate of a back-to-back run is the spacing of the pages' first lines, the cycle in
    # which the last of the four lanes took its block's first line
    spacing = [run[index + 1][0] - run[index][0] for index in generated if index + 1 in run]
    if len(spacing) < 2:
        raise SystemExit("no back-to-back run of generated pages in the compressor rates")
    mean = sum(spacing) / len(spacing)
    failed = mean > PAGE_CYCLES
    print(f"cold rate: compression back to back, {len(spacing)} generated pages, mean {mean:.2f} "
          f"cycles per page ({4 * BLOCK / mean:.3f} B/cycle), max {max(spacing)}, target "
          f"{PAGE_CYCLES}{' FAILED' if failed else ''}")
    directed = [run[index + 1][0] - run[index][0] for index in run
                if index + 1 in run and index not in generated]
    if directed:
        print(f"cold rate: compression back to back, {len(directed)} directed pages, mean "
              f"{sum(directed) / len(directed):.2f} cycles per page, max {max(directed)}")

    def stream(index):
        return 1 <= int(meta[index][0]) <= cold_model.STORED_MAX and meta[index][3] == "0"

    full = [index for index in group if all(stream(index * LANES + lane_id) for lane_id in range(LANES))]
    if not full:
        raise SystemExit("no group of four LZ4 blocks in the decompressor rates")
    cycles = [group[index] for index in full]
    mean = sum(cycles) / len(cycles)

    # Every page must meet the rate, so the slowest group is checked, not the mean
    slow_page = max(cycles) > DECOMPRESS_PAGE_CYCLES
    failed = failed or slow_page
    print(f"cold rate: decompression, {len(cycles)} groups of four LZ4 blocks, mean {mean:.1f} cycles "
          f"per page ({4 * BLOCK / mean:.3f} B/cycle), max {max(cycles)} ({4 * BLOCK / max(cycles):.3f} B/cycle), "
          f"target {DECOMPRESS_PAGE_CYCLES}{' FAILED' if slow_page else ''}")
    slowest = max((lane[index], names[index]) for index in lane if stream(index))
    print(f"cold rate: slowest LZ4 lane {slowest[0]} cycles ({BLOCK / slowest[0]:.2f} B/cycle, {slowest[1]})")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("gen", "gen-size", "gen-fuzz", "check", "size", "rates"))
    parser.add_argument("--cases", type=int, default=2000)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pages", type=int, default=16)
    args = parser.parse_args()
    if args.command == "gen":
        rng = random.Random(args.seed)
        blocks = compressor_blocks(rng, args.pages, 100 + args.seed)
        write_vectors(args.out, blocks, decompressor_cases(rng, blocks))
        return 0
    if args.command == "gen-fuzz":
        rng = random.Random(args.seed)
        blocks = [(f"page {kind}", page[index * BLOCK:(index + 1) * BLOCK])
                  for kind, page in page_gen.generate(8, args.seed) for index in range(4)]
        streams = []
        for name, block in blocks:
            for mode in ("default", "high_compression"):
                stream = lz4.block.compress(block, store_size=False, mode=mode)
                if len(stream) <= cold_model.STORED_MAX:
                    streams.append((name, len(stream), stream, block))
        cases = damaged_cases(rng, streams, args.cases)
        while len(cases) % LANES:
            cases.append(("zero pad", 0, b"", bytes(BLOCK)))
        write_vectors(args.out, blocks[:4], cases)
        with open(os.path.join(args.out, "size.txt"), "w") as handle:
            handle.write("fuzz vectors\n")
        return 0
    if args.command == "gen-size":
        blocks = []
        for kind, page in page_gen.generate(args.pages, args.seed):
            for index in range(4):
                blocks.append((f"page {kind}", page[index * BLOCK:(index + 1) * BLOCK]))
        write_vectors(args.out, blocks, [])
        with open(os.path.join(args.out, "size.txt"), "w") as handle:
            handle.write("generated pages only\n")
        return 0
    if args.command == "check":
        return check(args.out, not os.path.exists(os.path.join(args.out, "size.txt")))
    if args.command == "rates":
        return rates(args.out)
    return size(args.out, 1.10)


if __name__ == "__main__":
    sys.exit(main())
