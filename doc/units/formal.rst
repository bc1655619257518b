Formal proofs
=============

We prove ordering, ownership and response properties of the landed units
with SymbiYosys. Each proof wraps one unit in a harness at the reduced
configuration. The harness turns free inputs into legal traffic by
construction, keeps a little tracking state beside the unit, and states
every property as one expression over that state. The same harnesses also
run in Verilator under random stimulus, where each property is written as
concurrent SVA, so every proved property has a simulation counterpart.

The harnesses only drive and observe the unit's ports. No RTL or unit
checker is changed for a proof. The hazard, page-buffer, allocator and
integrity properties live in checker modules of their own that see only
the unit's ports, so the same checker is instantiated by the harness and
bound into the unit in the top-level testbench. There the page-buffer
checker starts a watch on the line of each accepted write while it has
none, and the allocator checker on each granted stripe.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``formal/rga_formal_epoch.sv``, ``alloc_epoch.sby``
     - Deferred free in ``rga_alloc_epoch``
   * - ``formal/rga_formal_alloc.sv``, ``alloc.sby``
     - Slab ownership in ``rga_alloc``
   * - ``formal/rga_alloc_own_checker.sv``
     - The ownership properties at the ports of ``rga_alloc``, bindable
   * - ``formal/rga_formal_chan.sv``, ``chan.sby``
     - Stripe tags and read-after-write order in ``rga_chan``
   * - ``formal/rga_formal_host.sv``, ``host.sby``
     - Read responses of ``rga_host_axi``
   * - ``formal/rga_formal_host_wr.sv``, ``host_wr.sby``
     - Write requests, write data and B responses of ``rga_host_axi``
   * - ``formal/rga_chan_grant_checker.sv``, ``rga_chan_grant_bind.sv``,
       ``chan_grant.sby``
     - Read-grant bound of the ``rga_chan`` arbiter, bound into every
       ``rga_chan``
   * - ``formal/rga_formal_hazard.sv``, ``hazard.sby``
     - Same-page order in ``rga_host_hazard``
   * - ``formal/rga_host_hazard_order_checker.sv``
     - The order properties at the ports of ``rga_host_hazard``, bindable
   * - ``formal/rga_formal_integ.sv``, ``integ.sby``
     - ECC fetches of read-side ``rga_integ``
   * - ``formal/rga_integ_rd_fetch_checker.sv``
     - The fetch properties at the ports of ``rga_integ_rd``, bindable
   * - ``formal/rga_formal_pbuf.sv``, ``pbuf.sby``
     - The page-buffer half of same-page order in ``rga_pbuf``
   * - ``formal/rga_pbuf_order_checker.sv``
     - The order properties at the ports of ``rga_pbuf``, bindable
   * - ``formal/rga_formal_tb.sv``
     - Random-stimulus run of all eight harnesses and the grant checker
       in Verilator
   * - ``formal/formal.mk``
     - Make targets

At the top level
----------------

The top-level testbench binds the hazard order checker, the page-buffer
order checker, the allocator ownership checker, the fetch checker of every
read-side ``rga_integ`` and the grant checker of every ``rga_chan``, so
each proved property also runs as concurrent SVA on the shipped builds.
Exactly one response per request is checked at the AXI ports by the port
checker, which counts the open reads and writes of every ID and fails a
response of an ID with none open. The scoreboard fails a request that is
never answered.

Running the proofs
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it runs
   * - ``formal``
     - ``formal-tasks`` and ``formal-sim``
   * - ``formal-tasks``
     - The bounded proofs below, each to its stated depth, the inductive
       proof of the read-grant bound, and the cover tasks that show each
       depth reaches the case it is there for. Each task is a target of
       its own (``formal-task-<proof>.<task>``), so ``make -j`` runs them
       side by side
   * - ``formal-unbounded``
     - The unbounded attempts with ``abc pdr`` (see Results)
   * - ``formal-sim``
     - The harnesses in Verilator, 200,000 cycles on seed 7 with a reset
       every 5,000 cycles, assertions on

Every task writes to
``build/formal/<proof>_<task>/``. A task passes only when SymbiYosys
reports PASS, so a timeout, an unknown result or a tool error fails the
target.

How the harnesses work
----------------------

Most properties are about one stripe, slab or request at a time. Rather
than tracking every one, a harness watches a single one chosen by a free
input that is held constant after reset (a watched stripe, for example).
Because the solver may pick any value, the proof covers all of them. For
example, the allocator proof watches stripe ``w`` of subchannel ``s``.
The harness marks ``w`` owned when a grant covers it and unowned when the
covering slab is freed. At the free it copies the set of registered
readers, and each reader that leaves is removed from the copy. A grant
that covers ``w`` while it is owned, or while the copy is not empty, fails
the proof.

The environment is built the same way. Readers sit in four slots and
leave with the epoch they were given. Slabs are freed only from the four
slots that hold granted slabs. The memory side of ``rga_chan`` answers a
tag only while it is outstanding. The hazard table side of
``rga_host_axi`` names requests in AR order and completes each read with
a frame and, when the frame is not final, one decoded line. Each read
also gets one resolution, before or after its frame and before its
decoded line, and a read with a final frame counts as complete only once
both have come, so an R that leaves before the resolution fails the
proof.

The hazard harness runs ``rga_host_hazard`` with four slots on four
pages and four read tags. A read tag is offered only while it is free.
The map stand-in resolves a read at stage B or parks it until a free
input picks it, and never reports a stored entry, so no reader registers
and no leave is needed. A victim is always an eviction, at most one per
page, and a page gets one commit once its eviction has been accepted.
One zero-range step is offered at a time. The order checker keeps, for
each of the three engines (commit, zero-range step, poison request), the
set of reads of its page placed before it and not yet resolved. A read
placed in the same cycle as the engine counts as earlier, because the
read lane comes first. A parked read is accepted before it is placed, so
the checker takes reads from stage A and looks at engine placements a
cycle late to match. With that change the hazard proof passed again at
depth 8 (``make formal-bounded FORMAL_BOUNDED="hazard:bmc hazard:cover"``,
529 s for the proof).

The page-buffer harness runs ``rga_pbuf`` on four pages with host reads
and writes only. Fills, page operations, victim offers and the
compressor streams are held off, so the lines hold nothing but host
writes. Every byte of the n-th write-buffer read carries n, which makes
a returned byte name the write it came from. The order checker watches
one line, keeps a shadow of the bytes written to it with their data (the
data arrives one cycle after stage A, from the write buffer), and carries
the shadow of each read of the line from stage A to its response at stage
C. A read placed in the same cycle as a write is ahead of it. In the
proof the checker compares one byte of the line (byte 0) and the mask
exactly, and the line RAM is mapped to flops so that the other bytes drop
out of the solver's cone. The byte lanes of the merge are alike, and the
random run and the top-level bind compare every byte. Kept as arrays, the
line RAM stalled every solver tried (yices, bitwuzla and boolector) at
step 20, the first step that checks a read against a write.

The integrity harness gives read-side ``rga_integ`` host reads and fills
of one to 128 bytes in one, two or four segments, with the first offset,
the skip and the first segment free. It works out the stripe count from the
chunk layout (first offset, skip, then every segment followed by its four
CRC bytes), sends the job's beats before the next job, and cuts the CRC result (``check_pass``) to a free
input, so the solver picks which units fail. The fetch checker queues
every CRC failure of a host read or a fill logged on ``integ_csr_log``
and matches each fetch against the oldest one. Failures of other job
kinds (a resend or an ECC fetch itself) fetch nothing, so they are not
queued.

The write harness of ``rga_host_axi`` numbers writes in AW order and
lets either half of a write arrive first, so write k enters harness slot
k mod 4 from whichever side comes first. The W beat of write k carries a
marker of k in every byte, which makes the write-buffer data checkable
without a scoreboard of the data itself. The page-buffer side reads and
merges sent writes in any order, and a merge may report SLVERR.

The read-grant bound is a property of the arbiter alone, so its proof
takes ``rga_chan`` with every input free and no harness. The checker is
bound to the arbiter's internal grant signals. It counts the cycles in
which a host read is ready (a candidate with a free ring slot), the
command queue has room and no error-path or meta read is ready, and the
host read is still not granted. Any other cycle ends the run. In the read
state such a read is always granted, and in the drain state every such
cycle grants a write and so counts against the batch of eight. The
bound therefore holds by 2-induction once the checker also asserts that
in the drain state the count never exceeds the batch count.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Assertion
     - Unit
     - Statement
   * - ``release_after_readers_a``
     - alloc epoch
     - A deferred free is released only after every reader registered
       before or in the cycle of its free has left.
   * - ``release_has_free_a``
     - alloc epoch
     - A release is offered only while a free is queued.
   * - ``empty_matches_a``
     - alloc epoch
     - ``epoch_alloc_empty`` is high exactly when no free is queued.
   * - ``grant_not_owned_a``
     - alloc
     - No stripe is granted while a live slab covers it.
   * - ``grant_after_readers_a``
     - alloc
     - No stripe of a freed slab is granted again while a reader
       registered at the free is still active.
   * - ``grant_in_area_a``
     - alloc
     - Every grant lies inside the slab area of an existing subchannel.
   * - ``read_tag_free_a``
     - chan
     - A read is issued only with a tag that is not outstanding, so the
       credits of the return rings are never overrun.
   * - ``read_tag_range_a``
     - chan
     - Read tags stay below the 144 ring slots.
   * - ``read_after_write_a``
     - chan
     - A read of a stripe reaches the port only after every write to that
       stripe queued before (or with) the read job has been accepted.
   * - ``response_expected_a``
     - host
     - Every R beat answers an outstanding read of its ID.
   * - ``response_in_order_a``
     - host
     - The R beat belongs to the oldest outstanding read of its ID and
       carries that read's response code and data, so no read is answered
       twice, and reads of one ID are answered in AR order.
   * - ``response_bounded_a``
     - host
     - A complete read at the head of its ID is answered within 16 cycles
       of R ready, so no accepted read is left without a response.
   * - ``commit_after_reads_a``
     - hazard
     - An eviction commit reaches stage A only after every read of its
       page placed before or with it has resolved.
   * - ``zero_after_reads_a``
     - hazard
     - The same for a zero-range step.
   * - ``poison_after_reads_a``
     - hazard
     - The same for a poison request (tied off in the proof, checked at the
       top level).
   * - ``zero_holds_page_a``
     - hazard
     - While a zero-range step waits, no read, write, victim or scrub step
       of its page is placed.
   * - ``zero_without_evict_a``
     - hazard
     - A zero-range step reaches stage A only with no eviction of its page
       in flight (harness only).
   * - ``evict_after_frame_ops_a``
     - hazard
     - No eviction is placed while a zero-range step or poison request of
       its page is at stage A, B or C (poison requests are tied off in the
       proof and checked at the top level).
   * - ``write_request_known_a``
     - host
     - A write request to the hazard table names a joined, legal,
       in-capacity write, the oldest such not yet sent.
   * - ``write_request_matches_a``
     - host
     - The request carries that write's page, line and strobes.
   * - ``write_tag_free_a``
     - host
     - Its write tag is not held by a sent write that has not merged.
   * - ``write_data_matches_a``
     - host
     - A write-buffer read returns, one cycle later, the data of the write
       that holds the tag.
   * - ``write_response_expected_a``
     - host
     - Every B beat answers an outstanding write of its ID.
   * - ``write_response_in_order_a``
     - host
     - The B beat belongs to the oldest outstanding write of its ID, which
       is complete, and carries its response code (SLVERR for a malformed
       write or a failed merge, DECERR outside the open pages), so no
       write is answered twice and writes of one ID are answered in AW
       order.
   * - ``write_response_bounded_a``
     - host
     - A complete write at the head of its ID is answered within 16 cycles
       of B ready.
   * - ``host_grant_bounded_a``
     - chan
     - A host read that stays ready while the command queue has room and
       no error-path or meta read is ready is granted within
       ``WQ_BATCH`` (8) such cycles.
   * - ``host_wait_in_batch_a``
     - chan
     - In the drain state the count of such cycles never exceeds the
       writes granted in the current batch (the inductive strengthening).
   * - ``fetch_has_failure_a``
     - integ
     - An ECC fetch is offered only while a logged CRC failure of a host
       read or fill has no fetch yet.
   * - ``fetch_matches_a``
     - integ
     - The fetch names the kind, segment and stripe of the oldest such
       failure, so failures and fetches pair one for one and in order.
   * - ``failure_fetched_a``
     - integ
     - A failure without a fetch sees one offered within 4 cycles.
   * - ``backlog_bounded_a``
     - integ
     - At most 9 failures wait for their fetch.
   * - ``read_answered_a``
     - pbuf
     - Every read taken at stage A is answered at stage C, and nothing
       else is.
   * - ``read_tag_kept_a``
     - pbuf
     - The answer carries the read's tag.
   * - ``read_present_a``
     - pbuf
     - A read of a line with written bytes reports the page present.
   * - ``read_mask_a``
     - pbuf
     - The answer's byte mask is exactly the set of bytes written to the
       line before the read (at least that set at the top level, where
       fills add bytes).
   * - ``read_sees_writes_a``
     - pbuf
     - Each written byte carries the data of the last write to it placed
       before the read, so a read at stage A sees every write placed
       before it.

Results
-------

A depth of n means steps 0 to n-1, with reset held in step 0, so a proof
of depth 10 covers the first nine cycles after reset. Times are wall
clock on a shared 8-core machine. The last run of the alloc, alloc epoch,
integrity and page-buffer tasks and of ``formal-sim`` was made at low
priority beside a CI run, and all passed (alloc 1,091 s, alloc epoch
55 s, integrity 2,479 s, page buffer 1,216 s and its cover 1,088 s), so
the times in the table are from the runs before it. The three host tasks
were run again on a loaded machine after the read side gained its
resolution input, and their times are from that run. The hazard tasks were
run again after the hazard table gained its eviction check, and their
times are from that run.

.. list-table::
   :header-rows: 1
   :widths: 22 20 12 16 30

   * - Task
     - Engine
     - Depth
     - Result
     - Time
   * - ``alloc_epoch bmc``
     - ``abc bmc3``
     - 10
     - PASS
     - 89 s
   * - ``alloc bmc``
     - ``smtbmc bitwuzla``
     - 18
     - PASS
     - 190 s
   * - ``chan bmc``
     - ``smtbmc yices``
     - 8
     - PASS
     - 64 s
   * - ``host bmc``
     - ``smtbmc bitwuzla``
     - 10
     - PASS
     - 192 s
   * - ``host_wr bmc``
     - ``smtbmc bitwuzla``
     - 10
     - PASS
     - 276 s
   * - ``host_wr cover``
     - ``smtbmc bitwuzla``
     - 12
     - all reached (steps 7, 8 and 9)
     - 1,077 s (307 s of process time)
   * - ``chan_grant prove``
     - ``smtbmc yices``
     - unbounded (2-induction)
     - PASS
     - under 2 minutes
   * - ``chan_grant cover``
     - ``smtbmc yices``
     - 40
     - reached (step 13)
     - under 2 minutes
   * - ``alloc_epoch prove``
     - ``abc pdr``
     - unbounded
     - undecided (frame 8)
     - stopped after 34 min
   * - ``chan prove``
     - ``abc pdr``
     - unbounded
     - undecided (frame 9)
     - stopped after 20 min
   * - ``hazard bmc``
     - ``smtbmc yices``
     - 8
     - PASS
     - 92 s
   * - ``hazard cover``
     - ``smtbmc yices``
     - 12
     - all three reached (steps 6, 7 and 8)
     - 24 s
   * - ``integ bmc``
     - ``smtbmc yices``
     - 20
     - PASS
     - 1,462 s (685 s CPU)
   * - ``integ cover``
     - ``smtbmc yices``
     - 20
     - both reached (step 16)
     - 40 s
   * - ``pbuf bmc``
     - ``smtbmc yices``
     - 26
     - PASS
     - 369 s, about half of it mapping the line RAM
   * - ``pbuf cover``
     - ``smtbmc yices``
     - 36
     - all reached (steps 18, 19, 19, 20 and 29)
     - 590 s
   * - ``formal-sim``
     - Verilator
     - 200,000 cycles
     - PASS
     - 20 s after a build of about 2 minutes

The random run checks every property on every cycle. On seed 7 it sees
688 grants of a watched stripe, 25,245 stripe reads, 37,411 released
frees, 39,036 read responses, 31,262 write responses, 28,649 ECC
fetches, 874 eviction commits, 568 zero-range steps at stage A and
4,926 page-buffer reads of a written watched line, with a reset every
5,000 cycles, and the grant checker watches every cycle of
the subchannel harness.
Random stripe data nearly always fails its CRC, so in this run almost
every unit asks for a fetch and the passing branch is left to the proof.

The write harness reaches a write-buffer read at step 7, a SLVERR
response at step 8 and the OKAY response of a legal write, after its
request, data read and merge, at step 9. Depth 10 therefore checks the
whole life of the first writes, including a write that arrives W first.
The bound of ``write_response_bounded_a`` is 16 cycles, which is out of
reach of that depth, so the random run checks it (its longest wait on
seed 7 is 9 cycles of B ready). The cover of the read-grant bound shows a
host read passed over for a whole batch of eight writes at step 13, so
the bound is reached and is not vacuous.

The depths of the hazard, integrity and page-buffer proofs come from
their cover tasks. The page buffer wipes its frames after reset, so the
first write lands at step 17 or later. The cover reaches a read that
meets a write still in stage B at step 18, one at stage C and one in the
line RAM at steps 19 and 20, and a read of a line with two writes behind
it at step 19. Their answers are checked two cycles later, so depth 26
checks each of those cases. A watched read beside a second page that
holds a frame comes at step 29 and is beyond it. The
integrity harness first fills the eight-entry ECC queue, and takes a
fetch from the full queue, at step 16. Depth 20 covers that and the
splitter stalling on ECC room behind it. The hazard harness first
executes a zero-range step that waited for an earlier read of its page
at step 6, places an eviction in the first cycle after a zero-range step
of its page left stage C at step 7, and executes a commit that waited
for an earlier read at step 8. Depth 8 checks steps 0 to 7, so it
reaches the first two cases but not the waited commit. Longer waits, such
as reads parked in the map for several cycles ahead of a commit, are
beyond it. Step 8 did not finish in 25 minutes with either yices or
``abc bmc3``.

Every proof except the read-grant bound is bounded. The solvers slow
down sharply after a few steps, so the depths are small and miss some of
the interesting cases, as listed below. For example ``host bmc`` at
depth 14 had not finished step 13 after 30 minutes. The unbounded attempts did not converge, and ``formal-unbounded``
stops each after 15 minutes and fails. An inductive proof of the epoch
unit would need invariants that tie the reader counts to the queued tags,
which the harness does not state yet.

What the proofs leave out
-------------------------

* ``rga_alloc_epoch``: nine cycles cover only a few frees, so the
  epoch never wraps its 16 values and the deferred-free queue never fills.
  The random run wraps the epoch many times, but nothing checks that it
  fills the queue.
* ``rga_alloc``: ``csr_alloc_init`` is tied low, so only the init after
  reset is covered. The slab area is 80 stripes per subchannel from
  stripe 16. Free-list node contents are left free, but a stack spill
  takes nine frees of one class and is out of reach at 18 steps, so the
  DRAM free lists are not exercised at all. The outputs of the node check
  (``rga_alloc_node``) are cut points. With its RS decoder in the model,
  each step took over ten times as long, and no refill reaches it within
  the depth.
* ``rga_chan``: error-path and scrub inputs are tied off. Stripe
  addresses are limited to a 16-stripe window and jobs to one to four
  stripes, so that requests collide. In the proof the read data RAMs and
  the output FIFOs of the rings are cut, because their data never reaches
  the stripe command. Only one read job per run covers the watched stripe, so two
  jobs reading the same stripe are not checked against each other. In
  seven cycles after reset only the first few reads and writes reach the
  port, and the write-drain bound of 296 cycles is far beyond the depth.
* ``rga_host_axi``: each harness drives one side and ties off the other,
  so reads and writes are not mixed in a proof. Only single-beat bursts
  are driven (AxLEN 0), and at most four reads or four writes are
  outstanding with IDs from four values. Trackers are handed
  out fresh for the first 256 reads, so reuse of a tracker is out of
  reach of the bounded proof and is covered only by the random run. The
  same holds for ``response_bounded_a``, whose 16 cycles cannot elapse
  within the depth, so only the random run checks it.

* ``rga_host_hazard``: withdraws, fill completions, drops, poison
  requests and scrub steps are tied off, and no resolution reports a
  stored entry, so reader registration, leaves and epochs are out of the
  proof. Poison requests and scrub steps are checked only where the
  checker is bound in simulation.
* ``rga_pbuf``: host reads and writes only, so fills, drops,
  invalidates, victims and the compressor streams are out of the proof,
  and the wipe after reset leaves nine steps of traffic within the depth.
  The proof compares byte 0 of the watched line. The top-level bind
  watches every byte with fills and evictions running, and allows fill
  bytes beside the written ones.
* Read-side ``rga_integ``: only host reads and fills are driven, because
  the specification asks for a fetch only when they fail. The CRC result
  is free, so the proof says nothing about which units fail, only what
  follows a failure. The decoder side is free-running and jobs span at
  most three stripes.

Not proved yet
--------------

* Every property except the read-grant bound is bounded. ``abc pdr`` on
  the integrity harness was stopped undecided after about 5 minutes, with
  the same frame count growing as in the other harnesses, and
  ``formal-unbounded`` stops each attempt after 15 minutes and fails.
* The read-grant bound covers host reads. Bulk reads (fills) rank below
  host reads in the arbiter and are bounded by the dispatcher's fill
  starvation rule, which is not proved.
