#!/usr/bin/env python3
"""Check the encoder testbench log against the reference model's expectations."""
import argparse
import json
import sys

import zlib

import lz4.block

from enc_model import (CHUNK_BYTES, MODE_DEFL_1K, MODE_DEFL_4K, MODE_NAMES, MODE_RAW, MODE_ZERO,
                       PAGE_BYTES, slab_class)

TARGET_CYCLES_PER_PAGE = 512


def unpack_entry(value):
    entry = int(value, 16)
    fields = {"mode": entry & 7, "seg_log2": (entry >> 3) & 3, "poison": (entry >> 5) & 1,
              "sub": (entry >> 6) & 7, "start_stripe": (entry >> 9) & 0xffffffff,
              "class": (entry >> 41) & 0x7f, "reserved": entry >> 100}
    fields["chunk_len"] = [(entry >> (48 + 13 * c)) & 0x1fff for c in range(4)]
    return fields


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--expect", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args()
    expect = json.load(open(args.expect))
    pages, phases = expect["pages"], expect["phases"]

    failures = []
    heads, beats, withdraws, requests, grants, candidates = {}, {}, {}, {}, {}, {}
    page_phase_reset = set()
    throughput = []
    phase = None
    reset_phase = None
    ended = False
    for line in open(args.log):
        fields = line.split()
        tag = fields[0]
        if tag == "P":
            phase = int(fields[1])
        elif tag == "R":
            reset_phase = phase
            first, count = phases[phase]["first"], phases[phase]["count"]
            for index in range(first, first + count):
                page_phase_reset.add(index)
                # Output cut by the reset is not judged
                if index in beats and not (beats[index] and beats[index][-1][2]):
                    beats.pop(index, None)
                    heads.pop(index, None)
        elif tag == "Q":
            requests.setdefault(int(fields[1]), []).append(int(fields[2]))
        elif tag == "G":
            grants[int(fields[1])] = [int(x) for x in fields[2:]]
        elif tag == "H":
            index = int(fields[1])
            if index in heads:
                failures.append(f"page {index}: second header")
            heads[index] = (int(fields[2]), unpack_entry(fields[3]), int(fields[4]),
                            int(fields[5], 16))
            beats.setdefault(index, [])
        elif tag == "B":
            index = int(fields[1])
            count, chunk_last, page_last = int(fields[2]), int(fields[3]), int(fields[4])
            data = bytes.fromhex(fields[5])[::-1][:count]
            beats.setdefault(index, []).append((data, chunk_last, page_last))
        elif tag == "D":
            candidates[int(fields[1])] = [int(x) for x in fields[2:7]]
        elif tag == "W":
            withdraws[int(fields[1])] = int(fields[2])
        elif tag == "T":
            throughput.append((int(fields[1]), float(fields[2]), float(fields[3]),
                               float(fields[4])))
        elif tag == "E":
            ended = True
    if not ended:
        failures.append("log has no end marker")

    checked = {"pages": 0, "chunks": 0, "withdrawn": 0, "poisoned": 0, "modes": [0] * 6,
               "candidates": 0, "inflated": 0}
    for index, page in enumerate(pages):
        data = bytes.fromhex(page["data"])
        name = f"page {index} ({phases[page['phase']]['name']} {page['kind']})"
        done = index in heads or index in withdraws
        if index in page_phase_reset and not done:
            continue
        if index in candidates:
            want = [page["deflate_4k"]] + page["deflate_1k"]
            if candidates[index] != want:
                failures.append(f"{name}: Deflate stream sizes {candidates[index]}, model {want}")
            checked["candidates"] += 1
        else:
            failures.append(f"{name}: no Deflate candidate sizes at selection")
        if page["withdraw"] and page["mode"] != MODE_ZERO:
            if index not in withdraws or index in heads:
                failures.append(f"{name}: expected a withdraw and no header")
            elif withdraws[index] != page["frame"]:
                failures.append(f"{name}: withdraw frame {withdraws[index]}")
            else:
                checked["withdrawn"] += 1
            continue
        if index in withdraws:
            failures.append(f"{name}: unexpected withdraw")
            continue
        if index not in heads:
            failures.append(f"{name}: no header")
            continue
        frame, entry, mask_valid, mask = heads[index]
        expected = {"mode": page["mode"], "seg_log2": page["seg_log2"], "class": page["class"],
                    "chunk_len": page["chunk_len"], "poison": int(page["poison"] != 0),
                    "reserved": 0}
        if (mask_valid, mask if mask_valid else 0) != (int(page["poison"] != 0), page["poison"]):
            failures.append(f"{name}: line-poison mask {mask_valid} {mask:016x}, expected "
                            f"{page['poison']:016x}")
        if page["poison"]:
            checked["poisoned"] += 1
        if page["mode"] == MODE_ZERO:
            expected.update({"sub": 0, "start_stripe": 0})
            if index in requests:
                failures.append(f"{name}: zero page asked for a slab")
        else:
            granted = grants.get(index)
            if granted is None or requests.get(index) != [page["class"]]:
                failures.append(f"{name}: slab request {requests.get(index)} grant {granted}")
                continue
            expected.update({"sub": granted[1], "start_stripe": granted[2]})
        if frame != page["frame"]:
            failures.append(f"{name}: frame {frame} expected {page['frame']}")
        for key, value in expected.items():
            if entry[key] != value:
                failures.append(f"{name}: {key} {entry[key]} expected {value} "
                                f"(mode {MODE_NAMES[page['mode']]})")
        # Chunks from the beats
        chunks, current = [], bytearray()
        page_last_seen = 0
        for position, (chunk_data, chunk_last, page_last) in enumerate(beats.get(index, [])):
            current += chunk_data
            if page_last_seen:
                failures.append(f"{name}: beat after page_last")
            if chunk_last:
                chunks.append(bytes(current))
                current = bytearray()
            page_last_seen = page_last
        if current:
            failures.append(f"{name}: {len(current)} bytes after the last chunk_last")
        if page["mode"] == MODE_ZERO:
            if chunks:
                failures.append(f"{name}: zero page sent {len(chunks)} chunks")
        else:
            if not page_last_seen:
                failures.append(f"{name}: no page_last")
            deflate = page["mode"] in (MODE_DEFL_4K, MODE_DEFL_1K)
            if page["mode"] == MODE_RAW:
                want = [data[c * CHUNK_BYTES:(c + 1) * CHUNK_BYTES] for c in range(4)]
            elif page["mode"] == MODE_DEFL_4K:
                want = [bytes.fromhex(page["stream_4k"])]
            elif page["mode"] == MODE_DEFL_1K:
                want = [bytes.fromhex(b) for b in page["streams_1k"]]
            elif entry["chunk_len"][1] == 0 and page["mode"] == 2:
                want = [bytes.fromhex(page["block_4k"])]
            else:
                want = [bytes.fromhex(b) for b in page["blocks_1k"]]
            if len(chunks) != len(want):
                failures.append(f"{name}: {len(chunks)} chunks, expected {len(want)}")
                continue
            for number, chunk in enumerate(chunks):
                if len(chunk) != entry["chunk_len"][number]:
                    failures.append(f"{name}: chunk {number} has {len(chunk)} bytes, header "
                                    f"says {entry['chunk_len'][number]}")
                if chunk != want[number]:
                    failures.append(f"{name}: chunk {number} differs from the reference "
                                    f"{'Deflate' if deflate else 'LZ4'} writer")
                if deflate:
                    size = PAGE_BYTES if len(chunks) == 1 else CHUNK_BYTES
                    try:
                        plain = zlib.decompress(chunk, -15)
                    except zlib.error as error:
                        failures.append(f"{name}: zlib refuses chunk {number}: {error}")
                        continue
                    if plain != data[number * size:(number + 1) * size]:
                        failures.append(f"{name}: chunk {number} inflates to other data")
                    checked["inflated"] += 1
                elif page["mode"] != MODE_RAW:
                    size = PAGE_BYTES if len(chunks) == 1 else CHUNK_BYTES
                    try:
                        plain = lz4.block.decompress(chunk, uncompressed_size=size)
                    except Exception as error:  # pylint: disable=broad-except
                        failures.append(f"{name}: chunk {number} does not decode: {error}")
                        continue
                    if plain != data[number * size:(number + 1) * size]:
                        failures.append(f"{name}: chunk {number} decodes to other data")
                checked["chunks"] += 1
            expanded = sum(entry["chunk_len"]) + 4 * (1 << entry["seg_log2"]) * len(chunks)
            if page["mode"] != MODE_RAW and slab_class(expanded) != entry["class"]:
                failures.append(f"{name}: class {entry['class']} against the stripe-count formula")
        checked["pages"] += 1
        checked["modes"][page["mode"]] += 1

    expected_done = sum(1 for i in range(len(pages)) if i not in page_phase_reset)
    done = sum(1 for i in range(len(pages)) if (i in heads or i in withdraws)
               and i not in page_phase_reset)
    if done != expected_done:
        failures.append(f"{done} of {expected_done} pages finished outside the reset phase")

    print(f"enc_check: {checked['pages']} pages checked, {checked['chunks']} chunks decoded "
          f"bit-exact, {checked['withdrawn']} withdrawn, {checked['poisoned']} raw with a "
          f"line-poison mask")
    print(f"enc_check: {checked['inflated']} Deflate chunks inflated by zlib to their page bytes")
    print(f"enc_check: Deflate candidate sizes of {checked['candidates']} pages equal to the "
          f"model's streams")
    print("enc_check: modes " + ", ".join(f"{MODE_NAMES[m]} {n}"
                                          for m, n in enumerate(checked["modes"]) if n))
    if reset_phase is None:
        failures.append("no reset in mid-traffic was logged")
    for phase_index, input_rate, output_rate, latency in throughput:
        name = phases[phase_index]["name"]
        verdict = "ok" if max(input_rate, output_rate) <= TARGET_CYCLES_PER_PAGE else "MISSED"
        print(f"enc_check: throughput {name:10s} input {input_rate:7.2f} output {output_rate:7.2f} "
              f"cycles per page, target {TARGET_CYCLES_PER_PAGE} ({verdict}), last beat in to "
              f"page out {latency:.0f} cycles")
        if verdict != "ok":
            failures.append(f"{name}: throughput target missed")
    if not throughput:
        failures.append("no throughput measurement in the log")
    for failure in failures[:40]:
        print(f"enc_check: FAIL {failure}")
    if failures:
        print(f"enc_check: FAIL ({len(failures)} failures)")
        sys.exit(1)
    print("enc_check: PASS")


if __name__ == "__main__":
    main()
