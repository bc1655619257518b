#!/usr/bin/env python3
"""Write the rga_infl testbench jobs: raw Deflate chunks, expected lines and deadlines (fixed seed)."""
import argparse
import os
import random
import zlib

import infl_model as model

KIND_HOST = 0
KIND_FILL = 1
MODE_FULL_RATE = 1
MODE_RANDOM = 2
CODE_DATA = 0
CODE_ERROR = 1
CODE_EITHER = 2
NO_FAIL = 4

# Decoder output time: header and tables, one cycle per two symbols, and the rest
HEADER_CYCLES = 160
TAIL_CYCLES = 23
# Idle bounds less the 24 front- and back-end cycles: L + 720 for 1 KB chunks,
# and the 4 KB bound stated in the Budgets chapter
IDLE_DECODER_CYCLES = {1024: 720 - 24, 4096: 160 + 2049 + 23}

STRATEGIES = [
    (6, zlib.Z_DEFAULT_STRATEGY),
    (9, zlib.Z_DEFAULT_STRATEGY),
    (1, zlib.Z_DEFAULT_STRATEGY),
    (6, zlib.Z_FILTERED),
    (6, zlib.Z_RLE),
    (6, zlib.Z_HUFFMAN_ONLY),
]


def zlib_raw(data, level, strategy):
    compressor = zlib.compressobj(level, zlib.DEFLATED, -15, 8, strategy)
    return compressor.compress(data) + compressor.flush()


def is_single_dynamic(stream, data):
    """One final dynamic block that zlib reads back whole."""
    if not stream or (stream[0] & 7) != 0b101:
        return False
    parsed = model.parse(stream, len(data))
    return parsed.fault is None and bytes(parsed.output) == data


def zlib_dynamic(data, prefer=0):
    order = STRATEGIES[prefer:] + STRATEGIES[:prefer]
    for level, strategy in order:
        stream = zlib_raw(data, level, strategy)
        if is_single_dynamic(stream, data):
            return stream, (level, strategy)
    return None, None


def own_dynamic(data, **options):
    stream = model.encode(model.lz_tokens(data), **options)
    check = zlib.decompressobj(-15)
    assert check.decompress(stream) == data and check.eof, "own encoder disagrees with zlib"
    return stream


def segment_ends(length, count):
    size = -(-length // count) if length else 0
    return [min((index + 1) * size, length) for index in range(count)]


class Job:
    def __init__(self, stream, chunk, kind, first_line=0, req_line=0, segments=1, mode=MODE_FULL_RATE,
                 fail_seg=NO_FAIL, label="", expect_zlib=True, restart_seg=0, restart_rounds=0):
        self.stream = bytes(stream)
        self.chunk = bytes(chunk)
        self.kind = kind
        self.first_line = first_line
        self.req_line = req_line
        self.segments = segments
        self.mode = mode
        self.fail_seg = fail_seg
        self.label = label
        self.expect_zlib = expect_zlib
        # Segment restart_seg fails under correction restart_rounds times, and
        # its last verdict passes unless fail_seg names it
        self.restart_seg = restart_seg
        self.restart_rounds = restart_rounds


def line_table(job):
    """Expected outcome, dependency segment and deadline of every line of the chunk."""
    chunk_len = len(job.chunk)
    lines = chunk_len // 64
    parsed = model.parse(job.stream, chunk_len)
    ends = [8 * end for end in segment_ends(len(job.stream), job.segments)]

    def seg_of(end_bit):
        return sum(1 for index in range(job.segments - 1) if ends[index] < end_bit)

    codes = [CODE_ERROR] * lines
    deadlines = [0] * lines
    if parsed.fault is None:
        assert bytes(parsed.output) == job.chunk
        if job.expect_zlib:
            check = zlib.decompressobj(-15)
            assert check.decompress(job.stream) == job.chunk and check.eof
        symbols = 0
        line = 0
        dependency = [0] * lines
        symbol_count = [0] * lines
        for entry in parsed.entries:
            symbols += entry.symbols
            end = entry.out_start + entry.out_count
            while line < lines and (line + 1) * 64 <= end and line < lines - 1:
                dependency[line] = seg_of(entry.end_bit)
                symbol_count[line] = symbols
                line += 1
            if entry.last:
                dependency[lines - 1] = seg_of(entry.end_bit)
                symbol_count[lines - 1] = symbols
        for index in range(lines):
            failed = job.fail_seg != NO_FAIL and job.fail_seg <= dependency[index]
            codes[index] = CODE_ERROR if failed else CODE_DATA
            deadlines[index] = HEADER_CYCLES + (symbol_count[index] + 1) // 2 + TAIL_CYCLES
        return codes, deadlines, parsed
    for index in range(lines):
        line_end = (index + 1) * 64
        if index == lines - 1:
            codes[index] = CODE_ERROR
        elif line_end <= parsed.fault_out - 2:
            codes[index] = CODE_EITHER if job.fail_seg != NO_FAIL else CODE_DATA
        elif index * 64 >= parsed.fault_out + 2:
            codes[index] = CODE_ERROR
        else:
            codes[index] = CODE_EITHER
    return codes, deadlines, parsed


def write_job(handle, number, job):
    codes, deadlines, parsed = line_table(job)
    chunk_len = len(job.chunk)
    timed = job.mode == MODE_FULL_RATE and job.restart_rounds == 0
    idle = IDLE_DECODER_CYCLES.get(chunk_len, 0) if timed else 0
    if job.kind == KIND_HOST:
        wanted = [job.req_line - job.first_line]
    else:
        wanted = list(range(chunk_len // 64))
    fault = parsed.fault if parsed.fault is not None else 0
    beats = [job.stream[offset:offset + 64] for offset in range(0, len(job.stream), 64)]
    handle.write(f"job {number} {job.kind} {chunk_len} {job.first_line} {job.req_line} {job.segments} "
                 f"{job.mode} {job.fail_seg} {fault} {len(job.stream)} {len(wanted)} {idle} "
                 f"{job.restart_seg} {job.restart_rounds} {job.label}\n")
    for beat in beats:
        handle.write(beat[::-1].hex().rjust(128, "0") + "\n")
    for index in wanted:
        data = job.chunk[index * 64:(index + 1) * 64] if codes[index] != CODE_ERROR else bytes(64)
        if len(data) < 64:
            data = data + bytes(64 - len(data))
        handle.write(f"{index} {codes[index]} {deadlines[index]} {data[::-1].hex()}\n")


def malformed_jobs(pages, rng):
    """Streams that the decoder must reject, each with the fault it must report."""
    chunk = pages[1][:1024]
    tokens = model.lz_tokens(chunk)
    jobs = []

    def add(stream, label, chunk_data=chunk):
        parsed = model.parse(stream, len(chunk_data))
        assert parsed.fault is not None, label
        jobs.append((stream, chunk_data, label))

    good = own_dynamic(chunk)
    add(zlib_raw(chunk, 6, zlib.Z_FIXED), "fixed-block")
    add(zlib_raw(chunk, 0, zlib.Z_DEFAULT_STRATEGY), "stored-block")
    add(bytes([good[0] & 0xfe]) + good[1:], "not-final")
    add(model.encode(tokens, hlit=287, litlen_lengths=huffman_with(tokens, 287)), "hlit-287")
    add(model.encode(tokens, cl_lengths=[4] * 19), "cl-over")
    add(model.encode(tokens, cl_lengths=[5] * 19), "cl-incomplete")
    add(model.encode(tokens, cl_symbols=[(16, 0, 2)] + model.cl_runs(header_lengths(tokens))), "repeat-first")
    lengths = header_lengths(tokens)
    add(model.encode(tokens, cl_symbols=model.cl_runs(lengths)[:-1] + [(18, 127, 7)]), "run-past-end")
    lit = huffman_with(tokens, 286)
    over = list(lit)
    over[[i for i, n in enumerate(over) if n][0]] = 1
    add(model.encode(tokens, litlen_lengths=over), "litlen-over")
    incomplete = list(lit)
    incomplete[max(range(256), key=lambda i: incomplete[i])] += 1
    add(model.encode(tokens, litlen_lengths=incomplete), "litlen-incomplete")
    dist = model.huffman_lengths(dist_freqs(tokens))
    dist_over = list(dist)
    dist_over[[i for i, n in enumerate(dist_over) if n][0]] = 1
    dist_over[[i for i, n in enumerate(dist_over) if n][-1]] = 1
    add(model.encode(tokens, dist_lengths=dist_over), "dist-over")
    no_eob = list(lit)
    no_eob[256] = 0
    add(model.encode(tokens, litlen_lengths=no_eob, symbol_override={'lit': {256: (0, 1)}}), "no-eob-code")
    far = [('L', chunk[0])] + [('M', 3, 2)] + [('L', byte) for byte in chunk[4:1024]]
    add(model.encode(far), "distance-far", chunk)
    add(own_dynamic(chunk + bytes(64)), "overrun")
    add(own_dynamic(chunk[:1000]), "short")
    add(good[:len(good) // 2], "truncated")
    add(good[:-1], "truncated-end")
    # A single distance code of one bit: the unused code 1 is invalid in zlib too
    single = [('L', 0x41)] + [('M', 10, 1)] * 5 + [('L', 0x42)] * 973
    stream = model.encode(single, dist_lengths=[1] + [0] * 29,
                          symbol_override={'dist': {0: (1, 1)}})
    add(stream, "single-dist-bad-code", bytes([0x41] * 51 + [0x42] * 973))
    # Fixed and stored blocks are valid Deflate that the encoder never writes,
    # and the chunk-length faults are valid streams of the wrong length
    valid_deflate = {"fixed-block", "stored-block", "overrun", "short"}
    for stream, chunk_data, label in jobs:
        if label in valid_deflate:
            continue
        check = zlib.decompressobj(-15)
        try:
            out = check.decompress(stream)
            zlib_ok = check.eof and out == chunk_data
        except zlib.error:
            zlib_ok = False
        assert not zlib_ok, f"zlib accepts malformed {label}"
    return jobs


def dist_freqs(tokens):
    freqs = [0] * 30
    for token in tokens:
        if token[0] == 'M':
            freqs[model.dist_symbol(token[2])] += 1
    return freqs


def huffman_with(tokens, size):
    freqs = [0] * size
    for token in tokens:
        if token[0] == 'L':
            freqs[token[1]] += 1
        else:
            freqs[257 + model.length_symbol(token[1])] += 1
    freqs[256] += 1
    return model.huffman_lengths(freqs)


def header_lengths(tokens):
    lit = huffman_with(tokens, 286)
    dist = model.huffman_lengths(dist_freqs(tokens))
    if not any(dist):
        dist[0] = 1
    hlit = max(257, max(i + 1 for i, n in enumerate(lit) if n))
    hdist = max(1, max(i + 1 for i, n in enumerate(dist) if n))
    return lit[:hlit] + dist[:hdist]


def single_symbol_jobs():
    """Alphabets with one symbol, which zlib accepts."""
    jobs = []
    run = bytes([0x5a]) * 1024
    tokens = [('L', 0x5a)] + [('M', 258, 1)] * 3 + [('M', 249, 1)]
    stream = model.encode(tokens, dist_lengths=[1] + [0] * 29)
    jobs.append((stream, run, "single-dist-code"))
    pattern = bytes([0x11, 0x22]) * 512
    tokens = [('L', 0x11), ('L', 0x22)] + [('M', 254, 2)] * 4 + [('M', 6, 2)]
    stream = model.encode(tokens, dist_lengths=[0, 1] + [0] * 28)
    jobs.append((stream, pattern, "single-dist-code-2"))
    literals = bytes(range(256)) * 4
    tokens = [('L', byte) for byte in literals]
    stream = model.encode(tokens, dist_lengths=[0] * 30, hdist=1)
    jobs.append((stream, literals, "no-dist-code"))
    zeros = bytes(1024)
    stream, _ = zlib_dynamic(zeros)
    if stream is None:
        stream = own_dynamic(zeros)
    jobs.append((stream, zeros, "zero-chunk"))
    for stream, chunk, label in jobs:
        check = zlib.decompressobj(-15)
        assert check.decompress(stream) == chunk and check.eof, label
    return jobs


def restart_jobs(pages, rng):
    """Resends after a segment fails under correction, with the first pass corrupted."""
    jobs = []

    def add(stream, chunk, kind, req, segments, seg, rounds, label, final_fail=False, mode=MODE_RANDOM):
        fail = seg if final_fail else NO_FAIL
        if kind == KIND_HOST and req is None:
            req = rng.randrange(len(chunk) // 64)
        jobs.append(Job(stream, chunk, kind, 0, req or 0, segments, mode, fail, label=label,
                        restart_seg=seg, restart_rounds=rounds))

    # Every fourth page at each of its four segments
    for number in range(0, len(pages), 4):
        page = pages[number]
        stream, _ = zlib_dynamic(page, prefer=number % len(STRATEGIES))
        if stream is None:
            stream = own_dynamic(page)
        for seg in range(4):
            kind = rng.choice([KIND_HOST, KIND_FILL])
            mode = MODE_FULL_RATE if seg % 2 else MODE_RANDOM
            add(stream, page, kind, None, 4, seg, 1, f"p{number}-restart{seg}", mode=mode)
    # 1 KB chunks in two or four segments at a random segment, once or twice
    for number, page in enumerate(pages):
        quarter = number % 4
        chunk = page[quarter * 1024:(quarter + 1) * 1024]
        stream, _ = zlib_dynamic(chunk, prefer=(quarter + 1) % len(STRATEGIES))
        if stream is None:
            stream = own_dynamic(chunk)
        segments = 2 if number % 2 else 4
        seg = rng.randrange(segments)
        rounds = 1 + number % 2
        kind = KIND_FILL if number % 3 else KIND_HOST
        add(stream, chunk, kind, 15 if number % 5 == 0 else None, segments, seg, rounds,
            f"p{number}q{quarter}-restart{seg}x{rounds}")
    # Failing twice under correction and then for good
    for number in range(1, len(pages), 6):
        page = pages[number]
        stream, _ = zlib_dynamic(page)
        if stream is None:
            stream = own_dynamic(page)
        seg = rng.randrange(4)
        add(stream, page, KIND_FILL, None, 4, seg, 2, f"p{number}-restart{seg}-final-fail", final_fail=True)
    # Short streams, whose segment boundaries fall inside the header
    short = [(bytes(4096), "zero"), (bytes([0x5a]) * 4096, "run"),
             (bytes(range(256)) * 16, "ramp"), (bytes([0x11, 0x22]) * 2048, "pair")]
    for chunk, name in short:
        stream, _ = zlib_dynamic(chunk)
        if stream is None:
            stream = own_dynamic(chunk)
        for seg in range(4):
            for kind in (KIND_FILL, KIND_HOST):
                add(stream, chunk, kind, 63 if kind == KIND_HOST else None, 4, seg, 1 + seg % 2,
                    f"{name}-restart{seg}-{'fill' if kind == KIND_FILL else 'host'}")
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--corpus", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=12)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    with open(args.corpus, "rb") as handle:
        corpus = handle.read()
    pages = [corpus[offset:offset + 4096] for offset in range(0, len(corpus), 4096)]
    jobs = []
    own_count = 0

    for number, page in enumerate(pages):
        for quarter in range(4):
            chunk = page[quarter * 1024:(quarter + 1) * 1024]
            stream, _ = zlib_dynamic(chunk, prefer=quarter % len(STRATEGIES))
            if stream is None:
                stream = own_dynamic(chunk)
                own_count += 1
            first = 16 * quarter
            segments = [1, 2, 4][(number + quarter) % 3]
            jobs.append(Job(stream, chunk, KIND_FILL, first, 0, segments, MODE_FULL_RATE,
                            label=f"p{number}q{quarter}-fill"))
            req = first + rng.randrange(16)
            jobs.append(Job(stream, chunk, KIND_HOST, first, req, segments, MODE_FULL_RATE,
                            label=f"p{number}q{quarter}-host"))
            jobs.append(Job(stream, chunk, KIND_HOST, first, first + 15, segments, MODE_FULL_RATE,
                            label=f"p{number}q{quarter}-last"))
            fail = rng.randrange(segments) if rng.random() < 0.3 else NO_FAIL
            jobs.append(Job(stream, chunk, KIND_FILL, first, 0, segments, MODE_RANDOM, fail,
                            label=f"p{number}q{quarter}-random"))
        stream, _ = zlib_dynamic(page, prefer=number % len(STRATEGIES))
        if stream is None:
            stream = own_dynamic(page)
            own_count += 1
        jobs.append(Job(stream, page, KIND_FILL, 0, 0, 4, MODE_FULL_RATE, label=f"p{number}-fill4k"))
        jobs.append(Job(stream, page, KIND_HOST, 0, 63, 4, MODE_FULL_RATE, label=f"p{number}-last4k"))
        fail = rng.randrange(4) if rng.random() < 0.3 else NO_FAIL
        jobs.append(Job(stream, page, KIND_HOST, 0, rng.randrange(64), 4, MODE_RANDOM, fail,
                        label=f"p{number}-host4k"))

    jobs += restart_jobs(pages, rng)

    for stream, chunk, label in single_symbol_jobs():
        jobs.append(Job(stream, chunk, KIND_FILL, 0, 0, 1, MODE_FULL_RATE, label=label))
        jobs.append(Job(stream, chunk, KIND_HOST, 0, 15, 2, MODE_RANDOM, label=label + "-host"))

    for stream, chunk, label in malformed_jobs(pages, rng):
        jobs.append(Job(stream, chunk, KIND_FILL, 0, 0, 2, MODE_FULL_RATE, label=label,
                        expect_zlib=False))
        jobs.append(Job(stream, chunk, KIND_HOST, 0, 15, 1, MODE_RANDOM, label=label + "-host",
                        expect_zlib=False))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "jobs.txt"), "w") as handle:
        for number, job in enumerate(jobs):
            write_job(handle, number, job)
    print(f"infl vectors: {len(jobs)} jobs, {own_count} chunks written by the model's encoder")


if __name__ == "__main__":
    main()
