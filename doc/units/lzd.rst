rga_lzd LZ4 decoder
===================

``rga_lzd`` decodes one LZ4 block per job, either a 1 KiB chunk or a whole
4 KiB page, and emits up to 32 bytes per cycle from at most four sequences
per cycle. That is exactly the decoder cycle model, so the decoder keeps
pace with the model whenever its parser stays ahead. Decoders are pooled,
and a job arrives with its bytes through the crossbar from whichever
read-side ``rga_integ`` fetched them.

The decode runs speculatively. Bytes are decoded as soon as they arrive,
and a finished line is held until every CRC segment it was decoded from
has passed. A host read releases only the line the host asked for and then
stops decoding. A fill releases every line of the chunk in order.

.. code-block:: text

   beats ─> stream buffer ──┬─> summaries ─> table ──> mark ────> pick + parse ─> fetch ─> sequence queue
            512 B in flops  │   one window   exits of  one 64 B   4 tokens/cycle  offsets,  16 entries
            and nine RAM    │   for the      one       window     from the marks  checks        │
            copies          │   marker, four window    per cycle       ^            ^           v
                            │   for the pick ──────────────────────────┘            │
                            ├─> fetch copies, one per slot ─────────────────────────┘
                            │
                            └─> lane copies,            schedule ─> lanes ─> gather ─> write-back ─> release
                                one per slot ─────────> 32 B,       copy     recent    history RAM   verdicts,
                                                        4 seqs      sources  lines     line store    host or fill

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
     - Stream buffer, its RAM copies and their column writes, saved
       boundary bytes, header
       summaries of the marker's window and classes of the pick's block,
       stream end and segment ends
   * - ``rga_lzd_stream_ram.sv``
     - One RAM copy of the stream buffer, 64 byte columns read as a
       64-byte window from any position
   * - ``rga_lzd_mark.sv``
     - Exit table of the next window, token walk and marks, one 64-byte
       window per cycle
   * - ``rga_lzd_pick.sv``
     - First four marked tokens at the cursor, cursor update
   * - ``rga_lzd_parse.sv``
     - Parse stage (four tokens per cycle, open sequences, extension scan)
   * - ``rga_lzd_fetch.sv``
     - Fetch stage (offsets, match lengths, format checks, output count,
       restart checkpoints)
   * - ``rga_lzd_seq_queue.sv``
     - Sequence queue with four pushes, four pops and a close per cycle
   * - ``rga_lzd_sched.sv``
     - Cycle scheduler
   * - ``rga_lzd_lanes.sv``
     - Literal lanes, per-lane copy sources, history RAM read
   * - ``rga_lzd_gather.sv``
     - Gather with link following, recent lines, history RAM
   * - ``rga_lzd_out.sv``
     - Line store, verdicts, release to the host or the page buffer
   * - ``rga_lzd_restart.sv``
     - Segment checkpoints and the rewind after a corrected segment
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
       beat, 0 to 64 per beat. ``restart`` marks the first beat of a resend
   * - ``integ_lzd_verdict_valid``, ``integ_lzd_verdict``
     - in
     - CRC verdict of one segment (``rga_pkg::seg_verdict_t``). A failure
       with ``correcting`` set will be followed by a resend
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
* A passing or final verdict has arrived for every segment up to that
  beat's segment.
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
released in the cycle it completes goes straight from the gather stage to
the output register, which is the common case. For that bypass the
release counts the verdicts, the final flag and the abort of the same cycle
as the write-back stage would count them a cycle later.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - stream
     - Beat rotated into the 512-byte stream buffer and its RAM copies at
       its stream position. In the same cycle the window that the marker
       will read and the four windows that the pick will read are
       summarized as if a token started at every position: header fields,
       and for the pick also the class.
   * - table
     - Group chains of the next window and their compositions into the
       window's exit for every entry offset
   * - mark
     - One 64-byte window of the token chain, marking where tokens start
   * - parse
     - The first four marked tokens at the cursor become sequence headers
   * - fetch
     - Offsets and match-length extensions, running output count, format
       checks, push to the sequence queue
   * - schedule
     - Up to 32 bytes from up to four sequences, greedily
   * - lanes
     - Literal lanes from the stream buffer, copy sources per lane,
       history RAM reads
   * - gather
     - Literals and far copies, then the short-distance copies through
       their followed links, write into the recent lines, and the completed
       line to the output register
   * - write-back
     - Completed line to the history RAM and the line store

With the input at full rate, a line leaves the decoder within C(p) + 10
cycles after the first beat, where p is its last byte. The margin left
is given under Verification.

Stream buffer
-------------

The stream buffer holds the last 512 bytes of compressed input, each at
its stream position modulo 512. It is kept once in flops and nine times
in RAM. A RAM copy (``rga_lzd_stream_ram``) is eight banks of eight byte
columns, and every column is an ``rga_ram_1r1w`` of 8 × 8 bits, so byte p
sits in column p mod 64 at row (p / 64) mod 8. A beat or a restore writes
at most 64 consecutive bytes, which touch every column at most once, so
every copy takes the same column writes in the cycle the flops are
written. The columns are one byte wide because the RAM wrapper has no
write mask, and a beat starts and ends at any byte.

A read names a start position. Columns at or after the start's column
read the start's row and the columns before it read the next row, so the
64 bytes that follow the start come out a cycle later, each in its own
column. The reader rotates them into place.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - Copies
     - Read by
     - Start
     - Use
   * - Four lane copies, one per slot
     - Scheduler, with the load of its plan register
     - Literal position of the slot (for the head, after the bytes it has
       already given)
     - 32 literal bytes, rotated by the literal position less the slot's
       first lane
   * - Four fetch copies, one per slot
     - Parse stage, with the load of its header register
     - Offset position of the header
     - Offset and match-extension bytes, three 64-to-1 selects
   * - One boundary copy
     - Stream buffer, in the cycle after a segment's last beat
     - 32 bytes before the segment end
     - The bytes saved for a restart at the next segment, stored a cycle
       later

A read never needs a byte written in its own cycle. The scheduler takes
only bytes below the registered write position, and a header reaches the
parse stage only once its class says that its bytes are in. A byte is not
overwritten before the lanes have released it, as with the flops.

The marker's table stage reads the header summaries of one window and the
pick reads summaries and classes of its 128-byte region. The stream buffer
builds them only for the windows that these two will read in the next
cycle, from the buffer's next state, and registers them. The marker names
its window from the walk's next state. The pick's region is the cursor's
window and the next one, and the cursor moves on by at most 128 bytes per
cycle, so a block of four windows from the cursor's window always covers
the next cycle's region. After a resume the block starts at the resume
position. The pick takes its region out of the block with a 3-to-1
select. Assertions check that the table reads the summaries of its own
window and that the pick's region lies inside its block.

The flops remain for the summaries and the length-extension scan. Summaries built from a RAM read would
put the summary and class logic behind the RAM's clock-to-output time,
inside the token walk and the cursor loop.

Finding the tokens
------------------

A parser that steps from token to token has to read a sequence's header
before it knows where the next one starts, and four such steps do not fit
in a cycle. We split the work instead. The marker walks the token chain
ahead of the parser, one 64-byte window of the stream per cycle, and sets a
mark bit at every position where a token starts. The parser then takes the
first four marks at its cursor. Neither loop reads a position out of the
512-byte buffer.

Where the chain leaves a window depends on the window's bytes and on the
offset where it enters, but not on anything the walk has done. A table
stage therefore works out the exit for all 64 entry offsets a cycle ahead,
and the walk only registers exit = table[entry]. The table is built in
four levels:

#. Group chains. A sequence takes at least three bytes, so an 8-byte group
   holds at most three tokens, and the chain from each offset through its
   group is two selects among the group's own token steps. The chain
   records the marks it sets in the group and where it leaves.
#. Pairs of groups. A chain from the left group that lands in the right
   group continues with the right group's chain from that offset.
#. Quads, composed from pairs in the same way.
#. The window, composed from its two quads.

For example, a token at window offset 2 with a 3-byte sequence (LL = 0,
match nibble below 15) leads to offsets 5 and then, say, 9. The group chain
at offset 2 marks 2 and 5 and leaves at 9. The pair entry at offset 2 is
then group 1's chain from 9, and the window entry at 2 is wherever the
chain from 9 finally leaves the window.

The marks follow from the entry in the walk's own cycle, without a second
walk. From an entry in the first groups, the chain enters group 2 at the
pair entry of the walk's entry, group 4 at its quad entry and group 6 at
the third pair's entry from there. Each odd group is entered one group chain after the even group
before it. Every group then contributes the marks of its chain from that
offset.

The table stage assumes that the walk leaves the window. When the walk
holds or halts instead, the next window's table is of no use and the
window's own table is built again, which costs one cycle. This only
happens at the front of the input or at a long literal length. The table
stage adds one cycle between a beat and its marks, and one cycle to every
resume of the walk after a flush or a restart.

The walk holds at the first token whose header bytes (the token and, with
a literal-length extension, the next byte) had not arrived when the table
was built, and takes that window again from there. The mark bits only ever
hold final marks. The walk writes nothing at or beyond its hold position,
a window's bits are cleared a cycle after the cursor leaves it, and all of
them are cleared when the chain restarts, so the pick needs no compare
against the walk's progress. The marker stays at most six windows ahead of
the parser's cursor, so a mark slot is never reused under it. That bound
and the table match are registers, because they choose the window that
the table stage selects. The bound is taken a cycle early against the
walk's next window, and the cursor only moves on between resumes, so the
registered bound can hold the walk back by a cycle but never lets it run
further.

The pick also needs the class of each position against the bytes written
so far: complete, final (the literals end exactly at the stream end), open
(a long literal run whose tail has not arrived), a literal length with more
than one extension byte, or an error. The pick works out how many of its four tokens the
parser will take from the same classes, beside the find-first-four rather
than behind it, and moves the cursor with that count. An assertion checks
that the parser's own count agrees.

Slow paths
----------

A sequence with a literal run of 32 bytes or more whose offset has not yet
arrived is queued open. The scheduler then emits its literals as they
arrive, and the parser closes the entry once the offset and match length
are in. Literal runs of 128 bytes or more always go this way, because
their tail may not fit in the buffer.

Literal and match lengths with more than one extension byte are summed 16
extension bytes per cycle. The marker cannot see past a literal length of
270 bytes or more, so it stops on such a token, and the parser names the
next token position once the length is summed. A match-length extension
of 255 is only noticed in the fetch stage (matches of 274 bytes or more,
which the shaped streams never contain). By then the marker has walked on
with a wrong sequence length, so the parse stage's work of that cycle is
discarded, the marks are flushed, and marking resumes after the extension.

Copies
------

Each cycle covers up to eight lane ranges, the literals and the match of
each of up to four sequences. Match lane i copies output byte o + i - d,
where o is the cycle's first output position and d the offset.

* For d of 32 or more the source range lies entirely before o. It is read
  from the four recent lines in flops when it is within three lines of the
  current one, and otherwise from the history RAM, which was read in the
  lanes stage.
* For d below 32 the match repeats the d bytes in front of it, so lane i
  copies position 32 + s - d + ((i - s) mod d) of the vector formed by the
  last 32 output bytes and the cycle's own lanes, where s is the first
  lane of the match. The (j mod d) values come from a 32 by 32 constant
  table built at elaboration.

The gather fills the literal lanes and every far copy first, because none
of them depends on the cycle's own lanes. A copy with d below 32 may point
at a lane that is itself such a copy from an earlier slot, so a chain
crosses at most four slots. We follow the chains on the 6-bit lane indices
in two rounds of pointer doubling, where every lane takes the link of the
lane it points at, and then select each lane's byte once. For example, literals ``ab``
followed by a match with d = 2 and length 6 give ``abababab`` in one cycle,
and a next sequence with d = 1 can copy the last of those lanes in the
same cycle.

The history RAM holds a chunk's 64 lines as 16 banks of 4-byte words, so
any 32-byte range takes one word from each of at most 9 banks. It is written one
whole line at a time, one cycle after the line completes, and it exists
four times, once for each sequence slot of a cycle. A line leaves the recent lines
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
   * - Stream buffer
     - 512 bytes
     - Flops
   * - Stream buffer copies, four for the lanes, four for the fetch and
       one for the boundary bytes
     - 9 × 64 columns of 8 × 8 bits
     - ``rga_ram_1r1w``
   * - Header summaries of the marker's window
     - 64
     - Flops
   * - Header summaries and classes of the pick's block
     - 256 of each
     - Flops
   * - Exit table of one window
     - 64 group chains with their marks, 128 composed exits
     - Flops
   * - Token marks
     - 512 bits
     - Flops
   * - Recent lines
     - 256 bytes
     - Flops
   * - History, four copies
     - 4 × 16 banks of 64 × 32 bits
     - ``rga_ram_1r1w``
   * - Line store
     - 64 × 512 bits
     - ``rga_ram_1r1w``
   * - Sequence queue
     - 16 entries
     - Flops
   * - Restart checkpoints and saved boundary bytes
     - 3 × 59 bits, 3 × 32 bytes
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

When a segment fails its CRC and the error path can correct it, the
decoder keeps the job and decodes the corrected bytes again from the
segment's first byte. Lines that were released stay released, and lines
that depend on the failed segment wait for its new verdict.

Beat and verdict sequence
~~~~~~~~~~~~~~~~~~~~~~~~~

The error path must produce this sequence for a failed segment s:

#. The first pass is sent in full, up to its ``chunk_last`` beat, and
   every segment of it gets its verdict. Segment s gets ``pass`` = 0 with
   ``correcting`` = 1.
#. The resend starts with a beat that has ``restart`` set and carries the
   first bytes of segment s. It runs to the end of the chunk, with ``seg``,
   ``seg_last`` and ``chunk_last`` as in the first pass. It may start only
   after every verdict of the pass before it.
#. Every segment from s to the last gets a new verdict after its last byte
   of the resend. Verdicts of segments before s are kept.

A resent segment may fail under correction again, and the sequence then
repeats from step 2. A failure with ``correcting`` = 0 is final, and the
lines that depend on that segment are released with ``error``. When more
than one segment fails under correction, the resend starts at the lowest
of them.

For example, a 4 KiB page in four segments whose segment 2 fails is sent
as segments 0 to 3, with verdicts pass, pass, correcting, pass. The resend
is segments 2 and 3 with ``restart`` on its first beat, followed by two
new verdicts. A correcting verdict never ends the job, so a job whose
error path gives up must still send a final verdict.

Rewind
~~~~~~

For every segment boundary the restart unit keeps a checkpoint of the
sequence that contains the boundary, as the fetch stage finishes it: the
token and literal positions, the literal length, the match nibble and the
output count at the token. It also keeps the 32 stream bytes before each
boundary, because their buffer slots may hold later bytes by the time the
resend arrives. A sequence header or tail that straddles a boundary is
at most 19 bytes long, so 32 bytes always cover it.

The restart beat is held while the decoder rewinds:

#. The executor runs on until it has produced the output up to the
   checkpoint, or until it halts or the job has stopped.
#. The scheduler is held for four cycles, so that the lanes, gather and
   write-back stages drain. The rewind point is worked out in these
   cycles in three register steps (checkpoint select and executed count,
   then the kept literals and the rewind fields, then the rewind line and
   whether a rewind is needed). The lanes stage settles one cycle into the
   drain, so the last step holds final values when the decoder is loaded.
#. The decoder is loaded in one cycle. The stream write position goes back
   to the boundary and the saved bytes are written back. If the bytes from
   the token on are still in the stream buffer, or the boundary lies
   inside the token's header, the parser starts again at the token (token
   restart). Otherwise the boundary lies inside the literal run or the
   tail. The literals already produced up to the boundary are kept, and
   the rest of the run is queued open at its first byte not produced, so
   the parser waits for the tail as it does for any open run (open
   restart). The scheduler, the output count, the completed-line count and
   the verdicts of segments s and later are set back to match.
#. The history RAM copies are read at the three lines before the rewind
   line, and at that line too when it had been completed, and the next
   cycle writes them into the recent lines. A line that was never
   completed is still intact in the recent lines.

The restart beat is then accepted. With the first pass already decoded
to the checkpoint, the restart beat is accepted 8 cycles after it is
presented (one to see it, one to find the checkpoint reached, four to
drain, one to load and one to refill). In the unit test the resend follows
the verdicts by at most 40 cycles, so the wait for the first pass to reach
the checkpoint dominates the figure measured there.

No rewind is needed when a host read's requested line lies before the
rewind point, or when the decode stopped before it reached the boundary
(the job has stopped, or the executor halted at a format error or at the
final sequence). Only the verdicts are then set back, and the resend is
accepted and dropped.

A format error during a pass that still has a segment without a final
verdict may come from corrupted bytes, so the error lines wait until
every segment of the pass has a final verdict. A restart clears the
error.

Verification
------------

The testbench (``dv/lzd``) runs 1,228 jobs generated with a fixed seed by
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
* Restarts. The first pass carries three corrupted bytes in the restart
  segment, whose verdict fails with ``correcting`` set, and the resend
  follows the beat and verdict sequence of the Restart section after a
  random gap of up to 40 cycles. Every fourth corpus page is restarted at
  each of its four segments. Shaped 4 KiB blocks and 1 KiB chunks in two
  or four segments are restarted at a random segment, and long literal
  runs, all-literal chunks, 258-byte matches and short-distance copies
  are restarted once and twice. Sixteen more pages either fail twice
  under correction and then pass, or fail once under correction and then
  fail for good, with the resend corrupted again. The jobs are host reads
  and fills at random.

Jobs not at full rate get random beat sizes and gaps, verdicts 0 to 30
cycles after their segment's last beat, and random backpressure on both
outputs. Full-rate jobs send 64-byte beats without gaps, all verdicts at
the first beat and no backpressure, and they measure the cycle each line
is released against C(p) + 10 for its last byte. A watchdog fails any job
that runs past 30,000 cycles. Assertions cover the handshakes, the job
kind of each output, the order of fill lines, one host line per job, the
stream buffer bound, the sequence queue bounds and the lane count of every
cycle plan.

.. list-table:: Results (``make test-lzd``)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Target
   * - Lines checked, all jobs
     - 24,499, no failure
     - all correct
   * - Restarts, in 124 jobs with a corrected segment
     - 150 (73 at a token, 48 inside a literal run, 29 without a rewind),
       every line correct
     - all correct
   * - Worst cycles from a restart beat to its acceptance
     - 50, figure only
     - none
   * - Worst margin against C(p) + 10, shaped streams (6,192 lines)
     - 1 cycle
     - 0 or more
   * - Lines later than C(p) + 10, lz4 library streams at full rate
       (6,144 lines)
     - 0 (worst margin 1)
     - none, figure only
   * - Lines later than C(p) + 10, directed streams at full rate
       (1,792 lines)
     - 0 (worst margin 1)
     - none, figure only

The test passes with the random initial state of seed 5, which
``make test-lzd`` uses.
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

A second checker, bound to ``rga_lzd_mark``, asserts that the registered
table match equals the window compare whenever the table is valid, that
the registered distance bound never lets the walk run more than six
windows ahead of the pick's cursor, and that the table reads the
summaries of its own window. The decoder's checker asserts that the
pick's region lies inside the block summarized for it.

Timing and area
---------------

Timing is not closed, and the decoder is over its area budget of 200,000
cells. The figures below come from ``make synth-unit-rga_lzd`` (Large
build, slow corner, before placement, with a fifth of the period on every
port). The RAM copies of the stream buffer are black boxes with the timing
of the platform's RAM model (218 ps from clock to output, 50 ps setup) and
count no cells.

.. list-table:: Synthesis of ``rga_lzd`` at 450 MHz (``make synth-unit-rga_lzd``)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Budget
   * - Cells after buffering
     - 463,787
     - 200,000
   * - Cells before buffering
     - 411,886
     - none
   * - Area after buffering
     - 55,494 µm²
     - none
   * - Worst slack
     - -518 ps
     - 0 or more
   * - Total negative slack
     - -694,786 ps
     - 0
   * - Logic levels on the worst path
     - 63
     - none

The token walk's loop is one 64-to-1 select of the registered window
table and the walk's own next-state logic. The table stage now starts
from registered summaries of its window and misses by 8 ps at most. The
stream input path, the scheduler, the lanes stage with its window
rotates, the gather and the rewind meet timing.

.. list-table:: Failing path groups at 450 MHz (``make synth-unit-rga_lzd``)
   :header-rows: 1
   :widths: 45 15 40

   * - Path group
     - Worst slack
     - What it is
   * - ``pick.cursor_pk`` to ``pick.cursor_pk``
     - -518 ps
     - The pick recurrence: two windows of marks, the region select out of
       the block, the counts of marks in seven doubling steps, the first
       stopping token and the cursor select.
   * - Fetch copies' read data to ``seq_queue.head_q``,
       ``seq_queue.entries`` and the parse state
     - -440 ps
     - The offset byte selects, output counts and format checks feed the
       queue write and, through the merged pushes, the head registers.
   * - ``parse.slow_pos_p`` and ``pick.cursor_pk`` to the fetch copies'
       read address and enable, and to ``parse.header_f``
     - -392 ps
     - The parse stage's header choice and offset position, followed by
       the column row of every fetch copy.
   * - ``parse.slow_pos_p`` to the slow-path registers
     - -338 ps
     - The extension scan of a long length out of the flops.
   * - ``lanes.lanes_stream_release_pos_ln`` to
       ``stream.stream_pick_class``
     - -186 ps
     - Room check, beat write, the block's window select from the buffer's
       next state and the class compares.

The release of a completed line straight from the gather stage gained one
cycle of margin against C(p) + 10. That cycle can pay for one more
pipeline stage on the path from the first beat to a line, for example a
split of the fetch stage between its byte selects and its checks.

The decoder had 573,267 cells after buffering and -558 ps with every
position summarized in flops and every window selected out of them. A run
of ``make synth-unit-rga_lzd`` with only the summaries of the marker's
window and the pick's block in place gave 535,023 cells and -485 ps, so
the summaries saved 38,244 cells and the RAM copies for the lanes, the
fetch stage and the boundary bytes another 71,236. Most of what is left
is logic, not storage. The pick's block keeps 256 header summaries and classes, each
with its adders and compares. The gather makes 128 byte selects of 64
inputs each, the pick counts and stops over 128 positions, and the
marker's table stage composes chains for 64 entry offsets. The flops of
the stream buffer remain with their window selects for the summaries and
the extension scan. Reaching the budget needs the pick's classes and the
gather's selects rebuilt, not only the storage.
