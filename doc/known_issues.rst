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
   * - The Deflate encoder is only partly built. ``rga_enc_code`` builds
       the code lengths and body size of one histogram set and is tested
       alone, but it is not instantiated in ``rga_enc``, and the header
       writer and the Deflate serializer do not exist. Deflate is never
       chosen and ``DEFLATE_ENABLE`` has no effect.
     - The histogram counters of ``rga_lzc`` now sit in RAM wrappers with
       a release handshake, but nothing reads them yet, so each
       compression lane releases its set as soon as it is announced. No
       Deflate stream written by the RTL has been decoded by zlib, only
       streams written by the Python model with the RTL's code lengths
       (``make test-enc-code``).
   * - ``rga_infl`` does not double-buffer its tables, so the next job's
       header is not parsed while the current job decodes.
     - The loaded Deflate bound relies on it. The decoder is otherwise
       built and wired into the memory side.
   * - ``rga_infl`` has no restart. A verdict with ``correcting`` set
       counts as a failure and beats with ``restart`` are dropped.
     - Read-side integrity never resends yet. Once it does, a resend
       would reach the lane's next job, so the restart must be built
       before correction is connected.
   * - ``rga_infl``'s format-error count and kind are not connected to
       ``rga_csr``, so ``ERR_FORMAT`` stays 0.
     - No path through the memory side's status was added.
   * - Fault recovery is not connected. A failing segment still ends its
       job in error (SLVERR on a host read, error lines on a fill) after
       its one ECC fetch.
     - The correction engine ``rga_integ_fix`` (blind pass, erasure passes
       over the named device and then the check-byte devices, CRC
       recheck) and the decoder restart of ``rga_lzd`` are built and
       tested as units. Not built: the buffer that gathers a failing
       segment's data and ECC stripes into codewords, the fetch of data
       stripes outside the job, the ``correcting`` verdict and the resend
       from read-side integrity, the retry, poison requests,
       ``ERR_CORRECTED``, ``ERR_UNCORRECTABLE``, ``ERR_RETRY`` and their
       log entries.
   * - A raw page's line-poison mask is never read by reads or fills.
     - It belongs with the connected fault recovery.
   * - ``rga_map`` does not correct map-table stripes or re-read one before
       declaring it uncorrectable.
     - A map-table stripe with bad check bytes is logged and answered with
       SLVERR.
   * - Free-list node stripes carry zero check bytes and are recognised by
       a marker word only.
     - They need a path through the write-side RS encoder.
   * - Patrol scrub is not built.
     - Its queue and credits in ``rga_chan`` and the hazard table's scrub
       port are in place.
   * - The top-level mode-rule check has no source for the candidate
       sizes.
     - No port or register shows an eviction's candidate sizes.
       ``make test-compress`` checks the rule on every stored page from
       the sizes it reads inside the compression path.
   * - ``make coverage`` and ``make pnr`` are not in place.
     - They come once every unit runs at the top level.
   * - The formal set is incomplete. Same-page order (hazard table, depth
       8) and one ECC fetch per CRC failure (read-side integrity, depth
       20) now have bounded proofs, but exactly one response per write,
       the read-grant bound of ``rga_chan`` and the page-buffer half of
       same-page order have none, no property is proved unbounded
       (``formal-unbounded`` ends undecided, which fails), and poison and
       scrub steps are tied off in the hazard proof.
     - See the Formal verification chapter for each depth and why it was
       chosen. ``make formal`` is outside CI.
   * - The Small build's loaded Deflate-1K bound is not measured.
     - Deflate is never chosen by the encoder yet.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - Timing at 450 MHz is not closed. Before placement at the slow
       corner ``rga_lzd`` misses by 3213 ps and the logic above the units
       by 851 ps (``make synth``, Large build, before the decoder
       restart). ``rga_pbuf`` after its area rework, ``rga_infl`` and
       ``rga_integ_fix`` have no timing figure.
     - The decoder's token marker walks eight groups per cycle, and the
       decoder crossbar and several unit outputs are not registered. The
       restart adds a third input to every stream-buffer byte select.
       ``rga_infl`` decodes a whole symbol step in one cycle, which is
       not expected to meet the clock. Synthesis runs of ``rga_pbuf``,
       ``rga_infl`` and ``rga_integ_fix`` did not finish on a loaded
       machine.
   * - Units over their cell budget (``make synth-unit-<unit>``, before
       buffering): ``rga_lzd`` about 678,000 against 200,000,
       ``rga_pbuf`` 202,576 against 150,000, ``rga_host_axi`` 85,804
       against 60,000.
     - ``rga_lzd``'s stream buffer, picker and gather are not reworked.
       ``rga_pbuf`` keeps its frame state in flops, and ``rga_host_axi``
       keeps its per-ID order lists and tracker flags in flops.
   * - Read-side integrity takes 60.1 bytes per cycle of stripe data over
       a run of jobs (``make test-integ``), against the 80 bytes per cycle
       of a stripe port.
     - The decoder bus carries 64 bytes of one segment per beat, so the
       test's own run cannot go above 64. Reaching 80 needs a wider
       decoder bus. The whole-stripe splitter raised ``rga_integ_rd`` from
       66,738 to 115,306 cells per subchannel.
   * - ``rga_infl`` does not decode two symbols per cycle on match-rich
       streams: 3,775 of 6,691 lines came later than 160 + symbols / 2 +
       23 cycles, the worst by 513 cycles (``make test-infl``).
     - A match takes a decode cycle of its own. The L + 720 bound of a
       1 KiB Deflate chunk still holds, with 43 cycles to spare.
   * - ``rga_infl`` on the Small build (two lanes per decoder) trips
       ``job_held_a`` on lane 0 early in its unit run. The Large build's
       run passes.
     - The cause, in the testbench or the RTL, is not found. The Small
       unit run is not part of ``make test``.
   * - ``top_loaded_latency`` fails on the reduced build. In a traced run
       of its earlier form, whose writes stopped before its reads did, 811
       of 999 LZ4-1K reads were late (worst 998 against 448) and 457 of
       528 LZ4-4K reads (worst 1,357 against 832), at L = 40. The
       corrected test, which keeps the writes going, has not been run on
       any build, and neither the Small nor the Large build has a loaded
       figure at L = 40 or L = 120.
     - The two causes that trace found are changed: an LZ4 decoder now
       takes a second read while it runs one, and fills no longer hold
       reads in the dispatcher's input stage. Their effect is measured
       only on the memory side alone (Budgets chapter, ``make
       test-memory``), where the worst loaded LZ4 reads improved by about
       5 % and raw and Deflate reads got worse, under a heavier load than
       the requirement's. It runs under ``make test-top-all``, outside CI.
   * - The fault tests of ``make test-top-all`` fail
       (``top_fault_device_sweep``, ``top_fault_latency``,
       ``top_fault_misnamed_device``, ``top_fault_under_load``,
       ``top_two_device_fault``, ``top_poisoned_page_write``,
       ``top_poison_raw_page``, ``top_map_stripe_fault``), and so do
       ``top_scrub`` and the Deflate tests (``top_deflate_single_symbol``,
       ``top_deflate_idle_latency``, ``top_deflate_loaded``).
     - Fault recovery, scrub and the Deflate encoder are not built. These
       tests stay outside the CI set until they are.
   * - ``test-top-small`` fails in ``top_idle_latency`` on the Small build
       at 4096 pages. With the default drain by pressure no candidate page
       is stored as LZ4-1K or LZ4-4K, because at that capacity the drain
       cannot push dirty map lines out of the cache. With ``+DRAIN=flush``
       the pages are found, but every timed read of the LZ4-1K page reads
       a map-table stripe and no data stripe. ``top_write_read`` fails
       too: with the default drain the testbench counted 54 reads of
       stripes in ECC regions while ``ERR_ECC_FETCH`` stayed 0, against
       none in an error-free run. With ``+DRAIN=flush`` it passes.
       ``top_reset_alone`` and ``top_backpressure`` pass on the Small
       build, and ``top_reset_alone`` on the Large build.
     - Neither failure is traced yet. The rest of the Large build's set
       (``make test-top-large``) has not been run.
   * - A full CI run (``.ci/run``) is over its time on a two-core machine.
       The CPU time of its steps adds up to about 73 minutes on two cores,
       before the shipped-build top-level runs, against 60 (and an aim of
       ten).
     - Most of it is Verilator: the conversion of the four-sequence
       decoder's marker and picker loops in every top that contains it,
       the top-level testbench builds and the memory-cluster build. The
       figure comes from CPU seconds on a loaded machine, not from a
       ``taskset`` run on two cores. The top-level testbench now builds at
       ``-O0`` (about 825 CPU seconds instead of over 50 minutes), and the
       Small build's set joined ``make test``, so the figure must be
       measured again.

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
   * - In the hazard table a read held for want of a free slot, or
       behind its page while all four park entries are taken, still holds
       every read behind it. A write of a page with a parked read holds
       every later write until that read is placed.
     - Reads held behind their page's zero-range step or draining commit
       are parked and passed (``make test-hazard``), but the park has four
       entries and the write lane stays in AW order.
   * - The memory side has 64 job tickets against 256 host reads, and a
       raw-line builder serves one job at a time per subchannel.
     - Neither limited the traced loaded run, which needs at most 32
       tickets. A raw builder waiting for fill ready also holds back that
       subchannel's integrity output.
   * - The beats of a read queued behind an open LZ4 job wait at their
       subchannel's integrity output until their decoder is free, and hold
       back that subchannel's later jobs meanwhile.
     - Worst raw and Deflate reads in the loaded phase of ``make
       test-memory`` grew from 670 to 812 and from 722 to 911 cycles. A
       read is queued only on a decoder already running a read, not on the
       one likely to finish first.
   * - The front end has four fill slots and four commit slots.
     - Not analysed under load. The dispatcher's fill queues are sized
       for the four fill slots, so more slots need deeper queues.
   * - The write bound under sustained reads (Flows chapter) is derived,
       not measured on a shipped build. ``top_fill_starvation`` and
       ``top_write_waits_frame`` have not been run on the Small or Large
       build.
     - Not run yet. Both tests run under ``make test-top-all`` on the
       reduced build, outside CI.
   * - Verilator 5.052 keeps one past value per module for ``$stable``
       and ``|=>``, shared by every iteration of a generate loop, so a
       hold check in a generated instance can compare one instance's
       signal with another's.
     - Hold checks of the memory side and ``rga_chan`` use
       ``rga_chan_hold_checker``, which keeps the past cycle in its own
       flops. ``rga_chan_ring_checker``, ``rga_chan_return_checker``,
       ``rga_chan_dispatch_checker`` and other units' checkers still use
       ``$stable``. The hold check on the beats leaving read-side
       integrity was removed and not yet rewritten.
   * - Map lookups run at half rate while a flush or invalidate scan runs.
     - Scan operations alternate with requests in the ``rga_map``
       pipeline.
   * - After reset or init every frame is wiped before it is free, about
       11 cycles a frame (about 2,800 cycles for the Large build's 256
       frames).
     - Dropped frames are zeroed in the line RAM instead of keeping
       per-line valid flops.
   * - A flush withdrawn by the compressor path and an invalidate that
       skips a frame with traffic in flight are not tested directly.
     - The quiet-flush check runs with withdrawals off.
   * - Init writes one map-table stripe per four pages, so at the Large
       build's full capacity it takes about 2^23 cycles per subchannel.
     - Tests program a small ``HOST_PAGES``.
   * - ``rga_alloc`` serves one slab request at a time, about four cycles
       per grant plus a stripe round trip on a refill.
     - Four compressors need one slab per 128 cycles, so the margin is
       wide, but it is a one-request state machine.
   * - A dispatcher pool assigns at most one job every three cycles unless
       a decoder has room and the pool is empty.
     - See the Budgets chapter for how far apart assignments came in the
       traced loaded run.
   * - ``rga_lzc`` keeps one far distance per beat.
     - Part of the remaining ratio gap to lz4.
   * - ``rga_enc_code`` builds a page's five code sets in 499 of its 512
       cycles, and its codes come from Shannon lengths with a complete
       fill, not optimal Huffman codes.
     - Their size cost against zlib is not measured.
   * - ``rga_lzc`` takes no lines for 79 cycles after reset while its
       histogram counter RAMs are cleared.
     - The counters are RAMs without a reset.
   * - ``rga_integ_fix`` runs its passes one after another on one segment
       at a time (about 4 x 17 + 28 cycles for a 17-codeword segment), with
       an RS decoder of its own, and gives up when a blind pass miscorrects
       a codeword while no codeword fails blind.
     - The plan overlaps the passes on one shared decoder, which the
       single-device budget of L + 48 needs.
   * - The error log's source field gives the stripe job kind.
     - The log takes what ``rga_integ_rd`` reports.
   * - ``rga_pbuf.sv`` holds about 713 lines of logic and ``rga_map.sv``
       about 783, past the 600-line limit of the house rules.
     - The stream section of the page buffer and the scan path of the map
       belong in modules of their own.
   * - Elaboration of ``rga_top`` needs about 5.3 GB of memory and the
       Verilator lint of the Large top about 3.2 GB.
     - The four-sequence decoder's loops.
   * - Two surviving mutants are waived as equivalent (``dv/mutants``).
     - Each adds one pass to a constant loop that only indexes past an
       array.
