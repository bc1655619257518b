rga_integ integrity unit
========================

The integrity unit puts the CRC-32C segments and the RS(80,64) check bytes
around every stored chunk and takes them off again on the way back. There
are three kinds of instance. The write side (``rga_integ_wr``) sits behind
each encoder and turns a page of chunk bytes into the data and ECC stripes
of its slab. The read side (``rga_integ_rd``) sits behind each subchannel,
strips and checks the CRCs of the stripes a read job brings back and feeds
the chunk bytes to the decoder. One RS decoder (``rga_integ_rsdec_share``)
is shared by every subchannel's error path, the map-table check and the
free-list node check. The stored format itself (segments, expanded
block, codewords, slab layout) is the one in the specification's storage
format chapter, and this page only describes how the hardware produces and
checks it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_integ_pkg.sv``
     - Sizes, the poison-mask sideband, read-side report structs, decoder
       types and the GF(2^8) multiplier
   * - ``rga_integ_table_pkg.sv``
     - Constant GF(2) matrices and GF tables, written by
       ``gen_integ_tables.py``
   * - ``rga_integ_crc.sv``
     - CRC-32C over 0 to 16 bytes a cycle (write side)
   * - ``rga_integ_crc_check.sv``
     - CRC-32C check of lane ranges of 80-byte stripes (read side)
   * - ``rga_integ_rsenc.sv``
     - RS(80,64) encoder, one message a cycle
   * - ``rga_integ_wr.sv``, ``rga_integ_wr_stripe.sv``
     - Write side: segment walk and codeword packer, stripe assembly
   * - ``rga_integ_rd.sv``, ``rga_integ_rd_pack.sv``,
       ``rga_integ_rd_report.sv``
     - Read side: beat queue, splitter, verdict release, decoder packer,
       job status and ECC-fetch requests
   * - ``rga_integ_fix.sv``, ``rga_integ_fix_pick.sv``
     - Correction of one failing segment: blind and erasure passes on the RS
       decoder, device choice and the CRC recheck, and the pick of the next
       erasure decode
   * - ``rga_integ_rsdec.sv``, ``rga_integ_rsdec_bm.sv``,
       ``rga_integ_rsdec_forney.sv``
     - RS decoder, its Berlekamp-Massey stages and the per-byte Forney
       correction
   * - ``rga_integ_rsdec_share.sv``, ``rga_integ_rsdec_arb.sv``
     - The shared decoder: one slot per requester, the pass arbiter and
       the decoder
   * - ``rga_integ_*_checker.sv``, ``rga_integ_bind.sv``
     - Assertions, bound into the design for simulation

The only generated file is the table package. Run
``python3 rtl/integ/gen_integ_tables.py`` from the repository root after
changing the generator. The script computes CRC and Reed-Solomon arithmetic
on its own and never calls the packages the tests use as references.

CRC engines
-----------

CRC-32C is linear, so every engine is a set of XOR trees over masked data
plus a small state register.

The write side uses ``rga_integ_crc``. A piece of 0 to 16 bytes arrives at
lane 0. It is shifted so that its last byte sits in lane 15, which makes the
leading zero lanes harmless, and the running state is XORed into the lanes
where the piece starts. One tree over the 16 lanes then gives the new state
whatever the piece length. A segment's first piece loads the initial value
0xFFFFFFFF and the final XOR is applied to the result, which comes out three
cycles after the segment's last piece. An empty segment is a zero-length
piece with first and last set, and its CRC comes out as 0x00000000.

The read side uses ``rga_integ_crc_check``, which never shifts an 80-byte
stripe. A piece is a lane range ``[lo, hi)`` of one stripe that belongs to
one unit, meaning a segment followed by its stored CRC. Lanes outside the
range are zeroed, the state is carried from stripe to stripe by a fixed
80-byte advance matrix, and the initial value enters as a constant picked by
``lo``. Because a segment followed by its own CRC always leaves the same
residue, the check at the unit's end is a compare with a constant picked by
``hi``. The only loop in the engine is a 32-input XOR per state bit.

Write side
----------

The encoder sends the commit header (``evict_commit_t`` with the new map
entry) and, in the same transfer, the poison sideband ``wr_poison_t``. Then
the chunk bytes follow as ``chunk_beat_t``, chunk by chunk. A zero-mode page
is a header with no bytes and produces no writes.

The splitter walks the chunks in order. For chunk c it computes the segment
size ``s = (len + n - 1) >> seg_log2`` and gives segment i
``min(s, bytes left in the chunk)`` bytes, so trailing segments can be empty.
Each cycle it cuts one piece out of the current beat, at most up to the end
of the current segment, and hands it to the CRC engine and to the codeword
packer together. At a segment end the splitter waits for the CRC and then
sends its four bytes to the packer. For a raw page with a line-poison mask
the 8 mask bytes follow the last chunk as one more segment with its own CRC,
which puts them at expanded offsets 4112 and 4120.

The packer gathers the expanded stream into 64-byte codewords and zero-pads
the last one. Codewords go through the RS encoder (three cycles) into the
stripe assembly, which keeps a data accumulator and an ECC accumulator.
Every codeword adds 64 bytes to the data accumulator, and a data stripe is
written whenever 80 bytes are there. Its 16 check bytes go to slot j mod 5
of the ECC accumulator, and the ECC stripe is written when slot 4 fills or
the page ends.

Stripes leave in the order they complete: data stripe k at
``start_stripe + k`` in increasing k, and ECC stripe q at
``start_stripe + D + q`` as soon as codeword 5q + 4 (or the page's last
codeword) has its check bytes. The page's last stripe is always its last ECC
stripe, and only that write has ``last`` set. For example, an LZ4-4K block
of 700 bytes with n = 4 gives E = 716, so 12 codewords, D = 10 and C = 3.
The write order is data 0 to 3, ECC 0, data 4 to 7, ECC 1, data 8, data 9,
ECC 2.

Buffering is fixed: one 80-byte packer, three encoder stages and one
codeword's worth of pending stripes. The page never waits for a page buffer
and the next header is taken as soon as the packer has flushed.

.. list-table:: ``rga_integ_wr`` ports
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Meaning
   * - ``enc_integ_commit_valid``, ``_ready``, ``enc_integ_commit``
     - in
     - ``evict_commit_t``: the map entry names mode, seg_log2, sub,
       start_stripe, class and chunk lengths
   * - ``enc_integ_poison``
     - in
     - ``wr_poison_t``, sampled with the commit header. ``mask_valid`` is
       allowed only for a raw page with seg_log2 = 0
   * - ``enc_integ_chunk_valid``, ``_ready``, ``enc_integ_chunk``
     - in
     - ``chunk_beat_t``, 0 to 16 bytes at lanes 0 to count-1, one chunk per
       beat, ``chunk_last`` on each chunk's last beat
   * - ``integ_chan_write_valid``, ``_ready``, ``integ_chan_write``
     - out
     - ``stripe_write_t``, kind ``JOB_EVICT_WRITE``, absolute stripe
       address, ``last`` on the page's last stripe
   * - ``integ_chan_write_sub``
     - out
     - Subchannel of the page, valid with each write, for routing

The header's class must equal D + C for the page. The checker asserts this,
and it also asserts that the chunk beats end exactly where the header's
chunk lengths say.

Read side
---------

A read job arrives as ``read_job_t`` on its own valid/ready handshake, and
its stripes arrive in order as ``stripe_beat_t``. The fields are used as
follows.

.. list-table:: ``read_job_t`` fields on the read side
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Use
   * - ``first_offset``
     - Lane of the first byte to look at in the job's first stripe
   * - ``skip_bytes``
     - Bytes dropped from there before the first byte of segment
       ``seg_first``, so the dispatcher may start the job on any earlier
       stripe
   * - ``chunk_len``, ``seg_log2``
     - Give the segment size and every segment length, as on the write side
   * - ``seg_first``
     - First segment of the job (bits 1:0). The job runs from there to the
       chunk's last segment
   * - ``first_stripe``
     - Stripe address of the first beat, for the ECC request and the log
   * - ``tag``, ``kind``, ``decoder``, ``decoder_deflate``
     - Carried to the reports and beside every decoder beat and verdict

A raw-line job that needs only the segment holding its line is described as
a one-segment chunk: ``chunk_len`` is that segment's length, ``seg_log2`` is
0 and ``first_offset`` and ``skip_bytes`` point at the segment. Its beats
and verdict then carry segment 0. Every job must hold at least one data
byte, and any stripes after the job's last CRC are dropped.

Beats go into a six-entry FIFO. The subchannel can send against credits
(six at reset, one returned on ``integ_chan_credit`` for every beat taken)
or on ``chan_integ_beat_ready``, which is the FIFO's ready. Either way the
subchannel must reserve six beats for this unit.

The splitter takes the head beat whole in one cycle. It cuts two pieces out
of it: the rest of the current unit and, when that unit ends inside the
stripe, the start of the next unit up to the end of the stripe. The second
piece is taken only if the next unit runs past the stripe, so at most one
unit ends per cycle. When it would end inside the stripe too, the beat stays
for another cycle. That only happens for segments shorter than a stripe,
where the decoder bus needs a beat per segment anyway. The next job is
loaded in the cycle its predecessor's last beat leaves the FIFO.

Units alternate between two CRC checks, so the unit that ends and the unit
that starts in one stripe are checked side by side. Both checks have the
same latency, and their results merge into one stream in unit order.

The data parts of both pieces go, as one entry with the stripe, into a
two-entry queue in front of the decoder packer. The splitter sees only that
queue's registered ready, which keeps the decoder's ready off its paths.
The packer shifts both parts to lane zero and appends them to two
accumulators of 144 bytes that take segments in turn. While one
accumulator drains a segment's short tail beat, the other already gathers
the next segment, so the tail costs no input cycle. It emits 64-byte
``dec_beat_t`` beats. A beat holds bytes of one segment only, so a
segment's tail leaves as a short beat with ``seg_last`` set, and
``chunk_last`` marks the job's last data byte. Bytes go to the decoder
before their CRC is known.

The decoder bus bounds the intake. Every segment costs at least one beat
and a long one ``ceil(bytes / 64)`` beats, so a stripe port's 80 bytes a
cycle can only be taken while a queue has room. Sustained, the read side
takes stripes as fast as the bus drains their data.

The CRC result of each unit becomes a verdict, which waits in an
eight-entry queue until the decoder has been given every byte of that
segment. A verdict therefore never overtakes its data. An empty segment's
verdict follows the verdict before it.

Every job comes with its pass (``rd_pass_t``). In a first pass, every
failing segment queues one ECC-fetch request (``ecc_fetch_t``: kind, tag,
failing segment, the stripe and lane where its stored bytes start, their
count with the CRC, the job's first stripe, the job's slab, whether it may
be corrected and the job itself). The slab (``rd_slab_t``, start stripe
and class) arrives on ``chan_integ_slab`` with the job and is only carried
along. Every such failure is also counted and logged with the subchannel,
the stripe and the segment. When the job's last unit has been checked, one
``rd_status_t`` reports the job, with ``error`` set if any segment failed,
its pass, and where its last unit lies, which is where the error path
stops fetching.

A failing segment of a job that may be corrected gets a verdict with
``correcting`` set. A resent job starts at the segment to correct, its
first decoder beat carries ``restart`` (the job's mark waits in an
eight-entry queue until its first beat leaves), and its failures are final.
They raise no ECC fetch and no log entry, and are not counted again.

The ECC queue has eight entries. A unit takes a slot when it enters the CRC
check and gives it back when it passes or when its request leaves the
queue, so a run of failing segments stalls the splitter rather than
overflow the queue. The status queue has four entries, and a new job
starts only while fewer than four jobs are waiting for their status to be
taken.

.. list-table:: ``rga_integ_rd`` ports
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Dir
     - Meaning
   * - ``chan_integ_job_valid``, ``_ready``, ``chan_integ_job``
     - in
     - ``read_job_t``; may run ahead of its beats by two jobs
   * - ``chan_integ_slab``
     - in
     - ``rd_slab_t`` of the job, sampled with it
   * - ``chan_integ_pass``
     - in
     - ``rd_pass_t`` of the job, sampled with it: ``correct`` for a first
       pass that the error path may correct, ``resend`` for a corrected
       job sent again
   * - ``chan_integ_beat_valid``, ``chan_integ_beat``,
       ``chan_integ_beat_ready``
     - in, out
     - ``stripe_beat_t`` of the jobs in job order
   * - ``integ_chan_credit``
     - out
     - One pulse per beat taken from the FIFO
   * - ``integ_dec_beat_valid``, ``_ready``, ``integ_dec_beat``,
       ``integ_dec_beat_route``
     - out
     - ``dec_beat_t`` and ``rd_route_t`` (decoder, pool, tag)
   * - ``integ_dec_verdict_valid``, ``integ_dec_verdict``,
       ``integ_dec_verdict_route``
     - out
     - ``seg_verdict_t``, one per segment of the job, no ready
   * - ``integ_chan_ecc_valid``, ``_ready``, ``integ_chan_ecc``
     - out
     - ``ecc_fetch_t``, one per failing segment
   * - ``integ_dispatch_status_valid``, ``_ready``,
       ``integ_dispatch_status``
     - out
     - ``rd_status_t``, one per job, with its pass and where its last
       unit starts and ends
   * - ``integ_csr_log_valid``, ``integ_csr_log``
     - out
     - ``crc_log_t`` per failing segment of a first pass
   * - ``integ_csr_crc_fail_count``
     - out
     - Failing segments since reset, saturating at 0xFFFF

RS encoder and decoder
----------------------

The encoder is the generated 512-to-128 GF(2) matrix that maps a message to
its check bytes, split into four partial sums and a final sum, behind an
input register. It takes one message a cycle and answers three cycles
later.

The decoder takes one codeword a cycle (64 data bytes then 16 check bytes),
its group ``j mod 5``, and either blind mode or erasure mode with a device
number. Results come out exactly 12 cycles later, in order. There is no
ready.

* Cycle 1: the 16 syndromes (a generated GF(2) matrix) and the start state.
  In erasure mode the locator is the constant erasure locator of that
  device and group, read from a 50-entry table.
* Cycles 2 to 9: inversionless Berlekamp-Massey, two steps a cycle. The
  discrepancy is kept as the low term of a running product, so a step is one
  multiplier deep. Erasure mode passes the locator through.
* Cycle 10: the error evaluator (locator times syndromes, mod x^16) and the
  locator degree.
* Cycle 11: Chien search at all 80 positions in parallel. A polynomial
  evaluated at a fixed point is linear in its coefficient bits, so the
  locator, the evaluator and the formal derivative at every position are
  generated GF(2) masks over the registered coefficients.
* Cycle 12: Forney's formula ``e = X * omega(1/X) / lambda'(1/X)`` for the
  64 data positions, the corrected bytes, the symbol count and the device.

Blind mode corrects up to 8 symbol errors. Erasure mode treats the device's
8 data symbols, and in one group of five its 8 check symbols too, as
erasures, and corrects up to 16. It does not correct errors outside the
device, and reports them as uncorrectable as long as the erasure count
leaves redundancy to see them (8 erasures). With 16 erasures no redundancy
is left, so the CRC must judge the result.

.. list-table:: Decoder results
   :header-rows: 1
   :widths: 24 76

   * - ``out_status``
     - Meaning
   * - ``RS_CLEAN``
     - All syndromes zero, data passed through, count 0, no device
   * - ``RS_CORRECTED``
     - ``out_count`` symbols changed (data and check). ``out_device`` is the
       named device in erasure mode, or in blind mode the device when every
       corrected symbol lies on one device (``out_device_valid``)
   * - ``RS_UNCORRECTABLE``
     - The locator does not fit the roots found, or the erasures do not
       explain the syndromes. Data passes through unchanged

Symbol p of codeword j lies on device ``((64 * (j mod 5) + p) mod 80) / 8``
for a data byte and ``2 * (j mod 5) + (p - 64) / 8`` for a check byte. So
in any codeword two devices hold 16 symbols, six hold 8 and two hold none.

Shared decoder
--------------

The block has one decoder, ``rga_integ_rsdec_share``. Its requesters are
numbered with the subchannels first, then the map-table check, the
free-list node check and patrol scrub, whose port is tied off until scrub
is built. That makes 11 requesters on the Large build, 7 on the Small one
and 5 on the reduced simulation build.

Each requester hands over one ``rs_request_t`` at a time (codeword, group,
blind or erasure mode, device and a 12-bit tag of its own) into a
one-entry slot. The slot's ready is low only while it holds a codeword that
is not granted in this cycle, so it depends on no requester's valid. The
arbiter grants one slot a cycle into an issue register in front of the
decoder, and the result comes back as ``rs_result_t`` with the tag and a
valid for that requester alone. Results keep the order in which a
requester's codewords were taken, and they have no ready, so a requester
must have room for every codeword it has handed over.

The arbiter is round robin over passes. The requester that was last
granted (the owner) keeps the grant while its slot holds a codeword, for
at most 16 grants in a row (``RS_PASS_CODEWORDS``). The grant then goes to
the next requester after the owner that holds a codeword, and back to the
owner only when nobody else waits. A pass therefore runs at one codeword a
cycle, and the decoder never idles while a slot is full.

A requester whose slot holds a codeword is granted within (R - 1) x 16
cycles, where R is the number of requesters: the current owner may have a
whole pass left and every other requester ahead in the order may take one
pass. That is 160 cycles on the Large build, 96 on the Small one and 64 in
the reduced build. Without contention a result comes 14 cycles after the
handshake (slot, issue register and the 12 decoder stages), two more than
the decoder alone. Under contention a run of c codewords can wait up to
ceil(c / 16) times.

.. list-table:: ``rga_integ_rsdec_share`` ports
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Dir
     - Meaning
   * - ``user_rsdec_valid``, ``rsdec_user_ready``, ``user_rsdec_request``
     - in, out
     - One ``rs_request_t`` per requester, packed by requester number
   * - ``rsdec_user_valid``
     - out
     - One bit per requester, set with its result
   * - ``rsdec_user_result``
     - out
     - ``rs_result_t``: data, status, symbol count, device and the tag,
       shared by all requesters

The checker asserts that at most one slot is granted, only a full one, that
some slot is granted whenever one is full, that no slot waits longer than
the bound above and that a requester gets no result it did not ask for.

Segment correction
------------------

``rga_integ_fix`` corrects a run of up to four neighbouring failing
segments of one chunk on the shared RS decoder, with the passes
overlapped. It
takes a request (``fix_req_t``) and then the run's codewords in order, each
as 64 data bytes followed by 16 check bytes. The request names the codeword
count (1 to 66), the lane of the first segment's first stored byte in
codeword 0, the number of segments less one (``last_unit``), the stored
byte count of each segment (``unit_bytes``, data and CRC), the group of
codeword 0 and the device from ``ERASED_DEVICE`` if one is valid. The
codewords are kept in a RAM for the erasure passes. A 4 KB chunk with four
failing segments is one request of up to 66 codewords, so its segments
share the decoder and the hypotheses rather than queueing behind each
other.

#. Every codeword is decoded blind as it arrives. The first blind
   correction whose symbols all lie on one device names that device.
#. When the first codeword fails blind, the device hypotheses are fixed.
   With ``ERASED_DEVICE`` valid there is one, that device. Otherwise, when
   a blind correction has already named a device, there is one, that
   device. Otherwise there are two, the check-byte devices ``2g`` and
   ``2g + 1`` of the failing codeword (group ``g``).
#. A codeword that fails blind goes back into the decoder with each
   hypothesis's device erased as soon as its blind result is out. These
   erasure decodes take the decoder port ahead of new arrivals, which wait
   a cycle. They issue one a cycle while the decoder takes them, lowest
   codeword first, with every pending codeword of the first hypothesis
   ahead of the second. An erasure decode that the shared decoder does not
   take at once holds its RAM word, and the next one waits for it.
#. Each hypothesis has its own CRC recheck, which walks the run segment
   by segment. The codewords enter both checks in order, each once it is
   final: its blind result if that was clean or corrected, else its
   erasure result for that hypothesis.
#. A segment is restored by the first hypothesis that passes its CRC with
   no erasure decode of its codewords failing. A segment without a failing
   codeword is restored when its blind result passes. When a single named
   device leaves a segment unrestored, one more round erases the two
   check-byte devices of the first failing codeword. The restored segments
   are then sent, with ``unit_ok`` naming them. When no segment is
   restored, one beat with ``corrected`` low is sent.

The results of the blind pass and of each hypothesis go to RAMs of their
own, and the send reads the blind result or the chosen hypothesis's
result for each codeword.

A single-device fault therefore ends in one of the hypotheses, including a
wrongly named device and the one-codeword chunk whose check bytes sit on
the failed device. The exception is a codeword that the blind pass
miscorrects while no codeword fails blind. Nothing is erased then, and the
segment is reported uncorrected. With a fault on two devices a hypothesis
either restores the segment's bytes or fails, so the segment is never
returned with wrong bytes unless they pass CRC-32C by chance.

Take a 17-codeword segment with device 3 failed and no ``ERASED_DEVICE``.
Codewords whose check bytes sit on devices 2 and 3 (group 1) carry 16
symbol errors and fail blind, the others carry 8 and are corrected blind,
and the first of those names device 3. If a group-1 codeword comes first,
both hypotheses (devices 2 and 3) are decoded for every failing codeword
and device 3 passes its CRC. If a corrected codeword comes first, device 3
is the only hypothesis.

Once the hypotheses are fixed with a single device, a codeword of that
device's check-byte group is queued for its erasure decode as it arrives,
because its 16 symbol errors cannot pass blind. Its blind decode still
runs and decides, as for any other codeword, whether the erasure result is
used.

With ``preview`` set in the request, the first recheck walk also sends
each codeword of one hypothesis as soon as it is final, as beats with
``preview`` set: the blind result of a codeword that passed blind, else
the erasure result of the hypothesis whose device a blind correction has
named by the time the walk meets the first codeword that failed blind
(the first hypothesis if none). Bytes outside the run keep the stored
value, as on the result beats. The walk waits for a cycle in which no
erasure decode issues or holds the raw RAM word, because the merge reads
that RAM. The result beats follow, with ``kept`` set when every segment
passed the streamed hypothesis's CRC. Once a preview has gone out, that
CRC alone restores a segment (an erasure decode that reported failure no
longer vetoes it), and the streamed hypothesis is the one sent, so a
result that passes every segment always equals the preview. The memory
side's error path asks for a preview on LZ4 jobs only (Memory side
chapter).

The CRC recheck reuses ``rga_integ_crc_check`` with 64-byte blocks. A
codeword sits in the top 64 lanes of a stripe-wide check. For a reflected
CRC the 64-byte state advance equals the tree over the block's first four
lanes, so no other table is needed.

.. list-table:: ``rga_integ_fix`` ports
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Dir
     - Meaning
   * - ``path_fix_req_valid``, ``_ready``, ``path_fix_req``
     - in
     - ``fix_req_t``, taken only while no run is in progress
   * - ``path_fix_codeword_valid``, ``_ready``, ``path_fix_codeword``
     - in
     - The request's codewords in order, data bytes first
   * - ``fix_path_beat_valid``, ``_ready``, ``fix_path_beat``
     - out
     - ``fix_beat_t``. With a preview, first one ``preview`` beat per
       codeword, ``last`` on the last. Then, corrected: one beat per
       codeword with its 64 data bytes, ``unit_ok``, ``kept`` and ``last``
       on the last. Uncorrected: one beat with ``last``
   * - ``fix_rsdec_valid``, ``rsdec_fix_ready``, ``fix_rsdec_request``
     - out, in
     - Codewords to the shared decoder, tagged with index, group and pass
   * - ``rsdec_fix_valid``, ``rsdec_fix_result``
     - in
     - Their results, in order

Only a segment's own stored bytes are judged by its CRC. A corrected beat
therefore carries the corrected bytes of the restored segments only, and
the bytes as read everywhere else, including the lanes of codeword 0
before the run and of the last codeword after it.

Every beat also carries the device and the number of codewords that were
changed. The device is the one on which the corrections lay: that of the
blind corrections, and that of a hypothesis whose erasure pass changed
bytes of a segment it restored, or 15 when these differ or a blind
correction spread over several devices. An erasure rewrites every symbol
of its device, so a wrong device can restore a segment that holds none of
its bytes, and it is then not named. The walk compares each hypothesis's
data with the blind copy, which keeps the bytes as read for a codeword
that failed blind, over the segment's lanes, and registers the result per
lane before it is reduced. A run whose restored bytes no correction
reached cannot come from a failing CRC, and it gets the device of the
restoring hypothesis.

Reset
-----

Every control register has the asynchronous reset ``rst_n``. A reset drops
whatever a unit holds: pages and stripes in the write side, jobs, beats,
verdicts and reports in the read side, and codewords in the shared
decoder's slots and pipeline. The subchannel and the encoder are reset together with the unit,
so nothing half-sent survives on either side. The write side's header
ready and the read side's job and beat readies stay low during reset and
in the first cycle after it, and so do the shared decoder's slot readies.
The read side returns no credits until it has taken a beat.

Verification
------------

``make test-integ`` builds one Verilator testbench (``dv/integ/tb_integ.sv``)
and runs it five times. The seeded generator ``dv/integ/integ_cases.py``
writes the inputs into the build folder and checks the dumps afterwards.
Its reference (``dv/integ/integ_ref.py``) is written from the storage format
and uses the ``crc32c`` and ``reedsolo`` packages. Every run starts from
random flop values, has assertions on and stops on a cycle watchdog.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Run
     - What is checked
   * - blocks
     - CRC of every length from 0 to 200 bytes and of 1024, 1040 and 4096
       bytes, fed in random pieces of 0 to 16 bytes with gaps, against
       ``crc32c``. Check bytes of 302 messages against ``reedsolo``, with
       random valid and ready
   * - wr
     - 51 stored pages and 5 zero pages: LZ4 and Deflate at 4 KB, 1 KB
       chunk sets, raw pages with n = 1, 2 and 4, raw pages with a poison
       mask, chunks shorter than their segment count, and chunks whose CRC
       bytes add a codeword and a stripe. Random beat sizes, gaps and
       backpressure, and a reset in the middle of a page. Each slab is
       rebuilt from the stripes written and checked field by field (block,
       every CRC, every codeword's check bytes, ECC padding, class, stripe
       count, address range, subchannel, ``last``)
   * - rd
     - 184 jobs from stripes built by the reference: whole chunks, jobs
       from a later segment, raw one-segment jobs, skip bytes, extra
       trailing stripes, and bit flips in about a third of them. Checks the
       forwarded bytes and their flags, one verdict per segment after its
       last byte, one ECC request per failing segment (with its stored
       byte range and the job's slab) and none for clean jobs, the status
       and the log. Random gaps, decoder backpressure and a reset
       in mid-traffic
   * - fixrate
     - The fix run's segments sent back to back into a ready sink, with no
       reset, to time the block. Reports the worst cycles from request to
       last beat per case shape and size
   * - fix
     - 146 failing segments from 1 to 18 codewords, cut from pages built
       by the reference with 1, 2 and 4 segments per chunk: clean, blind soft
       errors, single-device faults with and without ``ERASED_DEVICE``,
       faults on a codeword's check-byte devices, a wrongly named device,
       two-device faults and a codeword with 9 to 12 errors. One sweep puts
       every symbol of each device 0 to 9 in error over at least five
       codewords, and one case per device is a one-codeword chunk whose
       check bytes sit on it. Twelve more requests are runs of two to four
       neighbouring segments of one chunk (up to 66 codewords) with every
       symbol of one device in error. Two more are the segments of lines
       22 and 40 of a raw page with four segments per chunk and every
       symbol of device 1 in error, where the first codeword fails blind
       and erasing device 0 also restores the segment. A corrected result
       must equal the stored data and name the device and the changed
       codewords, and every case within reach must be corrected. The two
       raw-page segments must name device 1 on every beat. Random gaps and
       backpressure, and a reset in mid-segment
   * - rsdec
     - 900 codewords: clean, 1 to 8 blind errors, 9 to 14 blind errors,
       single-device faults with and without erasure, two-device faults and
       the wrong device named, half back to back and half with gaps, and a
       reset with the pipeline full. Anything within the code's reach must
       match ``reedsolo`` exactly, including the symbol count and the device
   * - share
     - The fix run's segments dealt over three ``rga_integ_fix`` blocks at
       once, while a fourth requester streams the rsdec run's codewords
       back to back, all on one shared decoder with four requesters. Every
       segment and codeword is checked as in the fix and rsdec runs. Each
       requester's longest wait for the grant is reported and must stay
       within the bound of 48 cycles, and at least one requester must have
       waited

.. list-table:: Measured figures
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Measured
     - Target
   * - Write side, raw page with n = 4 (worst mode)
     - one page every 326 cycles
     - 512
   * - Read side, input stripes over a run of 24 jobs
     - 60.1 B per cycle (64.0 if the bus were never idle)
     - 80
   * - Read side, bytes to the decoder
     - 55.4 B per cycle
     - 64 (bus)
   * - ``rga_integ_rd`` before placement, slow corner
       (``make synth-unit-rga_integ_rd``)
     - slack +610 ps, 115,306 cells
     - slack of at least +150 ps
   * - RS decoder latency and rate
     - 12 cycles, one codeword per cycle
     - 12
   * - Shared decoder, handshake to result, four requesters (share run)
     - at most 37 cycles, longest grant wait 31 cycles
     - 14 plus a wait of at most 48
   * - ``rga_integ_rsdec_share`` before placement, slow corner, 11
       requesters (``make synth-unit-rga_integ_rsdec_share``)
     - slack +746 ps, 271,127 cells
     - slack of at least +150 ps
   * - The same with 7 requesters (``SYNTH_BUILD=SMALL``)
     - slack +706 ps, 262,808 cells
     - slack of at least +150 ps
   * - Segment correction, single-device fault of 17 or 18 codewords,
       request to last beat (fixrate run, decoder not contended)
     - 73 cycles (first beat about 17 cycles earlier)
     -
   * - Segment correction, device fault on a run of 19 to 66 codewords,
       request to last beat (fixrate run)
     - 139 cycles
     -
   * - Segment correction, wrongly named device (fixrate run)
     - 112 cycles
     -
   * - Read-side credit
     - 6 beats
     -

Known limitations
-----------------

* The sustained intake stays below a stripe port's 80 bytes a cycle
  because the decoder bus carries at most 64 bytes of one segment a beat.
  The 24-job run of the ``rd`` test needs at least 306 beats for its 245
  stripes (64.0 B per cycle) and takes 326 cycles. The rest is lost where a
  job's first bytes have not yet reached the packer when the previous job's
  last beat leaves.
* Without a preview, ``rga_integ_fix`` overlaps its passes but sends a
  run only after the CRC recheck of its last segment, so a 17-codeword
  segment still spends 17 cycles arriving and 17 leaving around the
  decoder and check latency, and a 66-codeword run 66 and 66. The
  ``test-integ`` runs do not ask for a preview, which only the memory
  cluster test exercises.
* Taking a whole stripe a cycle costs area. The second CRC check, the
  second accumulator and the split queue bring ``rga_integ_rd`` from 66,738
  to 115,306 cells, once per subchannel.
* The poison request after an uncorrectable segment is raised by the
  memory side's error path (``rga_top_memory_ecc``), not here.
* The read side does not read or check a raw page's line-poison mask.
* Erasure mode corrects erasures only and does not use the leftover
  redundancy for extra errors.
* Of the integrity tops only ``rga_integ_rd`` has been timed. The longest
  paths we expect elsewhere are the two Berlekamp-Massey steps per cycle and
  the Forney stage (table inverse and two multipliers).
