Synthesis and timing
====================

We synthesize the Large build on ASAP7 and time it at the slow corner
against the 450 MHz core clock (2220 ps). The flow runs before placement,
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

Measured on the Large build before placement, at the slow corner. Slack
is the worst setup slack of the block alone, positive when met, with the
port budgets above. Cells and area are after buffering and leave out the
RAMs. The rows that name a ``make synth-unit-<unit>`` target were measured
by that target alone, after the unit's area rework. All other rows were
measured by ``make synth``, which synthesizes each distinct block once, so
the count column says how many instances of ``rga_top`` share the row.
The rows of ``rga_host_hazard``, ``rga_pbuf``, ``rga_chan_dispatch``,
``rga_lzd`` and ``rga_infl`` are from the current tree. The others are
older and were not run again after the latest changes of their units. The units were still being edited
while it ran. ``rtl/top/top.f`` lacked three new files at the time
(``rga_lzd_mark``, ``rga_lzd_pick`` and ``rga_top_memory_ecc``), so the
glue was timed from a copy of the list with them added, and with
``SYNTH_REUSE=all`` against the block results of the previous run. Only
``rga_chan`` and ``rga_integ_rd`` were synthesized again. The ``rga_lzd``
row was measured alone by ``make synth-unit-rga_lzd`` after its marker
rework, so the glue paths into ``rga_lzd`` must be measured again.

.. list-table::
   :header-rows: 1
   :widths: 17 6 9 9 8 10 6 35

   * - Block
     - Count
     - Cells
     - Area (µm²)
     - Slack (ps)
     - TNS (ps)
     - Levels
     - Worst path
   * - ``rga_csr``
     - 1
     - 16,392
     - 2,378
     - 99
     - 0
     - 50
     - ``stats.g_mode[5].read_s2_q`` to ``stats.reads_q[287]``
   * - ``rga_host_axi``, ``make synth-unit-rga_host_axi``
     - 1
     - 34,737
     - 5,124
     - 364
     - 0
     - 44
     - ``rd.order.tail_index_s3_q[1]`` to ``rd.order.head_q[131]``
   * - ``rga_host_hazard``, ``make synth-unit-rga_host_hazard``
     - 1
     - 76,558
     - 10,857
     - -42
     - -246
     - 45
     - ``host_haz_read[40]`` to ``slot_q[1060]``
   * - ``rga_pbuf``, ``make synth-unit-rga_pbuf``
     - 1
     - 146,881
     - 20,438
     - 150
     - 0
     - 39
     - ``haz_pbuf_op[10]`` to ``lines.g_bank[0].line_ram`` read address
   * - ``rga_map``
     - 1
     - 100,484
     - 15,361
     - 463
     - 0
     - 44
     - ``install_queue.read_index[0]`` to ``op_b[4]``
   * - ``rga_lzc``
     - 4
     - 424,827
     - 57,586
     - 290
     - 0
     - 42
     - ``hist_beat_h[45]`` to ``hist.count_1k.counter[5004]``
   * - ``rga_enc``
     - 4
     - 52,183
     - 6,909
     - 596
     - 0
     - 33
     - ``select.mu_blk_q[4]`` to ``select.blk_product_q[27]``
   * - ``rga_integ_wr``
     - 4
     - 57,662
     - 8,793
     - 703
     - 0
     - 24
     - ``enc_integ_chunk[2]`` to ``codeword_index_q[6]``
   * - ``rga_alloc``
     - 1
     - 54,687
     - 7,725
     - 235
     - 0
     - 40
     - ``sub_q[1]`` to ``free_q[197]``
   * - ``rga_chan_dispatch``, ``make synth-unit-rga_chan_dispatch``
     - 1
     - 53,118
     - 8,399
     - 125
     - 0
     - 41
     - ``lz4_pool.slot_valid_q[7]`` to ``map_disp_ready``
   * - ``rga_chan``
     - 8
     - 91,359
     - 14,712
     - 729
     - 0
     - 31
     - ``return_side.meta_ring.used_q[3]`` to
       ``meta_expand.next_addr_q[31]``
   * - ``rga_integ_rd``
     - 8
     - 66,499
     - 9,624
     - -79
     - -134
     - 50
     - ``unit_crc_left_q[0]`` to ``beat_index_q[31]``
   * - ``rga_lzd``, ``make synth-unit-rga_lzd``
     - 8
     - 463,787
     - 55,494
     - -518
     - -694,786
     - 63
     - ``pick.cursor_pk[7]`` to ``pick.cursor_pk[11]``
   * - ``rga_infl``, ``make synth-unit-rga_infl``
     - 4
     - 131,834
     - 17,026
     - -629
     - -39,056
     - 67
     - ``bits.fetch_offset[0]`` to ``bits.fetch_offset[6]`` of lane 0
   * - Glue of ``rga_top``
     - 1
     - 312,239
     - 44,626
     - -851
     - -3,358,881
     - 7
     - ``u_memory.g_sub[3].slice.integ_rd`` (``integ_dec_beat_valid``) to
       ``u_memory.g_lzd[5].lzd`` (``integ_lzd_beat[4]``)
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
the Small one. The 9.93 million cells of ``rga_top`` below were measured
before the decoder was shared.

The blocks of ``rga_top`` came to 9.93 million cells and 1,318,000 µm²
with the glue in that run, before any RAM macro is counted, and the eight
``rga_lzd`` were 5.4 million cells and 675,000 µm² of it. With the
``rga_lzd`` row above, the eight decoders are 3.71 million cells and
444,000 µm².

Cell budgets and layout modules
-------------------------------

The specification sets a cell budget per instance, counted before
placement with the RAM macros left out: 200,000 for ``rga_lzd``, 150,000
for ``rga_pbuf`` and 60,000 for ``rga_host_axi``. The layout flow routes
about 60,000 ASAP7 cells within the memory of a build machine, so
``make pnr`` will take modules of at most about 50,000 cells each, at the
size at which they are laid out. A unit above that size goes through
layout as its submodules and the logic of its own top, each near or below
50,000.

Most units take no build parameter. Their RTL never reads the build
configuration, so ``make synth-unit-<unit>`` elaborates the same netlist
for Large and Small, and only the instance counts differ. These are
``rga_chan``, ``rga_enc``, ``rga_enc_code``, ``rga_host_hazard``,
``rga_integ_fix``, ``rga_integ_rd``, ``rga_integ_rsdec``,
``rga_integ_wr``, ``rga_lzc`` and ``rga_lzd``. The other units size their
tables from the build (frames, map entries, subchannels, Deflate lanes,
decoder requesters),
so they need their own run with ``SYNTH_BUILD=SMALL`` (for example
``make synth-unit-rga_pbuf SYNTH_BUILD=SMALL BUILD_DIR=build_small``).
Apart from the shared RS decoder, none of these runs has been made yet.

Cells are after buffering, per instance. A Large figure without a target
comes from the ``make synth`` run of the Results table.

.. list-table::
   :header-rows: 1
   :widths: 18 10 26 18 28

   * - Unit
     - Budget
     - Large
     - Small
     - Layout modules
   * - ``rga_lzd``
     - 200,000
     - 573,267 (``make synth-unit-rga_lzd``)
     - Same netlist
     - Not split yet
   * - ``rga_pbuf``
     - 150,000
     - 158,382 (``make synth-unit-rga_pbuf``)
     - Not measured
     - Not measured
   * - ``rga_host_axi``
     - 60,000
     - 34,737 (``make synth-unit-rga_host_axi``)
     - Not measured
     - Whole unit
   * - ``rga_lzc``
     - None
     - 424,827
     - Same netlist
     - Not split yet
   * - ``rga_integ_rsdec_share``
     - None
     - 271,127 (``make synth-unit-rga_integ_rsdec_share``)
     - 262,808 (``make synth-unit-rga_integ_rsdec_share SYNTH_BUILD=SMALL``)
     - Not split yet
   * - ``rga_enc``
     - None
     - 203,765 (``make synth-unit-rga_enc``, Encoder chapter)
     - Same netlist
     - Its Deflate submodules, each below 40,000 (Encoder chapter)
   * - ``rga_infl``
     - None
     - 175,678 for one lane (``make synth-unit-rga_infl``)
     - Not measured (two lanes)
     - Not split yet
   * - ``rga_map``
     - None
     - 100,484
     - Not measured
     - Not split yet
   * - ``rga_chan``
     - None
     - 91,359
     - Same netlist
     - Not split yet
   * - ``rga_integ_rd``
     - None
     - 66,499
     - Same netlist
     - Not split yet
   * - ``rga_integ_wr``
     - None
     - 57,662
     - Same netlist
     - Not split yet
   * - ``rga_host_hazard``
     - None
     - 54,970
     - Same netlist
     - Not split yet
   * - ``rga_alloc``
     - None
     - 54,687
     - Not measured
     - Not split yet
   * - ``rga_chan_dispatch``
     - None
     - 43,525
     - Not measured
     - Whole unit
   * - ``rga_csr``
     - None
     - 16,392
     - Not measured
     - Whole unit

Budgets are met by ``rga_host_axi`` only. ``rga_lzd`` is nearly three
times its budget and ``rga_infl`` about three times the 60,000 of its
chapter, and ``rga_pbuf`` is 8,382 cells over. In ``rga_pbuf``
most of what is left is the frame lookup of stage A: 256 page tags of 28
bits (7,168 flops with their enables) and two 256-way compares against
them, one for the read lane and one for the op lane, because both look a
page up in every cycle. A smaller lookup needs fewer places a page can
go, which changes how frames are chosen, so it has not been tried.

For layout, ``rga_pbuf`` splits into ``rga_pbuf_lines``,
``rga_pbuf_stream``, ``rga_pbuf_victim``, ``rga_pbuf_offer``,
``rga_pbuf_free`` and ``rga_pbuf_cmd``, with the tags and frame state of
``rga_pbuf`` itself as one more module. The run that gives each of them
its own figure is

.. code-block:: sh

   make synth-unit TOP=rga_pbuf LIST=rtl/pbuf/pbuf.f \
     SYNTH_BLOCKS="rga_pbuf_lines rga_pbuf_stream rga_pbuf_victim rga_pbuf_offer rga_pbuf_free rga_pbuf_cmd"

which reports each submodule as a block and the rest as the glue. It has
not been run on the current RTL. The units marked "Not split yet" have no
measured partition below 50,000 cells.

Paths to fix
------------

Every group of failing endpoints is listed in the block's
``violators.rpt``. The groups and what we would change:

``rga_lzd``, -1,520 to -826 ps, from ``seq_queue.read_index`` to ``sched.out_pos_sc``, ``sched.sched_lanes_plan_sc``, ``sched.consumed_sc``, ``sched.halted_sc`` and the queue indices
   The scheduler reads the queue head through the read-index mux and plans
   the lanes in the same cycle, and its consumed count steps the index.
   Keeping the next four head entries in registers (a prefetch stage in
   ``rga_lzd_seq_queue``) lets the scheduler start from flops.
``rga_lzd``, -863 to -448 ps, from ``parse.header_f`` to ``seq_queue.entries``, ``parse.state_p``, ``parse.slow_*_p``, ``parse.open_check_f``, ``parse.out_len_f`` and ``restart.span_rs``
   The decoded header feeds the length sums, the format checks, the
   redirect and the queue write in the same cycle. A register on the
   decoded lengths before the queue write fixes the queue side, and the
   error and redirect can act a cycle later with the parse stage dropping
   that cycle's work.
``rga_lzd``, -806 to -13 ps, from ``restart.seg_rs`` to ``restart.rewind_rs``, ``restart.rewind_needed_rs``, ``restart.rewind_line_rs``, ``restart.state_rs`` and ``restart.drain_rs``
   The rewind arithmetic selects the restart segment's checkpoint and end
   and works out the rewind in one cycle. It is loaded from registers after
   a four-cycle drain, so it can be spread over two of those cycles.
``rga_lzd``, -782 to -20 ps, from ``mark.window_mk`` to the marker's table registers (``window_walk_tb``, ``low_quad_walk_tb``, ``low_pair_walk_tb``, ``third_pair_walk_tb``, ``group_marks_tb``, ``group_walk_tb``)
   The table stage selects the next window's header summaries, follows
   the group chains and composes them in three levels in one cycle. A
   register after the group chains fixes it, but it adds a cycle between a
   beat and its marks, which must be paid back elsewhere on the decoder's
   path because the shaped streams have no cycle to spare against
   C(p) + 10.
``rga_lzd``, -577 ps over 2,048 endpoints, from ``lanes.lanes_gather_far_base_ln`` and the history RAM read data to ``gather.recent_ga``
   The far copy source is picked from the recent lines after the RAM read
   and a base mux. The RAM read data should be registered before the
   32-byte source select.
``rga_lzd``, -538 to -367 ps, from ``parse.slow_pos_p`` to ``parse.header_f``, ``parse.parse_mark_resume_pos`` and ``parse.slow_literal_pos_p``
   The extension scan reads 16 bytes of the stream buffer at the slow
   position and sums them in the same cycle.
``rga_lzd``, -319 to -86 ps, from ``pick.cursor_pk`` to ``pick.cursor_pk`` and ``parse.slow_match_*_p``
   The pick recurrence: the cursor's two windows of marks, the mark counts
   in seven doubling steps, the first stopping token and the cursor select.
``rga_integ_rd``, -79 ps, from ``unit_crc_left_q`` to ``beat_index_q``
   ``unit_left`` (an add of the data and CRC bytes left) feeds the piece
   size, the unit-end compare and the beat pop, which enables a 32-bit
   increment. Keeping ``unit_left`` as its own register, updated with the
   same decrements, takes the add out of the cycle, and ``beat_index_q``
   only needs the slab width (65 stripes, 7 bits).
Glue of ``rga_top``, -851 ps over 12,456 endpoints, from ``integ_rd`` (``integ_dec_beat_valid``) through the memory crossbar to ``lzd`` (``integ_lzd_beat``)
   Most of this was the decoder's own input path, which needed the beat
   before the crossbar's delay was added. Inside ``rga_lzd`` that path now
   meets its port budget, with 241 ps to spare on the worst stream class
   register. Every decoder slot of the crossbar now has its own output
   registers (``rga_top_memory_xbar_slot``), so the beat reaches the
   decoder from a flop and the ready going back
   (``lzd_integ_beat_ready`` to ``integ_dec_beat_ready``, -390 ps) stops at
   the slot. The glue has not been timed again since.
Glue of ``rga_top``, -775 ps, from ``rga_pbuf`` (``pbuf_haz_victim``) to ``rga_host_hazard``
   The victim offer was muxed from the frame tags after the sweep result in
   the same cycle and went straight into the hazard table's op lane. The
   offer's frame, kind and page now come from registers and a RAM in
   ``rga_pbuf``, and only a recheck of the frame's state is left in front
   of the port. The glue has not been timed again since.
Glue of ``rga_top``, -408 to -330 ps, from ``rga_chan`` to ``rga_integ_rd`` (``chan_integ_job``, ``chan_integ_beat``), ``rga_alloc`` (``chan_alloc_rsp``) and ``rga_map`` (``chan_map_rsp``)
   The channel's outputs settle late and the receivers decode them in the
   arrival cycle. The free-list responses now pass a register slice on
   their way to ``rga_alloc`` and the map responses one on their way to
   the front end. The job and beat outputs into ``rga_integ_rd`` are still
   unregistered.
Glue of ``rga_top``, -310 to -287 ps, from the compress lane FIFOs (``chunk_fifo``, ``head_fifo``) to ``rga_integ_wr``, and from ``rga_lzc`` (``lzc_enc_beat``) to ``rga_enc``
   The lane's FIFOs read out through their index mux into the integrity
   unit's input logic. The FIFO outputs should be registered in
   ``rga_top_compress_lane``, and ``lzc_enc_beat`` registered at the
   ``rga_enc`` input.
Glue of ``rga_top``, -176 to -59 ps, the line return (``mem_front_line_valid`` to ``dec_host_line``), the slab request merge to ``rga_alloc``, the CSR configuration to ``rga_enc`` and the write completions to ``rga_map``
   Each is one cluster-level mux or merge after a late unit output. The
   slab requests, the thresholds and the write completions now cross
   between the clusters through registers. Only the line return is left,
   and it is on the read latency budget, so its stage would cost a cycle
   of every read.
Glue of ``rga_top``, -444 ps, unused AXI and APB inputs (``s_axi_awqos``, ``s_axi_arcache``, ``apb_pprot`` and so on)
   These are not real paths. A unit input that drives nothing reported a
   slack of minus its input delay, and the boundary model turned that into
   a setup of the whole period. ``syn/time_unit.tcl`` now writes no arc for
   such inputs, but the run above predates the fix.

Thin margins
------------

These blocks meet timing here but keep less than 300 ps, which wires and
the clock tree will take:

* ``rga_host_hazard`` (39 ps): the write request port
  (``host_haz_write``) reaches ``haz_commit_ready`` and the slot state
  (``slot_q``) in one cycle. These are port paths with the 444 ps budget
  on both ends, so the glue run gives the real figure.
* ``rga_csr`` (99 ps): the 48-bit statistics counters (``stats.reads_q``)
  ripple. ABC chose the ripple chain because it met the target, so this
  is safe once a timing-driven flow resizes it.
* ``rga_alloc`` (235 ps) and ``rga_chan_dispatch`` (253 ps): the free-map
  update from ``sub_q`` and the deadline compare into the winning entry.
* ``rga_lzc`` (290 ps): the histogram counters, now one stage after the
  output record (``hist_beat_h``).
