"""Builds stored pages and map-table stripes from the storage format (writer side)."""
import zlib

import rga_format as fmt
import rga_lz4
from rga_dump import Dump, ModeRecord
from rga_mode import DEFAULT_CSR, choose_mode


def deflate(data, strategy=zlib.Z_DEFAULT_STRATEGY):
    compressor = zlib.compressobj(9, zlib.DEFLATED, -15, 9, strategy)
    return compressor.compress(data) + compressor.flush()


def candidates(page, shape=True):
    """Candidate streams of one page: LZ4-4K, LZ4-1K, Deflate-4K, Deflate-1K."""
    quarters = [page[fmt.CHUNK_1K_BYTES * c : fmt.CHUNK_1K_BYTES * (c + 1)] for c in range(4)]
    return {
        fmt.MODE_LZ4_4K: [rga_lz4.encode(page, rga_lz4.MAX_OFFSET_4K, shape)],
        fmt.MODE_LZ4_1K: [rga_lz4.encode(quarter, fmt.CHUNK_1K_BYTES, shape) for quarter in quarters],
        fmt.MODE_DEFL_4K: [deflate(page)],
        fmt.MODE_DEFL_1K: [deflate(quarter) for quarter in quarters],
        fmt.MODE_RAW: quarters,
    }


class StoreWriter:
    def __init__(self, subchannels, host_pages, csr=None):
        self.dump = Dump(subchannels=subchannels, host_pages=host_pages)
        self.csr = dict(DEFAULT_CSR if csr is None else csr)
        self.entries = {}
        base = fmt.slab_base(host_pages, subchannels)
        self.next_free = {sub: base for sub in range(subchannels)}

    def allocate(self, sub, count):
        start = self.next_free[sub]
        self.next_free[sub] += count
        return start

    def store_chunks(self, page, mode, chunks, seg_log2, sub=None, poison=False, poison_mask=None):
        """Writes a slab for the given chunks and points the page's entry at it."""
        sub = page % self.dump.subchannels if sub is None else sub
        fields = {"mode": mode, "poison": int(poison)}
        if mode != fmt.MODE_ZERO:
            stripes = fmt.build_slab(chunks, seg_log2, poison_mask)
            start = self.allocate(sub, len(stripes))
            for index, data in enumerate(stripes):
                self.dump.stripes[(sub, start + index)] = data
            fields.update(seg_log2=seg_log2, sub=sub, start_stripe=start, slab_class=len(stripes))
            for index, chunk in enumerate(chunks):
                fields["chunk_len%d" % index] = len(chunk)
        self.entries[page] = fmt.pack_entry(fields)
        return fields

    def store(self, page, data, shape=True, poison_lines=(), poison_page=False, sub=None):
        """Stores a page the way an eviction would, and records the expected image."""
        streams = candidates(data, shape)
        sizes = {mode: [len(chunk) for chunk in chunks] for mode, chunks in streams.items()}
        mode = choose_mode(
            not any(data),
            sizes[fmt.MODE_LZ4_4K][0],
            sizes[fmt.MODE_LZ4_1K],
            sizes[fmt.MODE_DEFL_4K][0],
            sizes[fmt.MODE_DEFL_1K],
            self.csr,
        )
        record = ModeRecord(
            page,
            mode,
            sizes[fmt.MODE_LZ4_4K][0],
            sizes[fmt.MODE_LZ4_1K],
            sizes[fmt.MODE_DEFL_4K][0],
            sizes[fmt.MODE_DEFL_1K],
            dict(self.csr),
        )
        mask = None
        if poison_lines:
            mode, mask = fmt.MODE_RAW, sum(1 << line for line in poison_lines)
        seg_log2 = 0 if mask is not None else (2 if mode in fmt.MODES_4K else self.csr["seg_log2"])
        if mode == fmt.MODE_ZERO:
            self.store_chunks(page, mode, [], 0, poison=poison_page)
        else:
            self.store_chunks(page, mode, streams[mode], seg_log2, sub, poison_page or mask is not None, mask)
        if mask is None:
            self.dump.mode_records.append(record)
        for line in range(fmt.LINES_PER_PAGE):
            poisoned = poison_page or line in poison_lines
            self.dump.expected[(page, line)] = (poisoned, data[fmt.LINE_BYTES * line : fmt.LINE_BYTES * (line + 1)])
        return mode

    def finish(self):
        """Writes every map-table stripe, with its inline check bytes."""
        groups = fmt.ceil_div(self.dump.host_pages, fmt.ENTRIES_PER_STRIPE)
        for group in range(groups):
            body = b"".join(
                self.entries.get(group * fmt.ENTRIES_PER_STRIPE + slot, bytes(fmt.ENTRY_BYTES))
                for slot in range(fmt.ENTRIES_PER_STRIPE)
            )
            sub, stripe, _ = fmt.map_location(group * fmt.ENTRIES_PER_STRIPE, self.dump.subchannels)
            self.dump.stripes[(sub, stripe)] = fmt.inline_stripe(body)
        return self.dump
