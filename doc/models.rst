.. =============================================================================
   models.rst : Murphi models of the protocol and the tag pipeline
   =============================================================================

===========================
Bolster-LLC Protocol Models
===========================

1 Models
========

Two Murphi models check the coherence protocol of the slice and its tag pipeline
ahead of the RTL. ``model/protocol.m`` follows the messages between the home node,
three MESI clusters and one I/O agent. ``model/pipeline.m`` follows the tag pipeline
cycle by cycle together with the tracker table, the BI table and the write-back
buffer (WBB). Both are checked by rumur under ``make model``, which runs
``model/run.sh`` outside CI.

Every rule that a design review replaced is kept in the models behind a constant
named ``OLD_...``. ``make model`` checks each model with the current rules, which
must pass, and once more with each old rule, which must fail with the property named
in section 5. The run fails when a model with the current rules reports an error or
leaves a cover point unhit, an old rule does not produce its counterexample, a
verifier runs past 300 s, or rumur's output cannot be read. ``model/run.sh`` takes
variant names as arguments to run only those. The verifiers are generated with ``--threads 1`` and
``--deadlock-detection stuck`` and compiled with ``cc -O2 -mcx16`` in
``build/model``, where each variant also leaves its log with the full trace.

2 Message-level model
=====================

2.1 Contents and sizes
----------------------

The model is compared with the slice in the table below.

.. list-table:: Message-level model sizes
   :header-rows: 1
   :widths: 24 40 36

   * - Item
     - Model
     - Slice
   * - Clusters
     - 3, MESI
     - 16
   * - I/O agents
     - 1
     - Any node that is not a cluster
   * - Lines
     - 2, in one SF set
     - All lines homed on the slice
   * - SF
     - 1 set of 1 way, so that the second line forces a BI
     - 2,048 sets of 16 ways
   * - Trackers
     - 3: 2 general, 1 kept for WriteBack, Evict and BI overflow
     - 96: 92 general, 4 kept
   * - BI table
     - 1 entry
     - 16 entries
   * - LLC and memory
     - One copy per line
     - 16 ways per set and memory behind the WBB
   * - Requests per run
     - 3 first sends, from 5 start states
     - Unbounded
   * - Requests outstanding
     - 1 per cluster, 1 for the I/O agent
     - 1 per cluster and line

The start states are the reset state and four warm states that stand in for the
requests which fill the caches: one line held in E by one cluster, in M by one
cluster, or in S by one or by two clusters, each with an SF entry that matches the
holders exactly. Silent drops from these states reach the over-approximate presence
states without spending a request. A resend after PCrdGrant does not count against
the three requests.

Clusters send ReadShared, ReadUnique, CleanUnique, WriteBack and Evict. The I/O agent
sends WriteUnique with a full or a partial line and StashWrite with a full line to any
of the three clusters. Stashing is always enabled.

2.2 Channels and messages
-------------------------

The messages of each channel and the way the model holds them are listed below.

.. list-table:: Channels in the message-level model
   :header-rows: 1
   :widths: 12 44 44

   * - Channel
     - Messages
     - Held as
   * - REQ in
     - The seven requests, each with AllowRetry
     - One slot per cluster and line, and one for the I/O agent, then the head of
       one of two REQ lanes
   * - SNP out
     - SnpShared, SnpUnique, SnpStash
     - One slot per home ID and cluster
   * - RSP out
     - Comp, CompDBIDResp and RetryAck to clusters. DBIDResp, Comp and RetryAck
       to the I/O agent. PCrdGrant with its class.
     - One slot per cluster and line, one for the I/O agent, and a count of
       PCrdGrants per node and class
   * - DAT out
     - CompData with grant S or E. Stash CompData with grant E.
     - CompData in the RSP-out slot of its cluster and line. Stash CompData in a
       slot of its own per cluster and line.
   * - RSP in
     - SnpResp (I, S, or I with Pull), CompAck
     - Sunk by the home in the step that sends it
   * - DAT in
     - SnpRespData (I or S), CBWriteData (data or cancelled), WriteData
     - Sunk by the home in the step that sends it

Every outbound slot is delivered by a rule of its own, so messages to different
destinations or on different channels arrive in any order. A request has at most one
response outstanding at a time (RetryAck, then CompDBIDResp, Comp or CompData), so
CompData can share the RSP-out slot without hiding an order. A PCrdGrant may arrive
before the RetryAck that it answers, in which case the cluster keeps the credit and
resends as soon as the RetryAck arrives.

Inbound responses and data have no slot. The home sinks each of them into the home
ID that it names (Bolster-LLC Slice Microarchitecture, section 5, rule 9), and that
transaction acts on it only in its own later steps, so holding them in flight adds
states without adding an order that the home can observe. Requests keep their slot,
because allocation, chaining and Retry depend on when a request arrives. As a result
a request that a cluster sends after a SnpResp or CompAck never overtakes it. This
choice more than halves the state count.

2.3 Home node
-------------

The home is modelled as follows.

1. A request leaves its REQ slot for the head of its lane when that head is free.
   Normal requests with AllowRetry set use the new lane, and eviction requests and
   resends the priority lane. The slots stand for the lane queues, whose order
   between clusters is free. A head is decided in the step in which it arrives and
   again in steps of its own. A request with AllowRetry set takes a free tracker of
   its class (any general tracker for the normal class, any tracker for the
   eviction class). Otherwise the step counts one failed cycle for the head, and a
   head that has already failed in ``RETRY_WAIT`` steps (1 in the model) gets
   RetryAck, and the home counts one owed credit for the node and class. While a
   pass waits for a BI tracker, every such head gets RetryAck. A resend takes the
   tracker held for its node and class.
2. Each line has a chain, an ordered list of home IDs. Its head is the line's active
   transaction. In the step in which a transaction becomes the head, a WriteBack
   gets CompDBIDResp and a BI sends SnpUnique to every cluster in its vector.
   WriteUnique and StashWrite get DBIDResp at allocation, even when chained.
3. The tag-pipeline pass is one atomic step, taken when the head is ready
   (WriteBack, WriteUnique and StashWrite once their data is in). It reads and
   writes the SF entry, sends the snoops and fixes the grant, following Bolster-LLC
   Slice Interface Specification, section 5.4. A request that must add a holder to
   a full SF set evicts the other line's entry and creates a BI for it, taking the
   BI table entry, else a tracker held for this pass, else any free tracker. If none
   is free the pass replays and waits.
4. The BI keeps the victim's presence vector and joins the victim's chain behind the
   head if the head's pass is done, and at the head otherwise.
5. Dirty data in a snoop response is written to the line's LLC copy when it arrives.
   A read sends CompData (or Comp for a CleanUnique whose requester is present) only
   after every snoop response has arrived.
6. A WriteUnique or StashWrite merges its data into the LLC copy after every snoop
   response and sends Comp to the I/O agent. A StashWrite then sends SnpStash. A
   SnpResp with Pull gets CompData with grant E from the LLC copy, and the
   StashWrite retires on the CompAck. A decline is a SnpResp with Pull clear. With
   the current rule a second pass then removes the target from the SF entry, and
   the entry itself when no holder is left, before the StashWrite retires.
7. A tracker that frees is decided in one step in which no other rule fires. It is
   held for a pass that waits for a BI tracker if there is one, otherwise for any
   node owed a credit of a class it serves (this covers the round robin of the RTL),
   otherwise it becomes free. No credit is granted while a pass waits.

2.4 Clusters and the I/O agent
------------------------------

The clusters follow the requester rules of Bolster-LLC Slice Interface
Specification, section 6, with the choices below.

1. A cluster has at most one request outstanding for all its lines, and none for a
   line whose stash data it is waiting for. A request that got RetryAck stays
   outstanding until its resend completes.
2. ReadShared and ReadUnique are sent from I, CleanUnique from S, WriteBack from M,
   and Evict from S or E after the line is dropped. A line in S or E with nothing
   outstanding may be dropped silently.
3. A store moves E to M. Further stores in M change no copy in the data abstraction
   of section 2.5 and are not modelled.
4. A cluster with a WriteBack outstanding keeps the data until CompDBIDResp. A snoop
   in that window takes the data with SnpRespData (I), and the CBWriteData is sent
   cancelled.
5. A stash target pulls only when it has no request outstanding for the line. A
   target that holds the line when SnpStash arrives is an assertion failure, since
   the StashWrite's SnpUnique always invalidates it first.
6. Every message that the receiving state does not expect is an assertion failure,
   at the clusters, at the I/O agent and at the home.

2.5 Data abstraction
--------------------

Each copy of a line carries one bit that is set while the copy equals the line's
golden value, the value after the last store or write in the line's coherence order.
Copies are the cluster caches, the LLC copy, CompData and stash CompData in flight,
and CBWriteData held by a tracker. A store clears the bit of every other copy. A
WriteUnique or StashWrite clears it when its data is merged, and then sets the LLC
copy's bit for a full write, or keeps the merged-with copy's bit for a partial
write. This is a two-value data domain in which every stale copy differs from the
golden value, so no lost write is hidden by a repeated value.

2.6 Properties
--------------

The model checks the properties below.

.. list-table:: Message-level model properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - ``single writer``
     - At most one cluster holds a line in E or M, and none holds it in S while
       one does.
   * - ``data value``
     - Every cluster copy in S, E or M, every CompData and every stash CompData in
       flight equals the golden value.
   * - ``memory value``
     - When no cluster holds the line in M and no home ID serves it, the LLC copy
       equals the golden value.
   * - ``presence covers holders``
     - Every cluster holding a line is present in the SF entry, in the vector of a
       BI for the line, or has a snoop outstanding from the line's active
       transaction.
   * - ``one active transaction per line``
     - Only the head of a chain has done its pass and not retired.
   * - Deadlock
     - Every state that is not quiescent has an enabled rule (rumur, stuck mode).
       A quiescent state has no request, pull or live home ID left.
   * - ``every request completes``
     - From every state a quiescent state can be reached (rumur liveness). The
       constant ``PROGRESS`` switches it on.
   * - ``resend waits behind a new request``
     - No resend is left in its REQ slot while the head of the lane it goes to
       holds a new normal request.
   * - Assertions
     - Unexpected messages, busy channel slots, a BI overtaking a pass in replay,
       an SF entry overwritten without a BI, the stash target assertion, and a
       RetryAck to a head that has failed in fewer than ``RETRY_WAIT`` steps of
       its own while no pass waits for a BI tracker.

3 Pipeline model
================

3.1 Contents and sizes
----------------------

The model is compared with the slice in the table below.

.. list-table:: Pipeline model sizes
   :header-rows: 1
   :widths: 24 40 36

   * - Item
     - Model
     - Slice
   * - Sets
     - 2, sharing one tag and SF bank
     - 2,048 in 4 banks
   * - LLC ways
     - 1 per set
     - 16
   * - SF ways
     - 1 per set
     - 16
   * - Lines
     - 3: two in set 0, one in set 1
     - All lines homed on the slice
   * - Trackers
     - 2, each taking any request or a BI overflow
     - 96
   * - BI table
     - 1 entry
     - 16 entries
   * - WBB
     - 2 entries
     - 16 entries
   * - Requests per run
     - 5, from reset
     - Unbounded

Requests are ReadShared, ReadUnique and WriteBack, for any line at any time while a
tracker is free. Clusters are reduced to the SF entry, which holds the line and its
unique bit. A snoop of a unique holder may return dirty or clean data, and a snoop
of a shared holder returns clean data.

3.2 Cycle
---------

One ``clock`` rule advances every stage by one cycle. Responses, memory data and the
WBB's memory writes are separate rules that can fire between any two cycles. The
stages are modelled as follows.

.. list-table:: Stages in the pipeline model
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Model
   * - P0
     - Picks any ready head. The RTL's round robin, which also skips the set
       picked in the cycle before, is one of the orders, and the other orders
       reach the kill in P1. No pick while P4 holds a pass, because both sets
       share the bank that P4 writes in the next cycle.
   * - P1
     - Same-set check against P2. A match kills the pass, and its tracker can be
       picked again. Otherwise the pass reads its row, the busy-way mask and the
       WBB match. A tag-bank read and a P5 write in one cycle are an assertion
       failure.
   * - P2
     - Nothing beyond moving on.
   * - P3
     - Forwarding from a completed pass on the same set that is in P5 in this
       cycle or was in the cycle before. The pass takes that pass's written row
       in place of the row it read, adds the ways that pass and its BI reserved
       to its mask, and is marked for replay when its line is one that pass
       removed from the LLC row or freed from the SF with a BI.
   * - P4
     - A pass marked in P3 replays and its tracker is ready at once. Otherwise
       decision, and reservation of the LLC way, the WBB entries and the BI
       entry. A short BI entry or WBB entry, or a hit way that must be reserved
       and is busy, replays the pass with no side effect, and the tracker sleeps
       until a home ID or WBB entry frees.
   * - P5
     - Full-row write of tag and SF. The row, the reserved ways and the removed
       lines are kept for one more cycle for P3. Snoops leave from here, so a BI
       created by the pass can snoop only from the next step.

3.3 Modelling decisions
-----------------------

The pipeline model makes the following choices.

1. P4 decides on the row that the pass read in P1 or took in P3, never on the
   array itself. An assertion checks that this row equals the array row at the
   decision, which is the row that a sequential execution in P5 order would
   decide on.
2. The decision's reservations are made in P4, one cycle before the RTL makes
   them. The busy-way mask and the WBB match read in P1 therefore leave out the
   way, WBB entries and BI of a pass that has not reached P5, as the busy-way CAM
   and the memory-port match of the RTL do. The BI joins its chain in P4, which no
   pick can observe, because no pick is made while P4 holds a pass.
3. The victim is any candidate way. This covers SRRIP and any other order.
4. The SF victim's LLC way is removed from the candidates whenever the victim is
   resident. The BI reserves that way and its dirty bit is set only when the
   victim is unique, because only then can dirty data come back. A unique victim
   that is not resident gets a WBB entry instead.
5. A read whose snooped holder is unique reserves its hit or allocated way and sets
   its dirty bit. With no way it reserves a WBB entry. A WriteBack that cannot
   allocate reserves a WBB entry. A dirty LLC victim reserves a WBB entry.
6. A WBB reservation takes the existing entry of the line when there is one
   (overwrite in place), as the memory port does, otherwise a free entry. Sending an
   entry's data to memory and its write response are separate steps. New data may
   enter an entry whose older write is in flight, and it leaves only after the
   write response.
7. Everything a transaction waits for after its pass (snoop responses, memory data,
   the victim read into the WBB, the data write) is one step, taken with clean or
   with dirty snoop data. A miss whose WBB match was set takes its fill from the
   WBB entry, and any other miss reads memory. A memory read of a line waits while
   a write of that line is in flight. A BI takes the same step once it is the
   head of its chain.
8. There is no Retry. A request arrives only when a tracker is free.

3.4 Properties
--------------

The model checks the properties below.

.. list-table:: Pipeline model properties
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Check
   * - ``no two passes on one set in adjacent stages``
     - No two passes on one set in P2 to P5 one stage apart. A pass in P1 may
       meet one in P2 on its set and is killed in that cycle.
   * - ``pass decided on a stale row`` (assertion)
     - The row that a pass decides on in P4, read in P1 or forwarded in P3,
       equals the array row at the decision, so each pass's tag and SF write
       equals what a sequential execution in P5 order would write.
   * - ``pass overtakes a BI of its line`` (assertion)
     - No pass of line Y reaches P4 while a BI for Y is live, so every later SF
       lookup of Y sees the BI's effect.
   * - ``no way double-booked``
     - No two live reservations of one way for different lines, which includes a
       fill and a BI write into one way.
   * - ``no WBB entry double-booked``
     - Every live WBB reservation points at an entry allocated to its line.
   * - ``reserved way holds its line``
     - After the pass, a reserved way holds the reserving line's tag.
   * - ``one WBB entry per line``
     - No two valid WBB entries for one line.
   * - ``one active transaction per line``
     - Only the head of a chain has decided in P4 or done its pass. A pass in P2
       or P3 behind a BI placed ahead of it replays in P4.
   * - ``memory read of a line with newer data in the LLC or WBB`` (assertion)
     - No memory read is made for a line that is dirty in the array row, or that
       has a WBB entry holding data or reserved for data still to come.
   * - Data-landing assertions
     - Data written into a way of another line, dirty data into a way whose dirty
       bit is clear, and WBB data into an entry of another line.
   * - Deadlock and ``every transaction retires``
     - As in the message-level model, both checked in every run.
   * - Cover points
     - Forwarding from two and from three cycles ahead, a reserved way added to
       the mask, and a line removed from the LLC and from the SF ahead. rumur
       reports a cover point that is never hit as an error, and ``model/run.sh``
       fails the run on it.

4 Results
=========

``make model`` runs every verifier below and passes when the current models
pass and every old variant fails on its own property. The table gives the
state and rule counts and the time of each verifier as it prints them in
``make model``.

.. list-table:: Model runs
   :header-rows: 1
   :widths: 28 26 18 10 12 6

   * - Variant
     - Rule checked
     - Result
     - States
     - Rules fired
     - Time (s)
   * - ``protocol``
     - Current rules, 3 requests
     - Pass
     - 1,020,867
     - 4,092,497
     - 107
   * - ``protocol_progress``
     - Current rules, 2 requests, liveness on
     - Pass
     - 23,853
     - 85,784
     - 5
   * - ``protocol_old_stash_decline``
     - SR-1 old rule
     - ``data value``
     - 298,389
     - 882,724
     - 23
   * - ``protocol_old_stash_presence``
     - SR-2 old rule
     - Assertion, CleanUnique without data
     - 350,248
     - 1,058,101
     - 27
   * - ``protocol_old_wb_early``
     - DR-1 old rule
     - ``data value``
     - 72,047
     - 203,949
     - 5
   * - ``protocol_old_bi_trackers``
     - DR-12 old rule (no BI table, 2 trackers)
     - Deadlock
     - 780,574
     - 2,469,932
     - 47
   * - ``protocol_old_one_lane``
     - One REQ lane (2 trackers)
     - ``resend waits behind a new request``
     - 566,123
     - 1,724,702
     - 35
   * - ``protocol_old_shared_wait``
     - Retry wait shared by successive heads (2 trackers)
     - Assertion, ``RetryAck before the head's own wait ran out``
     - 64,025
     - 176,307
     - 3
   * - ``protocol_old_answer_behind``
     - Head answered for an eviction request or resend queued behind it (2
       trackers)
     - Assertion, ``RetryAck before the head's own wait ran out``
     - 12,794
     - 34,858
     - Under 1
   * - ``pipeline``
     - Current rules, 5 requests, liveness on, every cover point hit
     - Pass
     - 1,198,146
     - 3,105,404
     - 84
   * - ``pipeline_old_wbb_release``
     - SR-3 old rule
     - ``no WBB entry double-booked``
     - 110,058
     - 181,683
     - 2
   * - ``pipeline_old_sf_victim_way``
     - DR-6 old rule
     - ``no way double-booked``
     - 12,806
     - 18,743
     - Under 1
   * - ``pipeline_old_bi_dirty_bit``
     - DR-15 old rule
     - Assertion, dirty data into a clean way
     - 9,169
     - 12,567
     - Under 1
   * - ``pipeline_old_no_row_forward``
     - SS-2, no row forwarded in P3
     - Assertion, ``pass decided on a stale row``
     - 1,639
     - 1,931
     - Under 1
   * - ``pipeline_old_no_way_forward``
     - SS-2, reserved ways not forwarded
     - ``no way double-booked``
     - 1,643
     - 1,936
     - Under 1
   * - ``pipeline_old_no_removed_replay``
     - SS-2, no replay of removed lines
     - Assertion, ``pass overtakes a BI of its line``
     - 29,412
     - 44,386
     - 1
   * - ``pipeline_old_no_victim_replay``
     - SS-2, no replay of a line removed from the LLC row
     - Assertion, ``memory read of a line with newer data in the LLC or WBB``
     - 44,519
     - 69,720
     - 1

The times are those of one core of the shared build machine and vary with its
load.

5 Counterexamples
=================

Each trace below is the shortest one that rumur found for the old rule. X and Y are
the two lines, A, B and C clusters. Each ends with the fixed rule and with what the
fixed design does instead.

5.1 SR-1, stash target with a read outstanding
----------------------------------------------

From reset, A sends ReadShared X and the I/O agent sends StashWrite X with target A.
The home accepts the StashWrite first and chains A's ReadShared behind it. The
StashWrite's pass finds no holder, records A as present and unique, merges the data,
sends Comp and then SnpStash to A. Under the old rule A has no WriteBack or Evict
outstanding, so it pulls, installs the stash CompData in E and sends CompAck, and
the StashWrite retires. A then stores (E to M). The ReadShared's pass finds A as the
only holder, grants E without a snoop and sends the LLC copy, which is older than A's
store (``data value`` fails). On arrival it overwrites A's line and the store is lost.
ReadUnique gives the same trace.

Fix: a stash target declines while it has any request outstanding for the line. A
then declines, the ReadShared is served after the StashWrite retires and returns the
stashed data.

5.2 SR-2, presence left by a declined stash
-------------------------------------------

A holds X in S. A sends CleanUnique X and the I/O agent sends StashWrite X with
target A. The home accepts the StashWrite first and chains the CleanUnique. The
StashWrite's pass sends SnpUnique to A and records A as present and unique. A drops
its copy, keeps its CleanUnique outstanding and answers SnpResp I. After the merge
and the Comp, A declines the SnpStash because its CleanUnique is outstanding. Under
the old rule the StashWrite retires with A still recorded. The CleanUnique's pass
finds A present and sends Comp without data, and A completes an upgrade of a line it
no longer holds (assertion ``CleanUnique completed without data``). The cluster
would go on to write a line whose data it never had.

Fix: after a decline a second pass removes the target from the SF entry before the
StashWrite retires. The CleanUnique then finds A absent and is served as ReadUnique,
so A receives CompData with the stashed data.

5.3 DR-1, WriteBack answered while chained
------------------------------------------

A holds X in M. B sends ReadShared X and A sends WriteBack X. The home accepts the
ReadShared first and chains the WriteBack. Under the old rule A gets CompDBIDResp at
once, sends CBWriteData with the line and drops it. The ReadShared's pass sees A as
the unique holder and sends SnpShared. A no longer has the line and answers
SnpResp I, so B's CompData carries the stale LLC copy (``data value`` fails). The
WriteBack would later write its older data over the line.

Fix: a WriteBack gets CompDBIDResp only when it becomes the head of its chain. The
SnpShared then finds A with its WriteBack outstanding and the data still held, A
answers SnpRespData (I), and its later CBWriteData is cancelled.

5.4 DR-12, passes waiting for a BI tracker
------------------------------------------

This variant has no BI table and two trackers, one general and one kept, which is
the plan before DR-12. A holds X in E. B sends ReadShared Y, C sends ReadShared X and
A drops X and sends Evict X. B's ReadShared takes the general tracker. Its pass
evicts X from the SF, and the BI for X takes the kept tracker and snoops A. B
receives Y in E, acknowledges and stores (M), and A answers the BI with SnpResp I.
Both trackers free. C's ReadShared X now takes the general tracker and A's Evict X
the kept one, chained behind it. The ReadShared's pass must evict Y and needs a BI,
but no tracker is free, so it waits. The Evict waits behind it and no tracker ever
frees (deadlock).

Neither the freed-tracker priority nor the stop on grants and admissions while a
pass waits can help here, because both trackers were taken before the pass began to
wait. A BI table entry depends only on snoop responses and on the transaction ahead
of it, so it always frees and the waiting pass gets it. With one BI table entry and
the same two trackers the model passes (1,102,160 states in 133 s, run outside
``make model``).

5.5 SR-3, WBB entry freed while reserved
----------------------------------------

From reset, ReadShared X (set 0) misses, allocates way 0 for its fill and records X
as unique in the SF. Way 0 stays reserved until the fill lands. WriteBack Y (set 0)
misses and cannot allocate, so it writes its data to WBB entry 0, allocated to Y. A
second WriteBack Y also cannot allocate, and its pass reserves Y's entry 0 for its
data (overwrite in place). Entry 0's older data is sent to memory and its write
response arrives. Under the old rule the entry, now empty, is freed while the second
WriteBack still holds it reserved (``no WBB entry double-booked``), so its data
would land in a free entry or in one given to another line. The BI case of the
review (a BI for a non-resident Y merging into Y's entry) is the same reservation.

Fix: a WBB entry reserved for data still to come stays allocated to its line until
that data or a clean snoop response arrives.

5.6 DR-6, SF victim's way chosen as LLC victim
----------------------------------------------

From reset, ReadShared X (set 0) allocates way 0 and records X as unique, and its
fill lands. ReadShared Y (set 0) misses in the LLC and the SF. Its SF victim is X,
unique and resident in way 0, so the BI for X reserves way 0 for X's dirty data.
Under the old rule way 0 is also a victim candidate, and Y's fill reserves it
(``no way double-booked``). One of the two writes would be lost.

Fix: the LLC way of the pass's SF victim is removed from the victim candidates. Y is
then served without allocation in this one-way model.

5.7 DR-15, BI data in a clean way
---------------------------------

From reset, ReadShared X (set 0) allocates way 0 and records X as unique. ReadShared
Y (set 0) evicts X from the SF. X is unique and resident, so the BI reserves way 0,
and under the old rule the pass leaves the way's dirty bit clear. Y is served
without allocation. X's fill lands, X's transaction retires, and the BI, now the
head, receives dirty data, which is written into way 0 with its dirty bit clear
(assertion). A later eviction of X would drop it.

Fix: a pass that reserves a way for possibly dirty snoop data sets that way's dirty
bit in the row it writes.

5.8 Same-set pass without the forwarded row
-------------------------------------------

From reset, ReadShared X (set 0) is picked in cycle 0 and ReadShared Y (set 0) in
cycle 2. Y reads the row in cycle 3, while X writes only in cycle 5, so Y's row is
empty. Under the old rule Y decides in cycle 6 on that row and would write a row
without X's way and SF entry (``pass decided on a stale row``).

Fix: the pass takes, on entering P3, the row written by the completed pass two or
three cycles ahead on its set. Y then decides on X's row.

5.9 Same-set pass without the reserved ways
-------------------------------------------

From reset, ReadShared X (set 0) is picked in cycle 0 and WriteBack Y (set 0) in
cycle 2. X misses and allocates way 0, which stays reserved for its fill. Y takes
X's row in P3, but its busy-way mask was read in cycle 3, before X's reservation
reached the busy-way CAM in cycle 5. Under the old rule Y takes way 0 as its victim
and reserves it for its own data (``no way double-booked``), so X's fill and Y's
data would land in one way.

Fix: P3 also adds the ways reserved by the pass ahead and by its BI to the mask. Y
then has no candidate in this one-way model and writes its data to a WBB entry.

5.10 Request for the SF victim of the pass ahead
------------------------------------------------

ReadShared X (set 0) completes and leaves X unique in the SF. ReadShared Y (set 0)
is picked in cycle 0 and a new ReadShared X in cycle 3. Y misses in the SF, whose
one way holds X, so it creates a BI for X, which goes to the head of X's chain
because the new ReadShared's pass is not done. The ReadShared X takes Y's rows in
P3, with X's SF entry freed. Under the old rule it goes on to its decision in cycle
7 while the BI for X is live (``pass overtakes a BI of its line``). It would then
act on the line beside the BI, which has yet to snoop X's holder.

Fix: a request whose line the pass ahead freed from the SF with a BI replays. It
is picked again once it is the head of its chain, after the BI has retired.

5.11 Request for the dirty LLC victim of the pass ahead
-------------------------------------------------------

WriteBack X (set 0) allocates way 0 and leaves it dirty. ReadShared Y (set 0) is
picked in cycle 0 and ReadShared X in cycle 2. Y misses, its victim is X's dirty
way 0, so it reserves a WBB entry for X's data, which its victim read will bring,
and takes way 0 for its fill. The ReadShared X reads the memory-port match in cycle
3, before Y's WBB reservation in cycle 5, and finds no entry. It takes Y's row in P3,
where X is gone, and misses. Under the old rule it reads memory while X's dirty data
is still on its way to the WBB (``memory read of a line with newer data in the LLC
or WBB``), so it would return the stale memory copy.

Fix: a request whose line the pass ahead removed from the LLC row replays. Picked
again, it finds X's WBB entry in P1 and takes its fill from there. The variant
``pipeline_old_no_victim_replay`` drops only this replay and keeps that of section
5.10. ``pipeline_old_no_removed_replay`` drops both and stops first at the trace of
section 5.10.

5.12 One REQ lane
-----------------

This variant, with one general and one kept tracker, puts every request in one lane,
as before the lanes were split. A holds X in E. B and C send ReadShared Y, and A drops
X and sends Evict X. A's Evict reaches the head first and takes the general tracker.
B's ReadShared fails, waits and gets RetryAck. C's ReadShared reaches the head, fails
and waits. The Evict passes and retires, its tracker is held for B and B resends.
Under the old rule the resend queues behind C's waiting ReadShared (``resend waits
behind a new request``), and the held tracker idles until C's wait runs out.

Fix: eviction requests and resends use the priority lane, which is decided past a
waiting head of the new lane. B's resend takes its held tracker at once.

5.13 Retry wait shared by successive heads
------------------------------------------

With one general tracker, B sends ReadShared Y, and A and C send ReadShared X. B's
request takes the tracker. A's fails, waits its ``RETRY_WAIT`` steps and gets
RetryAck. C's request then reaches the head and fails. Under the old rule the wait
count was cleared only by an allocation, so C is answered in its first step
(assertion ``RetryAck before the head's own wait ran out``). In the slice this
answers every later head at once after one long wait, and the stream stays in Retry.

Fix: each head's wait count starts at zero when it reaches the head.

5.14 Head answered for what is queued behind it
-----------------------------------------------

With one general tracker, A holds X in E. B and C send ReadShared Y, and A drops X
and sends Evict X. C's ReadShared takes the tracker. B's reaches the head of the new
lane and fails. Under the old rule a failing head was answered at once while an
eviction request or a resend was queued, so B gets RetryAck in its first step
(assertion ``RetryAck before the head's own wait ran out``).

Fix: only the head's own wait and a pass waiting for a BI tracker lead to RetryAck.
The Evict is served by the priority lane instead.

5.15 Directed tests
-------------------

Each counterexample gives a case for a directed test of the slice. The cases
are listed below with the tests that Bolster-LLC Design Review names for each
finding. Whether each named test builds exactly the model's trace is not
checked in this table.

.. list-table:: Counterexamples and their directed tests
   :header-rows: 1
   :widths: 14 26 36 24

   * - Finding
     - Variant
     - Case to build and check
     - Tests of the finding
   * - SR-1
     - ``protocol_old_stash_decline``
     - Hold A's ReadShared X (and in a second run ReadUnique X) in the REQ path
       until a StashWrite X to A is allocated. A's agent must decline the
       SnpStash. Check that A's read returns the stashed data, then store from A
       and read the line from B.
     - ``dir_stash``, ``dir_stash_decline_outstanding_read``
   * - SR-2
     - ``protocol_old_stash_presence``
     - A holds X in S. Send A's CleanUnique X after a StashWrite X to A. Check
       that A declines, that the CleanUnique is answered with CompData (E)
       holding the stashed data, and that a later ReadShared from B snoops A.
     - ``tracker_stash``
   * - DR-1
     - ``protocol_old_wb_early``
     - A holds X in M. B sends ReadShared X, then A sends WriteBack X. Delay the
       SnpShared to A. Check that CompDBIDResp reaches A only after B's CompAck,
       that B receives A's data, and that A's CBWriteData is cancelled.
     - ``tracker_dr1``, ``dir_dr1``
   * - DR-12
     - ``protocol_old_bi_trackers``
     - Fill the BI table by holding the snoop responses of 16 BIs, then send
       misses whose SF sets are full while evictions for their lines follow
       them into the kept trackers. Check RetryAck for new requests and no
       PCrdGrant while a pass waits, then release the responses and check that
       every request completes.
     - ``tracker_exhaust``, ``dir_retry``, ``top_miss_rate``
   * - SR-3
     - ``pipeline_old_wbb_release``
     - With ``CTRL.alloc_en`` clear, send two WriteBacks of Y and let the first
       one's AXI write complete after the second one's pass. In a second run make
       Y unique in a cluster and held in the WBB, evict it from the SF, and hold
       the snoop response until another line has taken a WBB entry. Check memory
       and the WBB.
     - ``dir_sr3``
   * - DR-6
     - ``pipeline_old_sf_victim_way``
     - Make Y the SRRIP victim of both the LLC set and the SF set, held in M by a
       cluster, then miss on X in the same set. Check that X's fill goes to
       another way and that both lines read back correctly.
     - ``tagpipe_dr6``, ``dir_dr6``
   * - DR-15
     - ``pipeline_old_bi_dirty_bit``
     - Y is resident and clean in the LLC and held in M by a cluster. A miss in
       the same set evicts Y from the SF. Then evict Y from the LLC and read it
       from memory. Check that the cluster's data is read.
     - ``tagpipe_dr15``, ``dir_dr15``
   * - SS-2
     - ``pipeline_old_no_row_forward``, ``pipeline_old_no_way_forward``
     - Two misses on one set picked two and three cycles apart. Check that the
       second decides on the first one's row and allocates outside its way.
     - ``tagpipe_fwd_alloc``
   * - SS-2
     - ``pipeline_old_no_removed_replay``
     - A miss whose SF victim is Y, with a request for Y picked two and three
       cycles behind it. Check that the request replays and runs after the BI.
     - ``tagpipe_fwd_bi``
   * - SS-2
     - ``pipeline_old_no_victim_replay``
     - A miss whose LLC victim is the dirty line Y, with a read of Y picked two
       and three cycles behind it. Check that the read replays and takes its fill
       from Y's WBB entry, not from memory.
     - ``tagpipe_fwd_alloc``

6 Points for the specification
==============================

The models show the following, which the specification should state.

1. SR-2 is a data-loss case, not only a performance one. With the old rule a
   CleanUnique of the declined target is answered with Comp and no data (section
   5.2).
2. Progress of a pass that waits for a BI resource rests on the BI table having at
   least one entry. The kept trackers do not keep evictions moving when an
   eviction is chained behind such a pass (section 5.4). The BI table size must
   never be configured to zero.
3. The SR-3 rule covers every reservation of an existing WBB entry for data still
   to come, including a WriteBack without allocation and a dirty victim, not only
   a BI. The shortest failing trace is a WriteBack (section 5.5).
4. A ReadUnique's CompData and a CleanUnique's Comp must wait for every snoop
   response, not only a unique holder's. Granting E earlier leaves S copies in
   other clusters while the requester can already write.

7 What the models leave out
===========================

Both models are cut down to finish within five minutes on one core. They leave out
the following.

1. The message-level model runs three requests per start state. With four it had
   explored 2.7 million states, with 1.1 million still queued, when the 300 s limit
   ran out. Longer sequences, and steady state, are left to simulation.
2. The liveness check of the message-level model runs with two requests. With three
   it takes 333 s. At three requests the deadlock check stands in for it, because
   with a request budget the model's state graph has no cycle other than the
   quiescent one, so every path ends in a quiescent state or a reported deadlock.
3. With one BI table entry and two lines, at most one BI is ever live, so the
   replay of a pass for want of a BI entry, the tracker held for such a pass and
   the stop on grants and admissions are reached only in the variant without a BI
   table. With three trackers and no BI table the model passes at three requests
   (1,679,253 states in 218 s, run outside ``make model``), because the deadlock of
   section 5.4 needs every tracker in one chain, which takes a fourth request.
4. A cluster has one request outstanding at a time, where the specification allows
   one per line. Inbound RSP and DAT have no latency (section 2.2).
5. The message-level model has no LLC ways, WBB, partitions or memory latency. The
   LLC and memory are one copy per line. Stash disabled, targets that are not
   clusters, partial StashWrite, errors, poison, illegal requests, link credits and
   reset are not modelled.
6. The pipeline model has one LLC way per set, not two. With two ways, three lines
   must share a set before a victim or the DR-6 exclusion matters, and that model
   had explored 6 million states, with about 1 million still queued, when the 300 s
   limit ran out at five requests.
7. The pipeline model runs five requests from reset, has two trackers, and has no
   Retry, data values, partitions, quotas, gated or draining ways, maintenance,
   scrub, ECC or data-bank queues. The bank queue, snoop queue and memory read
   slots are never short. It models only ReadShared, ReadUnique and WriteBack
   passes, so WriteUnique, StashWrite, Evict and the second pass of a declined
   stash are left to the message-level model and to simulation.
8. Of the same-set rule (Bolster-LLC Tag Pipeline and Partitions, section 1.1) the
   pipeline model checks the kill in P1, the bank block in P0, and the forwarding
   of rows, reserved ways and removed lines between request passes. It has no
   stash-clear pass, so the replay of a stash-clear pass behind a BI for its line
   is not model-checked. Maintenance, drain, scrub and initialization passes, the
   forwarding of ECC corrections and the partition counters are not modelled
   either. The forwarded tag row has one way, so RRPV aging across two passes is
   not covered.
9. Both sets share one bank, so a pass in P4 stops every pick, and two passes on
   different banks four cycles apart are not reached. The pick takes any order,
   so the RTL's skip of the set picked the cycle before is covered as one of the
   orders but not checked on its own.
10. The REQ lanes are modelled by their heads. The queues behind them are the
    unordered REQ slots, so the order within a lane, the credits of each lane and a
    full lane are not modelled, and neither is a request that waits in the
    fabric for a credit. ``RETRY_WAIT`` is one step. Two heads can be decided in
    any order, so the turns the RTL takes are covered as one of the orders but
    not checked on their own.
11. Whether a miss stream leaves Retry is a question of rates, which the model
    does not have. The property that a head is answered only after its own wait
    or while a pass waits for a BI tracker restates the rule. It fails for the
    two old rules, but the throughput that the rule keeps is left to
    ``top_miss_rate``.
