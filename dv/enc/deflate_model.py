"""Deflate reference for the encoder tests: code lengths by the encoder's rule,
canonical codes, RFC 1951 symbol tables and a raw-deflate block writer."""

LITLEN_SYMBOLS = 286
DIST_SYMBOLS = 30
CL_SYMBOLS = 19
EOB = 256
MAX_BITS = 15
CL_MAX_BITS = 7
CL_ORDER = [16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15]

LENGTH_BASE = [3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59,
               67, 83, 99, 115, 131, 163, 195, 227, 258]
LENGTH_EXTRA = [0] * 8 + [1] * 4 + [2] * 4 + [3] * 4 + [4] * 4 + [5] * 4 + [0]
DIST_BASE = [1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769,
             1025, 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577]
DIST_EXTRA = [0, 0, 0, 0] + [bits for bits in range(1, 14) for _ in (0, 1)]
CL_EXTRA = {16: 2, 17: 3, 18: 7}


def length_symbol(length):
    """Length code 257 to 285 of a match length 3 to 258."""
    for index in range(len(LENGTH_BASE) - 1, -1, -1):
        if length >= LENGTH_BASE[index]:
            return 257 + index
    raise ValueError(length)


def dist_symbol(distance):
    """Distance code of a distance 1 to 32768."""
    for index in range(len(DIST_BASE) - 1, -1, -1):
        if distance >= DIST_BASE[index]:
            return index
    raise ValueError(distance)


def extra_bits(symbol, alphabet):
    """Extra bits that follow a symbol of the literal/length or distance alphabet."""
    if alphabet == "dist":
        return DIST_EXTRA[symbol]
    return LENGTH_EXTRA[symbol - 257] if symbol > EOB else 0


def shannon_length(count, total):
    """Smallest s >= 1 with count * 2^s >= total."""
    length = 1
    while (count << length) < total:
        length += 1
    return length


def code_lengths(counts, max_bits, lone_pair=True):
    """Code lengths by the encoder's rule: Shannon lengths, then a top-down
    fill that keeps the code complete, assigned in (Shannon length, symbol)
    order. With fewer than two used symbols, the code-length code gets two
    codes of length 1 (lone_pair), and the other alphabets give a lone used
    symbol length 1 and no code to any other symbol."""
    used = [index for index, count in enumerate(counts) if count]
    lengths = [0] * len(counts)
    if len(used) < 2:
        if not lone_pair:
            for index in used:
                lengths[index] = 1
            return lengths
        first = used[0] if used else 0
        second = 1 if first == 0 else 0
        lengths[first] = 1
        lengths[second] = 1
        return lengths
    total = sum(counts)
    shannon = {index: shannon_length(counts[index], total) for index in used}
    if max(shannon.values()) > max_bits:
        raise ValueError("Shannon length above the limit")
    cumulative = [0] * (max_bits + 1)
    for level in range(1, max_bits + 1):
        cumulative[level] = cumulative[level - 1] + sum(
            1 for index in used if shannon[index] == level)
    slots = 2
    placed = 0
    filled = [0] * (max_bits + 1)
    for level in range(1, max_bits + 1):
        remaining = len(used) - placed
        required = cumulative[level] - placed
        take = max(required, 2 * slots - remaining, 0)
        if take > slots:
            raise ValueError("fill ran out of slots")
        placed += take
        filled[level] = placed
        slots = 2 * (slots - take)
    if placed != len(used) or slots != 0:
        raise ValueError("fill did not close the code")
    order = sorted(used, key=lambda index: (shannon[index], index))
    for rank, index in enumerate(order):
        level = 1
        while filled[level] <= rank:
            level += 1
        lengths[index] = level
    return lengths


def canonical_codes(lengths):
    """RFC 1951 canonical codes, as (code, length) with the code MSB first."""
    bl_count = [0] * (MAX_BITS + 2)
    for length in lengths:
        if length:
            bl_count[length] += 1
    next_code = [0] * (MAX_BITS + 2)
    code = 0
    for bits in range(1, MAX_BITS + 1):
        code = (code + bl_count[bits - 1]) << 1
        next_code[bits] = code
    codes = []
    for length in lengths:
        if length:
            codes.append((next_code[length], length))
            next_code[length] += 1
        else:
            codes.append((0, 0))
    return codes


def block_counts(tokens):
    """Literal/length and distance counts of (literal byte) or (length, distance) tokens."""
    litlen = [0] * LITLEN_SYMBOLS
    dist = [0] * DIST_SYMBOLS
    for token in tokens:
        if isinstance(token, int):
            litlen[token] += 1
        else:
            litlen[length_symbol(token[0])] += 1
            dist[dist_symbol(token[1])] += 1
    return litlen, dist


def body_bits(litlen_counts, dist_counts, litlen_lengths, dist_lengths):
    """Bits of the symbols and extra bits of a block, end-of-block included."""
    bits = litlen_lengths[EOB]
    for symbol, count in enumerate(litlen_counts):
        if count:
            bits += count * (litlen_lengths[symbol] + extra_bits(symbol, "litlen"))
    for symbol, count in enumerate(dist_counts):
        if count:
            bits += count * (dist_lengths[symbol] + extra_bits(symbol, "dist"))
    return bits


def run_length_code(lengths):
    """Code-length symbols (symbol, extra value) of a length sequence: runs of
    zeros as 17 or 18, repeats of a nonzero length as 16 after one literal."""
    symbols = []
    index = 0
    while index < len(lengths):
        value = lengths[index]
        run = 1
        while index + run < len(lengths) and lengths[index + run] == value:
            run += 1
        index += run
        if value == 0:
            while run >= 11:
                step = min(run, 138)
                symbols.append((18, step - 11))
                run -= step
            if run >= 3:
                symbols.append((17, run - 3))
                run = 0
            symbols.extend([(0, 0)] * run)
        else:
            symbols.append((value, 0))
            run -= 1
            while run >= 3:
                step = min(run, 6)
                symbols.append((16, step - 3))
                run -= step
            symbols.extend([(value, 0)] * run)
    return symbols


def cl_counts_flattened(symbols):
    """Code-length alphabet counts, each used count raised by total / 64 + 1
    so that no Shannon length exceeds 7 bits."""
    counts = [0] * CL_SYMBOLS
    for symbol, _ in symbols:
        counts[symbol] += 1
    total = sum(counts)
    return [count + (total >> 6) + 1 if count else 0 for count in counts]


class BitWriter:
    """LSB-first bit writer of RFC 1951."""

    def __init__(self):
        self.value = 0
        self.count = 0

    def put(self, value, bits):
        self.value |= (value & ((1 << bits) - 1)) << self.count
        self.count += bits

    def put_code(self, code, length):
        self.put(int(format(code, "0{}b".format(length))[::-1], 2), length)

    def data(self):
        return self.value.to_bytes((self.count + 7) // 8, "little")


def header(litlen_lengths, dist_lengths):
    """Dynamic header fields: HLIT, HDIST, code-length symbols and code."""
    hlit = max(257, max(index for index, length in enumerate(litlen_lengths) if length) + 1)
    hdist = max([1] + [index + 1 for index, length in enumerate(dist_lengths) if length])
    symbols = run_length_code(litlen_lengths[:hlit] + dist_lengths[:hdist])
    cl_lengths = code_lengths(cl_counts_flattened(symbols), CL_MAX_BITS)
    hclen = 4
    for position, symbol in enumerate(CL_ORDER):
        if cl_lengths[symbol]:
            hclen = max(hclen, position + 1)
    return hlit, hdist, hclen, symbols, cl_lengths


def header_bits(litlen_lengths, dist_lengths):
    """Bits of the block header, BFINAL and BTYPE included."""
    _, _, hclen, symbols, cl_lengths = header(litlen_lengths, dist_lengths)
    bits = 3 + 5 + 5 + 4 + 3 * hclen
    for symbol, _ in symbols:
        bits += cl_lengths[symbol] + CL_EXTRA.get(symbol, 0)
    return bits


def write_block(writer, tokens, litlen_lengths, dist_lengths, final=True):
    """One dynamic block of tokens with the given code lengths."""
    hlit, hdist, hclen, symbols, cl_lengths = header(litlen_lengths, dist_lengths)
    writer.put(1 if final else 0, 1)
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
    litlen_codes = canonical_codes(litlen_lengths)
    dist_codes = canonical_codes(dist_lengths)
    for token in tokens:
        if isinstance(token, int):
            writer.put_code(*litlen_codes[token])
            continue
        length, distance = token
        symbol = length_symbol(length)
        writer.put_code(*litlen_codes[symbol])
        writer.put(length - LENGTH_BASE[symbol - 257], LENGTH_EXTRA[symbol - 257])
        symbol = dist_symbol(distance)
        writer.put_code(*dist_codes[symbol])
        writer.put(distance - DIST_BASE[symbol], DIST_EXTRA[symbol])
    writer.put_code(*litlen_codes[EOB])


def block_lengths(litlen_counts, dist_counts):
    """Code lengths of a block from its histogram, end-of-block counted once."""
    litlen = list(litlen_counts)
    litlen[EOB] += 1
    return (code_lengths(litlen, MAX_BITS, lone_pair=False),
            code_lengths(list(dist_counts), MAX_BITS, lone_pair=False))


def stream_bytes(tokens):
    """Bytes of a raw deflate stream of one block, as the encoder writes it."""
    litlen_counts, dist_counts = block_counts(tokens)
    litlen_lengths, dist_lengths = block_lengths(litlen_counts, dist_counts)
    writer = BitWriter()
    write_block(writer, tokens, litlen_lengths, dist_lengths)
    return writer.data()
