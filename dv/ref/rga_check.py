#!/usr/bin/env python3
"""Decode every page of a stripe dump and compare it with the expected image."""
import argparse
import sys
import zlib
from collections import Counter

import lz4.block

import rga_dump
import rga_format as fmt
import rga_lz4
from rga_mode import choose_mode


class Report:
    def __init__(self, limit=50):
        self.errors = []
        self.limit = limit
        self.stats = Counter()

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= self.limit:
            print("ref-check: " + text)


def map_entries(dump, report):
    """Entries of every page, with the inline check of each map-table stripe."""
    entries = {}
    groups = fmt.ceil_div(dump.host_pages, fmt.ENTRIES_PER_STRIPE)
    for group in range(groups):
        sub, stripe, _ = fmt.map_location(group * fmt.ENTRIES_PER_STRIPE, dump.subchannels)
        data = dump.stripes.get((sub, stripe))
        if data is None:
            report.error("map-table stripe %d (sub %d stripe %#x) was never written" % (group, sub, stripe))
            continue
        if data[fmt.CODEWORD_BYTES :] != fmt.check_bytes(data[: fmt.CODEWORD_BYTES]):
            report.error("map-table stripe %d: inline check bytes differ" % group)
        for slot in range(fmt.ENTRIES_PER_STRIPE):
            page = group * fmt.ENTRIES_PER_STRIPE + slot
            if page < dump.host_pages:
                raw = data[fmt.ENTRY_BYTES * slot : fmt.ENTRY_BYTES * (slot + 1)]
                entries[page] = fmt.unpack_entry(raw)
    return entries


def entry_errors(entry, base, limit):
    mode = entry["mode"]
    lengths = entry["chunk_len"]
    errors = []
    if entry["reserved"]:
        errors.append("reserved bits set")
    if mode not in fmt.MODE_NAMES:
        return errors + ["mode code %d" % mode]
    if mode == fmt.MODE_ZERO:
        if entry["seg_log2"] or entry["sub"] or entry["start_stripe"] or entry["slab_class"] or any(lengths):
            errors.append("zero-mode entry with nonzero fields")
        return errors
    if entry["seg_log2"] == 3:
        errors.append("seg_log2 3 is reserved")
    if mode == fmt.MODE_RAW:
        if lengths != [fmt.CHUNK_1K_BYTES] * 4:
            errors.append("raw chunk lengths %s" % lengths)
        if entry["poison"] and entry["seg_log2"] != 0:
            errors.append("raw page with a poison mask must use one segment")
    elif mode in fmt.MODES_4K:
        if entry["seg_log2"] != 2 or not 0 < lengths[0] or any(lengths[1:]):
            errors.append("4K entry with seg_log2 %d and lengths %s" % (entry["seg_log2"], lengths))
    elif not all(lengths):
        errors.append("1K entry with an empty chunk: %s" % lengths)
    expanded = fmt.expanded_length(lengths[: fmt.chunk_count(mode)], entry["seg_log2"])
    expected_class = fmt.slab_class(fmt.codewords(expanded))
    if entry["slab_class"] != expected_class:
        errors.append("class %d, the formula gives %d" % (entry["slab_class"], expected_class))
    end = entry["start_stripe"] + entry["slab_class"]
    if entry["start_stripe"] < base or (limit is not None and end > limit):
        errors.append("slab %#x..%#x outside the slab area" % (entry["start_stripe"], end - 1))
    return errors


def decode_chunk(mode, chunk, size, report, where):
    """Decoded bytes of one chunk, or None; also checks the stream rules."""
    if mode == fmt.MODE_RAW:
        return chunk
    if mode in fmt.MODES_LZ4:
        try:
            ours = rga_lz4.decode(chunk, size)
        except rga_lz4.Lz4Error as error:
            report.error("%s: LZ4 block does not decode: %s" % (where, error))
            return None
        max_offset = rga_lz4.MAX_OFFSET_4K if mode == fmt.MODE_LZ4_4K else size
        for text in rga_lz4.rule_errors(chunk, size, max_offset) + rga_lz4.shaping_errors(chunk):
            report.error("%s: %s" % (where, text))
        try:
            library = lz4.block.decompress(chunk, uncompressed_size=size)
        except lz4.block.LZ4BlockError as error:
            report.error("%s: lz4 library refuses the block: %s" % (where, error))
            return None
        if library != ours:
            report.error("%s: lz4 library and our decoder disagree" % where)
        report.stats["lz4 chunks"] += 1
        return library
    # Deflate: one final block with dynamic codes, decoded by zlib
    if not chunk:
        report.error("%s: empty Deflate chunk" % where)
        return None
    if chunk[0] & 7 != 0b101:
        report.error("%s: Deflate stream does not open with a final dynamic block" % where)
    decoder = zlib.decompressobj(-15)
    try:
        data = decoder.decompress(chunk, size + 1)
    except zlib.error as error:
        report.error("%s: zlib refuses the stream: %s" % (where, error))
        return None
    if len(data) != size or not decoder.eof or decoder.unused_data or decoder.unconsumed_tail:
        report.error("%s: Deflate stream gives %d bytes or does not end with the chunk" % (where, len(data)))
        return None
    report.stats["deflate chunks"] += 1
    return data


def read_page(dump, page, entry, report):
    """The page's lines as (poisoned, data), rebuilt from its slab."""
    mode = entry["mode"]
    where = "page %#x (%s)" % (page, fmt.MODE_NAMES.get(mode, mode))
    if mode == fmt.MODE_ZERO:
        return [(bool(entry["poison"]), bytes(fmt.LINE_BYTES))] * fmt.LINES_PER_PAGE
    sub, start, count = entry["sub"], entry["start_stripe"], entry["slab_class"]
    stripes = []
    for index in range(count):
        data = dump.stripes.get((sub, start + index))
        if data is None:
            report.error("%s: slab stripe %#x was never written" % (where, start + index))
            return None
        stripes.append(data)
    seg_log2 = entry["seg_log2"]
    lengths = entry["chunk_len"][: fmt.chunk_count(mode)]
    expanded_length = fmt.expanded_length(lengths, seg_log2)
    codeword_count = fmt.codewords(expanded_length)
    data_count = fmt.data_stripes(codeword_count)
    data_region = b"".join(stripes[:data_count])
    ecc_region = b"".join(stripes[data_count:])
    expanded = data_region[: fmt.CODEWORD_BYTES * codeword_count]
    if any(data_region[len(expanded) :]):
        report.error("%s: data stripes are not zero beyond the codewords" % where)
    if any(ecc_region[fmt.CHECK_BYTES * codeword_count :]):
        report.error("%s: ECC stripes are not zero beyond the check bytes" % where)
    for index in range(codeword_count):
        message = expanded[fmt.CODEWORD_BYTES * index : fmt.CODEWORD_BYTES * (index + 1)]
        if ecc_region[fmt.CHECK_BYTES * index : fmt.CHECK_BYTES * (index + 1)] != fmt.check_bytes(message):
            report.error("%s: codeword %d check bytes differ" % (where, index))
    report.stats["codewords"] += codeword_count

    # Chunks and their CRC segments
    page_bytes = bytearray()
    poisoned = [False] * fmt.LINES_PER_PAGE
    offset = 0
    failed = False
    size = fmt.chunk_size(mode)
    for index, length in enumerate(lengths):
        chunk = bytearray()
        for first, last in fmt.segment_ranges(length, seg_log2):
            body = expanded[offset : offset + last - first]
            stored = int.from_bytes(expanded[offset + last - first : offset + last - first + 4], "little")
            if fmt.crc(body) != stored:
                report.error("%s: chunk %d segment at %d fails its CRC" % (where, index, first))
            chunk += body
            offset += last - first + fmt.CRC_BYTES
            report.stats["segments"] += 1
        decoded = decode_chunk(mode, bytes(chunk), size, report, "%s chunk %d" % (where, index))
        if decoded is None:
            failed = True
            decoded = bytes(size)
        page_bytes += decoded
    padding_start = expanded_length

    # Poison: the line mask of a raw page, or the whole page
    if entry["poison"] and mode == fmt.MODE_RAW:
        mask_field = expanded[fmt.MASK_OFFSET : fmt.MASK_OFFSET + 12]
        mask = int.from_bytes(mask_field[:8], "little")
        if fmt.crc(mask_field[:8]) != int.from_bytes(mask_field[8:], "little"):
            mask = (1 << fmt.LINES_PER_PAGE) - 1
            report.stats["mask CRC failures"] += 1
        poisoned = [bool(mask >> line & 1) for line in range(fmt.LINES_PER_PAGE)]
        padding_start = fmt.MASK_OFFSET + 12
    elif entry["poison"]:
        poisoned = [True] * fmt.LINES_PER_PAGE
    if any(expanded[padding_start:]):
        report.error("%s: padding after the chunks is not zero" % where)
    if failed:
        return None
    lines = []
    for line in range(fmt.LINES_PER_PAGE):
        lines.append((poisoned[line], bytes(page_bytes[fmt.LINE_BYTES * line : fmt.LINE_BYTES * (line + 1)])))
    return lines


def check_overlaps(slabs, report):
    by_sub = {}
    for page, (sub, start, count) in slabs.items():
        by_sub.setdefault(sub, []).append((start, start + count, page))
    for sub, ranges in by_sub.items():
        ranges.sort()
        for (start_a, end_a, page_a), (start_b, _, page_b) in zip(ranges, ranges[1:]):
            if start_b < end_a:
                report.error(
                    "pages %#x and %#x share stripes %#x..%#x of sub %d"
                    % (page_a, page_b, start_b, end_a - 1, sub)
                )


def expected_zero(dump, page):
    """True when the page model expects every line of the page to read as zero."""
    for line in range(fmt.LINES_PER_PAGE):
        poisoned, data = dump.expected.get((page, line), (False, bytes(fmt.LINE_BYTES)))
        if poisoned or any(data):
            return False
    return True


def check_modes(dump, entries, report):
    last_record = {}
    for record in dump.mode_records:
        rule = choose_mode(
            False, record.lz4_4k, record.lz4_1k, record.deflate_4k, record.deflate_1k, record.csr
        )
        if record.mode != fmt.MODE_ZERO and record.mode != rule:
            report.error(
                "page %#x: eviction chose %s, the mode rule gives %s"
                % (record.page, fmt.MODE_NAMES.get(record.mode), fmt.MODE_NAMES[rule])
            )
        report.stats["mode records"] += 1
        last_record[record.page] = record
    for page, record in last_record.items():
        entry = entries.get(page)
        if entry is None or entry["poison"]:
            continue
        if entry["mode"] == fmt.MODE_ZERO and record.mode != fmt.MODE_ZERO and expected_zero(dump, page):
            # Zero-range reached the page after its last eviction
            report.stats["pages zeroed after their eviction"] += 1
            continue
        if entry["mode"] != record.mode:
            report.error("page %#x: last eviction chose mode %d, the map says %d" % (page, record.mode, entry["mode"]))
            continue
        stored = {
            fmt.MODE_LZ4_4K: [record.lz4_4k],
            fmt.MODE_LZ4_1K: record.lz4_1k,
            fmt.MODE_DEFL_4K: [record.deflate_4k],
            fmt.MODE_DEFL_1K: record.deflate_1k,
        }.get(record.mode)
        if stored is not None and list(stored) != entry["chunk_len"][: len(stored)]:
            report.error("page %#x: recorded sizes %s, stored chunks %s" % (page, stored, entry["chunk_len"]))


def check_ecc_reads(dump, slabs, report):
    """Reads of a live slab's ECC stripes after their last write."""
    last_write = {}
    for kind, cycle, sub, stripe in dump.trace:
        if kind == "W":
            last_write[(sub, stripe)] = cycle
    ecc = set()
    for sub, start, count, data_count in slabs.values():
        for stripe in range(start + data_count, start + count):
            ecc.add((sub, stripe))
    reads = 0
    for kind, cycle, sub, stripe in dump.trace:
        if kind == "R" and (sub, stripe) in ecc and cycle > last_write.get((sub, stripe), -1):
            reads += 1
    report.stats["ECC stripe reads"] = reads
    return reads


def check(dump, error_free=False, require_modes=False, report=None):
    report = report or Report()
    if dump.subchannels <= 0 or dump.host_pages <= 0:
        report.error("dump lacks the subchannels or host_pages configuration")
        return report
    base = fmt.slab_base(dump.host_pages, dump.subchannels)
    entries = map_entries(dump, report)
    slabs = {}
    for page, entry in sorted(entries.items()):
        for text in entry_errors(entry, base, dump.slab_limits.get(entry["sub"])):
            report.error("page %#x: %s" % (page, text))
        report.stats[fmt.MODE_NAMES.get(entry["mode"], "bad mode")] += 1
        if entry["mode"] != fmt.MODE_ZERO and entry["mode"] in fmt.MODE_NAMES:
            lengths = entry["chunk_len"][: fmt.chunk_count(entry["mode"])]
            codeword_count = fmt.codewords(fmt.expanded_length(lengths, entry["seg_log2"]))
            slabs[page] = (entry["sub"], entry["start_stripe"], entry["slab_class"], fmt.data_stripes(codeword_count))
    check_overlaps({page: value[:3] for page, value in slabs.items()}, report)

    # Free stripes and stored slabs fill each slab area once the block is idle
    for sub, free in sorted(dump.free_stripes.items()):
        if sub not in dump.slab_limits:
            continue
        used = sum(count for slab_sub, _, count, _ in slabs.values() if slab_sub == sub)
        if used + free != dump.slab_limits[sub] - base:
            report.error(
                "sub %d: %d stripes in slabs and %d free, the slab area has %d"
                % (sub, used, free, dump.slab_limits[sub] - base)
            )

    # Every page against the expected image (pages not listed are zero)
    zero_line = (False, bytes(fmt.LINE_BYTES))
    for page, entry in sorted(entries.items()):
        lines = read_page(dump, page, entry, report)
        if lines is None or page in dump.unchecked:
            continue
        for line, (poisoned, data) in enumerate(lines):
            expected_poison, expected_data = dump.expected.get((page, line), zero_line)
            report.stats["lines"] += 1
            if poisoned != expected_poison:
                report.error(
                    "page %#x line %d: %s, expected %s"
                    % (page, line, "poisoned" if poisoned else "clean", "poisoned" if expected_poison else "clean")
                )
            elif not poisoned and data != expected_data:
                report.error("page %#x line %d: data differs from the page model" % (page, line))
    for page, line in dump.expected:
        if page not in entries:
            report.error("page %#x line %d: expected, but the page has no map entry" % (page, line))

    check_modes(dump, entries, report)
    if require_modes:
        recorded = {record.page for record in dump.mode_records}
        for page, entry in entries.items():
            if entry["mode"] != fmt.MODE_ZERO and not entry["poison"] and page not in recorded:
                report.error("page %#x: stored without a mode record" % page)
    reads = check_ecc_reads(dump, slabs, report)
    if error_free and reads:
        report.error("%d reads of ECC stripes in an error-free run" % reads)
    return report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps", nargs="+")
    parser.add_argument("--error-free", action="store_true", help="fail on any read of an ECC stripe")
    parser.add_argument("--require-modes", action="store_true", help="every stored page needs a mode record")
    args = parser.parse_args()
    report = check(rga_dump.read(args.dumps), args.error_free, args.require_modes)
    print("ref-check: " + ", ".join("%s %d" % item for item in sorted(report.stats.items())))
    print("ref-check: %s (%d errors)" % ("FAIL" if report.errors else "PASS", len(report.errors)))
    sys.exit(1 if report.errors else 0)


if __name__ == "__main__":
    main()
