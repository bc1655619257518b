Synthesis and timing
====================

We synthesize both shipped builds on ASAP7 and time them at the slow
corner against the 450 MHz core clock (2220 ps). The flow runs before placement,
so it steers the RTL: a path that misses here will miss in layout too, and
the designer should pipeline it while the unit is still fresh. Sign-off
belongs to ``make pnr``.

The design is far too large to map and time as one netlist on a build
machine (four compressors, eight decoders and eight subchannels come to
several million cells), so the flow is hierarchical. Every unit top is a
block. Each distinct block is synthesized and timed once, whatever the
number of its instances, and the logic above the blocks is then timed
against a boundary model of each block.

Flow
----

``syn/synth.sh`` takes a top, a file list and the build define, and runs
these steps:

#. **Partition.** Yosys elaborates the top with ``read_slang``. The RAM
   wrappers ``rga_ram_1rw`` and ``rga_ram_1r1w`` and every block module
   (``SYNTH_BLOCKS``, by default every unit top in ``ELAB_TOPS``) are black
   boxes. ``syn/partition.py`` groups the block instances by module and by
   the values of the parameters a parent can set, so each group is one
   block. For example the eight ``rga_lzd`` instances of the Large build
   are one block, because they share one parameter set.
#. **Blocks**, two at a time (``SYNTH_JOBS``). Each block is elaborated
   alone with its parameter values (``read_slang -G``), flattened and
   mapped: ``synth -noabc``, ``dfflibmap`` and one ABC pass onto the RVT
   cells of the slow-corner (SS) Liberty with a 2220 ps delay target and
   the platform's dont-use list. OpenROAD then buffers it
   (``repair_design -pre_placement``, fanout limit 32) and reports it
   against the block constraints below. From the same run it writes a
   boundary model of the block: for every input the setup it needs before
   the clock edge, and for every output the time it settles after the
   edge. ``syn/model.py`` turns these figures into a Liberty cell and
   ``syn/lef_stub.py`` writes a LEF macro for it, so that OpenROAD can link
   the block as one cell.
#. **Glue.** The top is mapped the same way with the blocks as black
   boxes, and OpenROAD buffers and times it with every block instance
   replaced by its boundary model. The worst paths of this step are the
   paths between units and through the logic of ``rga_top`` and its
   clusters. For example a path from a flop in ``rga_lzd`` through the
   memory cluster's crossbar into ``rga_pbuf`` is timed as the settle time
   of the ``rga_lzd`` output, plus the glue, plus the setup of the
   ``rga_pbuf`` input.
#. **Report.** ``syn/report.py`` prints one line per block and one for the
   glue, and the totals, in ``build/syn/<top>/report.txt``.

A unit on its own (``make synth-unit-<unit>``) is a single block with no
glue. A block whose elaborated design is unchanged since its last run keeps
its result, so a second ``make synth`` after an edit of one unit only
redoes that unit and the glue. ``SYNTH_REUSE`` names blocks (or ``all``)
whose last result is kept without that check, which lets the glue be timed
while a unit is still being edited.

RAMs
~~~~

Each RAM parameter set gets its own black box
(``rga_ram_1r1w_256x64`` and so on) and a Liberty cell with the
clock-to-output delay (218 ps) and setup (50 ps) of the platform's
``fakeram7_256x256`` model. The RAMs therefore stay in the netlist as
cells, every RAM path is timed, and the ``macro2reg`` and ``reg2macro``
groups show those paths apart from the rest. The stubs have no area.

Note that ``read_slang`` gives every instance of a black box the port
widths of the first instance it meets. The partition step retypes each
instance before Yosys checks the hierarchy, which is why RAMs and blocks
are renamed per parameter set.

ABC script
~~~~~~~~~~

We map with ``strash; dc2; &get -n; &nf -D 2220; &put`` instead of ABC's
default script, and we skip the generic ABC pass inside ``synth``. The
default script sweeps with SAT (``&fraig -x``) and computes structural
choices (``&dch -f``), and it used to run twice, once generic and once
onto the Liberty. On two units those steps ran for the better part of an
hour:

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Unit
     - AIG before mapping
     - ABC step times
   * - ``rga_integ_rsdec``
     - 443,652 nodes, 145 levels, mostly XOR
     - ``&fraig -x`` still running after 10 minutes
   * - ``rga_pbuf``
     - 674,917 nodes, 388 levels, mostly 256-way muxes
     - ``&fraig -x`` 28 s, ``dc2`` 95 s, ``&dch -f`` still running after
       8 minutes, ``&nf`` without choices 37 s

The front end (``read_slang``, ``proc``, ``opt``, ``memory``, ``flatten``,
``techmap``) took 1.5 to 4 minutes on both, so it was never the problem.
Both units now map in about 2 to 3 minutes of ABC time. Without choices
``&nf`` maps the structure it is given, so a long mux chain written as a
priority loop stays a long chain.

Constraints
-----------

``syn/rga_unit.sdc`` is used for every block and for the glue.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Item
     - Value
     - Reason
   * - ``clk``
     - 2220 ps, ideal
     - The core clock (ASAP7 Liberty units are picoseconds)
   * - Inputs and outputs
     - 444 ps max, 0 min
     - A fifth of the period for the logic on the other side of the port
   * - RAM stubs
     - 218 ps clock to output, 50 ps setup
     - ``fakeram7_256x256``
   * - ``rst_n``
     - false path
     - Reset is not buffered before placement, so only data pins are
       timed here. Recovery and removal are checked in layout.
   * - Fanout
     - 32
     - Keeps unbuffered high-fanout nets from dominating the worst paths

The port budget only applies where a port is the edge of the netlist being
timed. When a block is timed alone its ports get 444 ps, so its ``in2reg``
and ``reg2out`` figures assume a neighbour that leaves that much. In the
glue run the blocks are boundary models, so a path from a flop in one unit
to a flop in another is timed with the real delays on both sides, and only
the ports of ``rga_top`` keep the budget.

Paths are reported in these groups:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Group
     - Paths
   * - ``reg2reg``
     - Flop to flop inside the netlist
   * - ``macro2reg``
     - From a RAM stub or block model
   * - ``reg2macro``
     - To a RAM stub or block model
   * - ``in2reg``, ``reg2out``, ``in2out``
     - Through the ports of the netlist

Running
-------

.. code-block:: sh

   make synth                                 # rga_top, rtl/top/top.f, Large
   make synth SYNTH_BUILD=SMALL               # the Small build
   make -j2 synth-units                       # every ELAB_TOPS entry on its own
   make synth-unit TOP=rga_top_memory LIST=rtl/top/memory.f

``FLOW_HOME`` must point at the OpenROAD flow scripts, whose
``platforms/asap7`` directory supplies the LEFs and Liberty. ``make synth``
writes into ``build/syn/rga_top/`` and each block into
``build/syn/rga_top/blocks/<block>/``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``report.txt``
     - The results table (top directory only)
   * - ``plan.json``
     - Blocks, their parameter values and instance counts
   * - ``<block>.v``
     - Mapped netlist before buffering, RAMs as stub cells
   * - ``<block>.ports``
     - Setup of every input and settle time of every output
   * - ``<block>.lib``, ``<block>.lef``
     - Boundary model and LEF macro of the buffered block
   * - ``cells.rpt``
     - Yosys cell counts and area before buffering
   * - ``paths.rpt``
     - The five worst paths of every group after buffering
   * - ``violators.rpt``
     - Every failing endpoint, grouped by start and end register
   * - ``drv.rpt``
     - Slew, capacitance and fanout violations left after buffering
   * - ``summary.txt``
     - One line: cells, area, worst slack, TNS, logic levels, worst path

Both builds write into the same directory. A block whose elaborated
design is the same in both builds (every block without a build parameter)
is therefore synthesized once, and the second build's run keeps its
result. Blocks that do depend on the build are redone on every change of
``SYNTH_BUILD``, so copy ``report.txt`` and the block summaries away
before running the other build when both sets of figures are needed.

``make synth`` fails when a block does not synthesize or cannot be timed.
Negative slack is reported, not failed, because this flow only steers the
RTL.

Reading the results
-------------------

ABC maps for delay only until the 2220 ps target is met and then saves
area, so a path that meets timing is often mapped as a ripple chain with
many levels. Small positive slack therefore says little about depth. A
block with negative slack, however, has logic that ABC could not fit into
one cycle even with no wires, and it must be pipelined in the RTL. Levels
count every cell on the path, including the buffers that
``repair_design`` inserted.

What the flow leaves out
------------------------

* No placement and no routing, so wires have zero length and only pin
  capacitance loads a driver. Real paths will be slower, and a unit should
  keep a few hundred picoseconds of slack here.
* No clock tree. The clock is ideal, with no skew or uncertainty.
* The RAMs are black boxes with one fixed timing, not the macros the layout
  flow would place. Large macros are slower than ``fakeram7_256x256``, and
  their area is not counted.
* Only setup at the slow corner is checked. Hold, the fast corner and
  reset recovery are left to layout.
* RVT cells only, ABC mapping without SAT sweeping or choices, and no
  optimization across block boundaries, so cell counts and area differ
  from the layout flow's.
* A boundary model has no arcs from input to output. A path that passes
  combinationally through a unit (a ready that depends on a valid, for
  example) is timed inside the unit against the 444 ps budget on its far
  port, and the glue run sees only the two halves. OpenSTA's
  ``write_timing_model`` would keep those arcs, but it took more than
  12 minutes on ``rga_pbuf`` alone, so we do not use it.
* The models are taken at the slow corner with each block's own buffering
  and a fixed 1 fF load on every input, so the glue run does not see how
  hard a block's pins are to drive.
* The eight ``rga_integ_rd`` instances differ only in their subchannel
  index (``SUB``), which reaches nothing but the error log. They are timed
  from one body (``SYNTH_MERGE``).

Results
-------

The tables below were measured by ``make synth`` on commit ``6ec3ed4``
(Large) and by ``make synth SYNTH_BUILD=SMALL`` on commit ``0251b5f``
(Small), which adds the dispatcher's hold register, before placement at
the slow corner. Slack is the worst setup slack of the block alone, with
the port budgets above, and the glue row is the logic above the blocks
timed against their boundary models. Cells and area are per instance,
after buffering and without the RAMs, and the totals count every
instance. The worst path runs from the first name to the second.

The Small run used the same directory as the Large one, so every block
whose elaborated design is the same in both builds kept the Large result
instead of being synthesized twice (the run's log says ``unchanged``).
Those blocks take no build parameter. Their Small rows repeat the Large
figures with the Small instance counts.

Four units changed after these runs, and their unit runs give the newer
figures. ``rga_integ_fix``, ``rga_map`` and ``rga_alloc`` no longer hold a
decoder of their own (Shared RS decoder below). One ``rga_infl`` lane
takes a next job and is 165,544 cells at -605 ps
(``make synth-unit-rga_infl``). ``rga_host_axi`` waits for read
resolutions and is 39,609 cells at +299 ps, and the Large
``rga_chan_dispatch`` with its hold register, park-room counters and
backlog counters is 57,805 cells at +151.6 ps
(``make synth-unit-rga_host_axi`` and ``make synth-unit-rga_chan_dispatch``).
The ``rga_host_hazard`` and ``rga_integ_fix`` rows give those units' own
runs, which are the same on both builds, and the totals still count the
cells they had in the runs above (76,558 and 284,242 per instance).
``rga_chan`` has changed since as well. With 128 host and 64 bulk ring
slots and the merge that waits for whole fills it is 93,746 cells
(15,135.5 µm² without RAMs) at +670.4 ps, against 91,662 cells at
+690.5 ps for 64 and 32 slots on the same flow
(``make synth-unit-rga_chan``). Its rows below and the totals keep the
run above.

Large build
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 10 8 44

   * - Block
     - Instances
     - Cells
     - Area (µm²)
     - Slack (ps)
     - Worst path
   * - ``rga_csr``
     - 1
     - 16,392
     - 2,378
     - 98.7
     - ``stats.g_mode[5].read_s2_q`` to ``stats.reads_q[287]``
   * - ``rga_host_axi``
     - 1
     - 34,737
     - 5,124
     - 363.6
     - ``rd.order.tail_index_s3_q[1]`` to ``rd.order.head_q[131]``
   * - ``rga_host_hazard`` (``make synth-unit-rga_host_hazard``)
     - 1
     - 74,066
     - 10,796
     - 269.9
     - ``commit_haz[161]`` to ``haz_csr_zero_ready``
   * - ``rga_pbuf``
     - 1
     - 146,881
     - 20,438
     - 150.5
     - ``haz_pbuf_op[10]`` to ``lines.g_bank[0].line_ram/ram_read_addr[1]``
   * - ``rga_map``
     - 1
     - 333,432
     - 47,865
     - 383.0
     - ``walker.check_data_s1[418]`` to ``chan_map_rsp_ready[0]``
   * - ``rga_lzc``
     - 4
     - 298,301
     - 40,321
     - 366.4
     - ``beat_info_s[124]`` to ``parse_4k.variant_s11[191]``
   * - ``rga_enc``
     - 4
     - 203,257
     - 27,491
     - 227.0
     - ``huff.head.close_p2[60]`` to ``huff.head.run_add_p3[68]``
   * - ``rga_integ_wr``
     - 4
     - 57,662
     - 8,793
     - 702.8
     - ``enc_integ_chunk[2]`` to ``codeword_index_q[6]``
   * - ``rga_alloc``
     - 1
     - 294,876
     - 41,600
     - 195.5
     - ``sub_q[0]`` to ``free_q[229]``
   * - ``rga_chan_dispatch``
     - 1
     - 53,415
     - 8,454
     - 20.1
     - ``lz4_pool.slot_valid_q[6]`` to ``map_disp_ready``
   * - ``rga_chan``
     - 8
     - 91,359
     - 14,712
     - 729.3
     - ``return_side.meta_ring.used_q[3]`` to ``meta_expand.next_addr_q[31]``
   * - ``rga_integ_rd``
     - 8
     - 119,457
     - 16,788
     - 607.9
     - ``chan_integ_job[29]`` to ``job_fifo.slots[0][10]``
   * - ``rga_integ_fix`` (``make synth-unit-rga_integ_fix``)
     - 8
     - 43,518
     - 6,473
     - 1,277.9
     - ``pending_a_q[1]`` to ``raw_ram/ram_read_addr[0]``
   * - ``rga_lzd``
     - 8
     - 463,787
     - 55,494
     - -517.9
     - ``pick.cursor_pk[7]`` to ``pick.cursor_pk[11]``
   * - ``rga_infl``
     - 4
     - 131,834
     - 17,026
     - -628.5
     - ``g_lane[0].lane_decoder.bits.fetch_offset[0]`` to ``g_lane[0].lane_decoder.bits.fetch_offset[6]``
   * - Glue of ``rga_top``
     - 1
     - 1,098,977
     - 161,848
     - -162.7
     - ``u_front.hazard/haz_host_write_ready`` to ``u_front.host/haz_host_write_ready``
   * - Total
     - 
     - 12,490,244
     - 1,688,062
     - -628.5
     - 

Small build
~~~~~~~~~~~

The rows of ``rga_chan``, ``rga_enc``, ``rga_integ_rd``, ``rga_integ_wr``, ``rga_lzc`` and
``rga_lzd`` are the Large results, kept by the Small run. The
``rga_chan_dispatch`` row and the glue include the dispatcher's hold
register, which the Large run predates.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 10 8 44

   * - Block
     - Instances
     - Cells
     - Area (µm²)
     - Slack (ps)
     - Worst path
   * - ``rga_csr``
     - 1
     - 15,870
     - 2,332
     - 98.0
     - ``stats.g_mode[1].read_s2_q`` to ``stats.reads_q[95]``
   * - ``rga_host_axi``
     - 1
     - 34,678
     - 5,110
     - 305.8
     - ``rd.order.tail_id_ram/ram_rdata[9]`` to ``rd.order.head_q[248]``
   * - ``rga_host_hazard`` (``make synth-unit-rga_host_hazard``)
     - 1
     - 74,066
     - 10,796
     - 269.9
     - ``commit_haz[161]`` to ``haz_csr_zero_ready``
   * - ``rga_pbuf``
     - 1
     - 67,359
     - 9,274
     - 257.3
     - ``haz_pbuf_write_valid`` to ``lines.g_bank[1].line_ram/ram_read_addr[3]``
   * - ``rga_map``
     - 1
     - 326,500
     - 46,966
     - 318.8
     - ``miss.install_queue.read_index[0]`` to ``op_b[5]``
   * - ``rga_lzc``
     - 2
     - 298,301
     - 40,321
     - 366.4
     - ``beat_info_s[124]`` to ``parse_4k.variant_s11[191]``
   * - ``rga_enc``
     - 2
     - 203,257
     - 27,491
     - 227.0
     - ``huff.head.close_p2[60]`` to ``huff.head.run_add_p3[68]``
   * - ``rga_integ_wr``
     - 2
     - 57,662
     - 8,793
     - 702.8
     - ``enc_integ_chunk[2]`` to ``codeword_index_q[6]``
   * - ``rga_alloc``
     - 1
     - 274,414
     - 38,622
     - 261.1
     - ``sub_q[0]`` to ``free_q[31]``
   * - ``rga_chan_dispatch``
     - 1
     - 48,029
     - 7,667
     - 296.9
     - ``lz4_pool.slot_valid_q[5]`` to ``disp_xbar_deflate_valid``
   * - ``rga_chan``
     - 4
     - 91,359
     - 14,712
     - 729.3
     - ``return_side.meta_ring.used_q[3]`` to ``meta_expand.next_addr_q[31]``
   * - ``rga_integ_rd``
     - 4
     - 119,457
     - 16,788
     - 607.9
     - ``chan_integ_job[29]`` to ``job_fifo.slots[0][10]``
   * - ``rga_integ_fix`` (``make synth-unit-rga_integ_fix``)
     - 4
     - 43,518
     - 6,473
     - 1,277.9
     - ``pending_a_q[1]`` to ``raw_ram/ram_read_addr[0]``
   * - ``rga_lzd``
     - 4
     - 463,787
     - 55,494
     - -517.9
     - ``pick.cursor_pk[7]`` to ``pick.cursor_pk[11]``
   * - ``rga_infl``
     - 2
     - 265,692
     - 34,410
     - -622.2
     - ``g_lane[0].lane_decoder.bits.fetch_offset[0]`` to ``g_lane[0].lane_decoder.bits.fetch_offset[6]``
   * - Glue of ``rga_top``
     - 1
     - 579,179
     - 86,050
     - -145.2
     - ``u_front.hazard/haz_host_write_ready`` to ``u_front.host/haz_host_write_ready``
   * - Total
     - 
     - 6,907,791
     - 936,395
     - -622.2
     - 

Three things hold most of the cells beyond the unit budgets. ``rga_map``
and ``rga_alloc`` each contain a blind RS decoder (``rga_integ_rsdec``)
for the map-table and free-list checks, and every ``rga_integ_fix``
contains one too, so the Large build carries ten RS decoders where the
architecture has one shared decoder. The decoder alone came to 239,628
cells in an earlier ``make synth-unit-rga_integ_rsdec``. The glue is
mostly flops in the memory cluster. Of its 187,319 flops, 93,408 are the
error paths of the eight subchannels (``u_memory.g_sub[*].slice.ecc``,
11,676 each), 13,248 the crossbar slots and 10,272 the park buffers.

Shared RS decoder
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 10 8 8 8 22

   * - Block
     - Instances
     - Cells
     - Area (µm²)
     - Slack (ps)
     - TNS (ps)
     - Levels
     - Worst path
   * - ``rga_integ_rsdec_share``, ``make synth-unit-rga_integ_rsdec_share``
     - 1
     - 271,127
     - 38,989
     - 746
     - 0
     - 29
     - ``arbiter.owner_q[0]`` to ``rsdec_user_ready[5]``
   * - ``rga_integ_rsdec``, ``make synth-unit-rga_integ_rsdec``
     - inside ``rga_integ_rsdec_share``
     - 239,628
     - 33,483
     - 744
     - 0
     - 29
     - ``root_s10[3]`` to ``out_data[270]``

The design has one RS decoder, ``rga_integ_rsdec_share``, with a slot
for each requester (every subchannel's ``rga_integ_fix``, the map walker,
the free-list node check and scrub) in front of ``rga_integ_rsdec``.
Before it, each of those requesters except scrub had a decoder of its own.

.. list-table:: Decoder cells before and after sharing
   :header-rows: 1
   :widths: 16 28 28 28

   * - Build
     - Own decoders (239,628 each)
     - Shared decoder
     - Saved
   * - Large
     - 10, 2,396,280 cells
     - 271,127 (11 requesters, +746 ps)
     - 2,125,153 cells
   * - Small
     - 6, 1,437,768 cells
     - 262,808 (7 requesters, +706 ps, ``SYNTH_BUILD=SMALL``)
     - 1,174,960 cells

The shared figures come from ``make synth-unit-rga_integ_rsdec_share``,
and the decoder's own from ``make synth-unit-rga_integ_rsdec``. The slots
and the issue register cost 31,499 cells on the Large build and 23,180 on
the Small one. The Results tables above were measured before the decoder was shared,
with ten decoders in the Large build and six in the Small one, so their
totals come down by the saved cells once ``make synth`` is run again.

For layout the shared decoder goes as ``rga_integ_rsdec_bm``,
``rga_integ_rsdec_forney``, the rest of ``rga_integ_rsdec`` and the slots,
which have not been synthesized on their own yet.

Cell budgets and layout modules
-------------------------------

The specification sets a cell budget per instance, counted before
placement with the RAM macros left out: 200,000 for ``rga_lzd``, 60,000
per lane for ``rga_infl``, 150,000 for ``rga_pbuf`` and 60,000 for
``rga_host_axi``. The layout flow routes about 60,000 ASAP7 cells within
the memory of a build machine, so ``make pnr`` takes modules of at most
about 50,000 cells each, at the size at which they are laid out. A larger
unit goes through layout as its submodules and the logic of its own top,
each near or below 50,000.

Every module in the table below is larger than that on the Large build.
Its Large figures come from the run above unless a target is named. The
split column names the submodules that would be laid out on their own.
The figures in that column were measured by a ``make synth-unit`` run
that names the submodules as blocks, on the RTL of commit ``0251b5f``,
and the other splits have not been synthesized yet. For the page buffer
that run is

.. code-block:: sh

   make synth-unit TOP=rga_pbuf LIST=rtl/pbuf/pbuf.f \
     SYNTH_BLOCKS="rga_pbuf_lines rga_pbuf_stream rga_pbuf_pick rga_pbuf_offer rga_pbuf_free rga_pbuf_cmd"

which reports each submodule as a block and the rest as the glue. The
same form with ``TOP=rga_chan LIST=rtl/chan/chan.f`` and
``SYNTH_BLOCKS="rga_chan_expand rga_chan_return rga_chan_wq rga_chan_ecc_addr"``,
or ``TOP=rga_integ_rd LIST=rtl/integ/integ.f`` and
``SYNTH_BLOCKS="rga_integ_rd_pack rga_integ_rd_report"``, or
``TOP=rga_lzc LIST=rtl/lzc/lzc.f`` with its seven submodule types, gave
the split figures below. Each submodule is then timed against the port
budget on both sides, so its slack says little, and we give cells only. A module with a type parameter (``rga_fifo``,
``rga_integ_crc_check``) cannot be a black box in ``read_slang``, so it
stays in the glue. Both ``rga_integ_rd_pack`` and ``rga_chan_return`` are
still somewhat above 50,000.

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 14 44

   * - Module
     - Large cells
     - Small cells
     - Budget
     - Planned split for layout
   * - Glue of ``rga_top``
     - 1,098,977
     - 579,179
     - None
     - The logic of the three clusters, each laid out with its own submodules. In the memory cluster the error path of each subchannel (``rga_top_memory_ecc``, 11,676 flops) and the crossbar slots are the largest parts.
   * - ``rga_lzd``
     - 463,787
     - 463,787
     - 200,000
     - ``rga_lzd_stream``, ``rga_lzd_parse``, ``rga_lzd_mark``, ``rga_lzd_pick``, ``rga_lzd_seq_queue``, ``rga_lzd_sched``, ``rga_lzd_lanes``, ``rga_lzd_gather``, ``rga_lzd_restart`` and ``rga_lzd_out``
   * - ``rga_map``
     - 333,432
     - 326,500
     - None
     - The RS decoder of ``rga_map_walker``, then ``rga_map_ways``, ``rga_map_mshr``, ``rga_map_wb``, ``rga_map_walker``, ``rga_map_scan``, ``rga_map_select`` and ``rga_map_merge``
   * - ``rga_lzc``
     - 298,301
     - 298,301
     - None
     - ``rga_lzc_far`` (76,560), ``rga_lzc_near`` (37,609), the two
       ``rga_lzc_parse`` (30,457 and 30,210), ``rga_lzc_cand`` (24,675),
       ``rga_lzc_hist`` (22,828), the two ``rga_lzc_shape`` (21,007 and
       20,967), ``rga_lzc_out`` (12,534) and the rest of ``rga_lzc``
       (36,744). ``rga_lzc_far`` must be split further.
   * - ``rga_alloc``
     - 294,876
     - 274,414
     - None
     - The RS decoder of ``rga_alloc_node``, then ``rga_alloc_node``, ``rga_alloc_epoch`` and the free-stack logic of ``rga_alloc``
   * - ``rga_integ_fix``
     - 284,242
     - 284,242
     - None
     - The RS decoder, then the rest of the unit (about 44,000)
   * - ``rga_enc``
     - 203,257
     - 203,257
     - None
     - Its Deflate submodules, each below 40,000 (Encoder chapter), ``rga_enc_select``, ``rga_enc_serial`` and the two ``rga_enc_size``
   * - ``rga_pbuf``
     - 146,881
     - 67,359
     - 150,000
     - ``rga_pbuf_lines``, ``rga_pbuf_stream``, ``rga_pbuf_pick``, ``rga_pbuf_offer``, ``rga_pbuf_free``, ``rga_pbuf_cmd``, and the tags and frame state of ``rga_pbuf``
   * - ``rga_infl``
     - 131,834 (one lane)
     - 265,692 (two lanes)
     - 60,000 per lane
     - Per lane ``rga_infl_header``, ``rga_infl_decode``, ``rga_infl_bits``, ``rga_infl_exec``, ``rga_infl_literal``, ``rga_infl_out`` and ``rga_infl_restart``
   * - ``rga_integ_rd``
     - 119,457
     - 119,457
     - None
     - ``rga_integ_rd_pack`` (59,274), ``rga_integ_rd_report`` (10,184)
       and the rest of ``rga_integ_rd`` with its CRC checks (52,948)
   * - ``rga_chan``
     - 91,359
     - 91,359
     - None
     - ``rga_chan_return`` (51,407), ``rga_chan_wq`` (12,698), the four
       ``rga_chan_expand`` (3,010 each), ``rga_chan_ecc_addr`` (1,697) and
       the rest of ``rga_chan`` (13,663)
   * - ``rga_host_hazard``
     - 74,066 (``make synth-unit-rga_host_hazard``)
     - 74,066
     - None
     - ``rga_host_hazard_slots``, ``rga_host_hazard_window``, ``rga_host_hazard_park``, ``rga_host_hazard_readers``, ``rga_host_hazard_engines`` and ``rga_host_hazard_release``
   * - ``rga_integ_wr``
     - 57,662
     - 57,662
     - None
     - ``rga_integ_wr_stripe``, ``rga_integ_rsenc`` and ``rga_integ_crc``
   * - ``rga_chan_dispatch``
     - 57,805 (``make synth-unit-rga_chan_dispatch``)
     - 48,029
     - None
     - The two ``rga_chan_dispatch_pool``, and the input stages and hold
       register of ``rga_chan_dispatch``

Budgets are met by ``rga_pbuf`` and ``rga_host_axi``. ``rga_lzd`` is 2.3
times its budget and ``rga_infl`` 2.2 times the budget of one lane.

Where the RS decoder is shared as the architecture states, ``rga_map``,
``rga_alloc`` and ``rga_integ_fix`` each lose about 240,000 cells, which
leaves about 94,000, 55,000 and 44,000. The shared decoder itself is then
one module of its own, and its syndrome, key-equation
(``rga_integ_rsdec_bm``) and error-value (``rga_integ_rsdec_forney``)
stages are the natural layout modules.

Paths to fix
------------

Every group of failing endpoints is listed in the block's
``violators.rpt``. Below are all the groups of both runs except those of
``rga_lzd`` (34 groups) and ``rga_infl`` (20 groups), which are given by
their worst groups only. A figure is the Large one unless the Small one is
named, and the blocks the Small run kept have the same groups in both.

``rga_infl``, -629 to -410 ps (Small -622 ps), from ``bits.fetch_offset`` of each lane to itself, ``decode.out_total``, ``decode.check_out_next_d1``, ``header.state`` and ``restart.step_error_d1``
   The decode loop from the bit offset back to itself, 67 levels. Every
   other group starts at the same offset.
``rga_lzd``, -518 to -234 ps, from ``pick.cursor_pk``, ``parse.slow_pos_p`` and the fetch copies' read data to ``pick.cursor_pk``, ``seq_queue.head_q``, ``seq_queue.entries``, ``parse.header_f`` and the fetch copies' read addresses
   The pick's cursor loop (-518 ps), the fetch copies' read data into the
   sequence queue (-440 ps over 444 endpoints and -339 ps over 1,815), the
   parse stage to the fetch copies' read addresses (-392 ps) and the
   extension scan into ``parse.header_f`` (-364 ps).
Glue of ``rga_top``, -163 ps (Small -145 ps) over 3 endpoints, from ``u_front.hazard`` (``haz_host_write_ready``) to ``u_front.host``
   The hazard table's write ready settles late (it depends on the
   candidate placed in the same cycle), and the AXI unit decodes it before
   its own flops. The glue adds no cell, so one of the two units must
   register its side. In the current unit run of the hazard table
   (``make synth-unit-rga_host_hazard``) the write ready settles 1,458 ps
   after the edge and the victim ready 1,492 ps, and the glue has not been
   timed with that model yet.
Glue of ``rga_top``, -118 to -14 ps over 814 endpoints, from ``u_memory.dispatch`` (``map_disp_ready``) to ``u_front.jobs.read_queue``
   The dispatcher's ready depended on its pools' assignment in the same
   cycle and left the unit 1,756 ps after the edge. A job whose input stage
   is busy now waits in a hold register in ``rga_chan_dispatch``, so the
   ready comes from a flop and settles 153 ps after the edge. The Large
   glue was timed before this change. The Small glue, timed after it, has
   no failing path from the dispatcher.
Glue of ``rga_top``, -104 ps over 84 endpoints, from ``rga_chan`` (``chan_integ_job``) to ``rga_integ_rd``
   The job leaves ``rga_chan`` 409 ps after the edge, the subchannel
   slice's source select (correction resend, parked job or scheduler)
   adds about 750 ps, and ``rga_integ_rd`` needs 1,168 ps before the edge
   to work out the segment size and the bytes from the first segment on
   before its job FIFO. Computing those two values in ``rga_chan``, or a
   register after the source select, fixes it. The Small glue meets this
   path.
Glue of ``rga_top``, -53 and -4 ps (Small -104 and -4 ps), from ``u_front.hazard`` (``haz_pbuf_victim_ready``) to ``u_front.evict.fill_q`` and ``u_front.pbuf``
   The victim ready of the hazard table settles late, like the write
   ready above.

Thin margins
------------

These blocks meet timing here but keep less than 300 ps, which wires and
the clock tree will take:

* ``rga_chan_dispatch``: the Large row was measured before the hold
  register, with 20.1 ps from ``lz4_pool.slot_valid_q`` to the map-side
  ready. With the hold register, the park-room counters and the backlog
  counters, ``make synth-unit-rga_chan_dispatch`` measured 57,805 cells
  and 151.6 ps on the Large build, from ``lz4_pool.first_q`` to
  ``disp_xbar_deflate_valid`` (40 levels). The Small row has 296.9 ps and
  predates the backlog counters.
* ``rga_csr`` (98.7 ps Large, 98.0 ps Small): the statistics strobes
  (``unit_csr_strobe``) into the 48-bit counters, which ripple. ABC chose
  the ripple chain because it met the target, so a timing-driven flow can
  still resize it.
* ``rga_host_hazard`` (269.9 ps on both builds, ``make
  synth-unit-rga_host_hazard``): an op-lane request page through the
  op-lane CAM and the slot room check to the zero-range, poison and scrub
  readies, a port path with the 444 ps budget on both ends. The read port
  reaches the slot counts with 287.6 ps to spare, and register paths keep
  502.2 ps.
* ``rga_pbuf`` (150.5 ps Large, 257.3 ps Small): the op request port
  (``haz_pbuf_op``) to its ready (``pbuf_haz_op_ready``), a port path with
  the 444 ps budget on both ends.
* ``rga_alloc`` (195.5 ps Large, 261.1 ps Small): the grant ready of the
  encoder side (``alloc_enc_grant_ready``) to ``enc_alloc_req_ready``,
  again through two ports, and the free-map update from ``sub_q``.
* ``rga_enc`` (227.0 ps): the histogram counts from ``rga_lzc``
  (``lzc_enc_hist_counts``) into the code builder's copy registers.
