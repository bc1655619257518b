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
   * - ``rga_top`` does not exist, so the block does not run end to end
       and no figure has been measured at the top level.
     - The units were built side by side, and the ports of the hazard
       table, ``rga_pbuf`` and ``rga_map`` still differ (for example the
       map takes one request lane with results at stage D, while the hazard
       table expects a read lane, an operation lane and resolution at
       stage B). An adapter or a common port set is needed first.
   * - ``rga_map`` does not correct map-table stripes or re-read one before
       declaring it uncorrectable, and has no flush, invalidate, init or
       scrub of map-table stripes.
     - Its unit test covers lookups, MSHRs, the write-back buffer, poison
       and the walker on the reduced build only.
   * - The hazard table has no flush, invalidate or init steps, does not
       make scrub rewrites wait for an eviction, and does not yet build the
       read completion from the page buffer's and the map's results.
     - Those belong with the stage B and C work at ``rga_top``.
   * - In the hazard table a read held behind a zero-range step, a
       draining commit or a full slot table holds every read behind it,
       and one engine each serves commits, zero-range steps and poison
       requests for all pages.
     - Found in its unit test and by reading the design. Writes also wait
       for the page buffer's global frame-ready even when their page has a
       frame.
   * - ``rga_pbuf`` does not assemble the raw line-poison mask.
     - It streams per-line poison and the encoder builds the mask.
   * - The top-level testbench in ``dv/top`` has never been run.
     - It needs ``rga_top``. It is kept out of ``make test``.
   * - The top-level mode-rule check has no source for the candidate
       sizes.
     - No port or register shows S4, s_c, Z4 or z_c. A simulation trace
       point in ``rga_enc`` is planned for the testbench.
   * - ``rga_infl`` and the Deflate encoder in ``rga_enc`` are not built.
     - ``DEFLATE_ENABLE`` has no effect until they are. The Deflate branch
       of the mode rule is built and tested in ``rga_enc`` alone.
   * - Fault recovery is not connected: ECC fetch into correction, retry,
       poison requests, line-poison masks end to end, and patrol scrub.
     - The pieces that exist are tested as units (see the unit chapters).
       A CRC failure ends the job in error.
   * - ``rga_lzd`` has no restart port.
     - A failed verdict releases the affected lines with an error, so the
       error path must resend the whole job instead of restarting at the
       last sequence boundary.
   * - Free-list node stripes carry zero check bytes and are recognised by
       a marker word only.
     - They need a path through the write-side RS encoder.
   * - ``make coverage``, ``make synth`` (whole design) and ``make pnr``
       are not in place.
     - They need ``rga_top``. Unit-level synthesis runs with
       ``make synth-units``.
   * - ``make formal`` proves its properties only to shallow depths (8 to
       18 steps), and the unbounded attempts (``formal-unbounded``) end
       undecided, which counts as a failure. Same-page order and one ECC
       fetch per CRC failure have no proof yet.
     - The proofs run on ``rga_alloc``, ``rga_chan`` and the ``rga_host``
       front end at reduced sizes. Same-page order needs the hazard table
       at the top, and the ECC-fetch property the connected error path.
       The Formal proofs chapter says what each proof leaves out.
   * - The Small build's loaded Deflate-1K bound is not measured.
     - It needs ``rga_infl`` with two lanes per decoder and the top-level
       suite.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - ``test-lzc-ratio`` fails: the shaped 4 KB LZ4 streams total 1.388
       times the lz4 library's default over the corpus, against a target
       of at most 1.15 (1.290 before shaping).
     - With two sequences per decoder cycle the shaping rule turns many
       short matches into literals. A Python study over the same corpus
       (the reference writer in ``dv/ref``) gives 1.555 at two sequences
       per cycle, 1.341 at three and 1.12 at four, so the fix is a decoder
       that retires four sequences per cycle and a compressor shaped to
       that model.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - ``rga_lzd`` meets C(p) + 10 with a margin of one cycle on shaped
       streams.
     - A pipeline stage added for timing would use the margin up.
   * - Timing at 450 MHz is not closed. Before placement, ``rga_lzc``
       misses by 120 ps (its output record feeds the histogram counters
       directly), ``rga_lzd`` by 419 ps (two position lookups per cycle in
       the parser loop) and the hazard table by 870 ps (place decision in
       one stage). ``rga_integ_rsdec`` and ``rga_pbuf`` did not finish
       synthesis in 40 minutes, so they are unmeasured.
     - Only ``make synth-units`` has been run, without placement, and the
       fixes are named in the Synthesis chapter. ``rga_map``, ``rga_csr``
       and ``rga_alloc`` meet with less than 200 ps to spare.
   * - ``rga_alloc`` serves one slab request at a time, about four cycles
       per grant plus a stripe round trip on a refill.
     - Four compressors need one slab per 128 cycles, so the margin is
       wide, but it is a one-request state machine.
   * - A dispatcher pool assigns at most one job every three cycles, and
       both pools share one input stage.
     - A read whose pool is full holds back reads for the other pool.
   * - ``rga_lzc`` keeps one far distance per beat and takes the shortest
       matching near distance, not the longest match.
     - Part of the ratio gap before shaping (1.290).
   * - ``rga_lzc`` histogram counters cost about 60,000 cells per stream
       before optimisation, and the histogram sets have no release
       handshake.
     - A set must be read within 1024 cycles at full rate.
   * - Cold builds of ``test-csr``, ``test-host`` and ``test-chan`` take
       more than 90 seconds on a loaded machine, and a whole CI run
       (``.ci/run``) takes about 15 minutes on 8 cores, over the
       ten-minute aim.
     - Most of the time is Verilator C++ builds, in the tests and again in
       each mutant copy (lint and elaboration about 4 minutes, tests about
       6, mutants about 4.5).
   * - Two surviving mutants are waived as equivalent (``dv/mutants``).
     - Each adds one pass to a constant loop that only indexes past an
       array.
