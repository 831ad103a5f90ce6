.. =============================================================================
   memport.rst : memory port and maintenance engine datasheet
   =============================================================================

================================================
Bolster-LLC Memory Port and Maintenance Engine
================================================

1 Design
========

The memory port (``blr_mem_port``) is the slice's AXI4 manager. It holds 64 read
trackers, 48 write trackers and the 16-entry write-back buffer (WBB), and it is built
from three modules:

.. list-table:: Memory port modules
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``blr_mem_wbb``
     - WBB entry state, the 16 x 520-bit entry RAM (``blr_ram_1r1w``), the P2 match,
       reservations, victim and tracker data, and the drain to the write trackers.
   * - ``blr_mem_rd``
     - Read slots, the choice between a WBB forward and an AXI read, the AR and R
       channels, and the fill of the data buffer (``FILL_MEM``).
   * - ``blr_mem_wr``
     - Write trackers with their line addresses, the AW, W and B channels, and the
       in-flight line queries used by the other two modules.

A read request from P5 takes a read slot. If the line's newest data is in the WBB, the
slot forwards it from the entry RAM. Otherwise it issues an AXI read, after the B
response of any write to the same line. The line goes to the data buffer through a
valid/ready port, and ``mem_rd_done`` follows one cycle after the data buffer takes it.

Writes always pass through the WBB. An entry is reserved in P5 and receives its line
later, either from the data array (a dirty LLC victim) or from a data-buffer line that
the tracker table names. An entry with data is drained as soon as a write tracker is
free. The entry is freed when its data has left, unless a reservation for the line is
still open, while the write tracker keeps the line address until the B response. The
write trackers, not the WBB entries, therefore limit the writes in flight, and all 48
can be used.

The maintenance engine (``blr_maint``) runs the array initialization sweep after
reset (section 7). Its operations, the patrol scrub, the way drain and the flush for
OFF are described with its ports in Bolster-LLC Tag Pipeline and Partitions, section 9.

1.1 Clock gate
--------------

The three modules and the bandwidth strobes run on the port's own clock gate
(``blr_clock_gate``) behind the core clock. Only the idle flag and the reset
counter of the gate stay on ``clk_i``. ``busy_o`` enables the gate and is high
in any cycle in which one of the conditions below holds.

.. list-table:: Memory port clock enable
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Condition
   * - Inputs
     - P1 match, P5 read or WBB reservation, dirty victim or tracker copy
       offered, ``m_axi_rvalid_i`` or ``m_axi_bvalid_i``
   * - Held work
     - ``busy_o`` of any module: a read slot or write tracker in use (an AXI
       transfer outstanding), a WBB entry allocated, a queued AR, AW or W
       beat, a forward or drain in progress, a fill offered or a completion
       pulse
   * - Pulses
     - An error report, ``evt_mem_read_o``, ``evt_mem_write_o``,
       ``bw_rd_valid_o`` or ``bw_wr_valid_o``, each of which must fall at the
       next edge
   * - Reset
     - Reset and the two cycles after it

A read or write response can only arrive while its transfer is outstanding,
and the outstanding transfer keeps the gate on, so no beat is taken with the
clock stopped. The response valids are in the enable as well, so a response
with an unknown ID is still taken and reported. The R and B stages load
their payload without the valid, and an empty stage's payload is never read.

Every input term of the enable leaves a flop in the unit that drives it: the
tracker table's pick register (P1 match), the P5 flags of the tag pipeline,
the data array's WBB output register and the tracker table's WBB command FIFO.
Only ``m_axi_rvalid_i`` and ``m_axi_bvalid_i`` come from outside the slice,
within the input delay of the slice constraints. No assertion checks the enable
against the unit's flops. A copy of the three modules on the ungated clock,
compared output by output, is not used, because it would double the unit's
logic in every four-slice simulation build.

2 Ports
=======

2.1 Memory port
---------------

The ports of ``blr_mem_port`` are listed below. All run on ``clk_i`` with the
active-low asynchronous reset ``rst_ni``. The AXI ports follow the Bolster-LLC Slice
Interface Specification, section 2.3, and are not repeated here.

.. list-table:: blr_mem_port ports
   :header-rows: 1
   :widths: 24 6 24 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``init_done_i``
     - in
     - 1
     - Initialization sweep finished. Every AXI valid is low until it rises.
   * - ``match_valid_i``
     - in
     - 1
     - A pass is in P1.
   * - ``match_addr_i``
     - in
     - ``line_addr_t``
     - Line of the pass in P1.
   * - ``match_o``
     - out
     - ``wbb_match_t``
     - Match of the P1 line, registered, valid in P2 (section 3.3).
   * - ``rd_free_o``
     - out
     - ``MEM_RD_FREE_W``
     - Free read slots for the pass in P4, less one for a request in P5 of the same
       cycle.
   * - ``wbb_free_o``
     - out
     - ``WBB_ENTRIES``
     - Free entries for the pass in P4. Entries proposed by the lanes in P5 of the same
       cycle are already removed.
   * - ``mem_rd_i``
     - in
     - ``mem_rd_req_t``
     - Read of a line for home ID ``id``, a pulse from P5. Used for memory reads and
       WBB forwards alike.
   * - ``wbb_rsv_i``
     - in
     - ``wbb_lane_t [WBB_LANES]``
     - Reservations from P5. Lane 0 serves the pass's own line or its LLC victim, lane
       1 the SF victim of a BI.
   * - ``wbb_rsv_idx_o``
     - out
     - ``WBB_W [WBB_LANES]``
     - Entry given to each lane, combinational from ``wbb_rsv_i`` (section 3.2).
   * - ``wbb_drain_i``
     - in
     - ``wbb_lane_t [WAYS]``
     - Drain lanes from P5, one per way whose dirty line a drain pass reads.
   * - ``wbb_drain_idx_o``
     - out
     - ``WBB_W [WAYS]``
     - Entry given to each drain lane, combinational from ``wbb_drain_i``.
   * - ``wbb_fill_valid_i`` / ``wbb_fill_ready_o``
     - in / out
     - valid/ready
     - Dirty victim line from the data array.
   * - ``wbb_fill_i``
     - in
     - ``wbb_fill_t``
     - Entry, data and poison of the victim line.
   * - ``wbb_copy_valid_i`` / ``wbb_copy_ready_o``
     - in / out
     - valid/ready
     - Tracker request to copy a data-buffer line into a reserved entry, or to release
       the reservation. Ready follows ``dbuf_rd_ready_i`` for a copy.
   * - ``wbb_copy_i``
     - in
     - ``wbb_copy_t``
     - Home ID of the data-buffer line, entry, and ``no_data`` for a release.
   * - ``dbuf_rd_valid_o`` / ``dbuf_rd_ready_i``
     - out / in
     - valid/ready
     - Data-buffer read for a copy, issued in the cycle of the copy handshake.
   * - ``dbuf_rd_id_o``
     - out
     - ``HOME_ID_W``
     - Line to read.
   * - ``dbuf_rd_data_i``, ``dbuf_rd_poison_i``
     - in
     - ``LINE_W``, ``GRANULES``
     - Line data, exactly two cycles after the read handshake.
   * - ``dbuf_wr_valid_o`` / ``dbuf_wr_ready_i``
     - out / in
     - valid/ready
     - Line fill of a read, source ``FILL_MEM``, all byte enables set.
   * - ``dbuf_wr_o``
     - out
     - ``dbuf_wr_t``
     - Home ID, data and poison of the fill.
   * - ``mem_rd_done_o``
     - out
     - ``mem_rd_done_t``
     - Pulse one cycle after the fill handshake, with the RRESP error flag.
   * - ``err_o``
     - out
     - ``err_report_t [MEM_ERR_PORTS]``
     - Error reports, port 0 from the read side and port 1 from the write side.
   * - ``evt_mem_read_o``, ``evt_mem_write_o``
     - out
     - 1
     - Pulse one cycle after an AR or AW handshake.
   * - ``idle_o``
     - out
     - 1
     - No read slot, write tracker or WBB entry in use and no request in P5 (flop on
       the ungated ``clk_i``).
   * - ``wr_live_o``
     - out
     - ``AXI_WR_TRK``
     - Write trackers in use, each from the cycle after its launch to the cycle
       after its B response. Operation 4 of the maintenance engine records it
       together with ``wbb_free_o``.
   * - ``busy_o``
     - out
     - 1
     - Enable of the port's clock gate (section 1.1).

3 Write-back buffer
===================

3.1 Rules
---------

The WBB keeps the following rules.

1. At most one entry holds a line, from its reservation in P5 until it is freed.
2. A reservation for a line that already has an entry joins that entry, which then
   counts one more open reservation. An entry counts at most three.
3. New data for an entry that still holds unsent data overwrites it in place, so one
   AXI write carries both.
4. New data for a line whose previous write is still in flight waits for that B
   response before its AW is issued.
5. An entry with an open reservation stays allocated to its line, even after its older
   data has been written to memory.
6. An entry is freed once it has no open reservation, no unsent data, no read of its RAM
   in flight and no read slot waiting on it.
7. A dirty victim line from the data array is older than any tracker line for the same
   line. If a tracker line reaches the entry first, the victim line is taken and
   dropped when it arrives.

3.2 Reservations
----------------

The pass in P4 sees ``wbb_free_o`` and proposes a free entry for each lane it needs.
In P5 each lane carries the line, the proposed entry and two flags: ``reuse`` when the
entry is the line's own entry from the P2 match, and ``from_bank`` when the data will
come from the data array. The memory port compares each lane's line with every entry.
A lane whose line already has an entry gets that entry whatever was proposed, and
``wbb_rsv_idx_o`` gives the entry to use. The pass must take the index from
``wbb_rsv_idx_o`` for the bank command, the BI entry and the pass result, because the
LLC victim and the SF victim of a pass are not matched in P1.

A drain pass reserves one entry per dirty line it reads, on the drain lane of the
line's way (``wbb_drain_i``, all with ``from_bank`` set). The drain lanes follow the
same rules as lanes 0 and 1, and ``wbb_drain_idx_o`` gives each its entry. A lane and
a drain lane never name one line or one entry in the same cycle. The address of every
reserved line is held from the cycle after the reservation, so a later P1 match of the
line finds it.

3.3 Match
---------

The line presented in P1 is compared with the WBB entries and the write trackers, and
the result is registered for P2. Its fields are listed below.

.. list-table:: wbb_match_t fields
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``hit``
     - An entry is allocated to the line.
   * - ``idx``
     - That entry.
   * - ``data``
     - The entry holds, or is about to receive, line data not yet sent to memory.
   * - ``inflight``
     - An AXI write of the line is outstanding.

An entry reported in P2 stays allocated to its line for four more cycles, until the
same pass has left P5, so a lane with ``reuse`` set always finds it.

3.4 Data sources
----------------

A victim line arrives on the fill port with its entry. A tracker line is copied from
the data buffer: the copy handshake issues the data-buffer read in the same cycle, so
the tracker may release its buffer line from the next cycle. The data is written to the
entry RAM two cycles later, and the fill port is held off in that cycle. A release
(``no_data``) closes a reservation that got no data.

4 Reads
=======

Each read slot passes through the states below.

.. list-table:: Read slot states
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - Wait for WBB
     - The line's entry holds, or is about to receive, the newest data. The slot waits
       until any victim or tracker line for the entry has been written.
   * - Forward
     - The slot reads the entry RAM. The line goes to the data buffer without an AXI
       read.
   * - Address pending
     - The slot waits for the AR arbiter.
   * - Address check
     - The line is compared with the write trackers. A write in flight sends the slot
       to wait for that B response, otherwise the AR is queued.
   * - Wait for B
     - The slot returns to address pending when the B response of its write arrives.
   * - Address sent
     - The slot waits for its R beat.

A read links to an entry when the entry RAM holds the line's data, even if that data
has already been sent to memory, because the entry then still has the newest copy. A
read of a line whose entry holds only open reservations goes to memory.

5 AXI IDs and ordering
======================

The AXI ID of a read is its read slot (0 to 63) and the ID of a write is its write
tracker (0 to 47). An ID is reused only after the response of its previous transfer
has been taken. At most one transfer per line is outstanding, counting reads and
writes together. A write is checked against the write trackers before its launch and a
read before its AR. A write is not checked against outstanding reads, because the
tracker table keeps one active transaction per line, so no line gets WBB data while
its read is outstanding. W beats follow the AW order. The B channel is registered on
entry, so a write tracker frees one cycle after its B handshake.

6 Errors
========

Each error is reported for one cycle on ``err_o``. For the AXI errors the syndrome
holds the AXI ID in bits [7:2] and the response in bits [1:0], and for poison it holds
the poisoned granules. The registers show none of these values. The errors are listed
below.

.. list-table:: Errors
   :header-rows: 1
   :widths: 22 8 70

   * - Type
     - Port
     - Action
   * - ``ERR_AXI_RRESP``
     - 0
     - SLVERR or DECERR on R. The line is filled with every granule poisoned and
       ``mem_rd_done.err`` set. The address is reported.
   * - ``ERR_AXI_BRESP``
     - 1
     - SLVERR or DECERR on B. The line's data is lost, since it has left the WBB. The
       address is reported.
   * - ``ERR_POISON_IN``
     - 0
     - OKAY on R with ``m_axi_ruser_i`` nonzero. The marked granules are filled as
       poison. The address is reported. A read error reports ``ERR_AXI_RRESP``
       only.
   * - ``ERR_AXI_BAD_ID``
     - 0 or 1
     - R or B whose ID has no outstanding transfer. The beat is taken and dropped. No
       address is reported.

7 Initialization sweep
======================

After reset the maintenance engine requests one ``PASS_INIT`` pass per set, from set 0
to set ``SETS`` - 1, one per cycle while the pick arbiter accepts. The line address of
each pass has a zero tag, so ``set_of()`` returns the set. Seven cycles after the last
pick is accepted (``maint_unit_ops_sweep``), after that pass has left P5, ``init_done_o``
rises and stays high until the next reset. The memory port keeps every AXI valid low
until then.

8 Verification status
=====================

Both units pass Verilator ``-Wall`` lint and slang at 2,048 and 256 sets, and the
Yosys elaboration check at both sizes. The memory port is tested through the slice by
the four-slice tests (``make test``), ``dir_dr17`` and ``dir_wbb_full`` among them. Its
own testbench in ``dv/unit/memport`` tests only the joins of rules 2 and 7 (a BI lane
for the line of an LLC victim) and of a drain lane for a line whose data waits in the
WBB, with rules 3 and 7 for the data that memory receives. The maintenance
engine has two unit testbenches in ``dv/unit/maint`` (Bolster-LLC Tag Pipeline and
Partitions, section 9.5).
