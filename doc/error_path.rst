Error path
==========

Data slabs carry no check bytes on the normal read path. The read side of
``rga_integ`` checks the CRC-32C of every segment as the stripes stream
in, and the Reed-Solomon check bytes are fetched only for a segment that
fails. The CRC is always the final judge. Corrected data is used only
when it passes the CRC again, so a fault beyond the code's reach ends in
poison rather than wrong data. The one exception is a corruption that
happens to pass CRC-32C, which we accept at its probability of about
2^-32 per failing segment.

Detection
---------

The decoder consumes chunk bytes before their verdicts arrive and holds
back any line that depends on a segment without a passing verdict. A
segment that fails on a host read or a fill issues exactly one ECC fetch
(``JOB_ECC_FETCH``). The fetch reads the ECC stripes of every codeword
overlapping the segment, plus any data stripe those codewords need that
the job did not read. Several segments of one job may fail, and their
fetches may be in flight together.

Once the block is idle, ``ERR_ECC_FETCH`` equals ``ERR_CRC``. An
error-free run with scrub off reads no ECC stripe at all.

Correction
----------

The shared RS decoder takes one codeword per cycle and finishes a pass in
at most 12 cycles. The passes are pipelined, so the second pass of one
codeword overlaps the first pass of the next. Every subchannel's error
path, the map-table check and the free-list node check take turns on it in
passes of up to 16 codewords, round robin. A requester waits at most
(R - 1) x 16 cycles for its turn with R requesters, which is 160 cycles on
the Large build and 96 on the Small one, and without contention each
codeword costs two cycles more than the decoder alone.

#. Every codeword of the failing segment is first decoded blind, which
   corrects up to 8 symbol errors.
#. A codeword that fails blind is decoded again with the named device's
   symbols as erasures. Once a device is named, a codeword whose check
   bytes sit on that device cannot pass blind, so its erasure decode is
   queued as it arrives instead of after its blind result. These are its 8 data symbols on that device and,
   when the codeword's check bytes sit on it, its 8 check symbols too, so
   up to 16 erasures. The device is named by ``ERASED_DEVICE[s]`` when
   that is valid. Otherwise it is the device on which a codeword of the
   same job was corrected blind, when all of that codeword's corrected
   symbols lay on one device.
#. When no device is named, a codeword that fails blind is decoded with
   each of its two check-byte devices, 2 (j mod 5) and 2 (j mod 5) + 1,
   erased in turn, and the CRC picks the result.
#. The corrected bytes of the segment must pass the CRC again. The
   decoder then restarts at the last sequence boundary before the
   segment, and the read continues.

The implicated device of a correction is the one on which its
corrections of the restored bytes lay: the blind corrections, and the
erased device when its erasure changed bytes of the segment. A device
whose erasure restores the segment without changing any of its bytes is
not implicated. For example, with device 1 failed on a raw page with four
segments per chunk, line 22 is read from codewords 20 to 24. Codeword 20
fails blind, and erasing device 0 also restores the segment, because
every symbol it changes lies outside the segment. Codewords 21 to 23 were
corrected blind on device 1, so device 1 is implicated.

We decode blind first because a device named by one codeword can be wrong.
A transient error that a blind pass fixes on one device would otherwise
push every other codeword of the job into erasure decoding on the wrong
device, where 8 erasures and 8 real errors exceed the code.

Every corrected codeword adds to ``ERR_CORRECTED``. A corrected run of
neighbouring failing segments makes one log entry (kind 2) on its first
restored segment, with the stripe of that segment's first byte, naming the
implicated device (15 when the corrections spread over more than one).

Retry and poison
----------------

If the segment still fails, its data and ECC stripes are read once more
(``JOB_RETRY``) and decoded again the same way. If that fails too, the
segment is uncorrectable.

* A host read gets SLVERR with zero data.
* A fill marks lines of the chunk as poisoned in the frame. Of the
  chunk's lines that are not full, at least those the fill could not fill
  (for a raw chunk, the lines of its failing segments) and at most all of
  them are poisoned.
* A poison request (``PAGE_OP_POISON``) carrying the subchannel and start
  stripe of the slab goes to the hazard table. It changes the entry only
  if the entry still names that slab, and is otherwise only logged. On a
  compressed page it sets ``poison``. On a raw page it starts a fill and
  an eviction instead, which store the page raw with n = 1 and a
  line-poison mask. The fill meets the failing segment again, and its
  chunk's lines that are not full are poisoned in the frame as for any
  failing fill (Interface chapter, Poison, gives the bounds of the mask).
* ``ERR_UNCORRECTABLE`` counts the segment, the log records it and the
  ``UNCORRECTABLE`` event is raised.

A decoder format error after every CRC passed is handled the same way
(SLVERR, poison request, ``ERR_FORMAT``, log, event).

Poison request
^^^^^^^^^^^^^^

A job raises at most one poison request, however many of its segments
stay uncorrectable. The request names the failing subchannel and the
slab's start stripe, and the front end adds the page, which it finds from
the host read's tag. The memory side raises it as soon as the first
segment of the job is known to fail after its retry, and the job is not
resent into read-side integrity before the front end has taken the
request.

The front end takes every request one cycle after it is offered, and a
host read's request then waits in a queue of its own for the hazard
table. We take it at once because its place in page order can wait for an
eviction of the page, and that eviction's fill may need the same error
path. Instead, the front end holds back every line of the failed read
until the hazard table has placed the request, so the read's SLVERR still
comes after the request has its place in page order. The read's reader
registration moves to the request at placement and is released once the
request has been applied or logged, so the slab cannot be reused before
the location check (Ordering chapter, rule on poison requests).

Some requests are taken and dropped. Their segments are still counted in
``ERR_UNCORRECTABLE`` and logged.

* A fill's request. It would have to wait for the fill's own eviction,
  whose commit moves the entry off the failing slab, so it could never
  change the entry. The fill's lines are already poisoned in the frame and
  reach DRAM as the page's line-poison mask.
* A request of a host read that has already been answered, or whose tag
  has been placed again since its job was built. The job carries its tag's
  placement count, modulo 16, in its frame field, and the front end
  compares it. Such a request comes from a segment after the read's own
  line, and a later read of the failing lines raises its own request.

What later reads of the page see follows from page order:

* A read that resolves the entry after the request has been applied sees
  ``poison`` and gets SLVERR with zero data (see the Interface chapter,
  Poison). Once the block is idle, every read of the page does.
* A read that resolves the entry before that, which can be a read placed
  after the request because the request does not hold up host requests,
  reads the failing slab again. It gets SLVERR after its own retry and
  raises its own request, which changes nothing if the first one has
  already poisoned the entry. It never gets wrong data with OKAY.
* An eviction that committed a new slab before the request is applied
  leaves the entry naming another slab, so the request is only logged and
  the page keeps the new data.
* On a raw page, a read that resolves the entry before the conversion's
  commit reads the failing slab. It gets SLVERR after its own retry, or
  correct data once the fault has gone. A read that resolves the
  converted entry reads the mask first, and a masked line gets SLVERR.
* A whole-line write clears the poison of that line as usual.

For example, a host read of line 40 of an LZ4-1K page with two failed
devices in chunk 2 fails its segment, is retried and fails again. The
error path raises one request (subchannel and start stripe of the slab),
the hazard table places it, and only then is the job resent, so the line
leaves with SLVERR. Once the request has set ``poison``, every line of the
page reads as SLVERR until it is written whole.

Line-poison mask
^^^^^^^^^^^^^^^^

A raw page with a mask reads the mask and its CRC with every line. A
failing mask CRC is handled like a failing segment, with one ECC fetch for
codeword 64, correction and retry. If the mask stays uncorrectable, every
line of the page counts as poisoned.

The front end reads the mask with a job of its own (a mask job, 8 bytes and
their CRC at expanded offset 4112) before the line's job, and sends the
line's job only when the line's bit is clear. A fill reads the mask first
in the same way and poisons the returned lines whose bits are set (Front
end chapter, Line-poison masks).

Inline-ECC stripes
------------------

Map-table and free-list stripes have no CRC. Every read of one is decoded
with its inline check bytes, blind first and then with
``ERASED_DEVICE[s]`` as erasures if that is valid. Corrections count in
``ERR_INLINE_CORRECTED``. An uncorrectable stripe is read once more, and
if it fails again it counts in ``ERR_INLINE_UNCORRECTABLE``, is logged and
raises ``UNCORRECTABLE``.

* An uncorrectable map-table stripe is installed in the map cache as four
  entries with mode zero and ``poison`` set, marked dirty so that the
  write-back replaces the bad stripe. Every line of those four pages then
  reads as poisoned until it is written whole. Their old slabs are lost
  until the next init.
* An uncorrectable free-list stripe ends that free list. The slabs it
  linked are lost until the next init.

Error-path resources
--------------------

ECC fetches and retries have their own reserved read credits in
``rga_chan`` and their own buffer in ``rga_integ``. Normal jobs can hold
every other credit and still never block the error path. The latency
bound of a single-device fault is in the Budgets chapter.

What is built
-------------

Correction is built for LZ4, raw and Deflate jobs, host reads and fills
alike. Each subchannel has an error path (``rga_top_memory_ecc``) with its
own buffer and its own ``rga_integ_fix``, and every ``rga_integ_fix`` runs
its passes on the one shared decoder.

#. Read-side integrity marks every job that the scheduler sends as a first
   pass that may be corrected. A failing segment gets a verdict with
   ``correcting`` set and raises its one ECC fetch request, and the job's
   status follows its last segment. The LZ4 decoder, the raw-line builder
   and the Deflate lane all hold the lines that depend on such a segment
   until the resend has been judged.
#. The error path takes a job's failing segments as they come. For a
   Deflate job it names each one to the Deflate pool (ticket and segment)
   in the cycle after it takes the segment's fetch, and the pool passes it
   to the lane whose current job has that ticket. The lane then stops its
   decode at the segment's boundary (Deflate decoder chapter, Restart).
   The segment's verdict would reach the lane much later, behind the
   segment's beats, which the lane takes only at its decode rate. When its
   engine is idle it starts on the job at the first failing segment,
   before the job's status closes the record, and otherwise once the
   record reaches the head of its queue. It fetches, in this order, the
   data and ECC stripes of each failing segment's codewords, the data
   stripes between failing segments that are not neighbours, and the data
   stripes from the last failing segment to the codeword holding the job's
   last stored byte. For a job of one or two segments, the ECC stripes of
   the first failing segment go in a request of their own ahead of its
   data stripes, and each of its codewords is handed over as soon as its
   data word is in. A job of four segments keeps one request per segment,
   because the scheduler holds four error-path requests at a time and a
   fifth would wait for the first to return. Data stripes are cut into 64-byte codeword words as
   they arrive and kept in two RAM banks by word parity, and ECC stripes
   are kept whole. A segment that shares its first codeword with the
   failing segment before it leaves that word as the earlier fetch wrote
   it.
#. Each record takes ``ERASED_DEVICE[s]`` of its subchannel when the
   engine loads it, and names that device to ``rga_integ_fix``, which
   queues the erasure decode of every codeword of the device's check-byte
   group as the codeword arrives.
#. Neighbouring failing segments form a run, and each run is corrected in
   one request to ``rga_integ_fix``. A codeword is handed over as soon as
   the fetch that read its check bytes is back, so a run is being
   corrected while its later segments are still being read. The corrected words are written back over the
   bytes of the restored segments only, because bytes outside a segment
   are not judged by its CRC.
#. If a segment of the run is not restored, the data and ECC stripes of
   every such segment are read once more (``JOB_RETRY``, counted in
   ``ERR_RETRY``) and the run is corrected again. A segment that still
   fails counts in ``ERR_UNCORRECTABLE`` and is logged. The first such
   segment of the job raises its poison request (``ecc_poison_t``: ticket
   and start stripe). ``rga_top_memory_poison`` looks up the job's host
   tag, kind and fill frame by ticket, keeps the request in a slot of its
   subchannel and offers the slots to the front end one at a time.
#. The job is then sent into read-side integrity again, between two
   scheduler jobs, starting at the first failing segment's first stored
   byte and running to the job's last stripe. Each stripe is rebuilt from
   two neighbouring words. The first decoder beat carries ``restart``, and
   the verdicts of this pass are final, so a segment that is still wrong
   fails its CRC here and its lines are released with ``error``. Once the
   last run is known to need no retry, a stripe is sent as soon as both of
   its words are final, so the resend trails the corrected words instead
   of waiting for all of them.
#. An LZ4 job whose failing segments form one run is resent earlier, on a
   preview. While ``rga_integ_fix`` rechecks the run for the first time,
   it also streams each codeword of one device hypothesis as soon as the
   codeword is final: the device named by a blind correction by the time
   the walk meets the first codeword that failed blind, else the first
   check-byte device. The error path writes these words into its buffer
   and starts the resend on them at once. This resend is marked so that a
   failing segment gets a verdict with ``correcting`` set, which the
   decoder holds, and raises no fetch and no log entry. Once the preview
   has gone out, a segment is judged by the CRC of the streamed hypothesis
   alone, so the result equals the preview whenever every segment passed
   it (``kept``), and the job is then done. Otherwise the job is resent
   again from the first failing segment, after the other hypothesis or the
   retry, and the decoder rewinds once more. A resend whose segments all
   passed has let the decoder end the job, which is why no resend may
   follow it. Raw and Deflate jobs take a single resend.

Every segment fetch reads the ECC stripes of its codewords once, so
``ERR_ECC_FETCH`` still equals ``ERR_CRC`` once the block is idle. A
corrected run makes one log entry (kind 2) on its first restored segment,
with the device that ``rga_integ_fix`` reports, and adds the run's changed
codewords to ``ERR_CORRECTED``. A segment of the run that stays
uncorrectable after its retry makes its own entry.

``make test-memory`` damages every device in turn on LZ4-1K and raw
pages with one, two and four segments per chunk, and four devices on
Deflate-1K pages, data and check bytes alike, and every line comes back
correct. Two devices damaged inside one chunk of an LZ4-1K, a raw and a
Deflate-1K page fail only that chunk's lines, after one retry. A Deflate-4K
page in four segments is read at line 35 clean, then with one device
failed in a data stripe of segment 2, of segment 1 and of segment 0. The same single-device jobs then run
in pairs, one on each subchannel at once, while a testbench load keeps
the map-table port of the shared decoder busy in bursts. Every line of
the pairs must come back correct with one ECC fetch per failing segment.
``make test-memory-fault-latency`` (reduced build, L = 40, no load on the
map-table port) measures a corrected host read at up to 224 cycles from
acceptance to line on LZ4-1K pages and 318 on LZ4-4K pages, against
budgets of 188 and 284 (known issues list). With the load on the
map-table port, ``make test-memory`` measures 242 and 329 cycles for
the same jobs. The load comes in bursts drawn from the testbench's random
stream, so these two figures move by several cycles with anything that
runs before the fault phase, even when the design is unchanged.

.. list-table:: Single-device fault, corrected host read, job accepted to line (``make test-memory-fault-latency``, reduced build, L = 40)
   :header-rows: 1
   :widths: 40 30 30

   * - Mode
     - Worst line
     - Budget
   * - LZ4-1K
     - 224 cycles
     - 188
   * - LZ4-4K
     - 318 cycles
     - 284
   * - LZ4-4K, 44-stripe chunk with device 6 failed, line 63, over the
       clean read of the same line (195)
     - 120 cycles (315 in all)
     - 88 (L + 48)
   * - raw
     - 216 cycles
     - 188 (the LZ4-1K bound)
   * - Deflate-1K
     - 840 cycles
     - 836
   * - Deflate-4K, line 35, over the clean read of the same line, failing
       segment 2, 1 and 0
     - 13, 18 and 111 cycles (953 in all at worst)
     - 88 (L + 48)

Every budget is missed but two of the Deflate-4K cases (known issues
list). On the same run the first beat of a Deflate resend was taken by its
lane at most 493 cycles after the resend's first stripe entered integrity,
and at most 5 cycles after it reached the lane, over 26 resends.

For example, the corrected read of line 63 of the 44-stripe LZ4-4K chunk
(``make test-memory-fault-latency`` with ``+fault_trace``) sees segment 0
fail 65 cycles after the job is accepted, its fetch back after 132 and
the first resent stripe enter integrity at 156. From there the decoder
decodes the whole chunk again at its own rate, and the line leaves at
315. The fetch still reads the data stripes again ahead of the check
bytes (14 of them for segment 0), and the rest of the time is the
second decode of the chunk.

For example, in the fill of the Deflate-4K page whose segment 2 fails,
the error path takes the segment's fetch 435 cycles after the job is
accepted, while the lane still decodes segment 1. The lane stops at boundary 2 about 210
cycles later, and the corrected resend enters integrity 75 cycles after
that. Those 75 cycles, the rewind and the refill of the input ring are
what the fault adds. Most of the error path's time, from the fetch to the
resend, is hidden behind the decode of the segments before the failing
one, so the added time is largest when the failing segment is an early
one (table above).

At the top level, on the Small build at 4096 pages (seed 1),
``top_fault_misnamed_device``, ``top_fault_under_load``,
``top_two_device_fault``, ``top_flush_poison`` and ``top_poison_raw_page``
pass with raw and Deflate jobs corrected. On the reduced build
(``make top-set``, seed 1) the first four of them pass as well.
``top_fault_device_sweep``, whose pages include raw ones, fails on both.
On the reduced build it spent its budget of 1,000,000 cycles at about read
8,960 of its 12,800, with 25 reads open for up to 14,500 cycles while
others still completed, because every read on the failed device now waits
for a correction and each subchannel corrects one job at a time. On the
Small build it did not finish within the 1,800-second limit of its make
target on a shared machine.

The resend reaches each kind of job in its own way:

* An LZ4 decoder rewinds to the last sequence boundary before the resent
  segment.
* The raw-line builder finds the job's slot by ticket and writes the
  resent lines over the job's own ring lines, from the line where the
  first pass put the resent segment's first line. The slot is kept until
  the resend's last beat has been written.
* A Deflate job goes back to the ``rga_infl`` lane that holds it. The
  lane has stopped its decode at the resent segment's boundary and dropped
  the rest of the first pass, so it sets every stage back to its
  checkpoint at that boundary as soon as the resend's first beat arrives,
  and takes it.

A resend must never queue behind beats that wait for their own decoder,
because the job holding that decoder could be the one being resent. Three
rules keep it clear. A queued LZ4 job is parked until its decoder opens it
(Memory side chapter). A Deflate lane takes a next job only once its
current job has every beat and a final verdict for every segment, and a
resend of the next job is held until it has become the current one, so a
resend is always for the job the lane decodes. Beats of a next job that
wait at a subchannel's output wait only for the end of a current job that
needs nothing more from any subchannel. A raw job enters integrity only while the raw builder has a
slot for it, counting the raw jobs already inside, so a raw job never waits
at the integrity output.

``make test-memory`` checks that each job with two failed
devices in one chunk raises exactly one poison request, with the
subchannel, start stripe, kind and tag or frame of the job, while the
front end takes a request in only about one cycle in four, and that no
other job raises one.

These parts are not built yet:

* the fetch of only those data stripes that the job did not read. The
  error path reads every data stripe from the first failing segment to the
  end of the job, because it keeps none of the first pass
* an early resend for raw and Deflate jobs and for LZ4 jobs whose failing
  segments are not neighbours. These are resent once the last run is
  judged. Since a device fault fails every segment, the LZ4 decoder
  restarts at the chunk's first sequence in every case and decodes a 4 KB
  chunk again in full, which keeps a corrected read over the
  single-device budget
* ``ERASED_DEVICE`` for map-table and free-list stripes. An erasure pass
  would gain nothing there yet. A device holds 8 symbols of an inline-ECC
  stripe, which a blind pass already corrects, and the decoder's erasure
  mode corrects no error outside the erased device
* a log entry for a corrected map-table stripe. It is counted in
  ``ERR_INLINE_CORRECTED``, but only free-list nodes log their
  corrections
* patrol scrub, whose port on the shared decoder is tied off
* the inline-ECC decode of map-table and free-list stripes
