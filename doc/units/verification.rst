Verification environment
========================

The top-level environment has three parts. A behavioural DDR5 model sits
behind every stripe port. A testbench drives ``rga_top`` from the host,
register and link side and compares every response with a
transaction-level page model. After each test a Python checker rebuilds
every stored page from a dump of the stripes and decodes it with the
reference libraries. All of it is written from the Interface, Storage
format, Mode selection and LZ4 decoder cycle model chapters, never from
the RTL.

The top-level testbench runs against ``rga_top``. The CI set exercises
the LZ4 path. Poison, scrub and map-stripe correction are not built yet,
and the Deflate and fault tests run outside CI. The CI set
has eleven tests. ``make test-top-small`` runs it on the Small build in
CI, ``make test-top-large`` and ``make test-top`` run it on the Large
and reduced builds outside CI, and ``make test-top-all`` runs every
written test on the reduced build.
The DDR5 model and the Python checker have self-tests of their own, which
also run in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - File
     - Contents
   * - ``dv/ddr5/rga_ddr5_model.sv``
     - DDR5 subchannel model behind one stripe port
   * - ``dv/ddr5/rga_ddr5_checker.sv``, ``rga_ddr5_bind.sv``
     - Stripe port assertions, bound to every model instance
   * - ``dv/ddr5/ddr5.f``
     - File list for testbenches that use the model
   * - ``dv/ddr5/rga_ddr5_tb.sv``
     - Self-test (``test-ddr5``)
   * - ``dv/ref/rga_format.py``
     - CRC segments, codewords, slab layout, map entries
   * - ``dv/ref/rga_lz4.py``
     - LZ4 block parser, block rules, decoder cycle model, a shaping encoder
   * - ``dv/ref/rga_mode.py``
     - The mode rule
   * - ``dv/ref/rga_dump.py``
     - Reading and writing the dump format
   * - ``dv/ref/rga_check.py``
     - The post-run checker
   * - ``dv/ref/rga_campaign.py``
     - The fault-injection campaign's judge
   * - ``dv/ref/rga_writer.py``
     - Stores pages from the specification, for the self-test
   * - ``dv/ref/test_ref.py``
     - Self-test (``test-ref``)
   * - ``dv/top/rga_top_tb.sv``, ``rga_top_tests*.svh``
     - Top-level testbench and its tests
   * - ``dv/top/rga_top_tb_pkg.sv``
     - Register offsets, transactions and the page model
   * - ``dv/top/rga_top_axi_master.sv``, ``rga_top_apb_master.sv``
     - Host and register bus-functional models
   * - ``dv/top/rga_top_port_checker.sv``, ``rga_top_bind.sv``
     - Assertions on the host and register outputs of ``rga_top``
   * - ``dv/top/top.f``
     - Testbench file list, after the RTL list

DDR5 model
----------

Each stripe port gets one ``rga_ddr5_model``. The model applies reads and
writes to its array in the order the port accepts them. A write changes
the array at acceptance, and a read takes its data at acceptance, so the
returned data never depends on when the beat comes back. This gives the
ordering of the Interface chapter directly: a read accepted after a write
to the same stripe returns the written data, and a write accepted after a
read leaves that read's data alone.

Timing is modelled separately. Every accepted command books its bank. A
read is due L cycles after acceptance at the earliest, later if a random
jitter is added, and later again if its bank is still busy. A command to
a bank whose open row differs pays the conflict penalty on top of the
bank's busy time. Due reads leave on a data bus that carries at most 8
beats in any 9 cycles. Writes share this bus from a write queue, so the
model sustains 32 GB/s for reads and writes together. Reads go first
unless the write queue is half full. Because banks are scheduled
independently, reads to different banks come back out of order, while
reads to one bank keep their order.

Latency is counted as the block sees it. A read accepted at clock edge t
is sampled by the block with ``stripe_rsp_valid`` at edge t + L when the
model is idle. ``stripe_cmd_ready`` is registered and random with a set
probability, and it drops while the write queue is full. Both outputs
are held low while ``rst_n`` is low, and a reset drops every read in
flight. The array itself survives a reset, which is what DRAM does.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 24 12 64

   * - Parameter
     - Default
     - Meaning
   * - ``LATENCY``
     - 40
     - L, from command acceptance to the response beat, in cycles
   * - ``BANKS``
     - 32
     - Banks, a power of two
   * - ``COLUMN_BITS``
     - 0
     - Stripe address bits below the bank index. The bank is
       ``addr[COLUMN_BITS +: log2(BANKS)]`` and the row is the bits above.
   * - ``CONFLICT_PENALTY``
     - 16
     - Extra cycles for a command to a bank with another row open
   * - ``BANK_BUSY``
     - 4
     - Cycles a bank stays busy after each access
   * - ``JITTER``
     - 0
     - Largest random extra latency of a read
   * - ``READY_PERCENT``
     - 100
     - Probability of ``stripe_cmd_ready`` in a cycle
   * - ``WRITE_QUEUE_DEPTH``
     - 32
     - Writes accepted but not yet on the data bus
   * - ``UNWRITTEN_ZERO``
     - 0
     - A stripe never written reads as zero when set, else as a pattern
       made from its address
   * - ``SUB``
     - 0
     - Subchannel number, used in dumps and traces
   * - ``SEED``
     - 1
     - Seed of the model's own random generator

The testbench reaches the model through functions on the instance.

.. list-table:: Run-time controls
   :header-rows: 1
   :widths: 42 58

   * - Function
     - Effect
   * - ``set_latency``, ``set_jitter``, ``set_conflict_penalty``,
       ``set_ready_percent``
     - Change L, jitter, conflict penalty and ready probability
   * - ``backdoor_read``, ``backdoor_write``, ``backdoor_written``,
       ``backdoor_clear``
     - Direct access to the array
   * - ``flip_bits(addr, mask, sticky)``
     - XOR a 640-bit mask into reads of one stripe
   * - ``corrupt_symbol(addr, byte, pattern, sticky)``
     - XOR a pattern into one byte of a stripe's reads
   * - ``fail_device(d, reads)``
     - Corrupt all eight bytes of device d (bytes 8d to 8d+7) in every
       stripe read. A negative count is sticky, otherwise it covers that
       many reads. Two calls give a two-device fault.
   * - ``clear_faults``
     - Remove every injected fault
   * - ``add_ecc_region``, ``remove_ecc_region``, ``clear_ecc_regions``
     - Tell the model where check-byte stripes are
   * - ``clear_counters``
     - Reset the counters below
   * - ``open_trace``, ``close_trace``, ``dump_memory``
     - Write accepted commands and the array in the dump format

Faults only change the data a read returns, never the array. A transient
fault hits the next read of its target and a sticky one every read until
it is cleared. A failed device flips every one of its bytes with a
nonzero random pattern, so each of its 8 symbols is wrong. The counters
are ``reads_total``, ``writes_total``, ``ecc_reads_total`` (reads inside a
declared ECC region), ``faulted_reads_total``, ``unwritten_reads_total``,
``out_of_order_total`` and ``bus_beats_total``.

.. list-table:: Assertions on every stripe port
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Rule
   * - ``a_quiet_in_reset``
     - No command ready and no response while ``rst_n`` is low
   * - ``a_read_tag_unique``
     - A read tag is not reused while that read is outstanding
   * - ``a_rsp_outstanding``
     - Every response carries the tag of an outstanding read
   * - ``a_rsp_latency``
     - No response earlier than L cycles after its read
   * - ``a_rsp_rate``
     - At most 8 response beats in any 9 cycles
   * - ``a_*_known``
     - Valids, ready, a valid command and a response tag are never X

Reference checker
-----------------

``dv/ref/rga_check.py`` reads one or more dump files and checks every
page of the configured capacity. It finds each map entry at map-table
stripe g = p / 4 in subchannel g mod N_SUB, stripe g / N_SUB, and checks
the stripe's inline check bytes. For every stored page it then checks:

* the entry fields against the mode (reserved bits zero, lengths,
  ``seg_log2``, class equal to the stripe-count formula, slab inside the
  slab area)
* that no two live slabs share a stripe, and, when the dump gives the
  free-stripe counts, that free stripes and live slabs fill each slab
  area exactly
* every codeword's check bytes against ``reedsolo.RSCodec(16)``, and zero
  bytes after the last codeword in the data and ECC regions
* every CRC segment with ``crc32c``, including empty segments, and zero
  padding after the chunks
* LZ4 chunks with ``lz4.block.decompress`` and with our own decoder, the
  block rules (match length 4 to 258, offsets, last 5 bytes literal, last
  match at least 12 bytes before the end) and the shaping rule of the LZ4
  decoder cycle model
* Deflate chunks with zlib at window bits -15, opening with one final
  block with dynamic codes and ending exactly with the chunk
* the line-poison mask of a raw page and its CRC, a failing mask CRC
  poisoning every line, and page-wide poison for other modes
* every line against the expected image, poison included (pages not in
  the image must read as zero)
* every recorded mode choice against the mode rule applied to its
  candidate sizes, and the last choice of each page against its entry
* with ``--error-free``, that no ECC stripe of a live slab was read after
  it was written.

The dump is plain text, one record per line, with ``#`` starting a
comment. Data is written as one hexadecimal number, most significant byte
first, which is what ``$fwrite`` with ``%h`` gives for the port vectors.

.. list-table:: Dump records
   :header-rows: 1
   :widths: 50 50

   * - Record
     - Meaning
   * - ``C subchannels <n>``, ``C host_pages <n>``
     - Configuration (decimal)
   * - ``C slab_limit <sub> <stripe>``
     - End of a slab area (hex), checked when present
   * - ``C free_stripes <sub> <n>``
     - ``FREE_STRIPES[s]`` once idle (decimal), left out by fault tests
   * - ``S <sub> <stripe> <data>``
     - Contents of one stripe, 160 hex digits
   * - ``M <page> <mode> <S4> <s0> <s1> <s2> <s3> <Z4> <z0> <z1> <z2>
       <z3> <mu_blk> <mu_huff> <phi> <deflate_enable> <seg_log2>``
     - One eviction's candidate sizes (decimal), the mode it chose and
       the register values (hex) it used
   * - ``L <page> <line> <OK|POISON> <data>``
     - Expected line, 128 hex digits
   * - ``X <page>``
     - Page whose content the testbench cannot predict (fault tests)
   * - ``R <cycle> <sub> <stripe>``, ``W <cycle> <sub> <stripe>``
     - Read or write accepted by a stripe port

Page and stripe numbers are hex. The DDR5 models write ``S``, ``R`` and
``W`` records, and the testbench writes the rest.

Top-level testbench
-------------------

``rga_top_tb`` instantiates ``rga_top`` with ``CFG_REDUCED`` by default
and connects every port by name. It contains:

* an AXI4 master with single-beat reads and writes, any strobes, random
  IDs, random VALID and READY gaps on all five channels, W before its AW
  on request, and malformed requests
* an APB4 master that flags more than two wait states and runs the
  accesses of all tests from one queue, which keeps the build small
* a link-side traffic generator that issues 64-byte reads and writes
  like the CXL link controller, within a credit limit
* one DDR5 model per stripe port, with controls posted per subchannel
* a snoop of map-table stripe writes, which keeps a copy of every entry
  and declares each slab's ECC region to its DDR5 model
* the page model, per-ID order checks and the watchdogs below
* bound assertions that every port is quiet during reset, that B and R
  hold until taken, that EXOKAY never appears and that outputs are never
  X
* the checkers of the formal set, bound at the top level as well: same-page
  order on ``rga_host_hazard`` and one ECC fetch per CRC failure on every
  read-side ``rga_integ``

Timed activity lives in a few processes: the AXI4 master, the APB4
master, the DDR5 controls and a step process that runs drains, commands
and status polls one at a time. A test issues requests with untimed
calls and then waits for a handle or a counter. We split it this way
because Verilator inlines a task with a timing control at every call
site, and the tests used to compile into one coroutine of about 190,000
lines of C++ that took longer to build than all the tests took to run.
Request issue sits in a class (``rga_axi_requests``) for the same reason,
because class methods are compiled once. Pure helper functions carry
Verilator's ``no_inline_task`` comment.

The clock starts two time units late, so ``rst_n`` falls before the first
rising edge and no check depends on the state at time zero.

A hung run must fail in cycles, well before the 1,800 s limit that
``make top-run-<test>`` puts on its wall-clock time, and a starved
request must fail even while others complete. Three watchdogs stop a
run:

* The AXI4 master's progress watchdog fails the run when requests are
  open and none has completed (R with RLAST, or B) for 50,000 cycles.
* Its age limit fails the run when one accepted request (from its AR, or
  from its AW for a write) has been open for more than ``age_cycles``,
  100,000 cycles unless the test raises it. The master checks the oldest
  open request every 1,024 cycles, and every test prints the oldest age
  it saw (``axi: oldest open request``).
* Every test has a cycle budget for its whole run, start-up and final
  drain included, in ``test_budget`` of ``rga_top_tb``. It is about twice
  the test's measured length on the reduced build and 1,000,000 cycles
  for a test without a measured one. The shipped builds scale it by their
  frame count over 16 and never go past ``WATCHDOG_CYCLES`` (2,000,000).
  ``+CYCLE_BUDGET=<cycles>`` replaces it for one run.

Each prints the step that was running and, per AXI ID, the open
reads and writes with the age and address of the oldest, the time of the
last completion and of the last handshake, and the requests not yet
accepted. Tests that hold the block on purpose (``top_old_slab_read``,
``top_capacity_exhausted`` and ``top_flush_slab_full``) do so for 20,000
cycles, well under the progress limit.

We took the age limit from the worst read bounds of the specification.
The longest is four times the idle bound of a 4 KiB Deflate page under
load, 4 (L + 2256), which is 10,224 cycles at L = 300, the largest L of
any test. The longest hold a test makes on purpose is 20,000 cycles, and a
write may wait for a frame through such a hold. 100,000 cycles is ten
times the first and five times the second. Only
``top_deflate_reset_mid_traffic`` raises it, to 350,000 cycles, because
its 512 reads of eight Deflate pages after the reset queue on the
reduced build's single Deflate decoder at about 325 cycles a line. Its
oldest request reached 159,341 cycles there (``make
top-run-top_deflate_reset_mid_traffic``, seed 1).

Verilator 5.052 gives a ``fork ... join_none`` process its own copy of
the automatic variables it reads, so a flag that stops a forked loop must
be a module variable (``write_load_on``, ``hammer_on``).

The page model follows the Order on one page section of the Interface
chapter. A read is placed at its AR handshake, which the testbench sees.
A write is placed when its frame is reserved, which it does not see. We
only know that this happens after its AW and W handshakes and before its
B. So at each AR the model takes the page's writes in AW order and finds
the ones certainly placed before the read (B already seen) and the ones
that may be (AW and W both in before the AR cycle). The read may return
the line as it is after any prefix in between. For example, with writes
A and B to the line in flight, A acknowledged and B's W accepted two
cycles before the AR, the read may return the line after A or after A
and B, but not the line before A. Writes leave the log once their B is
in and no read of the page is open.

Every accepted request must get exactly one response, with the expected
RESP, in order per ID. At the end of each test the bench drains the block
(below), checks that the DDR5 models counted no read inside a declared
ECC region and that ``ERR_ECC_FETCH`` is zero (tests without faults), and
writes ``<test>.dump`` and one ``.trace`` file per subchannel for the
reference checker.

The bench drains with two flushes and an invalidate. A flush only
promises the map lines that were dirty when it started, and its own
commits dirty more, which is why it runs twice. ``+DRAIN=pressure``
drains by pressure instead, as the bench did before flush was built. It
writes zero pages into the last FRAMES + 2 pages of the capacity, which
pushes every other page out of the page buffer, and then reads one line
in each of 40 map lines per map-cache set at the top of the capacity,
which pushes every dirty map line out to its stripe. The scratch pages
stay dirty in their frames, but their stored entries are zero, so the
DRAM image is complete. Tests keep their own pages below the last 2560
pages (reduced build) so that both drains work. The map snoop sees each
entry only when its line is written back, so an ECC read of a slab whose
entry never left the cache is missed by the model counter. The reference checker adds a second count
from the traces, of reads of a live slab's ECC stripes after their last
write.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus
   * - ``top_write_read``
     - FRAMES + 8 pages of six content kinds, four lines of each read back
       while resident, every line after a drain
   * - ``top_partial_write``
     - 120 writes with no, all or random strobes over resident and
       evicted pages
   * - ``top_read_after_partial_write``
     - Partial write of line 0 of a stored page, then an idle read of line
       63 timed against its bound
   * - ``top_same_line_order``
     - Reads and writes of four lines of one page from four IDs, so AR and
       AW/W often meet in one cycle
   * - ``top_write_waits_frame``
     - Every frame made dirty while the stripe ports accept nothing, then a
       write and a read of a new page, then four frames' worth of pages,
       four lines of each read back before and after a drain
   * - ``top_evict_write_race``
     - A write to page P at 15 delays (0 to 3000 cycles) after the write
       that starts P's eviction
   * - ``top_old_slab_read``
     - A read of a stored page held in ``rga_chan`` (its stripe port
       accepts nothing) while the page is rewritten, evicted and other
       pages are stored
   * - ``top_zero_range_during_evict``
     - Zero-range over pages whose evictions are in flight
   * - ``top_evict_pressure``
     - 2 FRAMES + 8 pages written with reads of earlier pages between them,
       a partial write to each page, then reads before and after a drain
   * - ``top_map_thrash``
     - 20 pages one map set apart (more than the 16 ways), in two rounds,
       with L = 150 and 50 % stripe-port ready
   * - ``top_crc_stripe_boundary``
     - 64 pages of four equal quarters with random prefixes of 17p + 3
       bytes, counting CRC pushes and empty segments
   * - ``top_capacity_exhausted``
     - Slab areas of 300 stripes, random pages, capacity event and
       ``irq``, then the limits raised
   * - ``top_fill_starvation``
     - Reads with 16 outstanding while partial writes force fills
   * - ``top_commands``
     - Refused ``CMD`` writes, then flush and invalidate under traffic
   * - ``top_csr``
     - Identification, ``SLAB_BASE``, statistics and free stripes after
       init, refused accesses
   * - ``top_axi_errors``
     - Malformed, out-of-range and exclusive requests, W before AW
   * - ``top_backpressure``
     - 500 link requests with 40 % VALID and READY on all five channels, W
       first half the time, 40 % stripe-port ready and 16 cycles of jitter
   * - ``top_idle_latency``
     - Every line of one LZ4-1K and one LZ4-4K page at L = 40 and L = 120,
       printed beside L+72 and L+168
   * - ``top_loaded_latency``
     - 16 reads outstanding over 32 stored pages and writes at half the
       host bandwidth, at L = 40 and L = 120, worst and mean read per mode
       against four times its idle bound (below)
   * - ``top_flush_invalidate_idle``
     - FRAMES pages written, two flushes and an invalidate, then the
       registers, the statistics and one probing read per page
   * - ``top_flush_under_traffic``
     - FRAMES / 2 pages written, then two flushes and an invalidate under
       3000 link requests to other pages
   * - ``top_flush_write_mid``
     - A flush with a partial write to every frame's page and one line
       rewritten every 8 cycles until it ends
   * - ``top_flush_evict_fill``
     - Partial writes to 8 stored pages and 2 FRAMES new pages, flush 300
       cycles later
   * - ``top_zero_range_during_flush``
     - Zero-range written right after flush, and flush right after
       zero-range, over 2 FRAMES dirty pages
   * - ``top_flush_slab_full``
     - Slab areas of 300 stripes, 2 FRAMES random pages, a flush that
       must complete with ``CAPACITY_LOW`` raised, then the limits raised
       and a second flush
   * - ``top_flush_poison``
     - Two devices flipped in every data stripe of a stored page, read
       while a flush of FRAMES dirty pages runs, then a second flush that
       must write the page's entry poisoned
   * - ``top_poison_during_flush``
     - Two LZ4 pages with two devices flipped in every data stripe while a
       flush of FRAMES dirty frames runs. One read of page A is issued with
       the ``CMD`` write and must fail before the flush ends, one of page B
       once the flush writes its first map-table stripe, then every line of
       both. Every read must return SLVERR, ``ERR_POISONED`` must rise by
       exactly 2, the flush must complete, and a second flush must write
       both entries poisoned.
   * - ``top_init_half_write``
     - Init with one write whose AW is in and whose W is held for 200
       cycles, then the other way round (``+INIT_W_FIRST`` swaps the
       order, because a hung init ends the run). Init must finish within
       20,000 cycles of its ``CMD`` write with ``INIT_DONE`` raised, the
       write must get its B before that, and the page must read zero
       afterwards.
   * - ``top_read_tag_reuse``
     - Reads of four resident pages on IDs 0 to 3 with at most six open,
       so read tags come back within a few cycles, beside map-cache misses
       over 600 map lines at L = 300 with half the stripe commands refused,
       and 2 FRAMES pages of writes. Four rounds of flush, invalidate,
       zero-range of the two resident zero pages and invalidate run under
       these reads. The resident pages are written whole before each
       invalidate, which then drops their map lines while their frames
       stay, so hits complete before their map resolutions. At least a
       quarter of the resident reads must finish in under L cycles, which
       only a page-buffer hit can.
   * - ``top_reset_mid_command``
     - Reset 0 to 40 cycles after flush, zero-range and invalidate start,
       with link traffic in flight
   * - ``top_command_first_cycle``
     - ``CMD`` in the first cycle after reset and before the first init
   * - ``top_deflate_idle_latency``
     - Deflate-1K and Deflate-4K pages (``MU_BLK`` 0xFFFF or 0, ``PHI``
       0xFF, ``MU_HUFF`` 0xFFFF), every line at L = 40 and L = 120
   * - ``top_deflate_loaded``
     - As ``top_loaded_latency`` over 32 Deflate-1K pages
   * - ``top_deflate_traffic``
     - FRAMES + 16 Deflate pages through evictions under pressure, partial
       writes and their fills, 200 link requests with backpressure on every
       channel and stripe port, and zero-range during evictions, with the
       statistics checked against the map table after each drain
   * - ``top_fault_device_sweep``
     - Each device failed in every subchannel, without and with
       ``ERASED_DEVICE``, over five content kinds
   * - ``top_fault_latency``
     - One failed device, extra latency against L + 48
   * - ``top_fault_misnamed_device``
     - A transient error on device 1 and a failed device 6 in one job
   * - ``top_fault_under_load``
     - A failed device while 256 reads are in flight
   * - ``top_two_device_fault``
     - Two devices flipped in every data stripe of a page, every line must
       be correct or SLVERR
   * - ``top_poisoned_page_write``
     - Whole-line and partial writes to a poisoned page, eviction, read of
       every line, then a second round through the page's line-poison mask
   * - ``top_poison_raw_page``
     - An uncorrectable first segment of a raw page, then a transient fault
       on its line-poison mask
   * - ``top_map_stripe_fault``
     - A correctable, then an uncorrectable map-table stripe
   * - ``top_scrub``
     - Stored data and check bytes corrupted in the array, repaired by one
       patrol under traffic
   * - ``top_fault_campaign``
     - Rounds of six fresh pages under one mode setting, one sticky fault
       per stored page (single device, named device, soft errors or two
       devices) and every line read (``+CAMPAIGN_ROUNDS``, default 10)
   * - ``top_fault_every_mode``
     - A page stored raw, LZ4-1K, LZ4-4K, Deflate-1K and Deflate-4K, each
       read line by line clean and then under four placements of one
       failed device, first not named and then named in
       ``ERASED_DEVICE``. Three placements flip the device on the stripe
       holding the first, a middle or the last stored byte of a chunk
       (chunk 1 of a four-chunk page) and on every ECC stripe of the slab,
       and the fourth fails the device on the whole subchannel. Every read
       must be OKAY with the model's data and within L + 48 of its clean
       time. ``ERR_CRC`` must move, ``ERR_ECC_FETCH`` by as much,
       ``ERR_CORRECTED`` too, ``ERR_UNCORRECTABLE`` and ``ERR_POISONED``
       not at all, and every correction in the log must name the failed
       device and its subchannel.
   * - ``top_loaded_mixed``
     - 16 reads outstanding over twelve pages of every mode stored
       together, with writes offered at half the host bandwidth to random
       lines of 24 stored pages and to whole pages, at L = 40 and
       L = 120 (below)
   * - ``top_fault_deflate4k``
     - Device 4 flipped in the data stripe holding the middle stored byte
       of a Deflate-4K page, lines 35 and 60 read clean and then faulted,
       named in ``ERASED_DEVICE`` and then not, extra time against L + 48
   * - ``top_fault_log_device``
     - Device 1 flipped in every stripe of a raw page's slab, lines 22 and
       40 read, and the correction's log entry must name device 1
   * - ``top_loaded_crowded``
     - 16 reads outstanding, 8 over one or two LZ4-4K pages of 34 or more
       data stripes on one subchannel and 8 over LZ4-1K and raw pages of
       the others and a zero page, with whole-line writes offered at half
       the host bandwidth, at L = 40 and L = 120 (``+CROWD_CYCLES``,
       default 3000, sets the measured cycles). Late reads are printed
       with the crowded reads open at their AR and those reads' data
       stripes.
   * - ``top_loaded_crowded_drawn``
     - The same, but every new read's page is drawn at random, a crowded
       one in 8 draws of 16
   * - ``top_fault_lz4k_tail``
     - Each device failed in every stripe of a large LZ4-4K slab, not
       named and then named, lines 63, 62, 58, 50 and 41 read clean and
       faulted, extra time against L + 48 (``+FAULT_DEVICES`` limits the
       sweep)
   * - ``top_fault_deflate4k_slab``
     - Each device failed in every stripe of a Deflate-4K slab, not named,
       lines 0, 1 and 63 read clean and faulted, extra time against L + 48
   * - ``top_deflate_single_symbol``
     - Deflate pages of one repeated byte and of a de Bruijn sequence with
       no repeated 3-byte string (fails until the Deflate encoder exists)
   * - ``top_zero_range_evict_race``
     - ``FREE_FRAME_LOW`` at FRAMES - 1, so a page's dirty frame is alone
       and first in eviction order, and a whole-line write to a new page
       that makes the page's victim offer pending, swept from 24 cycles
       before to 40 cycles after the ``CMD`` write of a zero-range of the
       page (``+ZERO_EVICT_FIRST``, ``+ZERO_EVICT_LAST``). Pages never
       stored get four whole lines, stored pages four partial writes and a
       read of line 40 before the command. After each trial a later write,
       then reads through the frame and, after a flush and an invalidate,
       from DRAM.
   * - ``top_poison_raw_convert``
     - A random raw page with ``SEG_LOG2`` 0, 1 and 2, two of devices 0 to
       7 flipped on every read of data stripe 4m, one failing read and idle
       with the fault in place, then every line without it (see the Test
       plan chapter for the checks)
   * - ``top_free_stripes``
     - ``FREE_STRIPES`` of every subchannel after a reset, after
       ``SLAB_LIMIT`` writes before init, after two inits with limits of 0,
       ``SLAB_BASE`` / 2, ``SLAB_BASE`` + 30 and ``SLAB_BASE``, and after
       each raise
   * - ``top_reset_alone``
     - Reset with nothing in flight, register values in the first cycle
       after it, ``STATUS.READY`` within 8192 cycles
   * - ``top_reset_first_cycle``
     - AR, AW and W presented during reset and in the first cycle after
       it, and an APB read in that cycle
   * - ``top_reset_mid_traffic``
     - The same, with link traffic in flight

``make test-top`` builds the bench with ``rtl/top/top_lint.f`` and
``+define+RGA_BUILD_REDUCED``, runs the CI set two tests at a time on
seed 1 and then runs the checker on each dump, with ``--error-free``
except for the fault and scrub tests. ``make test-top-all`` does the same
for every test. Logs and one result line per test stay in ``build/top``.
``make test-top-small`` and ``make test-top-large`` run the CI set on the
shipped builds at 4096 pages (``TOP_SHIPPED_ARGS``), in ``build/top_small``
and ``build/top_large``.
``TOP_RTL_LIST``, ``TOP_SEED`` and ``TOP_JOBS`` override the file list,
the seed and the parallelism. Fault tests mark the pages they may
poison, together with the rest of their map-table group, so the checker
verifies their storage but not their content. A test that knows which
lines of a page answer SLVERR marks them in the page model instead, and
the dump then expects exactly those lines poisoned and the rest with the
model's data, which checks a raw page's stored line-poison mask. Mode
records cannot be written yet, because no port or register shows an eviction's candidate
sizes, so the top-level run checks storage and data but not the mode
rule.

``make test-top-campaign`` builds the bench on ``CAMPAIGN_BUILD`` (Small
by default, in ``build/top_small``) and runs ``top_fault_campaign`` once
per seed of ``CAMPAIGN_SEEDS`` (1 to 4), each within the cycle watchdog.
Every run gets the usual checker on its dump, and then
``dv/ref/rga_campaign.py`` judges the trials of all runs together and
prints one row of figures per mode and fault kind. The bench writes the
campaign log (``<run>.campaign``) from the snooped map entry and from the
DDR5 models' arrays, before the faults are applied.

.. list-table:: Campaign log records
   :header-rows: 1
   :widths: 50 50

   * - Record
     - Meaning
   * - ``T <trial> <kind> <page> <mode> <seg_log2> <sub> <start> <class>
       <len0> <len1> <len2> <len3> <erased>``
     - One trial, with the page's map entry and the device written to
       ``ERASED_DEVICE`` (-1 for none). Kinds are ``single``, ``named``,
       ``soft`` and ``double``.
   * - ``S <index> <clean> <mask>``
     - Slab stripe ``index`` as stored and the mask XORed into every read
       of it, 160 hex digits each
   * - ``R <line> <OKAY|SLVERR> <correct>``
     - Each line's response, and 1 when OKAY data matched the page model
   * - ``E <crc> <corrected> <uncorrectable>``
     - How far ``ERR_CRC``, ``ERR_CORRECTED`` and ``ERR_UNCORRECTABLE``
       moved during the trial

All numbers are decimal. Any record the judge cannot parse, a trial
without 64 reads or counters, and a slab whose class differs from the
stripe-count formula fail the campaign.

Every latency test prints one ``figure:`` line per case with the worst
and mean read, the number of reads, the target and whether it was met,
in the form ``figure: loaded LZ4-1K L=40: worst <n>, mean <n> over <n>
reads, target 448, met``. These are the lines to quote.

The loaded tests keep 16 reads outstanding over 32 stored pages, with
random lines, until 2000 reads have returned (``+LOADED_READS`` changes
the count). The write load writes whole pages from a pool of 4 FRAMES
pages apart from the read pages, offering one line every other cycle on
average, which is half the host bandwidth. It keeps at most 64 writes
waiting for AW, so AWVALID stays high when the block back-pressures. The
load starts before the reads and runs until the last measured read has
returned. Before the first read it must have started FRAMES + 8 pages and
brought ``FREE_FRAMES`` down to ``FREE_FRAME_LOW``, so evictions run for
the whole measurement. ``DRAM_LATENCY`` is set to L with the DDR5 model.
The test also prints the rate at which writes were accepted while reads
were measured. On Small, whose two compressors evict at a quarter of the
host bandwidth, that rate is expected to be below the offered 0.5.

The idle latency test writes six candidate pages, drains, and takes the
first page stored as LZ4-1K and the first stored as LZ4-4K (from the
snooped map entries). For each value of L it reads line 1 of the page to
bring its map line into the cache, then reads every line alone with
RREADY held high, and counts the cycles from the AR handshake to the R
handshake. Each timed read must read at least one slab stripe (so the
page has no frame) and no map-table stripe (so the entry was cached).

Results
-------

On the Small build at 4096 pages (``make test-top-small``, seed 1,
testbench at ``-O1`` with flush drains and every checker bound, the
formal set's order, ECC-fetch and read-grant checkers included) all
eleven tests of the CI set pass, in a clean-checkout run of ``.ci/run``.
``top_idle_latency`` measures at most L + 66 (LZ4-1K, 106 cycles against
112 at L = 40) and L + 162 (LZ4-4K, 202 against 208) at L = 40 and 120,
with no ECC stripe read and ``ERR_ECC_FETCH`` at 0. Before that run the
bench took the end of the map table from the whole capacity, so every
timed read counted as a map-table read and slab writes were snooped as
map-table writes, which declared ECC regions at random to the DDR5
models. It now uses the configured ``SLAB_BASE``. The Large build's set
has not been run with the current testbench. Earlier, at ``-O0``,
``top_reset_alone`` passed on the Large build.

With the watchdogs above, every test of ``make test-top-all`` was run alone
on the reduced build (``make top-run-<test>``, seed 1). None ended on the
wall-clock limit. The lengths are the whole run in cycles, as the test's
last line prints them, and set the budgets of ``test_budget``.
``top_deflate_loaded`` read at about one line per 325 cycles on the single
Deflate decoder and reached its budget in its second value of L.

.. list-table:: Reduced build, seed 1
   :header-rows: 1
   :widths: 40 35 25

   * - Test
     - Result
     - Cycles
   * - ``top_read_after_partial_write``
     - pass
     - 7,220
   * - ``top_reset_alone``
     - pass
     - 3,784
   * - ``top_reset_first_cycle``
     - pass
     - 3,784
   * - ``top_reset_mid_traffic``
     - pass
     - 5,454
   * - ``top_axi_errors``
     - pass
     - 7,935
   * - ``top_write_read``
     - pass
     - 50,921
   * - ``top_partial_write``
     - pass
     - 77,556
   * - ``top_evict_pressure``
     - pass
     - 59,058
   * - ``top_idle_latency``
     - pass
     - 48,818
   * - ``top_map_thrash``
     - pass
     - 76,135
   * - ``top_backpressure``
     - pass
     - 101,249
   * - ``top_same_line_order``
     - pass
     - 20,394
   * - ``top_write_waits_frame``
     - pass
     - 56,532
   * - ``top_evict_write_race``
     - pass
     - 200,329
   * - ``top_old_slab_read``
     - pass
     - 57,563
   * - ``top_crc_stripe_boundary``
     - pass
     - 244,242
   * - ``top_fill_starvation``
     - pass
     - 310,597
   * - ``top_commands``
     - pass
     - 382,407
   * - ``top_csr``
     - pass
     - 2,884
   * - ``top_flush_invalidate_idle``
     - pass
     - 39,605
   * - ``top_flush_under_traffic``
     - pass
     - 630,595
   * - ``top_flush_write_mid``
     - pass
     - 48,592
   * - ``top_flush_evict_fill``
     - pass
     - 95,607
   * - ``top_zero_range_during_flush``
     - pass
     - 76,208
   * - ``top_flush_slab_full``
     - pass
     - 60,920
   * - ``top_reset_mid_command``
     - pass
     - 8,111
   * - ``top_command_first_cycle``
     - pass
     - 12,288
   * - ``top_deflate_single_symbol``
     - pass
     - 56,585
   * - ``top_deflate_idle_latency``
     - pass
     - 125,768
   * - ``top_deflate_traffic``
     - pass
     - 457,560
   * - ``top_deflate_reset_mid_traffic``
     - pass
     - 381,194
   * - ``top_deflate_loaded``
     - fail: Deflate-1K read of 5,580 cycles at L = 40 against 3,040, then
       the budget
     - 1,000,000
   * - ``top_two_device_fault``
     - pass
     - 27,339
   * - ``top_fault_misnamed_device``
     - pass
     - 13,848
   * - ``top_fault_under_load``
     - pass
     - 349,924
   * - ``top_map_stripe_fault``
     - pass
     - 7,816
   * - ``top_poison_raw_page``
     - pass
     - 5,959
   * - ``top_loaded_latency``
     - fail: LZ4-4K and LZ4-1K bounds missed
     - 193,940
   * - ``top_flush_poison``
     - pass
     - 39,744
   * - ``top_poisoned_page_write``
     - pass
     - 30,182
   * - ``top_fault_latency``
     - fail: fault over L + 48 (99 cycles added against 88)
     - 4,635
   * - ``top_scrub``
     - fail: scrub corrected nothing
     - 431,568
   * - ``top_fault_device_sweep``
     - fail: cycle budget used up with reads still completing
     - 1,000,000
   * - ``top_zero_range_during_evict``
     - pass
     - 62,738
   * - ``top_capacity_exhausted``
     - pass
     - 54,986

The rows above from ``top_flush_poison`` on, and the runs below, are from
the tree with raw and Deflate correction, the shared RS decoder, the
line-poison masks and read completion at resolution, on the reduced build
at seed 1 (``make top-run-<test>``). ``top_fault_device_sweep`` there is
the figure of its last run before the tree was final. The other rows are
older.

``top_fault_every_mode`` reads 512 lines of each mode, 64 per placement
of the fault, and the worst extra time is taken over every read of the
mode. Every read returned its data with OKAY, and no log entry named
another device or subchannel than the one faulted. It fails only on the
L + 48 bound, in 34 of its cases (913,232 cycles).

.. list-table:: ``top_fault_every_mode``, reduced build, seed 1, L = 40
   :header-rows: 1
   :widths: 30 15 30 25

   * - Mode
     - SLVERR
     - Worst extra over the clean read
     - Bound (L + 48)
   * - raw
     - 0
     - 120
     - 88
   * - LZ4-1K
     - 0
     - 146
     - 88
   * - LZ4-4K
     - 0
     - 135
     - 88
   * - Deflate-1K
     - 0
     - 149
     - 88
   * - Deflate-4K
     - 0
     - 641
     - 88

* ``top_read_tag_reuse`` passes in 47,828 cycles, with no checker fired.
  It did not reach the read-tag lifetime fault before its fix either, so
  that fault is covered by ``top_zero_range_during_evict`` and
  ``top_capacity_exhausted`` (both stopped on ``read_reader_free_a``
  before it and pass now), by the host testbench's late resolutions and
  by ``free_after_resolve_a``.
* ``top_init_half_write`` passes on both orders. The idle init takes 577
  cycles, and with one half of a write in, init is done 777 cycles after
  the ``CMD`` write, after the write's B.
* ``top_poison_during_flush`` passes in 49,787 cycles, with
  ``ERR_POISONED`` up by 2 for the two poisoned pages.
* ``top_poison_race``, ``top_held_read_other_pages`` and
  ``top_write_waits_frame`` pass (21,148, 21,620 and 56,374 cycles).

The six tests added with the loaded-read, fault-log, zero-range, poison
conversion and ``FREE_STRIPES`` fixes were run on the Small build at 4096
pages, seed 1 (``make top-run-<test> TOP_BUILD=SMALL
TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096``), on the tree that
holds all of those fixes. Each of them failed on the tree before its fix.

* ``top_fault_deflate4k`` passes. The faulted reads of lines 35 and 60
  add 17 and 14 cycles to their clean reads (1,102 and 1,494 cycles),
  with device 4 named in ``ERASED_DEVICE`` or not, against L + 48 = 88.
* ``top_fault_log_device`` passes. The correction entry names device 1
  for lines 22 and 40, with ``ERR_CORRECTED`` up by 4 for each.
* ``top_free_stripes``, ``top_poison_raw_convert`` and
  ``top_zero_range_evict_race`` pass.

The fault and poison tests below were run again the same way on the tree
with the early resend, the separate check-byte request and
``ERASED_DEVICE`` on the memory side.

.. list-table:: Fault tests, Small build, 4096 pages, seed 1, L = 40
   :header-rows: 1
   :widths: 32 18 50

   * - Test
     - Result
     - Figures
   * - ``top_fault_every_mode``
     - fail: L + 48 in 28 cases
     - 0 SLVERR in 2,560 faulted reads. Worst extra over the clean read:
       raw 120, LZ4-1K 131, LZ4-4K 110, Deflate-1K 142, Deflate-4K 120
   * - ``top_fault_latency``
     - fail: L + 48
     - LZ4-1K line 20, 84 cycles clean and 176 faulted (92 added)
   * - ``top_fault_deflate4k``
     - pass
     - 17 and 14 cycles added to lines 35 and 60, named or not
   * - ``top_two_device_fault``
     - pass
     - 64 of 64 reads SLVERR
   * - ``top_fault_misnamed_device``, ``top_poison_raw_page``,
       ``top_poison_raw_convert``
     - pass
     -
The tree with the LZ4 slot queues, the dispatcher's backlog rule and
the early resend was run on both shipped builds at 4096 pages, seed 1
(``make top-run-<test>`` with ``TOP_BUILD=SMALL
TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096``, and likewise with
``TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large``).

* ``top_loaded_latency``, ``top_loaded_mixed``, ``top_idle_latency``
  and the CI set pass on both builds.
* ``top_loaded_crowded_drawn`` fails on both builds on its LZ4-4K reads, and
  ``top_fault_lz4k_tail`` and ``top_fault_deflate4k_slab`` on every
  faulted read, with every read returning the model's data. The
  known-issues list gives the figures. A failing run stops before the
  mode records are written, so ``dv/ref/rga_check.py`` was run by hand on
  the first runs' dumps without ``--require-modes``, and it passed.

The three crowded tests were run on both shipped builds at seeds 1 to 3
with 128 host ring slots, the merge that gives fills their turn and a
208-stripe park buffer (``make top-run-top_loaded_crowded`` and
``make top-run-top_loaded_crowded_drawn`` with ``TOP_ARGS=+PAGES=4096``,
``make top-run-top_loaded_one_subchannel`` with ``TOP_ARGS=+PAGES=256``,
each with ``TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small`` and
``TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large``). The table gives the
worst LZ4-4K read of the three seeds and the range of their means. With 8
reads held on the crowded pages every worst LZ4-4K read found the other 7
open at its AR. In the drawn test 12 to 15 reads of the crowded pages were
open at the AR of each late read, with 546 to 588 data stripes, and the
crowded subchannel's read-side integrity passes at most 0.78 stripes a
cycle of 40-stripe jobs (known-issues list). Every LZ4-1K, raw and zero
read met its bound in all three tests. Before the ring, merge and park
changes, ``top_loaded_one_subchannel`` failed on the Small build at
seeds 2 and 3 (983 and 890 cycles at L = 40, 1,281 at L = 120).

.. list-table:: Crowded LZ4-4K reads, worst and mean of seeds 1 to 3 (cycles)
   :header-rows: 1
   :widths: 34 11 22 22

   * - Test
     - Build
     - L = 40 (bound 832)
     - L = 120 (bound 1,152)
   * - ``top_loaded_crowded``
     - Small
     - 694, 449 to 485
     - 757, 541 to 558
   * - ``top_loaded_crowded``
     - Large
     - 532, 394 to 397
     - 576, 401 to 416
   * - ``top_loaded_one_subchannel``
     - Small
     - 827, 574 to 601
     - 862, 630 to 646
   * - ``top_loaded_one_subchannel``
     - Large
     - 615, 468 to 478
     - 674, 478 to 485
   * - ``top_loaded_crowded_drawn``
     - Small
     - 1,054 (missed), 663 to 683
     - 921, 630 to 662
   * - ``top_loaded_crowded_drawn``
     - Large
     - 874 (missed), 654 to 677
     - 886, 610 to 638

With the age limit back, every test of ``make test-top-all`` was run on
the reduced build at seed 1 (``make top-run-<test>``, two at a time),
before the fixes above were merged. None stopped on the age limit. The
three tests of the table below that are new failed then, and the other
failures are the ones listed above, with ``top_loaded_latency``
missing its LZ4 bounds (known-issues list). ``top_commands`` first ran past the 1,800 s
wall-clock limit on a machine at load 20 and passed in 396,230 cycles
when run again. Every test not in the table passed with no request open
for more than 20,000 cycles. On the Small build at 4096 pages
(``TOP_BUILD=SMALL``, seed 1, the targets of ``make test-top-small`` run
two at a time) every test of the CI set passes with the age limit, the
oldest request reaching 32,430 cycles in ``top_evict_pressure``, and the
three new tests fail as on the reduced build.

.. list-table:: Age limit, reduced build, seed 1
   :header-rows: 1
   :widths: 40 35 25

   * - Test
     - Result
     - Oldest request (cycles)
   * - ``top_deflate_reset_mid_traffic``
     - pass, with its limit at 350,000
     - 159,341
   * - ``top_deflate_traffic``
     - pass
     - 85,033
   * - ``top_deflate_single_symbol``
     - pass
     - 42,691
   * - ``top_flush_under_traffic``
     - pass
     - 33,394
   * - ``top_commands``
     - pass
     - 31,640
   * - ``top_fault_under_load``
     - pass
     - 29,785
   * - ``top_backpressure``
     - pass
     - 28,691
   * - ``top_fill_starvation``
     - pass
     - 26,953
   * - ``top_evict_pressure``
     - pass
     - 24,845
   * - ``top_flush_slab_full``
     - pass
     - 23,277
   * - ``top_two_device_fault``
     - pass
     - 22,362
   * - ``top_poisoned_page_write``
     - pass
     - 21,336
   * - ``top_zero_range_evict_race``
     - fail: ``a_evict_not_dropped`` at offset -2 (page never stored)
     - not reached
   * - ``top_poison_raw_convert``
     - fail: ``ERR_POISONED`` 0 and no line poisoned, on every page
     - 568
   * - ``top_free_stripes``
     - fail: 12 wrong ``FREE_STRIPES`` reads
     - 6,808
   * - ``top_deflate_loaded``
     - fail: bound, then cycle budget
     - not reached
   * - ``top_fault_device_sweep``
     - fail: cycle budget
     - not reached
   * - ``top_fault_every_mode``
     - fail: L + 48 in 34 cases
     - 1,386
   * - ``top_loaded_latency``
     - fail: LZ4 bounds
     - 1,422
   * - ``top_fault_latency``
     - fail: L + 48
     - 35
   * - ``top_scrub``
     - fail: scrub corrected nothing
     - 8,733

The CI set passed on the reduced build with the earlier testbench at
``-O0``, including ``top_backpressure`` and ``top_axi_errors`` with every
checker bound, with idle figures of L + 65 (LZ4-1K) and L + 161 (LZ4-4K)
at worst. The corrected loaded-latency test, the command tests and the
Deflate latency tests have not been run yet.

No shipped-build latency figure is recorded yet. The figures below are
from the reduced build and the earlier testbench.

The CI set was run on seed 1 against ``rga_top`` as first assembled
(reduced build, LZ4 path only). Every test passed, and the reference
checker accepted every dump with no ECC stripe read. Two jobs took 318
seconds on a machine shared with other builds (load between 12 and 20 on
8 cores). The simulations used 284 CPU seconds at about 2,200 cycles per
second and the checker about 3 seconds per test, so the set needs about
two and a half minutes on two free cores. The build takes 10 to 15
minutes on such a machine, most of it in the C++ compiler on the
testbench's test sequence. An earlier run through ``make test-top``
itself, with larger ``top_partial_write`` and ``top_backpressure``, also
passed.

.. list-table:: CI set, seed 1
   :header-rows: 1
   :widths: 40 15 20 25

   * - Test
     - Result
     - Cycles
     - CPU seconds
   * - ``top_write_read``
     - pass
     - 85,878
     - 37
   * - ``top_partial_write``
     - pass
     - 135,868
     - 57
   * - ``top_read_after_partial_write``
     - pass
     - 25,316
     - 11
   * - ``top_evict_pressure``
     - pass
     - 79,748
     - 35
   * - ``top_map_thrash``
     - pass
     - 96,892
     - 42
   * - ``top_backpressure``
     - pass
     - 122,010
     - 54
   * - ``top_axi_errors``
     - pass
     - 13,278
     - 6
   * - ``top_reset_alone``
     - pass
     - 9,904
     - 4
   * - ``top_reset_mid_traffic``
     - pass
     - 11,574
     - 5
   * - ``top_reset_first_cycle``
     - pass
     - 9,904
     - 4
   * - ``top_idle_latency``
     - pass
     - 66,846
     - 29

Idle reads take L + 35 + 2j cycles for line j of an LZ4-4K page and
L + 34 + 2k to L + 36 + 2k for line k of its 1 KB chunk on an LZ4-1K page,
the same at both values of L. ``STATUS.READY`` rose 63 cycles after
reset.

.. list-table:: Idle read latency (``top_idle_latency``)
   :header-rows: 1
   :widths: 30 25 25 20

   * - Case
     - Measured, all 64 lines
     - Target
     - Margin
   * - LZ4-1K, L = 40
     - 74 to 106 cycles
     - 112 (L + 72)
     - 6
   * - LZ4-4K, L = 40
     - 75 to 201 cycles
     - 208 (L + 168)
     - 7
   * - LZ4-1K, L = 120
     - 154 to 186 cycles
     - 192 (L + 72)
     - 6
   * - LZ4-4K, L = 120
     - 155 to 281 cycles
     - 288 (L + 168)
     - 7
   * - LZ4-1K line 63 after a partial write of line 0, L = 40
     - 105 cycles
     - 112
     - 7

The other tests were run on seed 1, two at a time, each stopped after 400
seconds. Four that ran out of time or failed were run again without a
limit on a later build: ``top_loaded_latency``, ``top_fill_starvation``,
``top_same_line_order`` (after the page-model fix) and
``top_write_waits_frame`` (with its read-back cut to four lines a page).
Tests that need features not built yet fail as expected. Two fault tests
pass only because their checks are weak without fault recovery
(``top_two_device_fault`` asks for at least one SLVERR,
``top_poison_raw_page`` for clean lines 16 to 63).

.. list-table:: Other tests, seed 1
   :header-rows: 1
   :widths: 34 66

   * - Result
     - Tests
   * - pass
     - ``top_same_line_order``, ``top_write_waits_frame``,
       ``top_old_slab_read``, ``top_zero_range_during_evict``,
       ``top_evict_write_race``, ``top_capacity_exhausted``,
       ``top_crc_stripe_boundary``, ``top_fill_starvation``, ``top_csr``,
       ``top_two_device_fault``, ``top_poison_raw_page``
   * - fail, feature not built
     - ``top_fault_device_sweep``, ``top_fault_latency``,
       ``top_fault_misnamed_device``, ``top_fault_under_load``,
       ``top_poisoned_page_write``, ``top_map_stripe_fault`` (fault
       recovery: a failing CRC gives SLVERR), ``top_scrub`` (scrub),
       ``top_deflate_single_symbol`` (Deflate)
   * - fail, target missed
     - ``top_loaded_latency``: worst read 1,373 cycles for LZ4-1K (bound
       448) and LZ4-4K (bound 832), and 1,072 for raw, with correct data.
       This is the reduced build with two LZ4 decoders and one compressor.
       The raw bound of L + 72 is the testbench's own, as the
       specification gives none.
   * - no verdict within 400 seconds
     - ``top_commands`` (flush and invalidate)

``top_same_line_order`` first failed because the page model offered a
read only the values before and after all the writes that may be placed
ahead of it, not those in between. The model was fixed and the test
passes. In ``top_fill_starvation`` the slowest partial write took 28,148
cycles from AW to B under full read load.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``test-ddr5``)
     - Measured
     - Target
   * - Idle read latency at L = 30 and L = 75
     - 30 and 75 cycles
     - exactly L
   * - Read-only response rate
     - 0.889 beats per cycle
     - at most 8/9 (0.889)
   * - Mixed read and write bus rate
     - 0.886 beats per cycle
     - at most 8/9
   * - Reads returned out of order in 3000 random commands
     - 432 and 211
     - more than 0

``test-ddr5`` also writes a dump and reads it back with the Python
reader, so the byte order of the SystemVerilog and Python sides agree.

``test-ref`` accepts a store of pages in all six modes, with n = 1, 2 and
4, a raw page with a line-poison mask, a poisoned compressed page and a
chunk whose CRCs push it into one more codeword. It rejects each of 18
corruptions, from a flipped data byte to a Deflate chunk with fixed
codes and a slab area that loses a stripe. Over the page corpus in
``dv/tests/cases/corpus`` it also measures our Python shaping encoder.
In the worst case line j leaves the model decoder (C(64j + 63) plus the
10 pipeline cycles) after 2(j + 1) + 15 cycles, one inside the budget of
2(j + 1) + 16. The same streams total 1.555 times the lz4 library's
output, against 0.931 without shaping. This is our simple greedy
encoder, not ``rga_lzc``, but it shows that the shaping rule as written
leaves little room for the 1.15 compression target.

Continuous integration
----------------------

``.ci/run`` installs the packages it needs, checks that the build disk
has at least 8 GB free, then runs four steps, and a failure in any of
them fails the run:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - What it runs
   * - ``make lint elab``
     - One make for both, so that the single-threaded slang and Yosys
       runs overlap with the Verilator lint. Lint covers ``rga_top`` on
       the Large and Small builds and the tops ``rga_top`` does not
       contain. Elab covers ``rga_top`` on the Small build
       (``ELAB_BUILD``) and the same extra tops.
   * - ``make test``
     - Every registered unit test target and the top-level CI set on the
       Small build at 4096 pages (``test-top-small``), through
       ``dv/run_tests.py``, the top-level build first because it takes
       longest
   * - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv`` on its own copy of the tree,
       against its test

The Small build is the whole design, so its elaboration finds the same
kinds of fault as the Large one, at 400 CPU seconds and 4.3 GB against
about 836 and 5 GB. ``make elab ELAB_BUILD=LARGE`` elaborates the Large
build. The Large build's CI set (``make test-top-large``) and the
reduced build's (``make test-top``) run outside CI. At ``-O0`` the Large
build's testbench took about 24 minutes to build against 16 for the
Small one, and the Small build's set alone takes about a third of the CI
time on two cores (below).

Unit testbenches whose runs take a few seconds are compiled with
``-CFLAGS -O0`` (``VERILATOR_UNIT_FLAGS``), because the slower simulation
costs less than the optimizer would. That now includes the memory-side
cluster (``test-memory``, 487 CPU seconds at ``-O0`` against 821 at
``-O1``). The units with longer runs keep ``-O1``. ``test-lzd`` at
``-O0`` had used 596 CPU seconds, against 314 for the whole target at
``-O1``, when its run was stopped.

The top-level testbench builds at ``-O1`` (``TOP_VERILATOR_FLAGS``). Its
tests used to compile into one coroutine of about 190,000 lines of C++,
because Verilator inlines every timed task at every call site, and that
file alone took longer to compile than the whole CI set took to run. The
step process, the request class and the non-inlined pure functions
(Top-level testbench above) bring the testbench to about a third of
that. The figures below are for the testbench alone, built against an
``rga_top`` with the same ports and every output tied off, so that they
do not include the design.

.. list-table:: Testbench C++ (reduced configuration, ``-CFLAGS -O0``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Testbench
     - Lines of C++
     - CPU seconds
     - Peak memory
   * - Every timed helper inlined
     - 209,594
     - 271
     - 2.0 GB
   * - Step process and request class
     - 63,442
     - 69
     - 0.64 GB

All Verilator builds go through ccache with the tree as its base
directory. The Verilator runtime (``verilated.cpp`` and its timing and
thread files) is then compiled once per run and per optimization level
instead of once per build, and a mutant copy rebuilds only the C++ files
that its changed line touches.

Where the time goes
^^^^^^^^^^^^^^^^^^^

Each target was run alone with ``JOBS=2`` under ``/usr/bin/time`` on the
shared 8-core machine, with a load average of 20 to 30 from other builds,
and with an empty ccache. Wall-clock time meant little under that load,
so the table gives user plus system CPU seconds, which are noisy by about
a third between repeated builds. Rows marked as measured again are from
the current tree. The others were measured on an earlier tree whose
recipe for that target was the same, and the unit figures include a
share of the Verilator runtime that ccache now compiles once.

.. list-table:: CPU seconds per CI target (user plus system)
   :header-rows: 1
   :widths: 50 25 25

   * - Target
     - CPU seconds
     - Note
   * - ``lint-format``
     - 6
     -
   * - ``lint-SMALL-rga_top``
     - 371
     -
   * - ``lint-LARGE-rga_top``
     - 634
     -
   * - ``lint-*-rga_integ_rsdec`` (both builds)
     - 36
     -
   * - ``lint-*-rga_enc_code``, ``lint-*-rga_integ_fix`` (both builds)
     - 1 and 37
     - measured again
   * - ``elab-top-rga_top`` (Small build)
     - 400
     - measured again
   * - ``elab-top-rga_integ_rsdec`` (Small build)
     - 19
     - measured again
   * - ``elab-top-rga_enc_code``, ``elab-top-rga_integ_fix`` (Small build)
     - 1 and 23
     - measured again
   * - ``build-top``, Small build, ``-O1``
     - 1,948 (367 in Verilator)
     - measured again
   * - ``top-run-*``, Small build, CI set (11 runs and their checks)
     - 868
     - measured again
   * - ``build-top`` and ``top-run-*``, Large build
     - not measured
     -
   * - ``test-alloc``
     - 26
     -
   * - ``test-chan``
     - 45
     -
   * - ``test-dispatch``
     - 9
     -
   * - ``test-common``
     - 5
     -
   * - ``test-csr`` (Large and Small)
     - 43
     -
   * - ``test-ddr5``
     - 35
     -
   * - ``test-hazard``
     - 35
     -
   * - ``test-host``
     - 68
     -
   * - ``test-integ``
     - 109
     -
   * - ``test-map``
     - 27
     -
   * - ``test-compress``
     - 168
     -
   * - ``test-enc``
     - 206
     -
   * - ``test-front``
     - 154
     -
   * - ``test-lzc`` and ``test-lzc-ratio``
     - 77
     -
   * - ``test-lzd``
     - 314
     -
   * - ``test-pbuf``
     - 42
     -
   * - ``test-memory``, ``-O0``
     - 487
     - measured again
   * - ``test-infl``, ``test-enc-code``
     - not measured
     -
   * - ``test-ref``
     - 4
     -
   * - Mutant M04 (``test-alloc``)
     - 9
     -
   * - Mutant M01 (``test-chan``)
     - 22
     -
   * - Mutant M11 (``test-host``)
     - 61
     -
   * - Mutant M29 (``test-hazard``)
     - 18
     -
   * - Mutant M23 (``test-map``)
     - 90
     -
   * - Mutants M15 and M31 (``test-lzd``)
     - 315 and 276
     -

The Small build's top-level testbench is 2.39 million lines of C++, of
which the testbench is about 60,000. Verilator converts the design in
367 CPU seconds and gcc needs about 1,580 more at ``-O1``. The build took
36 minutes of wall-clock time with its two jobs and 2.0 GB of memory.
At ``-O1`` the CI set's runs are short (``top_reset_alone`` 13 seconds
and ``top_backpressure`` 193 seconds of wall-clock time), where at
``-O0`` the Small build's ``top_write_read`` had taken 908 seconds and
the Large build's ``top_reset_alone`` 504. The Small build was not built
at ``-O0`` again with the current testbench, so the two settings were
not compared on one tree.

A clean clone of the tree ran ``.ci/run`` pinned to two cores
(``taskset -c 0,1``), with ``CI=true``, an empty ``HOME`` and no standard
input, while other builds used the remaining six cores. The whole run,
lint, elab, ``make test`` (25 passed, 0 failed) and ``make mutants`` (29
killed, 0 failed, M18 surviving as a waived equivalent), took 2,251 seconds (38
minutes) against the target of 60. ``test-top-small`` took 1,279 seconds
of that and ``test-memory`` 224. Each mutant copy is
deleted as soon as its mutant is judged, because the copies once held
5.7 GB of build files.

In an earlier two-core run the largest items were the Small build's
top-level set (a third of the total, 1,948 CPU seconds of it in the
build), the mutants (the three lzd and three enc rows alone cost about
1,500) and the two lints of ``rga_top`` (1,005). They were not measured
again.
