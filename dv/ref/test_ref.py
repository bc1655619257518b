#!/usr/bin/env python3
"""Self-test of the reference checker against pages built from the storage format."""
import copy
import os
import random
import sys
import tempfile
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rga_campaign  # noqa: E402
import rga_check  # noqa: E402
import rga_dump  # noqa: E402
import rga_format as fmt  # noqa: E402
import rga_lz4  # noqa: E402
from rga_mode import DEFAULT_CSR, choose_mode  # noqa: E402
from rga_writer import StoreWriter, deflate  # noqa: E402

SEED = 20261220
WORDS = (
    "the of and to in is was that for on with as by at from this are be or have an which not but had "
    "his they were her all she there would their we him been has when who will more no if out so said "
    "what up its about into than them can only other new some could time these two may then do first any"
).split()

failures = []
checks = 0


def expect(condition, text):
    global checks
    checks += 1
    if not condition:
        failures.append(text)
        print("FAIL: " + text)


# Page contents
def text_page(rng, size=fmt.PAGE_BYTES):
    out = bytearray()
    while len(out) < size:
        out += rng.choice(WORDS).encode() + rng.choice([b" ", b" ", b", ", b". "])
    return bytes(out[:size])


def random_page(rng, size=fmt.PAGE_BYTES):
    return bytes(rng.randrange(256) for _ in range(size))


def quarters_page(rng):
    """Each quarter repeats its own short pattern, so the 1K stream wins."""
    out = bytearray()
    for _ in range(4):
        pattern = random_page(rng, rng.choice([48, 96, 200]))
        out += (pattern * (fmt.CHUNK_1K_BYTES // len(pattern) + 1))[: fmt.CHUNK_1K_BYTES]
    return bytes(out)


def short_match_page(rng):
    """Many four-byte matches in a row, which the shaping rule must break up."""
    words = [random_page(rng, 4) for _ in range(64)]
    return (b"".join(words) + b"".join(rng.choice(words) for _ in range(960)))[: fmt.PAGE_BYTES]


def repeated_page(rng, quarter=None):
    """Four copies of one quarter, so the 4K stream wins."""
    quarter = random_page(rng, 700) + bytes(324) if quarter is None else quarter
    return quarter * 4


def crc_push_page(rng):
    """An LZ4-4K page whose four CRCs need one more codeword than the block."""
    for prefix in range(200, 1000, 7):
        page = repeated_page(rng, random_page(rng, prefix) + bytes(fmt.CHUNK_1K_BYTES - prefix))
        size = len(rga_lz4.encode(page))
        if fmt.codewords(size + 16) > fmt.codewords(size):
            return page
    raise RuntimeError("no page found")


# Unit checks of the format
def test_format():
    expect(fmt.crc(b"123456789") == 0xE3069283, "CRC-32C check value")
    expect(fmt.crc(b"") == 0, "CRC-32C of an empty segment is zero")
    expect([b - a for a, b in fmt.segment_ranges(5, 2)] == [2, 2, 1, 0], "5-byte chunk in four segments")
    expect(len(fmt.expand_chunk(b"abcde", 2)) == 21, "5-byte chunk expands to 21 bytes")
    for expanded, count, data, ecc, cls in ((21, 1, 1, 1, 2), (320, 5, 4, 1, 5), (321, 6, 5, 2, 7),
                                            (1216, 19, 16, 4, 20), (4032, 63, 51, 13, 64),
                                            (4112, 65, 52, 13, 65), (4160, 65, 52, 13, 65)):
        m = fmt.codewords(expanded)
        expect((m, fmt.data_stripes(m), fmt.ecc_stripes(m), fmt.slab_class(m)) == (count, data, ecc, cls),
               "stripe-count example E = %d" % expanded)
    for m in range(1, 66):
        expect(((4 * m + 4) * 205) % 65536 >> 10 == fmt.data_stripes(m), "reciprocal D for m_p = %d" % m)
        expect(((m + 4) * 205) % 65536 >> 10 == fmt.ecc_stripes(m), "reciprocal C for m_p = %d" % m)
    expect(fmt.check_bytes(bytes(64)) == bytes(16), "check bytes of a zero message")
    codeword = bytearray(bytes(range(64)) + fmt.check_bytes(bytes(range(64))))
    for position in range(0, 80, 10):
        codeword[position] ^= 0xA5
    decoded = fmt._CODEC.decode(bytes(codeword))[0]
    expect(bytes(decoded) == bytes(range(64)), "eight symbol errors are corrected blind")
    erased = bytearray(bytes(range(64)) + fmt.check_bytes(bytes(range(64))))
    for position in range(16):
        erased[position] = 0
    decoded = fmt._CODEC.decode(bytes(erased), erase_pos=list(range(16)))[0]
    expect(bytes(decoded) == bytes(range(64)), "sixteen erasures are corrected")
    entry = {"mode": 3, "seg_log2": 1, "poison": 0, "sub": 5, "start_stripe": 0x12345678, "slab_class": 33,
             "chunk_len0": 1, "chunk_len1": 1024, "chunk_len2": 8191, "chunk_len3": 77}
    raw = fmt.pack_entry(entry)
    expect(raw[0] & 7 == 3 and (raw[0] >> 3) & 3 == 1, "map entry byte 0 holds mode and seg_log2")
    expect(int.from_bytes(raw, "little") >> 9 & 0xFFFFFFFF == 0x12345678, "start stripe at bits 40:9")
    back = fmt.unpack_entry(raw)
    expect(all(back[name] == value for name, value in entry.items()), "map entry round trip")
    expect(fmt.map_location(13, 2) == (1, 1, 16), "page 13 entry in sub 1 stripe 1 bytes 16..31")


def test_mode_rule():
    csr = dict(DEFAULT_CSR)
    expect(choose_mode(True, 10, [1] * 4, 0, [0] * 4, csr) == fmt.MODE_ZERO, "zero page")
    expect(choose_mode(False, 1000, [325] * 4, 0, [0] * 4, csr) == fmt.MODE_LZ4_4K, "1300 vs 1000 is 4K")
    expect(choose_mode(False, 1000, [312] * 4, 0, [0] * 4, csr) == fmt.MODE_LZ4_1K, "1248 vs 1000 is 1K")
    expect(choose_mode(False, 800, [250] * 4, 0, [0] * 4, csr) == fmt.MODE_LZ4_4K, "ratio exactly 1.25 is 4K")
    expect(choose_mode(False, 4017, [1300] * 4, 0, [0] * 4, csr) == fmt.MODE_RAW, "E 4033 is raw")
    expect(choose_mode(False, 4016, [1300] * 4, 0, [0] * 4, csr) == fmt.MODE_LZ4_4K, "E 4032 is class 64")
    expect(choose_mode(False, 1000, [325] * 4, 250, [0] * 4, csr) == fmt.MODE_LZ4_4K, "Deflate disabled")
    csr["deflate_enable"] = 1
    expect(choose_mode(False, 1000, [325] * 4, 250, [0] * 4, csr) == fmt.MODE_DEFL_4K, "Z = L/4 takes Deflate")
    expect(choose_mode(False, 1000, [325] * 4, 251, [0] * 4, csr) == fmt.MODE_LZ4_4K, "Z > L/4 keeps LZ4")
    expect(choose_mode(False, 1000, [300] * 4, 999, [75] * 4, csr) == fmt.MODE_DEFL_1K, "Deflate-1K")
    csr["deflate_enable"] = 0
    csr["seg_log2"] = 0
    expect(choose_mode(False, 4096, [1000, 1000, 1000, 1017], 0, [0] * 4, csr) == fmt.MODE_RAW,
           "1K candidate of E 4033 is raw")
    expect(choose_mode(False, 4096, [1000, 1000, 1000, 1016], 0, [0] * 4, csr) == fmt.MODE_LZ4_1K,
           "1K candidate of E 4032 stays")


def test_cycle_model():
    model = rga_lz4.CycleModel()
    expect([model.advance(n) for n in (40, 8, 8, 8)] == [2, 2, 2, 2], "cycle model: 40, 8, 8, 8")
    model = rga_lz4.CycleModel()
    expect([model.advance(n) for n in (4,) * 6] == [1, 1, 1, 1, 2, 2], "four sequences per cycle")
    model = rga_lz4.CycleModel()
    expect([model.advance(n) for n in (31, 1, 1)] == [1, 1, 2], "32 bytes per cycle")
    model = rga_lz4.CycleModel()
    expect([model.advance(n) for n in (40, 4, 4, 30)] == [2, 2, 2, 3], "worked example 40, 4, 4, 30")

    # Shaping decisions of the worked example: a run of 4-byte matches
    model = rga_lz4.CycleModel()
    pending = 0
    decisions = []
    for _ in range(45):
        if model.allows(pending + 4):
            model.advance(pending + 4)
            pending = 0
            decisions.append("match")
        else:
            pending += 4
            decisions.append("literals")
    expected = ["match"] * 36 + ["literals"] * 4 + ["match"] * 4 + ["literals"]
    expect(decisions == expected, "shaping decisions of the worked example")

    # The byte-by-byte form of the model, against our sequence-at-a-time one
    def cycle_of_each_byte(sizes):
        cycles, seq, offset, cycle = [], 0, 0, 0
        while seq < len(sizes):
            cycle += 1
            room, used = 32, 0
            while room and used < 4 and seq < len(sizes):
                take = min(room, sizes[seq] - offset)
                cycles += [cycle] * take
                room, offset, used = room - take, offset + take, used + 1
                if offset == sizes[seq]:
                    seq, offset = seq + 1, 0
        return cycles

    rng = random.Random(SEED + 2)
    for _ in range(200):
        sizes = [rng.choice([4, 5, 8, 13, 31, 32, 33, 64, 258]) for _ in range(rng.randrange(1, 40))]
        model = rga_lz4.CycleModel()
        ends = [model.advance(size) for size in sizes]
        per_byte = cycle_of_each_byte(sizes)
        positions = [sum(sizes[: k + 1]) - 1 for k in range(len(sizes))]
        if ends != [per_byte[p] for p in positions]:
            expect(False, "cycle model differs from the byte-by-byte form for %s" % sizes)
            break
    else:
        expect(True, "cycle model agrees with the byte-by-byte form")


def build_store(rng):
    writer = StoreWriter(subchannels=2, host_pages=64)
    modes = {}
    modes[0] = writer.store(0, bytes(fmt.PAGE_BYTES))
    modes[1] = writer.store(1, random_page(rng))
    modes[2] = writer.store(2, text_page(rng))
    modes[3] = writer.store(3, quarters_page(rng))
    modes[8] = writer.store(8, repeated_page(rng))
    modes[4] = writer.store(4, short_match_page(rng))
    modes[5] = writer.store(5, crc_push_page(rng))
    for seg_log2, page in ((0, 6), (1, 7)):
        writer.csr["seg_log2"] = seg_log2
        modes[page] = writer.store(page, quarters_page(rng))
    writer.csr["seg_log2"] = 2
    modes[9] = writer.store(9, text_page(rng), poison_lines=(0, 17, 63))
    modes[10] = writer.store(10, quarters_page(rng), poison_page=True)
    writer.csr.update(deflate_enable=1, phi=0xFF, mu_huff=0x0200)
    modes[12] = writer.store(12, text_page(rng))
    writer.csr["mu_blk"] = 0x0100
    modes[13] = writer.store(13, repeated_page(rng, text_page(rng, fmt.CHUNK_1K_BYTES)))
    writer.csr.update(deflate_enable=0, phi=0x40, mu_huff=0x0100, mu_blk=0x0140)
    modes[40] = writer.store(40, text_page(rng), sub=1)
    return writer.finish(), modes


def errors_of(dump, **options):
    report = rga_check.Report(limit=0)
    rga_check.check(dump, report=report, **options)
    return report


def rewrite_slab(dump, page, edit):
    """Applies edit(expanded) to a page's slab and recomputes its check bytes."""
    entries = rga_check.map_entries(dump, rga_check.Report(limit=0))
    entry = entries[page]
    lengths = entry["chunk_len"][: fmt.chunk_count(entry["mode"])]
    count = fmt.codewords(fmt.expanded_length(lengths, entry["seg_log2"]))
    keys = [(entry["sub"], entry["start_stripe"] + k) for k in range(entry["slab_class"])]
    data_count = fmt.data_stripes(count)
    expanded = bytearray(b"".join(dump.stripes[key] for key in keys[:data_count])[: 64 * count])
    edit(expanded)
    ecc = b"".join(fmt.check_bytes(expanded[64 * j : 64 * j + 64]) for j in range(count))
    region = bytes(expanded).ljust(80 * data_count, b"\0") + ecc.ljust(80 * (len(keys) - data_count), b"\0")
    for index, key in enumerate(keys):
        dump.stripes[key] = region[80 * index : 80 * index + 80]


def rewrite_entry(dump, page, **fields):
    sub, stripe, offset = fmt.map_location(page, dump.subchannels)
    body = bytearray(dump.stripes[(sub, stripe)][:64])
    entry = fmt.unpack_entry(body[offset : offset + 16])
    entry.update(fields)
    body[offset : offset + 16] = fmt.pack_entry({name: entry[name] for name, _, _ in fmt.ENTRY_FIELDS})
    dump.stripes[(sub, stripe)] = fmt.inline_stripe(bytes(body))


def rejected(name, dump, keyword, **options):
    report = errors_of(dump, **options)
    hit = [text for text in report.errors if keyword in text]
    expect(bool(hit), "%s: checker should report '%s', got %s" % (name, keyword, report.errors[:3]))
    if hit:
        print("rejected %-28s %s" % (name, hit[0]))


def test_checker(dump, modes):
    names = sorted({fmt.MODE_NAMES[mode] for mode in modes.values()})
    print("stored modes: " + ", ".join(names))
    expect(len(names) == 6, "the stored pages cover all six modes")
    report = errors_of(dump, error_free=True, require_modes=True)
    expect(not report.errors, "clean store accepted (%s)" % report.errors[:3])
    print("accepted: " + ", ".join("%s %d" % item for item in sorted(report.stats.items())))

    # Dump text round trip
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "store.dump")
        with open(path, "w", encoding="ascii") as handle:
            handle.write("C subchannels %d\nC host_pages %d\n" % (dump.subchannels, dump.host_pages))
            for (sub, stripe), data in sorted(dump.stripes.items()):
                handle.write(rga_dump.format_stripe(sub, stripe, data) + "\n")
            for record in dump.mode_records:
                handle.write(rga_dump.format_mode(record) + "\n")
            for (page, line), (poisoned, data) in sorted(dump.expected.items()):
                handle.write(rga_dump.format_line(page, line, poisoned, data) + "\n")
        reread = rga_dump.read([path])
    expect(reread.stripes == dump.stripes and reread.expected == dump.expected, "dump text round trip")
    expect(not errors_of(reread).errors, "re-read dump accepted")

    entries = rga_check.map_entries(dump, rga_check.Report(limit=0))
    lz4_page = next(page for page, mode in modes.items() if mode == fmt.MODE_LZ4_4K)
    raw_page = 1

    case = copy.deepcopy(dump)
    key = (entries[lz4_page]["sub"], entries[lz4_page]["start_stripe"])
    case.stripes[key] = bytes([case.stripes[key][0] ^ 0x01]) + case.stripes[key][1:]
    rejected("flipped data byte", case, "CRC")
    rejected("flipped data byte (RS)", case, "check bytes differ")

    case = copy.deepcopy(dump)
    entry = entries[raw_page]
    key = (entry["sub"], entry["start_stripe"] + entry["slab_class"] - 1)
    case.stripes[key] = case.stripes[key][:5] + bytes([case.stripes[key][5] ^ 0x80]) + case.stripes[key][6:]
    rejected("flipped check byte", case, "check bytes differ")

    case = copy.deepcopy(dump)
    rewrite_entry(case, lz4_page, slab_class=entries[lz4_page]["slab_class"] + 1)
    rejected("wrong class", case, "the formula gives")

    case = copy.deepcopy(dump)
    sub, stripe, _ = fmt.map_location(8, 2)
    case.stripes[(sub, stripe)] = case.stripes[(sub, stripe)][:79] + b"\x5a"
    rejected("map-table check byte", case, "inline check bytes")

    case = copy.deepcopy(dump)
    del case.stripes[fmt.map_location(60, 2)[:2]]
    rejected("missing map-table stripe", case, "never written")

    case = copy.deepcopy(dump)
    record = next(r for r in case.mode_records if r.mode == fmt.MODE_LZ4_4K)
    record.mode = fmt.MODE_LZ4_1K
    rejected("mode against the rule", case, "the mode rule gives")

    case = copy.deepcopy(dump)
    poisoned, data = case.expected[(2, 5)]
    case.expected[(2, 5)] = (poisoned, bytes([data[0] ^ 1]) + data[1:])
    rejected("page model differs", case, "differs from the page model")

    case = copy.deepcopy(dump)
    case.expected[(9, 17)] = (False, case.expected[(9, 17)][1])
    rejected("poison not expected", case, "poisoned, expected clean")

    case = copy.deepcopy(dump)
    rewrite_slab(case, 9, lambda expanded: expanded.__setitem__(fmt.MASK_OFFSET + 9, expanded[fmt.MASK_OFFSET + 9] ^ 1))
    rejected("mask CRC", case, "poisoned, expected clean")

    case = copy.deepcopy(dump)
    rewrite_slab(case, lz4_page, lambda expanded: expanded.__setitem__(len(expanded) - 1, 0x33))
    rejected("nonzero padding", case, "padding")

    case = copy.deepcopy(dump)
    other = next(page for page in (3, 6, 7) if entries[page]["sub"] == entries[lz4_page]["sub"])
    rewrite_entry(case, other, start_stripe=entries[lz4_page]["start_stripe"] + 1)
    rejected("overlapping slabs", case, "share stripes")

    case = copy.deepcopy(dump)
    entry = entries[lz4_page]
    case.trace = [("W", 10, entry["sub"], entry["start_stripe"] + entry["slab_class"] - 1),
                  ("R", 20, entry["sub"], entry["start_stripe"]),
                  ("R", 30, entry["sub"], entry["start_stripe"] + entry["slab_class"] - 1)]
    rejected("ECC stripe read", case, "ECC stripes in an error-free run", error_free=True)
    expect(not errors_of(case).errors, "ECC reads are allowed when errors were injected")

    case = copy.deepcopy(dump)
    case.expected[(2, 5)] = (True, bytes(64))
    case.unchecked.add(2)
    expect(not errors_of(case).errors, "an unchecked page may differ from the image")

    case = copy.deepcopy(dump)
    case.slab_limits[entries[lz4_page]["sub"]] = entries[lz4_page]["start_stripe"] + 1
    rejected("slab beyond its limit", case, "outside the slab area")

    # Free-stripe accounting against the slab area
    case = copy.deepcopy(dump)
    base = fmt.slab_base(case.host_pages, case.subchannels)
    for sub in range(case.subchannels):
        used = sum(entry["slab_class"] for entry in entries.values()
                   if entry["mode"] != fmt.MODE_ZERO and entry["sub"] == sub)
        case.slab_limits[sub] = base + 1000
        case.free_stripes[sub] = 1000 - used
    expect(not errors_of(case).errors, "free stripes and slabs fill the slab area")
    case.free_stripes[0] -= 1
    rejected("stripes lost", case, "stripes in slabs")

    # Streams that decode but break the block rules
    rng = random.Random(SEED + 1)
    writer = StoreWriter(subchannels=2, host_pages=64)
    page = short_match_page(rng)
    writer.store_chunks(20, fmt.MODE_LZ4_4K, [rga_lz4.encode(page, shape=False)], 2)
    for line in range(64):
        writer.dump.expected[(20, line)] = (False, page[64 * line : 64 * line + 64])
    rejected("unshaped LZ4", writer.finish(), "shaping rule")

    quarter = random_page(rng, 1014)
    late_match = rga_lz4._sequence(quarter, 4, 1014) + rga_lz4._sequence(b"endsix", 0, 0)
    long_match = rga_lz4._sequence(b"a", 1000, 1) + rga_lz4._sequence(b"a" * 23, 0, 0)
    plain = rga_lz4.encode(random_page(rng, 1024), fmt.CHUNK_1K_BYTES)
    writer = StoreWriter(subchannels=2, host_pages=64)
    writer.store_chunks(21, fmt.MODE_LZ4_1K, [bytes(late_match), bytes(long_match), plain, plain], 2)
    case = writer.finish()
    rejected("LZ4 late match", case, "bytes before the end")
    rejected("LZ4 match over 258", case, "match length 1000")

    writer = StoreWriter(subchannels=2, host_pages=64)
    writer.store_chunks(22, fmt.MODE_DEFL_4K, [deflate(text_page(rng), 4)], 2)
    rejected("fixed-code Deflate", writer.finish(), "final dynamic block")


def test_corpus():
    """Shaped streams of the page corpus: line times and size against lz4."""
    import lz4.block

    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "corpus", "pages.bin")
    with open(path, "rb") as handle:
        corpus = handle.read()
    shaped = library = worst = 0
    for index in range(len(corpus) // fmt.PAGE_BYTES):
        page = corpus[fmt.PAGE_BYTES * index : fmt.PAGE_BYTES * (index + 1)]
        block = rga_lz4.encode(page)
        shaped += len(block)
        library += len(lz4.block.compress(page, store_size=False))
        expect(not rga_lz4.shaping_errors(block), "corpus page %d is shaped" % index)
        blocks = [block] + [rga_lz4.encode(page[1024 * c : 1024 * c + 1024], 1024) for c in range(4)]
        for candidate in blocks:
            for line, cycle in enumerate(rga_lz4.line_cycles(candidate)):
                worst = max(worst, cycle + 10 - 2 * (line + 1))
    expect(worst <= 16, "every line j leaves the model within 2(j+1) + 16 cycles")
    print("line time: worst C(64j+63) + 10 - 2(j+1) = %d cycles (target at most 16)" % worst)
    print("LZ4-4K size of our shaped writer over the corpus: %.3f of the lz4 default (target at most 1.15 "
          "for the compressor, not checked here)" % (shaped / library))


def campaign_findings(mode, chunks, seg_log2, masks, responses, erased=-1, counters=(1, 1, 0)):
    """Findings of the campaign judge for one trial written as a log."""
    stripes = fmt.build_slab(chunks, seg_log2)
    lengths = [len(chunk) for chunk in chunks] + [0] * (4 - len(chunks))
    text = "T 0 single 5 %d %d 0 100 %d %s %d\n" % (mode, seg_log2, len(stripes), " ".join(map(str, lengths)), erased)
    for index, stripe in enumerate(stripes):
        mask = masks(index)
        text += "S %d %s %s\n" % (index, rga_dump.stripe_to_hex(stripe), rga_dump.stripe_to_hex(mask))
    for line in range(fmt.LINES_PER_PAGE):
        text += "R %d %s %d\n" % (line, responses(line), responses(line) == "OKAY")
    text += "E %d %d %d\n" % counters
    with tempfile.NamedTemporaryFile("w", suffix=".campaign", delete=False) as handle:
        handle.write(text)
    findings = []
    for trial in rga_campaign.parse(handle.name):
        rga_campaign.judge(trial, {}, findings.append)
    os.unlink(handle.name)
    return findings


def device_mask(*devices):
    mask = bytearray(fmt.STRIPE_BYTES)
    for device in devices:
        for offset in range(fmt.DEVICE_BYTES):
            mask[fmt.DEVICE_BYTES * device + offset] = 0x5A + offset
    return bytes(mask)


def test_campaign():
    rng = random.Random(SEED + 1)
    raw = [random_page(rng, fmt.CHUNK_1K_BYTES) for _ in range(4)]
    okay = lambda line: "OKAY"  # noqa: E731
    one_device = lambda index: device_mask(3)  # noqa: E731
    two_devices = lambda index: device_mask(2, 7)  # noqa: E731
    expect(not campaign_findings(fmt.MODE_RAW, raw, 0, one_device, okay), "campaign: one failed device is corrected")
    expect(
        campaign_findings(fmt.MODE_RAW, raw, 0, one_device, lambda line: "SLVERR" if line == 9 else "OKAY"),
        "campaign: SLVERR on a correctable raw line is reported",
    )
    expect(
        not campaign_findings(fmt.MODE_RAW, raw, 0, two_devices, lambda line: "SLVERR", counters=(4, 0, 4)),
        "campaign: two failed devices poison every raw line",
    )
    expect(
        campaign_findings(fmt.MODE_RAW, raw, 0, two_devices, okay, counters=(4, 0, 4)),
        "campaign: OKAY past two failed devices is reported",
    )
    expect(
        campaign_findings(fmt.MODE_RAW, raw, 0, two_devices, lambda line: "SLVERR"),
        "campaign: ERR_UNCORRECTABLE that does not count is reported",
    )

    # A 40-byte chunk is one codeword whose check bytes share device 0
    tiny = [random_page(rng, 40)]
    expect(
        not campaign_findings(fmt.MODE_LZ4_4K, tiny, 2, lambda index: device_mask(0), okay),
        "campaign: a one-codeword chunk with its check bytes on the failed device is corrected",
    )
    expect(
        campaign_findings(fmt.MODE_LZ4_4K, tiny, 2, two_devices, okay, counters=(1, 0, 1)),
        "campaign: the last line of a lost compressed chunk must be SLVERR",
    )


def main():
    start = time.time()
    test_format()
    test_mode_rule()
    test_cycle_model()
    test_campaign()
    dump, modes = build_store(random.Random(SEED))
    test_checker(dump, modes)
    test_corpus()
    print("test-ref: %d checks in %.1f s" % (checks, time.time() - start))
    if failures:
        print("test-ref: FAIL (%d failures)" % len(failures))
        sys.exit(1)
    print("test-ref: PASS")


if __name__ == "__main__":
    main()
