rga_infl Deflate decoder
========================

``rga_infl`` decodes one raw Deflate stream per job, a 1 KiB chunk or a
whole 4 KiB page, made of exactly one dynamic-Huffman block, which is all
the encoder writes. Each lane parses the block header, builds its
literal/length and distance tables, and then decodes a literal pair or one
match per cycle into lines. Like ``rga_lzd``, it decodes speculatively and
holds each finished line until the CRC verdicts of the segments it was
decoded from are in. A lane takes its next job while the current one
decodes, parses that job's header and builds its tables into a second
bank, and starts decoding it two cycles after the current job ends. The
Large build has one lane per decoder, and the Small build two
(``CFG.deflate_lanes``). Lanes share nothing, and the pool gives every
lane its own slot.

.. code-block:: text

   beats ─> input rings ─> header ─> tables ─> table copy ─> decode ─> literal lookup ─> entry queue ─> copy ─> line store ─> release
            2 × 128 B     3 code-   lengths,  of the        pair or   5 stages,         16 entries     8 B/cycle  64 lines    verdicts
            64-bit window length    limits,   decoding      one match group counts                   history    RAM         host or fill
                          symbols   codes by  job                     and lengths in                 RAM
                          per cycle value                             two RAM banks

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``rga_infl_pkg.sv``
     - Sizes, table and entry structs, format error kinds, length and
       distance bases, the canonical code search
   * - ``rga_infl.sv``
     - Lanes, format-error count
   * - ``rga_infl_lane.sv``
     - Current and next job, input rings, table copy, stage wiring
   * - ``rga_infl_bits.sv``
     - Input ring, read window, segment ends
   * - ``rga_infl_header.sv``
     - Block header, code-length code, length and rank tables
   * - ``rga_infl_canon.sv``
     - First code and limit of every length and the code checks, one
       length per cycle
   * - ``rga_infl_decode.sv``
     - Symbol decode, output and distance checks
   * - ``rga_infl_literal.sv``
     - Literal bytes from the code lengths and ranks of a decoded pair
   * - ``rga_infl_exec.sv``
     - Literal and match copy, history RAM, line assembly
   * - ``rga_infl_out.sv``
     - Line store, verdicts, release to the host or the page buffer
   * - ``rga_infl_restart.sv``
     - Checkpoints at segment boundaries, rewind for a resend
   * - ``rga_infl_lane_checker.sv``, ``rga_infl_bind.sv``
     - Assertions

Ports
-----

Every per-lane port is an unpacked array with one element per lane. The
job, beat, verdict and line structs are the ones ``rga_lzd`` uses, so the
pool sits beside the LZ4 pool.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Signal
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Core clock, active-low asynchronous reset
   * - ``disp_infl_job_valid``, ``infl_disp_job_ready``, ``disp_infl_job``
     - in
     - Job (``rga_lzd_pkg::lzd_job_t``). Ready while the lane is idle, or
       while it can take a next job (see Next job)
   * - ``infl_disp_job_done``
     - out
     - The lane's current job ends in this cycle
   * - ``integ_infl_beat_valid``, ``infl_integ_beat_ready``,
       ``integ_infl_beat``
     - in
     - Compressed bytes (``rga_pkg::dec_beat_t``), 0 to 64 per beat
   * - ``integ_infl_verdict_valid``, ``integ_infl_verdict``
     - in
     - CRC verdict of one segment, no ready
   * - ``ecc_infl_failing_valid``, ``ecc_infl_failing_seg``
     - in
     - A segment of the lane's current job failed its CRC and is being
       corrected (see Restart), no ready. It is never sent for a next job.
   * - ``infl_host_line_valid``, ``host_infl_line_ready``,
       ``infl_host_line``
     - out
     - Requested line of a host read (``rga_pkg::dec_line_t``)
   * - ``infl_pbuf_fill_valid``, ``pbuf_infl_fill_ready``,
       ``infl_pbuf_fill``
     - out
     - Lines of a fill chunk in order (``rga_lzd_pkg::lzd_fill_line_t``)
   * - ``infl_csr_format_incr``
     - out
     - Lanes whose job ended with a format error in the cycle before
   * - ``infl_csr_format_errors``
     - out
     - Format errors since reset, 16 bits, saturating
   * - ``infl_csr_format_kind``
     - out
     - Kind of the latest format error (``fmt_error_e``)

The job sequence is the one of ``rga_lzd``, with one more job in flight.
Beats are taken from the cycle after a job is taken, and a job ends once
its ``chunk_last`` beat is in, a final verdict has arrived for every
segment up to that beat's segment, the lines it owes are out (one for a
host read, all of them for a fill) and the entry queue is empty. The lane
then goes back to idle, or its next job becomes the current one. Data is
zero whenever ``error`` is set. Once the requested line of a host read is
out, or the decode has ended, the rest of the input is taken and dropped.

Next job
--------

A busy lane raises ``infl_disp_job_ready`` once its current job has its
``chunk_last`` beat, a final verdict (``correcting`` clear) for every
segment, and its tables in the decode's copy. No resend of the current job
can follow then, and the header parser is free. The ready is dropped in
the cycle the current job ends, so a job is never taken in that cycle.
Every beat and verdict that arrives while a next job is held belongs to
the next job.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Part
     - Current job
     - Next job
   * - Input ring
     - One of the two, fixed for the job
     - The other one, cleared when the job is taken
   * - Header parser and its tables
     - Until the next job is taken
     - From the cycle it is taken
   * - Decode tables (limits, codes matched by value, sums)
     - Registered copy of the header's tables, held while a next job is
       held
     - Copied in the cycle of the swap
   * - Literal lookup RAMs
     - Read from the job's bank
     - Written into the other bank by the rank pass
   * - Verdicts
     - In the line store
     - Collected in the lane and loaded into the line store at the swap
   * - Restart checkpoints
     - Cleared when the next job is taken
     - Recorded from the next job's header steps on

The header flags a fault for one cycle only. A fault of the next job's
header is kept in the lane and handed to the decode in the cycle after
the swap, as if the header had just found it.

At the swap the decode, literal lookup, copy stage and line store are
cleared and the next job's ring and tables become the current ones. The
header keeps the job's state, which a later rewind into the header needs.
The first decode step of the new job comes two cycles after the previous
job's end, so a lane that always has a next job loses two cycles per job
to the swap, against the header and table time it saves.

The current job's last beat reaches the ring only once the decode has
consumed all but about 128 bytes of the input, so a next job is taken
near the end of the current one, and its header overlaps only that tail
and the drain. A larger input buffer would widen the overlap.

A next job can fail a segment under correction while it waits. Its resend
is held at the lane (``infl_integ_beat_ready`` low) until the swap and
until its stages are quiet, as for any resend. Its header steps
recorded their checkpoints while it waited, with no output position, so a
rewind into its header works as for a job that started on an idle lane.

Header and tables
-----------------

The input ring holds 128 bytes in flops and gives the decode a 64-bit
window at the read position. A beat is taken while the ring has room for
64 more bytes. The beat is rotated to the write position once, so every
slot takes the byte at its own index modulo 64. The read position is kept
as a fetched byte and a bit offset. Every cycle the 17 bytes from the read
byte on are fetched from the ring as it is after that cycle's writes, and
the next cycle's window is these registered bytes shifted by the offset,
which is at most 7 plus one step's bits (57 at most, for the code-length
code lengths). A step only adds its bits to the 7-bit offset, so no ring
select and no 16-bit add lie in the decode loop.

The header takes the 17 bits of block type and counts in one cycle and
the code-length code lengths in the next. The code-length code is then
walked by ``rga_infl_canon``, and as the walk ends every code-length
symbol gets its code in stream order with a mask of its length. The
header decodes up to three code-length symbols per cycle. It matches the
codes at every bit offset a second or third symbol can start at (0 to
28, because a symbol with its extra bits takes at most 14 bits), and the
symbols before only select among these results. The run checks compare
the counts of the cycle's symbols with the number of lengths still to
come. A cycle registers the runs its symbols cover and writes their
lengths into the tables in the next cycle, so a run of 138 zeros costs no
more than a single length.

The tables store the code length of every symbol, and for the end of
block, the length symbols and the distances also the rank among the
symbols of that length in symbol order. A run write sets every entry
between the run bounds. Each bound is compared as a group of 16 entries
and an offset in the group, so the group compares are shared by the 16
entries. Once the last lengths are written, a rank pass covers 16 symbols
of each table per cycle. Its first stage selects a group's lengths into
flops, and its second ranks each symbol from the count of its length plus
the symbols of the same length before it in the group, so the pass takes
19 cycles. For each of the 16 literal groups, the pass also writes the
count of every length before the group and the group's 16 lengths into
RAMs for the literal lookup. The canonical walk then gives the first code
and the limit (first code plus count) of every length. As the
literal/length and distance walks pass each length, the end of block, the
29 length symbols and the 30 distance symbols of that length get their
codes, left-aligned with a mask, so the decode can match them by value.

A code's length is the shortest length l whose prefix c is below
limit(l), and its rank is c - first(l). A prefix that is not below any
shorter limit is at least first(l), so one compare per length is enough.
The rank is formed a cycle later from the registered bits. For example,
with the lengths 2, 1, 3, 3 for symbols A, B, C, D, the first codes are
0, 2 and 6 and the limits 1, 3 and 8 for lengths 1, 2 and 3. The bits 111
give the prefixes 1, 3 and 7, so they decode as length 3, rank 1, which
is D, the second symbol of length 3.

The literal of length l and rank r lies in the last group of 16 literals
whose count of l before the group is at most r. The literal lookup finds
that group by a binary search over the counts, one RAM read per group
bit, and then takes the member of the group's lengths with the offset
r minus that count among the members of length l. Each literal of a pair
has its own copies of the RAMs (four count RAMs and one length RAM), so
the lookup takes five cycles and needs no sorted symbol table. Nothing is
built by a loop over a RAM, and the decode loop never waits for a literal
byte.

Decode
------

Each cycle the decode looks up the code at the read position. A literal is
followed in the same cycle by the next code, which is taken too when it is
a literal or the end of block. A length code is followed by its extra
bits, its distance code and the distance's extra bits, and the match is
the cycle's only entry. A literal followed by a length code goes alone.
The code lengths come from the limit compares. The end of block and the
length codes are matched by value, at the read position and after the
first code, and so is the distance code. This gives the step's kind, the
length's base and extra bit count and the distance without a table lookup.
Every length and distance symbol also has the sum of its code length and
extra bit count, formed from the table registers. A match step therefore
takes the length code's sum from its value match, finds the distance code
at that offset in the window, and adds the two sums for its bit count. The
literal ranks and the distance value are formed a cycle after the step
from registered bits, off the decode loop. The entry goes through a
register, where the segment of its last bit is added, and the literal
lookup, which fills in the literal bytes from the lengths and ranks of the
pair, into a 16-entry queue. A step is taken only while the queue has room
for it and for every entry in the register and the lookup. The distance
and output count are checked at that register, a cycle after the step. A
step that fails these checks (``FMT_DIST_FAR``, ``FMT_OVERRUN`` or
``FMT_SHORT``) has already moved the read position, so the step behind it
is held back and the entry is marked as the error, so the decode still
stops at the fault. Bits that match no code or are missing
(``FMT_BAD_SYMBOL``, ``FMT_TRUNCATED``) stop the step in its own cycle.

The copy stage takes one entry, or 8 bytes of a match, per cycle. Match
sources come from the current and previous lines in flops, or from a 4 KiB
history RAM in two banks of even and odd lines, which the plan stage reads
one cycle ahead. The 8 source bytes lie in two 8-byte words from the word
of the first source byte, so the stage takes one word pair from the line
flops and one from the two history lines, and each byte lane picks its
byte from one of the two pairs by its line. A line older than the previous
one was written to the RAM at least 7 cycles before any read of it. A
distance below 8 repeats its own pattern across the 8 lanes. Every copy
cycle moves at least 2 bytes on average, because a lone literal is always
followed by a match.

Line release
------------

A line depends on the segment of the last input bit of the entry that
completed it, and the chunk's last line on the end-of-block entry, so a
stream whose end of block is missing or wrong never releases it as good
data. Finished lines go into a 64-line store (``rga_ram_1r1w``), and a
line is released with data once every segment up to its own has passed,
or with ``error`` once any of them has failed. The decode therefore never
waits for a verdict, and a line leaves two cycles after it completes when
its verdicts are already in. A host read stores only its requested line.

Format errors
-------------

A malformed stream ends the job, never hangs it. A header fault reaches
the decode a cycle after the header finds it. The decode stops, and
the line being built, every later line and the chunk's last line are
released with ``error`` once every segment has its final verdict. Lines
finished before the fault are released as usual. The lane is idle again
once the last error line is out, its input has ended and its verdicts are
in, which is at most 64 release cycles (one per line of a 4 KiB page)
after the latest of the fault, the last input beat and the last verdict.
The format-error count goes up when the job ends (see Restart).

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Kind
     - Name
     - Fault
   * - 1
     - ``FMT_BLOCK_TYPE``
     - A stored or fixed block, or a block that is not final
   * - 2
     - ``FMT_TOO_MANY``
     - More than 286 literal/length or 30 distance codes
   * - 3
     - ``FMT_CL_CODE``
     - Over-subscribed or incomplete code-length code
   * - 4
     - ``FMT_REPEAT``
     - Code 16 with nothing to repeat, or a run past the last length
   * - 5
     - ``FMT_LITLEN_CODE``
     - Over-subscribed literal/length code, or an incomplete one with a
       code longer than one bit
   * - 6
     - ``FMT_DIST_CODE``
     - The same for the distance code
   * - 7
     - ``FMT_NO_EOB_CODE``
     - No code for the end of block
   * - 8
     - ``FMT_BAD_SYMBOL``
     - Bits that match no code (the unused code of a one-code alphabet)
   * - 9
     - ``FMT_DIST_FAR``
     - A distance reaching before the chunk
   * - 10
     - ``FMT_OVERRUN``
     - Output past the chunk length
   * - 11
     - ``FMT_SHORT``
     - End of block before the chunk length
   * - 12
     - ``FMT_TRUNCATED``
     - Input ending before the end of block

As in zlib, an incomplete literal/length or distance code is accepted when
its only code is one bit long, and a distance code with no codes at all is
accepted for a block that has no matches. The single code decodes as
zlib decodes it, and its unused code is a format error.

Restart
-------

A resend after correction is decoded as in ``rga_lzd``, with the beat and
verdict sequence of the ``rga_lzd`` chapter (Restart section). A verdict
with ``correcting`` set is not final, so the lines that depend on its
segment are held. The resend of segment s is decoded again from the last
step before the segment's first bit, a new verdict comes for every resent
segment, and verdicts of earlier segments are kept. Lines already released
stay released.

For every segment boundary the lane records a checkpoint at the start of
the step whose bits cross it. The step's start, its state and its first
9 bytes are registered at every step, and the crossing test runs a cycle
later, when the read position already holds the step's end. A rewind
waits for the lane to drain, which takes longer than this cycle. There
are three kinds of step:

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Step
     - Checkpoint
     - Bits before the boundary
   * - Header prefix (block type, counts, code-length code)
     - None, the header starts again at bit 0
     - At most 74
   * - Code-length step (up to three symbols)
     - Read position, length index, previous length
     - At most 49 with the bit offset
   * - Symbol step (a literal pair or one match)
     - Read position, output count
     - At most 55 with the bit offset

The lane also saves the 9 bytes from the checkpoint's byte on (the chunk's
first 9 bytes for the header prefix), because their ring slots may hold
later bytes by the time the resend arrives. A step that fails in its own
cycle (a header fault, bits that match no code, or missing bits) is taken
to cross every known boundary at or after its start, because the bits it
could not decode may lie past the boundary. A step that fails the
distance or output count check has decoded all its bits and crosses only
the boundaries inside them.

A segment is under correction from the first of these on until its
resend is rewound: a verdict with ``correcting`` set, or the error path
naming the segment on ``ecc_infl_failing_valid``. The error path names it
as it takes the segment's ECC fetch, which is well before the verdict,
because the verdict follows the segment's beats and the lane takes those
only at its decode rate. The lane treats both alike.

While a segment s is under correction, the decode stops once a step has
crossed boundary s, and at once for segment 0. Nothing decoded before the
boundary depends on the segment, and everything after it will be decoded
again from the resend, so the lane only waits. It takes and drops the rest
of the first pass, so the resend, which follows those beats out of
read-side integrity, reaches the lane without waiting for the decode. A
boundary inside the header is left to the first pass until the tables are
built, because a rewind into the code lengths expects a finished header.

The resend's first beat is held until the lane is quiet. The decode must
have ended (at the end of block, a format error or the end of the input),
stopped at a segment under correction, or the job must have stopped, and
the entry queue and copy stage must be empty. Then one cycle sets every
stage back to the checkpoint of boundary s:

* The ring's write position goes to the boundary, its read position to the
  checkpoint, and the saved bytes are written back.
* For a code-length step, the lengths from the checkpoint's index on are
  cleared and the code-length code is walked again (15 cycles) before the
  next symbol. The header prefix clears the header.
* The decode gets back its output count. The copy stage reads the
  checkpoint's line and the line before it from the history RAM, and takes
  the first as its current line only if it had been completed, because an
  unfinished line is still whole in the flops.
* The line store drops every line from the checkpoint's line on and the
  chunk's last line, and the verdicts of segments s and later are cleared.

The beat is taken in the next cycle. A resend of segment 0 restarts the
whole job. When the job has stopped (a host read whose line is out), or
no step crossed boundary s (the decode ended before it), nothing after the
boundary depends on the segment. Only its verdicts are cleared, and the
resend is taken and dropped.

For example, a 1 KiB chunk in two segments whose boundary falls inside a
match has its checkpoint at that match's length code. When segment 1 fails
under correction, the lane writes the length code's bytes back into the
ring from the saved copy and then takes segment 1 as it arrives. The line
that holds the match keeps its bytes from before the match and is built
again from there.

A format error found while a segment has no final verdict may come from
corrupted bytes. Error lines therefore wait for the final verdict of every
segment of the chunk, and a rewind clears the error. A dropped resend of
segment s clears it too when bytes of segment s had arrived as the error
was found, because a host read that has stopped may have decoded past its
line into the corrupted bytes. A format error is
counted once, when its job ends, and not at all when a segment of the job
failed its CRC for good.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Storage, per lane
     - Size
     - Kind
   * - Input rings
     - 2 × 128 bytes
     - Flops
   * - Code lengths
     - 316 × 4 bits
     - Flops
   * - Ranks of the end of block, length and distance symbols
     - 60 × 9 bits
     - Flops
   * - Literal lookup, counts before each group
     - 2 × 4 copies of 2 banks × 16 × 135 bits
     - ``rga_ram_1r1w``
   * - Literal lookup, group lengths
     - 2 copies of 2 banks × 16 × 64 bits
     - ``rga_ram_1r1w``
   * - Codes matched by value (end of block, lengths, distances)
     - 60 × 30 bits
     - Flops
   * - Decode's copy of the tables (codes matched by value, distance
       slots, code length sums, limits and first codes)
     - About 2,800 bits
     - Flops
   * - Current and previous line
     - 128 bytes
     - Flops
   * - Entry queue
     - 16 entries
     - ``rga_fifo``
   * - History
     - 2 banks of 32 × 512 bits
     - ``rga_ram_1r1w``
   * - Line store
     - 64 × 512 bits
     - ``rga_ram_1r1w``
   * - Restart checkpoints
     - 3 × (9 bytes and 46 bits)
     - Flops
   * - Last step, for the crossing test
     - 9 bytes and 68 bits
     - Flops

Verification
------------

The testbench (``dv/infl``) runs 1,092 jobs written with a fixed seed by
``gen_vectors.py``, then 206 of them twice more back to back (see below),
then four resets in the middle of a job, each followed
by a job that starts in the first cycle after the reset. Expected data
comes from zlib (raw Deflate, window bits -15). ``infl_model.py`` parses
every stream the way the decoder groups its symbols, which gives each
line's segment and its deadline, and names the fault of each malformed
stream. The jobs are:

* For each of the 48 corpus pages and each 1 KiB quarter, a zlib stream
  (levels 1, 6 and 9, and the filtered, run-length and Huffman-only
  strategies, taking the first that gives one dynamic block) decoded as a
  fill, as a host read of a random line and as a host read of the last
  line, all at full rate, and as a fill with random beats and
  backpressure, some of them with a failing segment. Quarters for which
  no zlib setting gives a dynamic block (16 of 192, mostly zero or
  run-length data) are written by the model's own dynamic encoder.
* For each page, the whole 4 KiB page with four segments, as a fill and a
  host read of line 63 at full rate, and as a random host read.
* Single-symbol alphabets: a one-code distance alphabet (distance 1 and
  distance 2), a block with no distance codes, and a zero chunk.
* 18 malformed streams, each as a fill at full rate and as a host read of
  the last line with random timing. All of them except the fixed and
  stored blocks and the two wrong-length streams are refused by zlib too.
* Restarts, 136 jobs. The first pass carries three corrupted bytes (the
  first, middle and last of the segment), the segment's verdict fails with
  ``correcting`` set, and the resend follows the sequence of the Restart
  section after a gap of up to 40 cycles. Every fourth page is restarted
  at each of its four segments, and one 1 KiB quarter of every page in
  two or four segments at a random segment, once or twice. Eight pages
  fail twice under correction and then for good, with the resend
  corrupted again. Four 4 KiB pages that compress well (zeros, one
  repeated byte, a byte pair and a ramp) are restarted at every segment,
  as a fill and as a host read of line 63. The first three give streams
  of 20 to 24 bytes, whose segment boundaries fall inside the header.
  Restart jobs are host reads and fills, and none of them is timed. For
  every other restart job the testbench also names the failing segment on
  ``ecc_infl_failing_valid`` as that segment's first beat is taken, as the
  error path does, but only while the job is its lane's current one.

Full-rate jobs send 64-byte beats without gaps, a verdict in the cycle
after each segment's last beat and no backpressure, and they measure each
line's release from the first beat. The testbench fails any 1 KiB line
later than 696 cycles (L + 720 less the 24 cycles outside the decoder)
and any 4 KiB line later than 2232 cycles (L + 2256 likewise). Other jobs
get random beat sizes and gaps, verdicts 0 to 30 cycles late and random
backpressure on both outputs. The format-error count must equal the
number of malformed jobs, the kind of each must match the model's, and
the per-cycle increments must add up to the count. Every rewind kind
(dropped, whole job, header prefix, code-length step and symbol step) must
occur on lane 0, and lane 0 must stop its decode at a failing segment at
least once.

Each lane has three runners: one offers jobs, one sends their beats and
verdicts, and one checks their lines and their end. A full-rate job is
offered only to an idle lane, so its timing is that of an idle decoder.
Every other job is offered as soon as the job before it was taken, so the
lane must hold it off until that job's beats and final verdicts are in,
and then takes it as its next job. Lane 0 must see each order case at
least once: a job taken while the lane is busy, a job offered while the
current one waits for a correction, a resend of a job that waits as the
next one, and a rewind of a job that came in through a swap.

After the mixed run, lane 0 runs the full-rate host reads of the last line
of a 1 KiB chunk back to back twice, once with each job offered only when
the one before has ended and once with each offered as soon as the one
before has sent its last verdict. The second run must take fewer cycles.

Assertions cover the handshakes, error lines without data, one host line
per job, fill lines in order, a next job only after the current one's
final verdicts and never during a rewind, the entry queue's room, bits
consumed only after they arrived, a rewind only with every stage drained and no step in
its cycle, the resend's first beat taken right after its rewind, and no
decode step while the decode is stopped at a segment under correction,
which happens only while one is.

.. list-table:: Results (``make test-infl``)
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Measured
     - Target
   * - Jobs and lines checked
     - 1,508 jobs, 13,860 lines,
       no failure
     - all correct
   * - Rewinds on lane 0 (dropped, whole job, header prefix, code-length
       step, symbol step)
     - 11, 60, 12, 7, 94
     - each at least 1
   * - Order cases on lane 0 (taken while busy, offered during a
       correction, resend held while next, rewind after a swap)
     - 577, 154, 27, 152
     - each at least 1
   * - Decodes stopped at a failing segment on lane 0, and early names
       of a failing segment sent to it
     - 174 and 52
     - at least 1
   * - 206 reads of a 1 KiB chunk's last line back to back, cycles per
       read, each alone and with next jobs
     - 488 and 410
     - fewer with next jobs
   * - Worst margin, 1 KiB chunks at full rate
     - 35 cycles
     - 0 or more (L + 720)
   * - Worst margin, 4 KiB pages at full rate
     - 32 cycles
     - 0 or more (L + 2256)
   * - Header and tables, worst, from the first beat
     - 153 cycles
     - 160
   * - Tables after the header's last code-length symbol
     - 37 cycles
     - 160
   * - Lines later than 160 + S/2 + 23 (S symbols up to the line)
     - 3,914 of 6,691
       (worst 518 cycles
       late)
     - none

``make test-infl`` runs the Large build, with one lane, and
``make test-infl-small`` runs the same jobs on the Small build, where the
two lanes of one decoder take them as they free up. Both are part of
``make test``. The Small run checks the same 1,508 jobs and 13,860 lines
with no failure and the same worst margins and back-to-back figures, and
lane 0 alone sees every rewind kind (8, 30, 8, 3 and 46 of them), every
order case (380, 80, 12 and 77) and 87 stopped decodes. The four jobs cut short by a
reset end at fixed cycles, so the number of lines checked depends on the
decoder's latency.

On the top level the Small build was run with next jobs in its lanes, at
a configured capacity of 4,096 pages (``make top-run-<test>
TOP_BUILD=SMALL`` after ``make test-top-small``). Every Deflate test's
data and stored chunks were correct. The idle and loaded figures are from
a run with the crossbar's Deflate slots queueing a whole chunk (Memory
side chapter, Deflate jobs), and the last row from before it.

.. list-table:: Small build, Deflate tests
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Target
   * - Idle read of a 1 KiB chunk, worst line (``top_deflate_idle_latency``)
     - L + 326 at L = 40 and L = 120
     - L + 720
   * - Idle read of a 4 KiB page, worst line (``top_deflate_idle_latency``)
     - L + 814 at L = 40 and L = 120
     - L + 2256
   * - Loaded Deflate-1K read, worst of 2,000 (``top_deflate_loaded``)
     - 1,616 at L = 40, 2,009 at L = 120
     - 3,040 and 3,360
   * - ``top_deflate_single_symbol``, ``top_deflate_traffic``,
       ``top_deflate_reset_mid_traffic``
     - pass
     - pass

The last figure of the unit results is missed. The cycle model counts a match as one symbol,
but the decode spends a whole cycle on it, so a stream rich in short
matches runs at about one symbol per cycle. Bytes still come out at two
per cycle or more, which is why the L + 720 bound holds. The literal
lookup adds five cycles to every line and the decode's table copy one
more, which is why the margins are six cycles smaller than before them.

Timing and area
---------------

These are the paths we expect to be longest at 450 MHz.

* Decode loop: the window shift by the bit offset, the first code's
  15 limit compares with the 30 by-value compares beside them, then
  either the shift by the code's length and the second code's compares,
  or the shift by the length code's bit count and the 30 by-value
  distance compares, the step's bit count, the truncation check and the
  add into the bit offset. The literal lookup is off this loop.
* Header: the code-length decode at 29 offsets and the select chain of
  its three symbols into the bit offset.
* Copy: the word pair selects and the byte of each lane.

The stop at a segment under correction is a flop beside the stop of a
host read whose line is out, on the same step enable, so it adds no logic
level to the decode loop. The synthesis figures below were taken before
that stop and the early name of a failing segment were added, and
``make synth-unit-rga_infl`` has not been run since.

``make synth-unit-rga_infl`` synthesizes the Large build's decoder (one
lane). It skips Yosys's FSM extraction for this unit only, because on the
decode tables that pass ran for over 40 minutes without finishing. The
budget of one lane is 60,000 cells, RAMs excluded, and the period is
2,220 ps at the slow corner.

.. list-table:: Synthesis of one lane (``make synth-unit-rga_infl``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Design
     - Cells
     - Worst slack
     - Target
   * - Literal slots matched in flops, window read from the ring
     - 175,678
     - -1,172 ps
     - 60,000 cells, 0 ps
   * - Literal lookup in RAM, group compares for run writes, copy from
       word pairs
     - 129,534
     - -1,248 ps
     - 60,000 cells, 0 ps
   * - Bit reader with fetch and bit offset
     - 131,917
     - -759 ps
     - 60,000 cells, 0 ps
   * - Step bit counts from value matches, ranks, distance and header
       fields off the loop
     - 134,201
     - -491 ps
     - 60,000 cells, 0 ps
   * - Entry registers without enables, header fault a cycle later
     - 131,834
     - -629 ps
     - 60,000 cells, 0 ps
   * - Second input ring, decode's table copy and literal RAM banks for
       the next job (this chapter)
     - 165,544
     - -605 ps
     - 60,000 cells, 0 ps

Both the cell budget and the clock are missed. The next job added 33,710
cells to the lane, which come from the second ring with its fetch and
save logic, the decode's copy of about 2,800 bits of tables with its load
enables, and the ring selects. We did not break that figure down by part.
The literal lookup's second banks are in the RAM macros and add no
cells.

The worst path is now the
decode loop itself, from the bit offset through the window shift, the
first code's compares, the second code or the distance code, the ripple
adds of the step's bit count and the truncation check back into the bit
offset, 67 logic levels. With two rings the loop runs from either ring's
offset through the window select of the current job's ring and back. The
next failing groups are the header's code-length steps (-492 ps) and the
output count of a match step (-431 ps), both from the bit offset. The decode loop gave -468 ps in the run before,
with the same logic in the loop, so this figure moves by about 160 ps
from run to run and only larger changes show in it.

A hierarchical count of generic gates, run with Yosys outside the make
targets, puts most of the remaining logic in the header: the code-length
decode at 29 offsets, the code length flops with their run writes, the
rank pass and the 60 codes matched by value with their setup. The copy
stage and the input ring follow.
