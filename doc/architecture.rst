.. =============================================================================
   architecture.rst : slice microarchitecture, storage, ordering, budgets
   =============================================================================

=====================================
Bolster-LLC Slice Microarchitecture
=====================================

1 Design
========

The slice is built around a tracker table and a tag pipeline. Every accepted
request takes one of 96 trackers, and an address-hazard CAM keeps one active
transaction per line by chaining younger requests for the same line behind it.
The active transaction makes one pass of the six-stage tag pipeline, which
reads the LLC tags and the snoop filter (SF) of the line's set together,
decides the whole outcome, writes the new tag and SF state, and reserves every
resource that the transaction will use later. The tracker then collects snoop
responses, data and CompAck, and retires. Data moves through a data buffer line
owned by the transaction, so the data array sees only whole-line reads and
writes.

The slice runs on one clock (``clk_i``, 384 MHz) with one active-low
asynchronous reset, released through the reset synchronizer wrapper. The ports,
flows and registers are specified in Bolster-LLC Slice Interface
Specification. The signal-level contract between units is given in Bolster-LLC
Slice Unit Interfaces.

2 Units
=======

The slice is divided into the units below.

.. list-table:: Units
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Job
   * - Ingress
     - Credited queues for REQ (two lanes, each with its own credits), both RSP
       lanes and DAT in. Request classification, the Retry policy, owed
       credits and PCrdGrant, and routing of inbound responses and data by
       home ID.
   * - Tracker table
     - 96 trackers with their state machines, the 16-entry BI table, the
       hazard CAM over all 112 home IDs, same-line chains, the busy-way CAM,
       the tracker payload RAM and the pick arbiter of the pipeline. It also
       runs the StashWrite states (SnpStash, pull or decline).
   * - Tag pipeline
     - One pass per cycle over the banked tag and SF arrays: SECDED,
       lookup, partition-aware SRRIP victim choice, SF update, resource
       reservation, and the data-bank and memory commands of the pass.
   * - Snoop engine
     - One SNP flit per target cluster, response counting per home ID, and
       the completion pulse with dirty, shared and pull flags.
   * - Data array
     - Four set-interleaved banks of way-group macros with in-order command
       queues, 64-bit SECDED granules, poison, light sleep and bank clock
       gates.
   * - Data buffer
     - One 64-byte line per home ID with byte enables and poison, filled by
       source priority.
   * - Egress
     - SNP, RSP and DAT out with outbound credits and arbitration.
   * - Partition unit
     - 32 way masks and quotas, occupancy counters and memory-bandwidth
       monitors.
   * - Memory port
     - AXI4 manager with 64 read and 48 write trackers, the 16-entry WBB, its
       address match in P2, and poison to and from memory.
   * - Maintenance engine
     - Clean and invalidate by address, by set and way and by partition,
       full flush, patrol scrub, way drain and the initialization sweep.
   * - Power controller
     - PMU handshake, way gating with drain, retention and off, clock-gate
       enables per stage and per bank, and bank light sleep.
   * - Registers
     - APB4 completer with configuration, error logs, interrupts, counters and
       monitor read-out.
   * - Common blocks
     - RAM wrappers with simulation models, clock gate, reset synchronizer,
       FIFOs, arbiters and SECDED encoders and decoders.

Types, opcodes, flit structs and parameters come from ``blr_pkg``. The link
front of the ingress and egress (inbound queues, credit returns and outbound
credit counters), the power controller and the registers form the always-on
part.

3 Tag pipeline
==============

The pipeline takes one pass per cycle and never stalls after the pick. The tag
and SF arrays are split into the same four banks as the data array, each a
single-port macro with one access per cycle. An SRAM access takes two cycles:
the address leaves a flop with no logic but a mux, and the read data is
captured in a flop at the end of the second cycle. The stages are listed below.

======  ==========================================================================
Stage   Work
======  ==========================================================================
P0      Pick one ready tracker, BI or engine operation, round robin by class,
        skipping the bank that the pass in P4 writes next cycle. Early wake of
        the data bank.
P1      Tag and SF read address to the bank. Same-set check against P2.
        Busy-way CAM search starts. WBB and write-tracker match starts.
P2      Read data captured. Busy-way mask, WBB and write-tracker match captured.
        Tracker payload available.
P3      SECDED check and correction of 16 tag and 16 SF ways, or the rows
        forwarded from a pass ahead on the same set, tag compare, LLC hit way,
        SF hit.
P4      Decision: hit or miss, grant, snoops, LLC victim, SF victim, quota check,
        reservation of every resource, or replay.
P5      Full-row write of tag and SF, data-bank commands, snoop and memory
        requests, BI creation, tracker update, occupancy update.
======  ==========================================================================

A pass that finds a resource short is replayed with no side effect, and its
tracker sleeps until that resource frees. A pass may follow a pass on the same
set two or three cycles later. It then takes, on entering P3, the tag and SF rows
that the pass ahead wrote and the ways that it reserved. A request or stash-clear
pass is replayed when its own line is one that the pass ahead removed from the LLC
or from the SF. A pass one
cycle behind on the same set is killed in P1 and replayed at once, and the pick
skips a tracker whose set equals that of the pick one cycle before. Four cycles
apart cannot occur, because the pick skips the bank that P4 writes next cycle
(Bolster-LLC Tag Pipeline and Partitions, section 1.1).

4 Storage
=========

Every array over 4,096 bits sits behind the single-port (``blr_ram_sp``) or
1R1W (``blr_ram_1r1w``) RAM wrapper. The wrapper maps it onto ASAP7 fakeram7
single-port macros or fakeregfile 1R1W macros, which have no write mask, and
counts enables for the energy tests. The planned mapping is listed below for
the full size and for the 256-set layout configuration.

.. list-table:: Arrays and macros
   :header-rows: 1
   :widths: 16 28 28 28

   * - Array
     - Organization (full size)
     - Macros, full size
     - Macros, 256 sets
   * - Tag
     - 4 banks of 512 rows by 16 ways of 47 bits (valid, dirty, PartID,
       RRPV, 31-bit tag, 7 check bits), 752 bits a row
     - Per bank 2 deep by 3 wide ``fakeram7_256x256``, 24 in all
     - 64 rows by 800 bits. Per bank 4 wide ``fakeram7_64x256``, 16 in all
   * - SF
     - 4 banks of 512 rows by 16 ways of 58 bits (valid, unique, 16-bit
       presence, RRPV, tag, 7 check bits), 928 bits a row
     - Per bank 2 deep by 4 wide ``fakeram7_256x256``, 32 in all
     - 64 rows by 976 bits. Per bank 4 wide ``fakeram7_64x256``, 16 in all
   * - Data
     - 4 banks of 4 way-group macros, each 2,048 rows (set and way in group)
       by 576 bits (8 granules of 72 bits)
     - Per way group 15 wide ``fakeram7_2048x39``, 240 in all
     - 256 rows. Per way group 3 wide ``fakeram7_256x256``, 48 in all
   * - Data buffer
     - 112 lines of 584 bits (data, byte enables, poison) in two 1R1W banks
       of 56 rows by home ID parity
     - Per bank 10 wide ``fakeregfile_64x64``, 20 in all
     - Same
   * - Tracker payload
     - 96 entries of 37 bits, 1R1W
     - One ``fakeregfile_128x64``
     - Same
   * - WBB data
     - 16 lines of 520 bits (data, poison), 1R1W
     - 12 wide ``fakeregfile_32x46``
     - Same

A hit reads one row of one way-group macro, which the energy proxy counts as
one data macro enable, although the wrapper spreads the row over several
physical macros. Tag and SF writes are whole rows of the row read in the same
pass. The data array takes only whole-line writes, because partial writes are
merged in the data buffer first. The hazard CAM (112 line addresses), the
busy-way CAM and the WBB addresses are flops, because every entry is compared
in every cycle.

5 Ordering rules
================

The following rules keep the slice coherent. Their effect at the ports is
stated in Bolster-LLC Slice Interface Specification.

1. One active transaction per line. The hazard CAM compares each new request
   with every live tracker and BI entry. A match joins the tail of that line's
   chain, and the chain advances in order when its head retires. Two
   allocations to one line in consecutive cycles are chained through a bypass.
2. A WriteBack gets CompDBIDResp only when it becomes the head of its chain.
   WriteUnique and StashWrite get DBIDResp at allocation, because the I/O
   agent holds no copy of the line.
3. Each transaction makes one pass, after its data has arrived if it has
   any. The pass writes the final tag, RRPV and SF state of its line, reserves
   the LLC way for data it will write later, queues its bank reads, and
   reserves every downstream slot it will use (bank queue, snoop queue, memory
   read tracker, WBB entries, BI entry). A way reserved for data that a snoop
   may return dirty gets its dirty bit set in the row that the pass writes. The
   only second pass is the one that clears the presence of a stash target that
   declined, and it runs before the StashWrite retires.
4. A BI for SF victim Y joins Y's chain right behind the head if the head's pass
   is done, and at the head otherwise, so every later SF lookup of Y sees the
   BI's effect. The BI sends its snoops only once it is the head. If Y is
   resident in the LLC, the BI reserves Y's way for dirty data and that way is
   removed from the same pass's LLC victim candidates. Otherwise its dirty data
   goes to a reserved WBB entry.
5. A pass on a set never decides on a row older than the last completed pass
   on that set. Passes on one set are at least two cycles apart in the pipeline.
   A pass two or three cycles behind another on its set takes the other's
   written rows and reserved ways in P3. A request or stash-clear pass replays
   when its line is one that the other removed from the LLC or the SF.
6. Data-bank queues are in order. A tracker retires only after its data
   writes have been performed and its CompAck (if any) has arrived, so a read
   queued by a later pass sees them.
7. The victim choice excludes ways reserved by any tracker or engine, gated
   and draining ways, ways outside the partition's mask (unless the partition
   is at its quota), and the way of this pass's SF victim.
8. The memory port holds at most one AXI transfer per line and the WBB at most
   one entry per line. A new write to a line still in the WBB overwrites it in
   place, and one whose data has left waits for the B response. A WBB entry's
   address is matched from the cycle its pass reserves it. An entry reserved
   for data still to come stays allocated to its line until the data or a
   clean snoop response arrives, even if its older data goes to memory
   meanwhile.
9. Inbound RSP and DAT are always sunk, because each targets a home ID that
   reserved its buffer line before asking.
10. A data buffer line fills by priority whatever the arrival order: write
    bytes, then dirty snoop data, then LLC or memory data. A read that snooped
    a unique holder sends CompData only after the snoop response.
11. A freed tracker goes first to a pass that waits for a tracker to hold a BI,
    then to an owed PCrdGrant, round robin over nodes and classes. While such a
    pass waits, no PCrdGrant is issued and no new request is admitted. A new
    request is admitted while credits are owed only when a tracker remains
    after every owed credit has one. The REQ queue has a new lane for normal
    first sends and a priority lane for eviction requests and resends, each
    with its own slots and credits, so an eviction request or a resend never
    waits for a credit behind new requests (Bolster-LLC Design Review, AR-1).
    A new request that cannot be admitted waits at the head
    of its lane, and the other lane is served past it. It gets RetryAck after
    ``RETRY_WAIT`` failed cycles of its own wait, or while such a pass waits,
    and never because of what is queued behind it. The priority lane replaces
    the immediate RetryAck of a head with an eviction request or a resend
    behind it (Bolster-LLC Design Review, RW-1 and RW-2). No count is shared
    by successive heads (RW-3), because after one long wait such a count
    answers every later head at once and keeps a saturating miss stream in
    Retry.
12. A stash target declines while it has any request outstanding for the line.
13. A scrub repair is a transaction in the line's chain that re-reads,
    corrects and writes the line.

6 Budgets
=========

The targets are the figures of Bolster-LLC requirements, Targets. The design
figures below show why each fits. The column "Measured by" names the test and
make target that measures each. The measured figures are given in Bolster-LLC
Slice Verification, section 5, and in Bolster-LLC Synthesis and Timing.

.. list-table:: Budgets
   :header-rows: 1
   :widths: 22 58 20

   * - Target
     - Design figure
     - Measured by
   * - 0.85 read hits per cycle per slice, every line resident, 16 clusters
     - One pass per hit at one pass per cycle. Per-bank port use is about 50%
       (reads and writes). One DAT flit per hit. A tracker lives about 20
       cycles plus the fabric round trip, so 0.85 x 40 = 34 trackers at a
       20-cycle round trip. The working set fits the LLC and the SF, so no BI
       occurs.
     - ``make test`` (``top_hit_rate``)
   * - 0.5 read misses per cycle with a 100-cycle memory (12.3 GB/s per slice)
     - 64 AXI reads over about 105 cycles give 0.61 lines per cycle. Pass use
       is 0.5. A full SF evicts one entry per miss, so RSP in carries 0.5
       CompAck and 0.5 SnpResp per cycle over two lanes (50%), and SNP out 0.5.
       Trackers: a miss tracker lives about 156 cycles, 112 of them gathering
       memory data, so 0.5 x 156 = 78 are busy, within 92. With one Retry per
       request a granted tracker also idles for the PCrdGrant and resend round
       trip (about 33 cycles), and 0.5 x 189 = 95 exceed 92. REQ in then
       carries a new request and a resend per line and RSP out a RetryAck and
       a PCrdGrant, 1.0 flit per cycle each, which fills both links. Retries
       must therefore be rare, and the REQ credits hold the excess back. BIs:
       0.5 x (6 + 2 x 10) = 13 entries, within 16.
     - ``make test`` (``top_miss_rate``)
   * - A read hit enables one data macro, a miss none before the fill
     - Tags are read first. Only the hit way's group macro is read, and a
       victim is read only when it is dirty.
     - ``make test`` (``dir_energy``)
   * - Gated ways see zero enables
     - Ways are drained before they are gated. Scrub, fills and victim choice
       skip gated groups.
     - ``make test`` (``pwr_gated``)
   * - Data-bank clock enables off at least 70% of cycles at a 20% load mix
     - About 0.05 operations per bank per cycle, each holding the bank clock 3
       to 4 cycles, so the clock is on 15% to 20% of cycles.
     - ``make test`` (``pwr_bank_idle``)
   * - 8 dirty ways (16,384 lines) drained within 48,000 cycles, hits to the
       other ways at least half their unloaded rate
     - 48 writes over about 104 cycles give 0.46 lines per cycle, about
       36,000 cycles. A drain pass evicts as many draining dirty lines of its
       set as WBB entries are free. The drain needs under 10% of the passes
       and about 0.1 reads per bank per cycle.
     - ``make drain-full`` (``pwr_drain``), and its 256-set form in ``make
       test``
   * - 384 MHz (2,604 ps) at the slow and fast corners
     - The deepest logic is the 112-entry CAM compare, the 96-way pick, the
       16-way SECDED with tag compare, and the victim choice. None crosses a
       stage.
     - ``make synth`` before placement, ``make pnr`` per unit
   * - Layout
     - Wide storage and the tracker payload are in RAM wrappers. The 256-set
       slice still has about 30,000 flops and 80,000 to 100,000 cells, so
       layout runs unit by unit at the reduced size from one configuration and
       SDC. The tracker table, the largest unit, must stay under 40,000 cells.
     - ``make synth``, ``make pnr``

The throughput tests run four slices on a mesh with a one-way latency of at
most 10 cycles. Each cluster's private cache is scaled to 256 KiB so that
private capacity per slice matches the sixteen-slice die, and clusters drop
clean lines silently. Clusters that send an Evict for every clean eviction
double the REQ flits and passes per line, which caps hits near 0.5 per cycle.
That variant is reported as a figure, not against the target.

7 Changes from the plan
=======================

The slice follows Bolster-LLC Slice Architecture with the changes below.

.. list-table:: Changes and reasons
   :header-rows: 1
   :widths: 40 60

   * - Change
     - Reason
   * - Every home ID, BI entries included, owns a data buffer line, so the
       buffer has 112 lines instead of 96.
     - Dirty BI data had no place to land while its WBB entry or LLC way was
       busy.
   * - A BI sends its snoops only once it is the head of its line's chain.
     - The tracker ahead of it may still be delivering the line to a cluster
       that the BI must invalidate.
   * - SNP ``txn_id`` and inbound ``txn_id`` carry the home ID (0 to 111), not
       the tracker index.
     - BI snoops need responses routed to BI entries.
   * - While a pass waits for a tracker to hold a BI, no PCrdGrant is issued
       and no new request is admitted.
     - Otherwise freed trackers go to resends and the BI, on which those
       trackers wait, never gets one.
   * - A stash target declines while it has any request outstanding for the
       line, not only a WriteBack or an Evict (SR-1).
     - A target that pulled with its own read outstanding could receive its
       read's CompData after the stash data and lose a write it had made.
   * - The first pass of a StashWrite records the target as present and
       unique. After a decline, a second pass clears it before the StashWrite
       retires (SR-2). This is the one exception to the one-pass rule.
     - Presence must cover the target if it pulls, and must not stay set when
       it declines.
   * - A WBB entry reserved for data still to come stays allocated to its line
       until that data or a clean response arrives (SR-3).
     - The entry could otherwise be freed when its older data went to memory
       and be reused, and the BI data would be lost.
   * - A reset of the slice requires every requester to be reset with its L2
       invalidated, besides the mesh stop and the memory subordinate (SR-4).
     - The SF is lost in the reset, so L2 lines would no longer be snooped.
   * - Passes on one set may be two or three cycles apart, with the rows and
       reserved ways of the pass ahead forwarded into P3, instead of never
       overlapping between P1 and P5. The pick skips a tracker of the set
       picked in the cycle before.
     - With one pass per set every five cycles, sixteen streams that advance
       over the same sets spent half the picks on replays and streaming misses
       stayed at 0.45 lines per cycle against 0.5 (``top_miss_rate``, ``make
       test``).
   * - A scrub repair of a correctable data error is a transaction in the
       line's chain that re-reads, corrects and writes (SR-5).
     - A repair outside the chain could overwrite a newer write with the older
       corrected data.
   * - A SnpResp with ``pull`` set from a node that is not the stash target is
       logged as a protocol error.
     - Only the stash target may pull.
   * - Maintenance passes carry home IDs 112 to 117, which no tracker or BI
       entry owns. The ID names the pass's line selection. Scrub passes carry
       118.
     - The pipeline returns a result for every pass, and a tracker takes
       every result that carries its own ID.
   * - The BI table must hold at least one entry. Its size is not a
       configuration option.
     - The protocol model deadlocks without it (``protocol_old_bi_trackers``):
       with every tracker taken, a pass waiting for a BI tracker and an
       eviction chained behind it can never free one.
   * - ReadUnique's CompData and CleanUnique's Comp wait for every snoop
       response, not only that of a unique holder.
     - Otherwise E is granted while S copies still exist.
   * - WriteBack and Evict clear the SF unique bit only when the requester was
       present.
     - A requester that lost the line to an earlier snoop must not clear the
       unique bit of the new owner.
   * - A new request is admitted while PCrdGrants are owed when a tracker of
       its class remains after every owed credit has one, and PCrdGrant and
       RetryAck leave through separate response queues.
     - With every new request retried while any credit was owed, a slice under
       a miss stream stayed in Retry, held about a third of its trackers for
       resends and sent a RetryAck and a PCrdGrant per request, so streaming
       misses ran at 0.38 lines per cycle (``top_miss_rate``).
