rga_host front end
==================

The front end of ``rga_host`` is the AXI4 slave. It gives every accepted
request a tracker, checks its form and its page against the open
capacity, and hands legal requests to the hazard table as an ordered
stream of page operations. It keeps the write data until the page buffer
has merged it, collects the bytes of each read in the read-data buffer,
and sends B and R in request order per ID. The hazard table itself is a
separate part of ``rga_host`` and connects to the valid/ready and
completion ports below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_host_pkg.sv``
     - Request, completion and write-done structs, depths
   * - ``rga_host_axi.sv``
     - Top of the front end, connects the two sides
   * - ``rga_host_rd.sv``
     - AR acceptance, read trackers, read-data buffer, R channel
   * - ``rga_host_wr.sv``
     - AW/W pairing, write trackers, write buffer, B channel
   * - ``rga_host_order.sv``
     - Per-ID response order, used by both sides
   * - ``rga_host_pick.sv``
     - Round-robin pick of the next response
   * - ``rtl/common/rga_fifo_ram.sv``
     - FIFO with its entries in an ``rga_ram_1r1w`` and the two oldest in
       flops, used for the free-tracker, pairing and join queues. It shows
       a push into an empty queue in the next cycle, like ``rga_fifo``.
   * - ``*_checker.sv``, ``rga_host_bind.sv``
     - Assertions

Reads
-----

An AR is accepted while the port is open, fewer than 256 reads are
outstanding and the request queue toward the hazard table has room. The
cycle after the handshake, the read takes a tracker and is classified.

* A legal read within the open capacity is pushed into a four-entry queue
  toward the hazard table as ``host_read_req_t`` (page, line and the
  tracker as tag).
* A malformed read completes at once with SLVERR and AxLEN+1 beats of
  zero data.
* A legal read of a page at or above the open capacity completes at once
  with DECERR and zero data.

The read-data buffer is two RAMs of 256 words, one for the frame bytes
with their byte mask and one for the decoded line, so neither completion
needs a read-modify-write. A third RAM holds the response code and burst
length that the read got at its classification, and a flag per tracker
records a later error. The hazard table first sends
``host_read_frame_t`` for every read it accepted. Its mask holds the bytes
the frame had at the read's place in order. With ``done`` set the read is
complete (a hit sends a full mask, a zero-mode page a partial one whose
other bytes read as zero), and with ``error`` set it completes with SLVERR.
Otherwise exactly one ``dec_line_t`` follows later, in a later cycle, and
fills the bytes the mask leaves open, or gives SLVERR with its ``error``
bit. Both completion ports are always accepted. When the read is issued
we read both RAMs at its tag and merge them byte by byte under the mask.
Any response other than OKAY carries zero data.

The resolution port tells us, once per read sent to the hazard table, that
the table has counted off the read's reader entry. Its tag is freed after
the last R beat and can be placed at the table again right away, so it must
not be freed while that entry is still pending. A read whose frame
completion is final therefore completes at the later of its frame and its
resolution. Two flags per tracker keep this: one says the resolution has
come, the other that a final frame is waiting for it, and the resolution
then completes the read through a fourth completion port of the order
lists. A decoded line always comes after the resolution, so it needs no
such wait. In the block the resolution follows the frame by one cycle
when the map cache hits (the frame at stage A + 3, the resolution at
A + 4), so by the pipeline stages a page-buffer hit costs one cycle. The
top-level tests do not measure hit latency. After a map-cache miss the
hit waits for the walker.

Writes
------

AW and W beats pair in AW order. Whichever half of a write arrives first
takes a tracker and leaves its index in a pairing queue, and the other
half takes the index from there. Only one side can be ahead at a time, so
one queue and a flag for its side are enough. At 128 writes outstanding
``AWREADY`` is high only when a W is waiting for its AW, and ``WREADY``
only when an AW is waiting for its W or a burst is under way. The same
holds while the port is closed. Init closes the port and waits until no
request is outstanding or half accepted, so a write with only its AW or
only its W in must still be able to complete. The first W
beat goes to the write buffer (data and strobes, one word each per
tracker) and the rest of a malformed burst is dropped up to WLAST.

A write joins once its AW and its last W beat are both in, and joined
writes enter a queue in AW order. For each one we read the place (page and
line) and the strobes from their RAMs. Malformed and out-of-capacity
writes complete there with SLVERR or DECERR. Legal ones go to the hazard
table as ``host_write_req_t``. The page buffer later reads the data with
``pbuf_host_wbuf_read`` and the tag (one cycle latency) and reports the
merge on ``pbuf_host_done``, which completes the write.

Order between reads and writes
------------------------------

A read takes its place at its AR handshake and a write at its frame
reservation in the hazard table, with the read first when both fall in
one cycle. The front end keeps this at its boundary. Every joined write
gets a sequence number, and every read waiting in the request queue
carries the sequence number current at its acceptance. A write is
presented only while no read is waiting or the oldest waiting read was
accepted after the write joined. A write that joined in the cycle of a
read's AR handshake therefore reaches the hazard table after that read,
and the hazard table must take a read and a write of one page in the same
cycle read first. Writes older than every waiting read are never held
back, so a steady read stream does not starve writes. The hazard table
must accept reads without waiting for a write request, because a held
write would otherwise wait for the read that waits for it.

Response order
--------------

``rga_host_order`` keeps a linked list of pending trackers per ID without
any search, with the lists in RAMs and only a few flags per tracker in
flops.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Storage
     - Contents
   * - tail RAM
     - The newest tracker of each of the 1024 IDs
   * - two ID RAMs
     - The ID of each tracker, one read for the link check and one for the
       response
   * - next RAM
     - The successor of each tracker that has one
   * - flags
     - Pending, complete, head and has-successor, per tracker

When a tracker is allocated (s1) we read the tail entry of its ID and
write the new tracker in the same cycle, so the read returns the previous
tracker. At s2 the ID of that tracker is read, and at s3 the new tracker
links behind it if it is still pending with the same ID, was not taken by
the allocation at s2 and is not being issued at s3. Stale RAM entries are
harmless because they fail this check. A linked tracker is written into
the next RAM at its predecessor's index, and otherwise the new tracker
starts as the head of its list, already eligible at s3.

A tracker is eligible when it is complete and the head of its list.
``rga_host_pick`` picks one eligible tracker per cycle, round robin over
groups of 16 and lowest index inside a group. The issue reads the next RAM
at the issued index, and in the next cycle the successor counts as a head
before its head flag is set, so one ID can still send a response every
cycle. Issued trackers pass through a four-entry response queue to R or B
and are freed at the last R beat or at the B handshake.

For example, three reads with ID 5 take trackers 7, 12 and 3. Tracker 12
links behind 7 and tracker 3 behind 12. If 3 completes first it waits. When
7 completes it is issued, the next RAM gives 12, which becomes the head
and is issued as soon as it completes, then 3.

Latency and rate
----------------

A read reaches the hazard table two cycles after its AR handshake when the
request queue is empty. The R beat of a read is valid three cycles after
its final completion (for a read answered by its frame, the later of the
frame and the resolution), when its ID has nothing older pending and R is
not stalled. Both sides take one request and send one response per cycle,
also on a single ID, which the test measures with streams of hits.

Ports toward the rest of the block
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Meaning
   * - ``top_host_open``
     - in
     - Accept new requests (``STATUS.READY`` and no init running). It is
       registered, so READY follows it one cycle later. While it is low,
       only the partner of a half-accepted write and the rest of a W
       burst are taken.
   * - ``csr_host_open_pages``
     - in
     - Open capacity in pages from ``rga_csr``
   * - ``host_haz_read_valid``, ``haz_host_read_ready``,
       ``host_haz_read``
     - out/in/out
     - Read requests in AR order
   * - ``host_haz_write_valid``, ``haz_host_write_ready``,
       ``host_haz_write``
     - out/in/out
     - Write requests in AW order, held while they must not pass a
       waiting read
   * - ``haz_host_frame_valid``, ``haz_host_frame``
     - in
     - Frame bytes of a read, exactly once per read request, always
       accepted
   * - ``haz_host_resolve_valid``, ``haz_host_resolve_tag``
     - in
     - The read with this tag has resolved at the hazard table, exactly
       once per read request, before or after its frame, always accepted
   * - ``dec_host_line_valid``, ``dec_host_line``
     - in
     - Decoded line of a read whose frame completion was not final, in a
       later cycle than the frame and no earlier than the resolution,
       always accepted
   * - ``pbuf_host_wbuf_read``, ``pbuf_host_wbuf_tag``,
       ``host_pbuf_wbuf_data``
     - in/in/out
     - Write-buffer read port, data one cycle after the request
   * - ``pbuf_host_done_valid``, ``pbuf_host_done``
     - in
     - A write has merged, with its response
   * - ``host_top_busy``
     - out
     - Some request is outstanding or half-accepted

Choices where the Interface chapter is silent
---------------------------------------------

* At 128 writes outstanding the remaining beats of a W burst that is
  already under way are accepted, because its write already counts as
  outstanding.
* A W burst whose AW turns out legal (AxLEN 0) but which did not end with
  WLAST on its first beat breaks the AXI protocol, and the write pairs
  with its AW only at WLAST.
* The completion ports carry no ready. The hazard table, page buffer and
  decoders may deliver one frame completion, one resolution, one decoded
  line and one write completion in every cycle.

Test
----

``make test-host`` runs ``dv/host/tb_host.sv`` in the reduced
configuration with a behavioural stand-in for the hazard table, page
buffer and decoders. It accepts requests with random backpressure,
completes reads and writes out of order after random delays, with random
frame masks, hits, zero-mode partial lines and errors, and checks the
write buffer contents before it reports a merge. The scoreboard checks
per-ID order of R and B, that every accepted request gets exactly one
response with the right RESP and merged data, that requests reach the
hazard table in order and no write passes a read accepted before it
joined, the 256 and 128 limits and the pairing rule at the write limit,
and that READY stays low while the port is closed, except for the partner
of a half-accepted write. The stand-in sends each read's resolution after
its own random delay, before or after the frame, and one in five much
later, as after a map-cache miss. A decoded line waits for its
resolution. The scoreboard fails an R that comes before the resolution of
a read answered by its frame, and a tag placed again before its
resolution. The phases are requests presented from the first cycle after
reset with zero open capacity (all DECERR or SLVERR), mixed traffic with
16 IDs, long completion delays with four IDs to fill both tracker pools,
W ahead of AW and AW ahead of W, a reset in mid-traffic followed by
requests presented before the port opens, late resolutions (four in five
late) with eight IDs, eight port closings with a write half in (four
with W ahead of AW and four with AW ahead of W, each of which must leave
the host idle with no new request taken), and hit streams that measure
the response rate. On seed 5, ``make test-host`` saw 2,164 final frames
arrive before their resolution, and four of the port closings had an AW
alone in and four a W alone.

Synthesis
---------

Large build, before placement, from ``make synth-unit-rga_host_axi``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Figure
     - Order lists in flops
     - Order lists in RAMs
     - Budget
   * - Cells after buffering
     - 85,804
     - 39,609
     - 60,000
   * - Worst setup slack
     - +864 ps
     - +299 ps
     - at least +150 ps

The figures with the order lists in RAMs include the resolution flags and
the fourth completion port of the read side, which added about 4,900
cells (34,737 before, at +364 ps). The worst path runs from the ID RAM
of the read order lists (``rd.order.tail_id_ram``) through the tail
check, the pick and the issue into ``rd.order.head_q``, in 42 levels.
