rga_enc page encoder
====================

``rga_enc`` sits between a compressor and the write side of ``rga_integ``.
It takes the two token streams of a page from ``rga_lzc``, measures the
exact LZ4 block sizes while the page arrives, and reads the compressor's
Deflate histograms to build the page's Deflate codes, headers and stream
sizes. It then picks the page mode, asks ``rga_alloc`` for a slab and
writes the chosen chunks out as LZ4 blocks, raw Deflate streams or raw
bytes. The page goes through three stages of at most 512 cycles each
(receive, select, serialize) over four buffer slots, so a new page can
enter every 512 cycles in every mode. The fourth slot lets a page wait
between select and serialize while its Deflate codes are finished.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_enc_pkg.sv``
     - Sizing, the page-end sideband, sequence records, stage 2 result,
       line-poison mask, Deflate store addresses and items
   * - ``rga_enc.sv``
     - Slots, receive stage, select stage hookup
   * - ``rga_enc_serial.sv``
     - Serialize stage: buffers, scan control, LZ4 and Deflate paths,
       output merge and queues
   * - ``rga_enc_size.sv``
     - One per stream: block sizes and sequence records
   * - ``rga_enc_select.sv``
     - Mode rule, slab request, withdraw
   * - ``rga_enc_pack.sv``
     - Serializer lanes: one beat of tokens into one byte packet
   * - ``rga_enc_ring.sv``
     - Output ring: packets into 16-byte chunk beats
   * - ``rga_enc_huff.sv``
     - Deflate side of stage 1 and 2: code construction, header sizes,
       stored codes and headers, the per-page size queue
   * - ``rga_enc_code.sv``
     - Deflate code lengths and coded body size of one histogram set
   * - ``rga_enc_head.sv``
     - Header size of one set and its stream size
   * - ``rga_enc_hwrite.sv``
     - Canonical codes and dynamic header of one set, into the stores
   * - ``rga_enc_hpack.sv``
     - Header symbols and bit packer of the writer's forward pass
   * - ``rga_enc_dflow.sv``
     - Deflate chunk order of the serializer, table loads
   * - ``rga_enc_dcode.sv``
     - Lane tables and the Deflate symbol coder
   * - ``rga_enc_dpack.sv``
     - Deflate bit packer and chunk output
   * - ``rga_enc_checker.sv``, ``rga_enc_serial_checker.sv``,
       ``rga_enc_ring_checker.sv``, ``rga_enc_code_checker.sv``,
       ``rga_enc_head_checker.sv``, ``rga_enc_huff_checker.sv``,
       ``rga_enc_hwrite_checker.sv``, ``rga_enc_deflate_checker.sv``,
       ``rga_enc_dflow_checker.sv``, ``rga_enc_dpack_checker.sv``,
       ``rga_enc_bind.sv``, ``rga_enc_code_bind.sv``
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
   * - ``lzc_enc_hist_done_valid``, ``lzc_enc_hist_done``
     - in
     - A closed histogram set of the compressor (``hist_done_t``)
   * - ``enc_lzc_hist_read``, ``enc_lzc_hist_addr``
     - out
     - Histogram read, one word of four counts (``hist_addr_t``)
   * - ``lzc_enc_hist_counts``
     - in
     - Read data, one cycle after the read
   * - ``enc_lzc_hist_release``
     - out
     - Pulse when the oldest held page slot has been read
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
buffers, addressed by slot and beat. The histogram sets of the page
arrive separately on the histogram port and are handled by
``rga_enc_huff`` (see Deflate codes below). The slot is closed when beat 511 and
the job are both in, and the next page starts in the next slot in the
following cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Buffer
     - Size
     - Contents
   * - ``page_ram``
     - 2048 x 64
     - Page bytes, four pages
   * - ``lanes_4k_ram``, ``lanes_1k_ram``
     - 2048 x 184
     - The eight ``lz_lane_t`` of each beat, per stream
   * - ``records_4k_ram``, ``records_1k_ram``
     - 2 x 2048 x 21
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
mode rule of the Mode selection chapter in eight registered steps: the sum
of the 1K sizes and the products, the granularity, four 13 x 8 products
of L with the bytes of phi x mu_huff, their sum, the Deflate branch, the
expanded length with CRC bytes, the stripe-count formula and the raw
decision. All products are exact, and the class comes from the package's
``data_stripes`` and ``ecc_stripes``.

While ``DEFLATE_ENABLE`` is set, a page enters stage 2 only once its
Deflate sizes have left the size queue of ``rga_enc_huff``. While it is
clear, the page goes ahead without them, and its queue entry is dropped
when it arrives, so the LZ4 path never waits for code construction.

* A zero page skips the rule and asks for no slab.
* A frame with a nonzero line-poison mask skips the rule too. It is stored
  raw with n = 1 (``seg_log2`` 0), class 65 and ``poison`` set in the
  entry, and the mask goes to ``rga_integ`` with the header. This holds
  even when the page bytes are all zero.
* Every other page asks for a slab of its class. A grant with ``granted``
  low turns into a withdraw carrying the page's job, and the slot is freed
  without any output.

The Deflate sizes reach the rule through ``deflate_select_sizes``, and
for a Deflate mode the entry's chunk lengths are the stream sizes.

Serialize
---------

Stage 3 reads the slot back at one beat per cycle and pushes the header
into a four-entry queue as it starts the page. LZ4 and raw pages go
through ``rga_enc_pack`` and ``rga_enc_ring`` as below, and Deflate pages
through the Deflate serializer of the next section. A small order queue
remembers which path each started page took, and the output takes beats
only from the path of the oldest page until its ``page_last``. A page that follows in the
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

Deflate codes
-------------

Every page gets a Deflate candidate at both granularities, whatever the
register settings, so the sizes are there when the rule needs them. The
compressor counts five histogram sets per page (the 4 KB stream as set 0
and each 1 KB chunk as set 1 + c), and ``rga_enc_huff`` runs each set
through three units in a row:

#. ``rga_enc_code`` reads the set and gives its code lengths, four per
   cycle in symbol order, and the bits of its body.
#. ``rga_enc_head`` follows the lengths as they pass and counts the
   header bits. Adding the body bits and rounding up gives the stream
   size in bytes.
#. ``rga_enc_hwrite`` writes the set's canonical codes into the code store
   and its whole dynamic header into the header store, where the
   serializer picks them up.

Sizes are collected per compressor page slot and enter a four-entry queue
once all five sets of a page are in. Pages complete in page order, so the
queue pairs with the pages of stage 2. The stores hold four pages, and a
page's store slot alternates between two per compressor page slot, so the
sets of page k + 4 overwrite those of page k only after page k has left
stage 3 (its buffer slot must be free before page k + 4 can enter).

Code construction
~~~~~~~~~~~~~~~~~

``rga_enc_code`` turns one histogram set of ``rga_lzc`` (the 4 KB stream of
a page, or one 1 KB chunk) into the code lengths of its literal/length and
distance alphabets, and adds up how many bits the symbols of the set take
with those codes. With each word of lengths it also gives the end of each
alphabet (one past its last nonzero length), which sets HLIT and HDIST.

The codes are not Huffman codes. A sort of 286 symbols does not fit the
budget, so we give every symbol its Shannon length and then shorten some
of them until the code is complete. The result is never longer than 15
bits and is within one bit per symbol of the entropy.

The length rule
~~~~~~~~~~~~~~~

For one alphabet with counts f (end-of-block counts once, on top of the
histogram) and T the sum of the counts:

#. If fewer than two symbols have a nonzero count, the used symbol gets
   length 1 and every other symbol 0, and with no used symbol every
   length is 0. The header then sends the lone code or a single zero
   distance length, as the Storage format chapter states, and zlib
   accepts both for distances. The literal/length alphabet always has
   end-of-block and at least one literal. The code-length code is the
   exception: there the used symbol (or symbol 0) and the lowest other
   symbol both get length 1, because zlib refuses an incomplete
   code-length code.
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
plain. Runs are taken over lit[0:HLIT] followed by dist[0:HDIST], so a
run may go on from the last literal/length code into the distance codes.
HLIT and HDIST cover up to the last nonzero length, at least 257 and 1,
and HCLEN covers up to the last nonzero code-length length in the RFC
1951 order, at least 4.

Pipeline
~~~~~~~~

A set queue (ten entries, two pages of sets) takes the
``lzc_enc_hist_done`` pulses. The unit has three stages:

#. **Read.** The ceilings of T / 2^s for s = 1 to 15 are computed once per
   set. Then the 79 words are read, one per cycle, and each of the four
   counts is compared with the ceilings, so its Shannon length is a count
   of the comparisons it fails. Counts and lengths go into one bank of a
   158-word buffer RAM, and per-level symbol counts and the first and
   last used symbol of each alphabet are kept in flops. The page's
   histogram slot is released when its 4 KB set has been read, which is
   the last set of a page that the compressor announces.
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

Header size
~~~~~~~~~~~

``rga_enc_head`` follows the runs of equal lengths in the length words as
they leave ``rga_enc_code``. Lanes outside lit[0:HLIT] and dist[0:HDIST]
are skipped, and a lane whose length differs from the run before it
closes that run. A word can close up to four runs, and the last word also
closes the final one. Each closed run of value v and length r adds its
code-length symbols to a 19-entry tally in closed form: for a zero run,
up to three 18s, then a 17 or up to two plain zeros; for a nonzero run,
one plain v, floor((r - 1) / 6) 16s (a multiply by 683 and a shift of 12,
exact for every r here), one more 16 for a rest of 3 to 5, or up to two
more plain v.

After the last word a step sequence of about 18 cycles builds the
code-length code from the tally by the length rule above (7 levels), then
adds 17 + 3 HCLEN + the sum of count x (length + extra bits) over the 19
symbols. The result is joined with the body bits of the same set, and the
stream size is (header bits + body bits + 7) / 8, saturated at 8191.

Header and code writer
~~~~~~~~~~~~~~~~~~~~~~

``rga_enc_hwrite`` copies each set's lengths into a three-bank buffer as
they arrive and counts the symbols of each length per alphabet. Two passes
then read the buffer back, four lengths per cycle:

#. **Backward.** From word 78 down to 0, each active position gets the
   number of positions from it to the end of its run. The counts go into
   a two-bank run RAM. Meanwhile the first canonical code of each length
   is computed from the length counts, one length per cycle.
#. **Forward.** Each position now knows its run's length r (at the first
   position of the run) and its offset o in it, so it emits at most one
   code-length symbol. For a zero run that is an 18 at o = 0, 138 and 276
   while at least 11 positions are left, then a 17 or plain zeros at the
   rest. For a nonzero run it is a plain value at o = 0, a 16 at o = 1,
   7, 13 and so on, and plain values at a short tail. The symbols take
   the code-length code built by ``rga_enc_head``, and with the header
   prefix (BFINAL, BTYPE, HLIT, HDIST, HCLEN and the code-length lengths)
   they are packed into 128-bit words by ``rga_enc_hpack``. In the same pass every symbol gets
   its canonical code (the length's first code plus the symbols of that
   length before it), bit-reversed for LSB-first output, and each word of
   four codes is written to the code store.

Whole header words go to header-store addresses 1 and up, and the partial
last word goes to address 0, so the serializer reads the partial word
first. The header length is kept per stored set and is checked against
the size from ``rga_enc_head``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Store
     - Size
     - Contents
   * - ``code_store``
     - 4096 x 76
     - Codes of four symbols per word, addressed by store slot, set and word
   * - ``head_store``
     - 2048 x 128
     - Header words, addressed by store slot, set and word
   * - ``back_ram``, ``fore_ram``
     - 512 x 16 each
     - Length buffer of three sets, one copy per pass
   * - ``rem_ram``
     - 256 x 36
     - Run counts of two sets

Deflate serializer
------------------

A Deflate chunk is its stored header followed by the coded symbols of its
tokens and the end-of-block code, padded to a byte. Three units make it.

``rga_enc_dflow`` walks the buffer slots in page order after stage 2. For
every chunk of a Deflate page it loads the chunk's stored codes into the
idle bank of the coder's tables, once the set's header writing has
finished, and queues the chunk's header for the packer. Two banks let the
next chunk load while the current one is coded, and a chunk's first beat
is issued only once its bank holds its codes.

``rga_enc_dcode`` codes one beat per cycle in four stages. Each lane looks
up its literal byte or its match's length code in its own copy of the
literal/length table (a 256 x 76 RAM per lane holding both banks), and the
distance code comes from a 30-entry table in flops. The length and
distance codes and their extra bits are computed from the match length
and distance with a leading-one search, not a table. Lane bits are joined
in pairs and then into one item of at most 150 bits, and the last beat of
a chunk appends the end-of-block code.

``rga_enc_dpack`` turns items into chunk beats. For each chunk it reads the
header's partial word first and seeds a 512-bit packer with it, then reads
the header's whole words, which go out directly. The packer appends up to
two items per cycle and emits one 16-byte word per cycle. At the chunk's
last item it pads to a byte and emits the rest, with ``chunk_last`` on
the last word. The scan issues a Deflate beat only against a credit for
one of the 16 places in the item queue. A chunk end costs the packer up to
five cycles without an item, and taking two items per cycle wins them
back, so the scan is not held up.

Throughput and latency
----------------------

With no backpressure a page enters every 512 cycles in every mode. Its
last byte leaves about 535 cycles after its last beat came in for LZ4 and
raw pages, and about 1000 to 1140 cycles for Deflate pages, because a
Deflate page waits for its codes: the 4 KB set is announced about 160
cycles after the page's last beat, its lengths leave ``rga_enc_code``
about 190 cycles later, and the writer and the first table load take
about 250 more. The fourth buffer slot covers that wait. Stage 2 itself
takes about 10 cycles plus the allocator's answer.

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
   * - ``join_same_set_a``, ``header_bits_a``, ``same_set_a``
     - Header and body sizes of one set meet, and the written header has
       the length the size stage counted
   * - ``steps_free_a``, ``bank_free_a`` (writer), ``rem_handover_a``
     - A set's counts, buffer bank and run RAM bank are free when it
       reaches them
   * - ``queue_room_a`` (sizes), ``copy_room_a``, ``cl_room_a``,
       ``head_room_a``, ``body_room_a``
     - The size, copy and code-length queues never overflow
   * - ``issue_credit_a``, ``chunk_table_a``, ``item_room_a``,
       ``credit_bound_a``
     - A Deflate beat is issued only against a credit, and a chunk starts
       only once its table is loaded
   * - ``bank_free_a`` (flow), ``counter_order_a``
     - A table bank is loaded only after the chunk that used it is coded
   * - ``order_room_a``, ``seed_room_a``, ``hword_room_a``, ``body_bound_a``
     - Output order queue and packer queues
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

The testbench also plays the compressor's histogram RAM. It counts the
five sets of every page from the model's tokens, announces each set a copy
time after the last beat it covers (the 4 KB set after chunk 3, as
``rga_lzc`` does), answers reads from the page's slot and holds the first
beat of a page until the page two before it has been released.

The testbench drives every handshake with random stalls, answers slab
requests in both allocator styles with random delays, refuses some pages a
slab, and resets the unit in the middle of a phase while offering the next
page during reset. It also checks that no ready or valid of the unit is
high while reset is asserted. A second instance of ``rga_enc_select`` runs 400 random
size sets against the rule, with Deflate candidates and exact ties on both
thresholds. ``dv/enc/enc_check.py`` then checks every header (mode,
segments, class by the stripe-count formula, chunk lengths, subchannel and
stripe from the grant, poison mask), splits the beats into chunks, compares
each chunk with the expected block or stream, and decodes LZ4 chunks with
the lz4 library and Deflate chunks with ``zlib.decompress(chunk, -15)``.
The expected Deflate streams and sizes come from ``dv/enc/deflate_model.py``
writing the model's tokens, and the expected mode from the rule applied to
the model's LZ4 and Deflate sizes. The Deflate phases use ``PHI`` 0xff, so
Deflate is kept whenever it is smaller, and cover both granularities, all
segment counts, a page of one byte value (one distance code), all-literal
pages (no distance code), withdraws, poison, a reset and back-to-back
runs.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Result (seed 7)
     - Measured
     - Target
   * - Pages checked, chunks decoded bit-exact
     - 189, 497
     - all
   * - Deflate chunks inflated by zlib to their page bytes
     - 175 (27 Deflate-4K and 37 Deflate-1K pages)
     - all
   * - Deflate stream sizes at selection equal to the model's
     - 194 pages
     - all
   * - Withdrawn, raw with a poison mask
     - 5, 4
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
   * - Cycles per page, Deflate-4K back to back
     - 512.0 in, 512.0 out
     - 512
   * - Cycles per page, Deflate-1K back to back
     - 512.0 in, 512.0 out
     - 512
   * - Cycles per page, mixed with Deflate back to back
     - 512.0 in, 511.9 out
     - 512

``make test-enc-code`` runs ``dv/enc/tb_enc_code.sv``, which plays the
compressor's histogram RAM and its page slots, announces a page only once
the page two before it has been released, and resets the unit in the
middle of a run. It runs ``rga_enc_head`` and ``rga_enc_hwrite`` behind
``rga_enc_code`` and logs every stream size, header word and code word. ``dv/enc/code_cases.py`` makes 110 sets: the five sets of
every fourth corpus page and of six made-up pages (one byte repeated,
random, two symbols, literals only, minimum-length matches, a skewed
literal distribution) as tokenized by the encoder model, and 20 made-up
histograms (geometric, flat, one symbol, only the last distance code).
``dv/enc/code_check.py`` compares every length and body size with
``dv/enc/deflate_model.py``, which implements the rule above, and every
stream size, stored header (bit for bit) and stored code with the model's
header writer and canonical codes. For every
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
   * - Stream sizes, headers and code tables equal to the model's
     - 220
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

``make synth-unit-rga_enc`` maps the whole unit, Deflate writer included,
to 184,698 cells (203,765 after OpenROAD's buffering) at 2220 ps (RAMs
excluded, before placement). The last run gives 259.5 ps of slack, on the
code builder's path from ``copy_entries_r2`` to ``read_stats_q`` of
``rga_enc_code``. The 13 x 16 multiply of step 2 of the mode rule, which
had set the worst path at 60.7 ps, is now four 13 x 8 products summed in
the next step, and the writer's counts per code length compare the four
lanes of a word at every length at once instead of adding them in turn.
About 23,000 of the cells are flops. The Deflate units synthesized alone,
each below the layout flow's module size of about 50,000 cells:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Module (``make synth-unit TOP=... LIST=rtl/enc/enc.f``)
     - Cells
     - Slack
     - Worst path
   * - ``rga_enc_hwrite``
     - 38,734
     - 9 ps
     - Input lengths to the copy queue, which inside ``rga_enc`` starts
       at a register of ``rga_enc_code``
   * - ``rga_enc_dpack``
     - 32,290
     - 804 ps
     - Item queue pointer to the credit flag
   * - ``rga_enc_dcode``
     - 31,100
     - 941 ps
     - Lane input to the distance code
   * - ``rga_enc_head``
     - 21,072
     - 330 ps
     - Input lengths to the closed runs

The two tight paths are set by fanout rather than logic depth, so they
depend on how placement buffers them. If they fail after placement, the
ring read count and the pack offsets can be duplicated per byte group, or
the shift amounts decoded one stage earlier. Two more paths need watching
at the top level: the scan enable, one flop that fans out to the buffer
read enables and every serializer register, and the slot-indexed choice
that decides whether a page starts in stage 3.
