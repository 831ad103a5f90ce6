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
   * - ``dir_write_back``
     - The test loads exactly as many lines as the cluster set has ways after
       storing line a, and the cluster model picks its victim at random among
       the resident lines, so a is written back with probability one half.
       Seeds 1, 3 and 4 keep a in M and fail, seeds 2, 5 and 6 pass. The
       test, not the slice, must change: nothing in the slice decides which
       line a cluster evicts.
   * - ``top_smoke`` and the ``top_random*`` tests
     - The scoreboard reports a cluster store to a line while a WriteUnique to
       that line is pending. It is not yet known whether the slice or the
       scoreboard's ordering rule is at fault.
   * - ``dir_errors``
     - After an AXI write error the fatal-class error log reads zero and
       ``irq_o`` stays low. The test is at fault: it clears its B-error rate
       when the testbench sees no traffic, which is before the slice issues
       the write-back from its WBB, so the B response is OKAY. The poison
       case of the same test was a slice fault (``ERR_POISON_IN`` was logged
       as a corrected error) and is fixed.
   * - ``dir_apb``
     - The test expects PSLVERR at 0x0FC, which Bolster-LLC Slice Interface
       Specification maps to ``PART_MASK[31]``. The test or the specification
       must change.
   * - ``dir_pmu``
     - Power states other than ON are not built, so RETENTION is denied while
       the slice is idle.
   * - ``dir_energy``
     - The enable probe copies the RAM wrapper's counts on the wrapper's
       gated clock, so a fill write is seen only at the bank's next access,
       which is the hit that follows. The slice fault found on the way (a
       read hit that snooped a unique holder rewrote its way after a clean
       response) is fixed. A monitor on the ungated clock showed one write
       per miss and one read per hit.
   * - ``top_random``, ``top_random_bp400``, ``top_random_err``,
       ``top_random_evict``
     - A read miss whose snoop takes dirty data from the M holder, and whose
       memory read is answered with an RRESP error, reaches the requester as
       CompData with ``RESP_DERR`` and no poison bit set. The data is the
       snoop data and matches the reference model. By Bolster-LLC Slice
       Interface Specification (sections 4.6 and 5.5) the dirty data fills
       every byte, so no granule is poisoned and the answer must be
       ``RESP_OK``. The slice keeps the memory response's error flag. Seen on
       ``top_random`` (seed 7, cycle 2799), ``top_random_bp400`` (seed 2,
       cycle 1238), ``top_random_err`` (seed 4, cycle 2799) and
       ``top_random_evict`` (seed 3, cycle 3991). Before the mesh stop
       change, the same fault stopped 6 of 56 further seeds run with a 1 %
       read error rate, and no other failure was seen on them. After it, 20
       further seeds of five random tests run without read errors showed no
       data or protocol failure.
   * - ``top_hit_rate``, ``top_hit_rate_hash1``, ``top_miss_rate``
     - The hit and miss targets are missed (section 2).
   * - ``pwr_transitions``, ``pwr_retention``, ``pwr_random``,
       ``pwr_off_dirty``, ``pwr_way_fill``, ``pwr_drain``
     - The slice denies every request for WAYS_REDUCED, RETENTION and OFF
       while idle, where the power-state table of Bolster-LLC Slice Interface
       Specification section 10.2 accepts. The slice is at fault: these states
       are not built (section 3). The checks that depend on the accept (drain
       writes, gated enables, flush results, ``pmu_active_o``) report that
       they were not measured.
   * - ``pwr_off_abort``
     - The request for OFF is denied at once and no flush starts, so the
       fabric request never meets a flush. It fails on "the flush for OFF
       wrote nothing". The slice is at fault, for the same reason.
   * - ``pwr_reset_drain``
     - WAYS_REDUCED is denied at once, so no drain is in progress when the
       reset arrives. The slice is at fault, for the same reason.
   * - ``maint_ops``
     - Seed 1 failed on two test faults, which are fixed. The test wrote
       the way of operation 2 at ``MAINT_ADDR_HI`` bits [35:32], which a
       32-bit write drops, so way 0 was cleaned where way 1 was expected
       (the field is bits [31:28]). It also compared memory as soon as
       ``MAINT_CMD.busy`` fell, while the cleaned lines were still in the
       WBB or waiting for their B response, which section 9.1 allows. After
       the fix, seed 1 passes every check of operations 1 to 4 and fails once
       on "traffic did not drain in 200000 cycles". That is a third test
       fault: before the full flush the test waits for the slice to go
       quiet while its own background traffic on clusters 8 to 15 and the
       I/O agent still runs, so the wait cannot end. The slice is not at
       fault. The wait must be for the 48 loads of partition 7 only.
   * - ``maint_scrub``
     - With ``CTRL.scrub_en`` set and ``SCRUB_INTVL`` at 8, a single-bit
       error flipped into the only valid line of the slice through the RAM
       backdoor is not logged within 2,000 cycles. The slice is at fault: the
       patrol scrub is not built (section 3).
   * - ``top_random_bp``, ``top_random_err``
     - A line fill that memory answers with an RRESP error reaches the
       requester as CompData with ``RESP_DERR`` and no poison bit set. The
       data matches the reference model. Bolster-LLC Slice Interface
       Specification (sections 4.6 and 11) sets ``RESP_DERR`` exactly when a
       granule is poisoned, and an RRESP error poisons every granule that no
       higher source fills. The slice is at fault, either in the poison bits
       or in the error flag. Seen on ``top_random_bp`` (seed 2, cycle 4337,
       ReadUnique) and ``top_random_err`` (seed 4, cycle 2165, ReadUnique).
       It also stopped 6 of 56 further seeds of the random tests, run with a
       1 % read error rate. No other failure was seen on those seeds.
   * - ``top_miss_rate``, ``top_miss_rate_slots24``
     - The streaming miss target is missed (section 2).
   * - ``top_smoke``
     - With the Retry admission that admits new requests while credits are
       owed, seed 1 at full size completes no CleanUnique, and the
       testbench's check that every request type was seen fails. The
       scoreboard reports no data or protocol error. A cluster issues
       CleanUnique only when a store finds its line shared. On this build
       seeds 1, 2 and 7 complete none and seeds 3 to 6 and 8 complete 2 to
       9, while a build of a later main, which differs in 13 RTL files, gave
       3 to 8 on seeds 1 to 8. Whether the admission change suppresses
       CleanUnique or the stimulus only makes it rare is not yet decided.
       The next step is to trace the CleanUnique requests of seed 1 through
       Retry.

2 Targets not met or not measured
=================================

The targets are the requirements' figures. The throughput figures were
measured by ``make test`` at the 256-set configuration with four slices, 16
clusters, a 10-cycle fabric, a 100-cycle memory and cluster caches scaled in
proportion.

.. list-table:: Targets
   :header-rows: 1
   :widths: 45 55

   * - Target
     - State
   * - At least 0.85 read hits per cycle per slice
     - Met with silently dropping clusters: 0.98 (``top_hit_rate``, ``make
       test``), 0.98 with the second hash (``top_hit_rate_hash1``). With Evict
       notices the figure is 0.47 (``top_hit_rate_evict``, reported as a
       figure only). Its limiting stage has not been measured.
   * - At least 0.5 lines per cycle of streaming misses per slice
     - Missed: 0.45 with silently dropping clusters and an 8-slot mesh stop
       (``top_miss_rate``, ``make test``, 256 sets), 0.45 with 24 slots
       (``top_miss_rate_slots24``) and 0.45 with Evict notices
       (``top_miss_rate_evict``, reported as a figure). The tag pipeline's
       pick now limits. In three slices a tracker is picked in 99.8 % of
       cycles, and 0.50 picks per cycle are replays of a set that another
       transaction holds, so only 0.45 passes per cycle remain. The trackers
       that wait for a pick keep 79 of 96 trackers busy, so the normal class
       closes in 41 % of cycles and those slices still answer 0.45 RetryAck
       and 0.45 PCrdGrant per cycle with about 12 trackers held for resends.
       Before the Retry admission change the same test gave 0.38, with two
       slices in Retry holding 34 trackers for resends.
   * - A read hit enables exactly one data macro, a miss none before fill
     - Met: 0 data reads per miss before its fill (1 fill write), and 1 data
       read and no write per read hit, with or without a snoop of a clean
       unique holder. Measured by ``dir_energy``, seed 1, run by hand on the
       256-set build. ``make test`` runs it at full size, which was not run
       after the probe and slice fixes.
   * - Gated ways see zero enables; bank clock enables off 70 % at 20 % load
     - Met: 0 enables on the 8 gated data macros of each slice
       (``pwr_gated``), and bank clock enables off at least 0.826 of cycles
       at 0.187 to 0.210 requests per cycle per slice (``pwr_bank_idle``).
       Both were run by hand at seed 1 on the 256-set build and are part of
       ``make test``.
   * - Drain of 16,384 dirty lines within 48,000 cycles
     - Not measured: no test drains 16,384 dirty lines yet. By the budget
       arithmetic it is likely missed, because a drain pass cleans one line
       (section 4).
     - Not met in ``dir_energy`` (``make test``).
   * - Gated ways see zero enables (8 ways gated, random mix)
     - Met: 0 enables on 8 gated data macros per slice (``pwr_gated``, seeds
       1 and 2, run by hand on the 256-set build).
   * - Drain of 8 fully dirty ways within 48,000 cycles (16,384 lines), at
       most 48 writes in flight, hits to the other ways at half their
       unloaded rate or more
     - Not measured: WAYS_REDUCED is denied (``pwr_drain``, ``make test``,
       256-set form: 2,048 lines within 6,000 cycles). The unloaded hit rate
       of slice 0 on the remaining ways was 0.488 per cycle. The full-size
       form is not run.
   * - Tracker table under 40,000 cells
     - Missed: 138,602 cells (13,658 flops) in the hierarchical synthesis of
       the slice (``make synth``) and 135,558 alone (``make synth
       SYNTH_TOP=blr_tracker_table``). The hazard CAM and chains take 55,391.
       Storage is not the cause (Bolster-LLC Synthesis and Timing, section 5).
   * - 384 MHz on ASAP7
     - Missed before placement at the slow corner: WNS -706 ps, TNS
       -182,731 ps, 1,516 failing endpoints (``make synth``). Every failing
       path starts at the DAT-in skid buffer of the ingress and ends in the
       data buffer, the data array or the memory port. The route of a DAT
       flit is now decided before the skid buffer, which moved the slowest
       arrival at the ingress's ``dbuf_wr_valid_o`` from 878 to 638 ps in
       the ingress alone (``make synth SYNTH_TOP=blr_ingress``). The slice has
       not been synthesized again since, so its WNS after the change is not
       measured. The fast corner and the timing after placement are not
       measured, because ``make pnr`` does not exist yet.
   * - CI within ten minutes
     - Missed before this release: a full ``.ci/run`` took about 20 to 35
       minutes on 8 cores, most of it in building the four-slice testbench.
       Not yet measured on an idle machine since the builds moved to -O1 and
       the four-slice models were put first. Each four-slice model takes
       about 2.4 CPU minutes to verilate and 14.7 to compile at -O1, against
       an estimated 20 at -Os, so two of them need at least 4.3 minutes of
       eight cores. Verilator emits the slice's logic once per slice
       instance, and those four copies are 121 MB of the 175 MB of C++.

3 Features not built
====================

.. list-table:: Features not built
   :header-rows: 1
   :widths: 45 55

   * - Feature
     - State
   * - Patrol scrub and the scrub repair transaction of the second review
       (SR-5)
     - Not written. ``PASS_SCRUB`` passes return a replay with no effect,
       and ``CTRL.scrub_en`` and ``SCRUB_INTVL`` have no effect.
   * - Clock gates for the snoop engine and the memory port
     - Not built. The core clock gate (off in RETENTION and OFF), the data
       bank gates and the tag pipeline's stage gates are. Neither unit has a
       combinational busy output that covers every flop it would change, and
       the memory port's idle flag is one cycle late.
   * - Bandwidth monitors for no-allocate writes and back-invalidation data
     - ``PART_BW_WR`` counts dirty victims only.
   * - Coverage and formal targets, ``make pnr``
     - Not written.
   * - Mutant rows of units without passing tests of their own (snoop, data,
       partition, memory port, ingress, top)
     - Drawn in ``mutants/table.csv``; they join CI once the top-level tests
       of those units pass.

4 Weaknesses
============

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 45 55

   * - Weakness
     - Reason or consequence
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
   * - Static timing runs on the netlist before placement only.
     - Nets that cross a kept module boundary are not buffered, wires have no
       delay, and recovery and removal on the reset tree are not checked. The
       hazard CAM, the 96-way pick and the P4 decision pass at this stage,
       which says nothing yet about them after layout.
   * - ABC takes about 25 minutes of CPU on the hazard CAM and chains.
     - It is about half of the slice's synthesis time, and the tracker table alone
       took 38 CPU minutes.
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
   * - The cluster agents send WriteBack and Evict with an unset PartID.
     - A WriteBack that misses allocates, or is charged in ``PART_BW_WR``,
       in whatever partition the flit names, so the random tests move the
       monitors of arbitrary partitions. ``dir_part_bw`` therefore uses only
       WriteBacks that hit.
   * - A tag double-bit error can lose a dirty line and leave ``PART_OCC``
       inexact.
     - The way is treated as invalid. The error is logged as fatal.
   * - The partition and stash scoreboards see the tag, SF and data arrays
       through a shadow rebuilt from the wrappers' write ports.
     - A bit inverted by the RAM model's ``backdoor_flip`` is missed, so
       these checks cannot run together with backdoor error injection.
   * - The energy proxy counts one enable per logical data macro.
     - The RAM wrapper spreads a 576-bit row over several physical macros.
   * - A resend without a PCrdGrant, a flit sent without a credit, and a
       ``NODE_MAP`` write under traffic are not detected.
     - These are requester or software rule violations with undefined
       outcome.
   * - A maintenance pass cleans one line, where Bolster-LLC Slice Interface
       Specification section 10.2 has a drain pass evict as many draining
       dirty lines as WBB entries are free. This departs from the
       specification and is not resolved.
     - The partition unit takes one occupancy decrement per cycle, and the
       pass has one victim lane. Draining 16,384 dirty lines needs at least
       16,384 passes, about 0.34 per cycle over 48,000 cycles, against the
       architecture's budget of under 10% of the passes. The revisit FIFO
       interleaves sets, so the walk never waits for memory, but the drain
       target is not shown to hold.
   * - A full flush back-invalidates one SF entry per pass, not as many as
       BI entries are free.
     - The pipeline creates one BI per pass. The set is revisited until no
       SF entry is left.
   * - Operation 4 (full flush by ``MAINT_CMD``) ends with its walk.
     - ``MAINT_CMD.busy`` drops and ``IRQ_STATUS[3]`` is set while the last
       BIs it created may still be snooping. Only the flush for OFF waits
       for the tracker table to be idle, because under traffic it may never
       be.
   * - A maintenance operation ends when its last pass is done, not when
       its dirty lines have reached memory.
     - ``MAINT_CMD.busy`` drops and ``IRQ_STATUS[3]`` is set while the
       cleaned lines may still sit in the WBB or wait for their B response.
       The specification does not say whether the end waits for them, so
       ``maint_ops`` waits for each line's write before it compares memory.
   * - A set whose selected line stays reserved is revisited about every
       seven cycles.
     - Each revisit takes a maintenance slot of the pick until the
       transaction retires.
   * - The power-state table is judged only where the testbench can decide
       idleness.
     - A request counts as made while busy when a memory transfer stays
       pending through it, and as made while idle when the testbench saw no
       traffic for 200 cycles before it and none during it. Other requests
       in ``pwr_random`` are not judged. A WBB line that waits longer than
       200 quiet cycles would make an idle prediction wrong.
   * - ``pmu_active_o`` timing is checked with a testbench allowance.
     - The specification gives no latency, so the PMU agent allows 4 cycles
       for ``pmu_active_o`` to follow a waiting flit or a wake, and 1,000
       cycles for an answer to drop after the request.
   * - ``pwr_random``, ``pwr_gated`` and ``pwr_bank_idle`` run cluster
       traffic only.
     - WriteUniques meet the scoreboard failure of the random tests
       (``top_smoke``), which would hide the power checks. The I/O agent
       is idle in these tests.
   * - Gated data macros are recognized by their power-gate input.
     - ``pwr_gated`` takes a data macro as gated when its ``pgate_i``,
       sampled on the free-running testbench clock, stayed high through the
       mix, and requires 8 of them per slice. It does not
       check that they are the macros of groups 2 and 3, only that the
       slice's group gates read 1100.
   * - Data errors are injected into every row of the slice's data macros.
     - Each ECC case runs on a slice that holds only the lines under test,
       so the other rows are unused. Tag and SF flips reach the same row in
       every bank, so each case uses a set of a row not touched before.
   * - ``pwr_off_abort`` does not check that lines flushed before the stop
       stay invalid.
     - Only the denial, the power state and the data read back are checked.
   * - The DAT-in queue and the data buffer use more macro area than their
       data needs.
     - The 1R1W macros available are 64 bits wide and 32 to 128 rows deep.
   * - A ``MAINT_CMD`` write in RETENTION or OFF is lost.
     - The register block pulses the start to the maintenance engine, whose
       clock is stopped. No operation runs and no interrupt is raised.
   * - The accept of WAYS_REDUCED waits until every data bank has been empty
       in one cycle after the drain.
     - This keeps a queued read of a drained line from meeting a gated macro.
       Traffic that never lets a bank empty delays the answer without bound.
   * - An accepted request for the current state sets no power interrupt.
     - ``IRQ_STATUS[4]`` is set when the state changes, which is how the
       register block reads the specification.
   * - The tag and SF macros of all four banks sleep and wake together.
     - The wake comes from slice-wide activity, so one busy bank keeps all
       eight macros awake.
