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
codeword overlaps the first pass of the next.

#. Every codeword of the failing segment is first decoded blind, which
   corrects up to 8 symbol errors.
#. A codeword that fails blind is decoded again with the named device's
   symbols as erasures. These are its 8 data symbols on that device and,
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

We decode blind first because a device named by one codeword can be wrong.
A transient error that a blind pass fixes on one device would otherwise
push every other codeword of the job into erasure decoding on the wrong
device, where 8 erasures and 8 real errors exceed the code.

Every corrected codeword adds to ``ERR_CORRECTED`` and makes a log entry
naming the implicated device (15 when the corrections spread over more
than one).

Retry and poison
----------------

If the segment still fails, its data and ECC stripes are read once more
(``JOB_RETRY``) and decoded again the same way. If that fails too, the
segment is uncorrectable.

* A host read gets SLVERR with zero data.
* A fill marks the lines of the chunk that are not already full as
  poisoned in the frame.
* A poison request (``PAGE_OP_POISON``) carrying the subchannel and start
  stripe of the slab goes to the hazard table. It changes the entry only
  if the entry still names that slab, and is otherwise only logged. On a
  compressed page it sets ``poison``. On a raw page it starts a fill and
  an eviction instead, which store the page raw with n = 1 and a
  line-poison mask of the lines that stay uncorrectable.
* ``ERR_UNCORRECTABLE`` counts the segment, the log records it and the
  ``UNCORRECTABLE`` event is raised.

A decoder format error after every CRC passed is handled the same way
(SLVERR, poison request, ``ERR_FORMAT``, log, event).

Line-poison mask
^^^^^^^^^^^^^^^^

A raw page with a mask reads the mask and its CRC with every line. A
failing mask CRC is handled like a failing segment, with one ECC fetch for
codeword 64, correction and retry. If the mask stays uncorrectable, every
line of the page counts as poisoned.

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

Detection and the ECC fetch are built. The read side of ``rga_integ``
raises one request per failing segment, with the segment's stored byte
range and the job's slab, and the memory side turns it into a
``JOB_ECC_FETCH`` for the ECC stripes of the segment's codewords. The
returned stripes wait per subchannel with their job's ticket and are then
released unused. ``ERR_ECC_FETCH`` counts the fetches, and the CRC
failure's log entry is the only one made.

The correction passes and the CRC recheck are built as their own block
(``rga_integ_fix``, described in the integrity unit's chapter) and tested
on their own against ``reedsolo`` and ``crc32c``. Given a failing segment's
codewords it runs the blind pass, the erasure passes in the order given
under Correction, and the CRC recheck, and returns either the corrected
codewords or an uncorrected result. It differs from the steps above in one
point. When the named device does not give a codeword set that passes the
CRC, the two check-byte devices are tried after it, so a wrongly named
``ERASED_DEVICE`` still ends in a correction.

These parts are not built yet:

* the error-path buffer that gathers a failing segment's data stripes and
  ECC stripes into codewords for ``rga_integ_fix``, and the data stripes of
  a segment's first and last codewords that lie outside the job, which the
  fetch does not read yet
* the connection of ``rga_integ_fix`` to the subchannels (arbitration for
  the shared decoder, reserved buffers), the verdict with ``correcting``
  set and the resend with ``restart``, so a failing segment still ends its
  job with error lines (SLVERR on a host read, error lines on a fill)
* the retry, the poison request, ``ERR_CORRECTED``,
  ``ERR_UNCORRECTABLE``, ``ERR_RETRY`` and their log entries
* the line-poison mask check and the inline-ECC decode of map-table and
  free-list stripes
