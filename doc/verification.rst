.. =============================================================================
   verification.rst : top-level testbench, reference model and test plan
   =============================================================================

=================================
Bolster-LLC Slice Verification
=================================

1 Testbench
===========

The top-level testbench (``blr_tb_top``) runs four ``blr_slice`` instances
(node IDs 32 to 35) behind an address hash on a behavioral mesh. It is written
from Bolster-LLC Slice Interface Specification alone, without reading the RTL
bodies. Every component is a plain class driven from one cycle loop in
``blr_env``. Stimulus is drawn with ``$urandom`` from the seed given by
``+seed``. Inputs are driven 2 time units after the rising edge and outputs
are sampled 8 units after it, in a 10-unit clock period.

The components are listed below.

.. list-table:: Testbench components
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Behaviour
   * - Mesh (``blr_mesh``)
     - Routes REQ by the slice hash and responses by node ID. Each channel has
       its own one-way latency (``+lat``) and random jitter (``+jitter``)
       between mesh stops, so SNP, RSP and DAT are delivered in no order
       between channels. Each slice has its own mesh stop (section 1.1).
       Delivery, injection and credit returns stall at random (``+bp``, per
       mille). A test can stop the SNP or RSP credit returns of one slice.
   * - Cluster agents (``blr_cluster``, 16)
     - Node IDs 0 to 15. Each keeps a set-associative MESI cache of
       configurable size and follows the requester rules of the specification
       (section 6): snoops answered at once, WriteBack data held until
       CompDBIDResp and given to a snoop with a cancelled CBWriteData, silent
       E to M, clean lines dropped silently or with Evict
       (``+evict_notice``), stash pulled only when no request for the line is
       outstanding and a way is free, RetryAck and PCrdGrant per class and
       home, a PCrdGrant that arrives first kept, and a retried request
       outstanding until its resend completes. A test can hold a cluster's
       CBWriteData to keep a WriteBack's tracker busy.
   * - I/O agent (``blr_io_agent``)
     - Node ID 40. Full and partial WriteUnique and StashWrite, with stash
       targets that are clusters or node 41 (not a cluster). It keeps one
       outstanding write per line in the random tests.
   * - Memory (``blr_axi_mem``, one per slice)
     - Programmable read and write latency with jitter, random ready
       backpressure, out-of-order R and B, RRESP and BRESP error injection and
       RUSER poison per granule. A write whose BRESP is an error is not stored.
       A test can queue stray R and B beats on IDs with nothing outstanding.
   * - APB agent, PMU agent
     - APB reads and writes with the expected PSLVERR, at most one wait state.
       The PMU agent (``blr_pmu_agent``) runs the four-phase handshake and
       checks every answer against the transition table of the specification,
       section 10.2. It allows 4 cycles for ``pmu_active_o`` to rise and 1,000
       for an answer to drop.
   * - Reset
     - ``reset_domain`` resets the slices, mesh stops, memories (outstanding
       transfers are dropped, stored lines kept) and every agent (caches
       invalidated) together, in mid-traffic.
   * - Watchdog
     - The test fails when work that the agents hold is outstanding and no
       request has completed and no AXI transfer has moved for ``+watchdog``
       cycles (20,000 by default). A test that waits while the slice holds the
       work sets its own ``cycle_limit()``.

The tests are built in two forms, the full-size slice (``dv/top.f``) and the
256-set slice (``dv/top256.f``). Tests that place lines in named sets build
their addresses with the package function of the set index.

1.1 Mesh stop
-------------

Outbound, the mesh stop holds 8 slots per channel (SNP, RSP out, DAT out), or
``+out_slots`` when a test sets it. A flit takes a slot when the slice sends
it and frees it when the stop injects it into the mesh, 1 or 2 cycles later
and later still when injection stalls. The stop returns the freed slot's
credit to the slice, at most one per cycle per channel, and the first 8
credits after the slice leaves reset. The fabric latency applies only after
injection, so it does not lengthen the slice's outbound credit loop. Of its
two REQ lane heads, the stop sends the older.

Inbound, a flit from a node reaches the stop after the fabric latency and
waits there until the slice has returned a credit for that channel (and RSP
lane). The slice's own buffer slots set the inbound credit loop, and the
fabric latency is not part of it.

2 Reference model and scoreboards
=================================

``blr_scoreboard`` is the transaction-level model of the home node. For every
touched line it keeps the golden value (the last write in the line's coherence
order), the granules that may carry poison, and the WriteUniques and
StashWrites that have received DBIDResp but not yet Comp, in the order of their
DBIDResp. A read may return the golden value or that value with any prefix of
the pending writes applied. A read that shows a pending write commits it, and a
Comp commits its write and every one before it.

A cluster store updates the golden value at once, ahead of every pending write
of the line. This follows the ordering rule of the specification (section
5.2). A WriteUnique or StashWrite is ordered only when its pass invalidates the
holders, so a cluster that still holds the line in E or M has not been reached
by any pending write, and its store comes before all of them. A pending write
that has already been ordered cannot be followed by such a store without a
grant in between, and that grant's CompData shows the write and commits it
first. The count of stores made while a write was pending is printed
(``STORE_BEFORE_WRITE``) and is not required to be nonzero.

The scoreboard and agents check the items below.

.. list-table:: Checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Read data
     - Every CompData (requester or stash pull) and every cluster load hit
       returns the last write in the line's order. Granules returned poisoned
       must be possibly poisoned, and the others must match.
   * - Single writer
     - After every state change of any cluster, at most one cluster holds the
       line in E or M, and none holds it in S while one holds E or M. A grant
       that misses a holder leaves two holders, so this also checks the
       presence vector.
   * - Holders after a write
     - At a WriteUnique Comp, every cluster still holding the line holds the
       new value.
   * - No dirty data lost
     - At the end of a test every cluster writes back or drops its lines and
       every touched line is read back and compared. The throughput tests skip
       the read-back and compare only the holders.
   * - Grants and responses
     - ReadShared gets S or E, ReadUnique and CleanUnique get E, CleanUnique
       gets Comp only while the requester still holds S. Responses go to the
       request's node and echo its TxnID, ``dbid`` is below 96, and
       ``resp_err`` is DERR exactly when poison is returned.
   * - Requester rule 1
     - A monitor (``blr_rule1_monitor``) at the fabric ports of every slice,
       in every test. A cluster's request is outstanding from its arrival on
       REQ in until the slice sends its last response (CompData, Comp or
       CompDBIDResp). RetryAck does not end it, and its resend takes it over.
       A second request of the cluster for the line in that time fails the
       test, and so does a resend with no PCrdGrant of its class received,
       one of a line that got no RetryAck, or a TxnID reused while live.
       Because the fabric delays both directions, a request that arrives
       before the last response has left the slice was sent before the
       cluster could have seen it. The cluster agents also check the rule
       when they issue.
   * - Snoop ordering
     - No snoop reaches a cluster while a CompData or CleanUnique Comp of the
       same line from the same home is still in the mesh.
   * - Snoop target
     - SnpShared and SnpUnique reach only a cluster that has held the line
       since reset or has a request outstanding for it. The home model of
       section 2.1 makes the stricter check.
   * - Grant prediction
     - Section 2.1.
   * - Skipped reads
     - Section 2.2.
   * - Link
     - No outbound flit without a credit, no credit return in reset, no more
       credits returned than slots.
   * - Memory
     - Line-aligned addresses that belong to the slice, constant AXI fields,
       unique IDs among outstanding transfers, at most one outstanding transfer
       per line.
   * - Protocol-error log
     - At the end of every top-level test, ``ERR_STATUS[2]`` of every slice
       must read clear, unless the test provoked protocol errors and cleared
       the log itself (``allow_protocol_errors`` in the configuration).
   * - Port assertions
     - ``blr_slice_if`` carries concurrent assertions: AXI valid held with a
       stable payload until ready, constant fields, APB at most one wait state,
       PMU answers exclusive and held while the request is high, outbound
       ``src_id`` equal to the strap.

The model does not predict the choice of victims. It checks that every snoop
goes to a cluster that may hold the line (section 2.1), but not that every
such cluster is snooped. A missed holder is found only through the data and
single-writer checks above and the presence check of section 2.3.

2.1 Grant and snoop model
-------------------------

``blr_home_model`` watches the fabric ports of every slice and keeps, for each
line, the record of clusters whose grant has not ended since the line was last
invalidated. A grant adds the cluster, and a WriteBack, an Evict or a SnpUnique
to it ends its grant. The SF presence is kept by the same rules (Bolster-LLC
Slice Interface Specification, section 5.4), and clusters drop clean lines
without telling the home, so the record over-approximates the holders as the
SF does. The model assumes the reset ``NODE_MAP`` and knows of an SF
double-bit error only on the line that ``ecc`` names. The effect of each
request on the record is given below.

.. list-table:: Record update per request
   :header-rows: 1
   :widths: 34 66

   * - Request
     - Record after it
   * - ReadShared
     - Requester added
   * - ReadUnique, CleanUnique (Comp or CompData)
     - Requester only
   * - WriteBack, Evict
     - Requester removed
   * - WriteUnique, StashWrite declined or without SnpStash
     - Empty
   * - StashWrite pulled
     - Target only
   * - SnpUnique of any transaction, including a BI
     - Target removed

Requests are applied in the line's coherence order, which is their order of
acceptance on REQ in (section 5.2), and not in the order in which their
answers leave the slice. Every request seen on ``req_valid_i`` joins its
line's queue. A RetryAck or an NDERR Comp takes it out again, and the head of
the queue is applied once its answer has been seen. The Comp of an Evict,
WriteUnique or StashWrite needs no reply, so it can leave after the answer to
a later request on another channel, and the check of that later request then
waits until the Comp has been seen. A StashWrite is applied after its stash
CompData, or once a later request for the line has been answered, because the
home answers no later request before the StashWrite retires.

The ports do not show when a request is accepted, and two requests of a line
in different REQ lanes may be accepted in either order while both are queued
(section 5.2). Each lane keeps its own order, and the two lanes may interleave
freely. The model therefore builds the line's order one request at a time.
The head of a line's queue is compared with the first request of the other
lane behind it, and the two are ordered once both have been answered, by the
first of the rules below that applies.

1. A request that arrived after the head's first answer other than RetryAck
   goes behind the head, because the head had been accepted by then.
2. An answer that needs a reply before the transaction retires (CompData, the
   Comp of a CleanUnique, CompDBIDResp, stash CompData) leaves while its
   request is active, and every answer of a later request leaves after that
   reply. A request answered no later than such an answer of the other
   request therefore went first, however long its own answer was held at the
   port.
3. Otherwise both orders are tried on a copy of the line. The order in which
   the two answers left is kept unless only the other order explains the
   grants and snoops seen.

The request placed first is applied, and the next comparison is made with
the requests that remain, so a run of one lane can go ahead of the other
lane's head. Rule 2 decides every pair of two answers that need a reply. Rule
3 is left with pairs in which the Comp of a WriteUnique, Evict or StashWrite,
which needs no reply, left after the other request's answer, because that
Comp may have been held at the port. The model prints how many pairs it met
and how many it took out of arrival order (``MODEL lane pairs``).

Where rule 3 decides, a slice that served one order but answered as for the
other is not caught for that pair. A request that arrived after the head was
accepted but before its first answer left the slice is also treated as queued
with it, which allows an order the slice cannot produce. The model does not
check that the answers agree with the order it builds, so two requests of one
lane served out of arrival order are caught only through the grant and snoop
checks.

A snoop is matched to the request whose home ID it carries, from the
request's arrival on REQ in to its answer. A snoop with a home ID of 96 or
more is a BI, as is one with a lower home ID that matches no request (a BI
held by a reserved tracker). A BI snoop is placed ahead of the first request
whose CompData, CleanUnique Comp, stash CompData or CompDBIDResp was seen
after it, because those need a reply before the request retires. A BI snoop
seen after a StashWrite's SnpStash is behind the StashWrite.

A CompData is taken for stash data when its ``txn_id`` equals its ``dbid``
and a SnpStash from that home ID to the CompData's target is still open. A
SnpResp on RSP in from the target with ``pull`` clear closes the SnpStash.
The close is needed because a declined StashWrite retires after its second
pass, and its home ID can then serve the target's own request whose TxnID
happens to equal it. The checks are listed below.

.. list-table:: Home model checks
   :header-rows: 1
   :widths: 26 74

   * - Check
     - Rule
   * - ReadShared grant
     - S when the record ahead of the request holds a cluster other than the
       requester, else E.
   * - CleanUnique answer
     - Comp when the requester is in the record, CompData otherwise.
   * - Request snoops
     - Every SnpShared and SnpUnique of a request goes to a cluster in the
       record ahead of it, and never to the requester. A snoop that crosses
       the cluster's own WriteBack or Evict is legal exactly when the
       snooping request was accepted first.
   * - BI snoops
     - Every BI snoop goes to a cluster in the record, or to one of two
       clusters that the SF may still hold since the line's last grant. One
       is a cluster whose WriteBack or Evict was applied, because a BI is
       placed ahead of a WriteBack or Evict whose pass is not done (section
       5.8). The other is the target of a declined SnpStash, because the
       StashWrite's first pass makes the target present until its second
       pass, and a BI created in between carries it (section 5.6).
   * - Settled
     - At every final check, each request seen on REQ in has been answered
       and applied.

The model prints ``MODEL grants``, with the counts of grants, CleanUniques and
snoops checked and of the flags raised, at every final check.

2.2 Skipped reads
-----------------

A read is compared with every candidate value of its line, each with any
prefix of the line's pending writes applied. The specification gives three
reasons for which the last write of a line is not a single known value, and
the model resolves each of them as listed below.

.. list-table:: Reasons for an unknown golden value
   :header-rows: 1
   :widths: 34 66

   * - Reason
     - Candidates kept
   * - WriteUnique or StashWrite not yet ordered (section 5.2)
     - The golden value with any prefix of the pending writes, as above
   * - Reset of the whole domain (section 12.2)
     - The memory's contents, which replace the golden value
   * - AXI write error (section 11)
     - The memory's contents before the lost write, which a later miss
       returns, next to the golden value that a holder may still have. A
       later write or store is applied to both until they are equal.

A read is skipped only when a line has more than eight candidate values. No
reason of the specification leaves a read without a candidate, so the bound is
zero skipped reads per test, and every skipped read fails the test at its final
check. The count is printed as ``MODEL reads checked``. Lines whose memory
write failed are checked only up to the failed write, and the final check
prints their number (``unknown``). Tests that end without a final check apply
neither the bound nor the settled check.

2.3 Partition and stash scoreboards
-----------------------------------

The partition and stash tests, every ``top_random`` test, ``top_smoke`` and
``scrub_random`` add two scoreboards, ``blr_quota_sb`` and ``blr_stash_sb``.
Both read the tag, SF and data rows through the RAM models' backdoor, which
the power probe bound into every ``blr_ram_sp`` serves at its next clock edge.
All rows of a slice are copied within one clock edge. The bank (and the way
group of a data RAM) is taken from the indices in the instance path, the tag
and SF row is ``set >> 2`` with way w at ``[w*TAG_CW +: TAG_CW]`` (``SF_CW``
for the SF), and the data of way w is row ``4*(set >> 2) + w%4`` of group
``w/4``, as Bolster-LLC Common Block Library, section 2.6, gives them. Each
codeword is decoded by the testbench's own SECDED decoder, written from
section 7 of that document. A single-bit error is corrected as the slice
would correct it, a tag or SF entry that does not decode is taken as invalid,
and a data granule with the poison syndrome or a double error is taken as
poisoned, so the checks also run with bits flipped into the RAM models. A
valid entry that does not name a line the test touched is reported, so a
wrong layout fails. The checks run at quiescent points (traffic stopped,
links and memories idle for 20 cycles) and at the end of each test. They are
listed below.

.. list-table:: Partition and stash checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Occupancy
     - ``PART_OCC[p]`` of every slice equals its count of valid tag entries
       with PartID p.
   * - Quota
     - A partition holds no more lines than the largest quota it had since
       the last check, or than it held at that check when it was already over.
   * - Way mask
     - A partition whose quota was never lowered holds lines only in ways
       that some mask it had since reset allowed.
   * - Gated ways
     - In WAYS_REDUCED, no valid line sits in a group of ``PWR_CFG[3:0]``.
       The partition tests do not enter WAYS_REDUCED, so this check has not
       fired on a gated way. The power tests check gated ways through the
       power probes.
   * - SnpStash
     - One SnpStash per StashWrite, to its target, after its WriteData, when
       ``CTRL.stash_en`` is set and the target is a cluster, and none
       otherwise.
   * - Stash data
     - Stash CompData only after a pull, granted E, carrying the StashWrite's
       bytes under its byte enables.
   * - Decline
     - After a decline or an unsent SnpStash, and with no later request for
       the line other than a WriteBack or Evict, the line is valid in the LLC
       with its golden value in the data array and poison only where the
       golden value may hold it, or memory holds that value, and a declined
       target's presence bit is clear.
   * - Presence
     - Every cluster holding a line has its presence bit set. A holder in E or
       M is the only one present and has the unique bit. Every SF entry with
       the unique bit has exactly one holder.
   * - PartID
     - At the end of the random tests, every valid LLC line carries a PartID
       that some request for the line named, or the value of ``STASH_PART``
       when a StashWrite wrote the line. A cluster names its own index as
       PartID in its reads, and its WriteBack and Evict name the PartID of
       the read that filled the line (its own index for a line it pulled from
       a stash).
   * - Monitor sums
     - At the end of the random tests, ``PART_BW_RD`` and ``PART_BW_WR`` of
       each slice add up to the reads and writes its memory accepted. A test
       that resets the domain prints the sums without comparing them, because
       the reset clears the monitors and not the memory's counts.

2.4 Deliberate test bugs in the home model
------------------------------------------

The deliberate test bugs below are applied only to a scratch copy of the
testbench, selected by a plusarg that exists only in that copy, and never to
the testbench in the repository. They show that the ReadShared grant, request
snoop, skipped-read and lane order checks can fail. The CleanUnique, BI snoop
and settled checks have not been shown to fail this way. Each was run by hand
on ``top_random`` (seed 7) unless the row names another test.

.. list-table:: Deliberate test bugs in the home model
   :header-rows: 1
   :widths: 40 60

   * - Deliberate test bug
     - Result
   * - The ReadShared prediction inverted (``+plant=grant``)
     - Grant flags from cycle 417 on, test failed
   * - Every grant recorded for the next cluster up (``+plant=snoop``)
     - Snoop flags from cycle 451 on (a ReadShared's SnpShared, then a
       WriteUnique's SnpUnique), test failed
   * - A lost memory write makes its line unknown (``+plant=skip``, on
       ``top_random_err``, seed 4)
     - 6 reads skipped against the bound of zero, test failed at its final
       check
   * - Rule 2 of the lane order inverted, so that the pair it decides is
       taken in the other order (edited in a scratch copy of the model, no
       plusarg, on ``top_random_s8``, seed 8)
     - Snoop and grant flags from cycle 504 on, test failed

Deliberate test bugs in the RTL are kept as patches in ``dv/planted``, each
applied only to a copy of the tree by ``dv/planted/run.sh``, and listed with
their results in that folder's README.

3 Tests
=======

Every test is listed in ``dv/tests.txt``, with its build, seed and
arguments, and run by ``make test``. A test named in ``dv/known_failures.txt``
may fail without failing the suite and is listed in Bolster-LLC Known Issues,
section 1. Four-slice directed tests are named ``dir_``, random and
throughput tests ``top_``, and power, maintenance and scrub tests ``pwr_``,
``maint_`` and ``scrub_``. Each four-slice test ends with the end check of
section 2. The random, throughput, power and scrub tests run on the 256-set
build. The directed tests of the full-size build are listed again in
``dv/tests_full.txt``, which ``make test-full`` runs at 2,048 sets before each
release, and ``make drain-full`` runs ``pwr_drain`` at full size.

The four-slice tests are listed below by group, one row per test. The
review cases in parentheses are those of Bolster-LLC Design Review.

.. list-table:: Request flow tests
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``dir_read_shared``
     - ReadShared with no other holder, with a unique holder, with shared
       holders, and of a dirty line.
     - Grant E with no other holder, SnpShared to a unique holder, no snoop
       with shared holders, dirty data forwarded.
   * - ``dir_read_unique``
     - ReadUnique of a line with several holders.
     - SnpUnique to every other holder, grant E.
   * - ``dir_clean_unique``
     - CleanUnique from S, and two CleanUniques racing.
     - Comp from S, CompData for the later of the two.
   * - ``dir_write_back``
     - WriteBack on a cluster eviction, then a read by another cluster.
     - The next reader is granted E.
   * - ``dir_evict``
     - Evict, then a read by another cluster.
     - Presence cleared: the next reader gets E without a snoop.
   * - ``dir_write_unique``
     - Full and partial writes on cold lines (DR-2), over a dirty holder and
       over sharers, two writes to one line in flight, StashWrite to a node
       that is not a cluster.
     - Data and holders through the scoreboard.
   * - ``dir_stash``
     - Pull, decline, target with its own read outstanding, target evicting
       the same line.
     - Pull data, presence cleared on decline (SR-2), the outstanding read
       case (SR-1).
   * - ``dir_retry``
     - 192 reads to one slice at once, with WriteBacks behind the backlog.
     - RetryAck, one PCrdGrant per RetryAck, WriteBacks served.
   * - ``dir_energy``
     - At full size, eight read misses on empty sets, the read hit that
       follows each (it snoops the clean unique holder), and a third read
       with shared holders (no snoop).
     - The data-array enable counts of section 5.
   * - ``dir_dr1``
     - WriteBack racing another cluster's ReadUnique, 24 delays.
     - Read data and single writer (DR-1).
   * - ``dir_dr3``
     - RRESP error on a fill, then a second reader.
     - The second reader sees every granule poisoned (DR-3).
   * - ``dir_dr6``
     - Line Y held M, oldest in both the LLC set and the SF set of one slice,
       evicted from the SF by a 17th line of the set.
     - Y's data kept (DR-6). Addresses are built from the set index rule, and
       the test relies on the replacement rule to make Y the victim of both.
   * - ``dir_dr15``
     - SF victim held M and resident clean in the LLC, then evicted from the
       LLC.
     - Memory holds the dirty data (DR-15).
   * - ``dir_dr16``
     - ReadShared of a dirty line with eleven reads to the same bank queued
       ahead of it.
     - Read data (DR-16). The bank queue is loaded from outside, so the late
       LLC read is likely but not forced.
   * - ``dir_dr17``
     - Three write-backs of one line while its data sits in the WBB, then a
       read while the write's B response is held.
     - Read data and memory contents (DR-17).
   * - ``dir_wbb_full``
     - With allocation off and memory writes held, write-backs fill the
       memory port's AW queue, then line Y's entry, then the other WBB
       entries, and eight more wait for an entry. Reads of the last twelve
       lines, then a read of Y behind a second write-back of Y.
     - At least one of the twelve reads still waits 300 cycles later. The
       read of Y finishes within 3,000 cycles while memory writes stay held,
       because Y's new data overwrites its entry in place.
   * - ``dir_sr3``
     - Line Y in the WBB with its AXI write held, Y held M by another
       cluster, then evicted from the SF while the WBB drains and other
       write-backs compete for entries, with allocation off. Four rounds.
     - Read data and memory contents (SR-3). The older WBB data is released
       at fixed delays, so the overlap with the BI is likely but not forced.
   * - ``ecc``
     - Single and double errors flipped into a data row (slices 0 and 1), a
       tag row (slice 2) and an SF row (slice 3).
     - A corrected data error is not delivered as poison. A dirty victim with
       a double error reaches memory, and its later readers, poisoned. A line
       with a corrected tag error hits, the error is logged with its set and
       the row is written back. A line with an uncorrectable tag error
       misses. A corrected SF error is logged as ``ERR_SF_CE`` and the
       holder is still snooped to S by a ReadShared, and an SF double error
       is logged as ``ERR_SF_UE``.
   * - ``dir_victim_after_bi``
     - Hits queued in data bank 1, then the eviction of a line V held M in
       way 0 of both the LLC and the SF, so that V's BI meets its victim
       read. 32 rounds.
     - V leaves its holder through the BI, and its newest data reaches
       memory.
   * - ``dir_drain_wbb_line``
     - Partition 0 allocates only in way 12. Lines Y are evicted to the WBB,
       read back into way 12 from their entries and written back dirty while
       the AW queue is full, then WAYS_REDUCED drains group 3 and memory
       writes are released.
     - Each Y is read from its entry and not from memory, WAYS_REDUCED is
       accepted, and each Y is written to memory after the drain. The test
       stops on its own limit of 100,000 cycles.
   * - ``dir_dat_burst``
     - Misses that return together, and snooped reads whose SnpRespData is
       held in the mesh and released with the first memory data.
     - The misses are outstanding together and the mesh holds at least as
       many SnpRespData flits as the slice's DAT-in slots when they are
       released. Every read returns the reference data.

.. list-table:: Retry wait and admission tests
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``dir_retry_wait_evict_behind_head``
     - WriteBacks at slots 2 and 16 of the REQ queue behind waiting new
       requests.
     - The WriteBacks are admitted within 10 cycles of arrival on a reserved
       tracker. Each new request is answered only when its own wait count
       runs out, 32 to 40 cycles after the head before it (RW-1).
   * - ``dir_retry_wait_resend_behind_head``
     - A resend that arrives behind a waiting new request.
     - The resend takes its held tracker within 4 cycles, and the new request
       still waits out its own count (RW-2).
   * - ``dir_retry_wait_stalled_queue``
     - 16 new requests fill the new lane while a seventeenth waits at the
       mesh stop, and a WriteBack is sent behind them.
     - No new-lane credit while the first head waits, each later head
       answered 32 to 40 cycles after the one before, the WriteBack entered
       on a priority-lane credit and admitted before the first head is
       answered, and the seventeenth entered only after a new-lane slot frees
       (RW-3, RW-7, AR-1).
   * - ``dir_retry_wait_lane_full``
     - 16 ReadShared first sends fill the new lane and 16 more wait at the
       mesh stop. A WriteBack, and a resend after the PCrdGrant of a freed
       tracker, are sent while the mesh stop holds no new-lane credit.
     - Each reaches the slice within the mesh latency and 2 cycles, is
       allocated within 10 cycles of arrival, and is allocated before the
       last queued new request is answered and before any new request is
       allocated. The new requests still get RetryAck (AR-1).
   * - ``dir_retry_wait_lane_full_mirror``
     - The priority lane full of failing WriteBacks, with more at the mesh
       stop, while new-lane first sends arrive.
     - The first sends enter on their own credits without waiting, and each
       is answered after its own count (LC-1).
   * - ``dir_lane_priority_full_resend``
     - A granted resend enters a priority lane full of failing eviction
       heads.
     - Its wait from arrival to allocation (``RESULT
       priority_lane_resend_wait``) within heads x (``RETRY_WAIT`` + 1) + 4
       cycles (LC-2).
   * - ``dir_retry_wait_resend_behind_evict``
     - A granted resend queued behind two WriteBacks that fail on its held
       tracker.
     - Each WriteBack answered after its own wait, and the resend allocated
       after the second answer (AR-2).
   * - ``dir_retry_wait_bi_entry``
     - Every BI entry and overflow BI live and a pass waiting for a BI, with
       trackers free.
     - New requests admitted, a failing head waits out its count, and the
       owed credit is granted (AR-3).
   * - ``dir_retry_wait_pmu_grant_queued``
     - A PCrdGrant decided while the mesh stop withholds RSP credits, then
       RETENTION with no tracker live.
     - RETENTION denied while the PCrdGrant is unsent, and the resend served
       (AR-4).
   * - ``dir_retry_wait_bad_resend``
     - A resend from a node that holds no PCrdGrant.
     - It waits at the priority head, is allocated when a second tracker
       frees, logs ``ERR_BAD_REQ`` with reason 2 and its node in the
       syndrome, and is served; the resend behind it is allocated next (AR-5).
   * - ``dir_retry_wait_bad_req``
     - An illegal request alone at the head and behind a waiting head.
     - Completed with ``RESP_NDERR``, never retried or granted (RW-5).
   * - ``dir_retry_wait_evict_claim``
     - Two WriteBacks at the head with ten normal credits owed and three or
       four trackers free.
     - Admitted at once under the eviction claim (RW-6).
   * - ``dir_retry_wait_owed``
     - One normal credit owed and two trackers freed while a new head waits.
     - The grant, the head's admission or RetryAck within the wait, and every
       admission of a new request against the claims (RW-10).
   * - ``dir_retry_wait_credits``
     - 20 new requests after the sweep.
     - 16 new-lane and 8 priority-lane REQ credits after the sweep, no
       new-lane credit while the head waits, at most 16 flits in the slice,
       one new-lane credit per decided head, and every credit back after the
       resends (RW-12).
   * - ``dir_retry_wait_reset``
     - Domain reset in the middle of a head's wait.
     - No response after it, 16 new-lane and 8 priority-lane credits, the
       first request admitted at once, and a full wait again once the
       trackers are busy (RW-13).
   * - ``dir_retry_wait_pmu``
     - RETENTION and OFF requested while a head waits.
     - Both denied before the head's RetryAck, and the head still waits out
       its count (RW-14).
   * - ``dir_retry_wait_order_io``
     - Two full WriteUniques of one line from the I/O agent. The first is
       retried and the second is admitted while the first one's resend is in
       the fabric, then a cluster reads the line.
     - The read returns the data of the write accepted last (RW-4).
   * - ``dir_retry_wait_writeback_snoop``
     - A ReadUnique's SnpUnique held in the slice by spent SNP credits while
       the holder's WriteBack of the line waits at the head of the priority
       lane with every tracker taken, then the snoop let go.
     - The ReadUnique completes with the WriteBack's data (rule 7), the
       WriteBack is answered within its wait and its CBWriteData is
       cancelled (RW-8).
   * - ``dir_retry_wait_trk_wait``
     - A held phase, with every BI entry kept busy by snoops held in the mesh,
       a granted resend whose pass needs an overflow tracker, and WriteBacks
       with held data taking the other trackers while credits are owed, then
       one WriteBack released. After a domain reset, new reads every other
       cycle while the fill holds every normal tracker for 800 cycles.
     - No PCrdGrant and no new request admitted during a wait for a BI
       tracker, heads answered early (``RetryForTrkWait_C``), the freed
       tracker lent to the waiting pass, every RetryAck granted in the end,
       and the test fails if no wait was long enough for the PCrdGrant check
       (RW-9, BO-6).
   * - ``dir_retry_wait_scrub_repair``
     - Patrol scrub repairs of single-bit flips while 91 normal trackers are
       held and 120 new reads are sent one at a time.
     - Every head decided within its wait, and no new request admitted
       against the claims (RW-11).
   * - ``dir_retry_wait_scrub_rows``
     - One bit flipped in each of 48 resident lines while 91 normal trackers
       hold fill reads (made with ``CTRL.alloc_en`` clear, so that no way
       stays busy under the scrub walk), and 80 new reads sent one at a time.
     - Every flipped row written back as it was within one walk bound, heads
       decided within their wait, and none admitted with fewer than four
       trackers free (RW-11).
   * - ``dir_rule1_monitor``
     - The requester rule 1 monitor of section 2 fed with made-up flits: a
       second request for a line, a read while an Evict waits for its resend,
       a resend with no grant or with no RetryAck before it, a stash CompData
       whose ``txn_id`` matches a live request, a TxnID reused while live.
     - Each raises exactly its flag, and the legal steps none.
   * - ``dir_admit_pass_head``
     - A resend and a WriteBack that arrive behind a waiting new request.
     - Admitted within 4 and 10 cycles of arrival, in different cycles, and
       the new request answered only when its own count runs out.
   * - ``dir_admit_owed_drain``
     - New reads every other cycle while the fill holds every normal tracker
       for 800 cycles, so heads time out and credits are owed.
     - Once the fill retires, the owed credits drain to zero within 1,000
       cycles of the first PCrdGrant with the reads continuing, no RetryAck
       follows, and every RetryAck is granted.
   * - ``dir_admit_evict_read``
     - An Evict retried with every tracker taken while its cluster asks for
       the line in every cycle, then a ReadUnique from another cluster.
     - The read reaches the slice only after the Evict's resend has
       completed (rule 1), and the ReadUnique snoops the reader.
   * - ``dir_admit_bi_overflow``
     - One SF set filled with lines read by two clusters and the SNP credits
       held, then misses one at a time until 16 BI entries and three overflow
       BIs are live, with the four reserved trackers left free. A read of an
       I/O-written line of that set is retried and granted, four WriteBacks
       with held CBWriteData take the remaining trackers, two new requests
       wait at the head when the resend is decided past them, and its pass
       finds no tracker for the overflow offer. A WriteBack sent during the
       wait is retried, then the CBWriteData is let go.
     - Both heads get RetryAck within 20 cycles of the start of the wait and
       before their counts run out, no PCrdGrant is sent during the wait, the
       freed trackers are lent to the waiting pass before any PCrdGrant, the
       BI wait then falls, and the eviction credit is granted after the lend
       (BO-4).
   * - ``dir_admit_heads_reset``
     - Domain reset while a new request and an Evict wait at the two lane
       heads and a credit is owed.
     - No response or PCrdGrant after it, 16 credits, and the first request
       admitted at once.
   * - ``dir_admit_heads_pmu``
     - RETENTION and OFF requested while both lane heads wait.
     - Both denied, and both heads still wait out their own counts.
   * - ``dir_head_rsp_full``
     - The mesh stop withholds slice 0's RSP credits while the fill holds
       every normal tracker and 16 new reads wait at the head of the new
       lane, then lets them go.
     - RetryAcks leave on the credits the slice still holds, the next four
       (``HEAD_RSP_DEPTH``) stay in the queue of head answers, exactly that
       many more heads are decided and the head behind them waits. After the
       release every RetryAck leaves in arrival order, and every read gets its
       PCrdGrant, is resent, admitted and completed with the reference
       model's data.

.. list-table:: Stash and partition tests
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``dir_stash_evicting``
     - StashWrite to a cluster that holds the line in M and evicts it, the
       WriteBack sent 0 to 11 cycles before or 0 to 3 cycles after the
       StashWrite.
     - The stash scoreboard in each round when it is quiet.
   * - ``dir_stash_decline_outstanding_read``
     - StashWrite held behind a slow ReadUnique, with the target's ReadShared
       accepted behind it (SR-1), eight delays.
     - The target declines and its read returns the stashed data.
   * - ``dir_sf_evict_owner_wb``
     - A seventeenth line evicts line Y from a full SF set while Y's owner
       writes it back, sixteen relative delays.
     - Y reads back with the written-back data, and at least one round has
       the BI meet the WriteBack in flight.
   * - ``dir_stash_clear_behind_bi``
     - Line Y in way 0 of a full SF set whose other entries were hit again,
       a StashWrite of Y to a cluster whose cache set for Y is full (so it
       declines), and a read of a seventeenth line of the set 16 to 72
       cycles after the StashWrite, 29 rounds.
     - Y reads back with the stashed data, the stash and presence checks run
       every fourth round, and at least one round has a BI snoop the
       declined target.
   * - ``dir_stash_order``
     - Line Y in way 0 of a full SF set, a StashWrite of Y to a target with
       room for it, every snoop to the target held in the mesh for 400
       cycles, another cluster's ReadShared of Y queued behind the
       StashWrite, and a read of a seventeenth line of the set that places a
       BI between the two. The reader stores as soon as it holds Y. Eight
       rounds.
     - The reader does not hold Y while the SnpStash is held, the target
       pulls, the line reads back with the golden data, and at least one
       round has the BI snoop the target.
   * - ``dir_stash_decline_txn_reuse``
     - A StashWrite to a target whose cache set is full, a ReadShared of the
       line from another cluster, then a read by the target of another line
       of the slice with a TxnID equal to the StashWrite's home ID, which
       takes the same tracker on the idle slice. Four rounds.
     - At least one round sees that read's CompData with ``txn_id`` equal to
       ``dbid``, and the home model takes it as the read's. A ReadShared of
       the line from another cluster sent while the SnpStash is held is
       granted E, returns the golden data, and the declined target gets no
       SnpShared.
   * - ``dir_part_mask_shrink``
     - The mask of a partition loses way 0 while its fill to way 0 waits on
       memory, then further misses and an empty mask.
     - The fill lands in way 0, the line hits without a memory read and
       keeps its PartID, the next miss takes way 1, and an empty mask
       allocates nothing.
   * - ``dir_part_quota_full_set``
     - A partition at its quota of two misses in a set whose 16 ways hold
       another partition's lines, then with one line of its own in the set.
     - Nothing allocated or aged and the line read from memory each time.
       With its own line in the set, that line is the one replaced.
   * - ``dir_part_bw``
     - At full size, read misses of clusters 0 to 3 in their own partitions,
       no-allocate WriteUniques, WriteBacks that miss, and dirty victims of
       partition 0 replaced by partition 1.
     - ``PART_BW_RD``, ``PART_BW_WR`` and ``PART_OCC`` of every partition
       after each phase, and their sums against the memory's reads and
       writes.
   * - ``top_part_random_1``
     - Random traffic as in ``top_random`` with more StashWrites, while
       ``PART_MASK``, ``PART_QUOTA`` and ``STASH_PART`` are reprogrammed on
       random slices, six phases. Seed 1.
     - Both scoreboards of section 2.3 at the end of each phase.
   * - ``top_part_random_2``
     - As ``top_part_random_1``, seed 2.
     - As ``top_part_random_1``.
   * - ``top_part_random_3``
     - As ``top_part_random_1``, seed 3.
     - As ``top_part_random_1``.

.. list-table:: Error, register and reset tests
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``dir_errors``
     - Bad opcode and ReadShared from the I/O node, poison in WriteData, a
       BRESP error on a write-back.
     - ``ERR_BAD_REQ``, poison forwarded and logged (``ERR_POISON_IN``), the
       BRESP error logged with its address and raising ``irq_o`` (DR-8). The
       log is read after the B response of the write-back's AXI write.
   * - ``dir_apb``
     - Every register of every slice, and every word of the 4 KiB space of
       slice 0.
     - Reset values. An unmapped word reads zero with PSLVERR and rejects a
       write, a read-only register rejects a write and keeps its value, a
       read-write register takes three patterns with unlisted bits reading
       zero and rejects two partial-strobe writes, and no access logs an
       error. W1C of ``ERR_STATUS`` and ``IRQ_STATUS`` with a logged protocol
       error, ``irq_o``, and ``EVT_CTRL.clear``.
   * - ``dir_pmu``
     - A request for the current state, RETENTION and OFF with a live
       transaction, RETENTION and back when idle.
     - Denials with a live transaction, ``STATUS.power_state`` and
       ``IRQ_STATUS[4]``.
   * - ``dir_reset``
     - Reset of the whole domain in mid-traffic, with an APB read of slice 0
       set up in the first cycle after reset and slices 1 to 3 polling
       ``STATUS`` from that cycle, and requests queued during the sweep.
     - In reset every outbound valid, AXI valid and ready, PMU output and
       ``irq_o`` is low. The APB read completes with at most one wait state.
       No credit returns before a read that saw ``init_done`` clear, AXI
       valids stay low until the first credit, and the queued requests are
       sent at the first credit (DR-5, SR-4).
   * - ``dir_bad_flits``
     - RSP and DAT flits sent straight into slice 0's mesh stop: CompAck for
       home ID 120, SnpResp for 125, an RSP with opcode 2, WriteData for 100,
       SnpRespData for 117, a DAT flit with opcode 3, CompAck for idle tracker
       10, SnpResp for home ID 40 with no snoop, WriteData for idle tracker
       20, and a SnpResp from cluster 2 for a live snoop of cluster 1.
     - Each logged alone in log 2 with its type, count 1, zero address and
       location and ``IRQ_STATUS[2]``, and ``EVT_CNT[8]`` up by one. Every
       inbound credit comes back, the snooped read ends with both clusters
       in S, and later traffic leaves the log empty.
   * - ``dir_bad_snp_dat``
     - A SnpRespData for home ID 50 with no snoop outstanding.
     - Logged as ``ERR_BAD_DAT`` (specification, section 11), with the
       checks of ``dir_bad_flits``.
   * - ``dir_two_bad_snp``
     - Answers that section 11 of the specification drops, sent to slice 0:
       SnpResps for home IDs 40 and 41 with no snoop, SnpResps from clusters 2
       and 3 for a snoop of cluster 0, a SnpResp with a SnpRespData at offsets
       from 12 cycles ahead to 12 behind, then all three.
     - A probe sees one cycle with both RSP lanes reporting for each SnpResp
       pair and the triple, and one cycle with the data port and a lane if an
       offset brings the SnpRespData to the snoop engine. Log 2 and
       ``EVT_CNT[8]`` count every answer, with zero address and location and
       ``IRQ_STATUS[2]``. The overflow bit is not compared.
   * - ``dir_stray_snp_data_live``
     - A SnpRespData for the home ID of a read miss whose fill is held, then
       one for a read whose SnpShared to an M holder is held in the mesh.
     - Each flit's credit returns, it is logged alone in log 2 as
       ``ERR_BAD_DAT`` and counted, and each reader gets the golden line.
   * - ``dir_stray_snp_data_realloc``
     - 45 rounds in which a read is held at its CompAck and a second read
       follows it by 0, 2 or 4 cycles, with a stray SnpRespData for the first
       read's home ID at offsets from 4 cycles before to 10 after the
       CompAck, then a stray held at the mesh stop until a WriteBack takes
       its home ID.
     - As ``dir_stray_snp_data_live``, at least one read takes the retired
       home ID, and the WriteBack takes it.
   * - ``dir_axi_bad_id``
     - With a read held 3,000 cycles at the memory, one R beat on each of
       the other 63 IDs, then, with allocation off and B responses held, one
       B beat on each ID but the held write's.
     - Each group logs ``ERR_AXI_BAD_ID`` with its count, no address and the
       overflow bit, and counts in ``EVT_CNT[8]``. The held read and write
       complete, and later memory reads and writes complete with the right
       data.
   * - ``dir_axi_bad_id_idle``
     - As ``dir_axi_bad_id`` with nothing outstanding: one R and one B beat
       alone, then one on every ID, as after a reset of the slice alone.
     - As ``dir_axi_bad_id``.
   * - ``dir_err_count_saturate``
     - 66,535 CompAck flits for home ID 127 on both RSP lanes between two
       clears of log 2, then three more after a clear.
     - The count reads 1,000 after the first 1,000 and 65,535 at the end,
       ``EVT_CNT[8]`` rises by every flit, and the count reads 3 after the
       clear.
   * - ``dir_snp_queue_full``
     - Cluster 1 holds 32 lines of slice 0 in M, the mesh stop stops
       returning SNP credits, and cluster 0 reads all 32.
     - Exactly as many SNP flits as the slice held credits (8) leave,
       ``EVT_CNT[2]`` agrees, and the other 24 reads still wait 400 cycles
       later. Once the credits return, every read finishes with both
       clusters in S.

The random tests draw loads, stores, writes and stashes over 96 hot lines and
one overfull set with small caches, so lines collide in sets, chains and
snoops, with a storm that exhausts one slice's trackers (section 4). The
throughput tests measure the targets of section 5.

.. list-table:: Random and throughput tests
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``top_smoke``
     - Random traffic at full size, 1,600 operations.
     - Every check of section 2, both scoreboards of section 2.3, and the
       counts of section 4.
   * - ``top_random``
     - Random traffic at 256 sets, seed 7.
     - As ``top_smoke``.
   * - ``top_random_s8``
     - As ``top_random``, seed 8.
     - As ``top_smoke``.
   * - ``top_random_s9``
     - As ``top_random``, seed 9.
     - As ``top_smoke``.
   * - ``top_random_bp``
     - As ``top_random`` with mesh stalls 25 % of the time, AXI backpressure
       and jitter.
     - As ``top_smoke``.
   * - ``top_random_bp400``
     - As ``top_random_bp`` with mesh stalls 40 % of the time.
     - As ``top_smoke``.
   * - ``top_random_evict``
     - As ``top_random`` with Evict for every clean drop.
     - As ``top_smoke``.
   * - ``top_random_err``
     - As ``top_random`` with more RUSER poison, RRESP and BRESP errors.
     - As ``top_smoke``.
   * - ``top_random_reset``
     - As ``top_random`` with two resets of the whole domain under traffic.
     - As ``top_smoke``, with the monitor sums printed and not compared.
   * - ``top_random_hash1``
     - As ``top_random`` with the plain-bit hash (slice = a[7:6]).
     - As ``top_smoke`` (DR-11).
   * - ``top_hit_rate``
     - Reads of resident lines from 16 clusters.
     - The hit target of section 5, and the per-bank balance printed.
   * - ``top_hit_rate_hash1``
     - As ``top_hit_rate`` with the plain-bit hash.
     - As ``top_hit_rate`` (DR-11).
   * - ``top_hit_rate_evict``
     - As ``top_hit_rate`` with Evict notices.
     - Figure printed only.
   * - ``top_hit_rate_slots24``
     - As ``top_hit_rate`` with 24 mesh-stop slots per outbound channel, to
       measure the slice past the 8-slot credit loop.
     - As ``top_hit_rate``.
   * - ``top_miss_rate``
     - Streaming read misses with a 100-cycle memory and a full SF.
     - The miss target of section 5 (DR-12).
   * - ``top_miss_rate_evict``
     - As ``top_miss_rate`` with Evict notices.
     - Figure printed only.
   * - ``top_miss_rate_slots24``
     - As ``top_miss_rate`` with 24 mesh-stop slots per outbound channel.
     - As ``top_miss_rate``.

The scrub tests are listed below. Their bounds are given in section 3.1.

.. list-table:: Scrub tests
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``maint_scrub``
     - One line in way 0 of an empty set of slice 0, ``SCRUB_INTVL`` at 8,
       and a single-bit data error flipped through the RAM backdoor. Then 24
       rounds that each flip a bit and send a full or partial WriteUnique 0
       to 40 cycles later, with another cluster reading the line after the
       write's Comp, and a last flip with no write.
     - ``ERR_DATA_CE`` in log 0 with the line's address, set and way within
       the walk bound, the row back to its value before the flip, no error
       over one more walk, and the line still hits. The racing rounds return
       the written data (SR-5), and the last flip is repaired in place.
   * - ``scrub_ue``
     - Two bits of one granule flipped in the only line of slice 1.
     - ``ERR_DATA_UE`` in log 1 with the line's address, set and way within
       the walk bound, and log 0 empty. After two more walks a read hits and
       returns that granule, and only it, poisoned, with ``RESP_DERR``.
   * - ``scrub_tag_sf``
     - A single-bit error in way 0 of the tag row (slice 2), then of the SF
       row (slice 3), of a set whose only line one cluster holds in E.
     - ``ERR_TAG_CE`` or ``ERR_SF_CE`` with the line's address, set and way
       within the walk bound, and the row back to its value before the flip.
       The holder is not snooped, the line hits, a ReadShared snoops the
       holder as the unique holder, and a clean and invalidate by address
       writes the line, which shows it stayed dirty.
   * - ``scrub_walk``
     - Six lines in sets 8, 9 and 200 of slice 0, ``SCRUB_INTVL`` at 1,024,
       nothing else running, three walks.
     - Every data-array read at the wrapper ports is of a valid line and the
       next one in set and way order, and consecutive reads are spaced
       within the gap bounds.
   * - ``scrub_random``
     - ``top_random`` traffic with the scrub on in every slice at an interval
       of 32. Every 50 to 150 cycles one data bit of a hot line that is in
       the LLC is flipped, never twice in one granule of a way and never in a
       line that may hold poison from memory.
     - The checks of ``top_random``. Once traffic stops and one walk bound
       has passed, every flipped row that still holds a valid line equals its
       last port write, and the corrected errors logged are nonzero (SR-5).
   * - ``scrub_gated``
     - The random part of ``pwr_gated`` (2,000 operations, without the six
       lines per bank and the directed part), with the scrub on at an
       interval of 16 in every slice.
     - The gated way groups see no enable over the mix and over a quiet
       window of one walk bound, and the ungated macros of each slice
       together see enables in that window, where only the scrub reads. No
       single ungated macro is required to see one.
   * - ``dir_scrub_offer``
     - One data bit flipped in each of 48 lines of slice 0, the scrub on at
       an interval of 8, and all 16 clusters cycling reads over the lines, so
       scrub repairs meet a full REQ queue. Each line's way is taken from its
       set's tag row, read through the backdoor before the flip.
     - Every flipped row reads back as before the flip within one walk
       bound, and at least 48 corrected errors are logged. That the REQ
       queue was full is not checked.

3.1 Scrub bounds
----------------

The patrol scrub reads one valid line every ``SCRUB_INTVL`` cycles
(Bolster-LLC Slice Interface Specification, section 9.2). The specification
gives no cost for stepping over sets that hold no valid line or for a scrub
pass that is replayed, so the scrub tests allow 8 cycles per set stepped and
512 cycles for replays and for polling the log over APB. A read may also come
64 cycles early, for a bank queue that delayed the read before it. The bounds
are listed below, for n valid lines in a slice of ``SETS`` sets.

=========================================  =============================================
Bound                                      Cycles
=========================================  =============================================
Walk: every valid line read once           (n + 1) x ``SCRUB_INTVL`` + 8 x ``SETS`` + 512
Gap between consecutive scrub reads        At most ``SCRUB_INTVL`` + 8 per set stepped
                                           + 512, at least ``SCRUB_INTVL`` - 64
=========================================  =============================================

The scrub tests see the arrays through two hooks. The power probe serves
backdoor reads of a tag, SF or data row (``backdoor_read``) at its next clock
edge, and the shadow module logs every data-array read at the wrapper ports
with its slice, set, way and cycle. The row of a line comes from the layout in
Bolster-LLC Common Block Library, section 2.6, and the way from the
replacement rule, which fills an empty set from way 0. The tests check that
the tag shadow agrees before they use a row. A check made while traffic runs
sees the rows of one set as they were at the probe's edge, so rows are
compared only when the slice is quiet or has settled.

3.2 Maintenance engine unit tests
---------------------------------

The initialization sweep, operations 1 to 4, the way drain and the flush for
OFF are also tested on ``blr_maint`` alone at 256 sets, by
``dv/unit/maint/tb_maint_ops.sv``. The testbench drives the engine's ports as
the slice does. The pick takes an offer in 70 % of cycles, and each pass
result returns five cycles after the pick from a model of the maintenance pass
rules (Bolster-LLC Tag Pipeline and Partitions, section 3.4). The model holds
the LLC lines and SF entries of every set, takes the lowest selected way that
is not busy, keeps a dirty line or an SF entry when a resource is short
(20 %), sets ``revisit`` when anything selected is left, and replays 5 % of
the passes. Half of the drain passes instead take every clean line of the
draining groups and as many dirty ones as 1 to 4 free WBB entries allow
(Bolster-LLC Slice Interface Specification, section 10.2). Every BI that a
pass creates lives 1 to 40 cycles. The tracker table's idle flag follows the
model three cycles late, and other tracker work holds it low at random during
the flush. Every dirty line that a pass cleans is written to memory in 1 to 40
cycles, and the memory port's write flag follows the outstanding writes three
cycles late. In cycles without a result of the engine, 20 % carry a random
tracker result, which the engine must ignore. The patrol scrub is off.

The expected job comes from the stimulus and the job rules of Bolster-LLC Tag
Pipeline and Partitions, section 9.3. The checks are listed below.

.. list-table:: Maintenance engine unit checks
   :header-rows: 1
   :widths: 25 75

   * - Job
     - Check
   * - Every pass
     - Taken only while a job is expected. Kind, home ID and tag field as the
       selection table gives them, and a set inside the job's range. An offer
       stays unchanged until the pick takes it.
   * - Sweep
     - Every set is initialized exactly once before ``init_done_o`` rises, and
       no ``PASS_INIT`` pass is offered while it is high. ``init_done_o`` is
       low in the cycle after ``init_req_i`` and falls at no other time.
   * - Operations 1 to 4
     - ``maint_busy_o`` and ``sw_busy_o`` are high from the second cycle after
       the command. ``maint_done_o`` is a one-cycle pulse, given only when
       every set of the operation has been visited, no selected line (or SF
       entry for operation 4) is left and no pass is in flight. For operation
       4 no BI and no write-back may be live either. Both busy flags are low
       in the next cycle.
   * - Drain
     - ``drain_done_o`` rises only when every set has been visited, no line of
       the draining groups is left and no pass is in flight, and is held while
       ``drain_req_i`` stays high, also through an operation that runs
       meanwhile.
   * - Flush for OFF
     - ``flush_done_o`` rises only when every set has been visited, no line or
       SF entry is left and no BI is live, and is held while ``flush_req_i``
       stays high.
   * - Stop
     - After ``drain_req_i`` or ``flush_req_i`` drops before its done, at most
       the pass already offered is taken, no done flag rises, and
       ``maint_busy_o`` falls once that pass is back.
   * - Dropped command
     - A command sent during the sweep, an operation, a drain or a flush is
       dropped: no pass of its selection and no ``maint_done_o``.

The specification gives no latency for the done flags, so the testbench
allows them. Once a job has nothing left to do (every set visited, nothing
selected left, no pass offered or in flight, and for the flush and operation 4
no BI live and no tracker work, and for operation 4 no write-back live), its
done flag must come within 8 cycles, or 14 for the flush and operation 4,
whose idle flags lag. A stopped job must drop ``maint_busy_o`` within 4 cycles
after its last pass is back. A sweep with the pick always ready and no replays
must end within ``SETS`` plus 19 cycles of ``init_req_i``.

The testbench does not allocate lines during operations 1 to 4 or the flush,
because the specification lets a line allocated during an operation be
cleaned or not, and a request stops the flush for OFF. It does not pulse
``init_req_i`` during a sweep, and it sends no command while a flush is
requested and done. Each test has a cycle watchdog set in ``dv/tests.txt``
(20,000 to 200,000 cycles). The tests are listed below.

.. list-table:: Maintenance engine unit tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``maint_unit_ops_sweep``
     - The sweep after reset, a rerun at full rate, a rerun under
       back-pressure with busy ways, and a rerun requested during operation
       4, which must finish first. Commands arrive during the sweeps.
   * - ``maint_unit_ops_sw_s1``
     - 40 operations chosen at random over random contents with busy ways.
       Operation 1 names a resident line three times in four. Stray commands
       arrive during operations 3 and 4. Seed 1.
   * - ``maint_unit_ops_sw_s2``
     - As ``maint_unit_ops_sw_s1``, seed 2.
   * - ``maint_unit_ops_drain``
     - 12 drains of random way groups while requests allocate in the other
       ways, every fourth one stopped, with an operation run while the drain
       is held in 40 % of the rounds.
   * - ``maint_unit_ops_flush_s1``
     - 8 flushes for OFF with BIs and tracker work, and two flushes stopped
       partway and then rerun. Seed 1.
   * - ``maint_unit_ops_flush_s2``
     - As ``maint_unit_ops_flush_s1``, seed 2.
   * - ``maint_unit_ops_full_flush_s1``
     - 10 runs of operation 4 with BIs living up to 300 cycles, write-backs up
       to 400 cycles and, in every other run, tracker work. Cycles in which
       the walk is over but a BI or write is live must occur. Seed 1.
   * - ``maint_unit_ops_full_flush_s2``
     - As ``maint_unit_ops_full_flush_s1``, seed 2.
   * - ``maint_unit_ops_full_flush_bg``
     - 6 runs of operation 4 while background BIs and write-backs keep the
       tracker table and the memory port busy. Each run must end within a
       bound after its walk.

The command held through the entry to OFF is tested by
``dv/unit/maint/tb_maint_held.sv`` (``maint_unit_held_off_s1``,
``maint_unit_held_off_s2``, ``maint_unit_held_abort`` and
``maint_unit_held_drain``), which connects the register block, the power
controller and the engine as the slice does. The patrol scrub is tested by
``maint_unit_scrub_walk_s1``, ``maint_unit_scrub_walk_s2``,
``maint_unit_scrub_jobs``, ``maint_unit_scrub_rate``,
``maint_unit_scrub_hold`` and ``maint_unit_scrub_off``. Both testbenches are
described in Bolster-LLC Tag Pipeline and Partitions, section 9.5.

3.3 Power and maintenance tests
-------------------------------

The power and maintenance tests run on the 256-set build and drive the PMU
through ``blr_pmu_agent`` (section 1), except ``top_maint_bringup``, which
runs at full size. They are listed below.

.. list-table:: Power and maintenance tests
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``pwr_transitions``
     - Every transition of the table on an idle slice, every one that is
       denied (RETENTION to a state it did not come from or to OFF, OFF to
       anything but ON or OFF), a request for the current state, and
       RETENTION and OFF with a memory read outstanding from ON and from
       WAYS_REDUCED.
     - Each answer against the table, the denials with a read outstanding,
       and ``irq_o`` with ``IRQ_ENABLE[4]``.
   * - ``pwr_maint_deny``
     - WAYS_REDUCED, RETENTION and OFF requested while a partition flush
       runs, then WAYS_REDUCED after it.
     - All three denied, every dirty line of the partition in memory
       afterwards, another partition's line untouched, and WAYS_REDUCED
       accepted after the flush.
   * - ``pwr_way_fill``
     - The only way of a partition's mask removed while a fill to it waits on
       memory, then WAYS_REDUCED gating that way.
     - The fill lands, hits and counts, the drain writes the dirty line to
       memory, and the next read misses.
   * - ``pwr_off_dirty``
     - OFF on every slice with dirty lines in every cluster and in the LLC,
       then ON.
     - No cluster holds a line, memory holds every line, ``PART_OCC`` reads
       zero after ON, and the end check reads every line back.
   * - ``pwr_off_abort``
     - A read arriving during the flush for OFF.
     - The flush stops, the PMU is denied, the power state stays, and the
       read completes with the right data.
   * - ``pwr_retention``
     - RETENTION from ON and from WAYS_REDUCED with reads arriving.
     - ``pmu_active_o`` rises, nothing is answered, APB still works, the
       other state is denied, and the wake serves the reads.
   * - ``pwr_maint_held``
     - ``MAINT_CMD`` written in RETENTION (by address, from ON, and by
       partition, from WAYS_REDUCED) and in OFF (full flush).
     - While the slice rests, ``MAINT_CMD.busy`` and ``STATUS.maint_busy``
       read 1, ``IRQ_STATUS[3]`` stays clear and memory sees no write. After
       the wake the operation runs with the usual checks, and after OFF it
       writes nothing and every line misses.
   * - ``pwr_reset_drain``
     - A reset of the domain while the drain for WAYS_REDUCED is writing,
       with the PMU request held through it.
     - An APB read of ``STATUS`` in the first cycle after reset completes
       with at most one wait state, and the request is answered after the
       sweep.
   * - ``pwr_drain``
     - Half the ways of every set dirty, then WAYS_REDUCED under reads of
       the other ways.
     - The drain target of section 5.
   * - ``pwr_random``
     - Random legal PMU sequences on every slice under cluster traffic (the
       I/O agent is idle).
     - Every answer against the table where the testbench can decide
       idleness (a memory transfer pending, or 200 quiet cycles before the
       request), and the checks of section 2.
   * - ``pwr_gated``
     - 4,000 cluster operations on the pool of ``top_random`` widened to
       1,024 lines, with six more lines in one set of every bank, then in one
       set of every bank of every slice that no pool line falls in, eight
       new lines read one at a time.
     - The gated-way target of section 5. Each directed line misses and
       takes the lowest invalid way outside groups 2 and 3, so the eight
       write exactly ways 0 to 7. Over the whole mix the gated macros see no
       enable and every ungated macro at least one. After the random part
       the test prints, per bank, the sets and the highest way written and
       the ungated macros still without an enable.
   * - ``pwr_bank_idle``
     - Cluster traffic at 20 % load, as a four-slice average.
     - The bank clock-enable target of section 5, and the snoop-engine and
       memory-port gate figures.
   * - ``pwr_ways_reduced_hits``
     - WAYS_REDUCED gating groups 2 and 3 with 256 dirty lines in them, while
       every cluster reads lines of the ways that stay, all in sets of data
       bank 0, with at most five reads outstanding each so that no read is
       retried. Traffic stops 60,000 cycles after the request.
     - The accept comes within the drain target scaled to the build (6,000
       cycles at 256 sets).
   * - ``pwr_maint_off_flush``
     - Operation 4 written while the flush for OFF writes 512 dirty lines
       (memory writes of 1,500 cycles).
     - OFF accepted, the command held in OFF (``MAINT_CMD.busy`` and
       ``STATUS.maint_busy`` set, ``IRQ_STATUS[3]`` clear), and after the
       wake it ends only once ``STATUS.init_done`` is set, sets
       ``IRQ_STATUS[3]`` and writes nothing (Bolster-LLC Slice Interface
       Specification, section 9.1).
   * - ``maint_ops``
     - Each of operations 1 to 4 under cluster and I/O traffic on other
       lines, a command written while busy, and operation 5.
     - Memory against the reference model, the lines affected read again
       from memory, the command written while busy ignored, and operation 5
       starting nothing.
   * - ``maint_flush_done_mem``
     - Operation 4 over 256 dirty LLC lines, 96 lines held in M and 64 held
       in S by two clusters each, with memory writes of 800 cycles.
     - In the cycle ``irq_o`` rises for the operation (``IRQ_ENABLE[3]``),
       memory holds the latest value of every line, no cluster holds one,
       and no snoop or snoop answer of the slice is in the mesh.
   * - ``top_maint_bringup``
     - At full size, operations 1 to 4 on four slices over dirty LLC lines
       from full I/O writes and clean lines held by clusters.
     - ``PART_OCC`` after each operation (down by one by address, down by
       set and way, zero for the flushed partition and unchanged for the
       others, zero after the full flush), ``IRQ_STATUS[3]``, the memory
       contents and the clusters' states.
   * - ``scrub_off_pending``
     - The scrub at an interval of 1 on slice 0 with 128 lines written
       before each of eight rounds of OFF and ON.
     - After each wake, logs 0 and 1 are empty and the data array is not read
       before ``STATUS.init_done`` is seen set, because the sweep touches
       only the tag and SF arrays and no request is admitted before it ends.
   * - ``scrub_retry_storm``
     - ``scrub_random`` with the scrub at an interval of 1 in every slice,
       flips only in lines of the storm slice during the storm, and the
       storm's memory reads at 1,500 cycles.
     - Every RetryAck matched by one PCrdGrant, no resend retried, no
       requester left waiting for a grant or holding an unused one, and in no
       cycle a slice holding more trackers for resends than it has free
       (``held_cnt`` and ``free_cnt`` through the stage probe of section 5.1).

A ``MAINT_CMD`` write made while the slice is entering RETENTION or OFF is not
tested, because the testbench cannot place it inside the entry.

3.4 Datapath unit tests
-----------------------

The data array, the data buffer and the memory port are also tested alone,
each against a model written from its datasheet (Bolster-LLC Snoop Engine,
Data Array and Data Buffer, sections 3 and 4, and Bolster-LLC Memory Port and
Maintenance Engine, section 3).

The data array testbench (``dv/unit/data``) drives ``blr_data_array`` alone
against a model of the stored lines. It fills six rows of every way of every
bank with random lines, one in eight with a poisoned granule, and then sends
two reads per cycle (one for the data buffer, one for the WBB) while both
destinations are always ready, which keeps all four return buffers holding
lines. In that phase every bank with a line must be served within three
cycles (Bolster-LLC Snoop Engine, Data Array and Data Buffer, section 3.2). It
then flips one bit, two bits, or one bit of a poisoned granule through the RAM
model's backdoor, and runs reads and writes to three locations per bank under
random backpressure with light sleep after three idle cycles. Every line is
compared with the model (data of every granule not poisoned, and the poison
vector), every completion pulse must arrive in its lane on its cycle, and
every error report must match an expected one by set, way and type. The
arbitration is read through the array's internal return valid and pop
signals. Report syndromes are checked only to be nonzero, because the
testbench has no SECDED model of its own. Gated way groups and the early bank
wake are not exercised. The memory-port testbench ties ``mem_rd_i`` to zero,
so the read side is not exercised at unit level.

The tests are listed below.

.. list-table:: Datapath unit tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``data_array_s1``
     - The phases above, ending with 96 drain commands that each read one to
       four ways of a row. A write to one of the ways enters the same bank in
       the cycle of the drain command or one to three cycles before it, so
       the drain waits behind the write. Every drained line must reach its
       WBB entry with the data that the model holds when the queue takes the
       drain (the old line beside the write, the new one behind it), in way
       order. Seed 1.
   * - ``data_array_s2``
     - As ``data_array_s1``, seed 2.
   * - ``data_array_s3``
     - As ``data_array_s1``, seed 3.
   * - ``dbuf_s1``
     - A memory fill of all 112 lines, then 20,000 cycles of random clears,
       writes on the three write ports and reads on the three read ports over
       six lines, and 20,000 over all lines, then 64 reads requested in the
       cycle of a write to their line on every pair of ports. Every read must
       return the merge of section 4.2 of the writes taken before it, exactly
       two cycles after its handshake. Each DAT write must get one done
       pulse, in order, with its home ID and source, and a waiting write must
       be taken within three cycles. The model applies a DAT write at its
       done pulse. A line is cleared only when no access to it waits on a
       port, so some clears come before the done pulse of a DAT write to the
       line, and the run fails if none does. Seed 1.
   * - ``dbuf_s2``
     - As ``dbuf_s1``, seed 2.
   * - ``dbuf_strict``
     - As ``dbuf_s1`` with the rest of the port timing of section 4.3
       checked: each DAT done pulse two to six cycles after its handshake,
       DAT ready low for at most two cycles in a row, at most one array or
       memory write per bank and cycle and none in the cycle a
       ``FILL_SNOOP`` from the DAT port is written to that bank, and no read
       taken while an array or memory write to its line is requested or a
       DAT write to it awaits its done pulse.
   * - ``memport_wbb_s1``
     - 48 rounds in which lane 0 reserves an entry for a dirty LLC victim and
       lane 1 reserves the same line for a BI one to three cycles later. The
       BI lane must get the victim's entry, and memory must end with the
       BI's line, whether its copy reaches the entry before or after the
       victim line. Then 48 rounds with memory writes held, in which a drain
       lane names a line whose victim line waits unsent in its entry. The
       lane must get that entry, and exactly one memory write must carry the
       drained line. Seed 1.
   * - ``memport_wbb_s2``
     - As ``memport_wbb_s1``, seed 2.

3.5 Other unit tests
--------------------

The unit tests of the other units are described in their datasheets, as
listed below. All are in ``dv/tests.txt`` and run by ``make test``.

.. list-table:: Unit tests described elsewhere
   :header-rows: 1
   :widths: 24 40 36

   * - Unit
     - Tests
     - Description
   * - Common library
     - ``common_ram``, ``common_ram_macro``, ``common_fifo``, ``common_arb``,
       ``common_secded``, ``common_secded_256``, ``common_clock_reset``
     - Bolster-LLC Common Block Library, section 8
   * - Tag pipeline
     - ``tagpipe_*``
     - Bolster-LLC Tag Pipeline and Partitions, section 8
   * - Tracker table
     - ``tracker_*``
     - Bolster-LLC Tracker Table, section 9
   * - Power controller and array sleep
     - ``power_ctrl_s1``, ``power_ctrl_s2``, ``power_ctrl_s3``
     - Bolster-LLC Power Controller and Array Sleep, section 5

3.6 Review cases
----------------

The review cases of Bolster-LLC Design Review are reached by the tests below.

.. list-table:: Review cases
   :header-rows: 1
   :widths: 14 36 50

   * - Case
     - Test
     - Note
   * - DR-1
     - ``dir_dr1``, random tests
     - Stale data or a lost write shows in the read check.
   * - DR-2
     - ``dir_write_unique``
     -
   * - DR-3
     - ``dir_dr3``
     -
   * - DR-5, SR-4
     - ``dir_reset``, ``top_random_reset``
     -
   * - DR-6
     - ``dir_dr6``
     -
   * - DR-8
     - ``dir_errors``
     -
   * - DR-11
     - ``top_hit_rate_hash1``, ``top_random_hash1``
     - Per-bank balance is printed by the hit test.
   * - DR-12
     - ``top_miss_rate``, ``dir_retry``
     -
   * - DR-15
     - ``dir_dr15``
     -
   * - DR-16
     - ``dir_dr16``
     - Likely but not forced (section 3).
   * - DR-17
     - ``dir_dr17``, ``dir_wbb_full``
     -
   * - SR-1, SR-2
     - ``dir_stash``, ``dir_stash_decline_outstanding_read``
     -
   * - SR-3
     - ``dir_sr3``
     - Likely but not forced (section 3).
   * - SR-5
     - ``maint_scrub``, ``scrub_random``
     - The write is sent 0 to 40 cycles after the flip with the scrub reading
       the line every 8 cycles, so a write queued behind a repair is likely
       but not forced. The ports cannot show which rounds had one.

4 Cover points
==============

Each four-slice test prints one ``COVER`` line per event below, counted by the
agents. At the end of every four-slice test the same counts are sampled into
the covergroup ``plan_cg`` (``dv/coverage/blr_cover_pkg.sv``), one coverpoint
per event named as below, and ``make coverage`` fails unless every event was
hit in at least one test of ``dv/tests.txt`` (section 10). A test that stops
before ``env.report()`` records none, and ``domain_reset`` counts from the
second reset.

=====================  ========================================================
Event                  Counted when
=====================  ========================================================
``snp_shared``         A cluster receives SnpShared
``snp_unique``         A cluster receives SnpUnique
``snp_stash``          A cluster receives SnpStash
``stash_pull``         A stash target pulls
``stash_decline``      A stash target declines
``write_back_cancel``  A snoop takes the data of an outstanding WriteBack
``clean_unique_data``  A CleanUnique is answered with CompData
``poison_delivered``   A CompData carries poison
``grant_shared``       A ReadShared is granted S
``retry_ack``          A RetryAck is received
``domain_reset``       The whole domain is reset
=====================  ========================================================

Every random test (``top_smoke`` and ``top_random*``) also prints one
``COUNT`` line per event below after its end check, and fails when any of them
is zero. The events are seen at the ports, as listed in the table below.

=====================  ========================================================
Count                  Counted when
=====================  ========================================================
``REQ_*``              A request of that type completes (seven counts,
                       ``REQ_READ_SHARED`` to ``REQ_STASH_WRITE``, requester
                       opcodes only)
``RETRY_ACK``          A requester receives RetryAck
``BI_SNOOP``           A slice sends a snoop with a home ID of 96 to 111
``WBB_FORWARD``        A CompData for a read carries the data of an AXI write
                       of the line that was still between W and the B handshake
                       at some time while the read was outstanding, and no AXI
                       read of the line was issued meanwhile
``AXI_ERROR``          The memory answers with an RRESP or BRESP error
=====================  ========================================================

``BI_SNOOP`` counts only BIs held in the BI table, because a BI held by a
reserved tracker uses a home ID below 96. ``WBB_FORWARD`` is inferred from the
ports. A read that the slice serves from the WBB before the entry's AXI write
starts is not counted, and a read that hits a line reallocated in the LLC
while an older copy is still being written would be counted. The count shows
that the case occurs, and the read check decides whether its data is right.

The stimulus is shaped to reach these counts on every fixed seed. Each random
test adds 24 lines of one set of one slice to its 96 hot lines, so that set
overflows both its 16 LLC ways and its 16 SF ways (dirty LLC victims, BIs, and
reads of lines still in the WBB). A quarter of the operations run as a storm
in which every cluster issues every cycle, with up to 8 requests outstanding,
to 160 lines of that slice, which exhausts its trackers. Each storm prints
``RESULT storm_slice`` with the storm slice's average trackers in use, the
share of cycles in which the normal class was closed, REQ flits per cycle, the
share of cycles with no REQ credit, and its RetryAcks, from the stage counters
of section 5.1.

A new request that finds no tracker waits at the REQ head for ``RETRY_WAIT``
cycles before it is retried, and hits alone do not keep the trackers taken
that long. A mesh that stalls 40 % of the time also delivers at most 0.6 REQ
flits per cycle, too few for the storm to exhaust the trackers. The storm of
every random test and of ``scrub_random`` therefore runs with memory reads of
1,500 cycles (``+storm_rd_lat=1500``), so that misses hold their trackers.
Clusters send Evict for 20 % of their clean drops (all of them in
``top_random_evict``), and the memory answers 2 % of reads and 0.3 % of writes
with an error (4 % and 0.8 % in ``top_random_err``).

5 Targets
=========

The targets are those of Bolster-LLC requirements, Targets. Each is measured by
the testbench in ``make test`` and printed on a ``RESULT`` line, and a test
whose figure misses its target fails. The throughput tests run at the 256-set
configuration with 32 KiB cluster caches (8 ways), which keeps private
capacity per slice in the proportion of 256 KiB at full size, a one-way fabric
latency of 8 to 10 cycles, 8 mesh-stop slots per outbound channel unless the
test sets 24, no backpressure, and clusters that drop clean lines silently.
The targets and the figures of the current RTL are listed below.

.. list-table:: Targets
   :header-rows: 1
   :widths: 30 14 22 34

   * - Target
     - Figure
     - Test and make target
     - Measured
   * - Read hits per cycle per slice, every line resident, 16 clusters
     - 0.85
     - ``top_hit_rate``, ``top_hit_rate_hash1`` (``make test``)
     - 1.000 per slice, met (second hash 0.996 to 1.000)
   * - Streaming read misses per cycle per slice, 100-cycle memory, full SF
     - 0.5
     - ``top_miss_rate``, ``top_miss_rate_slots24`` (``make test``)
     - 0.549 to 0.551, and 0.543 to 0.544 with 24 mesh-stop slots, met
   * - Both with Evict notices
     - Figure only
     - ``top_hit_rate_evict``, ``top_miss_rate_evict`` (``make test``)
     - 0.459 hits, 0.541 misses (worst slice)
   * - A read hit enables one data macro, a miss none before the fill (full
       size)
     - 1 and 0
     - ``dir_energy`` (``make test``)
     - 1 and 0, met, also for a hit that snoops a clean unique holder
   * - Data-bank clock enables off at 20 % load
     - 0.70
     - ``pwr_bank_idle`` (``make test``)
     - 0.813 or more, met
   * - Enables of gated ways with 8 ways gated
     - 0
     - ``pwr_gated`` (``make test``)
     - 0, met
   * - Snoop-engine and memory-port clock gates off at 20 % load
     - Figure only
     - ``pwr_bank_idle`` (``make test``)
     - 0.31 to 0.32 and 0.41 to 0.49 of core cycles
   * - Drain of 8 dirty ways at 256 sets, at most 48 writes in flight, hits
       to the other ways at half their unloaded rate
     - 2,048 lines in 6,000 cycles
     - ``pwr_drain`` (``make test``)
     - 4,552 cycles, 48 writes, ratio 0.520, met
   * - Drain of 8 dirty ways at full size, same conditions
     - 16,384 lines in 48,000 cycles
     - ``pwr_drain`` (``make drain-full``)
     - 36,272 cycles, 48 writes, ratio 0.516, met on the RTL before this
       release's changes and not rerun

The drain target is measured at full size by ``make drain-full``, which runs
``pwr_drain`` alone on the 2,048-set four-slice build in about ten minutes and
is not part of ``make test``. The test takes its line count (half the ways of
every set) and its cycle budget (48,000 scaled by the set count) from the
build, so the 256-set run in ``make test`` is the same test at an eighth of
the size.

The data-array enables are read from the counters of every ``blr_ram_sp``
instance that is 576 bits wide (a data way group), through a module bound to
the wrapper. It copies the counts whenever they change, because the wrapper's
clock is the gated bank clock, and ``dir_energy`` fails if no wrapper is
found. One enable is counted per logical data macro.

5.1 Stage counters
------------------

The throughput tests also print, per slice, how busy each stage was over the
measurement window (``RESULT stage_slice``, ``occupancy_slice``,
``credit_zero_slice``, ``admission_slice``, ``tracker_states_slice`` and
``replay_causes_slice``). Two testbench modules count them. ``blr_perf_probe``
is bound into every ``blr_slice`` and ``blr_perf_entry_probe`` into every
``blr_tracker_entry``, both from ``blr_tb_top``. They read the internal
signals below, named from the ``blr_slice`` scope. A renamed signal stops the
build of the four-slice testbench, and a window in which a slice counted no
cycle is a test error.

.. list-table:: Stage counters
   :header-rows: 1
   :widths: 26 44 30

   * - Figure
     - Signals
     - Counted
   * - ``pick``, ``pass``, ``replay``
     - ``pick.valid``, ``pass_result.valid``, ``.replay``, ``.wake_res``
     - Cycles with a pick in P1, P5 results without and with replay, replays
       by cause
   * - ``alloc``, ``alloc_stall``
     - ``alloc_valid``, ``alloc_ready``
     - Allocations, and cycles with a request offered and not taken
   * - ``req_flit``, ``dat_flit``
     - ``req_valid_i``, ``dato_valid_o``
     - REQ flits accepted, DAT flits sent
   * - ``comp_data_hdr``, ``comp_data_stall``
     - ``comp_data_valid``, ``comp_data_ready``
     - CompData headers taken by the egress, and held back
   * - ``trk_rsp_stall``, ``bank_read_cmd``
     - ``trk_rsp_valid``, ``trk_rsp_ready``, ``u_tag_pipe.bank_cmd_valid_o[0]``
     - Tracker responses held back, bank reads queued by P5
   * - ``trackers``, ``mem_reads``, ``bank_q``
     - ``free_cnt``, ``mem_rd_free``,
       ``u_data_array.g_bank[b].u_bank.queue_count``
     - Average trackers in use, memory read slots in use, bank-queue entries
   * - ``credit_zero`` in
     - ``link_q`` of ``u_ingress.u_req.g_lane[0].u_credit`` (the new REQ
       lane), ``u_ingress.g_rsp[l].u_rsp.u_credit`` and
       ``u_ingress.u_dat.u_credit``
     - Cycles in which the sender holds no credit (for REQ, no new-lane
       credit)
   * - ``credit_zero`` out
     - ``count_q`` of ``u_egress.u_snp_credit``, ``u_rsp_credit`` and
       ``u_dato_credit``
     - Cycles in which the slice holds no credit
   * - ``admission``
     - ``trk_wait``, ``u_ingress.u_req.u_retry.class_ok``,
       ``u_ingress.u_req.u_retry.owed_o``, ``held_cnt``, ``evt_retry``,
       ``evt_pcrd_grant``, ``snp_valid_o``, ``rsp_valid_o``,
       ``u_tracker_table.bi_entry_free``
     - Cycles with a sleeping pass, with the normal class closed and with
       credits owed, the average of held credits and of BI entries in use, and
       RetryAck, PCrdGrant, SNP and RSP flits
   * - ``tracker_states``
     - ``state_q`` of every ``blr_tracker_entry``
     - Average trackers in each state

6 Limits of the checks
======================

The checks leave the items below open. Bolster-LLC Known Issues, section 5,
lists the weaknesses of the testbench and checks in full.

* The full-size drain (``make drain-full``) runs outside CI, so only its
  256-set form guards against a regression in ``make test``, and its hit
  ratio leaves little margin over the target.
* The model accepts any prefix of the pending writes. It does not learn the
  acceptance order of a write relative to a read whose requests overlap, so a
  read served before a write that it should follow is not detected while the
  write's Comp is still in flight.
* Poison is checked as possible, not as required. A line that lost its poison
  is not detected unless a directed test checks it.
* Every cluster store is placed ahead of every pending write. A slice whose
  write pass leaves a holder in E or M lets that holder store after the write,
  which the order cannot show. The holders check at the write's Comp and the
  single-writer check catch it while the holder keeps the line.
* Presence is checked only through single writer, read data, the snoop
  target check and the presence check of section 2.3. A snoop to a cluster
  that held the line once but that the SF should no longer list is not
  flagged.
* Several writes to one line are tested only in ``dir_write_unique``, without
  Retry.
* The skipped-read bound and the settled check run only in ``final_check``,
  so the power and scrub tests that compare their own rows end without them.

7 Results
=========

Every test of ``dv/tests.txt`` passes in ``make test`` except those named in
``dv/known_failures.txt``, which Bolster-LLC Known Issues, section 1, lists
with their reasons. The tests below were also run on the RTL before the fix
that each of them aims at, to show that they can fail.

.. list-table:: Tests run on the RTL before their fix
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Result on the RTL before the fix
   * - ``pwr_maint_off_flush``
     - Fail: ``MAINT_CMD.busy`` and ``STATUS.maint_busy`` read 0 in OFF, and
       ``IRQ_STATUS[3]`` stays clear after the wake, so the command was
       dropped.
   * - ``maint_flush_done_mem``
     - Fail: 39 of 416 lines not in memory in the cycle of the interrupt.
   * - ``scrub_off_pending``
     - Fail: ``blr_maint`` stops the run with its assertion
       ``ScrubNotInSweep``, before the testbench's own checks.
   * - ``pwr_ways_reduced_hits``
     - Pass. The stimulus did not keep a bank busy long enough to show the
       unbounded wait.
   * - ``scrub_retry_storm``
     - Pass. The same-cycle race of a repair and a grant did not occur.

8 Mutant rows
=============

The mutant table (``mutants/table.csv``) holds one-line faults in the RTL.
They are deliberate test bugs, and each is applied only to a copy of the tree
under ``build/mutants``, never to the product. ``make mutants`` runs every row
of the units listed in ``mutants/enabled.txt`` against the catching test named
in the row, and a unit is listed only when its own tests pass and every row is
killed, gone, proved equivalent or waived. The results are defined below.

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 18 82

   * - Result
     - Meaning
   * - ``KILLED``
     - The catching test failed on the copy, through a testbench check, a
       design assertion or the testbench's cycle limit.
   * - ``GONE``
     - The row's line is no longer in the file, either at its line number or
       as exactly one line with the same text.
   * - ``SURVIVED``
     - The test passed. The row then fails the run unless it is waived with
       a reason in ``mutants/waived.txt`` or proved equivalent by
       ``mutants/proofs/prove.sh``.
   * - ``BUILD-ERROR``, ``TIMEOUT``, ``NOTEST``
     - Not a kill. The row fails the run unless it is listed in
       ``mutants/known_survivors.txt`` and in Bolster-LLC Known Issues.

8.1 Drawing
-----------

Rows are drawn by ``mutants/draw.py``, which is the generator of the table
and only appends to it. Candidate lines are shuffled with ``shuf`` from a
fixed random source, and each drawn line gets the first operator of a fixed
list that applies to it (comparison, logic and bit operators, constants,
``+ 1`` and inversions). Half of the rows of a draw come from control logic.
Assertions and cover points are not drawn, and neither is a line whose text
occurs more than once in its file, because a row whose line has moved is found
by its text. ``--files`` limits a draw to the named files and line ranges.

A row keeps the line text of its draw. When the line moves, only its line
number and its catching test may be updated. When the line is rewritten, the
row stays in the table and reports ``GONE``, and a new fault on the new text
comes only from a later draw, as a new row. The table keeps at least 30 rows
whose lines are present.

Rows M32 to M40 were drawn with the two commands below. The maintenance
ranges take the job start (the operation decode, the sweep and the drain and
flush start), the job end and the done flags. The set walk and the pick
output are left out, so no row tests the walk.

.. code-block:: text

   python3 mutants/draw.py --count 5 --files rtl/power/blr_power_ctrl.sv:80-339 rtl/power/blr_power_sleep.sv:33-71
   python3 mutants/draw.py --count 4 --files rtl/maint/blr_maint.sv:69-115,221-274,292-294

8.2 Results
-----------

The results of ``make mutants`` are listed below. The change of each row is
given in ``mutants/table.csv``. A row is named against a unit test where that
test catches it, because a unit test needs no four-slice build.

=====  ========================  ============================  ========
Row    Module                    Test or proof                 Result
=====  ========================  ============================  ========
M01    ``blr_tracker_entry``     ``prove.sh``                  Proved
M02    ``blr_tracker_pick``      ``tracker_random_1``          Killed
M03    ``blr_tag_pipe_decide``   ``tagpipe_random_s1``         Killed
M04    ``blr_snoop_issue``       ``top_smoke``                 Waived
M05    ``blr_slice``             ``top_smoke``                 Gone
M06    ``blr_tracker_chain``     ``tracker_random_1``          Killed
M07    ``blr_ram_1r1w``          ``common_ram``                Killed
M08    ``blr_snoop_collect``     ``top_smoke``                 Killed
M09    ``blr_tracker_chain``     ``tracker_random_1``          Killed
M10    ``blr_data_array``        ``data_array_s1``             Killed
M11    ``blr_tracker_pick``      ``tracker_random_1``          Killed
M12    ``blr_tracker_alloc``     ``tracker_random_1``          Killed
M13    ``blr_tracker_entry``     ``prove.sh``                  Proved
M14    ``blr_tracker_bi_entry``  ``tracker_bi_place``          Killed
M15    ``blr_tag_pipe_decide``   ``tagpipe_random_s1``         Killed
M16    ``blr_tracker_entry``     ``prove.sh``                  Proved
M17    ``blr_tracker_chain``     ``tracker_random_1``          Killed
M18    ``blr_tag_pipe``          ``tagpipe_random_s1``         Killed
M19    ``blr_tracker_entry``     ``tracker_dr1``               Killed
M20    ``blr_data_array``        ``data_array_s1``             Killed
M21    ``blr_partition``         ``top_smoke``                 Killed
M22    ``blr_tracker_chain``     ``tracker_random_1``          Killed
M23    ``blr_tracker_entry``     ``tracker_exhaust``           Killed
M24    ``blr_mem_wr``            ``prove.sh``                  Proved
M25    ``blr_ingress_dat``       ``top_smoke``                 Killed
M26    ``blr_tracker_entry``     ``tracker_random_1``          Killed
M27    ``blr_ram_sp``            ``common_ram``                Waived
M28    ``blr_secded_dec``        ``common_secded``             Killed
M29    ``blr_data_bank_queue``   ``data_array_s1``             Killed
M30    ``blr_mem_rd``            ``memport_wbb_s1``            Killed
M31    ``blr_mem_wbb``           ``dir_wbb_full``              Killed
M32    ``blr_power_ctrl``        ``power_ctrl_s1``             Killed
M33    ``blr_power_ctrl``        ``power_ctrl_s1``             Killed
M34    ``blr_power_sleep``       ``power_ctrl_s1``             Killed
M35    ``blr_power_ctrl``        ``power_ctrl_s1``             Killed
M36    ``blr_power_ctrl``        ``power_ctrl_s1``             Killed
M37    ``blr_maint``             ``maint_unit_ops_sweep``      Killed
M38    ``blr_maint``             ``maint_unit_ops_flush_s1``   Killed
M39    ``blr_maint``             ``maint_unit_ops_flush_s1``   Gone
M40    ``blr_maint``             ``maint_unit_ops_sweep``      Killed
=====  ========================  ============================  ========

Of the 40 rows, 32 are killed, four are proved equivalent, two are waived with
their reasons in ``mutants/waived.txt``, and two are gone, so 38 rows have
their line. M31 was drawn in place of M05, and no row replaces M39, whose job
end is now written around the ``settled`` flag. The proof method and its
limits are given in ``mutants/proofs/README.md``, and the proof starts
unreset registers at zero in both copies. The failures recorded for the rows
of the data array, the memory port, the power controller and the maintenance
engine are listed below.

.. list-table:: Recorded failures
   :header-rows: 1
   :widths: 8 46 46

   * - Row
     - Change
     - Failure seen
   * - M10
     - The data array's return arbiter never advances, so the banks are
       served in fixed priority.
     - Return wait bound. ``top_smoke`` passes with the row.
   * - M20
     - A granule is returned poisoned only when the decoder finds a double
       error and the stored poison is set.
     - Poison compare of the buffer and WBB lines. ``ecc`` kills it too.
   * - M24
     - An extra iteration ``t = Trackers`` of the ``g_retire`` loop in
       ``blr_mem_wr``, which writes outside ``retire_onehot``.
     - Survives ``top_smoke``, proved equivalent with ``abc scorr; pdr``.
   * - M29
     - The bank queue reports a head exactly when it is empty.
     - ``top_smoke`` kills it too.
   * - M30
     - The memory port's AR request is raised for every slot that is not
       waiting to send its AR.
     - The memory model sees AXI reads that no slot requested. ``top_smoke``
       kills it too.
   * - M31
     - The WBB match reports a hit only when every entry holds the line.
     - The read behind Y's second write-back is not done within 3,000
       cycles. It survives ``dir_dr17`` and ``memport_wbb_s1``.
   * - M32
     - Controller reset polarity inverted.
     - ``PgateOnlyOff`` in cycle 3, because reset leaves the flops at random
       values.
   * - M33
     - A request for the current state is neither accepted nor denied.
     - First request for ON not accepted after the sweep.
   * - M34
     - The macros never sleep while ``PWR_CFG[15:8]`` is not 0, and sleep
       when it is 0.
     - Sleep high where the idle-count model has it low.
   * - M35
     - No ``init_req_o`` pulse in OFF to ON.
     - No answer to ON from OFF within the answer limit.
   * - M36
     - ``init_req_o`` high in every cycle.
     - Initialization request outside OFF to ON.
   * - M37
     - The sweep start never clears its pending flag.
     - A ``PASS_INIT`` pass offered while ``init_done`` is high, in cycle
       389, because the sweep starts again after it ends.
   * - M38
     - The flush-done flag is set while no flush is requested.
     - ``flush_done`` high as soon as the flush is requested, in cycle 389,
       with 789 lines left.
   * - M40
     - The sweep never sets ``init_done``.
     - ``init_done`` still low 9 cycles after every set was initialized, in
       cycle 393.

9 Formal Proofs
===============

``make formal`` runs ``formal/run.sh``, which proves properties of small units
with SymbiYosys, up to four proofs at a time and no more than the machine's
cores (``FORMAL_JOBS``). Each proof reads the RTL with Yosys ``read_slang``
and the define ``BLR_NO_SVA``, because Yosys takes no implication or sequence,
and binds a checker from ``formal/`` whose properties are each one expression.
A harness module per unit holds reset in the first cycle, leaves every other
input free and states the assumptions on the unit's neighbours. The same
checkers are bound in simulation, where each property is a ``BLR_ASSERT`` of
the same expression. The run fails when a proof does not pass, when sby gives
no verdict or runs past 900 s (``FORMAL_TIMEOUT``), or when the design holds
another number of assertions than the proof's line in ``formal/run.sh``
expects, so that a property dropped by the front end is caught.

The FIFO and the inbound credit counter take their sizes as parameters. The
node width of the Retry logic, the tracker and BI entry counts of the hazard
chains and the entry count of the WBB are package constants, so ``blr_pkg``
takes the defines ``BLR_NODE_W``, ``BLR_TRACKERS``, ``BLR_BI_ENTRIES`` and
``BLR_WBB_ENTRIES``. They default to the slice's values (6, 96, 16 and 16),
and the slice is built without them. This is the only RTL change made for the
proofs.

9.1 Properties
--------------

The properties are listed below. Every property of a checker is also proved in
the proof of its unit.

.. list-table:: Checker properties
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Check
   * - ``FifoNoOverflow``, ``FifoNoUnderflow``
     - No push while full, no pop while empty.
   * - ``FifoCountExact``, ``FifoValidExact``
     - ``count_o`` and ``out_valid_o`` agree with a reference queue.
   * - ``FifoOrder``
     - While ``out_valid_o`` is high, ``out_data_o`` is the oldest entry of a
       shift-register reference queue. With ``FifoValidExact`` this also holds
       the output stable until it is popped.
   * - ``CreditSlotsConserved``
     - Slots still to be credited, credits at the sender and flits stored add
       up to the slot count.
   * - ``CreditSenderExact``, ``CreditQueueExact``
     - The credits at the sender equal the credit pulses less the accepted
       flits, and the stored count equals the accepted flits less the
       dequeued ones.
   * - ``EgressCreditExact``, ``EgressAvailableExact``
     - The outbound counter equals the credits returned less the credits
       taken, counted one bit wider, so a wrap is caught.
   * - ``RetryCreditsExact``
     - For every node and class, the owed and the granted credits add up to
       the RetryAcks less the resends that used a credit.
   * - ``RetryHeldExact``, ``RetryHeldBounded``
     - ``held_cnt_o`` is the sum of the granted credits and never exceeds
       ``TRACKERS``.
   * - ``RetryGrantOwed``
     - A PCrdGrant goes only to a pair that is owed a credit.
   * - ``RetryGrantWait``
     - A pair that passes its class test while the egress takes grants is
       passed over by fewer grants than there are pairs (8 at 4 nodes, 128 in
       the slice) before its own PCrdGrant.
   * - ``RetryGrantWithin`` (harness only)
     - With the tracker assumption of section 9.2, every pair that is owed a
       credit gets its PCrdGrant after waiting at most 7 cycles at 4 nodes.
   * - ``ChainOneActive``
     - No two live nodes of one line are active.
   * - ``ChainArrivalOrder``
     - A request is never active while a request of its line that was live
       when it joined has not retired.
   * - ``ChainRetireActive``
     - Only live, active nodes retire.
   * - ``ChainLinksOnLine``, ``ChainOnePredecessor``,
       ``ChainHeadNoPredecessor``, ``ChainOneTail``, ``ChainAheadLinked``
       (proof only)
     - Induction lemmas: links stay on their line, each node has at most one
       predecessor, a node is active exactly when it has none, one tail per
       line, and every request ahead of a request precedes it along the
       links. They walk every chain, which is too slow for the full table in
       simulation, where the unit's own chain assertions stand in.
   * - ``WbbOneEntryPerLine``
     - No two allocated WBB entries hold one line address (Bolster-LLC Design
       Review, DR-17).

9.2 Assumptions
---------------

The harnesses assume the following of each unit's neighbours.

.. list-table:: Proof assumptions
   :header-rows: 1
   :widths: 26 74

   * - Unit
     - Assumption
   * - ``blr_fifo``
     - None.
   * - ``blr_ingress_credit``
     - The queue dequeues only a flit that it holds.
   * - ``blr_egress_credit``
     - The mesh stop has 31 slots, the most the slice can count, and returns a
       credit only for a free slot. The egress takes a credit only while one
       is available.
   * - ``blr_ingress_retry``
     - The head either gets RetryAck or uses a credit in a cycle. No RetryAck
       while its pair's owed count is at its maximum. A resend uses a credit
       only when its pair holds one. ``free_cnt_i`` is at most ``TRACKERS``.
   * - ``blr_ingress_retry``, trackers freed
     - In addition, trackers are freed fast enough that ``free_cnt_i``
       exceeds ``held_cnt_o`` plus ``RSVD_TRACKERS``, plus one while
       ``wait_new_i`` shows a new request held back by the tracker table, in
       every cycle, ``trk_wait_i`` is low, ``run_i`` is high and the egress
       takes every PCrdGrant at once. In the other proof ``wait_new_i`` is
       free.
   * - ``blr_tracker_chain``
     - A request joins in a free tracker and a BI in a free node, with two
       different IDs when both arrive in one cycle. Only active nodes are
       done. Two line addresses stand for every line.
   * - ``blr_mem_wbb``
     - No two valid lanes (the two P5 lanes and the 16 drain lanes) carry one
       line in a cycle, and no two valid lanes end on one entry
       (``wbb_rsv_idx_o``, ``wbb_drain_idx_o``). The unit asserts both in
       simulation (``LaneLinesDiffer``, ``LaneEntriesDiffer``). Every other
       input is free, including the copy, fill, forward and B ports, and line
       addresses keep their full width.

9.3 Results
-----------

The proofs of ``make formal`` and their results are listed below. Times are
wall-clock on the shared 8-core build machine under load, the two Retry
proofs from the ``make formal`` stage of ``.ci/run`` and the others from
earlier ``make formal`` runs.

.. list-table:: Proof results
   :header-rows: 1
   :widths: 18 24 14 14 10 10 10

   * - Proof
     - Unit and size
     - Engine
     - Depth
     - Result
     - Time (s)
     - In simulation
   * - ``fifo_depth3``, ``fifo_depth4``
     - ``blr_fifo``, 2 bits wide, 3 and 4 entries
     - abc pdr
     - Unbounded
     - Pass
     - 2, 3
     - ``Fifo...``, ``common_fifo`` and top level
   * - ``ingress_credit_slots8``, ``ingress_credit_slots16``
     - ``blr_ingress_credit``, 8 and 16 slots (the slice's sizes)
     - abc pdr
     - Unbounded
     - Pass
     - 3, 7
     - ``Credit...``, top level
   * - ``egress_credit``
     - ``blr_egress_credit``, 5-bit counter, 31 mesh slots
     - abc pdr
     - Unbounded
     - Pass
     - 2
     - ``Egress...``, top level
   * - ``ingress_retry_nodes4``
     - ``blr_ingress_retry``, 4 nodes (8 pairs)
     - smtbmc yices
     - k-induction, 12
     - Pass
     - 424
     - ``Retry...``, top level
   * - ``ingress_retry_nodes4_freed``
     - As above, trackers freed (section 9.2), with ``RetryGrantWithin``
     - smtbmc yices
     - k-induction, 12
     - Pass
     - 376
     - ``RetryGrantWait`` stands in
   * - ``tracker_chain_nodes4``
     - ``blr_tracker_chain``, 3 trackers and 1 BI entry, with the lemmas
     - abc pdr
     - Unbounded
     - Pass
     - 37
     - ``Chain...``, tracker unit tests
   * - ``tracker_chain_nodes6_bmc``
     - ``blr_tracker_chain``, 4 trackers and 2 BI entries
     - smtbmc bitwuzla
     - Bounded, 6 cycles
     - Pass
     - 22
     - ``Chain...``, tracker unit tests
   * - ``mem_wbb_entries2``
     - ``blr_mem_wbb``, 2 entries, 18 lanes, full line address
     - smtbmc yices
     - k-induction, 2
     - Pass
     - 65
     - ``WbbOneEntryPerLine``, top level

The two Retry proofs are the longest and can reach the 900 s limit on a loaded
machine, which fails the target. The chain proof is unbounded only at four
nodes, because PDR at five and six nodes and a bounded run past 6 cycles at
six nodes did not finish within minutes. The WBB proof is unbounded only at 2
entries, because at 3 and 4 entries neither induction, PDR nor a bounded check
finished within 10 minutes, and at 16 the RAM macro has no model in the proof.
The WBB's entry count is the only size reduced. Without its same-line
assumption the WBB proof fails in its fourth cycle, because two lanes that
carry one line take two entries, which shows that the property can fail.

9.4 Checkers in simulation
--------------------------

The checkers are bound by the file lists of existing tests, so they run in
those tests with no change to the testbenches. ``blr_fifo_check`` is bound in
``dv/unit/common/fifo.f`` and ``dv/top.f``. The credit, Retry and WBB checkers
are bound in ``dv/top.f``, which ``dv/top256.f`` includes, so they run in
every four-slice test. ``blr_tracker_chain_check`` is bound in
``dv/unit/tracker/tracker_tb.f`` only, at 96 trackers and 16 BI entries,
because it compares every pair of the 112 nodes in every cycle. The cost of
the checkers in simulation time is not measured.

9.5 Limits
----------

The proofs leave the following open.

1. The hazard chains are proved for every depth only at four nodes (three
   trackers and one BI entry). Six nodes (four trackers and two BI entries)
   are checked by bounded model checking to a depth of 6 cycles only.
2. ``RetryGrantWait`` bounds the wait only over cycles in which the pair
   passes its class test. A normal-class pair whose test fails while
   eviction-class pairs are granted can see the round-robin pointer pass it,
   and then waits another round. No bound on the whole wait is proved without
   the tracker assumption of section 9.2, and by this reasoning none holds if
   the normal class test keeps failing at the moment the pointer reaches the
   pair.
3. That a PCrdGrant never leaves two clusters able to write one line cannot
   be stated on the Retry unit, because a grant carries a credit and no line.
   Write permission comes from the pass of the line's active transaction, for
   which ``ChainOneActive`` is the part proved here.
4. ``WbbOneEntryPerLine`` is proved for every depth only at 2 entries. It
   rests on the lane rules that the harness assumes, which are checked only
   by the unit's own assertions in simulation. That no WBB entry is lost is
   not proved.
5. Tracker allocation (``blr_tracker_alloc``) and the BI table and its
   overflow slots (``blr_tracker_bi_table``) are not proved, so that trackers
   and BI entries are never lost or duplicated rests on their own assertions
   in simulation, and no harness states the rules of these units'
   neighbours.
6. The FIFO's ready and valid rules are proved, and no other handshake is.

10 Coverage
===========

``make coverage`` measures the line and branch coverage of the RTL under
``rtl/`` and the cover points over every test in ``dv/tests.txt``. Every
simulation is built with Verilator's ``--coverage-line`` option, which also
places the branch points, and ``--coverage-user``, and every test writes its
own data file (``+verilator+coverage+file``). ``verilator_coverage`` merges
the files, and ``dv/coverage/report.py`` reads the merged file and prints the
figures per unit (folder of ``rtl/``) and overall, with every cover point and
cover property by name and count. ``make test`` runs on the same instrumented
builds, so in CI the coverage stage only merges and reports. Run alone,
``make coverage`` first runs the test list, and only the data files count,
not whether the tests passed.

The figures are defined below.

.. list-table:: Coverage figures
   :header-rows: 1
   :widths: 24 76

   * - Figure
     - Counted
   * - Lines
     - Each source line in the span of a Verilator line point (a statement
       of an ``always`` block, function or task, and of each arm below). A
       line is covered when any point over it was reached in any instance of
       any test. Declarations and continuous assignments carry no line
       point, so they are not counted.
   * - Branches
     - Each arm of an ``if`` (with the implicit ``else`` of an ``if`` that
       has none), each ``case`` item and each operand of ``?:``. An arm is
       covered when it was taken in any instance of any test.
   * - Test-plan cover points
     - The bins of ``plan_cg`` (section 4), one per event.
   * - RTL cover properties
     - Every ``BLR_COVER`` property, with the parameterized copies of a
       module counted together.

The targets are 90 % of the lines and 90 % of the branches of ``rtl/`` as a
whole, and every cover point hit. ``make coverage`` fails below either figure,
on a missed cover point, when a listed test left no data file, or when a data
file has a line that it cannot read. A miss passes only when
``dv/coverage/known_shortfalls.txt`` lists it with its measured figure and
reason, and Bolster-LLC Known Issues names it. A listed test that stops on an
RTL assertion before ``$finish`` writes no data file. It passes only when the
same file lists it as ``data:`` with the test's name, and its coverage is then
not counted. Verilator places a line point only on procedural statements, so
most of the datapath, written as continuous assignments, is measured only
through the arms of its ``?:`` operators. Expression, toggle and FSM coverage
are not measured.

Lines left out of the figures are listed in ``dv/coverage/exclusions.txt``,
each with its reason. They are of the three kinds below.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 36 64

   * - Lines
     - Reason
   * - ``index_mask()`` of ``blr_onehot_to_bin``, ``row_mask()`` of
       ``blr_secded_enc`` and ``blr_secded_dec``
     - Constant functions that set a localparam at elaboration and are never
       called while the model runs.
   * - Arms ending in ``return`` in ``err_class()`` and ``writable()`` of
       ``blr_regs``, and in the checker functions of ``blr_mem_rd``,
       ``blr_mem_wbb``, ``blr_mem_wr`` and ``blr_tag_pipe_maint``
     - Verilator 5.052 never counts an arm whose body is a ``return`` in a
       function, also when it is taken, as a small example with a ``case``
       arm and an ``if`` arm showed. The checker functions are called only by
       assertions, and their arms are taken only when the assertion fails.
   * - ``double_rsv`` in ``blr_tracker_busy_way``
     - Set only when assertion ``OneLinePerWay`` fails.

10.1 Results
------------

``make coverage`` over ``dv/tests.txt`` gives the figures below.

.. list-table:: Coverage results
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured (``make coverage``)
   * - Lines of ``rtl/``
     - 90 %
     - 99.9 %, met
   * - Branches of ``rtl/``
     - 90 %
     - 99.7 %, met
   * - Test-plan cover points (section 4)
     - Every one hit
     - All 11 hit, met
   * - RTL cover properties
     - Every one hit
     - All 135 hit, met

The cover properties below are hard to reach through the slice's ports. They
are listed with the case that reaches each and the tests that hit it.

.. list-table:: Cover properties with their own tests
   :header-rows: 1
   :widths: 26 46 28

   * - Property
     - Case
     - Tests that hit it
   * - ``blr_ingress_dat.SkidFull_C``
     - DAT flits held in the skid buffer for several cycles in a row. The data
       buffer takes a write-data flit at once and a SnpRespData within three
       cycles, so the buffer fills only when SnpRespData arrives every cycle
       while array and memory fills keep the same data-buffer bank busy.
     - ``dir_dat_burst``
   * - ``blr_mem_wbb.VictimDropped``
     - A dirty LLC victim whose data-array read reaches its WBB entry after
       the snoop data of the same line, from the back-invalidation that the
       eviction sent, has already been written there.
     - ``memport_wbb_s1``, ``memport_wbb_s2`` (``dir_victim_after_bi`` does
       not reach it)
   * - ``blr_mem_wbb.DrainLaneRedirected``
     - A way drain that reads a dirty line which already holds a WBB entry,
       for example while the line's earlier write waits for its B response.
     - ``memport_wbb_s1``, ``memport_wbb_s2``, ``dir_drain_wbb_line``
   * - ``blr_data_bank.DrainBehindWrite``
     - A drain read of a line whose data write is still queued ahead of it in
       the same bank.
     - ``data_array_s1`` to ``data_array_s3``
   * - ``blr_dbuf_bank.ReadHeldByWrite``
     - A data-buffer read requested in the same cycle as a write to its line.
       The slice's ports give no control over that cycle.
     - ``dbuf_s1``
   * - ``blr_snoop_collect.TwoBadOneCycle``
     - Two snoop answers for home IDs with no snoop outstanding that reach
       the snoop engine in the same cycle.
     - ``dir_two_bad_snp``
   * - ``blr_ingress_req.HeadRspQueueFull_C``
     - A head due for RetryAck while the queue of head answers holds
       ``HEAD_RSP_DEPTH`` (4) flits that the egress cannot take, because the
       slice has no RSP credit left.
     - ``dir_head_rsp_full``

10.2 Code not reached
---------------------

The code below stays in the figures and cannot be reached, or is reached by no
test.

.. list-table:: Code not reached
   :header-rows: 1
   :widths: 16 30 54

   * - Unit
     - Lines
     - What reaches it
   * - maint
     - ``blr_maint.sv``, ``default`` arm of the scrub state
     - Nothing while the state holds one of its five encodings, so a test
       cannot reach it.
   * - power
     - ``blr_power_ctrl.sv``, ``default`` arm of the decode of the current
       power state
     - Nothing, because the arms above it list all four states of the 2-bit
       encoding, so a test cannot reach it.
   * - power
     - ``blr_power_ctrl.sv``, the implicit ``else`` in ``CTRL_QUIESCE``
     - A core that is idle while a data bank is still busy when the quiesce
       count expires. No test is written for it. The bank's queue is not
       visible at the ports, so a test could make the case likely by loading
       one bank with reads just before the PMU request, not force it.
