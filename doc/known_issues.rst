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
   * - ``rga_enc`` keeps four pages in its buffer slots, not the three of
       the architecture's encoder plan.
     - A Deflate page can be serialized only once its 4 KB set's codes,
       header and first table are ready, about 600 cycles after its last
       beat, so with three slots Deflate pages missed one page per 512
       cycles (541 measured, ``make test-enc``). The plan's chapters that
       describe three slots need the change and its review.
   * - ``rga_infl`` does not double-buffer its tables, so the next job's
       header is not parsed while the current job decodes.
     - The loaded Deflate bound relies on it. A lane takes a job only
       while idle, and beats carry no job, so the pool would have to give
       a busy lane its next job and order that job's beats against a
       resend of the current one. Neither rule is specified yet.
   * - ``rga_infl``'s restart is tested only in its own testbench, and
       the time from a resend to its first beat being taken is not
       measured.
     - Read-side integrity marks no Deflate job as correctable and resends
       none. The rewind waits for the first pass to finish decoding the
       bytes already in the lane.
   * - A Deflate format error raises ``ERR_FORMAT`` but writes no error
       log entry, and the kind of the error (``fmt_error_e``) reaches no
       register.
     - The Interface chapter gives no register for the kind, and a log
       entry needs the failing stripe and subchannel, which the Deflate
       pool does not know.
   * - Raw and Deflate jobs are not corrected. A failing segment of one
       still ends its job in error (SLVERR on a host read, error lines on
       a fill) after its one ECC fetch, whose stripes are dropped.
     - The raw-line builder cannot take a resend, and the error path does
       not yet resend Deflate jobs, although ``rga_infl`` restarts in its
       own testbench. LZ4 jobs are corrected, retried once and resent (Error
       path chapter).
   * - No poison request follows an uncorrectable segment, so the map
       entry is never marked and later reads of the page fail again.
     - The request would cross ``rga_top_memory`` and the front end to the
       hazard table's poison port, which are outside the error path's
       files.
   * - Each subchannel has its own ``rga_integ_fix``, not one shared RS
       decoder with bounded arbitration between subchannels and the
       map-table and free-list checks.
     - The shared decoder needs ports on ``rga_top_memory``. The passes of
       one segment are overlapped as the plan states.
   * - The error path reads every data stripe from the first failing
       segment to the job's last stored byte again, not only those the job
       did not read, and ``ERASED_DEVICE`` does not reach it.
     - It keeps nothing of the first pass, so the resend comes from its
       own buffer. The extra data stripes come before the ECC stripes of
       the same request and add to the correction latency.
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
     - No port or register shows an eviction's candidate sizes. The
       compression-cluster testbench reads them at the inputs of each
       encoder's select stage (``top_select_size_4k``,
       ``top_select_size_1k`` and ``deflate_select_sizes``), and the
       top-level testbench could do the same, but does not yet.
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
     - The encoder now writes Deflate pages, but the top-level Deflate
       tests have not been run with it.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - A single-device fault misses the L + 48 budget.
       ``make test-memory-fault-latency`` (reduced build, L = 40) measures
       the worst corrected host read, accepted to line, at 353 cycles on
       LZ4-1K pages against 188 (the idle bound less the front-end share,
       plus L + 48) and 541 cycles on LZ4-4K against 284, so the target
       fails. ``make test-memory`` reports the same figures and passes.
     - The error path waits for the job's status, corrects the failing
       segments one after another on one decoder (a device fault fails
       every segment), reads every data stripe from the first failing
       segment on again, and resends the job only after the last
       segment.
   * - ``rga_enc`` has 60.7 ps of slack before placement, against an aim
       of 150 ps (``make synth-unit-rga_enc``).
     - The worst path is the 13 x 16 multiply of the mode rule's step 2,
       which the Deflate sizes now keep live. It can be cut into two
       13 x 8 products over one more step. An earlier run of the same
       logic gave 158 ps.
   * - Timing at 450 MHz is not closed. Before placement at the slow
       corner ``rga_lzd`` misses by 1520 ps (``make synth-unit-rga_lzd``)
       and the logic above the units by 851 ps (``make synth``, Large
       build, before the decoder restart and the marker rework).
       ``rga_infl`` misses by 4,635 ps, and by 3,286 ps in its decode loop
       (``make synth-unit-rga_infl``). ``rga_pbuf`` meets with +169 ps
       (``make synth-unit-rga_pbuf``). ``rga_integ_fix`` has no timing
       figure.
     - In the decoder, the scheduler plans from the queue head through
       the read-index select, the fetch stage feeds the queue write in
       the cycle it decodes, and the marker's table stage, the rewind
       arithmetic, the far-copy gather, the extension scan and the pick
       recurrence each miss by 319 to 806 ps. The decoder crossbar and
       several unit outputs are not registered. ``rga_infl`` decodes
       three code-length symbols in series per cycle, counts 16 symbols
       in series in its rank pass and decodes a whole symbol step in one
       cycle (Deflate decoder chapter, Timing and area). The synthesis run of
       ``rga_integ_fix`` did not finish on a loaded machine.
   * - Units over their cell budget (``make synth-unit-<unit>``, before
       buffering): ``rga_lzd`` 519,040 against 200,000 and ``rga_infl``
       138,389 for one lane against the 60,000 of its chapter.
       ``rga_host_axi`` now meets its budget (34,737 cells after
       buffering against 60,000, +364 ps).
     - ``rga_lzd`` keeps its 512-byte stream buffer, with a header
       summary and a class per byte, in flops and reads it at random in
       the pick, fetch and lanes stages, and its gather is not reworked.
       ``rga_infl`` keeps its tables in flops and matches all 316 slots
       every cycle. Its cells have not been broken down by stage.
   * - The decoder's marker has a table stage, so a line leaves
       ``rga_lzd`` one cycle later than before. The idle reads of
       ``make test-memory`` still meet their targets with one cycle less
       margin (LZ4-4K worst line 195 cycles against 196, LZ4-1K 98
       against 100), and ``make test-lzd`` measures a worst margin of 0
       cycles against C(p) + 10.
     - The cycle has not been paid back elsewhere on the read path.
   * - ``rga_pbuf`` is over its cell budget: 158,411 cells after
       buffering against 150,000 (``make synth-unit-rga_pbuf``, Large
       build, +169 ps of slack).
     - The two-line eviction-stream FIFOs cost about 13,000 cells, and the
       one-line FIFOs that measured 145,087 cells were given up because of
       the front-end failure in the next row. The page tags (7,168 flops
       in Large) and the two 256-way tag compares are most of what is
       left.
   * - With one-line eviction-stream FIFOs in ``rga_pbuf``,
       ``make test-front`` (seed 7) failed: requests did not drain, reads
       of page 3 line 25 and page 4 line 28 returned their old data, the
       flush reported those lines not written back and page 25's map
       entry was stale. ``make test-pbuf`` passed with them, and no
       assertion fired.
     - Not found. Only the stream timing differs, so it may be an ordering
       race outside the page buffer that the slower streams expose.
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
   * - ``top_loaded_latency`` fails on the reduced build. In a traced run
       of its earlier form, whose writes stopped before its reads did, 811
       of 999 LZ4-1K reads were late (worst 998 against 448) and 457 of
       528 LZ4-4K reads (worst 1,357 against 832), at L = 40. The
       corrected test, which keeps the writes going, has not been run on
       any build, and neither the Small nor the Large build has a loaded
       figure at L = 40 or L = 120.
     - Of the two causes that trace found, fills no longer hold reads in
       the dispatcher's input stage. The queue that gives an LZ4 decoder a
       second read while it runs one is built but off (next section). Their effect is measured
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
     - Poison, scrub and map-stripe correction are not built, and fault
       recovery misses its latency. The Deflate encoder is built and
       tested at unit and compression-cluster level, but the top-level
       Deflate tests have not been run with it. These tests stay outside
       the CI set until they pass.
   * - The Large build's CI set (``make test-top-large``) is outside
       ``make test`` and has not been run with the current testbench.
       Earlier runs on the Large build passed ``top_reset_alone`` and
       failed ``top_backpressure`` and ``top_idle_latency`` on the
       testbench's old slab base, which the Small build's set now passes
       with.
     - With it the CI run would come near its 120-minute limit on two
       cores (CI time entry below). Running it in CI waits on a decision
       about what else leaves CI.
   * - A full CI run (``.ci/run``) is over its time on a two-core machine.
       A clean checkout pinned to six cores (``taskset -c 2-7``) took 34
       minutes and 7,780 CPU seconds. The target is 60 minutes on two
       cores (and an aim of ten). A second clean
       checkout pinned to two cores (``taskset -c 0,1``), run at the same
       time, passed lint and elab in 13 minutes and ``make test`` 34
       minutes later, 47 minutes in all. Its mutant step had not finished
       when the measurement was stopped. At the 28 CPU minutes the mutants
       took on six cores it adds about 14 minutes, so the whole run comes
       to about 61 minutes on two cores.
     - The single-threaded Verilator lint of the Large ``rga_top`` (about
       9 minutes) and elab of the Small ``rga_top`` (about 7) set the
       floor of the lint step. Of the rest, the Small build's top-level
       set and the mutants take about a third each.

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
   * - The LZ4 decoder queue of the dispatcher (``LZ4_QUEUED``) is off in
       the memory side, so a decoder is still held through the stripe
       fetch of its job.
     - With it on, the beats of a queued read wait at their subchannel's
       integrity output until their decoder is free. A correction resend
       of the open job on the same subchannel then waits behind them, and
       ``make test-memory`` hung in its device-fault phase. Before
       correction was connected the queue also held back later jobs of
       the subchannel, and the worst raw and Deflate reads of the loaded
       phase grew from 670 to 812 and from 722 to 911 cycles.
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
   * - A Deflate page leaves ``rga_enc`` about 1000 to 1140 cycles after its
       last beat, against about 535 for LZ4.
     - The 4 KB set is announced last and is built after chunk 3, and the
       header writer's backward and forward passes and the first table
       load follow. The fourth buffer slot keeps the throughput.
   * - ``rga_enc`` synthesizes to 189,792 cells with its Deflate writer,
       against 52,183 before it (``make synth-unit-rga_enc``).
     - It must go through layout unit by unit. Each Deflate submodule
       is below 40,000 cells on its own (Encoder chapter, Timing), but
       ``rga_enc`` itself has not been through layout.
   * - ``rga_enc.sv`` holds about 740 lines of logic, above the split size
       of about 600.
     - The serialize stage (scan control, read stage, the LZ4 and Deflate
       paths and the output merge) should move to a module of its own.
   * - Deflate throughput back to back is measured only in ``make
       test-enc``, whose histogram model announces a page's 4 KB set about
       80 cycles earlier than ``rga_lzc`` does in ``make test-compress``.
     - The compression-path test runs its Deflate pages with random
       backpressure, not back to back. By our count the fourth buffer slot
       leaves about 300 cycles of margin for the later set.
   * - A chunk header longer than about 16 words (2 Kibit) can hold the
       Deflate scan for a few cycles.
     - The header's whole words go out before the chunk's body, which
       waits in the packer's queues meanwhile. Headers of the corpus
       pages are far shorter, and back-to-back Deflate runs keep 512
       cycles per page (``make test-enc``), but the worst case is not
       bounded.
   * - ``rga_lzc`` takes no lines for 79 cycles after reset while its
       histogram counter RAMs are cleared.
     - The counters are RAMs without a reset.
   * - ``rga_integ_fix`` gives up when a blind pass miscorrects a codeword
       while no codeword fails blind, and sends a segment only after its
       CRC recheck.
     - Nothing is left to erase in that case. Streaming the result before
       the recheck would need the verdict to follow the beats.
   * - The error log's source field gives the stripe job kind.
     - The log takes what ``rga_integ_rd`` reports.
   * - ``rga_top_memory_ecc.sv`` holds about 736 lines of logic and
       ``rga_integ_rd.sv`` about 610, past the 600-line limit of the house
       rules. ``rga_map.sv`` holds about 610 after its split.
     - The intake and the correction engine of the error path belong in
       modules of their own.
   * - Elaboration of ``rga_top`` needs about 5.3 GB of memory and the
       Verilator lint of the Large top about 3.2 GB.
     - The four-sequence decoder's loops.
   * - Two surviving mutants are waived as equivalent (``dv/mutants``).
     - Each adds one pass to a constant loop that only indexes past an
       array.
