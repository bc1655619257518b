Test plan
=========

Verification works from this specification and never from the RTL. The
top-level testbench drives the AXI4 and APB4 ports with bus-functional
tasks, puts the DDR5 stripe-port model behind every stripe port and
compares every response with a transaction-level page model written from
the Interface chapter. Stored pages are decoded in Python, independently
of the design: LZ4 chunks with the lz4 block decoder, Deflate chunks with
zlib, CRCs with crc32c and check bytes with reedsolo.

Every test runs on a fixed seed from random initial state (Verilator
``--x-initial unique`` and ``+verilator+rand+reset+2``) with assertions on
and a cycle watchdog, whose expiry is a failure. Valid/ready interfaces
get random backpressure unless a test measures latency. Top-level tests
use the reduced configuration unless they say otherwise.

Checks in every top-level test
------------------------------

* Every accepted request gets exactly one response, in order per ID.
* Every read returns the page model's data and response.
* After the test the stripes are dumped and every stored page is rebuilt
  and decoded in Python. Every CRC and every codeword must check, the
  class must match the stripe-count formula, the page must equal the
  model's image, and the mode must equal the mode rule applied to the
  candidate sizes that the testbench computes.
* Without injected faults and with scrub off, no ECC stripe is read (DDR5
  model counter and ``ERR_ECC_FETCH``).
* Once idle, ``ERR_ECC_FETCH`` equals ``ERR_CRC``, and the free stripes
  plus the stripes of every stored slab add up to each slab area.

Top-level tests
---------------

``make test-top`` runs the CI set on the reduced build. It needs only
what the first release builds (the LZ4 path, eviction under pressure and
the init command): ``top_write_read``, ``top_partial_write``,
``top_read_after_partial_write``, ``top_evict_pressure``,
``top_map_thrash``, ``top_reset_alone``, ``top_reset_mid_traffic``,
``top_reset_first_cycle``, ``top_idle_latency``, ``top_backpressure``
and ``top_axi_errors``. ``make test-top-small`` and ``make test-top-large``
build the testbench on the two shipped builds and run ``top_reset_alone``,
``top_write_read``, ``top_backpressure`` and ``top_idle_latency`` at a
configured capacity of 4096 pages (``+PAGES=4096``), which keeps init
short. ``test-top`` and ``test-top-small`` are part of ``make test``, and
``test-top-large`` runs outside it, because the Large testbench has the
longest build of all. ``make test-top-all`` runs every test that is
written on the reduced build, including those that need flush,
invalidate, zero-range, fault recovery, scrub or Deflate, and stays out of
CI. ``TOP_BUILD=SMALL`` or ``TOP_BUILD=LARGE`` with
``TOP_BUILD_DIR`` and ``TOP_ARGS=+PAGES=4096`` runs any other test on a
shipped build. The tests of the table that ``dv/top/unit.mk`` does not
name are not written yet. What was run, and the results, are in the
Verification environment chapter and the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - What it does
     - Covers
   * - ``top_write_read``
     - Writes pages of every content class of the corpus and reads every
       line back, before and after eviction.
     - Data path, every mode
   * - ``top_partial_write``
     - Writes with random strobes, including none and all, over evicted
       and resident pages.
     - Byte merge, fills
   * - ``top_read_after_partial_write``
     - Writes line 0 of a stored LZ4-1K page, then reads line 63 idle, and
       checks data and latency.
     - R3
   * - ``top_same_line_order``
     - Reads and writes of one line from several IDs, including AR and
       AW/W in the same cycle and a write right after a read miss.
     - Order on one page, R3
   * - ``top_write_waits_frame``
     - Fills every frame, then writes a new page and reads it while the
       write waits for a frame.
     - S6
   * - ``top_evict_write_race``
     - Writes to a page during each phase of its eviction: fill, stream,
       encode, stripe writes and commit.
     - R5, requirement corner case
   * - ``top_old_slab_read``
     - Holds a read on a page's old slab while the eviction commits a new
       one, and checks the old slab is not reused before the read ends.
     - Requirement corner case
   * - ``top_zero_range_during_evict``
     - Zero-range over pages under eviction and fill.
     - R2
   * - ``top_evict_pressure``
     - Writes more than twice as many pages as there are frames, with reads of
       earlier pages and a partial write to every page, then reads back.
     - Eviction under pressure, fills
   * - ``top_map_thrash``
     - Evicts and re-reads pages whose map lines conflict in one set, with
       the DDR5 model slowed so write-backs queue.
     - R1
   * - ``top_crc_stripe_boundary``
     - Stores chunks whose CRC bytes push them into one more codeword and
       stripe (for example a 305-byte LZ4-4K block), and empty segments.
     - Requirement corner case
   * - ``top_capacity_exhausted``
     - Small slab limits, evictions withdrawn, capacity interrupt,
       zero-range during a withdrawn eviction, recovery after frees.
     - S3
   * - ``top_fill_starvation``
     - Steady reads at full load while evictions need fills.
     - S4
   * - ``top_commands``
     - Init, flush, invalidate and zero-range with traffic, and the
       refusal rules of ``CMD``.
     - Commands
   * - ``top_csr``
     - Every register's reset value, access type, PSLVERR cases and the
       interrupt bits.
     - Register map
   * - ``top_axi_errors``
     - Malformed and out-of-range requests, exclusives, W before AW, 256
       reads and 128 writes outstanding.
     - Host port rules
   * - ``top_backpressure``
     - Random traffic with random READY and VALID gaps on every channel
       and random stripe-port command backpressure.
     - Flow control
   * - ``top_idle_latency``
     - Idle reads of every line position of LZ4-1K, LZ4-4K and raw pages
       at L = 40 and L = 120, printed beside the bounds.
     - Idle bounds
   * - ``top_loaded_latency``
     - 16 random reads outstanding over stored LZ4 and raw pages while
       whole pages are written at half the host bandwidth for the whole
       measurement, at L = 40 and L = 120. Reads measured, worst and mean
       per mode are printed beside four times the idle bound.
     - Loaded bound, R4, S5
   * - ``top_loaded_mixed``
     - 16 random reads outstanding over twelve pages stored together in
       every mode: four LZ4-1K and four LZ4-4K candidates, a raw page, a
       Deflate-1K and a Deflate-4K page, and a page never written, so
       several share a subchannel. Each read takes an ID that no open
       read holds. Writes are offered at half the host bandwidth, half of
       them to random lines of 24 stored pages, which need fills, and half
       to whole pages. The stored mode of each read page is checked from
       its map entry. At L = 40 and L = 120 the worst read of each mode
       must stay within four times its idle bound (Deflate-4K reads are
       reported only), and the writes accepted per cycle are printed.
     - Loaded bound, R4, S5
   * - ``top_loaded_crowded``
     - 16 reads outstanding, each with an ID that no open read holds.
       Eight of them go to random lines of one or two LZ4-4K pages of 34 or
       more data stripes on one subchannel, and eight to LZ4-1K and raw
       pages on the other subchannels and to a page never written, drawn
       in 4:3:1 by mode. A read that completes is replaced in its own half
       in the next cycle. The subchannel of a slab is free, so candidates
       of each mode are stored first and the read set is taken from their
       map entries, with the subchannel that holds the most large LZ4-4K
       slabs as the crowded one. Whole-line writes to random lines of 24
       other pages are offered with probability one half in every cycle
       from 500 cycles before the 3,000 measured ones, and RREADY stays
       high. At L = 40 and L = 120 every read must stay within four times
       its mode's idle bound, and reads of all four modes and some writes
       must be measured. The first 32 late reads fail the run and the rest
       are listed. Each late read and the worst LZ4-4K read are printed
       with their ID, page, line, mode, AR and R cycles, and with the
       reads of the crowded pages still open when their AR was sent and
       the data stripes of those reads, so that a miss can be set against
       the crowded port's 8 stripes in 9 cycles. The worst read of each
       mode, the most crowded reads and stripes open at a late read's AR
       and the writes accepted per cycle are printed too.
     - Loaded bound, R4, S5
   * - ``top_loaded_crowded_drawn``
     - The read set, write load, checks and printout of
       ``top_loaded_crowded``, but the page of every new read is drawn at
       random: a crowded page in 8 draws of 16, an LZ4-1K page in 4, a raw
       page in 3 and the zero page in 1. The crowded reads are the slow
       ones, so they stay open longer and gather, and up to 15 of the 16
       open reads can be on the crowded pages.
     - Loaded bound, R4, S5
   * - ``top_loaded_one_subchannel``
     - At init only subchannel 0 has a slab area, and pages of several
       kinds are stored at ``MU_BLK`` 0. Two of them (43 and 51) hold bytes
       7v with v geometric (each step up taken with probability 2/3),
       which LZ4 barely compresses, and each must be stored as LZ4-4K with
       44 or more data stripes on subchannel 0. The other slab areas are
       then opened, and four LZ4-1K pages (2, 3, 4 and 9) and two raw pages
       (6 and 8) are stored at ``MU_BLK`` 0xFFFF, where the allocator
       chooses the subchannel. Page 20 is never written. Each read page is
       read once so that its map line is cached. For 4,000 cycles 16 reads
       stay outstanding, eight on random lines of pages 43 and 51 and eight
       on the other pages, each with an ID that no open read holds, while
       whole-line writes to random lines of pages 100 to 123 are offered
       with probability one half in every cycle. The DRAM model answers in
       exactly L without bank conflicts. At L = 40 and L = 120 every read
       must return its data and stay within four times its mode's idle
       bound. The late reads, the worst read of each mode and the writes
       accepted per cycle are printed as in ``top_loaded_crowded``.
     - Loaded bound, R4, S5
   * - ``top_flush_invalidate_idle``
     - A flush, which alone must leave every page written with its entry
       in DRAM, a second flush and an invalidate on an idle block.
       ``FREE_FRAMES`` must equal ``FRAMES``, ``STAT_PAGES`` must count
       every page written,
       and a read of each page must fetch a slab stripe, a map-table stripe
       for the first page of each map line, and count in ``STAT_READS``.
     - Commands
   * - ``top_flush_under_traffic``
     - Two flushes and an invalidate while link traffic runs on other
       pages. Every page dirty before the first flush must have its entry
       in DRAM after the second.
     - Commands
   * - ``top_flush_write_mid``
     - Writes landing during a flush, one line rewritten every 8 cycles
       until the flush ends, which it must within the command bound.
     - Commands
   * - ``top_flush_evict_fill``
     - Flush started while evictions and fills are in flight.
     - Commands
   * - ``top_zero_range_during_flush``
     - Zero-range written while a flush runs and flush written while a
       zero-range runs. A refused command changes nothing, an accepted
       one runs.
     - Commands
   * - ``top_flush_slab_full``
     - Flush with the slab areas full. Every marked frame gets one
       attempt, the withdrawn frames stay dirty, ``CAPACITY_LOW`` is
       raised and the flush completes without them. Once the limits are
       raised a second flush stores them.
     - Commands, S3
   * - ``top_flush_poison``
     - An uncorrectable read of a stored page while a flush of every
       frame runs, so its poison request meets the flush's evictions. The
       flush must complete, the read must end in SLVERR, every page
       dirty before the flush must have its entry in DRAM after it, and
       the page's entry must reach DRAM poisoned after the next flush.
     - Commands, poison
   * - ``top_reset_mid_command``
     - Reset during flush, zero-range and invalidate with traffic in
       flight. ``CMD_STATUS`` reads zero in the first cycle after it, and
       after init every page reads as zero.
     - Reset, Commands
   * - ``top_command_first_cycle``
     - ``CMD`` written in the first cycle after reset (flush, then init),
       and flush, invalidate and zero-range before the first init. All
       must be refused and change nothing.
     - Reset, Commands
   * - ``top_deflate_idle_latency``
     - Every line of a Deflate-1K page against L + 720 and of a
       Deflate-4K page (reported only), at L = 40 and L = 120.
     - Idle bounds (Deflate)
   * - ``top_deflate_loaded``
     - 16 random reads of Deflate-1K pages outstanding with writes at half
       the host bandwidth, worst read against 4L + 2880, at L = 40 and
       L = 120.
     - Loaded bound (Deflate)
   * - ``top_fault_device_sweep``
     - A failed device, each of 0 to 9, with chunk sizes from one codeword
       up and with and without ``ERASED_DEVICE``.
     - R7, single-device correction
   * - ``top_fault_latency``
     - Single-device fault on idle reads of 1K and 4K LZ4 pages, extra
       latency printed beside L + 48.
     - R10, S2
   * - ``top_fault_misnamed_device``
     - A transient error on one device and a failed second device in one
       job.
     - S2
   * - ``top_fault_deflate4k``
     - A Deflate-4K page with device 4 flipped on every read of the data
       stripe that holds its middle stored byte, map line cached, at
       L = 40. Lines 35 and 60 are read clean and then faulted, with
       ``ERASED_DEVICE`` naming the device and then not. Each faulted read
       must return the model's data with OKAY, count a CRC failure and add
       at most L + 48 cycles to the clean read of its line.
     - R10, S2
   * - ``top_fault_lz4k_tail``
     - An LZ4-4K page of 34 or more data stripes with one device, each of
       0 to 9, flipped on every read of every stripe of its slab, check
       stripes included, first not named in ``ERASED_DEVICE`` and then
       named. Lines 63, 62, 58, 50 and 41 are read clean and then faulted,
       at L = 40. Each faulted read must return the model's data with
       OKAY, count a CRC failure and no uncorrectable segment, and add at
       most L + 48 cycles to the clean read of its line. Every added
       figure is printed.
     - R10, S2
   * - ``top_fault_deflate4k_slab``
     - The Deflate-4K page of ``top_fault_deflate4k`` with one device, each
       of 0 to 9, flipped on every read of every stripe of its slab, not
       named in ``ERASED_DEVICE``. Lines 0, 1 and 63 are read clean and
       then faulted, with the checks and bound of ``top_fault_lz4k_tail``,
       and the worst added figure of each line is printed.
     - R10, S2
   * - ``top_fault_log_device``
     - A random page stored raw with four segments a chunk, device 1
       flipped on every read of every stripe of its slab, check stripes
       included, and a read of line 22, then one of line 40. Each read
       must return the model's data with OKAY, and the correction's log
       entry must name device 1. For line 22 the check bytes of codeword
       20 sit on devices 0 and 1, so that codeword fails blind.
     - Error log
   * - ``top_fault_under_load``
     - Faults while every read credit is in use.
     - R8
   * - ``top_two_device_fault``
     - Two failed devices. Every read must give correct data or SLVERR,
       and the page must end poisoned.
     - Requirement corner case
   * - ``top_poison_race``
     - A read of page P fails uncorrectably on P's old slab (two failed
       devices, the old slab's subchannel at L = 3000) while a rewrite of
       P is flushed and commits a new slab. The failing read must get
       SLVERR, and P must then read back its new data with OKAY, before
       and after a drain, with its entry in DRAM not poisoned and
       ``ERR_POISONED`` unchanged. Then a read of page Q fails while Q's
       entry still names the failing slab, the faults are cleared, and
       once ``STATUS.IDLE`` is set every line of Q must get SLVERR with
       zero data, before and after a drain, with its entry in DRAM
       poisoned.
     - R6
   * - ``top_held_read_other_pages``
     - Reads of page H are held behind H's zero-range step, which waits
       for H's eviction, whose fill waits on a stalled subchannel. One
       command steps one page at a time, so the host can hold only one
       page this way. With two held reads and then eight, reads of
       other stored pages (on other subchannels, map lines cached) are
       issued one at a time. Each must get its R within its mode's idle
       bound plus 32 cycles of the cycle it is presented on AR, while the
       held reads stay open, because a read held back at the host port
       waits for its AR handshake. The same reads with nothing held are
       printed as a reference.
     - Held reads of one page never hold back other pages
   * - ``top_poisoned_page_write``
     - Partial and whole-line writes to a poisoned page, eviction, read of
       every line, then one whole-line and one partial write to the page
       now stored raw with its mask, whose eviction fills through the mask,
       and a second read of every line. Exactly the lines not written
       whole must read SLVERR.
     - R9
   * - ``top_poison_raw_page``
     - Uncorrectable segment on a raw page, then a fault on its mask.
     - S1
   * - ``top_poison_raw_convert``
     - A random page stored raw with ``SEG_LOG2`` 0, 1 and 2 in turn, held
       in no frame, with two of devices 0 to 7 flipped on every read of
       data stripe 4m, so codeword 5m is uncorrectable. One read of a line
       of a failing segment, then idle with the fault in place, then every
       line with the fault gone. ``ERR_POISONED`` must rise by 1, the entry
       must be raw with ``poison`` set and ``SEG_LOG2`` 0, and SLVERR must
       come on the same lines in every read, at least those of the failing
       segments and at most those of their chunks. The other lines must
       read OKAY with the model's data, a whole-line write must clear its
       own line only, and the reference checker compares the stored mask
       with the lines that answered SLVERR.
     - Poison request on a raw page
   * - ``top_zero_range_evict_race``
     - ``FREE_FRAME_LOW`` one below the frame count, so page P's dirty
       frame is alone and first in eviction order, and a write to another
       page takes the last free frame and makes P's victim offer pending.
       The ``CMD`` write of a zero-range of P and that write are swept
       over offsets of -24 to +40 cycles, one apart, on a page never
       stored (four whole lines) and on a stored page (four partial writes
       and a read of line 40 that the step waits for). After each trial the
       page must read zero plus one later write, through its frame and,
       after a flush and an invalidate, from DRAM.
     - Zero-range step against an eviction
   * - ``top_free_stripes``
     - ``FREE_STRIPES`` after a reset and before any init, with limits
       above, at and below ``SLAB_BASE``, then after init with limits of 0,
       ``SLAB_BASE`` / 2, ``SLAB_BASE`` + 30 and ``SLAB_BASE`` across the
       subchannels (rotated after a second reset) and after each raise.
       It must read 0 until the first init has completed and then the
       stripes from ``SLAB_BASE`` up to the limit that are in no slab.
     - Capacity
   * - ``top_map_stripe_fault``
     - Correctable and uncorrectable faults on map-table stripes.
     - Inline ECC
   * - ``top_scrub``
     - Scrub over pages with correctable and uncorrectable faults and host
       traffic.
     - Scrub
   * - ``top_deflate_single_symbol``
     - Deflate pages with one distance code, no distance code, and a
       code-length code with one used symbol.
     - Requirement corner case (Deflate)
   * - ``top_poison_slab_reuse``
     - A read fails on slab S0 while the page's eviction commits to S1 and
       a re-dirtied frame evicts the page again, so S0 could be granted
       again before the read's poison request is applied.
     - Model counterexample M1
   * - ``top_zero_range_read_race``
     - Reads of a page placed before a zero-range step must return the
       old data.
     - Model variant
   * - ``top_pbuf_back_to_back``
     - Writes and reads of one line in consecutive cycles, through the
       page-buffer forwarding path.
     - Model variant
   * - ``top_map_commit_then_read``
     - An eviction commit followed in the next cycle by a map lookup of the
       same page.
     - Model variant
   * - ``top_map_commit_victim``
     - An eviction commit whose map line is chosen as a victim before its
       RAM write.
     - Model variant
   * - ``top_map_victim_refetch``
     - A map miss for a page whose dirty line is being written back.
     - Model variant
   * - ``top_reset_alone``
     - Reset with no traffic, outputs during reset, reset values,
       ``STATUS.READY`` bound.
     - Reset
   * - ``top_reset_mid_traffic``
     - Reset with reads, writes, evictions and fills in flight, then init
       and a full read-back of zeros.
     - Reset
   * - ``top_reset_first_cycle``
     - APB read and AR, AW and W presented in the first cycle after reset.
     - Reset

Each counterexample of the page-lifecycle models becomes a directed test
of this list or a new one, as named in the Page lifecycle model chapter.

Fault-injection campaign
------------------------

``make test-top-campaign`` runs ``top_fault_campaign`` on a shipped build
(Small unless ``CAMPAIGN_BUILD=LARGE``) at 4096 pages, once per seed of
``CAMPAIGN_SEEDS``. Each round stores fresh pages under one mode setting
(LZ4 by the rule, LZ4-1K, LZ4-4K, Deflate-1K, Deflate-4K, with random
pages stored raw, and n = 1, 2 or 4 in turn), drains, and then injects
one fault per stored page as sticky read faults on every stripe of its
slab:

* a single failed device, unnamed
* a single failed device named in ``ERASED_DEVICE``
* 1 to 16 soft byte errors spread over the slab's stripes and devices
* two failed devices

Every line of the page is then read. The page model fails any OKAY line
whose data is wrong. A Python judge rebuilds each codeword from the
logged clean stripes and masks and decodes it with reedsolo by the steps
of the Error path chapter (blind, then the named device or the two
check-byte devices as erasures). A segment none of whose codewords fails
these steps must be corrected, so every line that needs only such
segments must be OKAY. A raw line in an uncorrectable segment, and the
last line of a compressed chunk with one, must be SLVERR. Other lines of
a compressed page may be SLVERR, because its poison covers every line.
``ERR_UNCORRECTABLE`` must count where reedsolo gives up and nowhere
else, and ``ERR_CORRECTED`` must count where a corrected segment was hit.
The campaign stays out of ``make test``.

Cover points
------------

The top-level tests must hit each of these, and the coverage target
reports them.

* AR and AW/W of one page in the same cycle.
* A write merging during each eviction phase, and a re-dirtied commit.
* A read on an old slab while its free is deferred.
* Every stored mode, n = 1, 2 and 4, an empty CRC segment, and every
  reachable slab class band (2 to 10, 11 to 30, 31 to 64, 65).
* Mode rule ties: S1 x 256 equal to mu_blk x S4, and a candidate with
  m_p of exactly 64.
* 256 reads and 128 writes outstanding, and W ahead of its AW.
* Every AXI response code on both channels.
* An eviction withdrawn, and the fill-share rule taking effect.
* A map-cache hit in the write-back buffer, all 32 MSHRs busy.
* A fault on each device, a check-byte device fault, a retry that
  succeeds, and an uncorrectable segment.
* A poison request that applies and one that is only logged.
* Stripe-port reads returned out of order, and a same-stripe read after
  write.
* Reset during each of read, write, eviction, fill and command.

Unit tests
----------

The hardest units have testbenches of their own. Each is a make target of
its own and part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Target
     - Checks
   * - ``test-lzc``
     - Both token streams rebuild every corpus page, token legality, LZ4
       blocks decode with the lz4 library, the shaping rule, histograms,
       zero flag, compression ratio and throughput.
   * - ``test-enc``
     - Serialized chunks decode bit-exact, sizes, mode rule for several
       register settings, header fields, slab class, withdrawal, one page
       per 512 cycles in every mode.
   * - ``test-lzd``
     - Bit-exact output against the lz4 library, the cycle contract on
       shaped streams, line release under verdicts, early stop, malformed
       blocks, reset in mid-job.
   * - ``test-integ``
     - CRC against crc32c at every alignment and length, check bytes
       against reedsolo, the write side's stripes rebuilt in Python, the
       read side's verdicts and exactly one ECC fetch per failing segment.
   * - ``test-chan``
     - Priorities, write starvation bound, credits, out-of-order returns
       restored, same-stripe read after write, error-path progress with
       normal credits exhausted, dispatcher deadlines and fill share.
   * - ``test-alloc``
     - No double allocation, deferred free against readers, exhaustion
       and recovery, free-list spill and refill.
   * - ``test-ddr5``
     - The DDR5 model's latency, ordering, throughput and fault
       injection.
   * - ``test-ref``
     - The Python stored-page checker accepts pages built from this
       specification and rejects corrupted ones.
   * - ``test-common``
     - The FIFO and RAM wrappers.

Targets and how they are measured
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 28 36

   * - Figure
     - Target
     - Measured by
   * - Idle read, LZ4-1K and LZ4-4K
     - L + 72, L + 168
     - ``make test-top-small``, ``make test-top-large`` (``top_idle_latency``)
   * - Idle read, Deflate-1K
     - L + 720
     - ``top_deflate_idle_latency`` on each shipped build
   * - Loaded read
     - four times the idle bound
     - ``top_loaded_latency``, ``top_loaded_mixed``,
       ``top_loaded_crowded``, ``top_loaded_crowded_drawn``,
       ``top_loaded_one_subchannel`` and ``top_deflate_loaded`` on each
       shipped build
   * - Single-device fault
     - at most L + 48 extra, correct data
     - ``make test`` (``top_fault_latency``), and whole-slab faults in
       ``top_fault_lz4k_tail`` and ``top_fault_deflate4k_slab``
   * - Injected faults over every stored mode
     - correct data or SLVERR as reedsolo decides
     - ``make test-top-campaign``
   * - ECC stripes on error-free reads
     - 0
     - ``make test-top`` (every top-level test without faults)
   * - 4 KiB LZ4 output over the corpus
     - at most 1.15 times the lz4 library
     - ``make test`` (``test-lzc``)
   * - Compressor and encoder throughput
     - one page per 512 cycles
     - ``make test`` (``test-lzc``, ``test-enc``)
   * - LZ4 decoder cycle contract
     - C(p) + 10
     - ``make test`` (``test-lzd``)

Other targets
-------------

``make lint`` and ``make elab`` run on every landing, with ``make test``.
``make model`` runs the page-lifecycle models outside CI. Once every unit
runs at the top level, ``make coverage`` (90 % of lines and branches plus
the cover points above), ``make formal`` and ``make mutants`` join CI, and
``make pnr`` and ``make synth`` run for a release.

The formal set is proved at four pages and four requests and shows that
same-page order is kept, every accepted request gets exactly one
response, no stripe range is allocated twice or freed while referenced,
reads are granted within a bound, and each CRC failure issues exactly one
ECC fetch. Each property is also written as concurrent SVA and runs in
simulation.
