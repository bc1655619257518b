Design review
=============

The plan was reviewed twice before design work, by reviewers who had only
the requirements and the plan and who worked concrete failing cases
through it. Every case below was confirmed against the plan, and the fix
is part of this specification. All eleven faults of the first review and
all six cases of the second held for the plan as written. The top-level
tests run on the reduced build at seed 1. ``make test-top`` runs the CI
set and ``make test-top-all`` runs every top-level test, outside CI. Later
work that changes the architecture gets the same review, and its cases are
added to this table.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - An eviction commit dirties a map line whose write-back queues behind
       reads. A map miss re-reads the stale stripe, names a slab that may
       already be reused, and later frees it twice. Free-list spill and
       refill race the same way.
     - high
     - Ordering rule 9: lookups and MSHRs see the write-back buffer until
       the write is accepted, and no read passes a queued write to the same
       stripe.
     - ``top_map_thrash`` (passing, ``make test-top``), formal "no range
       allocated twice" (not yet in place), page-lifecycle model variant
       ``r1_stale_map_read``, ``test-chan`` (passing: reads held behind a
       queued write to their stripe), ``test-map`` (passing: set thrash
       with lookups hitting the write-back buffer and no stripe read while
       its line's write-back is queued)
   * - R2
     - Zero-range steps through a page while its eviction writes a new
       slab. The commit then points the page back at that slab, frees the
       old one twice and cleans a frame that belongs to another page.
     - high
     - Command steps wait for the page's eviction or fill. A frame under
       eviction or fill is never dropped. A commit frees the slab named at
       commit time.
     - ``top_zero_range_during_evict`` (passing, ``make test-top-all``),
       page-lifecycle model
   * - R3
     - A read after a partial write of the page waited for a whole-page
       fill (about L + 216 against L + 72), and a later write to the line
       leaked into it.
     - high
     - Reads never wait for fills. A line not held whole takes the miss
       path with the frame's bytes copied at the read's place.
     - ``top_read_after_partial_write`` (passing, ``make test-top``: line 63
       after a partial write of line 0 in 105 cycles against L + 72 = 112),
       ``top_same_line_order`` (passing, ``make test-top-all``)
   * - R4
     - With decoders tied to subchannels, five random Deflate reads on one
       pair take about L + 3412 against 4L + 2880, and long fills hold
       decoders.
     - high
     - Pooled decoders behind a crossbar, oldest deadline first, one fill
       job per chunk, double-buffered Deflate tables, early stop of host
       decodes.
     - ``top_loaded_latency`` meets every LZ4 and raw bound at L = 40 and
       120 on the Small and the Large build (README, Measured results).
       Deflate lanes take a next job and build its tables while the
       current one decodes (``make test-infl``, order cases), and each
       Deflate slot of the crossbar queues a whole chunk, so a lane never
       holds its subchannel. ``top_deflate_loaded`` meets its bound on the
       Small build (1,616 against 3,040 at L = 40, 2,009 against 3,360 at
       L = 120) and has not run on the Large build.
   * - R5
     - A write lands after the eviction stream read its line but before the
       commit. The commit cleans the frame and the acknowledged write is
       lost.
     - high
     - Lines stream atomically, and any write after the stream read the
       line, up to the commit, re-dirties the frame.
     - ``top_evict_write_race`` at every phase (passing,
       ``make test-top-all``), page-lifecycle model,
       ``test-pbuf`` (passing: writes during fill, stream and encode, and no
       frame dropped with unsaved bytes)
   * - R6
     - A read fails on the old slab after the eviction committed a new one.
       Poisoning the entry poisons good data or rewrites a stale location.
     - high
     - The poison request carries the failing location and applies only if
       the entry still names it. Scrub stays a reader until its rewrite is
       accepted.
     - ``top_poison_race`` (passing on the reduced and the Small build),
       page-lifecycle model
   * - R7
     - A chunk of one codeword whose check bytes sit on the failed device
       has 16 bad symbols and no other codeword to name the device, so the
       page is poisoned instead of corrected.
     - high
     - A codeword failing blind with no device named is decoded with each
       of its two check-byte devices erased, and the CRC picks.
     - ``top_fault_every_mode`` (every read of every mode corrected with
       OKAY, one device named or not, failing only its latency bound),
       ``top_fault_device_sweep`` over every device and chunk sizes from
       one codeword up (failing on its cycle budget),
       ``test-integ`` (passing: the correction engine alone on a
       one-codeword segment whose check bytes sit on the failed device,
       for every device)
   * - R8
     - Read credits are all held by a second job's beats while the first
       waits for its ECC fetch, which can never issue. Both hang.
     - high
     - Error-path reads have reserved credits and their own buffer.
     - ``top_fault_under_load`` with a cycle watchdog (passing on the
       reduced build),
       ``test-chan`` (passing: error-path fetches progress with every
       normal credit in use)
   * - R9
     - A host write to one line of a poisoned page. The eviction's fill
       fails and every outcome is wrong (zeros as OKAY, the write lost, or
       frames pinned for ever).
     - high
     - Failed fills mark unfilled lines poisoned, the eviction goes on and
       stores the page raw with a line-poison mask. A whole-line write
       clears a line's poison.
     - ``top_poisoned_page_write`` (passing on the reduced and the Small
       build, where exactly the 56 lines not written whole read SLVERR and
       a second eviction fills through the mask), page-lifecycle model
   * - R10
     - A 4000-byte LZ4-4K chunk with one CRC segment learns of the failure
       only at its end, so a fault costs about L + 59 plus RS time, over
       L + 48.
     - high
     - 4K modes always use four segments, and RS passes take at most 12
       cycles at one codeword per cycle. The rule of going straight to
       erasures once a device is named was replaced by S2.
     - ``top_fault_latency`` on 1K and 4K LZ4 pages (failing, 99 cycles
       added against L + 48 = 88),
       ``test-integ`` (passing: RS decoder at 12 cycles, one codeword per
       cycle)
   * - R11
     - With two token buffers, code construction, mode selection and
       serialization of a Deflate page must share 512 cycles, so
       compressors stall at exactly the half-bandwidth write load.
     - high
     - Three 512-cycle encoder stages over a third token buffer, 1K codes
       built as each histogram closes, serializer at 8 or more tokens per
       cycle. With the Deflate writer built, a fourth buffer slot was
       needed, because a Deflate-4K page's codes and header are ready
       about 600 cycles after its last beat.
     - ``test-enc`` back-to-back throughput check in every mode that
       exists (passing: 512 cycles per page in zero, raw, LZ4-4K,
       LZ4-1K, Deflate-4K and Deflate-1K, back to back),
       ``test-enc-code`` (passing: the five code sets of a page in 499
       cycles)
   * - S1
     - A poison request on a raw page sets the poison bit, but a page with
       n = 2 or 4 has no padding for a mask, and a mask without its own
       CRC escapes the final CRC judgement.
     - high
     - A poison request on a raw page becomes a fill and an eviction that
       store it raw with n = 1 and a mask, and the mask carries its own
       CRC-32C, checked on every read.
     - ``top_poison_raw_page`` with a mask fault (passing),
       ``top_poisoned_page_write`` (passing: reads and fills read the mask
       of the page stored raw), ``top_poison_raw_convert`` (passing on the
       reduced and the Small build), ``test-front`` (a raw page converted, with and
       without a whole-line write during the conversion)
   * - S2
     - Once a device is named, every further codeword goes straight to
       erasure decoding. A transient error names the wrong device, and
       codewords with 8 errors on the real one become uncorrectable.
     - high
     - Every codeword is decoded blind first. Erasures are used only for
       codewords that fail blind, and the check-byte devices are tried only
       when no device is named. The passes are pipelined to keep L + 48.
     - ``top_fault_misnamed_device`` (passing on the reduced build),
       ``test-integ`` (passing: the correction engine alone
       with a wrongly named ``ERASED_DEVICE`` and blind-fixable soft
       errors)
   * - S3
     - No slab of the needed class is free. The waiting eviction holds its
       compressor and the page, so a zero-range step that would free space
       waits behind it for ever.
     - high
     - The eviction is withdrawn. Compressor and page are released, the
       frame stays dirty, the capacity interrupt is raised and the
       eviction is retried later.
     - ``top_capacity_exhausted`` (passing, ``make test-top-all``),
       page-lifecycle model
       variant ``case3_evict_holds_page``; ``test-alloc`` (refusal with
       ``granted`` low and recovery after frees) and ``test-enc`` (withdraw
       on refusal), both passing
   * - S4
     - Fill chunks are admitted only when no read's deadline is at risk.
       Under a steady read load they never run, evictions wait for them
       and writes stall.
     - high
     - Once the oldest fill chunk has waited 2048 cycles, at least one
       assignment in every 8 on its pool goes to it, sized so that the
       loaded read bound still holds.
     - ``test-dispatch`` (passing: a starving fill waits behind at most 7
       reads), ``top_fill_starvation`` (passing, ``make test-top-all``) and
       ``top_loaded_latency`` (passing on the Small and Large builds)
   * - S5
     - Small has two Deflate decoders. Sixteen loaded reads of last lines
       of Deflate-1K chunks need about L + 4300 against 4L + 2880.
     - medium
     - Each Small Deflate decoder has two lanes with their own tables and
       history, scheduled independently (``deflate_lanes`` = 2).
     - ``top_deflate_loaded`` on Small (meets its bound at L = 120, misses
       at L = 40, known-issues list)
   * - S6
     - A write takes its place at the AW/W handshake but waits long for a
       frame. Every later read of the page must wait behind it, which
       breaks the loaded bound.
     - high
     - A write takes its place when its frame is reserved. Reads accepted
       before that go first, which AXI allows because B has not been sent.
     - ``top_write_waits_frame`` (passing, ``make test-top-all``),
       page-lifecycle model,
       ``test-hazard`` (passing: writes placed at frame reservation, reads
       placed first in a cycle)
   * - M1
     - Found by the page-lifecycle message model. A read of page P resolves
       slab S0, P's eviction is granted S1, S0 then fails and the read lets
       go of S0 before its poison request is applied. The commit retires
       S0, a re-dirtied frame evicts P again and is granted S0, and the
       late poison request now matches the entry and poisons good data.
     - high
     - A read whose slab fails stays registered as a reader of that slab
       until its poison request has been applied or logged, so S0 cannot
       be reused before the location check runs.
     - ``top_poison_slab_reuse`` (not yet run), page-lifecycle model
       variant ``r6_poison_slab_reused``
