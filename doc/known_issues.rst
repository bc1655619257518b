Known issues
============

Each entry is one missing feature, failing test, missed target or known
weakness, with its reason. An entry leaves the list only when the work has
landed and its tests pass. Tests that fail on purpose until a fix lands are
also listed in ``dv/known_failing.txt``, which ``make test`` reads, so they
are reported but do not stop the run.

Not built or not connected
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - ``rga_infl`` and the Deflate encoder in ``rga_enc`` are not built.
       The memory side answers a Deflate job with error lines, and
       ``DEFLATE_ENABLE`` has no effect.
     - They are the next step. The Deflate branch of the mode rule is
       built and tested in ``rga_enc`` alone, and the histograms of
       ``rga_lzc`` are gathered but have no reader, so that port of
       ``rga_lzc`` is left idle at the top.
   * - Fault recovery is only partly connected. A CRC failure now sends
       exactly one ECC fetch per failing segment and the ECC stripes come
       back, but they are counted and dropped: RS correction, the retry,
       poison requests, line-poison masks end to end and patrol scrub are
       not connected. A failing segment ends its job in error (SLVERR).
     - The RS decoder and the poison and scrub ports of the hazard table
       and ``rga_chan`` exist and are tested as units. The fetch reads
       only the ECC stripes, not the data stripes of a segment's first
       and last codewords that lie outside the job, which correction will
       need.
   * - Flush and invalidate complete without doing anything.
     - Their effect is specified in the Interface chapter but not built in
       the front end.
   * - A raw page's line-poison mask is never read by reads or fills.
     - It belongs with the connected fault recovery.
   * - ``rga_map`` does not correct map-table stripes or re-read one before
       declaring it uncorrectable, and has no scrub of map-table stripes.
     - A map-table stripe with bad check bytes is logged and answered with
       SLVERR.
   * - ``rga_lzd`` has no restart port.
     - A failed verdict releases the affected lines with an error, so the
       error path must resend the whole job instead of restarting at the
       last sequence boundary.
   * - Free-list node stripes carry zero check bytes and are recognised by
       a marker word only.
     - They need a path through the write-side RS encoder.
   * - The top-level mode-rule check has no source for the candidate
       sizes.
     - No port or register shows S4, s_c, Z4 or z_c. The compression-path
       test checks the mode rule on its own.
   * - ``make coverage`` and ``make pnr`` are not in place.
     - They come once every unit runs at the top level.
   * - ``make formal`` proves its properties only to shallow depths (8 to
       18 steps), and the unbounded attempts (``formal-unbounded``) end
       undecided, which counts as a failure. Same-page order and one ECC
       fetch per CRC failure have no proof yet.
     - The proofs run on ``rga_alloc``, ``rga_chan`` and the ``rga_host``
       front end at reduced sizes. One ECC fetch per failing segment is
       asserted in simulation by the memory side's checker.
   * - The Small build's loaded Deflate-1K bound is not measured.
     - It needs ``rga_infl`` with two lanes per decoder.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - Timing at 450 MHz is not closed. Before placement at the slow
       corner (``make synth``, Large build) ``rga_pbuf`` misses by
       3393 ps, ``rga_lzd`` by 3213 ps, the logic above the units by
       851 ps and ``rga_integ_rd`` by 79 ps. The other units meet.
     - The page buffer picks its next queued and free frames with 256-way
       loops in one cycle, the four-sequence decoder's token marker walks
       eight groups per cycle, and the decoder crossbar and several unit
       outputs are not registered. The Synthesis chapter gives a fix for
       each path. The ``rga_lzd`` figure is from a revision just before
       the last marker change and must be measured again.
   * - ``test-top-meta`` fails: ``top_backpressure`` and ``top_axi_errors``
       trip the memory side's assertion that a map-table response held by
       backpressure stays stable (``meta_held_a``). The data they read
       back was correct in runs without the unit checkers.
     - The response comes straight from ``rga_chan``'s return stage, which
       changes it while the front end holds it off. Found when the unit
       checkers were bound into the top-level testbench, and not yet
       traced to its cause.
   * - Read-side integrity takes 56.2 bytes per cycle of stripe data over
       a run of jobs (``make test-integ``), against the full 80 bytes per
       cycle of a stripe port.
     - It checks one unit a cycle, so a stripe holding parts of two
       segments and a segment's short tail each cost a cycle. The decoder
       bus carries at most 64 bytes a cycle, so the idle latency targets
       are met, but a stripe port can deliver more than the read side
       takes.
   * - ``top_loaded_latency`` fails: with 16 random reads outstanding and
       writes at half the host bandwidth the worst read takes 1,373 cycles
       on the reduced build, against four times the idle bound (448 for
       1 KiB LZ4, 832 for 4 KiB LZ4).
     - The reduced build has one compressor and two LZ4 decoders, and the
       test has not yet been run on the shipped builds or analysed. It
       runs under ``make test-top-all``, outside CI.
   * - The fault tests of ``make test-top-all`` fail
       (``top_fault_device_sweep``, ``top_fault_latency``,
       ``top_fault_misnamed_device``, ``top_fault_under_load``,
       ``top_poisoned_page_write``, ``top_map_stripe_fault``), and so do
       ``top_scrub`` and ``top_deflate_single_symbol``.
     - Fault recovery, scrub and Deflate are not built. These tests stay
       outside the CI set until they are.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - Idle read latency has little margin on the memory side: 2 cycles
       for 4 KiB LZ4 and 3 for 1 KiB LZ4 in ``make test-memory``.
     - A pipeline stage added anywhere on the read path uses it up.
   * - The memory side has 64 job tickets against 256 host reads, and a
       raw-line builder serves one job at a time per subchannel.
     - A raw builder waiting for fill ready also holds back that
       subchannel's integrity output.
   * - In the hazard table one engine each serves commits, zero-range
       steps and poison requests for all pages, and a read held behind a
       zero-range step, a draining commit or a full slot table holds every
       read behind it.
     - Found in its unit test and by reading the design.
   * - The front end has four fill slots and four commit slots. A fill
       line can wait behind a read stream that keeps hitting its
       page-buffer bank.
     - Sized for the reduced and Small builds' eviction rates.
   * - Init writes one map-table stripe per four pages, so at the Large
       build's full capacity it takes about 2^23 cycles per subchannel.
     - Tests program a small ``HOST_PAGES``.
   * - ``rga_alloc`` serves one slab request at a time, about four cycles
       per grant plus a stripe round trip on a refill.
     - Four compressors need one slab per 128 cycles, so the margin is
       wide, but it is a one-request state machine.
   * - A dispatcher pool assigns at most one job every three cycles unless
       a decoder is free and the pool empty, and both pools share one
       input stage.
     - A read whose pool is full holds back reads for the other pool.
   * - ``rga_lzc`` keeps one far distance per beat.
     - Part of the remaining ratio gap to lz4.
   * - ``rga_lzc`` histogram counters cost about 60,000 cells per stream
       before optimisation, and the histogram sets have no release
       handshake.
     - A set must be read within 1024 cycles at full rate.
   * - The error log's source field gives the stripe job kind, and format
       errors of ``rga_lzd`` are not visible at its ports, so
       ``ERR_FORMAT`` stays 0.
     - The log takes what ``rga_integ_rd`` reports.
   * - A full CI run (``.ci/run``) is over its ten-minute aim.
     - Most of the time is Verilator: the C++ build of the top-level
       testbench takes about ten minutes, the cluster tests several each,
       and Verilator's lint of ``rga_top`` about five minutes per build,
       most of it spent converting the four-sequence decoder's marker and
       picker loops.
   * - The top-level tests have run on the reduced build only.
     - ``make test-top TOP_BUILD=SMALL TOP_ARGS=+PAGES=4096`` (or
       ``LARGE``) builds the testbench on a shipped build with a small
       configured capacity, because init over the full capacity takes
       millions of cycles, but no run on a shipped build has been made.
   * - ``rga_pbuf.sv`` holds about 670 lines of logic, past the 600-line
       limit of the house rules.
     - The two-stage frame picks belong in a module of their own.
   * - Two surviving mutants are waived as equivalent (``dv/mutants``).
     - Each adds one pass to a constant loop that only indexes past an
       array.
