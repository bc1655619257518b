Budgets
=======

The block is judged on the latency of the one line the host asked for.
All figures are in cycles of the 450 MHz clock (2.22 ns). L is the DRAM
model's latency from command acceptance to the first response beat.

Idle read
---------

An idle read on a map-cache hit is measured from the AR handshake to the
R handshake, with RREADY held high and no other traffic. It splits into
four parts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Budget
   * - Front end
     - At most 12, from the AR handshake to the job's first stripe command
       (hazard table, page-buffer and map lookups, dispatcher, ``rga_chan``
       queue)
   * - DRAM
     - L
   * - Back end
     - At most 12, from the first response beat to the R handshake, not
       counting the decoder's output time
   * - LZ4 output time
     - Line j of a chunk (j counted from the chunk's first line) is out
       within 2 (j + 1) + 16 cycles of the decoder's first input beat,
       which is the bytes up to the end of the line over 32, plus 16
   * - Deflate output time
     - At most 160 for the header and tables, then one cycle per two
       symbols up to the end of the line, plus at most 23

Adding the parts for the last line of a chunk gives the requirement's
bounds, which the top-level tests check for every line.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Stored as
     - Idle bound
     - Worst line
   * - LZ4-1K
     - L + 72
     - 12 + 12 + 2 x 16 + 16
   * - LZ4-4K
     - L + 168
     - 12 + 12 + 2 x 64 + 16
   * - Deflate-1K
     - L + 720
     - 12 + 12 + 160 + 513 + 23, where 513 cycles cover 1024 literals and
       the end-of-block symbol
   * - Deflate-4K
     - L + 2256
     - 12 + 12 + 160 + 2049 + 23, where 2049 cycles cover 4096 literals
       and the end-of-block symbol
   * - Raw, zero, page-buffer hit
     - L + 72
     - Held to the LZ4-1K bound. Zero pages and hits need no DRAM.

The bounds assume a map-cache hit. A miss adds one map-table stripe read.
The Deflate-4K bound is the specification's own, built the same way as the
Deflate-1K one from the decoder's output time.

Loaded reads
------------

With 16 random reads outstanding and writes at half the host bandwidth (a
64-byte write every other cycle on average), no read may exceed four times
its mode's idle bound: 4L + 288 for LZ4-1K, 4L + 672 for LZ4-4K and
4L + 2880 for Deflate-1K.

The decoder pools carry this. The dispatcher gives each host read a
deadline of its acceptance time plus four times its mode's idle bound and
assigns work oldest deadline first. Fill chunks are admitted only when no
queued read's deadline is at risk, except for the guaranteed share of the
Flows chapter. Deflate decoders build the next job's tables while the
current one decodes. With four Deflate decoders, 16 Deflate-1K reads are
expected to finish within about L + 2260 against 4L + 2880. The Small
build reaches the same capacity with two lanes in each of its two
decoders. Its two compressors evict at a quarter of the host bandwidth,
so the loaded test back-pressures its writes, and its reads must still
meet the bound.

Faults
------

An injected single-device fault may add at most L + 48 cycles to a read,
which must still return correct data. The path is roughly as follows.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - About
   * - Failing CRC known, after the segment's first beat (segments of at
       most about 1 KiB)
     - 17
   * - ECC fetch issued
     - 4
   * - DRAM
     - L
   * - ECC stripes arrive
     - 5
   * - RS passes (at most 12 cycles each), CRC re-check and decoder
       restart
     - 22 left

The blind and erasure passes therefore have to overlap, and the 4K modes
always use four CRC segments so that a failure is known early.

Error-free reads fetch no ECC stripe.

Throughput
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Rate
   * - Host port
     - 64 bytes per cycle each way (28.8 GB/s)
   * - Compressor with its encoder
     - One page per 512 cycles in every mode, 8 bytes per cycle. Four give
       14.4 GB/s in Large, half the host bandwidth, and two give a quarter
       in Small.
   * - LZ4 decoder
     - 32 bytes per cycle out, at least four sequences per cycle
   * - Deflate decoder
     - Two symbols per cycle per lane after at most 160 cycles of header
       and tables
   * - Stripe port
     - One 80-byte beat per cycle (36 GB/s). The DDR5 model sustains 8
       beats per 9 cycles (32 GB/s).
   * - Page buffer
     - A host read, a host write, eviction streams and fills proceed in the
       same cycle.

Compression
-----------

Over the team's page corpus, the total size of the 4 KiB LZ4 blocks the
compressor stores must be within 1.15 times the total of the lz4
library's block compressor at its default settings on the same pages.
