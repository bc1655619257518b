"""LZ4 blocks as Riga-IMC stores them, with the decoder cycle model and a shaping encoder."""
MATCH_MIN = 4
MATCH_MAX = 258
LAST_LITERALS = 5
MFLIMIT = 12
BYTES_PER_CYCLE = 32
SEQUENCES_PER_CYCLE = 4
SHAPE_SLACK_CYCLES = 4
MAX_OFFSET_4K = 4095


class Lz4Error(Exception):
    pass


def parse(block):
    """Sequences of a block as (literal_start, literal_length, match_length, offset)."""
    sequences = []
    pos = 0
    while True:
        if pos >= len(block):
            raise Lz4Error("block ends inside a token")
        token = block[pos]
        pos += 1
        literal_length = token >> 4
        if literal_length == 15:
            while True:
                if pos >= len(block):
                    raise Lz4Error("block ends inside a literal length")
                extra = block[pos]
                pos += 1
                literal_length += extra
                if extra != 255:
                    break
        literal_start = pos
        pos += literal_length
        if pos > len(block):
            raise Lz4Error("literals run past the block")
        if pos == len(block):
            sequences.append((literal_start, literal_length, 0, 0))
            return sequences
        if pos + 2 > len(block):
            raise Lz4Error("block ends inside an offset")
        offset = block[pos] | (block[pos + 1] << 8)
        pos += 2
        match_length = (token & 15) + MATCH_MIN
        if token & 15 == 15:
            while True:
                if pos >= len(block):
                    raise Lz4Error("block ends inside a match length")
                extra = block[pos]
                pos += 1
                match_length += extra
                if extra != 255:
                    break
        sequences.append((literal_start, literal_length, match_length, offset))


def decode(block, size):
    """Our own decoder, kept beside the lz4 library's as a cross-check."""
    out = bytearray()
    for literal_start, literal_length, match_length, offset in parse(block):
        out += block[literal_start : literal_start + literal_length]
        if match_length:
            if offset == 0 or offset > len(out):
                raise Lz4Error("match offset %d at output %d" % (offset, len(out)))
            for _ in range(match_length):
                out.append(out[-offset])
    if len(out) != size:
        raise Lz4Error("block decodes to %d bytes, expected %d" % (len(out), size))
    return bytes(out)


def rule_errors(block, size, max_offset):
    """Violations of the block rules (match limits, offsets, end of block)."""
    errors = []
    position = 0
    sequences = parse(block)
    for index, (_, literal_length, match_length, offset) in enumerate(sequences):
        position += literal_length
        if match_length == 0:
            continue
        if not MATCH_MIN <= match_length <= MATCH_MAX:
            errors.append("sequence %d: match length %d" % (index, match_length))
        if not 1 <= offset <= min(max_offset, position):
            errors.append("sequence %d: offset %d at %d" % (index, offset, position))
        if position > size - MFLIMIT:
            errors.append("sequence %d: match starts %d bytes before the end" % (index, size - position))
        if position + match_length > size - LAST_LITERALS:
            errors.append("sequence %d: match ends inside the last literals" % index)
        position += match_length
    if sequences[-1][2] != 0 or sequences[-1][1] < min(LAST_LITERALS, size):
        errors.append("block does not end with %d literals" % LAST_LITERALS)
    return errors


class CycleModel:
    """The decoder cycle model: greedy, 32 bytes and four sequences per cycle."""

    def __init__(self):
        self.cycle = 0
        self.used = BYTES_PER_CYCLE
        self.touched = SEQUENCES_PER_CYCLE
        self.emitted = 0

    def advance(self, length):
        """Feed one sequence; returns the cycle that emits its last byte."""
        if length == 0:
            return self.cycle
        if self.used == BYTES_PER_CYCLE or self.touched == SEQUENCES_PER_CYCLE:
            self.cycle += 1
            self.used = 0
            self.touched = 0
        self.touched += 1
        remaining = length
        while True:
            take = min(remaining, BYTES_PER_CYCLE - self.used)
            self.used += take
            remaining -= take
            if remaining == 0:
                break
            self.cycle += 1
            self.used = 0
            self.touched = 1
        self.emitted += length
        return self.cycle

    def allows(self, length):
        """Whether a sequence ending with a match keeps the shaping rule."""
        trial = CycleModel()
        trial.__dict__.update(self.__dict__)
        last = trial.advance(length)
        return last <= -(-trial.emitted // BYTES_PER_CYCLE) + SHAPE_SLACK_CYCLES


def shaping_errors(block):
    errors = []
    model = CycleModel()
    for index, (_, literal_length, match_length, _) in enumerate(parse(block)):
        if match_length and not model.allows(literal_length + match_length):
            errors.append("sequence %d breaks the shaping rule at byte %d" % (index, model.emitted))
        model.advance(literal_length + match_length)
    return errors


def line_cycles(block):
    """Model cycle C(p) of the last byte p of every 64-byte line."""
    model = CycleModel()
    ends = []
    for _, literal_length, match_length, _ in parse(block):
        length = literal_length + match_length
        start = model.emitted
        state = (model.cycle, model.used, model.touched)
        model.advance(length)
        cycle, used, touched = state
        # Replay the sequence byte by byte to place each line end
        if length:
            if used == BYTES_PER_CYCLE or touched == SEQUENCES_PER_CYCLE:
                cycle += 1
                used = 0
            for offset in range(length):
                if used == BYTES_PER_CYCLE:
                    cycle += 1
                    used = 0
                used += 1
                if (start + offset) % 64 == 63:
                    ends.append(cycle)
    return ends


def _length_bytes(value):
    out = bytearray()
    while value >= 255:
        out.append(255)
        value -= 255
    out.append(value)
    return out


def _sequence(literals, match_length, offset):
    literal_length = len(literals)
    token = min(literal_length, 15) << 4
    if match_length:
        token |= min(match_length - MATCH_MIN, 15)
    out = bytearray([token])
    if literal_length >= 15:
        out += _length_bytes(literal_length - 15)
    out += literals
    if match_length:
        out += offset.to_bytes(2, "little")
        if match_length - MATCH_MIN >= 15:
            out += _length_bytes(match_length - MATCH_MIN - 15)
    return out


def encode(data, max_offset=MAX_OFFSET_4K, shape=True, candidates=256):
    """Greedy hash-chain encoder that keeps every block rule (writer side)."""
    size = len(data)
    out = bytearray()
    model = CycleModel()
    chains = {}
    literal_start = 0
    position = 0
    match_limit = size - MFLIMIT
    while position < size:
        best_length = 0
        best_offset = 0
        if position <= match_limit:
            key = bytes(data[position : position + MATCH_MIN])
            longest = min(MATCH_MAX, size - LAST_LITERALS - position)
            for previous in reversed(chains.get(key, [])[-candidates:]):
                offset = position - previous
                if offset > max_offset:
                    break
                length = 0
                while length < longest and data[previous + length] == data[position + length]:
                    length += 1
                if length > best_length:
                    best_length = length
                    best_offset = offset
                    if length == longest:
                        break
        if best_length >= MATCH_MIN:
            literals = data[literal_start:position]
            if not shape or model.allows(len(literals) + best_length):
                out += _sequence(literals, best_length, best_offset)
                model.advance(len(literals) + best_length)
                for index in range(position, position + best_length):
                    if index + MATCH_MIN <= size:
                        chains.setdefault(bytes(data[index : index + MATCH_MIN]), []).append(index)
                position += best_length
                literal_start = position
                continue
            # Shaping refused the match, so its bytes go out as literals
            for index in range(position, position + best_length):
                if index + MATCH_MIN <= size:
                    chains.setdefault(bytes(data[index : index + MATCH_MIN]), []).append(index)
            position += best_length
            continue
        if position + MATCH_MIN <= size:
            chains.setdefault(bytes(data[position : position + MATCH_MIN]), []).append(position)
        position += 1
    out += _sequence(data[literal_start:size], 0, 0)
    return bytes(out)
