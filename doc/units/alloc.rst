rga_alloc slab allocator
========================

``rga_alloc`` hands out slabs of 1 to 65 stripes for evictions and takes
them back after their readers have drained. A slab of the wanted class
comes from one of three places, in this order: a small free stack on chip
for that subchannel and class, fresh space at the subchannel's bump
pointer, or the class's free list in DRAM. Frees go through
``rga_alloc_epoch`` first, which holds each one until every reader that
could still see the old location has finished.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_alloc_pkg.sv``
     - Stack and list sizing, free-list node layout, states
   * - ``rga_alloc.sv``
     - Requests, subchannel choice, stacks, bump pointers, spill and refill,
       counters
   * - ``rga_alloc_node.sv``
     - Check bytes of node stripes and the refill check
   * - ``rga_alloc_epoch.sv``
     - Reader epochs and the deferred-free queue
   * - ``*_checker.sv``, ``rga_alloc_bind.sv``
     - Assertions

Requests
--------

A request (``slab_req_t``) is answered by a ``slab_grant_t`` on the grant
port, and the request handshake completes together with the grant. The
allocator serves one request at a time: four cycles from a stack or fresh
space, plus one for the stack RAM read. Four compressors need one slab per
128 cycles at most, so this leaves a wide margin.

We pick the subchannel with a rotating turn. Starting at the turn, the
first subchannel that has a cached slab of the class or enough fresh room
gets the request, and the turn moves past it. Consecutive evictions
therefore land in different subchannels, and a subchannel that has run out
is simply skipped, so writes and capacity both spread. Only when no
subchannel has a cached slab or room do we look at the DRAM lists: the
first subchannel in turn order with a listed slab of that class is refilled
and the request is tried again. If no list has one either, the grant
carries ``granted`` low and the eviction is withdrawn upstream. The
allocator never blocks a request on missing space.

Within a subchannel a cached slab wins over fresh space, so freed space is
reused before the bump pointer moves.

Free stacks and DRAM free lists
-------------------------------

Every (subchannel, class) pair has an eight-entry stack in one RAM,
addressed by subchannel, class (seven bits) and slot. The stack depths are
kept in flops. On the Large build the RAM is 8192 words of 32 bits.

A free list is a chain of nodes. A node is the first stripe of a listed
slab and names up to six more free slabs of its class.

.. list-table:: Node (data bytes of the stripe, little-endian)
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``next``
     - First stripe of the next node
   * - 32
     - ``next_valid``
     - The list goes on
   * - 224:33
     - ``slabs``
     - Six slab start stripes
   * - 227:225
     - ``count``
     - Slabs named, 6 when spilled
   * - 479:228
     - reserved
     - Zero
   * - 511:480
     - ``magic``
     - 0x53414C42
   * - 639:512
     - check bytes
     - RS(80,64) check bytes of bits 511:0 (devices 8 and 9)

When a released slab finds its stack full, we pop six slabs from the
stack, write them with the old list head into the released slab's first
stripe, and make that slab the new head. One stripe write moves seven slabs
to DRAM, and two stay cached. A refill reads the head node and pushes the
head slab and the six it names, seven in all, into the empty stack. A
refill starts in the background when a grant takes the last cached slab of
a pair whose list is not empty, and on demand when a request finds nothing
else. Spill writes and refill reads go through ``rga_chan``'s free-list
queue, so a refill read never passes the spill write of the same node. A
node whose magic word is wrong drops the rest of its list and sets
``alloc_csr_list_error``.

Node check
----------

A node stripe is an ordinary inline-ECC codeword, the same RS(80,64) code
as map-table stripes (field polynomial 0x11d, generator 2, first root 1,
message first). ``rga_alloc_node`` computes the check bytes from the node
register with one XOR tree per check bit, and the spill write sends them on
devices 8 and 9. On refill the same tree runs over the node that came back,
and the result is compared with the stored check bytes one cycle after the
response.

A node whose check bytes match goes straight on to relink the list head and
push its slabs. A node that differs takes one blind pass on the block's
shared RS decoder (``rga_integ_rsdec_share`` in the integrity unit), which
corrects up to eight symbols, so one failed x4 device is always fixed. The
node waits for its turn there with the other requesters, at most 160 cycles
on the Large build, and its result comes 14 cycles after the handshake. A corrected node is
used as corrected. Nothing is written back, so the stripe stays damaged in
DRAM until the node is spilled again.

If the decoder gives up, we read the same stripe once more and check it
again, because a transfer error will not repeat. When the second copy is
uncorrectable as well, the class's list in that subchannel ends at this
node: the list flag is cleared, no slab of the node is pushed, and
``alloc_csr_list_error`` rises. A request that was waiting for the refill
is tried again and is served from another subchannel, from fresh space, or
refused.

Every corrected node and every node that ends its list gives one
``alloc_csr_node`` event (``node_event_t``) with the subchannel, the
node's stripe and, when the correction lies within one device, that
device. A node whose check bytes pass but whose marker or count is wrong
also ends its list and is reported as uncorrectable. The top level counts
the event in ``ERR_INLINE_CORRECTED`` or ``ERR_INLINE_UNCORRECTABLE``,
where an uncorrectable one also raises the uncorrectable interrupt, and
writes an error-log entry of kind 4 or 5 with source ``JOB_FREELIST_READ``.

For example, when device 3 fails, every node read on that subchannel comes
back with eight bad bytes. Each one is corrected in about thirteen extra
cycles and the refill goes on. With devices 1, 5 and 8 failed, a node has
24 bad bytes, its two reads both fail, and the slabs in the rest of that
list are no longer handed out.

Deferred free
-------------

Readers call in when they resolve a slab location (``reader_alloc_enter``)
and get the current epoch back. They call out with that epoch when done.
There are 16 epochs, each with a count of its readers. A free
(``slab_free_t``) is queued with the current epoch as its tag and the epoch
moves on, so later readers count elsewhere. The oldest epoch that still has
readers is tracked one step per cycle, and a free is released once that
oldest epoch has moved past its tag.

For example, two reads resolve slab S in epoch 3. The eviction commit
repoints the page and frees S with tag 3, and the epoch becomes 4. A third
read resolves the new slab in epoch 4. S comes back only when both readers
of epoch 3 are gone, whatever the third read does.

The epoch does not move into one that still holds readers, or into the tag
of the oldest waiting free, since either would make tags ambiguous after
a full turn. A free that could not move the epoch keeps asking until it
can. The queue holds 32 frees. While it is full the eviction commit waits,
which happens only when readers stay in an old epoch for a long time.

Init and counters
-----------------

Reset and ``csr_alloc_init`` both empty the allocator. The stacks and list
flags are cleared, the bump pointers go back to ``csr_alloc_base``, the
deferred-free queue is dropped, ``alloc_csr_list_error`` is cleared, and all
space is fresh again. Requests and
frees wait while ``alloc_csr_busy`` is high. Reader counts are kept.

``alloc_csr_free_stripes`` counts, per subchannel, the stripes of the slab
area that are neither allocated nor waiting in the deferred-free queue,
including slabs in stacks and lists. The slab area runs from
``csr_alloc_base`` up to ``csr_alloc_limit`` and is empty when the limit is
at or below the base. The counters stay 0 after reset, although the
allocator empties itself then, and the first ``csr_alloc_init`` sets each
to the size of its area. After that, a raised limit adds the stripes that
the raise brings above the base, two cycles later (one to register the
area size, one to take the difference). ``alloc_csr_capacity_low`` is high
while some subchannel has fewer free stripes than ``csr_alloc_low_water``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Meaning
   * - ``enc_alloc_req_*``, ``alloc_enc_grant_*``
     - in, out
     - Slab request and grant or refusal (valid/ready)
   * - ``commit_alloc_free_*``
     - in
     - ``slab_free_t`` for the deferred free (valid/ready)
   * - ``reader_alloc_enter``, ``alloc_reader_epoch``
     - in, out
     - A reader registers and is told its epoch
   * - ``reader_alloc_leave``, ``reader_alloc_leave_epoch``
     - in
     - A reader of that epoch has finished
   * - ``alloc_chan_read_*``, ``chan_alloc_rsp_*``, ``alloc_chan_write_*``
     - out, in, out
     - Free-list stripes, one port set per subchannel
   * - ``csr_alloc_init``, ``csr_alloc_base``, ``csr_alloc_limit``,
       ``csr_alloc_low_water``
     - in
     - Init pulse, slab area, capacity warning level
   * - ``alloc_csr_busy``, ``alloc_csr_free_stripes``,
       ``alloc_csr_capacity_low``
     - out
     - Status and counters
   * - ``alloc_csr_node_valid``, ``alloc_csr_node``
     - out
     - A node was corrected or ended its list (one-cycle pulse)
   * - ``alloc_csr_list_error``
     - out
     - A list has ended at a bad node, held until reset or init

Tests
-----

``make test-alloc`` runs the allocator on the reduced configuration (two
subchannels, a slab area of 1200 stripes each, stacks of eight) against a
free-list memory in the testbench with random ready and response delays.
The testbench keeps its own owner for every stripe and fails on any stripe
granted twice, on a grant outside the slab area, and on a slab granted
while a reader that was active at its free is still active. A refusal is
checked against the testbench's own fresh room and settled frees. As in
the start-up sequence, every reset is followed by an init, and the free
counters are compared with the testbench's own count, which is 0 until
that init and counts only stripes above the base.

The testbench logs every node stripe the allocator writes, and
``dv/alloc/node_stripes.py`` checks the check bytes of each one against
reedsolo's ``RSCodec(16)``. To damage nodes, the testbench flips all eight
bytes of randomly chosen devices in the refill responses. Every node event
must name the damaged stripe, and a corrected one must name the failed
device. The node check shares a decoder with a second requester that sends
bursts of random codewords throughout (the longest wait for the grant was
15 cycles, against a bound of 16 with two requesters).

.. list-table:: Results (seed 5)
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Result
   * - Limits of 200 and 5 written after reset, before any init
     - both counters 0
   * - Init with limits 0, then raised to 50, 130 and 1300 (base 100)
     - counters 0, 0, 30 and 1200
   * - Class 3 fills both areas, then refused
     - 800 slabs, then ``granted`` low
   * - Limit of one subchannel raised by 30 stripes
     - 10 more slabs, counters match
   * - All freed and allocated again through the DRAM lists
     - 810 slabs, 114 node writes and 114 node reads
   * - Again with one random failed device on every node read
     - 810 slabs, 114 nodes corrected, each event naming its device
   * - Again with three failed devices on the first node read
     - node read twice, one uncorrectable event, list error, 404 slabs
   * - Check bytes of every node written, against reedsolo
     - 528 stripes, none wrong
   * - Class 65 on an area fragmented into class-3 slabs
     - refused
   * - Free with readers held, then readers leave
     - refused while they stay, granted after
   * - Random classes, frees and readers, reset in mid-traffic
     - no double allocation, counters match at the end

Limitations
-----------

* The slabs behind an uncorrectable node stay counted in
  ``alloc_csr_free_stripes`` until the next init, so the capacity warning
  comes late by that amount.
* The top level keeps one node event waiting for a free cycle of the
  error log. A second event that comes before the first is logged
  replaces it, although both are counted.
* The decoder numbers devices for the disaggregated layout, so a corrected
  node whose errors sit on device 0 and device 8 (or 1 and 9) together is
  reported as device 0 (or 1), although two devices failed.
* Node decoding is blind only. ``ERASED_DEVICE`` does not reach the
  allocator, so a node with a marked device and another bad symbol may be
  lost where a data codeword would be corrected.
* A free that moves to a full stack costs about ten cycles plus the node
  write, during which requests wait.
* Slabs of other classes are never split or merged, so a fragmented area
  refuses large classes until frees or an init.
