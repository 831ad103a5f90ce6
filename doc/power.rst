.. =============================================================================
   power.rst : power controller and array sleep datasheet
   =============================================================================

==============================================
Bolster-LLC Power Controller and Array Sleep
==============================================

1 Design
========

The power controller (``blr_power_ctrl``) answers the PMU handshake and moves
the slice between the four power states of Bolster-LLC Slice Interface
Specification, section 10. It drives the way-group drain and the full flush
of the maintenance engine, the gated and draining way masks of the tag
pipeline, the way-group power gates of the data array, the run input of the
link front, a pick block, and the enable of the core clock gate. A second
module (``blr_power_sleep``) puts the tag and SF macros into light sleep
after an idle time. Both use the active-low asynchronous reset ``rst_ni``.

The slice is split into two clock domains by one ``blr_clock_gate`` in the
top level. The always-on part runs on ``clk_i``: the power controller, the
registers, the reset synchronizer, the ingress and the egress. Every other
unit (maintenance engine, tracker table, tag pipeline, partition unit, snoop
engine, data array, data buffer, memory port) and the tag sleep module run on
the core clock, which stops in RETENTION and OFF. Behind the core clock gate,
each data bank has its own gate (Bolster-LLC Snoop Engine, Data Array and
Data Buffer, section 3.5), and the tag pipeline has one gate per stage for
the payload flops of P2 to P5. A stage's gate is enabled in the cycle in
which the stage before it holds a pass (``pick_i.valid`` for P2), so the
payload of an empty stage holds its last value. The stage valids stay on the
core clock, and every use of a payload is qualified by its valid. One more
gate loads the pipeline's hold of the last completed pass (Bolster-LLC Tag
Pipeline and Partitions, section 1.1) only in a cycle in which the pass in P2
is on that pass's set, and the hold is used only while the reset flop that
records this match is set. The snoop
engine and the memory port each have one gate for all of their flops, enabled
by their ``busy_o`` in any cycle with a valid input, a queued or outstanding
operation or a pulse still to fall (Bolster-LLC Snoop Engine, Data Array and
Data Buffer, section 2.4, and Bolster-LLC Memory Port and Maintenance Engine,
section 1.1).

The modules are listed below.

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``blr_power_pkg``
     - Sequencer states, quiesce and gate times, shortest sleep wait.
   * - ``blr_power_ctrl``
     - Handshake, transition decode, sequencer, way-group masks, clock and
       array controls.
   * - ``blr_power_sleep``
     - Idle counter and wake window of the tag and SF macros.

2 Operation
===========

2.1 Handshake
-------------

A request is decoded in the first cycle in which ``pmu_req_i`` is high, no
answer is held and ``init_done_i`` is high, so a request made during reset or
the initialization sweep waits for the sweep. A request for the current state
is accepted in the next cycle. Every answer is a flop and is held until
``pmu_req_i`` falls, and it falls one cycle later. ``pwr_state_o`` changes in
the cycle in which the accept rises. The register block raises
``IRQ_STATUS[4]`` when ``pwr_state_o`` changes, so an accepted request for the
current state sets no interrupt.

``pmu_active_o`` is a flop, high one cycle after a cycle in which the state is
RETENTION or OFF and the ingress reports a queued flit (``busy_o``). The
ingress cannot become busy in these states for any other reason, because the
state is entered only with the ingress idle and nothing leaves its queues
while it is stopped.

2.2 Idle
--------

The slice is idle when every condition below holds in the cycle of the
decode.

.. list-table:: Idle conditions
   :header-rows: 1
   :widths: 35 65

   * - Signal
     - Condition
   * - ``idle_o`` of the tracker table
     - No tracker or BI entry is live and no allocation is offered.
   * - ``idle_o`` of the memory port
     - No AXI transfer, no WBB line, no memory read and no WBB reservation.
   * - ``busy_o`` of the ingress
     - Low: no inbound flit queued, no Retry response and no owed credit.
   * - ``busy_o`` of the egress
     - Low: no outbound flit or data-buffer read pending.
   * - ``maint_busy_o`` and ``sw_busy_o`` of the maintenance engine
     - Low: no maintenance operation runs.

2.3 Transitions
---------------

The controller runs each transition as listed below. A transition that the
table of the specification does not list is denied at the decode.

.. list-table:: Transition sequences
   :header-rows: 1
   :widths: 20 80

   * - Transition
     - Sequence
   * - ON to WAYS_REDUCED
     - Denied if ``sw_busy_i`` is high. ``PWR_CFG[3:0]`` is sampled, and the
       sampled groups become draining groups at once, which removes their
       ways from victim choice. ``drain_req_o`` is held with the groups until
       ``drain_done_i``. The controller then waits until every data bank has
       been empty (``bank_clk_en_o`` low) in at least one cycle, so that no
       read of a drained line is still queued, and gates the groups and
       accepts in one cycle. A bank that is still busy after
       ``SETTLE_PATIENCE`` cycles has its pick blocked until it empties
       (section 2.6).
   * - WAYS_REDUCED to ON
     - The groups are ungated and the request is accepted in the next cycle.
   * - ON or WAYS_REDUCED to RETENTION
     - Denied unless idle. The link front stops and the pick is blocked. After
       16 cycles, and once every data bank is empty, the tag and SF macros are
       put to sleep. One cycle later the core clock stops and the request is
       accepted.
   * - RETENTION back
     - Only the state it came from is accepted. The core clock, the link
       front and the pick restart and sleep is released in the same cycle.
   * - ON or WAYS_REDUCED to OFF
     - Denied unless idle. ``flush_req_o`` is raised and waits for
       ``flush_done_i``. The controller then waits until the slice is idle and
       every bank is empty, which lets the write-backs of the flush finish,
       and runs the quiesce. ``flush_req_o`` stays high until the pick is
       blocked at the start of the quiesce, so that the patrol scrub leaves
       no pass on the pick port (Bolster-LLC Tag Pipeline and Partitions,
       section 9.4). All tag, SF and data macros are power gated for two core
       clock cycles before the core clock stops and the request is accepted.
       A REQ flit (``fabric_req_i``, the ``req_valid_i`` port) arriving
       during the flush or the wait after it drops ``flush_req_o`` and the
       request is denied. Lines already flushed stay invalid.
   * - OFF to ON
     - The power gates fall and the core clock restarts, ``init_req_o``
       pulses one cycle later, and the request is accepted once
       ``init_done_i`` has fallen and risen again. The link front restarts in
       the cycle of the accept.

The quiesce of RETENTION and OFF exists because a patrol-scrub pass needs no
tracker, so an idle slice can still hold a pass in the tag pipeline or a read
in a data bank. The 16 cycles cover the pass from the pick to its data-bank
read. If a tracker is live or the memory port is busy at the end of the
quiesce, as after a scrub repair started by such a pass, the link front and
the pick restart and the request is denied. In the two OFF gate cycles the
core clock still runs, so that the RAM simulation models see the gate rise and
scramble their rows.

2.4 Way masks
-------------

The top level widens the group vectors to way vectors, way ``w`` belonging to
group ``w / 4``. ``drain_ways`` holds the draining groups during the drain and
the wait after it, and ``gated_ways`` holds the gated groups in WAYS_REDUCED
and RETENTION entered from it. The tag pipeline excludes both from victim
choice. The data array's ``group_gate_i`` is the gated groups, or every group
while ``array_pgate_o`` is high.

2.5 Tag and SF light sleep
--------------------------

The tag and SF macros of all four banks sleep together. ``blr_power_sleep``
raises sleep after a run of idle cycles as long as ``PWR_CFG[15:8]``, or 8
cycles if that is shorter, and 0 keeps the macros awake. Activity is any of:
a queued inbound flit (ingress ``busy_o``), a live tracker or BI (not
``idle_o`` of the tracker table), an offered maintenance pick, and a pass in
P1. Activity ends sleep at the next edge. ``array_sleep_o`` of the controller
forces sleep in RETENTION.

A pick in cycle T reads the macros in T+1, which needs sleep low in T-1, T and
T+1. The pick is therefore blocked in every bank while sleep is high and in
the cycle after it falls. A tracker or BI picked in T was live or allocated in
T-1, so activity holds in T and sleep cannot rise in T+1. The 8-cycle floor
covers the P5 row write of a pass, which may be a maintenance pass with no
tracker behind it. A REQ flit that arrives in cycle T is at the head of the
ingress queue, and so counts as activity, in T+1. Its tracker is allocated in
T+1 at the earliest and picked two cycles later, in T+3, when the pick is
open again, so the wake costs a request nothing. These figures follow from
the documented latencies of the ingress and the tracker table and were not
measured.

The cost of the wake is listed below. It applies only after an idle period,
because the macros sleep only after at least 8 consecutive cycles without
activity and every live tracker or BI and every pass in P1 is activity. While
passes flow, or any transaction is live, the macros stay awake and the pick
is never blocked by them.

.. list-table:: Wake cost
   :header-rows: 1
   :widths: 50 50

   * - Event after sleep
     - Pick blocked
   * - Activity first seen in cycle T
     - Cycles T and T+1, first pick in T+2
   * - First request (REQ flit arriving in T)
     - None, its tracker is picked in T+3 at the earliest
   * - First maintenance pick (sweep, scrub, drain, flush)
     - Two cycles
   * - Return from RETENTION
     - One cycle after the accept

2.6 Wait for empty banks before WAYS_REDUCED
--------------------------------------------

Hits to the ways that remain can keep a data bank busy in every cycle, so
the wait after the drain is bounded by blocking the pick in the banks that
do not empty on their own. Let D be the cycle in which the controller sees
``drain_done_i`` high. The rules are listed below.

.. list-table:: Settle rules
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Rule
   * - Bank b empty
     - The first cycle from D+1 on in which ``banks_busy_i[b]`` is low
       (cycle E(b)).
   * - Pick block of bank b (``settle_block_o[b]``)
     - High in every cycle from D+1+``SETTLE_PATIENCE`` up to and including
       E(b), and low otherwise. ``SETTLE_PATIENCE`` is 32.
   * - Accept
     - ``pmu_accept_o`` and the gated groups rise in cycle
       max(D+1, E(0), ..., E(3)) + 2.

A blocked bank receives no new pass, so it empties once the commands already
in its queue, those of the passes in P1 to P5 and the writes of trackers that
are already live have left it. The accept therefore comes at most
``SETTLE_PATIENCE`` + 3 cycles after D plus that emptying time, whatever the
hit rate. Banks that empty on their own within ``SETTLE_PATIENCE`` cycles see
no block. The top level ORs ``settle_block_o`` into the per-bank pick block.

3 Ports
=======

The ports of ``blr_power_ctrl`` are listed below. All are synchronous to
``clk_i``.

.. list-table:: blr_power_ctrl ports
   :header-rows: 1
   :widths: 24 8 16 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Always-on clock, asynchronous reset, active low
   * - ``init_done_i``
     - in
     - 1
     - Initialization sweep complete
   * - ``pmu_req_i``, ``pmu_state_i``
     - in
     - 1, ``pwr_state_e``
     - PMU request and requested state
   * - ``pmu_accept_o``, ``pmu_deny_o``
     - out
     - 1
     - Answer, held until the request falls
   * - ``pmu_active_o``
     - out
     - 1
     - Flit waiting in RETENTION or OFF
   * - ``pwr_state_o``
     - out
     - ``pwr_state_e``
     - Current state, to ``STATUS.power_state``
   * - ``gate_groups_i``
     - in
     - ``WAY_GROUPS``
     - ``PWR_CFG[3:0]``
   * - ``trackers_idle_i``, ``mem_idle_i``
     - in
     - 1
     - Idle flags of the tracker table and memory port
   * - ``link_busy_i``, ``egress_busy_i``
     - in
     - 1
     - Busy flags of the ingress and egress
   * - ``maint_busy_i``, ``sw_busy_i``
     - in
     - 1
     - Maintenance operation running
   * - ``fabric_req_i``
     - in
     - 1
     - REQ flit arriving
   * - ``banks_busy_i``
     - in
     - ``BANKS``
     - Data bank clock enables
   * - ``drain_req_o``, ``drain_groups_o``
     - out
     - 1, ``WAY_GROUPS``
     - Drain request (level) and groups, stable while requested
   * - ``drain_done_i``
     - in
     - 1
     - Drain complete, held while requested
   * - ``flush_req_o``
     - out
     - 1
     - Full flush request (level), held until the pick is blocked, dropped
       earlier to abort
   * - ``flush_done_i``
     - in
     - 1
     - Flush complete, held while requested
   * - ``init_req_o``
     - out
     - 1
     - One-cycle pulse that starts the initialization sweep
   * - ``link_run_o``
     - out
     - 1
     - Run input of the ingress and egress (``core_on_i``)
   * - ``core_clk_en_o``
     - out
     - 1
     - Enable of the core clock gate
   * - ``pick_block_o``
     - out
     - 1
     - Blocks the pick in every bank
   * - ``settle_block_o``
     - out
     - ``BANKS``
     - Blocks the pick in a bank that stays busy after the drain (section
       2.6)
   * - ``draining_groups_o``, ``gated_groups_o``
     - out
     - ``WAY_GROUPS``
     - Groups excluded from allocation, groups power gated
   * - ``array_sleep_o``, ``array_pgate_o``
     - out
     - 1
     - Tag and SF sleep in RETENTION, gate of every macro in OFF

The ports of ``blr_power_sleep`` are ``clk_i``, ``rst_ni``, ``sleep_idle_i``
(``PWR_CFG[15:8]``), ``activity_i``, ``force_i``, ``sleep_o`` and
``block_o``.

4 Assertions
============

The controller, the sleep module, the top level and the units with clock
gates carry the assertions below. The RAM wrappers add their own checks of
access in sleep, in the wake window and while gated (Bolster-LLC Common Block Library, section 2.3).

.. list-table:: Assertions
   :header-rows: 1
   :widths: 32 68

   * - Name
     - Check
   * - ``AnswerExclusive``, ``AnswerHeld``, ``AnswerDrops``
     - One answer at a time, held while requested, dropped one cycle after
       the request
   * - ``ReqHeldUntilAnswer``, ``AnswerNeedsRequest``
     - The PMU holds its request until answered. An answer follows a request
   * - ``StateOnAccept``
     - The state changes only with a rising accept
   * - ``ClockOffOnlyResting``, ``LinkStopsWithClock``
     - The core clock is off only in RETENTION or OFF, and then the link front
       is stopped and the pick blocked
   * - ``ClockStopsIdle``
     - The core clock stops only with the trackers, memory port, egress and
       banks idle
   * - ``GatesOnlyReduced``, ``PgateOnlyOff``, ``SleepOnlyRetention``
     - Group gates, array gates and forced sleep only in their states
   * - ``DrainGroupsStable``, ``FlushFromActive``, ``InitPulse``
     - Maintenance interface rules
   * - ``SettleBlockOnlySettle``
     - A bank's pick is blocked for the drain only in the wait after it
   * - ``SleepNeedsQuiet``, ``WakeOnActivity``, ``BlockCoversWake``
     - Sleep rises only after a quiet cycle, falls on activity, and the pick
       is blocked in the cycle after it falls
   * - ``core_clock_off_idle``, ``core_clock_off_link_stopped``
     - Top level: no tracker, memory transfer, bank operation or pass in P1
       and no allocation while the core clock is off
   * - ``pass_cmd_not_gated``, ``write_cmd_not_gated``
     - Top level: no data-bank command names a gated way
   * - ``a_gated_way_empty``
     - Tag pipeline: a row written in P5 holds no valid line in a gated way
   * - ``a_gated_way_read_empty``
     - Tag pipeline: a row read for a pass in P4 without an uncorrectable
       error holds no valid line in a gated way
   * - ``a_stage_clock_p2`` to ``a_stage_clock_p5``
     - Tag pipeline: a stage that holds a pass had its gate open when the
       pass entered it
   * - ``GateOnForChannel``
     - Memory port: the gate is on while AR, AW or W is valid
   * - ``core_clock_off_units_quiet``
     - Top level: the snoop engine and the memory port are not busy while the
       core clock is off

The three rules of array and clock power are each checked by the concurrent
assertions listed below, in every simulation with assertions on.

.. list-table:: Power rules
   :header-rows: 1
   :widths: 30 40 30

   * - Rule
     - Assertions
     - Module
   * - A gated way holds no valid line
     - ``a_gated_way_empty`` (row written in P5), ``a_gated_way_read_empty``
       (row read for the pass in P4, unless the row has an uncorrectable
       error)
     - ``blr_tag_pipe`` (P5 row), ``blr_tag_pipe_decide_stage`` (P4 row)
   * - A gated way sees no enable
     - ``pass_cmd_not_gated``, ``write_cmd_not_gated``
     - ``blr_slice``
   * -
     - ``NoGatedGroupAccess``
     - ``blr_data_bank``
   * - No macro is accessed while asleep or gated
     - ``NoAccessInSleep``, ``NoAccessInWake``, ``NoAccessGated``
     - ``blr_ram_sp``, ``blr_ram_1r1w``
   * -
     - ``NoAccessAsleep``
     - ``blr_data_bank``
   * - No clock gate is off while its stage holds an operation
     - ``core_clock_off_idle``, ``core_clock_off_units_quiet``
     - ``blr_slice`` (core clock)
   * -
     - ``a_stage_clock_p2`` to ``a_stage_clock_p5``
     - ``blr_tag_pipe`` (stage gates)
   * -
     - ``ClockOnForAccess``
     - ``blr_data_bank`` (bank gate)
   * -
     - ``GateOnForChannel``
     - ``blr_mem_port``

5 Verification
==============

The unit test ``power_ctrl`` (``dv/unit/power``, seeds 1 to 3 in
``dv/tests.txt``, run by ``make test``) drives the controller with a PMU that
makes 600 random requests, a model of the slice status, and a model of the
maintenance engine that answers drains and flushes after random delays and
runs the sweep on ``init_req_o``. Each answer is compared with the
transition table evaluated by the testbench from the status it drove, and the
state, way groups, clock, link, sleep and gate outputs are checked after
every answer. The test fails unless every accepted transition of the table,
a denial for a busy slice, for a software operation, for a request during
the flush and for one after it, for a tracker taken during the quiesce, and
``pmu_active_o`` were seen. After the random
requests, eight WAYS_REDUCED requests are made with hot banks (all four in
every other request, a random set otherwise), which a model keeps busy while
their pick is open and lets empty 1 to 40 cycles after the block. The block
of every bank is compared in every cycle with section 2.6, the accept must
come in the cycle that section 2.6 gives and no later than 75 cycles after
D, and the block must have been needed in every one of the eight. The same test
runs the sleep module for 40,000 cycles against a model of the idle count,
with picks taken only while the pick is open and a check that no picked pass
reads or writes a macro that was asleep in the cycle of the access or the
two before.

The clock gates of the snoop engine and the memory port carry their
assertions in every four-slice test of ``make test``. The testbench's power
probe prints at the end of every four-slice test how many core clock cycles
each gate was off. The fractions below are the range over the four slices.
They were measured by ``make test`` on an earlier RTL than the current one,
when ``dv/tests.txt`` still ran ``top_smoke`` and ``dir_energy`` on the
full-size build, and have not been measured on the current RTL.

.. list-table:: Snoop engine and memory port clock gates off
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Snoop engine
     - Memory port
   * - ``top_smoke`` (full size, 5,350 core cycles)
     - 0.545 to 0.782
     - 0.158 to 0.499
   * - ``dir_energy`` (full size, 6,330 core cycles)
     - 0.966 to 1.000
     - 0.598 to 0.676
   * - ``pwr_bank_idle`` (20 % load)
     - 0.31 to 0.32
     - 0.41 to 0.49

An outstanding snoop keeps the snoop engine's gate on although none of its
flops changes until the answer arrives, and an outstanding AXI transfer does
the same for the memory port.

The tag pipeline's stage gates carry their assertions in the tag pipeline unit
tests. A deliberate test bug, applied only to a copy of the RTL, enables the
P5 gate from the wrong stage, and ``tagpipe_random_s1`` fails on it with
``a_result_id``. The drain, flush and sweep of the real maintenance engine are
not exercised by the power controller's unit test, and are exercised by the
four-slice tests below (``make test``, Bolster-LLC Slice Verification, section
3.3).

.. list-table:: Four-slice power tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Power behaviour exercised
   * - ``dir_pmu``
     - Denials of RETENTION and OFF with a read live, RETENTION and the return
       to ON while idle, ``STATUS.power_state`` and ``IRQ_STATUS[4]``.
   * - ``pwr_transitions``
     - Every transition of the table on an idle slice, including WAYS_REDUCED
       and OFF and their returns, every denied transition, a request for the
       current state, RETENTION and OFF denied with a memory read outstanding
       from ON and from WAYS_REDUCED, and ``irq_o``.
   * - ``pwr_retention``
     - RETENTION from ON and from WAYS_REDUCED with reads arriving, with
       ``pmu_active_o`` rising and the wake serving the reads.
   * - ``pwr_off_dirty``
     - OFF with dirty lines in every cluster and in the LLC, so the flush for
       OFF writes every line to memory and back-invalidates every holder.
   * - ``pwr_off_abort``
     - A read arriving during the flush for OFF, which stops the flush and
       denies the request.
   * - ``pwr_ways_reduced_hits``
     - WAYS_REDUCED with the drain of 256 dirty lines under hits to the ways
       that stay, so the settle block of section 2.6 bounds the accept.
   * - ``pwr_way_fill``, ``pwr_drain``, ``pwr_gated``
     - WAYS_REDUCED with a fill to a removed way, the drain target, and the
       gated-way target.
   * - ``pwr_maint_deny``, ``pwr_maint_held``, ``pwr_maint_off_flush``
     - Requests denied during a partition flush, and ``MAINT_CMD`` held
       through RETENTION and OFF.
   * - ``pwr_reset_drain``
     - A domain reset during the drain for WAYS_REDUCED.
   * - ``pwr_random``
     - A random walk of 16 PMU requests on every slice under cluster
       traffic, every answer checked against the table where the testbench
       can decide idleness, and every slice left in ON or WAYS_REDUCED.

The PMU agent checks ``pmu_active_o`` with allowances of 4 cycles to rise and
1,000 for an answer to drop, because the specification gives no latency.
