#!/usr/bin/env python3
"""Check the code construction run: lengths and body sizes against the model,
and every stream written with the unit's lengths decoded by zlib."""
import argparse
import json
import sys
import zlib

from deflate_model import (BitWriter, CL_EXTRA, CL_ORDER, DIST_SYMBOLS, LITLEN_SYMBOLS,
                           block_lengths, body_bits, canonical_codes, header, header_bits,
                           write_block)

HIST_WORDS = 79
SET_ORDER = [1, 2, 3, 4, 0]
PERIOD = 512 / 5
CHUNK_LEN_MAX = (1 << 13) - 1


def model_header(litlen_lengths, dist_lengths):
    """The model's dynamic header as an LSB-first integer and its bit count."""
    hlit, hdist, hclen, symbols, cl_lengths = header(litlen_lengths, dist_lengths)
    writer = BitWriter()
    writer.put(1, 1)
    writer.put(2, 2)
    writer.put(hlit - 257, 5)
    writer.put(hdist - 1, 5)
    writer.put(hclen - 4, 4)
    for position in range(hclen):
        writer.put(cl_lengths[CL_ORDER[position]], 3)
    cl_codes = canonical_codes(cl_lengths)
    for symbol, extra in symbols:
        writer.put_code(*cl_codes[symbol])
        if symbol in CL_EXTRA:
            writer.put(extra, CL_EXTRA[symbol])
    return writer.value, writer.count


def codes_match(codes, litlen_lengths, dist_lengths):
    """Stored bit-reversed codes against the canonical codes of both alphabets."""
    want = canonical_codes(litlen_lengths) + canonical_codes(dist_lengths)
    for symbol in range(LITLEN_SYMBOLS + DIST_SYMBOLS):
        word = codes.get(symbol // 4)
        if word is None:
            return False
        code, length = word[symbol % 4]
        want_code, want_length = want[symbol]
        if length != want_length:
            return False
        if length and int(format(code, "0{}b".format(length))[::-1], 2) != want_code:
            return False
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sets", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args()
    sets = json.load(open(args.sets))
    errors = []
    phases = {}
    ended = False
    for line in open(args.log):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "E":
            ended = True
            continue
        phase = phases.setdefault(int(fields[1]), {"lengths": {}, "sizes": {}, "streams": {},
                                                        "pending_words": {}, "pending_codes": {},
                                                        "written": [], "timing": None})
        if fields[0] == "L":
            number, set_index, word = int(fields[2]), int(fields[3]), int(fields[4])
            phase["lengths"].setdefault(number, []).append((set_index, word,
                                                            [int(v) for v in fields[5:9]]))
        elif fields[0] == "S":
            phase["sizes"][int(fields[2])] = (int(fields[3]), int(fields[4]))
        elif fields[0] == "CW":
            ring, set_index, word = int(fields[2]), int(fields[3]), int(fields[4])
            pairs = [int(v) for v in fields[5:13]]
            phase["pending_codes"].setdefault((ring, set_index), {})[word] = [
                (pairs[2 * lane], pairs[2 * lane + 1]) for lane in range(4)]
        elif fields[0] == "HW":
            ring, set_index, word = int(fields[2]), int(fields[3]), int(fields[4])
            phase["pending_words"].setdefault((ring, set_index), {})[word] = int(fields[5], 16)
        elif fields[0] == "HB":
            key = (int(fields[2]), int(fields[3]))
            phase["written"].append((key, int(fields[4]), phase["pending_words"].pop(key, {}),
                                     phase["pending_codes"].pop(key, {})))
        elif fields[0] == "Z":
            phase["streams"][int(fields[2])] = (int(fields[3]), int(fields[4]))
        elif fields[0] == "T":
            phase["timing"] = [int(v) for v in fields[2:]]
    if not ended:
        errors.append("log has no end marker")

    decoded = 0
    sized = 0
    headers = 0
    for phase_number in (1, 2):
        phase = phases.get(phase_number)
        if phase is None:
            errors.append("phase %d missing" % phase_number)
            continue
        for number, entry in enumerate(sets):
            where = "phase %d set %d (%s)" % (phase_number, number, entry["name"])
            words = phase["lengths"].get(number, [])
            if [word for _, word, _ in words] != list(range(HIST_WORDS)):
                errors.append("%s: length words out of order" % where)
                continue
            if any(set_index != SET_ORDER[number % 5] for set_index, _, _ in words):
                errors.append("%s: wrong set field" % where)
            lengths = [length for _, _, group in words for length in group]
            litlen_lengths = lengths[:LITLEN_SYMBOLS]
            dist_lengths = lengths[LITLEN_SYMBOLS:LITLEN_SYMBOLS + DIST_SYMBOLS]
            if any(lengths[LITLEN_SYMBOLS + DIST_SYMBOLS:]):
                errors.append("%s: length past the distance alphabet" % where)
            expected_litlen, expected_dist = block_lengths(entry["litlen"], entry["dist"])
            if litlen_lengths != expected_litlen or dist_lengths != expected_dist:
                bad = [s for s in range(LITLEN_SYMBOLS) if litlen_lengths[s] != expected_litlen[s]]
                bad += [LITLEN_SYMBOLS + s for s in range(DIST_SYMBOLS)
                        if dist_lengths[s] != expected_dist[s]]
                errors.append("%s: lengths differ at symbols %s" % (where, bad[:8]))
                continue
            expected_bits = body_bits(entry["litlen"], entry["dist"], expected_litlen,
                                      expected_dist)
            size = phase["sizes"].get(number)
            if size is None or size[1] != expected_bits:
                errors.append("%s: body bits %s, expected %d" % (where, size, expected_bits))
            expected_bytes = min(CHUNK_LEN_MAX, (header_bits(litlen_lengths, dist_lengths)
                                                 + expected_bits + 7) // 8)
            stream_size = phase["streams"].get(number)
            if stream_size != (SET_ORDER[number % 5], expected_bytes):
                errors.append("%s: stream size %s, expected %d" % (where, stream_size,
                                                                   expected_bytes))
            else:
                sized += 1
            written = phase["written"][number] if number < len(phase["written"]) else None
            page = number // 5
            want_key = (((page // 2) % 2) * 2 + page % 2, SET_ORDER[number % 5])
            if written is None:
                errors.append("%s: no header written" % where)
            else:
                key, bits, words, codes = written
                want_value, want_bits = model_header(litlen_lengths, dist_lengths)
                full = bits // 128
                value = sum(words.get(1 + index, 0) << (128 * index) for index in range(full))
                value |= words.get(0, 0) << (128 * full)
                if key != want_key:
                    errors.append("%s: header stored at %s, expected %s" % (where, key, want_key))
                elif bits != want_bits or value != want_value or \
                        sorted(words) != list(range(full + 1)):
                    errors.append("%s: header of %d bits differs from the model's %d" % (
                        where, bits, want_bits))
                elif not codes_match(codes, litlen_lengths, dist_lengths):
                    errors.append("%s: stored codes differ from the canonical codes" % where)
                else:
                    headers += 1
            if phase_number == 1 and entry["tokens"] is not None:
                tokens = [t if isinstance(t, int) else tuple(t) for t in entry["tokens"]]
                writer = BitWriter()
                write_block(writer, tokens, litlen_lengths, dist_lengths)
                stream = writer.data()
                bits = header_bits(litlen_lengths, dist_lengths) + expected_bits
                if len(stream) != (bits + 7) // 8 or len(stream) != expected_bytes:
                    errors.append("%s: stream of %d bytes, size model %d bits" % (
                        where, len(stream), bits))
                try:
                    if zlib.decompress(stream, -15) != bytes.fromhex(entry["data"]):
                        errors.append("%s: zlib output differs" % where)
                    decoded += 1
                except zlib.error as error:
                    errors.append("%s: zlib refused the stream: %s" % (where, error))

    timing = phases.get(1, {}).get("timing")
    if timing:
        count, first, last = timing
        per_set = (last - first + 1) / count
        print("code construction: %d sets back to back, %.1f cycles per set, %.0f per page of "
              "five sets (target 512)" % (count, per_set, per_set * 5))
        if per_set * 5 > 512:
            errors.append("MISS: %.1f cycles per page of five sets" % (per_set * 5))
    else:
        errors.append("no timing record")
    print("sets checked: %d per phase, streams decoded by zlib: %d, stream sizes matched: %d, "
          "headers and code tables matched: %d" % (len(sets), decoded, sized, headers))
    for error in errors[:30]:
        print("FAIL " + error)
    if errors:
        print("code_check: FAIL (%d)" % len(errors))
        sys.exit(1)
    print("code_check: PASS")


if __name__ == "__main__":
    main()
