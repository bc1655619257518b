rga_lzd LZ4 decoder
===================

``rga_lzd`` decodes one LZ4 block per job, either a 1 KiB chunk or a whole
4 KiB page, and emits up to 32 bytes per cycle from at most two sequences
per cycle. That is exactly the decoder cycle model, so the decoder keeps
pace with the model whenever its parser stays ahead. Decoders are pooled,
and a job arrives with its bytes through the crossbar from whichever
read-side ``rga_integ`` fetched them.

The decode runs speculatively. Bytes are decoded as soon as they arrive,
and a finished line is held until every CRC segment it was decoded from
has passed. A host read releases only the line the host asked for and then
stops decoding. A fill releases every line of the chunk in order.

.. code-block:: text

   beats ─> stream buffer ─> parse ─> fetch ─> sequence queue
            512 B, flops     2/cycle  offsets,  8 entries
                 │                    checks        │
                 │ literals                         v
                 └──────────────────────────────> schedule ─> lanes ─> gather ─> write-back ─> release
                                                  32 B,        copy     recent    history RAM   verdicts,
                                                  2 sequences  sources  lines     line store    host or fill

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``rga_lzd_pkg.sv``
     - Sizes, job and fill-line structs, internal stage structs, the
       (j mod d) table, segment lookup and buffer window helpers
   * - ``rga_lzd.sv``
     - Job control, input drain, stage wiring
   * - ``rga_lzd_stream.sv``
     - Stream buffer, per-position header summaries, stream end and
       segment ends
   * - ``rga_lzd_parse.sv``
     - Parse stage (two tokens per cycle, open sequences, extension scan)
       and fetch stage (offsets, match lengths, format checks)
   * - ``rga_lzd_seq_queue.sv``
     - Sequence queue with two pushes, two pops and a close per cycle
   * - ``rga_lzd_sched.sv``
     - Cycle scheduler
   * - ``rga_lzd_lanes.sv``
     - Literal lanes, per-lane copy sources, history RAM read
   * - ``rga_lzd_gather.sv``
     - Two-pass gather, recent lines, history RAM
   * - ``rga_lzd_out.sv``
     - Line store, verdicts, release to the host or the page buffer
   * - ``rga_lzd_checker.sv``, ``rga_lzd_bind.sv``
     - Assertions

Ports
-----

All transfers are valid/ready except the verdict, which has no ready.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Core clock, active-low asynchronous reset
   * - ``disp_lzd_job_valid``, ``lzd_disp_job_ready``, ``disp_lzd_job``
     - in
     - Job (``lzd_job_t``). Ready while the decoder is idle
   * - ``integ_lzd_beat_valid``, ``lzd_integ_beat_ready``,
       ``integ_lzd_beat``
     - in
     - Chunk bytes (``rga_pkg::dec_beat_t``), packed from byte 0 of the
       beat, 0 to 64 per beat
   * - ``integ_lzd_verdict_valid``, ``integ_lzd_verdict``
     - in
     - CRC verdict of one segment (``rga_pkg::seg_verdict_t``)
   * - ``lzd_host_line_valid``, ``host_lzd_line_ready``,
       ``lzd_host_line``
     - out
     - Requested line of a host read (``rga_pkg::dec_line_t``)
   * - ``lzd_pbuf_fill_valid``, ``pbuf_lzd_fill_ready``,
       ``lzd_pbuf_fill``
     - out
     - Lines of a fill chunk in order (``lzd_fill_line_t``)

.. list-table:: Job fields (``lzd_job_t``)
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``tag``
     - Read tag, returned with the host line
   * - ``kind``
     - ``LZD_HOST_READ`` or ``LZD_FILL``
   * - ``first_line``
     - Page line of the chunk's first line (0 for 4K modes, 16c for 1K
       chunk c)
   * - ``req_line``
     - Page line the host asked for (host reads only)
   * - ``chunk_len``
     - Uncompressed chunk length, 1024 or 4096
   * - ``frame``
     - Page-buffer frame of a fill

The fill line struct carries ``frame``, the page ``line``, ``data`` and
``error``. Data is zero whenever error is set, on both outputs.

Job sequence
------------

A job is accepted only while the decoder is idle, and while idle every
stage is held clear. Beats are accepted from the cycle after the job. A
segment may be empty, in which case its beat has a count of zero and
``seg_last`` set. The beat with ``chunk_last`` ends the input.

The decoder goes back to idle once all three of these hold:

* The beat with ``chunk_last`` has been accepted.
* A verdict has arrived for every segment up to that beat's segment.
* Every line the job owes has been released (one for a host read, all of
  them for a fill).

Waiting for the verdicts keeps a late verdict of one job from being taken
for the next job's. Once the requested line of a host read is complete,
or after a format error, the rest of the input is accepted and dropped.

Verdicts may arrive at any time during the job, including before the
segment's bytes have been decoded.

Line release
------------

The segment a line depends on is the segment of the last compressed byte
consumed to produce the line's last byte. For a literal byte that is,
conservatively, the last literal byte of the same sequence in the same
cycle. For a match byte it is the last byte of the sequence (its offset or
match-length extension). A line is released with data when every segment
from 0 up to that one has passed, and with ``error`` when any of them has
failed. The last line of the chunk also waits until the final sequence
has been checked, so that a block with trailing garbage never releases it
as good data.

Finished lines are written into a 64-line store, so the decode never
waits for a verdict or for output backpressure. A line that can be
released in the cycle it completes goes straight from the write-back
stage to the output register, which is the common case.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - stream
     - Beat rotated into the 512-byte stream buffer at its stream position
   * - head
     - For every buffer position, the summary of a token starting there:
       literal length (with one extension byte), sequence length, flags
   * - parse
     - Two token steps per cycle: read the summary at the parse position,
       add the sequence length, read the next summary
   * - fetch
     - Offsets and match-length extensions, running output count, format
       checks, push to the sequence queue
   * - schedule
     - Up to 32 bytes from the head sequence and the next one, greedily
   * - lanes
     - Literal lanes from the stream buffer, copy sources per lane,
       history RAM read
   * - gather
     - Two-pass gather, write into the recent lines
   * - write-back
     - Completed line to the history RAM and the line store, or straight
       to the output register

With the input at full rate, a line leaves the decoder about C(p) + 7
cycles after the first beat, where p is its last byte. The parse stage
keeps up with two sequences per cycle because every
sequence length comes from a table. The table entry for position j is
computed from bytes j and j+1 only, and a sequence is parsed this way
when it is complete in the buffer and its literal run is below 128 bytes.
A sequence with a literal run of 32 bytes or more whose offset has not yet
arrived is queued open. The scheduler then emits its literals as they
arrive, and the parser closes the entry once the offset and match length
are in. Literal and match lengths with more than one extension byte are
summed 16 extension bytes per cycle. A match-length extension of 255 is
only noticed in the fetch stage (matches of 274 bytes or more, which the
shaped streams never contain), so the parse stage's work of that cycle is
discarded and parsing resumes after the extension.

Copies
------

Each cycle covers up to four lane ranges: the current sequence's
literals, its match, the next sequence's literals and its match. Match
lane i copies output byte o + i - d, where o is the cycle's first output
position and d the offset.

* For d of 32 or more the source range lies entirely before o. It is read
  from the four recent lines in flops when it is within three lines of the
  current one, and otherwise from the history RAM, which was read in the
  lanes stage.
* For d below 32 the match repeats the d bytes in front of it, so lane i
  copies position 32 + s - d + ((i - s) mod d) of the vector formed by the
  last 32 output bytes and the cycle's own lanes, where s is the first
  lane of the match. The (j mod d) values come from a 32 by 32 constant
  table built at elaboration.

The gather works in two passes in one cycle. The first pass fills the
literal lanes and the current sequence's match. The second fills the next
sequence's match, which may copy lanes of the first pass. For example,
literals ``ab`` followed by a match with d = 2 and length 6 give
``abababab`` in one cycle, and a next sequence with d = 1 can copy the last
of those lanes in the same cycle.

The history RAM holds a chunk's 64 lines as 16 banks of 4-byte words, so
any 32-byte range takes one word from each of at most 9 banks. It is written one
whole line at a time, one cycle after the line completes, and it exists
twice, once for each match of a cycle. A line leaves the recent lines
only after three more lines have been produced, at least six cycles
later, so every byte the gather takes from the RAM has been written.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Storage
     - Size
     - Kind
   * - Stream buffer and header summaries
     - 512 bytes, 512 summaries
     - Flops
   * - Recent lines
     - 256 bytes
     - Flops
   * - History, two copies
     - 2 × 16 banks of 64 × 32 bits
     - ``rga_ram_1r1w``
   * - Line store
     - 64 × 512 bits
     - ``rga_ram_1r1w``
   * - Sequence queue
     - 8 entries
     - Flops

Format errors
-------------

A job ends with an error, never a hang, when the block has an offset of
zero or beyond the bytes produced so far, literals or a match running past
the chunk length, a final sequence that does not end exactly at the chunk
length, a literal or match length that does not fit the chunk, or input
that ends inside a sequence. The faulty sequence produces no bytes, except
that an open sequence may already have emitted its literals. Lines
finished before that point are released as usual. The line that the
faulty sequence would have touched, every later line and the chunk's last
line are released with ``error``.

The end-of-block rules of the LZ4 format (last five bytes literal, last
match at least 12 bytes before the end) are not checked, and neither are
matches longer than 258 bytes, which the lz4 library produces and this
decoder handles.

Restart
-------

The error path's restart, which re-sends corrected bytes from the last
sequence boundary before a failed segment, is not built. There is no
restart port yet. A failed verdict releases the affected lines with
``error``, and the error path has to re-issue the whole job.

Verification
------------

The testbench (``dv/lzd``) runs 1,104 jobs generated with a fixed seed by
``gen_vectors.py``. Expected data comes from ``lz4.block.decompress`` and
from a reference parser in ``lzd_model.py``, and the cycle model there is
written from the rule text. The jobs are:

* For each of the 48 corpus pages, a shaped 4 KiB block as a fill and as a
  host read of a random line, and shaped blocks of the four 1 KiB quarters
  with 1, 2 or 4 segments, all with the input at full rate.
* For each page, lz4 library blocks of the page and of each 1 KiB quarter
  at the default setting with the input at full rate, and blocks at
  accelerations 4 and 16, at high compression and of each quarter with
  random gaps, some of them with a failing segment.
* Directed blocks: overlapping copies at every offset from 1 to 40, literal
  runs from 14 to 900 bytes, all-literal chunks, 258-byte matches at
  offsets 1 to 1000, and the densest four-byte sequences.
* Malformed blocks (zero and too-large offsets, truncations at random
  points, a block ending early or late, overrunning literals and matches,
  random bytes), each as a fill and as a host read.
* A block whose output is completed by a match and followed by an empty
  final sequence, with the final token held back by 200 cycles, as a fill
  and as a host read of the last line. The lz4 library refuses this block,
  and the decoder must neither release the last line early nor hang.
* Six jobs reset in the middle, each followed by a job that starts in the
  first cycle after reset.

Jobs not at full rate get random beat sizes and gaps, verdicts 0 to 30
cycles after their segment's last beat, and random backpressure on both
outputs. Full-rate jobs send 64-byte beats without gaps, all verdicts at
the first beat and no backpressure, and they measure the cycle each line
is released against C(p) + 10 for its last byte. A watchdog fails any job
that runs past 30,000 cycles. Assertions cover the handshakes, the job
kind of each output, the order of fill lines, one host line per job, the
stream buffer bound and the sequence queue bounds.

.. list-table:: Results (``make test-lzd``)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Target
   * - Lines checked, all jobs
     - 21,744, no failure
     - all correct
   * - Worst margin against C(p) + 10, shaped streams (6,192 lines)
     - 1 cycle
     - 0 or more
   * - Lines later than C(p) + 10, lz4 library streams at full rate
       (6,144 lines)
     - 0 (worst margin 0)
     - none, figure only
   * - Lines later than C(p) + 10, directed streams at full rate
       (1,792 lines)
     - 0 (worst margin 1)
     - none, figure only

The test passes with the random initial states of seeds 1, 2, 3, 5, 7 and
11.
For streams that are not shaped the bound is not promised, because long
literal runs and matches of 274 bytes or more go through the parser's
slower paths. On this corpus none of them missed it.

The last 14 jobs send each malformed-offset block at full rate, once as a
fill and once as a host read of the last line, so the parser always runs
ahead into the fault. A checker bound to ``rga_lzd_parse`` asserts that the
parser writes no sequence after the first format error of a job and none
while the job is stopped, and the testbench requires that it saw at least
one format error. The stop cannot be seen at the decoder's ports, because
the scheduler halts on the error entry, so this check is white-box.

Timing
------

These are the paths we expect to be longest at 450 MHz.

* Parse recurrence: two reads of a 512-entry summary table by a computed
  position and two 14-bit adds per cycle.
* Gather: a 256-byte window read of the recent lines, two 64-to-1 byte
  selections and the write rotation back into the recent lines, in one
  cycle, because a copy with offset 1 needs the previous cycle's last byte.
* Schedule: remaining-length subtract, two compares and the two-entry pop
  feeding back through the queue read.
* Fetch: three byte reads from the stream buffer per sequence feeding a
  chained output count and its compares.

Each stage module has been synthesized alone with ``syn/synth_unit.sh``
(Yosys and ABC, ASAP7 slow corner, no buffering) and timed with OpenSTA.
Only the scheduler gives a usable figure so far, 429 ps of slack on its
own recurrence. It had -494 ps until the plan register's enable was moved
off the late fire decision. The parse, lanes and gather stages are
dominated by select nets with hundreds of loads, which only placement-based
buffering can judge, so their timing is still open.

