#!/usr/bin/env python3
"""Generator of rga_integ_table_pkg.sv: CRC-32C and RS(80,64) GF(2) matrices.

Run from the repository root: python3 rtl/integ/gen_integ_tables.py
"""
import subprocess
import sys

CRC_POLY_REFLECTED = 0x82F63B78
CRC_INIT = 0xFFFFFFFF
STRIPE_BYTES = 80
NARROW_BYTES = 16
GF_PRIMITIVE = 0x11D
CHECK_BYTES = 16
MESSAGE_BYTES = 64


def crc_raw(state, data):
    """Reflected CRC-32C register update without final XOR."""
    for byte in data:
        state ^= byte
        for _ in range(8):
            state = (state >> 1) ^ (CRC_POLY_REFLECTED if state & 1 else 0)
    return state


def tree_masks(width_bytes):
    """Mask per state bit: which window bits feed it, starting from state 0."""
    masks = [0] * 32
    for bit in range(width_bytes * 8):
        window = bytearray(width_bytes)
        window[bit // 8] = 1 << (bit % 8)
        value = crc_raw(0, window)
        for out in range(32):
            if (value >> out) & 1:
                masks[out] |= 1 << bit
    return masks


def advance_matrix(zero_bytes):
    """Mask per state bit for the state carried over zero_bytes zero bytes."""
    masks = [0] * 32
    for bit in range(32):
        value = crc_raw(1 << bit, bytes(zero_bytes))
        for out in range(32):
            if (value >> out) & 1:
                masks[out] |= 1 << bit
    return masks


def gf_mul(left, right):
    product = 0
    while right:
        if right & 1:
            product ^= left
        right >>= 1
        left <<= 1
        if left & 0x100:
            left ^= GF_PRIMITIVE
    return product


def rs_generator():
    """Coefficients of prod (x - 2^i), i = 0..15, highest degree first."""
    poly = [1]
    root = 1
    for _ in range(CHECK_BYTES):
        nxt = poly + [0]
        for index, coef in enumerate(poly):
            nxt[index + 1] ^= gf_mul(coef, root)
        poly = nxt
        root = gf_mul(root, 2)
    return poly


def rs_check(message, generator):
    work = list(message) + [0] * CHECK_BYTES
    for index in range(len(message)):
        coef = work[index]
        if coef:
            for offset in range(1, len(generator)):
                work[index + offset] ^= gf_mul(generator[offset], coef)
    return work[len(message):]


def rs_masks():
    generator = rs_generator()
    masks = [0] * (CHECK_BYTES * 8)
    for bit in range(MESSAGE_BYTES * 8):
        message = [0] * MESSAGE_BYTES
        message[bit // 8] = 1 << (bit % 8)
        check = rs_check(message, generator)
        for out in range(CHECK_BYTES * 8):
            if (check[out // 8] >> (out % 8)) & 1:
                masks[out] |= 1 << bit
    return masks


def gf_tables():
    exp, log = [0] * 255, [0] * 256
    value = 1
    for power in range(255):
        exp[power] = value
        log[value] = power
        value = gf_mul(value, 2)
    return exp, log


def device_of(group, position):
    """Device of a codeword symbol: data byte or check byte, group = j mod 5."""
    if position < MESSAGE_BYTES:
        return ((MESSAGE_BYTES * group + position) % STRIPE_BYTES) // 8
    return 2 * group + (position - MESSAGE_BYTES) // 8


def rs_decoder_tables():
    exp, log = gf_tables()
    length = MESSAGE_BYTES + CHECK_BYTES
    inverse = [0] + [exp[(255 - log[v]) % 255] for v in range(1, 256)]
    reduce_masks = [0] * 8
    for power in range(15):
        value = 1
        for _ in range(power):
            value = gf_mul(value, 2)
        for bit in range(8):
            if (value >> bit) & 1:
                reduce_masks[bit] |= 1 << power
    syndrome = [0] * (CHECK_BYTES * 8)
    for position in range(length):
        for bit in range(8):
            for root in range(CHECK_BYTES):
                term = gf_mul(1 << bit, exp[(root * (length - 1 - position)) % 255])
                for out in range(8):
                    if (term >> out) & 1:
                        syndrome[8 * root + out] ^= 1 << (8 * position + bit)
    # Chien search as GF(2) maps: locator, evaluator and formal derivative
    # at 1/X for every position, one mask over the coefficient bits per
    # output bit
    chien_locator, chien_value, chien_slope = [], [], []
    for position in range(length):
        powers = [exp[(-(length - 1 - position) * power) % 255]
                  for power in range(CHECK_BYTES + 1)]
        for out in range(8):
            locator_mask = value_mask = slope_mask = 0
            for power in range(CHECK_BYTES + 1):
                for bit in range(8):
                    if (gf_mul(1 << bit, powers[power]) >> out) & 1:
                        locator_mask |= 1 << (8 * power + bit)
                        if power < CHECK_BYTES:
                            value_mask |= 1 << (8 * power + bit)
                    if power % 2 == 1 and (gf_mul(1 << bit, powers[power - 1]) >> out) & 1:
                        slope_mask |= 1 << (8 * power + bit)
            chien_locator.append(locator_mask)
            chien_value.append(value_mask)
            if position < MESSAGE_BYTES:
                chien_slope.append(slope_mask)
    locator = [exp[(length - 1 - position) % 255] for position in range(length)]
    erasure, erased = [], []
    for group in range(5):
        for device in range(10):
            poly = [1]
            for position in range(length):
                if device_of(group, position) == device:
                    nxt = poly + [0]
                    for index, coef in enumerate(poly):
                        nxt[index + 1] ^= gf_mul(coef, locator[position])
                    poly = nxt
            erasure.append(sum(c << (8 * i) for i, c in enumerate(poly)))
            erased.append(len(poly) - 1)
    devices = []
    for group in range(5):
        devices.append(sum(device_of(group, p) << (4 * p) for p in range(length)))
    return dict(inverse=inverse, reduce_masks=reduce_masks, syndrome=syndrome, chien_locator=chien_locator,
                chien_value=chien_value, chien_slope=chien_slope,
                locator=locator, erasure=erasure, erased=erased, devices=devices)


def unpacked(name, width, rows):
    """Lookup table indexed by a signal: an unpacked array reads as a ROM."""
    digits = (width + 3) // 4
    lines = [f"  localparam logic [{width - 1}:0] {name}[{len(rows)}] = '{{"]
    for index, row in enumerate(rows):
        sep = "," if index + 1 < len(rows) else ""
        lines.append(f"    {width}'h{row:0{digits}x}{sep}")
    lines.append("  };")
    return "\n".join(lines)


def packed(name, width, rows):
    digits = (width + 3) // 4
    lines = [f"  localparam logic [{len(rows) - 1}:0][{width - 1}:0] {name} = {{"]
    for index in reversed(range(len(rows))):
        sep = "," if index else ""
        lines.append(f"    {width}'h{rows[index]:0{digits}x}{sep}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    # State left after a segment and its own stored CRC, before the final XOR
    sample = b"riga"
    stored = (crc_raw(CRC_INIT, sample) ^ 0xFFFFFFFF).to_bytes(4, "little")
    residue = crc_raw(CRC_INIT, sample + stored)
    init_at = [crc_raw(CRC_INIT, bytes(STRIPE_BYTES - lane)) for lane in range(STRIPE_BYTES)]
    residue_at = [crc_raw(residue, bytes(STRIPE_BYTES - lane)) for lane in range(STRIPE_BYTES + 1)]
    dec = rs_decoder_tables()
    body = [
        "// Generated by rtl/integ/gen_integ_tables.py; do not edit by hand",
        "package rga_integ_table_pkg;",
        "",
        f"  localparam logic [31:0] CRC_RESIDUE = 32'h{residue:08x};",
        "",
        packed("CRC_TREE_NARROW", NARROW_BYTES * 8, tree_masks(NARROW_BYTES)),
        "",
        packed("CRC_TREE_STRIPE", STRIPE_BYTES * 8, tree_masks(STRIPE_BYTES)),
        "",
        packed("CRC_ADVANCE_STRIPE", 32, advance_matrix(STRIPE_BYTES)),
        "",
        unpacked("CRC_INIT_AT_LANE", 32, init_at),
        "",
        unpacked("CRC_RESIDUE_AT_LANE", 32, residue_at),
        "",
        packed("RS_CHECK_MASK", MESSAGE_BYTES * 8, rs_masks()),
        "",
        packed("GF_REDUCE", 15, dec["reduce_masks"]),
        "",
        unpacked("GF_INVERSE", 8, dec["inverse"]),
        "",
        packed("RS_SYNDROME_MASK", (MESSAGE_BYTES + CHECK_BYTES) * 8, dec["syndrome"]),
        "",
        packed("RS_CHIEN_LOCATOR", (CHECK_BYTES + 1) * 8, dec["chien_locator"]),
        "",
        packed("RS_CHIEN_VALUE", CHECK_BYTES * 8, dec["chien_value"]),
        "",
        packed("RS_CHIEN_SLOPE", (CHECK_BYTES + 1) * 8, dec["chien_slope"]),
        "",
        packed("RS_LOCATOR", 8, dec["locator"]),
        "",
        unpacked("RS_ERASURE_LOCATOR", (CHECK_BYTES + 1) * 8, dec["erasure"]),
        "",
        unpacked("RS_ERASURE_COUNT", 5, dec["erased"]),
        "",
        unpacked("RS_DEVICE", (MESSAGE_BYTES + CHECK_BYTES) * 4, dec["devices"]),
        "",
        "endpackage",
        "",
    ]
    path = sys.argv[1] if len(sys.argv) > 1 else "rtl/integ/rga_integ_table_pkg.sv"
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(body))
    subprocess.run(["verible-verilog-format", "--inplace", path], check=True)


if __name__ == "__main__":
    main()
