rga_top_compress compression path
=================================

``rga_top_compress`` turns the page buffer's eviction streams into stored
slabs. It holds one lane per compressor (four in Large, two in Small, one in
the reduced build), and each lane is an ``rga_lzc``, an ``rga_enc`` and a
write-side ``rga_integ`` in a row. The lanes share three single ports: the
slab request port to ``rga_alloc``, the commit port and the withdraw port
to the front end. Their stripe writes go to the subchannel each slab was
granted in. A page is committed only after the memory side has reported its
last stripe written.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - File
     - Contents
   * - ``rga_top_compress_pkg.sv``
     - Queue depths and the types passed between the glue blocks
   * - ``rga_top_compress.sv``
     - Lanes, write-completion register, slab, withdraw, commit and
       per-subchannel write merges, idle
   * - ``rga_top_compress_lane.sv``
     - One compressor: stream adapter, ``rga_lzc``, ``rga_enc``, header
       and chunk queues, ``rga_integ_wr``, commit hold, page count
   * - ``rga_top_compress_stream.sv``
     - Page job ahead of the lines, line-poison mask of the page
   * - ``rga_top_compress_hold.sv``
     - Commit hold of one lane
   * - ``rga_top_compress_slab.sv``
     - Slab request merge and grant routing
   * - ``rga_top_compress_merge.sv``
     - Round-robin merge into one registered output
   * - ``*_checker.sv``, ``rga_top_compress_bind.sv``
     - Assertions

``rtl/top/compress.f`` lists the sources and ``compress_lint.f`` adds the
checkers. Arrays are unpacked, ``[C]`` per compressor and ``[S]`` per
subchannel.

.. list-table:: Ports
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Meaning
   * - ``csr_cfg``
     - in
     - Register values. The encoder reads ``mu_blk``, ``mu_huff``, ``phi``,
       ``seg_log2`` and ``deflate_enable``
   * - ``front_comp_line_valid/ready[C]``, ``front_comp_line[C]``
     - in
     - Eviction stream (``pbuf_stream_line_t``), lines 0 to 63 of a page
   * - ``comp_front_commit_valid/ready``, ``comp_front_commit``
     - out
     - ``evict_commit_t`` once every stripe of the page is written
   * - ``comp_front_withdraw_valid/ready``, ``comp_front_withdraw``
     - out
     - ``evict_job_t`` of a page refused a slab
   * - ``comp_csr_withdrawn``
     - out
     - One-cycle pulse per withdraw taken
   * - ``comp_mem_slab_valid/ready``, ``comp_mem_slab``
     - out
     - Slab request (``slab_req_t``)
   * - ``mem_comp_grant_valid/ready``, ``mem_comp_grant``
     - in
     - Grant or refusal (``slab_grant_t``), in request order
   * - ``comp_mem_write_valid/ready[S]``, ``comp_mem_write[S]``
     - out
     - Stripe writes (``stripe_write_t``, kind ``JOB_EVICT_WRITE``)
   * - ``mem_comp_write_done_valid[S]``, ``mem_comp_write_done[S]``
     - in
     - Write completions (``chan_write_done_t``), no ready
   * - ``comp_top_idle``
     - out
     - No page in flight

A page through one lane
-----------------------

The front end streams lines 0 to 63 of a frame. ``rga_lzc`` refuses lines
until it holds the page's job, so the stream adapter sends the job from
line 0's page and frame and takes the lines from the next cycle on. The
compressor's line FIFO covers that cycle, and a lane takes a page every 512
cycles. The adapter also collects each line's ``poison`` bit into a 64-bit
mask, which waits in a four-entry queue.

``rga_enc`` needs the mask together with the page's job, and the mask is
only complete once line 63 has gone in. We therefore hand the encoder the
job (from ``lzc_enc_side.job``) and the mask in the same cycle as beat 511,
and hold beat 511 back while its mask is not queued yet. The encoder's
``zero_page`` input is ``lzc_enc_side.zero``, which is valid with that beat.

The encoder measures both token streams, picks the mode and asks for a slab.
Its header and chunk beats pass two queues (2 headers, 8 beats) on their way
to ``rga_integ_wr``. Write-side integrity stops for a few cycles at every
CRC segment end, and without the queues those stops reach back into the
encoder's 64-byte output ring and stretch the 512-cycle scan. Integrity
takes a header only after the previous page has left, so a page's beats
always follow their own header out of the two queues.

Slabs and withdraws
-------------------

Slab requests of all lanes are merged round-robin into one request
register. As a request is taken, its lane number goes into an order queue,
and each grant goes to the lane at the head of that queue, because the
allocator answers in request order. An encoder has at most one request
open, so the queue needs one entry per lane. The allocator may complete the
request handshake in the same cycle as the grant (as ``rga_alloc`` does) or
accept the request first.

A grant with ``granted`` low makes the encoder drop the page and offer its
job on its withdraw output. Withdraws of all lanes are merged onto
``comp_front_withdraw``, and ``comp_csr_withdrawn`` pulses for one cycle
after each one is taken.

Stripe writes
-------------

Each lane's ``rga_integ_wr`` writes the page's data and ECC stripes with the
subchannel of the grant beside them. Every subchannel has its own
round-robin merge with a registered output, so lanes writing to different
subchannels never wait for each other.

Commits
-------

The commit hold of a lane keeps up to four headers, in page order, from the
cycle integrity takes them. With each one it keeps the address of the
slab's last stripe, ``start_stripe + class - 1``, which is also the last
stripe integrity writes (its last ECC stripe). The write completions of
every subchannel are registered once and compared with every held page of
that subchannel. A completion of kind ``JOB_EVICT_WRITE`` with ``last`` set
at that address marks the page written. A zero page has no stripes and is
marked as it enters.

The oldest page of a lane leaves once it is marked, so each lane commits in
page order, and the lanes are merged round-robin onto
``comp_front_commit``. For example, if lane 0 holds page A on subchannel 1
and page B on subchannel 3, and B's last stripe completes first, B is
marked but waits until A's completion has been seen.

The hold matches the last stripe only. This relies on the subchannel
accepting the writes of one slab in the order integrity issued them, which
``rga_chan``'s write queue does.

A full hold stops integrity from taking the next header, which backs up
the encoder, the compressor and finally the stream. Integrity can always
finish the page it has, so the hold drains as completions come in.

Idle
----

Every lane counts its pages from the job it sends to ``rga_lzc`` until the
page's commit or withdraw leaves the lane. ``comp_top_idle`` is high when
every count is zero and neither the commit nor the withdraw output holds a
page.

Not connected
-------------

The Deflate histogram port of ``rga_lzc`` has no reader until the Deflate
encoder is built. ``enc_lzc_hist_read`` is tied low and the address to
zero, and the counts are left open. Because ``rga_lzc`` will not copy a
page's histograms into a page slot that is still held, each lane releases
a page (``enc_lzc_hist_release``) in the cycle its 4 KB set is announced,
so the compressor never holds its beats back for histograms.

Reset
-----

``rst_n`` clears every lane, queue, hold and merge register. Pages in
flight are lost, and the front end, the allocator and the subchannels are
reset with the cluster. The stream adapter takes no line during reset and
in the first cycle after it, and the other inputs are taken only by units
that hold their own readies low in that time.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Checks
   * - ``*_stable_a``
     - Commit, withdraw, slab request and every stripe write hold with
       stable data until accepted, and the stream from the front end does
       the same
   * - ``outputs_reset_a``, ``line_reset_a``, ``write_reset_a``
     - Nothing valid or ready at the boundary during reset
   * - ``withdrawn_pulse_a``
     - One pulse per withdraw taken
   * - ``idle_quiet_a``, ``write_idle_a``
     - Nothing offered while idle
   * - ``line_order_a``, ``line_page_a``
     - Lines 0 to 63 of one page in order from the front end
   * - ``job_with_last_beat_a``, ``mask_page_a``
     - The encoder takes the job with beat 511, and the mask is the page's
   * - ``hit_once_a``, ``hit_open_entry_a``, ``push_room_a``
     - One held page per completion, and never twice
   * - ``grant_needs_request_a``, ``open_bound_a``, ``one_request_a``
     - Grants only for open requests, one request per lane

Verification
------------

``make test-compress`` builds ``dv/compress/tb_compress.sv`` on the Small
configuration (two lanes, four subchannels) and checks its event log with
``dv/compress/check_compress.py``. The plan in
``dv/compress/compress_cases.py`` takes corpus pages (text, source, tables,
random, zero, periodic, quarters and mixed pages), two pages that are
refused a slab, a page with three poisoned lines, a zero page with one
poisoned line and a sparse page with line 0 poisoned.

The testbench has four phases:

#. lines offered during reset and two pages per lane cut short by a reset
   in mid-stream,
#. 14 pages with gaps in every stream, random ready on the stripe ports
   and on commit and withdraw, slab answers after 0 to 60 cycles in both
   allocator styles, some last-stripe completions late by 600 to 1500
   cycles, and 4000 cycles without any completion, which fills the holds,
#. 16 pages per lane back to back with no backpressure, for the rate,
#. 8 pages per lane with ``DEFLATE_ENABLE`` set and ``PHI`` 0xff, with the
   gaps and random readies of the second phase, one refused page and one
   page with a poisoned line.

The checker rebuilds every slab from the stripes written. It checks the
class against the stripe-count formula, every CRC-32C with ``crc32c``,
every codeword's check bytes with ``reedsolo``, the zero padding and the
mask with its CRC, and decodes the chunks back to the page, LZ4 chunks
with ``lz4.block`` and Deflate chunks as raw streams with ``zlib``. It also checks one commit or withdraw per page, the withdraw of every
refused page, that the entry names the granted slab, ``last`` on exactly
the last stripe, that each commit comes after the completion of its last
stripe, that each lane commits in stream order and that no stripe is
written outside a committed slab.

Candidate sizes are taken from the encoder itself. The testbench watches
the select handshake of every lane's ``rga_enc`` (``top_select_valid`` and
``top_select_ready``) through hierarchical references and logs the page,
the zero flag, the LZ4-4K size, the four LZ4-1K sizes, the register
values that the rule sees and the Deflate sizes with their valid bit. For every stored page without poisoned lines the
checker applies the mode rule of ``dv/enc/enc_model.py`` to those sizes and
compares mode, segments, class and chunk lengths with the committed entry.
The chosen chunk lengths are then checked against the stored chunks by the
decode. The same references can serve the top-level testbench.

.. list-table:: Results (seed 7)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Target
   * - Pages checked, stripes decoded
     - 62, 2131
     - all
   * - Stored pages whose mode was checked against the rule
     - 53 (12 stored as Deflate)
     - all
   * - Deflate chunks inflated by zlib to their page bytes
     - 45
     - all
   * - Cycles per page taken in, per lane
     - 511.5
     - 512
   * - Cycles per page committed, 16 pages per lane
     - 513.7, 514.5
     - 512
   * - Same, over the last 8 pages
     - 512.0, 512.0
     - 512

The committed figure over all 16 pages includes the first pages' latency
growing by about 30 cycles while ``rga_lzc``'s output lag settles. From
then on the latency from line 0 to commit stays at about 1130 cycles.

Known limitations
-----------------

* Only the Small configuration is simulated. Large and the reduced build
  are linted and elaborated.
* The testbench's slab and stripe models are simple: completions come back
  in acceptance order per subchannel, and the allocator serves one
  request at a time.
* A cold build of the testbench takes about two minutes on two loaded
  cores, over the 90-second aim. Almost all of it is the C++ build of the
  three units.
