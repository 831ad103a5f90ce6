.. =============================================================================
   interface.rst : slice ports, protocol, registers and reset
   =============================================================================

=========================================
Bolster-LLC Slice Interface Specification
=========================================

1 Design
========

The slice is the home node for every 64-byte line that the requesters' address
hash sends it. It holds 2 MiB of data in 2,048 sets of 16 ways and tracks the 16
clusters' private L2 caches with an inclusive snoop filter (SF) of 2,048 sets by
16 ways. The LLC itself is non-inclusive: a line can sit in an L2 without sitting
in the LLC, and an LLC eviction never snoops a cluster. Requests arrive on a
credited four-channel fabric protocol, and misses and write-backs go to memory
through a 512-bit AXI4 manager port. Configuration, error logs and monitors sit
behind an APB4 port, and a four-phase handshake connects the slice to the PMU.

This document specifies what is seen at the ports and in the registers. The
internal design is described in Bolster-LLC Slice Microarchitecture and
Bolster-LLC Slice Unit Interfaces.

1.1 Parameters
--------------

The following values are fixed for the product. The layout configuration
builds the same RTL with 256 sets (``BLR_SETS=256``), which gives a 4K-entry SF.

=============================  ==============================================
Item                           Value
=============================  ==============================================
Physical address               48 bits, line address ``la`` = a[47:6] (42 bits)
Line                           64 bytes, 8 granules of 64 bits
Sets (``SETS``)                2,048 (256 in the layout configuration)
Set index                      ``la[SET_W-1:0] ^ h ^ (h >> 1)`` with
                               ``h = la[2*SET_W-1:SET_W]``, that is
                               a[16:6] ^ a[27:17] ^ a[27:18] at 2,048 sets
Tag                            ``la[41:SET_W]`` (31 bits at 2,048 sets)
LLC ways                       16, in 4 way groups (group g holds ways 4g to 4g+3)
SF                             ``SETS`` sets of 16 ways, same set index
Banks                          4, bank = set[1:0]
Trackers                       96 (home IDs 0 to 95), 4 of them reserved
Back-invalidation entries      16 (home IDs 96 to 111)
Clusters                       16, cluster index 0 to 15
Node ID                        6 bits
Requester TxnID                8 bits
Partitions                     32 (PartID 5 bits)
REQ in slots                   16 in the new lane, 8 in the priority lane
Retry wait (``RETRY_WAIT``)    32 failed cycles
RSP in slots                   8 per lane, 2 lanes
DAT in slots                   8
AXI outstanding                64 reads, 48 writes
Write-back buffer (WBB)        16 lines
=============================  ==============================================

The set index folds the next ``SET_W`` line-address bits in twice, once in
place and once shifted down by one bit, so that the lines a slice receives
spread over every set and bank whatever the requesters' slice hash. A plain
fold (``la[SET_W-1:0] ^ h``) is not enough. With a hash that XORs aligned
chunks of the address (for example two-bit chunks for four slices), the XOR
of the set index's chunks equals the slice number over any region of up to
``2^(2*SET_W)`` lines, so one slice reaches only a quarter of its sets at
256 sets and half of them at 2,048. The shifted term breaks that alignment.
For hashes that XOR chunks of two, three or four bits from la[0] up, and for
the plain-bit hashes la[1:0] and la[3:0], every slice reaches all its sets
once a region holds four lines per set and slice. A plain-bit hash on higher
bits (la[j+1:j], say) needs a region of ``2^(SET_W+j+2)`` lines with either
fold. Only in regions of one or two lines per set and slice can the new fold
reach fewer sets than the plain one, and then by a factor of two at most. The tag keeps ``la[41:SET_W]``, and the line address is rebuilt as
``{tag, set ^ t ^ (t >> 1)}`` with ``t = tag[SET_W-1:0]``.

Bytes and granules are little-endian throughout. Byte i of a line is at address
``{la, i[5:0]}`` and sits in data bits [8i+7:8i]. Granule g covers bytes 8g to
8g+7 (data bits [64g+63:64g]) and its poison bit is bit g of every poison field.

2 Ports
=======

Every port is synchronous to ``clk_i``. Inputs are sampled on the rising edge,
and outputs change only after the rising edge. The slice has one clock and one
reset and no other clock domain. The tables below list every top-level port of
``blr_slice``.

2.1 Clock, reset and strap
--------------------------

The clock, the reset and the node ID strap are listed below.

=================  ===  ==========  ================================================
Port               Dir  Width       Description
=================  ===  ==========  ================================================
``clk_i``          in   1           Slice clock, 384 MHz
``rst_ni``         in   1           Asynchronous active-low reset (section 12)
``node_id_i``      in   6           Home node ID of this slice. It is placed in the
                                    ``src_id`` of every outbound flit and must be
                                    stable from reset onwards.
=================  ===  ==========  ================================================

2.2 Fabric
----------

The fabric ports are listed below. Each flit is one packed struct from
``blr_pkg`` (section 4).

=====================  ===  ====================  ==========================================
Port                   Dir  Width or type         Description
=====================  ===  ====================  ==========================================
``req_valid_i``        in   1                     REQ flit valid
``req_flit_i``         in   ``req_flit_t`` (73)   Request
``req_crd_o``          out  2                     REQ credit return pulse, one per lane
                                                  (bit 0 new lane, bit 1 priority lane)
``snp_valid_o``        out  1                     SNP flit valid
``snp_flit_o``         out  ``snp_flit_t`` (63)   Snoop
``snp_crd_i``          in   1                     SNP credit return pulse
``rsp_valid_o``        out  1                     RSP out flit valid
``rsp_flit_o``         out  ``rsp_flit_t`` (33)   Response to a requester
``rsp_crd_i``          in   1                     RSP out credit return pulse
``rspi_valid_i``       in   2                     RSP in flit valid, one bit per lane
``rspi_flit_i``        in   2 x ``rspi_flit_t``   Snoop response or CompAck, one per lane
                            (2 x 18)
``rspi_crd_o``         out  2                     RSP in credit return pulse, one per lane
``dati_valid_i``       in   1                     DAT in flit valid
``dati_flit_i``        in   ``dati_flit_t``       Write data, CBWriteData or snoop data
                            (602)
``dati_crd_o``         out  1                     DAT in credit return pulse
``dato_valid_o``       out  1                     DAT out flit valid
``dato_flit_o``        out  ``dato_flit_t``       CompData
                            (553)
``dato_crd_i``         in   1                     DAT out credit return pulse
=====================  ===  ====================  ==========================================

2.3 AXI4 manager
----------------

The memory port is an AXI4 manager with 48-bit addresses, 512-bit data and
6-bit IDs. Every transfer is a single beat of one whole line. The ports and the
values of the constant fields are listed below.

=======================  ===  =====  ===============================================
Port                     Dir  Width  Description
=======================  ===  =====  ===============================================
``m_axi_awvalid_o``      out  1      Write address valid
``m_axi_awready_i``      in   1      Write address ready
``m_axi_awid_o``         out  6      Write ID, distinct among outstanding writes
``m_axi_awaddr_o``       out  48     Line-aligned byte address (bits [5:0] zero)
``m_axi_awlen_o``        out  8      Always 0
``m_axi_awsize_o``       out  3      Always 6 (64 bytes)
``m_axi_awburst_o``      out  2      Always 1 (INCR)
``m_axi_awcache_o``      out  4      Always 4'b0011
``m_axi_awprot_o``       out  3      Always 3'b000
``m_axi_wvalid_o``       out  1      Write data valid
``m_axi_wready_i``       in   1      Write data ready
``m_axi_wdata_o``        out  512    Line data
``m_axi_wstrb_o``        out  64     Always all ones
``m_axi_wlast_o``        out  1      Always 1
``m_axi_wuser_o``        out  8      Poison, bit g for granule g
``m_axi_bvalid_i``       in   1      Write response valid
``m_axi_bready_o``       out  1      Write response ready
``m_axi_bid_i``          in   6      Write response ID
``m_axi_bresp_i``        in   2      Write response (OKAY, SLVERR or DECERR)
``m_axi_arvalid_o``      out  1      Read address valid
``m_axi_arready_i``      in   1      Read address ready
``m_axi_arid_o``         out  6      Read ID, distinct among outstanding reads
``m_axi_araddr_o``       out  48     Line-aligned byte address
``m_axi_arlen_o``        out  8      Always 0
``m_axi_arsize_o``       out  3      Always 6
``m_axi_arburst_o``      out  2      Always 1 (INCR)
``m_axi_arcache_o``      out  4      Always 4'b0011
``m_axi_arprot_o``       out  3      Always 3'b000
``m_axi_rvalid_i``       in   1      Read data valid
``m_axi_rready_o``       out  1      Read data ready
``m_axi_rid_i``          in   6      Read data ID
``m_axi_rdata_i``        in   512    Line data
``m_axi_rresp_i``        in   2      Read response
``m_axi_rlast_i``        in   1      Must be 1
``m_axi_ruser_i``        in   8      Poison, bit g for granule g
=======================  ===  =====  ===============================================

2.4 APB4 register port
----------------------

The register port is an APB4 completer with a 12-bit byte address and 32-bit
data, clocked by ``clk_i``.

===================  ===  =====  ======================================================
Port                 Dir  Width  Description
===================  ===  =====  ======================================================
``apb_psel_i``       in   1      Select
``apb_penable_i``    in   1      Enable (access phase)
``apb_pwrite_i``     in   1      Write
``apb_paddr_i``      in   12     Byte address, bits [1:0] must be zero
``apb_pwdata_i``     in   32     Write data
``apb_pstrb_i``      in   4      Write strobes, all ones on a write
``apb_pprot_i``      in   3      Ignored
``apb_prdata_o``     out  32     Read data
``apb_pready_o``     out  1      Ready, at most one wait state per transfer
``apb_pslverr_o``    out  1      Error, valid with ``apb_pready_o``
===================  ===  =====  ======================================================

2.5 PMU and interrupt
---------------------

The power handshake and the interrupt are listed below. Section 10 gives the
handshake rules.

====================  ===  ===============  ==================================================
Port                  Dir  Width or type    Description
====================  ===  ===============  ==================================================
``pmu_req_i``         in   1                Power-state request, held until the answer drops
``pmu_state_i``       in   ``pwr_state_e``  Requested state, stable while ``pmu_req_i`` is high
``pmu_accept_o``      out  1                Request accepted, held until ``pmu_req_i`` drops
``pmu_deny_o``        out  1                Request denied, held until ``pmu_req_i`` drops
``pmu_active_o``      out  1                Flits wait while the slice is in RETENTION or OFF
``irq_o``             out  1                Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
====================  ===  ===============  ==================================================

3 Link layer and credits
========================

Every fabric channel carries a valid bit, a flit and a credit-return pulse in
the opposite direction. A flit is transferred in every cycle in which its valid
is high. There is no ready signal. A sender may send a flit only while it holds a
credit for that channel (for REQ in and RSP in, for that lane), and each flit
uses one credit. Each cycle in which a credit-return pulse is high returns
exactly one credit.

The inbound channels have the slot counts below. The slice returns one credit
per slot after reset, at most one per cycle per channel (and per lane on REQ in
and RSP in), and returns a further credit each time a slot is freed. The first
pulse of each channel and lane comes in the cycle after the initialization
sweep ends (the internal flag behind ``STATUS.init_done`` is set), and the
further reset credits of that channel or lane follow in consecutive cycles. The sender therefore holds every reset credit (16 new-lane
and 8 priority-lane REQ credits, 8 credits per RSP in lane and 8 DAT in
credits, less those it has spent) from 16 cycles after that on, plus the link
latency.

=======================  ===========  =========================================
Channel                  Slots        Use of the slots
=======================  ===========  =========================================
REQ in, new lane         16           Normal requests with ``allow_retry`` set
REQ in, priority lane    8            WriteBack, Evict and every request with
                                      ``allow_retry`` clear (section 5.7)
RSP in                   8 per lane   SnpResp and CompAck, on either lane
DAT in                   8            WriteData, CBWriteData and SnpRespData
=======================  ===========  =========================================

REQ in has one valid and one flit per cycle, and the lane of a request is set
by its opcode and ``allow_retry`` as the table gives. The sender keeps one
credit count per REQ lane and sends a request only while it holds a credit of
that request's lane. A WriteBack, an Evict or a resend is therefore never sent
on a new-lane credit, and a normal first send never on a priority-lane credit.
The two lanes travel as independent channels from the requester to the
slice: a request that holds a credit of its lane, or can get one, never waits
behind a request of the other lane at the requester, in the mesh or at the
mesh stop. Because the new lane's requests never hold a priority-lane slot, a
request that waits at the sender for a priority-lane credit then waits only
for requests of the priority lane. The order in which a sender offers its own
eviction requests and resends on the priority lane is free, so a resend can
wait at the sender behind eviction requests that fail at the slice, and the
slice sets no bound on that wait (section 13).

The following rules apply to credits.

1. No credit is returned while the slice is in reset or during the
   initialization sweep that follows it. The first credit return follows
   ``STATUS.init_done``.
2. Outbound credits (SNP, RSP out, DAT out) start at zero after reset. The mesh
   stop returns one credit per slot of its own buffers. The slice can count up to
   31 credits per outbound channel, so a partner must not give more.
3. The slice sends at most one flit per cycle on each outbound channel and only
   while it holds a credit for it.
4. Inbound RSP and DAT flits are always sunk without waiting for any other
   channel, because every one of them targets a home ID that reserved its
   resources before asking for it. Either REQ lane can back up while trackers
   are busy, and then the slice holds back that lane's credits instead of
   answering with RetryAck (section 5.7). The credits of the other lane are
   not held back by it.
5. Both RSP in lanes can carry a flit in the same cycle. Either lane can carry
   either opcode, and the slice places no order between the two lanes.
6. Credits are held by an always-on link front, so they survive the RETENTION
   and OFF states. Leaving RETENTION or OFF returns no extra credits.
7. A flit sent without a credit, or a request sent without a credit of its
   REQ lane, overflows the slice's buffer. The slice does not guard against it
   and the outcome is undefined.

The fabric delivers flits of different channels in any order. This
specification relies on no order between channels and no order within a
channel between different sources.

4 Flit formats
==============

Field positions are those of the packed structs in ``blr_pkg``, most
significant field first. Addresses in flits are line addresses ``la`` (a[47:6]).
A field that the tables mark as unused for an opcode carries no meaning, and the
receiver ignores it.

4.1 REQ in (``req_flit_t``, 73 bits)
------------------------------------

A request has the fields below.

================  ========  ==================================================
Field             Bits      Meaning
================  ========  ==================================================
``opcode``        [72:69]   ``req_op_e``
``src_id``        [68:63]   Requester node ID
``txn_id``        [62:55]   Requester TxnID
``addr``          [54:13]   Line address
``part_id``       [12:8]    Partition of the requester
``allow_retry``   [7]       1 on a first send, 0 on a resend after PCrdGrant
``stash_tgt``     [6:1]     StashWrite target node ID, unused otherwise
``partial``       [0]       WriteUnique and StashWrite: 1 if any byte enable of
                            the WriteData will be clear. 0 for every other opcode.
================  ========  ==================================================

4.2 SNP out (``snp_flit_t``, 63 bits)
-------------------------------------

A snoop has the fields below. The slice sends one SNP flit per target cluster.

================  ========  ==================================================
Field             Bits      Meaning
================  ========  ==================================================
``opcode``        [62:61]   ``snp_op_e``
``tgt_id``        [60:55]   Node ID of the snooped cluster (from ``NODE_MAP``)
``src_id``        [54:49]   ``node_id_i``
``txn_id``        [48:42]   Home ID (0 to 111) that the response must carry
``addr``          [41:0]    Line address
================  ========  ==================================================

4.3 RSP out (``rsp_flit_t``, 33 bits)
-------------------------------------

A response to a requester has the fields below.

================  ========  ==================================================
Field             Bits      Meaning
================  ========  ==================================================
``opcode``        [32:30]   ``rsp_op_e``
``tgt_id``        [29:24]   Requester node ID
``src_id``        [23:18]   ``node_id_i``
``txn_id``        [17:10]   Requester TxnID of the request answered. Unused in
                            PCrdGrant.
``dbid``          [9:3]     Tracker index (0 to 95) in Comp, CompDBIDResp and
                            DBIDResp. Unused in RetryAck and PCrdGrant.
``resp_err``      [2:1]     ``resp_err_e``
``pcrd_class``    [0]       ``req_class_e`` of the retried request in RetryAck
                            and of the credit in PCrdGrant. Unused otherwise.
================  ========  ==================================================

4.4 RSP in (``rspi_flit_t``, 18 bits per lane)
----------------------------------------------

A snoop response or CompAck has the fields below. Lane l occupies bits
[18l+17:18l] of ``rspi_flit_i``.

================  ========  ==================================================
Field             Bits      Meaning
================  ========  ==================================================
``opcode``        [17:16]   ``rspi_op_e``
``src_id``        [15:10]   Sender node ID
``txn_id``        [9:3]     Home ID: the snoop's ``txn_id`` for SnpResp, the
                            ``dbid`` of the Comp or CompData for CompAck
``resp``          [2:1]     SnpResp: state kept, ``ST_I`` or ``ST_S``. Unused in
                            CompAck.
``pull``          [0]       SnpResp to SnpStash: 1 pulls the line, 0 declines.
                            0 in every other flit.
================  ========  ==================================================

4.5 DAT in (``dati_flit_t``, 602 bits)
--------------------------------------

Inbound data has the fields below.

================  ==========  ================================================
Field             Bits        Meaning
================  ==========  ================================================
``opcode``        [601:600]   ``dati_op_e``
``src_id``        [599:594]   Sender node ID
``txn_id``        [593:587]   Home ID: the ``dbid`` of the DBIDResp or
                              CompDBIDResp, or the snoop's ``txn_id`` for
                              SnpRespData
``resp``          [586:585]   SnpRespData: state kept, ``ST_I`` or ``ST_S``.
                              Unused otherwise.
``cancel``        [584]       CBWriteData: 1 if the data was given to a snoop and
                              this flit carries none. 0 otherwise.
``be``            [583:520]   WriteData: byte enables, bit i for byte i.
                              CBWriteData and SnpRespData: all ones.
``poison``        [519:512]   Poison, bit g for granule g
``data``          [511:0]     Line data
================  ==========  ================================================

4.6 DAT out (``dato_flit_t``, 553 bits)
---------------------------------------

CompData has the fields below.

================  ==========  ================================================
Field             Bits        Meaning
================  ==========  ================================================
``opcode``        [552:551]   ``dato_op_e``
``tgt_id``        [550:545]   Requester node ID, or the stash target's node ID
``src_id``        [544:539]   ``node_id_i``
``txn_id``        [538:531]   Requester TxnID. For stash data, the home ID
                              zero-extended.
``dbid``          [530:524]   Home ID that the CompAck must carry
``grant``         [523:522]   ``ST_S`` or ``ST_E``
``resp_err``      [521:520]   ``RESP_DERR`` if any granule is poisoned, else
                              ``RESP_OK``
``poison``        [519:512]   Poison, bit g for granule g
``data``          [511:0]     Line data
================  ==========  ================================================

4.7 Encodings
-------------

The opcodes and enumerations are listed below. An opcode value not listed is
never sent by the slice and is an error when received (section 11).

=====================  ======================  =====  =============================
Enumeration            Name                    Value  Meaning
=====================  ======================  =====  =============================
``req_op_e``           ``REQ_READ_SHARED``     0      ReadShared
                       ``REQ_READ_UNIQUE``     1      ReadUnique
                       ``REQ_CLEAN_UNIQUE``    2      CleanUnique
                       ``REQ_WRITE_BACK``      3      WriteBack
                       ``REQ_EVICT``           4      Evict
                       ``REQ_WRITE_UNIQUE``    5      WriteUnique
                       ``REQ_STASH_WRITE``     6      StashWrite
``snp_op_e``           ``SNP_SHARED``          0      SnpShared
                       ``SNP_UNIQUE``          1      SnpUnique
                       ``SNP_STASH``           2      SnpStash
``rsp_op_e``           ``RSP_COMP``            0      Comp
                       ``RSP_COMP_DBID``       1      CompDBIDResp
                       ``RSP_DBID``            2      DBIDResp
                       ``RSP_RETRY_ACK``       3      RetryAck
                       ``RSP_PCRD_GRANT``      4      PCrdGrant
``rspi_op_e``          ``RSPI_SNP_RESP``       0      SnpResp
                       ``RSPI_COMP_ACK``       1      CompAck
``dato_op_e``          ``DATO_COMP_DATA``      0      CompData
``dati_op_e``          ``DATI_CB_WRITE_DATA``  0      CBWriteData
                       ``DATI_WRITE_DATA``     1      WriteData
                       ``DATI_SNP_RESP_DATA``  2      SnpRespData
``resp_err_e``         ``RESP_OK``             0      Normal completion
                       ``RESP_DERR``           2      Data error (poison delivered)
                       ``RESP_NDERR``          3      Request not performed
``line_state_e``       ``ST_I``                0      Invalid
                       ``ST_S``                1      Shared
                       ``ST_E``                2      Exclusive
                       ``ST_M``                3      Modified (never sent)
``req_class_e``        ``CLASS_NORMAL``        0      All requests but the two below
                       ``CLASS_EVICTION``      1      WriteBack and Evict
``pwr_state_e``        ``PWR_ON``              0      On
                       ``PWR_WAYS_REDUCED``    1      Ways reduced
                       ``PWR_RETENTION``       2      Retention
                       ``PWR_OFF``             3      Off
``err_type_e``         ``ERR_NONE``            0      No error
                       ``ERR_TAG_CE``          1      Tag single-bit error
                       ``ERR_TAG_UE``          2      Tag double-bit error
                       ``ERR_SF_CE``           3      SF single-bit error
                       ``ERR_SF_UE``           4      SF double-bit error
                       ``ERR_DATA_CE``         5      Data single-bit error
                       ``ERR_DATA_UE``         6      Data double-bit error
                       ``ERR_AXI_RRESP``       7      AXI read error
                       ``ERR_AXI_BRESP``       8      AXI write error
                       ``ERR_AXI_BAD_ID``      9      Stray AXI R or B
                       ``ERR_BAD_REQ``         10     Bad REQ in flit
                       ``ERR_BAD_RSP``         11     Bad RSP in flit
                       ``ERR_BAD_DAT``         12     Bad DAT in flit
                       ``ERR_POISON_IN``       13     Poison received
=====================  ======================  =====  =============================

5 Transactions
==============

5.1 Requesters and home IDs
---------------------------

A node is a cluster when a valid ``NODE_MAP`` entry holds its node ID, and its
cluster index is that entry's index. Clusters may send every request type.
Other nodes (the I/O agent) may send only WriteUnique and StashWrite.

Every accepted request takes a tracker, and the tracker index is its home ID.
The home sends it as ``dbid``, and every inbound RSP and DAT flit of the
transaction carries it in ``txn_id``. Back-invalidations (BIs) use home IDs 96
to 111, or a reserved tracker when all 16 BI entries are busy. A home ID is not
reused before its transaction retires, and a transaction retires only after its
last inbound flit has arrived.

5.2 Ordering on a line
----------------------

Requests for one line are served one at a time, in the order in which the slice
accepts them from REQ in. A request is accepted when it takes a tracker at the
head of its REQ lane (section 5.7). Within one lane this is the order of arrival,
except that a retried request takes its place when its resend is accepted.
Between the two lanes it is free while both requests are queued, because either
lane can be served past the other. A request that finds another transaction live
on its line waits behind it, and a BI for a line joins the same order (section
5.8).
This order is the line's coherence order: a read returns the data of the last
write ahead of it in that order, whether that write came from a WriteUnique, a
StashWrite, a WriteBack, or dirty data taken from a cluster by a snoop.

A store by a cluster that holds the line in E or M takes its place in this
order when it is made. A WriteUnique or StashWrite is accepted and may receive
DBIDResp and send its data while it waits behind the line's chain, but it is
ordered only when its pass invalidates the holders. A store made before the
write's SnpUnique reaches the holder is therefore ordered before the write.
The snoop returns the stored data, and the write's bytes are merged over it
(section 5.5).

The home snoops a cluster for a line only from a transaction that is at the
front of the line's order. Because a transaction that sends CompData or Comp
retires only after its CompAck arrives, a cluster never receives a snoop for a
line while a grant of that line from the same home is still on its way to it.

5.3 Flows by request type
-------------------------

The table below gives, for each request, what the home sends and in which
order, and what the requester must send. "Active" means that the transaction is
at the front of its line's order.

.. list-table:: Messages per request type
   :header-rows: 1
   :widths: 14 46 40

   * - Request
     - Home sends, in order
     - Requester sends
   * - ReadShared
     - Snoops when needed (section 5.4), then CompData with grant S or E after
       every snoop response has arrived and the line's data is complete.
     - CompAck with ``txn_id`` = ``dbid``, after CompData is received.
   * - ReadUnique
     - SnpUnique to every other holder, then CompData with grant E after every
       snoop response and the data.
     - CompAck after CompData.
   * - CleanUnique
     - Requester present in the SF: SnpUnique to every other holder, then Comp
       (no data) after every snoop response. Requester absent: served as
       ReadUnique, so CompData with grant E.
     - CompAck after the Comp or CompData.
   * - WriteBack
     - CompDBIDResp when the WriteBack becomes active, never while it waits
       behind another transaction. Nothing after it.
     - CBWriteData with ``txn_id`` = ``dbid`` after CompDBIDResp, carrying the
       line or marked cancelled.
   * - Evict
     - Comp when active.
     - Nothing.
   * - WriteUnique
     - DBIDResp as soon as the tracker is allocated, even while the request
       waits behind another transaction. Comp after the WriteData, every snoop
       response and, for a partial write that misses, the memory data.
     - WriteData with ``txn_id`` = ``dbid`` after DBIDResp.
   * - StashWrite
     - As WriteUnique (DBIDResp, then Comp). Then, if the stash is sent,
       SnpStash to the target once the line is complete. After a pull, CompData
       with grant E to the target.
     - The requester sends WriteData after DBIDResp. The target answers
       SnpStash with SnpResp, and after stash CompData sends CompAck.
   * - Any, no tracker
     - RetryAck, and later PCrdGrant (section 5.7).
     - One resend with ``allow_retry`` clear per PCrdGrant.
   * - Illegal
     - Comp with ``RESP_NDERR`` (section 11).
     - Nothing. No data may follow it.

Comp, CompDBIDResp, DBIDResp, RetryAck and CompData to a requester echo the
request's ``txn_id``. The
home sends a response only to the request's ``src_id``, except stash CompData,
which goes to the stash target.

5.4 Snoop filter and grant rules
--------------------------------

Each transaction makes one pass of the tag pipeline after it becomes active
(WriteBack, WriteUnique and StashWrite after their data has arrived). The pass
reads the SF entry of the line and decides the snoops, the grant and the new SF
entry at once. In the table below, r is the requester's cluster and a holder is
a cluster whose presence bit is set. The unique bit means that the single
holder may hold the line in E or M.

.. list-table:: SF rules per request
   :header-rows: 1
   :widths: 18 30 14 38

   * - Request
     - Snoops
     - Grant
     - SF entry after the pass
   * - ReadShared, another holder h with the unique bit
     - SnpShared to h
     - S
     - Holders {h, r}, unique bit clear
   * - ReadShared, other holders without the unique bit
     - None
     - S
     - r added, unique bit clear
   * - ReadShared, no holder other than r
     - None
     - E
     - Holders {r}, unique bit set
   * - ReadUnique, or CleanUnique with r absent
     - SnpUnique to every holder other than r
     - E
     - Holders {r}, unique bit set
   * - CleanUnique, r present
     - SnpUnique to every holder other than r
     - (Comp)
     - Holders {r}, unique bit set
   * - WriteBack, Evict
     - None
     - None
     - r removed. The unique bit is cleared only when r was present, because
       a requester that lost the line to an earlier snoop must not clear the
       unique bit of the new owner. The entry is freed when no holder is left.
   * - WriteUnique
     - SnpUnique to every holder
     - None
     - Entry freed
   * - StashWrite with SnpStash
     - SnpUnique to every holder
     - None
     - Holders {target}, unique bit set. After a decline, a second pass
       removes the target (section 5.6).
   * - StashWrite without SnpStash
     - SnpUnique to every holder
     - None
     - Entry freed

A ReadShared that snoops a unique holder grants S even if the holder answers
``ST_I``. Presence is an over-approximation because clusters drop clean lines
silently, so a snoop can find the line invalid. The home never grants M, and
dirty data returned by a snoop is kept by the home and forwarded, so the
requester receives S or E.

A request that adds a holder to a line with no SF entry needs a free SF way in
the set. When the set is full, an SF victim is chosen and a BI is created for it
(section 5.8).

5.5 Data and the LLC
--------------------

The line's data is assembled by priority, whatever the arrival order: bytes of
WriteData first, then dirty snoop data, then LLC or memory data, each filling
only bytes that no higher source has written. A granule is poisoned when a
source that supplies any of its bytes has it poisoned. The effect on the LLC is
given below.

.. list-table:: LLC effect per request
   :header-rows: 1
   :widths: 22 78

   * - Request
     - LLC effect
   * - ReadShared, ReadUnique, CleanUnique served as ReadUnique
     - Hit: the line is read and its RRPV set to 0. Miss: the line is read from
       memory, or from the WBB when a WBB entry holds it, and allocated in a
       victim way when a candidate way exists (section 5.9). When another
       holder had the unique bit and is snooped, the hit or allocated way is
       marked dirty in the same pass because the snoop may return dirty data,
       and it stays dirty when the holder answers without data. With no way,
       a WBB entry is reserved for that data and released if none comes back.
   * - WriteBack with data
     - Hit: the way is written and marked dirty. Miss: allocated dirty, or sent
       to memory through the WBB when no candidate way exists.
   * - WriteBack cancelled
     - No data is written. The SF update is made.
   * - Evict
     - None.
   * - WriteUnique, StashWrite
     - Hit: written and marked dirty. Miss: allocated dirty, or sent to memory
       through the WBB. A partial write that misses and gets no dirty snoop
       data reads the line from memory (or the WBB) in the same pass and keeps
       its old bytes where the byte enables are clear. A StashWrite allocates in
       the partition held by ``STASH_PART`` and ignores its ``part_id``.

An allocated line takes the requester's PartID and keeps it while it stays
valid. A valid victim that is dirty is written to memory through the WBB, and a
clean victim is dropped. With ``CTRL.alloc_en`` clear, no pass allocates and
every miss is served as if no candidate way existed.

5.6 Stash
---------

A StashWrite sends SnpStash when ``CTRL.stash_en`` is set and ``stash_tgt``
names a cluster. Otherwise it is served as a WriteUnique into the stash
partition, with no error. The SnpStash is sent after the Comp to the requester
has been queued and the line is complete. The order in which the requester sees
Comp and the target sees SnpStash is free.

The target answers with SnpResp, ``resp`` = ``ST_I``. With ``pull`` set, the
home sends CompData (grant E, ``txn_id`` and ``dbid`` both the home ID) to the
target, waits for its CompAck and retires. With ``pull`` clear (a decline), the
home runs a second pass that removes the target's presence bit and unique bit,
then retires. This is the only transaction that makes two passes. In both cases
the line has been written to the LLC (or sent to memory) as for a WriteUnique,
so a decline, a busy target or a conflicting eviction leaves the line in the
LLC.

The target recognizes the stash CompData as the one whose ``src_id`` is the
home and whose ``dbid`` is the home ID of a SnpStash it pulled. Its own
requests to that home cannot receive that ``dbid`` meanwhile, because the
tracker stays live until the CompAck.

5.7 Retry and protocol credits
------------------------------

Requests fall in two classes: eviction (WriteBack, Evict) and normal (all
others). The home queues REQ flits in two lanes, each with its own slots and
its own credits (section 3). The new lane has 16 slots and takes normal
requests with ``allow_retry`` set. The priority lane has 8 slots and takes
eviction requests and every request with ``allow_retry`` clear (a resend). The
sender sends each request only on a credit of its lane, so a lane never holds
a slot of the other. Each lane is served in order from its head, and a head
keeps its slot until it is decided. The slot's credit is returned to its lane
when the head is decided.

At most one head is decided per cycle, and a decided head is replaced by the
next request of its lane in the same cycle, so the home can decide one request
in every cycle. When both heads can be decided, the lanes take turns. When one
head waits for a tracker, the other lane's head is decided past it. A resend or
an eviction request therefore never waits behind a new normal request, whether
it is queued in the slice or waits at the sender for a credit, and the reverse.
While the new lane holds every slot and its heads fail, no new-lane credit is
returned until a head is decided, and priority-lane requests still enter on
their own credits.

A request with ``allow_retry`` set is accepted when a tracker of its class is
free. Four of the 96 trackers serve only the eviction class and BI overflow.
Every tracker held for a resend, and every owed credit, claims one free
tracker. A normal request therefore needs more than four free trackers beyond
the held trackers and all owed credits, and an eviction request needs one free
tracker beyond the held trackers and the owed eviction credits. A new request
that finds none waits at the head of its lane and is tried again in every
cycle. Its wait count starts at zero when it reaches the head and counts the
cycles in which it fails. The home answers it with RetryAck, and counts one
owed credit for that node and class, in the first cycle in which it fails and
either of the following holds:

* it has already failed in ``RETRY_WAIT`` (32) cycles,
* a pass waits for a BI tracker.

A head is never answered because of what is queued behind it, and a request is
never answered at its arrival. When every slot of a lane is taken, the home
returns no credit of that lane, and further requests of that lane wait in the
fabric. An illegal request is
never held or retried. It is completed as section 11 states as soon as it
reaches the head of its lane.

A pass waits for a BI tracker when it needs a BI while every BI entry is busy
and fewer than four overflow BIs are live, so that a freed tracker can hold its
BI. A pass that needs a BI while four overflow BIs are live waits for a BI to
retire, and the home keeps admitting requests, granting owed credits and
answering each head on its own wait.

When a tracker frees, it goes first to a pass that waits for a BI tracker, then
to an owed credit (round robin over nodes and classes), and is held for the
resend. The home then sends PCrdGrant with the class. Every RetryAck is
followed by one PCrdGrant of its node and class. A waiting head takes a tracker
only once one remains beyond every claim, so the owed credits are granted
during its wait and the head then takes the next free tracker. While a pass
waits for a BI tracker, no PCrdGrant is sent, no new request is accepted, and
every waiting new request gets RetryAck.

For each PCrdGrant the node must send exactly one request of that class with
``allow_retry`` clear, on a priority-lane credit. It can be any request of
that class that received RetryAck, and it may use a new TxnID. The slot of a
retried request is freed when it is answered, so a retried normal request
returns a new-lane credit and its resend takes a priority-lane credit. A
resend takes the tracker held for it
and is never retried. A tracker held for a resend is never lent to a BI. A
request with ``allow_retry`` clear for which no PCrdGrant of its class was received is a protocol violation. The slice logs it
as ``ERR_BAD_REQ`` when it takes a tracker (section 11), and until then it
waits at the head of the priority lane for a tracker of its class under the
test of a new request, which can hold back every request behind it.

A request that receives RetryAck takes its place in its line's order when its
resend is accepted, so requests accepted meanwhile are ordered ahead of it.
Because a cluster keeps a retried request outstanding until its resend
completes (section 6, rule 1), the two lanes never reorder two requests of one
cluster for one line. The requests of other nodes for a line are all normal
first sends, which share the new lane, or resends, which are ordered at their
acceptance.

5.8 Back-invalidation
---------------------

When a pass evicts SF entry Y, it creates a BI that carries Y's presence vector
and unique bit. The BI joins Y's order directly behind Y's active transaction if
that transaction's pass is done, or in front of it otherwise (for example a
WriteBack still waiting for its data). Once the BI is at the front of Y's order,
it sends SnpUnique to every cluster in its vector, waits for every response,
writes any dirty data back (into Y's LLC way if Y is resident, else through the
WBB to memory) and retires. If Y is resident and the unique bit was set, Y's
way is marked dirty by the pass that created the BI. A BI sends no response to
any requester.

5.9 Replacement
---------------

Both the LLC and the SF use 2-bit SRRIP per set. A new line is inserted with
RRPV 2 and a hit sets it to 0. The victim is the lowest-numbered invalid
candidate way, otherwise the lowest-numbered candidate with RRPV 3 after every
candidate has been aged by the same amount until one reaches 3.

LLC candidates are the ways in the requester partition's ``PART_MASK``, minus
gated and draining ways, ways reserved by a live transaction, and the LLC way
of this pass's SF victim. A partition whose ``PART_OCC`` has reached its
``PART_QUOTA`` chooses instead among its own valid lines in any way that is
not gated, draining or reserved, whatever its mask. If it has none in the set,
it does not allocate. Lines outside their partition's current mask stay valid,
hit, and count towards that partition until they are replaced.

6 Requester rules
=================

The slice is coherent only if every requester follows the rules below. The
cluster and I/O agents of the testbench follow them, and they are part of this
specification.

1. A cluster keeps at most one request outstanding per line. A request is
   outstanding from its first send until its last response has arrived and its
   CompAck, if any, has been sent. A request that receives RetryAck stays
   outstanding until its resend completes in the same way, so the cluster sends
   no other request for that line while the PCrdGrant or the resend is awaited.
   Other nodes may send several requests for one line, and they are served in
   the order of acceptance.
2. A node does not reuse a TxnID until it has received the last response of
   the request that used it (for a retried request, the RetryAck). A node
   keeps at most 256 requests outstanding, retried requests included, so that
   its owed credits of one class never exceed 511.
3. Every first send has ``allow_retry`` set. Resends follow section 5.7.
   Every request is sent on a credit of its REQ lane (section 3).
4. A cluster answers every snoop without waiting for its own outstanding
   requests, and answers each snoop exactly once.
5. SnpShared: a line in M is kept in S and returned with SnpRespData
   (``ST_S``). A line in E or S is kept in S with SnpResp ``ST_S``. A line in I
   gets SnpResp ``ST_I``.
6. SnpUnique: the line is invalidated. A line in M is returned with SnpRespData
   (``ST_I``), any other state gets SnpResp ``ST_I``.
7. A cluster with a WriteBack outstanding for the line answers any SnpShared or
   SnpUnique with SnpRespData (``ST_I``) if it still holds the data, and later
   sends its CBWriteData with ``cancel`` set.
8. SnpStash: the target pulls (SnpResp, ``pull`` set, ``ST_I``) only if it does
   not hold the line and has no request of any kind outstanding for it.
   Otherwise it declines (``pull`` clear). A pulling target installs the line
   in E on the stash CompData and then sends CompAck.
9. A cluster may drop a clean line silently, or send Evict for it. It drops the
   line before sending the Evict. E becomes M silently on a store.
10. A cluster sends WriteBack only for a line in M and does not write the line
    after sending it. It sends CleanUnique only for a line it holds in S, and
    does not drop that line silently while the CleanUnique is outstanding. If a
    snoop invalidates the line meanwhile, the answer is CompData instead of
    Comp.
11. A requester sends CompAck for every CompData and for the Comp of a
    CleanUnique, and sends nothing after an Evict's Comp, a WriteUnique's Comp
    or an ``RESP_NDERR`` Comp.
12. WriteData carries the byte enables of the write. ``partial`` in the request
    must be set exactly when some byte enable will be clear. CBWriteData and
    SnpRespData carry whole lines.
13. A reset of the slice requires every requester to be reset with its L2
    invalidated before traffic resumes (section 12).

7 Memory port
=============

Reads are issued for LLC misses, for partial-write merges and for nothing else.
Writes are issued for dirty victims, for dirty data that cannot be allocated in
the LLC, for BI data of lines not resident in the LLC, and for maintenance and
drain. Every write passes through the 16-entry WBB. The memory port keeps the
following rules, which a memory model can check.

1. At most one AXI transfer to a line is outstanding, counting reads and
   writes together.
2. The WBB holds at most one entry per line. A new write to a line whose data
   is still in the WBB overwrites the entry in place. A new write to a line
   whose write has left the WBB waits for its B response before it is issued.
3. A read miss that matches a WBB entry takes the data from it without an AXI
   read. A read miss that matches a write whose data has left the WBB waits for
   the B response.
4. At most 64 reads and 48 writes are outstanding, with distinct IDs within
   each. Responses may return in any order. ``m_axi_rready_o`` and
   ``m_axi_bready_o`` may be low.
5. Write data may be issued before, with or after its write address.
6. ``m_axi_wuser_o`` carries the poison of each granule of the line written.
   ``m_axi_ruser_i`` poisons the granules it marks.

8 Registers
===========

8.1 Access rules
----------------

The register file holds 32-bit registers at byte addresses in a 12-bit space.
A transfer completes with at most one wait state. The slave answers
``apb_pslverr_o`` and takes no action for an unmapped address, a write to a
read-only register, or a write whose ``apb_pstrb_i`` is not all ones. A read of
an unmapped address returns zero. Bits not listed in a register read as zero,
and writes to them are ignored. The access types are listed below.

======  ========================================================================
Type    Meaning
======  ========================================================================
RO      Read only. A write is an error.
RW      Read and write.
W1C     Read. Writing 1 to a bit clears it, writing 0 has no effect.
W1S     Writing 1 starts an action. Reads as 0.
======  ========================================================================

8.2 Register map
----------------

The register map is listed below. Indexed registers repeat at the stride shown.

============  ====================  ======  ==============  =======================================
Offset        Name                  Access  Reset           Description
============  ====================  ======  ==============  =======================================
0x000         ``ID``                RO      0x424C_5201     Block code "BLR", revision 1
0x004         ``CTRL``              RW      0x0000_0003     Allocation, stash and scrub enables
0x008         ``STATUS``            RO      0x0000_0000     Init done, power state, maintenance busy
0x00C         ``STASH_PART``        RW      0x0000_001F     Stash partition
0x010         ``SCRUB_INTVL``       RW      0x0001_0000     Cycles between patrol-scrub passes
0x014         ``PWR_CFG``           RW      0x0000_400C     Gated way groups, light-sleep idle time
0x018         ``MAINT_CMD``         RW      0x0000_0000     Maintenance command and busy
0x01C         ``MAINT_ADDR_LO``     RW      0x0000_0000     Maintenance line address [31:0]
0x020         ``MAINT_ADDR_HI``     RW      0x0000_0000     Line address [41:32], set, way
0x040 + 4c    ``NODE_MAP[c]``       RW      0x8000_0000+c   Node ID of cluster c, c = 0 to 15
0x080 + 4p    ``PART_MASK[p]``      RW      0x0000_FFFF     Way mask of partition p, p = 0 to 31
0x100 + 4p    ``PART_QUOTA[p]``     RW      0x0000_8000     Occupancy quota of partition p
0x180 + 4p    ``PART_OCC[p]``       RO      0x0000_0000     Valid LLC lines of partition p
0x200 + 4p    ``PART_BW_RD[p]``     RO      0x0000_0000     Memory reads of partition p
0x280 + 4p    ``PART_BW_WR[p]``     RO      0x0000_0000     Memory writes of partition p
0x300 + 16k   ``ERR_STATUS[k]``     W1C/RO  0x0000_0000     Error log status, k = 0 to 2
0x304 + 16k   ``ERR_ADDR_LO[k]``    RO      0x0000_0000     Logged line address [31:0]
0x308 + 16k   ``ERR_ADDR_HI[k]``    RO      0x0000_0000     Logged line address [41:32]
0x30C + 16k   ``ERR_LOC[k]``        RO      0x0000_0000     Logged set and way
0x340         ``IRQ_STATUS``        W1C     0x0000_0000     Interrupt causes
0x344         ``IRQ_ENABLE``        RW      0x0000_0000     Interrupt enables
0x400 + 4n    ``EVT_CNT[n]``        RO      0x0000_0000     Event counter n, n = 0 to 15
0x480         ``EVT_CTRL``          RW      0x0000_0000     Counter freeze and clear
============  ====================  ======  ==============  =======================================

8.3 Fields
----------

The fields of each register are listed below. Counters wrap unless marked
saturating.

.. list-table:: Register fields
   :header-rows: 1
   :widths: 18 10 8 10 54

   * - Register
     - Bits
     - Access
     - Reset
     - Field and meaning
   * - ``CTRL``
     - [0]
     - RW
     - 1
     - ``alloc_en``. Misses allocate in the LLC. When clear, no pass allocates.
   * -
     - [1]
     - RW
     - 1
     - ``stash_en``. StashWrite sends SnpStash to its target.
   * -
     - [2]
     - RW
     - 0
     - ``scrub_en``. The patrol scrub runs (section 9.2).
   * - ``STATUS``
     - [0]
     - RO
     - 0
     - ``init_done``. Set when the initialization sweep ends, cleared by reset
       and while the sweep after OFF runs.
   * -
     - [3:2]
     - RO
     - 0
     - ``power_state``. Current ``pwr_state_e``, updated when a request is
       accepted.
   * -
     - [4]
     - RO
     - 0
     - ``maint_busy``. A maintenance operation, drain or flush runs.
   * - ``STASH_PART``
     - [4:0]
     - RW
     - 31
     - Partition that StashWrite allocates in.
   * - ``SCRUB_INTVL``
     - [23:0]
     - RW
     - 0x10000
     - Cycles between patrol-scrub passes.
   * - ``PWR_CFG``
     - [3:0]
     - RW
     - 0xC
     - Way groups gated in WAYS_REDUCED, bit g for group g. Sampled when a
       request for WAYS_REDUCED arrives in ON.
   * -
     - [15:8]
     - RW
     - 64
     - Idle cycles before a data bank enters light sleep. 0 disables light
       sleep.
   * - ``MAINT_CMD``
     - [2:0]
     - RW
     - 0
     - ``op``. Writing a nonzero value starts an operation (section 9.1).
       Values 5 to 7 start nothing.
   * -
     - [12:8]
     - RW
     - 0
     - ``part``. Partition for operation 3.
   * -
     - [31]
     - RO
     - 0
     - ``busy``. Same as ``STATUS.maint_busy``. A command written while it is
       set is ignored, except during the entry to OFF and in RETENTION or
       OFF, where a command is held unless one is held already (section
       9.1).
   * - ``MAINT_ADDR_LO``
     - [31:0]
     - RW
     - 0
     - Line address bits [31:0] (a[37:6]) for operation 1. Like every
       ``MAINT_ADDR_LO`` and ``MAINT_ADDR_HI`` field, it ignores a write when
       ``MAINT_CMD`` would ignore one.
   * - ``MAINT_ADDR_HI``
     - [9:0]
     - RW
     - 0
     - Line address bits [41:32] (a[47:38]) for operation 1.
   * -
     - [27:16]
     - RW
     - 0
     - Set for operation 2. All 12 bits are stored and read back, and only
       the low ``SET_W`` bits are used.
   * -
     - [31:28]
     - RW
     - 0
     - Way for operation 2.
   * - ``NODE_MAP[c]``
     - [5:0]
     - RW
     - c
     - Node ID of cluster c.
   * -
     - [31]
     - RW
     - 1
     - Entry valid.
   * - ``PART_MASK[p]``
     - [15:0]
     - RW
     - 0xFFFF
     - Ways in which partition p may allocate, bit w for way w.
   * - ``PART_QUOTA[p]``
     - [16:0]
     - RW
     - 32768
     - Occupancy at which partition p stops growing (section 5.9).
   * - ``PART_OCC[p]``
     - [16:0]
     - RO
     - 0
     - Valid LLC lines whose PartID is p. A line lost to a tag double-bit
       error stays counted (section 11).
   * - ``PART_BW_RD[p]``
     - [31:0]
     - RO
     - 0
     - AXI reads issued for requests of partition p, counted when the read
       address is accepted. A StashWrite counts in the stash partition. A read
       served from the WBB issues no AXI read and is not counted.
   * - ``PART_BW_WR[p]``
     - [31:0]
     - RO
     - 0
     - AXI writes charged to partition p. A write of an LLC line is charged to
       the line's PartID. Any other write is charged to the partition of the
       request whose pass reserved the WBB entry. A WBB entry written again in
       place before its write is issued makes one AXI write, charged to the
       reservation that was the entry's latest when its newest data arrived.
       A WBB entry released without data makes none.
   * - ``ERR_STATUS[k]``
     - [0]
     - W1C
     - 0
     - ``valid``. The log holds an error. Writing 1 clears ``valid``,
       ``overflow`` and ``count`` of log k.
   * -
     - [1]
     - RO
     - 0
     - ``overflow``. An error of this class arrived while ``valid`` was set,
       or in the same cycle as the error that set it.
   * -
     - [7:4]
     - RO
     - 0
     - ``type``. ``err_type_e`` of the first error (section 4.7).
   * -
     - [15:8]
     - RO
     - 0
     - ``syndrome``. SECDED syndrome for ECC errors. For ``ERR_BAD_REQ``,
       [7:6] the reason (0 unknown opcode, 1 source not allowed, 2 resend
       without a granted credit) and [5:0] the source node. For
       ``ERR_BAD_RSP`` and ``ERR_BAD_DAT``, the home ID. 0 for others.
   * -
     - [31:16]
     - RO
     - 0
     - ``count``. Errors of this class since the last clear, saturating.
   * - ``ERR_ADDR_LO[k]``
     - [31:0]
     - RO
     - 0
     - Line address bits [31:0] of the first error.
   * - ``ERR_ADDR_HI[k]``
     - [9:0]
     - RO
     - 0
     - Line address bits [41:32] of the first error.
   * - ``ERR_LOC[k]``
     - [11:0]
     - RO
     - 0
     - Set of the first error.
   * -
     - [19:16]
     - RO
     - 0
     - Way of the first error.
   * - ``IRQ_STATUS``
     - [0]
     - W1C
     - 0
     - A corrected error was logged (log 0).
   * -
     - [1]
     - W1C
     - 0
     - An uncorrectable or fatal error was logged (log 1).
   * -
     - [2]
     - W1C
     - 0
     - A protocol error was logged (log 2).
   * -
     - [3]
     - W1C
     - 0
     - A maintenance operation finished.
   * -
     - [4]
     - W1C
     - 0
     - The power state changed.
   * - ``IRQ_ENABLE``
     - [4:0]
     - RW
     - 0
     - Enable of the matching ``IRQ_STATUS`` bit.
   * - ``EVT_CNT[n]``
     - [31:0]
     - RO
     - 0
     - Event counter n (table below).
   * - ``EVT_CTRL``
     - [0]
     - RW
     - 0
     - ``freeze``. Every counter holds its value.
   * -
     - [1]
     - W1S
     - 0
     - ``clear``. Writing 1 clears every event counter.

The three error logs are log 0 for corrected errors, log 1 for uncorrectable
and fatal errors and log 2 for protocol errors. Section 11 gives the class of
each error type. Fields that have no meaning for an error type read zero.

An interrupt bit set by an event in the same cycle as a write of 1 to it stays
set. A counter event in the same cycle as a clear is lost. ``irq_o`` may lag a
change of ``IRQ_STATUS`` or ``IRQ_ENABLE`` by one cycle.

8.4 Event counters
------------------

The sixteen event counters count the events below. A pass that is replayed
counts only as event 15, and the pass that later completes counts normally.

===  ===================  ========================================================
n    Event                Counted when
===  ===================  ========================================================
0    Read hits            A ReadShared, ReadUnique or CleanUnique pass that needs
                          data hits the LLC
1    Read misses          Such a pass misses the LLC
2    Snoops sent          An SNP flit is sent (any opcode)
3    Back-invalidations   A BI is created
4    RetryAcks            A RetryAck is sent
5    LLC evictions        A valid LLC line is replaced by an allocation
6    Memory reads         An AXI read address is accepted
7    Memory writes        An AXI write address is accepted
8    Errors               An error of any class is logged
9    Requests accepted    A request takes a tracker
10   Write hits           A WriteBack (with data), WriteUnique or StashWrite pass
                          hits the LLC. The second pass of a declined StashWrite
                          is not counted, here or as event 11.
11   Write misses         Such a pass misses the LLC
12   Stash pulls          A SnpStash is answered with a pull
13   Stash declines       A SnpStash is answered with a decline
14   PCrdGrants           A PCrdGrant is sent
15   Passes replayed      A pass is replayed for a missing resource
===  ===================  ========================================================

9 Maintenance and scrub
=======================

9.1 Maintenance operations
--------------------------

Software starts an operation by writing ``MAINT_CMD``. While it runs,
``MAINT_CMD.busy`` and ``STATUS.maint_busy`` are set, and ``IRQ_STATUS[3]`` is
set when it ends. The operations clean and invalidate LLC lines: a dirty line
is written to memory and the line is invalidated. Operations 1 to 3 leave the SF
and the clusters' copies untouched.

==  =================================  ==========================================================
op  Operation                          Lines affected
==  =================================  ==========================================================
0   None                               None
1   Clean and invalidate by address    The line at ``MAINT_ADDR``, if resident
2   Clean and invalidate by set/way    The line in the set and way of ``MAINT_ADDR_HI``
3   Clean and invalidate by partition  Every LLC line whose PartID is ``MAINT_CMD.part``
4   Full flush                         Every LLC line, and every SF entry is back-invalidated
==  =================================  ==========================================================

Operation 4 ends, and ``IRQ_STATUS[3]`` is set, only when every dirty line
that it cleaned has reached memory (its AXI write response has been received)
and every back-invalidation that it created has completed. The end is found in
three steps after the walk over the sets has ended:

1. The home IDs that hold a live BI are recorded. The step ends when each of
   them has retired.
2. The WBB entries that are then in use are recorded. The step ends when each
   of them has been freed once.
3. The write trackers that are then busy are recorded. The operation ends when
   each of them has been freed once, which is after its write response.

A WBB entry is freed only after its data has been handed to a write tracker,
and a BI's data has its entry from the pass that created the BI, so no line of
the operation escapes the three records. Transactions that start later are not
waited for, so requests that continue after the walk cannot delay its end
beyond the life of the BIs, WBB entries and writes recorded. Operations 1
to 3 end when every selected line has been invalidated, and their write-backs
may still be in flight.

A line whose way is reserved by a live transaction is handled after that
transaction retires. Requests continue during an operation, and lines that they
allocate meanwhile in an affected set may or may not be cleaned. A set is
visited again until none of its selected lines is left, so an operation lasts
as long as requests keep a selected line of a set reserved or keep allocating
selected lines in it.

A ``MAINT_CMD`` write made in RETENTION or OFF, or while the slice is entering
either state, is held with ``MAINT_CMD.busy`` and ``STATUS.maint_busy`` reading
1, and the operation starts when the slice is back in ON or WAYS_REDUCED. The
slice is entering OFF from the cycle after the PMU request for OFF is decoded
until the accept, which includes the full flush. A command written during the
flush is held although the flush itself sets ``MAINT_CMD.busy``, and only a
second command written while one is held is ignored. After OFF the operation
starts at the end of the initialization sweep, so it finds every line invalid.
When the entry is denied, the operation starts once the stopped flush has
ended.

A ``MAINT_CMD`` written before a PMU request for WAYS_REDUCED is decoded, and
not yet started when the drain is requested, is held likewise with
``MAINT_CMD.busy`` reading 1, and it starts once the drain is done.

9.2 Patrol scrub
----------------

While ``CTRL.scrub_en`` is set, the patrol scrub reads one valid LLC line every
``SCRUB_INTVL`` cycles, stepping through every way of every set in order. A
correctable data error found by the scrub is logged and repaired by a
transaction that joins the line's order like a request, re-reads the line,
corrects it and writes it back. A write ahead of it in the line's order is
therefore never overwritten by the older, corrected data. An uncorrectable
error found by the scrub is logged, and the granule stays poisoned.

10 Power states
===============

10.1 PMU handshake
------------------

The PMU and the slice use a four-phase handshake. The PMU drives
``pmu_state_i`` and then raises ``pmu_req_i``. The slice raises exactly one of
``pmu_accept_o`` and ``pmu_deny_o`` and holds it. The PMU then drops
``pmu_req_i``, and the slice drops its answer. The PMU keeps ``pmu_state_i``
stable while ``pmu_req_i`` is high and raises a new request only after both
answers are low. A request made during reset or the initialization sweep is
answered after the sweep. A request for the current state is accepted at once.
``STATUS.power_state`` changes and ``IRQ_STATUS[4]`` is set when the slice
accepts.

``pmu_active_o`` is high while the slice is in RETENTION or OFF and an inbound
flit waits in any link queue. It asks the PMU to request the state that the
slice left (RETENTION) or ON (OFF).

10.2 States and transitions
---------------------------

The transitions are listed below. A transition not listed is denied.

.. list-table:: Power transitions
   :header-rows: 1
   :widths: 18 18 34 30

   * - From
     - To
     - Denied when
     - Action before accept
   * - ON
     - WAYS_REDUCED
     - A software maintenance operation runs.
     - The way groups in ``PWR_CFG[3:0]`` stop allocating at once. Their lines
       are cleaned and invalidated (waiting for reserved ways), then their data
       macros are gated.
   * - WAYS_REDUCED
     - ON
     - Never.
     - The groups are ungated.
   * - ON or WAYS_REDUCED
     - RETENTION
     - The slice is not idle.
     - Every clock gate except the always-on part is turned off. Arrays keep
       their contents.
   * - RETENTION
     - The state it came from
     - Never.
     - Clocks are restored.
   * - ON or WAYS_REDUCED
     - OFF
     - The slice is not idle, or a request arrives during the flush.
     - Full flush: every LLC line is cleaned and invalidated and every SF entry
       is back-invalidated.
   * - OFF
     - ON
     - Never.
     - The initialization sweep runs.

The slice is idle when no tracker or BI is live and no inbound flit, owed
PCrdGrant, unsent RetryAck, PCrdGrant or error Comp, AXI transfer, WBB line or
maintenance operation is pending. The always-on part is
the power controller, the registers, and the link front that holds the inbound
queues, the inbound credit returns and the outbound credit counters. Credit
returns that are owed continue in RETENTION and OFF. Flits that arrive are
queued and raise ``pmu_active_o``, and APB transfers work in every state.

During a drain, requests continue and hits to the ways that remain are served.
Lines of a draining way hit until they are drained. A drain pass evicts as many
draining dirty lines of its set as WBB entries are free (at least one) and
revisits the set until it is clean. A request that arrives during the flush for
OFF stops the flush and the PMU request is denied. Lines already flushed stay
invalid.

11 Errors
=========

Every error is logged in the log of its class (section 8.3) and counted by
``EVT_CNT[8]``. The table below gives each error case and its outcome.

.. list-table:: Error cases
   :header-rows: 1
   :widths: 26 12 8 54

   * - Case
     - Type
     - Log
     - Outcome
   * - Tag single-bit error
     - ``ERR_TAG_CE``
     - 0
     - Corrected in the pass. The corrected row is written back.
   * - SF single-bit error
     - ``ERR_SF_CE``
     - 0
     - Corrected in the pass. The corrected row is written back.
   * - Data single-bit error
     - ``ERR_DATA_CE``
     - 0
     - Corrected on read. The array is repaired only by the scrub.
   * - Tag double-bit error
     - ``ERR_TAG_UE``
     - 1
     - The way is treated as invalid and the row rewritten clean. Fatal: a
       dirty line may be lost. The PartID of the way cannot be trusted, so no
       ``PART_OCC`` is decremented. When the way held a valid line, the
       ``PART_OCC`` of that line's partition stays one above its count of
       valid lines until the next reset, which is the only recovery. An
       invalid way with the error leaves every ``PART_OCC`` exact.
   * - SF double-bit error
     - ``ERR_SF_UE``
     - 1
     - The entry is treated as invalid. Fatal: coherence of that line is lost.
   * - Data double-bit error
     - ``ERR_DATA_UE``
     - 1
     - The granule becomes poison. It is sent with its poison bit and
       ``RESP_DERR``, kept as poison in the LLC, and carried to memory in
       ``m_axi_wuser_o`` on eviction, including from a dirty victim.
   * - AXI read error (``m_axi_rresp_i`` not OKAY)
     - ``ERR_AXI_RRESP``
     - 1
     - Every granule of the line is poisoned. The line is delivered with
       ``RESP_DERR`` and, if a way was reserved, written there poisoned and
       kept allocated.
   * - AXI write error (``m_axi_bresp_i`` not OKAY)
     - ``ERR_AXI_BRESP``
     - 1
     - Fatal data loss, logged with the address. The data has left the WBB,
       so later reads return the memory's contents.
   * - Poison received in DAT in or ``m_axi_ruser_i``
     - ``ERR_POISON_IN``
     - 1
     - The granules are stored and forwarded as poison.
   * - AXI R or B with no outstanding transfer of that ID
     - ``ERR_AXI_BAD_ID``
     - 2
     - Accepted and dropped.
   * - Unknown REQ opcode, or a request other than WriteUnique and StashWrite
       from a node that is not a cluster
     - ``ERR_BAD_REQ``
     - 2
     - Completed by Comp with ``RESP_NDERR`` without a tracker. The credit of
       its REQ lane is returned. No data may follow.
   * - Resend (``allow_retry`` clear) from a node that holds no PCrdGrant of
       its class
     - ``ERR_BAD_REQ``
     - 2
     - Logged with reason 2 (no credit) when it takes a tracker. Until then it
       waits at the head of the priority lane under the test of a new
       request. It is then served normally.
   * - StashWrite whose target is not a cluster
     - None
     - None
     - Not an error. Served as WriteUnique into the stash partition.
   * - RSP in flit with an unknown opcode, a home ID that is not live, or a
       response that its home ID does not expect
     - ``ERR_BAD_RSP``
     - 2
     - Dropped. The credit is returned. A CompAck is matched by its home ID
       alone, whatever its source.
   * - SnpResp with ``pull`` set that does not answer a SnpStash
     - ``ERR_BAD_RSP``
     - 2
     - Logged and counted as a SnpResp with ``pull`` clear, so the snoop
       completes.
   * - SnpResp with ``pull`` set from a node other than the stash target
     - ``ERR_BAD_RSP``
     - 2
     - Dropped. The SnpStash completes with the target's own answer.
   * - DAT in flit with an unknown opcode, a home ID that is not live, or data
       that its home ID does not expect
     - ``ERR_BAD_DAT``
     - 2
     - Dropped. The credit is returned. A WriteUnique or StashWrite expects one
       WriteData, and a WriteBack one CBWriteData, from the cycle after its
       DBIDResp or CompDBIDResp leaves the slice. A flit that arrived before
       that, a second flit, the other opcode and a WriteData with ``cancel``
       set are not expected. Write data is matched by its home ID and opcode
       alone, whatever its source.
   * - APB access to an unmapped address, write to a read-only register, or
       write with partial strobes
     - None
     - None
     - ``apb_pslverr_o`` with the transfer. No effect.

An error that can be located logs its line address, set and way. For tag and
SF errors the address is that of the pass that found the error. When two errors
of one class arrive in one cycle, one of them is logged as the first error (the
choice is free) and both are counted.

12 Reset
========

12.1 Reset of the slice
-----------------------

``rst_ni`` is asserted asynchronously and released through a two-stage
synchronizer, so the slice leaves reset on the second rising edge of ``clk_i``
after ``rst_ni`` rises. That cycle is called the first cycle after reset. The
slice has one clock domain, so this is the only reset. It has the effects
below.

1. Every tracker, BI entry, queue, WBB entry and outstanding AXI transfer is
   forgotten. Outstanding requests get no response.
2. The SF and every dirty LLC line are lost. The initialization sweep that
   follows writes every tag and SF row invalid, and ``PART_OCC`` reads zero.
3. Registers take their reset values. ``NODE_MAP``, masks and quotas that
   differ from them must be programmed again before traffic starts.

The ports behave as follows from the first cycle after reset.

==========================  ==================================================================
Port                        Behaviour
==========================  ==================================================================
APB                         Transfers are accepted from the first cycle after reset. A
                            transfer started earlier waits with ``apb_pready_o`` low.
Fabric inbound              No credit is returned until the initialization sweep ends
                            (``STATUS.init_done``), so no flit may be sent before it.
Fabric outbound             Valids are low in reset. Outbound credits are zero, so no flit
                            is sent before the mesh stop returns credits.
AXI                         Every valid and ready is low in reset, and the valids stay low
                            during the sweep. An R or B response received after reset
                            matches no outstanding ID and is dropped as ``ERR_AXI_BAD_ID``.
PMU                         ``pmu_accept_o``, ``pmu_deny_o`` and ``pmu_active_o`` are low.
                            A request is answered after the sweep. The state is ON.
``irq_o``                   Low.
==========================  ==================================================================

12.2 Link partners
------------------

The mesh stop and the memory subordinate must be reset together with the
slice, and every requester must be reset, with its L2 invalidated, before
traffic resumes. The table below gives what is lost if the slice is reset
alone. No recovery from that case is defined.

.. list-table:: Effects of a reset of the slice alone
   :header-rows: 1
   :widths: 30 70

   * - Partner not reset
     - Consequence
   * - Mesh stop
     - It keeps the credits of the slice's inbound buffers and receives a full
       set again, so it can overflow them. Flits in flight towards the slice,
       and responses the mesh stop still holds, refer to home IDs that no
       longer exist.
   * - Memory subordinate
     - Responses to transfers issued before the reset can return after it. One
       that matches a new transfer's ID is taken as that transfer's response,
       so stale data or a false completion is delivered. One that matches no
       outstanding ID is dropped and logged.
   * - Requesters
     - Lines held in the L2s are no longer in the SF, so they are never
       snooped. Two clusters can then hold one line writable, and a cluster's
       M data can be overwritten by a later write. Requests outstanding at the
       reset never complete.
   * - Memory
     - Dirty LLC lines and WBB data that had not been written are lost, so
       memory keeps older data.

13 Collisions
=============

The table below gives the outcome wherever requests can meet on one line, one
set or one resource. "Free" means that either order can occur and the testbench
must accept both.

.. list-table:: Collisions and outcomes
   :header-rows: 1
   :widths: 32 68

   * - Meeting
     - Outcome
   * - Two requests for one line, from any nodes
     - Served one at a time in the order the slice accepts them. The order of
       arrival of requests from different nodes is free.
   * - A request for a line with a live BI
     - Waits behind the BI if the BI is ahead of it. A BI is placed ahead of a
       transaction whose pass is not done (section 5.8).
   * - SF eviction of a line whose active transaction has made its pass
     - The BI follows that transaction and snoops after it retires, so it
       also invalidates a grant that the transaction has just made.
   * - SF eviction of a line whose owner is mid-WriteBack
     - The BI is placed ahead of the WriteBack if its pass is not done. The
       owner answers the BI with SnpRespData and later sends CBWriteData
       cancelled, or, if it has already sent the data, answers SnpResp
       ``ST_I``. No data is lost.
   * - WriteBack behind another request for the same line
     - CompDBIDResp waits until the WriteBack is active. A snoop of the older
       transaction takes the dirty data, and the CBWriteData is then
       cancelled.
   * - Snoop to a cluster that has a request outstanding for the line
     - Answered at once by rule 4 of section 6. The request is served later
       against the new SF state. A CleanUnique whose line was invalidated
       meanwhile receives CompData.
   * - StashWrite to a cluster that is evicting the same line
     - If the eviction is ahead, it completes first. If it is behind, the
       StashWrite's SnpUnique takes the data, the target declines the SnpStash
       because its request is outstanding, the second pass clears its
       presence, and the WriteBack is then cancelled. The line stays in the
       LLC.
   * - Stash target with any request outstanding for the line
     - Declines. That request is served after the StashWrite retires.
   * - Two StashWrites or WriteUniques for one line
     - Served in order of acceptance. DBIDResp of both may be sent at once,
       and both sets of data are held until each becomes active.
   * - Store by a cluster holding the line in E or M while a WriteUnique or
       StashWrite for the line waits behind the line's chain
     - Legal. The store is ordered before the write, which is ordered when its
       pass snoops the holders (section 5.2). The write's SnpUnique takes the
       stored data, and a partial write keeps the stored bytes where its byte
       enables are clear.
   * - Two passes for different lines of one set
     - Decided in pick order. A pass two or three cycles behind the other
       decides on the other's result, and one a cycle behind is replayed with
       no side effect, so the order between them is free.
   * - Allocations competing for ways of one set
     - Ways reserved by live transactions are not candidates. With no
       candidate the request is served without allocation.
   * - LLC victim way equal to the way of the same pass's SF victim
     - Excluded from the candidates, so the BI's dirty data and the fill never
       meet in one way.
   * - Writes to a line whose data is in the WBB
     - The entry is overwritten in place. Memory receives only the newest
       data.
   * - Read miss on a line in the WBB or in an AXI write in flight
     - Data from the WBB entry, or the read waits for the B response.
   * - WBB entry reserved for data still to come (BI or possible dirty snoop
       data) whose older data drains to memory
     - The entry stays allocated to its line until the data or a clean
       response arrives.
   * - WBB full, memory trackers full, bank or snoop queue full
     - The pass is replayed when the resource frees. Nothing is visible at
       the ports except delay.
   * - All trackers busy
     - A new request waits at the head of its lane and is answered with
       RetryAck and an owed credit as section 5.7 states. A freed tracker goes
       first to a pass waiting for a BI tracker, then to PCrdGrants round robin
       over nodes and classes, then to the waiting request.
   * - A resend or a WriteBack is sent while a new normal request waits at
       the head of the new lane
     - It is sent on a priority-lane credit, queued in the priority lane and
       decided past the waiting head. The waiting head keeps its wait count
       and is not answered because of it.
   * - A new normal request and an eviction request or a resend of another
       node for the same line, both queued at once
     - Free. The one accepted first is ordered first on the line, whatever
       their order of arrival (section 5.2).
   * - Both lane heads can be decided in the same cycle
     - The lanes take turns, one head per cycle. A head that becomes due for
       RetryAck in a cycle in which the other lane is served is answered in a
       later cycle.
   * - An eviction request waits at the head of the priority lane while
       resends are queued behind it
     - The resends wait until every eviction request ahead of them is
       accepted or answered. Each failing eviction request ahead adds up to
       ``RETRY_WAIT`` + 1 cycles. The resends keep their held trackers
       meanwhile, and an eviction request can fail on exactly those trackers.
   * - Every slot of one REQ lane taken
     - No credit of that lane is returned until one of its heads is decided.
       No RetryAck is sent for it. The other lane's credits are returned as
       before, so a WriteBack, Evict or resend sent while the new lane is
       full of failing heads enters on a priority-lane credit and takes a
       reserved or held tracker past them.
   * - A resend waits at the sender while the priority lane is full of
       eviction requests that fail their class test
     - Each failing eviction head is answered with RetryAck after
       ``RETRY_WAIT`` + 1 cycles and frees one priority-lane slot. The sender
       may spend that credit on another eviction request before the resend,
       so the slice sets no bound on the resend's wait at the sender.
   * - A pass waits for a BI tracker while new requests wait at the lane heads
     - Each waiting new request gets RetryAck in the first cycle of that wait
       in which its lane is served, whatever its wait count. No PCrdGrant is sent and no
       new request is accepted until the BI has a tracker. A resend at the
       head of the priority lane takes a free tracker when one exists. If the
       BI took the last one, the resend waits at the head until a tracker
       frees, and it is never retried.
   * - Reset while requests wait at the lane heads or credits are owed
     - The lanes, wait counts, owed and granted credits are forgotten with the
       rest of the slice (section 12.1), and no PCrdGrant follows a RetryAck
       sent before the reset. Every requester must be reset with the slice
       (section 6, rule 13), so none waits for that PCrdGrant.
   * - PMU request for RETENTION or OFF while a request waits at a lane head, a
       PCrdGrant is owed, or a RetryAck or PCrdGrant is still to be sent
     - Denied, because the slice is not idle (section 10.2). A credit whose
       PCrdGrant has been sent does not keep the slice busy. Its resend is
       queued when it arrives, raises ``pmu_active_o``, and takes its held
       tracker once the clocks are restored.
   * - Evict that received RetryAck, then a read of the same line from the
       same cluster
     - Not allowed. The cluster sends the read only after the Evict's resend
       has completed (section 6, rule 1). If the read were accepted first, the
       late Evict would clear the reader's presence while it holds the line,
       and a later ReadUnique from another cluster would not snoop it. The
       slice does not detect this.
   * - BI table full
     - A reserved tracker holds the BI. If none is free, the pass is replayed.
   * - RetryAck and the PCrdGrant that follows it
     - Arrival order at the node is free. A node must keep a PCrdGrant that
       arrives first.
   * - Outbound channel without credit
     - The flit waits. Inbound RSP and DAT never wait for it.
   * - Same-cycle flits on both RSP in lanes, also for one home ID
     - Both are taken.
   * - Comp to a WriteUnique or StashWrite and a later request for the line
     - Any request accepted after the WriteUnique sees its data.
   * - Comp to the I/O agent and SnpStash to the target
     - Free.
   * - Way mask shrinking while a fill to a removed way is in flight
     - The fill completes into its reserved way. The line stays valid, hits
       and counts for its partition until replaced.
   * - Quota lowered below occupancy
     - No line is evicted. The partition then replaces only its own lines.
   * - Scrub repair and a write to the same line
     - The repair is ordered in the line's order, so the write is never
       overwritten.
   * - Maintenance operation and a live transaction on a line it covers
     - The operation waits for the reserved way. The line is cleaned before or
       after the transaction, which is free. No data is lost.
   * - Maintenance command while another operation or the drain for
       WAYS_REDUCED runs, or while a command is held
     - Ignored. ``MAINT_CMD.busy`` reads 1.
   * - Maintenance command during the flush for OFF
     - Held, and started after the wake and the initialization sweep, or
       after the stopped flush when the entry is denied (section 9.1).
   * - PMU request for WAYS_REDUCED during a maintenance operation, such as a
       partition flush
     - Denied.
   * - PMU request for RETENTION or OFF with traffic or maintenance pending
     - Denied.
   * - Fabric request during the drain for WAYS_REDUCED
     - Served. The draining ways do not allocate.
   * - Fabric request during the flush for OFF
     - The flush stops and the PMU request is denied.
   * - PMU request during reset or the initialization sweep
     - Answered after the sweep.
   * - ``NODE_MAP`` write while traffic or SF entries exist
     - Undefined. ``NODE_MAP`` must be written only after reset, before the
       first request.
   * - Interrupt event and a W1C write to the same bit
     - The bit stays set.
   * - Counter event and ``EVT_CTRL.clear``
     - The event is lost.
   * - Two errors of one class in one cycle
     - One is logged as first (free) and both are counted.
