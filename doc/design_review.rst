.. =============================================================================
   design_review.rst : design review findings, fixes and covering tests
   =============================================================================

==========================
Bolster-LLC Design Review
==========================

1 First review
==============

Before design work, the plan in Bolster-LLC Slice Architecture was checked by
working concrete cases through it: operations meeting on the same state, full
queues, errors and mode changes in mid-operation, and the budgets. Each finding
below was shown with a failing case, and the fix is part of Bolster-LLC Slice
Microarchitecture. The findings are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - DR-1
     - A WriteBack chained behind another cluster's ReadUnique gets
       CompDBIDResp at once. Its data leaves the cluster before the older
       SnpUnique arrives, the snoop finds nothing, the reader gets stale data,
       and the WriteBack later overwrites newer data.
     - High
     - CompDBIDResp is sent only when the WriteBack becomes the active
       transaction of its line.
     - ``tracker_dr1`` and ``dir_dr1`` (pass); ``protocol_old_wb_early``
       fails as required (``make model``)
   * - DR-2
     - A partial WriteUnique or StashWrite that misses the LLC and gets no
       dirty snoop data is written with stale bytes around it.
     - High
     - The pass reserves a memory read (checking the WBB) and the fill is
       merged under the inverse byte enables.
     - ``dir_write_unique`` (pass); partial writes in the ``top_random*``
       tests (pass)
   * - DR-3
     - An AXI read error on a fill leaves the new tag valid over the victim's
       old data, so a later hit returns another line's data without poison.
     - High
     - The reserved way is written with every granule poisoned, and the line
       stays allocated.
     - ``dir_dr3`` (pass)
   * - DR-4
     - A Comp sent just before RETENTION has its credit returned while the
       egress is unclocked. The credit is lost and the slice eventually hangs.
     - High
     - The link front (inbound queues, credit returns, outbound credit
       counters) is always on.
     - ``pwr_retention``, ``dir_pmu`` (pass)
   * - DR-5
     - A reset of the slice alone in mid-traffic leaves the mesh with extra
       credits, reuses a live AXI ID for a new read, and empties the SF while
       clusters hold lines.
     - High
     - The mesh stop and the memory subordinate must be reset with the slice.
       AXI responses with no outstanding ID are dropped and logged. See also
       SR-4.
     - ``dir_reset`` (pass)
   * - DR-6
     - One pass picks line Y's LLC way as its victim and Y as its SF victim.
       The BI's dirty data and the fill both write that way, and one is lost.
     - High
     - Y's LLC way is removed from the same pass's victim candidates.
     - ``tagpipe_dr6`` (pass), ``dir_dr6`` (pass);
       ``pipeline_old_sf_victim_way`` fails as required (``make model``)
   * - DR-7
     - A partition at its quota whose mask shrinks to ways holding none of its
       lines can never allocate again, and its old lines are never replaced.
     - Medium
     - A partition at its quota replaces its own lines in any way that is not
       gated, draining or reserved, whatever its mask.
     - ``tagpipe_quota_mask`` (pass); ``dir_part_quota_full_set`` (pass),
       ``dir_part_mask_shrink`` (pass)
   * - DR-8
     - An AXI write error arrives after the dirty data has left the WBB. Later
       reads see the memory's old value.
     - Medium
     - None in the design, because the data is no longer held. The error is
       logged as fatal data loss with its address and raises the interrupt.
     - ``dir_errors`` (pass)
   * - DR-9
     - A drain pass that needs eight WBB entries at once starves under
       write-heavy traffic, and the PMU request is never answered.
     - Medium
     - A drain pass evicts as many lines as WBB entries are free (at least one)
       and revisits the set. The WBB serves drain and other passes in turn.
     - ``tagpipe_drain``, ``pwr_drain``, ``make drain-full`` (pass)
   * - DR-10
     - Clusters that send an Evict for every clean eviction double the REQ
       flits and passes per line, capping hits near 0.5 per cycle.
     - High
     - The throughput tests use clusters that drop clean lines silently, as
       MESI allows. The Evict variant is measured and reported as a figure.
     - ``top_hit_rate_evict`` and ``top_miss_rate_evict`` report 0.47 hits
       and 0.25 miss lines per cycle per slice (``make test``)
   * - DR-11
     - With a plain-bit slice hash (for example slice = a[7:6]) every line of
       a slice falls in one bank and a quarter of the sets.
     - High
     - The set index folds the next index bits in twice, the second time
       shifted by one (a[16:6] ^ a[27:17] ^ a[27:18] at 2,048 sets), because
       the plain fold a[16:6] ^ a[27:17] left a slice a quarter of its sets
       under an XOR-chunk hash (section 6).
     - ``top_hit_rate`` and ``top_hit_rate_hash1`` report bank balance of
       0.89 to 0.97 with two hashes (``make test``); ``top_random_hash1``
       (pass)
   * - DR-12
     - Under backlog, normal requests hold all 92 general trackers and BIs are
       left with 4, so misses fall to about 0.13 per cycle. With Retry
       promises, every tracker can end up waiting for a BI tracker.
     - High
     - BIs run in a 16-entry BI table that joins the hazard CAM. A freed
       tracker goes to a waiting pass before any PCrdGrant.
     - ``tracker_exhaust`` and ``dir_retry`` (pass);
       ``protocol_old_bi_trackers`` deadlocks as required (``make
       model``); ``top_miss_rate`` (listed as failing)
   * - DR-13
     - Under overload each request is retried once, adding a Retry round trip
       to each tracker's life and doubling REQ in and RSP out flits.
     - Medium
     - The budget was recomputed with the BI table: 84 of 92 trackers at the
       miss target, even with one Retry per request.
     - ``top_miss_rate`` (listed as failing)
   * - DR-14
     - The 256-set layout configuration keeps all the control logic, about
       80,000 to 100,000 cells, more than the machine routes.
     - Medium
     - Layout runs unit by unit at the reduced size. The tracker payload moves
       into a RAM wrapper, and the tracker table stays under 40,000 cells.
     - A one-off synthesis of the tracker table gave 101,044 cells, over
       the 40,000-cell budget (Bolster-LLC Known Issues); ``make synth``
       and ``make pnr`` are not written
   * - DR-15
     - An SF victim held in M by a cluster is resident clean in the LLC. The
       BI writes the dirty data into that way but its tag stays clean, so a
       later eviction drops it.
     - High
     - A pass that reserves a way for possibly dirty snoop data sets that
       way's dirty bit in the row it writes.
     - ``tagpipe_dr15`` (pass), ``dir_dr15`` (pass);
       ``pipeline_old_bi_dirty_bit`` fails as required (``make model``)
   * - DR-16
     - A ReadShared that snoops a unique holder and also reads the LLC gets
       the snoop's dirty data first. The later LLC read overwrites it, and the
       stale value is returned and stored.
     - High
     - The data buffer fills by priority (write bytes, snoop data, then LLC or
       memory data) whatever the arrival order. CompData waits for the snoop
       response.
     - ``dir_dr16`` (pass)
   * - DR-17
     - Two WBB entries for one line (a write without allocation and a later
       BI) drain out of order and leave the older data in memory. A read can
       match the stale entry.
     - Medium
     - At most one WBB entry per line, overwritten in place. A write whose old
       data has left waits for B. The address is matched from the
       reservation.
     - ``dir_dr17`` (pass); ``WbbOneEntryPerLine`` proved for every depth
       at 2 WBB entries (``make formal``, ``mem_wbb_entries2``), not
       decided at 3 or more entries

2 Second review
===============

A second review worked further protocol cases through the design, and each
fix is part of Bolster-LLC Slice Microarchitecture. The findings are listed
below.

.. list-table:: Second review findings
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SR-1
     - Stash pull with the target's own read outstanding. The target has a
       ReadShared for the line chained behind the StashWrite, pulls the line,
       installs it in E and writes it. Its own ReadShared then completes with
       the LLC's older copy, which overwrites the newer data.
     - High
     - A stash target declines while it has any request outstanding for the
       line, not only a WriteBack or an Evict.
     - ``protocol_old_stash_decline`` fails as required (``make model``);
       ``dir_stash`` (pass); ``dir_stash_decline_outstanding_read``
       (pass)
   * - SR-2
     - False presence after a decline. The StashWrite's pass records the
       target as present and unique in case it pulls. After a decline the
       target stays recorded as a holder of a line it does not have, so its
       chained CleanUnique is answered with Comp and no data. The target then
       waits for data forever or completes its store on its old copy, which
       destroys the I/O write.
     - High
     - The home clears the declined target's presence and unique bit with a
       second pass before the StashWrite retires. This is the one exception to
       the one-pass rule.
     - ``protocol_old_stash_presence`` fails as required (``make
       model``); ``tracker_stash`` (pass)
   * - SR-3
     - Data losing its WBB entry. A BI (or a WriteBack without allocation, or
       a dirty victim) reserves the WBB entry that already holds older data
       for its line. The older data is sent to memory, the
       entry is freed and reused for another line, and the BI's dirty data
       then has no entry or lands in the wrong one.
     - High
     - A WBB entry reserved for data still to come stays allocated to its
       line until that data or a clean snoop response arrives, even if its
       older data is sent to memory meanwhile.
     - ``pipeline_old_wbb_release`` fails as required (``make model``);
       ``dir_sr3`` (pass)
   * - SR-4
     - Reset of the slice alone. The SF is lost while clusters still hold
       lines, so those lines are never snooped again. Two clusters can then
       hold one line writable, and a cluster's M data can be overwritten.
     - High
     - None in the design, because the lost SF state cannot be rebuilt. The
       specification requires every requester to be reset with its L2
       invalidated, and the mesh stop and the memory subordinate to be reset
       with the slice.
     - ``dir_reset`` (pass)
   * - SR-5
     - Scrub overwriting a newer write. The scrub reads a line with a
       correctable error, a write to the line completes, and the scrub then
       writes back the older corrected data.
     - High
     - A correctable error found by the scrub is repaired by a transaction in
       the line's hazard chain that re-reads, corrects and writes.
     - ``maint_scrub``, ``scrub_random``, ``tracker_repair``,
       ``tagpipe_scrub_fix`` (pass)

3 Same-set pass review
======================

Before its RTL, the change that lets passes on one set follow two or three
cycles apart was reviewed by working the cases below through Bolster-LLC
requirements, the specification and the written change, cycle by cycle. Only
the documents were read. No RTL, testbench or model was read or run, and none
of the tests named below had been written at the time. The row of SS-8 has
since been given the test that covers it. In every case pass A is picked
in cycle 0, so it writes its rows and makes its reservations in cycle 5, and
pass B on the same set is picked in cycle 2 (P3 in cycle 5, taking A's P5) or
cycle 3 (P3 in cycle 6, taking the copy held for one more cycle). The
findings, and the cases found sound, are listed below.

.. list-table:: Same-set pass review findings
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SS-1
     - A StashWrite of Y whose target declined has its stash-clear pass B
       picked in cycle 2 or 3 behind a miss A whose SF victim is Y (or a full
       flush pass that frees Y's entry). In cycle 5 A creates the BI, which
       goes ahead of the StashWrite because its pass is in flight. B takes A's
       SF row, is not replayed because only ``PASS_REQ`` was, and completes
       in cycle 7 or 8. The StashWrite then retires behind the BI, which still
       points at it, and the node chained behind it becomes active beside the
       BI, so Y has two active transactions.
     - High
     - A stash-clear pass is replayed like a request when the pass two or
       three cycles ahead removed its line, and the held copy of that pass
       keeps the lines it removed (Bolster-LLC Tag Pipeline and Partitions,
       section 1.1, with Bolster-LLC Tracker Table, section 4, and Bolster-LLC
       Slice Microarchitecture, sections 3 and 5).
     - ``tagpipe_fwd_stash_clear_bi`` (clear pass 2 and 3 behind an SF
       eviction and a full flush pass, replay expected);
       ``dir_stash_clear_behind_bi`` (not yet written)
   * - SS-2
     - The pipeline model still kills in P1 any pass whose set is held in P2
       to P5 and reads the row in P4 (Bolster-LLC Protocol Models, section
       3). Set 0 picked in cycles 0 and 2 kills the second pass there, so
       ``make model`` passes without reaching one state of the new rule, and
       with the rule put in, ``no two passes on one set between P2 and P5``
       fails on that trace. The forwarding and the removed-line replay are not
       model-checked, although a pipeline that reads protocol state and
       writes it later is to be model-checked before its RTL.
     - High
     - The pipeline model takes the new rule (P1 kill against P2 only, pick
       skip of the P1 set, P3 taking the rows and reserved ways of a completed
       pass two or three cycles ahead, removed-line replay). The overlap
       property becomes no two passes on one set in adjacent stages, the
       stale-row assertion stays, and a new property forbids a memory read of
       a line that is dirty in the LLC or has WBB data still to come. Old
       variants without the way forwarding and without the replay must fail.
       Section 1.1 of the tag pipeline document now says that the rule is not
       model-checked.
     - ``make model``: ``pipeline`` passes, and
       ``pipeline_old_no_row_forward``, ``pipeline_old_no_way_forward``,
       ``pipeline_old_no_removed_replay`` and
       ``pipeline_old_no_victim_replay`` fail as required
   * - SS-3
     - Bolster-LLC Slice Interface Specification, section 13, still said that
       two passes on one set never overlap and the younger is replayed, and
       the scrub repair of the tag pipeline document, section 3.1, replayed
       for the same set in flight. A testbench written from them expects a
       replay of B picked in cycle 2, which the rule now serves.
     - Low
     - Both texts now state the rule: a pass one cycle behind replays, and one
       two or three cycles behind decides on the result of the pass ahead.
     - ``tagpipe_fwd_random`` (random traffic on eight sets with picks one,
       two and three cycles apart on a set, not yet written)
   * - SS-4
     - The reason given for the change in Bolster-LLC Slice
       Microarchitecture, section 7, quotes 0.45 lines per cycle and half the
       picks spent on replays without naming what measured them.
     - Low
     - The row names ``top_miss_rate`` (``make test``), as Bolster-LLC Known
       Issues does.
     - ``top_miss_rate`` (listed as failing)
   * - SS-5
     - Case 1, two misses 2 and 3 apart. A takes way w (first invalid, else
       its SRRIP victim V1 after aging), reserves w and, for a dirty V1, a WBB
       entry on lane 0 with a ``BANK_READ_WBB``. B's busy mask, captured in
       cycle 4 or 5, lacks w, so B adds A's reserved ways in P3, starts from
       A's aged RRPVs, chooses among the other ways and ages again. B's P4
       sees ``wbb_free_i`` net of A's entry. A request for V1 picked in cycle
       2 or 3 replays, and one picked in cycle 5 matches V1's entry in P1 in
       cycle 6, the first cycle the memory port holds its address.
     - None
     - No fault found.
     - ``tagpipe_fwd_alloc`` (not yet written)
   * - SS-6
     - Case 2, hit behind the fill. A request for X is chained behind the miss
       A that installs X and is picked only after A retires, so it reads A's
       row from the array. A hit on Z of the same set in cycle 2 or 3 takes
       A's row and busy way w and hits its own way. A scrub or maintenance
       pass there sees w busy and revisits it.
     - None
     - No fault found.
     - ``tagpipe_fwd_hit_fill`` (not yet written)
   * - SS-7
     - Case 3, ReadShared A of X1 (miss, full SF set, SF victim Y) and
       WriteBack B of X2 in cycle 2 or 3. B takes A's SF row (X1 added, Y
       freed) and tag row (w reserved), removes its requester from X2's entry
       and hits or allocates outside w. With Y equal to X2 (owner
       mid-write-back) the BI goes ahead of B in cycle 5, B replays, the BI
       finds no data and B then writes its data.
     - None
     - No fault found.
     - ``tagpipe_fwd_writeback`` (not yet written)
   * - SS-8
     - Case 4, request B for the SF victim Y picked in cycle 2 or 3. The BI
       goes ahead of B in cycle 5 and B replays in cycle 7 or 8. A pick of Y's
       head in cycle 4 is blocked by A's bank, one in cycle 5 is dropped, and
       from cycle 6 B is no longer the head. A request for Y 2 or 3 cycles
       ahead of A is done when the BI is made, so the BI goes behind it and
       carries the presence that A took from it. Another line behind A sees
       Y's way busy (``to_llc``) and Y's entry gone.
     - None
     - No fault found for requests. The stash-clear pass is SS-1.
     - ``tagpipe_fwd_bi`` (request for Y and a miss on another line picked
       one, two and three cycles behind the pass that makes Y's BI, the miss
       kept out of the way that the BI reserves); ``tracker_bi_place`` for the
       placement (not run in this review)
   * - SS-9
     - Case 5, maintenance, drain and scrub passes 2 or 3 behind a request see
       its new line and reserved way and revisit. A request 2 or 3 behind a
       pass that invalidated its line (dirty, to the WBB on lane 0 or a drain
       lane) replays. Picked in cycle 5, it presents its line in cycle 6, the
       first cycle the memory port holds the entry's address (Bolster-LLC
       Memory Port and Maintenance Engine, section 3.2), so the match finds it
       with no cycle to spare. A request behind a scrub pass takes its row
       only after an error correction, and its bank commands queue after the
       check read.
     - None
     - No fault found.
     - ``tagpipe_fwd_maint``, ``tagpipe_fwd_drain``, ``tagpipe_fwd_scrub``
       (not yet written)
   * - SS-10
     - Case 6, A corrects a single-bit tag or SF error and rewrites the row.
       B takes the corrected entries, reports nothing and writes no
       correction. For a double-bit tag error A writes the way invalid and
       clean and reports once, so the counter is one too high once. A
       replayed A forwards nothing and B reports the error itself, and an
       error in the array that A did not write is found by B.
     - None
     - No fault found.
     - ``tagpipe_fwd_ecc`` (not yet written)
   * - SS-11
     - Other cases. A pass ahead replayed for a full queue or killed in P1
       forwards nothing, and B reads the unchanged row. Two allocations of a
       partition one line below quota 2 apart: the slack in B's P4 (cycle 6)
       already counts A's insert, so B replaces its own line and never A's
       reserved way. Four apart is blocked by the bank rule, and B's P1 read
       (cycle 3 or 4) and A's P5 write use different cycles of the bank. An
       initialization pass writes both rows whole. A reset clears the held
       copy with the stage valids.
     - None
     - No fault found.
     - ``tagpipe_fwd_replay_ahead``, ``tagpipe_fwd_quota``,
       ``tagpipe_fwd_bank``, ``tagpipe_fwd_init``, ``tagpipe_fwd_reset``
       (not yet written)

4 Retry wait review
===================

Before its RTL, the change that holds a new request at the head of the REQ
queue for up to ``RETRY_WAIT`` (32) cycles before RetryAck was reviewed by
working the cases below through Bolster-LLC requirements, the specification and
the written change, cycle by cycle. Only the documents were read (Bolster-LLC
Slice Interface Specification, sections 5 and 13, Bolster-LLC Ingress, Egress
and Registers, section 2.4, Bolster-LLC Slice Microarchitecture, sections 5 to
7, and Bolster-LLC Tracker Table). No RTL, testbench or model was read or run
in the review. The tests of RW-1, RW-2, RW-3, RW-5 and RW-7 were written with
the RTL afterwards, and those of RW-6, RW-10, RW-12, RW-13 and RW-14 later,
all run in ``make test``. The two-lane admission of Bolster-LLC Slice
Interface Specification, section 5.7, later replaced the fixes of RW-1 to
RW-3: a resend or an eviction request is decided past a waiting head, and
each new head waits its own count. Their tests were brought to those rules,
and the tests of RW-4, RW-8, RW-9 and RW-11 were written to them. Where each
was run is given in Bolster-LLC Slice Verification, section 7. Unless a case says
otherwise, 92 normal trackers are busy, the four reserved trackers are free, no
credit is held and no tracker retires during the case (every busy tracker waits
for memory data under a long programmed memory latency). The findings, and the
cases found sound, are listed below. The fixes of RW-1 to RW-7 are now part of
the specification.

.. list-table:: Retry wait review findings
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - RW-1
     - A WriteBack of cluster C sits in the REQ queue behind 15 new normal
       requests. Each normal head fails (five free trackers are needed) and
       waits its own 32 cycles, so the WriteBack reaches the head in cycle
       480 instead of cycle 15, while the four trackers reserved so that
       evictions always progress stay free. The written claim that a request
       behind the head waits at most ``RETRY_WAIT`` cycles longer is false by
       a factor of 15.
     - High
     - A failing head gets RetryAck at once while a WriteBack or an Evict is
       queued behind it (an OR over the class bits of the 16 flop slots).
     - ``dir_retry_wait_evict_behind_head`` (WriteBack at slots 2 and 16,
       admission on a reserved tracker within 16 cycles expected; ``make
       test``). Under the two lanes the WriteBack is expected within 10
       cycles of its arrival and each new head after its own count.
   * - RW-2
     - Five trackers are free and one of them is held for a resend of node A
       (``held_cnt`` 1, nothing owed). A new ReadShared of node B at the head
       fails (5 - 1 = 4 is not above four) and A's resend is directly behind
       it. The head waits for a tracker, the held tracker waits for the
       resend, and the resend waits for the head. Only the time-out breaks the
       cycle, so the held tracker idles 32 cycles and B gets RetryAck anyway.
       Before the change the resend was allocated in the next cycle.
     - Medium
     - A failing head gets RetryAck at once while a resend (``allow_retry``
       clear) is queued behind it, because a held tracker never serves it.
     - ``dir_retry_wait_resend_behind_head`` (resend allocated within two
       cycles of the head's first failure expected; ``make test``). Under the
       two lanes the resend is expected within 4 cycles of its arrival and the
       head is answered after its own count.
   * - RW-3
     - The queue holds 16 new normal requests and a WriteBack and a resend
       wait at the mesh stop with no REQ credit, where the rules of RW-1 and
       RW-2 cannot see them. With one count per head, a slot and its credit
       free only every 32 cycles, the last head is answered in cycle 512, and
       both waiting flits enter only as slots free one by one. The same holds
       after a ``trk_wait`` burst leaves more credits owed than trackers free
       in 32 cycles, because every head then times out.
     - Medium
     - The wait count is shared by successive heads and cleared only when a
       new request is allocated (and by reset), not by a RetryAck or a resend.
       Once 32 failed cycles pass with no new request allocated, every failing
       head is answered in its first cycle, so the case above ends with 15
       RetryAcks in cycles 32 to 46.
     - ``dir_retry_wait_stalled_queue`` (RetryAck times and credit returns
       checked; ``make test``). Under the two lanes every head is expected
       32 to 40 cycles after the one before it.
   * - RW-4
     - The I/O agent sends WriteUnique W1 and then W2 for line X. W1 fails
       for 32 cycles and gets RetryAck, a tracker frees in that cycle and W2
       is accepted, and W1's resend is accepted later. Line X ends with W1's
       data, which section 6 allows (order of acceptance), but the written
       change says that the order of one node's requests is kept, so a
       testbench written from it expects W2's data.
     - Medium
     - The sentence is replaced by the rule that a request receiving RetryAck
       takes its place in its line's order when its resend is accepted.
     - ``dir_retry_wait_order_io`` (W2 admitted while W1's resend is in the
       fabric, and the line read back with the data of the write accepted
       last)
   * - RW-5
     - The I/O agent sends a ReadShared, which is illegal for a node that is
       not a cluster, while no tracker is free. The written section 5.7 holds
       it 32 cycles and answers RetryAck with an owed credit, and section 11
       completes it with ``RESP_NDERR`` and no tracker. The two cannot both be
       checked.
     - Low
     - An illegal request is completed as soon as it reaches the head and is
       never held or retried.
     - ``dir_retry_wait_bad_req`` (Comp with ``RESP_NDERR``, no RetryAck and
       no PCrdGrant expected, also with the request behind a waiting head;
       ``make test``)
   * - RW-6
     - Three trackers are free, ten normal credits and no eviction credit are
       owed, and a WriteBack is at the head. Its test (3 - 0 above zero)
       passes at once, but the written change says that the head is admitted
       only once every owed credit has been granted.
     - Low
     - The text names the claim of each class. A normal head waits for every
       owed credit, an eviction head only for owed eviction credits.
     - ``dir_retry_wait_evict_claim`` (two WriteBacks with ten normal credits
       owed, admitted within 10 cycles of arrival; ``make test``)
   * - RW-7
     - The collision table of the interface specification (section 13) still
       answers "All trackers busy" with RetryAck at once, so a testbench
       written from it fails on every held request.
     - Low
     - The row now refers to the held request of section 5.7, which takes a
       freed tracker after a waiting BI pass and owed credits.
     - ``dir_retry_wait_stalled_queue`` (``make test``)
   * - RW-8
     - No cycle of waits through the REQ queue. A ReadUnique snoops cluster C
       while C's WriteBack for the line waits behind the head. C answers with
       SnpRespData at once (section 6, rule 7), CompAck arrives on RSP in and
       WriteData on DAT in, which are always sunk, and a request in the REQ
       queue is in no line's chain. Every busy tracker therefore retires
       without the queue moving, and the held head is answered within the
       wait.
     - None
     - No fault found.
     - ``dir_retry_wait_writeback_snoop`` (the WriteBack waits at the head of
       the priority lane with every tracker taken while the ReadUnique's
       SnpUnique is held in the slice, then the ReadUnique completes, the
       WriteBack is answered within its wait and its CBWriteData is
       cancelled)
   * - RW-9
     - ``trk_wait`` rising and falling. A head waiting since cycle 0 gets
       RetryAck in the first cycle ``trk_wait`` is high, and every head after
       it does too while it stays high. The freed tracker goes to the waiting
       pass, ``trk_wait`` falls, and the next head is tested as before. A
       waiting head raises no ``alloc_valid``, so the overflow offer may take
       the only free tracker. The table's own limit (a BI table of at least
       one entry) keeps the BI from waiting on the queue.
     - None
     - No fault found.
     - ``dir_retry_wait_trk_wait`` (a miss stream over a quarter of the sets
       makes passes wait for a BI tracker; no PCrdGrant and no admission of a
       new request during the wait, heads answered in it before their counts
       run out, the cover property ``RetryForTrkWait_C``);
       ``dir_admit_bi_overflow`` (heads already waiting when the wait
       starts); ``tracker_exhaust`` (not run in this review)
   * - RW-10
     - Owed credits and grants while the head waits. A freed tracker goes to
       a grant first, and the head's claim counts every owed credit, so a
       grant and a passing head in one cycle (six free, one owed) leave four
       free trackers for the eviction class. Owed credits cannot starve, and
       the head is answered within the wait whatever the grants do.
     - None
     - No fault found.
     - ``dir_retry_wait_owed`` (two trackers free while a head waits with one
       credit owed, admissions checked against the claims; ``make test``)
   * - RW-11
     - Scrub repair racing the head. With 91 normal trackers busy and five
       free, a head passes and a repair wins A0 in the same cycle. The head keeps its offer and
       takes the next free tracker, so 92 trackers stay normal and the repair
       has used a reserved one, which Bolster-LLC Tracker Table, section 5,
       already allows, as it allows a repair to take a tracker ahead of an
       owed credit. The wait adds nothing, and repairs are rare.
     - None
     - No fault found.
     - ``dir_retry_wait_scrub_repair`` (repairs throughout 120 admissions with
       91 normal trackers held, every head decided within its wait and every
       admission against the claims; a repair and an admission in the same
       cycle cannot be seen from the ingress, so it is not known whether the
       case occurred); ``dir_retry_wait_scrub_rows`` (48 flipped rows written
       back while 80 heads are sent one at a time; it failed on seed 1 with 2
       of 48 rows not written back and no Retry reached, because its fill
       reads allocated ways in the walked sets and the scrub pass repeated on
       the first busy way, set 0 way 2, for about 20,000 cycles, as
       Bolster-LLC Tag Pipeline and Partitions, section 9.4, specifies; the
       fills are now made with ``CTRL.alloc_en`` clear); ``tracker_repair``
       (not run in this review)
   * - RW-12
     - Inbound credits. The held head keeps its slot, so at most 16 REQ flits
       are ever held, no credit is returned while it waits and one is returned
       when it is allocated, retried or completed with an error. The mesh
       stop holds everything else. Nothing in section 6 lets a requester
       rely on a RetryAck arriving within a time, and a PCrdGrant is sent only
       after its RetryAck is queued, as before.
     - None
     - No fault found.
     - ``dir_retry_wait_credits`` (credit count after the sweep, none while
       waiting, one per decided head, 20 requests for 16 slots; ``make test``)
   * - RW-13
     - Reset in mid-wait and the first cycle after it. The queue, the held
       head and the wait count are control state and are reset, and the held
       request gets no response (section 12.1). No REQ credit is returned
       before the sweep ends, so the first request finds a count of zero.
     - None
     - No fault found.
     - ``dir_retry_wait_reset`` (``make test``)
   * - RW-14
     - RETENTION or OFF requested while a head waits. The held head is a
       queued inbound flit and ``busy_o`` of the ingress is high, so the slice
       is not idle and the request is denied. A request arriving during the
       flush for OFF stops it as before.
     - None
     - No fault found.
     - ``dir_retry_wait_pmu`` (RETENTION and OFF only; the fill trackers
       are live too; ``make test``)
   * - RW-15
     - Budgets. At the miss target a tracker lives about 117 + 2 x 10 = 137
       cycles, so 0.5 x 137 = 69 trackers are busy. A held head takes no
       tracker and, with retries rare, no tracker is held for a resend, so 69
       of 92 are used against 84 with one Retry per request. At 0.5 arrivals
       per cycle, 32 cycles of waiting fill exactly the 16 REQ slots before
       credits stop. At the hit target 0.85 x 40 = 34 trackers are busy, no
       head fails its test, and the wait never starts.
     - None
     - No fault found. The figures are design figures, not measured.
     - ``top_miss_rate``, ``top_hit_rate`` (``make test``, not run in this
       review)

5 Admission review
==================

Before its RTL, the change that splits the REQ queue into a new lane for normal
first sends and a priority lane for eviction requests and resends, with a
Retry wait per head, was reviewed by working the cases below through
Bolster-LLC requirements, the specification and the written change, cycle by
cycle. Only the documents were read (Bolster-LLC Slice Interface
Specification, Bolster-LLC Ingress, Egress and Registers, Bolster-LLC Slice
Microarchitecture and Bolster-LLC Tracker Table). No RTL, testbench or model
was read or run in the review, and the tests named below as new are not yet
written. Rows AD-1 to AD-6 come from the earlier review of the admission plan.
Unless a case says otherwise, 92 normal trackers are busy, the four reserved
trackers are free, no credit is owed or held and no tracker retires during the
case (every busy tracker waits for memory data under a long programmed memory
latency). Section numbers without a title are those of Bolster-LLC Slice
Interface Specification. The findings, and the cases found sound, are listed
below.

The change was then built and measured. Its first build made retries rare but
gave 0.469 and 0.475 lines per cycle in the two miss tests and was not merged.
Built again on the set index of section 6, it met the streaming miss target and
was merged, and AR-1 was later fixed by a REQ credit per lane, which section 7
reviews. Four of the tests named below (``dir_retry_wait_bad_resend``,
``dir_retry_wait_bi_entry``, ``dir_retry_wait_pmu_grant_queued`` and
``dir_retry_wait_resend_behind_evict``) are not written, and those rows are
listed in Bolster-LLC Known Issues.

.. list-table:: Admission review findings
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - AD-1
     - With one Retry per request at 0.5 lines per cycle, REQ in carries a
       new request and a resend per line and RSP out a RetryAck and a
       PCrdGrant, 1.0 flit per cycle each, which fills both links.
     - High
     - Retries must be rare. A new request that finds no tracker waits at
       the head instead of getting RetryAck at once.
     - ``top_miss_rate`` and ``top_miss_rate_slots24``, printing RetryAck,
       PCrdGrant and REQ in flits per cycle (``make test``, not run in this
       review)
   * - AD-2
     - A lane cap enforced by immediate RetryAck, or a wait count shared by
       successive heads, keeps a miss stream in Retry. Each RetryAck adds an
       owed credit, the owed credits hold new requests back through the
       claims, and the next head is answered at once again.
     - High
     - No early RetryAck. Each head has its own wait count, and RetryAck is
       sent only on its time-out or while a pass waits for a BI tracker.
     - The miss tests, and a directed test that starts in Retry and shows the
       owed credits draining to zero (not run in this review)
   * - AD-3
     - An early PCrdGrant against a retiring tracker that then goes to a BI
       overflow or to a second grant leaves a resend without a tracker and
       can deadlock.
     - High
     - The retiring tracker is claimed for that resend alone. This applies
       only if early grants are built.
     - A directed test and the Retry proof with early grants, only if early
       grants are built
   * - AD-4
     - An early grant is safe only against a tracker that can no longer
       snoop, write or respond.
     - High
     - "Retiring" means waiting only for CompAck after CompData or Comp.
     - The single-writer check (not run in this review)
   * - AD-5
     - A cluster's Evict gets RetryAck and the cluster then reads the same
       line. If the read is accepted first, the late Evict clears the
       reader's presence and a later ReadUnique of another cluster does not
       snoop it.
     - High
     - Requester rule 1 counts a retried request as outstanding until its
       resend completes.
     - An agent-side assertion and a directed test (not run in this review)
   * - AD-6
     - Reset while credits are owed. No PCrdGrant follows a RetryAck sent
       before the reset.
     - Medium
     - None in the design, because every requester is reset with the slice
       (section 6, rule 13).
     - The existing reset tests, ``dir_reset`` and ``dir_retry_wait_reset``
       (``make test``, not run in this review)
   * - AR-1
     - The new lane holds all 16 REQ slots with ReadShared first sends, and a
       WriteBack and a resend whose tracker is held wait at the mesh stop
       with no REQ credit. Each head waits its own 32 cycles, so one slot and
       one credit return every 33 cycles and the 16th head is answered near
       cycle 528. The mesh stop's order between sources is free, so it may
       fill every freed slot with another new request. The WriteBack can then
       wait outside without bound while the reserved trackers stay free, and
       the held tracker idles. This is the case of RW-1 and RW-3 moved to
       the mesh stop, and the claim of section 5.7 that a resend or an
       eviction request never waits behind a new normal request is false.
     - High
     - Fixed. REQ in has one credit return per lane (``req_crd_o`` is two
       bits), with 16 new-lane and 8 priority-lane slots, each returned after
       the sweep and whenever one of that lane's heads is decided. A normal
       first send is sent only on a new-lane credit, and an eviction request
       or a resend only on a priority-lane credit (sections 3 and 5.7). A
       lane cap by RetryAck is no fix (AD-2). The claim of sections 5.7 and
       13 is restored for requests that wait at the sender. A resend can
       still wait at the sender while the 8 priority-lane slots hold failing
       eviction requests, which is AR-2 moved to the mesh stop.
     - ``dir_retry_wait_lane_full`` (new lane full with 16 more new requests
       at the mesh stop, WriteBack and resend both enter at once and are
       allocated before the last queued head is answered and before any new
       request; passed on the top256 build, not run on the RTL before the
       change). ``dir_retry_wait_stalled_queue`` checks the WriteBack case
       with one new request at the mesh stop.
   * - AR-2
     - One tracker is free and held for an eviction resend of node 7, and the
       priority lane holds WriteBacks of clusters 2 and 3 ahead of that
       resend. The first head fails (1 - 1 - 0 is not above zero) and gets
       RetryAck in its 33rd failing cycle, the second near cycle 66, and the
       resend is allocated near cycle 67. The heads fail on the tracker held
       for the resend behind them, as in RW-2, and the bound of section 13
       (``RETRY_WAIT`` failed cycles) holds for one head only.
     - Medium
     - Resends are kept in a FIFO of their own behind the priority slots, and
       a resend holding a granted credit is decided past a waiting eviction
       head. Answering that head at once instead would give the AD-2 loop in
       the eviction class.
     - ``dir_retry_wait_resend_behind_evict`` (resend allocated within two
       cycles of arrival; not yet written)
   * - AR-3
     - The tracker table raises ``trk_wait_o`` also while a pass sleeps for a
       BI entry with all four overflow BIs live (Bolster-LLC Tracker Table,
       sections 2 and 5). The ingress then stops admission and PCrdGrant and
       answers every new head with RetryAck, although no freed tracker can
       serve that pass. A full flush (operation 4) under read traffic can keep
       every BI entry and overflow BI busy while 30 trackers are free, and
       each miss in a full SF set sleeps, so new requests get RetryAck for as
       long as the flush keeps the BIs busy. Section 5.7 names only a pass
       waiting for a BI tracker.
     - Medium
     - Only a pass that sleeps for an overflow tracker while fewer than
       ``RSVD_TRACKERS`` overflow BIs are live stops admission and
       PCrdGrant. A pass waiting for a BI entry stops nothing.
     - ``dir_retry_wait_bi_entry`` (BI entries and overflow BIs full,
       trackers free, no RetryAck expected; not yet written)
   * - AR-4
     - The mesh stop withholds RSP out credits. A PCrdGrant is decided in
       cycle t, so the credit is granted and no longer owed, and the PMU asks
       for RETENTION in cycle t + 1 with no tracker live. Section 10.2 counts
       the slice idle, as the new row of section 13 confirms. The egress
       accepts nothing once ``core_on_i`` is low, the PCrdGrant is never sent,
       no resend arrives to raise ``pmu_active_o``, and the retried request
       hangs. ``busy_o`` of the ingress does not state that it covers the two
       response queues.
     - Medium
     - The idle definition counts every RetryAck, PCrdGrant and error Comp
       not yet sent, and ``busy_o`` of the ingress names both response queues.
     - ``dir_retry_wait_pmu_grant_queued`` (request denied, or accepted only
       after the PCrdGrant is sent; not yet written)
   * - AR-5
     - A resend with no granted credit. Section 5.7 says the slice does not
       detect it, Bolster-LLC Ingress, Egress and Registers, section 2.4,
       logs ``ERR_BAD_REQ`` in log 2, and section 11 lists nothing, so the
       register outcome cannot be checked. It waits at the priority head
       until its class test passes. With 92 credits held and every other
       tracker free, ``free_cnt - held_cnt`` stays 4, the normal test never
       passes, and the resends that would lower the held count are behind
       it, so the lane stops for good.
     - Low
     - It is completed at the head like any illegal request, with Comp and
       ``RESP_NDERR``, ``ERR_BAD_REQ`` reason 2 and no tracker, and sections
       5.7 and 11 list it.
     - ``dir_retry_wait_bad_resend`` (error Comp and log expected, resends
       behind it allocated; not yet written)
   * - AR-6
     - Section 4 of this document states that the fixes of RW-1 to RW-7 are
       part of the specification and that ``dir_retry_wait_stalled_queue``
       runs in ``make test``, checking the RetryAck times of RW-3 (15
       RetryAcks in cycles 32 to 46 from the shared count). The change
       removes the rules of RW-1, RW-2 and RW-3, so the second head is now
       answered near cycle 66 and that check must fail.
     - Medium
     - The change states which RW fixes the lanes replace and that RW-3 is
       withdrawn because of AD-2. The test's expected times are derived again
       from the reference model, and the change of rule is recorded with its
       reason.
     - ``dir_retry_wait_stalled_queue`` with new expected times (``make
       test``)
   * - AR-7
     - The change deletes the sentence that the head is decided in one cycle,
       so one request per cycle can be allocated, and nothing states that a
       lane decides heads in successive cycles. A lane that loads its next
       head one cycle after each decision decides 0.5 requests per cycle
       against the target of 0.85 hits per cycle, and the specification
       allows it.
     - Low
     - A decided head is replaced in the same cycle, so each lane can decide
       one head per cycle.
     - ``top_hit_rate`` (``make test``, not run in this review)
   * - AR-8
     - Bolster-LLC Slice Microarchitecture, section 7, lost the row for the
       head wait with its measured reason (0.481 lines per cycle in
       ``top_miss_rate``) and has no row for the two lanes, so the departure
       from the plan's immediate Retry is not recorded.
     - Low
     - One row gives the two lanes and the per-head wait, with AD-1 and AD-2
       as the reason.
     - None, a document change
   * - AR-9
     - The owed count has ``TXN_W`` + 1 bits per pair so that every TxnID of
       a node can be retried at once. Requester rule 2 frees a TxnID at its
       RetryAck and a resend may use a new one, so a node's retried requests
       are not bounded by its TxnIDs. A cluster that keeps sending ReadShared
       to new lines while no normal credit can be granted overflows the count
       with its 512th retried request, one PCrdGrant is lost, and that
       request never completes.
     - Low
     - A requester rule limits a node to 2\ :sup:`TXN_W` outstanding
       requests, retried ones included, and an assertion fires on overflow.
     - An assertion on the owed count and an agent-side assertion (not yet
       written)
   * - AR-10
     - A resend for a granted credit and a new normal head waiting for the
       same freed tracker. With five free and one normal credit owed, the
       grant goes first (held count 1), the head fails (5 - 1 is not above
       four) and takes the next freed tracker, and the resend later takes the
       held tracker past the waiting head. With six free both pass in one
       cycle and four stay free. The head's claim does not change when the
       resend arrives, so neither starves the other.
     - None
     - No fault found.
     - ``dir_retry_wait_owed`` (``make test``, not run in this review)
   * - AR-11
     - Requester rule 1 with a retried WriteBack. A ReadUnique of another
       cluster snoops the owner, which answers with SnpRespData at once
       (rule 7). The later resend sends CBWriteData cancelled and leaves the
       new owner's unique bit, because the owner is no longer present. A
       cluster's resend and its new request for another line may be accepted
       in either order, which section 13 leaves free.
     - None
     - No fault found.
     - ``dir_retry_wait_writeback_snoop`` (not yet written)
   * - AR-12
     - Reset while heads wait and credits are owed, and an illegal request at
       either head. Reset forgets the lanes, wait counts and credits, and the
       requesters are reset with the slice (AD-6). An unknown opcode, or a
       request other than WriteUnique and StashWrite from a node that is not
       a cluster, is answered at the head of the lane it entered while the
       other head waits.
     - None
     - No fault found.
     - ``dir_retry_wait_reset``, ``dir_retry_wait_bad_req`` (``make test``,
       not run in this review)
   * - AR-13
     - Budgets at 0.5 lines per cycle with a 100-cycle memory and a 10-cycle
       mesh. A miss tracker lives about 150 cycles (2 to allocate, 6 in the
       pipeline, about 112 gathering memory data, about 30 for CompData, the
       mesh both ways and CompAck) against 156 in Bolster-LLC Slice
       Microarchitecture, section 6, so 75 to 78 of 92 trackers and about 53
       of 64 AXI reads are busy. REQ in carries 0.5 flits per cycle and RSP
       out none for reads. With a fraction p of requests retried, REQ in carries
       0.5 (1 + p), RSP out carries p, and 0.5 (156 + 33 p) trackers are
       busy, which exceeds 92 above p = 0.85. Under overload a tracker frees
       about every 1.7 cycles, so a head waits about two cycles and retries
       come only from ``trk_wait`` (AR-3) or a stall. The 33-cycle hold
       assumes that the resend finds a REQ slot, which AR-1 can deny.
     - None
     - No fault beyond AR-1 and AR-3. The figures are design figures, not
       measured.
     - ``top_miss_rate``, ``top_miss_rate_slots24`` (``make test``, not run
       in this review)

6 Set index review
==================

Before its RTL was merged, the change that folds the upper index bits into the set
index a second time, shifted down by one bit (Bolster-LLC Slice Interface
Specification, section 1.1), was reviewed against Bolster-LLC requirements, that
specification, and the parts of Bolster-LLC Tag Pipeline and Partitions, Bolster-LLC
Tracker Table, Bolster-LLC Ingress, Egress and Registers, Bolster-LLC Power Controller
and Array Sleep and Bolster-LLC Slice Verification that concern set indices, banks,
maintenance by set or address and address rebuilding. No RTL body, testbench code or
model was read, and no make target was run. The arithmetic was checked by a short
script kept outside the repository. It compared the rebuild with both index functions
for 2\ :sup:`20` random tag and set pairs and every line address below
2\ :sup:`18` at 256 sets and below 2\ :sup:`23` at 2,048. It also counted
the sets and banks that each slice reaches for regions of 2\ :sup:`k` consecutive lines
at aligned, unaligned and boundary-straddling bases, for plain-bit hashes and for
XOR-chunk hashes of two, three and four bits, with both folds at 256 and 2,048 sets,
and computed the same fractions exactly over GF(2) for aligned regions and hashes at
other bit offsets. Unless a case says otherwise, numbers are for 256 sets
(``SET_W`` = 8), and ``h`` and ``t`` are as in section 1.1. Section numbers without
a title are those of Bolster-LLC Slice Interface Specification. The findings, and the
cases found sound, are listed below.

.. list-table:: Set index review findings
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SX-1
     - Invertibility. For random pairs at ``SET_W`` 8 and 11, and for tags of
       all zeros, all ones and every single bit, the set index of the rebuilt
       address is the set and its tag is the tag. Every line address maps to
       a distinct (tag, set) pair, and the rebuild returns it. The term
       ``h ^ (h >> 1)`` is itself a bijection on ``SET_W`` bits.
     - None
     - No fault found.
     - A testbench check of the package functions against the testbench's
       own implementation of section 1.1 at both sizes (not yet written)
   * - SX-2
     - Every address that the slice rebuilds from a tag and a set must use the
       new rule: the dirty victim's AXI write and WBB match, the drain lanes,
       the BI snoop of SF victim Y, ``scrub_line_o`` and the repair address.
       Line 0x203 (a = 0x80C0) sits in set 0. A site that keeps the old rebuild
       (``set ^ t``) writes its data to line 0x202 and the WBB match misses,
       so another line is overwritten and a read gets stale data. The old and
       new rebuilds differ for 99.2 % of random pairs at 256 sets and 99.9 %
       at 2,048, and agree only while ``t >> 1`` is zero, as for every line
       below 2\ :sup:`SET_W+1` (32 KiB at 256 sets, 256 KiB at 2,048).
     - High
     - Every rebuild uses the one package function. Random and eviction tests
       must draw lines above 2\ :sup:`SET_W+1`, or they cannot tell the two
       rules apart.
     - ``top_random``, ``top_random_evict``, ``dir_dr15``, ``dir_wbb_full``
       at 256 and 2,048 sets with such lines, the memory model checking each
       AXI write address against the golden line (not run in this review)
   * - SX-3
     - Maintenance and scrub passes carry an argument in the tag field of their
       address (Bolster-LLC Tag Pipeline and Partitions, sections 3.4 and
       3.5), so the set bits of that address depend on the rebuild rule, and
       the text does not say how they are formed. Operation 2 on set 5, way 3
       needs address bits ``5 ^ 3 ^ 1`` = 7. An engine that builds
       ``{3, 5 ^ 3}`` reaches set 4, cleans the line in set 4 way 3 and leaves
       the line in set 5. Built the same way, a scrub pass for set s with
       first way w0 lands in set ``s ^ (w0 >> 1)``, so lines are skipped or
       read twice in a lap. For
       ``MSEL_PART`` and ``MSEL_GROUPS`` the error is one constant XOR, so the
       walk is a permutation and a drain or partition flush still visits every
       set. ``MSEL_INIT`` and ``MSEL_ALL`` carry a zero tag and are unaffected
       (Bolster-LLC Memory Port and Maintenance Engine, section 7, still holds).
     - High
     - Bolster-LLC Tag Pipeline and Partitions, section 3.4, states that a
       pass address is the rebuild of section 1.1 with the argument as tag
       and the walked set as set, built by the package function.
     - ``top_maint_bringup`` with operation 2 on ways 2 to 15 and a backdoor
       check that exactly that set and way was invalidated,
       ``maint_unit_scrub_walk_s1``, ``scrub_walk``, ``tagpipe_maint`` (not
       run in this review)
   * - SX-4
     - Operation 1 at line 0x200 (a = 0x8000) must reach set 3 (``h`` = 2,
       ``0 ^ 2 ^ 1``). An engine that keeps the old set (2) for its delay
       line and revisit FIFO finds no line, ends the operation, and leaves the
       line dirty in the LLC while software takes it as written to memory.
     - High
     - The engine takes the set from the package function, and a revisit
       rebuilds the address from the tag of ``MAINT_ADDR`` and that set.
     - ``top_maint_bringup`` with operation 1 on dirty lines with ``h`` of 2
       or more, one of them in a way held busy so that it is revisited, and
       memory checked afterwards (not run in this review)
   * - SX-5
     - Error log address. Section 11 logs for tag and SF errors the address
       of the pass that found the error, while Bolster-LLC Tag Pipeline and
       Partitions, section 5, builds it from the way's corrected or stored
       tag. For a scrub pass or an operation 2 pass, the pass address holds
       the argument and names no line. For a tag double-bit error, a flip in
       bit i of ``t`` (i of 1 or more) now makes the rebuilt address wrong in
       the tag bit and in line address bits i and i - 1, one bit more than
       before. In every case the set index of the rebuilt address equals the
       logged set, so ``ERR_LOC`` stays exact. Software needs no rebuild,
       because the log holds the address and section 1.1 gives the rule.
     - Medium
     - Section 11 states that the logged address is rebuilt from the way's
       tag and the set, and that after a tag double-bit error its tag bits and
       low set-index bits cannot be trusted.
     - ``scrub_tag_sf`` and a tag double-bit case in ``dir_errors``, each
       checking that the set index of ``ERR_ADDR`` equals the set of
       ``ERR_LOC`` and, for corrected errors, the line's address (not run in
       this review)
   * - SX-6
     - Tests that build lines of one set. Seventeen lines built by the old
       rule as ``{t, s ^ t}`` with t from 0 to 16 fall in sets
       ``s ^ (t >> 1)``, nine sets with at most two lines each, so no SF
       eviction occurs and ``dir_dr6`` (Bolster-LLC Slice Verification,
       section 3) no longer reaches DR-6. The same holds for
       ``tagpipe_dr6``, ``dir_sf_evict_owner_wb``, ``dir_stash_clear_behind_bi``,
       ``dir_stash_order``, the 24 lines of one set in the random tests and
       the scrub tests that place lines in named sets. The change edits only
       the package and section 1.1, so a testbench helper written from the
       old text is stale, and one that calls the package function is not an
       independent implementation.
     - Medium
     - The testbench helpers are rewritten from section 1.1 without the
       package function. A test that relies on a same-set event checks that
       the event occurred (the BI for Y, the eviction by the 17th line).
     - The tests named, at both sizes, with the event counts of the random
       tests (not run in this review)
   * - SX-7
     - Same-set rules. The kill in P1, the forwarding of section 1.1 of
       Bolster-LLC Tag Pipeline and Partitions, the set skip of the pick, the
       bank skip and the busy-way CAM compare set indices, and the removed-line
       and SF victim tests compare tags within one set. Because (tag, set) is
       a bijection of the line address (SX-1), equal set and tag still mean
       one line, and banks stay ``set[1:0]``.
     - None
     - No fault found. No text changes.
     - ``tagpipe_set_kill``, ``tagpipe_fwd_maint``, ``tagpipe_fwd_drain``,
       ``tracker_pick_set`` and the pipeline model (``make test`` and ``make
       model``, not run in this review)
   * - SX-8
     - Timing. The pick set is now a three-input XOR per bit from the pick
       flop, so "one XOR level" in Bolster-LLC Tag Pipeline and Partitions,
       section 7, is no longer exact. The set skip register of the pick is
       loaded through the line multiplexer and the fold, and the 96 compares
       have both sides from flops only if each tracker keeps its set in flops.
       The slack figures of Bolster-LLC Synthesis and Timing were taken with
       the old fold.
     - Low
     - The timing text names the three-input XOR, and the unit runs are
       repeated.
     - ``make synth SYNTH_TOP=blr_tag_pipe`` and ``make synth
       SYNTH_TOP=blr_tracker_table`` (not run in this review)
   * - SX-9
     - The written claim that plain-bit hashes reach every set once a region
       holds four lines per set and slice is false for hash bits above
       la[3:0]. With slice
       = la[9:8] (a[15:14]) at 2,048 sets, an aligned region of 2\ :sup:`19`
       lines (64 lines per set and slice) reaches a quarter of the sets under
       both folds, because a plain hash at la[j+c-1:j] needs a region of
       2\ :sup:`SET_W+j+c` lines. The relation of the old fold holds for the
       testbench hash at 2,048 sets only up to 2\ :sup:`20` lines, since that
       hash stops at la[19], and the chunk XOR equals the slice number only
       up to a constant of the region.
     - Low
     - Section 1.1 limits the claim to the cases checked: plain la[1:0] and
       la[3:0], and XOR chunks of two, three and four bits from la[0], which
       reached every set from four lines per set and slice at 64 random
       bases and in every aligned case.
     - None, a document change
   * - SX-10
     - The new fold is worse only for small regions. With slice = la[1:0],
       1,024 lines from line 2\ :sup:`30` - 512 reach every set once under the
       old fold but 128 sets twice under the new one, and each slice's lines
       fall in two banks instead of four. With four-bit chunks of la[31:2] at
       2,048 sets, an aligned region of 2\ :sup:`16` lines (two lines per set
       and slice) reaches all sets under the old fold and half of them under
       the new one. Of the cases run, none with four or more lines per set
       and slice was worse. With slice = la[1:0], both folds keep a slice's
       stream in one bank for 2\ :sup:`SET_W` consecutive lines.
     - Low
     - None. Two lines in a 16-way set cost nothing, and the gain for
       XOR-chunk hashes is a factor of 4 at 256 sets (16 with four-bit
       chunks) and 2 at 2,048.
     - ``top_hit_rate`` and ``top_hit_rate_hash1``, which print bank balance
       (not run in this review)
   * - SX-11
     - Figures measured with the old fold. The hit, miss and drain figures,
       the bank balance of DR-11 and the known issue that puts a slice's
       consecutive lines into 64 of its 256 sets were all taken with the old
       index. The fold moves SF victims, BIs and bank traffic, and the drain
       leaves hits at 0.516 of their unloaded rate against 0.5. With the
       testbench hash, the script gives 256 of 256 sets per slice from
       2\ :sup:`12` lines on, against 64 of 256 with the old fold for
       aligned regions of up to 2\ :sup:`16` lines.
     - Medium
     - Every figure is measured again on the new RTL before the merge, and
       the DR-11 row and the known issue take the new results.
     - ``top_hit_rate``, ``top_hit_rate_hash1``, ``top_miss_rate``,
       ``top_random_hash1`` and ``make drain-full`` (not run in this review).
       After the merge, ``make test`` gave hits of 0.991 and 1.000 with bank
       balance of 0.89 to 0.97, misses of 0.547, and the 256-set drain in
       4,552 cycles at a hit ratio of 0.520. ``make drain-full`` was not
       run.
   * - SX-12
     - The fix column of DR-11 still gives the set index as a[16:6] XOR
       a[27:17].
     - Low
     - The row gives the new rule and why the plain fold was left.
     - None, a document change
   * - SX-13
     - Operation 2 names a set, and so does ``ERR_LOC``. Software that cleans
       the set of a known address, such as line 0x200, must use set 3 and not
       the old 2, and neither section 9.1 nor the register header says that
       these sets follow section 1.1.
     - Low
     - Section 9.1 and the ``ERR_LOC`` field refer to the set index of
       section 1.1.
     - ``top_maint_bringup`` with the set of operation 2 computed by the
       testbench's own rule (not run in this review)
   * - SX-14
     - Odd and even ``SET_W``. The shift drops ``h[0]`` from the shifted term
       only, and ``h[0]`` stays in the plain term, so no bit is lost. The top
       set bit takes only la[``SET_W``-1] and la[2*``SET_W``-1]. At 2,048
       sets a[27:18] is aligned to set bits [9:0]. At ``SET_W`` = 8 the old
       fold kept the alignment of two- and four-bit chunks (a quarter and a
       sixteenth of the sets) and left half of them with three-bit chunks. At
       11 it left a parity relation (half the sets) for every chunk size. The
       new fold reaches every set at both sizes for chunks of two, three and
       four bits.
     - None
     - No fault found.
     - The top-level tests at 256 and 2,048 sets (not run in this review)

7 Lane credit review
====================

Before its RTL was merged, the change that gives each REQ lane its own slots
and credit return (16 new-lane and 8 priority-lane slots, ``req_crd_o`` two
bits wide) was reviewed against Bolster-LLC requirements, the written change
and the changed Bolster-LLC Slice Interface Specification and Bolster-LLC
Ingress, Egress and Registers. No RTL, testbench or model was read, and no make
target was run in the review. The budgets of the change were recomputed and
agree with it: 24 slots in all, reset returns of 16 and 8 cycles, and at most
one credit pulse per lane per cycle. The cases found sound include a resend and
a new request of one line in the two lanes, a WriteBack and a ReadUnique of one
line while the new lane is full, both lanes full with every tracker busy or
held, a slice reset with credits in flight in each lane, and RETENTION with a
granted credit outstanding. The findings are listed below. Section numbers
without a title are those of Bolster-LLC Slice Interface Specification.

.. list-table:: Lane credit review findings
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - LC-1
     - The specification asked the sender only to keep one credit count per
       lane. A mesh stop with one in-order REQ queue was therefore legal, and
       a resend and a WriteBack queued behind two ReadShared first sends
       waited 33 cycles for each new-lane credit, with 8 priority-lane
       credits unused, and without bound as more first sends arrived ahead
       of them.
     - High
     - Section 3 makes the lanes independent channels from the requester to
       the slice: a request that holds or can get a credit of its lane never
       waits behind a request of the other lane. The testbench's mesh stop
       keeps one queue per lane per slice.
     - ``dir_retry_wait_lane_full`` (16 more new requests queued at the mesh
       stop ahead of the WriteBack and the resend, both allocated before the
       next new-lane RetryAck; passed on the 256-set build). The mirror case
       and an assertion in the mesh stop are not written.
   * - LC-2
     - New eviction requests and resends share the priority lane, and the
       sender's order between its sources is free. With the lane full of
       WriteBacks failing their class test, each head is answered after 33
       cycles, and the sender may spend each returned credit on another
       WriteBack before a granted resend, whose held tracker then idles
       without bound.
     - Medium
     - None in this change. Section 3 and section 13 now say that the slice
       sets no bound on a resend's wait at the sender behind failing
       eviction requests. A lane of its own for resends was proposed and not
       built. Listed in Bolster-LLC Known Issues with AR-2.
     - ``dir_lane_priority_full_resend`` (not written)
   * - LC-3
     - A WriteBack sent on a new-lane credit is sorted into the priority lane
       by its opcode and accepted while that lane has room, so the sender's
       counts drift and the assertion later drops a correct resend, whose
       held tracker is then never used.
     - Low
     - A sender fault with an undefined outcome (section 3, rule 7).
       Bolster-LLC Ingress, Egress and Registers, section 2.2, now says that
       only a flit arriving at a lane with no credit out is caught.
     - None written. The testbench's mesh stop chooses the credit from the
       same opcode rule as the slice.
   * - LC-4
     - The front-end document allocated a resend without a granted credit
       under its class test, and this specification under the test of a new
       request, so the two gave different allocation orders while credits
       were owed.
     - Low
     - The front-end document, section 2.4, now gives the test of a new
       request, as this specification and the RTL do.
     - None, a document change
   * - LC-5
     - Section 3 said the sender holds all 24 REQ credits after the
       initialization sweep, when they arrive one per cycle per lane from the
       cycle after the sweep ends, and it gave no first cycle.
     - Low
     - Section 3 gives the first cycle and the 16-cycle window.
     - None, a document change. The mesh stop's check that no credit is
       returned in reset and that no lane exceeds its slots runs in every
       four-slice test.

