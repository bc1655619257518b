rga_pbuf page buffer
====================

The page buffer holds host-written pages in 4 KiB frames (256 in Large, 64
in Small, 16 in the reduced configuration). Each frame line keeps its 64
data bytes, a 64-bit byte mask of the bytes that hold data and a poison
bit, so a line is invalid (mask zero), partial or full (mask all ones).
Host writes merge into frames, host reads look a line up, fills from the
decoders complete lines under the mask, and dirty frames stream out to the
compressors in least-recently-written order. Every request reaches the
page buffer through the hazard table in ``rga_host``, which decides the
order, and the page buffer executes it in that order.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_pbuf_pkg.sv``
     - Lane request and result structs, victim offer, stream beat, banking
       and age constants
   * - ``rga_pbuf.sv``
     - Frame tags and state, bank arbitration, page operations
   * - ``rga_pbuf_offer.sv``
     - Victim offer register and its recheck, the offer's page RAM and
       the full-line count of every frame
   * - ``rga_pbuf_lines.sv``
     - Line RAM banks, forwarding overlay, merges, wipe writes, read
       results and write completions
   * - ``rga_pbuf_stream.sv``
     - Eviction stream slots, their line reads and output FIFOs, and the
       re-dirty check against the lines a stream has read
   * - ``rga_pbuf_victim.sv``
     - Write ages in sixteen RAMs, their clamp, and the
       least-recently-written sweep
   * - ``rga_pbuf_free.sv``
     - Free and to-be-wiped maps, reserved frame, frame counts and the
       drop and eviction wanted flags
   * - ``rga_pbuf_pick.sv``
     - Two-stage find-first over a frame bitmap, used for the free, queued
       and to-be-wiped frames
   * - ``rga_pbuf_wipe.sv``
     - Clears the line RAM words of dropped frames
   * - ``rga_pbuf_cmd.sv``
     - Frame marks of the flush command and the frame walk of invalidate
   * - ``rga_pbuf_checker.sv``, ``rga_pbuf_cmd_checker.sv``,
       ``rga_pbuf_stream_checker.sv``, ``rga_pbuf_bind.sv``
     - Assertions

Pipeline
--------

Every lane runs through three stages, the same ones as the hazard table
and the map cache.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - A
     - The request is accepted, which is its place in page order. The page
       is compared with all frame tags, which are flops. Host writes and
       page operations arrive on the hazard table's op lane, one per cycle,
       so they share one compare. A write to a page
       without a frame takes the reserved free frame. The line RAM bank is
       read, and a write also asks the host write buffer for its data.
   * - B
     - The RAM word arrives and is overlaid with the word that was written
       in the previous cycle. A write merges its strobed bytes, a fill
       merges its bytes into the bytes whose mask bit is clear, and the
       merged word is written back whole at the end of the cycle. A read
       forms its result and a stream read pushes its line into the
       stream's output FIFO. The stream lane has no overlay (see Eviction).
   * - C
     - The merged word is kept for the overlay. The read result and the
       write completion leave from registers.

The overlay is needed because the RAM wrappers have no write mask and a
read of an address written in the same cycle returns the old word. A
merge writes at the end of B, so the only word a lane at B can miss is the
one written in the cycle of its own read, which sits at C by then. For
example, two partial writes to line 5 of one frame in consecutive cycles
followed by a read in the next cycle: the second write sees the first one
at C, and the read sees the second one at C.

The write and the fill of one cycle are always in different banks, so at
most one of the two C-stage words can match a lane's line. The bank
select and the overlay are therefore one AND-OR per lane over the eight
bank outputs and the two C-stage words.

A read result and a write completion come exactly two cycles after stage
A. Reads are never refused.

Banks
-----

The lines are split over eight banks by ``line[2:0]``, each an
``rga_ram_1r1w`` of ``frames * 8`` words of 577 bits (data, mask and
poison). A bank serves one read and one write per cycle. Reads have the
bank first, then writes, then fills, then the eviction streams, so the
four lanes go in the same cycle whenever they use different banks. A
write or a fill that loses its bank waits with ready low. Because every
read-modify-write lane writes its bank exactly one cycle after it read
it, lanes that did not collide at stage A do not collide at stage B.

Frame state
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - State per frame
     - Meaning
   * - tag valid, page
     - The frame holds this page. At most one frame holds a page.
   * - dirty
     - Set at stage A by every write. Cleared by a commit that is not
       re-dirtied, and by a drop.
   * - re-dirtied
     - A write merged into a line after the eviction stream read it.
   * - eviction phase
     - None, waiting for its fill, queued for a stream, streaming,
       streamed (waiting for commit or withdraw).
   * - withdrawn
     - The last eviction was withdrawn. The frame is not chosen again
       until ``alloc_pbuf_retry`` pulses (a slab was released or a slab
       limit was raised).
   * - full lines
     - Count of lines with every mask bit set, which decides whether an
       eviction needs a fill.
   * - write age
     - Value of a write counter at the frame's latest write.

Writes
------

A write is ready when its page has a frame or a free frame is reserved,
and its bank is free. It sets dirty and the write age at stage A, and
merges and writes the line at B. A line whose mask becomes all ones loses
its poison, whether one full-strobe write or several partial writes
filled it. The completion ``pbuf_host_done`` goes out at C with OKAY.

One free frame is kept reserved in a register, and the free bitmap
refills it from a priority encoder that looks at registers only, so one
allocation per cycle is possible without a long path behind the tag
compare. Every free frame has all its line RAM words zero (see Wipe), so
a new page starts from empty lines.

The page of every frame is also written into a small RAM when the frame is
allocated. The stream lane reads it beside the line RAM, so a stream beat
carries its page without a 256-way select of the tag flops.

Reads
-----

The result carries ``present`` (a frame holds the page), ``hit`` (the line
is full), the line's mask, the data under the mask with all other bytes
zero, and the poison bit. A read that is not a hit takes the miss path,
and the hazard table copies the bytes and mask into the read's buffer
entry.

Fills
-----

A fill line names the frame and the line. It writes only the bytes whose
mask bit is clear, and the line becomes full. A fill line with ``poison``
set leaves the data and mask alone and poisons the line unless it is full.
Fills are accepted only for a frame waiting for its fill.

Eviction
--------

The page buffer keeps ``FREE_FRAME_LOW`` frames free. While fewer are free
it offers the least recently written clean frame to the hazard table for a
drop. While free, clean and evicting frames together are fewer (or while a
flush has marked frames left) it offers the least recently written dirty
frame for eviction. The offer is a valid/ready handshake with the hazard
table, which takes a drop only when nothing of the page waits on the
frame. The offer may change or fall without being taken, because the
frame it names can be written in the meantime.

The offer is registered. The frame is chosen from the sweep results (or
the invalidate walk) in one cycle, when its page is read from a second
copy of the page RAM, and it is offered in the next cycle after its state
has been checked again. A frame allocated in between is not offered, so
the page from the RAM always belongs to the frame.

An accepted eviction marks the frame as waiting for its fill, or as queued
when every line is full. The hazard table either sends fill lines followed
by ``PBUF_OP_FILL_DONE``, or ``PBUF_OP_FILL_DONE`` at once when the page is
in zero mode. Queued frames take a free stream, one per compressor. A
stream reads lines 0 to 63, one whole line per bank access, and delivers
them in order with the page, the frame, the poison bit and ``last`` on
line 63. Bytes without a mask bit stream as zero. Each stream has a
one-line FIFO and only reads a line when the FIFO has room for it,
counting the line at B. The FIFO takes no line in a cycle in which it is
full, even when it is read, so a stream reads at most one line every two
cycles. That is 32 bytes per cycle, four times what a compressor takes. A
stream read also waits while a write or fill of the same line is at B or
C, so it reads the RAM after every merge that came before it and needs no
overlay.

A write re-dirties the frame if, one cycle after its merge (stage C), the
frame's stream has already read that line, or the stream has finished.
Because a stream read waits for a merge of its line at B, a write that
merged before the stream read its line is always seen by the stream, and
one that merged later always finds the line counted as read. The decision
is made at C because a write accepted before the stream reads its line can
still merge after it.

``PBUF_OP_COMMIT`` leaves the frame clean unless it was re-dirtied or a
write of the frame is still at B or C (such a write merges after the
finished stream, so it re-dirties). ``PBUF_OP_WITHDRAW`` leaves the frame
dirty, clears re-dirtied and sets withdrawn.

The checker works out the same rule on its own, from the stream's line
reads and not from the stream's line count. It marks every line of a
frame as its stream reads it, marks the frame when a write merges at B
into a marked line or into the line the stream has at B in that cycle, and
asserts that a commit of a marked frame leaves it dirty
(``a_late_write_keeps_dirty``). A write that the stream did not see and
that a commit then marked clean would be lost at the next drop.

Drops
-----

``PBUF_OP_DROP`` (zero-range) drops the page's frame whatever its dirty
state, and ``PBUF_OP_DROP_CLEAN`` (invalidate) drops it only if it is
clean and not under eviction. A drop of a page without a frame does
nothing. Both wait with ready low while a write or fill of the frame is
still at B or C, so a frame is never reused under a merge in flight.

Wipe
----

A dropped frame is not free at once. Its bit goes into a to-be-wiped
bitmap, and ``rga_pbuf_wipe`` takes one frame at a time and clears the
mask and poison of each of its 64 lines, eight banks side by side. The
data bytes are left as they are, because no result, merge or stream uses
a byte whose mask bit is clear. A bank is written
only when no host write or fill takes it at stage A, so its write port is
free when the wipe word is written at B one cycle later. The check uses
the lanes that go, not the ones that wait, because a write waiting for a
free frame would otherwise hold off the wipe it waits for. An idle frame
therefore takes 8 cycles plus 3 of pipeline and hand-over. The frame is
set free in the cycle its last words are written. Frames being wiped count
as free in ``FREE_FRAMES``. Without the wipe the buffer would need a valid
bit per line (16,384 flops in Large) to hide the previous page's words.

Flush and invalidate
--------------------

``rga_pbuf_cmd`` serves both commands. A flush start marks every dirty
frame and clears every withdrawn flag, so frames waiting for a slab are
tried again. While any frame is marked, the eviction sweep sees only marked
frames and eviction is wanted whatever the free-frame count. A mark is
cleared by the commit of an eviction that started after the mark, by a
commit of an older eviction that leaves the frame clean, by a withdraw
and by a drop. ``pbuf_cmd_flush_busy`` is high from the cycle after the
start until the registered group flags of the marks are all clear.

A write with ``haz_pbuf_write_mark`` set marks its one frame in the same
way, and clears the frame's withdrawn flag so it gets an attempt at a
slab. The hazard table sends such a write without strobes to start the
conversion of a raw page (Flows chapter, Poison conversion), which needs
the frame evicted whatever the free-frame count. Such a mark makes no
flush busy unless a flush has started, and a flush that starts while it is
pending keeps it. ``pbuf_top_marked`` shows that any mark is pending.

Invalidate walks the frames one per cycle. A frame that is clean and not
under eviction is offered for a drop ahead of the sweep's own offers, for
at most 16 cycles, and the walk moves on when the drop is taken or the
time runs out. ``pbuf_cmd_invalidate_busy`` is high until the walk has
passed the last frame.

Frame picks
-----------

The next free frame, the next queued frame and the next frame to wipe are
each picked in two registered stages (``rga_pbuf_pick``): the lowest two
candidates of every group of 16 frames, then the lowest group. A frame
freed or queued becomes eligible about two cycles later, and a spare free
frame refills the reserved one in the cycle a write takes it.

Victim order
------------

Every frame keeps a 16-bit write age, the value of a write counter at its
latest write. The ages sit in sixteen ``rga_ram_1r1w``, where RAM m holds
frames 16g + m at word g, so one read returns the ages of a group of
sixteen frames. ``rga_pbuf_victim`` reads one group per cycle and passes
it, with the eligibility flags sampled in the same cycle, through a
registered four-stage tree that keeps the oldest eligible frame, so a
sweep over 256 frames takes 16 cycles plus the pipeline. Sweeps alternate
between clean and dirty frames, and ages are compared modulo 2^16.

The group just read is also clamped: any age more than 2^14 writes old is
written back as 2^14 behind the counter, which keeps all ages within half
the range. Frames not written for 2^14 writes therefore tie and are taken
in frame order. A host write takes the age RAM first, and a frame written
in the cycle of the read is skipped because the age read is already
outdated. Either one is clamped on a later pass, and a frame has a pass
every 16 cycles while it takes 2^14 more writes before a missed clamp can
change the order. The ages of free frames are never
initialized. They are written by the first write after allocation before
any sweep can find the frame eligible.

Ports
-----

Directions are seen from ``rga_pbuf``. Structs are in ``rga_pbuf_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 36 8 56

   * - Port
     - Dir
     - Meaning
   * - ``csr_pbuf_free_low``
     - in
     - ``FREE_FRAME_LOW``
   * - ``cmd_pbuf_flush_start``, ``cmd_pbuf_invalidate_start``
     - in
     - Command start pulses, one at a time and only while both busy
       outputs are low
   * - ``pbuf_cmd_flush_busy``, ``pbuf_cmd_invalidate_busy``
     - out
     - The command's frame work runs, from the cycle after its start. A
       flush is busy until no frame is marked, including frames marked by
       a conversion.
   * - ``pbuf_top_marked``
     - out
     - Some frame is marked for eviction, by a flush or a conversion, two
       cycles after the mark
   * - ``alloc_pbuf_retry``
     - in
     - Pulse, clears every withdrawn flag
   * - ``top_pbuf_clear``
     - in
     - Pulse from the init command: every frame is dropped and wiped
       again. Sent only while nothing is in flight.
   * - ``pbuf_csr_free_frames``
     - out
     - ``FREE_FRAMES``
   * - ``haz_pbuf_read_valid``, ``pbuf_haz_read_ready``, ``haz_pbuf_read``
     - in/out/in
     - Read lookup (``pbuf_read_req_t``: page, line, tag), ready always
       high
   * - ``pbuf_haz_rsp_valid_c_q``, ``pbuf_haz_rsp_c_q``
     - out
     - Read result (``pbuf_read_rsp_t``), two cycles after the lookup,
       no ready
   * - ``haz_pbuf_write_valid``, ``pbuf_haz_write_ready``,
       ``haz_pbuf_write``
     - in/out/in
     - Write (``pbuf_write_req_t``: page, line, tag, strobes); the
       handshake is the write's frame reservation
   * - ``haz_pbuf_write_mark``
     - in
     - With the write: mark its frame for eviction and clear its withdrawn
       flag. The hazard table sends it, without strobes, for the
       conversion of a raw page by a poison request.
   * - ``pbuf_haz_frame_ready``
     - out
     - Frame credit: a write presented in the next cycle finds a reserved
       frame. It is high while the reserved frame is loaded and either a
       spare frame is picked or no write is at A.
   * - ``pbuf_host_wbuf_read``, ``pbuf_host_wbuf_tag``,
       ``host_pbuf_wbuf_data``
     - out/out/in
     - Host write-buffer read, data one cycle later
   * - ``pbuf_host_done_valid_c_q``, ``pbuf_host_done_c_q``
     - out
     - Write merged (``pbuf_write_done_t``: tag, OKAY)
   * - ``fill_pbuf_valid``, ``pbuf_fill_ready``, ``fill_pbuf_line``
     - in/out/in
     - Fill line (``pbuf_fill_req_t``: frame, line, data, poison)
   * - ``haz_pbuf_op_valid``, ``pbuf_haz_op_ready``, ``haz_pbuf_op``
     - in/out/in
     - Fill done, commit, withdraw (by frame), drop, drop if clean (by
       page)
   * - ``pbuf_haz_victim_valid``, ``haz_pbuf_victim_ready``,
       ``pbuf_haz_victim``
     - out/in/out
     - Drop or eviction offer (``pbuf_victim_t``: kind, page, frame, full)
   * - ``pbuf_lzc_valid[c]``, ``lzc_pbuf_ready[c]``, ``pbuf_lzc_line[c]``
     - out/in/out
     - Eviction stream per compressor (``pbuf_stream_line_t``)

The ready outputs depend on the request in the same cycle: the write and
fill readies on the tag compare and the banks of the lanes ahead of them,
and the op ready on the tag compare of the op's page. The hazard table
must not make its valid outputs depend on these readies.

Rules for the hazard table
--------------------------

* A write and a page operation are never presented in the same cycle.
* A drop (offer or op) and a write of the same page are never taken in
  the same cycle, and neither are an eviction offer and a drop of one
  page.
* Fill lines and ``PBUF_OP_FILL_DONE`` go only to a frame waiting for its
  fill, and commit and withdraw only to a frame whose stream has finished.
* ``PBUF_OP_DROP`` is sent only for a page with no eviction in flight.

The checker asserts each of these.

Reset
-----

Every control flop has the asynchronous reset. After reset and after init
every frame is wiped before it becomes free, so the first free frame is
ready about 14 cycles after reset and all of them after about 11 cycles per
frame (about 2,800 cycles in Large). A write to a page without a frame
waits for the first wiped frame, while reads are accepted from the first
cycle.

Test
----

``make test-pbuf`` runs ``dv/pbuf/tb_pbuf.sv`` with 16 frames and two
streams. The testbench stands in for the hazard table, the fill path and
two compressors, and checks against a byte-level page model written from
this chapter. It drives random reads, writes with full, partial and
sparse strobes, fill lines (3% poisoned), fill completions, commits,
withdraws (15%), zero-range drops and invalidate drops over 24 pages, with
random ready on the streams and the victim offers and writes held while
no frame is free. While a page known to be clean still holds its frame,
invalidate drops are sent ten times as often and aimed at such pages, so
that the clean case is reached whatever the timing of the offers. A directed part first writes 16 pages in order, then
rewrites the first one, and checks that the first four eviction offers are
pages 1 to 4. Halfway through the first random part a flush and then an
invalidate are started, and both must finish while the traffic runs. The random part runs 200,000 cycles, is reset in mid-traffic
with a read and a write waiting as reset ends, and runs 200,000 more with
slower streams.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - How
   * - Read data, mask, hit and poison
     - Against the model at the read's acceptance
   * - Fills never overwrite host bytes
     - The model merges fills only into unwritten bytes, and reads and
       streams compare with it
   * - No written data is lost
     - A drop is allowed only when every written byte of the frame equals
       the last committed image, so a missed re-dirty fails here
   * - Stream data
     - Lines not written since the eviction started must equal the model
   * - Re-dirty at every phase
     - Writes are aimed at pages under eviction, and the writes during
       fill, stream and encode are counted and must all be nonzero
   * - Invalidate
     - A frame known clean must be dropped and a dirty one kept
   * - Watchdog
     - The test fails if no write completes and no frame is dropped for
       4000 cycles

Results from one run (seed 11):

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Reads (hits), writes
     - 200,427 (99,824), 22,528
   * - Fill lines, streamed lines
     - 80,306, 165,166
   * - Commits, withdraws, drops, zero-range drops
     - 2,193, 385, 316, 944
   * - Writes during fill, stream, encode
     - 1,234, 7,948, 2,501
   * - Cycles with all four lanes
     - 546
   * - Ordered evictions checked
     - 4 of 4
   * - Flush and invalidate under traffic
     - 1,757 and 17 cycles
   * - Read result latency
     - 2 cycles from stage A

The testbench presents a write and a page operation in different cycles,
as the hazard table does. A write that waits for a frame gives way to an
operation and is dropped, which the model allows because it updates only
at acceptance.

Synthesis
---------

Every figure below comes from ``make synth-unit-rga_pbuf`` on the Large
build (256 frames, four streams), at the slow corner before placement.
Cells leave out the RAM wrappers. The budget is 150,000 cells after
buffering and at least +150 ps of slack.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 12 18

   * - Version
     - Cells before buffering
     - Cells after buffering
     - Slack
     - Stream FIFO depth
   * - Ages and victim pages in flops, merges written at C
     - 202,376
     - 231,263
     - +240 ps
     - 2
   * - Ages in RAMs, registered offer, AND-OR selects, merges written at C
     - 133,271
     - 153,044
     - +188 ps
     - 1
   * - As above, merges written at B
     - 125,840
     - 145,087
     - +77 ps
     - 1
   * - As above, two-line stream FIFOs
     - 138,119
     - 158,411
     - +169 ps
     - 2
   * - Victim offer in ``rga_pbuf_offer``, two-line stream FIFOs
     - Not recorded
     - 158,382
     - +228 ps
     - 2
   * - Victim offer in ``rga_pbuf_offer``, one-line stream FIFOs (the
       committed version)
     - 126,110
     - 146,881
     - +150.5 ps
     - 1

The committed version meets both budgets, the slack by 0.5 ps. The
one-line FIFOs save about 11,500 cells, and a stream that reads one line
every two cycles still runs four times as fast as its compressor. Every
worst path of these runs starts at the op lane's page (``haz_pbuf_op``)
or the write valid and ends at a line RAM read address: the tag compare of
the write lane decides whether the write goes, the fill and stream lanes
take only banks the write leaves, and the bank address is chosen from all
four. Claiming the bank with the write as
presented takes the compare out of that path, but a write that waits for a
frame then holds its bank, and in ``make test-pbuf`` streams and fills
stalled behind such writes (33,691 lines streamed instead of 194,595), so
that change was not kept.

Not built yet
-------------

* The write, fill and op readies are not used in ``rga_top``. The hazard
  table places only requests that fit (see its Page-buffer rules), and the
  cluster checker asserts that stage A is never refused.
* Per-line poison is kept and streamed, but the raw line-poison mask is
  assembled by the encoder from the streamed poison bits.
