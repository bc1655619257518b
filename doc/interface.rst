Interface
=========

Riga-IMC is delivered as one module, ``rga_top``, with one clock and one
reset. The host sees flat memory of 64-byte lines on an AXI4 slave port,
software programs the block through APB4 registers, and each DDR5
subchannel hangs off its own stripe port. Everything in this chapter can
be observed by a testbench, so the reference model and the top-level tests
can be built from it alone.

The module takes one parameter, ``CFG`` of type ``rga_pkg::rga_cfg_t``.
Its default is chosen by the build's file list (Large unless
``RGA_BUILD_SMALL`` is defined). Testbenches may also use the reduced
configuration ``CFG_REDUCED``, which is never shipped.

.. list-table:: Build parameters seen at the ports
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Reduced
   * - Subchannels (stripe ports), N_SUB
     - 8
     - 4
     - 2
   * - Host address width A
     - 40
     - 38
     - 24
   * - Host pages (4 KiB)
     - 2^28 (1 TiB)
     - 2^26 (256 GiB)
     - 2^12 (16 MiB)
   * - Page-buffer frames
     - 256
     - 64
     - 16
   * - Map-cache entries
     - 65536
     - 16384
     - 1024
   * - Compressors
     - 4
     - 2
     - 1
   * - LZ4 decoders
     - 8
     - 4
     - 2
   * - Deflate decoders (lanes each)
     - 4 (1)
     - 2 (2)
     - 1 (1)

Ports
-----

Directions are seen from ``rga_top``.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock, 450 MHz. APB4 and every stripe port use it too.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Deassertion must already be
       synchronous to ``clk``.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high (see Interrupt below).

.. list-table:: AXI4 slave (host port)
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axi_awid``
     - in
     - 10
     - Write ID
   * - ``s_axi_awaddr``
     - in
     - A
     - Byte address (40 Large, 38 Small)
   * - ``s_axi_awlen``
     - in
     - 8
     - Must be 0
   * - ``s_axi_awsize``
     - in
     - 3
     - Must be 6 (64 bytes)
   * - ``s_axi_awburst``
     - in
     - 2
     - FIXED, INCR or WRAP (2'b11 is reserved)
   * - ``s_axi_awlock``
     - in
     - 1
     - Exclusive flag, treated as a normal access
   * - ``s_axi_awcache``
     - in
     - 4
     - Ignored
   * - ``s_axi_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axi_awqos``
     - in
     - 4
     - Ignored
   * - ``s_axi_awvalid``
     - in
     - 1
     - Write address valid
   * - ``s_axi_awready``
     - out
     - 1
     - Write address ready
   * - ``s_axi_wdata``
     - in
     - 512
     - Write data, byte k on bits 8k+7..8k
   * - ``s_axi_wstrb``
     - in
     - 64
     - Byte strobes
   * - ``s_axi_wlast``
     - in
     - 1
     - Last beat of the write
   * - ``s_axi_wvalid``
     - in
     - 1
     - Write data valid
   * - ``s_axi_wready``
     - out
     - 1
     - Write data ready
   * - ``s_axi_bid``
     - out
     - 10
     - Response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - Write response
   * - ``s_axi_bvalid``
     - out
     - 1
     - Write response valid
   * - ``s_axi_bready``
     - in
     - 1
     - Write response ready
   * - ``s_axi_arid``
     - in
     - 10
     - Read ID
   * - ``s_axi_araddr``
     - in
     - A
     - Byte address
   * - ``s_axi_arlen``
     - in
     - 8
     - Must be 0
   * - ``s_axi_arsize``
     - in
     - 3
     - Must be 6
   * - ``s_axi_arburst``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``s_axi_arlock``
     - in
     - 1
     - Treated as a normal access
   * - ``s_axi_arcache``
     - in
     - 4
     - Ignored
   * - ``s_axi_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axi_arqos``
     - in
     - 4
     - Ignored
   * - ``s_axi_arvalid``
     - in
     - 1
     - Read address valid
   * - ``s_axi_arready``
     - out
     - 1
     - Read address ready
   * - ``s_axi_rid``
     - out
     - 10
     - Read ID
   * - ``s_axi_rdata``
     - out
     - 512
     - Read data
   * - ``s_axi_rresp``
     - out
     - 2
     - Read response
   * - ``s_axi_rlast``
     - out
     - 1
     - Last beat (set on every beat of a legal read)
   * - ``s_axi_rvalid``
     - out
     - 1
     - Read data valid
   * - ``s_axi_rready``
     - in
     - 1
     - Read data ready

.. list-table:: APB4 register port
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``apb_psel``
     - in
     - 1
     - Select
   * - ``apb_penable``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite``
     - in
     - 1
     - Write when high
   * - ``apb_paddr``
     - in
     - 12
     - Byte address
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Write strobes
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_pready``
     - out
     - 1
     - Access complete
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pslverr``
     - out
     - 1
     - Access refused

The stripe ports are unpacked arrays with one element per subchannel,
``[CFG.subchannels]``, so 8 in Large and 4 in Small.

.. list-table:: Stripe port, per subchannel s
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``stripe_cmd_valid[s]``
     - out
     - 1
     - Command valid
   * - ``stripe_cmd_ready[s]``
     - in
     - 1
     - Command ready
   * - ``stripe_cmd[s]``
     - out
     - 41
     - ``rga_pkg::stripe_cmd_t``: ``op`` [40] (0 read, 1 write), ``tag``
       [39:32], ``addr`` [31:0] (stripe index within the subchannel)
   * - ``stripe_cmd_wdata[s]``
     - out
     - 640
     - Stripe data, meaningful with a write
   * - ``stripe_rsp_valid[s]``
     - in
     - 1
     - Read response valid (no ready)
   * - ``stripe_rsp[s]``
     - in
     - 648
     - ``rga_pkg::stripe_rsp_t``: ``tag`` [647:640], ``data`` [639:0]

Host port
---------

The host port carries single-beat accesses of one 64-byte line. Address
bits [A-1:12] name the page and bits [11:6] the line within it. A legal
request has AxLEN 0, AxSIZE 6, a burst type other than 2'b11 and an
address whose low six bits are zero. A write's strobes may take any
value. Bytes whose strobe is clear keep their old value, and a write with
no strobe set is legal and changes nothing.

A request addresses the configured capacity when its page is below
``HOST_PAGES``. Until the first init command has completed, the configured
capacity is taken as zero.

.. list-table:: Host responses
   :header-rows: 1
   :widths: 45 15 40

   * - Request
     - Response
     - Effect
   * - Legal request within the configured capacity
     - OKAY
     - Read returns the line (see Order on one page). Write merges its
       strobed bytes.
   * - Exclusive request (AxLOCK set), otherwise legal
     - OKAY
     - Performed as a normal access. EXOKAY is never returned.
   * - AxLEN not 0, AxSIZE not 6, low address bits not zero, or burst
       2'b11
     - SLVERR
     - None. A write consumes its W beats up to the one with WLAST. A read
       returns AxLEN+1 beats of zero data, RLAST on the last.
   * - Legal in form, page at or above the configured capacity
     - DECERR
     - None. Reads return zero data.
   * - Read of a poisoned line or of a line that cannot be corrected
     - SLVERR
     - Zero data (see Poison).

A request that is both malformed and beyond capacity gets SLVERR.

Outstanding requests and READY
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The block holds up to 256 reads and 128 writes outstanding. A read is
outstanding from its AR handshake to the handshake of its last R beat. A
write is outstanding from its first handshake on AW or W to its B
handshake. ``s_axi_arready`` is low while 256 reads are outstanding. While
128 writes are outstanding, ``s_axi_awready`` is low unless the AW belongs
to a write whose W is already in, and ``s_axi_wready`` is low unless the W
belongs to a write whose AW is already in. The READY signals may also be low for other reasons
(reset, initialization, a write waiting for a frame). When fewer requests
are outstanding, the block is otherwise idle and a frame is free, a valid
request is accepted within 16 cycles. The block is otherwise idle when no
eviction, fill, command step, poison request, scrub step or map write-back
is in flight. Requests that wait only for RREADY or BREADY do not keep it
from being idle. A frame is free while ``FREE_FRAMES`` is nonzero.

W beats may arrive before, with or after their AW. AXI4 W beats carry no
ID and belong to writes in AW order, and the block pairs them that way.

Response order
^^^^^^^^^^^^^^

Responses with one ID come back in the order of the requests' handshakes
(AR for reads, AW for writes). Responses with different IDs may come back
in any order, and reads and writes are independent of each other. B is
sent once the write's bytes have merged into the page buffer.

Order on one page
^^^^^^^^^^^^^^^^^

Every request to a page takes a place in that page's order.

* A read takes its place at its AR handshake.
* A write takes its place when a page-buffer frame is reserved for it,
  which is after both its AW and its W have been accepted. This can be
  much later when no frame is free.
* When a read's AR handshake and a write's reservation for the same page
  fall in one cycle, the read goes first. In particular, an AR and the
  AW/W of one page accepted in one cycle put the read first.
* Writes to one page take their places in the order of their AW
  handshakes.
* A zero-range step takes its place when it reaches the page. Requests
  to the page placed after it wait until the step has set the entry to
  zero mode and dropped the frame, and they then see a zero page.

A read returns, for each byte of its line, the value written by the
latest write placed before it whose strobe covered the byte. If there is
none since the page was last initialized or zeroed, the byte is zero. A
poisoned line is the exception (see Poison). The time of the response does
not change the data. A read may return after the B of a write placed
behind it and still return the older value, which AXI allows because the
host had no B for that write when it issued the read.

Reads of different pages are not ordered against each other. A read that
waits behind a zero-range step or an eviction commit of its own page is
set aside at the hazard table, so it never delays the placement of a read
of another page, however many reads of held pages are waiting. A waiting
read holds back the reads behind it only while it needs a page slot and
all 64 slots of the hazard table are in use, or while the page buffer or
map cache has no room for a read.

Poison
^^^^^^

A line becomes poisoned when the block cannot return correct data for it.
The causes are an uncorrectable error on a read, fill or scrub of the
page, a decoder format error after the CRCs passed, and an uncorrectable
map-table stripe. For a page stored compressed, the whole page becomes
poisoned. A page stored raw is converted instead: the block fills it into a
page-buffer frame and evicts it, and the eviction stores it raw with n = 1
and a line-poison mask (Storage format chapter). The mask holds at most
the lines of the chunks that hold the failing CRC segments. Of those lines
it holds every line of a failing segment that is not full in the frame,
because the fill cannot fill it, and it may hold the chunk's other lines
that are not full. A line the host has written whole is never poisoned,
and a segment that the fill reads correctly poisons nothing. For example,
a failing read of line 21 of a raw page with two segments per chunk, and
no host write since, poisons at least lines 16 to 23 and at most lines 16
to 31 (see the Error path chapter).

A read of a poisoned line gets SLVERR with zero data. A write with all 64
strobes set clears the line's poison, and later reads of that line return
the written data with OKAY. A write with fewer strobes merges its bytes.
Partial writes that between them set all 64 bytes may also clear the
poison (they do while the page stays in the page buffer). A partial write
that leaves a byte of the line unwritten leaves the line poisoned.

The failing read always gets SLVERR, and it is sent only after the block
has placed the page's poison request in page order, one request per
failing read. A failing fill poisons lines in the page buffer instead. Of
the failing chunk's lines that are not full, at least those the fill could
not fill (for a raw chunk, the lines of its failing segments) and at most
all of them are poisoned. Other reads of the page that are in flight while the
poison is being applied, including reads issued after that SLVERR, may get
either correct data with OKAY or SLVERR, never wrong data with OKAY. Once the block is idle
(``STATUS.IDLE`` set) and no eviction of the page was in flight, reads of
poisoned lines give SLVERR.

Stripe port
-----------

Each subchannel has one stripe port to its DDR5 controller. A stripe is one
BL16 burst of 80 bytes across the ten x4 devices of an 8+2 subchannel.
Stripe byte b is on bits 8b+7..8b of the 640-bit word, and device d (0 to
9) holds bytes 8d to 8d+7. ``addr`` is a stripe index within the
subchannel.

* A command transfers in a cycle with ``stripe_cmd_valid`` and
  ``stripe_cmd_ready`` both high. A write carries its data in
  ``stripe_cmd_wdata`` in the same transfer and gets no response.
* A read gets exactly one response beat, ``stripe_rsp_valid`` with the
  read's tag and 80 bytes of data. The response has no ready, so the block
  issues a read only when it holds room for the returning beat.
* Tags are 8 bits. A read tag is not reused while that read is outstanding
  on that port, so at most 256 reads are outstanding per port.
* A write's tag and a read's ``stripe_cmd_wdata`` carry no meaning.
* Once ``stripe_cmd_valid`` is high it stays high, with ``stripe_cmd`` and
  ``stripe_cmd_wdata`` stable, until the command transfers.

The memory side must behave as follows, and the DDR5 model in the
testbench does.

* It returns a read L or more cycles after accepting it, where L is
  programmable. A read accepted at clock edge t has its response sampled
  at edge t + L at the earliest. Reads to different banks may return out
  of order.
* It sustains at most 8 beats in every 9 cycles, counting reads and
  writes together because they share one data bus.
* It honours acceptance order per stripe. A read accepted after a write to
  the same stripe returns the written data, and a write accepted after a
  read does not change the data that read returns.
* It is reset with the block, so no response crosses a reset.

The block never issues a read of a stripe while a write to that stripe is
waiting in its own queues, so its reads see its writes. Across different
stripes the command order is free.

Registers
---------

Registers are 32 bits wide at 4-byte aligned byte addresses in a 4 KiB
space. Every access completes with at most two wait states. The block
refuses an access with PSLVERR in the cases below, and a refused write
changes nothing.

* The address is not in the map, or is not 4-byte aligned. Per-subchannel
  registers of subchannels the build does not have are not in the map.
* A write targets a register or field marked RO.
* A write has ``PSTRB`` other than 4'b1111.
* A write puts a reserved value into a field, or breaks a rule given for
  the register.

A refused read returns zero. ``PPROT`` is ignored. Bits not listed read as
zero, and writes to them are ignored.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Meaning
   * - RO
     - Read only. Writes are refused.
   * - RW
     - Read and write.
   * - W1C
     - Reads the bit, writing 1 clears it, writing 0 has no effect.
   * - WO
     - Write only. Reads return zero.
   * - CNT
     - Counter, read only. It saturates at its maximum, and any write
       clears it. An increment in the cycle of the clearing write still
       counts, so the counter then reads 1.

Register map
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Offset
     - Name
     - Contents
   * - 0x000
     - ``ID``
     - Block identification
   * - 0x004
     - ``BUILD``
     - Unit counts of the build
   * - 0x008
     - ``CAPACITY_PAGES``
     - Host pages of the build
   * - 0x00C
     - ``FRAMES``
     - Page-buffer frames
   * - 0x010
     - ``MAP_ENTRIES``
     - Map-cache entries
   * - 0x040
     - ``MODE_CTRL``
     - Deflate enable, CRC segments for raw and 1K modes
   * - 0x044
     - ``MU_BLK``
     - Granularity threshold
   * - 0x048
     - ``MU_HUFF``
     - Entropy-coding threshold
   * - 0x04C
     - ``PHI``
     - Deflate to channel throughput ratio
   * - 0x050
     - ``FREE_FRAME_LOW``
     - Free-frame low-water mark
   * - 0x054
     - ``SCRUB_INTERVAL``
     - Patrol scrub rate
   * - 0x058
     - ``HOST_PAGES``
     - Configured capacity
   * - 0x05C
     - ``CAPACITY_LOW``
     - Free-stripe warning level
   * - 0x060
     - ``CORRECTED_THRESHOLD``
     - Corrected-codeword interrupt level
   * - 0x064
     - ``DRAM_LATENCY``
     - DRAM read latency assumed by read deadlines
   * - 0x080 + 4s
     - ``SLAB_LIMIT[s]``
     - End of the slab area of subchannel s
   * - 0x0A0 + 4s
     - ``ERASED_DEVICE[s]``
     - Failed device of subchannel s
   * - 0x100
     - ``CMD``
     - Command start
   * - 0x104
     - ``CMD_STATUS``
     - Command progress
   * - 0x108
     - ``ZERO_START``
     - First page of a zero-range command
   * - 0x10C
     - ``ZERO_COUNT``
     - Page count of a zero-range command
   * - 0x200
     - ``STATUS``
     - Live status
   * - 0x204
     - ``INT_STATUS``
     - Enabled interrupt events
   * - 0x208
     - ``INT_ENABLE``
     - Interrupt enables
   * - 0x20C
     - ``INT_RAW``
     - Interrupt events before enabling
   * - 0x300 + 0x20m
     - ``STAT_*[m]``
     - Statistics of mode m (five registers)
   * - 0x400 to 0x420
     - ``ERR_*``
     - Error counters
   * - 0x480 + 8k
     - ``LOG_INFO[k]``, ``LOG_STRIPE[k]``
     - Error log entry k, 0 to 3
   * - 0x4A0
     - ``LOG_CLEAR``
     - Error log clear
   * - 0x500 + 4s
     - ``FREE_STRIPES[s]``
     - Free stripes of subchannel s
   * - 0x520
     - ``FREE_FRAMES``
     - Free page-buffer frames
   * - 0x524
     - ``SLAB_BASE``
     - First stripe of the slab areas

Identification
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 8 24 30

   * - Offset
     - Register.field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID.MAGIC``
     - 31:16
     - RO
     - 0x5247
     - Block code ("RG")
   * - 0x000
     - ``ID.VERSION``
     - 15:0
     - RO
     - 0x0100
     - Specification version 1.0
   * - 0x004
     - ``BUILD.SUBCHANNELS``
     - 3:0
     - RO
     - 8 / 4 / 2
     - Stripe ports
   * - 0x004
     - ``BUILD.COMPRESSORS``
     - 7:4
     - RO
     - 4 / 2 / 1
     - Compressor and encoder pairs
   * - 0x004
     - ``BUILD.LZ4_DECODERS``
     - 11:8
     - RO
     - 8 / 4 / 2
     - LZ4 decoders
   * - 0x004
     - ``BUILD.DEFLATE_DECODERS``
     - 15:12
     - RO
     - 4 / 2 / 1
     - Deflate decoders
   * - 0x004
     - ``BUILD.DEFLATE_LANES``
     - 17:16
     - RO
     - 1 / 2 / 1
     - Decode lanes per Deflate decoder
   * - 0x008
     - ``CAPACITY_PAGES.PAGES``
     - 31:0
     - RO
     - 2^28 / 2^26 / 2^12
     - Host pages the build can address
   * - 0x00C
     - ``FRAMES.FRAMES``
     - 15:0
     - RO
     - 256 / 64 / 16
     - Page-buffer frames
   * - 0x010
     - ``MAP_ENTRIES.ENTRIES``
     - 31:0
     - RO
     - 65536 / 16384 / 1024
     - Map-cache entries

Reset values given as three figures are for Large, Small and reduced.
``BUILD`` therefore reads 0x00014848 in Large, 0x00022424 in Small and
0x00011212 in the reduced configuration.

Control
^^^^^^^

The mode thresholds are sampled when a page's mode selection starts, so a
write applies to every page whose selection starts after it. The rule they
feed is in the Mode selection chapter.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 12 40

   * - Offset
     - Register.field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x040
     - ``MODE_CTRL.DEFLATE_ENABLE``
     - 0
     - RW
     - 0
     - Allows the Deflate modes
   * - 0x040
     - ``MODE_CTRL.SEG_LOG2``
     - 5:4
     - RW
     - 2
     - log2 of the CRC segments per chunk for raw and 1K modes. 3 is
       reserved.
   * - 0x044
     - ``MU_BLK.VALUE``
     - 15:0
     - RW
     - 0x0140
     - mu_blk, unsigned 8.8 (1.25)
   * - 0x048
     - ``MU_HUFF.VALUE``
     - 15:0
     - RW
     - 0x0100
     - mu_huff, unsigned 8.8 (1.0)
   * - 0x04C
     - ``PHI.VALUE``
     - 7:0
     - RW
     - 0x40
     - phi, fraction in 1/256 (0.25)
   * - 0x050
     - ``FREE_FRAME_LOW.FRAMES``
     - 15:0
     - RW
     - 32 / 8 / 2
     - Eviction keeps at least this many frames free. 0 and values of
       ``FRAMES`` or more are reserved.
   * - 0x054
     - ``SCRUB_INTERVAL.CYCLES``
     - 31:0
     - RW
     - 0
     - Cycles between patrol-scrub page steps. 0 turns scrub off.
   * - 0x058
     - ``HOST_PAGES.PAGES``
     - 31:0
     - RW
     - as ``CAPACITY_PAGES``
     - Configured capacity in pages. Writable only while
       ``STATUS.INIT_DONE`` and ``STATUS.CMD_BUSY`` are clear. 0 and values
       above ``CAPACITY_PAGES`` are reserved.
   * - 0x05C
     - ``CAPACITY_LOW.STRIPES``
     - 31:0
     - RW
     - 0
     - Capacity warning when a subchannel's free stripes fall below this
       value. 0 turns the warning off.
   * - 0x060
     - ``CORRECTED_THRESHOLD.COUNT``
     - 31:0
     - RW
     - 0
     - Interrupt when ``ERR_CORRECTED`` reaches this value. 0 turns it off.
   * - 0x064
     - ``DRAM_LATENCY.CYCLES``
     - 11:0
     - RW
     - 64
     - Read latency L of the memory behind the stripe ports, in cycles. The
       dispatcher gives each read a deadline of four times its mode's idle
       bound from this value and serves fills only where no deadline is at
       risk, so it should match the memory.
   * - 0x080 + 4s
     - ``SLAB_LIMIT[s].STRIPE``
     - 31:0
     - RW
     - 0
     - Slab area of subchannel s ends below this stripe. While
       ``STATUS.INIT_DONE`` is set, a write may only raise the value.
   * - 0x0A0 + 4s
     - ``ERASED_DEVICE[s].DEVICE``
     - 3:0
     - RW
     - 0
     - Failed device of subchannel s, 0 to 9. 10 to 15 are reserved.
   * - 0x0A0 + 4s
     - ``ERASED_DEVICE[s].VALID``
     - 8
     - RW
     - 0
     - The device is marked failed and its symbols are erasures (see Error
       path)

The slab area of subchannel s is the stripes from ``SLAB_BASE`` up to
``SLAB_LIMIT[s]``. It is empty when the limit is at or below
``SLAB_BASE``.

Commands
^^^^^^^^

Software starts a command by writing one bit of ``CMD`` and watches
``CMD_STATUS.BUSY`` or the interrupt. Page steps of a command are ordered
with host traffic as described under Requests that meet below.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 8 44

   * - Offset
     - Register.field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x100
     - ``CMD.INIT``
     - 0
     - WO
     - 0
     - Initialize the map table and the allocator
   * - 0x100
     - ``CMD.FLUSH``
     - 1
     - WO
     - 0
     - Write back every dirty frame and map line
   * - 0x100
     - ``CMD.INVALIDATE``
     - 2
     - WO
     - 0
     - Drop every clean frame and clean map line
   * - 0x100
     - ``CMD.ZERO_RANGE``
     - 3
     - WO
     - 0
     - Set pages ``ZERO_START`` to ``ZERO_START + ZERO_COUNT - 1`` to zero
   * - 0x104
     - ``CMD_STATUS.BUSY``
     - 0
     - RO
     - 0
     - A command is running
   * - 0x104
     - ``CMD_STATUS.LAST``
     - 7:4
     - RO
     - 0
     - The ``CMD`` bit pattern of the command started last
   * - 0x108
     - ``ZERO_START.PAGE``
     - 31:0
     - RW
     - 0
     - First page of a zero-range command
   * - 0x10C
     - ``ZERO_COUNT.PAGES``
     - 31:0
     - RW
     - 0
     - Pages in a zero-range command

A write to ``CMD`` is refused when more than one bit is set, when
``CMD_STATUS.BUSY`` is set, when ``STATUS.READY`` is clear, when it starts
flush, invalidate or zero-range before the first init has completed, or
when a zero-range reaches page ``HOST_PAGES`` or beyond. Writing zero has
no effect. Once the command's work is done, ``BUSY`` clears and the
interrupt event of the command is raised.

* Init first closes the host port (AWREADY, WREADY and ARREADY low) and
  waits until no host request is outstanding and no eviction or fill is
  in flight. It then discards every frame and map line, dirty or not,
  empties the allocator, writes zeroed map-table stripes for
  pages 0 to ``HOST_PAGES - 1`` and sets ``STATUS.INIT_DONE``. Afterwards
  every page reads as zero, and each ``FREE_STRIPES[s]`` holds the size of
  its slab area.
* Flush writes the page buffer and the map cache back to DRAM while host
  traffic continues (see Flush below).
* Invalidate drops clean frames and clean map lines that no request is
  waiting on. Dirty ones stay (see Invalidate below).
* Zero-range sets each page of the range to zero mode, drops its frame
  and releases its slab through the deferred free. With ``ZERO_COUNT``
  zero it completes without a page step.

Flush
"""""

When the ``CMD`` write is accepted, flush marks every frame that is dirty
at that moment, including frames under eviction and frames whose eviction
is waiting for a slab. The marked frames are then evicted, oldest write
first, ahead of any unmarked frame. A marked frame is finished when one of
these happens:

* an eviction of the frame that started after the mark commits,
* an eviction that was already running at the mark commits and leaves the
  frame clean,
* the frame is dropped, or
* an eviction of the frame is withdrawn because no slab of its class is
  available.

Once every marked frame is finished, the map cache is scanned set by set
and every dirty map line is written to its map-table stripe. The scan
starts only after the frames, so the map lines dirtied by the flush's own
commits are written as well. Flush completes, ``BUSY`` clears and
``CMD_DONE`` is raised once every one of these stripe writes has been
accepted by its stripe port.

After a flush that saw no withdrawal, every write whose B response was
sent before the ``CMD`` write is in DRAM: the page is stored in a slab,
and the map-table stripe of the page holds the entry that names that slab.
For example, if the host writes line 3 of page 7, receives B and then
starts a flush, the testbench finds the line in the slab named by the
map-table stripe of page 7 once ``CMD_DONE`` is raised.

Invalidate
""""""""""

Invalidate walks the frames in index order and the map-cache sets in set
order, one per cycle when nothing else holds the lookup. It drops a frame
that is clean and not under eviction or fill, if the hazard table takes
the drop within 16 cycles of the walk reaching the frame. The hazard table
refuses the drop while a request of the page is between the table and the
page buffer, so a frame of a page with host traffic in flight may stay. It
drops every clean map line. Dirty frames and dirty map lines stay. The next
read of a dropped page misses the page buffer and, if its map line was
dropped too, reads the map table.

On an idle block, a flush followed by an invalidate leaves no frame and no
map line holding a page. ``FREE_FRAMES`` then equals the build's frame
count, and the next read of any page reads its map-table stripe.

Flush and invalidate against other activity
"""""""""""""""""""""""""""""""""""""""""""

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Case
     - Flush
     - Invalidate
   * - Write to a page while the command runs
     - The write completes with OKAY and is never lost. If it merges into a
       marked frame before the frame's eviction streams that line, the
       flush writes it back. Otherwise it may stay in a dirty frame after
       the flush completes.
     - A write placed at the hazard table before the drop makes the frame
       dirty, so the frame stays. A write placed after the drop allocates a
       new frame. Reads return the same data in both cases.
   * - Eviction or fill of a page in flight when the command is accepted
     - The frame is marked. The flush waits for the commit, and if a write
       merged behind the stream, the frame is evicted once more.
     - The frame is skipped, because it is dirty or under eviction.
   * - No slab of the needed class (full slab area)
     - Every marked frame gets one attempt, including frames that were
       already waiting for a slab. A withdrawn frame stays dirty, the
       withdrawal raises ``CAPACITY_LOW``, and the flush completes without
       it. Software should check ``INT_RAW.CAPACITY_LOW`` after a flush.
     - No effect.
   * - Zero-range or init command
     - One command runs at a time. A ``CMD`` write while ``BUSY`` is set
       is refused with PSLVERR.
     - Same as flush.
   * - Poison request
     - Ordered with the flush's evictions at the hazard table. The flush
       does not wait for it. Its change to the map entry is written by the
       flush only if the map line is dirty when the scan reaches its set.
       A raw page's conversion is written by the flush only if its frame
       is marked for eviction before the flush has evicted its own frames.
     - A frame under a poison request's fill or eviction, or marked for
       one, is dirty and is skipped.
   * - Reset while the command runs
     - The command ends with no ``CMD_DONE``, ``BUSY`` reads 0, and the
       frames and map lines are lost. DRAM holds the stripe writes accepted
       before the reset. Software must run init.
     - Same as flush.
   * - ``CMD`` write in the first cycle after reset
     - Refused with PSLVERR, because ``STATUS.READY`` is clear and no init
       has completed.
     - Same as flush.

Status and interrupts
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 26 8 8 8 40

   * - Offset
     - Register.field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x200
     - ``STATUS.READY``
     - 0
     - RO
     - 0
     - Tag RAMs cleared after reset and the host port open
   * - 0x200
     - ``STATUS.INIT_DONE``
     - 1
     - RO
     - 0
     - An init command has completed since reset
   * - 0x200
     - ``STATUS.CMD_BUSY``
     - 2
     - RO
     - 0
     - Same as ``CMD_STATUS.BUSY``
   * - 0x200
     - ``STATUS.CAPACITY_LOW``
     - 3
     - RO
     - 0
     - Some subchannel has fewer free stripes than ``CAPACITY_LOW``
   * - 0x200
     - ``STATUS.IDLE``
     - 4
     - RO
     - 0
     - No host request outstanding and no eviction, fill, command step,
       poison request, scrub step or map write-back in flight. Deferred
       frees are not included, so ``FREE_STRIPES`` can still rise after
       ``IDLE`` is set while queued frees are released.
   * - 0x204
     - ``INT_STATUS``
     - 4:0
     - W1C
     - 0
     - ``INT_RAW & INT_ENABLE``. Writing 1 to a bit clears it in
       ``INT_RAW``.
   * - 0x208
     - ``INT_ENABLE``
     - 4:0
     - RW
     - 0
     - Enables, one per event bit
   * - 0x20C
     - ``INT_RAW``
     - 4:0
     - RO
     - 0
     - Events, set by hardware and held until cleared through
       ``INT_STATUS``

.. list-table:: Interrupt event bits (``INT_RAW``, ``INT_STATUS``, ``INT_ENABLE``)
   :header-rows: 1
   :widths: 8 24 68

   * - Bit
     - Event
     - Set when
   * - 0
     - ``INIT_DONE``
     - An init command completes
   * - 1
     - ``CMD_DONE``
     - A flush, invalidate or zero-range command completes
   * - 2
     - ``CAPACITY_LOW``
     - An eviction is withdrawn because no slab of its class is available,
       or ``STATUS.CAPACITY_LOW`` rises
   * - 3
     - ``UNCORRECTABLE``
     - A read, fill, scrub or map-table access meets an error it cannot
       correct, or a decoder reports a format error after the CRCs passed
   * - 4
     - ``CORRECTED_THRESHOLD``
     - ``ERR_CORRECTED`` reaches a nonzero ``CORRECTED_THRESHOLD``

An event that occurs in the cycle its bit is cleared leaves the bit set.

Statistics
^^^^^^^^^^

Each mode m (0 zero, 1 raw, 2 LZ4-4K, 3 LZ4-1K, 4 Deflate-4K, 5 Deflate-1K)
has five registers at 0x300 + 0x20m. Page and byte counts describe the
map table as it stands. An eviction commit adds the new entry and removes
the one it replaces, and so do zero-range steps and poison updates.
After an uncorrectable map-table stripe, the four entries it held stay
counted under their old modes until the next init, and a later commit or
zero-range step of one of those pages takes the entry it replaces from
``STAT_PAGES[0]``.
The 48-bit counters are read low word first, and reading the low word
captures the high word for the next read of it.

.. list-table::
   :header-rows: 1
   :widths: 14 26 8 8 8 36

   * - Offset
     - Register.field
     - Bits
     - Access
     - Reset
     - Meaning
   * - +0x00
     - ``STAT_PAGES[m].PAGES``
     - 31:0
     - RO
     - 0
     - Pages whose entry has mode m
   * - +0x04
     - ``STAT_BYTES_LO[m].BYTES``
     - 31:0
     - RO
     - 0
     - Sum of the chunk lengths of those pages, bits 31:0
   * - +0x08
     - ``STAT_BYTES_HI[m].BYTES``
     - 15:0
     - RO
     - 0
     - Bits 47:32 of the same sum
   * - +0x0C
     - ``STAT_READS_LO[m].READS``
     - 31:0
     - RO
     - 0
     - Host reads that missed the page buffer and resolved to mode m,
       bits 31:0
   * - +0x10
     - ``STAT_READS_HI[m].READS``
     - 15:0
     - RO
     - 0
     - Bits 47:32 of the same count

Init clears all statistics and then sets ``STAT_PAGES[0]`` to
``HOST_PAGES``. Offsets +0x14 to +0x1C are unmapped.

Errors
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 30 8 8 8 36

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Counts
   * - 0x400
     - ``ERR_CRC``
     - 31:0
     - CNT
     - 0
     - Segments and line-poison masks that failed their CRC on a host
       read or a fill. Each issues one ECC fetch.
   * - 0x404
     - ``ERR_CORRECTED``
     - 31:0
     - CNT
     - 0
     - Codewords of data slabs corrected by the RS decoder, including
       those of scrub
   * - 0x408
     - ``ERR_UNCORRECTABLE``
     - 31:0
     - CNT
     - 0
     - Segments still failing after the retry
   * - 0x40C
     - ``ERR_POISONED``
     - 31:0
     - CNT
     - 0
     - Poison requests applied to their page: a compressed entry that was
       not yet poisoned gets ``poison``, or a raw page is converted (see
       Poison)
   * - 0x410
     - ``ERR_ECC_FETCH``
     - 31:0
     - CNT
     - 0
     - ECC fetches issued
   * - 0x414
     - ``ERR_RETRY``
     - 31:0
     - CNT
     - 0
     - Retries issued
   * - 0x418
     - ``ERR_INLINE_CORRECTED``
     - 31:0
     - CNT
     - 0
     - Map-table and free-list stripes corrected
   * - 0x41C
     - ``ERR_INLINE_UNCORRECTABLE``
     - 31:0
     - CNT
     - 0
     - Map-table and free-list stripes that could not be corrected
   * - 0x420
     - ``ERR_FORMAT``
     - 31:0
     - CNT
     - 0
     - Decoder format errors after the CRCs passed

The error log keeps the four newest events. Entry 0 is the newest, and a
new event moves the others down and drops entry 3. Every CRC failure and
uncorrectable event makes one entry. A correction makes one entry (kind 2)
per corrected run of neighbouring failing segments, on the first segment
of the run that the correction restored, and ``ERR_CORRECTED`` counts every
codeword it corrected.

.. list-table::
   :header-rows: 1
   :widths: 12 26 8 8 8 38

   * - Offset
     - Register.field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x480 + 8k
     - ``LOG_INFO[k].SEGMENT``
     - 1:0
     - RO
     - 0
     - CRC segment within the chunk
   * - 0x480 + 8k
     - ``LOG_INFO[k].SOURCE``
     - 11:8
     - RO
     - 0
     - Job kind (``rga_pkg::job_kind_e``) of the read that met the error
   * - 0x480 + 8k
     - ``LOG_INFO[k].DEVICE``
     - 19:16
     - RO
     - 0
     - Device on which the corrections lay, 0 to 9, or 15 when none or
       when they spread over more than one (Error path, Correction)
   * - 0x480 + 8k
     - ``LOG_INFO[k].SUB``
     - 22:20
     - RO
     - 0
     - Subchannel
   * - 0x480 + 8k
     - ``LOG_INFO[k].KIND``
     - 27:24
     - RO
     - 0
     - 1 CRC failure, 2 codeword corrected, 3 uncorrectable, 4 inline
       stripe corrected, 5 inline stripe uncorrectable, 6 format error
   * - 0x480 + 8k
     - ``LOG_INFO[k].VALID``
     - 31
     - RO
     - 0
     - Entry holds an event
   * - 0x484 + 8k
     - ``LOG_STRIPE[k].STRIPE``
     - 31:0
     - RO
     - 0
     - Stripe holding the first byte of the failing segment, or of a
       corrected run's first restored segment
   * - 0x4A0
     - ``LOG_CLEAR.CLEAR``
     - 0
     - WO
     - 0
     - Writing 1 clears every entry

Capacity
^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 26 8 8 8 38

   * - Offset
     - Register.field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x500 + 4s
     - ``FREE_STRIPES[s].STRIPES``
     - 31:0
     - RO
     - 0
     - Stripes of the slab area of subchannel s not in any slab that is
       allocated or awaiting its deferred free. It reads 0 before the first
       init, which sets it to the size of the area.
   * - 0x520
     - ``FREE_FRAMES.FRAMES``
     - 15:0
     - RO
     - 256 / 64 / 16
     - Free page-buffer frames, counting frames still being wiped
   * - 0x524
     - ``SLAB_BASE.STRIPE``
     - 31:0
     - RO
     - 2^23 / 2^22 / 512
     - ceil(``HOST_PAGES`` / (4 N_SUB)), the map-table share of each
       subchannel

Interrupt
---------

``irq`` is high exactly while ``INT_STATUS`` is nonzero, that is while any
enabled event is pending. The handler reads ``INT_STATUS``, deals with the events and writes the same
value back to clear them. Error details are in the counters and the log.

Requests that meet
------------------

The table below lists every case where two requests meet on one line, page
or resource and says what the host can see. Internal page operations
(evictions, fills, command steps, poison requests and scrub steps) are
ordered with host requests at the hazard table, as set out in the
Ordering chapter.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Read and write of one line
     - Page order decides (see Order on one page).
   * - AR and AW/W of one page accepted in the same cycle
     - The read goes first and returns the value before the write.
   * - Two writes to one line
     - Bytes strobed by both take the later AW's value. Other bytes merge.
   * - Reads of one line with different IDs
     - Both return the value at their places in order. The order of their
       responses is free.
   * - Write while the page is being evicted (during its fill, while its
       lines stream to the compressor, while it is encoded, while its
       stripes are written, or before the commit)
     - The write completes with OKAY and is never lost. Later reads return
       it. The page is evicted again later if needed.
   * - Read while the page is being filled
     - The read does not wait for the fill. It returns the value at its
       place in order.
   * - Read in flight while the page's eviction commits a new slab
     - The read returns the value at its place in order. The old slab is
       not reused until the read has finished with it.
   * - Zero-range step and host requests of the same page
     - Requests placed before the step see the old content. Requests
       placed after it see zeros plus later writes. The step waits for an
       eviction or fill of the page in flight. Writes placed before the
       step are discarded with their frame.
   * - Flush or invalidate and host requests
     - No effect on data. Requests run normally (see Commands).
   * - Init and host requests
     - No overlap. Init starts when no request is outstanding and keeps the
       host port closed until it is done.
   * - Poison request and an eviction commit of the same page
     - The poison applies only if the page's entry still names the slab
       that failed. Otherwise it is only logged and the page keeps the new
       data.
   * - Poison request on a page stored raw
     - The page is converted (see Poison) if its entry still names the
       slab that failed, and the request counts in ``ERR_POISONED``.
       Otherwise it is only logged.
   * - Write to a page while a poison request converts it
     - The write completes with OKAY and is never lost. A line it makes
       full is not poisoned, whether it merges before or after the fill's
       line. A partial write to a line that the fill poisons leaves the
       line poisoned. A write that merges after the eviction has streamed
       its line makes the page evict again later.
   * - Zero-range step and a poison request of the same page
     - A step placed before the request zeroes the entry, and the request
       is only logged. A step placed after it waits for the request's map
       result. On a raw page it may then drop the conversion's frame
       before its eviction starts, or wait for that eviction to commit.
       Either way the page reads as zero after the step.
   * - Two poison requests of one raw page
     - The second waits until the first has had its map result and, for a
       conversion, has marked its frame. If it finds the entry still on
       the failing slab, it is counted in ``ERR_POISONED`` again, but the
       page is evicted once. After the conversion has committed it is only
       logged.
   * - Init and a poison request's conversion
     - Init waits for the request's map result and for a conversion's
       eviction that is in flight, as for any eviction. A frame marked for
       a conversion whose eviction has not started is discarded with every
       other frame. The page reads as zero after init.
   * - Reset while a poison request converts a page
     - As for any reset (see Reset and initialization). The request, the
       frame and its mark are lost.
   * - Write to a poisoned line
     - See Poison.
   * - Scrub and host requests
     - No effect on data.
   * - Threshold register write and evictions in progress
     - Pages whose mode selection has started use the old value.
   * - ``ERASED_DEVICE`` write during an error path
     - Codewords decoded after the write use the new value.
   * - Stripe read after a stripe write to the same stripe
     - The read returns the written data. The block never issues such a
       read ahead of its own queued write.
   * - Reads, writes and evictions of different pages
     - The order is free, including the order of B and R responses with
       different IDs, the subchannel chosen for a slab and the decoder
       chosen for a job.
   * - Two Deflate jobs (reads or fill chunks) on one decoder lane
     - The later job is given to the lane only once every beat of the
       earlier one is in and every one of its segments has a final verdict.
       Its header and tables are then built while the earlier job decodes,
       and it decodes once the earlier job has ended. Lines of the two jobs
       never mix, and both return the same data as on two idle lanes.
   * - Correction resend of a Deflate job and the next job of its lane
     - They cannot meet. A resend follows a verdict with ``correcting``
       set, which is not final, so the lane takes no next job until the
       resend's own verdicts are final. Every beat of the next job follows
       every beat, resends included, of the job before it.
   * - Correction resend of a Deflate job that waits as a lane's next job
     - The resend is held until the job has become the lane's current job
       and its first pass has drained, and is then taken as for any job.
       Its tables are built again from the resend's checkpoint when the
       failing segment holds part of the header, and kept otherwise. A
       restart of a lane's current job never meets a next job, so no next
       job's tables have to survive one.

Reset and initialization
------------------------

The block has one clock domain and one reset, ``rst_n``. Asserting it
clears every control state at once. On-chip data is lost with it: the
page-buffer frames, the map cache and its write-back buffer, the host
read-data buffer and the allocator's free stacks. Requests outstanding at
the reset get no response. The AXI and APB masters and the stripe-port
memories are expected to be reset with the block. After a reset the DRAM
contents are not trusted, so software must run init before any traffic.

While ``rst_n`` is low, ``s_axi_awready``, ``s_axi_wready``,
``s_axi_arready``, ``s_axi_bvalid``, ``s_axi_rvalid``,
``stripe_cmd_valid``, ``irq`` and ``apb_pready`` are low.

After reset ends, the block clears its tag RAMs and holds AWREADY, WREADY
and ARREADY low until that is done. ``STATUS.READY`` then rises, within
8192 cycles in every build. The registers answer from the first cycle
after reset, so software can poll ``STATUS``. The start-up sequence is:

#. Wait for ``STATUS.READY``.
#. Program ``HOST_PAGES`` if less than the build's capacity, and every
   ``SLAB_LIMIT[s]``.
#. Write ``CMD.INIT`` and wait for ``STATUS.INIT_DONE``.
#. Start host traffic.

A host request accepted after ``STATUS.READY`` but before the first init
completes gets DECERR.

A test of reset must check three situations.

* After a reset alone, every output listed above has been low during the
  reset, the registers read their reset values in the first cycle after
  it, and ``STATUS.READY`` rises within the bound.
* After a reset in mid-traffic, with reads, writes, evictions and fills in
  flight, no response from before the reset appears, and after init every
  page reads as zero.
* For an access in the first cycle after reset ends, an APB read returns
  the reset value, and AR, AW and W presented in that cycle are not
  accepted before ``STATUS.READY`` and then complete with DECERR.
