Known issues
============

Each entry is one missing feature, failing test, missed target or known
weakness, with its reason. An entry leaves the list only when the work has
landed and its tests pass. Tests that fail on purpose until a fix lands are
also listed in ``dv/known_failing.txt``, which ``make test`` reads, so they
are reported but do not stop the run.

Data corruption and hangs
-------------------------

A release has none of these. They are listed first because they decide
what must be fixed before one.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - A raw page's line-poison mask is never read, so after a poison
       request and a partial write of the page, the evicted page returns
       its poisoned lines as zero data with OKAY. ``top_poisoned_page_write``
       gets 56 such reads on the reduced and the Small build.
     - The fill marks the unwritten lines poisoned and the eviction stores
       the page raw with its mask, but neither reads nor fills check the
       mask (front end, raw-line builder and read-side integrity). The same
       path was reachable before through a failed fill. Now that the memory
       side raises poison requests it is reached by the test.
   * - The hazard table places one poison request at a time, and that
       request waits for its page's eviction. If a fill of that page then
       fails on a subchannel whose error path holds a host read's request
       waiting for placement, the fill queues behind it and neither moves.
     - Found by reasoning and not hit in any run. A poison queue in the
       hazard table, or handing the reader over when the front end accepts
       the request, removes it.
   * - If a host read's line leaves correctly and a later segment of the
       same job fails, the poison request hands over a tag that may already
       belong to a new read.
     - Found by reasoning, not tested.
   * - Init waits for ever if a write has only its AW or only its W accepted
       when init closes the host port.
     - Found by reading ``rga_host_wr``, not tested.
   * - A poison request applied during a flush may reach the map cache after
       the flush scan has passed its set, as a late commit did before its
       fix (Front end chapter).
     - Found by reading, not tested.
   * - ``top_zero_range_during_evict`` and ``top_capacity_exhausted`` stop on
       ``read_reader_free_a`` of ``rga_host_hazard_readers_checker`` on the
       reduced build (seed 1). A read that hits the page buffer completes
       at its final frame and frees its tag, about 10 cycles after it was
       placed, before the hazard table has its map resolution. The tag is
       then placed again as a reader that is still pending. The late
       resolution is counted against the new read's slot and generation,
       and the front end's per-tag state is overwritten, so a barrier can
       pass too early or never, and an old map result can be classified
       with the new read's frame state.
     - Traced to the root, not fixed. The host should complete a read
       with a final frame at its resolution, which comes at stage A + 4 or
       later, through a new resolution input of ``rga_host_axi``. That
       costs a page-buffer hit at least a cycle. The host unit testbench,
       the ``rga_host_axi`` proof and the Host, Front end and Hazard table
       chapters change with it. On the Large build the same assertion
       stops ``top_evict_pressure`` (near cycle 63,560) and
       ``top_write_waits_frame`` (near cycle 21,000), on seeds 1 and 2.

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
   * - Raw and Deflate jobs are not corrected or retried. A failing segment
       of one still ends its job in error (SLVERR on a host read, error
       lines on a fill) after its one ECC fetch, whose stripes are dropped,
       and such a job raises no poison request and is not counted in
       ``ERR_UNCORRECTABLE``.
     - The raw-line builder cannot take a resend, and the error path does
       not yet resend Deflate jobs, although ``rga_infl`` restarts in its
       own testbench. LZ4 jobs are corrected, retried once, resent, and
       poisoned when the retry fails (Error path chapter).
   * - ``ERR_POISONED`` is not counted.
     - The count belongs where a request changes a page, in the map and
       the front end.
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
   * - Patrol scrub is not built, and ``top_scrub`` fails ("corrected
       nothing").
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
       top level. ``make formal`` is outside CI. The hazard proof passed
       again at depth 8 with the rebuilt park, and its cover reaches the
       first waited commit at step 8, so depth 8 only just reaches it.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - A single-device fault misses the L + 48 budget.
       ``make test-memory-fault-latency`` (reduced build, L = 40) measures
       the worst corrected host read, accepted to line, at 248 to 249
       cycles on LZ4-1K pages against 188 (the idle bound less the
       front-end share, plus L + 48) and 379 to 380 cycles on LZ4-4K
       against 284. This was the second attempt at the target.
     - In a traced LZ4-1K read, 58 cycles pass before the first failing
       segment is reported, then one DRAM round trip (49), the stripes
       and the data read again (about 40), the decode, erasure pass and
       recheck (37), the corrected-word send (15) and the decoder's second
       decode of the chunk (44). A device fault fails segment 0, so the
       restart gains nothing. Keeping the first read's stripes, so that
       only check bytes are fetched, and resending each segment as soon
       as it is corrected are the remaining steps.
   * - Timing at 450 MHz is not closed. Before placement at the slow
       corner ``rga_lzd`` misses by 518 ps (``make synth-unit-rga_lzd``),
       ``rga_infl`` by 629 ps (``make synth-unit-rga_infl``) and
       ``rga_host_hazard`` by 42 ps (``make synth-unit-rga_host_hazard``).
       The logic above the units missed by 851 ps in an earlier ``make
       synth`` and has not been timed again since its crossings were
       registered. ``rga_integ_fix`` and ``rga_alloc`` with its node
       decoder have no timing figure. Both decoder figures are from the
       third attempt at them.
     - In ``rga_lzd`` the worst paths are the pick's cursor loop (-518 ps),
       the fetch copies' read data to the sequence queue (-440), the parse
       stage to the fetch copies' read addresses (-392) and the extension
       scan (-338). In ``rga_infl`` the worst path is the decode loop from
       the bit offset back to itself (67 levels), and its figure moved by
       about 160 ps between runs of the same loop. In the hazard table the
       unresolved-read count (read port, read match, encoded slot, a
       four-term add) lost 101 ps when the park was rebuilt, and it should
       be updated from the one-hot match with the late increments last.
   * - Units over their cell budget: ``rga_lzd`` 463,787 cells after
       buffering (411,886 before) against 200,000 (``make
       synth-unit-rga_lzd``), and ``rga_infl`` 131,834 cells for one
       lane against the 60,000 of its chapter (``make
       synth-unit-rga_infl``). Both are from the third attempt.
     - ``rga_lzd`` reads its stream buffer through nine RAM copies and
       builds header summaries for one window and a four-window block
       only, but the buffer itself stays in flops for the summaries and
       the extension scan, and the pick's block of summaries and classes,
       the gather's selects and the marker's table remain. In ``rga_infl``
       about 85,000 of 142,000 generic gates are the header's code-length
       decode, length flops, rank pass and value-match setup, which need
       the code lengths in RAM.
   * - The Small build misses the loaded Deflate-1K bound. With 16 reads
       outstanding and writes offered at half the host bandwidth,
       ``top_deflate_loaded`` measured a worst read of 3,438 cycles at
       L = 40 (bound 3,040) and 3,431 at L = 120 (bound 3,360). On the
       reduced build, with its one Deflate decoder, the worst read took
       6,402 cycles at L = 40, and at L = 120 the test used up its
       1,000,000-cycle budget with reads still completing about one every
       325 cycles.
     - Deflate tables are not double-buffered. The Small build accepted
       0.25 writes a cycle, the rate its two compressors can evict,
       against the 0.5 offered. The Small figures were measured before the
       loaded test gave each read an AXI ID that no open read holds.
   * - ``rga_infl`` does not decode two symbols per cycle on match-rich
       streams: 3,897 of 6,691 lines came later than 160 + symbols / 2 +
       23 cycles, the worst by 517 cycles (``make test-infl``).
     - A match takes a decode cycle of its own and the copy stage moves
       8 bytes a cycle. The L + 720 bound of a 1 KiB Deflate chunk still
       holds, with 36 cycles to spare, and the L + 2256 bound of a 4 KiB
       page with 33.
   * - Read-side integrity takes 60.1 bytes per cycle of stripe data over
       a run of jobs (``make test-integ``), against the 80 bytes per cycle
       of a stripe port.
     - The decoder bus carries 64 bytes of one segment per beat, so the
       test's own run cannot go above 64. Reaching 80 needs a wider
       decoder bus. The whole-stripe splitter raised ``rga_integ_rd`` from
       66,738 to 115,306 cells per subchannel.
   * - The Small build does not accept writes at half the host bandwidth
       while ``top_loaded_latency`` measures its loaded reads. It took
       0.250 writes a cycle (0.249 at L = 120) against the 0.5 offered, and
       its reads met every bound (worst raw 105, LZ4-1K 296 and LZ4-4K 753
       cycles at L = 40 against 448, 448 and 832; 186, 579 and 975 at
       L = 120 against 768, 768 and 1,152). On the reduced build, before
       the dispatcher change, the test missed (LZ4-4K 1,138 and LZ4-1K 731
       at L = 40).
     - 0.25 writes a cycle is the rate at which the Small build's two
       compressors evict. The Large build accepted 0.500 and 0.495 writes
       a cycle in the same test and met every bound (README).
   * - On the Large build (``make test-top-large``, seed 1) 10 of the 11
       CI tests pass, and ``top_evict_pressure`` fails.
     - It stops on ``read_reader_free_a`` (first entry of this list). The
       slab ownership checker compared the grant's 3-bit subchannel with
       ``sub_t'(8)``, which is 0 on the Large build, and stopped 8 of the
       11 before it compared integers.
   * - ``top_poison_race`` fails on one check on the reduced build: where
       the map entry still names the failing slab, every line of the page
       reads SLVERR, before and after a drain, as it must, but
       ``ERR_POISONED`` stays 0. Where the entry has moved to a new slab,
       the page reads back its new data on every line.
     - ``ERR_POISONED`` is not counted (entry above).
   * - Fault and scrub tests of ``make test-top-all`` fail. On the reduced
       build ``top_fault_latency`` (98 cycles added against 88) and
       ``top_fault_device_sweep`` fail, and ``top_two_device_fault``,
       ``top_fault_misnamed_device``, ``top_fault_under_load``,
       ``top_map_stripe_fault``, ``top_poison_raw_page`` and
       ``top_flush_poison`` pass. ``top_scrub`` and
       ``top_poisoned_page_write`` are in the entries above.
     - Raw and Deflate chunks are not corrected, scrub is not built and
       fault recovery misses its latency.
   * - The fault-injection campaign (``make test-top-campaign``, outside
       CI) has run only on the reduced build: 240 trials over four seeds
       with 0 corrupt lines and 0 bad responses, but 5,457 SLVERR lines and
       119 counter mismatches that the judge does not allow, all on raw and
       Deflate pages.
     - Raw and Deflate chunks are not corrected. The earlier stop on
       ``failures_bounded_a`` was a bound in the error path's checker that
       left out the error path's own queues, and the checker now counts
       each stage against its own depth. The campaign has not reached the
       Small build.
   * - ``rga_chan_dispatch`` synthesizes to 53,118 cells on the Large build
       (``make synth-unit-rga_chan_dispatch``, +124.9 ps), above the
       module size of about 50,000 cells that the layout flow takes.
     - The deadline order matrix of each pool, which lets a pool assign in
       every cycle.
   * - A whole two-core run of ``.ci/run`` has not been measured to its
       end. Pinned to two cores, lint, elab and ``make test`` took 34
       minutes, and with the mutants at their earlier CPU time the run
       comes to about 50 minutes against the target of 60 and the aim of
       ten (Verification environment chapter, Continuous integration).
     - That run stopped at ``test-front``, whose file list lacked a
       checker. The single-threaded Verilator lint of the Large
       ``rga_top`` and elab of the Small ``rga_top`` set the floor of the
       lint step, and the Small build's top-level testbench build takes
       about 21 of the 34 minutes.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - Idle read latency has little margin on the memory side: 1 cycle
       for 4 KiB LZ4 and 2 for 1 KiB LZ4 in ``make test-memory``.
     - A pipeline stage added anywhere on the read path uses it up.
   * - In the hazard table a read held for want of a free slot (all 64 in
       use) holds every read behind it, and a write of a page with a parked
       read holds every later write until that read is placed. A page
       released with many parked reads takes every other cycle of the read
       lane until they are placed, up to 512 cycles for 256 reads.
     - Reads held behind their own page's zero-range step or draining
       commit are parked, with room for every read tag, and reads of other
       pages pass them (``make test-hazard``, held-page phase, and
       ``top_held_read_other_pages`` on the reduced build, where no read of
       another page went over its bound with eight reads held). Only two
       pages can be held that way at once, one per engine.
   * - The memory side has 64 job tickets against 256 host reads, and a
       raw-line builder holds two jobs per subchannel. A third raw job
       waits at the integrity output while both earlier jobs still hold
       lines.
     - Neither limited the loaded runs.
   * - In the loaded phase of ``make test-memory`` the worst LZ4-1K job
       took 1,431 cycles, against 1,215 on an earlier version of the
       testbench.
     - Not traced.
   * - The front end has four fill slots and four commit slots.
     - Not analysed under load. The dispatcher's fill queues are sized
       for the four fill slots, so more slots need deeper queues.
   * - The write bound under sustained reads (Flows chapter) is shown by
       ``top_fill_starvation`` on the Small and Large builds and by
       ``top_write_waits_frame`` on the Small build only. On the Large
       build ``top_write_waits_frame`` stops on ``read_reader_free_a``.
     - The slowest partial write under full read load took 10 cycles from
       AW to B, because B follows the merge into the page buffer and not
       the fill. The fill itself is checked by the data read back.
   * - Every host write takes a frame credit, even when its page already
       has a frame, so once frames run out writes drain at the eviction
       rate.
     - Found by reading the hazard table. A performance point, not a
       fault.
   * - The memory side takes a poison request in the cycle the hazard
       table places it, so its take signal depends on the hazard table's
       placement logic through the front end.
     - Not timed yet.
   * - The top-level cycle budgets of the shipped builds are scaled from
       the reduced build's by the frame count, not measured, and the
       host master's progress watchdog (50,000 cycles) has not been seen
       to fire.
     - The budget and an earlier age limit did fire, on
       ``top_flush_write_mid`` and ``top_deflate_traffic``.
   * - The front-end testbench fails a drain after 20,000 cycles without a
       response, not after 20,000 cycles in all.
     - With one-line eviction-stream FIFOs, drains against the test's
       compressor stand-in take up to 30,000 cycles. The specification
       sets no drain time, and a hang is still caught in cycles.
   * - The test plan's cover points are ahead of what some tests reach.
       ``top_idle_latency`` measures LZ4-1K and LZ4-4K pages but not raw
       ones, and on the Large build ``top_axi_errors`` reached at most 51
       reads and 83 writes outstanding against the 256 and 128 of the
       cover point. The test plan also names four tests for ``make
       test-top-large``, which runs all eleven of the CI set.
     - Found while running the Large build's set. ``make coverage``,
       which would check the cover points, is not in place.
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
   * - ``rga_infl`` finds each literal byte by a five-stage lookup over
       per-group length counts in RAM, which added five cycles to a
       Deflate line and took the idle margins from 41 and 38 cycles to 36
       and 33.
     - The lookup is pipelined and takes a literal pair every cycle, in
       place of the 256 literal slots that were matched twice.
   * - ``rga_lzd`` keeps its stream buffer copies as 576 RAM wrappers of
       eight 8-bit words each (nine copies of eight banks of eight byte
       columns).
     - The RAM wrappers have no write mask, and a beat or a restore can
       start and end at any byte. Larger banks need a byte-masked wrapper.
   * - The error log's source field gives the stripe job kind.
     - The log takes what ``rga_integ_rd`` reports.
   * - Counted as lines that are neither blank nor comment, eight files are
       past the split size of about 600 lines: ``rga_top_memory_ecc.sv``
       (918), ``rga_infl_header.sv`` (730), ``rga_integ_fix.sv`` (687),
       ``rga_top_front.sv`` (683), ``rga_lzd_parse.sv`` (641),
       ``rga_csr.sv`` (627), ``rga_alloc.sv`` (616) and
       ``rga_enc_hwrite.sv`` (612).
     - The intake and correction engine of the error path belong in
       modules of their own, and the others need a split each.
       ``rga_enc``, ``rga_integ_rd``, ``rga_host_hazard`` and ``rga_map``
       were split below the size.
   * - Elaboration of ``rga_top`` needs about 7.5 GB of memory and the
       Verilator lint of the Large top about 3.2 GB.
     - The four-sequence decoder's loops.
   * - Two surviving mutants are waived as equivalent (``dv/mutants``).
     - Each adds one pass to a constant loop that only indexes past an
       array.
