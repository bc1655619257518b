"""Reference model for the encoder tests: LZ tokenizer, LZ4 block writer, mode rule."""
import math

LITERAL, MATCH, COVERED = 0, 1, 2

PAGE_BYTES = 4096
CHUNK_BYTES = 1024
MATCH_MIN = 4
MATCH_MAX = 258
DIST_MAX_4K = 4095
LAST_LITERALS = 5
MFLIMIT = 12
RAW_CLASS = 65

MODE_ZERO, MODE_RAW, MODE_LZ4_4K, MODE_LZ4_1K, MODE_DEFL_4K, MODE_DEFL_1K = range(6)
MODE_NAMES = ["zero", "raw", "lz4-4k", "lz4-1k", "deflate-4k", "deflate-1k"]


def tokenize_block(data, start, end, max_dist, style="greedy", chain=24):
    """Greedy LZ over data[start:end] as one LZ4 block.

    Returns one (kind, length, distance) per byte. style "literal" emits no
    matches, "short" caps every match at the minimum length.
    """
    tokens = [(LITERAL, 0, 0)] * (end - start)
    if style == "literal":
        return tokens
    table = {}
    pos = start
    while pos < end:
        best_len, best_dist = 0, 0
        last_start = end - MFLIMIT
        if pos <= last_start:
            key = bytes(data[pos:pos + 4])
            limit = min(MATCH_MAX, end - LAST_LITERALS - pos)
            if style == "short":
                limit = min(limit, MATCH_MIN)
            for cand in reversed(table.get(key, [])[-chain:]):
                dist = pos - cand
                if dist > max_dist:
                    break
                length = 0
                while length < limit and data[cand + length] == data[pos + length]:
                    length += 1
                if length > best_len:
                    best_len, best_dist = length, dist
                    if length == limit:
                        break
        if best_len >= MATCH_MIN:
            tokens[pos - start] = (MATCH, best_len, best_dist)
            for offset in range(1, best_len):
                tokens[pos - start + offset] = (COVERED, 0, 0)
            step = best_len
        else:
            step = 1
        for covered in range(pos, pos + step):
            if covered + 4 <= end:
                table.setdefault(bytes(data[covered:covered + 4]), []).append(covered)
        pos += step
    return tokens


def tokenize_page(page, style_4k="greedy", style_1k="greedy"):
    """Both token streams of a page: the 4 KB block and four 1 KB blocks."""
    stream_4k = tokenize_block(page, 0, PAGE_BYTES, DIST_MAX_4K, style_4k)
    stream_1k = []
    for chunk in range(4):
        start = chunk * CHUNK_BYTES
        stream_1k += tokenize_block(page, start, start + CHUNK_BYTES, CHUNK_BYTES - 1, style_1k)
    return stream_4k, stream_1k


def _length_ext(out, value):
    while value >= 255:
        out.append(255)
        value -= 255
    out.append(value)


def lz4_block(page, tokens, start, end):
    """LZ4 block bytes for data[start:end] from its tokens (block format, no frame)."""
    out = bytearray()
    literal_start = start
    pos = start
    while pos < end:
        kind, length, dist = tokens[pos - start]
        if kind == MATCH:
            literals = pos - literal_start
            out.append((min(literals, 15) << 4) | min(length - MATCH_MIN, 15))
            if literals >= 15:
                _length_ext(out, literals - 15)
            out += page[literal_start:pos]
            out += dist.to_bytes(2, "little")
            if length - MATCH_MIN >= 15:
                _length_ext(out, length - MATCH_MIN - 15)
            pos += length
            literal_start = pos
        else:
            pos += 1
    literals = end - literal_start
    out.append(min(literals, 15) << 4)
    if literals >= 15:
        _length_ext(out, literals - 15)
    out += page[literal_start:end]
    return bytes(out)


def page_blocks(page, stream_4k, stream_1k):
    block_4k = lz4_block(page, stream_4k, 0, PAGE_BYTES)
    blocks_1k = [
        lz4_block(page, stream_1k[c * CHUNK_BYTES:(c + 1) * CHUNK_BYTES], c * CHUNK_BYTES,
                  (c + 1) * CHUNK_BYTES) for c in range(4)
    ]
    return block_4k, blocks_1k


def slab_class(expanded):
    codewords = math.ceil(expanded / 64)
    return math.ceil(64 * codewords / 80) + math.ceil(16 * codewords / 80)


def choose_mode(zero, size_4k, sizes_1k, csr, deflate=None):
    """The mode rule. csr holds mu_blk, mu_huff, phi, seg_log2, deflate_enable.

    deflate is None or (z4, [z_c]). Returns (mode, seg_log2, class, chunk lengths).
    """
    if zero:
        return MODE_ZERO, 0, 0, [0, 0, 0, 0]
    sum_1k = sum(sizes_1k)
    use_4k = sum_1k * 256 >= csr["mu_blk"] * size_4k
    lz_size = size_4k if use_4k else sum_1k
    use_deflate = False
    if deflate is not None and csr["deflate_enable"]:
        z_size = deflate[0] if use_4k else sum(deflate[1])
        use_deflate = lz_size * csr["phi"] * csr["mu_huff"] >= z_size * 65536
    if use_4k:
        length = deflate[0] if use_deflate else size_4k
        lengths = [length, 0, 0, 0]
        seg_log2 = 2
        mode = MODE_DEFL_4K if use_deflate else MODE_LZ4_4K
        expanded = length + 16
    else:
        lengths = list(deflate[1]) if use_deflate else list(sizes_1k)
        seg_log2 = csr["seg_log2"]
        mode = MODE_DEFL_1K if use_deflate else MODE_LZ4_1K
        expanded = sum(lengths) + 16 * (1 << seg_log2)
    klass = slab_class(expanded)
    if klass >= RAW_CLASS:
        return MODE_RAW, csr["seg_log2"], RAW_CLASS, [CHUNK_BYTES] * 4
    return mode, seg_log2, klass, lengths
