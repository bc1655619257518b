#!/usr/bin/env python3
"""Checks the compression-cluster testbench log: every page committed or
withdrawn once, stored slabs decoded back to the page with lz4, crc32c and
reedsolo, commits after the last write done and in page order per lane."""
import argparse
import os
import sys

import crc32c
import zlib

import lz4.block
import reedsolo

import compress_cases as cases

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "enc"))
from enc_model import choose_mode  # noqa: E402

STRIPE = 80
CODEWORD = 64
CHECK = 16
RAW_CLASS = 65
MASK_OFFSET = 4112
JOB_EVICT_WRITE = 6
MODE_ZERO, MODE_RAW, MODE_LZ4_4K, MODE_LZ4_1K, MODE_DEFL_4K, MODE_DEFL_1K = range(6)
MODE_NAMES = {MODE_ZERO: "zero", MODE_RAW: "raw", MODE_LZ4_4K: "lz4-4k", MODE_LZ4_1K: "lz4-1k",
              MODE_DEFL_4K: "deflate-4k", MODE_DEFL_1K: "deflate-1k"}
MODES_4K = (MODE_LZ4_4K, MODE_DEFL_4K)
RATE_TARGET = 512
RS = reedsolo.RSCodec(CHECK)


def ceil_div(num, den):
    return -(-num // den)


def unpack_entry(value):
    return {
        "mode": value & 0x7,
        "seg_log2": (value >> 3) & 0x3,
        "poison": (value >> 5) & 0x1,
        "sub": (value >> 6) & 0x7,
        "start": (value >> 9) & 0xFFFFFFFF,
        "class": (value >> 41) & 0x7F,
        "chunk_len": [(value >> (48 + 13 * c)) & 0x1FFF for c in range(4)],
        "reserved": value >> 100,
    }


def read_events(path):
    """Events after the last reset marker, and the cycle the rate phase began."""
    events = []
    rate_start = None
    with open(path) as handle:
        for text in handle:
            fields = text.split()
            if not fields:
                continue
            if fields[0] == "R":
                events = []
                continue
            if fields[0] == "M":
                rate_start = int(fields[1])
                continue
            if fields[0] == "N":
                continue
            events.append(fields)
    return events, rate_start


class Report:
    def __init__(self):
        self.errors = []
        self.deflate_chunks = 0

    def fail(self, text):
        if len(self.errors) < 40:
            print("FAIL " + text)
        self.errors.append(text)


def segments(length, seg_log2):
    nseg = 1 << seg_log2
    size = (length + nseg - 1) >> seg_log2
    return [(min(i * size, length), min((i + 1) * size, length)) for i in range(nseg)]


def decode_slab(entry, stripes, page, mask, report, name):
    """Rebuild the expanded block from the stripes and decode it to the page."""
    mode = entry["mode"]
    lengths = entry["chunk_len"][:1] if mode in MODES_4K else entry["chunk_len"]
    nseg = 1 << entry["seg_log2"]
    expanded_len = sum(lengths) + 4 * nseg * len(lengths)
    if entry["poison"]:
        expanded_len += 12
    codewords = ceil_div(expanded_len, CODEWORD)
    data_count = ceil_div(CODEWORD * codewords, STRIPE)
    ecc_count = ceil_div(CHECK * codewords, STRIPE)
    if data_count + ecc_count != entry["class"]:
        report.fail("%s: class %d, formula gives %d" % (name, entry["class"], data_count + ecc_count))
        return
    region = b"".join(stripes[:data_count])
    checks = b"".join(stripes[data_count:])
    if any(region[CODEWORD * codewords:]) or any(checks[CHECK * codewords:]):
        report.fail("%s: nonzero bytes past the last codeword" % name)
    if any(region[expanded_len:CODEWORD * codewords]):
        report.fail("%s: nonzero padding" % name)
    for j in range(codewords):
        message = region[CODEWORD * j:CODEWORD * (j + 1)]
        if bytes(RS.encode(message))[CODEWORD:] != checks[CHECK * j:CHECK * (j + 1)]:
            report.fail("%s: check bytes of codeword %d" % (name, j))
            break

    # Chunks with their CRC segments
    offset = 0
    chunks = []
    for length in lengths:
        chunk = b""
        for start, end in segments(length, entry["seg_log2"]):
            piece = region[offset:offset + end - start]
            stored = int.from_bytes(region[offset + end - start:offset + end - start + 4], "little")
            expected = crc32c.crc32c(piece) if end > start else 0
            if stored != expected:
                report.fail("%s: CRC of a segment at expanded offset %d" % (name, offset))
            chunk += piece
            offset += end - start + 4
        chunks.append(chunk)
    if entry["poison"]:
        raw_mask = region[MASK_OFFSET:MASK_OFFSET + 8]
        stored = int.from_bytes(region[MASK_OFFSET + 8:MASK_OFFSET + 12], "little")
        if int.from_bytes(raw_mask, "little") != mask or stored != crc32c.crc32c(raw_mask):
            report.fail("%s: line-poison mask or its CRC" % name)

    # Page bytes back: LZ4 blocks by the lz4 library, Deflate chunks as raw
    # streams by zlib
    try:
        if mode == MODE_RAW:
            decoded = b"".join(chunks)
        elif mode == MODE_LZ4_4K:
            decoded = lz4.block.decompress(chunks[0], uncompressed_size=4096)
        elif mode == MODE_LZ4_1K:
            decoded = b"".join(lz4.block.decompress(chunk, uncompressed_size=1024)
                               for chunk in chunks)
        else:
            decoded = b""
            for chunk in chunks:
                inflater = zlib.decompressobj(-15)
                decoded += inflater.decompress(chunk)
                if not inflater.eof or inflater.unused_data:
                    report.fail("%s: a Deflate chunk does not end with its final block" % name)
            report.deflate_chunks += len(chunks)
    except lz4.block.LZ4BlockError as error:
        report.fail("%s: lz4 refuses the block (%s)" % (name, error))
        return
    except zlib.error as error:
        report.fail("%s: zlib refuses a chunk (%s)" % (name, error))
        return
    if decoded != page:
        report.fail("%s: decoded bytes differ from the page" % name)


def check(args):
    report = Report()
    entries = cases.plan_pages(cases.load_corpus(args.corpus))
    checked = [entry for entry in entries if entry["phase"] != cases.PHASE_RESET]
    events, rate_start = read_events(args.log)
    if not events or events[-1][0] != "F":
        report.fail("the log does not end with the finish marker")

    starts = {}
    grants = {}
    commits = {}
    withdraws = {}
    candidates = {}
    writes = {}
    dones = {}
    for fields in events:
        kind = fields[0]
        cycle = int(fields[1]) if len(fields) > 1 else 0
        if kind == "S":
            starts.setdefault(int(fields[3]), []).append((cycle, int(fields[2])))
        elif kind == "G":
            grants.setdefault(int(fields[2]), []).append(
                (int(fields[3]), int(fields[4]), int(fields[5]), int(fields[6])))
        elif kind == "W":
            key = (int(fields[2]), int(fields[3]))
            if key in writes:
                report.fail("stripe %d of sub %d written twice" % (key[1], key[0]))
            writes[key] = {"cycle": cycle, "last": int(fields[4]), "kind": int(fields[5]),
                           "data": bytes.fromhex(fields[6])[::-1]}
        elif kind == "D":
            dones[(int(fields[2]), int(fields[3]))] = (cycle, int(fields[4]))
        elif kind == "C":
            commits.setdefault(int(fields[2]), []).append(
                (cycle, int(fields[3]), unpack_entry(int(fields[4], 16))))
        elif kind == "X":
            withdraws.setdefault(int(fields[2]), []).append((cycle, int(fields[3])))
        elif kind == "K":
            values = [int(value) for value in fields[2:]]
            candidates.setdefault(values[1], []).append({
                "lane": values[0], "zero": values[2], "size_4k": values[3],
                "sizes_1k": values[4:8], "csr": {"mu_blk": values[8], "mu_huff": values[9],
                                                  "phi": values[10], "seg_log2": values[11],
                                                  "deflate_enable": values[12]},
                "deflate": (values[14], values[15:19]) if values[13] else None})

    used = set()
    modes = {}
    rule_checked = 0
    for entry in checked:
        page = entry["page"]
        name = "page %d" % page
        done_events = len(commits.get(page, [])) + len(withdraws.get(page, []))
        if done_events != 1:
            report.fail("%s: %d commits and withdraws, expected one" % (name, done_events))
            continue
        if len(starts.get(page, [])) != 1 or starts[page][0][1] != entry["lane"]:
            report.fail("%s: not streamed once on lane %d" % (name, entry["lane"]))
        if entry["refused"]:
            if page not in withdraws:
                report.fail("%s: refused a slab but not withdrawn" % name)
            elif withdraws[page][0][1] != entry["frame"]:
                report.fail("%s: withdraw names frame %d" % (name, withdraws[page][0][1]))
            if not grants.get(page) or grants[page][0][0] != 0:
                report.fail("%s: no refused grant seen" % name)
            modes["withdrawn"] = modes.get("withdrawn", 0) + 1
            continue
        if page not in commits:
            report.fail("%s: withdrawn but a slab was granted" % name)
            continue
        cycle, frame, fields = commits[page][0]
        modes[MODE_NAMES.get(fields["mode"], "?")] = modes.get(MODE_NAMES.get(fields["mode"], "?"), 0) + 1
        if frame != entry["frame"] or fields["reserved"] != 0:
            report.fail("%s: frame or reserved bits of the commit" % name)
        zero = not any(entry["data"])
        if entry["mask"]:
            if (fields["mode"], fields["seg_log2"], fields["poison"], fields["class"]) != (
                    MODE_RAW, 0, 1, RAW_CLASS):
                report.fail("%s: poisoned lines must store raw with n = 1 and the mask" % name)
                continue
        elif zero:
            if fields["mode"] != MODE_ZERO or any(fields["chunk_len"]) or fields["class"] or \
                    fields["start"] or fields["sub"] or fields["poison"]:
                report.fail("%s: zero page commit %r" % (name, fields))
            if page in grants:
                report.fail("%s: zero page asked for a slab" % name)
            continue
        elif fields["mode"] not in MODE_NAMES or fields["poison"]:
            report.fail("%s: mode %d" % (name, fields["mode"]))
            continue
        else:
            seen = candidates.get(page, [])
            if len(seen) != 1:
                report.fail("%s: %d candidate records, expected one" % (name, len(seen)))
                continue
            record = seen[0]
            expected = choose_mode(record["zero"], record["size_4k"], record["sizes_1k"],
                                   record["csr"], record["deflate"])
            got = (fields["mode"], fields["seg_log2"], fields["class"], fields["chunk_len"])
            if record["zero"] or tuple(expected[:3]) != got[:3] or list(expected[3]) != list(got[3]):
                report.fail("%s: mode rule on candidates %r gives %r, entry has %r" % (
                    name, record, expected, got))
            rule_checked += 1
        grant = grants.get(page, [None])[0]
        if grant is None or grant[0] != 1 or (grant[1], grant[2], grant[3]) != (
                fields["sub"], fields["start"], fields["class"]):
            report.fail("%s: entry does not name the granted slab %r" % (name, grant))
            continue

        # Stripes of the slab, the last write done and the commit after it
        keys = [(fields["sub"], fields["start"] + k) for k in range(fields["class"])]
        missing = [key for key in keys if key not in writes]
        if missing:
            report.fail("%s: %d stripes never written" % (name, len(missing)))
            continue
        used.update(keys)
        order = sorted(keys, key=lambda key: writes[key]["cycle"])
        flags = [writes[key]["last"] for key in order]
        if flags != [0] * (len(order) - 1) + [1]:
            report.fail("%s: last set on the wrong stripes" % name)
        if any(writes[key]["kind"] != JOB_EVICT_WRITE for key in keys):
            report.fail("%s: stripe kind" % name)
        last_key = order[-1]
        if last_key not in dones or dones[last_key][1] != 1:
            report.fail("%s: no write done for the last stripe" % name)
        elif dones[last_key][0] >= cycle:
            report.fail("%s: committed at %d, last write done at %d" % (name, cycle, dones[last_key][0]))
        if fields["mode"] != MODE_RAW and fields["class"] >= RAW_CLASS:
            report.fail("%s: compressed page in a class 65 slab" % name)
        decode_slab(fields, [writes[key]["data"] for key in keys], entry["data"], entry["mask"],
                    report, name)

    stray = [key for key in writes if key not in used]
    if stray:
        report.fail("%d stripes written outside committed slabs" % len(stray))

    # Commits of one lane in stream order
    lanes = max(entry["lane"] for entry in entries) + 1
    for lane in range(lanes):
        streamed = [page for page, seen in sorted(starts.items(), key=lambda item: item[1][0][0])
                    if seen[0][1] == lane and page in commits]
        committed = sorted(streamed, key=lambda page: commits[page][0][0])
        if streamed != committed:
            report.fail("lane %d commits out of page order" % lane)

    # Rate over the back-to-back phase
    if rate_start is None:
        report.fail("no rate phase in the log")
    else:
        for lane in range(lanes):
            pages = [entry["page"] for entry in checked
                     if entry["phase"] == cases.PHASE_RATE and entry["lane"] == lane]
            taken = [starts[page][0][0] for page in pages if page in starts]
            done = [commits[page][0][0] for page in pages if page in commits]
            if len(taken) < 2 or len(done) < 2:
                report.fail("lane %d: too few pages to measure the rate" % lane)
                continue
            half = len(done) // 2
            rate_in = (taken[-1] - taken[0]) / (len(taken) - 1)
            rate_out = (done[-1] - done[0]) / (len(done) - 1)
            rate_late = (done[-1] - done[half]) / (len(done) - 1 - half)
            print("lane %d: %.1f cycles per page taken in, %.1f committed, %.1f committed over "
                  "the last %d pages, target %d" % (lane, rate_in, rate_out, rate_late,
                                                    len(done) - half, RATE_TARGET))

    print("modes: " + ", ".join("%s %d" % item for item in sorted(modes.items())))
    print("mode rule checked on the candidate sizes of %d stored pages" % rule_checked)
    print("Deflate chunks inflated by zlib: %d" % report.deflate_chunks)
    print("pages checked: %d, stripes decoded: %d" % (len(checked), len(used)))
    if report.errors:
        print("FAIL: %d errors" % len(report.errors))
        return 1
    print("PASS: every slab decodes to its page, commits follow their last write done")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--corpus", required=True)
    parser.add_argument("--log", required=True)
    sys.exit(check(parser.parse_args()))


if __name__ == "__main__":
    main()
