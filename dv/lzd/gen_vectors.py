#!/usr/bin/env python3
"""Write the rga_lzd testbench jobs, compressed blocks and expected lines (fixed seed)."""
import argparse
import os
import random

import lz4.block

import lzd_model as model

MODE_TIMING = 1
MODE_SHAPED = 2
MODE_REPORT = 4
MODE_DIRECTED = 8
CODE_DATA = 0
CODE_ERROR = 1
CODE_EITHER = 2
NO_FAIL = 4
KIND_HOST = 0
KIND_FILL = 1

# Restart plans: the restart segment fails under correction once or twice
# and then passes, or fails under correction and then fails for good
RESTART_NONE = 0
RESTART_ONCE = 1
RESTART_TWICE = 2
RESTART_FINAL = 3


def segment_ends(length, count):
    size = -(-length // count) if length else 0
    ends = [min((index + 1) * size, length) for index in range(count)]
    return ends + [length] * (4 - count)


def segment_of(position, ends, count):
    return sum(1 for index in range(count - 1) if ends[index] <= position)


class Job:
    def __init__(self, block, chunk, kind=KIND_FILL, first_line=0, req_line=0, mode=0,
                 segments=None, fail_seg=NO_FAIL, reset_cycle=0, label="", check_lz4=True,
                 tail_delay=0, restart_seg=0, restart_plan=RESTART_NONE):
        self.block = bytes(block)
        self.chunk = bytes(chunk)
        self.kind = kind
        self.first_line = first_line
        self.req_line = req_line
        self.mode = mode
        self.segments = segments if segments else (4 if len(chunk) == 4096 else 1)
        self.fail_seg = fail_seg
        self.reset_cycle = reset_cycle
        self.label = label
        self.check_lz4 = check_lz4
        self.tail_delay = tail_delay
        self.restart_seg = restart_seg
        self.restart_plan = restart_plan
        # A final failure gives the same lines as a plain failing segment
        if restart_plan == RESTART_FINAL:
            self.fail_seg = restart_seg


def line_table(job):
    """Per chunk line: expected outcome, cycle-model deadline and the lowest segment it needs."""
    chunk_len = len(job.chunk)
    lines = chunk_len // 64
    parsed = model.parse_block(job.block, chunk_len)
    ends = segment_ends(len(job.block), job.segments)
    codes = [CODE_DATA] * lines
    deadlines = [0] * lines
    if parsed.fault is None:
        assert bytes(parsed.output) == job.chunk
        if job.check_lz4:
            assert lz4.block.decompress(job.block, uncompressed_size=chunk_len) == job.chunk
        cycles = model.cycle_model([seq.length for seq in parsed.sequences])
        deadlines = [cycles[64 * line + 63] + model.PIPELINE_CYCLES for line in range(lines)]
    else:
        low = parsed.fault_out
        high = low + parsed.fault_literals
        literals = job.block[parsed.fault_literal_pos:parsed.fault_literal_pos + parsed.fault_literals]
        job.chunk = bytes(parsed.output) + literals
        job.chunk += bytes(chunk_len - len(job.chunk))
        for line in range(lines):
            if 64 * (line + 1) > high or line == lines - 1:
                codes[line] = CODE_ERROR
            elif 64 * (line + 1) > low:
                codes[line] = CODE_EITHER
    owner = []
    for seq in parsed.sequences:
        for index in range(seq.literal_len):
            owner.append((seq.literal_pos + index, seq.end_pos - 1))
        for index in range(seq.match_len):
            owner.append((seq.end_pos - 1, seq.end_pos - 1))
    low_segs = [0] * lines
    for line in range(lines):
        byte = 64 * line + 63
        if byte >= len(owner):
            continue
        low_seg = segment_of(owner[byte][0], ends, job.segments)
        high_seg = segment_of(owner[byte][1], ends, job.segments)
        low_segs[line] = low_seg
        if job.fail_seg != NO_FAIL:
            if low_seg >= job.fail_seg:
                codes[line] = CODE_ERROR
            elif high_seg >= job.fail_seg and codes[line] == CODE_DATA:
                codes[line] = CODE_EITHER
    return codes, deadlines, ends, low_segs


def corpus_pages(path):
    data = open(path, "rb").read()
    return [data[index:index + 4096] for index in range(0, len(data), 4096)]


def directed_blocks(rng):
    """Hand-built blocks: short-distance copies, long runs, long matches, dense sequences."""
    jobs = []

    # Overlapping copies at every distance from 1 to 40
    for distance in range(1, 41):
        data = bytearray(rng.randbytes(distance))
        match_len = [4, 5, 31, 32, 33, 100, 258][distance % 7]
        tokens = []
        literal_start = 0
        literal_len = distance
        while len(data) + literal_len + match_len + 16 < 1024:
            if literal_start + literal_len > len(data):
                data.extend(rng.randbytes(literal_start + literal_len - len(data)))
            for _ in range(match_len):
                data.append(data[-distance])
            tokens.append((literal_start, literal_len, distance, match_len))
            literal_start = len(data)
            literal_len = rng.choice([0, 1, 2, 3])
        tail = 1024 - len(data)
        data.extend(rng.randbytes(tail))
        tokens.append((literal_start, len(data) - literal_start, 0, 0))
        jobs.append(("copy-distance-%d" % distance, model.serialize(tokens, data), bytes(data)))

    # Long literal runs around the slow-path threshold, each followed by a match
    for literal_len in (14, 15, 16, 127, 128, 129, 200, 254, 269, 270, 271, 300, 524, 600, 900):
        data = bytearray(rng.randbytes(literal_len))
        data.extend(data[-8:] * 4)
        data.extend(rng.randbytes(1024 - len(data)))
        tokens = [(0, literal_len, 8, 32), (literal_len + 32, 1024 - literal_len - 32, 0, 0)]
        jobs.append(("literal-run-%d" % literal_len, model.serialize(tokens, data), bytes(data)))
    for size in (1024, 4096):
        data = rng.randbytes(size)
        jobs.append(("all-literals-%d" % size, model.serialize([(0, size, 0, 0)], data), data))

    # 258-byte matches at several distances, and lz4-style long matches
    for distance in (1, 7, 31, 32, 33, 63, 64, 65, 200, 256, 257, 1000):
        data = bytearray(rng.randbytes(distance))
        tokens = []
        literal_start = 0
        literal_len = distance
        while len(data) + 258 + 16 < 4096:
            for _ in range(258):
                data.append(data[-distance])
            tokens.append((literal_start, literal_len, distance, 258))
            literal_start = len(data)
            literal_len = 0
        data.extend(rng.randbytes(4096 - len(data)))
        tokens.append((literal_start, len(data) - literal_start, 0, 0))
        jobs.append(("match-258-%d" % distance, model.serialize(tokens, data), bytes(data)))

    # Densest sequences: four-byte matches with zero or one literal
    for variant in range(4):
        data = bytearray(rng.randbytes(64))
        tokens = []
        literal_start = 0
        literal_len = 64
        while len(data) + 16 < 1024:
            distance = rng.randint(1, min(len(data), 300 if variant else 40))
            for _ in range(4):
                data.append(data[-distance])
            tokens.append((literal_start, literal_len, distance, 4))
            literal_len = rng.choice([0, 1]) if variant < 3 else 0
            if literal_len:
                data.extend(rng.randbytes(literal_len))
            literal_start = len(data) - literal_len
        data.extend(rng.randbytes(1024 - len(data)))
        tokens.append((literal_start, len(data) - literal_start, 0, 0))
        jobs.append(("dense-%d" % variant, model.serialize(tokens, data), bytes(data)))
    return jobs


def malformed_blocks(rng, pages):
    """Blocks that must end the job with an error."""
    jobs = []
    page = pages[6][:1024]
    good = lz4.block.compress(page, store_size=False)
    parsed = model.parse_block(good, 1024)
    sequences = parsed.sequences

    def patch(block, position, value):
        block = bytearray(block)
        block[position] = value
        return bytes(block)

    for index in (0, 3, len(sequences) // 2):
        seq = sequences[index]
        if seq.final:
            continue
        offset_pos = seq.literal_pos + seq.literal_len
        jobs.append(("offset-zero", patch(patch(good, offset_pos, 0), offset_pos + 1, 0), page))
        produced = sum(s.length for s in sequences[:index]) + seq.literal_len
        too_far = produced + 1
        block = patch(patch(good, offset_pos, too_far & 255), offset_pos + 1, too_far >> 8)
        jobs.append(("offset-beyond", block, page))
    for cut in sorted(rng.sample(range(1, len(good) - 1), 12)):
        jobs.append(("truncated-%d" % cut, good[:cut], page))
    jobs.append(("ended-late", good + bytes([0x10, 0x41]), page))
    jobs.append(("ended-early", lz4.block.compress(page[:1000], store_size=False), page))
    jobs.append(("literals-overrun", model.serialize([(0, 1100, 0, 0)], pages[6][:1100]), page))
    overrun = model.serialize([(0, 1000, 0, 0)], page[:1000])
    jobs.append(("match-overrun", bytes([0x0f]) + bytes([1, 0, 255, 255, 10]) + overrun, page))
    long_page = pages[33][:1024]
    run = model.serialize([(0, 1024, 0, 0)], long_page)
    jobs.append(("long-run-cut", run[:700], long_page))
    jobs.append(("long-length-cut", bytes([0xf0, 255, 255]), long_page))
    jobs.append(("empty", b"", page))
    for variant in range(6):
        garbage = bytes(rng.randbytes(rng.randint(8, 400)))
        jobs.append(("garbage-%d" % variant, garbage, page))
    # A good 4K block with a bad offset in its second half
    page4 = pages[0]
    good4 = lz4.block.compress(page4, store_size=False)
    seqs4 = model.parse_block(good4, 4096).sequences
    seq = seqs4[len(seqs4) * 3 // 4]
    position = seq.literal_pos + seq.literal_len
    jobs.append(("late-offset-zero", patch(patch(good4, position, 0), position + 1, 0), page4))
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--corpus", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    pages = corpus_pages(args.corpus)
    jobs = []

    for number, page in enumerate(pages):
        label = "page-%d" % number
        shaped = model.shaped_compress(page)
        assert model.check_shaping(shaped, 4096)
        jobs.append(Job(shaped, page, mode=MODE_TIMING | MODE_SHAPED, label=label + "-shaped-4k"))
        line = rng.randrange(64)
        jobs.append(Job(shaped, page, kind=KIND_HOST, req_line=line,
                        mode=MODE_TIMING | MODE_SHAPED, label=label + "-shaped-4k-host"))
        for quarter in range(4):
            chunk = page[quarter * 1024:(quarter + 1) * 1024]
            block = model.shaped_compress(chunk, max_offset=1024)
            assert model.check_shaping(block, 1024)
            segments = rng.choice([1, 2, 4])
            jobs.append(Job(block, chunk, first_line=16 * quarter, mode=MODE_TIMING | MODE_SHAPED,
                            segments=segments, label=label + "-shaped-1k-%d" % quarter))
        default = lz4.block.compress(page, store_size=False)
        jobs.append(Job(default, page, mode=MODE_TIMING | MODE_REPORT, label=label + "-lz4-4k"))
        for quarter in range(4):
            chunk = page[quarter * 1024:(quarter + 1) * 1024]
            jobs.append(Job(lz4.block.compress(chunk, store_size=False), chunk,
                            first_line=16 * quarter, mode=MODE_TIMING | MODE_REPORT,
                            label=label + "-lz4-1k-full-rate-%d" % quarter))
        for acceleration in (4, 16):
            block = lz4.block.compress(page, store_size=False, acceleration=acceleration)
            kind = rng.choice([KIND_HOST, KIND_FILL])
            fail = rng.choice([NO_FAIL] * 4 + [0, 1, 2, 3])
            jobs.append(Job(block, page, kind=kind, req_line=rng.randrange(64), fail_seg=fail,
                            label=label + "-lz4-acc%d" % acceleration))
        block = lz4.block.compress(page, store_size=False, mode="high_compression")
        jobs.append(Job(block, page, kind=rng.choice([KIND_HOST, KIND_FILL]),
                        req_line=rng.randrange(64), label=label + "-lz4-hc"))
        for quarter in range(4):
            chunk = page[quarter * 1024:(quarter + 1) * 1024]
            block = lz4.block.compress(chunk, store_size=False)
            kind = rng.choice([KIND_HOST, KIND_FILL])
            segments = rng.choice([1, 2, 4])
            fail = rng.choice([NO_FAIL] * 6 + list(range(segments)))
            jobs.append(Job(block, chunk, kind=kind, first_line=16 * quarter,
                            req_line=16 * quarter + rng.randrange(16), segments=segments,
                            fail_seg=fail, label=label + "-lz4-1k-%d" % quarter))

    for label, block, chunk in directed_blocks(rng):
        assert lz4.block.decompress(block, uncompressed_size=len(chunk)) == chunk, label
        jobs.append(Job(block, chunk, kind=KIND_FILL, mode=MODE_TIMING | MODE_DIRECTED, label=label))
        jobs.append(Job(block, chunk, kind=KIND_HOST, req_line=rng.randrange(len(chunk) // 64),
                        segments=rng.choice([1, 2, 4]), label=label + "-host"))

    malformed = malformed_blocks(rng, pages)
    for label, block, chunk in malformed:
        assert model.parse_block(block, len(chunk)).fault is not None, label
        for kind in (KIND_FILL, KIND_HOST):
            jobs.append(Job(block, chunk, kind=kind, req_line=rng.randrange(len(chunk) // 64),
                            label="malformed-" + label))

    # Output completed by a match, then an empty final sequence; the lz4
    # library refuses this end of block, the decoder accepts it
    data = bytearray(rng.randbytes(64))
    for _ in range(1024 - 64):
        data.append(data[-64])
    block = model.serialize([(0, 64, 64, 1024 - 64), (1024, 0, 0, 0)], data)
    for kind in (KIND_FILL, KIND_HOST):
        for tail_delay in (0, 200):
            jobs.append(Job(block, bytes(data), kind=kind, req_line=15, segments=2,
                            check_lz4=False, tail_delay=tail_delay, label="empty-final"))

    # Reset in the middle of a job, then the same job again from reset
    for index in range(6):
        page = pages[rng.randrange(len(pages))]
        block = lz4.block.compress(page, store_size=False)
        jobs.append(Job(block, page, kind=rng.choice([KIND_HOST, KIND_FILL]), req_line=63,
                        reset_cycle=rng.randint(3, 60), label="reset-%d" % index))
        jobs.append(Job(block, page, label="after-reset-%d" % index))

    # Corrected segments: the first pass carries corrupted bytes in the
    # restart segment, and the resend starts at that segment's first byte
    for number in range(0, len(pages), 4):
        page = pages[number]
        block = lz4.block.compress(page, store_size=False)
        for seg in range(4):
            jobs.append(Job(block, page, kind=rng.choice([KIND_HOST, KIND_FILL]),
                            req_line=rng.randrange(64), restart_seg=seg,
                            restart_plan=RESTART_ONCE, label="restart-page-%d-seg-%d" % (number, seg)))
    for number in range(2, len(pages), 4):
        page = pages[number]
        shaped = model.shaped_compress(page)
        jobs.append(Job(shaped, page, kind=rng.choice([KIND_HOST, KIND_FILL]),
                        req_line=rng.randrange(64), restart_seg=rng.randrange(4),
                        restart_plan=RESTART_ONCE, label="restart-shaped-%d" % number))
        quarter = rng.randrange(4)
        chunk = page[quarter * 1024:(quarter + 1) * 1024]
        segments = rng.choice([2, 4])
        jobs.append(Job(lz4.block.compress(chunk, store_size=False), chunk,
                        kind=rng.choice([KIND_HOST, KIND_FILL]), first_line=16 * quarter,
                        req_line=16 * quarter + rng.randrange(16), segments=segments,
                        restart_seg=rng.randrange(segments), restart_plan=RESTART_ONCE,
                        label="restart-1k-%d" % number))
    for label, block, chunk in directed_blocks(rng):
        if not label.startswith(("all-literals", "literal-run-5", "literal-run-9", "match-258-1",
                                 "dense-0", "copy-distance-1")):
            continue
        for plan in (RESTART_ONCE, RESTART_TWICE):
            segments = 4 if len(chunk) == 4096 else 2
            jobs.append(Job(block, chunk, kind=rng.choice([KIND_HOST, KIND_FILL]),
                            req_line=rng.randrange(len(chunk) // 64), segments=segments,
                            restart_seg=rng.randrange(segments), restart_plan=plan,
                            label="restart-" + label))
    for index in range(16):
        page = pages[rng.randrange(len(pages))]
        block = lz4.block.compress(page, store_size=False, acceleration=rng.choice([1, 4]))
        plan = RESTART_TWICE if index % 2 else RESTART_FINAL
        jobs.append(Job(block, page, kind=KIND_HOST if index % 4 < 2 else KIND_FILL,
                        req_line=rng.randrange(64), restart_seg=rng.randrange(4),
                        restart_plan=plan, label="restart-plan-%d-%d" % (plan, index)))

    # Bad offsets at full rate, so the parser is well ahead of the faulty
    # sequence when it is found. The host reads ask for the last line, which
    # is only decided by the final sequence, so they always reach the fault.
    for label, block, chunk in malformed:
        if "offset" not in label:
            continue
        last_line = len(chunk) // 64 - 1
        for kind in (KIND_FILL, KIND_HOST):
            jobs.append(Job(block, chunk, kind=kind, req_line=last_line, mode=MODE_TIMING,
                            label="malformed-full-rate-" + label))

    os.makedirs(args.out, exist_ok=True)
    block_bytes = bytearray()
    expect_bytes = bytearray()
    with open(os.path.join(args.out, "jobs.txt"), "w", encoding="utf-8") as jobs_file, \
            open(os.path.join(args.out, "lines.hex"), "w", encoding="utf-8") as lines_file, \
            open(os.path.join(args.out, "labels.txt"), "w", encoding="utf-8") as labels_file:
        for number, job in enumerate(jobs):
            codes, deadlines, ends, low_segs = line_table(job)
            frame = rng.randrange(256)
            tag = number & 255
            fields = [job.kind, len(job.chunk), job.first_line, job.req_line, frame, tag,
                      len(block_bytes), len(job.block), len(expect_bytes), job.segments] + ends + \
                     [job.mode, job.fail_seg, job.reset_cycle, job.tail_delay, job.restart_seg,
                      job.restart_plan]
            jobs_file.write(" ".join(str(value) for value in fields) + "\n")
            labels_file.write(job.label + "\n")
            for line in range(64):
                code = codes[line] if line < len(codes) else CODE_DATA
                deadline = deadlines[line] if line < len(deadlines) else 0
                low_seg = low_segs[line] if line < len(low_segs) else 0
                lines_file.write("%08x\n" % ((deadline << 16) | (low_seg << 2) | code))
            block_bytes.extend(job.block)
            expect_bytes.extend(job.chunk)
    for name, payload in (("blocks.hex", block_bytes), ("expect.hex", expect_bytes)):
        with open(os.path.join(args.out, name), "w", encoding="utf-8") as handle:
            for value in payload:
                handle.write("%02x\n" % value)
    print("gen_vectors: %d jobs, %d block bytes" % (len(jobs), len(block_bytes)))


if __name__ == "__main__":
    main()
