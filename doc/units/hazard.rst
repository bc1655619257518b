rga_host hazard table
=====================

The hazard table is the part of ``rga_host`` where the operations of a
page are put in order. Host reads, host writes and the internal page
operations (eviction start, frame drop, fill completion, withdraw,
eviction commit, zero-range step, poison request and scrub step) each
take a place in page order at stage H. The next cycle they leave as
stage A toward ``rga_pbuf`` and ``rga_map``. Page order is the order of
placement at H, and within one cycle the read comes first.

Operation
---------

Each cycle stage H works on two lanes. The read lane takes the next host
read in AR order, or a parked read (see below). The op lane takes either an entry-changing operation
whose wait is over, or one new request from eight sources (write, victim,
withdraw, fill done, commit, zero-range step, poison request, scrub
step). The source to check is picked one cycle ahead, round robin over
the sources valid then, so the lane starts from a register rather than
from the request valids. A source that is alone keeps being picked, so a
write stream still goes at one per cycle. Each lane looks its page up in a CAM of page
slots (64 slots, 28-bit page tags), so there is no search over trackers or
RAM. Both lanes are registered as stage A, so ``rga_pbuf`` and ``rga_map``
see a read and an op in the same cycle, with the read ordered first.

A slot exists while its page has something in flight: unresolved or
parked reads, an eviction, or a zero-range step or poison request waiting
or still at stages A to C. It holds the
state below. A slot whose state is all clear is free, and its tag is
simply overwritten by the next page that needs one.

.. list-table:: Slot state
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``page``
     - Page tag, compared by both lanes
   * - ``unresolved[2]``
     - Reads and scrub steps placed but not yet resolved, one count per
       generation
   * - ``generation``
     - Generation that new reads count in
   * - ``evict``
     - An eviction of the page is in flight (started, not yet committed or
       withdrawn). A fill is part of its eviction.
   * - ``barrier``
     - A commit, zero-range step or poison request has opened a new
       generation and waits for the old one to drain
   * - ``parked``
     - Reads of the page parked beside the read lane and not yet placed
       again (up to 256)
   * - ``hold``
     - A zero-range step waits. Later reads, writes, scrub steps and
       victims of the page are held at H.
   * - ``drain``
     - A commit waits for both generations (see below). Later reads and
       scrub steps of the page are held at H.
   * - ``no_evict``
     - A zero-range step waits, or has executed and is still at stage A, B
       or C. A poison request waits, has not yet had its map result or run
       its conversion, or its conversion is still at stage A, B or C. No new
       eviction starts and no frame of the page is dropped.

Reads and generations
^^^^^^^^^^^^^^^^^^^^^

A read counts into its slot's current generation when it is placed, and
counts out when ``rga_map`` reports it resolved. Every reader (the 256
read tags plus one scrub reader) remembers its slot and generation in a
flop table indexed by reader, so the count-out needs no search.

A commit, zero-range step or poison request flips the generation of its
page when it is placed and then waits only for the old generation to
drain. Reads placed after it count in the new generation and do not hold
it up. For example, page 5 has reads R1 and R2 parked on a map miss in
generation 0 when its commit arrives. The commit flips page 5 to
generation 1 and waits. A stream of reads R3, R4 and so on of page 5 keeps
coming in generation 1, and the commit executes as soon as R1 and R2 have
resolved. Reads R3 and later may resolve the old entry before the commit
reaches stage A, which is harmless because they register as readers of
the old slab before the commit retires it.

Only one barrier per page can be open, because both generations are in
use while it waits. A commit that finds a zero-range step or poison
request already waiting on its page cannot flip, so it waits for both
generations and sets ``drain``, which holds new reads of the page until
the commit executes. Without the drain, a read of the page in every cycle
keeps both counts above zero, and the commit and the poison request that
waits for its eviction both starve. The test found exactly this with a
hot page read at full rate.

Parked reads
^^^^^^^^^^^^

A host read whose page is held (a waiting zero-range step or a draining
commit) leaves the read lane and is parked, so the host can offer the next
read at once. For example, page 7 has a zero-range step waiting for its
eviction when read R1 of page 7 arrives, followed by R2 of page 9. R1 is
parked, and R2 is placed in the next cycle instead of waiting for the
eviction to commit.

Parked reads are kept in one list per slot, linked through two RAMs
indexed by read tag (``rga_ram_1r1w``, 256 entries each): the line of each
parked read, and the tag of the next read in its list. A slot holds its
list's head and tail tags and a ``parked`` count. Because a read tag is
parked at most once, the lists have room for all 256 reads at once, and
a held read never waits in the lane for room in the park. The page of a
parked read is its slot's page, which stays put because a slot with
``parked`` above zero is live.

Each cycle the park picks, from registers, the lowest slot that has a list
and is no longer held. Its head read goes back into the read lane in the
next cycle, ahead of the host's read, with the line read from the RAM.
The head moves to the next tag in that cycle, when the link RAM returns
it. A slot is picked only while no parked read is in the lane, so the
cycle after a parked read leaves belongs to the host, and a page released
with many parked reads takes every other cycle of the lane until its list
is empty. A read that goes back is looked up again like any read, so a
page held again in the meantime simply parks it again at the tail of its
list. Pushes go to held slots and picks to released ones, so a push and a
pick never meet on one list in one cycle, but a push can meet the head
update of the previous pick, which the list update handles. Reads of one
page may be placed out of AR order this way, which changes nothing,
because reads do not change a page.

Writes need more care. The front end presents only writes older than
every read it still holds, and a parked read has already left it. A
write of a page whose slot has ``parked`` above zero is therefore not
placed (``park_write_clash``) until every parked read of the page has
been placed, so no write changes the data of an earlier read. The write
page is compared with the slot pages for this in a compare of its own,
beside the op lane's CAM. The count
drops when a read is placed, not when it is picked, so a read on its way
back still holds the write. Because writes are placed in AW order, such a
write holds the writes behind it until the read's page is released. A
parked read has no place in page order yet, so it neither counts in a
generation nor holds a drop, exactly as if it waited in the lane.

A read still waits in the lane when it needs a new slot and all slots are
live, and then the reads behind it wait with it. That is the table's own
capacity (64 pages with something in flight).

Entry-changing operations
^^^^^^^^^^^^^^^^^^^^^^^^^

Commits, zero-range steps and poison requests are placed into one engine
each (one of each in flight across all pages) and executed later on the op
lane, ahead of new requests.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Operation
     - Waits for
     - Blocks while waiting
   * - Eviction commit
     - Old generation drained (both generations behind a pending zero-range
       step or poison request)
     - Nothing, or new reads of the page when it waits for both
       generations. It clears ``evict`` when it executes.
   * - Zero-range step
     - Old generation drained, no eviction in flight
     - Every later request of the page, and new evictions and drops until
       it has left stage C
   * - Poison request
     - Old generation drained, no eviction in flight, and
       ``pbuf_haz_frame_ready`` (a raw page needs a frame)
     - New evictions and drops, and new zero-range steps and commits,
       until its map result. After a conversion, new evictions and drops
       until the conversion has left stage C

``haz_csr_zero_done`` pulses in the cycle a zero-range step is at stage A.

A poison request keeps ``barrier`` and ``no_evict`` set after it executes,
until ``map_haz_poison_done``. When the result comes with
``map_haz_poison_convert`` (the entry was raw and named the failing slab),
the engine executes once more, as ``HAZ_OP_CONVERT``, with the same wait
for no eviction and a frame credit. That execution clears ``barrier`` at
once and ``no_evict`` once it has left stage C, through the same release
as a zero-range step. Otherwise the result clears both bits directly,
through a port of the slot flags of its own that nothing else uses in that
cycle. The result comes at least three cycles after the request entered
stage A, so the request has left stage C by then. A
``HAZ_OP_CONVERT`` goes to the page buffer as a write without strobes,
which reserves and marks the page's frame. Its line is in a bank other
than that of the read the lane may place beside it, so the page buffer
never has to refuse it. A zero-range step or eviction of the page
therefore never comes between the request and its conversion.

A poison request can wait in its engine for a whole eviction of its page,
and the next request waits at the poison port until then. The front end
therefore feeds the port from a queue and takes every request off the
memory side at once, so no error path waits for this engine while it holds
a fill that the eviction needs (Front end chapter, Poison requests).

Epochs
^^^^^^

A reader registers with the deferred free (``reader_alloc_enter``) in the
cycle its resolution is accepted, if the resolution says it will read a
slab, and the epoch it gets is kept in the reader table. Its leave is
passed to ``reader_alloc_leave`` in the same cycle with that epoch. The
B-stage resolution port always has priority, and the MSHR port is held
for a cycle only when both would register at once, because the epoch
counter takes one reader per cycle.

A poison request that names its reader takes over that reader's
registration when it is placed. The reader's own leave is then ignored,
its tag can be reused at once, and the epoch is released only after
``rga_map`` reports the request applied or logged
(``map_haz_poison_done``). Otherwise the slab could be freed and granted
to the same page before the location check, which then poisons good data
(the slab-reuse counterexample of the Page lifecycle model chapter).

Frame drops
^^^^^^^^^^^

A victim offer of kind ``VICTIM_DROP`` is placed only when no read or op
of its page was placed in this cycle or the three before, so nothing of
the page is still at stage A, B or C, and no eviction, zero-range step or
poison request of the page is pending. This is rule 5 of the Ordering
chapter with the pipeline model's definition of a request in flight, plus
one cycle of margin.

Page-buffer rules
^^^^^^^^^^^^^^^^^

``rga_pbuf`` takes stage A without a ready, so the table places only what
the page buffer can take in the next cycle.

* A write is not placed in a cycle in which the read lane places a read
  whose line uses the same page-buffer bank (``line[2:0]``), because a bank
  has one read port. The write goes a cycle later. Reads keep priority,
  and the front end presents only writes older than every waiting read,
  so writes cannot starve.
* A zero-range step executes only when no op of its page was placed in the
  last three cycles. The page buffer drops the frame at stage A, which it
  can only do with no write of the frame left in its stages B and C. The
  check uses registers only.
* A zero-range step or poison request keeps ``no_evict`` of its page set
  until it has left stage C, although it clears ``hold`` and ``barrier``
  when it executes. The page buffer starts an eviction in the cycle its
  victim is placed, so an eviction placed while the step is at stage A, B
  or C could stream the frame that the step drops at stage A, and later
  commit the old data over the zero page. For example, a zero-range step
  of page 4 executes in cycle t, and the eviction offer of page 4 that was
  refused behind it is placed in t+4. A three-stage pipeline of the
  executed steps' slots clears ``no_evict`` from registers, and skips a
  slot that a newer step has taken in the meantime, so the victim check
  itself is unchanged. Pages with only reads or writes in flight are not
  held. A frame drop needs no such wait, because the page buffer drops the
  frame in the cycle the drop is placed.
* A write is placed only with ``pbuf_haz_frame_ready``, the page buffer's
  frame credit for the next cycle.

Ports
-----

All requests are valid/ready. A request's ready depends on its valid,
because the op lane picks one valid source per cycle. Except for victim
offers, a source must keep valid and payload until ready. The page
buffer may take a victim offer back before it is accepted.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Port
     - Dir
     - Meaning
   * - ``host_haz_read_*``
     - in
     - ``host_read_req_t`` in AR order. Placed without regard to writes.
   * - ``host_haz_write_*``
     - in
     - ``host_write_req_t`` in AW order. Placed only with
       ``pbuf_haz_frame_ready``.
   * - ``pbuf_haz_victim_*``
     - in
     - ``haz_victim_t``, evict a dirty frame or drop a clean one
   * - ``pbuf_haz_withdraw_*``, ``pbuf_haz_fill_done_*``
     - in
     - ``haz_frame_op_t`` of an eviction in flight
   * - ``commit_haz_*``
     - in
     - ``rga_pkg::evict_commit_t`` once every stripe has been accepted
   * - ``csr_haz_zero_*``, ``haz_csr_zero_done``
     - in, out
     - Zero-range page step and its completion pulse
   * - ``integ_haz_poison_*``
     - in
     - ``haz_poison_req_t`` with the failing subchannel, start stripe and
       reader
   * - ``chan_haz_scrub_*``
     - in
     - Scrub page step. One is in flight at a time.
   * - ``pbuf_haz_read_ready``, ``map_haz_read_ready``
     - in
     - Room for a read presented at stage A in the next cycle
   * - ``pbuf_haz_op_ready``, ``map_haz_op_ready``
     - in
     - Room for an op presented at stage A in the next cycle
   * - ``pbuf_haz_frame_ready``
     - in
     - A frame can be reserved by a write or a poison request at stage A
       in the next cycle
   * - ``haz_pipe_read_valid_a``, ``haz_pipe_read_a``
     - out
     - ``haz_read_t`` at stage A, registered
   * - ``haz_pipe_op_valid_a``, ``haz_pipe_op_a``
     - out
     - ``haz_op_t`` at stage A, registered. ``kind`` is ``haz_op_e``, whose
       codes match ``rga_pkg::page_op_e`` where both have the operation.
   * - ``map_haz_resolve_valid_b``, ``map_haz_resolve_b``
     - in
     - ``haz_resolve_t`` for a read resolved at stage B, always accepted
   * - ``map_haz_resolve_*``
     - in
     - ``haz_resolve_t`` for a read or scrub step resolved from an MSHR
   * - ``map_haz_poison_done``
     - in
     - The issued poison request has been applied or logged
   * - ``map_haz_poison_convert``
     - in
     - With ``map_haz_poison_done``: the request found a raw page on the
       failing slab, and its conversion is to run
   * - ``read_haz_leave_valid``, ``read_haz_leave``
     - in
     - A registered reader no longer needs its slab
   * - ``reader_alloc_enter``, ``alloc_reader_epoch``,
       ``reader_alloc_leave``, ``reader_alloc_leave_epoch``
     - out, in, out, out
     - Epoch registration, as ``rga_alloc_epoch`` defines it
   * - ``haz_top_busy``
     - out
     - A slot, engine, reader or stage A is in use

The room inputs are credits. A high value in cycle t promises that the op
issued at H in t is accepted at stage A in t+1, so the consumer must count
the one op that may already be on its way. Nothing is placed in reset or
in the first cycle after it.

What the other units must provide
---------------------------------

* Exactly one resolution per placed read and scrub step, with ``stored``
  set when it will read a slab (a page-buffer miss on a stored, not wholly
  poisoned entry). A scrub step resolves on the MSHR port.
* A read tag placed again only after its previous read has resolved. The
  host frees a tag after the read's last R beat, and a read answered by
  its frame alone (a page-buffer hit or a poisoned line) completes only
  once the front end has passed its resolution to the host as well. The
  reader checker asserts this at placement (``read_reader_free_a``).
* A leave for every reader that was registered. A read that posts a
  poison request must send its leave only after the cycle in which the
  request has been accepted here (a checker asserts that the two never
  meet in one cycle).
* Stage A taken in order, the read before the op of the same cycle,
  including entry changes parked behind a map miss.
* A withdraw or commit only for an eviction that was accepted here, and
  at most one of them per eviction.

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Contents
   * - ``rga_host_hazard_pkg.sv``
     - Op codes, request and stage-A structs, slot and engine state
   * - ``rga_host_hazard.sv``
     - Both lanes, the op's slot changes, stage A
   * - ``rga_host_hazard_slots.sv``
     - Slot state, unresolved counts and their next state
   * - ``rga_host_hazard_release.sv``
     - Delayed ``no_evict`` release after stage C
   * - ``rga_host_hazard_engines.sv``
     - Commit, zero-range and poison engines, their execution and stage-A
       payload
   * - ``rga_host_hazard_window.sv``
     - Pages still at stages A to C, for drops and zero-range steps
   * - ``rga_host_hazard_park.sv``
     - Parked-read lists and their wake-up
   * - ``rga_host_hazard_readers.sv``
     - Reader table, resolutions, epoch enter and leave, poison hand-over
   * - ``*_checker.sv``, ``rga_host_hazard_bind.sv``
     - Assertions
   * - ``hazard.f``, ``hazard_lint.f``
     - File lists

The checkers assert that held requests keep their payload, that a page has
at most one slot, that a count never goes below zero, that a withdraw or
commit finds its eviction, that every engine keeps its slot and flags,
that no read is placed under a zero-range hold or a draining commit, that
a read is parked only when it is not placed and a write of a parked page
is never placed, that a parked read goes back to a slot that counts it,
that a push and a pick never meet on one slot and a pick is followed by
the read in the lane, that
``drain`` belongs to the waiting commit, that no eviction starts while a
zero-range step or poison request of its page is at stage A, B or C, that
stage A only follows announced room, and that every resolution is of a
pending reader.

Test
----

``make test-hazard`` runs ``dv/hazard/tb_hazard.sv`` with 8 slots against
behavioural stand-ins for the page buffer, the map (resolution at B or
after a random MSHR delay), the deferred-free epochs and the command and
error-path sources. Every input has random valid timing and every room
input is random. The scoreboard keeps page order from the handshakes and
checks:

* that stage A carries exactly the accepted reads, each once and with its
  payload, and the placed ops one cycle after placement, with a read placed
  in a cycle ahead of that cycle's op;
* that no write is placed while a read of its page accepted in an earlier
  cycle is still parked, that no parked read waits more than 4000 cycles,
  and that reads of other pages are placed past a parked read;
* that a commit, zero-range step or poison request reaches stage A only
  after every read of its page placed before it resolved at least two
  cycles earlier, and the last two only with no eviction in flight;
* that nothing of a page is placed behind its waiting zero-range step,
  and no eviction or drop behind its poison request;
* at most one eviction per page, drops only with nothing of the page at
  stage B or C, and eviction starts only with no zero-range step or poison
  request of the page at stage A, B or C;
* that every stored resolution registers once, every leave releases the
  epoch it registered with, a poison request's epoch is released only
  after ``map_haz_poison_done``, and registrations equal releases after
  each drain;
* that no request waits more than 4000 cycles and no engine more than
  4000 cycles after its placement;
* in the held-page phase, that no read waits more than 64 cycles at the
  port, that more reads are parked at once than the four entries of the
  earlier park, and that reads of free pages are placed past parked ones;
* that nothing is accepted during reset.

Phases run mixed traffic on four pages, a reset in mid-traffic with
requests from the first cycle after it, a hot page read in nearly every
cycle while its commits, zero-range steps and poison requests must pass
(once with random room downstream and once with full room, so the page is
read in every cycle), 32 pages on 8 slots with long map misses and a
second reset, held pages, and read and write streams for the placement
rate. In the held-page phase pages 0 to 7 are held in turn, each by a
zero-range step waiting for its eviction and by the eviction's commit
draining behind it. Four reads in ten go to the held page and the rest to
pages 8 to 10, with random room downstream. Only two pages can be held at
once, because there is one zero-range engine and one commit engine, so
the phase parks many reads of one page rather than one read each of
many pages, and the lists of pages released earlier drain while the next
page is held. The testbench has 48 read tags, and all 48 were parked at
once. The same testbench on the earlier four-entry park fails this
phase, with reads of held pages waiting at the port until the zero-range
step ran.

Two directed cases follow the mixed phase, one with a zero-range step and
one with a poison request. A read of page 2 waits on a map miss, the step
of page 2 is placed behind it, and an eviction of page 2 is offered and
refused. When the read resolves, the step executes in cycle t, and in t+1
the eviction offer is the op lane's candidate with the page's slot bits
already clear. The case fails if this timing is not reached, or if the
eviction is placed less than three or more than four cycles after the
step reached stage A. The run takes about 20 s to build and 5 s to
simulate.

.. list-table:: Results (seed 11)
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Result
   * - Read placements per offered cycle, no backpressure (target 1)
     - 3000 of 3000
   * - Write placements per offered cycle, no backpressure (target 1)
     - 2999 of 3000 (the first write of the stream waits for its pick)
   * - Longest wait of an entry-changing op after placement (bound 4000)
     - 302 cycles
   * - Longest wait of a request for acceptance (bound 4000)
     - 1664 cycles
   * - Commits, withdraws, drops, zero-range steps, poison requests
     - 611, 167, 380, 1114, 1567
   * - Scrub steps, reads waiting on a map miss
     - 1641, 11223
   * - Epoch registrations and releases after the hot-page phases
     - 22230 and 22230 (706 of them held by poison requests)
   * - Reads parked behind their page, longest park
     - 11599, 269 cycles
   * - Reads placed while a read of another page was parked
     - 7363
   * - Held-page phase: pages held in turn, most reads parked at once
     - 498, 48 (every tag of the testbench)
   * - Held-page phase: reads of free pages placed past parked reads
     - 4046
   * - Held-page phase: longest wait of a read at the port (bound 64)
     - 11 cycles
   * - Directed cases: eviction placed after the zero-range step or poison
       request reached stage A (bound 3 to 4)
     - 3 cycles, 3 cycles

Twelve one-line faults were tried against the test by hand (commit not
waiting for reads, wrong wait generation, all reads in generation 0, no
zero-range hold, no commit drain, evictions behind a poison request,
zero-range step past an eviction, an op of a new page not sharing the
read's new slot, no poison hand-over, poison epoch released before the
request was applied, drops ignoring the pipeline, ``no_evict`` cleared
as the step executes). Each one fails the test, the two read holds and
the slot sharing through the checkers and the rest through the
scoreboard.

Timing
------

The unit was synthesized with the flow of the Synthesis chapter (Large
build, ASAP7 slow corner, 2220 ps, a fifth of the period for each port,
before placement). The first run, on a revision that placed the op lane
from an eight-way pick in the same cycle and let the reader leave depend
on a poison hand-over in that cycle, missed by 870 ps. The source is now
picked a cycle ahead and the leave no longer waits for the hand-over.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Revision
     - Cells
     - Worst slack
     - Worst path
   * - Before the page-buffer rules
     - 53,874
     - -65 ps
     - Victim page, op-lane CAM, slot state
   * - With the page-buffer rules
     - 49,462
     - +14 ps
     - Victim page, op-lane CAM, slot state
   * - Free slots picked in a tree
     - 54,970
     - +39 ps
     - Write payload to the commit ready, port to port
   * - The same RTL, synthesized again with the current flow
     - 69,994
     - +59 ps
     - Write page, op-lane CAM, unresolved count
   * - Parked-read lists, write check on the op lane's match
     - 73,376
     - -132 ps
     - Victim page, op-lane CAM, unresolved count
   * - Parked-read lists, write check of its own
     - 76,558
     - -42 ps
     - Read page, read-lane CAM, unresolved count
   * - Eviction check on the stage window
     - 76,385
     - -137 ps
     - Read page, read-lane CAM, op-lane eligibility, unresolved count
   * - ``no_evict`` released after stage C
     - 76,303
     - -122 ps
     - Read page, read-lane CAM, unresolved count
   * - Raw-page poison conversion
     - 75,167
     - -77 ps
     - Read page, read-lane CAM, unresolved count
   * - Read-lane flags from the one-hot match, counts selected last,
       one ready term per source (current)
     - 74,066
     - +270 ps
     - Commit page, op-lane CAM, zero-range ready, port to port

Register to register the current revision has 502 ps to spare, and the
read port reaches the slot counts with 288 ps. The lowest and highest
free slot were picked by a loop over the slots, which mapped to a chain of one gate per slot and
was the longest register path, so they now come from a six-level binary
tree. The page-buffer rules did not lengthen the critical path: the bank
check joins the op lane after the read-lane CAM, which runs beside the
op-lane CAM, and the zero-range check uses registers only. The worst
paths now run through the op lane (request page, 64-entry CAM compare,
slot room and eligibility, ready). If placement costs more than the
margin, the next step is to look the op lane's page up a cycle ahead with
the current cycle's slot changes forwarded, or to halve the slots.

The last seven rows come from ``make synth-unit-rga_host_hazard``, which
gives the same result on both builds. Cell
counts exclude the RAM macros, which include the two tag RAMs of the
park. The parked-read lists first checked writes against parked
reads through the op lane's CAM match. That put 64 more loads and an OR
tree on the op lane and cost 190 ps against the earlier table, so the
write page now has a compare of its own against the slots with parked
reads, and the parked count is updated from its register and the read
lane's one-hot match with the push and pop selects last.

An eviction check on the stage window, joined to the victim's
eligibility, left the commit, zero-range and poison readies short by up
to 60 ps as well, so ``no_evict`` is released from registers and the
victim check is the same as before.

The revisions at -42, -122 and -77 ps missed on one path, from the
read port through the read-lane CAM, the encode of the hit slot, a
64-way select of its ``hold`` and ``drain`` flags, the read placement
and its fanout to the 64 slots, to a four-term add into the unresolved
count. Neither the ``no_evict`` release nor the conversion adds a gate to
it, and the spread of their figures is the mapping's. The path now has
three changes:

* The hit slot's ``hold``, ``drain`` and ``generation`` come through the
  one-hot match (an AND-OR over the slots), not through its index.
* ``rga_host_hazard_slots`` forms every count for none, one and two
  placements from the resolutions alone, so the read and scrub placements
  only select among three values. A read or scrub step that takes a free
  slot counts in generation 0 from the slot's own zero counts, so the
  allocation select stays off the count too.
* Each op-lane source forms its ready from its own term rather than
  through the candidate select, so the read lane's placement reaches only
  the readies of the write (bank check) and the drop (stage window).

The conversion's line bank, taken from the read in the lane, only feeds
the stage-A payload register and has over 1 ns to spare.

Not built
---------

* Flush, invalidate and init steps do not pass the table. Flush and
  invalidate have no effect on data, and init runs with the host port
  closed.
* Scrub rewrites do not wait for an eviction in flight. Only the scrub
  step's read registration is handled.
* The stage-B and stage-C work of a read (the host frame completion from
  the page-buffer result and the map entry, the read job) is done by the
  front-end cluster of ``rga_top``, which resolves every read on the
  stage-B port. The MSHR resolution port is not used there.

Known weaknesses
----------------

* A read held at H for want of a free slot still holds every read behind
  it. This happens only with all 64 slots live.
* The table meets the 2220 ps period with 270 ps before placement, less
  than the few hundred picoseconds the Synthesis chapter asks a unit to
  keep for wires (see Timing).
* A page released with many parked reads gives them every other cycle of
  the read lane until its list is empty, so host reads run at half rate
  meanwhile (up to 512 cycles for 256 parked reads).
* A write of a page with a parked read holds every later write until the
  read is placed.
* Writes wait for ``pbuf_haz_frame_ready`` even when their page already
  has a frame, because the page-buffer tags are not looked up at H.
* There is one engine each for commits, zero-range steps and poison
  requests. A commit that waits for reads parked on a map miss holds up
  the commits of other pages behind it.
* A poison request's held epoch is released in a cycle without a reader
  leave, so a leave in every cycle delays it.
* The op lane checks one source per cycle. A source that stays blocked
  (a victim offer behind a zero-range step, say) takes every few cycles
  from the others, which can halve the write rate while it lasts.
