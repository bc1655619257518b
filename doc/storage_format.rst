Storage format
==============

Every 4 KiB host page is stored in DRAM as one slab, a run of contiguous
stripes in one subchannel. The slab holds the page's chunks with CRC-32C
segments woven in, and after them the Reed-Solomon check bytes of the
whole block, kept apart from the data. This is the data-ECC
disaggregation of "ZipCXL: CXL-based Main Memory Compression at Low
Performance Penalty", section 3.3. An error-free read only fetches data
stripes and checks the CRCs, and the check bytes are fetched only when a
CRC fails.

The mapping of stripe bytes to port bits and devices is given in the
Interface chapter. Everything stored is little-endian.

Modes and chunks
----------------

A page is stored in one of six modes, recorded in its map entry. A chunk
is the unit that decodes on its own.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 40 26

   * - Code
     - Mode
     - Chunks
     - Chunk contents
     - CRC segments n per chunk
   * - 0
     - Zero
     - 0
     - Nothing is stored. Every byte of the page is zero.
     - none
   * - 1
     - Raw
     - 4
     - Page bytes 1024c to 1024c+1023 as they are
     - 2^SEG_LOG2, or 1 with a line-poison mask
   * - 2
     - LZ4-4K
     - 1
     - One LZ4 block of the whole page
     - 4
   * - 3
     - LZ4-1K
     - 4
     - One LZ4 block per 1 KiB quarter
     - 2^SEG_LOG2
   * - 4
     - Deflate-4K
     - 1
     - One raw Deflate stream of the whole page
     - 4
   * - 5
     - Deflate-1K
     - 4
     - One raw Deflate stream per 1 KiB quarter
     - 2^SEG_LOG2

Chunk c of a four-chunk page holds page lines 16c to 16c+15. The choice
between the modes is the subject of the Mode selection chapter.

LZ4 chunks
^^^^^^^^^^

An LZ4 chunk is an LZ4 block (the block format, without a frame), which
the lz4 library's block decoder reads when given the uncompressed size
(4096 or 1024). Our blocks obey tighter rules than the format requires.

* Matches are 4 to 258 bytes long. The upper limit is Deflate's, applied
  to LZ4 as well.
* The match offset is 1 to 4095 in a 4 KiB block. In a 1 KiB block a
  match never reaches before the start of its chunk and never crosses its
  end.
* The last 5 bytes of every block are literals, and the last match starts
  at least 12 bytes before the end of the block. A block shorter than 13
  bytes is all literals.
* The sequences obey the shaping rule of the LZ4 decoder cycle model
  chapter.

Deflate chunks
^^^^^^^^^^^^^^

A Deflate chunk is a raw RFC 1951 stream (no zlib or gzip wrapper), which
zlib reads with window bits -15. It is a single final block with dynamic
Huffman codes. Distances and match lengths follow the LZ4 limits above.
Code lengths are limited to 15 bits for literal/length and distance codes
and 7 bits for the code-length code.

Alphabets with a single used symbol are legal and must be handled by
both the encoder and the decoder. When exactly one distance code is used,
it gets a code length of 1 and the other one-bit code is unused. When no
distance code is used (an all-literal chunk), the header carries one
distance code length of zero. The code-length code must always be
complete, because zlib refuses an incomplete one, so when only one
code-length symbol is used the encoder gives a second symbol a length of
1 as well.

CRC segments
------------

Each chunk is cut into n = 2^seg_log2 segments (n = 1, 2 or 4), and
every segment is followed by its CRC-32C. For a chunk of len bytes the
segment size is s = ceil(len / n), which is ``(len + n - 1) >> seg_log2``.
Segment i covers chunk bytes [i s, min((i+1) s, len)). When len < n s, the
last segments can be short or empty.

The CRC is CRC-32C (Castagnoli, reflected, initial value and final XOR
0xFFFFFFFF) over the segment's bytes, stored little-endian in the 4 bytes
right after the segment. An empty segment still carries its CRC, which is
0x00000000. A chunk of len bytes therefore takes len + 4n bytes.

For example, a 5-byte chunk with n = 4 has s = 2 and segments of 2, 2, 1
and 0 bytes. It is stored as 2 bytes, CRC, 2 bytes, CRC, 1 byte, CRC, and
a zero CRC, 21 bytes in all.

Expanded block and codewords
----------------------------

The expanded block is the page's chunks in order, each with its segments
and CRCs, followed by zero padding to a multiple of 64 bytes. Its length
before padding is

  E = (sum of the chunk lengths) + 4 n (number of chunks)

and it is split into m_p = ceil(E / 64) codewords. Codeword j covers
expanded bytes [64 j, 64 j + 64) and gets 16 check bytes from RS(80,64)
over GF(2^8) with primitive polynomial 0x11d, generator 2 and first
consecutive root 1 (fcr 0). The code is systematic with the message
first. These are exactly the last 16 bytes of
``reedsolo.RSCodec(16).encode(message)``.

Slab layout
-----------

A slab has D data stripes followed by C ECC stripes:

  D = ceil(64 m_p / 80), C = ceil(16 m_p / 80), class = D + C

This is equation (4) of the ZipCXL paper, section 3.3, which gives the
extra stripes as D + C - m_c. We store D + C and call it the slab class.

* Data stripe k holds expanded bytes [80 k, 80 k + 80). Bytes beyond
  64 m_p are zero.
* ECC-region byte 16 j to 16 j + 15 holds codeword j's check bytes. It is
  in ECC stripe floor(j / 5) at stripe byte 16 (j mod 5), which puts it on
  devices 2 (j mod 5) and 2 (j mod 5) + 1.
* ECC-region bytes beyond 16 m_p are zero.

The hardware never divides. With m_p at most 65, D and C come from one
multiply by 205 and a shift by 10, as ``rga_pkg::data_stripes`` and
``rga_pkg::ecc_stripes`` do:

  D = ((4 m_p + 4) 205) >> 10, C = ((m_p + 4) 205) >> 10

.. list-table:: Examples
   :header-rows: 1

   * - E
     - m_p
     - D
     - C
     - Class
   * - 21
     - 1
     - 1
     - 1
     - 2
   * - 320
     - 5
     - 4
     - 1
     - 5
   * - 321
     - 6
     - 5
     - 2
     - 7
   * - 1216
     - 19
     - 16
     - 4
     - 20
   * - 4032
     - 63
     - 51
     - 13
     - 64
   * - 4033 to 4160
     - 64 or 65
     - 52
     - 13
     - 65

The 320 and 321 rows show the case where CRC bytes push a chunk into more
stripes. A 305-byte LZ4-4K block would fit 5 codewords on its own, but with
its four CRCs E is 321, which needs 6 codewords and a class 7 slab instead
of class 5.

Page slabs run from class 2 to 65. Classes of the form 5k + 1 (1, 6, 11,
and so on) never occur for a page, although the allocator serves every
class from 1 to 65. A compressed candidate reaches class 65 exactly when
m_p is 64 or more, so the raw test in mode selection can compare m_p
instead of computing a class beyond the formula's range.

Device coverage
^^^^^^^^^^^^^^^

Because a codeword's 64 data bytes are contiguous in a ring of 80 stripe
bytes, one device holds at most 8 of them. One codeword in five also has
its 8 check bytes on each of two devices, so a failed device touches up to
16 symbols of a codeword. RS(80,64) corrects 8 symbol errors blind or 16
erasures, which is what the error path builds on. The data bytes of
expanded offset x are in data stripe floor(x / 80), on device
floor((x mod 80) / 8).

Raw pages
---------

A raw page has four 1024-byte chunks, so E = 4 (1024 + 4 n) and m_p = 65,
class 65, for every n. Chunk c starts at expanded offset c (1024 + 4 n),
and its segment i starts 1024 i / n + 4 i bytes later.

A raw page can carry a line-poison mask. It then uses n = 1 (E = 4112),
and the 64-bit mask is placed at expanded offset 4112 to 4119, followed by
the mask's own CRC-32C at 4120 to 4123. Bit k of the mask (little-endian,
bit 0 is bit 0 of byte 4112) poisons page line k. The remaining padding
up to 4160 is zero. The mask is checked against its CRC on every read
that uses it.

DRAM regions
------------

Each subchannel's stripe space starts with its share of the map table,
followed by the slab area.

Map table
^^^^^^^^^

Map-table stripe g holds the entries of pages 4 g to 4 g + 3. It lives in
subchannel g mod N_SUB at stripe floor(g / N_SUB), both of which are bit
fields of g because N_SUB is a power of two. The entry of page p is at data
bytes 16 (p mod 4) to 16 (p mod 4) + 15 of stripe g = floor(p / 4).

Map-table stripes use conventional inline ECC. The 64 data bytes (devices
0 to 7) are one RS(80,64) message with the code above, and its 16 check
bytes are stripe bytes 64 to 79 (devices 8 and 9). There are no CRCs in
these stripes, and every read of one is decoded.

The table covers pages 0 to ``HOST_PAGES - 1``, so each subchannel's share
is ``SLAB_BASE`` = ceil(``HOST_PAGES`` / (4 N_SUB)) stripes.

The map cache holds whole map-table stripes as lines of four entries. It
is 16-way set associative with map_entries / 64 sets (1024 in Large, 256
in Small), and line g goes to set g mod (map_entries / 64), the low bits
of g. Pages whose line numbers differ by a multiple of the set count
therefore compete for one set.

Slab area and free lists
^^^^^^^^^^^^^^^^^^^^^^^^

The slab area of subchannel s is stripes ``SLAB_BASE`` up to
``SLAB_LIMIT[s]``. Slabs are handed out of it by the allocator. Free slabs
are kept on per-class DRAM free lists, and the list links are stored in
the free slabs themselves, in stripes with the same inline ECC as the map
table. The link layout belongs to the allocator and is described in its
unit chapter.

Map entry
---------

A map entry is 16 bytes (``rga_pkg::map_entry_t``), stored little-endian,
so byte k holds bits 8 k + 7 to 8 k.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``mode``
     - Mode code (``rga_pkg::rga_mode_e``)
   * - 4:3
     - ``seg_log2``
     - log2 of the CRC segments per chunk
   * - 5
     - ``poison``
     - For a raw page, the line-poison mask is present. For any other
       mode, every line of the page is poisoned.
   * - 8:6
     - ``sub``
     - Subchannel of the slab
   * - 40:9
     - ``start_stripe``
     - First stripe of the slab
   * - 47:41
     - ``class``
     - Slab class D + C
   * - 60:48
     - ``chunk_len[0]``
     - Length of chunk 0 in bytes
   * - 73:61
     - ``chunk_len[1]``
     - Length of chunk 1
   * - 86:74
     - ``chunk_len[2]``
     - Length of chunk 2
   * - 99:87
     - ``chunk_len[3]``
     - Length of chunk 3
   * - 127:100
     - reserved
     - Written as zero

The fields must agree with the mode.

* In zero mode every field other than ``mode`` and ``poison`` is zero. A
  page never written, or zeroed, has an all-zero entry.
* A raw entry has all four ``chunk_len`` at 1024 and ``class`` 65. With
  ``poison`` set, its ``seg_log2`` is 0.
* In the 4K modes ``seg_log2`` is 2, ``chunk_len[0]`` is the chunk's
  length and the other three are zero.
* In the 1K modes all four lengths are nonzero, and ``seg_log2`` is the
  register's value at the time of the eviction.
* In every stored mode ``class`` equals the stripe-count formula applied
  to E, and the slab lies inside the slab area of ``sub``.
