#!/usr/bin/env python3
"""Judge a fault-injection campaign log against reedsolo and the storage format."""
import argparse
import sys
from collections import Counter

from reedsolo import ReedSolomonError, RSCodec

import rga_dump
import rga_format as fmt

CODEC = RSCodec(fmt.CHECK_BYTES)
CODEWORD_SYMBOLS = fmt.CODEWORD_BYTES + fmt.CHECK_BYTES
KINDS = ("single", "named", "soft", "double")


class Trial:
    def __init__(self, fields, where):
        (self.number, self.kind, self.page, self.mode, self.seg_log2, self.sub, self.start,
         self.slab_class) = (int(fields[0]), fields[1], int(fields[2]), int(fields[3]),
                             int(fields[4]), int(fields[5]), int(fields[6]), int(fields[7]))
        self.lengths = [int(value) for value in fields[8:12]]
        self.erased = int(fields[12])
        self.where = where
        self.clean = {}
        self.masks = {}
        self.reads = {}
        self.counters = None
        if self.kind not in KINDS or self.mode not in fmt.MODE_NAMES or self.mode == fmt.MODE_ZERO:
            raise ValueError("trial kind %s or mode %d" % (self.kind, self.mode))


def parse(path):
    trials = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            where = "%s:%d" % (path, number)
            try:
                if fields[0] == "T" and len(fields) == 14:
                    trials.append(Trial(fields[1:], where))
                elif fields[0] == "S" and len(fields) == 4 and trials:
                    index = int(fields[1])
                    trials[-1].clean[index] = rga_dump.hex_to_bytes(fields[2], fmt.STRIPE_BYTES)
                    trials[-1].masks[index] = rga_dump.hex_to_bytes(fields[3], fmt.STRIPE_BYTES)
                elif fields[0] == "R" and len(fields) == 4 and trials:
                    trials[-1].reads[int(fields[1])] = (fields[2], fields[3] == "1")
                elif fields[0] == "E" and len(fields) == 4 and trials:
                    trials[-1].counters = tuple(int(value) for value in fields[1:])
                else:
                    raise ValueError("unknown record")
            except ValueError as error:
                raise SystemExit("rga-campaign: %s: cannot parse (%s): %s" % (where, error, line.strip()))
    return trials


def symbol_devices(codeword):
    """Device of each of the codeword's 80 symbols, message first."""
    devices = []
    for offset in range(fmt.CODEWORD_BYTES):
        devices.append((fmt.CODEWORD_BYTES * codeword + offset) % fmt.STRIPE_BYTES // fmt.DEVICE_BYTES)
    for offset in range(fmt.CHECK_BYTES):
        devices.append((fmt.CHECK_BYTES * codeword + offset) % fmt.STRIPE_BYTES // fmt.DEVICE_BYTES)
    return devices


def decode(received, erasures=None):
    """The decoded message and the corrected positions, or None."""
    try:
        message, _, positions = CODEC.decode(bytes(received), erase_pos=erasures)
    except ReedSolomonError:
        return None
    return bytes(message), list(positions)


class Slab:
    """Clean and received codewords of one trial's slab."""

    def __init__(self, trial):
        lengths = trial.lengths[: fmt.chunk_count(trial.mode)]
        self.expanded_length = fmt.expanded_length(lengths, trial.seg_log2)
        self.count = fmt.codewords(self.expanded_length)
        data_count = fmt.data_stripes(self.count)
        if data_count + fmt.ecc_stripes(self.count) != trial.slab_class:
            raise ValueError("class %d, the formula gives %d" % (trial.slab_class, fmt.slab_class(self.count)))
        missing = [index for index in range(trial.slab_class) if index not in trial.clean]
        if missing:
            raise ValueError("stripes %s of the slab are not logged" % missing)

        def region(first, last, faulted):
            data = b""
            for index in range(first, last):
                stripe = trial.clean[index]
                if faulted:
                    stripe = bytes(a ^ b for a, b in zip(stripe, trial.masks[index]))
                data += stripe
            return data

        self.clean = []
        self.received = []
        for faulted, target in ((False, self.clean), (True, self.received)):
            data = region(0, data_count, faulted)
            ecc = region(data_count, trial.slab_class, faulted)
            for j in range(self.count):
                target.append(
                    data[fmt.CODEWORD_BYTES * j : fmt.CODEWORD_BYTES * (j + 1)]
                    + ecc[fmt.CHECK_BYTES * j : fmt.CHECK_BYTES * (j + 1)]
                )
        for j in range(self.count):
            if self.clean[j][fmt.CODEWORD_BYTES :] != fmt.check_bytes(self.clean[j][: fmt.CODEWORD_BYTES]):
                raise ValueError("codeword %d of the clean slab has wrong check bytes" % j)

    def hit(self, first, last):
        """Whether expanded bytes first..last-1 read back wrong."""
        for position in range(first, last):
            j, offset = divmod(position, fmt.CODEWORD_BYTES)
            if self.clean[j][offset] != self.received[j][offset]:
                return True
        return False

    def errors(self, j):
        return sum(a != b for a, b in zip(self.clean[j], self.received[j]))

    def blind(self, j):
        """Blind decode: (corrected, named device or None)."""
        result = decode(self.received[j])
        if result is None or result[0] != self.clean[j][: fmt.CODEWORD_BYTES]:
            return False, None
        devices = {symbol_devices(j)[position] for position in result[1]}
        return True, (devices.pop() if len(devices) == 1 else None)

    def erased(self, j, device):
        erasures = [index for index, owner in enumerate(symbol_devices(j)) if owner == device]
        result = decode(self.received[j], erasures)
        return result is not None and result[0] == self.clean[j][: fmt.CODEWORD_BYTES]


def segments(trial):
    """(chunk, chunk byte range, codewords) of every CRC segment, in order."""
    result = []
    offset = 0
    for chunk, length in enumerate(trial.lengths[: fmt.chunk_count(trial.mode)]):
        for first, last in fmt.segment_ranges(length, trial.seg_log2):
            end = offset + last - first + fmt.CRC_BYTES
            words = range(offset // fmt.CODEWORD_BYTES, (end - 1) // fmt.CODEWORD_BYTES + 1)
            result.append((chunk, first, last, offset, end, words))
            offset = end
    return result


def judge_segments(trial, slab):
    """For every segment: whether the Error path chapter's steps recover it,
    and whether its bytes or CRC were hit at all."""
    blind = [slab.blind(j) for j in range(slab.count)]
    verdicts = []
    all_segments = segments(trial)
    for chunk, first, last, offset, end, words in all_segments:
        # The job is the chunk for compressed pages and the segment for raw ones
        if trial.mode == fmt.MODE_RAW:
            job_words = words
        else:
            job_words = [j for c, _, _, _, _, w in all_segments if c == chunk for j in w]
        named = {blind[j][1] for j in job_words if slab.errors(j) and blind[j][0] and blind[j][1] is not None}
        # Check bytes alone never fail a CRC
        hit = slab.hit(offset, end)
        recovered = True
        for j in words if hit else ():
            if not slab.errors(j) or blind[j][0]:
                continue
            if trial.erased >= 0:
                candidates = {trial.erased}
            elif named:
                candidates = named
            else:
                candidates = {2 * (j % 5), 2 * (j % 5) + 1}
            if not any(slab.erased(j, device) for device in candidates):
                recovered = False
        verdicts.append((chunk, first, last, hit, recovered))
    return verdicts


def judge(trial, figures, report):
    label = "%s %s" % (fmt.MODE_NAMES[trial.mode], trial.kind)
    counts = figures.setdefault(label, Counter())
    counts["trials"] += 1
    try:
        slab = Slab(trial)
    except ValueError as error:
        report("%s: trial %d: %s" % (trial.where, trial.number, error))
        counts["unjudged"] += 1
        return
    verdicts = judge_segments(trial, slab)
    counts["codewords hit"] += sum(1 for j in range(slab.count) if slab.errors(j))
    counts["segments uncorrectable"] += sum(1 for v in verdicts if not v[4])
    if len(trial.reads) != fmt.LINES_PER_PAGE:
        report("%s: trial %d: %d lines read, expected 64" % (trial.where, trial.number, len(trial.reads)))
        counts["unjudged"] += 1
        return

    # Lines that must fail and lines that may
    must_fail = set()
    may_fail = set()
    chunk_lines = fmt.LINES_PER_PAGE // fmt.chunk_count(trial.mode)
    for chunk, first, last, _, recovered in verdicts:
        if recovered:
            continue
        if trial.mode == fmt.MODE_RAW:
            if last > first:
                lines = range(chunk * chunk_lines + first // fmt.LINE_BYTES,
                               chunk * chunk_lines + (last - 1) // fmt.LINE_BYTES + 1)
                must_fail.update(lines)
                may_fail.update(lines)
        else:
            # A compressed page's last line of the chunk needs every segment,
            # and once the page is poisoned every line may fail
            must_fail.add(chunk * chunk_lines + chunk_lines - 1)
            may_fail.update(range(fmt.LINES_PER_PAGE))

    for line in range(fmt.LINES_PER_PAGE):
        resp, correct = trial.reads[line]
        counts["lines"] += 1
        if resp == "OKAY" and not correct:
            counts["corrupt lines"] += 1
            report("trial %d page %d line %d (%s): OKAY with wrong data" % (trial.number, trial.page, line, label))
        elif resp == "OKAY" and line in must_fail:
            counts["recovered past reedsolo"] += 1
            report("trial %d page %d line %d (%s): OKAY, reedsolo says uncorrectable" % (trial.number, trial.page, line, label))
        elif resp == "SLVERR" and line not in may_fail:
            counts["SLVERR not allowed"] += 1
            report("trial %d page %d line %d (%s): SLVERR, reedsolo corrects every segment it needs" % (trial.number, trial.page, line, label))
        elif resp not in ("OKAY", "SLVERR"):
            counts["bad responses"] += 1
            report("trial %d page %d line %d (%s): response %s" % (trial.number, trial.page, line, label, resp))
        else:
            counts["lines as expected"] += 1
            counts["SLVERR lines" if resp == "SLVERR" else "OKAY lines"] += 1

    # Error counters against the verdicts
    if trial.counters is None:
        report("trial %d: no counter record" % trial.number)
        counts["unjudged"] += 1
        return
    _, corrected, uncorrectable = trial.counters
    any_lost = any(not v[4] for v in verdicts)
    any_hit = any(v[3] for v in verdicts)
    if any_lost and uncorrectable == 0:
        counts["counter mismatches"] += 1
        report("trial %d (%s): uncorrectable segment, ERR_UNCORRECTABLE did not count" % (trial.number, label))
    if not any_lost and uncorrectable != 0:
        counts["counter mismatches"] += 1
        report("trial %d (%s): ERR_UNCORRECTABLE counted %d, reedsolo corrects all" % (trial.number, label, uncorrectable))
    if not any_lost and any_hit and corrected == 0:
        counts["counter mismatches"] += 1
        report("trial %d (%s): corrected segments, ERR_CORRECTED did not count" % (trial.number, label))


FAILURES = ("corrupt lines", "recovered past reedsolo", "SLVERR not allowed", "bad responses",
            "counter mismatches", "unjudged")
COLUMNS = ("trials", "codewords hit", "segments uncorrectable", "lines", "OKAY lines", "SLVERR lines") + FAILURES


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="+")
    parser.add_argument("--limit", type=int, default=40, help="failure lines printed")
    args = parser.parse_args()
    trials = [trial for path in args.logs for trial in parse(path)]
    printed = []

    def report(text):
        printed.append(text)
        if len(printed) <= args.limit:
            print("rga-campaign: " + text)

    figures = {}
    for trial in trials:
        judge(trial, figures, report)
    print("rga-campaign: " + " | ".join(COLUMNS))
    total = Counter()
    for label in sorted(figures):
        total.update(figures[label])
        print("rga-campaign: %-20s %s" % (label, " ".join(str(figures[label][c]) for c in COLUMNS)))
    print("rga-campaign: %-20s %s" % ("all", " ".join(str(total[c]) for c in COLUMNS)))
    failed = not trials or any(total[c] for c in FAILURES)
    if not trials:
        print("rga-campaign: the log holds no trial")
    print("rga-campaign: %s (%d findings)" % ("FAIL" if failed else "PASS", len(printed)))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
