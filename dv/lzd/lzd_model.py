"""LZ4 block reference for the rga_lzd testbench: parser, cycle model and shaped encoder."""

BYTES_PER_CYCLE = 32
SEQUENCES_PER_CYCLE = 4
PIPELINE_CYCLES = 10
SHAPE_SLACK_CYCLES = 4
MATCH_MIN = 4
MATCH_MAX = 258
LAST_LITERALS = 5
MFLIMIT = 12
OPEN_LITERALS = 32


class Sequence:
    """One LZ4 sequence as found in the compressed block."""

    def __init__(self, token_pos, literal_pos, literal_len, offset, match_len, end_pos, final):
        self.token_pos = token_pos
        self.literal_pos = literal_pos
        self.literal_len = literal_len
        self.offset = offset
        self.match_len = match_len
        self.end_pos = end_pos
        self.final = final

    @property
    def length(self):
        return self.literal_len + self.match_len


class Parsed:
    """Result of decoding a block: sequences, output and the first fault."""

    def __init__(self):
        self.sequences = []
        self.output = bytearray()
        self.fault = None
        self.fault_out = 0
        self.fault_literals = 0
        self.fault_literal_pos = 0


def parse_block(block, out_len):
    """Decode an LZ4 block of known output size, stopping at the first fault."""
    result = Parsed()
    pos = 0
    out = result.output
    total = len(block)

    literal_pos = 0

    def fail(reason, literals=0):
        result.fault = reason
        result.fault_out = len(out)
        result.fault_literals = literals
        result.fault_literal_pos = literal_pos
        return result

    while True:
        token_pos = pos
        if pos >= total:
            return fail("ended before the final sequence")
        token = block[pos]
        pos += 1
        literal_len = token >> 4
        if literal_len == 15:
            while True:
                if pos >= total:
                    return fail("truncated literal length")
                extension = block[pos]
                pos += 1
                literal_len += extension
                if literal_len > out_len:
                    return fail("literal length beyond the chunk")
                if extension != 255:
                    break
        long_run = literal_len >= OPEN_LITERALS
        literal_pos = pos
        if len(out) + literal_len > out_len:
            return fail("literals overrun the chunk")
        if pos + literal_len == total:
            if len(out) + literal_len != out_len:
                return fail("block ended early", literal_len if long_run else 0)
            out.extend(block[pos:pos + literal_len])
            result.sequences.append(
                Sequence(token_pos, literal_pos, literal_len, 0, 0, total, True))
            return result
        if pos + literal_len + 2 > total:
            available = max(0, min(literal_len, total - pos))
            return fail("truncated offset", available if long_run else 0)
        literals = block[pos:pos + literal_len]
        pos += literal_len
        offset = block[pos] | (block[pos + 1] << 8)
        pos += 2
        match_len = (token & 15) + MATCH_MIN
        if (token & 15) == 15:
            while True:
                if pos >= total:
                    return fail("truncated match length", literal_len if long_run else 0)
                extension = block[pos]
                pos += 1
                match_len += extension
                if extension != 255:
                    break
        produced = len(out) + literal_len
        if offset == 0 or offset > produced or produced + match_len > out_len:
            return fail("bad offset or match overrun", literal_len if long_run else 0)
        out.extend(literals)
        for _ in range(match_len):
            out.append(out[-offset])
        result.sequences.append(
            Sequence(token_pos, literal_pos, literal_len, offset, match_len, pos, False))


def cycle_model(lengths):
    """C(p) for every output byte: 32 bytes and four sequences per cycle, greedy."""
    cycles = []
    cycle = 1
    used = 0
    touched = 0
    for length in lengths:
        remaining = length
        while remaining:
            if used == BYTES_PER_CYCLE or touched == SEQUENCES_PER_CYCLE:
                cycle += 1
                used = 0
                touched = 0
            take = min(remaining, BYTES_PER_CYCLE - used)
            cycles.extend([cycle] * take)
            used += take
            touched += 1
            remaining -= take
    return cycles


class ModelState:
    """Running cycle-model state, used by the shaping encoder."""

    def __init__(self):
        self.cycle = 1
        self.used = 0
        self.touched = 0

    def after(self, length):
        state = ModelState()
        state.cycle, state.used, state.touched = self.cycle, self.used, self.touched
        remaining = length
        while remaining:
            if state.used == BYTES_PER_CYCLE or state.touched == SEQUENCES_PER_CYCLE:
                state.cycle += 1
                state.used = 0
                state.touched = 0
            take = min(remaining, BYTES_PER_CYCLE - state.used)
            state.used += take
            state.touched += 1
            remaining -= take
        return state


def _length_bytes(value):
    out = bytearray()
    while value >= 255:
        out.append(255)
        value -= 255
    out.append(value)
    return out


def serialize(tokens, data):
    """tokens: list of (literal_start, literal_len, offset, match_len); the last has match_len 0."""
    block = bytearray()
    for literal_start, literal_len, offset, match_len in tokens:
        literal_code = min(literal_len, 15)
        match_code = 0 if match_len == 0 else min(match_len - MATCH_MIN, 15)
        block.append((literal_code << 4) | match_code)
        if literal_len >= 15:
            block.extend(_length_bytes(literal_len - 15))
        block.extend(data[literal_start:literal_start + literal_len])
        if match_len:
            block.append(offset & 255)
            block.append(offset >> 8)
            if match_len - MATCH_MIN >= 15:
                block.extend(_length_bytes(match_len - MATCH_MIN - 15))
    return bytes(block)


def shaped_compress(data, max_offset=4095, chain=16):
    """Greedy LZ4 encoder whose matches obey the decoder shaping rule."""
    size = len(data)
    tokens = []
    state = ModelState()
    literal_start = 0
    pos = 0
    heads = {}
    match_limit = size - MFLIMIT
    while pos < size:
        best_len = 0
        best_offset = 0
        if size >= 13 and pos <= match_limit:
            key = bytes(data[pos:pos + 4])
            candidates = heads.get(key, [])
            for candidate in reversed(candidates[-chain:]):
                offset = pos - candidate
                if offset > max_offset:
                    break
                length = 0
                limit = min(MATCH_MAX, size - LAST_LITERALS - pos)
                while length < limit and data[candidate + length] == data[pos + length]:
                    length += 1
                if length > best_len:
                    best_len, best_offset = length, offset
        if best_len >= MATCH_MIN:
            literal_len = pos - literal_start
            emitted = pos + best_len
            trial = state.after(literal_len + best_len)
            bound = -(-emitted // BYTES_PER_CYCLE) + SHAPE_SLACK_CYCLES
            if trial.cycle <= bound:
                tokens.append((literal_start, literal_len, best_offset, best_len))
                state = trial
                for index in range(pos, min(pos + best_len, size - 3)):
                    heads.setdefault(bytes(data[index:index + 4]), []).append(index)
                pos += best_len
                literal_start = pos
                continue
            for index in range(pos, min(pos + best_len, size - 3)):
                heads.setdefault(bytes(data[index:index + 4]), []).append(index)
            pos += best_len
            continue
        if pos <= size - 4:
            heads.setdefault(bytes(data[pos:pos + 4]), []).append(pos)
        pos += 1
    tokens.append((literal_start, size - literal_start, 0, 0))
    return serialize(tokens, data)


def check_shaping(block, out_len):
    """Return True when every sequence ending in a match meets the shaping rule."""
    parsed = parse_block(block, out_len)
    state = ModelState()
    emitted = 0
    for sequence in parsed.sequences:
        state = state.after(sequence.length)
        emitted += sequence.length
        if sequence.match_len:
            bound = -(-emitted // BYTES_PER_CYCLE) + SHAPE_SLACK_CYCLES
            if state.cycle > bound:
                return False
    return parsed.fault is None
