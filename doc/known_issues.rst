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
       ``irq_o`` stays low. Not yet debugged.
   * - ``dir_apb``
     - The test expects PSLVERR at 0x0FC, which Bolster-LLC Slice Interface
       Specification maps to ``PART_MASK[31]``. The test or the specification
       must change.
   * - ``dir_pmu``
     - Power states other than ON are not built, so RETENTION is denied while
       the slice is idle.
   * - ``dir_energy``
     - A read hit was seen to enable more or fewer than one data macro. Not
       yet debugged.
   * - ``dir_reset``, ``top_smoke`` and the ``top_random*`` tests
     - The scoreboard reports a cluster store to a line while a WriteUnique to
       that line is pending. It is not yet known whether the slice or the
       scoreboard's ordering rule is at fault.
   * - ``top_hit_rate``, ``top_hit_rate_hash1``, ``top_miss_rate``,
       ``top_miss_rate_slots24``
     - The hit and miss targets are missed (section 2).

2 Targets not met or not measured
=================================

The targets are the requirements' figures. The throughput figures were
measured by ``make test`` at the 256-set configuration with four slices, a
fabric latency of 8 to 10 cycles, cluster caches scaled in proportion and seed
1. The testbench's mesh stop holds 8 slots per outbound channel and frees a
slot only when its flit is delivered. The ``_slots24`` tests differ only in a
24-slot mesh stop. The stage counters that name each limit are described in
the verification document, section 5.1.

.. list-table:: Targets
   :header-rows: 1
   :widths: 45 55

   * - Target
     - State
   * - At least 0.85 read hits per cycle per slice
     - Missed: 0.48 (``top_hit_rate``) and 0.43 with Evict notices
       (``top_hit_rate_evict``, a figure). The limit is the DAT out credit
       loop. 8 credits cover about 16.5 cycles, so the slice holds no DAT
       credit in 47% of cycles and the CompData header waits in 52%, while
       pick and pass run at 0.48 with 16 to 39 trackers free. Four of the 16.5
       cycles are the slice's own, because the egress takes the credit at the
       data-buffer read, three cycles before the flit leaves, and the credit
       counter adds one. With a 24-slot mesh stop the same RTL gives 0.89
       (``top_hit_rate_slots24``). There a CompData header waits in every
       cycle and is taken in 90% of them, the data buffer's read port being
       busy in the rest, and 86 of 96 trackers are in use. Bank balance (min/max reads per bank) 0.88 to
       0.97.
   * - At least 0.5 lines per cycle of streaming misses per slice
     - Missed: 0.25 (``top_miss_rate``) and 0.25 with Evict notices
       (``top_miss_rate_evict``, a figure). One slice stays in Retry for the
       whole window and the clusters' request windows fill with its requests,
       which starves the other three at 0.25 REQ flits per cycle. That slice
       sends 0.25 RetryAck and 0.25 PCrdGrant per cycle and holds no RSP out
       credit in 27% of cycles. With a 24-slot mesh stop the figure is 0.38
       (``top_miss_rate_slots24``). Three slices are then in Retry, with
       credits owed in every cycle, 34 credits held on average and the normal
       class closed in 62% of cycles while 38 trackers are free, so the
       resends, not the trackers, set the rate. The Retry path of the ingress
       is the stage to fix next. DAT out at 8 slots caps the stream near 0.48
       as well.
   * - A read hit enables exactly one data macro, a miss none before fill
     - Not met in ``dir_energy`` (``make test``).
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
   * - Bandwidth monitors for no-allocate writes and back-invalidation data
     - ``PART_BW_WR`` counts dirty victims only.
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
   * - A tag double-bit error can lose a dirty line and leave ``PART_OCC``
       inexact.
     - The way is treated as invalid. The error is logged as fatal.
   * - The energy proxy counts one enable per logical data macro.
     - The RAM wrapper spreads a 576-bit row over several physical macros.
   * - A resend without a PCrdGrant, a flit sent without a credit, and a
       ``NODE_MAP`` write under traffic are not detected.
     - These are requester or software rule violations with undefined
       outcome.
   * - The DAT-in queue and the data buffer use more macro area than their
       data needs.
     - The 1R1W macros available are 64 bits wide and 32 to 128 rows deep.
   * - The 16 miss streams start at multiples of 0x10_0000 and advance in
       step.
     - They reach the same sets together, so 13% to 39% of cycles carry a
       same-set replay in ``top_miss_rate_slots24``. Pick is not saturated, so
       the figure does not depend on it, but the stream is harsher than
       independent requesters.
   * - Which slices fall into Retry during the miss stream depends on the
       warm-up.
     - Once a slice owes credits it stays in Retry for the whole window, so
       the miss figure measures that state and not a steady state without
       Retry. Only seed 1 was run.
