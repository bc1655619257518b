Synthesis and timing
====================

We synthesize every unit top on its own and time it at the slow corner of
ASAP7 against the 450 MHz core clock. The point is to find long paths while
a unit is still small and its designer still remembers it, well before the
layout flow runs on the whole block. The same script takes any top and file
list, so the whole Large build goes through it once ``rga_top`` exists.

Flow
----

A unit goes through these steps (``syn/synth_unit.sh``):

#. Yosys reads the unit's synthesizable file list with ``read_slang``,
   defining ``SYNTHESIS`` and the build (``RGA_BUILD_LARGE`` unless
   ``SYNTH_BUILD`` says otherwise). The RAM wrappers ``rga_ram_1rw`` and
   ``rga_ram_1r1w`` are black-boxed with ``--blackboxed-module``.
#. Every RAM instance is cut out with ``expose -evert``. Its pins become
   ports of the netlist named ``<instance>__<pin>``, for example
   ``rd.line_ram__ram_rdata``.
#. ``synth -flatten`` runs, flops are renamed after the signal they hold
   (``<signal>_reg``), and ``dfflibmap`` and ABC map the design to the RVT
   cells of the slow-corner (SS) Liberty with a 2220 ps delay target. The
   platform's dont-use list is honoured.
#. OpenROAD reads the technology and cell LEFs, the same Liberty, the
   netlist and ``syn/rga_unit.sdc``. It builds a floorplan at 40 %
   utilization only so that the resizer has rows, runs
   ``repair_design -pre_placement`` with a fanout limit of 32, and reports.

``read_slang`` elaborates the hierarchy itself and gives every instance of a
black box the port widths of the first instance it meets. To avoid that, a
short first Yosys pass dumps the RAM instances, ``syn/ram_stubs.py`` writes
one black box per parameter set (``rga_ram_1r1w_256x512`` and so on), and
the main pass retypes each instance to its own black box before cutting it
out.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Item
     - Value
     - Reason
   * - ``clk``
     - 2220 ps
     - The core clock (ASAP7 Liberty units are picoseconds)
   * - Unit inputs and outputs
     - 444 ps max, 0 min
     - A fifth of the period for the neighbouring unit on each side
   * - RAM read data (``*__ram_rdata``)
     - arrives 218 ps after the edge
     - Clock-to-output of the platform's ``fakeram7_256x256`` model
   * - Other RAM pins (``*__ram_*``)
     - 50 ps setup
     - Setup of the same model
   * - ``rst_n``
     - false path
     - Reset is not buffered before placement, so only data pins are
       timed here. Recovery and removal are checked in layout.
   * - Fanout
     - 32
     - Keeps unbuffered high-fanout nets from dominating the worst paths

We treat the RAMs as ideal ports with fixed timing instead of giving them a
Liberty stub. Every RAM path is still timed, and the ``ram2reg`` and
``reg2ram`` groups show them apart from the rest.

Paths are reported in these groups:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Group
     - Paths
   * - ``reg2reg``
     - Flop to flop inside the unit
   * - ``ram2reg``
     - From RAM read data, to a flop, a RAM pin or an output
   * - ``reg2ram``
     - To a RAM address, enable or write data pin
   * - ``in2reg``, ``reg2out``, ``in2out``
     - Through the unit's own ports

Running
-------

.. code-block:: sh

   make -j4 synth-units                               # every ELAB_TOPS entry
   make synth-unit TOP=rga_chan LIST=rtl/chan/chan.f  # one top
   make synth SYNTH_BUILD=SMALL                       # rga_top, rtl/top/top.f

``FLOW_HOME`` must point at the OpenROAD flow scripts, whose
``platforms/asap7`` directory supplies the LEFs and Liberty. Each top writes
into ``build/syn/<top>/``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``<top>.v``
     - Mapped netlist, RAMs cut out
   * - ``cells.rpt``
     - Yosys cell counts and area before buffering
   * - ``paths.rpt``
     - The five worst paths of every group after buffering
   * - ``drv.rpt``
     - Slew, capacitance and fanout violations left after buffering
   * - ``summary.txt``
     - One line: top, cells, area, worst slack, TNS, logic levels, worst
       path start and end

``synth-units`` also gathers the summary lines in ``build/syn/summary.txt``.
It fails when a unit does not synthesize or cannot be timed. Negative slack
is reported, not failed, because this flow only steers the RTL and sign-off
belongs to layout.

Reading the results
-------------------

ABC maps for delay only until the 2220 ps target is met and then saves
area, so a path that meets timing is often mapped as a ripple chain with
many levels (a 48-bit counter shows about 47). Small positive slack
therefore says little about depth. A unit with negative slack, however,
has logic that ABC could not fit into one cycle even with no wires, and it
must be pipelined in the RTL. Levels count every cell on the path,
including the buffers that ``repair_design`` inserted.

What the flow leaves out
------------------------

* No placement and no routing, so wires have zero length and only pin
  capacitance loads a driver. Real paths will be slower, and a unit should
  keep a few hundred picoseconds of slack here.
* No clock tree. The clock is ideal, with no skew or uncertainty.
* The RAMs are black boxes with one fixed timing, not the macros the layout
  flow would place. Large macros are slower than ``fakeram7_256x256``.
* Only setup at the slow corner is checked. Hold, the fast corner and
  reset recovery are left to layout.
* RVT cells only, and ABC mapping rather than the stock flow's synthesis
  script, so cell counts and area differ from the layout flow's.

Results
-------

Measured with ``make synth-units`` on the Large build. Slack is the worst
setup slack over all groups, positive when met.

.. list-table::
   :header-rows: 1
   :widths: 17 9 9 8 7 6 44

   * - Top
     - Cells
     - Area (µm²)
     - Slack (ps)
     - TNS (ps)
     - Levels
     - Worst path
   * - ``rga_fifo``
     - 621
     - 94
     - 1507
     - 0
     - 8
     - ``in_valid`` to ``slots[1][11]``
   * - ``rga_alloc``
     - 49,685
     - 7,230
     - 192
     - 0
     - 36
     - ``csr_alloc_limit[1]`` to ``limit_seen_q[240]``
   * - ``rga_chan``
     - 89,195
     - 14,259
     - 822
     - 0
     - 31
     - ``return_side.err_ring.used_q[3]`` to ``meta_expand.next_addr_q[31]``
   * - ``rga_chan_dispatch``
     - 41,259
     - 6,148
     - 404
     - 0
     - 42
     - ``lz4_pool.stage_deadline_q[1]`` to ``lz4_pool.winner_entry_q[129]``
   * - ``rga_csr``
     - 15,395
     - 2,236
     - 179
     - 0
     - 47
     - ``stats.reads_q[96]`` to ``stats.reads_q[143]``
   * - ``rga_enc``
     - 48,780
     - 6,452
     - 670
     - 0
     - 34
     - ``select.mu_blk_q[3]`` to ``select.blk_product_q[27]``
   * - ``rga_host_axi``
     - 113,491
     - 17,099
     - 909
     - 0
     - 22
     - ``csr_host_open_pages[0]`` to ``wr.resp_q[164]``
   * - ``rga_host_hazard`` (provisional)
     - 48,769
     - 7,412
     - -870
     - -1479007
     - 57
     - ``pbuf_haz_victim_valid`` to ``reader_alloc_leave_epoch[0]``
   * - ``rga_integ_wr`` (provisional)
     - 57,132
     - 8,638
     - 707
     - 0
     - 25
     - ``enc_integ_chunk[2]`` to ``codeword_index_q[6]``
   * - ``rga_integ_rd`` (provisional)
     - 59,881
     - 8,514
     - 307
     - 0
     - 37
     - ``unit_data_left_q[0]`` to ``beat_index_q[31]``
   * - ``rga_integ_rsdec`` (provisional)
     -
     -
     -
     -
     -
     - Did not finish, see below
   * - ``rga_lzc`` (provisional)
     - 377,525
     - 51,712
     - -120
     - -121536
     - 51
     - ``out.buffer_ram__ram_rdata[12]`` to ``hist.count_1k.counter[155]``
   * - ``rga_lzd`` (provisional)
     - 292,244
     - 36,525
     - -419
     - -44523
     - 63
     - ``parse.parse_pos_p[0]`` to ``parse.slow_literal_pos_p[3]``
   * - ``rga_map`` (provisional)
     - 99,699
     - 15,122
     - 144
     - 0
     - 36
     - ``waiter_valid_q[61]`` to ``map_haz_req_ready``
   * - ``rga_pbuf`` (provisional)
     -
     -
     -
     -
     -
     - Did not finish, see below

``rga_host_hazard`` was measured on the version of its RTL before the op
lane's source was picked a cycle ahead. The two Large units that are
instantiated most often are also the largest: four ``rga_lzc`` come to
about 207,000 µm² and eight ``rga_lzd`` to about 292,000 µm² before any
RAM macro is counted.

Paths to fix
------------

``rga_host_hazard``
   Stage H does the whole op lane in one cycle: it picks the source, muxes
   its page, compares it against all 64 slots, muxes the hit slot's state,
   checks eligibility and then updates the slot counters. About 57 levels
   from ``pbuf_haz_victim_valid`` reach ``reader_alloc_leave_epoch``
   combinationally, and the register path from the source rotation to
   ``slot_q`` misses by about 300 ps. The CAM match vector should be
   registered, with this cycle's slot update forwarded into the compare,
   and the leave epoch should not depend on the op lane in the same cycle.

``rga_lzd``
   The parse stage finds the second token of a cycle by a 512-way mux on
   the first token's end, an add, and a second 512-way mux, all from
   ``parse_pos_p`` and back to it. We would store a two-hop pointer per
   position in the stream buffer (the end of the sequence after the one
   starting there), written when the header summaries are built, so that
   each cycle needs only one mux on ``parse_pos_p``.

``rga_lzc``
   The histogram counters take their increment straight from the output
   buffer RAM's read data (``out.buffer_ram`` to ``hist.count_1k``). The
   decoded record should be registered before the counter update, which
   costs one cycle of latency in a stage that has 512 cycles per page.
   The register path from ``out.record_held_4k`` into ``hist.count_4k``
   keeps only 165 ps and should get the same stage.

Thin margins
------------

These units meet timing here but keep less than 200 ps, which wires and
the clock tree will take:

* ``rga_map``: ``map_haz_req_ready`` is decoded from all 64 waiter valid
  bits. A registered flag that a waiter is free would remove the scan.
* ``rga_csr``: the 48-bit statistics counters ripple (``stats.reads_q``).
  ABC chose the ripple chain because it met the target, so this is safe
  once a timing-driven flow resizes it.
* ``rga_alloc``: ``csr_alloc_limit`` feeds an add and compare chain into
  ``limit_seen_q`` straight from the port. The limit is a register value
  and can be registered at the input.

Units that did not finish
-------------------------

``rga_integ_rsdec`` and ``rga_pbuf`` did not get through Yosys's generic
ABC pass in about 40 minutes on a loaded machine, so they have no result.
They should be tried alone, and a unit that stays this slow should be
split or have its widest combinational block reviewed before it grows
further.
