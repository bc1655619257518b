Architecture
============

Riga-IMC sits between a CXL link controller and up to eight DDR5 8+2 x4
subchannels. The host sees flat memory of 64-byte lines. Each 4 KiB page
lives in DRAM as one compressed slab inside a single subchannel, and host
writes land first in an on-chip page buffer. A page is compressed only
when its frame is evicted from that buffer.

A read that misses the page buffer translates its page through the map
cache, fetches only the chunk that holds the line from one subchannel,
checks CRC-32C while the stripes stream in, decodes on a pooled decoder
and returns the line in the cycle the decoder completes it. Reed-Solomon
check bytes live apart from the data and are read only after a CRC
failure.

The design follows "ZipCXL: CXL-based Main Memory Compression at Low
Performance Penalty". We take from it the adaptive 1 KiB or 4 KiB
granularity and the fused dual-stream compressor (section 3.1), the
entropy-coding bypass (section 3.2), and the data-ECC disaggregation with
its stripe-count formula (section 3.3). Its simulator, synthesis results
and latencies are not used.

Block diagram
-------------

::

   AXI4 --> host --(ordered page ops)--> pbuf --hit--> host
             |                            | miss / fill / evict
             |                            v
             |                           map --job--> dispatch --> chan[s] --stripe port--> DDR5
             |                                                        |
             |      lzd pool / infl pool <==crossbar== integ rd[s] <--+
             |<--line--+           +--fill--> pbuf
   pbuf --frame--> lzc --tokens--> enc --stream--> integ wr --stripes--> chan[slab's s]
                                    ^
                                  alloc (slabs, deferred free)

The whole block runs on one clock (``clk``, 450 MHz) with one active-low
asynchronous reset (``rst_n``). APB4 uses the same clock and reset.

Units
-----

``rga_top`` only instantiates and connects the units. Sub-modules keep
their unit's prefix (for example ``rga_lzd_parse`` or
``rga_chan_dispatch``). Memories over 4096 bits sit behind the wrappers
``rga_ram_1rw`` and ``rga_ram_1r1w``, which have a read latency of one
cycle and write whole words.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Unit
     - Instances (Large / Small)
     - Job
   * - ``rga_host``
     - 1 / 1
     - AXI4 slave with 256 read and 128 write trackers, per-ID response
       order, the host read-data buffer with byte masks, and the hazard
       table. The hazard table is the single point where host requests and
       internal page operations of one page are put in order.
   * - ``rga_pbuf``
     - 1 / 1
     - Page buffer of 4 KiB frames with per-line state and byte masks. It
       merges writes, serves read hits, takes fill data, picks victims and
       streams evictions.
   * - ``rga_map``
     - 1 / 1
     - Map cache (16-way, 32 MSHRs) with a write-back buffer, and the
       walker over the DRAM map table.
   * - ``rga_lzc``
     - 4 / 2
     - Fused dual-stream LZ compressor, 8 bytes per cycle, with LZ4 stream
       shaping.
   * - ``rga_enc``
     - 4 / 2
     - Three 512-cycle stages over four page-deep token buffer slots,
       LZ4 serializer, Deflate code construction and encoder, and mode
       selection.
   * - ``rga_lzd``
     - 8 / 4
     - LZ4 decoder, 32 bytes per cycle, pooled across subchannels.
   * - ``rga_infl``
     - 4 / 2
     - Deflate decoder with double-buffered tables, pooled. Small has two
       decode lanes per decoder.
   * - ``rga_integ``
     - one write side per encoder, one read side per subchannel, one
       shared RS decoder
     - CRC-32C, RS(80,64) encoding, errors-and-erasures decoding, ECC fetch
       control, retry, poison requests and error logs.
   * - ``rga_alloc``
     - 1 / 1
     - Slab allocator with free-stack caches, DRAM free lists and deferred
       free.
   * - ``rga_chan``
     - 8 / 4, plus one shared dispatcher
     - Request queues, stripe address generation, the stripe port and
       patrol scrub of one subchannel. The dispatcher assigns read jobs and
       fill chunks to the pooled decoders, oldest deadline first.
   * - ``rga_csr``
     - 1 / 1
     - APB4 registers, thresholds, statistics, interrupts and commands.

Internal interfaces
-------------------

Every interface between units is valid/ready unless the table says
otherwise. The structs are defined in ``rga_pkg``, which is the source of
truth for shared types. A unit that needs more sideband keeps it in its
own package (``rga_<unit>_pkg``).

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - From and to
     - Payload
     - Purpose
   * - pbuf to lzc
     - ``evict_job_t``, then 64 ``evict_line_t``
     - A victim frame, one whole line per transfer, lines 0 to 63 in
       order.
   * - lzc to enc
     - 512 ``lz_beat_t`` and a page-end zero flag
     - Eight page bytes per beat with the token code of every byte for the
       4 KiB stream and the 1 KiB-bounded stream (literal, match start
       with length and distance, or covered by a match).
   * - enc to alloc
     - ``slab_req_t``
     - Class of the chosen candidate
   * - alloc to enc
     - ``slab_grant_t``
     - A slab of exactly that class, or ``granted`` low when none is
       available in any subchannel.
   * - enc to integ write side
     - ``evict_commit_t``, then ``chunk_beat_t``
     - The new map entry, then the chunk bytes, up to 16 per transfer.
   * - integ write side to chan
     - ``stripe_write_t``
     - One stripe write of the slab (``JOB_EVICT_WRITE``).
   * - eviction to host
     - ``evict_commit_t`` as ``PAGE_OP_EVICT_COMMIT``
     - Sent once every stripe of the slab has been accepted by the stripe
       port.
   * - host to alloc
     - ``slab_free_t``
     - The slab that the committed entry replaced, released through the
       deferred free.
   * - host and map to dispatch
     - ``read_job_t`` fields
     - A resolved chunk read with its decoder kind and deadline
   * - dispatch to chan
     - ``read_job_t``
     - First stripe, stripe count, byte offset, chunk length, segment
       layout, decoder and deadline of one job.
   * - chan to integ read side
     - ``stripe_beat_t``
     - The job's stripes in stripe order. No ready, because chan only
       issues reads it has room for.
   * - integ read side to decoders
     - ``dec_beat_t`` through the crossbar
     - Aligned chunk bytes, up to 64 per transfer, with segment marks.
   * - integ read side to decoders
     - ``seg_verdict_t``, valid only
     - CRC result of each segment, possibly many cycles after its bytes.
   * - decoders to host or pbuf
     - ``dec_line_t``
     - A released line for the host read-data buffer, or fill lines for
       the frame.
   * - integ to chan
     - ECC fetch and retry jobs
     - Error-path reads with reserved credits (``JOB_ECC_FETCH``,
       ``JOB_RETRY``).
   * - integ to host
     - ``PAGE_OP_POISON`` with subchannel and start stripe
     - Poison request, applied at the hazard table.
   * - map to chan
     - ``JOB_MAP_READ``, ``JOB_MAP_WRITE``
     - Walker reads and write-backs of map-table stripes.
   * - alloc to chan
     - ``JOB_FREELIST_READ``, ``JOB_FREELIST_WRITE``
     - Free-list refill and spill.
   * - chan to DDR5
     - ``stripe_cmd_t``, ``stripe_rsp_t``
     - The stripe port (see Interface).
   * - csr to units
     - plain ports
     - Thresholds, limits, commands, counters and log entries.

Page operations and jobs
------------------------

Everything that reads or changes one page passes the hazard table as a
page operation (``rga_pkg::page_op_e``): host reads and writes, eviction
commits, fill completions, zero-range, flush and invalidate steps, poison
requests, scrub steps and init steps. The table keeps at most one
eviction and one fill in flight per page and holds later operations of the
page until the rules of the Ordering chapter allow them.

Below the hazard table, work for DRAM is a stripe job
(``rga_pkg::job_kind_e``) in a subchannel queue. Host reads outrank fills,
evictions and scrub at every arbiter, and writes drain in bounded batches.
Error-path jobs have their own queue and credits.

Builds
------

Both shipped builds come from one parameter struct,
``rga_pkg::rga_cfg_t``, and the reduced configuration exists only for
simulation and proofs. The figures of each build are in the Interface
chapter. The Large build has about 1 MiB of frame data and 1 MiB of map
cache data, and the Small build a quarter of each.
