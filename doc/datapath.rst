.. =============================================================================
   datapath.rst : snoop engine, data array and data buffer datasheet
   =============================================================================

==========================================================
Bolster-LLC Snoop Engine, Data Array and Data Buffer
==========================================================

1 Design
========

Three units move snoops and line data for the tracker table and the tag
pipeline. The snoop engine sends one SNP flit per target cluster and counts the
answers per home ID. The data array holds the 2 MiB of LLC data in four banks
of single-port macros, each protected by SECDED per 64-bit granule. The data
buffer holds one line for each of the 112 home IDs and merges the sources of a
line by priority. All three run on ``clk_i`` with the active-low asynchronous
reset ``rst_ni`` and use the types of ``blr_pkg``.

The units are built from the modules below.

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``blr_snoop_engine``
     - Top of the snoop engine.
   * - ``blr_snoop_issue``
     - P5 and tracker request queues, slot accounting, target walk and the SNP
       flit register.
   * - ``blr_snoop_collect``
     - Pending-target table of the 112 home IDs, response checks, completion
       arbiter and error report.
   * - ``blr_data_array``
     - Top of the data array: per-bank command routing, the data-buffer read
       for writes, SECDED encode, return arbitration, SECDED decode, done
       pulses and error report.
   * - ``blr_data_bank``
     - One bank: command queue, light sleep, clock gate, access stage, four
       way-group macros, read stages and return buffer.
   * - ``blr_data_bank_queue``
     - In-order command queue that takes up to three commands per cycle.
   * - ``blr_dbuf``
     - Top of the data buffer: port gathering, routing by home ID parity and
       read data return.
   * - ``blr_dbuf_bank``
     - One parity bank: fill state, fill and read arbitration, two 1R1W RAMs
       and the merge.

2 Snoop engine
==============

2.1 Operation
-------------

A request (``snp_req_t``) names a home ID, an opcode, a line address and a
16-bit target vector. Requests come from P5 as pulses, which the pass reserved
at P4 against ``snp_q_free_o``, and from the tracker table on a valid/ready
port (SnpUnique of an active BI entry, SnpStash of a completed StashWrite). An
accepted request sets the pending vector of its home ID to the target vector
and enters a queue: 8 entries for P5 requests and 2 for tracker requests. The
request at the head sends one flit per target, lowest cluster index first, with
``tgt_id`` taken from ``NODE_MAP`` and ``src_id`` from ``node_id_i``. When both
queues hold requests, the head alternates between them from one request to the
next, so a steady P5 stream cannot hold off the tracker table. One flit leaves
per cycle while the egress is ready, and the last flit of one request is
followed in the next cycle by the first flit of the next.

A SnpResp (on either RSP lane) or a SnpRespData (counted in the cycle in
which the data buffer takes its data from the ingress) clears the bit of its
source cluster in the pending vector of its home ID. Up to three answers are
taken per cycle. The ingress writes a SnpRespData only while its cluster is
pending for its home ID, which it learns from the engine's lookup ports
(section 2.3).
When the last pending bit clears, ``snp_done_o`` is pulsed with the flags
collected for that ID. Completions that fall in the same cycle leave one per
cycle, round robin over the home IDs.

The completion flags are defined below.

.. list-table:: snp_done_t flags
   :header-rows: 1
   :widths: 20 80

   * - Flag
     - Set when
   * - ``dirty``
     - Any answer for the request was a SnpRespData.
   * - ``kept_shared``
     - Any answer (SnpResp or SnpRespData) carried ``ST_S``.
   * - ``pull``
     - A SnpStash was answered by a SnpResp with ``pull`` set.

2.2 Ports
---------

The ports of ``blr_snoop_engine`` are listed below. The parameter
``QUEUE_DEPTH`` (default 8, at least 2) sets the depth of the P5 queue.

.. list-table:: blr_snoop_engine ports
   :header-rows: 1
   :widths: 22 6 24 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``node_id_i``
     - in
     - ``NODE_W``
     - Node ID of the slice, used as ``src_id``.
   * - ``node_map_i``
     - in
     - ``node_map_t [CLUSTERS]``
     - Node ID of each cluster (``NODE_MAP``).
   * - ``snp_req_i``
     - in
     - ``snp_req_t``
     - Request pulse from P5.
   * - ``snp_q_free_o``
     - out
     - 1
     - The P5 queue can take one more request in the next cycle. It already
       counts a P5 request arriving in the same cycle.
   * - ``free_snp_q_o``
     - out
     - 1
     - Pulse: a request left the P5 queue. Wakes passes replayed on
       ``RES_SNP_Q``.
   * - ``trk_snp_valid_i`` / ``trk_snp_ready_o``
     - in / out
     - valid/ready
     - Request from the tracker table. Ready is high while the tracker
       queue has room.
   * - ``trk_snp_req_i``
     - in
     - ``snp_req_t``
     - Tracker request. Its ``valid`` field is ignored.
   * - ``snp_valid_o`` / ``snp_ready_i``
     - out / in
     - valid/ready
     - SNP flit to the egress. The flit is registered.
   * - ``snp_flit_o``
     - out
     - ``snp_flit_t``
     - The flit.
   * - ``snp_rsp_i``
     - in
     - ``snp_rsp_t [RSP_IN_LANES]``
     - SnpResp pulse per RSP lane: home ID, source cluster, resp, pull.
   * - ``snp_dat_i``
     - in
     - ``snp_rsp_t``
     - SnpRespData offered to the data buffer by the ingress, held until the
       handshake. ``pull`` is ignored.
   * - ``snp_dat_taken_i``
     - in
     - 1
     - The data buffer takes the offered SnpRespData in this cycle.
   * - ``dat_check_id_i``, ``dat_check_cluster_i``
     - in
     - ``[2] HOME_ID_W``, ``[2] CLUSTER_W``
     - Home ID and source cluster of the ingress DAT head (0) and of the flit
       that would replace it (1).
   * - ``dat_expected_o``
     - out
     - 2
     - Per lookup, the cluster is pending for the home ID after this edge, for
       a request other than SnpStash (section 2.3).
   * - ``snp_done_o``
     - out
     - ``snp_done_t``
     - Completion pulse.
   * - ``err_o``
     - out
     - ``err_report_t [SNP_ERR_PORTS]``
     - Error report per answer port: RSP lanes 0 and 1, then data (section
       2.3).
   * - ``evt_snp_sent_o``
     - out
     - 1
     - Pulse per SNP flit sent (event counter 2).
   * - ``evt_stash_pull_o``
     - out
     - ``EVT_INC_W``
     - Number of SnpResp answers with ``pull`` set that the RSP lanes
       delivered for a SnpStash and that were accepted in the previous cycle
       (event counter 12).
   * - ``evt_stash_decline_o``
     - out
     - ``EVT_INC_W``
     - The same for answers with ``pull`` clear (event counter 13).
   * - ``busy_o``
     - out
     - 1
     - Enable of the engine's clock gate (section 2.4).

2.3 Rules
---------

A request whose target vector is zero completes at once and sends no flit.
A home ID must not get a new request before its completion pulse. An answer is
expected when its source is a mapped cluster, its home ID is below 112, and
its cluster is pending for the ID. A cluster that was not snooped, or that has
already answered, is not pending. A SnpRespData is also not expected for a
SnpStash, which its target answers with SnpResp only.

A SnpResp that is not expected is dropped and reported as ``ERR_BAD_RSP``, the
type that section 11 of the Slice Interface Specification gives for an RSP
flit whose home ID is not live or does not expect it. A SnpResp with ``pull``
set for a request that is not a SnpStash is counted as an answer and also
reported as ``ERR_BAD_RSP``. Neither of these is a stash event. Two answers of
one cluster for one ID in the same cycle count once. The lower RSP lane wins between the lanes, and an offered
SnpRespData wins over both, so that its data, which is already on its way
into the data buffer, is never left uncounted.

SnpRespData is checked before its data is written. The ingress asks
``dat_expected_o`` for its DAT head and for the flit that would replace the
head, and registers the answer that matches the head of the next cycle. Each
answer is the pending bit after the current edge. It is the bit set by a
request that starts in this cycle, or else the registered bit cleared by any
answer of that cluster for the ID accepted in this cycle, and it is clear for
a SnpStash. The ingress drops a SnpRespData whose answer is clear and reports
it as ``ERR_BAD_DAT`` itself, so no SnpRespData that reaches ``snp_dat_i`` can
be unexpected. Assertions check that every offered SnpRespData is expected and
that each lookup matches the table at the next edge.

Each answer port has its own report, one cycle after the answer is taken, so
answers dropped in the same cycle are all logged and counted.

The fields of the report are used as follows.

.. list-table:: Snoop error report
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Content
   * - ``etype``
     - ``ERR_BAD_RSP`` on an RSP lane, ``ERR_BAD_DAT`` on the data port (never
       raised while the ingress check holds)
   * - ``way``
     - Source cluster of the dropped answer
   * - ``syndrome``
     - Home ID of the dropped answer
   * - ``addr``, ``set``
     - Zero

2.4 Clock gate
--------------

Every flop of the engine except the gate's warm-up counter runs on its own
clock gate (``blr_clock_gate``) behind the core clock. ``busy_o`` enables it
and is high in any cycle in which one of the conditions below holds, so that no
flop that is read can change while the gate is off.

.. list-table:: Snoop engine clock enable
   :header-rows: 1
   :widths: 35 65

   * - Group
     - Condition
   * - Inputs
     - ``snp_req_i.valid``, ``trk_snp_valid_i``, or a valid SnpResp or
       SnpRespData pulse
   * - Held requests
     - A request in either queue, a home ID with a pending cluster or an
       unsent completion, or a registered answer
   * - Outputs
     - ``snp_valid_o``, ``free_snp_q_o``, ``snp_done_o.valid``, the valid
       of any ``err_o`` report, ``evt_snp_sent_o``, or a nonzero
       ``evt_stash_pull_o`` or ``evt_stash_decline_o``, each of which must
       fall at the next edge
   * - Reset
     - Reset and the two cycles after it

The answer registers load their payload every cycle, and the payload of an
empty register is never read, so it may go stale while the gate is off. An outstanding snoop keeps the gate on even though no
flop changes until its answer arrives.

Every input term of the enable leaves a flop in the unit that drives it: the P5
flags of the tag pipeline, the tracker table's snoop FIFO, the SnpResp registers
of the ingress, and the ingress DAT head register, whose offer is an AND of its
flops with the ingress run flag.

The register block counts the event outputs on the ungated clock, so an event
held by a stopped gate would be counted again in every cycle. Two assertions
check the stash events: a nonzero count holds ``busy_o`` high, and it is seen
only two cycles after a SnpResp arrived. No assertion checks the other terms of
the enable against the unit's flops.

3 Data array
============

3.1 Organization
----------------

The array has four banks, selected by ``set[1:0]``. Each bank holds four
way-group macros (``blr_ram_sp``), one per group ``way[3:2]``, of ``4 * ROWS``
rows by 576 bits. The macro row is ``{row, way[1:0]}`` with ``row =
set[SET_W-1:2]``. A row holds eight granules of 72 bits, granule ``g`` in bits
``[72g+71:72g]``, each a (72,64) SECDED codeword from ``blr_secded72_enc``.
A read or a write enables exactly one macro, and no macro is enabled without a
command.

3.2 Bank queues
---------------

Every bank has an in-order queue of 8 ``bank_cmd_t`` entries. P5 may queue up
to two reads per pass, both to the bank of the pass (``BANK_READ_DBUF``,
``BANK_READ_WBB`` or ``BANK_READ_DRAIN``, in slot order). A scrub pass queues one
``BANK_CHECK`` read in slot 0. The tracker table queues ``BANK_WRITE`` on a
valid/ready port per bank. Commands that enter in one cycle take queue order
P5 slot 0, P5 slot 1, then the write. ``bankq_free_o[b]`` is high when bank
``b`` can take both P5 slots in the next cycle, counting the P5 commands that
arrive in the same cycle. A write is taken only when the queue still has room
for such a reservation after it.

The entry at the head of each queue is kept in a register of its own. In every
cycle it is loaded with the entry that will be at the head in the next cycle,
taken from the slot behind the head or from a command entering that slot. The
data buffer read request of a write and the issue of a read therefore start at
flops, and the register adds no cycle to any command.

A ``BANK_READ_DRAIN`` command takes one queue entry and loads the bank's drain
register with the ways and WBB entries of ``pass_drain_i`` (``bank_drain_t``). At the
queue head it issues one ``BANK_READ_WBB`` read per way, lowest way first, each under
the same conditions as any read, and leaves the queue with its last read. The
commands behind it therefore still see all of its reads first. The register holds
one command, and ``bank_drain_free_o[b]`` is low while it is loaded and in the cycle
a drain command arrives.

A read leaves the queue head and accesses its macro in the next cycle. The
codeword is in the wrapper's output flop two cycles after the access and
enters a 3-entry return buffer. One line per cycle leaves the four return
buffers, round robin, is decoded, and is registered towards its destination:
the data buffer write port (``FILL_ARRAY``, all byte enables set) for
``BANK_READ_DBUF``, or the WBB fill port for ``BANK_READ_WBB``. The line of a
``BANK_CHECK`` goes nowhere, so it never waits for an output register, and only
its decode outcome leaves the array. A read is issued only when its bank's
return buffer has room for it and every read already in flight.

The round robin runs over the banks with a line in their return buffers, and its
pointer moves past every bank it picks. The picked line leaves when its
destination register is free or being emptied in that cycle, and otherwise stays
for a later pick. The pick does not wait for the readies of the data buffer and
the WBB, which arrive late in the cycle. While both destination registers are
free, a bank with a line in its return buffer therefore waits at most three
cycles, one for each other bank.

A write leaves the queue head in the cycle the data buffer accepts its read
request (cycle T). The line arrives in cycle T+2, is encoded, and is written to
the macro in cycle T+3. No read of that bank is issued in cycle T+2, and a read
of the same row and way waits until the write has reached the macro, so every
command sees the effect of the commands ahead of it.

The completion pulses follow the timing below.

.. list-table:: Data array completion
   :header-rows: 1
   :widths: 22 78

   * - Pulse
     - Timing
   * - ``rd_done_o[b]``
     - Cycle after the data buffer accepted the line of a ``BANK_READ_DBUF``
       from bank ``b``. No pulse is given for ``BANK_READ_WBB`` or
       ``BANK_CHECK``.
   * - ``wr_done_o[b]``
     - Cycle after the macro write of a ``BANK_WRITE`` in bank ``b``
       (cycle T+4).

3.3 ECC and poison
------------------

The poison bit of a granule is encoded by inverting check bits 0 to 6. On a
read, a single-bit error is corrected and reported as ``ERR_DATA_CE``. A
double-bit error returns the granule poisoned and is reported as
``ERR_DATA_UE``. A granule stored as poison is returned poisoned and is not
reported. One report is made per line read: ``ERR_DATA_UE`` if any granule is
uncorrectable, otherwise ``ERR_DATA_CE`` if any was corrected. Its ``set`` and
``way`` locate the line, ``syndrome`` is that of the lowest granule of the
reported kind, and ``addr`` is zero because the array does not hold tags.
Corrected data is not written back. A single-bit error on a granule stored as
poison reads as uncorrectable, stays poisoned and is reported as
``ERR_DATA_UE``.

A ``BANK_CHECK`` read makes no report on ``err_o``. Its outcome is registered
on ``check_o`` in the cycle after the decode instead: ``corrected`` or
``uncorrectable`` as the report would have said, the same syndrome, and the set
and way. The maintenance engine logs it with the line address.

A read whose command has ``quiet`` set makes no ``ERR_DATA_CE`` report, though
an uncorrectable granule is still reported. The tag pipeline sets it on the
read of a scrub repair, whose corrected error the scrub has already logged, so
one error found by the scrub is logged once.

3.4 Ports
---------

The ports of ``blr_data_array`` are listed below. The parameters
``QUEUE_DEPTH`` (default 8, a power of two) and ``RETURN_DEPTH`` (default 3) set
the bank queue and return buffer depths.

.. list-table:: blr_data_array ports
   :header-rows: 1
   :widths: 24 6 24 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``pass_cmd_valid_i``
     - in
     - ``PASS_BANK_CMDS``
     - P5 command pulses, slot 0 first. Reads only.
   * - ``pass_cmd_bank_i``
     - in
     - ``bank_t``
     - Bank of the pass.
   * - ``pass_cmd_i``
     - in
     - ``bank_cmd_t [PASS_BANK_CMDS]``
     - P5 commands.
   * - ``pass_drain_i``
     - in
     - ``bank_drain_t``
     - Ways and WBB entries of a ``BANK_READ_DRAIN`` command among the P5
       commands.
   * - ``bankq_free_o``
     - out
     - ``BANKS``
     - Per bank, room for ``PASS_BANK_CMDS`` commands in the next cycle.
   * - ``bank_drain_free_o``
     - out
     - ``BANKS``
     - Per bank, the drain register can take a command in the next cycle.
   * - ``wr_cmd_valid_i`` / ``wr_cmd_ready_o``
     - in / out
     - valid/ready per bank
     - ``BANK_WRITE`` of a buffer line to (row, way) of that bank.
   * - ``wr_cmd_i``
     - in
     - ``bank_cmd_t [BANKS]``
     - Write commands.
   * - ``dbuf_rd_valid_o`` / ``dbuf_rd_ready_i``
     - out / in
     - valid/ready
     - Data buffer read for the write at a bank head. The request stays
       unchanged until it is accepted.
   * - ``dbuf_rd_id_o``
     - out
     - ``HOME_ID_W``
     - Buffer line to read.
   * - ``dbuf_rd_data_valid_i``
     - in
     - 1
     - Read data valid, two cycles after the request handshake.
   * - ``dbuf_rd_data_i``, ``dbuf_rd_poison_i``
     - in
     - ``LINE_W``, ``GRANULES``
     - Read data and poison.
   * - ``dbuf_wr_valid_o`` / ``dbuf_wr_ready_i``
     - out / in
     - valid/ready
     - Line of a ``BANK_READ_DBUF`` to the data buffer.
   * - ``dbuf_wr_o``
     - out
     - ``dbuf_wr_t``
     - Home ID, ``FILL_ARRAY``, all byte enables, poison and data.
   * - ``wbb_fill_valid_o`` / ``wbb_fill_ready_i``
     - out / in
     - valid/ready
     - Line of a ``BANK_READ_WBB`` to the memory port.
   * - ``wbb_fill_o``
     - out
     - ``wbb_fill_t``
     - WBB entry, poison and data.
   * - ``rd_done_o``, ``wr_done_o``
     - out
     - ``id_pulse_t [BANKS]``
     - Completion pulses (section 3.2). At most one of each per cycle.
   * - ``err_o``
     - out
     - ``err_report_t``
     - ``ERR_DATA_CE`` or ``ERR_DATA_UE`` report.
   * - ``check_o``
     - out
     - ``scrub_check_t``
     - Outcome of a ``BANK_CHECK`` read, a pulse (section 3.3).
   * - ``sleep_idle_i``
     - in
     - ``SLEEP_IDLE_W``
     - Idle cycles before light sleep (``PWR_CFG[15:8]``). 0 disables sleep.
   * - ``bank_wake_i``
     - in
     - ``BANKS``
     - Early wake pulse per bank from the pick.
   * - ``group_gate_i``
     - in
     - ``WAY_GROUPS``
     - Power gate of each way group, in every bank.
   * - ``bank_clk_en_o``
     - out
     - ``BANKS``
     - Bank clock-gate enable, for the energy tests.
   * - ``bank_asleep_o``
     - out
     - ``BANKS``
     - Bank macros in light sleep.

3.5 Power
---------

Each bank's macros run on their own clock gate (``blr_clock_gate``). Its
enable is high while the bank queue holds a command or an access or read stage
holds one. It is also high in the first cycle of a wake, and in reset and the
two cycles after it, so that the macro wrappers see the sleep input low before
their first access.

A bank enters light sleep after ``sleep_idle_i`` consecutive idle cycles. It
wakes on ``bank_wake_i``, or on a command arriving in its queue. Sleep is low
for two cycles before the first access, and the queue holds its head until
then. The pick sends the early wake at least four cycles before the access,
which hides the wake. A bank woken by the arrival of a command delays that
command's access by one cycle. After an early wake the bank stays awake for at least 8
cycles, so the command of the pass that sent it finds the bank awake.

A way group with ``group_gate_i`` set must see no command. A command to a
gated group is an assertion failure. Its macro is not enabled, a read returns
every granule poisoned with an ``ERR_DATA_UE`` report, and a write is dropped.

4 Data buffer
=============

4.1 Organization
----------------

The buffer holds 112 lines, one per home ID, in two banks by home ID parity
(line ``id[6:1]`` of bank ``id[0]``). Each bank has two 1R1W RAMs of 56 rows by
520 bits (data and poison). The write region holds write data (``FILL_WRITE``).
The fill region holds snoop, array or memory data. Because the RAMs have no
write mask, every write is a whole row of one region, and the merge is made
when the line is read. Per line, flops hold the byte mask of the write region
and a flag marking snoop data in the fill region.

4.2 Fill priority
-----------------

A line fills by priority whatever the arrival order (Bolster-LLC Slice
Microarchitecture, section 5, rule 10). Each source is handled as follows.

.. list-table:: Fill sources
   :header-rows: 1
   :widths: 20 80

   * - Source
     - Effect
   * - ``FILL_WRITE``
     - Written to the write region. The line's byte mask becomes ``be``.
   * - ``FILL_SNOOP``
     - Written to the fill region as a whole line. Sets the snoop flag.
   * - ``FILL_ARRAY``, ``FILL_MEM``
     - Written to the fill region as a whole line unless the snoop flag is
       set, in which case the write is accepted and dropped.

A read returns byte ``b`` from the write region when mask bit ``b`` is set and
from the fill region otherwise, so write bytes win over snoop data, and snoop
data wins over array and memory data. A partial write therefore merges the
fill under the inverse byte enables. Poison follows the rule of Bolster-LLC
Slice Interface Specification, section 5.5, with the two regions as the
sources. A region is read only when the line takes bytes from it.

``clear_i`` resets the byte mask and the snoop flag of its line. A clear and a
write to one line in the same cycle act in that order. A line takes at most one
``FILL_WRITE`` between clears, because a second one would replace the first
one's bytes outside its own byte enables (an assertion checks this). Byte
enables are used for ``FILL_WRITE`` only.

4.3 Timing
----------

The DAT port feeds a two-entry DAT-in stage, so the RAM enables and
``dat_wr_ready_o`` start at flops. A ``FILL_WRITE`` at the head of the stage
goes to the write region at once, and a ``FILL_SNOOP`` waits there until its
bank's fill region takes it. ``dat_wr_ready_o`` is low while the stage is full,
which lasts at most two cycles in a row, whatever the source of the waiting
write. A DAT write is written to its region in the cycle before its
``dat_wr_done_o`` pulse, and the pulse comes two to six cycles after the
handshake. There is one pulse per DAT write, in handshake order.

Each bank's fill region takes one write per cycle, round robin over the stage
head, the array port and the memory port, so the array and memory ports
together take at most one write per bank and cycle. The write region can be
written in the same cycle as the fill region of its bank. Writes are never
dropped. A port waits for ready, and every waiting write port is served within
three cycles.

Each bank takes one read per cycle, round robin over the three read ports. The
flags that decide which regions a read enables are looked up for all three read
ports before the arbiter picks one, so the RAM read enables follow the grant
closely. A read waits while an array or memory write to its line is requested, and while a
DAT write to its line has been taken in an earlier cycle and has not had its
done pulse. A write is seen by any read accepted in a later cycle than its
handshake, so a read accepted in the cycle of a DAT handshake to its line
returns the line without that write. Read data is valid exactly two cycles
after the read handshake, with ``*_rd_data_valid_o`` high for that cycle.

A clear acts after every DAT write to its line whose done pulse comes in the
cycle of the clear or earlier, and before every other one. A clear that comes
before the done pulse of a ``FILL_WRITE`` therefore does not allow a second
``FILL_WRITE`` to the line (section 4.2).

4.4 Ports
---------

The ports of ``blr_dbuf`` are listed below. The parameter ``CLEARS`` (default 2)
sets the number of clear lanes.

.. list-table:: blr_dbuf ports
   :header-rows: 1
   :widths: 26 6 22 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clear_i``
     - in
     - ``id_pulse_t [CLEARS]``
     - Fill state clear of a home ID at its allocation.
   * - ``dat_wr_valid_i`` / ``dat_wr_ready_o``
     - in / out
     - valid/ready
     - Inbound DAT from the ingress, into the DAT-in stage (section 4.3).
   * - ``dat_wr_i``
     - in
     - ``dbuf_wr_t``
     - Home ID, source (``FILL_WRITE`` or ``FILL_SNOOP``), byte enables,
       poison and data.
   * - ``dat_wr_done_o``
     - out
     - ``dbuf_wr_done_t``
     - Pulse per DAT write, in the cycle after it reaches the buffer:
       home ID and source.
   * - ``array_wr_valid_i`` / ``array_wr_ready_o``, ``array_wr_i``
     - in / out
     - valid/ready, ``dbuf_wr_t``
     - Data array read return, source ``FILL_ARRAY``.
   * - ``mem_wr_valid_i`` / ``mem_wr_ready_o``, ``mem_wr_i``
     - in / out
     - valid/ready, ``dbuf_wr_t``
     - Memory read return, source ``FILL_MEM``.
   * - ``egress_rd_valid_i`` / ``egress_rd_ready_o``, ``egress_rd_id_i``
     - in / out
     - valid/ready, ``HOME_ID_W``
     - CompData read by the egress.
   * - ``array_rd_valid_i`` / ``array_rd_ready_o``, ``array_rd_id_i``
     - in / out
     - valid/ready, ``HOME_ID_W``
     - Line read by the data array for a bank write.
   * - ``mem_rd_valid_i`` / ``mem_rd_ready_o``, ``mem_rd_id_i``
     - in / out
     - valid/ready, ``HOME_ID_W``
     - Line read by the memory port for a WBB copy.
   * - ``egress_rd_data_valid_o``, ``array_rd_data_valid_o``,
       ``mem_rd_data_valid_o``
     - out
     - 1
     - Read data valid, two cycles after that port's handshake.
   * - ``egress_rd_data_o``, ``array_rd_data_o``, ``mem_rd_data_o``
     - out
     - ``LINE_W``
     - Merged line.
   * - ``egress_rd_poison_o``, ``array_rd_poison_o``, ``mem_rd_poison_o``
     - out
     - ``GRANULES``
     - Merged poison.

5 Package types
===============

The types below are defined in ``blr_pkg`` for these units and their
neighbours.

.. list-table:: Package additions
   :header-rows: 1
   :widths: 24 76

   * - Type
     - Fields
   * - ``snp_rsp_t``
     - ``valid``, ``id``, ``src_is_cluster``, ``src_cluster``, ``resp``,
       ``pull``
   * - ``id_pulse_t``
     - ``valid``, ``id``
   * - ``dbuf_wr_t``
     - ``id``, ``src``, ``be``, ``poison``, ``data``
   * - ``dbuf_wr_done_t``
     - ``valid``, ``id``, ``src``
   * - ``wbb_fill_t``
     - ``idx``, ``poison``, ``data``
   * - ``PASS_BANK_CMDS``
     - Bank commands one pass can queue in P5 (2)

6 Limitations
=============

The following limits are known.

.. list-table:: Limitations
   :header-rows: 1
   :widths: 45 55

   * - Limit
     - Reason
   * - Two flipped bits in a granule stored as poison can decode as a
       corrected single-bit error, and the granule is then returned
       unpoisoned.
     - The poison code inverts seven check bits, so poison plus a double
       error aliases to a single-bit syndrome.
   * - Only one snoop error report leaves per cycle.
     - Further answers dropped in the same cycle are not reported.
   * - Data error reports carry no line address.
     - The data array holds no tags.
   * - The snoop engine has no testbench of its own.
     - It is to be covered by the top-level tests. The data array
       (``dv/unit/data``) and the data buffer (``dv/unit/dbuf``) have their
       own.
