Implementation
==============

The block is synthesized for ASAP7 by the stock OpenROAD flow at 400 MHz, a clock period of 2,500 ps. Synthesis uses the flow's Yosys script with the slang front end, and every RAM is built from the platform's ``fakeram7_2048x39`` macro inside ``pys_lpm_ram_sp``. The flow runs with its own scripts and platform files, and the project adds only a design configuration, the SDC, a timing report script and a simulation model of the macro, all in ``syn/``.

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
- the 50 worst endpoints, three hold paths at BC and the cell usage

Hold slack before clock tree synthesis is for reference only.

Results
-------

The figures below were measured by ``make synth`` on the full-size design as integrated at the top level (``pys_lpm_top`` from ``rtl/pys_lpm.f``), with two cores. Timing is at the slow corner (WC) before placement, with an ideal clock and no wire load, after the drivers were resized. They come from the first full run, before the engine's decode was rebuilt and before the memories took their update registers.

.. list-table:: Run time and memory
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Wall time
     - Peak memory
   * - Yosys read and elaboration
     - 20 s
     - 0.27 GB
   * - Yosys synthesis and mapping
     - 55 min 33 s
     - 4.94 GB
   * - Netlist to OpenDB
     - 34 s
     - 1.96 GB
   * - Timing report
     - 4 min 3 s
     - 2.98 GB
   * - ``make synth`` in all
     - about 61 min
     - 4.94 GB

Synthesis took close to an hour, most of it in ABC on the 20 walk stages and the update engine. It stayed far below the memory limit, so the design was not split into units.

.. list-table:: Cells and area by unit (Liberty area, um\ :sup:`2`)
   :header-rows: 1
   :widths: 34 14 10 16 16 10

   * - Unit (instance)
     - Standard cells
     - Macros
     - Standard-cell area
     - Macro area
     - Worst setup slack (ps)
   * - Lookup pipeline (``u_lookup``)
     - 236,503
     - 0
     - 28,574
     - 0
     - 740.6
   * - Update engine (``u_engine``)
     - 218,185
     - 0
     - 24,047
     - 0
     - -5,856.0
   * - Allocator (``u_alloc``)
     - 60,962
     - 16
     - 8,194
     - 53,662
     - 1,069.2
   * - Array copier (``u_copy``)
     - 38,061
     - 0
     - 4,891
     - 0
     - 736.9
   * - Root table (``u_root``)
     - 33,807
     - 8
     - 5,747
     - 26,831
     - 409.6
   * - Update bus arbiter (``u_arb``)
     - 17,401
     - 0
     - 2,105
     - 0
     - 1,178.7
   * - Result memory (``u_result``)
     - 7,896
     - 192
     - 717
     - 643,941
     - -1,979.4
   * - Command intake (``u_cmd``)
     - 5,203
     - 0
     - 714
     - 0
     - 1,645.8
   * - Node banks (``g_bank``, 320 wrappers)
     - 320
     - 640
     - 14
     - 2,146,468
     - 548.3
   * - Top level
     - 6,369
     - 0
     - 897
     - 0
     - 1,445.1
   * - Total
     - 624,707
     - 856
     - 75,898
     - 2,870,902
     - -5,856.0

Modules below the keep size are merged into their parent, so the top-level row holds the lookup intake and result stage, the node bank port logic, the completion queue and the register stub. The area of the lookup pipeline row is that of its 20 walk stages, while its slack covers every path ending in ``u_lookup``. The worst top-level path runs from ``penable_i`` to ``pslverr_o`` through the register stub.

.. list-table:: Timing summary (ps)
   :header-rows: 1
   :widths: 50 25 25

   * - Check
     - WC
     - BC
   * - Worst setup slack
     - -5,856.0
     - -1,532.0
   * - Total negative setup slack
     - -5,367,188.5
     -
   * - Failing setup endpoints
     - 2,629
     -
   * - Worst hold slack, ideal clock
     - 31.1
     - 30.8

.. list-table:: Failing endpoints at WC
   :header-rows: 1
   :widths: 50 20 30

   * - Endpoints
     - Count
     - Worst slack (ps)
   * - ``u_engine/facts_q``
     - 139
     - -5,856.0
   * - ``u_engine/parent_facts_q``
     - 130
     - -5,720.1
   * - ``u_engine/path_single_q``
     - 16
     - -4,928.4
   * - Address and write-enable pins of the result memory macros
     - 2,304
     - -1,979.4
   * - ``row_q`` of the result memory lanes
     - 40
     - -1,274.8

The worst path starts at ``u_engine/walk_q[111]`` and ends at ``u_engine/facts_q[50]``. The worst path into the result memory starts at ``u_copy/left_q[5]`` and ends at ``addr_in[7]`` of ``u_result.g_lane[0].u_ram/g_row[0].g_column[0].u_macro``.

Second run
~~~~~~~~~~

``make synth`` was run again with the update registers of the memories, the rebuilt engine decode and the register block in. Yosys took 89 minutes with a peak of 4.63 GB, on a machine shared with other builds. The design has 715,905 cells, 92,475 um\ :sup:`2` of standard cells and the same 856 macros (2.871 mm\ :sup:`2`). The update registers add about 24,000 flops in the node banks alone, because each of the 320 columns holds its own row and 64 bits of write data. Its timing report gave a worst setup slack of +141.3 ps at the slow corner as synthesized, before the drivers were resized, and +1,362.5 ps at the fast corner. Hold slack with an ideal clock was 31.1 ps (WC) and -1.9 ps (BC). The slack after resizing, the path list and the slack by unit were still being computed when these notes were written.

A first attempt at the same measurement on the tree before these changes stopped after 45 minutes in ABC with status F (a terminate signal from outside the flow) and gave no figures.

Known timing failures
---------------------

The update engine fails by 5.9 ns. Its node decode (``pys_lpm_upd_node_info``, two instances) counts prefixes, ranks and children per code with running sums in ``for`` loops. The sums over 255 bitmap positions and the array indexed by child code inside the 64-entry loop become adder and multiplexer chains, and the worst path passes 164 gates, 154 of them in that module. The fix is in that module:

- Build one mask per question (bitmap bits below ``pos_i``, one 64-bit mask per child code in the quarter, one 16-bit mask per code for list nodes) and count each with a popcount tree, as the walk stage does. The walk stage decodes the same formats in one cycle with 740 ps to spare.
- Register ``cur_pos`` and ``cur_byte`` with the walk state, so the position no longer waits for the subtract and shift of ``prefix_pos``.
- If the decode still does not fit, register the masks and count in the next cycle. The engine reads a node in a handful of cycles against a budget of about 400 cycles per update, so one more cycle per node costs little.

The first two steps were taken, and the engine alone, synthesized from the same configuration with ``make -C syn BUILD=<dir> DESIGN_NAME=pys_lpm_upd_engine synth``, went from -5,603 ps to +167 ps of worst slack at the slow corner. Its worst path is now the list-to-bitmap conversion, 47 gates from ``node_q`` to ``conv_q``. The engine still takes the same cycles per command. The full design has not been synthesized again since, so the tables above still show the engine as it was.

The result memory fails by 2.0 ns at the address and write-enable pins of its 192 macros and at its row-select registers. The logic ahead of the net is 1,334 ps deep, running from the copier through the update bus arbiter into the lane address multiplexer, and the last gate then drives all 192 macro address pins (960 fF) with no buffer, which costs 3.1 ns. Buffering after placement will remove most of that, but the remaining 1.1 ns for a buffer tree across 0.64 mm\ :sup:`2` of macros is tight. The fix is a register on the update side of the result memory (address, write data and lane enables), so that the macros are driven from a flop. The update port then performs a request one cycle after it is taken at the earliest, and its answer moves one cycle later. The same applies with more margin to the root table, whose 8,192-way valid-flop read passes with 410 ps behind the same arbiter path. These registers are now built, as described under the update side of the memories, so the bus logic ends at flops in every memory wrapper.


What was not run
----------------

- Floorplan, placement, clock tree and routing. Recovery and removal of ``rst_ni``, hold with a real clock tree and wire delay are checked only there.
- Gate-level simulation of the netlist. ``make -C syn BUILD=<dir> gate-reset`` compiles the netlist with the platform's RVT cell models and ``syn/models`` in Icarus, holds reset for four cycles from unknown flop values with every input idle, and fails if a control output (result valid, command ready, completion valid and last, APB4 ready and error, interrupt, table version) is unknown in any of those cycles or the 64 after them. It has not been run on a netlist yet, and no top-level test has been run on the netlist.
- Synthesis of single units. The full design fitted in the memory limit and took about an hour, so ``make synth`` does not split it.
- A list of the setup paths at the fast corner. Only its worst slack is reported.
