rga_lzc: fused dual-stream LZ compressor
=========================================

rga_lzc compresses one 4 KB page per 512 cycles at 8 bytes per cycle and
produces two LZ token streams in the same pass: the 4 KB stream, which
treats the page as one LZ4 block, and the 1 KB stream, which treats each
1 KB quarter as its own block. Both streams come from one shared search
window, as in the fused dual-stream compressor of "ZipCXL: CXL-based Main
Memory Compression at Low Performance Penalty" (section 3.1, Fig. 4(b)).
The window has two parts: a 256-byte near window in shift registers that
is compared exhaustively, and a hashed far window that covers the whole
page. The 1 KB bound is applied where each stream picks its matches, so
the window itself is never duplicated.

Every output beat carries 8 page bytes and one lane per byte for each
stream. A lane is a literal, the first byte of a match (with its length
and distance) or a byte covered by a match. The encoder turns the lanes
into LZ4 sequences and Deflate symbols, and reads the Deflate histograms
that rga_lzc counts from the final lanes.

Pipeline
--------

A beat is admitted when the line FIFO holds a line and the output buffer
has a credit for it. From then on it moves one stage per admitted beat.
Inside a page the pipeline advances only when a new beat enters, so every
stage that looks one beat ahead always finds the next beat of the same
page. After the last beat of a page the pipeline drains on its own.

=====  ============================================================
stage  work
=====  ============================================================
s0     history RAM write, near window input delayed from here
s1     4-byte hash and tag of each lane
s2     hash table read for 8 lanes, insert of lanes 0 and 4
s3     candidate check, far distance of the beat
s4     history RAM read of 16 source bytes (3 words, 4 banks)
s5     source byte alignment
s6     far compare (16 rows), near window compare (8 x 256)
s7     column hits registered
s8     runs of 5 to 8 bytes per lane and column, shortest matching distance
s9     distance and 1 KB bound per lane, for each stream
s10    parser layouts for every possible entry lane
s11    parser loop
s12    output buffer write, shaping inputs
s13    shaping verdict
=====  ============================================================

The output buffer is a 64-entry RAM. A beat leaves it once every match
that starts in it has a shaping verdict, and then passes a 4-entry skid
FIFO to the port. The final lanes are registered once more on their way to
the histogram counters, because the lane rewrite and the symbol counting do
not fit in one cycle together. The admission credit counts beats from
admission to
the buffer read, so the buffer never overflows and the encoder can stall
for as long as it likes.

Match search
------------

The near window holds the 256 bytes before the current beat. Each of
the 8 lanes is compared with every distance from 1 to 256, which gives a
column of hits per distance. Bytes of the previous page never match.

The far window uses a 256-bucket hash table in flops. Every fourth page
position (lanes 0 and 4 of each beat) is inserted under the hash of its
4 bytes, and every lane looks its own 4 bytes up. A bucket holds the
position divided by 4 and a 6-bit tag, so most collisions are dropped
before the history is read. With bytes b0 to b3 at the lane, the hash and
tag are

* hash = b0 ^ rotl(b1, 3) ^ rotl(b2, 6) ^ rotl(b3, 1) (8 bits),
* tag = b0[7:2] ^ b1[5:0] ^ rotl(b2, 3)[5:0] ^ b3[6:1] (6 bits).

Each bucket keeps only the newest position. A page inserts 1024
positions into 256 buckets, so sources more than about 1 KB back are
mostly overwritten, and the distance stickiness described below makes up
for this on long repeats. Only candidates at distances from 257 to 4095 are used,
because the near window already covers shorter ones exactly. The hash
table is not cleared between pages. A stale entry that points behind the
current position names a byte of the current page, which the history
compare then checks, and one that points ahead is rejected. Only the
valid bits are reset.

Each beat gets one far distance. The distance of the previous beat is
kept while any lane of the new beat still finds it, or while the far
column still matched somewhere in the lookahead bytes of the newest beat
already compared. A long repeat therefore keeps its column even after the hash
table has lost its source positions. Otherwise the first lane with a tag
hit sets a new distance. The history RAM holds two pages (the page being matched and the
next one arriving) in four banks of 8-byte words, so the 16 source bytes
are always three words in three different banks. The far column then
behaves like a 257th near column for the rest of the pipeline.

Candidates and the two streams
------------------------------

For each lane, stage s8 finds the shortest distance whose column matches
the 8 bytes from that lane, looking into the next beat where needed. When
no column matches all 8, it takes the shortest distance that matches at
least the first 5 bytes, with a length of 5, 6 or 7. The 4 KB stream takes
the candidate as is. The 1 KB stream takes it only when it does not
reach before the lane's own 1 KB chunk, and then no longer distance can
qualify either, so the two priority encoders per lane serve both
streams. An 8-byte candidate means "at least 8 bytes" and the parser
extends it. A shorter one is final.

Parsing
-------

Each stream has its own greedy parser. A match starts only where at least
5 bytes match (``PARSE_MIN_LEN``). A 4-byte match at the shortest distance
so often blocks a longer match one or two bytes later that it costs more
than it saves. Over the corpus, a Python model of this search gives 1.16
times the lz4 default with a 4-byte minimum, 1.07 with 5 and 1.24 with 8.
A started match then grows beat by beat while its
column keeps matching, up to 258 bytes. Among the columns that match the
first 8 bytes the parser takes the shortest distance, not the longest
match, which keeps the extension to one column.

The parser limits are those of an LZ4 block, for the 4 KB page and for
each 1 KB chunk of the 1 KB stream:

* a match starts at least 12 bytes before the block end,
* a match ends at least 5 bytes before the block end,
* a match never crosses the block end, and the 1 KB stream never reaches
  before its chunk start,
* length 4 to 258, distance 1 to 4095.

To close the loop from one beat to the next in one cycle, stage s10
works out the beat's own matches for all nine lanes where a carried match
might end (0 to 8). Stage s11 then only resolves the carried match from
its extension bits and selects one of the nine layouts. A carried match
that ends exactly on the beat boundary leaves lane 0 of the next beat as
a literal. This costs a byte now and then and keeps every beat to at most
two match ends.

Stream shaping
--------------

The shaper runs the LZ4 decoder cycle model over each stream (the 4 KB
stream from the page start, the 1 KB stream from each chunk start) and
checks every match as it ends: its last byte must leave the model decoder
within ceil(E/32) + 4 cycles, where E is the number of block bytes up to
it. When the whole match fails, the shaper cuts it at the last model
cycle boundary inside it, if at least 4 bytes remain. A cut there adds no
idle decoder bytes. Otherwise the match becomes literals, which join the
next sequence. Cut-off bytes become literals too.

The shaper takes one match per beat. Two matches end in the same beat when
a match carried in from the previous beat ends and a short match of the
beat's own ends behind it, or at a block end, where the 12-byte start
limit shortens a match. The second of them is always turned into
literals.

The model state is the cycle of the last kept byte, the position where
that cycle ends, the number of sequences in it, and the end of the last
kept sequence. Keeping the cycle end as a position turns the update into
one subtraction and a shift, and it makes the cut cheap: a match cut at a
cycle boundary leaves the model exactly as far behind as it was when the
cycle opened.
For example, a kept sequence of 40 bytes after a fresh start ends in
cycle 2 with 8 bytes and one sequence in it. A 6-byte sequence that
follows still fits cycle 2. A third sequence would open cycle 3 and leave
18 bytes of cycle 2 unused.

Verdicts are written to a 128-entry record table per stream, indexed by
match number, and the output buffer rewrites lanes as it reads beats out.

Ports
-----

========================== ====== ====================================================
signal                     dir    meaning
========================== ====== ====================================================
clk, rst_n                 in     clock, active-low asynchronous reset
pbuf_lzc_job_valid/ready   in/out page job handshake
pbuf_lzc_job               in     ``rga_pkg::evict_job_t`` (page, frame)
pbuf_lzc_line_valid/ready  in/out line handshake
pbuf_lzc_line              in     ``rga_pkg::evict_line_t``, lines 0 to 63, last on 63
lzc_enc_beat_valid/ready   out/in beat handshake
lzc_enc_beat               out    ``rga_pkg::lz_beat_t``, beats 0 to 511, last on 511
lzc_enc_side               out    ``rga_lzc_pkg::lzc_side_t`` (job, zero)
enc_lzc_hist_read          in     histogram read enable
enc_lzc_hist_addr          in     ``rga_lzc_pkg::hist_addr_t`` (page_select, set, word)
lzc_enc_hist_counts        out    four 13-bit counts, one cycle after the read
lzc_enc_hist_done_valid    out    one-cycle pulse per closed histogram
lzc_enc_hist_done          out    ``rga_lzc_pkg::hist_done_t`` (page_select, set,
                                  totals)
enc_lzc_hist_release       in     one-cycle pulse, frees the oldest held page slot
========================== ====== ====================================================

A page's job must be accepted before its lines, and lines are refused
until it is. Up to four jobs can be held. ``lzc_enc_side.job`` is valid
with every beat of its page. ``lzc_enc_side.zero`` is meaningful only with
the last beat (``lzc_enc_beat.last``) and is set when all 4096 page bytes
are zero. The beat's data field carries the page bytes, with lane k
holding byte 8 * beat + k in bits 8k + 7 to 8k.

Deflate histograms
------------------

The final lanes of each stream are counted as RFC 1951 symbols: literal
bytes and length codes 257 to 285 as symbols 0 to 285, and distance codes
0 to 29 as symbols 286 to 315. The 4 KB stream is counted per page
(set 0) and the 1 KB stream per chunk (sets 1 to 4).

The counters live in RAM. Each lane counts its literal or length symbol
in its own counter RAM (72 words of four 10-bit counters), and the first
and second match of a beat count their distance symbols in two more
(8 words each), so every RAM sees at most one read-modify-write per cycle.
The increment is written one cycle after the read. A RAM returns the old
word when the address it reads is written in the same cycle, so the
counter written in the previous cycle is forwarded when the next beat hits
the same word. Each stream has two banks of these ten RAMs. One bank
counts the open block while the other is drained: one word per cycle is
read from all ten RAMs, the four counts are summed over the lanes, the sum
is written one cycle later into the histogram RAM (two pages, four 13-bit
counts per word, 80 words per set), and the word is cleared behind the
read. After reset both banks are cleared before the first line is taken,
which takes 79 cycles, so ``pbuf_lzc_line_ready`` stays low until then.

=========== ======================================================
field       meaning
=========== ======================================================
page_select which of the two page slots, alternating per page
            from 0 after reset
set         0 for the 4 KB stream, 1 + chunk for the 1 KB stream
word        symbols 4 * word to 4 * word + 3, words 0 to 78
totals      number of literal and length symbols, and of distance
            symbols, in the set (``hist_totals_t``)
=========== ======================================================

Once a set is copied, ``lzc_enc_hist_done_valid`` pulses with its page,
set and totals. Within a page the order is chunks 0 to 3 and then the 4 KB
set, and the sets of two pages can interleave, because chunk 0 of the next
page may close before the 4 KB copy of the page before it is done. The
1 KB copy has priority over the 4 KB copy.

A page slot is held from the copy of its 4 KB set until the encoder
pulses ``enc_lzc_hist_release``. Releases free the slots in page order,
and a release while no slot is held is an error. A set is never copied
into a held slot, so the encoder can read a page's sets for as long as it
needs. When the copy has to wait, the drained bank is not cleared in time
for the next block, and the compressor holds its beats back:
``lzc_enc_beat_valid`` drops between transfers once a stream is within
eight beats of closing its block while its other bank is still busy. Eight
beats covers the output skid buffer and the reads in flight that are
counted before the hold can stop them. At full rate with a prompt release
the hold never engages.

The encoder releases each page slot once it has read the slot's
histogram sets.

Reset
-----

Reset clears every control flop, the hash table valid bits and the output
buffer pointers, and starts the clearing sweep of the counter RAMs. Beats in flight are dropped, and the
first page after reset starts with its job. The RAM contents are never
relied on.

Verification
------------

``make test-lzc`` runs ``dv/lzc/tb_lzc.sv`` with the checkers bound and
checks its dump with ``dv/lzc/check_lzc.py``. The pages are the shared
corpus (``dv/tests/cases/corpus``) plus random and adversarial pages from
``dv/tests/cases/lzc/gen_pages.py``: short repeat storms, far copies,
repeats at the block ends, runs across the chunk boundaries, a
two-symbol page and a period of 257. The test has three phases:

#. three pages with gaps on every port and a reset in the middle of the
   third page (pages finished before the reset are checked),
#. every page back to back at full rate with valid in the first cycle
   after reset, which gives the throughput figure,
#. the first 16 pages with random gaps on the inputs and random ready on
   the output, with each page's histogram slot released up to 1500
   cycles after its 4 KB set is read, so the beat hold engages.

For every page and stream the checker rebuilds the page from the lanes,
checks the token rules above, serializes each block to LZ4 and decodes it
with ``lz4.block.decompress``, runs its own decoder cycle model against
the shaping rule, checks the zero flag and the job sideband, and
compares every histogram set and its totals with counts taken from the
lanes. The bound checkers assert that no block closes before its next bank
is clean, that at most two distances are counted per beat, that copies
never overlap or land in a held slot, and that a release always frees a
held slot.

Results
-------

Measured with ``make test-lzc`` on the 48 corpus pages.

=================================== ========== ==========
figure                              measured   target
=================================== ========== ==========
cycles per page taken in            511.9      512
cycles per page, first to last out  512.6      512
4 KB LZ4 size / lz4 default         1.115      1.15
same, before shaping                1.078      none
worst excess over ceil(E/32)        4          4
=================================== ========== ==========

``make synth-unit-rga_lzc`` maps the unit to 298,301 cells with 366.4 ps
of slack at 2220 ps, RAMs excluded and before placement. The worst path
is in the 4 KB parser, and the histogram RAM paths have at least 753 ps of
slack. With the histogram counters in flops the unit was about 425,000
cells.

Pages are taken in at one beat per cycle. The output side falls behind
by 33 cycles in total over the run, while the output buffer fills far
enough to cover the longest match waiting for its verdict. That lag is
bounded by the longest match, so it does not grow with the number of
pages.

Shaping costs about 3 % over the corpus (1.078 to 1.115). With four
sequences per decoder cycle the rule allows a sequence end every 8 output
bytes, so it only bites on runs of very short matches. Most of the rest of
the gap to the lz4 library is the search: one far distance per beat, a
256-bucket far table, the shortest rather than the longest near match, and
the second match end of a beat, which the shaper always turns into
literals.
