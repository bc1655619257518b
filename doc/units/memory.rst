Memory side (rga_top_memory)
============================

``rga_top_memory`` is the part of ``rga_top`` below the front end and the
compressors. It holds the slab allocator, the job dispatcher, one
``rga_chan``, one read-side ``rga_integ_rd`` and one error path per
subchannel, the pool of ``rga_lzd`` decoders, a raw-line builder per
subchannel and the crossbars between them. Read and fill jobs come in from the front end, and
decoded lines go back to it. Eviction stripes from the compressors and
map-table stripes from the front end go out through the subchannel
schedulers.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - File
     - Contents
   * - ``rga_top_memory_pkg.sv``
     - Ticket sizing, the ticket table entry, the raw-job marker, the park
       buffer size
   * - ``rga_top_memory.sv``
     - Unit instances and wiring
   * - ``rga_top_memory_jobs.sv``
     - Ticket pool and table, decoder job hand-over, job ends
   * - ``rga_top_memory_sub.sv``
     - One subchannel: scheduler, park buffer for queued LZ4 jobs,
       read-side integrity, error path, segment correction, raw builder,
       write completions by kind
   * - ``rga_top_memory_ecc.sv``
     - Error path: correction engine, retry and resend
   * - ``rga_top_memory_ecc_intake.sv``
     - Error-path intake: records of failing jobs, ECC-only requests
   * - ``rga_top_memory_ecc_plan.sv``
     - Error-path requests of the engine's record, retries and runs
   * - ``rga_top_memory_ecc_fetch.sv``
     - Error-path requests to the scheduler, returned stripes, buffer
   * - ``rga_top_memory_ecc_events.sv``
     - Error-path log entries and the poison request
   * - ``rga_top_memory_ecc_buffer.sv``
     - Error-path buffer: codeword words in two banks, ECC stripes,
       codeword and stripe reads
   * - ``rga_top_memory_raw.sv``
     - Raw-line builder
   * - ``rga_top_memory_xbar.sv``, ``rga_top_memory_xbar_slot.sv``
     - Beats and verdicts from the subchannels to the LZ4 and Deflate
       decoders, registered per decoder slot
   * - ``rga_top_skid.sv``
     - Two-entry register slice on a valid/ready handshake
   * - ``rga_top_memory_deflate.sv``
     - Deflate decoder pool, one slot per ``rga_infl`` lane
   * - ``rga_top_memory_lines.sv``, ``rga_top_memory_arb.sv``
     - Host-line and fill-line merge, round-robin arbiter
   * - ``rga_top_memory_poison.sv``
     - Poison requests: job owners by ticket, a slot per subchannel, the
       front-end port
   * - ``rga_top_memory_status.sv``
     - CRC and ECC-fetch counts, log, retry hint, ready and idle
   * - ``*_checker.sv``, ``rga_top_memory_bind.sv``
     - Assertions

Jobs and tickets
----------------

Every accepted job (``rga_top_pkg::top_read_req_t``) takes one of 64
tickets. The ticket replaces the job's tag on its way through the
dispatcher, the subchannel and read-side integrity, so it comes back
beside every decoder beat and verdict (``rd_route_t``). The decoder half
of the job (``lzd_job_t``, with the host's own tag) waits in a table
indexed by the ticket. When the dispatcher assigns an LZ4 decoder, the
entry is read and handed to that decoder, and when the decoder's job
ready rises again the job is over, the dispatcher gets ``lzd_disp_done``
and the ticket is free. While no ticket is free, ``mem_front_read_ready``
is low.

The dispatcher gives an LZ4 decoder a second read while its first job is
still open (see the chan unit chapter). The second job waits in a register
beside the open one and is handed to the decoder in the cycle after the
first one ends, so its fetch overlaps the first one's decode. The
dispatcher learns of a job end a cycle late and never assigns a third job
(``no_third_job_a``).

A queued job's stripes must not enter read-side integrity before its
decoder opens it, so each subchannel has a park buffer beside the
integrity input: a 208-stripe queue in a RAM (``rga_fifo_ram``, room for
four LZ4-4K chunks of the largest size, 52 data stripes each) and a
four-entry queue of jobs. Each job entry therefore always finds room for
its stripes, so four queued reads of any mode can wait there, one per
entry.
When the first stripe of an LZ4 job leaves the scheduler and its ticket is
not the open ticket of its decoder, that stripe and every later stripe of
the job go into the park buffer, and the scheduler output moves on to the
next job. Once the decoder opens the job, it leaves the park buffer for
integrity. The dispatcher queues a read only while the park buffer has
room for all of its stripes and a job entry, which it holds from the
assignment on (chan unit chapter). The subchannel gives the room back
(``sub_disp_park_release`` with the job's stripe count) when a parked
job's last stripe leaves the buffer, or, for a queued job that its decoder
opened before its first stripe came, when that stripe enters integrity.
Parked jobs leave in the order they came, so a job whose decoder has
opened it can wait behind an older parked job until that job's decoder
opens it too. The older job's decoder runs a job assigned before it,
whose stripes never wait behind this buffer and come within about L + 54
cycles of its assignment under the dispatcher's backlog rule (chan unit
chapter, Dispatcher), so the wait is bounded.

Each subchannel reports every stripe of an LZ4 or Deflate job that leaves
its scheduler, into integrity or into the park buffer, to the dispatcher
(``sub_disp_stripe_valid`` and ``sub_disp_stripe``, registered), which
keeps from them the backlog of each subchannel. Raw jobs are not
reported.

The integrity input serves one source for a whole job, from its first
stripe to its last. Between two jobs it takes a correction resend first,
then a parked job whose decoder has opened it, then the scheduler. A
source whose job or first stripe has been offered keeps the input until
that job's last stripe, because an offer is never withdrawn. Every decoder
slot of the crossbar queues a whole chunk (below), so a job holds the
input only as long as its stripes take to arrive, not as long as its
decoder takes to consume them, and the raw and decoder jobs behind it on
the subchannel go on at stripe rate. This holds for a parked job opened
from the park buffer as well. This rule
keeps a correction resend of an open job from being stuck behind queued
beats: the only beats ahead of it in integrity belong to jobs whose
decoders have opened them, and those jobs drain without waiting for any
decoder. A resend waits at most for the rest of the job that holds the
input.

A decoder runs one job at a time, so the crossbar needs no arbitration as
long as only the open job's beats reach it, and a beat goes on to the
crossbar only once its ticket is the open ticket of its decoder. The
crossbar steers a beat by the decoder named in its route. A verdict is
only passed on while the decoder's job is open and carries that job's
ticket, which drops the verdict of an empty last segment that arrives
after the decoder finished. The verdict of a queued job cannot come
early, because read-side integrity releases a segment's verdict only
after the decoder has taken the segment's bytes.

Every decoder slot, LZ4 or Deflate, queues its beats in a RAM
(``rga_fifo_ram``, 80 beats of 64 bytes, ``LZ4_BEAT_DEPTH`` and
``DEFLATE_BEAT_DEPTH``). The queue holds the whole first pass of the
largest chunk (69 beats for the 52 data stripes of an LZ4-4K chunk, 68 for
a 4 KiB Deflate page), so a decoder that takes its input at 32 bytes a
cycle or slower never holds its subchannel's integrity output. It only
ever holds beats of the slot's open job, because a beat reaches the
crossbar only once its ticket is the open ticket of its decoder, and a job
ends only after its last beat. The decoder sees its input straight from
the queue's output register, and the subchannel sees a ready that comes
from the queue's count. A push into the empty queue goes straight to the
output register and shows there in the next cycle, so the queue adds the
same single cycle between read-side integrity and the decoder that a
register slice would, and nothing more on an idle read.

Verdicts must still reach the decoder after the beats of their segment.
Read-side integrity releases a verdict once the segment's last beat has
left it, but that beat can still sit in the queue. When a resend's first
beat reaches the decoder, the decoder rewinds and clears the verdicts of
the restarted segments, so a pass that overtook that beat would be
cleared and the job would never finish. Each slot therefore queues its
verdicts (up to eight, a chunk's first pass and its resend) with the
number of beats the slot had taken when the verdict arrived, and hands a
verdict on only once the decoder has taken that many beats. With the deep
queue a resend's first beat waits behind every first-pass beat still in
the queue. The LZ4 decoder takes first-pass beats up to the chunk's last
one before it takes a resend beat, so the resend reaches it only after
the whole first pass, the rewind happens then, and the first pass's
verdicts have left before the resend's own. A slot's job
can end and the next one start while a verdict waits, so the ticket and
the open job are checked again as it leaves, and a verdict of a closed
job is dropped.

The free-list responses of each subchannel reach the allocator through a
two-entry register slice (``rga_top_skid``). In ``rga_top`` the map-table responses and write
completions going to the front end, the slab requests going to the
allocator and the thresholds going to the encoders are registered the same
way, and ``STATUS.IDLE`` waits until those registers are empty.

Raw jobs
--------

A raw job needs no decoder. The dispatcher sends it straight to its
subchannel, and we mark it by setting its decoder field to all ones
(``RAW_DECODER``) before the dispatcher. Its beats and verdicts stay in
the subchannel's raw builder, which cuts the bytes into lines, keeps them
in a 32-line ring and releases a line once the verdict of its own segment
has arrived. A line of a failed segment is released with ``error`` set
and zero data. A host read releases only the requested line, and a fill
releases every line of its job in order.

The ring holds two jobs of up to 16 lines each, with one job slot per
job. The first beat of a job takes the next slot and reads the job's
table entry by its own ticket in the same cycle, so the beat is stored
without a wait. Verdicts find their slot by ticket. Lines leave from the
oldest slot, and a slot and its lines go free once all of its beats and
verdicts are in and its lines have left. The builder therefore takes the
next job's beats while the lines of the job before wait for their
verdicts or for fill ready.

A raw job enters read-side integrity only while the builder has a slot for
it, counting the raw jobs that have entered integrity and not yet reached
the builder (``raw_sub_jobs`` and a count in the subchannel). A third raw
job of the subchannel therefore waits at the integrity input, not at its
output. At the output it would hold back the correction resend of an
earlier raw job, which is the only thing that frees that job's slot.

A failing segment of a raw job is corrected like any other (Error path
chapter). Its verdict comes with ``correcting`` set, so the builder does
not count it and the segment's lines, and every line after them, wait. The
resend's first beat carries ``restart`` and the job's ticket. The builder
finds the slot by ticket and writes the resent lines over the slot's own
ring lines, from the line where the first pass put the first line of the
resent segment (kept per segment in the slot). The resend's verdicts are
final. A slot whose job has a segment under correction is not freed before
the resend's last beat has been written, even if its lines have left. For
example, a fill of a raw chunk with n = 4 whose segment 2 fails releases
lines 0 to 7 of the chunk at once, holds lines 8 to 15, and releases them
after the resend has rewritten them from ring line 8 and segments 2 and 3
have passed again.

The builder places the job's bytes by the page line of its first data
byte. For a fill it is ``decode.first_line``. For a host read it is taken
from the job itself: the requested line rounded down to the job's line
count (``chunk_len / 64``), plus ``seg_first`` segments. A host read of
line 37 of a raw page with n = 4 is sent as a one-segment job of 256
bytes, as the integrity unit chapter describes, and its first line is
37 rounded down to a multiple of 4, which is line 36.

Deflate jobs
------------

A job assigned to a Deflate slot waits in a register of
``rga_top_memory_deflate`` until that slot's ``rga_infl`` lane can take
it, which is while the lane is idle or once its current job has every
beat and a final verdict for every segment. The lane then builds the new
job's tables while the current one decodes (see the Deflate decoder
chapter). The slot goes back to the dispatcher whenever its lane could
take a job and no job waits in the register, so the dispatcher sees a
slot with a job near its end as free. The crossbar routes beats and
verdicts by the ticket of the job assigned last, because nothing more
comes for the job before it. Each job's ticket goes back to the jobs
table when the lane reports that job done. The Large build has one lane
per decoder and the Small build two, and each lane is a slot of its own.

Note that a busy slot that reports itself free can be chosen while
another lane is idle, because the dispatcher takes the lowest free slot.
The read then waits for the busy lane's current job to end instead of
starting at once. Holding a busy slot's report back while another slot is
idle and unassigned would avoid most of these cases, and is not built.

A Deflate lane takes its input at decode speed, a few bytes a cycle, and
its slot's beat queue (Jobs and tickets above) takes beats at the
integrity unit's rate whenever it has room, so the jobs behind a Deflate
job on its subchannel never wait for the decode. The queue never holds
more than one job's first pass, because a slot is
offered to the dispatcher only once its lane has the current job's last
beat, so the next job's beats find the queue holding nothing else. Only a
correction resend of that next job, which comes after its first pass, can
fill the queue, and the resend already holds its subchannel's integrity
input until its last stripe.

A Deflate slot holds at most two jobs, the one its lane decodes and a
next job. The lane takes the next job only once the current one has every
beat and a final verdict for every segment (Deflate decoder chapter), so a
correction resend is always for the job the lane decodes, and a resend of
the next job is held until it has become the current one. A Deflate job
needs no park buffer. A resend reaches the lane by the decoder named in
its route. Its first beat carries ``restart``, and the lane takes it after
setting its stages back to the checkpoint of the resent segment. No beat
ahead of the resend waits for the lane, so the resend never queues behind
another job's beats.

Each subchannel's error path names a failing segment of a Deflate job
(``ecc_deflate_failing_valid``, with the job's ticket and the segment) in
the cycle after it takes the segment's ECC fetch. The pool registers it
and passes it to the slot whose lane decodes the job with that ticket as
its current job. One that names a next job, or no job, is dropped, because
the segment's verdict will tell the lane later anyway. The lane stops at
the segment's boundary and drops the rest of the first pass (Deflate
decoder chapter, Restart).

Lines, writes and slabs
-----------------------

Host lines of all decoders, LZ4 and Deflate, and of the raw builders are
merged by a round-robin arbiter into a register that drives
``mem_front_line``, which has no ready. Fill lines are merged the same way
into a register that holds until ``front_mem_fill_ready``. The Deflate pool
is one source of each merge. It offers the line of its lowest slot that
has one, and once a line waits it keeps that slot until the line is
taken, even when a lower slot offers a line meanwhile.

Eviction stripes enter each ``rga_chan`` on its integrity write port,
map-table stripes on its map ports and free-list stripes on its
allocator ports. A write completion goes to the compressors for
``JOB_EVICT_WRITE`` and to the front end for ``JOB_MAP_WRITE``.
``mem_front_retry`` pulses when a subchannel's free-stripe count grows
after init, which happens when a deferred free reaches a free stack or a
slab limit is raised.

Error path
----------

Every segment that fails its CRC on a host read or a fill gets exactly one
ECC fetch, and nothing else reads an ECC stripe except a retry, so an
error-free run reads none. ``rga_integ_rd`` raises one ``ecc_fetch_t`` per
failing segment. Besides the ticket it names where the segment's stored
bytes start (stripe and lane), how many there are (data and CRC), the
job's slab (``rd_slab_t``: start stripe and class) and the job. The slab
comes in on ``front_mem_read_slab`` with the job and is kept in the ticket
table. The subchannel reads it by ticket when the job enters integrity,
and from there it travels with the job. We do not look the slab up when
the fetch leaves, because by then the job may have ended and its ticket
may belong to another job.

``rga_top_memory_ecc`` takes the failing segments and the job statuses of
its subchannel in the order integrity made them. A failing segment goes
ahead of the status queue only when it belongs to the job being collected,
and tickets are unique among jobs in flight, so a job's segments end up in
one record that its status closes. Records wait in a queue for the
correction engine, which takes one at a time as the Error path chapter
describes: fetch, correct each segment, retry once, resend. Every job that
the scheduler sends is marked correctable, LZ4, raw and Deflate alike. A
failing segment of a job that integrity is told not to correct would
become an ECC-only request at once, with its stripes dropped when they
return. The memory side sends no such job.

A failing job keeps its decoder slot or raw-builder slot until it has been
resent, so a subchannel never has more failing jobs than decoder slots
plus two raw slots. The queue holds all of them but the record being
collected and the engine's own: eight records on the reduced and Small
builds and twelve on the Large build (8 LZ4 decoders, 4 Deflate lanes and
2 raw slots). It must, because a full queue stops the intake, which stops
integrity's job reports, and integrity then takes no new job, including
the resend that would empty the queue.

The position of a segment is its expanded offset, 80 (stripe - start) +
lane, where the stripe distance is taken from the low 7 address bits
because a slab spans at most 65 stripes. Its codewords run from
offset / 64 to (offset + bytes - 1) / 64, and each request gives the
scheduler the class-based codeword count, floor(class / 5) being
``class * 205 >> 10``. A class of 5k holds 5k codewords and any other
class c at most c - 1, and either value gives the right data stripe
count D.

For example, the LZ4-4K page of the test with a 3330-byte chunk and n = 4
has segments of 833 bytes. Its class is 54 (m_p = 53, D = 43), and
failures in segments 0 (stored bytes 0 to 836, codewords 0 to 13) and 2
(stored bytes 1674 to 2510, codewords 26 to 39) make one record. The
engine reads data stripes ``start`` to ``start + 11`` with ECC stripes
``start + 43`` to ``start + 45``, then the data stripes holding codewords
14 to 52, then ECC stripes ``start + 48`` to ``start + 50``. Both segments
are corrected, and the job enters integrity again from the stripe holding
the first byte of segment 0.

For a job of one or two segments, the first failing segment's ECC stripes
are requested on their own ahead of its data stripes, and the engine takes
each of its codewords for correction as soon as the data word is in the
buffer. Jobs of four segments keep one request per segment, because the
scheduler holds four error-path requests at a time.

An LZ4 job whose failing segments form one run is resent on the preview
of the first device hypothesis (Error path chapter, What is built). The
subchannel sends that resend into integrity with ``correct`` set in its
pass (``ecc_sub_resend_hold``), so a segment that fails there gets a
verdict with ``correcting`` set and no fetch or log entry, and the status
of a resend never opens or closes a record.

Returned stripes enter a four-entry queue per subchannel, and a queue of
the requests sent says what each one is (data or ECC, which stripe, which
words to keep). A full queue holds the scheduler's error output through
its ready, so no stripe is dropped. The resend takes the integrity input
only between two scheduler jobs and holds it until its last stripe. The
subchannel is idle only when no record, request, stripe or resend is left.

Every first-pass CRC failure adds one to ``mem_csr_err.crc`` and makes one
log entry (kind 1, device 15). Every first read of a segment's ECC stripes
adds one to ``mem_csr_err.ecc_fetch``, so the two counts agree once the
cluster is idle. A corrected run adds its changed codewords to
``mem_csr_err.corrected`` and makes one entry (kind 2) with its device, on
its first restored segment. A
retry adds one to ``mem_csr_err.retry`` and makes no entry. A segment
still failing after its retry adds one to ``mem_csr_err.uncorrectable``
and makes one entry (kind 3, device 15). The subchannel sends its CRC
failures and these events to the status one a cycle, a CRC failure first.
A segment can change up to 18 codewords, more than one increment carries,
so the status sends the rest in the following cycles.

A job whose segment still fails after its retry raises one poison request
(Error path chapter, Poison request). The error path holds it, with the
job's ticket and start stripe, and does not resend the job until
``rga_top_memory_poison`` has taken it. That module keeps the host tag,
kind and fill frame of every accepted job in a 64-entry RAM indexed by
ticket, looks a request up while its job still holds the ticket, and keeps
the result in one slot per subchannel. A full slot is offered on
``mem_front_poison_*`` (``rga_top_pkg::top_poison_t``), one at a time in
round-robin order. A fill's request leaves its error path at the lookup,
and a host read's when the front end takes it, one cycle after it is
offered (Front end chapter, Poison requests). A subchannel with a full slot can raise its next
request but keeps it, and holds that job's resend, until its slot is free.
No request is dropped: ``rga_top_memory_poison_checker`` asserts that each
request stays offered and unchanged until taken, that a host read's is
taken only with the front end's handshake, and that a waiting request's
ticket is not handed to a new job.

Every Deflate job that ends with a format error, with all of its CRCs
passed, adds one to ``mem_csr_err.format`` two cycles after its lane
goes idle, and makes no log entry.

``front_mem_read_slab`` is new on the cluster boundary. The front end
must drive it with the start stripe and class of the map entry behind each
job. ``rga_top`` does not connect it yet, and an open port reads as zero,
which points the fetches of a failing segment at the wrong stripes (the
counts stay right).

Ports left idle
---------------

Scrub is not built and some unit outputs are not needed here, so these
ports are tied off or left open.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Port
     - State
   * - ``rga_chan.scrub_chan_job_*``, ``scrub_chan_write_*``
     - Valid low. The scrub engine is not built.
   * - ``rga_integ_rd.integ_chan_credit``
     - Open. The scheduler uses the beat ready.
   * - ``rga_integ_rd.integ_csr_crc_fail_count``
     - Open. Counts come from the log pulses.
   * - ``rga_chan_dispatch.disp_host_time``
     - Open. The cluster has no port for it, so the front end must stamp
       reads with its own cycle count, reset with the block.

Tests
-----

``make test-memory`` runs the cluster on the reduced build against two
DDR5 models (L = 40). ``dv/memory/memory_cases.py`` stores ten corpus
pages with the reference writer (LZ4-4K, LZ4-1K with n = 1, 2 and 4, raw
with n = 4 and n = 1, Deflate-1K, an LZ4-4K page with two failing
segments and a raw page with one), and 30 pages with device faults (one
of them a clean copy of a faulted page), and
the testbench reads every line of three pages one job at a time, then
sends four Deflate-1K reads (the last line of each chunk) followed by 36
host reads of the LZ4-4K, LZ4-1K and raw pages of the same subchannel, one
every 40 cycles, and fails the run if any of these reads takes more than
four idle bounds less the front-end share, then
runs the crowded phase (below), then
sends the seven jobs with a failing segment one at a time, then the 130
device-fault jobs one at a time, runs 203 mixed
host reads and fills with fill backpressure, DRAM jitter and ready gaps,
exercises the allocator, eviction, map-table and deferred-free ports, and
resets in mid-traffic with a job offered in the first cycle after the
reset. Expected lines come from the corpus page. The mixed phase reports
how many reads were queued behind an open LZ4 job.

The crowded phase keeps 16 host reads outstanding, each with a tag that
no open read holds, for 220 reads and 20 fill chunks. Two reads in seven
are LZ4-4K reads of page 0 on subchannel 0 (40-stripe jobs), one in seven
are raw reads of subchannel 0, three in seven LZ4-1K reads and one in
seven raw reads of subchannel 1, each of a random line. Every twelfth job
is a fill chunk of an LZ4-1K page, with at most two out. Meanwhile an
eviction stripe is offered in one cycle of four on average, to a random
subchannel, above the stored slabs. The testbench reports the worst read
per mode, accepted to line, against four idle bounds less the front-end
share (436 cycles for raw and LZ4-1K, 820 for LZ4-4K), and the cycles in
which the LZ4 decoders had no job, had a job and no beat offered, or had a
beat. ``make test-memory-crowded`` runs the same testbench with
``+crowded_bound``, which fails the run when a bound is missed.

A device fault damages every byte the device holds in every stripe of
the slab, data and ECC regions alike. The single-device pages are listed
below, and every host read and fill of them must return the page's own
data. The testbench leaves ``ERASED_DEVICE`` clear, so every correction
infers its device. The top-level fault tests name it.

``+fault_trace`` makes the testbench print the steps of each correction
(failing segments, requests, the correction, the resend's stripes and the
decoders' restarts) with the cycle of each, and every fault-phase job's
latency.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Pages
     - Failed device
     - Jobs per page
   * - LZ4-1K, n = 1, 2 or 4
     - one page per device 0 to 9
     - host reads of lines 5, 30 and 63, fill of chunk 2
   * - LZ4-4K, n = 4
     - 3
     - host reads of lines 0, 31 and 63
   * - LZ4-4K, n = 4, a 3480-byte chunk of 44 data stripes, stored twice
     - none, and 6
     - host read of line 63 from each, so the testbench reports what the
       fault adds to the clean read
   * - raw, n = 1, 2 or 4
     - one page per device 0 to 9
     - host reads of lines 0, 5, 31 and 63, fill of one chunk
   * - Deflate-1K, n = 4, 2, 1 and 4
     - 1, 4, 8 and 9
     - host reads of lines 0, 17, 40 and 63, fill of one chunk
   * - Deflate-4K, n = 4, stored four times
     - none, 4 in data stripe 10 (segment 2), 6 in data stripe 6
       (segment 1), 2 in data stripe 2 (segment 0)
     - host reads of line 35, fill of the page with device 4 failed

The host reads cover the first line of a chunk, a line inside a segment,
the last line of a chunk and the last line of the page. An LZ4-1K, a raw
and a Deflate-1K page with n = 1 each have devices 2 and 7 damaged in the
stripes that lie wholly inside chunk 1, so host reads and the fill of
chunk 1 must return error lines after one retry, each with one poison
request, and reads of the other chunks must return data. The ECC reads and fetch counts of these jobs are checked
as for the other failing jobs, and the testbench reports the worst
accepted-to-line latency of a corrected host read against the idle bound
plus L + 48, per mode (raw against the LZ4-1K bound). A Deflate-4K read
is instead taken against the clean read of the same line, which comes
first, and the cycles it adds must stay within L + 48. For every Deflate
resend it also measures the time from the resend's first stripe entering
integrity to its first beat being taken by the lane, and from that beat
reaching the lane to its being taken. ``make test-memory-fault-latency`` runs the same testbench
with ``+fault_latency``, which fails the run when that bound is missed.

``make test-memory-deflate-pool`` runs ``rga_top_memory_deflate`` alone
with one decoder of two lanes. Slot 1 decodes a fill while the fill output
is held, slot 0 starts a fill once slot 1 offers a line, and the output is
let go 40 cycles after both offer lines and then taken at random. Two host
reads follow the same way. The testbench checks that a waiting line holds
on both outputs, every line's data (from zlib) and the order of the fill
lines.

The generator also works out, from the storage format alone, which
segments of each job hold a corrupted byte and which ECC stripes hold the
check bytes of those segments' codewords. The testbench watches every read
command at the stripe ports and counts the reads of each ECC stripe of the
stored slabs. After each of the jobs sent alone, the reads must equal
that job's expected stripes exactly once and ``mem_csr_err.ecc_fetch``
must have counted one fetch per failing segment. After the idle phase no
ECC stripe may have been read, and at the end of the loaded phase and of
the reset phase the reads per stripe and the fetch count must match the
sum over the jobs sent. The cluster must be idle before each comparison,
which includes every fetch having returned. The checker
``rga_top_memory_ecc_checker``, bound to each subchannel, asserts that a
fetch is sent only while a CRC failure of that subchannel is waiting for
one, that none is waiting once the subchannel is idle, that error-class
stripe reads and ECC beats occur only while a fetch is open, and that each
fetch returns exactly the ECC stripes of its codeword range. It also bounds
the failures waiting for their fetch by where they can wait: at most nine
in read-side integrity (its ECC queue and one more while the log is a
cycle behind), at most six of jobs that are not
corrected (intake register, four-entry ECC-only queue, request register),
and at most 41 of corrected jobs (intake register, and four segments each
in the record being collected, the eight queued records and the engine's
record), 56 in all on the reduced build. The corrected jobs' share is
large because the engine sends the fetches of one record at a time, so
every other failing job of the subchannel waits behind a whole correction
and retry. The share of jobs that are not corrected is kept, although the
memory side now marks every job correctable.

The testbench takes each poison request with a ready that is high about
one cycle in four. After each fault-phase job it checks that exactly one
request came for each job with lines that must fail, with that job's
subchannel, start stripe, kind and host tag or fill frame, and none for
any other job, and after the loaded phase that the total matches the jobs
sent.

Every valid/ready handshake of the cluster carries a hold assertion: once
valid is high without ready, valid stays high and the payload stays the
same until the transfer. ``rga_top_memory_checker`` holds the fill lines,
slab grants, poison requests, map-table responses, the jobs offered to
the dispatcher, the host and fill lines of every line source and the LZ4
decoder jobs, ``rga_top_memory_sub_checker`` holds the job and beats
entering each subchannel's read-side integrity and the beats leaving it,
and ``rga_chan_checker``
holds each scheduler's job, error-path, integrity, ECC-beat, map and
free-list ports and its stripe command. Each hold check is an instance of
``rga_chan_hold_checker``, which keeps the previous cycle in its own flops.
We do not write these checks with ``$stable`` or ``|=>``, because Verilator
5.052 keeps one sampled past value per module for them, shared by every
iteration of a generate loop. The map-table response check of subchannel 1
used to compare subchannel 1's response with subchannel 0's past one and
failed in ``top_backpressure`` and ``top_axi_errors``, although the
response itself never changed while held. The ticket offered to the
dispatcher is one of them. It is kept until the job is taken, even when a
lower ticket frees up meanwhile.

.. list-table:: Measured (seed 5)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Target
   * - Idle LZ4-4K read, job accepted to line, worst line
     - 195 cycles
     - L + 168 - 12 = 196
   * - Idle LZ4-1K read, worst line
     - 98 cycles
     - L + 72 - 12 = 100
   * - Idle raw read, worst line
     - 62 cycles
     - L + 72 - 12 = 100
   * - Job accepted to first stripe command
     - 5 cycles
     - part of the 12-cycle front-end share
   * - Mixed phase, LZ4 and raw reads behind Deflate reads on one
       subchannel, worst read (raw, LZ4-1K, LZ4-4K)
     - 70, 192 and 284 cycles
     - 4 (L + 72) - 12 = 436, 436 and 4 (L + 168) - 12 = 820
   * - Mixed phase, Deflate-1K reads, worst (four on one lane)
     - 1,943 cycles
     - 4 (L + 720) - 12 = 3,028
   * - Crowded phase, worst read (raw, LZ4-1K, LZ4-4K)
       (``make test-memory-crowded``)
     - 174, 380 and 814 cycles
     - 436, 436 and 820
   * - Crowded phase, LZ4 decoder cycles with no job, with a job and no
       beat, with a beat
     - 94, 7,770 and 6,794
     -
   * - ECC stripes read by error-free jobs
     - 0
     - 0
   * - ECC fetches per failing segment, jobs sent alone
     - 1 (7 jobs, 11 segments, 30 stripe reads, and 135 fault-phase jobs)
     - 1
   * - CRC failures, ECC fetches and CRC log entries before the reset
     - 477, 477 and 477
     - 477
   * - ECC stripe reads in the whole run
     - 1,052
     - 1,052 from the layout
   * - Single-device fault, corrected LZ4-1K host read, worst line
     - 232 cycles
     - L + 72 - 12 + L + 48 = 188
   * - Single-device fault, corrected LZ4-4K host read, worst line
     - 318 cycles
     - L + 168 - 12 + L + 48 = 284
   * - Single-device fault, corrected raw host read, worst line
     - 233 cycles
     - L + 72 - 12 + L + 48 = 188
   * - Single-device fault, corrected Deflate-1K host read, worst line
       (``make test-memory-fault-latency``)
     - 840 cycles
     - L + 720 - 12 + L + 48 = 836
   * - Single-device fault, corrected Deflate-4K host read of line 35,
       cycles over the clean read, worst (``make test-memory-fault-latency``)
     - 111 (953 in all)
     - L + 48 = 88
   * - Single-device fault, 44-stripe LZ4-4K chunk, line 63, cycles over
       the clean read (``make test-memory-fault-latency``)
     - 120 (315 in all)
     - L + 48 = 88
   * - Deflate resend, first stripe into integrity to first beat taken by
       the lane, worst of 26 (``make test-memory-fault-latency``)
     - 493 cycles
     -
   * - Deflate resend, first beat at the lane to taken, worst of 26
     - 5 cycles
     -
   * - Device-fault phase: codewords corrected, uncorrectable segments,
       retries, poison requests
     - 1190, 9, 9 and 9
     - 9 uncorrectable segments and 9 requests (the two-device jobs)
   * - Reads queued behind an open LZ4 job, from the start of the run to
       the end of the loaded phase
     - 275
     - more than 0

The 12 cycles taken off are the front-end share of the Budgets chapter.

Loaded reads on the Small build
-------------------------------

We run ``top_loaded_latency`` on the Small build with the memory-side
trace. Each value of L gets its own accounting over the log lines from
its warm-up report to the next one:

.. code-block:: sh

   make JOBS=2 TOP_BUILD=SMALL TOP_RTL_LIST=dv/memory/top_trace.f \
     TOP_BUILD_DIR=build/top_small_trace TOP_ARGS="+PAGES=4096 +LOAD_TRACE" \
     TOP_SET=top_loaded_latency top-set
   python3 dv/memory/load_trace.py --latency 40 <lines of the L = 40 phase>

The figures of the last run are in the Budgets chapter. The last traced
run, made before the slot queues and the backlog rule, with ``+LOAD_PAGES=8 +LOAD_WRITES=0`` at L = 40, found LZ4-4K reads
waiting 204 cycles on average in the dispatcher and LZ4-1K reads 25, and
212 of 608 reads queued behind their decoder's open job after their first
stripe.

Limitations
-----------

* The loaded phase of ``make test-memory`` (reduced build, heavier than
  the requirement's load, seed 5) still exceeds four idle bounds. The
  worst host jobs without a failing segment, accepted to line, took 1,261
  cycles on LZ4-4K, 766 on LZ4-1K, 231 on raw and 799 on Deflate-1K
  pages. The two LZ4 decoders are the limit, because an LZ4 job holds its
  decoder until the last beat of its chunk has arrived (known-issues
  list). The crowded phase meets its LZ4-4K bound by only 6 cycles (814
  against 820, ``make test-memory-crowded``).
* A corrected raw or Deflate host read misses the single-device budget,
  for the same reasons as an LZ4 read (Error path chapter, What is built).
  A Deflate lane decodes again from the failing segment's boundary, so
  what the error path's time does not overlap with the decode of the
  segments before it is added in full.

* 64 tickets bound the jobs in flight on the memory side, against 256
  host reads. The loaded test needs at most 16 reads and 16 fill chunks at
  once.
* A raw builder holds two jobs. A third raw job of the subchannel waits
  at the integrity input, and holds back the scheduler's jobs behind it,
  while both of the earlier ones still hold lines.
* The test target's Verilator build takes longer than 90 seconds on two
  cores.
* The error path keeps one record in its engine at a time, and each
  subchannel has its own ``rga_integ_fix``.
* Until ``rga_top`` drives ``front_mem_read_slab``, fetches at the top
  level read the wrong stripes.
