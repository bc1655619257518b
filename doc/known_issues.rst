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
   * - ``rga_map`` corrects a failing map-table stripe blind only, and
       ``ERASED_DEVICE`` is not used for it. Its corrections are counted
       but not logged.
     - A stripe that fails blind is read once more and then installed
       poisoned (``make test-map``).
   * - A slab range behind an uncorrectable free-list node stays counted
       as free until the next init, and free-list nodes are decoded blind
       only.
     - The node ends its class's list with a logged error and an
       interrupt instead of handing out the range (``make test-alloc``).
       A second node event that comes before the first is logged replaces
       it in the log, though both are counted.
   * - Patrol scrub is not built.
     - Its queue and credits in ``rga_chan`` and the hazard table's scrub
       port are in place.
   * - The top-level mode monitor reads an eviction's candidate sizes at
       the inputs of each encoder's select stage, not from a port or
       register.
     - No port or register shows them. The monitor checks every choice
       against the mode rule and the stored chunk against the chosen
       size, and every stored page must have its record.
   * - ``make coverage`` and ``make pnr`` are not in place.
     - They come once every unit runs at the top level.
   * - Most of the formal set is bounded, and some proofs are shallow.
       Every property of the set has a proof: same-page order on the
       hazard table (depth 8) and the page buffer (depth 26), responses of
       ``rga_host_axi`` (depth 10), slab ownership (depth 18) and deferred
       free (depth 10), the read-grant bound (unbounded, by 2-induction)
       and one ECC fetch per CRC failure (depth 20). Only the read-grant
       bound is unbounded, ``formal-unbounded`` ends undecided (which
       fails), poison and scrub steps are tied off in the hazard proof,
       and the page-buffer proof compares one byte of the line with fills
       and evictions off.
     - The solvers slow down sharply past these depths (Formal verification
       chapter, Results). Each property also runs as concurrent SVA at the
       top level. ``make formal`` is outside CI.
   * - The Small build misses the loaded Deflate-1K bound. With 16 reads
       outstanding and writes offered at half the host bandwidth,
       ``top_deflate_loaded`` measured a worst read of 3,438 cycles at
       L = 40 (bound 3,040) and 3,431 at L = 120 (bound 3,360), and then
       reached the 1,800 s run limit. This was measured before the
       loaded test gave each read an AXI ID that no open read holds, so
       part of it is per-ID response order.
     - The Small build accepted 0.25 writes a cycle, the rate its two
       compressors can evict, against the 0.5 offered. Not traced
       further.
   * - Issue
     - Reason
   * - A single-device fault misses the L + 48 budget.
       ``make test-memory-fault-latency`` (reduced build, L = 40) measures
       the worst corrected host read, accepted to line, at 249 cycles on
       LZ4-1K pages against 188 (the idle bound less the front-end share,
       plus L + 48) and 380 cycles on LZ4-4K against 284, down from 354
       and 543. This was the second attempt at the target.
     - In a traced LZ4-1K read, 58 cycles pass before the first failing
       segment is reported, then one DRAM round trip (49), the stripes
       and the data read again (about 40), the decode, erasure pass and
       recheck (37), the corrected-word send (15) and the decoder's second
       decode of the chunk (44). A device fault fails segment 0, so the
       restart gains nothing. Keeping the first read's stripes, so that
       only check bytes are fetched, and resending each segment as soon
       as it is corrected are the remaining steps.
   * - Timing at 450 MHz is not closed. Before placement at the slow
       corner ``rga_lzd`` misses by 558 ps (``make synth-unit-rga_lzd``,
       was 1,520) and ``rga_infl`` by 1,172 ps (``make
       synth-unit-rga_infl``, was 4,635). The logic above the units missed
       by 851 ps in an earlier ``make synth`` and has not been timed again
       since its crossings were registered. ``rga_pbuf`` met with +169 ps
       before its split. ``rga_integ_fix`` and ``rga_alloc`` with its node
       decoder have no timing figure. Both decoder figures are from the
       second attempt at them.
     - In the decoder the worst paths are the parse header to the
       sequence queue (-558 ps) and to the parse state (-450), the pick
       recurrence (-342), the marker window to its table (-299) and the
       extension scan (-277). In ``rga_infl`` the worst path is the read
       position of the bit reader, because a symbol step still selects
       the window, compares limits and values, checks the distance and
       adds the bit count in one cycle (Deflate decoder chapter).
   * - Units over their cell budget: ``rga_lzd`` 573,267 cells after
       buffering (508,683 before) against 200,000 (``make
       synth-unit-rga_lzd``), and ``rga_infl`` 175,678 cells for one
       lane against the 60,000 of its chapter (``make
       synth-unit-rga_infl``). Both are from the second attempt.
     - ``rga_lzd`` keeps its 512-byte stream buffer, with a header
       summary and a class per byte, in flops and reads it at random in
       the pick, fetch and lanes stages. A banked RAM with the summaries
       worked out for one window only is the way down. ``rga_infl``
       keeps its tables in flops, matches 256 literal slots twice and
       decodes the code lengths at 29 offsets at once.
   * - ``rga_pbuf`` is over its cell budget: 158,382 cells after
       buffering against 150,000 (``make synth-unit-rga_pbuf``, Large
       build, +228 ps of slack), after its second attempt, which moved
       the victim offer into a module of its own.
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
       streams: 3,829 of 6,691 lines came later than 160 + symbols / 2 +
       23 cycles, the worst by 515 cycles (``make test-infl``).
     - A match takes a decode cycle of its own. The L + 720 bound of a
       1 KiB Deflate chunk still holds, with 41 cycles to spare, and the
       L + 2256 bound of a 4 KiB page with 38.
   * - ``top_loaded_latency`` misses one bound on the Small build. With
       16 reads outstanding, each on an AXI ID no open read holds, and
       writes offered at half the host bandwidth, the worst LZ4-4K read
       took 846 cycles at L = 40 against 832. The other bounds hold: raw
       103, LZ4-1K 343 at L = 40 (bound 448), and raw 176, LZ4-1K 564 and
       LZ4-4K 971 at L = 120 (bounds 768, 768 and 1,152). This is the
       second attempt at the target. The Large build has not run it.
     - About half of an LZ4-4K read's time is spent waiting for a decoder
       (223 cycles on average at L = 40 in a traced run), and 609 of 1,489
       LZ4 assignments came at the dispatcher pool's minimum gap of three
       cycles. The Small build took 0.25 writes a cycle, the rate its two
       compressors evict, against the 0.5 offered. It runs under ``make
       test-top-all``, outside CI.
   * - Fault, poison, scrub and some command and Deflate tests of
       ``make test-top-all`` fail. On the reduced build
       ``top_fault_latency`` (98 cycles added against 88),
       ``top_fault_device_sweep`` and ``top_fault_under_load`` (SLVERR
       reads) fail, and ``top_two_device_fault`` and
       ``top_fault_misnamed_device`` pass. On the Small build
       ``top_map_stripe_fault`` and ``top_poison_raw_page`` pass, and
       ``top_poisoned_page_write`` stops on the error path checker's
       ``failures_bounded_a`` (next entry). ``top_scrub`` was not run.
       ``top_flush_poison`` fails because no
       poison request is raised, and ``top_flush_write_mid`` reached the
       1,800 s run limit with its cause not found. On the Small build
       ``top_deflate_single_symbol``, ``top_deflate_idle_latency`` and
       ``top_deflate_reset_mid_traffic`` pass, ``top_deflate_loaded``
       misses its bound (entry above) and ``top_deflate_traffic`` reached
       the run limit without a verdict.
     - Raw and Deflate chunks are not corrected, the memory side raises
       no poison request, scrub is not built and fault recovery misses its
       latency. The passing Deflate tests take about 9 minutes together,
       too long for the CI set.
   * - The fault-injection campaign (``make test-top-campaign``, outside
       CI) stopped at its 13th trial on the reduced build, on
       ``failures_bounded_a`` of the error path's checker, with one
       unnamed failed device on every stripe of a raw page.
       ``top_poisoned_page_write`` stops on the same assertion on the
       Small build. The 12 trials
       before it gave correct data for every single-device LZ4-1K fault
       and SLVERR without corrupt data for every two-device fault, and
       SLVERR where reedsolo corrects the raw pages.
     - Raw chunks are not corrected. The assertion has not been traced.
       The campaign has not run on the Small build or reached LZ4-4K
       single-device and Deflate trials.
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
   * - With the LZ4 decoder queue on, a queued read's first stripe waits
       at its subchannel's integrity input until its decoder opens the
       job, and holds every job of that subchannel behind it.
     - This keeps a correction resend of the open job from being stuck
       behind the queued beats. In the loaded phase of ``make
       test-memory`` the worst LZ4-4K job took 2,117 cycles against 1,656
       with the queue off, and raw 877 against 812.
   * - The front end has four fill slots and four commit slots.
     - Not analysed under load. The dispatcher's fill queues are sized
       for the four fill slots, so more slots need deeper queues.
   * - The write bound under sustained reads (Flows chapter) is shown on
       the Small build only. ``top_fill_starvation`` and
       ``top_write_waits_frame`` pass there (``make top-run-<test>
       TOP_BUILD=SMALL``), and the Large build has not run them.
     - The slowest partial write under full read load took 10 cycles from
       AW to B, because B follows the merge into the page buffer and not
       the fill. The fill itself is checked by the data read back.
   * - Verilator 5.052 keeps one past value per module for ``$stable``
       and ``|=>``, shared by every iteration of a generate loop, so a
       hold check in a generated instance can compare one instance's
       signal with another's.
     - Hold checks of the memory side and ``rga_chan`` use
       ``rga_chan_hold_checker``, which keeps the past cycle in its own
       flops. ``rga_chan_ring_checker``, ``rga_chan_return_checker``,
       ``rga_chan_dispatch_checker`` and other units' checkers still use
       ``$stable``.
   * - Map lookups run at half rate while a flush or invalidate scan runs.
     - Scan operations alternate with requests in the ``rga_map``
       pipeline.
   * - After reset or init every frame is wiped before it is free, about
       11 cycles a frame (about 2,800 cycles for the Large build's 256
       frames).
     - Dropped frames are zeroed in the line RAM instead of keeping
       per-line valid flops.
   * - An invalidate that skips a frame with traffic in flight is not
       tested at the top level, and ``top_flush_slab_full`` may count a
       ``CAPACITY_LOW`` event raised before its flush.
     - A flush withdrawn for want of a slab is covered by
       ``top_flush_slab_full`` on the reduced build. The command tests
       have not run on a shipped build.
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
   * - ``rga_enc`` synthesizes to 184,698 cells with its Deflate writer
       (203,765 after buffering), against 52,183 before it (``make
       synth-unit-rga_enc``).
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
