Implementation
==============

The block is synthesized for ASAP7 by the stock OpenROAD flow at 400 MHz, a clock period of 2,500 ps. Synthesis uses the flow's Yosys script with the slang front end, and every RAM is built from the platform's ``fakeram7_2048x39`` macro inside ``pys_lpm_ram_sp``. The flow runs with its own scripts and platform files, and the project adds only a design configuration, the SDC, a timing report script, a simulation model of the macro and the scripts that lay the units out one by one, all in ``syn/``.

Running synthesis
-----------------

``make synth`` at the top of the repository calls ``make -C syn BUILD=<dir> synth``. ``FLOW_HOME`` must name the ``flow`` directory of OpenROAD-flow-scripts, and the platform files are taken from ``$PLATFORM_DIR`` below it. The target runs the flow's ``synth`` step and then ``syn/report_timing.tcl`` through the flow's ``run`` target, so the report reads the libraries and corners of the same configuration. ``NUM_CORES`` defaults to 2.

A single unit is synthesized from the same configuration and SDC by naming its module, for example ``make -C syn BUILD=<dir> DESIGN_NAME=pys_lpm_node_bank synth``. The file list stays ``rtl/pys_lpm.f`` and slang elaborates only the named top.

The outputs land under ``<dir>/results``, ``<dir>/reports`` and ``<dir>/logs``, in a folder per design:

- ``1_2_yosys.v`` and ``1_synth.odb``, the mapped netlist
- ``synth_stat.txt``, cells and area per kept module
- ``1_3_timing.rpt``, the timing report described below
- the flow's logs, each ending with its run time and peak memory

.. list-table:: Flow settings
   :header-rows: 1
   :widths: 30 25 45

   * - Variable
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The same SystemVerilog front end as the lint and elaboration builds, which reads the packages and packed structs of the RTL as written.
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Leaves technology mapping to the flow's own ABC pass, which is given the clock period.
   * - ``ADDER_MAP_FILE``
     - empty
     - Adders are mapped by ABC with the rest of the logic instead of the platform's full-adder cells.
   * - ``VERILOG_DEFINES``
     - ``-DPYS_LPM_ASAP7_MACROS``
     - Selects the macro mapping in the RAM wrapper.
   * - ``SYNTH_HIERARCHICAL``, ``SYNTH_MINIMUM_KEEP_SIZE``
     - 1, 2000
     - Modules above 2,000 gate equivalents keep their hierarchy, so the statistics give area per unit.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram7_2048x39``
     - The only macro the wrapper uses.
   * - ``CORNER``, ``CORNERS``
     - ``WC``; ``WC BC``
     - Synthesis maps to the slow corner. Both corners are read for timing, each with the macro library added.
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - A 2 um halo instead of the platform's 10 um, because a wide halo around each of 863 macros would waste much of the core. Used from floorplan on.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The fakeram macros have no layout. Used at the final merge.

RAM macro mapping
-----------------

Every RAM of the design is an instance of ``pys_lpm_ram_sp``, a single-port array with a one-cycle read. Simulation and lint use its behavioural array. When ``PYS_LPM_ASAP7_MACROS`` is defined, which only the synthesis configuration does, the wrapper tiles the array from ``fakeram7_2048x39`` instead:

- ``ceil(Width / 39)`` macros side by side make up the width. Pad bits above ``Width`` are written as zero and never read.
- ``ceil(Depth / 2048)`` rows of macros make up the depth. Address bits above bit 10 select the row, and only that row's macros get ``ce_in``.
- Every write covers the whole word, so the macro's lack of a write mask costs nothing. Column masks of the node banks and lane enables of the result memory are already separate wrappers.
- With more than one row, a register holds the row of the last read and selects the read data. It follows reads only and is reset.

The macro pins are ``clk``, ``ce_in``, ``we_in``, ``addr_in[10:0]``, ``wd_in[38:0]`` and ``rd_out[38:0]``. Its read data is defined only in the cycle after a read, and the wrapper passes that on, so ``rdata_o`` must be used in the cycle after the read and never later. The behavioural array holds its read data until the next read, so a design that broke this rule would pass in RTL simulation and fail in silicon. We ran the 24 top-level tests once on a copy of the RTL whose behavioural read data was forced to X in every cycle that did not follow a read. Every test gave the same result, and the failing ones failed in the same cycle, as with the normal model.

``syn/models/fakeram7_2048x39.v`` is our simulation model of the macro for gate-level runs. It drives ``rd_out`` to X after any cycle without a read, and an unknown enable or address destroys the whole array.

Every memory uses ``fakeram7_2048x39``. The cost is unused width, shown below.

.. list-table:: Macro arithmetic (one macro holds 79,872 bits in 3,387 um\ :sup:`2` of LEF outline)
   :header-rows: 1
   :widths: 22 14 10 12 10 16 16

   * - Memory
     - Wrapper shape
     - Wrappers
     - Tiling (columns x rows)
     - Macros
     - Bits stored
     - Bits used
   * - Node bank columns
     - 2,048 x 64
     - 320
     - 2 x 1
     - 640
     - 41,943,040
     - 82.1%
   * - Root table
     - 8,192 x 65
     - 1
     - 2 x 4
     - 8
     - 532,480
     - 83.3%
   * - Result memory lanes
     - 49,152 x 20
     - 8
     - 1 x 24
     - 192
     - 7,864,320
     - 51.3%
   * - Allocator head bits of a bank
     - 2,048 x 16
     - 20
     - 1 x 1
     - 20
     - 655,360
     - 41.0%
   * - Allocator head bits of the result memory
     - 2,048 x 96
     - 1
     - 3 x 1
     - 3
     - 196,608
     - 82.1%
   * - Total
     -
     - 350
     -
     - 863
     - 51,191,808
     - 74.3%

The 863 macros take 2.92 mm\ :sup:`2` of outline. The result memory is the poorest fit because a 20-bit lane leaves 19 bits of every word empty. Each lane is written on its own, so two entries cannot share a word of a macro that has no write mask.

Macro choice
~~~~~~~~~~~~

The platform has single-port ``fakeram7`` and ``fakeram`` macros (one port, no write mask) and ``fakeregfile`` macros (one read and one write port, with a bit mask). ``fakeram7_2048x39`` is the only one deeper than 512 words. We compared every single-port shape against each memory. The tables list the ones that come close, with the outline area from the LEF and the footprint including the 2 um halo of ``MACRO_PLACE_HALO``. The ``fakeram`` shapes were compared by outline only, and their timing was not looked at.

.. list-table:: Node bank columns, 320 wrappers of 2,048 x 64
   :header-rows: 1
   :widths: 26 14 12 16 16 16

   * - Macro
     - Tiling
     - Macros
     - Outline (mm\ :sup:`2`)
     - With halo (mm\ :sup:`2`)
     - Bits used
   * - ``fakeram7_2048x39`` (used)
     - 2 x 1
     - 640
     - 2.168
     - 2.656
     - 82.1%
   * - ``fakeram_256x64``
     - 1 x 8
     - 2,560
     - 1.798
     - 2.440
     - 100%
   * - ``fakeram7_128x64``
     - 1 x 16
     - 5,120
     - 1.849
     - 2.716
     - 100%
   * - ``fakeram7_256x32``
     - 2 x 8
     - 5,120
     - 1.798
     - 2.911
     - 100%

A 64-bit column of two 39-bit macros leaves 14 of every 78 bits unused. ``fakeram_256x64`` fills every bit and saves 17% of outline, but only 8% (0.22 mm\ :sup:`2`) once the halo is counted, and it needs four times as many macros, an 8-to-1 read multiplexer and a row register in each of the 320 columns. We keep ``fakeram7_2048x39`` until the design has been placed, because 2,560 macros would be the larger risk to floorplan and placement. It is the first choice to revisit after placement.

.. list-table:: Other memories
   :header-rows: 1
   :widths: 22 24 12 10 14 14 10

   * - Memory
     - Macro
     - Tiling
     - Macros
     - Outline (mm\ :sup:`2`)
     - With halo (mm\ :sup:`2`)
     - Bits used
   * - Root table, 8,192 x 65
     - ``fakeram7_2048x39`` (used)
     - 2 x 4
     - 8
     - 0.027
     - 0.033
     - 83.3%
   * - Root table
     - ``fakeram7_256x34``
     - 2 x 32
     - 64
     - 0.024
     - 0.038
     - 95.6%
   * - Result memory, 8 lanes of 49,152 x 20
     - ``fakeram7_2048x39`` (used)
     - 1 x 24
     - 192
     - 0.650
     - 0.797
     - 51.3%
   * - Result memory
     - ``fakeram7_256x32``
     - 1 x 192
     - 1,536
     - 0.539
     - 0.873
     - 62.5%
   * - Result memory
     - ``fakeram_512x8``
     - 3 x 96
     - 2,304
     - 0.404
     - 0.867
     - 83.3%
   * - Allocator head bits, 20 of 2,048 x 16 and 1 of 2,048 x 96
     - ``fakeram7_2048x39`` (used)
     - 1 x 1 and 3 x 1
     - 23
     - 0.078
     - 0.095
     - 46.4%
   * - Allocator head bits, folded to 128-bit words
     - ``fakeram_256x128``
     - 1 x 1 and 1 x 6
     - 26
     - 0.037
     - 0.047
     - 100%
   * - Allocator head bits
     - ``fakeram_512x8``
     - 2 x 4 and 12 x 4
     - 208
     - 0.037
     - 0.078
     - 100%

- The root table stays on ``fakeram7_2048x39``. Every smaller shape needs 64 macros or more and is larger with its halo.
- The result memory stays on ``fakeram7_2048x39``, which has the smallest footprint once the halo is counted. Two entries per word would need 40 bits, one more than the macro holds, and a write mask, because a next-hop change writes one entry. ``fakeregfile_128x64`` has the mask and could hold two entries per word in 1,536 macros (0.431 mm\ :sup:`2` of outline, 0.714 with the halo), which saves 10% for eight times the macros.
- Each allocator sequencer has its own head-bit store of 2,048 rows. A bank row holds 16 bits, so 23 of every 39 bits of its macro are unused. The store already reads a row before it writes one bit back, so it could hold eight bank rows in a 128-bit word at no cost in cycles. With ``fakeram_256x128`` the 21 stores would take 26 macros and 0.047 mm\ :sup:`2` with the halo instead of 0.095, and the sweep after reset would cover 256 rows in a bank store and 1,536 in the result store. This needs the folded addressing in ``pys_lpm_alloc_head_bits``, a second macro in the tiling of ``pys_lpm_ram_sp``, its simulation model and its LEF and Liberty files in the configuration. It is the cheapest of the macro savings and is not yet built.

Update side of the memories
---------------------------

The first full synthesis showed one gate driving the address pins of all 192 result memory macros straight from the update bus. Every memory wrapper now takes its update request into a register and performs it in a later cycle, as its port contract allows, so the bus logic ends at flops and each macro pin is driven from a register through one lookup multiplexer.

.. list-table:: Update register copies
   :header-rows: 1
   :widths: 26 26 48

   * - Memory
     - Copies
     - Macros behind one copy
   * - Node bank
     - one per column (16)
     - 2, the two macros of the column
   * - Result memory
     - one per lane (8)
     - 24, the macro rows of the lane
   * - Root table
     - one
     - 8, all of the table

Each copy loads only the requests in which its column or lane takes part. Synthesis merges flops with the same inputs, and a plain copy per column would be folded back into one register. The copies differ in their load enables, so they stay apart, and columns that a write does not touch keep their old contents. The lookup address still reaches the same pins through the multiplexer in front of each column or lane. It comes from a lookup pipeline register and now fans out to 16 multiplexers in a bank and 8 in the result memory.

The shared request fields of the bus (row, mask and write data) still fan out to the update registers of every memory, about 330 flops for each row bit. That net ends at flops and gets a buffer tree at placement.

Constraints
-----------

``syn/constraints.sdc`` defines one clock and budgets every other port against it.

.. list-table:: Port constraints (ps)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Ports
     - Constraint
     - Maximum
     - Minimum
   * - ``clk_i``
     - clock ``clk``, period
     - 2,500
     - 2,500
   * - every input except ``clk_i``, ``rst_ni`` included
     - input delay
     - 500
     - 50
   * - every output
     - output delay
     - 500
     - 0

The neighbouring blocks are assumed to launch and capture every port with a register on ``clk_i`` and to spend up to a fifth of the cycle outside the block. The minimum input delay of 50 ps stands for the shortest outside path, and outputs must hold until the capture edge at the far end.

``rst_ni`` is asserted asynchronously and released by the chip's reset synchronizer on ``clk_i``. Its release is timed like any other input, which gives recovery and removal checks at every flop. There is no false path and no other timing exception.

Timing report
-------------

``report_timing.tcl`` loads ``1_synth.odb`` and reports both corners without placement, so every wire has zero load and the clock is ideal. It disables recovery and removal checks, because the reset net has no buffers until placement and its slew would hide every real path. The placed design checks them. It then runs ``repair_design`` in memory to resize drivers that synthesis left too weak for their load. The netlist on disk is not changed. Without placement no buffer is inserted, so a net that fans out to many macro pins still shows a slew of several nanoseconds, and such a path must be read as logic depth up to that net plus a buffer tree still to come.

``1_3_timing.rpt`` lists:

- the worst setup and hold slack per corner, before and after the resizing
- the total negative slack and every failing endpoint at WC
- the ten worst setup paths at WC, with fanout, load and slew
- the worst setup path ending in each top-level instance
- the 50 worst endpoints and three hold paths at BC
- cells, macros and LEF outline area per top-level instance, and the cell usage

Hold slack before clock tree synthesis is for reference only. ``make synth`` ends with ``check-report``, which fails the target when the report lacks one of these sections, one of the eight worst-slack figures or the area total. Modules below the keep size are merged into their parent, and cells that end up in ``pys_lpm_top`` itself are counted as ``top``. These hold the lookup intake, the completion queue and the node bank port logic.

Results
-------

The figures below were measured by ``make synth`` on the full-size design (``pys_lpm_top`` from ``rtl/pys_lpm.f``) with two cores, on a machine shared with other builds. Timing is at the slow corner (WC) before placement, with an ideal clock and no wire load. Every figure comes from ``1_3_timing.rpt``, ``synth_stat.txt`` and the flow's logs of that run.

Run 1 was made on the design with a sequencer per allocator memory and list collapse, before bitmap shrink and the split of the update engine.

.. list-table:: Run 1, timing summary (ps)
   :header-rows: 1
   :widths: 50 25 25

   * - Check
     - WC
     - BC
   * - Worst setup slack, as synthesized and after resizing
     - +189.4
     - +1,378.3
   * - Total negative setup slack
     - 0
     -
   * - Failing setup endpoints
     - 0
     -
   * - Worst hold slack, ideal clock
     - 31.1
     - -1.9

Resizing changed 103 drivers and did not move the worst slack. It left 266 slew and 255 capacitance violations on nets that only buffering at placement can fix. The negative hold slack at BC is a write-data flop of a node bank column that drives a macro pin directly against the macro's 50 ps hold time. Hold is repaired after clock tree synthesis.

.. list-table:: Run 1, worst setup path into each unit at WC
   :header-rows: 1
   :widths: 18 41 41 10

   * - Unit
     - Start
     - End
     - Slack (ps)
   * - ``u_engine``
     - ``u_engine/node_q[87]``
     - ``u_engine/conv_q[154]``
     - 189.4
   * - ``u_alloc``
     - ``u_alloc.u_front/u_place/round4_q[1]``
     - ``u_alloc.g_mem[9].u_seq/u_range/count_q[2]``
     - 379.7
   * - ``u_copy``
     - ``u_copy/src_q[0]``
     - ``u_copy/queue_units_q[6]``
     - 703.4
   * - ``u_lookup``
     - ``rd_out[21]`` of a macro of ``g_bank[17]``
     - ``u_lookup.gen_stage[17].u_stage/state_o[48]``
     - 780.5
   * - ``g_bank``
     - ``u_copy/src_q[0]``
     - ``g_bank[6].u_bank.col_wdata_q[182]``
     - 810.1
   * - ``u_result``
     - ``u_copy/src_q[0]``
     - ``u_result.lane_row_q[117]``
     - 842.2
   * - ``u_arb``
     - ``u_copy/src_q[0]``
     - ``u_arb/eng_pend_q[2]``
     - 1,058.4
   * - ``u_regs``
     - ``u_copy/src_q[0]``
     - ``u_regs/engine_stall_q``
     - 1,065.5
   * - ``u_root``
     - ``u_copy/src_q[0]``
     - ``u_root/held_index_q[12]``
     - 1,117.4
   * - output ports
     - ``u_alloc.g_mem[13].u_seq/state_q[3]``
     - ``s_axis_cmd_tready_o``
     - 1,457.7
   * - ``u_cmd``
     - ``u_alloc.g_mem[13].u_seq/state_q[3]``
     - ``u_cmd/u_queue.entry_q[1][124]``
     - 1,651.9

The worst path is the list-to-bitmap conversion of the update engine, 48 cells from ``node_q`` to ``conv_q`` (``pys_lpm_upd_list_conv``). It has the least margin for wire delay after placement. The ten worst paths all belong to it.

.. list-table:: Run 1, cells and area by unit
   :header-rows: 1
   :widths: 34 16 18 10 22

   * - Unit (instance)
     - Standard cells
     - Standard-cell area (um\ :sup:`2`)
     - Macros
     - Macro area (um\ :sup:`2`)
   * - Lookup pipeline (``u_lookup``)
     - 238,043
     - 28,711.8
     - 0
     - 0
   * - Allocator (``u_alloc``)
     - 215,015
     - 25,517.2
     - 23
     - 77,900.5
   * - Update bus arbiter (``u_arb``)
     - 197,451
     - 17,448.4
     - 0
     - 0
   * - Update engine (``u_engine``)
     - 170,656
     - 19,377.9
     - 0
     - 0
   * - Array copier (``u_copy``)
     - 43,023
     - 5,644.0
     - 0
     - 0
   * - Root table (``u_root``)
     - 34,223
     - 5,848.7
     - 8
     - 27,095.8
   * - Register block (``u_regs``)
     - 8,839
     - 1,325.7
     - 0
     - 0
   * - Result memory (``u_result``)
     - 7,864
     - 708.4
     - 192
     - 650,299.8
   * - Command intake (``u_cmd``)
     - 4,844
     - 673.3
     - 0
     - 0
   * - Node banks (``g_bank``, 320 wrappers)
     - 320
     - 14.0
     - 640
     - 2,167,665.9
   * - Top level
     - 94,602
     - 15,511.2
     - 0
     - 0
   * - Total
     - 1,014,880
     - 120,780.6
     - 863
     - 2,922,962.0

The design has 88,190 flops. The arbiter grew to 197,451 cells because each of its 22 targets selects a whole request, 1,024 bits of write data included, from every source that can reach it, one port of each allocator sequencer among them. Most of those cells are AND-OR multiplexer cells (AO21 and AND2) and buffers.

.. list-table:: Run 1, run time and memory
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Wall time
     - Peak memory
   * - Yosys read and elaboration
     - 26 s
     - 0.38 GB
   * - Yosys synthesis and mapping
     - 1 h 47 min
     - 16.3 GB
   * - Netlist to OpenDB
     - 1 min 27 s
     - 2.98 GB
   * - Timing report
     - about 14 min
     - 4.2 GB

ABC took 58 of the 107 minutes of Yosys. The peak memory of Yosys rose from 4.9 GB in earlier runs to 16.3 GB, which is close to what a 24 GB machine can give one job while others run.

Run 2 was made on the design with bitmap shrink and the split update engine, before the allocator sequencer was split. Yosys took 1 h 40 min with a peak of 16.3 GB and gave 1,039,762 cells, macros included. As synthesized, the worst setup slack was +209.1 ps at WC and +1,384.0 ps at BC, and the worst hold slack with an ideal clock 31.1 ps (WC) and -1.9 ps (BC). After resizing the worst setup slack stayed +209.1 ps at WC with no failing endpoint, on the same list-to-bitmap conversion path, now from ``u_engine/u_walk/node_o`` to ``u_engine/u_walk/conv_o``. The standard cells took 123,286.5 um\ :sup:`2`, with 191,324 cells in the engine, 215,201 in the allocator, 197,451 in the update arbiters and 241,433 in the lookup pipeline, and the 863 macros were unchanged.

Run 3 was made on the design with the allocator sequencer split, group moves and the copier's source stage, which is the design as it stood before the internal error sources, the reserve restore, the conversion moves, the registered conversion counts and the AND-OR arbiters were added (see Unit runs for the last two). Yosys took 2 h 36 min on a machine shared with six other builds, with a peak of 15.1 GB.

.. list-table:: Run 3, timing summary (ps)
   :header-rows: 1
   :widths: 50 25 25

   * - Check
     - WC
     - BC
   * - Worst setup slack, as synthesized and after resizing
     - +204.3
     - +1,382.1
   * - Total negative setup slack
     - 0
     -
   * - Failing setup endpoints
     - 0
     -
   * - Worst hold slack, ideal clock
     - 31.1
     - -1.9

Resizing changed 104 drivers and did not move the worst slack. The worst path is again the list-to-bitmap conversion, 47 cells from ``u_engine/u_walk/node_o[87]`` to ``conv_o[154]``. The worst path into each other unit has at least 638 ps of slack: the allocator's range queue (``u_alloc.g_mem[9].u_seq/u_range/head_q`` to ``count_q``, +638.6 ps), the copier (+684.6 ps), the lookup pipeline from a macro's read data (+852.7 ps), the node bank and result memory update registers from the copier (+855.6 and +855.8 ps), the arbiters (+1,095.4 ps), the register block (+1,116.1 ps) and the root table (+1,154.4 ps).

.. list-table:: Run 3, cells and area by unit
   :header-rows: 1
   :widths: 34 16 18 10 22

   * - Unit (instance)
     - Standard cells
     - Standard-cell area (um\ :sup:`2`)
     - Macros
     - Macro area (um\ :sup:`2`)
   * - Lookup pipeline (``u_lookup``)
     - 237,186
     - 28,676.1
     - 0
     - 0
   * - Allocator (``u_alloc``)
     - 233,680
     - 27,303.0
     - 23
     - 77,900.5
   * - Update engine (``u_engine``)
     - 207,531
     - 23,245.8
     - 0
     - 0
   * - Update bus arbiter (``u_arb``)
     - 197,451
     - 17,448.4
     - 0
     - 0
   * - Array copier (``u_copy``)
     - 42,973
     - 5,646.3
     - 0
     - 0
   * - Root table (``u_root``)
     - 34,223
     - 5,848.7
     - 8
     - 27,095.8
   * - Register block (``u_regs``)
     - 8,554
     - 1,318.0
     - 0
     - 0
   * - Result memory (``u_result``)
     - 7,864
     - 708.4
     - 192
     - 650,299.8
   * - Command intake (``u_cmd``)
     - 4,844
     - 673.3
     - 0
     - 0
   * - Node banks (``g_bank``, 320 wrappers)
     - 320
     - 14.0
     - 640
     - 2,167,665.9
   * - Top level
     - 94,411
     - 15,491.5
     - 0
     - 0
   * - Total
     - 1,069,037
     - 126,373.6
     - 863
     - 2,922,962.0

Run 4 was made on the design as it stands. ``make synth`` took 1 h 6 min with two cores, on a machine running layouts beside it. Yosys took 59 minutes with a peak of 5.5 GB, well below the 15 to 16 GB of runs 1 to 3, and gave 1,015,088 cells, macros included.

.. list-table:: Run 4, timing summary (ps)
   :header-rows: 1
   :widths: 50 25 25

   * - Check
     - WC
     - BC
   * - Worst setup slack, as synthesized and after resizing
     - +122.4
     - +1,363.9
   * - Total negative setup slack
     - 0
     -
   * - Failing setup endpoints
     - 0
     -
   * - Worst hold slack, ideal clock
     - 31.1
     - -1.9

The worst path now runs from a node bank's response tag (``g_bank[3].u_bank/up_rsp_tag_o[1]``) through the update bus arbiter to the engine's bus request register (``u_engine/u_access/bus_req_o[804]``). The list-to-bitmap conversion, the worst path of runs 1 to 3, is no longer the worst path of the engine. The worst path into the allocator has +300.2 ps, into the copier +819.8 ps and into the lookup pipeline, from a macro's read data, +843.0 ps.

.. list-table:: Run 4, cells and area by unit
   :header-rows: 1
   :widths: 34 16 18 10 22

   * - Unit (instance)
     - Standard cells
     - Standard-cell area (um\ :sup:`2`)
     - Macros
     - Macro area (um\ :sup:`2`)
   * - Allocator (``u_alloc``)
     - 253,547
     - 30,332.8
     - 23
     - 77,900.5
   * - Update engine (``u_engine``)
     - 240,897
     - 27,040.4
     - 0
     - 0
   * - Lookup pipeline (``u_lookup``)
     - 238,670
     - 28,839.3
     - 0
     - 0
   * - Node banks (``g_bank``)
     - 118,280
     - 17,755.8
     - 640
     - 2,167,665.9
   * - Update bus arbiter (``u_arb``)
     - 57,272
     - 5,663.4
     - 0
     - 0
   * - Array copier (``u_copy``)
     - 43,388
     - 5,674.0
     - 0
     - 0
   * - Root table (``u_root``)
     - 34,247
     - 5,805.4
     - 8
     - 27,095.8
   * - Register block (``u_regs``)
     - 8,958
     - 1,335.5
     - 0
     - 0
   * - Result memory (``u_result``)
     - 7,848
     - 718.6
     - 192
     - 650,299.8
   * - Command intake (``u_cmd``)
     - 5,245
     - 716.9
     - 0
     - 0
   * - Top level
     - 6,736
     - 1,036.9
     - 0
     - 0
   * - Total
     - 1,015,088
     - 124,919.1
     - 863
     - 2,922,962.0

Unit runs
~~~~~~~~~

Single units were synthesized with ``make -C syn synth BUILD=<dir> DESIGN_NAME=<module> NUM_CORES=1``, from the same configuration and SDC as the full design. The SDC budgets every port of the named module, so a unit's own inputs and outputs get the 500 ps of the block's ports, which stands for the logic of the neighbouring unit. Everything else is read as for the full design: slow corner, before placement, ideal clock, after resizing. Cells and area are standard cells.

.. list-table:: Unit runs at WC
   :header-rows: 1
   :widths: 20 10 42 14 14

   * - Module
     - Worst setup slack (ps)
     - Worst path (start, end, cells)
     - Cells
     - Area (um\ :sup:`2`)
   * - ``pys_lpm_upd_engine``, before the conversion register
     - +124.5
     - ``u_walk/node_o[88]`` to ``u_walk/conv_o[149]``, 47
     - 206,401
     - 23,167.1
   * - ``pys_lpm_upd_engine``
     - +159.4
     - input ``bus_rsp_valid_i`` to ``u_apply.u_shrink/left_q[443]``, 41
     - 205,027
     - 23,078.6
   * - ``pys_lpm_alloc``
     - +752.2
     - ``g_mem[17].u_seq/u_range/head_q[0]`` to ``g_mem[17].u_seq/u_range/end_q[18]``, 37
     - 234,327 and 23 macros
     - 27,269.7
   * - ``pys_lpm_alloc_seq``, bank sequencer
     - +920.4
     - ``u_range/head_q[0]`` to ``u_range/count_q[1]``, 35
     - 10,492 and 1 macro
     - 1,236.7
   * - ``pys_lpm_copy``
     - +942.1
     - input ``copy_i[1039]`` to ``last_row_q[15]``, 23
     - 43,095
     - 5,648.1
   * - ``pys_lpm_upd_arb``, previous arbiter
     - not yet reported
     - not yet reported
     - 106,373
     - 10,765.3
   * - ``pys_lpm_upd_arb``, shared bus row
     - not reported
     - not reported
     - 57,302
     - 5,666.0

The timing report of the previous arbiter was still running when these figures were recorded, and that of the shared bus row was stopped (see below), so both rows give the Yosys statistics (``synth_stat.txt``) only. None of the other units has a failing path. The engine, allocator and copier were taken from the design that run 2 does not yet cover (split allocator sequencer and group moves), the engine both before and after the change below. They also predate the move of the engine's path registers to ``pys_lpm_upd_path``, of its allocation record to ``pys_lpm_upd_blocks``, of its command state machine to ``pys_lpm_upd_control`` and of each sequencer's head-bit RAM into ``pys_lpm_alloc_links``. These moves change no logic, but the walk's paths now lie below ``u_path`` and the command state below ``u_control``, and no unit run has been repeated since. The sequencer row is of the design as it stands. Its worst path into the reported free count (``u_counts`` ``gain_q``, ``loss_q`` and ``report_q``) has +1,118.8 ps, and the unit without that count had 10,177 cells, 1,192.2 um\ :sup:`2` and +838.5 ps. Hold at BC is +12.2 ps, from the head-bit sweep row into the macro. The allocator row also predates the placement counts and reservations (``pys_lpm_alloc_resv``) and the bank key tree, which add 20 reserved counts of 20 bits and 20 spares of 18 bits, and no synthesis has been run on them.

List-to-bitmap conversion
^^^^^^^^^^^^^^^^^^^^^^^^^

The conversion of a full list node into a bitmap node counted, per quarter and child code, the list entries below the quarter and added the count to the list node's base in one cycle. That path was the worst of runs 1 and 2 and of the engine alone. ``pys_lpm_upd_list_conv`` now registers the counts (``below_q``) in ``StInfo``, and ``conv_q`` takes the bitmap node in ``StDecode`` as before. ``node_q`` is loaded only by a node read and holds through both states, and the conversion asserts that its input is stable in the cycle after the counts are taken. No engine state was added, so every command takes the cycles it took before. The engine unit test gives the same cost figures (64.3 cycles per command on average, 113 at worst, with the root table and result memory busy 74.4 percent).

The worst path inside ``u_walk`` is now the first half of the conversion, ``node_o[87]`` to ``u_list_conv/below_q[32]`` at +547.1 ps, so the conversion has left the 50 worst endpoints of the engine. The engine's worst path is now an input path. ``bus_rsp_valid_i`` starts at its 500 ps budget and runs through the answer decode of ``u_access`` and the plan decode of ``u_plan`` to the load enable of the shrink unit's ``left_q``. Fifteen of its 41 cells are buffers, nine of them in series on one net of high fanout, which placement will replace by a tree. In the full design that input comes from the answer logic of the update arbiters. The same path had +376.8 ps in the unit run before the change and +305.8 ps in run 2, and its slack moves with the mapping of the plan decode.

Update arbiters
^^^^^^^^^^^^^^^

This section describes the previous arbiter, with one request path per memory. It has since been replaced by the shared bus row of the memories section, which has not been synthesized yet.

Each of the 22 arbiters selected a whole request from its three sources with a case on the picked index, and the answers to the engine and the copier went through a priority chain over the 22 memories. The arbiters now:

- select each memory's request with an AND-OR of the one-hot pick
- cut write data to the memory's width (160 bits for the result memory, 65 for the root table) and read data likewise, since the wrappers use no more and answer zero above it
- build the engine and copier answers as an AND-OR over the memories, which is exact because each of them takes answers from one memory at a time
- give the copier no path to the root table, which it never addresses (``copy_not_root_a``)
- step the round robin with a wrap instead of a 32-bit modulo

The bus protocol, the round-robin order and every port are unchanged, and the arbiter proof of ``make formal`` (``upd_arb``, unbounded) passes on the new arbiter. The old arbiter could not be synthesized alone. Its Yosys run grew past 10 GB in the technology mapping of the 132 modulo operators of the round robin before constant folding, and was stopped. Its figure is therefore the 197,451 cells and 17,448.4 um\ :sup:`2` of ``u_arb`` in runs 1 and 2, where it was kept as its own module. The new arbiter has 106,373 cells, 46 percent fewer, and Yosys peaked at 0.58 GB. Of those cells 40,058 are ``BUFx2`` buffers on the pick and answer nets, and most of the rest are AO22, AO21, AO221 and AO32 cells.

A further cut would need a protocol change. Every bank wrapper already selects its update register's input per column, so it could take the write data of the three sources directly and select by the source tag. The arbiter would then drop its 20 copies of the 1,024-bit write data, about 40,000 cells, but the wrapper's update port and the bus record would change.

Shared update bus row
^^^^^^^^^^^^^^^^^^^^^

The engine and the copier now share one bus row, selected by ``row_owner_q``, and each allocator sequencer reaches its own memory over a 64-bit link path, as the memories section describes. The unit synthesis (``make -C syn synth BUILD=<dir> DESIGN_NAME=pys_lpm_upd_arb NUM_CORES=1``) gives 57,302 cells and 5,666.0 um\ :sup:`2`, against 106,373 cells and 10,765.3 um\ :sup:`2` for the previous arbiter, 46 percent fewer. Yosys took 2 min 46 s and peaked at 0.36 GB.

- 29,608 of the cells are ``BUFx2`` buffers, and 60 are flops.
- The row select itself needs about 1,060 two-way selects (``AO22``).
- Most of the other AND-OR cells (14,100 ``AO22``, 6,221 ``AO221`` and 4,135 ``OR4``) belong to the answers to the engine and the copier, each an AND-OR of 1,024 bits over the memories, which this change leaves as they were.

The timing report (``1_3_timing.rpt``) gave no figure. OpenSTA had not returned the first worst slack, as synthesized, after 37 minutes, and we stopped it, as happened with the previous arbiter. The worst setup slack of the shared row is therefore not known. A standalone OpenSTA run on the same netlist with the slow corner alone had not returned it after four minutes either.

The wrappers now choose between the bus row and the link port where their update registers load, which adds one multiplexer input per column or lane. They have not been synthesized alone, and the full design has not been synthesized with the shared row.

Earlier runs
~~~~~~~~~~~~

Before the memories took their update registers, the result memory failed by 2.0 ns at the address pins of its 192 macros, and the update engine failed by 5.9 ns in its node decode. Both were fixed in the RTL. The run after those fixes, on the earlier allocator, gave 715,905 cells, 92,475 um\ :sup:`2` of standard cells, 856 macros and +141.3 ps of worst setup slack as synthesized.

Gate-level checks
-----------------

Two targets run the synthesized netlist (``1_2_yosys.v``) with our macro model from ``syn/models``. They run outside CI, need ``FLOW_HOME`` for the platform's cell models and Liberty files, and take the netlist of a finished ``make synth`` in the same ``BUILD`` or the file named by ``NETLIST``. A third target runs the same testbench on the RTL, so a netlist failure can be told from a testbench fault.

.. list-table:: Gate-level targets
   :header-rows: 1
   :widths: 22 30 20 28

   * - Target
     - Simulator and cells
     - Flops and macro words at start
     - Stimulus
   * - ``gate-reset``
     - Icarus with the platform's RVT cell models and ``empty.v``
     - unknown
     - reset for 4 cycles with every input idle, then 64 cycles
   * - ``gate-test``
     - Verilator, two-state, each cell replaced by its Liberty function
     - random (``GATE_SEED``, default 1)
     - vectors from the reference model, about 2,900 cycles
   * - ``gate-rtl``
     - Verilator on ``rtl/pys_lpm.f`` with ``PYS_LPM_ASAP7_MACROS`` and assertions
     - random (``GATE_SEED``)
     - the same vectors

Reset check
~~~~~~~~~~~

``make -C syn BUILD=<dir> gate-reset`` fails if ``res_valid_o``, ``s_axis_cmd_tready_o``, ``m_axis_cpl_tvalid_o``, ``pready_o``, ``pslverr_o``, ``irq_o`` or ``table_version_o`` differs from its reset value in a reset cycle, or if one of them or ``m_axis_cpl_tlast_o`` is unknown in any cycle. The platform models keep the pessimism of their UDPs, which is what this check needs, so it stays in Icarus.

Top-level test
~~~~~~~~~~~~~~

``dv/gate/gate_vectors.cpp`` reads a route case in the format of ``dv/tests/cases`` (``gate_netlist.txt`` by default, or ``GATE_CASE``) and feeds it to the reference model of ``dv/model``, which gives every completion and every lookup result. The testbench ``syn/gate_test_tb.v`` drives only the ports of ``pys_lpm_top`` and:

- releases reset and sends the lookups of the first batch at once, before the sweep has finished
- sends each batch of commands back to back as soon as ``s_axis_cmd_tready_o`` allows, and compares every completion beat with the model
- waits for the last completion and for ``table_version_o`` to reach the model's version, then sends the next lookups in consecutive cycles
- checks each result and that it appears exactly 46 cycles after its lookup, and fails on an unknown control output, a missing or extra completion or result, a missing or short vector file, or a time-out

The default case loads the walk-through table, host and IPv6 routes in VRF 4095, then replaces a route, deletes present and absent prefixes, and checks 17 lookups across four table versions. It takes about 2,900 cycles, most of them waiting for the allocator sweep after reset. The target fails if the simulation does not print ``PASS``, exits with an error or runs past ``GATE_TIMEOUT`` (1,200 s).

Icarus needs about 10 s a cycle on the full netlist, which would be about 8 hours for this test, so ``gate-test`` runs in Verilator. With the cells as a library of small modules, Verilator had taken 3.4 GB before it stopped at a port list of the netlist, less than half way through the file. A flattening read in Yosys passed 9 GB while still parsing. ``syn/gate_netlist.py`` therefore rewrites the netlist as text:

- Every standard cell instance becomes a continuous assignment of its output function from the platform's RVT Liberty files at the slow corner.
- Every flop gets a register of its own, clocked on its clock pin and set or cleared on the edges of its asynchronous pins, because the netlist declares every cell output as a wire.
- Module hierarchy, net names and macro instances stay as they are. Attributes are dropped.
- Lines over 4,000 characters are wrapped, because Verilator refuses a line of more than 40,000 tokens and the netlist has port lists of 250,000 characters.

The script stops on a cell that is not in the Liberty files, a cell without a function (a latch or clock gate), an unconnected cell input, or a flop whose clear and preset are both driven. The flop model reacts only to the edges of clear and preset, so it is exact only while one of them is held inactive by a tie cell. Every one of the 23,151 set-reset flops of run 2 has one tied off.

We compared the Liberty functions of the 75 cell types used in run 2 with the platform's Verilog models once, in Icarus. The 73 combinational types were driven through every input combination, and the two flop types through 4,000 random steps with one of clear and preset held inactive. No output differed. This comparison is not part of a make target.

The simulation is two-state, so ``gate-test`` cannot see an unknown value, and that check stays with ``gate-reset``. The macro model drives X in every cycle that does not follow a read. With ``--x-assign unique`` that X becomes a random value fixed at start, so a read consumed a cycle late still returns wrong data. The C++ is compiled with ``-O0`` (``GATE_OPT``) in two jobs (``GATE_JOBS``), because the simulation itself takes under a minute. Verilator's DFG optimizer stays on. On run 2, ``-fno-dfg`` cut the Verilator step from 22 to 17 minutes of CPU but gave 37 percent more C++ (647 MB in 732 files) and 523 warnings of circular logic, and the compile is the longer step.

Results
~~~~~~~

The first netlist run was of run 2 (``NETLIST`` set to its ``1_2_yosys.v``), with the steps of ``gate-test`` run one by one. The machine was shared with a full synthesis and was swapping during the Verilator step.

.. list-table:: gate-test on the run 2 netlist
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Time
     - Peak memory
   * - Rewrite by ``gate_netlist.py`` (1,038,899 cells of 75 types, 89,096 flops)
     - 28 s
     - 18 MB
   * - Verilator, 474 MB of C++ in 524 files
     - 1,316 s of CPU, 39 minutes elapsed
     - 8.1 GB
   * - C++ compile, ``-O0``, two jobs
     - 1,136 s of CPU, 28 minutes elapsed
     - 1.1 GB per job
   * - Simulation
     - 49 s
     - 69 MB

It passed, with 11 completions and 17 results matching the model in 2,857 cycles, and passed again with ``GATE_SEED=2``. The Verilator step needs 22 minutes of CPU on one core and the C++ build 19 minutes of CPU over two jobs. On the shared machine the steps took 68 minutes in all, and a run on an idle machine has not been timed. The peak memory is that of the Verilator step, because the C++ build starts after Verilator has exited.

``make -C syn gate-rtl`` passed with the same counts, in 2,857 cycles as on the run 2 netlist, and in 2,884 cycles once the internal error sources of the engine and allocator were merged. It takes 5 to 9 minutes depending on load, with a peak of 0.8 GB.

On the netlist of run 3 (the design with the split allocator sequencer and group moves), ``make -C syn NETLIST=... gate-test`` ran end to end as one target and passed with the same 11 completions and 17 results in 2,857 cycles. It took 42 minutes from the rewrite to the result on a machine running CI beside it. ``gate-reset`` passed on the same netlist in 42 minutes, about 30 of them for the Icarus compile.

On the netlist of run 4, the design as it stands, ``make -C syn gate-reset`` passed in 9 min 34 s with a peak of 11.3 GB, the control outputs known in the 4 reset cycles and the 64 after. ``make -C syn gate-test`` then passed with 11 completions and 17 results matching the model in 2,868 cycles, in 19 min 3 s from the rewrite to the result with a peak of 8.6 GB.

``gate-reset`` passed on the netlist of run 1. Icarus took about 28 minutes to compile the netlist, with a peak of 10.3 GB, and about 12 minutes to load and simulate the 68 cycles.

Layout
------

The full design has about a million cells and 863 macros, far past the 40,000 cells up to which the stock flow takes a block whole, so ``make pnr`` lays it out unit by unit. Every unit goes from RTL to a routed layout on its own, with the configuration and SDC of ``make synth`` and its module named as ``DESIGN_NAME``. ``syn/layouts.txt`` lists the layouts, one row per module with logic of its own:

- A leaf unit, or a unit whose children stay together under about 40,000 cells, is laid out whole (the allocator sequencer with its range queue, ready blocks, links and head-bit macro, the command intake with its FIFO).
- A unit whose parameters change its logic is laid out once per kind. The allocator sequencer is laid out for a bank (``MemIndex`` 0) and for the result memory (``MemIndex`` 20). The 20 walk stages differ only in the stage number they compare, and stage 10 is laid out.
- A unit past 40,000 cells is laid out without the children that have rows of their own (the word ``without`` and the child modules in its row). ``syn/glue.tcl`` elaborates the unit with those children as black boxes and removes them, so that their pins become ports of the unit. ``syn/glue_prune.py`` then drops every port that only passes a signal between ports, because such a net is a wire between two children with no logic to lay out. What is left is the unit's own logic, with a port for each signal it exchanges with a child. The lookup pipeline has no logic of its own, and its row says so instead of running the flow.
- The update arbiter is laid out at a reduced size, with four banks instead of twenty (``NumBanks`` 4). It keeps every kind of master and target (engine, copier, allocator links, banks, result memory and root table), so only the width of its answer AND-OR (6 memories instead of 22) and of its target compares is smaller. The full arbiter has about 47,000 input bits, and OpenSTA keeps an arrival tag per input delay and compares them in one hash bucket, so its first timing update on the full arbiter had not returned after 37 minutes.

Each layout runs the flow through ``finish`` and then ``syn/pnr_check.tcl`` on ``6_final.odb``, with the clock propagated, the parasitics extracted by the flow (``6_final.spef``) and recovery and removal checked. ``syn/pnr_unit.sh`` fails the layout unless the check gives, each exactly once, a clock period equal to that of the SDC, a worst setup and hold slack of zero or more at WC and at BC, no unrouted signal net and no violation left by the detailed router. A flow that stops, a missing report or an unreadable figure fails it too. The status file of the layout holds the verdict and the figures, and ``7_paths.rpt`` the worst paths. ``make pnr`` runs every row and the two gate-level checks on the netlist of ``make synth``, two jobs at a time (``PNR_JOBS``) and each layout on two cores (``NUM_CORES``), and fails if any of them fails. The two gate-level checks run one after the other, as one of the jobs. Two jobs fit a 24 GB machine, because the detailed router of a wide unit took up to 9.4 GB and ``gate-reset`` 11.3 GB. Three layouts beside a synthesis did not fit, and the kernel stopped routers of 7.7 to 9.4 GB. ``make -C syn pnr-<layout>`` runs one row.

Every port of a unit keeps the budgets of the block's ports (500 ps of the cycle outside the unit, a minimum input delay of 50 ps, a minimum output delay of 0 ps), which stand for the logic of the neighbouring unit. So a path from one unit into another is timed in each layout against those budgets, and as a whole only by ``make synth``, before placement. A combinational unit between registers of other units (``pys_lpm_upd_node_info``, ``pys_lpm_upd_plan``) gets 1,500 ps for what has a whole cycle in the design.

The port delays are referred to the ideal clock edge, while the clock inside a layout arrives 150 to 590 ps after it. An input that reaches a flop through little logic therefore needs about that latency of delay in front of the flop to meet hold, and reset removal needs the same at every flop. The repair after clock tree synthesis adds it as hold buffers. They stand for the clock latency of the neighbouring unit, which the SDC does not model, and they are the largest cell count of several layouts.

.. list-table:: Layout settings
   :header-rows: 1
   :widths: 30 25 45

   * - Variable
     - Value
     - Reason
   * - ``IO_PLACER_H``, ``IO_PLACER_V``, ``PLACE_PINS_ARGS``
     - M4 and M6, M5 and M7, a pin at every track
     - A unit alone has a pin for every bit of its ports, up to 22,000 on the wide update paths.
   * - ``CORE_UTILIZATION``
     - 40, or lower where the pins need a longer edge
     - ``pnr_unit.sh`` counts the port bits of the synthesized unit and lowers the utilisation until the core edge holds 25 pins per micron. A small core keeps the clock tree and the hold delay short.
   * - ``CORE_UTILIZATION``, ``PLACE_PINS_ARGS``, ``IO_CONSTRAINTS``, ``CTS_CLUSTER_SIZE``, ``CTS_CLUSTER_DIAMETER``
     - 20, a free track between pins, the clock pin in the middle of the left edge, clusters of 50 sinks and 100 um, for the own logic of the update walk
     - About 3,200 of its 3,840 registers take an input port through one or two gates and gain 7,700 hold buffers in all. With a pin at every track the buffers beside the 2,800 pins of the left edge found no horizontal track, and global routing overflowed there. The larger clusters take a level off the clock tree and 40 ps off its latency.
   * - ``CTS_BUF_LIST``
     - ``BUFx12f_ASAP7_75t_R`` for the node bank
     - The registers of the node bank lie in a strip 446 um long between the macro rows, so every clock path is about 450 um. A tree of BUFx12f reaches them 57 ps sooner than the flow's BUFx24 tree (533 against 590 ps at WC, in a clock tree synthesis rerun on the placed node bank) and needs 6,651 hold buffers instead of 7,435. Larger clusters, a shorter buffer distance and level balancing did no better.
   * - ``PLACE_DENSITY``
     - 0.30 for the allocator sequencers
     - The logic fills a fifth of the column beside the macros. At the platform's 0.60 it gathered in the middle at 50 to 60 percent, and most detailed-router violations were M2 spacing at cell pins there.
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/hold.tcl``
     - The repairs after clock tree synthesis and global routing may use the platform's hold buffers (``HB1xp67`` to ``HB4xp67``, otherwise excluded with every ``xp`` cell), which give the delay with a third of the cells of ``BUFx2``, and may add as many buffers as the unit has cells. At the flow's default of 20 percent the repair stops the flow.
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - The hold repair aims 10 ps above zero, because the extracted wires of the final layout take some of the margin it saw.
   * - ``DIE_AREA``, ``CORE_AREA``, ``MACRO_PLACEMENT_TCL``, ``IO_CONSTRAINTS``
     - per unit with macros
     - The memories place their macros as arrays of facing pairs around pin channels (``syn/macro_array.tcl``), with the standard-cell rows cut inside the arrays of the node bank and the root table so that registers gather between the macro rows, and the clock pin beside them (``syn/clock_pin.tcl``). The allocator sequencers stand their 166.6 um macros in a row at the left edge (``syn/place_macros.tcl``), with no die pins on the edges beside the row, because pins routed across a macro have only M6.
   * - ``SKIP_REPORT_METRICS``
     - 1 for the update arbiter
     - Every timing update of the arbiter takes minutes, for the reason above. The flow's step reports are left out, and ``pnr_check.tcl`` still times the final layout.

Layout results
~~~~~~~~~~~~~~

The layouts were run one row at a time with ``make -C syn pnr-<layout>`` or ``layout-<layout>``, up to six at once on a machine with 8 cores and 24 GB beside a full synthesis, so ``make pnr`` has not been run as one target. "As it stands" in the table means that the unit's RTL, glue and settings have not changed since its run. "Earlier settings" means a run before the settings of the table above were complete (before ``syn/hold.tcl``, the pin spacing or the macro floorplans), which was not repeated. Slacks are in ps, from ``7_check.rpt``, and every passing layout has a clock period of 2,500 ps, no unrouted net and no router violation.

.. list-table:: Layouts
   :header-rows: 1
   :widths: 20 18 22 10 10 10 10

   * - Layout
     - Run on
     - Result
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``update_build``
     - as it stands
     - synthesis misses, not laid out
     - -240.4 (synthesis)
     -
     -
     -
   * - ``update_arbiter``
     - as it stands
     - stopped in global placement
     -
     -
     -
     -
   * - ``copier``
     - earlier settings
     - routing not finished
     -
     -
     -
     -
   * - ``root_table``
     - earlier settings
     - router stopped for memory
     -
     -
     -
     -
   * - ``list_conversion``
     - as it stands
     - routing not finished
     -
     -
     -
     -
   * - ``result_memory``
     - not run
     -
     -
     -
     -
     -
   * - ``node_bank``
     - before its clock tree setting
     - router stopped for memory
     -
     -
     -
     -
   * - ``node_info``
     - as it stands
     - pass
     - 94.4
     - 50.0
     - 816.3
     - 50.0
   * - ``update_move``
     - earlier settings
     - router stopped for memory
     -
     -
     -
     -
   * - ``update_shrink``
     - earlier settings
     - not finished
     -
     -
     -
     -
   * - ``walk_stage``
     - earlier settings
     - pass
     - 390.3
     - 19.1
     - 1,340.7
     - 21.2
   * - ``alloc_seq_bank``
     - as it stands
     - pass
     - 225.0
     - 92.7
     - 1,004.1
     - 26.3
   * - ``alloc_seq_result``
     - as it stands
     - pass
     - 286.1
     - 82.1
     - 1,064.9
     - 33.5
   * - ``alloc_front``
     - as it stands
     - not finished
     -
     -
     -
     -
   * - ``reclaim``
     - as it stands
     - pass
     - 751.4
     - 49.9
     - 1,383.2
     - 33.6
   * - ``alloc_resv``
     - as it stands
     - pass
     - 160.8
     - 43.4
     - 883.0
     - 32.1
   * - ``update_plan``
     - as it stands
     - pass, figures not kept
     -
     -
     -
     -
   * - ``update_collapse``
     - as it stands
     - pass
     - 585.0
     - 117.6
     - 1,036.4
     - 83.1
   * - ``update_split``
     - as it stands
     - pass
     - 43.3
     - 98.6
     - 779.5
     - 73.8
   * - ``update_steps``
     - as it stands
     - pass
     - 606.4
     - 108.0
     - 1,098.0
     - 77.9
   * - ``update_access``
     - as it stands
     - not finished
     -
     -
     -
     -
   * - ``update_finish``
     - as it stands
     - routing not finished
     -
     -
     -
     -
   * - ``update_restore``
     - as it stands
     - pass
     - 736.6
     - 20.7
     - 1,149.9
     - 23.4
   * - ``update_blocks``
     - as it stands
     - pass, figures not kept
     -
     -
     -
     -
   * - ``update_control``
     - as it stands
     - pass
     - 1,179.4
     - 33.7
     - 1,628.9
     - 29.6
   * - ``registers``
     - as it stands
     - pass
     - 1,059.4
     - 33.5
     - 1,566.7
     - 28.3
   * - ``intake``
     - as it stands
     - pass
     - 1,650.9
     - 13.3
     - 1,847.9
     - 28.6
   * - ``result_stage``
     - as it stands
     - pass
     - 596.1
     - 14.0
     - 1,365.2
     - 30.9
   * - ``command_in``
     - as it stands
     - pass
     - 883.3
     - 24.3
     - 1,429.2
     - 31.3
   * - ``completion_out``
     - as it stands
     - pass
     - 1,116.0
     - 47.8
     - 1,609.9
     - 44.7
   * - ``update_walk``
     - as it stands
     - router stopped for memory
     -
     -
     -
     -
   * - ``update_apply``
     - earlier settings
     - stopped for memory
     -
     -
     -
     -
   * - ``update_path``
     - as it stands
     - pass
     - 987.1
     - 30.5
     - 1,267.7
     - 28.2
   * - ``update_engine``
     - as it stands
     - routing not finished
     -
     -
     -
     -
   * - ``allocator``
     - as it stands
     - pass
     - 932.2
     - 40.5
     - 1,233.9
     - 42.3
   * - ``lookup_pipeline``
     - as it stands
     - pass, no own logic
     -
     -
     -
     -
   * - ``top``
     - as it stands
     - pass
     - 1,423.0
     - 56.5
     - 1,464.6
     - 26.7

The layouts that fail or did not finish:

- ``node_bank`` met hold after clock tree synthesis, with 7,435 hold buffers (43 percent of its cells) at a register clock latency of 579 ps at WC and 412 ps at BC. Global routing had no overflow. The detailed router left 3,211 violations after its first iteration, in 62 minutes, and was stopped by the kernel for memory at 8.7 GB in its second, with 2,393. The BUFx12f clock tree was set after that run and was run only through clock tree synthesis and the hold repair.
- ``update_walk`` (own logic) went through global routing with no overflow, setup +4.4 ps and hold +20.2 ps after the repair, with 7,720 hold buffers on 19,636 cells. Its detailed router was stopped twice by the kernel for memory, at 7.7 GB and at 9.4 GB, the second time at 30 percent of its first iteration with 2,593 violations.
- ``list_conversion`` went from 35,630 violations after the first pass of the detailed router to 231 after the ninth, in about 4.5 hours on two cores, and the run was stopped in the tenth, so it has no final figures. Global routing had no overflow, and most violations of the first iteration were M2 end-of-line spacing at cell pins.
- ``update_arbiter`` (four banks) has 22,413 port bits, so ``pnr_unit.sh`` set its utilisation to 2.6 percent. Its global placement spent 81 minutes in the routability loop with a weighted congestion never below 1.26, and then diverged (``GPL-0305``). On earlier settings it reached routing, where the router was stopped for memory, and a timing probe after clock tree synthesis gave -11.8 ps at WC from ``row_owner_q`` to ``eng_req_ready_o`` and -68.7 ps of hold at BC. That path now has 315.5 ps of logic at synthesis instead of 470.4 ps, which no layout has confirmed.
- ``update_build`` misses its port budgets already at synthesis, by 240.4 ps at WC from ``plan_i`` to ``write_o`` (1,740 ps of logic against the 1,500 ps between the budgets), so it has not been laid out. The unit is 57,000 cells, laid out whole.
- ``root_table``, on earlier settings, had 5,290 violations in the second iteration of the detailed router, still rising, when the router was stopped for memory at 13.5 GB.
- ``copier``, on earlier settings, needed 25,786 hold buffers and its routing did not finish.
- ``update_move``, on earlier settings, had its router stopped for memory. ``update_shrink`` did not finish.
- ``update_apply`` (own logic, 13,601 port bits, 4,361 gates and 2 flops) grew too large for the machine on earlier settings, in the flow and not in the glue step (which takes 56 MB). It has not been run since.
- ``result_memory`` has not been run. ``alloc_front`` and ``update_access`` were started on the settings as they stand and have no result.
- ``update_engine`` (own logic, 7,733 port bits, 2,283 gates and 1 flop) had 45 router violations left after seven iterations on its stubborn tiles, and ``update_finish`` was in the second iteration of its detailed router, when the runs were stopped, so neither has final figures.

The detailed router took 1.4 to 9.4 GB per layout on two cores, about 3 GB for every 10 percent of the first iteration on the walk's own logic, so the kernel stopped the largest router whenever the machine ran short. The runs that the kernel stopped have not been repeated alone.

The own logic of each "without" row was compared gate for gate with the unit minus its children, after the same Yosys mapping and optimization passes: 7,476 gates and 3,840 flops for the update walk, 4,361 gates and 2 flops for the update apply unit, 2,283 gates and 1 flop for the update engine.

CI run time
-----------

``.ci/run`` runs ``make -j$(nproc) -k test mutants formal lint elab``. Every job of the run takes a slot of that one make, so the run keeps about as many jobs as the machine has cores:

- Each Verilator model is written as split C++ files (``--output-split 20000 --output-split-cfuncs 5000``, set in ``dv/verilator.mk``). Verilator only writes the C++, and the recipe then runs the generated makefile through ``$(MAKE)``, so the compile of the top-level model and of each unit testbench takes slots from the job server. Run alone, a build uses ``JOBS`` compile jobs.
- Each unit testbench is a target of its own (``unit-lookup`` and so on).
- ``dv/tests/run_list.sh`` writes the top-level list as a makefile with one target per test, and ``dv/mutants/run.sh`` does the same for the mutant table. Under a parent make they share its slots, and run alone they take ``TEST_JOBS`` or ``MUTANT_JOBS``.
- Each proof of ``formal/Makefile`` is a target, so the six proofs run side by side.

The top-level model and its longest test, ``memory_exhausted``, are the critical path. The top-level tests go first on the command line, and when ``test`` or ``test-top`` is a goal the unit testbenches and the mutants wait for the top-level model (target ``top-model``), so that its compile shares the job slots only with the proofs, lint and elaboration. The wait ignores a failed model build, which the run of ``test-top`` then reports. The ``-k`` keeps the run going after a failure, so that one run reports every failure.

Compile options
~~~~~~~~~~~~~~~

Fast code (evaluation) is compiled at ``-O2`` and slow code (construction and initial values, run once) at ``-O0``. The lookup bench keeps ``-O1``. Mutant builds use ``-O1`` throughout, because each runs only a short test. We compared the top-level model built three ways:

.. list-table:: Top-level model build, CPU seconds
   :header-rows: 1
   :widths: 50 25 25

   * - Build
     - CPU
     - C++ files
   * - Unsplit at ``-O2``, before this change (earlier CI runs)
     - about 1,200, all in one compile job
     - one large file
   * - Split, fast code ``-O2``, slow code ``-O0``
     - 679
     - 113
   * - Split, fast code ``-O1``, slow code ``-O0``
     - 461
     - 113

The ``-O1`` build saves 218 CPU seconds of compile, once per CI run. The top-level tests take about 5,600 CPU seconds, so ``-O1`` pays only if it slows them by less than 4 percent, which we did not measure. We kept ``-O2`` for fast code. The Verilator step itself takes about 45 CPU seconds of the 679. An edit of one testbench file was seen to rebuild the whole model (about 9 CPU minutes), so a testbench edit does not rebuild in seconds as the generated makefile might suggest.

Mutants
~~~~~~~

Each mutant copies the tree, applies its line and builds only its unit testbench. A mutant's row in ``dv/mutants/mutants.tsv`` can name the seed or the test that kills it (``alloc SEEDS=1``, ``engine TESTS=walkthrough:11``). These were found by running each killed mutant's unit test, test by test or seed by seed, up to its first failure. Every mutant still runs against its own unit test, and the listed survivor (M21) and the mutants proved by eqy (M05, M06) run the whole test.

M34 runs seed 3 of the allocator test alone (``alloc SEEDS=3``). Seeds 1 and 2 pass it in full, and seed 3 kills it at once through the ``policy_known_a`` assertion. Run with ``run.sh --one M34`` in an empty build folder, it took 256 CPU seconds with the three seeds and 154 with seed 3, the build included.

The mutants share a ``ccache`` cache with ``CCACHE_BASEDIR`` set to the mutant folder, so that the paths of each copy hash alike. It saves little, because a one-line change alters the root header of the Verilator model, which every split file includes. The second engine mutant (M19) hit the cache for 3 of its 33 compiles and took 91 CPU seconds, against 98 for the first (M18) with an empty cache. The mutants of a unit therefore no longer wait for the first one to fill the cache, which only delayed the proofs of M05 and M06. Built at ``-O0``, M19 took 110 CPU seconds, so mutant builds stay at ``-O1`` and each mutant costs about one build of its unit testbench.

The nine allocator mutants took 944 CPU seconds in all with ``make -j2 MUTANT_UNITS=alloc mutants``. In earlier CI runs an allocator mutant built one large file at ``-O2`` for about 15 minutes. The two equivalence proofs run after their mutants' copy tests and are the longest mutant steps. The proof of M05 took 604 CPU seconds (719 elapsed) with ``prove.sh``, 100 partitions of which 64 are the entries of ``ring_q``. Grouping those entries into one partition (``group ring_q*``) made a single induction that had not finished its base case after three minutes, so the partitions stay as they are.

Reduced sizes
~~~~~~~~~~~~~

A test list line can carry plusargs after the seed name, and the tests below run in CI at the size given there. ``make test-long`` runs them at full size from ``dv/tests/long_list.txt``, together with the engine unit bench's full-size churn (``make -C dv/unit/engine run-long``). A release runs ``make test-long``. Each reduced test makes the same checks on fewer commands or routes.

.. list-table:: Tests reduced in CI (CPU seconds)
   :header-rows: 1
   :widths: 24 28 20 14 14

   * - Test
     - CI size
     - Full size
     - CI
     - Full
   * - ``alloc_churn_group``
     - 4,000 churn commands
     - 20,000
     - 340
     - about 660
   * - ``random_mixed``
     - 1,000 commands
     - 2,000
     - 42
     - 142
   * - ``density_even``
     - 4,096 routes
     - 16,384
     - 72
     - 244
   * - ``memory_exhausted``
     - fill, then 32 and 4,096 deletes
     - fill, then every route deleted
     - 866
     - 1,195

The full-size density of ``density_even``, the figure given in the README, therefore comes from ``make test-long``. We also tried 1,000 churn commands for ``churn_ipv4``, ``churn_fresh_ipv4``, ``churn_fresh_ipv6`` and ``churn_bank_busy``. These tests spend most of their time loading their table or bank, so they saved only 20 to 60 CPU seconds each, and ``churn_fresh_ipv6`` then no longer reached its list-to-bitmap and bitmap-to-list events. They keep their own sizes (145, 168, 250 and 205 CPU seconds), and so does ``churn_bank_full`` (300), a known failure whose reason gives the figures of its full churn.

``memory_exhausted`` fills the memory until inserts are refused (28,101 inserts on the design as it stands), makes the register and completion status checks of a full memory and deletes 32 routes one at a time. It then deletes the tables of the first VRFs in the model's order, 4,096 routes in CI (``+commands=4096``), and every route in ``make test-long``. The audit at the end checks that the reachable, free and held units of every bank and of the result memory add up to the total and that the free lists hold the free count, so it finds a unit that any delete fails to return, whatever the number of deletes. Only the check that the table of a full memory can be emptied completely is left to ``make test-long``. In CI it passed in 866 CPU seconds and 3,273,273 cycles, 3,015,455 of them in the fill. The full size passed on the same model in 1,195 CPU seconds and 4,765,062 cycles, both runs with ``run_list.sh`` on the shared machine. It is still the longest test of the run.

The tests that measure a stated target (``measure_latency``, ``measure_updates``, ``density_bgp``) run at the target's own conditions. Some other tests spend most of their time filling a bank, and a smaller fill would no longer reach the state they check. They stay at full size in CI:

- ``review_reserve_restore`` fills a bank down to its reserve block, 323 CPU seconds.
- ``alloc_returning_tail_bank`` fills a bank, about 270 CPU seconds.
- ``review_early_bank`` loads a bank with small tables, 137 CPU seconds.

``measure_updates`` takes 358 CPU seconds and ``density_bgp`` about 270. The figures marked "about" are estimated from the cycle count, at 4,000 cycles per CPU second, the rate that the fill-type tests with a logged CPU time ran at. The top-level model runs at 1,000 to 5,000 cycles per CPU second, slower when lookups and audits are on.

Shared fills
~~~~~~~~~~~~

Two fills ran more than once in CI. ``reg_no_memory_irq`` made the fill of ``memory_exhausted`` again only to read the error registers, the interrupt and the CNT_CMD counters and to reach every completion status on a full memory. Those checks now run in ``memory_exhausted`` between its fill and its deletes, and ``reg_no_memory_irq`` was removed. The removal and conversion moves of one family now share one bank fill (``move_removal_conversion_ipv4``, ``move_removal_conversion_ipv6``), and the tests on their own fills run in ``make test-long``. The move of leaf groups cannot join them, because its leaf nodes and the removal node both need their first leaf array in the filled bank, and only the first leaf array placed is sure to get it.

.. list-table:: CPU seconds of the tests that shared a fill, from ``run_list.sh``
   :header-rows: 1
   :widths: 50 25 25

   * - Test
     - Before
     - After
   * - ``reg_no_memory_irq``
     - 511
     - removed
   * - ``move_removal_ipv4`` and ``move_conversion_ipv4``
     - 171 and 140
     - 174
   * - ``move_removal_ipv6`` and ``move_conversion_ipv6``
     - 155 and 159
     - 169

The shared fills later failed under the placement rule of the specification, and the separate removal and conversion tests ran in CI again beside them for a while. The shared fills were then rewritten for that rule and pass (``move_removal_conversion_ipv4`` and ``move_removal_conversion_ipv6`` move the conversion group from bank 8 to 18 and from bank 3 to 6), so the four separate tests run only in ``make test-long`` again, and the shared tests are their CI size. Before that the CI list was about 790 CPU seconds shorter. ``memory_exhausted`` with the added checks passed in 880 CPU seconds and 3,615,089 cycles, 2,470 cycles more than before. Note that its runs alongside the comparison above, one on each model, reached the 1,200-second time-out of ``run_list.sh`` during the deletes (716 and 720 CPU seconds), because the machine ran at a load average of 15 to 18.

``move_removal_conversion_ipv6`` now stops at its set-up check when the two groups under test sit in different banks, since one fill cannot force both moves. It fails there in 30 CPU seconds instead of 169, with the same error. ``move_removal_conversion_ipv4`` passes that check and still fails at its end (178 CPU seconds, 653,507 cycles).

We also ran the passing move tests with no lookups until the last fill round. They checked a third of the lookups and took 4 to 18 percent less CPU time (164 and 167 seconds for the shared tests and 151 and 146 for ``move_groups_*``, against 174, 169, 184 and 175 with lookups). That is at most about 100 CPU seconds for the four, within the spread of runs on the loaded machine, so the fill keeps its lookups.

Measured times
~~~~~~~~~~~~~~

Each step was measured once on its own with ``/usr/bin/time`` or, for the top-level tests, with the CPU time that ``run_list.sh`` writes into each log. The machine had 8 cores and was shared with other builds and long test runs, so elapsed times were 1.5 to 3 times the CPU times and only the CPU times are given. The two columns differ only for the steps changed since the timed runs below, and the other steps were not measured again.

.. list-table:: CPU seconds per CI step
   :header-rows: 1
   :widths: 34 16 16 34

   * - Step
     - Before
     - Now
     - Note
   * - ``make lint``
     - 103
     - 103
     -
   * - ``make elab``
     - 92
     - 92
     -
   * - Unit testbench builds
     - 780
     - 780
     - lookup 212, copy 185, alloc 188, engine 129, regs 37, cmd 29
   * - Unit testbench runs
     - 432
     - 432
     - alloc 194, engine 140, copy 54, lookup 31, regs 8, cmd 5
   * - Top-level model build
     - 679
     - 679
     - about 45 of it in Verilator, on one core
   * - Top-level tests at CI sizes
     - about 6,050
     - about 5,570
     - ``memory_exhausted`` 1,195 to 866, ``move_removal_conversion_ipv6`` 169 to 30
   * - ``make formal``
     - 368
     - 368
     - longest proof ``node_bank``, 343 s elapsed
   * - ``make mutants``, builds and runs
     - about 2,900
     - about 2,800
     - M34 256 to 154
   * - ``make mutants``, proofs of M05 and M06
     - about 1,200
     - about 1,200
     - M05 604, M06 taken as the same
   * - Total
     - about 12,600
     - about 12,000
     -

The top-level figure before is that of the list as it stands, with ``memory_exhausted`` at full size and the four separate removal and conversion tests, which were taken back into the list after the timed runs (about 680 CPU seconds). The earlier estimate of the mutants came from their build and run times and did not count the proofs.

Two full runs of ``.ci/run`` were timed before these changes, each on a clean clone with an empty HOME, and neither on an otherwise idle machine:

- On six of the eight cores (``taskset -c 2-7``), on the design as it lands apart from the four separate move tests: 2,151 seconds (36 minutes). Its last 40 minutes overlapped the two-core run below on the other two cores. ``memory_exhausted`` took 1,206 CPU seconds and started only after the 10-minute top-level build, so the top-level build and that test alone were about 30 minutes of the run.
- On two cores (``taskset -c 0,1``), on the design before the shared update row, the placement rule and the ten bank-fill move tests: 6,425 seconds (107 minutes), every step passed. For its first hour the other six cores ran up to eight further builds and test runs, which share memory bandwidth and caches with it.

We expected the following of the run before timing it:

- Critical path. The top-level model builds beside the proofs, lint and elaboration only (about 560 CPU seconds), about 45 seconds in Verilator and 3 to 4 minutes in all on eight cores. ``memory_exhausted`` follows at 3.27 million cycles, 13 to 15 minutes at the 3,800 to 4,100 cycles per CPU second seen so far, so it ends after 17 to 19 minutes. The proofs of M05 and M06 end at about the same time, since each waits for the model, a copy testbench build (about 2.5 minutes) and the copy test (about a minute) and then takes about 10 minutes.
- Eight cores. The run is bound by its CPU time, about 12,000 / 8 seconds or 25 minutes, and we expect 26 to 29 minutes with the tail of the last long jobs.
- Two cores. The run is bound by its CPU time, about 100 minutes at full use of both cores, under 120 but well above the 75 minutes wanted. The two-core run above took longer than its CPU time alone would give, partly because of the load on the other six cores.

The largest costs left are the mutant builds and runs (about 2,800 CPU seconds), the twelve bank-fill tests (about 1,870, each filling a bank with about 10,000 inserts), the two equivalence proofs (about 1,200) and the fill of ``memory_exhausted`` (about 800). A bank fill cannot be shortened by the backdoor. The RAM models accept a write (``pys_lpm_ram_poke``), but the free counts, the list heads and the ready blocks of the allocator are flops with read exports only, so blocks taken off the free lists by a backdoor write would break the accounting that every audit checks. A smaller fill would leave blocks of the size under test free. The engine does not start the walk of a command before the one ahead of it has completed and freed its blocks, so more commands in flight would not shorten a fill either.

Two runs of ``.ci/run`` were then timed on the design as it lands, each on a clean clone with an empty HOME, at the same time on the two halves of the machine. Every other process of the machine was held off cores 0 and 1 for the whole of the two-core run.

- On two cores (``taskset -c 0,1``): 5,686 seconds (95 minutes), every step passed, with 69 top-level tests and no unexpected failure, every mutant killed, proved equivalent or listed, and all six proofs. The top-level tests took 5,680 CPU seconds, the largest ``memory_exhausted`` (771), ``alloc_returning_tail_bank`` (315), ``alloc_churn_group`` (296), ``review_reserve_restore`` (295) and ``measure_updates`` (292). This run was of the commit before the last documentation changes, which touch no file that CI builds or runs.
- On six cores (``taskset -c 2-7``), on the last commit: 1,969 seconds (33 minutes), every step passed. Its first 24 minutes overlapped the two-core run, and the other six cores also ran other builds and tests.

So the two-core run stays under the 120-minute limit by 25 minutes, not by the wide margin that a slower two-core machine would need, and the six-core run misses half an hour by 3 minutes. We expect about 26 to 28 minutes on eight idle cores, which the last CI landing (1,784 seconds) matches. The costs to cut next are the eleven bank-fill move tests (1,636 CPU seconds in the two-core run), the mutant builds and the two equivalence proofs.

What was not run
----------------

- ``make pnr`` as one run. Its layouts were run row by row, on the configurations the Layout results give, and several did not finish (Layout results).
- A layout of the design as one block, or of any unit together with its neighbours, so no path that crosses a unit boundary has been timed with wires and a clock tree.
- Setup timing of the full-size arbiter alone. Its unit synthesis finished, but the timing report did not. The arbiter is timed inside the full design by run 4.
- Unit synthesis of the units not listed under unit runs, and of the old update arbiter (stopped, see above).
- A list of the setup paths at the fast corner. Only its worst slack is reported.
