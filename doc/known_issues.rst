.. =============================================================================
   known_issues.rst : failing tests, missed targets, features not built
   =============================================================================

========================
Bolster-LLC Known Issues
========================

1 Failing tests
===============

Every test in ``dv/tests.txt`` runs in ``make test``. The tests below fail on the
current RTL and are named in ``dv/known_failures.txt``, so they do not fail the
suite. Each keeps its checks unchanged.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``dir_admit_bi_overflow``
     - Stopped by its own setup bound on seeds 1, 2 and 3, so the BI
       overflow case that it aims at has not been reached. The setup fills
       the SF set with lines held shared by two clusters, whose BIs reserve
       no WBB entry, uses a set that no fill read falls in, and makes the
       retried read hit in the LLC. With all 16 BI entries and three
       overflow trackers busy, one overflow slot and 92 trackers free, the
       24th miss then replays for a BI tracker for more than 2,000 cycles.
       Traced cycle by cycle on seed 1: ``blr_tracker_alloc`` holds back the
       entry offered in the previous cycle, so with one slot left the offer
       is made every other cycle, and the waiting pass came back to P4 every
       6 cycles, 336 times, always in a cycle without an offer. Bolster-LLC
       Tracker Table, section 5, offers an overflow tracker in this state,
       so the slice is at fault. It delays the pass until a BI completes and
       does not hang the slice. A fix that holds back the previous offer
       only when P5 takes it was built and made the offer steady (the setup
       then filled all 16 BI entries and four overflow trackers), but on the
       256-set build with it ``top_random`` (seed 7, read data differs from
       golden memory on a line after an AXI read error and a write error) and
       the test's next setup step failed. ``dir_admit_owed_drain`` failed on
       that build too, but it failed without the fix as well, from the test
       fault corrected in this release. The ``top_random`` failure was not
       triaged, so the fix was not merged.

2 Targets not met or not measured
=================================

The targets are the requirements' figures. The throughput figures were
measured by ``make test`` at the 256-set configuration with four slices, a
fabric latency of 8 to 10 cycles, 8 slots per mesh-stop channel and cluster
caches scaled in proportion.

.. list-table:: Targets
   :header-rows: 1
   :widths: 40 60

   * - Target
     - State
   * - At least 0.5 lines per cycle of streaming misses per slice
     - Met on this release: 0.549 to 0.551 (``top_miss_rate``) and 0.543 to
       0.544 with 24 mesh-stop slots (``top_miss_rate_slots24``), from
       ``make test`` with the credit per REQ lane. The previous release,
       with one credit pool for both lanes, gave 0.547 and 0.547 to 0.549.
       Two changes gave it. The REQ queue has two lanes, with a Retry wait
       for each new head, so
       retries are rare (no RetryAck in the measurement window, against one
       per request before). The set index folds its upper bits in a second
       time, shifted by one, so that a slice reaches all of its sets under
       the testbench's XOR-chunk hash (it reached 64 of 256 before). Either
       change alone missed the target: the two lanes gave 0.469 and 0.475
       with the old set index, and the new set index gave 0.460 with the
       old admission (both measured by running the two tests on their
       branches' builds). A read miss now lives 166 cycles: 28 from
       allocation to its pass, 2 to the AXI AR, 100 to the last R beat, 5 to
       CompData, 28 to CompAck and 2 to retirement. The margin is about 9 %.
       The pick is busy in 0.98 of cycles, 0.43 of them replays (0.26 for a
       WBB entry, 0.17 for a memory read slot), 91 trackers are busy and the
       normal class is closed in 45 % of cycles, so the pick and the tracker
       count would limit next (figures of the previous release).
   * - Drain of 16,384 dirty lines within 48,000 cycles at full size, at
       most 48 writes in flight, hits to the other ways at half their
       unloaded rate
     - Met at full size, the hit rate with little margin. This release
       gives 36,272 cycles, 48 writes in flight at most and hits at 0.516 of
       their unloaded rate, with the multi-line drain pass (Bolster-LLC Tag
       Pipeline and Partitions, section 3.4). The earlier RTL with one line
       per drain pass gave 36,179 cycles, 48 writes and 0.502. Both come from
       ``pwr_drain`` on the 2,048-set build (``make drain-full``, seed 1),
       which is the target measurement. The drain time did not change
       because the memory port sets it: 48 writes in flight against the
       test's 100-cycle write latency allow at most 0.48 lines per cycle, or
       34,133 cycles for 16,384 lines, and both runs reach 94 % of that. The
       256-set form in ``make test`` scales the drain to 2,048 lines and
       6,000 cycles and gave 4,538 cycles and 0.508 with one line per pass, and
       4,559 cycles and 0.518 with the multi-line drain pass (``pwr_drain``).
       On the previous release, with the two-lane admission and the new set
       index, and on this one, it gave 4,552 cycles and 0.520. The full-size
       run was not repeated.
   * - Tracker table under 40,000 cells
     - Missed: 140,764 cells (13,669 flops) in the hierarchical synthesis of
       the slice on this release's RTL before the per-lane REQ credits
       (``make synth``), and 135,558 alone on an earlier RTL (``make synth
       SYNTH_TOP=blr_tracker_table``). The hazard CAM and chains take 57,044.
       Storage is not the cause (Bolster-LLC Synthesis and Timing, section 5).
   * - 384 MHz on ASAP7
     - Met before placement at the slow corner (``make synth``, 2,048 sets),
       on the RTL before this release's per-lane REQ credits: worst slack
       +189 ps, no failing endpoint. The slice was not synthesized again
       after that change, which touches only the ingress's REQ queues. The
       run before it, on the RTL with the P5 effect registered but before the
       data buffer's region flag lookup and the data array's bank queue head
       register, finished after 4 hours with WNS -11 ps on one endpoint (the
       bank queue read pointer into the fill RAM read flop). An earlier
       record said that run had been stopped in technology mapping; it had
       not, and its report was read afterwards. After routing, only the
       egress, the power controller, the maintenance engine, the snoop issue
       queues and the partition unit have been laid out and timed (``make
       pnr``, both corners, all met), so the timing after placement of the
       slice is not known.
   * - CI within half an hour (lint, elab, test, coverage, formal and
       mutants on 8 cores)
     - Missed. ``.ci/run`` on a clean clone of this release, one commit
       before its last (the correction of ``dir_admit_owed_drain`` below),
       with an empty compiler cache, on the 8-core machine while a layout and
       a gate-level build ran beside it, took 3,970 s: lint 84 s, elab 84 s,
       test 2,848 s (the two four-slice builds 1,186 s and about 1,300 s of
       wall time, the tests 1,558 s), coverage 18 s, formal 200 s and mutants
       736 s. It used 239 CPU minutes (user and system). The test stage
       failed on ``dir_admit_owed_drain`` alone, a test fault exposed by the
       credit per REQ lane: the test timed the drain of owed credits from the
       cycle the fill was due, when the early credits had already been
       granted and the fill still held the trackers, so a head that timed
       out before the first grant was counted against the drain. The drain is
       now timed from the first grant after the fill is due, and the test
       passed on seeds 1, 2 and 3 on a 256-set build of the last commit;
       ``.ci/run`` was not rerun after it. The four-slice test classes now
       compile at ``-O0`` (README, CI). The previous release's run took
       5,322 s on a loaded machine with a partly filled cache. A run on 2
       cores was not measured: at 239 CPU minutes it would take about
       120 minutes if both cores stayed busy, which is at the CI limit, so a
       2-core machine may exceed it. The 2-core run still needs a
       measurement and a cut, for example fewer four-slice mutant rows
       against the full-size build.
   * - Every RTL cover property hit
     - Met on this release: 135 of 135 (``make coverage``, with 99.9 % of
       lines, 99.7 % of branches and every test-plan cover point hit).
       ``HeadRspQueueFull_C``, missed on the last release, is hit by
       ``dir_head_rsp_full``, and ``dv/coverage/known_shortfalls.txt`` lists
       nothing.

3 Features not built
====================

.. list-table:: Features not built
   :header-rows: 1
   :widths: 45 55

   * - Feature
     - State
   * - Layout of the units other than the egress, the power controller, the
       maintenance engine, the snoop issue queues and the partition unit
     - Not laid out. The data buffer's three layouts stopped: the first in
       clock-tree synthesis on input hold paths (4,086 endpoints, worst
       -361 ps), because the unit constraints did not count the neighbour's
       clock insertion delay in the early input delay (now 300 ps is added),
       and the second and third in the global-route step (DPL-0036), where
       the legalizer could not place slew-repair buffers beside a macro row
       at the core edge. ``syn/pnr_grt.tcl`` now widens the legalizer's reach
       in that step. The fourth layout, with it, passed the global-route step
       and was killed by the machine's out-of-memory handler at 12.9 GB in
       detailed routing, at 50 % of the first pass with 2,646 violations,
       while the CI run and a gate-level build shared the machine. The data
       buffer therefore missed after two attempts on the current constraints.
       The snoop engine's first layout was killed by the machine's
       out-of-memory handler at 12.3 GB in detailed routing, at 80 % of the
       first pass with 16,237 violations, after 2 hours of routing; no second
       attempt was made. The registers missed after two attempts (``make
       pnr``): their 4,565 port bits did not fit a die sized for 40 %
       utilization, and on a die sized for the pins the detailed router was
       killed by the out-of-memory handler at 9.9 GB. The ingress and the
       reduced forms of the units above 40,000 cells (README, Physical
       design) have not been laid out.
   * - Gate-level runs (``make gate``)
     - The Icarus reset check passed on the 256-set netlist of the RTL before
       this release's per-lane REQ credits: the 16 control outputs (REQ,
       RSP-in and DAT-in credits, SNP, RSP and DAT-out valids, the AXI valids
       and readies, ``apb_pready_o``, ``irq_o`` and the three PMU outputs)
       were known in each of 408 cycles. The four-slice test with slice 0 as
       the netlist has not run: its Verilator build was still in the
       verilation step after 80 minutes, at 6.8 GB, when the release was made. The 256-set synthesis behind both (``make synth
       SYNTH_SETS=256``) met 2,604 ps with +232 ps worst slack.

4 Weaknesses
============

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 45 55

   * - Weakness
     - Reason or consequence
   * - The full-flush check of ``maint_ops`` leaves out the lines of the
       background traffic.
     - The I/O agent can stash a background line into any cluster, also
       into clusters 4 to 7 after the walk has passed the line's set, so such
       a line may rightly be held when operation 4 ends. A background line
       that the flush failed to back-invalidate in those clusters would
       therefore not be caught by this check. The check was written for
       every line of slice 0 and failed on this release's RTL, in timing
       only, with a stashed background line.
   * - After an uncorrectable SF error the home model forgets the holders of
       the line that the ``ecc`` test names.
     - The slice then grants as if no cluster held the line, which the
       specification allows because the error is fatal. The model is told of
       the one line that the test damages, so an SF double error elsewhere in
       a test would still raise a false grant flag.
   * - The line and branch figures of ``make coverage`` leave much of the
       RTL out.
     - Verilator puts line points only on procedural statements, so
       continuous assignments count only through their ``?:`` arms, and
       expression, toggle and FSM coverage are not measured. Arms that end in
       ``return`` inside a function are never counted by Verilator 5.052 and
       are excluded (``dv/coverage/exclusions.txt``).
   * - The test-plan cover points are sampled once, at the end of a test.
     - A test that stops before ``env.report()`` records none of them, and
       a test that stops without ``$finish`` writes no data file, which
       fails ``make coverage``. ``domain_reset`` counts from the second
       reset, because every test starts with one.
   * - The Retry wait review tests check less than their rows ask in
       places.
     - ``dir_retry_wait_trk_wait`` cannot check PCrdGrants, because that
       check needs ``trk_wait`` high for 8 cycles in a row and no BI wait
       lasted more than 2, and its RetryAck check allows 8 cycles between the
       decision and the flit. ``dir_retry_wait_writeback_snoop`` reached the
       case in which the WriteBack is retried by its own wait, not the one in
       which it is admitted, and accepts either. ``dir_retry_wait_order_io``
       times its stimulus from a measured fill retirement and fails with a
       setup error if the trackers free outside the wait. The three were run
       on seed 1 only, on a build outside ``make test``.
   * - ``dir_retry_wait_pmu`` cannot trace the denial to the held head.
     - The 92 fill reads are live trackers, which alone make the slice not
       idle. The test checks that RETENTION and OFF are denied while a head
       waits and that the answer comes before the head's RetryAck.
   * - The claim check of ``dir_retry_wait_owed`` and
       ``dir_retry_wait_evict_claim`` rebuilds owed and granted credits from
       the RetryAck and PCrdGrant flits at the ingress output.
     - Those flits leave some cycles after the ingress decided them, so the
       rebuilt claim can be lower than the design's for those cycles. The
       check can then miss an admission made against a claim that had just
       risen, but it cannot flag a correct one. A PCrdGrant carries its class,
       which the probe does not log, so the rebuilt grant takes the class of
       the node's owed normal credit first.
   * - ``dir_retry_wait_owed`` relies on two reads of 900 cycles retiring
       while its head waits.
     - The head is sent 4 cycles before the reads are due at memory. If the
       trackers free outside the head's wait, the test fails with a setup
       error rather than passing without the case.
   * - The four ``dir_retry_wait_*`` tests were not run on the RTL before the
       wait was built.
     - The build of that RTL was stopped for time. Each test checks that a
       new request failing alone at the head gets no RetryAck for
       ``RETRY_WAIT`` cycles, which the earlier RTL answered in the cycle
       after it reached the head, so they are expected to fail there. This
       was reasoned, not run.
   * - The ``dir_retry_wait_*`` tests allow the ingress 8 cycles from a
       head's decision to its flit at the ingress output, and run on the
       256-set build.
     - In RW-2 the resend arrives a few cycles after the new head, so the
       test checks its admission within 4 cycles of its arrival rather than
       of the head's first failure. The specification gives no cycle figure
       for it. With a credit per REQ lane, the WriteBack of the slot-16 case
       of RW-1 enters on a priority-lane credit, and the test checks that it
       is admitted before the first new-lane head is answered.
   * - An illegal WriteBack or Evict (from a node that is not a cluster)
       behind a waiting head answers that head at once.
     - The flag that releases the head is set by the opcode and
       ``allow_retry`` of each queued flit, before the source is looked up.
       Such a request is itself completed with an error at the head.
   * - A poisoned granule with two further bit flips can decode as a
       corrected single-bit error and lose its poison.
     - The poison pattern inverts seven check bits; about half of the double
       flips on top of it land on a single-error syndrome.
   * - The tag pipeline's reference model was written by the pipeline's
       designer.
     - A misreading shared by both would not be caught by its testbench.
   * - The Murphi protocol model runs three requests per start state.
     - Bigger runs exceed five minutes; Bolster-LLC Protocol Models lists
       what is left out.
   * - The slice is timed on the netlist before placement only.
     - Nets that cross a kept module boundary are not buffered, wires have no
       delay, and recovery and removal on the reset tree are not checked.
       Only four small units have been timed after routing.
   * - The data buffer's DAT-in stage was run only in ``top_smoke``,
       ``dir_energy`` and ``dir_dr16``.
     - The rest of ``make test``, including the 256-set tests that measure
       the clock gates (``pwr_bank_idle``) and the random tests, was not rerun
       on it. A write now reaches the data buffer's RAM one cycle or more
       after the ingress reports it, and reads of its line wait for it.
   * - An AXI write error loses the line's data (DR-8).
     - The data has left the WBB when the error arrives. It is logged as fatal
       and raises the interrupt.
   * - A reset of the slice alone cannot be recovered from.
     - The SF and dirty lines are lost. The link partners and every requester
       must be reset with the slice.
   * - A tag double-bit error can lose a dirty line, and a lost valid line
       stays counted in its partition's ``PART_OCC``.
     - The way is treated as invalid and its PartID cannot be trusted, so no
       counter is decremented. The error is logged as fatal, and only a
       reset makes the counter exact again.
   * - The energy proxy counts one enable per logical data macro.
     - The RAM wrapper spreads a 576-bit row over several physical macros.
   * - The home model checks that each snoop goes to a cluster of its
       grant record, but not that every cluster of the record is snooped.
     - A holder that the home fails to snoop is found only when its stale
       data or a second writer shows up in the data, single-writer or
       presence checks.
   * - The home model allows a BI snoop to a cluster whose WriteBack or
       Evict was applied, or whose SnpStash was declined, after the line's
       last grant.
     - The ports do not show whether the BI was created before the pass
       that removed the cluster, so a BI created after it that still snoops
       the cluster is missed. The next ReadShared grant of the line
       would then show the stale presence.
   * - The home model matches a WriteUnique's or StashWrite's snoops by home
       ID from its arrival on, with no end.
     - If its Comp waits in the outbound queue until the tracker has been
       reused by a later request for the same line that snoops, the later
       snoops are checked against the record ahead of the write, and a flag
       can be false. Found by reasoning, and not seen in a run.
   * - The home model takes node IDs 0 to 15 as clusters 0 to 15, the reset
       value of ``NODE_MAP``, and knows nothing of SF double-bit errors.
     - A test that remaps ``NODE_MAP`` under traffic or injects an SF
       double-bit error on a live entry would get false grant and snoop
       flags. No test does either.
   * - After an AXI write error, a read may return either the lost value or
       the older memory value, for the rest of the test.
     - Both stay candidates until later writes make them equal, because a
       cluster can still hold the lost value while a miss returns memory's.
       A read of the wrong one of the two is not caught.
   * - The skipped-read bound and the home model's settled check run only at
       a final check.
     - Tests that end without ``final_check`` (the power and scrub tests
       that compare their own rows) do not apply them, though the grant and
       snoop checks run in every test.
   * - Every top-level result before ``dir_snp_queue_full`` was written ran
       with 7 of the 8 outbound credits per channel.
     - The mesh stop gave its first SNP, RSP and DAT credit on the clock edge
       at which the slice leaves reset, which the slice does not count, so
       one credit per channel was lost after every reset. The mesh now gives
       it one cycle later. The throughput and power figures were not measured
       again.
   * - A resend without a PCrdGrant, a flit sent without a credit, and a
       ``NODE_MAP`` write under traffic are not detected.
     - These are requester or software rule violations with undefined
       outcome.
   * - The end of operation 4 (full flush by ``MAINT_CMD``) waits for a
       recorded WBB entry to be freed once.
     - An entry stays allocated while reservations or reads of its line
       overlap, so traffic that keeps reserving or reading one recorded line
       back to back extends the wait for as long as it lasts. Found by
       reasoning, not produced by a test. The BI and write-tracker steps have
       no such case. The unit testbench models the three masks' ports, not the
       memory port's entry rules.
   * - A set whose selected line stays reserved is revisited about every
       seven cycles.
     - Each revisit takes a maintenance slot of the pick until the
       transaction retires. A scrub pass on a busy way is repeated the same
       way.
   * - The patrol scrub has one pass in flight at a time.
     - A line read takes the pass, the check read and any repair request
       before the next pass starts, at least seven cycles plus the check
       read's latency, so a ``SCRUB_INTVL`` shorter than that gives fewer
       lines than one per interval. The time per line has been measured only
       in the unit testbench of the walk, with its own check delays. Sets with
       no valid line are passed at about one per seven cycles, with no
       interval, and use the pick's maintenance slot meanwhile.
   * - The scrub tests allow 8 cycles per set stepped and 512 cycles per
       scrub read beyond ``SCRUB_INTVL``.
     - The specification gives one valid line per ``SCRUB_INTVL`` cycles and
       no cost for sets without a valid line or for replayed passes, so a
       scrub slower than the specification by less than the allowance
       passes.
   * - ``maint_scrub`` cannot show that a write was queued behind a scrub
       repair in a given round.
     - The write is sent 0 to 40 cycles after the flip, with the scrub
       reading the line every 8 cycles, so the race is likely but not forced.
       The read after each write's Comp and the final read-back catch an
       overwrite whenever it happens.
   * - ``scrub_random`` counts every corrected error logged, also those that
       reads of the traffic find.
     - The count alone does not show the scrub at work. The check that every
       flipped row still holding a valid line equals its last port write
       after one walk bound does, but traffic rewrites most flipped rows
       first. On the RTL without the scrub, 3 of the 27 rows checked on seed
       11 still held their flip when traffic stopped.
   * - The scrub tests read the arrays through the RAM model's backdoor at
       the power probe's clock edge.
     - A backdoor read in the cycle of a port write to the same row can see
       either value. The tests compare rows only when the slice is quiet or
       poll until the row settles.
   * - The power-state table is judged only where the testbench can decide
       idleness.
     - A request counts as made while busy when a memory transfer stays
       pending through it, and as made while idle when the testbench saw no
       traffic for 200 cycles before it and none during it. Other requests
       in ``pwr_random`` are not judged.
   * - ``pmu_active_o`` timing is checked with a testbench allowance.
     - The specification gives no latency, so the PMU agent allows 4 cycles
       for ``pmu_active_o`` to follow a waiting flit or a wake, and 1,000
       cycles for an answer to drop after the request.
   * - ``pwr_random``, ``pwr_gated`` and ``pwr_bank_idle`` run cluster
       traffic only.
     - The I/O agent is idle in these tests, so WriteUnique and StashWrite
       do not meet power transitions there.
   * - ``pwr_bank_idle`` holds the 20 % load as an average over the four
       slices.
     - It paces the clusters from the request counters every 500 cycles, so
       one slice can run a little above or below 0.20.
   * - ``pwr_off_abort`` does not check that lines flushed before the stop
       stay invalid.
     - Only the denial, the power state and the data read back are checked.
   * - ``pwr_ways_reduced_hits`` bounds the answer by the drain target,
       counted from the request.
     - The wait for empty banks starts when the drain is done, which the
       ports do not show, so a wait longer than the settle rule of
       Bolster-LLC Power Controller and Array Sleep passes while the whole
       answer stays within 6,000 cycles at 256 sets.
   * - ``scrub_off_pending`` on the RTL before its fix stops on the design's
       assertion ``ScrubNotInSweep``.
     - The testbench's own checks (error logs and data-array reads before
       the sweep ends) have not yet seen the fault, because the assertion
       stops the run first. On the RTL with the fix they see nothing, as
       they should.
   * - ``pwr_ways_reduced_hits`` and ``scrub_retry_storm`` also pass on the
       RTL before their fixes.
     - Their stimulus did not make the fault happen: the WAYS_REDUCED answer
       came 1,288 cycles after the request, and no scrub repair met a
       PCrdGrant in the same cycle in 33,644 slice cycles checked. Both pass
       with the fixes too, so neither shows that its fix is needed. The
       first version of ``pwr_ways_reduced_hits``, which loaded bank 0 only,
       also passed (1,160 cycles).
   * - ``scrub_retry_storm`` reads ``held_cnt`` and ``free_cnt`` inside the
       slice.
     - The stage probe's hooks are used, because a tracker taken from a
       resend shows at the ports only as a later acceptance of the resend,
       which the specification does not bound.
   * - The stash decline check compares no data in the random tests.
     - Random traffic requests every line again after its StashWrite, so no
       record qualifies. Only ``dir_stash``, ``dir_stash_evicting`` and the
       partition tests exercise it, none of them with bits flipped into the
       RAM models. Flipped data rows are decoded by the testbench only in the
       end check of ``scrub_random``.
   * - The PartID check accepts any PartID that some request for the line
       named.
     - A WriteBack that names the PartID of another requester of the same
       line is not caught. The bandwidth sums are compared per slice, not per
       partition, and not in tests that reset the domain.
   * - The storm of ``top_random`` closes the normal class in only 3.3 % of
       its cycles on seed 7.
     - With the tracker table's admission changes merged it closed the class
       in none and sent no RetryAck, so the count check failed. The backpressure
       tests slow the storm's memory reads for the same reason
       (Bolster-LLC Slice Verification, section 4).
   * - ``dir_stash_clear_behind_bi`` reads Y again before the stash
       scoreboard runs.
     - The check that a declined target is no longer present therefore
       applies to none of its rounds. Its data and presence checks ran.
   * - ``dir_part_bw`` was changed and not run.
     - It needs the full-size build, which was not made for this change.
   * - The DAT-in queue and the data buffer use more macro area than their
       data needs.
     - The 1R1W macros available are 64 bits wide and 32 to 128 rows deep.
   * - The accept of WAYS_REDUCED blocks the pick in a data bank that has not
       been empty 32 cycles after the drain.
     - Hits to that bank stall until it empties. The bank's queue is not
       visible outside the data array, so the controller cannot wait only for
       the commands queued before the drain ended. The time a blocked bank
       takes to empty was not measured at the top level, and the unit test
       uses a model of it.
   * - An accepted request for the current state sets no power interrupt.
     - ``IRQ_STATUS[4]`` is set when the state changes, which is how the
       register block reads the specification.
   * - The tag and SF macros of all four banks sleep and wake together.
     - The wake comes from slice-wide activity, so one busy bank keeps all
       eight macros awake.
   * - The random tests' write-back-buffer forwarding and back-invalidation
       counts are worked out at the ports.
     - Forwarding is inferred from a read served while the line's write had
       not completed at memory, and BIs held in a reserved tracker are not
       counted.
   * - The enables of the snoop-engine and memory-port clock gates were
       checked against the units' flops by reading the RTL, not by a proof.
     - Each enable is the OR of the conditions it lists, so no assertion
       checks those conditions against the enable; only ``GateOnForChannel``
       (a valid AR, AW or W keeps the memory port's gate on) and
       ``core_clock_off_units_quiet`` check the gates from outside. A flop
       left out of an enable would show only as a test failure. The snoop
       engine's gate has no assertion of its own.
   * - The snoop engine's clock gate stays on while a snoop is outstanding.
     - None of its flops changes until an answer arrives, and the answer's
       valid opens the gate by itself, so these cycles are spent for nothing.
       At 20 % load the gate is off in 0.30 to 0.33 of the core cycles
       (``pwr_bank_idle``).
   * - The enables of the snoop-engine and memory-port clock gates combine
       terms from other units.
     - Read from the RTL, every such term leaves a flop in the unit that
       drives it (the tracker table's pick register and snoop and WBB FIFOs,
       the P5 flags of the tag pipeline, the data array's WBB output register
       and the ingress answer registers), except the AXI R and B valids,
       which are slice inputs. The P5 requests arrive at the tag pipeline's
       ports by 501 ps and the data array's WBB fill valid by 110 ps, within
       the 521 ps input delay of the unit constraints, measured in unit
       synthesis runs. In the snoop engine alone (``make synth
       SYNTH_TOP=blr_snoop_engine``) the enable meets the clock-gate cell's
       setup with 1,753 ps to spare before placement. The memory port's
       enable was not timed.
   * - Mutant row M24 (memory port) is proved equivalent, not killed.
     - The proof starts registers without a reset at zero in both copies and
       reads the out-of-range select as a warning (limits in
       ``mutants/proofs/README.md``). Row M04 (snoop engine) is waived with
       its reason in ``mutants/waived.txt``.
   * - Mutant row M10 is killed only by the data array unit test, through the
       array's internal return valid and pop signals.
     - With the row applied ``top_smoke`` passes, and no other top-level
       test was run against it. The testbench was written with the array's RTL at
       hand, so a misreading of the datasheet shared by both would not be
       caught. It checks report syndromes only to be nonzero and does not
       exercise gated way groups or the early bank wake.
   * - Mutant row M31 (WBB match) changes only when a pass is replayed.
     - At the slice the match hit decides only whether a write-back to a
       line already in the WBB needs a free entry. The ``SRC_WBB`` data
       source and the pass's read bandwidth pulse that it also changes are
       not used by any unit. With the row applied ``dir_dr17`` passes (no
       other existing test was run against it), and ``dir_wbb_full``, which
       fills the WBB while memory writes are held, kills it.
   * - An overflow BI offered in the cycle of a PCrdGrant, or of a new
       request that takes the last tracker beyond the held ones, can take the
       tracker that the grant promised.
     - The overflow offer keeps no tracker back for either, because a waiting
       BI pass comes before owed credits. The resend then waits for the next
       retirement. Found by reasoning. The resend check of the tracker
       testbench runs only in ``tracker_repair_grant``, which has no BI.
       ``tracker_exhaust`` (seed 1), which has overflow BIs, counted 8 cycles
       in which a resend waited. Their cause was not traced.
   * - A scrub repair leaves one tracker for a PCrdGrant in every cycle, also
       when no credit is owed.
     - The tracker table does not see the owed credits, so near exhaustion a
       repair waits for one tracker more than it needs.
   * - The timing of the set skip of the pick and of the repair's and the
       grant's reserves is not measured.
     - ``make synth`` was not run on them. The set compare runs from flops,
       and the grant test gains one subtraction of a registered bit.
   * - The triage of ``top_random_bp400`` rests on the slice's own tracker
       count.
     - The storm slice was found never to close the normal class from the
       stage counters, which read the tracker table's free and held counts.
       From the ports, only the REQ flit rate at the mesh's delivery limit
       and the absence of cycles without a REQ credit support it. The
       backpressure tests now slow the
       storm's memory reads so that RetryAck is provoked
       (Bolster-LLC Slice Verification, section 4).
   * - Mutant row M05's line is gone.
     - The core clock input of the ingress is no longer tied to 1, so the row
       reports GONE. Row M31 was drawn by ``mutants/draw.py`` to keep 30
       rows that apply.
   * - The maintenance engine's unit tests check its done flags with
       testbench allowances.
     - The specification gives no latency, so ``tb_maint_ops`` allows 8
       cycles from a job having nothing left to its done flag, 14 for the
       flush for OFF, 4 for a stopped job to drop ``maint_busy_o``, and
       ``SETS`` plus 19 cycles for a sweep at full rate.
   * - The maintenance engine's unit tests leave some inputs out.
     - No line is allocated during operations 1 to 4 or the flush,
       ``init_req_i`` is not pulsed during a sweep, the patrol scrub is off,
       and no command is sent while a flush is requested and done.
   * - A PMU request for WAYS_REDUCED decoded in the cycle in which a
       ``MAINT_CMD`` starts is not denied.
     - The power controller reads the engine's busy flag, which rises a cycle
       later. The operation runs first and the drain starts after it, so
       nothing is lost, but the accept waits for the whole operation
       (``maint_unit_held_drain``).
   * - The maintenance engine's mutant rows come from the job start and end
       only.
     - The set walk and the pick output were left out of the draw because
       the patrol scrub changes them, so no row tests the walk.
   * - A bank holds one drain command at a time.
     - A drain pass whose bank still expands an earlier drain command
       invalidates only its clean lines and revisits the set for the dirty
       ones, as a pass does when the bank queue is full, even when WBB
       entries are free.
   * - The drain logic's area and timing are not measured.
     - P4 gains two 16-entry prefix counts and a 16 by 16 rank compare, and
       the WBB compares 18 reservation lanes with its 16 entries in P5
       (the ``make synth`` run on it did not finish).
   * - The tag pipeline's own write-bandwidth pulse leaves out drain lines.
     - ``bw_wr_valid_o`` carries one line per pass. The slice charges
       ``PART_BW_WR`` from the memory port's launches, which count every
       drained line, and leaves that pulse unused.
   * - Mutant row M39's line is gone.
     - The settle condition of the maintenance engine was rewritten after
       the draw, so the row keeps the text of its draw and reports GONE, as
       M05 does. 38 rows remain live, so no row was drawn to replace it.
   * - The home model tells a stash CompData from an ordinary one only by
       ``txn_id`` equal to ``dbid`` and an open SnpStash to that node.
     - A declined SnpStash is closed when the target's SnpResp without pull
       is seen on RSP in. Before this, the record stayed open, and a later
       read by the target whose TxnID equalled the StashWrite's home ID was
       taken for stash data. That made ``top_part_random_3`` and
       ``scrub_random`` fail although the slice had served the line in order
       (traced on line 0x650a37, where the StashWrite's second pass and
       retirement came before the reader became active).
   * - ``dir_stash_order`` has not been shown to fail.
     - It was written to reproduce a suspected ordering fault that turned out
       to be the home model's. The RTL keeps the order, so the test passed
       from its first run. A copy with a planted fault (the StashWrite leaves
       the line's chain after its first pass) was made and built, but neither
       stash test was run against it in time. By reasoning only,
       ``dir_stash_order`` should fail on its check that the reader got the
       line while the SnpStash was held, and ``dir_stash_decline_txn_reuse``
       may not catch the fault.
   * - The WBB's one entry per line is proved at two entries only.
     - ``make formal`` (``mem_wbb_entries2``) proves it for every depth by
       induction at 2 entries with all 18 lanes. At 3 and 4 entries the proof
       was not decided within 10 minutes, and at 16 the RAM maps to a macro
       that has no model in the proof. The proof assumes the unit's own lane
       rules, which only simulation assertions check. That no WBB entry is
       lost is not proved. The same property runs as an assertion in every
       four-slice test.
   * - ``VictimDropped`` and ``DrainLaneRedirected`` are hit only by the
       memory-port unit test.
     - Through the slice's ports, ``dir_victim_after_bi`` did not reach
       ``VictimDropped`` in 32 rounds on seed 1.
   * - A clear of a data-buffer line before the done pulse of a DAT
       ``FILL_WRITE`` to it acts before that write.
     - The datasheet now states this (Bolster-LLC Snoop Engine, Data Array
       and Data Buffer, section 4.3). The slice clears a line only after its
       last DAT done pulse, and ``dbuf_strict`` produces the case only in the
       unit testbench.
   * - The tracker table raises its BI-wait signal also while a pass waits
       for a BI entry with the four overflow trackers in use.
     - The ingress then answers every failing new head at once and stops
       PCrdGrant, although a freed tracker cannot serve that pass. A full
       flush under read traffic could keep this up. Found by reasoning in a
       review of the two-lane admission, whose tracker-side signal is the
       same as in this RTL. Not produced by a test.
   * - A node's owed-credit count holds ``TXN_W`` + 1 bits.
     - Requester rule 1 now counts a retried request as outstanding until its
       resend completes, so a node that keeps the rule has at most 256
       retried requests waiting for a credit and cannot overflow the count.
       The cluster agents keep the rule and ``dir_rule1_monitor`` checks it
       at the ports, but a requester that breaks it could still overflow the
       count and lose a PCrdGrant. The slice does not check the rule.
   * - ``make formal`` can reach its 900 s limit on the two Retry proofs.
     - ``ingress_retry_nodes4`` and ``ingress_retry_nodes4_freed`` took 573
       to 592 s alone on a loaded machine and timed out when run beside other
       proofs there. A time-out fails the target.
   * - The testbench watchdog sees only the traffic that its agents hold.
     - A write address held back by the memory model and not yet accepted
       counts as idle, and the four-slice testbench has no overall cycle
       limit. A test that waits while the slice holds the work runs until the
       wall-clock limit unless it sets ``cycle_limit()``, which only
       ``dir_drain_wbb_line`` does. The first version of that test waited on
       a ``wait fork`` that could never end and printed nothing.
   * - ``dir_drain_wbb_line`` keeps a line's older data in the WBB by filling
       the memory port's four-deep AW and W queues with held write-backs.
     - That depth is not part of the specification. With deeper queues the
       read of the rewritten line would lawfully wait for a B response that
       the held AW never lets through, and the test would fail on its
       cycle limit.
   * - A resend can wait at its sender without a bound that the slice sets,
       behind eviction requests that fail at the head of the priority lane
       (LC-2 and AR-2 of Bolster-LLC Design Review).
     - New eviction requests and resends share the 8 priority-lane slots, and
       each failing eviction head frees its slot only after ``RETRY_WAIT`` + 1
       cycles, so a sender that keeps sending eviction requests first holds a
       granted resend back while its tracker idles. A lane of its own for
       resends was proposed and not built, and no test was written
       (``dir_lane_priority_full_resend`` is named in the review). The lockout
       of eviction requests and resends behind new requests (AR-1) is fixed by
       the credit per REQ lane (``dir_retry_wait_lane_full``).
   * - The testbench's mesh stop sends the older of its two REQ lane heads.
     - A mesh stop that always prefers one lane is allowed by the
       specification and is not modelled. A request sent on a credit of the
       other lane is undefined by the specification, is dropped under an
       assertion in the RTL only when its own lane has no credit out, and is
       never sent by the testbench.
   * - Four tests named by rows of the admission review are not written.
     - ``dir_retry_wait_bad_resend``, ``dir_retry_wait_bi_entry``,
       ``dir_retry_wait_pmu_grant_queued`` and
       ``dir_retry_wait_resend_behind_evict`` (Bolster-LLC Design Review,
       section 5), and of the lane credit review the mirror case of LC-1 and
       the LC-2 test.
   * - The home model orders two requests of a line that were queued in
       different REQ lanes by the answers it sees.
     - A request counts as queued from its arrival to its first answer other
       than RetryAck. Where both requests got an answer that needs a reply,
       the earlier answer goes first. Otherwise both orders are tried on a
       copy of the line, and arrival order is kept unless only the swapped
       order explains the grants and snoops seen. A slice that served one
       order but answered as for the other is not caught where the ports
       do not show the order, and a request that arrives after the head was
       accepted but before its first answer is treated as queued with it.
   * - ``scrub_random`` slows its storm's memory reads (``+storm_rd_lat=1500``).
     - With the two-lane admission retries are rare, and its storm at the
       normal memory latency reached no RetryAck, which the test's own count
       check requires. The other random tests had the same setting already.
       This changes a setting of a random test.
   * - The specification does not say whether two errors of one class in one
       cycle set ``ERR_STATUS.overflow``.
     - The RTL sets it, and ``dir_two_bad_snp`` does not compare it.
   * - The ingress writes any in-range SnpRespData from a cluster into the
       data buffer as snoop data.
     - The Slice Interface Specification, section 11, says such data is
       dropped. For a live home ID with no snoop outstanding, the stray data
       would set the snoop flag and win over the line's array or memory fill.
       For a free home ID that is allocated while the write is still in the
       DAT-in stage, the write lands after the allocation's clear. Found by
       reading the RTL, not produced by a test. Only a requester that breaks
       the protocol sends such data.
   * - The set index was changed to the shifted second fold late in this
       release.
     - The RTL rebuilds every address through the one package function, and
       every four-slice test now checks that function against the
       specification's formula at its start. Tests that place lines in
       named sets use the same function, so they follow the new rule. Lines
       below 2^(``SET_W`` + 1) rebuild the same under both rules, so a test
       confined to them could not tell the rules apart (Bolster-LLC Design
       Review, SX-2). The tag pipeline's and the tracker table's timing was
       not measured again with the three-input XOR (SX-8), and the two
       documents disagree on which address is logged for tag and SF errors
       (SX-5).
   * - The scrub tests' walk bound assumes that no way the walk reaches stays
       busy.
     - A scrub pass repeats on a busy way, as specified, so a stimulus that
       holds ways with long reads breaks the bound with no fault in the
       slice. ``dir_retry_wait_scrub_rows`` failed for this reason and was
       corrected.
   * - The memory-port unit testbench ties ``mem_rd_i`` to zero.
     - The read side and its clock-gate terms are not exercised at unit
       level. A copy with ``rd_busy`` dropped from the gate enable passed
       ``memport_wbb_s1``. Mutant row M31 also survives ``memport_wbb_s1``
       and stays on ``dir_wbb_full``.
   * - ``build_sim.sh`` reuses a finished build folder whatever its compile
       level.
     - Changing ``SIM_OPT`` has no effect until the folder is removed. A clean
       clone, as in CI, is not affected.
   * - The data array's return arbiter picks a bank before it knows whether
       that bank's output register has room.
     - A pick whose register is busy waits a cycle, where the earlier RTL
       let another bank go. This took the output readies off the arbiter's
       path (Bolster-LLC Synthesis and Timing). Its throughput effect is
       seen only in the figures of ``make test``.
   * - The tracker table can lend an overflow tracker while one BI entry is
       free, in the cycle after that entry was offered.
     - ``blr_tracker_alloc`` masks the BI entry offered in the previous cycle,
       so with one BI entry free the offers can alternate between that entry
       and an overflow tracker. Bolster-LLC Tracker Table, section 5, offers
       the overflow trackers only when all 16 BI entries are busy. Found by
       reading the RTL while tracing ``dir_admit_bi_overflow``, where entry 15
       was free while trackers 94 and 95 were lent. The same hold was traced
       as the cause of the pass in that test that does not get the last
       overflow tracker (section 1).
