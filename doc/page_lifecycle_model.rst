Page lifecycle model
====================

The ordering of a page's reads, writes, fills, evictions, commits, map
write-backs, deferred frees, command steps and poison requests is checked
in two small Murphi models before the hazard table, ``rga_pbuf`` and
``rga_map`` are written. The message model (``dv/model/rga_page_msg.m``)
follows each operation as a sequence of atomic messages, and any message
that arrives in a state that does not expect it is an error. The pipeline
model (``dv/model/rga_page_pipe.m``) follows the hazard-table, page-buffer
and map-cache pipeline cycle by cycle, with its RAMs, tags and forwarding
paths. Both are checked exhaustively with rumur at the smallest size where
requests collide, and ``make model`` runs them.

Message model
-------------

The model has two pages, two lines per page and two bytes per line. There
is one page-buffer frame, so a write to the second page must wait for the
first page's frame to be evicted, and two slabs, so an eviction can find
every slab taken and must withdraw. Each page's map entry sits in its own
map line and the map cache holds one line, so the two lines conflict in
one set.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - What the model keeps
   * - Host reads
     - One read tracker. A read takes its place at acceptance. A line held
       whole by the frame is a hit. Otherwise the frame's bytes and mask
       for the line are copied, the entry is resolved once its map line is
       cached, the read registers in the current epoch and reads the slab.
   * - Host writes
     - One write at a time. It takes its place when its frame is reserved
       (an existing frame of the page or a free one) and merges its bytes.
       Line 0 takes any strobe pattern and line 1 only whole lines.
   * - Frame
     - Page, dirty, re-dirtied, per-byte data and valid mask, per-line
       poison.
   * - Eviction
     - Lookup, fill (when the frame is not full and the entry is not
       zero), stream one line at a time, mode choice (zero, compressed, or
       raw with a line-poison mask), slab grant or withdrawal, stripe
       writes, map commit, frame commit.
   * - Map
     - One cached line with a dirty bit, a one-entry write-back buffer and
       the DRAM table. The walker read and the install are one step, and it
       takes the line from the write-back buffer when the line is there.
   * - Slabs
     - State (free, written, in use, retired), owner, data, line-poison
       mask and a broken flag set by the environment.
   * - Deferred free
     - Two epochs, a reader count per epoch and a one-entry free queue.
   * - Zero-range
     - A command over page 0, page 1 or both, one step per page.
   * - Poison
     - A read that finds its slab broken posts a poison request with the
       page and slab, and stays a reader of the slab until the request is
       applied. On a compressed page the request sets the poison bit if
       the entry still names the slab. On a raw page it marks the frame
       dirty (allocating one if needed), so a fill and an eviction store
       the page again with a line-poison mask.

Only byte 0 of line 0 of page 0 carries changing data. Each write of that
byte flips it between 1 and 2, so the new value always differs from the
one it replaces. Every other written byte is 1, so any written page still
needs a slab. Because pages and bytes are symmetric, a data fault shows on
the tracked byte. This keeps the data out of the state space.

The full model does not finish in five minutes, so the Makefile runs it in
five configurations, each with its own budget of host operations,
zero-range commands and slab faults (see Runs).

Pipeline model
--------------

The pipeline model has two pages of one line of two bytes, one frame,
three slabs and one read tracker. Byte 0 of each page carries the flipping
value and byte 1 is written as 1. Each ``cycle`` rule clocks the whole
pipeline. A host read and one op can enter stage A in the same cycle, and
the read is ordered first. The op lane takes a host write, a fill write,
an eviction commit, a map-line install or a frame drop, in any order the
arbiter likes. Everything outside the pipeline (walker reads, write-back
acceptance, slab reads, deferred free, eviction start, stream and store)
happens between cycles in any order.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - A
     - Hazard-table acceptance (the page-order point). Frame tags and map
       tags are looked up in registers. The page-buffer line RAM and the
       map entry RAM are read. A write reserves or allocates its frame. A
       commit checks that no earlier read of its page is unresolved and
       sets the map line's dirty bit. An install takes its way and
       reserves its victim in the write-back buffer.
   * - B
     - RAM data arrive and are overlaid with the forwarded words. A write
       merges its bytes, a fill merges slab bytes into unwritten bytes, a
       commit reads the old entry, and an install fills its write-back
       buffer entry. A read decides hit or miss, copies the frame bytes,
       and resolves its entry (map hit, write-back buffer hit or MSHR),
       registering in the epoch of the start of the cycle.
   * - C
     - Whole-word RAM writes. A write sets dirty, and sets re-dirtied when
       the stream has already read the line. A commit writes the entry,
       retires the old slab and marks the frame clean or keeps it dirty.
       An install writes the entry and resolves the reads waiting on its
       MSHR.

Both RAMs follow ``rga_ram_1r1w``, whose read of an address written in the
same cycle returns the old word. A word seen at stage B is therefore the
RAM output, overlaid first by the op that wrote in the previous cycle and
then by the op writing in this cycle.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Property
     - How it is checked
     - Model
   * - Data
     - Every read, hit or miss, returns for each byte the value of the
       latest write placed before it (zero after a zero-range step), taken
       from a reference page updated at each write's place in order. A
       frame never holds a byte that differs from the reference.
     - both
   * - Poison
     - A poison bit is set only on an entry whose slab failed. A read gets
       SLVERR only if its slab failed or its line was lost and has not
       been written whole since. A poisoned frame line is a lost line.
     - message
   * - Ownership
     - No slab is free while an entry, a reader, a fill or an eviction
       holds it, no two pages share one, a slab is retired only from use
       and freed only from retirement, and the epoch counts always equal
       the registered readers.
     - both
   * - Order
     - The entry that a lookup finds is always the latest one written
       (checked against a reference entry per page), commits and command
       steps find their page's own frame, and a map line is never
       installed twice.
     - both
   * - Deadlock
     - Rumur liveness: from every reachable state, a state with no request
       outstanding (reads, writes, evictions, commands, poison requests and
       MSHRs all idle) is reachable.
     - both

The liveness check shows that nothing can wedge. It does not show that a
request is served under a fair schedule, because a cycle that starves one
request and returns to its start is not reported.

Runs
----

Each run is a copy of a model with its budget constants set by ``sed``.
The figures below are from one ``make model`` with two verifier threads on
a shared, heavily loaded machine, so an idle machine will be faster. The
time includes the liveness pass. Compiling the C adds about 15 s per run,
and the whole ``make model`` took 6 min 19 s.

.. list-table::
   :header-rows: 1
   :widths: 18 38 16 14 14

   * - Run
     - Budget
     - States
     - Rules fired
     - Time
   * - ``msg_order``
     - 3 writes, 1 read, no zero-range, no fault
     - 797,190
     - 2,429,043
     - 27 s
   * - ``msg_zero``
     - 3 writes, no read, 1 zero-range, no fault
     - 777,836
     - 2,267,159
     - 19 s
   * - ``msg_zero_read``
     - 2 writes, 1 read, 1 zero-range, no fault
     - 615,380
     - 1,994,406
     - 24 s
   * - ``msg_poison``
     - 3 writes, 1 read, no zero-range, 1 slab fault
     - 4,872,504
     - 14,969,723
     - 160 s
   * - ``msg_poison_reads``
     - 2 writes, 3 reads, no zero-range, 1 slab fault
     - 1,484,153
     - 4,225,503
     - 35 s
   * - ``pipe``
     - 2 writes, 3 reads
     - 484,273
     - 1,426,137
     - 13 s

All six runs report no error. Each run fails ``make model`` if the
verifier reports an error or runs past five minutes.

What the models leave out
-------------------------

* Scrub, init, flush and invalidate. Scrub registers as a reader like a
  host read, and the other commands are page steps like zero-range.
* More than one read tracker in the message model, reads together with a
  zero-range step and three writes in one run, and three reads together
  with three writes and a fault. The runs split these cases so each
  finishes in time.
* More than one slab fault per run, so a poison request on a raw page (a
  second fault, on the page's raw slab) is modelled but not reached.
* Lines and chunks beyond two, CRC segments, the error path inside
  ``rga_integ``, decoders and the dispatcher. A fill is one step per page.
* In the pipeline model: zero-range, poison, more than one way and more
  than one MSHR per page, and the map line's four entries. Eviction start
  and the fill's source entry use the architectural entry directly rather
  than a lookup through the pipeline.
* Reset. The models start from the state after init.

Decisions
---------

These are the points where the architecture left a choice. Each goes into
the specification as stated.

#. A zero-range step takes its place in page order when it enters the
   hazard table. Later requests to that page wait behind it, and no new
   eviction of the page starts. It executes once the page has no eviction
   or fill in flight and every earlier read has resolved, then sets the
   entry to zero, drops the frame (dirty or not) and retires the old slab.
#. A poison request waits for the page's eviction and fill and for
   earlier reads to resolve, like rule 3 of Ordering. It does not hold up
   host requests, but no new eviction of the page starts while it waits.
#. A poison request on a raw page needs a frame. It waits for a free frame
   when the page has none.
#. A read whose slab fails posts one poison request. A read that fails
   because the entry is already poisoned or its line is in the mask posts
   none. The read's SLVERR goes out once its request is queued.
#. A read whose slab fails stays registered as a reader of that slab (its
   epoch count is kept) until its poison request has been applied or
   logged. Otherwise the slab can be freed and handed back to the same
   page by a later eviction before the request is applied, the location
   comparison matches, and good new data is poisoned. The verifier found
   this case (see Counterexamples and directed tests).
#. A line whose bytes are all host-written is no longer poisoned, whether
   one full-strobe write or several partial writes filled it.
#. A retired slab enters the deferred-free queue tagged with the current
   epoch, and the epoch then advances. A reader counts in the epoch that is
   current when it resolves its entry. The head of the queue is freed when
   its epoch's count is zero, which also means every older epoch has
   drained. A commit or zero-range step that would retire a slab waits
   while the queue is full.
#. A withdrawn eviction leaves the frame dirty and clears its re-dirtied
   flag. It is retried whenever the frame is next chosen.
#. The eviction's stream treats unfilled bytes as zero only when the entry
   was zero at the lookup. Otherwise every unfilled byte belongs to a
   poisoned line.
#. Page-buffer and map RAM words seen at stage B are forwarded from the op
   that wrote in the previous cycle and from the op writing in this cycle
   (see Pipeline model). Without this a read or a partial write right
   behind a write to the same line sees the old word, because the RAM
   wrapper has no write mask and reads the old word on a collision.
#. A commit sets the map line's dirty bit at stage A. Set at the RAM
   write, an install of a conflicting line accepted in the next two cycles
   would evict the line as clean and lose the commit.
#. An install reserves its victim's write-back buffer entry at stage A and
   fills it at stage B. Walker reads of that page wait while the entry is
   reserved, because for that one cycle the line is in neither the tags
   nor the buffer and the DRAM copy is stale.
#. A write's re-dirtied decision is made at stage C from the stream's
   progress. Made at acceptance, a write accepted before the stream reads
   its line but merged after it would be missed by both the stream and
   the re-dirty flag.
#. An MSHR stays allocated until its install writes at stage C, and a miss
   on a page whose MSHR is installing attaches to it.
#. A read registers at stage B in the epoch of the start of the cycle, and
   a commit retires at stage C. A read and a commit of the same page
   accepted in the same cycle are therefore safe without a comparison:
   the read resolves the old entry one cycle before the retire and counts
   in the epoch the old slab is tagged with. The model keeps the stall of
   rule 3 for that case anyway, and a variant without it finds no error.
   The hazard table may drop that comparison only if it keeps this
   timing.

Counterexamples and directed tests
----------------------------------

One counterexample came from the models as first written. Page P is
stored in slab S0 and a read of P resolves S0. The host writes P again, and
P's eviction is granted S1. S0 then fails, the read gets SLVERR and lets go
of S0, and the commit points P at S1 and retires S0. A write during that
eviction re-dirtied the frame, so P is evicted again, and since S0 has been
freed by now, it is granted S0 and commits. Only then is the read's poison
request applied. The entry names S0 again, so the comparison of rule 10 in
Ordering matches and good new data is poisoned. Keeping the failed read
registered until its request is applied closes this (see Decisions). It
becomes the directed test ``top_poison_slab_reuse`` (new): with a slab
limit of two slabs of the page's class, an uncorrectable read of the page
while the host keeps writing it so that its evictions run back to back,
then a read of every line, which must return the latest data with OKAY.

With the decisions above, neither model finds an error. The variants
below are deliberate test bugs, one-line changes that ``make -C dv/model
mutants`` applies to a copy in ``build/model/mutants/``. Each must make the
verifier report an error, and each error trace becomes the directed
top-level test named beside it.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Variant (run)
     - Change and what the verifier reports
     - Directed test
   * - ``r1_stale_map_read`` (``msg_order``)
     - The walker reads DRAM even when the line is in the write-back
       buffer. A lookup finds an entry older than the latest one.
     - ``top_map_thrash``: commit, conflicting lookup, re-read of the page
       with the write-back held at the stripe port
   * - ``r2_zero_during_evict`` (``msg_zero``)
     - The zero-range step does not wait for the page's eviction. The
       stream reads a frame that now belongs to the other page.
     - ``top_zero_range_during_evict``
   * - ``r3_read_ignores_frame`` (``msg_order``)
     - A read miss does not copy the frame's bytes. A read after a partial
       write returns the slab's old byte.
     - ``top_read_after_partial_write``
   * - ``rule6_fill_overwrites`` (``msg_order``)
     - The fill writes every byte. A frame byte differs from the page.
     - ``top_partial_write``: partial write, eviction with fill, read back
   * - ``r5_no_redirty`` (``msg_order``)
     - A write after the stream does not re-dirty the frame. The frame is
       marked clean and dropped, and a later fill brings the old byte back.
     - ``top_evict_write_race``
   * - ``r6_poison_any_location`` (``msg_poison_reads``)
     - A poison request ignores the failed location. The new, good slab's
       entry gets the poison bit.
     - ``top_poison_race``
   * - ``r6_poison_slab_reused`` (``msg_poison``)
     - The failed read lets go of its slab at once. The slab is reused by
       the same page and the new entry gets the poison bit.
     - ``top_poison_slab_reuse`` (new)
   * - ``rule3_commit_before_resolve`` (``msg_order``)
     - The commit does not wait for earlier reads. A read waiting on its
       map line resolves an entry committed after its place.
     - ``top_map_thrash`` with a read held on a map miss while the page
       commits twice
   * - ``rule4_free_ignores_readers`` (``msg_order``)
     - The deferred free ignores the epoch count. A slab is freed while a
       read still holds it.
     - ``top_old_slab_read``
   * - ``r9_fill_poisons_written_line`` (``msg_poison_reads``)
     - A failed fill poisons every line, including one the host wrote
       whole after the fault. A frame line is poisoned although its data
       was never lost.
     - ``top_poisoned_page_write``
   * - ``case3_evict_holds_page`` (``msg_zero``)
     - An eviction without a slab waits instead of withdrawing. A
       zero-range step of that page waits for it for ever (liveness).
     - ``top_capacity_exhausted``
   * - ``zero_before_reads_resolve`` (``msg_zero_read``)
     - A zero-range step does not wait for earlier reads. A read placed
       before the step returns zeros.
     - ``top_zero_range_read_race`` (new): read of a page on a map miss,
       then zero-range of that page
   * - ``pipe_no_pbuf_forward`` (``pipe``)
     - No page-buffer forwarding. A merge or a read at stage B uses a word
       without the write ahead of it.
     - ``top_pbuf_back_to_back`` (new): partial writes to one line in
       consecutive cycles, then a read of it in the next cycle
   * - ``pipe_no_map_forward`` (``pipe``)
     - No map forwarding. A commit or read right behind another map write
       uses the old entry.
     - ``top_map_commit_then_read`` (new): eviction commit, then a read of
       the same page in each of the next three cycles
   * - ``pipe_dirty_at_merge`` (``pipe``)
     - The dirty bit is set at stage C. A conflicting install evicts the
       committed line as clean and the commit is lost.
     - ``top_map_commit_victim`` (new): commit, then a miss on a page in
       the same set within two cycles, then a read of the first page
   * - ``pipe_victim_not_reserved`` (``pipe``)
     - The walker may read while the victim entry is reserved. It takes
       the buffer entry before the entry has arrived.
     - ``top_map_victim_refetch`` (new): install over a dirty line and a
       miss on the victim page in the next cycle
   * - ``pipe_redirty_at_accept`` (``pipe``)
     - The re-dirtied decision is made at stage A. A write merged after the
       stream read its line is lost.
     - ``top_evict_write_race`` with the write accepted the cycle before
       the stream reads the line

Running
-------

``make model`` builds and runs the six configurations (rumur, then C
compiled with ``-O2 -mcx16``, then the verifier under a five-minute limit)
and fails on any error or time-out. ``make -C dv/model mutants`` runs the
deliberate variants and fails if any of them passes. Logs and error traces
are in ``build/model/``. The Debian package ``rumur`` provides the tool.
