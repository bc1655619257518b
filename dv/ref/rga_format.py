"""Riga-IMC storage format, from CRC segments to slabs and map entries."""
from functools import lru_cache

import crc32c
from reedsolo import RSCodec

STRIPE_BYTES = 80
LINE_BYTES = 64
LINES_PER_PAGE = 64
PAGE_BYTES = 4096
CHUNK_1K_BYTES = 1024
CODEWORD_BYTES = 64
CHECK_BYTES = 16
CRC_BYTES = 4
DEVICES = 10
DEVICE_BYTES = 8
RAW_CLASS = 65
ENTRY_BYTES = 16
ENTRIES_PER_STRIPE = 4
MASK_OFFSET = 4112

MODE_ZERO = 0
MODE_RAW = 1
MODE_LZ4_4K = 2
MODE_LZ4_1K = 3
MODE_DEFL_4K = 4
MODE_DEFL_1K = 5
MODE_NAMES = {
    MODE_ZERO: "zero",
    MODE_RAW: "raw",
    MODE_LZ4_4K: "lz4-4k",
    MODE_LZ4_1K: "lz4-1k",
    MODE_DEFL_4K: "deflate-4k",
    MODE_DEFL_1K: "deflate-1k",
}
MODES_4K = (MODE_LZ4_4K, MODE_DEFL_4K)
MODES_LZ4 = (MODE_LZ4_4K, MODE_LZ4_1K)
MODES_DEFLATE = (MODE_DEFL_4K, MODE_DEFL_1K)

# reedsolo's defaults are the code of the specification: 0x11d, generator 2, fcr 0
_CODEC = RSCodec(CHECK_BYTES)


def crc(data):
    return crc32c.crc32c(bytes(data))


def ceil_div(value, divisor):
    return -(-value // divisor)


def chunk_count(mode):
    if mode == MODE_ZERO:
        return 0
    return 1 if mode in MODES_4K else 4


def chunk_size(mode):
    return PAGE_BYTES if mode in MODES_4K else CHUNK_1K_BYTES


def segment_ranges(length, seg_log2):
    """Chunk byte ranges of the n segments; trailing ones may be empty."""
    count = 1 << seg_log2
    size = (length + count - 1) >> seg_log2
    ranges = []
    for index in range(count):
        start = min(index * size, length)
        ranges.append((start, min((index + 1) * size, length)))
    return ranges


def expand_chunk(chunk, seg_log2):
    out = bytearray()
    for start, end in segment_ranges(len(chunk), seg_log2):
        out += chunk[start:end]
        out += crc(chunk[start:end]).to_bytes(CRC_BYTES, "little")
    return bytes(out)


def expanded_length(chunk_lengths, seg_log2):
    return sum(chunk_lengths) + CRC_BYTES * (1 << seg_log2) * len(chunk_lengths)


def codewords(expanded):
    return ceil_div(expanded, CODEWORD_BYTES)


def data_stripes(codeword_count):
    return ceil_div(CODEWORD_BYTES * codeword_count, STRIPE_BYTES)


def ecc_stripes(codeword_count):
    return ceil_div(CHECK_BYTES * codeword_count, STRIPE_BYTES)


def slab_class(codeword_count):
    return data_stripes(codeword_count) + ecc_stripes(codeword_count)


@lru_cache(maxsize=65536)
def _check_bytes(message):
    return bytes(_CODEC.encode(message)[-CHECK_BYTES:])


def check_bytes(message):
    assert len(message) == CODEWORD_BYTES
    return _check_bytes(bytes(message))


def mask_bytes(mask):
    body = mask.to_bytes(8, "little")
    return body + crc(body).to_bytes(CRC_BYTES, "little")


def build_slab(chunks, seg_log2, poison_mask=None):
    """Stripes of one page's slab, from its chunks (writer side)."""
    expanded = bytearray()
    for chunk in chunks:
        expanded += expand_chunk(chunk, seg_log2)
    if poison_mask is not None:
        assert len(expanded) == MASK_OFFSET
    count = codewords(len(expanded))
    if poison_mask is not None:
        expanded += mask_bytes(poison_mask)
    expanded += bytes(CODEWORD_BYTES * count - len(expanded))
    data_count = data_stripes(count)
    data_region = bytes(expanded) + bytes(STRIPE_BYTES * data_count - len(expanded))
    ecc_region = bytearray()
    for index in range(count):
        ecc_region += check_bytes(expanded[CODEWORD_BYTES * index : CODEWORD_BYTES * (index + 1)])
    ecc_count = ecc_stripes(count)
    ecc_region += bytes(STRIPE_BYTES * ecc_count - len(ecc_region))
    region = data_region + bytes(ecc_region)
    return [region[STRIPE_BYTES * k : STRIPE_BYTES * (k + 1)] for k in range(data_count + ecc_count)]


# Map entry fields: (name, low bit, width)
ENTRY_FIELDS = (
    ("mode", 0, 3),
    ("seg_log2", 3, 2),
    ("poison", 5, 1),
    ("sub", 6, 3),
    ("start_stripe", 9, 32),
    ("slab_class", 41, 7),
    ("chunk_len0", 48, 13),
    ("chunk_len1", 61, 13),
    ("chunk_len2", 74, 13),
    ("chunk_len3", 87, 13),
    ("reserved", 100, 28),
)


def pack_entry(fields):
    value = 0
    for name, low, width in ENTRY_FIELDS:
        field = fields.get(name, 0)
        assert 0 <= field < (1 << width), name
        value |= field << low
    return value.to_bytes(ENTRY_BYTES, "little")


def unpack_entry(raw):
    value = int.from_bytes(raw, "little")
    fields = {name: (value >> low) & ((1 << width) - 1) for name, low, width in ENTRY_FIELDS}
    fields["chunk_len"] = [fields["chunk_len%d" % c] for c in range(4)]
    return fields


def map_location(page, subchannels):
    """Subchannel, stripe and byte offset of a page's map entry."""
    group = page // ENTRIES_PER_STRIPE
    return group % subchannels, group // subchannels, ENTRY_BYTES * (page % ENTRIES_PER_STRIPE)


def slab_base(host_pages, subchannels):
    return ceil_div(host_pages, ENTRIES_PER_STRIPE * subchannels)


def inline_stripe(data):
    assert len(data) == CODEWORD_BYTES
    return bytes(data) + check_bytes(data)
