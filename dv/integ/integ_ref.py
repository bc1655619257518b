"""Reference model of the stored format, written from the storage-format
rules: CRC segments, expanded block, RS(80,64) codewords and slab layout."""
import crc32c
import reedsolo

STRIPE = 80
CODEWORD = 64
CHECK = 16
MODE_ZERO, MODE_RAW, MODE_LZ4_4K, MODE_LZ4_1K, MODE_DEFL_4K, MODE_DEFL_1K = range(6)
RS = reedsolo.RSCodec(CHECK)


def ceil_div(num, den):
    return -(-num // den)


def chunk_count(mode):
    return 1 if mode in (MODE_LZ4_4K, MODE_DEFL_4K) else 4


def segments(length, nseg):
    """Byte ranges [start, end) of the CRC segments of a chunk."""
    size = ceil_div(length, nseg)
    return [(min(i * size, length), min((i + 1) * size, length)) for i in range(nseg)]


def crc_le(data):
    return crc32c.crc32c(bytes(data)).to_bytes(4, "little")


def expand(chunks, nseg, mask=None):
    out = bytearray()
    for chunk in chunks:
        for start, end in segments(len(chunk), nseg):
            out += chunk[start:end]
            out += crc_le(chunk[start:end])
    if mask is not None:
        raw = mask.to_bytes(8, "little")
        out += raw + crc_le(raw)
    return bytes(out)


def layout(expanded_len):
    codewords = ceil_div(expanded_len, CODEWORD)
    data = ceil_div(CODEWORD * codewords, STRIPE)
    ecc = ceil_div(CHECK * codewords, STRIPE)
    return codewords, data, ecc


def slab(chunks, nseg, mask=None):
    """Data and ECC stripes of one page, in slab order."""
    expanded = expand(chunks, nseg, mask)
    codewords, data, ecc = layout(len(expanded))
    padded = expanded + bytes(CODEWORD * codewords - len(expanded))
    region = padded + bytes(STRIPE * data - len(padded))
    checks = bytearray(STRIPE * ecc)
    for j in range(codewords):
        message = padded[CODEWORD * j:CODEWORD * (j + 1)]
        checks[CHECK * j:CHECK * (j + 1)] = bytes(RS.encode(message))[CODEWORD:]
    stripes = [region[STRIPE * k:STRIPE * (k + 1)] for k in range(data)]
    stripes += [bytes(checks[STRIPE * k:STRIPE * (k + 1)]) for k in range(ecc)]
    return expanded, stripes, data, ecc
