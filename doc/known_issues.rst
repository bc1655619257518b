Known issues
============

Each entry is one missing feature, failing test, missed target or known
weakness, with its reason. An entry leaves the list only when the work has
landed and its tests pass. Tests that fail on purpose until a fix lands are
also listed in ``dv/known_failing.txt``, which ``make test`` reads, so they
are reported but do not stop the run.

Data corruption and hangs
-------------------------

A release has none of these. None has been seen in a test, but one
possible hang was found by reading and is not yet mended or reproduced: a
poison request that waits for a frame credit while its page's own dirty
frame is first in eviction order (Weaknesses). The read-tag fault, the
raw page's unread line-poison mask, the three poison ordering faults found
by reasoning, the init hang on a half-accepted write and the eviction
placed beside a zero-range step's drop that this list named are fixed,
and each fix has a test or an assertion (Verification environment
chapter, Hazard table chapter).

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
   * - A Deflate lane takes its next job only once the current job has
       every beat and a final verdict for every segment. Because of the
       lane's 128-byte input ring this comes near the current job's end,
       so the next header overlaps only the tail of the decode: 488 cycles
       per back-to-back read of a 1 KiB chunk's last line alone, 410 with
       next jobs (``make test-infl``).
     - A larger input buffer would widen the overlap. It is not built.
   * - A Deflate format error raises ``ERR_FORMAT`` but writes no error
       log entry, and the kind of the error (``fmt_error_e``) reaches no
       register.
     - The Interface chapter gives no register for the kind, and a log
       entry needs the failing stripe and subchannel, which the Deflate
       pool does not know.
   * - The error path reads every data stripe from the first failing
       segment to the job's last stored byte again, not only those the job
       did not read.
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
     - Its queue and credits in ``rga_chan``, the hazard table's scrub
       port and its requester port on the shared RS decoder (tied off) are
       in place.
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
       at depth 8 with the eviction check, and its cover reaches the
       first waited commit at step 8, one step past the proof's depth.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - A single-device fault misses the L + 48 budget in every mode.
       ``make test-memory-fault-latency`` (reduced build, L = 40) measures
       the worst corrected host read, accepted to line, at 224 cycles on
       LZ4-1K pages against 188 (the idle bound less the front-end share,
       plus L + 48), 318 on LZ4-4K against 284, 216 on raw pages against
       188 and 840 on Deflate-1K against 836. The last line of a 44-stripe
       LZ4-4K chunk takes 120 cycles more than its clean read, against 88.
       A Deflate-4K read of line 35 adds up to 111 cycles to the clean read
       of the same line (13 with the fault in segment 2, 18 in segment 1,
       111 in segment 0).
       On both shipped builds (L = 40, seed 1), a device failed in every
       stripe of the slab, data and check bytes alike, adds up to 153
       cycles to the clean read of lines 0, 1 and 63 of a Deflate-4K page
       (``make top-run-top_fault_deflate4k_slab TOP_BUILD=SMALL
       TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096``, and
       ``TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large``), and up to 159
       cycles to lines 41 to 63 of a 40-stripe LZ4-4K page, with the
       device named or not (``make top-run-top_fault_lz4k_tail``, same
       arguments).
     - In the traced 44-stripe read, segment 0 fails 65 cycles after the
       job is accepted, its fetch is back 67 cycles later, because it still
       reads the segment's 14 data stripes again ahead of its check bytes,
       the first resent stripe enters integrity 24 cycles after that, and
       the decoder then decodes the whole chunk again (159 cycles, against
       150 for the clean read). In an LZ4-1K read the first codeword whose
       check bytes sit on the failed device needs its blind and erasure
       passes one after the other before the resend can pass it (about 20
       cycles). Keeping the first pass's data stripes, so that only check
       bytes are fetched, is the remaining step for every mode. Raw and
       Deflate jobs are resent only after the run is judged. A Deflate
       lane stops at the failing segment's boundary as soon as the error
       path names the segment, so the fault adds what is left of the error
       path's time once the decode of the earlier segments has run out,
       and a fault in segment 0 hides the least of it. Two attempts were
       made in every mode: the early resend with held verdicts, and the
       check bytes fetched ahead of the data for jobs of one or two
       segments.
   * - Timing at 450 MHz is not closed. Before placement at the slow
       corner (``make synth`` on the Large build, ``make synth
       SYNTH_BUILD=SMALL`` on the Small one, Synthesis chapter, Results)
       ``rga_infl`` misses by 628.5 ps (622.2 on Small, 605 after its
       next-job tables, ``make synth-unit-rga_infl``) and ``rga_lzd`` by
       517.9 ps. ``rga_host_hazard``, which missed by 42.0 ps in that run,
       now meets the period with 269.9 ps to spare on its own (``make
       synth-unit-rga_host_hazard``, 74,066 cells), and ``rga_integ_fix``
       with 1,277.9 ps (``make synth-unit-rga_integ_fix``, 43,518 cells).
       The logic above the units misses by 162.7 ps on the Large build and
       145.2 ps on the Small one, on the hazard table's write and victim
       readies. The Large run predates the dispatcher's hold
       register and also shows ``chan_integ_job`` into ``rga_integ_rd`` at
       -104.2 ps. Both decoder figures are from the third attempt at them.
     - In ``rga_lzd`` the worst paths are the pick's cursor loop, the
       fetch copies' read data to the sequence queue (-440 ps), the parse
       stage to the fetch copies' read addresses (-392) and the extension
       scan (-338). In ``rga_infl`` it is the decode loop from the bit
       offset back to itself (67 levels). The ``chan_integ_job`` path
       needs its segment arithmetic computed in ``rga_chan`` or a register
       after the slice's source select.
   * - Units over their cell budget: ``rga_lzd`` 463,787 cells after
       buffering (411,886 before) against 200,000 (``make
       synth-unit-rga_lzd``), and ``rga_infl`` 165,544 cells for one lane
       with its next-job tables against the 60,000 of its chapter (``make
       synth-unit-rga_infl``). Both are from the third attempt, and the
       next-job ring and table copy added 33,710 cells to the lane.
     - ``rga_lzd`` reads its stream buffer through nine RAM copies and
       builds header summaries for one window and a four-window block
       only, but the buffer itself stays in flops for the summaries and
       the extension scan, and the pick's block of summaries and classes,
       the gather's selects and the marker's table remain. In ``rga_infl``
       about 85,000 of 142,000 generic gates are the header's code-length
       decode, length flops, rank pass and value-match setup, which need
       the code lengths in RAM.
   * - ``rga_infl`` does not decode two symbols per cycle on match-rich
       streams: 3,914 of 6,691 lines came later than 160 + symbols / 2 +
       23 cycles, the worst by 518 cycles (``make test-infl``).
     - A match takes a decode cycle of its own and the copy stage still
       moves 8 bytes a cycle. The L + 720 bound of a 1 KiB Deflate chunk
       holds with 35 cycles to spare, and the L + 2256 bound of a 4 KiB
       page with 32. Symbols per decode cycle are not measured.
   * - Read-side integrity takes 60.1 bytes per cycle of stripe data over
       a run of jobs (``make test-integ``), against the 80 bytes per cycle
       of a stripe port.
     - The decoder bus carries 64 bytes of one segment per beat, so the
       test's own run cannot go above 64. Reaching 80 needs a wider
       decoder bus. The whole-stripe splitter raised ``rga_integ_rd`` from
       66,738 to 115,306 cells per subchannel.
   * - The Large build has not run ``top_deflate_loaded``. It passes
       ``top_loaded_latency`` and ``top_loaded_mixed`` (Budgets chapter,
       Loaded reads, and README).
     - It did not fit in the time left after its top-level build. The
       Small build runs it and passes.
   * - The Small build does not accept writes at half the host bandwidth
       while ``top_loaded_latency`` measures its loaded reads. It took
       0.249 writes a cycle at both values of L against the 0.5 offered,
       and its reads met every bound (worst raw 103, LZ4-1K 311 and LZ4-4K
       566 cycles at L = 40 against 448, 448 and 832; 174, 461 and 777 at
       L = 120 against 768, 768 and 1,152). On the reduced build (seed 1,
       ``make top-run-top_loaded_latency``) the test misses its LZ4 bounds
       with 0.100 writes a cycle accepted: LZ4-4K 952 and LZ4-1K 548
       cycles at L = 40 against 832 and 448, and 1,236 and 838 at L = 120
       against 1,152 and 768.
     - 0.25 writes a cycle is the rate at which the Small build's two
       compressors evict. The Large build accepted 0.500 and 0.494 writes
       a cycle in the same test and met every bound (README). The reduced
       build has two LZ4 decoders and one compressor.
   * - On the reduced build (seed 1), ``top_loaded_mixed`` spends its
       cycle budget of 120,000 cycles in its L = 40 round, with reads and
       writes still completing (``make top-run-top_loaded_mixed``). With a
       budget of 1,000,000 cycles it ends and misses three bounds, with
       0.005 writes a cycle accepted, the worst Deflate-1K read at 11,966
       cycles against 3,040 (11,313 against 3,360 at L = 120) and the
       worst LZ4-4K read at 1,410 against 1,152 at L = 120.
     - The tree before the LZ4 slot queues, the backlog rule and the early
       resend fails the same way with nearly the same figures. The reduced
       build has one Deflate decoder for the test's Deflate pages. Not
       traced further. The shipped builds pass the test.
   * - Fault tests of ``make test-top-all`` miss the L + 48 budget. On the
       Small build at 4096 pages (seed 1, ``make top-run-<test>
       TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small
       TOP_ARGS=+PAGES=4096``) ``top_fault_every_mode`` reads every line of
       raw, LZ4-1K, LZ4-4K, Deflate-1K and Deflate-4K pages with one
       failed device, named and not named, and every read returns its data
       with OKAY (0 SLVERR), but 28 of its cases add more than L + 48 = 88
       cycles over the clean read: worst raw 120, LZ4-1K 131, LZ4-4K 110,
       Deflate-1K 142 and Deflate-4K 120. ``top_fault_latency`` adds 92
       cycles to an LZ4-1K line with the device not named. On the reduced
       build these tests have not run since the early resend. ``top_fault_device_sweep`` uses up its
       cycle budget (Weaknesses). ``top_two_device_fault``,
       ``top_fault_misnamed_device``, ``top_fault_under_load``,
       ``top_map_stripe_fault``, ``top_poison_raw_page``,
       ``top_flush_poison``, ``top_poison_race``,
       ``top_poisoned_page_write``, ``top_poison_during_flush`` and
       ``top_poison_raw_convert`` pass.
       ``top_scrub`` fails (entry above).
     - The single-device budget is missed (entry above).
   * - ``top_loaded_crowded_drawn`` fails on both shipped builds on its
       LZ4-4K bound at L = 40 (``make top-run-top_loaded_crowded_drawn
       TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096``,
       and ``TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large``, seeds 1 to 3).
       It reads the pages of ``top_loaded_crowded`` but draws the page of
       every new read at random, a crowded one in 8 draws of 16, so the
       slow crowded reads pile up and 12 to 15 of the 16 open reads are on
       the two LZ4-4K pages of 38 and 40 data stripes when a late read is
       sent. The worst LZ4-4K read took 903 to 1,054 cycles at L = 40 against
       832 on the Small build and 851 to 874 on the Large build. L = 120 is
       met (at worst 921 and 886 against 1,152), and so is every
       LZ4-1K, raw and zero read.
     - The crowded subchannel's read-side integrity is the limit. It sends
       one 64-byte beat a cycle, 50 beats for a 40-stripe job, so the
       subchannel passes at most 0.78 stripes a cycle against the port's
       0.89, and the backlog rule paces the pool to that rate. A late read
       finds 546 to 588 stripes of the crowded pages open ahead of it,
       about 700 cycles at 0.78, and its own line needs 120 to 135 cycles
       of decode after its first beat. The load trace of the Small and
       Large builds at seeds 1 to 3 showed integrity sending a beat in 84
       to 94 % of cycles and no host ring slot, port command or write
       holding the port back. Meeting the bound with this many reads on one
       subchannel needs a wider integrity output to the decoders, which is
       not built.
   * - On the reduced build (seeds 1 to 3) ``top_loaded_crowded`` stops on
       the 20,000-cycle age limit that the test sets, at cycle 28,672, on a
       write (138 writes and no read open), before it prints a figure
       (``make top-run-top_loaded_crowded``).
     - The tree before the LZ4 slot queues and the backlog rule stops the
       same way. The reduced build's one compressor and 16 frames accept
       writes far below the half host bandwidth that the test offers
       (0.100 a cycle in ``top_loaded_latency``), so writes wait for
       evictions. Not traced further.
   * - ``top_fault_lz4k_tail`` and ``top_fault_deflate4k_slab`` fail on
       both shipped builds on the L + 48 bound, with the figures of the
       single-device entry above.
     - The single-device budget is missed (entry above).
   * - The fault-injection campaign (``make test-top-campaign``, outside
       CI) has not run with raw and Deflate correction in place. Before it,
       the reduced build gave 240 trials over four seeds and the Small
       build 60 trials at seed 1, with 0 corrupt lines and 0 bad responses
       in both, but SLVERR lines (5,457 and 1,416) and counter mismatches
       (119 and 30) that the judge does not allow, all on raw and Deflate
       pages.
     - Raw and Deflate chunks were not corrected then. The
       ``failures_bounded_a`` stop did not recur in either build.
   * - ``rga_chan_dispatch`` synthesizes to 57,805 cells on the Large build
       (``make synth-unit-rga_chan_dispatch``, +151.6 ps), above the
       module size of about 50,000 cells that the layout flow takes.
     - The deadline order matrix of each pool, which lets a pool assign in
       every cycle, the hold register that keeps the ready to the map
       side on a flop, the park-room counters of the LZ4 pool and the
       backlog counters of both pools.
   * - A whole ``.ci/run`` pinned to two cores takes 38 minutes (2,251
       seconds on a clean clone), inside the target of 60 but far from the
       aim of ten (Verification environment chapter, Continuous
       integration).
     - The Small build's top-level set takes 1,279 seconds of it, most in
       its testbench build, and the single-threaded Verilator lint of the
       Large ``rga_top`` (342 seconds in the run before) sets the floor of the lint step.
       The Large build's CI set is not in CI, because its build alone
       would take the run past 60 minutes on two cores. It is run before a
       landing instead.
   * - A full run wrote about 11 GB of build files while the mutant copies
       stayed on disk. On a disk with 2.7 GB free every C++ build of a run
       failed at once.
     - ``dv/mutants/run.py`` now deletes each copy once it is judged, and
       ``.ci/run`` reports the free space and stops with its reason below
       8 GB.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - When a second device fails inside one codeword of a named device's
       segment, so that the job is corrected, retried and poisoned, the
       correction of the run was seen logged twice at the same stripe, and
       ``ERR_CORRECTED`` rose by 58 against 40 for the named device alone
       (Small build, a run outside the suite).
     - Not checked by any test. It may be the second correction after the
       retry, which the Interface chapter's rule of one entry per corrected
       run does not cover.
   * - ``top_fault_device_sweep`` draws no part of its stimulus from the
       seed, so its seeds 2 and 3 repeat seed 1.
     - The sweep covers every device in order by design, and no random
       variant of it exists.
   * - A top-level run that fails is not checked by ``dv/ref/rga_check.py``,
       because ``top-run-<test>`` runs the checker only after the
       testbench passes, and the mode monitor writes its records in a
       ``final`` block that a fatal stop skips.
     - A failing run's stored chunks are therefore checked only by hand
       (Verification environment chapter), as was done for the first runs
       of the three tests added last.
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
   * - In the loaded phase of ``make test-memory`` the worst LZ4-4K job
       took 1,261 cycles and the worst LZ4-1K job 742, above four idle
       bounds less the front-end share (820 and 436).
     - The phase keeps up to 24 reads and fill chunks in flight on two LZ4
       decoders with fill backpressure and DRAM jitter, a heavier load than
       the requirement's. The two decoders are its limit, because an LZ4
       job holds its decoder until its chunk's last beat has arrived, even
       after the requested line has left. Ending a host read's job once its
       line has left would need the decoder slot to drop the job's later
       beats and the error path to give up the job's ticket, which is not
       built.
   * - A subchannel's output to read-side integrity starts a fill whose
       stripes are still being fetched only while the host ring is at most
       half full, and takes a whole fill ahead of host jobs once the bulk
       ring is full. The half-full threshold is a heuristic.
     - Under a fill-heavy load a host job can wait behind one whole fill,
       at most 52 beats. A stricter rule (such a fill only on an empty host
       ring) gave 912 cycles instead of 946 in the memory side's crowded
       phase before the park buffer grew, and 1,256 instead of 1,198 in its
       loaded phase, because fills held their decoders longer.
   * - ``make test-chan`` measures the error-path fetch with the host ring
       full and its output stalled at 103 cycles beyond one cycle per
       stripe against L + jitter + 64 = 116 (seed 3). Over seeds 1 to 10
       it moves between 60 and 116.
     - Overlapping ECC fetches of more than the 32 error-class slots wait
       for slots, traced at seeds 1 and 3.
   * - The front end has four fill slots and four commit slots.
     - Not analysed under load. The dispatcher's fill queues are sized
       for the four fill slots, so more slots need deeper queues.
   * - The write bound under sustained reads (Flows chapter) is shown by
       ``top_fill_starvation`` on the Small and Large builds and by
       ``top_write_waits_frame`` on the Small build and on the Large build
       at seeds 1 and 2.
     - The slowest partial write under full read load took 10 cycles from
       AW to B, because B follows the merge into the page buffer and not
       the fill. The fill itself is checked by the data read back.
   * - Every host write takes a frame credit, even when its page already
       has a frame, so once frames run out writes drain at the eviction
       rate.
     - Found by reading the hazard table. A performance point, not a
       fault.
   * - A page-buffer hit whose map lookup misses the map cache returns
       only once the walker has the map-table stripe, because a read
       answered by its frame completes at its resolution. With a map-cache
       hit the cost is one cycle.
     - The host must not free a read tag while the hazard table still
       counts the read as pending. No requirement bounds hit latency.
   * - A read of a raw page with a line-poison mask takes two DRAM round
       trips, the mask job and then the line's job. No bound is measured
       for it.
     - The mask sits in the page's padding and is read only for pages
       whose entry has ``poison`` set.
   * - A poison request from a read that has since ended is recognised by
       a 4-bit count of its tag's placements, so a tag placed a multiple of
       16 times since is not seen as stale. A fill raises no poison request,
       because its failing lines are poisoned in the frame and reach DRAM
       in the page's mask.
     - Both follow from taking every poison request one cycle after it is
       offered, which removed the wait on the page's eviction (Error path
       chapter).
   * - A poison request's conversion of a raw page marks the page's frame
       with the page buffer's flush marks, so while it waits for its
       eviction only marked frames are evicted, and writes waiting for a
       frame wait for the conversion's fill and eviction.
     - The flush marks already steer the eviction sweep to one frame
       without a search. A conversion needs an uncorrectable raw segment,
       so it is rare. Not measured under load.
   * - A poison request executes only with a frame credit from the page
       buffer, while its page's evictions are stopped, and a conversion
       keeps them stopped until it has run. With no free or clean frame
       and the page's own dirty frame first in eviction order, the page
       buffer keeps offering that frame, no frame comes free, and the
       request and every write waiting for a frame wait with it.
     - Found by reading, not tested. The wait for a frame credit predates
       the conversion, which needs it only for its second execution.
   * - A second poison request of a raw page that reaches the map entry
       before the first request's conversion has committed is counted
       again in ``ERR_POISONED``.
     - The entry changes only at the conversion's commit, and the front
       end keeps no record of pages being converted. The page is evicted
       once (Interface chapter, Requests that meet).
   * - The flush waits only for poison requests that the hazard table
       placed before its map scan.
     - A later request reaches the map after the scan. Only
       ``top_flush_poison`` and ``top_poison_during_flush`` cover the
       flush, and neither aims at that window.
   * - One RS decoder serves every requester in turn. A waiting requester
       is granted within 16 codewords per other requester, 160 cycles on
       the Large build and 96 on the Small, so a corrected read that
       waits on other corrections can exceed L + 48 by that much.
     - The grant stays with a requester for up to 16 codewords so a pass
       runs at one codeword per cycle.
   * - With one failed device every read of that device goes through the
       error path, and each subchannel corrects one job at a time.
       ``top_fault_device_sweep`` uses up its 1,000,000-cycle budget on the
       reduced build at about read 8,960 of 12,800, with reads still
       completing, and ran past the wall-clock limit on the Small build.
     - The requirements set a latency bound for a single-device fault, not
       a throughput. The error path keeps one job's stripes at a time.
   * - Every job is now marked correctable, so the error path's ECC-only
       fetch, kept from before raw and Deflate correction, is never used.
     - It should be removed with its checks.
   * - The error path's record queue is 12 deep on the Large build, one
       failing job per decoder slot plus the two raw slots, so that a full
       queue cannot hold back the resend that would empty it.
     - Worked out by reasoning. The Large build has passed its CI set with
       it but no fault test has run on it.
   * - The dispatcher gives a Deflate job to the lowest free slot, and a
       busy lane reports itself free for a next job, so a read can wait for
       a busy lane while another lane is idle.
     - Holding back a busy slot's report while another slot is idle would
       avoid most cases.
   * - Each subchannel's error path keeps about 11,700 flops in the glue of
       ``rga_top`` (93,408 of the glue's 187,319 flops on the Large build).
     - Not yet checked against what belongs behind RAM wrappers.
   * - The Small build's idle Deflate reads rose by 9 cycles with next-job
       tables (L + 326 for 1 KiB and L + 814 for 4 KiB, ``top_deflate_idle_latency``).
     - One cycle is the table copy. The rest is not traced.
   * - The top-level cycle budgets of the shipped builds are scaled from
       the reduced build's by the frame count, not measured, and the
       host master's progress watchdog (50,000 cycles) has not been seen
       to fire. The age limit of 100,000 cycles per request has a narrow
       margin in ``top_deflate_traffic``, whose oldest request reached
       85,033 cycles on the reduced build.
     - The budget did fire, on ``top_flush_write_mid``.
       ``top_deflate_traffic`` reads Deflate pages with backpressure on
       every channel through the reduced build's single Deflate decoder.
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
   * - After an uncorrectable map-table stripe, the statistics no longer
       describe the map table until the next init (Interface chapter,
       Statistics).
     - The stripe's four pages are installed as zero entries without a
       statistics event.
   * - Map lookups run at half rate while a flush or invalidate scan runs.
     - Scan operations alternate with requests in the ``rga_map``
       pipeline.
   * - After reset or init every frame is wiped before a write can take
       it, about 11 cycles a frame (about 2,800 cycles for the Large build's 256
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
       while no codeword fails blind, and streams a run ahead of its
       recheck only when the request asks for a preview, which the memory
       side does for LZ4 jobs whose failing segments form one run.
     - Nothing is left to erase in that case. Raw and Deflate jobs take a
       single resend, so their result waits for the recheck.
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
   * - Counted as lines that are neither blank nor comment, seven files are
       past the split size of about 600 lines: ``rga_integ_fix.sv`` (818),
       ``rga_infl_header.sv`` (730), ``rga_top_front.sv`` (725),
       ``rga_alloc.sv`` (648), ``rga_csr.sv`` (627) and
       ``rga_enc_hwrite.sv`` (612).
     - Each needs a split. ``rga_top_memory_ecc``, ``rga_lzd_parse``,
       ``rga_enc``, ``rga_integ_rd``, ``rga_host_hazard`` and ``rga_map``
       were split below the size, and ``rga_top_memory_ecc.sv`` is back at
       600 with the preview resend.
   * - Elaboration of ``rga_top`` needs about 7.5 GB of memory and the
       Verilator lint of the Large top about 3.2 GB.
     - The four-sequence decoder's loops.
   * - Two surviving mutants are waived as equivalent (``dv/mutants``).
     - Each adds one pass to a constant loop that only indexes past an
       array.
