#!/usr/bin/env python3
"""Check the rga_lzc testbench dump against Python models written from the specification."""
import argparse
import sys
from pathlib import Path

import lz4.block

PAGE_BYTES = 4096
CHUNK_BYTES = 1024
LANES = 8
BEATS = PAGE_BYTES // LANES
MATCH_MIN = 4
MATCH_MAX = 258
DIST_MAX = 4095
LAST_LITERALS = 5
MFLIMIT = 12
DECODER_BYTES = 32
DECODER_SEQUENCES = 4
SHAPE_SLACK = 4
RATIO_TARGET = 1.15
CYCLES_TARGET = 512
HIST_LITLEN_SYMBOLS = 286
HIST_SYMBOLS = HIST_LITLEN_SYMBOLS + 30
HIST_WORDS = (HIST_SYMBOLS + 3) // 4

LITERAL, MATCH, COVERED = 0, 1, 2


class Failures:
    def __init__(self):
        self.count = 0

    def add(self, message):
        self.count += 1
        if self.count <= 40:
            print(f"FAIL: {message}")


def decode_lanes(text):
    value = int(text, 16)
    lanes = []
    for lane in range(LANES):
        field = (value >> (23 * lane)) & ((1 << 23) - 1)
        lanes.append((field >> 21, (field >> 12) & 0x1FF, field & 0xFFF))
    return lanes


def tokens_of(lanes, data, start, end, fail, where):
    """Turn per-byte lanes of [start, end) into literal and match tokens."""
    tokens = []
    position = start
    while position < end:
        kind, length, distance = lanes[position]
        if kind == LITERAL:
            tokens.append(("L", data[position]))
            position += 1
        elif kind == MATCH:
            tokens.append(("M", length, distance, position))
            for covered in range(position + 1, min(position + length, end)):
                if lanes[covered][0] != COVERED:
                    fail.add(f"{where}: byte {covered} inside match at {position} is not covered")
            position += max(length, 1)
        else:
            fail.add(f"{where}: covered byte {position} outside a match")
            position += 1
    return tokens


def check_legal(tokens, start, end, fail, where):
    block = end - start
    for token in tokens:
        if token[0] != "M":
            continue
        _, length, distance, position = token
        offset = position - start
        if not MATCH_MIN <= length <= MATCH_MAX:
            fail.add(f"{where}: match at {position} has length {length}")
        if not 1 <= distance <= min(DIST_MAX, offset):
            fail.add(f"{where}: match at {position} has distance {distance} at block offset {offset}")
        if offset + length > block - LAST_LITERALS:
            fail.add(f"{where}: match at {position} runs into the last {LAST_LITERALS} bytes")
        if offset > block - MFLIMIT:
            fail.add(f"{where}: match at {position} starts within {MFLIMIT} bytes of the end")


def reconstruct(tokens):
    out = bytearray()
    for token in tokens:
        if token[0] == "L":
            out.append(token[1])
        else:
            _, length, distance, _ = token
            for _ in range(length):
                out.append(out[-distance])
    return bytes(out)


def sequences_of(tokens):
    """(literal bytes, match length, distance) per LZ4 sequence, the last one with no match."""
    sequences = []
    literals = bytearray()
    for token in tokens:
        if token[0] == "L":
            literals.append(token[1])
        else:
            sequences.append((bytes(literals), token[1], token[2]))
            literals = bytearray()
    sequences.append((bytes(literals), 0, 0))
    return sequences


def lz4_length(value):
    out = bytearray()
    while value >= 255:
        out.append(255)
        value -= 255
    out.append(value)
    return out


def serialize(sequences):
    out = bytearray()
    for literals, length, distance in sequences:
        literal_count = len(literals)
        match_code = length - MATCH_MIN if length else 0
        token = (min(literal_count, 15) << 4) | (min(match_code, 15) if length else 0)
        out.append(token)
        if literal_count >= 15:
            out += lz4_length(literal_count - 15)
        out += literals
        if length:
            out += distance.to_bytes(2, "little")
            if match_code >= 15:
                out += lz4_length(match_code - 15)
    return bytes(out)


def decoder_cycles(sequences):
    """Cycle (1-based) of every output byte under the LZ4 decoder cycle model."""
    cycles = []
    cycle = 0
    used = DECODER_BYTES
    touched = set()
    for index, (literals, length, _) in enumerate(sequences):
        for _ in range(len(literals) + length):
            if used == DECODER_BYTES or (index not in touched and len(touched) == DECODER_SEQUENCES):
                cycle += 1
                used = 0
                touched = set()
            used += 1
            touched.add(index)
            cycles.append(cycle)
    return cycles


def check_shaping(sequences, fail, where):
    cycles = decoder_cycles(sequences)
    emitted = 0
    worst = -99
    for literals, length, _ in sequences:
        emitted += len(literals) + length
        if length:
            excess = cycles[emitted - 1] - (emitted + DECODER_BYTES - 1) // DECODER_BYTES
            worst = max(worst, excess)
            if excess > SHAPE_SLACK:
                fail.add(f"{where}: sequence ending at byte {emitted} leaves in cycle "
                         f"{cycles[emitted - 1]}, {excess} over the ideal")
    return worst


def length_code(length):
    if length == 258:
        return 285
    value = length - 3
    if value < 8:
        return 257 + value
    extra = value.bit_length() - 3
    return 257 + 4 * (extra + 1) + ((value >> extra) & 3)


def distance_code(distance):
    value = distance - 1
    if value < 4:
        return value
    extra = value.bit_length() - 2
    return 2 * extra + 2 + ((value >> extra) & 1)


def histogram(tokens):
    counts = [0] * HIST_SYMBOLS
    for token in tokens:
        if token[0] == "L":
            counts[token[1]] += 1
        else:
            counts[length_code(token[1])] += 1
            counts[286 + distance_code(token[2])] += 1
    return counts


def check_page(page, beats, fail, where):
    """Check one output page; returns the 4 KB LZ4 size, stream tokens and worst shaping excess."""
    data = b"".join(bytes.fromhex(beat["data"])[::-1] for beat in beats)
    if data != page:
        fail.add(f"{where}: data field differs from the page")
    zero_expected = page == bytes(PAGE_BYTES)
    if beats[-1]["zero"] != zero_expected:
        fail.add(f"{where}: zero flag {beats[-1]['zero']}, expected {zero_expected}")
    result = {}
    for stream, field in (("4k", "lanes_4k"), ("1k", "lanes_1k")):
        lanes = [lane for beat in beats for lane in decode_lanes(beat[field])]
        block = PAGE_BYTES if stream == "4k" else CHUNK_BYTES
        blocks = []
        worst = -99
        size = 0
        for start in range(0, PAGE_BYTES, block):
            end = start + block
            label = f"{where} {stream} block at {start}"
            tokens = tokens_of(lanes, page, start, end, fail, label)
            check_legal(tokens, start, end, fail, label)
            if reconstruct(tokens) != page[start:end]:
                fail.add(f"{label}: tokens do not rebuild the block")
            sequences = sequences_of(tokens)
            stored = serialize(sequences)
            try:
                decoded = lz4.block.decompress(stored, uncompressed_size=block)
            except Exception as error:  # the library raises its own error types
                decoded = None
                fail.add(f"{label}: lz4 rejects the block ({error})")
            if decoded is not None and decoded != page[start:end]:
                fail.add(f"{label}: lz4 decodes a different block")
            worst = max(worst, check_shaping(sequences, fail, label))
            size += len(stored)
            blocks.append(tokens)
        result[stream] = (size, blocks, worst)
    return result


def unshaped_sizes(found, pages, count):
    """LZ4 size of the 4 KB streams with every match the parser found kept."""
    total = 0
    for index in range(count):
        page = pages[index]
        matches = sorted((start, finish, distance) for page_index, start, finish, distance in found
                         if page_index == index)
        tokens = []
        position = 0
        for start, finish, distance in matches:
            tokens += [("L", page[offset]) for offset in range(position, start)]
            tokens.append(("M", finish - start, distance, start))
            position = finish
        tokens += [("L", page[offset]) for offset in range(position, PAGE_BYTES)]
        total += len(serialize(sequences_of(tokens)))
    return total


def parse_dump(path):
    phases = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        if tag == "B":
            phase = int(fields[1])
            phases.setdefault(phase, {"beats": [], "hists": [], "timing": None})
            phases[phase]["beats"].append({
                "beat": int(fields[2]), "last": fields[3] == "1", "zero": fields[4] == "1",
                "page": int(fields[5]), "frame": int(fields[6]), "data": fields[7],
                "lanes_4k": fields[8], "lanes_1k": fields[9],
            })
        elif tag == "H":
            phase = int(fields[1])
            phases.setdefault(phase, {"beats": [], "hists": [], "timing": None})
            phases[phase]["hists"].append([int(value) for value in fields[2:]])
        elif tag == "S":
            phase = int(fields[1])
            phases.setdefault(phase, {"beats": [], "hists": [], "timing": None})
            phases[phase].setdefault("found", []).append([int(value) for value in fields[2:]])
        elif tag == "T":
            phases[int(fields[1])]["timing"] = [int(value) for value in fields[2:]]
    return phases


def group_pages(beats, fail, where):
    pages = []
    current = []
    for beat in beats:
        if beat["beat"] != len(current):
            fail.add(f"{where}: beat {beat['beat']} out of order after {len(current)} beats")
            current = []
            continue
        current.append(beat)
        if len(current) == BEATS:
            if not beat["last"]:
                fail.add(f"{where}: beat 511 without last")
            pages.append(current)
            current = []
    return pages, len(current)


def check_histograms(phase_data, streams, fail, where):
    """Every closed histogram must equal the counts of the tokens it covers."""
    records = phase_data["hists"]
    if len(records) % HIST_WORDS:
        fail.add(f"{where}: {len(records)} histogram words is not a whole number of histograms")
        return 0
    seen = {}
    checked = 0
    for first in range(0, len(records), HIST_WORDS):
        block = records[first : first + HIST_WORDS]
        set_index = block[0][1]
        counts = []
        for word_index, record in enumerate(block):
            if record[1] != set_index or record[2] != word_index:
                fail.add(f"{where}: histogram read out of sequence")
            counts += record[3:7]
        counts = counts[:HIST_SYMBOLS]
        totals = (sum(counts[:HIST_LITLEN_SYMBOLS]), sum(counts[HIST_LITLEN_SYMBOLS:]))
        if tuple(block[0][7:9]) != totals:
            fail.add(f"{where}: set {set_index} totals {block[0][7:9]}, counts sum to {totals}")
        page_index = seen.get(set_index, 0)
        seen[set_index] = page_index + 1
        if page_index >= len(streams):
            fail.add(f"{where}: histogram for page {page_index} that never left")
            continue
        if set_index == 0:
            tokens = streams[page_index]["4k"][1][0]
        else:
            tokens = streams[page_index]["1k"][1][set_index - 1]
        expected = histogram(tokens)
        if counts != expected:
            bad = [symbol for symbol in range(HIST_SYMBOLS) if counts[symbol] != expected[symbol]]
            fail.add(f"{where}: page {page_index} set {set_index} histogram differs at symbols {bad[:6]}")
        checked += 1
    expected_sets = 5 * len(streams)
    if checked != expected_sets:
        fail.add(f"{where}: {checked} histograms read, expected {expected_sets}")
    return checked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pages", required=True)
    parser.add_argument("--labels", required=True)
    parser.add_argument("--dump", required=True)
    parser.add_argument("--corpus-count", type=int, default=48)
    args = parser.parse_args()

    raw = Path(args.pages).read_bytes()
    pages = [raw[offset : offset + PAGE_BYTES] for offset in range(0, len(raw), PAGE_BYTES)]
    labels = Path(args.labels).read_text().split()
    phases = parse_dump(args.dump)
    fail = Failures()

    # Pages finished before the mid-traffic reset must still be right
    reset_pages, _ = group_pages(phases.get(0, {"beats": []})["beats"], fail, "reset phase")
    for index, beats in enumerate(reset_pages):
        check_page(pages[index], beats, fail, f"reset phase page {index}")
    print(f"reset phase: {len(reset_pages)} whole pages out before the reset, checked")

    results = {}
    for phase, name in ((1, "full-rate"), (2, "backpressure")):
        data = phases.get(phase)
        if data is None:
            fail.add(f"phase {name} produced no output")
            continue
        grouped, leftover = group_pages(data["beats"], fail, name)
        expected_pages = data["timing"][0] if data["timing"] else len(pages)
        if len(grouped) != expected_pages or leftover:
            fail.add(f"{name}: {len(grouped)} pages and {leftover} extra beats, expected {expected_pages}")
        streams = []
        for index, beats in enumerate(grouped[:expected_pages]):
            where = f"{name} page {index} ({labels[index]})"
            if beats[0]["page"] != phase * 4096 + index or beats[0]["frame"] != index % 256:
                fail.add(f"{where}: job sideband {beats[0]['page']}/{beats[0]['frame']}")
            streams.append(check_page(pages[index], beats, fail, where))
        histograms = check_histograms(data, streams, fail, name)
        results[phase] = (streams, data["timing"], histograms)

    if 1 in results:
        streams, timing, histograms = results[1]
        corpus = min(args.corpus_count, len(streams))
        ours = sum(streams[index]["4k"][0] for index in range(corpus))
        ours_1k = sum(streams[index]["1k"][0] for index in range(corpus))
        reference = sum(len(lz4.block.compress(pages[index], store_size=False)) for index in range(corpus))
        ratio = ours / reference
        worst_4k = max(stream["4k"][2] for stream in streams)
        worst_1k = max(stream["1k"][2] for stream in streams)
        print(f"corpus ({corpus} pages): 4 KB LZ4 stream {ours} bytes, lz4 default {reference} bytes, "
              f"ratio {ratio:.3f} (target at most {RATIO_TARGET})")
        print(f"corpus 1 KB LZ4 streams {ours_1k} bytes")
        found = unshaped_sizes(phases[1].get("found", []), pages, corpus)
        print(f"corpus 4 KB stream before shaping {found} bytes, ratio {found / reference:.3f}")
        print(f"shaping: worst excess over ceil(E/32) is {worst_4k} cycles (4 KB) and "
              f"{worst_1k} cycles (1 KB), limit {SHAPE_SLACK}")
        if ratio > RATIO_TARGET:
            print(f"MISS: corpus ratio {ratio:.3f} is above {RATIO_TARGET}")
        if timing:
            count, first, last, first_line, last_line = timing
            per_page = (last - first + 1) / count
            per_page_in = (last_line - first_line + 8) / count
            print(f"throughput: {count} pages back to back, {per_page_in:.1f} cycles per page taken in "
                  f"and {per_page:.1f} from first to last beat out (target {CYCLES_TARGET})")
            if per_page_in > CYCLES_TARGET:
                print(f"MISS: {per_page_in:.1f} cycles per page is above {CYCLES_TARGET}")
        print(f"histograms checked: {histograms} (full rate), {results.get(2, (0, 0, 0))[2]} (backpressure)")
        for index in range(len(streams)):
            mine = streams[index]["4k"][0]
            theirs = len(lz4.block.compress(pages[index], store_size=False))
            print(f"  page {index:2d} {labels[index]:<22s} 4k {mine:5d} 1k {streams[index]['1k'][0]:5d} "
                  f"lz4 {theirs:5d} ({mine / theirs:.2f})")

    if fail.count:
        print(f"check_lzc: {fail.count} failures")
        sys.exit(1)
    print("check_lzc: PASS")


if __name__ == "__main__":
    main()
