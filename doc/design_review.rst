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
     - The set index is a[16:6] XOR a[27:17].
     - ``top_hit_rate`` and ``top_hit_rate_hash1`` report bank balance of
       0.86 to 0.97 with two hashes (``make test``); ``top_random_hash1``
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
     - ``dir_dr17`` (pass); the formal property is not written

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
