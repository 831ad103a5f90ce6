.. =============================================================================
   synthesis.rst : ASAP7 synthesis and slow-corner timing
   =============================================================================

==================================
Bolster-LLC Synthesis and Timing
==================================

1 Design
========

``make synth`` synthesizes the slice, or one unit of it, for ASAP7 with the
synthesis step of the OpenROAD flow and then times the netlist with OpenSTA.
The flow itself is not part of the repository. ``syn/synth.sh`` points it at
``syn/config.mk`` and writes every output to ``build/synth/<top>_<sets>``.

Yosys reads the whole file list ``rtl/blr_slice.f`` through ``read_slang`` with
``SYNTHESIS`` and ``BLR_NO_SVA`` defined, so the RAM wrappers take their macro
view and the clock-gate wrapper its ``ICGx1`` cell. Synthesis is hierarchical.
Modules above 2,000 NAND2 equivalents keep their boundary, so the cell count
of every unit and of its larger sub-modules can be read from the netlist.
Smaller modules are flattened into their parent and are counted as its own
logic.

The settings that differ from the flow's defaults are listed below.

.. list-table:: Flow settings
   :header-rows: 1
   :widths: 32 20 48

   * - Variable
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses packages, packed structs and interfaces in ports
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Technology mapping is left to the flow's own ABC pass at 2,604 ps
   * - ``SYNTH_HIERARCHICAL``, ``SYNTH_MINIMUM_KEEP_SIZE``
     - 1, 2,000
     - Cell counts per unit
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8,192
     - The hazard CAM's line array is searched every cycle and stays in
       flops, and Yosys reports it as a memory of 5,376 bits
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - 12 macros
     - The fakeram and fakeregfile macros that ``blr_ram_pkg`` tiles onto
   * - ``CORNER``
     - ``WC``
     - The slow corner sets the clock

2 Timing constraints
====================

``syn/constraint.sdc`` defines one clock of 2,604 ps (384 MHz) on ``clk_i``.
Every other input and every output gets a fifth of the cycle as external
delay, and ``rst_ni`` is a false path. ``syn/sta.tcl`` reads the slow-corner
libraries of the standard cells and the macros, and reports setup checks on
data pins only. Recovery and removal checks on the asynchronous reset pins are
switched off, because the reset tree is not buffered before placement. The
netlist has no placement and no wire load, so the figures are optimistic by
the wire delay and the buffering that layout adds.

3 Reports
=========

``make synth`` prints the sections below and fails when any of them is
missing or cannot be parsed, when OpenSTA reports an error, and when the worst
negative slack is below zero.

.. list-table:: Report sections
   :header-rows: 1
   :widths: 30 70

   * - Section
     - Contents
   * - Synthesis
     - Peak memory of Yosys and the arrays it inferred as memories
   * - Cells per unit
     - Cells, flops, macros and clock gates of the top, of every kept
       module below it to two levels, and of each module's own logic
   * - Totals
     - Cells, flops, latches, clock gates, and macros by type
   * - Timing
     - Worst slack, WNS, TNS, and the violating endpoints counted per unit
       with the worst slack of each
   * - Worst path families
     - The worst paths, one line for each start and end that differ only in
       bit, row or column indices

``SYNTH_TOP`` and ``SYNTH_SETS`` select a unit and a size, for example
``make synth SYNTH_TOP=blr_tracker_table``. ``SYN_REUSE=1`` skips synthesis
when a netlist of the same top and size exists, so that the reports can be
rerun alone.

4 Results
=========

The figures below were measured by ``make synth`` on the 2,048-set slice and with
``SYNTH_TOP=blr_tracker_table`` and ``SYNTH_TOP=blr_tag_pipe`` on those units alone. The cells of every
unit are listed in the README. The run predates the merge of the snoop engine
rewrite and of the poison, bandwidth-counter and register-write fixes.

Synthesis of the slice took 62 minutes on a shared machine (53 minutes of CPU), with
a Yosys peak of 1.9 GB. About 25 of those CPU minutes went into ABC on
``blr_tracker_chain``. Reading the netlist back for the cell statistics peaked at
5.7 GB.

.. list-table:: Results at 2,604 ps, slow corner, before placement
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Slice cells, flops, macros, clock gates
     - 620,082, 81,879, 355, 4
   * - Worst slack of the slice
     - -706 ps (TNS -182,731 ps, 1,516 failing endpoints)
   * - Tracker table cells
     - 138,602, of which the hazard CAM and chains take 55,391
   * - Tracker table alone, cells and worst slack
     - 135,558, +594 ps
   * - Worst slack of the tag pipeline alone
     - +836 ps

Every failing endpoint of the slice starts at ``read_ptr_q`` of the DAT-in skid
buffer in ``blr_ingress_dat``. The failing endpoints are listed below by unit.

.. list-table:: Failing endpoints
   :header-rows: 1
   :widths: 25 15 15 45

   * - Unit
     - Endpoints
     - Worst
     - Worst path family
   * - Data buffer
     - 299
     - -706 ps
     - Read enable and read flop of ``u_write_ram`` and ``u_fill_ram``
   * - Data array
     - 1,071
     - -492 ps
     - ``err_o``, ``dbuf_wr_o`` and ``wbb_fill_o`` output flops
   * - Memory port
     - 146
     - -319 ps
     - ``state_q`` of the read side and the WBB's entry, allocation and
       wait flops

The worst path has about 30 cells. About 1.7 ns of its 3.2 ns arrival is spent on
five nets that cross kept module boundaries and drive 14 to 38 loads without a
buffer, with slews of 640 to 1,490 ps. Layout buffers such nets, so the figure is
expected to improve after placement, but the path also crosses three units without
a register (ingress, the slice top and the data buffer). The tracker table, the tag
pipeline and the partition unit have no failing endpoint at this stage.

5 Tracker table storage
=======================

The tracker table has 13,658 flops of its 138,602 cells, so its size comes from logic
rather than storage. The payload fields that no CAM searches are already in four
``blr_ram_1r1w`` copies on macros. The remaining storage is listed below with the
reason it stays in flops.

.. list-table:: Tracker storage in flops
   :header-rows: 1
   :widths: 30 15 55

   * - Storage
     - Bits
     - Reason
   * - Line of each node (``blr_tracker_chain``)
     - 4,704
     - Searched every cycle by the hazard CAM (join and BI placement) and, by
       its set field, by the busy-way CAM. The pick and write arbiters read
       every node's bank bits in parallel.
   * - Next pointer of each node
     - 784
     - Read at two computed indices in the cycle of the CAM result and written
       at up to three indices per cycle. A 1R1W macro has one read, one write
       and two cycles of read latency.
   * - Tracker state, way and WBB index (96 entries)
     - about 5,000
     - Each entry's state feeds its own next-state logic every cycle. The way
       is searched by the busy-way CAM. The WBB index (448 bits for all nodes)
       is read through one index only, but stays under the 4,096-bit limit
       below which the wrapper builds flops anyway.
   * - BI table and overflow slots
     - 856
     - Line and presence of the BI entries and overflow slots, read by the
       snoop scheduler. Under the 4,096-bit limit.

No storage was moved, because none of it is both searched by no CAM and large
enough to leave flops. Meeting the 40,000-cell budget needs less logic, mainly in
the hazard CAM and chains (two 42-bit compares per node for 112 nodes, the 112-way
hand-off arbiter and the next-pointer muxes) and in the 96 entries.
