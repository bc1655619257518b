LZ4 decoder cycle model
=======================

The LZ4 decoder produces 32 bytes per cycle but retires only four
sequences per cycle, so a stream of short matches decodes slower than its
length suggests. We pin this down with a cycle model that both sides
share. The decoder promises to keep up with the model, and the
compressor shapes every stored LZ4 stream so that the model stays within
the latency budget. The figures are the ``LZD_*`` and
``SHAPE_SLACK_CYCLES`` constants of ``rga_pkg``.

The model
---------

The sequences of a chunk are numbered in order. Sequence i outputs
n_i = LL_i + ML_i bytes, where LL_i is its literal length and ML_i its match
length. The final sequence has ML = 0.

The model decoder emits the chunk's bytes in order, in cycles. In each
cycle it emits at most 32 bytes (``LZD_BYTES_PER_CYCLE``), and the bytes of
one cycle belong to at most four sequences
(``LZD_SEQUENCES_PER_CYCLE``). It is greedy, so each cycle takes as many
of the following bytes as those two limits allow.

C(p) is the 1-based number of the cycle that emits byte p, counting byte
positions from 0.

For example, take six sequences of 40, 4, 4, 4, 4 and 30 bytes. Cycle 1
emits bytes 0 to 31, all of sequence 0. Cycle 2 emits the last 8 bytes of
sequence 0 and sequences 1, 2 and 3, 20 bytes in all, and stops there
because it has used four sequences. Cycle 3 emits sequence 4 and 28 bytes
of sequence 5, and cycle 4 the last 2 bytes.

.. code-block:: python

   def cycle_of_each_byte(sizes):
       cycles, seq, offset, cycle = [], 0, 0, 0
       while seq < len(sizes):
           cycle += 1
           room, used = 32, 0
           while room and used < 4 and seq < len(sizes):
               take = min(room, sizes[seq] - offset)
               cycles += [cycle] * take
               room, offset, used = room - take, offset + take, used + 1
               if offset == sizes[seq]:
                   seq, offset = seq + 1, 0
       return cycles

Decoder contract
----------------

``rga_lzd`` must emit byte p of a chunk no later than C(p) + 10 cycles
(``LZD_PIPELINE_CYCLES``) after its first input beat, as long as its input
is not starved. Input arrives at up to 64 bytes per cycle.

Shaping rule
------------

The output stage of ``rga_lzc`` applies the rule to each LZ4 stream: the
4 KiB stream as a whole, and each 1 KiB block of the 1 KiB stream from its
own start. For every sequence k that ends with a match,

  C(E_k - 1) <= ceil(E_k / 32) + 4

where E_k is the number of bytes emitted through sequence k and 4 is
``SHAPE_SLACK_CYCLES``. When emitting a match would break the rule, the
compressor emits that match's bytes as literals instead. They join the
literal run of the next sequence.

Because C(p) depends only on the sequences up to byte p, the compressor
can decide each match as it goes. With the rule in place, every 64-byte
line j of a chunk is out of the decoder within 2(j+1) + 16 cycles of the
decoder's first input beat, which is the LZ4 output time of the Budgets
chapter.

Worked example
--------------

A page of short repeats can produce a run of 4-byte matches with no
literals between them (LL = 0, ML = 4). The model retires four of them per
cycle, so 16 bytes per cycle, against the 32 that the bound assumes. The
slack of 4 cycles lasts for 36 matches.

.. list-table::
   :header-rows: 1

   * - Match
     - Sequence as emitted (LL, ML)
     - E_k
     - C(E_k - 1)
     - Bound
     - Decision
   * - 1
     - 0, 4
     - 4
     - 1
     - 5
     - match
   * - 2
     - 0, 4
     - 8
     - 1
     - 5
     - match
   * - 35
     - 0, 4
     - 140
     - 9
     - 9
     - match
   * - 36
     - 0, 4
     - 144
     - 9
     - 9
     - match
   * - 37
     - 0, 4
     - 148
     - 10
     - 9
     - literals
   * - 38
     - 4, 4
     - 152
     - 10
     - 9
     - literals
   * - 39
     - 8, 4
     - 156
     - 10
     - 9
     - literals
   * - 40
     - 12, 4
     - 160
     - 10
     - 9
     - literals
   * - 41
     - 16, 4
     - 164
     - 10
     - 10
     - match
   * - 42
     - 0, 4
     - 168
     - 10
     - 10
     - match
   * - 44
     - 0, 4
     - 176
     - 10
     - 10
     - match
   * - 45
     - 0, 4
     - 180
     - 11
     - 10
     - literals

Matches 37 to 40 become 16 literal bytes, which lets the model catch up,
because a run of literals moves at the full 32 bytes per cycle. Match 41
then carries those literals in its own sequence and passes, and so do the
three after it. The shaped
stream is 5 bytes longer, because four 3-byte sequences give way to 16
literal bytes and one extra literal-length byte.

Checking it
-----------

The compressor's tests and the decoder's tests each check their side
against their own Python implementation of this model, written from this
chapter. The compressor's tests check the rule on every stored stream.
The decoder's tests check the contract on shaped streams and report the
measured margin.
