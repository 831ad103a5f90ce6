.. =============================================================================
   design_review.rst : design review findings, fixes and tests
   =============================================================================

==========================
Bolster-LLC Design Review
==========================

1 First review
==============

Before design work, the plan of Bolster-LLC Slice Architecture was reviewed
by working concrete cases through it, and each fix is part of Bolster-LLC
Slice Microarchitecture. The findings are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - DR-1
     - A WriteBack chained behind another cluster's ReadUnique gets
       CompDBIDResp at once, so the SnpUnique finds nothing and the reader
       gets stale data.
     - High
     - CompDBIDResp is sent only when the WriteBack becomes the line's active
       transaction.
     - ``tracker_dr1``, ``dir_dr1`` pass. ``protocol_old_wb_early`` fails as
       required (``make model``).
   * - DR-2
     - A partial WriteUnique or StashWrite that misses the LLC with no dirty
       snoop data is written with stale bytes around it.
     - High
     - The pass reserves a memory read (checking the WBB), and the fill is
       merged under the inverse byte enables.
     - ``dir_write_unique`` and the partial writes of the ``top_random*``
       tests pass.
   * - DR-3
     - An AXI read error on a fill leaves the new tag valid over the victim's
       data, so a hit returns another line's data without poison.
     - High
     - The reserved way is written with every granule poisoned, and the line
       stays allocated.
     - ``dir_dr3`` passes.
   * - DR-4
     - A Comp sent just before RETENTION has its credit returned while the
       egress is unclocked, and the slice eventually hangs.
     - High
     - The link front (inbound queues, credit returns, outbound credit
       counters) is always on.
     - ``pwr_retention``, ``dir_pmu`` pass.
   * - DR-5
     - A reset of the slice alone leaves the mesh with extra credits, reuses a
       live AXI ID and empties the SF while clusters hold lines.
     - High
     - The mesh stop and the memory subordinate must be reset with the slice,
       and AXI responses with no outstanding ID are dropped and logged (SR-4).
     - ``dir_reset`` passes.
   * - DR-6
     - One pass picks line Y's LLC way as its victim and Y as its SF victim,
       so the BI's dirty data and the fill both write that way.
     - High
     - Y's LLC way is removed from the same pass's victim candidates.
     - ``tagpipe_dr6``, ``dir_dr6`` pass. ``pipeline_old_sf_victim_way`` fails
       as required (``make model``).
   * - DR-7
     - A partition at its quota whose mask shrinks to ways holding none of its
       lines can never allocate again.
     - Medium
     - At its quota it replaces its own lines in any way that is not gated,
       draining or reserved, whatever its mask.
     - ``tagpipe_quota_mask``, ``dir_part_quota_full_set``,
       ``dir_part_mask_shrink`` pass.
   * - DR-8
     - An AXI write error arrives after the dirty data has left the WBB, and
       later reads see memory's old value.
     - Medium
     - None, because the data is no longer held. The error is logged as fatal
       data loss and raises the interrupt.
     - ``dir_errors`` passes.
   * - DR-9
     - A drain pass that needs eight WBB entries at once starves under
       write-heavy traffic, and the PMU request is never answered.
     - Medium
     - A drain pass evicts as many lines as WBB entries are free (at least
       one) and revisits the set.
     - ``tagpipe_drain``, ``pwr_drain`` and ``make drain-full`` pass.
   * - DR-10
     - Clusters that send an Evict for every clean eviction double the REQ
       flits and passes per line, capping hits near 0.5 per cycle.
     - High
     - The throughput tests drop clean lines silently, as MESI allows. The
       Evict variant is reported as a figure.
     - ``top_hit_rate_evict``, ``top_miss_rate_evict`` print the figures
       (``make test``, Bolster-LLC Slice Verification, section 5).
   * - DR-11
     - With a plain-bit slice hash (for example slice = a[7:6]) every line of
       a slice falls in one bank and a quarter of the sets.
     - High
     - The set index folds the next bits in twice, the second time shifted by
       one (a[16:6] ^ a[27:17] ^ a[27:18] at 2,048 sets), because the plain
       fold left a quarter of the sets under XOR-chunk hashes (section 6).
     - ``top_hit_rate``, ``top_hit_rate_hash1`` give bank balance of 0.89 to
       0.97 (``make test``). ``top_random_hash1`` passes.
   * - DR-12
     - Under backlog normal requests hold all 92 general trackers and BIs get
       4, so misses fall to about 0.13 per cycle.
     - High
     - BIs run in a 16-entry BI table that joins the hazard CAM, and a freed
       tracker goes to a waiting pass before any PCrdGrant.
     - ``tracker_exhaust``, ``dir_retry``, ``top_miss_rate`` pass.
       ``protocol_old_bi_trackers`` deadlocks as required (``make model``).
   * - DR-13
     - Under overload each request is retried once, which adds a Retry round
       trip to each tracker and doubles REQ in and RSP out flits.
     - Medium
     - The budget with the BI table is 84 of 92 trackers at the miss target,
       even with one Retry per request.
     - ``top_miss_rate`` passes with no RetryAck in its window (``make
       test``).
   * - DR-14
     - The 256-set layout configuration keeps all the control logic, about
       80,000 to 100,000 cells, more than the machine routes.
     - Medium
     - Layout runs unit by unit at the reduced size, with the tracker payload
       in a RAM wrapper and the tracker table under 40,000 cells.
     - Missed (``make synth``, Bolster-LLC Known Issues, section 2).
   * - DR-15
     - An SF victim held in M is resident clean in the LLC. The BI writes the
       dirty data into that way, but its tag stays clean.
     - High
     - A pass that reserves a way for possibly dirty snoop data sets that
       way's dirty bit in the row it writes.
     - ``tagpipe_dr15``, ``dir_dr15`` pass. ``pipeline_old_bi_dirty_bit``
       fails as required (``make model``).
   * - DR-16
     - A ReadShared that snoops a unique holder and also reads the LLC gets
       the dirty snoop data first, and the later LLC read overwrites it.
     - High
     - The data buffer fills by priority (write bytes, snoop data, then LLC or
       memory data), and CompData waits for the snoop response.
     - ``dir_dr16`` passes.
   * - DR-17
     - Two WBB entries for one line drain out of order and leave the older
       data in memory, and a read can match the stale entry.
     - Medium
     - At most one WBB entry per line, overwritten in place. A write whose old
       data has left waits for B.
     - ``dir_dr17`` passes. ``WbbOneEntryPerLine`` is proved at 2 entries
       (``make formal``, ``mem_wbb_entries2``), not decided at 3 or more.

2 Second review
===============

A second review worked further protocol cases through the design, and each
fix is part of Bolster-LLC Slice Microarchitecture. The findings are listed
below.

.. list-table:: Second review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SR-1
     - A stash target with its own ReadShared chained behind the StashWrite
       pulls the line and writes it, and its ReadShared then returns the
       LLC's older copy.
     - High
     - A stash target declines while it has any request outstanding for the
       line.
     - ``protocol_old_stash_decline`` fails as required (``make model``).
       ``dir_stash``, ``dir_stash_decline_outstanding_read`` pass.
   * - SR-2
     - After a decline the target stays recorded as a holder, so its chained
       CleanUnique gets Comp with no data and the I/O write is destroyed.
     - High
     - A second pass clears the declined target's presence and unique bit
       before the StashWrite retires, the one exception to one pass.
     - ``protocol_old_stash_presence`` fails as required (``make model``).
       ``tracker_stash`` passes.
   * - SR-3
     - A BI reserves the WBB entry that holds older data of its line, the
       entry is drained and reused, and the BI's dirty data has no entry.
     - High
     - An entry reserved for data still to come stays allocated to its line
       until that data or a clean snoop response arrives.
     - ``pipeline_old_wbb_release`` fails as required (``make model``).
       ``dir_sr3`` passes.
   * - SR-4
     - A reset of the slice alone loses the SF while clusters hold lines, so
       two clusters can hold one line writable.
     - High
     - None, because the SF state cannot be rebuilt. Every requester, the mesh
       stop and the memory subordinate must be reset with the slice.
     - ``dir_reset`` passes.
   * - SR-5
     - The scrub reads a line with a correctable error, a write completes, and
       the scrub writes back the older corrected data.
     - High
     - The repair is a transaction in the line's hazard chain that re-reads,
       corrects and writes.
     - ``maint_scrub``, ``scrub_random``, ``tracker_repair``,
       ``tagpipe_scrub_fix`` pass.

3 Same-set pass review
======================

Before its RTL, the change that lets passes on one set follow two or three
cycles apart was reviewed cycle by cycle from the requirements, the
specification and the written change only. No RTL, testbench or model was
read or run, and the tests were written afterwards.

In every case below, pass A is picked in cycle 0 and writes its rows and
reservations in cycle 5, and pass B on the same set is picked in cycle 2 or 3.
The findings and the cases found sound are listed below.

.. list-table:: Same-set pass review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SS-1
     - A stash-clear pass B behind a miss A whose SF victim is Y takes A's row
       and is not replayed, so Y ends with two active transactions.
     - High
     - A stash-clear pass replays when the pass ahead removed its line
       (Bolster-LLC Tag Pipeline and Partitions, section 1.1).
     - ``tagpipe_fwd_stash_clear_bi``, ``dir_stash_clear_behind_bi`` pass.
   * - SS-2
     - The pipeline model still killed in P1 any pass whose set was in P2 to
       P5, so ``make model`` never reached the new rule.
     - High
     - The model takes the new rule and properties, and old variants without
       the forwarding and the replays must fail.
     - ``pipeline`` passes, and ``pipeline_old_no_row_forward``,
       ``pipeline_old_no_way_forward``, ``pipeline_old_no_removed_replay`` and
       ``pipeline_old_no_victim_replay`` fail as required (``make model``).
   * - SS-3
     - Bolster-LLC Slice Interface Specification, section 13, still said that
       two passes on one set never overlap.
     - Low
     - A pass one cycle behind replays, and one two or three behind decides on
       the result of the pass ahead.
     - ``tagpipe_fwd_random_s1``, ``tagpipe_fwd_random_s2`` pass.
   * - SS-4
     - Bolster-LLC Slice Microarchitecture, section 7, quoted 0.45 lines per
       cycle without naming what measured it.
     - Low
     - The row names ``top_miss_rate`` (``make test``).
     - A document change. ``top_miss_rate`` passes.
   * - SS-5
     - Two misses two or three apart. B adds A's reserved ways in P3, starts
       from A's aged RRPVs and sees the WBB net of A's entry.
     - None
     - No fault found.
     - ``tagpipe_fwd_alloc`` passes.
   * - SS-6
     - A hit on another line of the set takes A's row and busy way, and a
       scrub or maintenance pass sees that way busy and revisits.
     - None
     - No fault found.
     - ``tagpipe_fwd_hit_fill`` passes.
   * - SS-7
     - A WriteBack B behind a miss A whose SF victim is B's line. The BI goes
       ahead of B, B replays, and B writes after the BI finds no data.
     - None
     - No fault found.
     - ``tagpipe_fwd_writeback`` passes.
   * - SS-8
     - A request B for the SF victim Y. The BI goes ahead of B in cycle 5, and
       B replays in cycle 7 or 8.
     - None
     - No fault found for requests. The stash-clear pass is SS-1.
     - ``tagpipe_fwd_bi``, ``tracker_bi_place`` pass.
   * - SS-9
     - Maintenance, drain and scrub passes behind a request revisit, and a
       request behind a pass that invalidated its dirty line replays.
     - None
     - No fault found. The WBB match finds the entry with no cycle to spare.
     - ``tagpipe_fwd_maint``, ``tagpipe_fwd_drain``, ``tagpipe_fwd_scrub``
       pass.
   * - SS-10
     - A corrects a single-bit tag or SF error, and B takes the corrected
       entries and reports nothing.
     - None
     - No fault found.
     - ``tagpipe_fwd_ecc`` passes.
   * - SS-11
     - A replayed or killed pass ahead, two allocations near quota, passes
       four apart, initialization and reset.
     - None
     - No fault found.
     - ``tagpipe_fwd_replay_ahead``, ``tagpipe_fwd_quota``,
       ``tagpipe_fwd_bank``, ``tagpipe_fwd_init``, ``tagpipe_fwd_reset`` pass.

4 Retry wait review
===================

Before its RTL, the change that holds a new request at the head of the REQ
queue for up to ``RETRY_WAIT`` (32) cycles before RetryAck was reviewed cycle
by cycle from the requirements, the specification and the written change only.
The fixes of RW-4 to RW-7 are part of the specification, and the two-lane
admission (Bolster-LLC Slice Interface Specification, section 5.7) replaced
those of RW-1 to RW-3.

Unless a case says otherwise, 92 normal trackers are busy, the four reserved
trackers are free, no credit is held and no tracker retires. The findings and
the cases found sound are listed below.

.. list-table:: Retry wait review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - RW-1
     - A WriteBack behind 15 failing new heads, each waiting its own 32
       cycles, reaches the head in cycle 480 instead of 15.
     - High
     - A failing head was answered at once while an eviction request was
       queued behind it. Replaced by the two lanes.
     - ``dir_retry_wait_evict_behind_head`` passes, with the WriteBack
       expected within 10 cycles of arrival.
   * - RW-2
     - A new head fails on the tracker held for a resend queued behind it, so
       the held tracker idles until the head's time-out.
     - Medium
     - A failing head was answered at once while a resend was queued behind
       it. Replaced by the two lanes.
     - ``dir_retry_wait_resend_behind_head`` passes, with the resend expected
       within 4 cycles of arrival.
   * - RW-3
     - With one count per head, 16 queued new requests are answered one per
       32 cycles while a WriteBack and a resend wait at the mesh stop.
     - Medium
     - The count was shared by successive heads. Withdrawn because of AD-2
       (AR-6).
     - ``dir_retry_wait_stalled_queue`` passes, with each head 32 to 40
       cycles after the one before.
   * - RW-4
     - A retried WriteUnique W1 is overtaken by the same node's W2, but the
       change said one node's order is kept.
     - Medium
     - A request receiving RetryAck takes its place in its line's order when
       its resend is accepted.
     - ``dir_retry_wait_order_io`` passes.
   * - RW-5
     - An illegal request with no tracker free was both held and retried
       (section 5.7) and completed with an error (section 11).
     - Low
     - An illegal request is completed when it reaches the head and is never
       held or retried.
     - ``dir_retry_wait_bad_req`` passes.
   * - RW-6
     - A WriteBack head passes its class test with ten normal credits owed,
       but the change said every owed credit goes first.
     - Low
     - A normal head waits for every owed credit, and an eviction head only
       for owed eviction credits.
     - ``dir_retry_wait_evict_claim`` passes.
   * - RW-7
     - The collision table (section 13) still answered "All trackers busy"
       with RetryAck at once.
     - Low
     - The row refers to the held request of section 5.7.
     - ``dir_retry_wait_stalled_queue`` passes.
   * - RW-8
     - No cycle of waits through the REQ queue, because snoop answers,
       CompAck and write data are always sunk.
     - None
     - No fault found.
     - ``dir_retry_wait_writeback_snoop`` passes (weakness in Bolster-LLC
       Known Issues).
   * - RW-9
     - ``trk_wait`` rising and falling while heads wait, and the overflow
       offer taking the only free tracker.
     - None
     - No fault found.
     - ``dir_retry_wait_trk_wait``, ``tracker_exhaust`` pass.
       ``dir_admit_bi_overflow`` passes (``make test``).
   * - RW-10
     - Owed credits and grants while the head waits. A freed tracker goes to a
       grant first, so owed credits cannot starve.
     - None
     - No fault found.
     - ``dir_retry_wait_owed`` passes.
   * - RW-11
     - A scrub repair takes a reserved tracker in the cycle a head passes,
       which Bolster-LLC Tracker Table, section 5, allows.
     - None
     - No fault found.
     - ``dir_retry_wait_scrub_repair``, ``dir_retry_wait_scrub_rows`` and
       ``tracker_repair`` pass. Whether a repair met an admission in one
       cycle is not known.
   * - RW-12
     - Inbound credits. The held head keeps its slot, and one credit is
       returned per decided head.
     - None
     - No fault found.
     - ``dir_retry_wait_credits`` passes.
   * - RW-13
     - Reset in mid-wait. The queue, the held head and the count are reset,
       and no credit is returned before the sweep ends.
     - None
     - No fault found.
     - ``dir_retry_wait_reset`` passes.
   * - RW-14
     - RETENTION or OFF requested while a head waits. The slice is not idle,
       and the request is denied.
     - None
     - No fault found.
     - ``dir_retry_wait_pmu`` passes (weakness in Bolster-LLC Known Issues).
   * - RW-15
     - Budgets. About 69 of 92 trackers are busy at the miss target, and no
       head fails at the hit target.
     - None
     - No fault found. Design figures, not measured.
     - ``top_miss_rate``, ``top_hit_rate`` pass (``make test``).

5 Admission review
==================

Before its RTL, the change that splits the REQ queue into a new lane for
normal first sends and a priority lane for eviction requests and resends, each
head with its own Retry wait, was reviewed cycle by cycle from the
requirements, the specification and the written change only. Rows AD-1 to AD-6
come from the earlier review of the admission plan.

Unless a case says otherwise, 92 normal trackers are busy, the four reserved
trackers are free, no credit is owed or held and no tracker retires. Section
numbers without a title are those of Bolster-LLC Slice Interface
Specification. The findings and the cases found sound are listed below.

.. list-table:: Admission review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - AD-1
     - With one Retry per request at 0.5 lines per cycle, REQ in and RSP out
       each carry 1.0 flit per cycle, which fills both links.
     - High
     - Retries must be rare. A new request that finds no tracker waits at the
       head.
     - ``top_miss_rate``, ``top_miss_rate_slots24`` pass with no RetryAck in
       the window (``make test``).
   * - AD-2
     - A lane cap by immediate RetryAck, or a count shared by successive
       heads, keeps a miss stream in Retry through the owed credits.
     - High
     - Each head has its own count, and RetryAck is sent only on its time-out
       or while a pass waits for a BI tracker.
     - The miss tests pass. The directed test that starts in Retry was not
       run in this review.
   * - AD-3
     - An early PCrdGrant against a retiring tracker that then goes elsewhere
       leaves the resend without a tracker.
     - High
     - The retiring tracker is claimed for that resend alone, only if early
       grants are built.
     - A directed test and the Retry proof, only if early grants are built.
   * - AD-4
     - An early grant is safe only against a tracker that can no longer snoop,
       write or respond.
     - High
     - "Retiring" means waiting only for CompAck after CompData or Comp.
     - The single-writer check, not run in this review.
   * - AD-5
     - A retried Evict completes after the cluster's later read of the line,
       and clears the reader's presence.
     - High
     - Requester rule 1 counts a retried request as outstanding until its
       resend completes.
     - An agent-side assertion and a directed test, not run in this review.
   * - AD-6
     - Reset while credits are owed. No PCrdGrant follows a RetryAck sent
       before the reset.
     - Medium
     - None, because every requester is reset with the slice (section 6, rule
       13).
     - ``dir_reset``, ``dir_retry_wait_reset`` pass.
   * - AR-1
     - The new lane holds all 16 slots, and a WriteBack and a held resend can
       wait at the mesh stop without bound.
     - High
     - Fixed by a credit return per lane (16 new-lane and 8 priority-lane
       slots), reviewed in section 7.
     - ``dir_retry_wait_lane_full`` passes (``make test``). It is not shown to
       fail on the RTL before the change.
   * - AR-2
     - Eviction heads fail on the tracker held for a resend behind them, so
       the bound of section 13 holds for one head only.
     - Medium
     - Resends in a queue of their own behind the priority slots. Not built
       (Bolster-LLC Known Issues).
     - ``dir_retry_wait_resend_behind_evict`` checks the rule of section 13
       that replaced the fix (resend allocated after both WriteBacks are
       answered). Passes (``make test``).
   * - AR-3
     - ``trk_wait_o`` is also raised while a pass waits for a BI entry, so new
       heads get RetryAck for as long as a full flush keeps the BIs busy.
     - Medium
     - Only a pass that a freed tracker could serve stops admission and
       PCrdGrant (Bolster-LLC Tracker Table, section 5). Built.
     - ``dir_retry_wait_bi_entry``: new requests admitted and the owed credit
       granted while every BI entry and overflow BI is busy. Passes (``make
       test``).
   * - AR-4
     - A PCrdGrant decided just before RETENTION is never sent when the slice
       counts as idle, and the retried request hangs.
     - Medium
     - The idle definition counts every RetryAck, PCrdGrant and error Comp not
       yet sent.
     - ``dir_retry_wait_pmu_grant_queued``: RETENTION denied while the
       PCrdGrant is unsent, then the resend served. Passes (``make test``).
   * - AR-5
     - A resend with no granted credit has no checkable outcome, and can stop
       the priority lane for good.
     - Low
     - Completion at the head was proposed. The ingress instead allocates it
       under the test of a new request and logs ``ERR_BAD_REQ`` reason 2.
     - ``dir_retry_wait_bad_resend`` checks the rule of sections 5.7 and 11,
       with the reason and node in ``ERR_STATUS``. Passes (``make test``).
   * - AR-6
     - The change removes RW-1 to RW-3, so the RetryAck times checked by
       ``dir_retry_wait_stalled_queue`` must fail.
     - Medium
     - The change states which fixes it replaces, and the expected times are
       derived again from the reference model.
     - ``dir_retry_wait_stalled_queue`` passes with the new times.
   * - AR-7
     - Nothing stated that a lane decides heads in successive cycles, so a
       lane could decide 0.5 requests per cycle.
     - Low
     - A decided head is replaced in the same cycle.
     - ``top_hit_rate`` passes (``make test``).
   * - AR-8
     - Bolster-LLC Slice Microarchitecture, section 7, had no row for the two
       lanes and the per-head wait.
     - Low
     - One row gives both, with AD-1 and AD-2 as the reason.
     - None, a document change.
   * - AR-9
     - A cluster can overflow its ``TXN_W`` + 1 bit owed count with its 512th
       retried request and lose a PCrdGrant.
     - Low
     - A requester rule limits a node's outstanding requests, and an assertion
       fires on overflow.
     - An assertion on the owed count and an agent-side assertion, not
       written.
   * - AR-10
     - A resend for a granted credit and a new head wait for the same freed
       tracker, and neither starves.
     - None
     - No fault found.
     - ``dir_retry_wait_owed`` passes.
   * - AR-11
     - A retried WriteBack whose owner is snooped by another cluster's
       ReadUnique before the resend.
     - None
     - No fault found.
     - ``dir_retry_wait_writeback_snoop`` passes.
   * - AR-12
     - Reset while heads wait and credits are owed, and an illegal request at
       either head.
     - None
     - No fault found.
     - ``dir_retry_wait_reset``, ``dir_retry_wait_bad_req`` pass.
   * - AR-13
     - Budgets at 0.5 lines per cycle. About 75 to 78 of 92 trackers and 53 of
       64 AXI reads are busy.
     - None
     - No fault beyond AR-1 and AR-3. Design figures, not measured.
     - ``top_miss_rate``, ``top_miss_rate_slots24`` pass (``make test``).

6 Set index review
==================

Before its RTL was merged, the change that folds the upper index bits into the
set index a second time, shifted down by one bit (Bolster-LLC Slice Interface
Specification, section 1.1), was reviewed from the requirements, the
specification and the written change only. No RTL, testbench or model was read
and no make target was run, and the arithmetic was checked by a script kept
outside the repository.

Figures are for 256 sets unless a case says otherwise, and section numbers
without a title are those of Bolster-LLC Slice Interface Specification. The
findings and the cases found sound are listed below.

.. list-table:: Set index review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SX-1
     - Invertibility. Every line address maps to a distinct tag and set, and
       the rebuild returns it.
     - None
     - No fault found.
     - Every four-slice test checks the package function against the
       formula of section 1.1 at its start, and passes (``make test``).
   * - SX-2
     - A rebuild site that keeps the old rule writes a dirty line's data to
       another line, and the WBB match misses.
     - High
     - Every rebuild uses the one package function, and tests must draw lines
       above 2\ :sup:`SET_W+1`.
     - ``top_random``, ``top_random_evict``, ``dir_dr15``, ``dir_wbb_full``
       with such lines, not run in this review.
   * - SX-3
     - A maintenance or scrub pass built with the old rule reaches the wrong
       set, so operation 2 cleans the wrong line and a scrub lap skips lines.
     - High
     - A pass address is the package rebuild of the argument and the walked
       set (Bolster-LLC Tag Pipeline and Partitions, section 3.4).
     - ``top_maint_bringup``, ``maint_unit_scrub_walk_s1``, ``scrub_walk``,
       ``tagpipe_maint`` with the cases, not run in this review.
   * - SX-4
     - Operation 1 at line 0x200 must reach set 3, and an engine that keeps the
       old set 2 leaves the line dirty.
     - High
     - The engine takes the set from the package function, and a revisit
       rebuilds the address from it.
     - ``top_maint_bringup`` with such lines and memory checked, not run in
       this review.
   * - SX-5
     - Section 11 logs the pass address for tag and SF errors, while the tag
       pipeline datasheet rebuilds it from the way's tag.
     - Medium
     - Section 11 states the rebuilt address and which of its bits a tag
       double-bit error makes untrusted.
     - ``scrub_tag_sf``, ``dir_errors`` with the case, not run in this
       review. The texts still disagree (Bolster-LLC Known Issues).
   * - SX-6
     - Seventeen lines built by the old rule fall in nine sets, so ``dir_dr6``
       and the other same-set tests no longer reach their event.
     - Medium
     - Helpers are rewritten from section 1.1, and each test checks that its
       same-set event occurred.
     - The tests named, at both sizes, not run in this review.
   * - SX-7
     - The same-set rules compare set and tag, which stay a bijection of the
       line address, and banks stay ``set[1:0]``.
     - None
     - No fault found. No text changes.
     - ``tagpipe_set_kill``, ``tagpipe_fwd_maint``, ``tagpipe_fwd_drain``,
       ``tracker_pick_set`` and the pipeline model pass.
   * - SX-8
     - The pick set is now a three-input XOR, and the slack figures were taken
       with the old fold.
     - Low
     - The timing text names the three-input XOR, and the unit runs are
       repeated.
     - ``make synth SYNTH_TOP=blr_tag_pipe`` run with the three-input XOR
       (Bolster-LLC Synthesis and Timing, section 4). ``make synth
       SYNTH_TOP=blr_tracker_table`` not run.
   * - SX-9
     - The claim that plain-bit hashes reach every set from four lines per set
       and slice is false for hash bits above la[3:0].
     - Low
     - Section 1.1 limits the claim to the cases checked.
     - None, a document change.
   * - SX-10
     - The new fold is worse for some small regions, for example 128 sets
       reached twice and two banks per slice.
     - Low
     - None. The gain for XOR-chunk hashes is a factor of 4 at 256 sets and 2
       at 2,048.
     - ``top_hit_rate``, ``top_hit_rate_hash1`` give bank balance of 0.89 to
       0.97 (``make test``).
   * - SX-11
     - The hit, miss and drain figures and the bank balance of DR-11 were
       measured with the old fold.
     - Medium
     - Every figure is measured again on the new RTL.
     - ``top_hit_rate``, ``top_miss_rate`` and ``pwr_drain`` pass (``make
       test``, Bolster-LLC Slice Verification, section 5). ``make drain-full``
       has no result on the new RTL.
   * - SX-12
     - The fix column of DR-11 still gave the old fold.
     - Low
     - The row gives the new rule and why the plain fold was left.
     - None, a document change.
   * - SX-13
     - Operation 2 and ``ERR_LOC`` name a set, and nothing said that these
       sets follow section 1.1.
     - Low
     - Section 9.1 and the ``ERR_LOC`` field refer to the set index of section
       1.1.
     - ``top_maint_bringup`` with the testbench's own rule, not run in this
       review.
   * - SX-14
     - Odd and even ``SET_W``. No bit is lost, and every set is reached at
       both sizes for chunks of two to four bits.
     - None
     - No fault found.
     - The four-slice tests at 256 and 2,048 sets pass.

7 Lane credit review
====================

Before its RTL was merged, the change that gives each REQ lane its own slots
and credit return (16 new-lane and 8 priority-lane slots, ``req_crd_o`` two
bits wide) was reviewed from the requirements, the specification and the
written change only. No RTL, testbench or model was read and no make target
was run.

The budgets of the change were recomputed and agree with it. The cases found
sound are listed below.

* A resend and a new request of one line in the two lanes.
* A WriteBack and a ReadUnique of one line while the new lane is full.
* Both lanes full with every tracker busy or held.
* A slice reset with credits in flight in each lane.
* RETENTION with a granted credit outstanding.

Section numbers without a title are those of Bolster-LLC Slice Interface
Specification. The findings are listed below.

.. list-table:: Lane credit review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - LC-1
     - A mesh stop with one in-order REQ queue was legal, so a resend and a
       WriteBack could wait without bound behind new-lane first sends.
     - High
     - Section 3 makes the lanes independent channels. The testbench's mesh
       stop keeps one queue per lane.
     - ``dir_retry_wait_lane_full`` and ``dir_retry_wait_lane_full_mirror``
       pass, and the mesh stop checks in every four-slice test that a head
       holding a credit of its lane never waits behind the other lane.
   * - LC-2
     - A sender may spend each priority-lane credit on another failing
       WriteBack, so a granted resend waits without bound.
     - Medium
     - None. Sections 3 and 13 say the slice sets no bound (Bolster-LLC Known
       Issues, with AR-2).
     - ``dir_lane_priority_full_resend``: the wait inside the slice behind 7
       failing heads is 229 cycles against the section 13 bound of 235.
       Passes (``make test``). The wait at the sender is not bounded.
   * - LC-3
     - A WriteBack sent on a new-lane credit is sorted into the priority lane,
       and the sender's counts drift.
     - Low
     - A sender fault with an undefined outcome (section 3, rule 7).
     - None written. The testbench's mesh stop uses the slice's opcode rule.
   * - LC-4
     - The front-end document and this specification gave different tests for
       a resend without a granted credit.
     - Low
     - Bolster-LLC Ingress, Egress and Registers, section 2.4, now gives the
       test of a new request.
     - None, a document change.
   * - LC-5
     - Section 3 gave no first cycle for the REQ credits after the
       initialization sweep.
     - Low
     - Section 3 gives the first cycle and the 16-cycle window.
     - A document change. The mesh stop checks the credit returns in every
       four-slice test.

8 BI offer review
=================

Before its RTL was merged, the change that makes the BI offer steady, never lends
a tracker held for a resend and raises the BI wait only for a pass that a freed
tracker could serve (Bolster-LLC Tracker Table, section 5) was reviewed from the
requirements, the specification and the written change only. The cases found
sound are listed below.

* One BI entry free, a waiting pass, a new request and a PCrdGrant in one cycle.
* P5 taking the offer in the next cycle, and P5 leaving it.
* A replayed pass reaching P4 in the cycle in which the previous offer is taken.
* ``free_cnt - held_cnt`` at 0 and at 1.
* Four overflow BIs live under a full flush (no deadlock, because every BI frees on
  snoop answers alone).
* A slice reset with BIs live and a lend pending, and RETENTION or OFF while a
  pass waits for a BI tracker.

The findings are listed below. The tracker tests named in the table run in ``make
test``.

.. list-table:: BI offer review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - BO-1
     - The ingress grants in both the offer cycle and the take cycle on a count
       that still holds the lent tracker, so a granted resend finds none.
     - High
     - The overflow test keeps a tracker for a grant and one for a new request
       in both cycles.
     - ``tracker_bi_lend_grant`` reaches grants in both cycles of an overflow
       lend and passes. ``tracker_grant_overflow`` checks ``free_cnt`` against
       ``held_cnt`` every cycle and passes.
   * - BO-2
     - Subtracting the previous offer from the spare count makes the offer
       alternate, and a pass in P4 on the off cycles replays forever.
     - Medium
     - Only a tracker that P5 takes in this cycle is subtracted.
     - ``tracker_bi_offer_steady`` passes.
   * - BO-3
     - A lend taken in P5 is not yet counted in the live overflow BIs, so a
       second lend in the next cycle makes a fifth overflow BI.
     - High
     - The overflow limit counts a lend that P5 takes in this cycle.
     - ``tracker_bi_overflow_limit`` passes.
   * - BO-4
     - The BI wait falls when the waiting pass wakes, so the ingress grants
       before the pass reaches P4 and the pass replays again.
     - Medium
     - A tracker counts as waiting from its replay for a BI slot to its next
       pass result.
     - ``dir_admit_bi_overflow`` (freed trackers lent before any PCrdGrant)
       passes (``make test``).
   * - BO-5
     - An overflow BI retiring under a pass that waits for a BI entry does not
       raise the BI wait, and the freed tracker goes to a grant.
     - Medium
     - The wait is defined on current counts for every BI sleeper. One cycle
       after the retirement the ingress can still grant the tracker.
     - ``tracker_bi_wait_reclass`` passes. The one-cycle window is listed in
       Bolster-LLC Known Issues.
   * - BO-6
     - While the BI wait is high the grant and admission reserves keep freed
       trackers idle, so the waiting pass needs four free trackers.
     - Low
     - While the wait is high in this cycle and the next, the overflow offer
       needs one tracker beyond the held ones.
     - ``dir_retry_wait_trk_wait`` (freed tracker goes to the pass) passes.

9 Stray snoop data review
=========================

Before it was merged, the written change that drops a SnpRespData at the DAT-in
skid head when its cluster is not pending for its home ID (Bolster-LLC Ingress,
Egress and Registers, section 2.2) was reviewed from the requirements, the
specification and the changed documents only. The cases found sound are listed
below.

* Two or three clusters answering one home ID in the same cycle (SD-4).
* A SnpRespData answering a SnpStash, dropped as ``ERR_BAD_DAT`` (SD-5).
* A flit offered while the data buffer is not ready (at most two cycles), which
  keeps its cluster pending, so the home ID cannot retire meanwhile (SD-7).
* Reset with a flit at the head (SD-9).
* ``ERR_STATUS`` and ``EVT_CNT[8]`` for a drop (SD-12).
* The data answer counted at the handshake before the line is written, because
  every flow reads the line after ``snp_done`` and that read waits for the
  write (SD-14).

The findings are listed below.

.. list-table:: Stray snoop data review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SD-1
     - A stray at a stalled head could wait for the data buffer while its
       home ID is reused and its cluster snooped again.
     - Medium
     - A drop leaves the head in its first cycle there, without the data
       buffer's ready. The text says so.
     - ``dir_stray_snp_data_realloc`` passes (``make test``).
   * - SD-2
     - A SnpRespData and a SnpResp of one cluster for one home ID in one
       cycle.
     - Low
     - The answer that reaches the snoop engine first is counted (the SnpResp
       in every round run) and the other is logged. The specification orders
       no two channels, so the test accepts either error.
     - ``dir_stray_snp_resp_same_cycle`` passes on seeds 1 to 3 (``make test``).
   * - SD-3
     - The same pair in adjacent cycles.
     - None
     - The first answer counts and the other is logged, as section 11 of the
       specification gives for any unexpected answer.
     - Not tested.
   * - SD-6
     - A stray checked after its cluster's snoop starts and before the snoop
       flit is sent is taken as the answer.
     - Low
     - The pending bit is set when the snoop starts, for the RSP lanes too.
       Only a requester that breaks the protocol reaches it. Listed in
       Bolster-LLC Known Issues.
     - Not tested.
   * - SD-8
     - After a cancel or a drop at the head, the next SnpRespData must take
       the replacing lookup, though no data buffer handshake occurred.
     - High
     - The lookup answer is chosen by the head leaving (a write taken, a
       cancel or a drop). The text said the data buffer's ready chose it.
     - ``dir_stray_snp_data_after_cancel`` passes on seeds 1 to 3 (``make test``).
   * - SD-10
     - A DAT-in queue full of strays must return one credit per cycle.
     - Medium
     - Drops do not wait for the data buffer (SD-1).
     - ``dir_stray_snp_data_burst`` passes on seeds 1 to 3 (``make test``).
   * - SD-11
     - Poison on a dropped flit.
     - Low
     - Only ``ERR_BAD_DAT`` is reported. The text says so.
     - Not tested.
   * - SD-13
     - The lookup of the replacing flit runs from the RAM output through the
       node map and the pending lookup into a flop, across two units.
     - Medium
     - Timed in the slice's synthesis.
     - ``make synth`` meets 2,604 ps, with the path outside the worst
       path families (Bolster-LLC, section Synthesis).
   * - SD-15
     - ``dir_dr17`` compares memory 20 idle cycles after the mesh, not after
       the slice's last write.
     - Medium
     - The test now waits until the slice accepts RETENTION and every AXI
       write has its B response.
     - ``dir_dr17`` passes on seeds 1 to 3 (``make test``).

10 Stray write data review
==========================

Before its RTL was written, the change that checks WriteData and CBWriteData
against the tracker table at the DAT-in skid head, in the form of the
SnpRespData check (Bolster-LLC Ingress, Egress and Registers, section 2.2),
was reviewed from the requirements, the specification and the written change
only. The cases found sound are listed below.

* A stray for a read waiting for its snoop answer, or for a free home ID,
  that reaches the head before any reuse.
* A flit at the head in the cycle its tracker frees or sends its DBIDResp.
* A stray dropped directly ahead of the genuine flit for its home ID.
* A genuine cancelled CBWriteData, and a WriteBack behind a BI placed ahead
  of it.
* A full DAT queue while the data buffer is not ready, because a drop does
  not wait for the ready.
* Reset in mid-traffic, home IDs at or above ``TRACKERS``, and the head shared
  with the SnpRespData check.

The findings are listed below.

.. list-table:: Stray write data review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - WD-1
     - A stray queued while its home ID is free, or a read that then
       retires, reaches the head after the home ID's new WriteUnique has
       sent DBIDResp. It is written as that write's data, and the genuine
       WriteData is dropped.
     - High
     - Each tracker keeps an epoch bit that flips when its DBIDResp or
       CompDBIDResp leaves the slice. A flit stores the epoch of its home ID
       on arrival, and a head whose stored epoch differs is dropped. The DAT
       queue keeps its order, so a home ID cannot pass two departures while
       a flit queued before the first waits.
     - ``dir_stray_write_early`` and ``dir_stray_write_data_realloc`` pass
       (``make test``).
   * - WD-2
     - A stray from another node that arrives after the DBIDResp has left,
       ahead of the requester's data, is taken as that write's data.
     - Medium
     - None. Write data is matched by its home ID and opcode alone, whatever
       its source (specification, section 11), so the requester's own flit
       is dropped and logged. The case is listed in Bolster-LLC Known Issues.
       Only a node that breaks the protocol reaches it.
     - ``dir_stray_write_data_burst`` expects this outcome for a
       WriteUnique and passes (``make test``).
   * - WD-3
     - A cancelled CBWriteData for a WriteUnique, or a partial WriteData for
       a WriteBack, is taken as the write's data.
     - Medium
     - The lookup gives the opcode that the tracker expects, a head with the
       other opcode is dropped, and only CBWriteData may carry ``cancel``.
     - ``dir_stray_write_opcode`` passes (``make test``).
   * - WD-4
     - A second WriteData for one home ID directly behind the first is
       written over it, because the tracker table learns of the take a cycle
       later.
     - Medium
     - The ingress clears the answer for a flit with the home ID of the head
       taken in the same cycle.
     - ``dir_stray_write_duplicate`` passes (``make test``).
   * - WD-5
     - A stray that reaches the head in RETENTION, where it cannot leave in
       its first cycle there.
     - Medium
     - None needed. A head whose bit is clear is dropped in every cycle in
       which it may leave, for SnpRespData too.
     - ``dir_stray_write_retention`` passes (``make test``).

11 Split P3 stage review
========================

After its RTL was written, the split of the tag pipeline's P3 stage into a
forward stage and a lookup stage, each laid out as a block (Bolster-LLC Tag
Pipeline and Partitions, section 7), was reviewed from the requirements, the
specification and the written change only. The review found no case in which
a pass that replays in P4 forwards anything or the split adds state, so the
replay with full queues downstream is sound. The findings are listed below.

.. list-table:: Split P3 stage review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - TS-1
     - Passes on one set one, two and three cycles apart need the write
       flags, the completed flag, the reserved ways and the removed bit of
       the pass ahead to cross the boundary between the two blocks, whose
       ports no document lists.
     - Low
     - None. The ports of ``blr_tag_pipe`` and every register are unchanged,
       and the same-set tests run on the split RTL.
     - ``tagpipe_set_kill``, the ``tagpipe_fwd_*`` tests and
       ``tagpipe_random_sameset*`` pass (``make test``).
   * - TS-2
     - A select that merged the tag and SF rows would hide an error that the
       pass behind decodes itself in a row the pass ahead did not write.
     - Medium
     - None needed. The test shows that each array's row is forwarded on
       its own.
     - ``tagpipe_fwd_ecc_split`` passes (``make test``).
   * - TS-3
     - A stage clock gated off after a hold forward could leave a stale hold
       or payload for a later pass.
     - Medium
     - None needed. The hold is used only for a completed pass on the same
       set.
     - ``tagpipe_fwd_gate`` passes (``make test``). It sees pass outcomes,
       not the gate enables.
   * - TS-4
     - A reset in either clock phase while the pass in P3 forwards from P5
       or the hold, followed by a pick on the set in the first cycle after
       the reset.
     - Medium
     - None needed. The valid flags and the hold's match flop are reset.
     - ``tagpipe_fwd_reset_first`` passes (``make test``).
   * - TS-5
     - A maintenance or scrub pass two or three cycles behind a pass that
       evicted or back-invalidated its line must not replay, and the lookup
       stage's assertion on removals must stay silent.
     - Medium
     - None needed. Only tracker passes replay for a removed line.
     - ``tagpipe_fwd_nontracker_removed`` passes (``make test``).
   * - TS-6
     - The path from the P3 registers to the P4 lookup register crosses two
       blocks, each allowed four fifths of the cycle on its side, so the two
       block layouts do not bound it.
     - High
     - The tag pipeline's own layout times the path through the blocks'
       timing models, and the slice's synthesis times it whole.
     - ``make synth``, ``make pnr PNR_TOP=blr_tag_pipe`` with its blocks
       (Bolster-LLC Known Issues, section 6).
   * - TS-7
     - The stage blocks take their gated clocks at ports that the
       constraints did not define as clocks, so their registers were not
       timed in the blocks' own layouts.
     - High
     - Every ``*_clk_i`` port is a source of the core clock (Bolster-LLC
       Synthesis and Timing, section 2).
     - OpenSTA on the blocks' netlists from ``make pnr-synth`` finds every
       register clocked.
