rga_top front-end cluster
=========================

``rga_top_front`` holds the host side of the block: the AXI4 slave
(``rga_host_axi``), the hazard table (``rga_host_hazard``), the page buffer
(``rga_pbuf``) and the map cache (``rga_map``), with the glue that lets them
work as one pipeline. It completes host reads and writes, streams dirty
frames to the compressors, applies commits and withdraws, runs fills, sends
read and fill jobs to the memory cluster, and runs the init and zero-range
commands.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_top_front_pkg.sv``
     - Map request owners, job source, fill and commit slots, queue sizes
   * - ``rga_top_front.sv``
     - Unit instances, stage-A routing, reader epochs, idle and statistics
   * - ``rga_top_front_mapq.sv``
     - Map request queue, two in and one out, with a credit for the hazard
       table
   * - ``rga_top_front_read.sv``
     - Frame completions, read resolution (to the hazard table and the
       host), zero-page and poisoned-page lines, line-poison masks of host
       reads, read job requests, lines held for poison requests, decoded
       lines to the host
   * - ``rga_top_front_poison.sv``
     - Poison requests from the memory side, their queue toward the hazard
       table
   * - ``rga_top_front_jobs.sv``, ``rga_top_front_build.sv``
     - Read-job builder, read and fill job queues, the job port
   * - ``rga_top_front_ramq.sv``
     - Deep FIFO in a RAM wrapper with a fall-through head
   * - ``rga_top_front_evict.sv``
     - Victim offers, fill slots, commit holding, frees, entry statistics
   * - ``rga_top_front_cmd.sv``
     - Init, zero-range, flush and invalidate
   * - ``rga_top_front_checker.sv``, ``rga_top_front_queue_checker.sv``,
       ``rga_top_front_bind.sv``
     - Assertions
   * - ``front.f``, ``front_lint.f``
     - File lists

Pipeline
--------

The hazard table places a read and at most one page operation per cycle at
stage H and registers them as stage A. The page buffer takes both at stage
A without a ready, because the table places only what fits (see the
Page-buffer rules of the hazard table chapter). The map cache takes one
request per cycle, so the stage-A read and operation go into the map queue
in page order, the read first. An empty queue passes the first of them to
the map in the same cycle. The queue offers room to the hazard table only
while four places are free, which covers what is at stage A and what is
placed in the same cycle.

.. list-table:: Stage-A operations
   :header-rows: 1
   :widths: 28 34 38

   * - Operation
     - Page buffer
     - Map cache
   * - Read
     - Read lookup
     - Lookup, owner read, index the read tag
   * - Write
     - Write, data from the host write buffer
     - None
   * - Eviction start
     - None (taken at the victim handshake)
     - Lookup, owner eviction, index the frame
   * - Fill completion
     - ``PBUF_OP_FILL_DONE``
     - None
   * - Withdraw
     - ``PBUF_OP_WITHDRAW``
     - None
   * - Eviction commit
     - ``PBUF_OP_COMMIT``
     - Commit, owner commit, index the frame
   * - Zero-range step
     - ``PBUF_OP_DROP``
     - Zero, owner zero
   * - Poison request
     - None
     - Poison, owner zero, index poison
   * - Conversion of a raw page (``HAZ_OP_CONVERT``)
     - Write without strobes and with ``haz_pbuf_write_mark`` set
     - None

The owner sits in bits 9:8 of the map request id and goes back with the
result, so each final result reaches its owner without a search.

Reads
-----

Every read gets its page-buffer result two cycles after stage A. It goes to
``rga_host_axi`` as the frame completion, final when the line is full (a
hit) or poisoned, and a per-tag flag remembers that. The map result comes at
least three cycles after stage A and decides the rest.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Map result
     - Action
   * - Frame completion was final
     - Resolved with ``stored`` clear. Nothing else.
   * - Zero mode, not poisoned
     - Resolved with ``stored`` clear. A zero line with OKAY goes to the
       host, which merges it under the frame mask.
   * - ``poison`` set, mode not raw
     - Resolved with ``stored`` clear. A line with ``error`` set goes to
       the host, which answers SLVERR.
   * - Stored mode (raw included)
     - A read job request goes to the builder in the same cycle. The read
       resolves with ``stored`` set a cycle later, which registers it as a
       reader before its job can leave the builder.
   * - Raw mode with ``poison`` set
     - As a stored mode, but the job reads the page's line-poison mask
       (see Line-poison masks below).

Every resolution also goes to ``rga_host_axi`` with its tag, in the same
cycle as to the hazard table. A read whose frame completion was final
completes at the host only then, because the host frees the tag after R
and the hazard table must not see it placed again while its reader entry
is pending. With a map-cache hit the resolution comes one cycle after the
frame completion (stage A + 4 against A + 3), so a page-buffer hit costs
one cycle. After a map-cache
miss the hit waits for the walker, as a miss does.

Lines the front end makes itself wait in a 256-entry queue and go to the
host in cycles without a decoded line, because decoded lines have no
ready. Every decoded line ends its reader's registration at the hazard
table. A read that hits the map cache reaches the job port 8 cycles after
its AR handshake.

Read jobs
^^^^^^^^^

The builder works from the entry and the page line in two registered
stages. Chunk c is 0 in the 4K modes and line[5:4] otherwise, with n =
2^seg_log2 segments per chunk.

* The chunk starts at expanded offset x = (sum of the lengths of the chunks
  before c) + 4 n c, and the job covers len_c + 4 n bytes with the entry's
  seg_log2.
* For a host read of a raw page the job is the one CRC segment that holds
  the line: segment i = (64 line[3:0]) / (1024 / n), at x + i (1024 / n +
  4), 1024 / n bytes with seg_log2 0. A fill of a raw page reads whole
  chunks.
* A mask job reads the line-poison mask of a raw page and its CRC, 8 bytes
  at x = 4112 with seg_log2 0, so one stripe (51) at offset 32. Its
  ``decode.first_line`` and ``decode.req_line`` are 0, and the raw-line
  builder returns it as line 0 of the job, with the mask in bytes 0 to 7.
* ``first_stripe`` is start_stripe + floor(x / 80), ``first_offset`` is x
  mod 80, and ``stripe_count`` runs to the stripe of the job's last byte.
  ``skip_bytes`` and ``seg_first`` are zero. floor(x / 80) is
  floor(floor(x / 16) 205 / 1024), exact below 16384.
* ``decode.first_line`` is the first line the job decodes (16 c, or the
  segment's first line), ``decode.chunk_len`` its uncompressed length
  (4096, 1024 or the segment length), and ``tag`` the read tag, or the frame
  for a fill.
* ``accept_time`` and ``deadline`` are the read's stage-A time. The
  dispatcher computes the real deadline from ``accept_time``. The front end
  keeps its own cycle count, which starts at reset like the dispatcher's,
  so both count alike.

For example, an LZ4-1K entry with chunk lengths 300, 420, 250, 500 and n =
4 has chunk 2 at x = 300 + 420 + 2 x 16 = 752. A read of line 37 gets
first stripe start + 9, offset 32, and a job of 266 bytes that ends at byte
1017 in stripe 12, so four stripes.

A host read's job carries the number of times its tag has been placed,
modulo 16, in ``decode.frame``, which a host read does not otherwise use.
The memory side returns it with a poison request (see Poison requests).

Built read jobs queue by tag, 256 entries in a RAM. Fill jobs use a
four-entry queue that is credited before a fill chunk enters the builder,
and the two queues take turns at the port.

Evictions
---------

Victim offers pass from the page buffer to the hazard table. An eviction of
a frame that is not full takes one of four fill slots at the victim
handshake, and is held back while none is free. No victim passes while the
init command runs, except while it waits for host requests to finish (see
Commands).

The slot learns the entry from the eviction's map lookup. A zero-mode page
completes the fill at once. A poisoned page (``poison`` set, mode not raw)
writes 64 poisoned fill lines, which poison every line that is not full. A
stored page registers the fill as a reader, sends one job per chunk,
counts the 64 lines into the page buffer, leaves the epoch and completes
with a fill completion at the hazard table. Fills register and leave in
cycles the hazard table leaves free on the epoch port. A raw page with
``poison`` set first sends a mask job and keeps the returned mask in its
slot, and only then sends its chunk jobs (see Line-poison masks).

Line-poison masks
-----------------

A raw page whose entry has ``poison`` set carries a 64-bit line-poison
mask after its last chunk (Storage format chapter), and the front end
reads it before any of the page's data. Bit k of the mask poisons line k.

A host read of such a page first sends a mask job. Its line never reaches
the host. The read completion keeps it for a cycle and then looks up the
read's own line in it. When that bit is set, or the mask failed its CRC,
the host gets a line with ``error`` set (SLVERR) and the reader's
registration ends with it. Otherwise the read's own job follows, built
from the entry and acceptance stamp that were kept by tag when the mask
job left. It takes a builder cycle without a map result, and a poisoned
answer takes an own-line push without one from the map result. A read of
such a page therefore costs two DRAM round trips. For example, a read of
line 12 of a page whose mask has bits 8 to 63 set is answered SLVERR after
the mask job alone, while a read of line 3 reads the mask and then the
segment of line 3.

A fill of such a page sends the mask job after the fill has registered as
a reader. The slot takes the mask line off the fill port without passing
it to the page buffer, and then sends the chunk jobs as usual. Every
returned line whose mask bit is set goes to the page buffer as a poisoned
line with zero data, so it stays poisoned unless the host has written it
whole. A mask that failed its CRC poisons all 64 lines. The eviction then
stores the page raw with the frame's poisoned lines as its new mask.

A raw page without ``poison`` set reads no mask and costs nothing extra.

Poison requests
---------------

The memory side offers one poison request at a time, with the failed
job's tag, kind and frame field and the slab it read. The front end looks
the read's page up by tag and takes the request in the next cycle,
whatever the hazard table is doing, so the error path that raised it never
waits for the request's place in page order. That place can take as long
as an eviction of the page, and an error path that waited for it could
hold the very fill that eviction needs.

A taken request is kept only when it belongs to a host read that is still
waiting for its line and whose tag has not been placed again since its job
was built (the count in the frame field matches). Kept requests wait in a
queue with one entry per read tracker for the hazard table's poison port. The read
completion holds back every line of that read until the hazard table has
placed the request, and then answers it with SLVERR. The reader's
registration has moved to the request at placement, so that line ends no
registration. Each kept request holds an unanswered read of its own tag,
so the queue never fills (``a_queue_room``).

The rest are dropped, and their segment is still counted and logged by the
memory side:

* A fill's request. It could only be applied after its own eviction had
  committed and moved the entry off the failing slab, and its lines are
  already poisoned in the frame, which the eviction stores as the page's
  line-poison mask.
* A request of a read that has been answered, or whose tag has been placed
  again. Its page is no longer known for certain, and a later read of the
  failing lines fails and raises a request of its own.

``ERR_POISONED`` counts a poison request whose map result is applied to a
compressed entry that was not yet poisoned, or to a raw entry.

A result applied to a raw entry also goes to the hazard table as
``map_haz_poison_convert``, and the table runs the request once more as a
conversion (Flows chapter, Poison conversion). The conversion reaches the
page buffer as a write without strobes that reserves the page's frame and
marks it for eviction. Its completion, two cycles after stage A, is kept
from ``rga_host_axi``, and the write-buffer data it reads is not merged. ``STATUS.IDLE`` stays clear while the conversion is at stage A
or B and while the page buffer has a marked frame, so the block is not
idle before the conversion's eviction has ended. Init does not wait for
marked frames, because it drops them.

A commit waits in a holding register for the hazard table and keeps one of
four commit slots, with its frame and new mode, until its map result. That
result names the slab the entry held before, which goes to
``front_mem_free`` unless it was a zero-mode entry, and gives the
statistics event. A commit is accepted only while no other commit of the
same frame is waiting and the free queue has room for every free that can
still come.

Commands
--------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Command
     - Work
   * - Init
     - Closes the host port, waits until the front end is idle, pulses
       ``front_mem_alloc_init`` and clears the page buffer and the map
       cache. Victims are held back only once no host request is
       outstanding, because a write taken before the port closed may
       still wait for a frame, and only an eviction and a drop can free
       one. The checker asserts this (``a_victims_pass_for_host``). For
       example, with every frame dirty and 40 writes waiting, the writes
       drain through about 20 evictions before the victims stop. It then
       writes zeroed map-table stripes
       g = 0 to ceil(HOST_PAGES / 4) - 1, stripe g at index g / N_SUB of
       subchannel g mod N_SUB, all subchannels in parallel, and completes
       when the stripe ports have accepted every write, the allocator is
       not busy and the map tags are clear. An all-zero stripe has zero
       check bytes.
   * - Zero-range
     - One page step at a time through the hazard table. The step drops
       the frame and zeroes the entry, and its map result frees the old
       slab.
   * - Flush
     - Pulses ``cmd_pbuf_flush_start`` and waits until the page buffer has
       no marked frame left. It then waits until every commit that held a
       commit slot at that moment has had its map result, starts the map
       cache's flush scan and completes when the scan and the write-backs
       it marked are done, so the map lines dirtied by the flush's own
       commits are written too. Without the wait for the commits, a commit
       whose map line the walker is still fetching updates that line after
       the scan has passed its set, and the flush ends with the line
       dirty in the cache. A poison request that the hazard table had
       placed by then is waited for in the same way. A request placed later
       is concurrent with the flush, like a host write, and its map line
       may stay dirty.
   * - Invalidate
     - Starts the page buffer's frame walk and the map cache's invalidate
       scan in the same cycle and completes when both are done.

Once the front end is idle, the init writer owns the map-table write ports
and the map cache sees none of their completions. Until then the map cache
keeps its ports, so that its write-back buffer can drain.

Reset
-----

``front_top_ready`` rises once the map tags are clear after reset (1024
cycles in Large, 256 in Small, 16 reduced) and stays high. The host port
opens only with it.

Test
----

``make test-front`` runs ``dv/front/tb_front.sv`` on the reduced build
against stand-ins for the compressor, the decoders, the allocator and the
map-table stripes. The test pages share one map-cache set, so map lines
thrash through the walker and the write-back buffer. The compressor
stand-in commits random raw, LZ4-4K, LZ4-1K and Deflate-1K entries (one in
ten withdrawn), and the decoder stand-in answers every job from the page
image it stored, after checking the job fields against its own reading of
the Storage format chapter. Reads are checked against a byte model, with
one line whose decoded lines fail. The phases are requests before init
(DECERR), init, mixed traffic with zero-range commands, a read sweep, idle
read misses for the latency, a map-table stripe with bad check bytes, an
init over dirty frames and map lines that starts while writes still wait
for frames, a reset in mid-traffic, and a third init, traffic and sweep.
Among the poison requests, a held read of line 21 of a stored raw page
fails and its request converts the page. The fill's chunk 1 comes back
with errors, and the eviction must stream lines 16 to 31 poisoned, commit
once to a new slab and count once in ``ERR_POISONED``. A second raw page
gets a whole-line write of line 17 right after its request, so line 17
must stream unpoisoned and read back the written data. In the middle of the mixed traffic the host goes
quiet, withdraws are turned off and a flush runs. Every page's entry in
the map-table model must then name the slab whose stored image equals the
byte model. An invalidate follows, after which ``FREE_FRAMES`` must equal
the frame count, and a read of page 0 must read one map-table stripe and
send a read job. A flush and an invalidate are then run again under
traffic, and the later reads check the data.

Before each command and each read sweep the testbench waits until every
request has its response. The host keeps up to 128 writes in flight, and
once every frame is dirty each write waits for a frame, so a backlog
drains at the rate of evictions (about two writes per eviction with the
single compressor stand-in). That takes up to about 30,000 cycles. The
wait therefore fails only when no response has come for 20,000 cycles,
as the traffic watchdog does, and so does the wait for a command to
complete. The run stops there, because every later check would compare
against requests still in flight.

``make test-front`` runs the test three times: once as above on seed 7,
and on seeds 7 and 11 with ``+stream_stalls``. There the compressor
stand-in also stops taking stream lines in random bursts of 2 to 80
cycles, so evictions slow down, writes back up behind the frames they
wait for, and writes land on frames at every point of their eviction
while commands and zero-range steps run.

.. list-table:: Results
   :header-rows: 1
   :widths: 52 16 16 16

   * - Figure
     - Seed 7
     - Seed 7, stalls
     - Seed 11, stalls
   * - Reads, misses, writes
     - 29,863, 27,811, 1,648
     - 30,749, 28,567, 1,385
     - 30,401, 28,334, 1,372
   * - Commits, withdraws, frees, fill jobs
     - 690, 70, 606, 1,905
     - 601, 64, 517, 1,647
     - 595, 71, 511, 1,626
   * - Map-table reads and writes
     - 7,412, 3,718
     - 7,670, 3,633
     - 7,628, 3,614
   * - Longest wait for the host to go quiet
     - 20,284 cycles
     - 29,310 cycles
     - 29,952 cycles
   * - Stream stall cycles
     - 0
     - 128,273
     - 131,096
   * - Writes outstanding and frames free as the second init starts
     - 127, 0
     - 128, 0
     - 128, 0
   * - Second init, from the command to its completion
     - 16,830 cycles
     - 25,504 cycles
     - 30,420 cycles
   * - AR handshake to read job, map-cache hit, idle
     - 8 cycles
     - 8 cycles
     - 8 cycles
   * - Ready after reset (bound 8192)
     - 18 cycles
     - 18 cycles
     - 18 cycles
   * - Init of 1024 map-table stripes, from idle
     - about 760 cycles
     - about 785 cycles
     - about 745 cycles

The table comes from the runs before the host waited for resolutions.
With that rule in place, ``make test-front`` passed all three runs again
with 29,692, 30,245 and 30,439 reads (27,862, 28,407 and 28,511 misses),
1,611, 1,439 and 1,374 writes, and 685, 607 and 603 commits. The idle
AR handshake to read job stayed at 8 cycles.

Not built
---------

* The scrub and MSHR-resolution ports of the hazard table have no source.
* A fill chunk competes with reads and writes for page-buffer banks and
  can wait behind a read stream that keeps hitting its bank.
