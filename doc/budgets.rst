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

Where loaded reads wait
^^^^^^^^^^^^^^^^^^^^^^^

We trace every host read through the memory side to see where late reads
spend their cycles. ``dv/memory/top_trace.f`` builds the top-level
testbench with three bound trace modules, and ``+LOAD_TRACE`` makes them
print one line per event (acceptance by the memory side, decoder
assignment, hand-over to ``rga_chan``, expander load, first stripe to
integrity, first decoder beat, line out, and every cycle a read waits at
the hazard table). ``dv/memory/load_trace.py`` joins the events per read.

.. code-block:: sh

   make build-top TOP_RTL_LIST=dv/memory/top_trace.f TOP_BUILD_DIR=build/top_trace
   make top-run-top_loaded_latency TOP_BUILD_DIR=build/top_trace TOP_ARGS=+LOAD_TRACE
   python3 dv/memory/load_trace.py build/top_trace/top_loaded_latency.log

The stages are measured from the host port's acceptance stamp to the line
leaving the memory side, so they add up to the read's latency less the
last few cycles to the R handshake. The table gives the mean cycles per
stage over the late reads of ``top_loaded_latency`` on the reduced build
(two subchannels, two LZ4 decoders, one compressor, seed 1, L = 40).

.. list-table:: Late reads, reduced build
   :header-rows: 1
   :widths: 14 9 9 9 11 10 10 9 10 9

   * - Mode
     - Reads
     - Late
     - Worst
     - Front end
     - Decoder wait
     - Chan queue
     - Fetch
     - Integrity
     - Decode
   * - LZ4-1K
     - 999
     - 811
     - 998
     - 63
     - 453
     - 1
     - 45
     - 6
     - 25
   * - LZ4-4K
     - 528
     - 457
     - 1357
     - 45
     - 812
     - 1
     - 46
     - 5
     - 76
   * - Raw
     - 505
     - 16
     - 858
     - 611
     - 2
     - 3
     - 47
     - 12
     - 8

"Decoder wait" runs from acceptance by the memory side to the hand-over to
the subchannel, which for an LZ4 read is the time it waits in the
dispatcher's pool for a decoder. Two causes account for nearly all of the
lateness.

* The LZ4 decoders are busy. A decoder is assigned when the job leaves the
  dispatcher and is held through the stripe fetch, the integrity check and
  the rest of the chunk, so consecutive assignments to one decoder are at
  least 65 cycles apart and 96 to 100 cycles apart at the median. About 50
  of those cycles are the fetch (L + 6) and the integrity stage, during
  which the decoder does nothing. With two decoders and 16 reads in
  flight, a read waits for about seven jobs ahead of it. The Small build
  has four decoders and the Large build eight, so the same queue is two
  and four times shorter there, but holding the decoder through the fetch
  costs the same share of its time in every build. Assigning the decoder
  when the job's first beat reaches integrity instead would cut the hold
  roughly in half.
* Fills block the memory side's input. The write stream keeps partial
  frames of stored pages in eviction, so 2,348 fill chunks went through the
  dispatcher during the run. A fill gets a decoder only when no read waits
  or once it has waited 2,048 cycles, so under this load the four-entry
  fill queue stays full and the next fill stops in the dispatcher's input
  stage, which both pools share. Every job behind it waits, whatever its
  pool. This happened 591 times for more than 100 cycles (692 on average,
  1,875 at most), and 155 host reads waited over 200 cycles before the
  memory side took them. The late raw reads, which need no decoder, are
  all of this kind.

The other suspects measured small in this run. Writes were never granted
the stripe port while a host read was ready to issue (the write drain ran
only in gaps). The chan queue and the integrity stage add a few cycles. A
host read waited at the hazard table in 128 cases, for 43 cycles at most,
and every one of those 2,427 cycles was for want of room in the page
buffer or the map behind it. No read waited behind a zero-range step, a
draining commit or a full slot table, because the test reads pages that
take no page operations, so the in-order read lane cost nothing here and
still needs its own test. The 16 host reads hold at most 16 of the 64
job tickets (fills take tickets too and are not counted), and the
dispatcher's pool rate of one assignment in three cycles never mattered,
because decoders free up about 50 cycles apart.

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
