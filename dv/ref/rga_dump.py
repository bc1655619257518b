"""Text dumps shared by the testbench and the reference checker."""
from dataclasses import dataclass, field


@dataclass
class ModeRecord:
    page: int
    mode: int
    lz4_4k: int
    lz4_1k: list
    deflate_4k: int
    deflate_1k: list
    csr: dict


@dataclass
class Dump:
    subchannels: int = 0
    host_pages: int = 0
    slab_limits: dict = field(default_factory=dict)
    free_stripes: dict = field(default_factory=dict)
    stripes: dict = field(default_factory=dict)
    mode_records: list = field(default_factory=list)
    expected: dict = field(default_factory=dict)
    unchecked: set = field(default_factory=set)
    trace: list = field(default_factory=list)


def stripe_to_hex(data):
    return int.from_bytes(data, "little").to_bytes(len(data), "big").hex()


def hex_to_bytes(text, size):
    return int(text, 16).to_bytes(size, "little")


def parse_lines(lines, dump=None):
    dump = dump if dump is not None else Dump()
    for number, line in enumerate(lines, 1):
        line = line.split("#", 1)[0].split()
        if not line:
            continue
        kind, fields = line[0], line[1:]
        try:
            if kind == "C" and fields[0] == "slab_limit":
                dump.slab_limits[int(fields[1])] = int(fields[2], 16)
            elif kind == "C" and fields[0] == "free_stripes":
                dump.free_stripes[int(fields[1])] = int(fields[2])
            elif kind == "C":
                setattr(dump, fields[0], int(fields[1], 0))
            elif kind == "S":
                dump.stripes[(int(fields[0]), int(fields[1], 16))] = hex_to_bytes(fields[2], 80)
            elif kind == "M":
                sizes = [int(value) for value in fields[2:12]]
                csr = {
                    "mu_blk": int(fields[12], 16),
                    "mu_huff": int(fields[13], 16),
                    "phi": int(fields[14], 16),
                    "deflate_enable": int(fields[15]),
                    "seg_log2": int(fields[16]),
                }
                dump.mode_records.append(
                    ModeRecord(int(fields[0], 16), int(fields[1]), sizes[0], sizes[1:5], sizes[5], sizes[6:10], csr)
                )
            elif kind == "L":
                dump.expected[(int(fields[0], 16), int(fields[1]))] = (
                    fields[2] == "POISON",
                    hex_to_bytes(fields[3], 64),
                )
            elif kind == "X":
                dump.unchecked.add(int(fields[0], 16))
            elif kind in ("R", "W"):
                dump.trace.append((kind, int(fields[0]), int(fields[1]), int(fields[2], 16)))
            else:
                raise ValueError("unknown record " + kind)
        except (IndexError, ValueError) as error:
            raise ValueError("dump line %d: %s" % (number, error)) from error
    return dump


def read(paths):
    dump = Dump()
    for path in paths:
        with open(path, encoding="ascii") as handle:
            parse_lines(handle, dump)
    return dump


def format_stripe(sub, stripe, data):
    return "S %d %08x %s" % (sub, stripe, stripe_to_hex(data))


def format_line(page, line, poisoned, data):
    return "L %x %d %s %s" % (page, line, "POISON" if poisoned else "OK", stripe_to_hex(data))


def format_mode(record):
    csr = record.csr
    sizes = [record.lz4_4k] + list(record.lz4_1k) + [record.deflate_4k] + list(record.deflate_1k)
    return "M %x %d %s %x %x %x %d %d" % (
        record.page,
        record.mode,
        " ".join(str(size) for size in sizes),
        csr["mu_blk"],
        csr["mu_huff"],
        csr["phi"],
        csr["deflate_enable"],
        csr["seg_log2"],
    )
