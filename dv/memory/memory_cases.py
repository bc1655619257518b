#!/usr/bin/env python3
"""Stored pages, read jobs and expected lines for the memory-side cluster testbench."""
import argparse
import random
import sys
import zlib
from pathlib import Path

import lz4.block

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "ref"))

import rga_format as fmt  # noqa: E402
import rga_lz4  # noqa: E402

SEED = 4242
SUBS = 2
HOST_PAGES = 4096
CORPUS = ROOT / "dv" / "tests" / "cases" / "corpus" / "pages.bin"

KIND_HOST = 0
KIND_FILL = 1
PHASE_IDLE = 0
PHASE_LOADED = 1
PHASE_FAULT = 2
PHASE_MIXED = 3
PHASE_CROWDED = 4


def deflate(data):
    # The decoder takes one dynamic-Huffman block per chunk, so take the first
    # zlib strategy whose stream is one final dynamic block
    for strategy in (zlib.Z_DEFAULT_STRATEGY, zlib.Z_FILTERED, zlib.Z_HUFFMAN_ONLY):
        compressor = zlib.compressobj(9, zlib.DEFLATED, -15, 9, strategy)
        stream = compressor.compress(data) + compressor.flush()
        if stream[0] & 0x7 == 0x5:
            return stream
    raise ValueError("no single dynamic block for this chunk")


def le_hex(data, digits):
    return "%0*x" % (digits, int.from_bytes(data, "little"))


class Store:
    def __init__(self):
        self.next_free = {sub: fmt.slab_base(HOST_PAGES, SUBS) for sub in range(SUBS)}
        self.stripes = []
        self.ecc = []
        self.pages = {}
        self.slabs = {}
        self.corrupt = []

    def put(self, name, sub, data, mode, chunks, seg_log2):
        size = fmt.chunk_size(mode)
        for index, chunk in enumerate(chunks):
            if mode in fmt.MODES_LZ4:
                expected = data[size * index:size * (index + 1)]
                assert lz4.block.decompress(chunk, uncompressed_size=size) == expected
        stripes = fmt.build_slab(chunks, seg_log2)
        count = fmt.codewords(fmt.expanded_length([len(c) for c in chunks], seg_log2))
        start = self.next_free[sub]
        self.next_free[sub] += len(stripes)
        for index, stripe in enumerate(stripes):
            self.stripes.append((sub, start + index, stripe))
        data_count = fmt.data_stripes(count)
        self.ecc.append((sub, start + data_count, len(stripes) - data_count))
        self.pages[name] = data
        self.slabs[name] = dict(sub=sub, start=start, mode=mode, seg_log2=seg_log2,
                                lengths=[len(c) for c in chunks], slab_class=len(stripes),
                                ecc_base=start + data_count)

    def corrupt_devices(self, name, devices, rng, stripes=None):
        """Damage every byte that the given devices hold in the slab's stripes,
        data and ECC regions alike, or only in the listed stripes."""
        slab = self.slabs[name]
        data_count = slab["ecc_base"] - slab["start"]
        for index in (range(slab["slab_class"]) if stripes is None else stripes):
            for device in devices:
                for byte in range(fmt.DEVICE_BYTES * device, fmt.DEVICE_BYTES * (device + 1)):
                    self.corrupt.append((slab["sub"], slab["start"] + index, byte,
                                         rng.randint(1, 255)))
                    if index < data_count:
                        slab.setdefault("bad_offsets", []).append(index * fmt.STRIPE_BYTES + byte)

    def corrupt_byte(self, name, offset, pattern):
        """Flip bits of one stored byte at an expanded offset of a page's slab."""
        slab = self.slabs[name]
        self.corrupt.append((slab["sub"], slab["start"] + offset // fmt.STRIPE_BYTES,
                             offset % fmt.STRIPE_BYTES, pattern))
        slab.setdefault("bad_offsets", []).append(offset)


def chunk_jobs(slab, chunk):
    """Stripe run and segment fields of a whole chunk, per the storage format."""
    n = 1 << slab["seg_log2"]
    offset = sum(length + 4 * n for length in slab["lengths"][:chunk])
    span = slab["lengths"][chunk] + 4 * n
    return offset, span, slab["lengths"][chunk], slab["seg_log2"]


def job_line(slab, offset, span):
    first = offset // fmt.STRIPE_BYTES
    last = (offset + span - 1) // fmt.STRIPE_BYTES
    return slab["start"] + first, last - first + 1, offset % fmt.STRIPE_BYTES


def job_segments(offset, length, seg_log2):
    """Expanded byte ranges of a job's segments, each with its CRC."""
    ranges = []
    for start, end in fmt.segment_ranges(length, seg_log2):
        ranges.append((offset, offset + end - start + fmt.CRC_BYTES))
        offset += end - start + fmt.CRC_BYTES
    return ranges


def ecc_reads(slab, segments):
    """ECC stripes that hold the check bytes of every failing segment's codewords,
    as a count per ECC stripe of the slab (one nibble each)."""
    counts = [0] * 16
    failures = 0
    for begin, end in segments:
        if not any(begin <= bad < end for bad in slab.get("bad_offsets", [])):
            continue
        failures += 1
        first = begin // fmt.CODEWORD_BYTES
        last = (end - 1) // fmt.CODEWORD_BYTES
        per_stripe = fmt.STRIPE_BYTES // fmt.CHECK_BYTES
        for stripe in range(first // per_stripe, last // per_stripe + 1):
            counts[stripe] += 1
    return failures, sum(count << (4 * index) for index, count in enumerate(counts))


def make_job(store, name, kind, line, phase, bad_lines=0, crc_failures=0, retried=False):
    """A job of the page holding `line`; crc_failures None takes the count
    of failing segments from the damage stored. An uncorrectable segment of
    an LZ4 job is read once more, so its ECC stripes are read twice."""
    slab = store.slabs[name]
    mode = slab["mode"]
    size = fmt.chunk_size(mode)
    chunk = 0 if mode in fmt.MODES_4K else line // 16
    first_line = 0 if mode in fmt.MODES_4K else 16 * chunk
    offset, span, length, seg_log2 = chunk_jobs(slab, chunk)
    if mode == fmt.MODE_RAW and kind == KIND_HOST:
        # One-segment job over the segment holding the line
        n = 1 << slab["seg_log2"]
        size_seg = fmt.CHUNK_1K_BYTES // n
        seg = (line - first_line) * fmt.LINE_BYTES // size_seg
        offset += seg * (size_seg + 4)
        span, length, seg_log2 = size_seg + 4, size_seg, 0
    stripe, count, first_offset = job_line(slab, offset, span)
    failures, reads = ecc_reads(slab, job_segments(offset, length, seg_log2))
    if crc_failures is None:
        crc_failures = failures
    if retried:
        reads *= 2
    assert failures == crc_failures, (name, kind, line, failures, crc_failures)
    return dict(kind=kind, sub=slab["sub"], mode=mode, stripe=stripe, count=count,
                first_offset=first_offset, chunk_len=length, seg_log2=seg_log2,
                req_line=line, first_line=first_line, size=size, page=name, phase=phase,
                bad_lines=bad_lines, crc_failures=crc_failures, slab_start=slab["start"],
                slab_class=slab["slab_class"], ecc_base=slab["ecc_base"], ecc_reads=reads)


def build(seed):
    rng = random.Random(seed)
    corpus = CORPUS.read_bytes()
    page = [corpus[4096 * i:4096 * (i + 1)] for i in range(len(corpus) // 4096)]
    store = Store()

    # LZ4-4K, LZ4-1K with every segment count, raw with n = 4 and n = 1, Deflate-1K
    store.put(0, 0, page[0], fmt.MODE_LZ4_4K, [rga_lz4.encode(page[0])], 2)
    quarters = [page[6][q * 1024:(q + 1) * 1024] for q in range(4)]
    store.put(1, 1, page[6], fmt.MODE_LZ4_1K,
              [rga_lz4.encode(q, fmt.CHUNK_1K_BYTES) for q in quarters], 2)
    store.put(2, 0, page[33], fmt.MODE_RAW, [page[33][q * 1024:(q + 1) * 1024] for q in range(4)], 2)
    store.put(3, 1, page[34], fmt.MODE_RAW, [page[34][q * 1024:(q + 1) * 1024] for q in range(4)], 0)
    quarters = [page[44][q * 1024:(q + 1) * 1024] for q in range(4)]
    store.put(4, 0, page[44], fmt.MODE_DEFL_1K, [deflate(q) for q in quarters], 2)
    quarters = [page[16][q * 1024:(q + 1) * 1024] for q in range(4)]
    store.put(5, 1, page[16], fmt.MODE_LZ4_1K,
              [rga_lz4.encode(q, fmt.CHUNK_1K_BYTES) for q in quarters], 1)
    quarters = [page[40][q * 1024:(q + 1) * 1024] for q in range(4)]
    store.put(6, 0, page[40], fmt.MODE_LZ4_1K,
              [rga_lz4.encode(q, fmt.CHUNK_1K_BYTES) for q in quarters], 0)
    store.put(7, 1, page[20], fmt.MODE_LZ4_4K, [rga_lz4.encode(page[20])], 2)

    # Failing CRCs: LZ4-4K with segments 0 and 2 hit (two fetches a job, and
    # the error path corrects both and resends the chunk), raw n = 4 with
    # segment 1 of chunk 2 hit (corrected and resent to the raw builder)
    store.put(8, 0, page[2], fmt.MODE_LZ4_4K, [rga_lz4.encode(page[2])], 2)
    store.corrupt_byte(8, 3, 0x10)
    store.corrupt_byte(8, 2074, 0x40)
    store.put(9, 1, page[35], fmt.MODE_RAW, [page[35][q * 1024:(q + 1) * 1024] for q in range(4)], 2)
    store.corrupt_byte(9, 2 * (1024 + 16) + 256 + 4 + 100, 0x01)

    jobs = []
    # Idle reads of every line of the LZ4 pages and of the raw page
    for name in (0, 1, 2):
        for line in range(64):
            jobs.append(make_job(store, name, KIND_HOST, line, PHASE_IDLE))

    # Loaded mix: host reads and fills of every stored page
    loaded = []
    for name in (0, 1, 2, 3, 5, 6, 7):
        for line in rng.sample(range(64), 24):
            loaded.append(make_job(store, name, KIND_HOST, line, PHASE_LOADED))
        for chunk in range(1 if store.slabs[name]["mode"] in fmt.MODES_4K else 4):
            loaded.append(make_job(store, name, KIND_FILL, 16 * chunk, PHASE_LOADED))
    for line in (0, 17, 63):
        loaded.append(make_job(store, 4, KIND_HOST, line, PHASE_LOADED))
    loaded.append(make_job(store, 4, KIND_FILL, 32, PHASE_LOADED))
    for line in (1, 40, 63):
        loaded.append(make_job(store, 8, KIND_HOST, line, PHASE_LOADED, crc_failures=2))
    loaded.append(make_job(store, 8, KIND_FILL, 0, PHASE_LOADED, crc_failures=2))
    for line in (33, 36, 39, 40):
        loaded.append(make_job(store, 9, KIND_HOST, line, PHASE_LOADED,
                               crc_failures=1 if 36 <= line <= 39 else 0))
    loaded.append(make_job(store, 9, KIND_FILL, 32, PHASE_LOADED, crc_failures=1))
    rng.shuffle(loaded)
    jobs += loaded

    # Deflate and LZ4 on one subchannel: four Deflate-1K reads of the last
    # line of each chunk, then host reads of the LZ4 and raw pages of
    # subchannel 0, which the testbench paces while the Deflate lane decodes
    mixed = [make_job(store, 4, KIND_HOST, line, PHASE_MIXED) for line in (63, 47, 31, 15)]
    for _ in range(36):
        name = rng.choice((0, 2, 6, 6))
        mixed.append(make_job(store, name, KIND_HOST, rng.randrange(64), PHASE_MIXED))
    jobs += mixed
    jobs += fault_pages(store, rng, page)
    jobs += crowded_jobs(store, random.Random(seed + 1))
    return store, jobs


def crowded_jobs(store, rng):
    """Reads that crowd subchannel 0 with LZ4-4K jobs of page 0 (40 stripes
    each) and raw reads of page 2, beside LZ4-1K and raw reads of subchannel 1
    and a fill chunk now and then. The draws have their own generator, so the
    other phases keep their jobs."""
    names = (0, 0, 0, 0, 2, 2, 1, 1, 1, 5, 5, 5, 3, 3)
    jobs = []
    for index in range(240):
        if index % 12 == 11:
            name = rng.choice((1, 5, 6))
            jobs.append(make_job(store, name, KIND_FILL, 16 * rng.randrange(4), PHASE_CROWDED))
        else:
            name = rng.choice(names)
            jobs.append(make_job(store, name, KIND_HOST, rng.randrange(64), PHASE_CROWDED))
    return jobs


def fault_pages(store, rng, page):
    """Device faults sent one job at a time: every device alone on an LZ4-1K
    page and on a raw page (data and check bytes), one device on an LZ4-4K
    page and on four Deflate-1K pages, and two devices inside one chunk of an
    LZ4-1K, a raw and a Deflate-1K page."""
    jobs = []
    for device in range(fmt.DEVICES):
        name = 10 + device
        data = page[(3, 4, 5, 7, 9, 10, 11, 12, 13, 14)[device]]
        quarters = [data[q * 1024:(q + 1) * 1024] for q in range(4)]
        store.put(name, device % 2, data, fmt.MODE_LZ4_1K,
                  [rga_lz4.encode(q, fmt.CHUNK_1K_BYTES) for q in quarters], device % 3)
        store.corrupt_devices(name, [device], rng)
        for line in (5, 30, 63):
            jobs.append(make_job(store, name, KIND_HOST, line, PHASE_FAULT, crc_failures=None))
        jobs.append(make_job(store, name, KIND_FILL, 32, PHASE_FAULT, crc_failures=None))
    store.put(20, 1, page[15], fmt.MODE_LZ4_4K, [rga_lz4.encode(page[15])], 2)
    store.corrupt_devices(20, [3], rng)
    for line in (0, 31, 63):
        jobs.append(make_job(store, 20, KIND_HOST, line, PHASE_FAULT, crc_failures=None))
    # A long LZ4-4K chunk (44 data stripes) read at its last line, clean and
    # then with device 6 failed in every stripe
    for name in (42, 43):
        store.put(name, 0, page[39], fmt.MODE_LZ4_4K, [rga_lz4.encode(page[39])], 2)
    store.corrupt_devices(43, [6], rng)
    for name in (42, 43):
        jobs.append(make_job(store, name, KIND_HOST, 63, PHASE_FAULT, crc_failures=None))
    # Two devices inside chunk 1 only: its lines fail, the other chunks' do not
    quarters = [page[17][q * 1024:(q + 1) * 1024] for q in range(4)]
    store.put(21, 0, page[17], fmt.MODE_LZ4_1K,
              [rga_lz4.encode(q, fmt.CHUNK_1K_BYTES) for q in quarters], 0)
    offset, span, _, _ = chunk_jobs(store.slabs[21], 1)
    inside = range(-(-offset // fmt.STRIPE_BYTES), (offset + span) // fmt.STRIPE_BYTES)
    store.corrupt_devices(21, [2, 7], rng, inside)
    for line in (5, 16, 25, 31, 40):
        bad = 1 << line if 16 <= line < 32 else 0
        jobs.append(make_job(store, 21, KIND_HOST, line, PHASE_FAULT, bad_lines=bad,
                             crc_failures=None, retried=bad != 0))
    jobs.append(make_job(store, 21, KIND_FILL, 16, PHASE_FAULT, bad_lines=0xFFFF << 16,
                         crc_failures=None, retried=True))
    jobs += raw_fault_pages(store, rng, page)
    jobs += deflate_fault_pages(store, rng, page)
    jobs += deflate_4k_fault_pages(store, rng)
    return jobs


def two_device_jobs(store, name, rng, host_lines):
    """Devices 2 and 7 damaged in the stripes wholly inside chunk 1: the
    lines of chunk 1 fail after one retry, and the other chunks read back."""
    offset, span, _, _ = chunk_jobs(store.slabs[name], 1)
    inside = range(-(-offset // fmt.STRIPE_BYTES), (offset + span) // fmt.STRIPE_BYTES)
    store.corrupt_devices(name, [2, 7], rng, inside)
    jobs = []
    for line in host_lines:
        bad = 1 << line if 16 <= line < 32 else 0
        jobs.append(make_job(store, name, KIND_HOST, line, PHASE_FAULT, bad_lines=bad,
                             crc_failures=None, retried=bad != 0))
    jobs.append(make_job(store, name, KIND_FILL, 16, PHASE_FAULT, bad_lines=0xFFFF << 16,
                         crc_failures=None, retried=True))
    return jobs


def raw_fault_pages(store, rng, page):
    """Raw pages with one failed device each, every device and every segment
    count, read at the first line of a chunk, inside a segment, at the last
    line of a chunk and of the page, and filled chunk by chunk."""
    jobs = []
    for device in range(fmt.DEVICES):
        name = 22 + device
        data = page[(18, 19, 21, 22, 23, 24, 25, 26, 27, 28)[device]]
        store.put(name, device % 2, data, fmt.MODE_RAW,
                  [data[q * 1024:(q + 1) * 1024] for q in range(4)], device % 3)
        store.corrupt_devices(name, [device], rng)
        for line in (0, 5, 31, 63):
            jobs.append(make_job(store, name, KIND_HOST, line, PHASE_FAULT, crc_failures=None))
        jobs.append(make_job(store, name, KIND_FILL, 16 * (device % 4), PHASE_FAULT,
                             crc_failures=None))
    data = page[29]
    store.put(32, 1, data, fmt.MODE_RAW, [data[q * 1024:(q + 1) * 1024] for q in range(4)], 0)
    jobs += two_device_jobs(store, 32, rng, (5, 16, 25, 40))
    return jobs


def deflate_fault_pages(store, rng, page):
    """Deflate-1K pages with one failed device each, data and check bytes,
    read at lines spread over the page and filled, and one with two devices
    failed inside chunk 1."""
    jobs = []
    for index, device in enumerate((1, 4, 8, 9)):
        name = 33 + index
        data = page[(30, 31, 32, 36)[index]]
        quarters = [data[q * 1024:(q + 1) * 1024] for q in range(4)]
        store.put(name, index % 2, data, fmt.MODE_DEFL_1K, [deflate(q) for q in quarters],
                  (2, 1, 0, 2)[index])
        store.corrupt_devices(name, [device], rng)
        for line in (0, 17, 40, 63):
            jobs.append(make_job(store, name, KIND_HOST, line, PHASE_FAULT, crc_failures=None))
        jobs.append(make_job(store, name, KIND_FILL, 16 * index, PHASE_FAULT, crc_failures=None))
    data = page[37]
    quarters = [data[q * 1024:(q + 1) * 1024] for q in range(4)]
    store.put(37, 0, data, fmt.MODE_DEFL_1K, [deflate(q) for q in quarters], 0)
    jobs += two_device_jobs(store, 37, rng, (5, 20, 40))
    return jobs


def letter_page(rng):
    """Letters drawn with probabilities 1/2, 1/4, 1/8 and 1/16, and random
    capitals otherwise: a page that Deflate keeps at about 1.5 KB."""
    out = bytearray()
    for _ in range(fmt.PAGE_BYTES):
        draw = rng.random()
        if draw < 0.5:
            out.append(ord("e"))
        elif draw < 0.75:
            out.append(ord("t"))
        elif draw < 0.875:
            out.append(ord("a"))
        elif draw < 0.9375:
            out.append(ord("o"))
        else:
            out.append(rng.randint(ord("A"), ord("Z")))
    return bytes(out)


def deflate_4k_fault_pages(store, rng):
    """One Deflate-4K page stored four times in four segments: clean, with
    device 4 failed in the data stripe that holds line 35's bytes (segment 2),
    with device 6 failed in a stripe of segment 1 and with device 2 failed in
    a stripe of segment 0. Line 35 of the clean copy is read first, so the
    testbench can take the cycles that each faulted read of that line adds."""
    data = letter_page(rng)
    stream = deflate(data)
    jobs = []
    for name, device, stripe in ((38, None, None), (39, 4, 10), (40, 6, 6), (41, 2, 2)):
        store.put(name, 0, data, fmt.MODE_DEFL_4K, [stream], 2)
        if device is not None:
            store.corrupt_devices(name, [device], rng, [stripe])
        jobs.append(make_job(store, name, KIND_HOST, 35, PHASE_FAULT, crc_failures=None))
    jobs.append(make_job(store, 39, KIND_FILL, 0, PHASE_FAULT, crc_failures=None))
    return jobs


def write(out_dir, seed):
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    store, jobs = build(seed)
    with open(out_dir / "stripes.txt", "w") as out:
        for sub, addr, data in store.stripes:
            out.write("S %x %x %s\n" % (sub, addr, le_hex(data, 160)))
        for sub, first, count in store.ecc:
            out.write("E %x %x %x\n" % (sub, first, count))
        for sub, addr, byte, pattern in store.corrupt:
            out.write("C %x %x %x %x\n" % (sub, addr, byte, pattern))
    with open(out_dir / "pages.txt", "w") as out:
        for name, data in sorted(store.pages.items()):
            for line in range(64):
                out.write("P %x %x %s\n" % (name, line, le_hex(data[64 * line:64 * line + 64], 128)))
    with open(out_dir / "jobs.txt", "w") as out:
        for job in jobs:
            out.write("J %x %x %x %x %x %x %x %x %x %x %x %x %x %016x %x %x %x %x %016x\n" % (
                job["phase"], job["kind"], job["sub"], job["mode"], job["stripe"], job["count"],
                job["first_offset"], job["chunk_len"], job["seg_log2"], job["req_line"],
                job["first_line"], job["size"], job["page"], job["bad_lines"],
                job["crc_failures"], job["slab_start"], job["slab_class"], job["ecc_base"],
                job["ecc_reads"]))
    print("memory cases: %d stripes, %d jobs in %s" % (len(store.stripes), len(jobs), out_dir))


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    write(args.out_dir, args.seed)
