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
4L + 2880 for Deflate-1K. The 16 reads go to random lines of stored pages
of any mode and subchannel, each with an ID that no open read holds. Raw
and zero reads are held to four times the LZ4-1K idle bound, and a
Deflate-4K read may be among them without a loaded bound of its own.

The decoder pools carry this. The dispatcher gives each host read a
deadline of its acceptance time plus four times its mode's idle bound and
assigns work oldest deadline first, among the reads that can take a
decoder in that cycle. Fill chunks are admitted only when no queued read's
deadline is at risk, except for the guaranteed share of the Flows
chapter. An LZ4 decoder that runs a read takes a second read, so that the
stripe fetch of one job overlaps the decode of the one before. The queued
read's stripes are parked in a buffer of its subchannel until its decoder
opens the job, so neither the jobs behind it on that subchannel nor a
correction resend of the open job wait for it. A subchannel parks as many
queued reads as its buffer has room for (64 stripes, 4 jobs), so pages
that crowd one subchannel still get the overlap. A pool can assign a
waiting read in every cycle.

Reads that crowd one subchannel must not take the decoders from the
others. Every decoder slot of the crossbar, LZ4 and Deflate, queues a
whole chunk in a RAM, so a job leaves its subchannel's read-side integrity
at stripe rate, whatever its decoder's rate, and the raw and decoder jobs
behind it there never wait for its decode. A 40-stripe LZ4-4K job then
holds the integrity input for about 45 cycles instead of the 90 to 115 its
decoder takes. Each pool also hands a decoder a job of a subchannel only
while fewer stripes of its earlier jobs there are still to leave the
scheduler than the port returns in L cycles plus 48 (chan unit chapter,
Dispatcher), so a decoder never holds a job whose first stripe is more
than about L + 54 cycles away, and the other reads of a crowded
subchannel wait in the pool in deadline order.
Deflate decoders build the next job's tables while the current one
decodes. With
four Deflate decoders, 16 Deflate-1K reads are expected to finish within
about L + 2260 against 4L + 2880. The Small build reaches the same
capacity with two lanes in each of its two decoders. Its two compressors
evict at a quarter of the host bandwidth, so the loaded test back-pressures
its writes, and its reads must still meet the bound.

Where loaded reads wait
^^^^^^^^^^^^^^^^^^^^^^^

We trace every host read through the memory side to see where late reads
spend their cycles. ``dv/memory/top_trace.f`` builds the top-level
testbench with three bound trace modules, and ``+LOAD_TRACE`` makes them
print one line per event (acceptance by the memory side, decoder
assignment, hand-over to ``rga_chan``, expander load, first stripe to
integrity, decoder start, first decoder beat, line out, and every cycle a
read waits at the hazard table). ``dv/memory/load_trace.py`` joins the
events per read.

.. code-block:: sh

   make JOBS=2 TOP_BUILD=SMALL TOP_RTL_LIST=dv/memory/top_trace.f \
     TOP_BUILD_DIR=build/top_small_trace build-top
   make TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small_trace \
     TOP_ARGS="+PAGES=4096 +LOAD_TRACE" top-run-top_loaded_latency
   python3 dv/memory/load_trace.py build/top_small_trace/top_loaded_latency.log

The stages are measured from the host port's acceptance stamp to the line
leaving the memory side, so they add up to the read's latency less the
last few cycles to the R handshake. "Dispatch" runs from acceptance by the
memory side to the hand-over to the subchannel, which for an LZ4 read is
the time it waits in its pool for a decoder with room. "Integrity" runs
from the first stripe reaching integrity to the first beat taken by the
decoder, so it includes the wait of a queued read for its decoder.

The first traced run, on the reduced build (two subchannels, two LZ4
decoders, one compressor, L = 40), found two causes behind nearly all late
reads, both now changed.

* A decoder was assigned when the job left the dispatcher and held through
  the stripe fetch and the integrity check, so assignments to one decoder
  came at least 65 cycles apart, about 50 of them idle. LZ4-1K reads then
  waited 453 cycles on average for a decoder and LZ4-4K reads 812. A queue
  that gives an LZ4 decoder a second read while it runs one is built but
  off.
* Fill chunks stopped in the dispatcher's input stage, which both pools
  shared, whenever a four-entry fill queue was full, and held every job
  behind them (591 times for more than 100 cycles, 1,875 cycles at most).
  Every pool and kind of job now has its own input stage, and a fill queue
  holds all 16 fill chunks the front end can have out.

``top_loaded_latency`` keeps its write load on for the whole measurement
and gives every read an AXI ID that no open read holds. The table gives
the worst read from AR to R on the Small build (``make
top-run-top_loaded_latency TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small
TOP_ARGS=+PAGES=4096``, seed 1). Every bound holds. The Small build
accepted 0.249 writes a cycle at both values of L, against the 0.5
offered, which is the rate its two compressors evict. The known-issues
list gives the runs with few pages per subchannel, and with Deflate pages
among them. On the Large build (``TOP_BUILD=LARGE
TOP_BUILD_DIR=build/top_large``, seed 1), which accepted 0.500 and 0.494
writes a cycle, the worst reads took 115 (raw), 232 (LZ4-1K) and 310
(LZ4-4K) cycles at L = 40 and 184, 308 and 359 at L = 120.

.. list-table:: ``top_loaded_latency``, Small build, seed 1
   :header-rows: 1
   :widths: 22 10 16 16 18 18

   * - Mode
     - L
     - Reads
     - Worst
     - Mean
     - Four idle bounds
   * - Raw
     - 40
     - 538
     - 103
     - 74.4
     - 448
   * - LZ4-1K
     - 40
     - 960
     - 311
     - 142.0
     - 448
   * - LZ4-4K
     - 40
     - 502
     - 566
     - 361.1
     - 832
   * - Raw
     - 120
     - 486
     - 174
     - 153.5
     - 768
   * - LZ4-1K
     - 120
     - 984
     - 461
     - 224.3
     - 768
   * - LZ4-4K
     - 120
     - 530
     - 777
     - 521.2
     - 1,152

The memory-side test gives a look at the cluster alone on the reduced
build. Its loaded phase keeps up to 24 reads and fill chunks in flight on
two LZ4 decoders, with fill lines taken only 60 % of the time and DRAM
jitter, which is a heavier load than the requirement's and has no write
stream. Its crowded phase keeps 16 reads outstanding, most of one
subchannel's being 40-stripe LZ4-4K jobs, with eviction stripes on both
subchannels (``make test-memory-crowded``). Raw and LZ4-1K reads meet four
idle bounds less the front-end share there (worst 174 and 380 cycles
against 436), and LZ4-4K reads miss (946 against 820), because two
decoders cannot keep up with 16 reads (known-issues list). The worst jobs
of both phases are given in the memory unit chapter.

The other suspects were checked as follows.

* The hazard table's read lane no longer stops behind a held read. A read
  held by its page's zero-range step or draining commit is parked, and in
  ``make test-hazard`` 7,064 reads were placed while another page's read
  was parked. The loaded test's reads take no page operations, so this
  cause did not show in its trace.
* Tickets: the loaded test keeps at most 16 host reads and, with a fill
  queue of 16 per pool, at most 16 fill chunks on the memory side, which is
  half of the 64 tickets.
* The dispatcher pool's rate of one assignment in three cycles: a traced
  Small-build run found 609 of 1,489 LZ4 assignments at that minimum gap,
  and a pool now assigns a waiting read in every cycle.
* The raw-line builder now holds two jobs. The front end's four fill and
  four commit slots have not been measured under the requirement's load.

Loaded reads over every mode
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``top_loaded_mixed`` reads twelve pages stored together in every mode,
about three to a subchannel on the Small build, with 16 reads outstanding.
Its pages compress the way host data often does: text and counter records
broken by long random runs give LZ4-1K slabs of 54 to 60 stripes, and a
random block repeated at a distance beyond 1 KB gives LZ4-4K slabs of 40
to 52 stripes. Half of its writes go to random lines of 24 stored pages of
every mode, so they need fills, and half to whole pages. Because the
writes to stored pages merge into frames that are already open, the Small
build accepts nearly all the offered writes here.

The table gives the worst read from AR to R on the Small build at 4096
pages (``make top-run-top_loaded_mixed TOP_BUILD=SMALL
TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096``, seed 1), which
accepted 0.502 writes a cycle at L = 40 and 0.499 at L = 120. Every read
meets its bound. Deflate-4K reads have no bound of their own.

.. list-table:: ``top_loaded_mixed``, Small build, seed 1
   :header-rows: 1
   :widths: 22 10 16 16 18 18

   * - Mode
     - L
     - Reads
     - Worst
     - Mean
     - Four idle bounds
   * - Zero
     - 40
     - 86
     - 12
     - 10.0
     - 448
   * - Raw
     - 40
     - 85
     - 171
     - 81.7
     - 448
   * - LZ4-1K
     - 40
     - 333
     - 234
     - 117.5
     - 448
   * - LZ4-4K
     - 40
     - 352
     - 451
     - 178.2
     - 832
   * - Deflate-1K
     - 40
     - 74
     - 1,183
     - 566.5
     - 3,040
   * - Deflate-4K
     - 40
     - 70
     - 5,167
     - 2,896.1
     - none
   * - Zero
     - 120
     - 69
     - 11
     - 10.0
     - 768
   * - Raw
     - 120
     - 79
     - 226
     - 157.5
     - 768
   * - LZ4-1K
     - 120
     - 343
     - 366
     - 188.1
     - 768
   * - LZ4-4K
     - 120
     - 334
     - 651
     - 247.3
     - 1,152
   * - Deflate-1K
     - 120
     - 82
     - 1,119
     - 652.3
     - 3,360
   * - Deflate-4K
     - 120
     - 93
     - 5,127
     - 3,189.5
     - none

The Large build has not run the test.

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

The built error path does not meet this yet (known issues list).
``make test-memory-fault-latency`` (reduced build, L = 40) measures a
corrected read of the last line of a 44-stripe LZ4-4K chunk at 120 cycles
over the clean read of the same line. About 67 of them pass between the
first failing segment and the return of its fetch, which still reads the
segment's data stripes again, and the decoder then decodes the whole
chunk a second time (Error path chapter, What is built).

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
