rga_enc page encoder
====================

``rga_enc`` sits between a compressor and the write side of ``rga_integ``.
It takes the two token streams of a page from ``rga_lzc``, measures the
exact LZ4 block sizes while the page arrives, picks the page mode, asks
``rga_alloc`` for a slab and then writes the chosen chunks out as LZ4
blocks or raw bytes. The page goes through three stages of at most 512
cycles each, and each stage works on its own buffer slot, so a new page can
enter every 512 cycles in every mode.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_enc_pkg.sv``
     - Sizing, the page-end sideband, sequence records, stage 2 result,
       line-poison mask
   * - ``rga_enc.sv``
     - Slots, receive stage, buffers, serializer control, output queues
   * - ``rga_enc_size.sv``
     - One per stream: block sizes and sequence records
   * - ``rga_enc_select.sv``
     - Mode rule, slab request, withdraw
   * - ``rga_enc_pack.sv``
     - Serializer lanes: one beat of tokens into one byte packet
   * - ``rga_enc_ring.sv``
     - Output ring: packets into 16-byte chunk beats
   * - ``rga_enc_code.sv``
     - Deflate code lengths and coded body size of one histogram set
   * - ``rga_enc_checker.sv``, ``rga_enc_ring_checker.sv``,
       ``rga_enc_code_checker.sv``, ``rga_enc_bind.sv``,
       ``rga_enc_code_bind.sv``
     - Assertions

Ports
-----

The CSR inputs are the register values, sampled when a page enters stage 2.
The unit does not depend on the build configuration.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Meaning
   * - ``lzc_enc_job_valid/ready``, ``lzc_enc_job``
     - in
     - Page and frame of the next page (``evict_job_t``)
   * - ``lzc_enc_poison``
     - in
     - Line-poison mask of the frame, taken with the job (zero when no line
       is poisoned)
   * - ``lzc_enc_beat_valid/ready``, ``lzc_enc_beat``
     - in
     - 512 beats per page (``lz_beat_t``), beat numbers 0 to 511 in order
   * - ``lzc_enc_page_end``
     - in
     - ``lz_page_end_t``. Its ``zero_page`` bit is read with the transfer of
       beat 511 and is set when all 4096 bytes are zero
   * - ``csr_enc_mu_blk``, ``csr_enc_mu_huff``, ``csr_enc_phi``
     - in
     - Thresholds, 16-bit 8.8 values
   * - ``csr_enc_seg_log2``
     - in
     - log2 of the CRC segments per chunk for raw and 1K pages
   * - ``csr_enc_deflate_enable``
     - in
     - Allows the Deflate branch of the mode rule
   * - ``enc_alloc_req_valid/ready``, ``enc_alloc_req``
     - out
     - Slab request with the class (``slab_req_t``)
   * - ``alloc_enc_grant_valid/ready``, ``alloc_enc_grant``
     - in
     - Slab grant or refusal (``slab_grant_t``)
   * - ``enc_pbuf_withdraw_valid/ready``, ``enc_pbuf_withdraw_job``
     - out
     - Job of an eviction that got no slab
   * - ``enc_integ_commit_valid/ready``, ``enc_integ_commit``
     - out
     - Page header with the new map entry (``evict_commit_t``)
   * - ``enc_integ_poison``
     - out
     - Line-poison mask, valid with the header
   * - ``enc_integ_chunk_valid/ready``, ``enc_integ_chunk``
     - out
     - Chunk bytes (``chunk_beat_t``), byte k in bits 8k+7..8k

The job and the beats are separate handshakes and may come in any order
within a page. A compressor that carries the job beside its beats can drive
``lzc_enc_job_valid`` with the transfer of beat 0, because both are
accepted in the same cycle.

The grant is taken in the request state as well, so an allocator may
complete the request handshake in the same cycle as the grant (as
``rga_alloc`` does) or accept the request first and answer later.

On the integrity side a page is one header followed by its chunks, chunk
by chunk. Every beat holds 16 bytes except the last beat of a chunk, which
holds the rest and has ``chunk_last`` set. The last chunk also carries
``page_last``. The header of the next page is offered only after
``page_last`` has been accepted. A zero page is a header with no beats,
and a withdrawn page produces nothing on this side.

Receive
-------

Stage 1 takes one beat per cycle into the slot that is free. The page
bytes and both token streams are written to the slot's part of three
buffers, addressed by slot and beat. The slot is closed when beat 511 and
the job are both in, and the next page starts in the next slot in the
following cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Buffer
     - Size
     - Contents
   * - ``page_ram``
     - 1536 x 64
     - Page bytes, three pages
   * - ``lanes_4k_ram``, ``lanes_1k_ram``
     - 1536 x 184
     - The eight ``lz_lane_t`` of each beat, per stream
   * - ``records_4k_ram``, ``records_1k_ram``
     - 2 x 1536 x 21
     - Sequence records, two banks per stream

All of them are ``rga_ram_1r1w`` with one write port for stage 1 and one
read port for stage 3.

Block sizes and sequence records
--------------------------------

An ``rga_enc_size`` follows each stream. A sequence starts at the first
byte of a block and at the first byte after every match, and it ends with a
match or at the end of its block. Each beat can close at most two
sequences, because a match covers at least four bytes. For every closed
sequence we know its literal count, so we can add its exact LZ4 size
(token, literal-length extension, literals, offset and match-length
extension) to the block size, and we write a record for the serializer.
The record holds the token byte, the number of extension bytes and the
last extension byte. The extension count is floor((LL - 15) / 255) + 1,
computed as ((LL - 14) x 257) >> 16, which is exact for every literal count
below 4096.

The serializer needs the token when it reaches the first byte of the
sequence, long before the match that decides it. The record is therefore
written at the beat where its sequence started, into bank k mod 2 for
sequence k of the page. Two records written in one cycle are consecutive
sequences and go to different banks, and the serializer reads both banks
at the beat it works on. For example, a sequence that starts at beat 3,
lane 5 with 20 literals and ends with a match at beat 6 is closed at beat 6.
Its record (token 0xF2 for a match of 6, one extension byte of 5) goes to
address beat 3 of its bank.

The 4 KB size and the four 1 KB sizes of a page are ready five cycles after
beat 511.

Select
------

Stage 2 handles one page at a time in ``rga_enc_select``. It applies the
mode rule of the Mode selection chapter in seven registered steps: the sum
of the 1K sizes and the products, the granularity, the Deflate branch, the
expanded length with CRC bytes, the stripe-count formula and the raw
decision. All products are exact, and the class comes from the package's
``data_stripes`` and ``ecc_stripes``.

* A zero page skips the rule and asks for no slab.
* A frame with a nonzero line-poison mask skips the rule too. It is stored
  raw with n = 1 (``seg_log2`` 0), class 65 and ``poison`` set in the
  entry, and the mask goes to ``rga_integ`` with the header. This holds
  even when the page bytes are all zero.
* Every other page asks for a slab of its class. A grant with ``granted``
  low turns into a withdraw carrying the page's job, and the slot is freed
  without any output.

The Deflate branch is built and is checked against the rule with random
Deflate sizes. No Deflate candidate exists in the unit yet, so the branch
is never taken whatever ``csr_enc_deflate_enable`` says. The Deflate
encoder will supply its sizes through ``deflate_select_sizes``.

Serialize
---------

Stage 3 reads the slot back at one beat per cycle and pushes the header
into a four-entry queue as it starts the page. A page that follows in the
next slot starts in the cycle after beat 511 of the one before, so the
scan has no gap between pages.

``rga_enc_pack`` turns one beat into one packet in three cycles. Each lane
becomes its bytes: at a sequence start the token and literal-length
extension from the record, then the literal, or the two offset bytes and
the match-length extension of a match. A covered lane gives nothing. Lane
lengths are summed into offsets and each lane is shifted into a 32-byte
packet. A beat yields at most 26 bytes, which happens when a long literal
run starts in it. Raw pages send their 8 data bytes as they are.

``rga_enc_ring`` is a 64-byte ring. Chunk ends are kept in a four-entry
queue as byte counts, so cutting a beat at a chunk end is a compare, not a
search. The scan advances only when the ring can take a full packet and
one more chunk end, and this flag is a register. A sequence never takes
more bytes than it covers, apart from literal-length extension bytes, so
LZ4 output averages about 8 bytes per beat while the ring drains 16 per
cycle. The scan therefore stops only when ``rga_integ`` holds the output
back.

Deflate code construction
-------------------------

``rga_enc_code`` turns one histogram set of ``rga_lzc`` (the 4 KB stream of
a page, or one 1 KB chunk) into the code lengths of its literal/length and
distance alphabets, and adds up how many bits the symbols of the set take
with those codes. It is built and tested on its own. It is not yet
instantiated in ``rga_enc``, because the header writer and the Deflate
serializer that would use its lengths do not exist yet.

The codes are not Huffman codes. A sort of 286 symbols does not fit the
budget, so we give every symbol its Shannon length and then shorten some
of them until the code is complete. The result is never longer than 15
bits and is within one bit per symbol of the entropy.

The rule
~~~~~~~~

For one alphabet with counts f (end-of-block counts once, on top of the
histogram) and T the sum of the counts:

#. If fewer than two symbols have a nonzero count, the used symbol (or
   symbol 0 when none is used) gets length 1, and so does the lowest other
   symbol. Every other symbol gets 0. The code is complete, which zlib
   requires of every alphabet but a lone length-1 code.
#. Otherwise each used symbol gets its Shannon length s, the smallest
   s >= 1 with f x 2^s >= T. With at most 4097 symbols in a set, s is at
   most 13.
#. The used symbols are ranked by (s, symbol number). Let C(l) be the
   number of symbols with s <= l and U the number of used symbols.
#. The fill walks the levels l = 1 to 15 with a open codes (a = 2 at
   level 1) and P symbols placed so far. Level l takes
   max(C(l) - P, 2a - (U - P)) symbols, then a becomes 2(a - taken) and P
   grows by the number taken. Let F(l) be P after level l.
#. The symbol of rank r gets the smallest level l with F(l) > r.

The first term places the symbols whose Shannon length is l. The second
one shortens the next symbols in rank order when the open codes would
otherwise outnumber the symbols left to fill them. From then on every
remaining symbol lands on the next level, so no length grows and the
Kraft sum ends at exactly 1. For example, counts 5, 3 and 1 (T = 9) give
Shannon lengths 1, 2 and 4. Level 1 takes one symbol, level 2 has two
open codes and two symbols left, so it takes both, and the lengths are 1,
2 and 2.

For the code-length alphabet (19 symbols, 7 bits at most) every used
count is first raised by T / 64 + 1 (T of the code-length symbols,
truncated). That bounds the Shannon length at 7 bits whatever the
distribution.

Code lengths run-length code with 16, 17 and 18 as zlib does: a run of
zeros of 11 or more takes 18s of at most 138, a rest of 3 to 10 one 17,
and a shorter rest plain zeros. A run of a nonzero length is one plain
length followed by 16s of at most 6 repeats, and a rest below 3 goes out
plain. HLIT and HDIST cover up to the last nonzero length, at least 257
and 1, and HCLEN covers up to the last nonzero code-length length in the
RFC 1951 order, at least 4.

Pipeline
~~~~~~~~

A set queue (ten entries, two pages of sets) takes the
``lzc_enc_hist_done`` pulses. The unit has three stages:

#. **Read.** The ceilings of T / 2^s for s = 1 to 15 are computed once per
   set. Then the 79 words are read, one per cycle, and each of the four
   counts is compared with the ceilings, so its Shannon length is a count
   of the comparisons it fails. Counts and lengths go into one bank of a
   158-word buffer RAM, and per-level symbol counts are kept in flops.
   The page's histogram slot is released when its 4 KB set has been read.
#. **Fill.** One level per cycle for both alphabets at once, 15 cycles,
   which gives the first rank of each level and F(l).
#. **Rank.** The buffer is read again, one word per cycle. A symbol's rank
   is the first rank of its level plus the symbols of that level seen
   before it, and its length is one plus the number of levels with
   F(l) <= rank. Lengths leave four per cycle on ``code_top_lengths``.
   Count x (length + extra bits) is summed into the body size, which
   leaves on ``code_top_sizes`` after the last word.

Read works on the next set while fill and rank finish the previous one.
With sets queued back to back a set takes 99.8 cycles (``make
test-enc-code``), so the five sets of a page take 499 cycles against the
512 of a page. The next set's fill starts as soon as the last word has
been ranked, while its products are still being summed. Nothing waits on a search, and no step divides: the
ceilings are a shift and an add.

Throughput and latency
----------------------

With no backpressure a page enters every 512 cycles and its last byte leaves
about 535 cycles after its last beat came in. Stage 2 takes about 10 cycles
plus the allocator's answer. By our count the allocator can take close to
500 cycles before stage 1 runs out of free slots, but this has not been
measured.

Reset
-----

``rst_n`` clears every slot, pointer, stage state and queue. Pages in
flight are lost, and the compressor and allocator are reset with the
block. ``lzc_enc_job_ready`` and ``lzc_enc_beat_ready`` stay low during
reset and in the first cycle after it.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Property
     - Checks
   * - ``*_stable_a``
     - Every valid holds, with stable data, until it is accepted
   * - ``beat_index_a``, ``zero_flag_a``
     - Beats come in order and ``zero_page`` matches the page bytes
   * - ``stream_4k_rules_a``, ``stream_1k_rules_a``
     - Match length 4 to 258, distance within the block, the last match at
       least 12 bytes and its end at least 5 bytes before the block end, at
       most two matches per beat
   * - ``sizes_together_a``
     - Both streams close a page in the same cycle
   * - ``grant_after_request_a``, ``grant_class_a``, ``request_class_a``
     - Grant order and class, classes 1 to 65
   * - ``packet_bound_a``, ``fill_bound_a``, ``end_not_lost_a``,
       ``end_inside_fill_a``, ``beat_within_fill_a``
     - Serializer packets and ring occupancy
   * - ``out_beat_shape_a``, ``beat_after_head_a``, ``head_entry_a``
     - Output beat counts and flags, header before beats, entry fields
       and the poison mask

The header and beat queues and the chunk-end queue are ``rga_fifo``
instances and carry its own checker.

Testbench
---------

``make test-enc`` builds ``tb_enc`` with Verilator and runs the phases
listed in ``dv/tests/cases/enc/enc_cases.txt``. ``dv/enc/enc_cases.py``
makes the pages from fixed seeds (text, random, zero, sparse, repeating,
mixed quarters, binary, pages with one long literal run, the shared corpus
pages) and tokenizes them with its own greedy LZ (``dv/enc/enc_model.py``).
It also writes a few streams that are all literals or only minimum-length
matches, pages that sit exactly on the mu_blk threshold and one step past
it, pages whose CRC bytes take them into one more stripe, and a pair where
that stripe makes class 65 and the page must go raw. The model's own LZ4
writer makes the expected blocks, and every one of them is decoded with
``lz4.block.decompress`` before the run.

The testbench drives every handshake with random stalls, answers slab
requests in both allocator styles with random delays, refuses some pages a
slab, and resets the unit in the middle of a phase while offering the next
page during reset. It also checks that no ready or valid of the unit is
high while reset is asserted. A second instance of ``rga_enc_select`` runs 400 random
size sets against the rule, with Deflate candidates and exact ties on both
thresholds. ``dv/enc/enc_check.py`` then checks every header (mode,
segments, class by the stripe-count formula, chunk lengths, subchannel and
stripe from the grant, poison mask), splits the beats into chunks, compares
each chunk with the expected block and decodes it with the lz4 library.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Result (seed 7)
     - Measured
     - Target
   * - Pages checked, chunks decoded bit-exact
     - 119, 310
     - all
   * - Withdrawn, raw with a poison mask
     - 4, 3
     - all
   * - Mode rule vectors
     - 400 with 0 mismatches
     - 0
   * - Cycles per page, LZ4-4K back to back
     - 512.0 in, 511.9 out
     - 512
   * - Cycles per page, LZ4-1K back to back
     - 512.0 in, 511.9 out
     - 512
   * - Cycles per page, raw back to back
     - 512.0 in, 512.0 out
     - 512
   * - Cycles per page, zero back to back
     - 512.0 in, 512.0 out
     - 512
   * - Cycles per page, mixed modes back to back
     - 512.0 in, 512.0 out
     - 512

``make test-enc-code`` runs ``dv/enc/tb_enc_code.sv``, which plays the
compressor's histogram RAM and its page slots, announces a page only once
the page two before it has been released, and resets the unit in the
middle of a run. ``dv/enc/code_cases.py`` makes 110 sets: the five sets of
every fourth corpus page and of six made-up pages (one byte repeated,
random, two symbols, literals only, minimum-length matches, a skewed
literal distribution) as tokenized by the encoder model, and 20 made-up
histograms (geometric, flat, one symbol, only the last distance code).
``dv/enc/code_check.py`` compares every length and body size with
``dv/enc/deflate_model.py``, which implements the rule above. For every
set that comes from tokens it then writes a raw Deflate block with the
unit's lengths and the model's header and decodes it with
``zlib.decompress(stream, -15)``. It also checks that the model's header
and body sizes add up to the length of the written stream.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Result (seed 7)
     - Measured
     - Target
   * - Sets checked against the model, two phases
     - 110 and 110
     - all
   * - Streams decoded by zlib
     - 90
     - all
   * - Cycles per set, back to back
     - 99.8 (499 per page)
     - 512 per page

The back-to-back LZ4 phases use pages made only of minimum-length matches,
which give the most sequences per beat, and pages with long literal runs.
The whole target runs in about a minute on two cores, most of it the
Verilator build.

Timing
------

The unit has not been through the layout flow. As a first estimate we
synthesized the four submodules alone with Yosys and ABC on the ASAP7 RVT
slow-corner libraries, let OpenROAD buffer and resize them without
placement, and timed them at 2.22 ns. The top level with its buffers was
not synthesized.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Module
     - Slack
     - Worst path
   * - ``rga_enc_pack``
     - 15 ps
     - Lane offsets and lengths into the lane vectors, dominated by select
       nets with 50 to 90 loads
   * - ``rga_enc_ring``
     - 6 ps
     - Read count through the 64-to-1 byte rotate to the output beat
   * - ``rga_enc_select``
     - 302 ps
     - One multiply step
   * - ``rga_enc_size``
     - 943 ps
     - Literal prefix counts to the literal count add
   * - ``rga_enc_code``
     - 311.7 ps
     - Level counts of the read stage (``make synth-unit-rga_enc_code``,
       25,281 cells)

``make synth-unit-rga_enc`` maps the whole unit to 52,183 cells with
596 ps of slack at 2220 ps (RAMs excluded, before placement). The worst
path is one multiply step of the mode rule. This figure does not include
``rga_enc_code``, which is not instantiated yet.

The two tight paths are set by fanout rather than logic depth, so they
depend on how placement buffers them. If they fail after placement, the
ring read count and the pack offsets can be duplicated per byte group, or
the shift amounts decoded one stage earlier. Two more paths need watching
at the top level: the scan enable, one flop that fans out to the buffer
read enables and every serializer register, and the slot-indexed choice
that decides whether a page starts in stage 3.
