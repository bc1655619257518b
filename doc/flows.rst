Flows
=====

This chapter walks through what the units do for each kind of request. The
order in which the steps of different requests may interleave is the
subject of the Ordering chapter, and the timing figures are in the Budgets
chapter.

Read
----

#. ``rga_host`` accepts the AR, allocates one of the 256 read trackers and
   checks the request. A malformed or out-of-range read goes no further
   and is answered in its ID's order.
#. The read enters the hazard table and takes its place in page order. In
   the same pipeline ``rga_pbuf`` checks its frame tags and ``rga_map``
   looks up the page's entry.
#. If a frame holds all 64 bytes of the line, the read is a hit and the
   line comes from the page buffer.
#. Otherwise the read takes the miss path, even when a frame holds part of
   the line or other lines of the page. The frame's bytes of that line and
   their mask, as they are at the read's place in order, are copied into
   the read's entry in the host read-data buffer. Decoded data later fills
   only the bytes that mask leaves open. Misses never allocate frames and
   never wait for a fill.
#. The entry decides the rest.

   * In zero mode the line is zero, merged under the same mask.
   * A poisoned page (``poison`` set and mode not raw) gives SLVERR with
     zero data.
   * On a map-cache miss the read waits in one of the 32 MSHRs while the
     walker reads the map-table stripe.
   * For a stored page the read registers as a reader of the slab in the
     current epoch, and the dispatcher sends a job to the page's ``rga_chan``
     and assigns it a pooled decoder of the right kind.

#. The job reads the stripes that hold the line's chunk. For a raw page it
   reads only the CRC segments that cover the line, plus the line-poison
   mask and its CRC when the page has one.
#. ``rga_chan`` returns the stripes in stripe order. The read side of
   ``rga_integ`` aligns the bytes, strips the CRCs and checks them, and
   feeds the chunk bytes to the decoder through the crossbar without
   waiting for the verdicts.
#. The decoder forwards the requested line in the cycle it completes it,
   but only once every segment whose bytes it consumed to produce the line
   has passed its CRC. A failed verdict starts the error path instead.
   After the release the decoder drops the rest of the job and is free.
#. The line is merged into the buffer entry, R is sent in ID order, and
   the read deregisters from its epoch.

Deflate jobs on a busy lane
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A Deflate lane holds a current job and can take one next job. Each lane is
one slot of the Deflate pool, and the slot reports itself free to the
dispatcher as soon as its lane could take another job. For a busy lane
that is the moment when every beat of the current job is in, every segment
has a verdict without ``correcting`` set and the current job's tables have
been copied for its decode. From then on nothing more can arrive for the
current job, so the crossbar routes the slot's beats and verdicts by the
ticket of the job assigned last.

The next job's beats fill the lane's second 128-byte input ring, and the
header parser builds its tables into the second bank while the current
job decodes from its own copy. Once the ring is full the lane stops taking
beats. When the current job ends (its lines are out, its verdicts are in
and its queues are empty), the two swap in one cycle and the next job
starts to decode from its prepared tables. Its ticket goes back to the
jobs table only when it ends too.

Note that a lane takes beats only while its 128-byte ring has room, so
the current job's last beat is taken when its decode is within about 128
input bytes of the end. The overlap is therefore the time the decode needs
for those bytes plus the drain of its queues and lines, not the whole
decode. For example, reads of the last line of 1 KiB chunks, run back to
back on one lane in the unit testbench, took 488 cycles each alone and
410 each with next jobs (``make test-infl``). On the top level the next
job's stripe fetch (L plus about 24 cycles) also has to fit in that time
before its header can start.

A correction resend can reach a lane only for its current job or its next
job. A verdict with ``correcting`` set keeps the lane from taking a next
job, so the resend of a current job never meets one. A next job whose own
segment fails under correction gets its resend held at the lane until it
has become the current job and its first pass has drained. The resend
then restarts it from the checkpoint of the failing segment, which rebuilds
the tables if that segment holds part of the header.

Write
-----

#. ``rga_host`` accepts AW and W in any order (see Interface) and holds the
   write in one of 128 write trackers. A malformed or out-of-range write is
   answered once its W beats are in.
#. At the hazard table the write asks for the page's frame. If the page
   has none, the write waits until a free frame can be reserved for it.
   The write takes its place in page order when it gets its frame.
#. The write merges into the frame. A line written with all strobes set
   becomes full, and a partial write extends the line's byte mask. A
   whole-line write clears the line's poison.
#. B is sent once the merge is done. Writes stall only for a free frame.

Eviction
--------

#. ``rga_pbuf`` keeps at least ``FREE_FRAME_LOW`` frames free. It frees a
   frame by dropping a clean one that no request waits on, and makes clean
   frames by evicting dirty ones in least-recently-written order.
#. A frame that is not full is filled first if its page has a stored
   mode, or has ``poison`` set (see Fill). A frame of a zero-mode page
   treats its unwritten bytes as zero.
#. The frame streams to a free compressor, one whole line per page-buffer
   read, lines 0 to 63. A write that merges into a line after the stream
   has read it, up to the commit, marks the frame re-dirtied.
#. The compressor produces both token streams. The encoder measures the
   candidates, picks the mode by the Mode selection rule and asks
   ``rga_alloc`` for a slab of the candidate's class. A frame with
   poisoned lines skips the rule and is stored raw with n = 1 and its
   line-poison mask. A zero page needs no slab.
#. If no slab of that class can be had in any subchannel, the eviction is
   withdrawn. The compressor and the page's eviction slot are released,
   the frame stays dirty and the ``CAPACITY_LOW`` event is raised. The
   frame is not picked again until a slab has been released or a
   ``SLAB_LIMIT`` register has been raised, so command steps and other
   page operations go ahead meanwhile.
#. The write side of ``rga_integ`` inserts the CRCs, computes the check
   bytes, and hands the data and ECC stripes to the slab's ``rga_chan``.
#. When the stripe port has accepted every stripe, the commit goes through
   the hazard table. It updates the map entry, sends the slab the entry
   named at that moment to the deferred free, updates the statistics and
   marks the frame clean, or leaves it dirty if it was re-dirtied.

Each compressor takes one page per 512 cycles. The encoder runs three
512-cycle stages over four page-deep token buffer slots: receiving
tokens, code construction with mode selection, and serialization. The
fourth slot covers the time a Deflate-4K page's codes, header and first
table need after its last beat (about 600 cycles), so the serializer
never waits on them. Codes for the
1 KiB chunks are built as each 1 KiB histogram closes, and the serializer
moves at least 8 tokens per cycle.

Fill
----

A fill brings a stored page into its frame so the frame can be evicted
whole. It is started by an eviction of a frame that is not full and by a
poison request on a raw page, never by a read.

#. The page has at most one fill in flight. The fill sends one dispatcher
   job per chunk.
#. Each decoded line is written into the frame, but only into bytes the
   host has not written, whatever the interleaving with host writes.
#. If a chunk cannot be corrected, lines of it are marked poisoned in the
   frame. Of its lines that are not full, at least those the fill could
   not fill (for a raw chunk, the lines of its failing segments) and at
   most all of them are poisoned. If the page's entry is poisoned (any
   mode other than raw), nothing is read and every line that is not full
   is marked poisoned. For a raw page with a line-poison mask, the masked
   lines that are not full are marked poisoned.
#. The fill completes with a ``PAGE_OP_FILL_DONE`` at the hazard table, and
   the eviction goes on.

Poison conversion
^^^^^^^^^^^^^^^^^

A poison request whose map result finds a raw page still on the failing
slab converts the page.

#. The hazard table holds the page's barrier and stops its evictions from
   the request's placement until its map result, so no zero-range step or
   other eviction of the page comes in between.
#. The request then runs once more on the op lane. At stage A it goes to
   the page buffer as a write without strobes, which reserves the page's
   frame if it has none and marks the frame for eviction as a flush does.
   The write's completion is kept from the host.
#. The marked frame is offered at once, whatever the free-frame count.
   While any frame is marked, only marked frames are evicted.
#. Its eviction fills it. The fill meets the fault again and poisons the
   chunk's lines that are not full, and the eviction stores the page raw
   with n = 1 and the frame's poisoned lines as its line-poison mask.

Fill chunks compete with host reads for the decoders. The dispatcher
admits a fill chunk only when that puts no queued read's deadline at
risk. So that fills cannot starve, once the oldest fill chunk waiting
for a pool has waited 2048 cycles, at least one of every 8 assignments on
that pool goes to it.

Writes under sustained reads
----------------------------

A write waits only for a frame, and frames come back through evictions,
so under any read load a write is bounded by how long one eviction can
take. The slow part is the fill. Let T be the longest time a decoder keeps
a job, which the loaded target puts at four times the LZ4-4K idle bound,
4L + 672 (832 cycles at L = 40). A starving fill chunk waits for at most
7 read assignments, then stops the reads of its pool and takes the next
free decoder, which frees within two jobs, so it waits at most 9T once
starving. The chunks of one fill queue in order and the later ones are
already starving when the first is served. A four-chunk fill therefore
ends within 2048 + 36T cycles, and the eviction adds the compressor's three
512-cycle stages, the stripe writes (each stripe reaches the port within
296 cycles of entering the write queue) and the commit.

.. list-table:: Write bound under sustained reads
   :header-rows: 1
   :widths: 50 50

   * - Part
     - Cycles at L = 40
   * - Four-chunk fill, 2048 + 36T
     - 32,000
   * - Compressor and encoder, three stages
     - 1,536
   * - Stripe writes of a 65-stripe slab and the commit
     - about 400
   * - A write that waits for one eviction
     - within 34,000

A write whose page has a read held behind a zero-range step or a draining
commit also waits until that read is placed, and the writes behind it
wait too (see the hazard unit chapter). A read never waits behind a write
that has no frame: the write takes its place in page order only once its
frame is reserved, so reads accepted before that are placed first.

Error path
----------

A CRC failure leads to one ECC fetch, RS correction, a retry if needed,
and finally a poison request. The Error path chapter describes it.

Map cache
---------

A lookup that misses takes an MSHR, and the walker reads the page's
map-table stripe (``JOB_MAP_READ``), decodes its inline check bytes and
installs the line of four entries. A dirty victim line moves to the
write-back buffer and is written with ``JOB_MAP_WRITE``. Lookups and MSHRs
find a line in the write-back buffer until the stripe port has accepted
its write.

Deferred free
-------------

A slab released by a commit or a zero-range step is not reused until every
reader that was in flight when the entry stopped naming it has finished.
Readers register in the current epoch when they resolve a location and
deregister when done. A freed slab is tagged with the current epoch, the
epoch then advances, and the slab is released once no reader remains in
any epoch up to its tag. Nothing searches over readers.

Scrub
-----

With ``SCRUB_INTERVAL`` nonzero, a patrol takes one page step every
``SCRUB_INTERVAL`` cycles, walking pages 0 to ``HOST_PAGES - 1`` and
wrapping around. A step is a page operation at the hazard table. It skips
zero-mode pages and pages whose whole entry is poisoned, and otherwise
registers as a reader of the slab, reads every data and ECC stripe, and checks every codeword and CRC.
Stripes it corrected are rewritten (``JOB_SCRUB_WRITE``), and the step stays
a reader until the rewrite has been accepted. A page it cannot correct
gets a poison request as on the read path.

When the patrol reaches page 4g it also has ``rga_map`` check map-table
stripe g. The map unit fetches it like a miss and installs a corrected
line as dirty, so the normal write-back rewrites it. A line already in the
cache is skipped for that round, which avoids a scrub rewrite racing a
write-back of newer entries.

Commands
--------

Commands are started from the ``CMD`` register, and their visible effect
is given in the Interface chapter. Init runs with the host port closed
and turns every slab area back into fresh space. Flush marks the dirty
frames and map lines for eviction or write-back and counts them down.

Zero-range, flush and invalidate work page by page, and each page step is
a page operation at the hazard table. A step waits there until any
eviction or fill of its page has committed and every earlier read of the
page has resolved its location. A zero-range step then sets the entry to
zero mode, drops the frame and sends the old slab to the deferred free. A
frame under eviction or fill is never dropped by a command, and no
eviction of the page starts until the step has left the page buffer's
stage C, so an eviction after the step reads the page's new contents.
