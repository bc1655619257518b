"""The page mode rule, applied to candidate sizes."""
from rga_format import (
    CRC_BYTES,
    MODE_DEFL_1K,
    MODE_DEFL_4K,
    MODE_LZ4_1K,
    MODE_LZ4_4K,
    MODE_RAW,
    MODE_ZERO,
    RAW_CLASS,
    codewords,
    slab_class,
)

DEFAULT_CSR = {
    "mu_blk": 0x0140,
    "mu_huff": 0x0100,
    "phi": 0x40,
    "deflate_enable": 0,
    "seg_log2": 2,
}


def candidate_class(mode, sizes, seg_log2):
    """Slab class of a compressed candidate (one size for 4K, four for 1K)."""
    if mode in (MODE_LZ4_4K, MODE_DEFL_4K):
        expanded = sizes[0] + CRC_BYTES * 4
    else:
        expanded = sum(sizes) + CRC_BYTES * (1 << seg_log2) * 4
    return slab_class(codewords(expanded))


def choose_mode(page_is_zero, lz4_4k, lz4_1k, deflate_4k, deflate_1k, csr):
    """Mode for a page, from S4, s_c, Z4 and z_c and the register values."""
    if page_is_zero:
        return MODE_ZERO
    lz4_1k_total = sum(lz4_1k)
    if lz4_1k_total * 256 >= csr["mu_blk"] * lz4_4k:
        lz4_mode, lz4_sizes = MODE_LZ4_4K, [lz4_4k]
        deflate_mode, deflate_sizes = MODE_DEFL_4K, [deflate_4k]
    else:
        lz4_mode, lz4_sizes = MODE_LZ4_1K, list(lz4_1k)
        deflate_mode, deflate_sizes = MODE_DEFL_1K, list(deflate_1k)
    mode, sizes = lz4_mode, lz4_sizes
    if csr["deflate_enable"]:
        if sum(lz4_sizes) * csr["phi"] * csr["mu_huff"] >= sum(deflate_sizes) * 65536:
            mode, sizes = deflate_mode, deflate_sizes
    if candidate_class(mode, sizes, csr["seg_log2"]) >= RAW_CLASS:
        return MODE_RAW
    return mode
