rga_csr
=======

``rga_csr`` holds the register map of the Interface chapter behind the APB4
port. It keeps the settings that the other units read, turns a write of
``CMD`` into a request to the command engine, gathers status and interrupt
events, and counts what the units report through one struct of strobes.
Everything runs on ``clk`` and is cleared by ``rst_n``, so the registers
answer from the first cycle after reset.

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rga_csr_pkg.sv``
     - Settings, command, strobe, statistics and log structs
   * - ``rga_csr.sv``
     - APB4 slave, address decode, write rules, control registers,
       commands, status and interrupts
   * - ``rga_csr_counters.sv``
     - The nine saturating error counters
   * - ``rga_csr_stats.sv``
     - Per-mode page, byte and read-miss statistics
   * - ``rga_csr_log.sv``
     - The four-entry error log
   * - ``rga_csr_checker.sv``, ``rga_csr_bind.sv``
     - Assertions, bound to ``rga_csr``

APB timing
----------

Every access takes exactly one wait state. In the first access cycle
(``PSEL`` and ``PENABLE`` high, ``PREADY`` low) we decode the address, check
the write rules, apply an accepted write and register the read data and
``PSLVERR``. ``PREADY`` is high in the second cycle, together with the
registered response. A refused access returns zero data. The write rules
that depend on other registers (``HOST_PAGES`` against ``INIT_DONE``,
``SLAB_LIMIT`` against its old value, the zero-range end against
``HOST_PAGES``) read flops only. The zero-range end
``ZERO_START + ZERO_COUNT`` is summed one cycle after either register
changes, which is always before the next APB access can reach ``CMD``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``apb_*``
     - in/out
     - APB4 slave as listed in the Interface chapter
   * - ``irq``
     - out
     - High while ``INT_RAW & INT_ENABLE`` is nonzero
   * - ``csr_unit_cfg``
     - out
     - ``csr_cfg_t``: mode settings, thresholds, free-frame low-water
       mark, scrub interval, ``HOST_PAGES``, the open capacity, slab base,
       capacity warning level, slab limits and erased devices per
       subchannel (entries beyond the build read zero)
   * - ``csr_cmd_valid``, ``cmd_csr_ready``, ``csr_cmd``
     - out/in/out
     - Command request, ``csr_cmd_t``: the one-hot ``CMD`` bits and the
       zero-range arguments captured when the command starts
   * - ``cmd_csr_done``
     - in
     - One-cycle pulse when the running command has finished. It clears
       ``BUSY`` and raises ``INIT_DONE`` or ``CMD_DONE``.
   * - ``csr_host_init_busy``
     - out
     - An init command is running, so the host port must stay closed
   * - ``csr_unit_init_done``
     - out
     - ``STATUS.INIT_DONE``
   * - ``unit_csr_ready``, ``unit_csr_idle``
     - in
     - ``STATUS.READY`` and ``STATUS.IDLE`` as the units report them
   * - ``alloc_csr_free_stripes``, ``pbuf_csr_free_frames``
     - in
     - Live values of ``FREE_STRIPES[s]`` and ``FREE_FRAMES``
   * - ``unit_csr_strobe``
     - in
     - ``csr_strobe_t``, described below

The open capacity (``open_pages``) is ``HOST_PAGES`` once an init has
completed and zero before, which is the capacity the host port must use.

Strobes from the units
----------------------

Each field of ``csr_strobe_t`` is sampled every cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Meaning
   * - ``err.*``
     - One 4-bit increment per error counter, so several sources can
       report in one cycle. A counter saturates at 0xFFFFFFFF. A write to
       the counter loads the increment of that cycle instead of zero.
   * - ``stat``
     - ``entry_valid`` with the old and the new mode and chunk byte sums
       of one map-entry change, and ``read_valid`` with the mode of one
       host read miss. Both show in the registers two cycles after the strobe.
   * - ``log``
     - One error-log event. It becomes entry 0 and shifts the others down.
   * - ``evict_withdrawn``
     - An eviction found no slab, which raises the ``CAPACITY_LOW`` event.

The ``UNCORRECTABLE`` event is raised by any nonzero increment of
``ERR_UNCORRECTABLE``, ``ERR_INLINE_UNCORRECTABLE`` or ``ERR_FORMAT``, so
the units report an uncorrectable error only once, through the counters.
``STATUS.CAPACITY_LOW`` and the ``CORRECTED_THRESHOLD`` comparison are
registered, so they follow their inputs one cycle later. The
``CORRECTED_THRESHOLD`` event is raised in the cycle that
``ERR_CORRECTED >= CORRECTED_THRESHOLD`` (threshold nonzero) becomes true,
and again each time it becomes true after a clear or a change of the
threshold.

Choices where the Interface chapter is silent
---------------------------------------------

* Writing zero to ``CMD`` is refused under the same conditions as any
  other ``CMD`` write (busy, or ``STATUS.READY`` clear) and otherwise has
  no effect.
* A zero-range with ``ZERO_COUNT`` zero is accepted when ``ZERO_START`` is
  at most ``HOST_PAGES``, and the command engine completes it without
  page steps.
* A ``SLAB_LIMIT`` write of the current value is accepted while
  ``INIT_DONE`` is set.
* ``ERASED_DEVICE.DEVICE`` values 10 to 15 are refused whatever the
  ``VALID`` bit.
* Writing 1 to an ``INT_STATUS`` bit clears ``INT_RAW`` even while the bit
  is disabled.
* A log event in the cycle of a ``LOG_CLEAR`` write is kept as entry 0.
* The captured high words of the 48-bit statistics read zero until their
  low word has been read, and init clears them with the counters.
* Statistics counters wrap rather than saturate, because they describe
  the map table and cannot overflow in use.

Test
----

``make test-csr`` builds ``dv/csr/tb_csr.sv`` for the Large and the Small
build and runs each. The testbench holds a cycle model of the register
map written from the Interface chapter and the latencies above, and
compares every APB response and every cycle of ``irq``, the command
request and the settings outputs with it. The APB driver puts zero to two
idle cycles between transfers and checks that no access takes more than
two wait states.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Part
     - What it covers
   * - Reset values
     - A read in the first cycle after reset, then every address of the
       4 KiB space, mapped or not, with unaligned addresses
   * - Random accesses
     - Reads and writes of mapped and random addresses with legal,
       reserved and rule-breaking values and random ``PSTRB``
   * - Commands
     - Refusal before ``STATUS.READY``, before init, while busy, with two
       bits set and past the capacity, with random ready and done delays
   * - Counters and statistics
     - Random increments, saturation from a preloaded value, clears with
       increments in the same cycle, low-then-high reads
   * - Interrupts
     - Every event with random enables and W1C clears
   * - Reset
     - Reset in the access phase of a write, then a read whose setup phase
       is the first cycle after reset, and a plain reset at the end
