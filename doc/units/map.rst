rga_map map cache
=================

``rga_map`` caches map-table stripes as lines of four 16-byte entries. The
cache is 16-way set associative with map_entries / 64 sets, and line g
(pages 4g to 4g+3) lives in set g mod (map_entries / 64). Requests from
the hazard table run in order through a four-stage pipeline. A miss parks
its request in one of 32 MSHRs while the walker fetches the stripe through
the subchannel's metadata queue, and dirty victims leave through an
eight-entry write-back buffer that lookups still see until the stripe
port has accepted the write.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_map_pkg.sv``
     - Request and result structs, MSHR, waiter and write-back sizes
   * - ``rga_map.sv``
     - Pipeline, tag and entry RAMs, request credit and stage-A arbitration
   * - ``rga_map_select.sv``
     - The stage-A op of the chosen source, with its MSHR and write-back
       buffer matches
   * - ``rga_map_mshr.sv``
     - MSHRs, waiter lists and their RAM, fetched-line RAM, install queue,
       replay
   * - ``rga_map_ways.sv``
     - Hit, victim and dirty-way choice of a set at stage B, and its tag
       word update at stage D
   * - ``rga_map_merge.sv``
     - Entry select and the change a commit, zero or poison request makes
       at stage C
   * - ``rga_map_wb.sv``
     - Write-back buffer, send order, write completions, flush marks
   * - ``rga_map_scan.sv``
     - Set scan of the flush and invalidate commands, with its retry queue
   * - ``rga_map_walker.sv``
     - Stripe reads per subchannel, check-byte test of returning stripes,
       write-back encoder
   * - ``rga_map_rsenc.sv``
     - RS(80,64) check bytes as a GF(2) matrix, taken from the integrity
       unit's table package
   * - ``rga_map_checker.sv``, ``rga_map_walker_checker.sv``,
       ``rga_map_wb_checker.sv``, ``rga_map_scan_checker.sv``,
       ``rga_map_bind.sv``
     - Assertions

Pipeline
--------

One op enters stage A per cycle. It is a new request from the hazard
table, a replayed request (see MSHRs), an install of a fetched line or a
scan op of a flush or invalidate. Replays come first, then installs, then
new requests and scan ops in turn (a scan op also goes whenever no request
is offered).

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - A
     - Accept the op and read its set's tag word. Compare the line with
       the 32 MSHRs and the write-back buffer.
   * - B
     - Compare the 16 tags. A request whose line has an MSHR joins that
       MSHR's waiter list. Otherwise a tag hit reads the entry RAM, and a
       miss allocates an MSHR, fed from the write-back buffer when the line
       is there and from the walker otherwise. An install picks its victim
       (the first invalid way, else the set's round-robin pointer), reads
       the victim line and reserves a write-back entry when it is dirty.
   * - C
     - Select the entry and work out the change a commit, zero step or
       poison request makes. A dirty victim's line goes into its
       write-back entry.
   * - D
     - Write the entry RAM and the tag word (dirty bit, or the new line's
       tag), and present the result.

The tag RAM holds one word per set (16 ways of valid, dirty and tag, plus
the replacement pointer). The entry RAM holds one 64-byte line per way.
Both are ``rga_ram_1r1w``, whose read of a word written in the same cycle
returns the old word. Rather than forward, we hold an op in stage A while
an op that writes the tag or entry RAM of the same set is in B, C or D.
Only commits, zero steps, poison requests and installs write, so a host
lookup waits at most three cycles behind one of them and never behind
another lookup. Because every change of a set is serialized this way, the
dirty bit written at stage D by a commit cannot be lost to an install of a
conflicting line, and a lookup never meets a victim that is half moved
into the write-back buffer.

A hit gives its result three cycles after acceptance
(``MAP_RESULT_LATENCY``).

MSHRs and replay
----------------

An MSHR holds a line number and a list of waiting requests, kept as a
linked list over 64 waiter slots (payload in a RAM, next pointers in
flops). The request that allocates the MSHR is its first waiter. Every
later request for that line joins the tail, whether it is a lookup or an
update, so the requests of one line stay in arrival order while the line
is missing.

When the install has written the line at stage D, the replay engine reads
the waiters from the head and sends them through stage A one per cycle.
While it runs, no new request and no other install is accepted, so a later
request for the line cannot overtake a waiter. The MSHR is freed when its
last waiter enters stage A. A replayed request hits, and its final result
comes out of stage D like any hit.

A request is accepted only when an MSHR and a waiter slot would be free
for it, counting the request already in stage B. With all 32 MSHRs taken,
every request waits, hits included.

Write-back buffer
-----------------

An install over a dirty line reserves a write-back entry at stage B and
fills it at stage C. Entries are sent in order through the walker's
encoder to the line's subchannel (``JOB_MAP_WRITE``) and stay until the
subchannel reports the write accepted by the stripe port on
``chan_write_done`` (matched by subchannel and address). Until then a
lookup that misses the tags but finds the line in the buffer takes an
MSHR that is filled from the buffer instead of DRAM, and the line is
installed again as dirty. The buffer entry it came from becomes a ghost.
A ghost that was not sent yet is dropped, and a ghost already sent stays
until its write is done, because a second eviction of the line must not
send its write before the first one has reached the port. So the walker
never reads a stripe that the buffer holds, and the subchannel never holds
two writes of one map line.

An install needs a free write-back entry before it enters stage A, and
only one install is in the pipeline at a time. It also waits while a flush
op is in stage B, because that op may take the last free entry.

Flush and invalidate
--------------------

``rga_map_scan`` walks the sets from 0 up and sends one scan op per set
into stage A. A scan op reads the tag word like any other op and writes it
back at stage D, so the same-set hold orders it with requests.

* A flush op picks the lowest dirty way of its set at stage B, reserves a
  write-back entry, reads the line and fills the entry at stage C, and
  clears the way's dirty bit at stage D. The line then leaves through the
  write-back buffer like an evicted one but stays valid in the cache. A set
  with another dirty way, or a flush op that found the buffer full, goes
  into a four-entry retry queue and is scanned again. A new set is sent
  only while the queue has room for the op in stage B and for the new one.
* An invalidate op clears the valid bit of every clean way of its set at
  stage D.

A flush first waits for every MSHR that holds a dirty line (a line taken
back from the write-back buffer) to install it, so no dirty line can slip
into a set behind the walk. When it starts, the write-back buffer marks
every entry it holds, and while the walk runs it marks every new entry.
A marked entry that becomes a ghost is still written, because its line may
be installed again in a set the walk has passed. ``map_top_scan_busy``
stays high until the walk is done, the retry queue is empty, no scan op is
in the pipeline and, for a flush, every marked entry has been accepted by
its stripe port.

Walker
------

Map-table stripe g is read from subchannel g mod N_SUB at stripe
g / N_SUB, both bit fields of g. Each subchannel port has one offer
register, loaded with the lowest MSHR of that subchannel that still needs
its stripe, and the MSHR index is the metadata id. Responses from the
subchannels are taken round robin. We re-encode the 64 data bytes and
compare the result with the stripe's check bytes (devices 8 and 9). This
is the remainder of the received codeword divided by the generator, which
is zero exactly when all 16 syndromes are zero.

A stripe whose check bytes do not match takes one blind pass on the
block's shared RS decoder (``rga_integ_rsdec_share`` in the integrity
unit), which corrects up to eight symbols, so any single failed x4 device
is fixed. The walker waits for its turn there with the other requesters,
at most 160 cycles on the Large build, and its result comes 14 cycles
after the handshake. Results cannot stall, so a stripe is offered only
when the four-entry fix queue behind the decoder has room for it and for
everything still in flight. Clean stripes and the fix queue share
the fill port, and the fix queue goes first. A corrected line is installed
as read, pulses ``map_csr_corrected`` (counted in ``ERR_INLINE_CORRECTED``)
and is not written back, so the DRAM copy stays damaged until the line is
next evicted dirty.

If the decoder gives up, the stripe is read once more, ahead of new reads
on its subchannel. A second failure installs four entries with mode zero
and ``poison`` set, and the line is marked dirty, so the write-back replaces
the bad stripe with good check bytes. The failing subchannel and stripe go
out on ``map_csr_error`` for the error log and the
``ERR_INLINE_UNCORRECTABLE`` counter.

The check bytes come from a fixed GF(2) matrix (polynomial 0x11d,
generator 2, first root 1, message first), so each of the 128 check bits
is one XOR tree over the 512 message bits, registered on both sides.
The matrix is ``RS_CHECK_MASK`` of ``rga_integ_table_pkg``, the same one
the write-side integrity encoder uses, written by
``rtl/integ/gen_integ_tables.py``.

Requests and results
--------------------

.. list-table:: ``map_req_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``op``
     - ``MAP_OP_LOOKUP``, ``MAP_OP_COMMIT`` (write ``entry``),
       ``MAP_OP_ZERO`` (write an all-zero entry) or ``MAP_OP_POISON``
   * - ``id``
     - Requester's id, returned with every result
   * - ``page``
     - Page whose entry is read or changed
   * - ``entry``
     - New entry of a commit. For a poison request, ``entry.sub`` and
       ``entry.start_stripe`` carry the failing location

.. list-table:: ``map_result_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``status``
     - ``MAP_RESULT_FINAL``, or ``MAP_RESULT_PENDING`` when the request
       waits in MSHR ``mshr``. A pending result is followed by exactly one
       final result with the same id.
   * - ``entry``
     - In a final result, the entry as it was before the request. A
       commit or zero step returns the entry it replaced, which names the
       slab for the deferred free.
   * - ``applied``
     - Commit and zero: always set. Poison: set when the entry is not
       zero mode and names the request's subchannel and start stripe. The
       poison bit is then set, except on a raw entry, which is left
       unchanged and not written, because the front end converts the page
       through a fill and an eviction (Flows chapter, Poison conversion).

Every request has its place in the order of its line at acceptance: its
final result shows every earlier request of the line and none of the
later ones. The effect of a pending update is therefore already visible to
the requests behind it, but the hazard table must treat a request as
resolved only at its final result (Ordering rules 3 and 5).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Dir
     - Meaning
   * - ``haz_map_req_valid``, ``map_haz_req_ready``, ``haz_map_req``
     - in/out/in
     - ``map_req_t``, one per cycle. Ready depends on the offered page
       (same-set hold), so the offer must stay stable until taken.
   * - ``map_haz_result_valid``, ``map_haz_result``
     - out
     - ``map_result_t``, at stage D, always accepted
   * - ``map_top_ready``
     - out
     - The tag RAM has been cleared after reset (map_entries / 64 cycles)
   * - ``top_map_clear``
     - in
     - Pulse from the init command: the tag RAM is cleared again, which
       drops every line, dirty or not. Sent only with ``map_top_idle``.
   * - ``map_top_idle``
     - out
     - No request in the pipeline, no MSHR, replay, install or scan, and an
       empty write-back buffer
   * - ``top_map_scan_start``, ``top_map_scan_mode``
     - in
     - Pulse that starts a flush or invalidate scan (``map_scan_mode_e``).
       Sent only while ``map_top_scan_busy`` is low.
   * - ``map_top_scan_busy``
     - out
     - A scan runs, from the cycle after its start
   * - ``map_chan_read_valid``, ``_ready``, ``map_chan_read``
     - out/in/out
     - Per subchannel, ``chan_meta_read_t`` with the MSHR as id
   * - ``chan_map_rsp_valid``, ``_ready``, ``chan_map_rsp``
     - in/out/in
     - Per subchannel, ``chan_meta_rsp_t``
   * - ``map_chan_write_valid``, ``_ready``, ``map_chan_write``
     - out/in/out
     - Per subchannel, ``stripe_write_t`` of kind ``JOB_MAP_WRITE``
   * - ``chan_write_done_valid``, ``chan_write_done``
     - in
     - Per subchannel, write accepted by the stripe port
   * - ``map_csr_corrected``
     - out
     - One pulse per corrected map-table stripe
   * - ``map_csr_error_valid``, ``map_csr_error``
     - out
     - ``map_error_t``, one pulse per uncorrectable map-table stripe
   * - ``map_rsdec_valid``, ``rsdec_map_ready``, ``map_rsdec_request``
     - out/in/out
     - Failing stripes to the shared RS decoder, tagged with their MSHR
   * - ``rsdec_map_valid``, ``rsdec_map_result``
     - in
     - Their results, in order

Reset
-----

Reset clears every MSHR, waiter, write-back entry and pipeline stage.
After reset the tag RAM is cleared one set per cycle, and
``map_haz_req_ready`` stays low until ``map_top_ready`` rises (1024 cycles
in Large, 256 in Small, 16 in the reduced build). Dirty lines in the
cache and the write-back buffer are lost with the reset.

Test
----

``make test-map`` runs ``dv/map/rga_map_tb.sv`` on the reduced build (two
subchannels, 4096 pages, 16 sets). A Python generator writes an initial
map table of random entries with reedsolo check bytes. The testbench keeps
a model of every page's entry, updated at each request's acceptance, and
a model of the DRAM table, in which a write lands only at its done pulse.
Its subchannels answer reads after a random latency with the table as it
was when the read was accepted, and flag any read of a line whose write
is still queued. Ready on every subchannel port is random, requests come
with random gaps, and a cycle watchdog and a per-request time limit end a
hang. The phases are random pages, a thrash of 48 lines over two sets,
hot lines with a slow stripe port, a thrash with the write port nearly
stalled (so lines are taken back before their write is sent), a thrash
with writes held 300 cycles in the subchannel, a line evicted dirty a
second time while its first write is still queued, a long latency that
fills the MSHRs, a reset in mid-traffic, then ten stripes each with one
failed device (devices 0 to 9) and one stripe with three failed devices
(1, 5 and 8), a flush on a quiet cache followed by a flush and an
invalidate under traffic, and a final lookup of every page. After the
quiet flush every entry of the DRAM table model must equal the page model.
The first request is offered in the first cycle after reset. Every stripe
the cache wrote is then checked against reedsolo. The walker shares a
decoder with a second requester that sends bursts of random codewords
throughout, so failing stripes meet a busy decoder (the longest wait for
the grant was 11 cycles, against a bound of 16 with two requesters).

.. list-table:: Measured (seed 9)
   :header-rows: 1
   :widths: 55 22 23

   * - Figure
     - Measured
     - Expected
   * - Requests, final results (5 cut off by the reset)
     - 28840, 28835
     - one final result each
   * - Hit result latency
     - 3 cycles
     - 3
   * - MSHRs in use at most, waiter slots in use at most
     - 32, 64
     - 32, 64
   * - Requests met in the write-back buffer
     - 652
     - above 0
   * - Unsent write-backs dropped, cycles a write-back waited for an
       older one of its line
     - 116, 878
     - above 0
   * - Stripes written, check bytes equal to reedsolo
     - 4161, 4161
     - all
   * - Flush scan on a quiet cache, invalidate scan (16 sets)
     - 66 cycles, 20 cycles
     - entries in DRAM equal the model
   * - Corrected stripe events, each stripe read once
     - 10
     - 10
   * - Uncorrectable stripe events, the stripe read twice
     - 1
     - 1

Seeds 1 to 8 passed before the scans were added and were not run again.

Timing
------

``syn/synth_unit.sh`` on the Large build (RAM wrappers cut out, ASAP7
slow corner, 2.22 ns, before placement) gives about 99,700 cells and a
worst slack of +144 ps, on the path from the waiter-slot flags through the
free-slot count to ``map_haz_req_ready``. The worst register-to-register
slack is +359 ps (install queue head through the same-set check into stage
B). The two RS encoders, 128 XOR trees over 512 bits each, are most of the
cells. These figures predate the move of the MSHRs, the way lookup and the
entry merge into modules of their own, which keeps the logic as it was,
and the unit has not been synthesized since.

Not built
---------

* Correction of map-table stripes with ``ERASED_DEVICE`` erasures. Only
  the blind decode is built, so a marked device together with another bad
  symbol may poison a line that erasure decoding would have fixed.
* A corrected map-table stripe is counted but makes no error-log entry.
* The scrub check of map-table stripes. Init only clears the tags, and the
  front end writes the zeroed table.
* An idle or dirty-line indication for ``STATUS``.
* The Large and Small builds are linted and elaborated but only the
  reduced build is simulated.
