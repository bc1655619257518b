"""Deflate reference parser and encoder for the rga_infl testbench.

The parser follows RFC 1951 and zlib's acceptance rules, and groups symbols
into the decoder's work entries (a literal pair, a literal followed by the end
of block, or one match) so that the testbench knows which input bit each
output line depends on. The encoder writes one dynamic block from a token list
with chosen code lengths, so that malformed headers can be built on purpose.
"""
import heapq

CL_ORDER = [16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15]
LENGTH_BASE = [3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59,
               67, 83, 99, 115, 131, 163, 195, 227, 258]
LENGTH_EXTRA = [0] * 8 + [1] * 4 + [2] * 4 + [3] * 4 + [4] * 4 + [5] * 4 + [0]
DIST_BASE = [1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769,
             1025, 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577]
DIST_EXTRA = [0, 0, 0, 0] + [n // 2 - 1 for n in range(4, 30)]

# Format error kinds, numbered as in the decoder's package
FMT_NONE = 0
FMT_BLOCK_TYPE = 1
FMT_TOO_MANY = 2
FMT_CL_CODE = 3
FMT_REPEAT = 4
FMT_LITLEN_CODE = 5
FMT_DIST_CODE = 6
FMT_NO_EOB_CODE = 7
FMT_BAD_SYMBOL = 8
FMT_DIST_FAR = 9
FMT_OVERRUN = 10
FMT_SHORT = 11
FMT_TRUNCATED = 12


class Fault(Exception):
    def __init__(self, kind, out_bytes):
        super().__init__(kind)
        self.kind = kind
        self.out_bytes = out_bytes


class Bits:
    def __init__(self, data):
        self.data = data
        self.pos = 0

    def peek(self, count):
        value = 0
        for index in range(count):
            bit_pos = self.pos + index
            byte = self.data[bit_pos >> 3] if (bit_pos >> 3) < len(self.data) else 0
            value |= ((byte >> (bit_pos & 7)) & 1) << index
        return value

    def take(self, count, out_bytes=0):
        if self.pos + count > 8 * len(self.data):
            raise Fault(FMT_TRUNCATED, out_bytes)
        value = self.peek(count)
        self.pos += count
        return value


class Code:
    """Canonical code from lengths, with zlib's checks."""

    def __init__(self, lengths):
        self.lengths = lengths
        self.count = [0] * 16
        for length in lengths:
            if length:
                self.count[length] += 1
        self.max_len = max([0] + [n for n in lengths if n])
        left = 1
        self.over = False
        for length in range(1, 16):
            left = 2 * left - self.count[length]
            if left < 0:
                self.over = True
        self.incomplete = left > 0
        self.first = [0] * 16
        code = 0
        for length in range(1, 16):
            self.first[length] = code
            code = (code + self.count[length]) << 1
        self.table = {}
        next_code = list(self.first)
        for symbol, length in enumerate(lengths):
            if length:
                self.table[(length, next_code[length])] = symbol
                next_code[length] += 1

    def decode(self, bits):
        """Symbol and code length at the read position, or None."""
        code = 0
        for length in range(1, 16):
            code = (code << 1) | bits.peek(length) >> (length - 1) & 1
            offset = code - self.first[length]
            if 0 <= offset < self.count[length]:
                return self.table[(length, code)], length
        return None

    def codes(self):
        return {symbol: (code, length) for (length, code), symbol in self.table.items()}


class Entry:
    def __init__(self, out_start, out_count, end_bit, symbols, last=False):
        self.out_start = out_start
        self.out_count = out_count
        self.end_bit = end_bit
        self.symbols = symbols
        self.last = last


class Parsed:
    def __init__(self):
        self.output = bytearray()
        self.entries = []
        self.fault = None
        self.fault_out = 0
        self.header_bits = 0
        self.header_symbols = 0


def parse(data, chunk_len):
    """Decode one block the way the decoder does, recording its work entries."""
    result = Parsed()
    bits = Bits(data)
    out = result.output
    try:
        bfinal = bits.take(1)
        btype = bits.take(2)
        if not bfinal or btype != 2:
            raise Fault(FMT_BLOCK_TYPE, 0)
        hlit = bits.take(5) + 257
        hdist = bits.take(5) + 1
        hclen = bits.take(4) + 4
        if hlit > 286 or hdist > 30:
            raise Fault(FMT_TOO_MANY, 0)
        cl_lengths = [0] * 19
        for index in range(hclen):
            cl_lengths[CL_ORDER[index]] = bits.take(3)
        cl_code = Code(cl_lengths)
        if cl_code.over or cl_code.incomplete:
            raise Fault(FMT_CL_CODE, 0)
        lengths = []
        total = hlit + hdist
        while len(lengths) < total:
            found = cl_code.decode(bits)
            symbol, code_len = found
            bits.take(code_len)
            result.header_symbols += 1
            if symbol < 16:
                lengths.append(symbol)
                continue
            if symbol == 16:
                if not lengths:
                    raise Fault(FMT_REPEAT, 0)
                count = 3 + bits.take(2)
                value = lengths[-1]
            elif symbol == 17:
                count = 3 + bits.take(3)
                value = 0
            else:
                count = 11 + bits.take(7)
                value = 0
            if len(lengths) + count > total:
                raise Fault(FMT_REPEAT, 0)
            lengths += [value] * count
        litlen = Code(lengths[:hlit])
        dist = Code(lengths[hlit:])
        if lengths[256] == 0:
            raise Fault(FMT_NO_EOB_CODE, 0)
        if litlen.over or (litlen.incomplete and litlen.max_len > 1):
            raise Fault(FMT_LITLEN_CODE, 0)
        if dist.over or (dist.incomplete and dist.max_len > 1):
            raise Fault(FMT_DIST_CODE, 0)
        result.header_bits = bits.pos

        while True:
            start = len(out)
            found = litlen.decode(bits)
            if found is None:
                raise Fault(FMT_BAD_SYMBOL, start)
            symbol, code_len = found
            if symbol < 256:
                second_pos = bits.pos + code_len
                saved = bits.pos
                bits.pos = second_pos
                second = litlen.decode(bits)
                bits.pos = saved
                bits.take(code_len, start)
                if second is not None and second[0] <= 256:
                    if second[0] == 256:
                        bits.take(second[1], start)
                        if start + 1 != chunk_len:
                            raise Fault(FMT_SHORT if start + 1 < chunk_len else FMT_OVERRUN, start)
                        out.append(symbol)
                        result.entries.append(Entry(start, 1, bits.pos, 2, last=True))
                        return result
                    bits.take(second[1], start)
                    if start + 2 > chunk_len:
                        raise Fault(FMT_OVERRUN, start)
                    out.append(symbol)
                    out.append(second[0])
                    result.entries.append(Entry(start, 2, bits.pos, 2))
                else:
                    if start + 1 > chunk_len:
                        raise Fault(FMT_OVERRUN, start)
                    out.append(symbol)
                    result.entries.append(Entry(start, 1, bits.pos, 1))
                continue
            if symbol == 256:
                bits.take(code_len, start)
                if start != chunk_len:
                    raise Fault(FMT_SHORT, start)
                result.entries.append(Entry(start, 0, bits.pos, 1, last=True))
                return result
            bits.take(code_len, start)
            index = symbol - 257
            length = LENGTH_BASE[index] + bits.take(LENGTH_EXTRA[index], start)
            found = dist.decode(bits)
            if found is None:
                raise Fault(FMT_BAD_SYMBOL, start)
            dsym, dlen = found
            bits.take(dlen, start)
            distance = DIST_BASE[dsym] + bits.take(DIST_EXTRA[dsym], start)
            if distance > start:
                raise Fault(FMT_DIST_FAR, start)
            if start + length > chunk_len:
                raise Fault(FMT_OVERRUN, start)
            for _ in range(length):
                out.append(out[-distance])
            result.entries.append(Entry(start, length, bits.pos, 1))
    except Fault as fault:
        result.fault = fault.kind
        result.fault_out = fault.out_bytes
    except TypeError:
        result.fault = FMT_CL_CODE
        result.fault_out = 0
    return result


# Encoder

class BitWriter:
    def __init__(self):
        self.bits = []

    def put(self, value, count):
        for index in range(count):
            self.bits.append((value >> index) & 1)

    def put_code(self, code, length):
        for index in range(length - 1, -1, -1):
            self.bits.append((code >> index) & 1)

    def data(self):
        out = bytearray((len(self.bits) + 7) // 8)
        for index, bit in enumerate(self.bits):
            out[index >> 3] |= bit << (index & 7)
        return bytes(out)


def huffman_lengths(freqs, limit=15):
    """Code lengths from frequencies, at most limit bits."""
    symbols = [index for index, freq in enumerate(freqs) if freq]
    lengths = [0] * len(freqs)
    if not symbols:
        return lengths
    if len(symbols) == 1:
        lengths[symbols[0]] = 1
        return lengths
    scale = 1
    while True:
        heap = [(max(1, freqs[symbol] // scale), index, [symbol]) for index, symbol in enumerate(symbols)]
        heapq.heapify(heap)
        counter = len(heap)
        depth = {symbol: 0 for symbol in symbols}
        while len(heap) > 1:
            weight_a, _, group_a = heapq.heappop(heap)
            weight_b, _, group_b = heapq.heappop(heap)
            for symbol in group_a + group_b:
                depth[symbol] += 1
            heapq.heappush(heap, (weight_a + weight_b, counter, group_a + group_b))
            counter += 1
        if max(depth.values()) <= limit:
            for symbol, value in depth.items():
                lengths[symbol] = value
            return lengths
        scale *= 2


def length_symbol(length):
    for index in range(28, -1, -1):
        if length >= LENGTH_BASE[index]:
            return index
    raise ValueError(length)


def dist_symbol(distance):
    for index in range(29, -1, -1):
        if distance >= DIST_BASE[index]:
            return index
    raise ValueError(distance)


def lz_tokens(data, max_dist=4096, min_len=3):
    """Greedy matching with a hash of three bytes; ('L', byte) or ('M', length, distance)."""
    tokens = []
    heads = {}
    pos = 0
    while pos < len(data):
        best_len = 0
        best_dist = 0
        if pos + min_len <= len(data):
            key = bytes(data[pos:pos + 3])
            for candidate in reversed(heads.get(key, [])[-16:]):
                distance = pos - candidate
                if distance > max_dist:
                    continue
                length = 0
                while (pos + length < len(data) and length < 258 and
                       data[candidate + length] == data[pos + length]):
                    length += 1
                if length > best_len:
                    best_len = length
                    best_dist = distance
        if best_len >= min_len:
            tokens.append(('M', best_len, best_dist))
            step = best_len
        else:
            tokens.append(('L', data[pos]))
            step = 1
        for offset in range(step):
            if pos + offset + 3 <= len(data):
                heads.setdefault(bytes(data[pos + offset:pos + offset + 3]), []).append(pos + offset)
        pos += step
    return tokens


def cl_runs(lengths, use_runs=True):
    """Code-length symbols with run codes: (symbol, extra value, extra bits)."""
    out = []
    index = 0
    while index < len(lengths):
        value = lengths[index]
        run = 1
        while index + run < len(lengths) and lengths[index + run] == value:
            run += 1
        if not use_runs:
            out.append((value, 0, 0))
            index += 1
            continue
        if value == 0 and run >= 11:
            count = min(run, 138)
            out.append((18, count - 11, 7))
        elif value == 0 and run >= 3:
            count = min(run, 10)
            out.append((17, count - 3, 3))
        elif value != 0 and run >= 4:
            out.append((value, 0, 0))
            count = 1 + min(run - 1, 6)
            out.append((16, count - 4, 2))
        else:
            count = 1
            out.append((value, 0, 0))
        index += count
    return out


def encode(tokens, litlen_lengths=None, dist_lengths=None, hlit=None, hdist=None,
           cl_lengths=None, cl_symbols=None, bfinal=1, btype=2, use_runs=True, end=True,
           symbol_override=None):
    """One Deflate block from tokens; any part of the header can be forced."""
    lit_freq = [0] * 286
    dist_freq = [0] * 30
    for token in tokens:
        if token[0] == 'L':
            lit_freq[token[1]] += 1
        else:
            lit_freq[257 + length_symbol(token[1])] += 1
            dist_freq[dist_symbol(token[2])] += 1
    lit_freq[256] += 1
    if litlen_lengths is None:
        litlen_lengths = huffman_lengths(lit_freq)
    if dist_lengths is None:
        dist_lengths = huffman_lengths(dist_freq)
        if not any(dist_lengths):
            dist_lengths[0] = 1
    if hlit is None:
        hlit = max(257, max(i + 1 for i, n in enumerate(litlen_lengths) if n) if any(litlen_lengths) else 257)
    if hdist is None:
        hdist = max(1, max(i + 1 for i, n in enumerate(dist_lengths) if n) if any(dist_lengths) else 1)
    all_lengths = (list(litlen_lengths) + [0] * 288)[:hlit] + (list(dist_lengths) + [0] * 32)[:hdist]
    if cl_symbols is None:
        cl_symbols = cl_runs(all_lengths, use_runs)
    if cl_lengths is None:
        cl_freq = [0] * 19
        for symbol, _, _ in cl_symbols:
            cl_freq[symbol] += 1
        cl_lengths = huffman_lengths(cl_freq, 7)
        if sum(1 for n in cl_lengths if n) == 1:
            other = 1 if cl_lengths[0] == 0 else 0
            cl_lengths[other] = 1
    hclen = 19
    while hclen > 4 and cl_lengths[CL_ORDER[hclen - 1]] == 0:
        hclen -= 1

    writer = BitWriter()
    writer.put(bfinal, 1)
    writer.put(btype, 2)
    writer.put(hlit - 257, 5)
    writer.put(hdist - 1, 5)
    writer.put(hclen - 4, 4)
    for index in range(hclen):
        writer.put(cl_lengths[CL_ORDER[index]], 3)
    cl_codes = Code(cl_lengths).codes()
    for symbol, extra, extra_bits in cl_symbols:
        writer.put_code(*cl_codes[symbol])
        writer.put(extra, extra_bits)
    lit_codes = Code(list(litlen_lengths)).codes()
    dist_codes = Code(list(dist_lengths)).codes()
    if symbol_override:
        lit_codes.update(symbol_override.get('lit', {}))
        dist_codes.update(symbol_override.get('dist', {}))
    for token in tokens:
        if token[0] == 'L':
            writer.put_code(*lit_codes[token[1]])
        else:
            index = length_symbol(token[1])
            writer.put_code(*lit_codes[257 + index])
            writer.put(token[1] - LENGTH_BASE[index], LENGTH_EXTRA[index])
            dsym = dist_symbol(token[2])
            writer.put_code(*dist_codes[dsym])
            writer.put(token[2] - DIST_BASE[dsym], DIST_EXTRA[dsym])
    if end:
        writer.put_code(*lit_codes[256])
    return writer.data()
