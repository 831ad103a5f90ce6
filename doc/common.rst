.. =============================================================================
   common.rst : common block library datasheet
   =============================================================================

==================================
Bolster-LLC Common Block Library
==================================

1 Design
========

The common library in ``rtl/common`` holds the blocks that every unit shares:
the single-port and 1R1W RAM wrappers, the clock-gate wrapper, the reset
synchronizer, a flop FIFO, a round-robin arbiter with its priority encoders,
and the SECDED encoders and decoders for data granules, tag entries and
snoop-filter entries. All clocked blocks run on ``clk_i`` with the active-low
asynchronous reset ``rst_ni``. The file list ``rtl/common/common.f`` names
``blr_pkg`` first, then the two library packages (``blr_ram_pkg`` with the
macro table and ``blr_secded_pkg`` with the code table), then the modules.

Every clocked module carries concurrent assertions through the macros of
``blr_assert.svh``. The purely combinational modules (encoders and SECDED)
have no clock, so they carry deferred immediate assertions instead, compiled
out when ``BLR_NO_SVA`` is defined.

2 RAM wrappers
==============

2.1 Operation
-------------

``blr_ram_sp`` takes one read or one write per cycle. ``blr_ram_1r1w`` takes
one read and one write per cycle, to different rows. A read issued in cycle T
returns its data on ``rdata_o`` in cycle T+2, with ``rvalid_o`` high for that
one cycle. The address goes into the macro at the end of cycle T, and the
data is captured in the wrapper's output flop at the end of cycle T+1. The
output flop loads only on a returning read, so ``rdata_o`` holds the last read
data until the next read returns. Writes are full rows, because the macros
have no write mask. A write in cycle T is seen by a read issued in cycle T+1
or later, and a read issued in cycle T returns the old row when that row is
written in cycle T+1.

Reset clears ``rvalid_o`` and the read pipeline but not the array, so the
contents survive a reset of the domain. No access may be made while
``rst_ni`` is low.

The parameters are listed below. ``ADDR_W`` is derived and must not be set.

===============  =======  ====================================================
Parameter        Default  Meaning
===============  =======  ====================================================
``DEPTH``        64       Rows
``WIDTH``        32       Bits per row
``FORCE_MACRO``  0        Map onto macros even at 4,096 bits or fewer
``ADDR_W``       derived  ``$clog2(DEPTH)``, at least 1
===============  =======  ====================================================

The ports of ``blr_ram_sp`` are listed below.

=============  ===  ==========  ================================================
Port           Dir  Width       Meaning
=============  ===  ==========  ================================================
``clk_i``      in   1           Clock
``rst_ni``     in   1           Asynchronous reset, active low
``req_i``      in   1           Access this cycle
``we_i``       in   1           Write when high, read when low
``addr_i``     in   ``ADDR_W``  Row, below ``DEPTH``
``wdata_i``    in   ``WIDTH``   Write data
``rvalid_o``   out  1           Read data valid, two cycles after the read
``rdata_o``    out  ``WIDTH``   Read data, held until the next read returns
``sleep_i``    in   1           Light sleep
``pgate_i``    in   1           Power gate, contents lost
=============  ===  ==========  ================================================

The ports of ``blr_ram_1r1w`` are listed below.

=============  ===  ==========  ================================================
Port           Dir  Width       Meaning
=============  ===  ==========  ================================================
``clk_i``      in   1           Clock
``rst_ni``     in   1           Asynchronous reset, active low
``re_i``       in   1           Read this cycle
``raddr_i``    in   ``ADDR_W``  Read row, below ``DEPTH``
``rvalid_o``   out  1           Read data valid, two cycles after the read
``rdata_o``    out  ``WIDTH``   Read data, held until the next read returns
``we_i``       in   1           Write this cycle
``waddr_i``    in   ``ADDR_W``  Write row, below ``DEPTH``, not ``raddr_i``
                                when both ports are used
``wdata_i``    in   ``WIDTH``   Write data
``sleep_i``    in   1           Light sleep
``pgate_i``    in   1           Power gate, contents lost
=============  ===  ==========  ================================================

A read and a write of the same row in one cycle are illegal, because the
fakeregfile macros do not define which data such a read returns. A unit that
can do this must forward the write data itself.

2.2 Light sleep and power gating
--------------------------------

While ``sleep_i`` is high the array keeps its contents and takes no access.
Waking takes two cycles: if ``sleep_i`` is low from cycle F on, the first
legal access is in cycle F+2. While ``pgate_i`` is high the array takes no
access either, and the contents are lost. The simulation model scrambles
every row with random data when ``pgate_i`` rises, so a read of a row that has
not been written since returns garbage. An access after ``pgate_i`` falls needs
no wake time in the model.

The ASAP7 fakeram7 and fakeregfile macros have no light-sleep or power-gate
pins. In the synthesis view ``sleep_i`` and ``pgate_i`` therefore drive
nothing, and their effect exists only in the simulation model, the assertions
and the enable counts.

2.3 Assertions
--------------

The wrappers check their use with the assertions below. The names appear in
the failure message.

=======================  =====================================================
Assertion                Fires when
=======================  =====================================================
``NoAccessInSleep``      An access is made while ``sleep_i`` is high
``NoAccessInWake``       An access is made within two cycles after
                         ``sleep_i`` falls
``NoAccessGated``        An access is made while ``pgate_i`` is high
``NoAccessInReset``      An access is made while ``rst_ni`` is low
``NoSameRowReadWrite``   ``blr_ram_1r1w`` reads and writes one row in a cycle
``AddrInRange``          An address is ``DEPTH`` or more (``ReadAddrInRange``
                         and ``WriteAddrInRange`` in ``blr_ram_1r1w``)
``*Known``               A control input or an access address is unknown
=======================  =====================================================

2.4 Enable counts
-----------------

In simulation (``SYNTHESIS`` not defined) every wrapper instance keeps three
counters that a testbench can read hierarchically, for example
``u_bank.u_ram.read_count``. They are cleared while ``rst_ni`` is low.

==================  ====================  ======================================
Counter             Type                  Counts
==================  ====================  ======================================
``access_count``    ``longint unsigned``  Port enables, reads plus writes
``read_count``      ``longint unsigned``  Cycles with a read
``write_count``     ``longint unsigned``  Cycles with a write
==================  ====================  ======================================

One access of a tiled array enables every macro of one row of tiles, which is
one wrapper access in these counts.

2.5 Macro mapping
-----------------

An array of 4,096 bits or fewer is built from flops, because the flow refuses
larger memories, unless ``FORCE_MACRO`` is set. A larger array is tiled from
one macro type: ``blr_ram_sp`` uses the fakeram7 single-port macros and
``blr_ram_1r1w`` the fakeregfile 1R1W macros. The type chosen is the one that
needs the fewest macros, and among those the least total area. The array is
tiled in depth and width with generate loops. The upper address bits select a
row of tiles, and only the macros of that row are enabled. A registered copy
of the read row selects that row's read data into the output flop. Unused top bits of
the last column are written with zeros and never read. The fakeregfile write
mask is tied to all ones and both its clocks to ``clk_i``.

The macros known to the wrapper are listed below with their figures from the
platform liberty files. Their port blackboxes are in ``syn/macros``.

======================  =====  =====  =========  ===================
Macro                   Rows   Bits   Area um2   Ports
======================  =====  =====  =========  ===================
``fakeram7_64x21``      64     21     56.435     single port
``fakeram7_64x25``      64     25     67.185     single port
``fakeram7_64x28``      64     28     75.247     single port
``fakeram7_64x256``     64     256    1517.411   single port
``fakeram7_128x64``     128    64     343.985    single port
``fakeram7_256x32``     256    32     343.985    single port
``fakeram7_256x34``     256    34     365.484    single port
``fakeram7_256x256``    256    256    2751.883   single port
``fakeram7_2048x39``    2048   39     3353.857   single port
``fakeregfile_32x46``   32     46     82.413     1R1W
``fakeregfile_64x64``   64     64     229.324    1R1W
``fakeregfile_128x64``  128    64     275.188    1R1W
======================  =====  =====  =========  ===================

The rule gives the mapping below for the slice's arrays. Each row was checked
by the ``common_ram_macro`` test against a separate implementation of the rule,
and the full-size tag, SF and data rows by a Yosys elaboration with the
blackboxes.

=========================  ===========  ================================
Array (one wrapper)        Rows x bits  Macros
=========================  ===========  ================================
Tag bank                   512 x 752    2 deep by 3 wide fakeram7_256x256
SF bank                    512 x 928    2 deep by 4 wide fakeram7_256x256
Data way group             2048 x 576   15 wide fakeram7_2048x39
Tag bank, 256 sets         64 x 800     4 wide fakeram7_64x256
SF bank, 256 sets          64 x 976     4 wide fakeram7_64x256
Data way group, 256 sets   256 x 576    3 wide fakeram7_256x256
Data buffer bank           56 x 584     10 wide fakeregfile_64x64
Write-back buffer          16 x 520     9 wide fakeregfile_64x64
Tracker payload            96 x 37      flops, or one fakeregfile_128x64
                                        with ``FORCE_MACRO``
=========================  ===========  ================================

Simulation uses the flop model for every size unless ``BLR_RAM_MACROS`` is
defined, which selects the tiled view with testbench models of the macros.

2.6 Test backdoor
-----------------

The flop model of both wrappers has two functions that a testbench calls by
hierarchical reference, for example to inject ECC errors or to read a tag row
without an access. They are compiled only when ``SYNTHESIS`` is not defined
and sit in the ``g_flop`` generate block, so the synthesized design cannot
reach them. The tiled macro view (``BLR_RAM_MACROS``) has the same two
functions in its ``g_macro`` block, and a call there stops the simulation
with ``$fatal``, because those arrays live in the macro models. Both sets of
functions come from the macros ``BLR_RAM_BACKDOOR`` and
``BLR_RAM_BACKDOOR_STUB`` of ``rtl/include/blr_ram_backdoor.svh``, which
both wrappers include.

The functions are listed below.

===============================================  ===============================
Call                                             Effect
===============================================  ===============================
``<ram>.g_flop.backdoor_flip(row, bit)``         Inverts bit ``bit`` of row
                                                 ``row`` at once
``<ram>.g_flop.backdoor_read(row)``              Returns row ``row`` as stored,
                                                 ``WIDTH`` bits, check bits
                                                 included
===============================================  ===============================

Both arguments are ``int unsigned``. A row at or above ``DEPTH`` or a bit at
or above ``WIDTH`` stops the simulation with ``$fatal``. A flip takes effect
between clock edges, so a read whose data the wrapper has not yet captured
(the cycle after its address) returns the flipped row. Flips are not counted
in the enable counters and are not checked against sleep or power gating.

The slice's tag, SF and data arrays are reached by the paths below, relative
to the slice instance (``blr_tb_top.g_slice[s].u_slice`` in the top-level
testbench). Set ``set`` is held in bank ``b = set[1:0]`` at row
``r = set >> 2``. Way ``w`` of a data line is in way group ``g = w >> 2`` at
macro row ``{r, w[1:0]}``, that is ``4 * r + w % 4``.

==================  ============================================================
Array               Path
==================  ============================================================
Tag bank ``b``      ``u_tag_pipe.g_bank[b].u_tag_ram``
SF bank ``b``       ``u_tag_pipe.g_bank[b].u_sf_ram``
Data group ``g``    ``u_data_array.g_bank[b].u_bank.g_group[g].u_macro``
==================  ============================================================

A tag row holds the codewords of the 16 ways, way ``w`` in bits
``[w*TAG_CW +: TAG_CW]``. Each codeword carries the ``tag_entry_t`` in its low
``TAG_ENTRY_W`` bits and the ``TAG_ECC_W`` check bits above. An SF row is laid
out the same way with ``SF_CW``, ``sf_entry_t`` and ``SF_ECC_W``. A data row
holds eight (72,64) granule codewords, granule ``k`` in bits
``[72*k +: 72]``, each with its 64 data bits low and the eight check bits
above. The widths at both sizes, from ``blr_pkg``, are listed below.

================  ================  ==========  ========  ========
Row               Entry type        Entry bits  Codeword  Row bits
================  ================  ==========  ========  ========
Tag, 2,048 sets   ``tag_entry_t``   40          47        752
Tag, 256 sets     ``tag_entry_t``   43          50        800
SF, 2,048 sets    ``sf_entry_t``    51          58        928
SF, 256 sets      ``sf_entry_t``    54          61        976
Data, any size    granule           64          72        576
================  ================  ==========  ========  ========

3 Clock gate
============

``blr_clock_gate`` passes ``clk_i`` to ``clk_o`` in every cycle whose enable,
``enable_i`` or ``test_en_i``, was high just before the rising edge. A change
of the enable while the clock is high reaches ``clk_o`` only after the clock
falls, so the gated clock has no glitch. The simulation model is a latch that
is open while the clock is low, followed by an AND gate. Synthesis
instantiates the ASAP7 cell ``ICGx1_ASAP7_75t_R`` (pins ``CLK``, ``ENA``,
``SE``, ``GCLK``), whose blackbox is in ``syn/macros``.

=============  ===  =====  ===================================================
Port           Dir  Width  Meaning
=============  ===  =====  ===================================================
``clk_i``      in   1      Clock
``enable_i``   in   1      Clock enable for the next cycle
``test_en_i``  in   1      Scan enable, forces the clock on
``clk_o``      out  1      Gated clock
=============  ===  =====  ===================================================

``blr_clock_gate_warm`` adds ``rst_ni`` and holds the gate open in reset and
for ``WARM_CYCLES`` cycles after it (2 by default, at least 1), so the flops
behind the gate leave their reset values before ``enable_i`` takes over. It
is one shift register of ``WARM_CYCLES`` flops, set in reset, ORed into the
enable of a ``blr_clock_gate``. The snoop engine and the memory port use it.
The tag pipeline's stage gates and the data array's bank gates use
``blr_clock_gate`` directly.

4 Reset synchronizer
====================

``blr_reset_sync`` drives ``rst_no`` low at once when ``rst_ni`` falls, and
high at the second rising edge of ``clk_i`` after ``rst_ni`` rises. It is two
flops with asynchronous reset.

==========  ===  =====  =====================================================
Port        Dir  Width  Meaning
==========  ===  =====  =====================================================
``clk_i``   in   1      Clock
``rst_ni``  in   1      Asynchronous reset input, active low
``rst_no``  out  1      Reset with synchronous release, active low
==========  ===  =====  =====================================================

5 FIFO
======

``blr_fifo`` is a flop FIFO of ``DEPTH`` entries of ``WIDTH`` bits with
valid/ready ports on both sides. An entry pushed in cycle T is at the head in
cycle T+1. ``in_ready_o``, ``out_valid_o`` and ``count_o`` come from flops.
``in_ready_o`` is low while the FIFO is full, in reset, and in the first cycle
after reset, so nothing is accepted while the FIFO is in reset. A full FIFO
does not accept a push in a cycle in which it is popped, so a FIFO of one
entry moves at most one entry every two cycles, and two entries are needed for
one transfer per cycle. ``out_valid_o`` and ``out_data_o`` hold until the head
is popped. Any ``DEPTH`` from 1 up is legal.

===============  ===  ===========  ==========================================
Port             Dir  Width        Meaning
===============  ===  ===========  ==========================================
``clk_i``        in   1            Clock
``rst_ni``       in   1            Asynchronous reset, active low
``in_valid_i``   in   1            Push offered
``in_ready_o``   out  1            Push accepted when valid is high
``in_data_i``    in   ``WIDTH``    Push data
``out_valid_o``  out  1            Head valid
``out_ready_i``  in   1            Pop when valid is high
``out_data_o``   out  ``WIDTH``    Head data
``count_o``      out  ``COUNT_W``  Entries held, ``COUNT_W`` =
                                   ``$clog2(DEPTH + 1)``
===============  ===  ===========  ==========================================

The FIFO asserts ``NoPushWhenFull``, ``NoPopWhenEmpty``, ``CountInRange``,
``NotReadyWhenFull``, ``ValidMatchesCount`` and ``OutHeldUntilPop``.

6 Arbiter and encoders
======================

``blr_prio_enc`` finds the lowest set bit of ``in_i`` and gives it as
``onehot_o`` and ``index_o``, with ``valid_o`` high when any bit is set. The
input is split into groups of ``GROUP`` bits (default 8). Each group and the
group level pick their lowest bit with a log-depth prefix OR, so no carry
chain runs across the word. ``blr_onehot_to_bin`` turns a one-hot vector into
its index with one OR tree per index bit, and gives 0 for an all-zero input.

``blr_rr_arb`` grants one of ``N`` requesters per cycle, combinationally from
``req_i``. A mask flop holds the requesters above the one granted at the last
``advance_i``. The lowest masked requester wins, and when none of them
requests, the lowest requester wins, so the search wraps. The mask moves only
in a cycle with ``advance_i`` high and a grant, so a grant that is not taken
is offered again. After reset requester 0 has the highest priority.

=================  ===  ===========  ========================================
Port               Dir  Width        Meaning
=================  ===  ===========  ========================================
``clk_i``          in   1            Clock
``rst_ni``         in   1            Asynchronous reset, active low
``req_i``          in   ``N``        Requests
``advance_i``      in   1            The grant is taken, move the pointer
``grant_o``        out  ``N``        One-hot grant, a subset of ``req_i``
``grant_index_o``  out  ``INDEX_W``  Index of the grant
``grant_valid_o``  out  1            Any request
=================  ===  ===========  ========================================

The arbiter asserts ``GrantOneHot``, ``GrantIsRequested``,
``GrantWhenRequested`` and ``IndexMatchesGrant``.

7 SECDED
========

7.1 Code
--------

``blr_secded_enc`` and ``blr_secded_dec`` implement an odd-weight-column
(Hsiao) code for ``DATA_W`` data bits with ``CHECK_W`` =
``blr_pkg::secded_check_w(DATA_W)`` check bits, for ``DATA_W`` up to 502. The
codeword holds the data in bits ``[DATA_W-1:0]`` and the check bits above
them. The column of data bit i is the i-th value in this order: all
``CHECK_W``-bit values of weight 3 in increasing order, then those of weight
5, and so on. Check bit k has the column with only bit k set. Check bit k is
the XOR of the data bits whose column has bit k set, and the syndrome is the
XOR of the received check bits with those recomputed from the received data.

The widths used in the slice are listed below.

=======================  ========  =========  ========  ======================
Code                     Data      Check      Codeword  Data columns
=======================  ========  =========  ========  ======================
Data granule             64        8          72        56 of weight 3, 8 of
                                                        weight 5
Tag entry, 2,048 sets    40        7          47        35 of weight 3, 5 of
                                                        weight 5
SF entry, 2,048 sets     51        7          58        35 of weight 3, 16 of
                                                        weight 5
Tag entry, 256 sets      43        7          50        35 of weight 3, 8 of
                                                        weight 5
SF entry, 256 sets       54        7          61        35 of weight 3, 19 of
                                                        weight 5
=======================  ========  =========  ========  ======================

The decoder is purely combinational. A zero syndrome means no error. A
syndrome equal to a data column flips that data bit, and one with a single bit
set marks a check-bit error. Both raise ``single_err_o``. Any other nonzero
syndrome raises ``double_err_o``, and the data bits pass through unchanged.
That covers every double error and those larger errors that match no column.

``blr_tag_ecc_enc`` and ``blr_tag_ecc_dec`` wrap the code for ``tag_entry_t``
(``tag_cw_t`` codewords, ``TAG_ECC_W`` check bits), and ``blr_sf_ecc_enc`` and
``blr_sf_ecc_dec`` for ``sf_entry_t`` (``sf_cw_t``, ``SF_ECC_W``). The decoder
ports are ``codeword_i``, ``entry_o`` (or ``data_o``), ``single_err_o``,
``double_err_o`` and ``syndrome_o``.

7.2 Granule code with poison
----------------------------

``blr_secded72_enc`` encodes a 64-bit granule (``data_i``, ``poison_i``) into
``codeword_o``. When ``poison_i`` is high, check bits 0 to 6 are inverted, so a
poisoned granule read without error has syndrome 8'h7f. That value has odd
weight, so no double error produces it, and weight 7, so no single error does,
because every column has weight 1, 3 or 5. Inverting all eight check bits
would not work with this code: every weight-5 column is the complement of a
weight-3 column, and a double error on such a pair gives syndrome 8'hff.

``blr_secded72_dec`` takes ``codeword_i`` and gives ``data_o``,
``corrected_o``, ``uncorrectable_o``, ``poison_o`` and ``syndrome_o``. At most
one of the three flags is high. The outcomes are listed below, for a granule
that holds data d when it was written.

========================  ==========================  ========================
Read                      Flags                       ``data_o``
========================  ==========================  ========================
Clean                     none                        d
Clean, one flip           ``corrected_o``             d
Clean, two flips          ``uncorrectable_o``         not defined
Poisoned                  ``poison_o``                d
Poisoned, one flip        ``uncorrectable_o``         not defined
Poisoned, two flips       ``uncorrectable_o`` or      not defined
                          ``corrected_o``
========================  ==========================  ========================

A poisoned granule with one more flipped bit is reported as uncorrectable, not
as poison. Both lead to a poisoned granule in the data path, so no data is
passed as good. A poisoned granule with two flipped bits lies outside what the
code guarantees. The ``common_secded`` test found that 1,398 of the 2,556 such
flip pairs (55 percent) give the syndrome of a single column and are reported
as corrected (``make test``), with the poison lost and one data or check bit
changed. The other 1,158 are reported as uncorrectable. None is reported as clean.

8 Verification
==============

The library is checked by the unit tests in ``dv/unit/common``. Each test
compares the blocks with a model written in the testbench and runs with
assertions on, from random initial state. ``make test`` runs the tests below
with the seeds of ``dv/tests.txt``, and they pass. The random tests also pass
with seeds 2, 3, 7, 11 and 12345, which are not in the test list.

=========================  =====================================================
Test                       Checks
=========================  =====================================================
``common_ram``             Random reads and writes against a shadow array in
                           seven wrappers (16x32, 512x752, 2048x576, 56x584,
                           96x37, 16x520, 2x1): data and ``rvalid_o`` exactly
                           two cycles after the read, held read data, sleep
                           with access at the first legal cycle, power gating
                           with loss of contents, three resets in traffic
                           with an access in the first cycle after each, and
                           the enable counters. In two more wrappers (24x70,
                           one of each kind) the backdoor read against port
                           writes, and 400 rounds of backdoor flips seen by a
                           port read and a backdoor read
``common_ram_macro``       The same checks on the tiled macro view of eight
                           wrappers, with testbench macro models that scramble
                           read data in every cycle without a read, and the
                           macro choice against a separate implementation of
                           the rule (loss on gating is not modelled there)
``common_ram_neg_*``       Five runs that must stop on one named assertion:
                           access in sleep, in the wake window, while gated,
                           in reset, and a same-row read and write
``common_fifo``            Six FIFOs (depth 1, 2, 3, 4, 7, 16) against a queue
                           model under changing push and pop rates, with
                           resets in traffic
``common_arb``             Six arbiters (1, 5, 13, 16, 96 and 112 requesters)
                           against a behavioural round robin, and six priority
                           encoders, exhaustively up to 14 inputs and on
                           random words above
``common_secded``          Every single and every double flip of four to six
                           words at each width (64 with poison, tag, SF, 1,
                           11, 26, 64, 120), each codeword against a
                           reference encoder, and five poisoned words with
                           every single and double flip
``common_secded_256``      The same at the 256-set tag and SF widths
``common_clock_reset``     Gated clock against the enable before each edge,
                           enable changes in the high phase, and 200 reset
                           assertions and releases at random points
=========================  =====================================================

The expected-failure runs are listed in ``dv/unit/common/negative.txt`` and run
by ``dv/unit/common/expect_fail.sh``. A run passes only if the simulation stops
with a nonzero status after printing its violation marker, and the first error
after the marker is the named assertion.

9 Limitations
=============

The library has the limitations below.

* The macros have no sleep or power-gate pins, so light sleep and power gating
  save nothing in the synthesis view. Their effect exists only in simulation.
* The tiled macro view is simulated with testbench models written from the
  liberty files, not with models from the PDK, which ships none that work.
* The FIFO with a RAM behind it (over 4,096 bits) is not built. Large queues
  must combine ``blr_ram_1r1w`` and their own pointers.
* A poisoned granule with two flipped bits can be reported as corrected with
  the poison lost, as described in section 7.2.
