rga_chan subchannel scheduler and job dispatcher
================================================

Every subchannel has its own ``rga_chan``. It takes stripe jobs from all
of its users, turns them into single-stripe reads and writes, and drives
the stripe port. Reads come back in any order and leave again in stripe
order, one job at a time. A single ``rga_chan_dispatch`` in front of the
subchannels gives host reads and fill chunks a decoder from the LZ4 or
Deflate pool and sends each job to its page's subchannel.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_chan_pkg.sv``
     - Sizing, error-path request, single-stripe read and response,
       dispatcher structs
   * - ``rga_chan.sv``
     - Input queues, write-source arbiter, port arbiter and write drain
   * - ``rga_chan_return.sv``
     - Response routing by tag, the four rings, output merge
   * - ``rga_chan_expand.sv``
     - One per read class: a stripe run becomes one read per cycle, with
       the write-queue check
   * - ``rga_chan_ring.sv``
     - One per read class: return buffer, credits, reordering
   * - ``rga_chan_wq.sv``
     - Write queue with its address CAM and write ages
   * - ``rga_chan_ecc_addr.sv``
     - Data and ECC stripe runs of an error-path request
   * - ``rga_chan_dispatch.sv``, ``rga_chan_dispatch_pool.sv``
     - Deadlines, decoder pools, subchannel queues
   * - ``*_checker.sv``, ``rga_chan_bind.sv``, ``rga_chan_dispatch_bind.sv``
     - Assertions (valid held and payload stable until ready on every
       handshake port, credits, priorities, read after queued write, whole
       jobs on the output, decoder pool rules)

Read classes
------------

Reads are split into four classes. Each class has an expander, which walks
a run of consecutive stripes, and a return ring in its own RAM. A read is
issued only when its ring has a free slot, so the slots are the credits of
the class. The slot index, offset by the ring's base, is the stripe tag,
which means a response is written straight into its place and no tag table
is needed. A ring hands slots out in issue order and reads them out in the
same order, so the stripes of a job leave in stripe order and jobs leave in
the order they were issued.

.. list-table::
   :header-rows: 1
   :widths: 14 30 12 14 30

   * - Class
     - Jobs
     - Slots
     - Tags
     - Output
   * - host
     - ``JOB_HOST_READ`` from the dispatcher
     - 128
     - 0 to 127
     - ``chan_integ_*``
   * - bulk
     - ``JOB_FILL`` from the dispatcher, ``JOB_SCRUB_READ``
     - 64
     - 128 to 191
     - ``chan_integ_*``
   * - meta
     - map walker reads, free-list reads (one stripe each)
     - 16
     - 192 to 207
     - ``chan_map_rsp``, ``chan_alloc_rsp``
   * - error
     - ``JOB_ECC_FETCH``, ``JOB_RETRY``
     - 32
     - 208 to 239
     - ``chan_integ_ecc_*``

The port returns 8 beats in 9 cycles, so a ring keeps it busy for round
trips of up to 9/8 of its slots. The 128 host slots cover 144 cycles,
which is enough for L = 120 plus the return path (about 135 cycles). The
64 bulk slots hold the largest fill (52 stripes) whole. The error class
has its own slots, its own expander and its own output, so the host and
bulk rings can be full and their output stalled while ECC fetches still
complete.

The host and bulk rings share the input of read-side integrity. At the
start of a job the merge picks a ring and holds it until the job's last
beat has been taken. The job descriptor (``read_job_t``, or
``chan_ecc_req_t`` on the error output) travels beside every beat, and
``first`` and ``last`` mark the job's ends. The merge picks in this order:

1. the bulk job, when the bulk ring has no free slot and every beat of the
   job has arrived (a job longer than the ring goes once the ring is full);
2. the host job, when its first beat is offered;
3. the bulk job, when every beat of it has arrived, or when the host ring
   is at most half full;
4. neither, and it tries again in the next cycle.

Rule 1 keeps fills moving while host reads saturate the port. Without it a
busy host ring has a beat at every job boundary, the bulk ring stays full,
its fills back up into the two-entry fill queue, and the next fill offered
on ``disp_chan_job`` holds every host read behind it until the host ring
has run dry. Rule 3 keeps the output from waiting on a fill that is still
being fetched. A fill taken in a one-cycle gap of the host output can hold
the output for a round trip, so this is done only while the host ring has
room for the host reads of that time. A ring knows that its output job is
whole when the job's last beat has already been read from the RAM, or
when every slot from the read pointer to the job's last slot has arrived
(``ring_out_whole``, registered). For example, at L = 120 with the host
ring full, a 40-stripe fill whose last stripes were issued just before
the boundary waits in its ring until they arrive, and the host jobs go on
meanwhile.

Arbitration and write drain
---------------------------

One command a cycle goes into a two-entry queue in front of the port. The
arbiter uses a fixed order, which depends on the drain state.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Order
   * - reads
     - error, meta, host, bulk, then a write only when no read is ready
   * - drain
     - error, write, meta, host, bulk (reads fill the cycles in which no
       write is ready)

Writes from integrity (evictions), the map walker, the allocator and scrub
enter one 16-entry write queue, one per cycle, in round-robin order. The
queue keeps addresses and ages in flops and data in a RAM, and prefetches
the data of the next writes into a three-entry stage so writes can issue
back to back.

The arbiter enters the drain state when the queue holds at least 12 unsent
writes, when its oldest unsent write is 256 cycles old, or when a read is
held back by a queued write to its stripe (see below). It leaves after a
batch of 8 writes or when no unsent write is left. Because the age test
always looks at the oldest write, a write is handed to the port within

  ``WQ_AGE_LIMIT + 2 * WQ_DEPTH + 8`` = 256 + 32 + 8 = 296 cycles

of entering the queue, as long as the port accepts at least 8 commands in
every 9 cycles and no error-path reads are waiting. Each error-path read
can add one cycle.

Read after write
----------------

A read must never reach the port ahead of a write to the same stripe that
was queued before it. Each expander keeps its current address and the next
one in registers and compares both, and the first address of the run it is
about to load, against the 16 write-queue entries every cycle. The
registered result gates the read. An entry leaves the CAM when the port
accepts the write, and the memory keeps acceptance order per stripe, so a
read that passes the check sees the written data. A read that is held
back also starts a drain, so it never waits for the age limit.

A write that enters the queue in the same cycle as a read job enters its
input queue is treated as older than the read. Nothing is promised the
other way round: a write accepted after a read may reach the port first,
which the allocator's deferred free and the map's write-back buffer make
harmless.

Error-path addresses
--------------------

An error-path request names the slab (``start_stripe``, ``codewords`` =
m_p), a codeword range j0 to j1 and whether to fetch data stripes, ECC
stripes or both. ``rga_chan_ecc_addr`` turns it into up to two runs, data
first, in two pipeline stages:

* data stripes ``start + floor(64 j0 / 80)`` to ``start + floor((64 j1 + 63) / 80)``
* ECC stripes ``start + D + floor(j0 / 5)`` to ``start + D + floor(j1 / 5)``,
  with ``D = rga_pkg::data_stripes(m_p)``

Division by five is the product ``x * 205 >> 10``, which is exact for x
below 1024. For example, a slab with m_p = 13 has D = 11 data stripes. A
failing segment over codewords 5 to 8 needs data stripes ``start + 4`` to
``start + 7`` and one ECC stripe, ``start + 12``, whose bytes 0 to 63 hold
the check bytes of codewords 5 to 8. With data and ECC requested, that is
five stripe reads.

Write completions
-----------------

``chan_write_done`` pulses one cycle after the port accepts a write and
carries its kind, address and ``last`` flag. The eviction commit waits for
the pulse of its last stripe, and the map and the allocator free their
write-back entries on it.

Patrol scrub
------------

Scrub has its own job input (``scrub_chan_job``, bulk class, after fills)
and its own write source. The scrub engine itself is not built. Until it is
the inputs are tied off at the top level.

Reset
-----

Reset clears every queue, ring and counter. The inputs stay closed (ready
low) in reset and for the first cycle after it. Outstanding reads are
dropped, and the memory model is reset with the block, so no response
arrives for them.

Dispatcher
----------

The dispatcher owns a free-running 16-bit cycle count, ``disp_host_time``,
which the host port uses to stamp each read at acceptance. A host read
arrives with that stamp and its page mode, and the dispatcher gives it a
deadline of the stamp plus four times the idle bound of its mode. The
compare is wrap-safe (a is due first when ``a - b`` is negative as a
16-bit number).

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Mode
     - Idle bound
     - Pool
   * - LZ4-1K
     - L + 72
     - LZ4
   * - LZ4-4K
     - L + 168
     - LZ4
   * - Deflate-1K
     - L + 720
     - Deflate
   * - Deflate-4K
     - L + 2256
     - Deflate
   * - raw
     - L + 72
     - none, straight to the subchannel

L is ``csr_disp_latency``. The Deflate-4K figure is ours (160 cycles of
tables, 2048 cycles for 4096 symbols at two per cycle, and the front and
back ends), since no target is set for that mode.

A job first enters one of five input stages, picked by its pool and kind:
LZ4 reads, LZ4 fills, Deflate reads, Deflate fills and raw reads. Each
stage has its own ready, so a pool whose slots are all taken never holds
back a job for another pool, and a fill never holds back a read.

Each pool holds up to 16 waiting reads in flops. Deadlines are compared
once, when a read arrives: its deadline is subtracted from every slot's in
parallel, and the signs go into an order matrix (one bit per pair of
slots, 120 bits, ties to the read that came first). The earliest waiting
read that can be assigned is then the slot that no other such slot
precedes, an AND over its matrix column with no compare tree, and the
second earliest is found the same way among the rest. A read can be
assigned when its subchannel queue has room, its subchannel's backlog is
short (below) and a decoder is free, or when a decoder can take it as a
queued read (below). Both picks are registered.
The next decoder with room goes to the first of the two that is still
waiting, so the read just assigned is replaced by the second one in the
next cycle. A read that cannot be assigned therefore never holds back a
later read that can, for example a read whose subchannel's park buffer is
full while a read of another subchannel waits.

Each pool keeps a backlog per subchannel: the stripes of the pool's jobs
there that have not yet left the subchannel's scheduler, either into
read-side integrity or into the park buffer. An assignment adds the job's
``stripe_count``, and the subchannel reports every stripe of an LZ4 or
Deflate job as it leaves (``chan_disp_stripe_valid`` and
``chan_disp_stripe``, which names the pool), a cycle later. A pool hands out a job of a subchannel, read or
fill, only while that backlog is below a limit of L - L / 8 + 48 stripes,
the stripes the port returns in L cycles at 7 in 8 and 48 more
(``DISPATCH_BACKLOG_STRIPES``, about 54 cycles of the port at 8 beats in
9). The dispatcher registers the limit from ``csr_disp_latency``. Stripes
already on their way from the DRAM need L cycles anyway, so the job's
first stripe comes within about L + 54 cycles of the assignment, and a
decoder is never handed a job that waits behind a long run of another
job's stripes. At L = 120 the limit is 153 stripes, which keeps the port
busy through the DRAM latency. Without this rule a subchannel with
many LZ4-4K reads drew every decoder of the pool, each holding a job whose
stripes were still far behind, while reads of other subchannels waited
for a decoder. The rule holds back only reads of the crowded subchannel,
which wait in the pool in deadline order as before, and the backlog
always drains because every counted stripe belongs to a job that is
already in its subchannel queue. For example, at L = 40 (limit 83) three
LZ4-4K reads of 40 stripes each are assigned back to back on an idle
subchannel (backlog 0, 40, then 80), and a fourth waits until 38 stripes
of the first have left.

Fill chunks wait in a 16-entry queue per pool, which
holds every chunk that the front end's four fill slots can have out (four
chunks each), so a fill chunk never waits in its input stage. A fill gets a
decoder only when no read is waiting in the pool and more than a quarter
of its decoders stay free (the reserve is 2 of 8 LZ4 decoders on Large, 1
of 4 on Small). A fill that has waited 2048 cycles becomes starving. It
then takes the next free decoder whenever no read is waiting, and in any
case once 7 reads in a row have been assigned on that pool, so it gets at
least one assignment in every 8. Reads wait while a starving fill that is
owed its turn has no free decoder. The Small build's Deflate decoders have
two lanes each, and every lane counts as a decoder of the pool.

With the ``LZ4_QUEUED`` parameter set, an LZ4 decoder that runs a read
can be given a second read, which waits while the first one finishes. The
stripe fetch of the second read then overlaps the decode of the first,
instead of the decoder sitting idle through L and the integrity check of
every job. A read goes to a free decoder when there is one and otherwise
to a decoder that runs a read with nothing behind it. The open read was
assigned under the backlog rule, so its stripes come within about L + 54
cycles of its assignment and then at stripe rate, and the queued read
waits for that one job, never for a subchannel's backlog. Queueing only
behind an open job whose stripes have all come would leave the decoder
idle for about L between the two jobs, which costs most at large L. The
memory side
parks a queued read's stripes in a buffer of its subchannel until the
decoder opens the job, so the jobs behind it on that subchannel go on.
A read is queued only while that buffer has room for all of its stripes
and a job entry (208 stripes and 4 jobs, ``PARK_STRIPES`` and
``PARK_JOBS``). The pool keeps the free room of every subchannel's buffer,
takes the read's ``stripe_count`` and one entry when it queues the read,
and gets them back on ``chan_disp_park_release`` and
``chan_disp_park_stripes`` once the subchannel no longer needs them. A
queued job's stripes therefore never wait for room at the subchannel
output. The job leaves the dispatcher with ``queued`` set, so the
subchannel knows which jobs hold room. The stripe room is four times the
52 data stripes of the largest LZ4-4K chunk, so the job entries are the
limit. For example, a subchannel can hold four queued LZ4-4K reads of 48
stripes, or three of them and an LZ4-1K read, and a fifth read that would
queue there waits until one of them gives its room back. A queued read
obeys the backlog rule like any other assignment, so the park room only
bounds what the buffer can hold, and a crowded subchannel can no longer
fill it with reads whose stripes are far behind. A fill goes only to a
free decoder, and nothing is queued behind a fill. The reason is the
subchannel output: a host read can pass a fill there (the host ring goes
first), so a read queued behind a fill could wait for a fill that waits
for it. With reads behind reads only, the per-subchannel order and the
per-decoder order agree with the order of assignment, which rules out a
cycle. The backlog rule keeps this argument. It only holds an assignment
back, never reorders one, and it never waits on a decoder, because a
backlog falls as the port returns stripes of jobs already in their
subchannel queues. The Deflate pool queues nothing here, because a
Deflate slot reports itself free only when its lane can take the job at
once (see the memory cluster chapter).

A pool can assign a waiting read in every cycle in which a decoder has
room. The choice is at most one cycle stale: a read that entered its slot
in the cycle before is not yet in the registered pair, and is considered
from the next cycle on. The only add on the path is the arrival's 16-bit
deadline subtraction, and the matrix AND, the pair registers and the
assignment each take a cycle of plain logic, which keeps the pool within
the 2.22 ns period. The backlog test compares two registers, the
backlog and the limit, beside each subchannel's ready, and the backlog sums of the three
jobs that could be assigned (the fill at the head, the picked read and the
arriving read) are formed ahead of the assignment, which only selects one. A read that arrives while no read waits in its pool
and a decoder has room skips the slots and is assigned straight from the
input stage, which saves two cycles on an idle read. The unit test
(``make test-dispatch``) checks deadline order among the reads of one
subchannel that have been in the pool for three cycles while a decoder is
free, and that each pool assigns reads from its slots in consecutive
cycles. A pool offers a job only
when its subchannel queue takes it in the same cycle, so an offer is never
withdrawn. A job leaves the dispatcher with its decoder,
``decoder_deflate`` and deadline filled in, through a two-entry queue per
subchannel, and the crossbar sees the same assignment on ``disp_xbar_lz4``
or ``disp_xbar_deflate``.

Ports
-----

.. list-table:: ``rga_chan``
   :header-rows: 1
   :widths: 32 10 58

   * - Port
     - Dir
     - Meaning
   * - ``disp_chan_job_*``
     - in
     - ``read_job_t``, host reads and fills (valid/ready)
   * - ``integ_chan_ecc_*``
     - in
     - ``chan_ecc_req_t`` error-path request (valid/ready)
   * - ``map_chan_read_*``, ``alloc_chan_read_*``
     - in
     - ``chan_meta_read_t``, one stripe each, with the requester's id
   * - ``map_chan_write_*``, ``alloc_chan_write_*``, ``integ_chan_write_*``,
       ``scrub_chan_write_*``
     - in
     - ``stripe_write_t`` (valid/ready)
   * - ``scrub_chan_job_*``
     - in
     - ``read_job_t`` scrub reads
   * - ``stripe_cmd_*``, ``stripe_rsp_*``
     - out, in
     - The stripe port
   * - ``chan_integ_valid``, ``_ready``, ``_beat``, ``_job``
     - out
     - Host and bulk stripes in order, a whole job at a time
   * - ``chan_integ_ecc_valid``, ``_ready``, ``_beat``, ``_job``
     - out
     - Error-path stripes in order
   * - ``chan_map_rsp_*``, ``chan_alloc_rsp_*``
     - out
     - ``chan_meta_rsp_t`` with the request's id, in request order
   * - ``chan_write_done_valid``, ``chan_write_done``
     - out
     - Write accepted by the port

.. list-table:: ``rga_chan_dispatch``
   :header-rows: 1
   :widths: 32 10 58

   * - Port
     - Dir
     - Meaning
   * - ``map_disp_*``
     - in
     - ``disp_req_t``: job, subchannel, mode, acceptance stamp
   * - ``csr_disp_latency``
     - in
     - L in cycles, for deadlines
   * - ``lzd_disp_done``, ``infl_disp_done``
     - in
     - One pulse per decoder (or lane) when its job is finished
   * - ``disp_xbar_lz4_*``, ``disp_xbar_deflate_*``
     - out
     - ``disp_assign_t``, one pulse per assignment
   * - ``disp_chan_job_*``
     - out
     - ``read_job_t`` per subchannel
   * - ``chan_disp_park_release``, ``chan_disp_park_stripes``
     - in
     - One pulse per subchannel and the stripe count of a queued read
       whose room in the park buffer is free again
   * - ``chan_disp_stripe_valid``, ``chan_disp_stripe``
     - in
     - One pulse per subchannel for each stripe of an LZ4 or Deflate job
       leaving its scheduler (``disp_stripe_t``: the Deflate pool or the
       LZ4 pool)
   * - ``disp_host_time``
     - out
     - Cycle count for acceptance stamps

Tests
-----

``make test-chan`` runs ``rga_chan`` against the DDR5 model (L = 40, up to
12 cycles of jitter, bank conflicts, out-of-order returns) with every
interface driven at random, backpressure on every output, a reset in
mid-traffic with offers waiting in the first cycle after it, and a cycle
watchdog. Expected data comes from a reference image updated at write
acceptance. The testbench never offers a write to a stripe that a pending
read covers, so every read has one correct answer. Error-path addresses are
computed in the testbench with plain division. The port-rate phases offer
a read job in every cycle with no backpressure, jitter or bank conflicts,
at L = 40 and L = 120 with one job in ten a fill of up to 52 stripes, and
at L = 120 with host reads alone. Each counts the read commands that the
port accepts over 6,000 cycles and must reach 95 % of 8/9. The memory
model takes a command in every cycle and queues what its bus cannot
return yet, so a window in which that queue grows can come out slightly
above 8/9. ``make test-dispatch`` runs
the dispatcher on the Small configuration against decoders with random
durations, checks each read assignment against the earliest deadline of
every read of the same subchannel that has waited three cycles while a
decoder had been free for five (deadlines recomputed in the testbench),
checks that fills only pass waiting reads when starving, that an LZ4
decoder holds at most one queued read and never behind a fill, that a
read is queued only while the testbench's own count of its subchannel's
park room has room for its stripes and a job (room comes back 1 to 40
cycles after the queued job starts), that some subchannel holds two queued
reads, that each pool assigns reads from its slots in consecutive cycles,
and measures the fill share under constant read pressure. Each job's
stripes are reported one at a time at random, starting L cycles after it
reaches its subchannel, and an LZ4 decoder ends its job only once they
have all been reported. The testbench keeps its own backlog per pool and
subchannel, checks that no job is assigned while its subchannel's backlog
is at the limit (83 stripes at L = 40) or more, and requires that some
read was held back by its backlog. A tag is given out again only once no
decoder and no subchannel of the testbench holds a job under it, because
job ends and stripe reports are matched by tag.

.. list-table:: Measured (``make test-chan`` at seed 3, ``make test-dispatch`` at seed 7)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Target
   * - Read rate at the port, one job in ten a fill, L = 40
     - 0.897 per cycle
     - 8/9 = 0.889
   * - Read rate at the port, one job in ten a fill, L = 120
     - 0.875 per cycle
     - 8/9 = 0.889
   * - Read rate at the port, host reads only, L = 120
     - 0.889 per cycle
     - 8/9 = 0.889
   * - Longest write wait, saturated reads
     - 259 cycles
     - 296
   * - Error-path fetch with host ring full and its output stalled, beyond
       one cycle per stripe
     - 103 cycles
     - L + jitter + 64 = 116
   * - Ring slots used (host, bulk, meta, error)
     - 128, 64, 16, 32
     - never above the slots
   * - Reads after a fill started starving, before it got a decoder
     - 0 to 7
     - at most 7
   * - Reads queued behind a busy LZ4 decoder, mixed traffic
       (``make test-dispatch``, seed 7)
     - 638 of 1,592
     - more than 0
   * - Largest backlog of a job's subchannel at its assignment, LZ4 and
       Deflate pools (``make test-dispatch``, seed 7, L = 40)
     - 82 and 82 stripes
     - below 83

Limitations
-----------

* The job descriptor rides beside every beat instead of going to
  integrity on a handshake of its own.
* ECC fetches of more than 32 stripes need more than one round trip, and
  so do overlapping fetches with more than 32 stripes between them. The
  slowest fetch of the error-path figure above is of that kind, and the
  figure moves between 60 and 116 cycles over seeds 1 to 10.
* A fill still being fetched waits at the output while the host ring is
  more than half full and host reads keep coming, and a host job waits
  behind a whole fill once the bulk ring is full.
* Raw reads share one input stage, so a raw read whose subchannel queue
  is full holds back raw reads of other subchannels.
* Raw reads take no decoder. The crossbar must pass raw chunk bytes from
  integrity to the host without one.
