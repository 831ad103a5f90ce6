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
     - Not measured: the probe of ``dir_energy`` (``make test``) is at fault
       (section 1).
   * - Gated ways see zero enables; bank clock enables off 70 % at 20 % load
     - Not measured: way gating is not built.
   * - Drain of 16,384 dirty lines within 48,000 cycles
     - Not measured: way drain is not built.
   * - Tracker table under 40,000 cells
     - Missed: a flat Yosys and ABC synthesis of the tracker table alone gave
       101,044 cells (12,559 flops). It was a one-off run; no make target
       measures it yet.
   * - 384 MHz on ASAP7
     - Not measured: ``make synth`` and ``make pnr`` do not exist yet.
   * - CI within ten minutes
     - Missed: a full ``.ci/run`` took about 20 to 35 minutes on 8 cores,
       most of it in building the four-slice testbench.

3 Features not built
====================

.. list-table:: Features not built
   :header-rows: 1
   :widths: 45 55

   * - Feature
     - State
   * - Power states WAYS_REDUCED, RETENTION and OFF, way gating with drain,
       retention clock gating, ``pmu_active_o``
     - The power controller answers the handshake and denies every target
       other than the current state.
   * - Maintenance operations by address, by set and way, by partition, and
       full flush
     - The engine runs only the initialization sweep; a command has no
       effect and busy reads 0.
   * - Patrol scrub and the scrub repair transaction of the second review
       (SR-5)
     - Not written.
   * - Tag and SF RAM light sleep and power gating
     - The inputs exist and are tied off at the top level.
   * - Per-stage clock gating
     - Only the data banks have clock gates.
   * - Coverage and formal targets, ``make synth``, ``make pnr``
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
   * - No static timing analysis has been run.
     - The deepest paths (hazard CAM, 96-way pick, P4 decision) are judged by
       eye only.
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
   * - A resend without a PCrdGrant, a flit sent without a credit, and a
       ``NODE_MAP`` write under traffic are not detected.
     - These are requester or software rule violations with undefined
       outcome.
   * - The DAT-in queue and the data buffer use more macro area than their
       data needs.
     - The 1R1W macros available are 64 bits wide and 32 to 128 rows deep.
