#!/usr/bin/env python3
"""Seeded case generator and post-run checker for the integrity testbench.

integ_cases.py gen DIR   writes the case files into DIR
integ_cases.py check DIR checks the testbench dumps in DIR
"""
import random
import sys

import crc32c
import reedsolo

import integ_ref as ref

SEED = 20261220
FAST_PAGES = 12


def hexbytes(data):
    return " ".join(f"{b:02x}" for b in data)


# ---------------------------------------------------------------- CRC and RS
def gen_blocks(rng, folder):
    messages = [bytes(rng.getrandbits(8) for _ in range(n)) for n in range(201)]
    messages += [bytes(rng.getrandbits(8) for _ in range(n)) for n in (1024, 1040, 4096)]
    messages += [bytes(64), bytes([0xFF] * 37)]
    with open(f"{folder}/crc_cases.txt", "w", encoding="utf-8") as out:
        out.write(f"{len(messages):x}\n")
        for msg in messages:
            out.write(f"{len(msg):x} {hexbytes(msg)}\n")
    words = [bytes(64), bytes([0xFF] * 64)]
    words += [bytes(rng.getrandbits(8) for _ in range(64)) for _ in range(300)]
    with open(f"{folder}/rs_cases.txt", "w", encoding="utf-8") as out:
        out.write(f"{len(words):x}\n")
        for word in words:
            out.write(hexbytes(word) + "\n")
    return messages, words


def read_tokens(path):
    with open(path, encoding="utf-8") as handle:
        return [line.split() for line in handle if line.strip()]


def check_blocks(folder, messages, words):
    errors = 0
    crcs = read_tokens(f"{folder}/crc_out.txt")
    if len(crcs) != len(messages):
        print(f"crc: {len(crcs)} results for {len(messages)} messages")
        errors += 1
    for index, (msg, row) in enumerate(zip(messages, crcs)):
        if int(row[0], 16) != crc32c.crc32c(msg):
            print(f"crc: message {index} (length {len(msg)}) got {row[0]}")
            errors += 1
    rs = reedsolo.RSCodec(16)
    results = read_tokens(f"{folder}/rs_out.txt")
    if len(results) != len(words):
        print(f"rs: {len(results)} results for {len(words)} messages")
        errors += 1
    for index, (word, row) in enumerate(zip(words, results)):
        message = int(row[0], 16).to_bytes(64, "little")
        check = int(row[1], 16).to_bytes(16, "little")
        if message != word or check != bytes(rs.encode(word))[64:]:
            print(f"rs: message {index} mismatch")
            errors += 1
    print(f"crc: {len(crcs)} messages of 0..200 bytes and full chunks checked against crc32c")
    print(f"rs: {len(results)} codewords checked against reedsolo RSCodec(16)")
    return errors


# ---------------------------------------------------------------- write side
def page_class(mode, nseg, chunks, mask):
    expanded = ref.expand(chunks, nseg, mask)
    codewords, data, ecc = ref.layout(len(expanded))
    return codewords, data, ecc


def random_page(rng, shape):
    mask = None
    if shape == "lz4_4k":
        mode, seg_log2 = rng.choice([ref.MODE_LZ4_4K, ref.MODE_DEFL_4K]), 2
        length = rng.choice([rng.randint(1, 200), rng.randint(1, 4040), rng.randint(3800, 4040)])
        lengths = [length]
    elif shape == "lz4_1k":
        mode, seg_log2 = rng.choice([ref.MODE_LZ4_1K, ref.MODE_DEFL_1K]), rng.randint(0, 2)
        lengths = [rng.randint(1, 1000) for _ in range(4)]
    elif shape == "tiny":
        mode, seg_log2 = ref.MODE_LZ4_1K, 2
        lengths = [rng.randint(1, 5) for _ in range(4)]
    elif shape == "tiny_4k":
        mode, seg_log2 = ref.MODE_LZ4_4K, 2
        lengths = [rng.randint(1, 3)]
    elif shape == "push":
        # The CRC bytes alone push the block into one more codeword and stripe
        mode, seg_log2 = ref.MODE_LZ4_4K, 2
        lengths = [rng.choice([80 * k - 8 for k in range(1, 40) if (80 * k) % 64 != 0]) + rng.randint(0, 7)]
    elif shape == "raw":
        mode, seg_log2 = ref.MODE_RAW, rng.randint(0, 2)
        lengths = [1024] * 4
    elif shape == "raw_mask":
        mode, seg_log2 = ref.MODE_RAW, 0
        lengths = [1024] * 4
        mask = rng.getrandbits(64)
    else:
        return dict(mode=ref.MODE_ZERO, seg_log2=0, lengths=[0] * 4, chunks=[], mask=None)
    chunks = [bytes(rng.getrandbits(8) for _ in range(n)) for n in lengths]
    _, data, ecc = page_class(mode, 1 << seg_log2, chunks, mask)
    if mode != ref.MODE_RAW and data + ecc >= 65:
        return random_page(rng, shape)
    return dict(mode=mode, seg_log2=seg_log2, lengths=lengths + [0] * (4 - len(lengths)),
                chunks=chunks, mask=mask)


def gen_wr(rng, folder):
    shapes = ["lz4_4k", "lz4_1k", "tiny", "tiny_4k", "push", "raw", "raw_mask", "zero"]
    pages = [random_page(rng, shape) for shape in shapes for _ in range(3)]
    pages += [random_page(rng, rng.choice(shapes)) for _ in range(20)]
    fast = ["raw", "raw_mask", "lz4_4k", "lz4_1k"] * (FAST_PAGES // 4)
    pages += [random_page(rng, shape) for shape in fast]
    start = 0
    for index, page in enumerate(pages):
        page["sub"] = rng.randint(0, 7)
        page["start"] = 0xFFFF_FF80 if index == 5 else start
        start += 70 + rng.randint(0, 40)
        if page["mode"] != ref.MODE_ZERO:
            _, data, ecc = page_class(page["mode"], 1 << page["seg_log2"], page["chunks"], page["mask"])
            page["class"] = data + ecc
        else:
            page["class"] = 0
    with open(f"{folder}/wr_cases.txt", "w", encoding="utf-8") as out:
        out.write(f"{len(pages):x} {FAST_PAGES:x}\n")
        for page in pages:
            mask = page["mask"]
            out.write(f"{page['mode']:x} {page['seg_log2']:x} {page['sub']:x} {page['start']:x} "
                      f"{page['class']:x} " + " ".join(f"{n:x}" for n in page["lengths"]) +
                      f" {int(mask is not None):x} {mask or 0:x}\n")
            for chunk in page["chunks"]:
                out.write(hexbytes(chunk) + "\n")
    return pages


def check_wr(folder, pages):
    errors = 0
    memory = {}
    groups, pending, cycles = [], [], []
    for row in read_tokens(f"{folder}/wr_out.txt"):
        if row[0] == "R":
            pending = []
        elif row[0] == "M":
            cycles.append((int(row[1], 16), int(row[2]), int(row[3])))
        elif row[0] == "W":
            sub, addr, last, kind = (int(x, 16) for x in row[1:5])
            data = int(row[5], 16).to_bytes(80, "little")
            if kind != 6:
                print(f"wr: stripe {addr:x} has kind {kind}")
                errors += 1
            pending.append((sub, addr, data))
            memory[(sub, addr)] = data
            if last:
                groups.append(pending)
                pending = []
    stored = [p for p in pages if p["mode"] != ref.MODE_ZERO]
    if pending:
        print(f"wr: {len(pending)} stripes written after the last page ended")
        errors += 1
    if len(groups) != len(stored):
        print(f"wr: {len(groups)} pages written, {len(stored)} expected")
        errors += 1
    for index, (page, group) in enumerate(zip(stored, groups)):
        nseg = 1 << page["seg_log2"]
        expanded, stripes, data, ecc = ref.slab(page["chunks"][:ref.chunk_count(page["mode"])], nseg,
                                                page["mask"])
        label = f"wr: page {index} (mode {page['mode']}, n {nseg}, lengths {page['lengths']})"
        if data + ecc != page["class"]:
            print(f"{label}: class {page['class']} but formula gives {data + ecc}")
            errors += 1
        addresses = sorted(addr for _, addr, _ in group)
        wanted = [(page["start"] + k) & 0xFFFF_FFFF for k in range(data + ecc)]
        if addresses != sorted(wanted):
            print(f"{label}: wrote stripes {addresses[:4]}.. ({len(addresses)}), wanted {len(wanted)}")
            errors += 1
            continue
        if any(sub != page["sub"] for sub, _, _ in group):
            print(f"{label}: wrong subchannel")
            errors += 1
        got = [memory[(page["sub"], addr)] for addr in wanted]
        # Rebuild from what was written, then check every field on its own
        region = b"".join(got[:data])
        codewords = len(expanded) // 64 + (len(expanded) % 64 != 0)
        if region[:len(expanded)] != expanded or any(region[len(expanded):]):
            print(f"{label}: expanded block differs")
            errors += 1
        position = 0
        for chunk in page["chunks"][:ref.chunk_count(page["mode"])]:
            for start, end in ref.segments(len(chunk), nseg):
                size = end - start
                body = region[position:position + size]
                stored_crc = int.from_bytes(region[position + size:position + size + 4], "little")
                if body != chunk[start:end] or stored_crc != crc32c.crc32c(body):
                    print(f"{label}: segment at {position} has a bad CRC or body")
                    errors += 1
                position += size + 4
        if page["mask"] is not None:
            if position != 4112 or int.from_bytes(region[4112:4120], "little") != page["mask"] or \
                    region[4120:4124] != ref.crc_le(region[4112:4120]):
                print(f"{label}: poison mask or its CRC misplaced")
                errors += 1
        checks = b"".join(got[data:])
        rs = reedsolo.RSCodec(16)
        for j in range(codewords):
            message = region[64 * j:64 * j + 64]
            if checks[16 * j:16 * j + 16] != bytes(rs.encode(message))[64:]:
                print(f"{label}: codeword {j} check bytes differ")
                errors += 1
        if any(checks[16 * codewords:]):
            print(f"{label}: ECC padding not zero")
            errors += 1
    print(f"wr: {len(groups)} pages rebuilt from {sum(len(g) for g in groups)} stripes "
          f"({len(pages) - len(stored)} zero pages wrote nothing)")
    by_mode = {}
    for mode, latency, interval in cycles[1:]:
        old = by_mode.get(mode, (0, 0))
        by_mode[mode] = (max(old[0], latency), max(old[1], interval))
    names = {1: "raw", 2: "LZ4-4K", 3: "LZ4-1K", 4: "Deflate-4K", 5: "Deflate-1K"}
    for mode, (latency, interval) in sorted(by_mode.items()):
        print(f"wr: {names[mode]:<10} page every {interval:4d} cycles worst (target 512), "
              f"header to last stripe {latency:4d} cycles")
        if interval > 512:
            errors += 1
    if not by_mode:
        print("wr: no page time measured")
        errors += 1
    return errors


# ---------------------------------------------------------------- read side
def chunk_starts(chunks, nseg):
    """Expanded offset of every chunk start."""
    starts, position = [], 0
    for chunk in chunks:
        starts.append(position)
        position += len(chunk) + 4 * nseg
    return starts


def random_job(rng, index, fast):
    shape = rng.choice(["lz4_4k", "lz4_1k", "lz4_1k", "tiny", "raw", "push"])
    page = random_page(rng, shape)
    nseg = 1 << page["seg_log2"]
    chunks = page["chunks"][:ref.chunk_count(page["mode"])]
    _, stripes, _, _ = ref.slab(chunks, nseg, page["mask"])
    chunk = rng.randrange(len(chunks))
    start = chunk_starts(chunks, nseg)[chunk]
    length = len(chunks[chunk])
    seg_log2, seg_first = page["seg_log2"], 0
    style = "whole" if fast else rng.choice(["whole", "whole", "later", "line"])
    if style == "later" and nseg > 1:
        # A job always carries at least one data byte
        seg_first = rng.choice([i for i, (a, b) in enumerate(ref.segments(length, nseg)) if b > a])
        start += sum(b - a + 4 for a, b in ref.segments(length, nseg)[:seg_first])
        end = chunk_starts(chunks, nseg)[chunk] + length + 4 * nseg
    elif style == "line" and page["mode"] == ref.MODE_RAW:
        # A raw-line job names one segment as a chunk of its own
        seg = rng.randrange(nseg)
        a, b = ref.segments(length, nseg)[seg]
        start += sum(y - x + 4 for x, y in ref.segments(length, nseg)[:seg])
        length, seg_log2 = b - a, 0
        end = start + length + 4
    else:
        end = start + length + 4 * nseg
    first = start // STRIPE_BYTES
    last = (end - 1) // STRIPE_BYTES
    skip = 0
    offset = start % STRIPE_BYTES
    if not fast and first > 0 and rng.random() < 0.3:
        first -= 1
        skip = rng.randint(0, offset + STRIPE_BYTES)
        offset = offset + STRIPE_BYTES - skip
        if offset >= STRIPE_BYTES:
            first += 1
            offset -= STRIPE_BYTES
    if not fast and rng.random() < 0.2 and last + 1 < len(stripes):
        last += 1
    delivered = [bytearray(stripe) for stripe in stripes[first:last + 1]]
    flips = []
    if not fast and rng.random() < 0.35:
        for _ in range(rng.randint(1, 3)):
            k = rng.randrange(len(delivered))
            bit = rng.randrange(640)
            delivered[k][bit // 8] ^= 1 << (bit % 8)
            flips.append((k, bit))
    base = rng.randrange(0, 1 << 30)
    return dict(kind=rng.choice([0, 1]), tag=index & 0xFF, decoder=rng.randrange(16),
                deflate=rng.randrange(2), first_stripe=base + first, count=len(delivered),
                offset=offset, skip=skip, chunk_len=length, seg_log2=seg_log2,
                seg_first=seg_first, stripes=[bytes(d) for d in delivered], flips=flips)


STRIPE_BYTES = 80
RD_JOBS = 160
RD_FAST = 24


def gen_rd(rng, folder):
    jobs = [random_job(rng, i, False) for i in range(RD_JOBS)]
    jobs += [random_job(rng, RD_JOBS + i, True) for i in range(RD_FAST)]
    with open(f"{folder}/rd_cases.txt", "w", encoding="utf-8") as out:
        out.write(f"{len(jobs):x} {RD_FAST:x}\n")
        for job in jobs:
            out.write(" ".join(f"{job[k]:x}" for k in (
                "kind", "tag", "decoder", "deflate", "first_stripe", "count", "offset", "skip",
                "chunk_len", "seg_log2", "seg_first")) + "\n")
            for stripe in job["stripes"]:
                out.write(hexbytes(stripe) + "\n")
    return jobs


def expected_rd(job):
    """Segments of the job as they arrive, each with its own verdict."""
    stream = b"".join(job["stripes"])
    position = job["offset"] + job["skip"]
    nseg = 1 << job["seg_log2"]
    segs = ref.segments(job["chunk_len"], nseg)
    result = []
    for seg in range(job["seg_first"], nseg):
        a, b = segs[seg]
        body = stream[position:position + b - a]
        stored = int.from_bytes(stream[position + b - a:position + b - a + 4], "little")
        result.append(dict(seg=seg, body=body, ok=crc32c.crc32c(body) == stored,
                           stripe=job["first_stripe"] + position // STRIPE_BYTES,
                           lane=position % STRIPE_BYTES, stored=b - a + 4))
        position += b - a + 4
    return result


def check_rd(folder, jobs):
    errors = 0
    records = {}
    done = set()
    throughput = []
    for row in read_tokens(f"{folder}/rd_out.txt"):
        kind = row[0]
        if kind == "R":
            for tag in list(records):
                if tag not in done:
                    del records[tag]
            continue
        if kind == "T":
            throughput.append([int(x) for x in row[1:]])
            continue
        tag = int(row[1], 16)
        entry = records.setdefault(tag, dict(beats=[], verdicts=[], ecc=[], status=[], logs=[]))
        if kind == "D":
            seg, seg_last, chunk_last, count = (int(x, 16) for x in row[2:6])
            data = int(row[6], 16).to_bytes(64, "little")[:count]
            entry["beats"].append((seg, seg_last, chunk_last, data))
        elif kind == "V":
            seg = int(row[2], 16)
            # A verdict may only follow the last byte of its own segment
            entry["verdicts"].append((seg, int(row[3], 16)))
            entry.setdefault("early", []).append(
                (seg, not any(b[0] == seg and b[1] for b in entry["beats"])))
        elif kind == "E":
            entry["ecc"].append(tuple(int(x, 16) for x in row[2:8]))
        elif kind == "S":
            entry["status"].append(int(row[2], 16))
        elif kind == "L":
            entry["logs"].append((int(row[2], 16), int(row[3], 16)))
        elif kind == "C":
            done.add(tag)
    failing_jobs = 0
    for job in jobs:
        label = f"rd: job {job['tag']} (len {job['chunk_len']}, n {1 << job['seg_log2']}, " \
                f"from seg {job['seg_first']}, flips {len(job['flips'])})"
        got = records.get(job["tag"])
        if got is None:
            print(f"{label}: no output")
            errors += 1
            continue
        want = expected_rd(job)
        data_segs = [w for w in want if w["body"]]
        # Beats: bytes of one segment each, in order, flags on the right beats
        stream = {}
        order = []
        for seg, seg_last, chunk_last, data in got["beats"]:
            if not order or order[-1] != seg:
                order.append(seg)
            stream.setdefault(seg, bytearray()).extend(data)
        if order != [w["seg"] for w in data_segs] or \
                any(bytes(stream[w["seg"]]) != w["body"] for w in data_segs):
            print(f"{label}: forwarded bytes differ")
            errors += 1
        last_flags = [(b[0], b[1], b[2]) for b in got["beats"] if b[1] or b[2]]
        want_flags = [(w["seg"], 1, int(w is data_segs[-1])) for w in data_segs]
        if last_flags != want_flags:
            print(f"{label}: seg_last/chunk_last flags {last_flags}, wanted {want_flags}")
            errors += 1
        if any(len(b[3]) != 64 for b in got["beats"] if not b[1]):
            print(f"{label}: short beat before a segment end")
            errors += 1
        early = [seg for seg, missing in got.get("early", [])
                 if missing and any(w["seg"] == seg and w["body"] for w in want)]
        if early:
            print(f"{label}: verdicts for segments {early} came before their last byte")
            errors += 1
        verdicts = [(w["seg"], int(w["ok"])) for w in want]
        if got["verdicts"] != verdicts:
            print(f"{label}: verdicts {got['verdicts']}, wanted {verdicts}")
            errors += 1
        failing = [w for w in want if not w["ok"]]
        # One request per failing segment, with the slab the testbench gave the job
        slab = ((job["first_stripe"] - job["tag"]) & 0xFFFF_FFFF, (job["tag"] ^ 0x55) & 0x7F)
        want_ecc = [(w["seg"], w["stripe"], w["lane"], w["stored"]) + slab for w in failing]
        if got["ecc"] != want_ecc:
            print(f"{label}: ECC requests {got['ecc']}, wanted {want_ecc}")
            errors += 1
        if got["status"] != [int(bool(failing))]:
            print(f"{label}: status {got['status']}")
            errors += 1
        if got["logs"] != [(w["stripe"], w["seg"]) for w in failing]:
            print(f"{label}: log entries {got['logs']}")
            errors += 1
        failing_jobs += bool(failing)
    print(f"rd: {len(jobs)} jobs checked, {failing_jobs} with CRC failures "
          f"(one ECC request per failing segment, none for clean jobs)")
    if throughput:
        beats, out_bytes, cycles = (sum(t[i] for t in throughput) for i in range(3))
        print(f"rd: fast phase took {beats} stripes ({80 * beats} B) in {cycles} cycles, "
              f"{80 * beats / cycles:.1f} B/cycle in, {out_bytes / cycles:.1f} B/cycle to the "
              f"decoder (bus 64)")
    else:
        print("rd: no throughput measured")
        errors += 1
    return errors


# ---------------------------------------------------------------- RS decoder
def device_of(group, position):
    if position < 64:
        return ((64 * group + position) % 80) // 8
    return 2 * group + (position - 64) // 8


def gen_rsdec(rng, folder):
    rs = reedsolo.RSCodec(16)
    cases = []
    for index in range(900):
        message = bytes(rng.getrandbits(8) for _ in range(64))
        codeword = bytearray(rs.encode(message))
        group = rng.randrange(5)
        kind = rng.choice(["clean", "blind", "blind", "blind", "over", "device", "device",
                           "device_blind", "two_devices", "wrong_device"])
        erase, device, hit = 0, 0, []
        if kind == "blind":
            hit = rng.sample(range(80), rng.randint(1, 8))
        elif kind == "over":
            hit = rng.sample(range(80), rng.randint(9, 14))
        elif kind in ("device", "device_blind", "wrong_device", "two_devices"):
            device = rng.randrange(10)
            owned = [p for p in range(80) if device_of(group, p) == device]
            hit = [p for p in owned if rng.random() < 0.8]
            erase = int(kind != "device_blind")
            if kind == "two_devices":
                other = rng.choice([d for d in range(10) if d != device])
                hit += [p for p in range(80) if device_of(group, p) == other and rng.random() < 0.8]
            if kind == "wrong_device":
                device = rng.choice([d for d in range(10) if d != device])
        for position in hit:
            codeword[position] ^= rng.randint(1, 255)
        cases.append(dict(kind=kind, group=group, erase=erase, device=device, hit=sorted(hit),
                          message=message, codeword=bytes(codeword)))
    with open(f"{folder}/rsdec_cases.txt", "w", encoding="utf-8") as out:
        out.write(f"{len(cases):x}\n")
        for case in cases:
            out.write(f"{case['group']:x} {case['erase']:x} {case['device']:x} "
                      + hexbytes(case["codeword"]) + "\n")
    return cases


def check_rsdec(folder, cases, name="rsdec", limit=12):
    """Decoder results of the bare decoder (rsdec) or of the shared decoder's
    stream requester (share), whose latency includes slot, issue and wait."""
    errors = 0
    rs = reedsolo.RSCodec(16)
    rows = read_tokens(f"{folder}/{name}_out.txt")
    latency = [int(r[1]) for r in rows if r[0] == ("T" if name == "rsdec" else "L")]
    rows = [r for r in rows if r[0] == "O"]
    if len(rows) != len(cases):
        print(f"{name}: {len(rows)} results for {len(cases)} codewords")
        return 1
    tally = {}
    miscorrected = 0
    for index, (case, row) in enumerate(zip(cases, rows)):
        status, count, dev_valid, dev = (int(x, 16) for x in row[2:6])
        data = int(row[6], 16).to_bytes(64, "little")
        erased = [p for p in range(80) if case["erase"] and device_of(case["group"], p) == case["device"]]
        try:
            decoded = bytes(rs.decode(case["codeword"], erase_pos=erased or None)[0])
        except reedsolo.ReedSolomonError:
            decoded = None
        hit = case["hit"]
        within = set(hit) <= set(erased) if case["erase"] else len(hit) <= 8
        label = f"{name}: codeword {index} ({case['kind']}, {len(hit)} symbols)"
        tally.setdefault(case["kind"], [0, 0, 0])
        tally[case["kind"]][status] += 1
        if within:
            want_status = 0 if not hit else 1
            devices = {device_of(case["group"], p) for p in hit}
            want_dev = (1, case["device"]) if case["erase"] and hit else \
                ((1, devices.pop()) if len(devices) == 1 else (0, None))
            if decoded != case["message"]:
                print(f"{label}: reedsolo itself does not recover the message")
                errors += 1
            if status != want_status or data != case["message"] or count != len(hit) or \
                    dev_valid != want_dev[0] or (dev_valid and dev != want_dev[1]):
                print(f"{label}: status {status} count {count} device {dev_valid}/{dev}, "
                      f"data {'ok' if data == case['message'] else 'wrong'}")
                errors += 1
        elif status == 1 and data != case["message"]:
            miscorrected += 1
        elif status == 0:
            print(f"{label}: reported clean")
            errors += 1
    names = ["clean", "corrected", "uncorrectable"]
    for kind, counts in sorted(tally.items()):
        print(f"{name}: {kind:<13} " + ", ".join(f"{n} {names[i]}" for i, n in enumerate(counts)))
    print(f"{name}: {miscorrected} miscorrections beyond the code's reach (left to the CRC)")
    print(f"{name}: latency {max(latency) if latency else 'not measured'} cycles "
          f"(limit {limit}), one codeword per cycle")
    if not latency or max(latency) > limit:
        errors += 1
    return errors


# Shared decoder: four requesters, passes of up to 16 codewords, and a
# handshake that reaches the decoder two cycles later
SHARE_USERS = 4
SHARE_PASS = 16
SHARE_WAIT_BOUND = (SHARE_USERS - 1) * SHARE_PASS
SHARE_LATENCY = 12 + 2


def check_share(folder, codewords, segments):
    errors = check_rsdec(folder, codewords, "share", SHARE_LATENCY + SHARE_WAIT_BOUND)
    errors += check_fix(folder, segments, "share")
    waits = {int(r[1]): int(r[2]) for r in read_tokens(f"{folder}/share_out.txt") if r[0] == "W"}
    if len(waits) != SHARE_USERS:
        print(f"share: grant waits reported for {len(waits)} of {SHARE_USERS} requesters")
        return errors + 1
    for user, worst in sorted(waits.items()):
        print(f"share: requester {user} waited at most {worst} cycles for the grant "
              f"(bound {SHARE_WAIT_BOUND})")
        if worst > SHARE_WAIT_BOUND:
            errors += 1
    if max(waits.values()) == 0:
        print("share: no requester ever waited, so the arbitration was not exercised")
        errors += 1
    return errors


# ---------------------------------------------------------------- segment correction
FIX_SHAPES = ["clean", "soft", "device", "device", "device_named", "check_device", "misnamed",
              "two_devices", "soft_over"]


def fix_segment(rng, length, nseg):
    """A page's segment with its stored bytes and the codewords that hold it."""
    chunk = bytes(rng.getrandbits(8) for _ in range(length))
    prefix = rng.randrange(0, 200)
    chunks = [bytes(rng.getrandbits(8) for _ in range(prefix)), chunk] if prefix else [chunk]
    expanded, stripes, data, _ = ref.slab(chunks, nseg)
    seg = rng.randrange(nseg)
    start = chunk_starts(chunks, nseg)[-1]
    for a, b in ref.segments(length, nseg)[:seg]:
        start += b - a + 4
    a, b = ref.segments(length, nseg)[seg]
    stored = b - a + 4
    first, last = start // 64, (start + stored - 1) // 64
    region = b"".join(stripes[:data])
    checks = b"".join(stripes[data:])
    words = [bytearray(region[64 * j:64 * j + 64] + checks[16 * j:16 * j + 16])
             for j in range(first, last + 1)]
    return dict(first=first, lane=start % 64, stored=stored, words=words)


def fix_case(rng, shape):
    length = rng.choice([1, 20, 40, 56, 60, 100, 250, 700, 1024, rng.randint(1, 1024), 4000])
    nseg = 4 if length > 1024 else (rng.choice([1, 2, 4]) if length > 8 else 1)
    case = fix_segment(rng, length, nseg)
    clean = [bytes(w) for w in case["words"]]
    groups = [(case["first"] + k) % 5 for k in range(len(clean))]
    device, named, erase = rng.randrange(10), 0, 0
    if shape == "check_device":
        # A device that holds the check bytes of one of the segment's codewords
        device = 2 * rng.choice(groups) + rng.randrange(2)
    hit = []
    for k, word in enumerate(case["words"]):
        if shape == "soft":
            positions = rng.sample(range(80), rng.randint(0, 8))
        elif shape == "soft_over":
            positions = rng.sample(range(80), rng.randint(9, 12)) if k == 0 else []
        elif shape in ("device", "device_named", "check_device", "misnamed"):
            positions = [p for p in range(80) if device_of(groups[k], p) == device
                         and rng.random() < 0.85]
        elif shape == "two_devices":
            other = (device + 1 + rng.randrange(9)) % 10
            positions = [p for p in range(80) if device_of(groups[k], p) in (device, other)
                         and rng.random() < 0.85]
        else:
            positions = []
        for p in positions:
            word[p] ^= rng.randint(1, 255)
        hit.append(sorted(positions))
    if shape == "device_named":
        erase, named = 1, device
    elif shape == "misnamed":
        erase, named = 1, (device + 1 + rng.randrange(9)) % 10
    return dict(shape=shape, codewords=len(clean), lane=case["lane"], stored=case["stored"],
                group=groups[0], erase=erase, named=named, device=device, hit=hit, clean=clean,
                words=[bytes(w) for w in case["words"]])


def gen_fix(rng, folder):
    cases = [fix_case(rng, shape) for shape in FIX_SHAPES for _ in range(14)]
    # The one-codeword chunk whose check bytes sit on the failed device
    for device in range(10):
        case = fix_case(rng, "clean")
        while case["codewords"] != 1:
            case = fix_case(rng, "clean")
        group = case["group"]
        case["device"] = 2 * group + device % 2
        word = bytearray(case["words"][0])
        case["hit"] = [[p for p in range(80) if device_of(group, p) == case["device"]]]
        for p in case["hit"][0]:
            word[p] ^= rng.randint(1, 255)
        case["words"], case["shape"] = [bytes(word)], "one_codeword"
        cases.append(case)
    # Every device, data and check-byte positions
    for device in range(10):
        case = fix_case(rng, "clean")
        while case["codewords"] < 5:
            case = fix_case(rng, "clean")
        words = []
        hit = []
        for k, word in enumerate(case["words"]):
            word = bytearray(word)
            group = (case["group"] + k) % 5
            positions = [p for p in range(80) if device_of(group, p) == device]
            for p in positions:
                word[p] ^= rng.randint(1, 255)
            words.append(bytes(word))
            hit.append(positions)
        case.update(words=words, hit=hit, device=device, shape="device_sweep")
        cases.append(case)
    rng.shuffle(cases)
    # Runs of neighbouring segments with one device failed, from their own
    # generator so that the cases above stay as they were
    run_rng = random.Random(SEED + 1)
    cases += [fix_run_case(run_rng) for _ in range(12)]
    # One raw page with device 1 failed on every stripe, read at lines 22
    # and 40. The first codeword of each segment fails blind before any
    # blind correction names a device.
    line_rng = random.Random(SEED + 2)
    page = [bytes(line_rng.getrandbits(8) for _ in range(1024)) for _ in range(4)]
    cases += [fix_raw_line_case(line_rng, page, line, 1) for line in (22, 40)]
    with open(f"{folder}/fix_cases.txt", "w", encoding="utf-8") as out:
        out.write(f"{len(cases):x}\n")
        for case in cases:
            units = case.get("units", [case["stored"]])
            more = " ".join(f"{units[k] if k < len(units) else 0:x}" for k in range(1, 4))
            out.write(f"{case['codewords']:x} {case['lane']:x} {units[0]:x} "
                      f"{case['group']:x} {case['erase']:x} {case['named']:x} "
                      f"{len(units) - 1:x} {more}\n")
            for word in case["words"]:
                out.write(hexbytes(word) + "\n")
    return cases


def fix_run_case(rng):
    """Segments seg to seg + count - 1 of one chunk, as one request, with
    every byte of one device damaged."""
    length = rng.choice([1024, 4000, rng.randint(600, 4096)])
    nseg = 4 if length > 1024 else rng.choice([2, 4])
    chunk = bytes(rng.getrandbits(8) for _ in range(length))
    prefix = rng.randrange(0, 200)
    chunks = [bytes(rng.getrandbits(8) for _ in range(prefix)), chunk] if prefix else [chunk]
    _, stripes, data, _ = ref.slab(chunks, nseg)
    seg = rng.randrange(nseg - 1)
    count = rng.randint(2, nseg - seg)
    bounds = ref.segments(length, nseg)
    start = chunk_starts(chunks, nseg)[-1]
    for a, b in bounds[:seg]:
        start += b - a + 4
    units = [b - a + 4 for a, b in bounds[seg:seg + count]]
    stored = sum(units)
    first, last = start // 64, (start + stored - 1) // 64
    region = b"".join(stripes[:data])
    checks = b"".join(stripes[data:])
    clean = [region[64 * j:64 * j + 64] + checks[16 * j:16 * j + 16]
             for j in range(first, last + 1)]
    groups = [(first + k) % 5 for k in range(len(clean))]
    device = rng.randrange(10)
    words, hit = [], []
    for k, word in enumerate(clean):
        word = bytearray(word)
        positions = [p for p in range(80) if device_of(groups[k], p) == device]
        for p in positions:
            word[p] ^= rng.randint(1, 255)
        words.append(bytes(word))
        hit.append(positions)
    return dict(shape="device_run", codewords=len(clean), lane=start % 64, stored=stored,
                units=units, group=groups[0], erase=0, named=0, device=device, hit=hit,
                clean=clean, words=words)


def fix_raw_line_case(rng, chunks, line, device):
    """The one-segment run of a raw page's line, n = 4, with every byte of
    one device damaged in data and ECC stripes alike."""
    nseg = 4
    _, stripes, data, _ = ref.slab(chunks, nseg)
    chunk, offset = divmod(64 * line, 1024)
    bounds = ref.segments(1024, nseg)
    seg = offset // (1024 // nseg)
    start = chunk_starts(chunks, nseg)[chunk]
    for a, b in bounds[:seg]:
        start += b - a + 4
    stored = bounds[seg][1] - bounds[seg][0] + 4
    first, last = start // 64, (start + stored - 1) // 64
    region = b"".join(stripes[:data])
    checks = b"".join(stripes[data:])
    clean = [region[64 * j:64 * j + 64] + checks[16 * j:16 * j + 16]
             for j in range(first, last + 1)]
    words, hit = [], []
    for k, word in enumerate(clean):
        word = bytearray(word)
        positions = [p for p in range(80) if device_of((first + k) % 5, p) == device]
        for p in positions:
            word[p] ^= rng.randint(1, 255)
        words.append(bytes(word))
        hit.append(positions)
    return dict(shape="raw_device_line", codewords=len(clean), lane=start % 64, stored=stored,
                group=first % 5, erase=0, named=0, device=device, hit=hit, clean=clean,
                words=words, line=line, first=first)


def fix_reachable(case):
    """Whether one blind pass or one erased device can restore every codeword."""
    if case["shape"] in ("two_devices", "soft_over"):
        return False
    return True


def fix_explains(case, device):
    """Whether erasing `device` in every codeword restores the segment as well,
    which happens when none of its bytes lie on either device."""
    rs = reedsolo.RSCodec(16)
    words = []
    for k, word in enumerate(case["words"]):
        group = (case["group"] + k) % 5
        erased = [p for p in range(80) if device_of(group, p) == device]
        try:
            words.append(bytes(rs.decode(word, erase_pos=erased)[0]))
        except reedsolo.ReedSolomonError:
            return False
    span = slice(case["lane"], case["lane"] + case["stored"])
    return b"".join(words)[span] == b"".join(w[:64] for w in case["clean"])[span]


def check_fix(folder, cases, name="fix"):
    errors = 0
    results = {}
    order = []
    latency = {}
    for row in read_tokens(f"{folder}/{name}_out.txt"):
        if row[0] == "R":
            # The segment in progress is dropped by the reset and sent again
            for key in [k for k, v in results.items() if not v[-1][3]]:
                del results[key]
            continue
        if row[0] == "T":
            latency[int(row[1])] = int(row[2])
            continue
        if row[0] != "F":
            continue
        index = int(row[1])
        if index not in results or results[index][-1][3]:
            results[index] = []
            order.append(index)
        corrected, device, fixed, last = (int(x, 16) for x in row[2:6])
        data = int(row[6], 16).to_bytes(64, "little")
        results[index].append((corrected, device, fixed, last, data))
    tally = {}
    ambiguous = 0
    for index, case in enumerate(cases):
        label = f"{name}: segment {index} ({case['shape']}, {case['codewords']} codewords)"
        beats = results.get(index)
        if not beats:
            print(f"{label}: no result")
            errors += 1
            continue
        corrected = beats[0][0]
        tally.setdefault(case["shape"], [0, 0])
        tally[case["shape"]][corrected] += 1
        if corrected:
            # Only the segment's own bytes are judged by its CRC
            got = b"".join(b[4] for b in beats)[case["lane"]:case["lane"] + case["stored"]]
            want = b"".join(w[:64] for w in case["clean"])[case["lane"]:case["lane"] + case["stored"]]
            if len(beats) != case["codewords"] or got != want:
                print(f"{label}: corrected segment differs from the stored one")
                errors += 1
                continue
            damaged = sum(1 for h in case["hit"] if h)
            if beats[0][2] != damaged:
                print(f"{label}: {beats[0][2]} codewords reported fixed, {damaged} were damaged")
                errors += 1
            devices = {device_of((case["group"] + k) % 5, p)
                       for k, h in enumerate(case["hit"]) for p in h}
            if case["shape"] == "raw_device_line":
                # Every correction lies on the one damaged device, so no
                # other device's erasure may be named
                named = sorted({b[1] for b in beats})
                if named != [case["device"]]:
                    print(f"{label}: line {case['line']}, codewords {case['first']} to "
                          f"{case['first'] + case['codewords'] - 1}, device {named} reported, "
                          f"{case['device']} damaged")
                    errors += 1
            elif len(devices) == 1 and beats[0][1] != min(devices):
                if fix_explains(case, beats[0][1]):
                    ambiguous += 1
                else:
                    print(f"{label}: device {beats[0][1]} reported")
                    errors += 1
        else:
            if len(beats) != 1 or not beats[0][3]:
                print(f"{label}: an uncorrected result must be one last beat")
                errors += 1
            if fix_reachable(case):
                print(f"{label}: not corrected")
                errors += 1
    for shape, (failed, fixed) in sorted(tally.items()):
        print(f"{name}: {shape:<13} {fixed} corrected, {failed} uncorrectable")
    print(f"{name}: {ambiguous} segments named another device whose erasure also restores them")
    if name == "fix" and latency:
        single = [latency[i] for i, c in enumerate(cases)
                  if i in latency and c["shape"] in ("device", "device_sweep")]
        print(f"fix: single-device segment from request to last beat, worst "
              f"{max(single) if single else 'none'} cycles (with testbench gaps)")
    if name == "fixrate":
        # Request to last beat, codewords back to back, worst per shape and size
        worst = {}
        for i, c in enumerate(cases):
            if i in latency:
                size = ("1-16 codewords" if c["codewords"] <= 16 else
                        "17-18 codewords" if c["codewords"] <= 18 else "19-66 codewords")
                key = (c["shape"], size)
                worst[key] = max(worst.get(key, 0), latency[i])
        for (shape, size), cycles in sorted(worst.items()):
            print(f"fixrate: {shape:<13} {size}, worst {cycles} cycles")
    return errors


def main():
    command, folder = sys.argv[1], sys.argv[2]
    rng = random.Random(SEED)
    messages, words = gen_blocks(rng, folder)
    pages = gen_wr(rng, folder)
    jobs = gen_rd(rng, folder)
    codewords = gen_rsdec(rng, folder)
    segments = gen_fix(rng, folder)
    if command == "gen":
        return 0
    errors = 0
    if "blocks" in sys.argv[3:] or len(sys.argv) == 3:
        errors += check_blocks(folder, messages, words)
    if "wr" in sys.argv[3:] or len(sys.argv) == 3:
        errors += check_wr(folder, pages)
    if "rd" in sys.argv[3:] or len(sys.argv) == 3:
        errors += check_rd(folder, jobs)
    if "rsdec" in sys.argv[3:] or len(sys.argv) == 3:
        errors += check_rsdec(folder, codewords)
    if "fix" in sys.argv[3:] or len(sys.argv) == 3:
        errors += check_fix(folder, segments)
    if "fixrate" in sys.argv[3:] or len(sys.argv) == 3:
        errors += check_fix(folder, segments, "fixrate")
    if "share" in sys.argv[3:] or len(sys.argv) == 3:
        errors += check_share(folder, codewords, segments)
    print(f"integ check: {'PASS' if errors == 0 else 'FAIL'} ({errors} errors)")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
