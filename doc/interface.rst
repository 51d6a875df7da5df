====================================
Beaufort-HTM Interface Specification
====================================

1. Design
=========

Beaufort-HTM is the data-cache side of a best-effort hardware transactional
memory for one core of a 64-core server processor. It contains a 64 KiB 8-way
L1 data cache in four banks, a 1 MiB 16-way L2 that is inclusive of the L1,
and the conflict resolution logic of the chain-level requester-stalls policy
of "Acyclic Cost-Effective Requester-Stalls Hardware Transactional Memory"
(Section III). The paper's lane is called a level here.

Version management is lazy. Speculative stores are kept only in the L1 and
are marked by a per-line write-set bit (W). Loads of a transaction mark their
lines with a read-set bit (R). Conflicts are detected eagerly, when a forward
or invalidation from the directory meets a line of the read or write set.

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. Every port is synchronous to ``clk_i``. The neighbours of the
block are the core, the directory home node of the fabric (called the home),
and an APB master. This document specifies what is seen at the ports. It is
the reference for the transaction-level model, the home node model and every
check of the testbench.

2. Parameters and Address Layout
================================

2.1 Parameters
--------------

The top level ``bft_top`` has the parameters below. Every other size is fixed
in ``bft_pkg``.

================ ======= ===================================================
Parameter        Default Meaning
================ ======= ===================================================
``L1Sets``       128     L1 sets, a power of two, at least 4
``L2Sets``       1024    L2 sets, a power of two and a multiple of ``L1Sets``
``ApbAddrWidth`` 12      APB byte address width
================ ======= ===================================================

2.2 Build sizes
---------------

The block is built at three sizes. The line is 64 bytes in every build.

============ ======== ======== ============= ============= ======================
Build        L1Sets   L2Sets   L1 capacity   L2 capacity   Used by
============ ======== ======== ============= ============= ======================
Full         128      1024     64 KiB        1 MiB         synthesis and timing
Layout       32       128      16 KiB        128 KiB       place and route
Testbench    4        16       2 KiB         16 KiB        top-level tests
============ ======== ======== ============= ============= ======================

The fixed sizes are listed in the following table. They are the same in every
build.

=================================== =====
Item                                Value
=================================== =====
L1 ways                             8
L2 ways                             16
L1 miss entries                     16
L2 fabric request entries           32
L2 writeback entries                8
Store buffer entries                16
Load queue entries per load port    4
Maximum nesting depth               15
Physical address width              48
Core ID width                       6
Chain level width (valid + value)   7
Read-set signature banks            4
Read-set signature bits per bank    512
=================================== =====

2.3 Addresses and byte order
----------------------------

Addresses on the core ports are word addresses (``word_addr_t``, physical
address bits [47:3]). Addresses on the fabric are line addresses
(``line_addr_t``, physical address bits [47:6]). The word index inside a line
is physical address bits [5:3], and the L1 bank of a word is physical address
bits [4:3]. The L1 set index is the low ``log2(L1Sets)`` bits of the line
address and the L2 set index is the low ``log2(L2Sets)`` bits, so every line
of one L2 set maps to one L1 set.

Byte order is little-endian everywhere. Bit 0 of a word is bit 0 of the byte
at the lowest address. In a 512-bit line, word ``w`` occupies bits
``[64*w+63:64*w]``. Byte mask bit ``i`` of a store selects byte ``i`` of the
word, which is data bits ``[8*i+7:8*i]``.

3. Ports
========

3.1 Port list
-------------

The ports of ``bft_top`` are listed below. Struct types are packed and defined
in ``bft_pkg``. Arrays over the load ports are packed, port ``p`` in element
``p``. The reset value applies while ``rst_ni`` is low and until the
initialization of Section 11 is done. Payload outputs are undefined while the
matching valid is low.

============================ === ====== ===== ===========================================
Port                         Dir Width  Reset Meaning
============================ === ====== ===== ===========================================
``clk_i``                    in  1            clock
``rst_ni``                   in  1            asynchronous reset, active low
``core_id_i``                in  6            this core's ID, stable while out of reset
``core_ld_valid_i``          in  2            load request valid, per port
``core_ld_ready_o``          out 2      0     load request ready, per port
``core_ld_req_i``            in  2x50         ``ld_req_t`` per port
``core_ld_rsp_valid_o``      out 2      0     load response valid, per port
``core_ld_rsp_o``            out 2x69         ``ld_rsp_t`` per port
``core_st_valid_i``          in  1            store request valid
``core_st_ready_o``          out 1      0     store request ready
``core_st_req_i``            in  118          ``st_req_t``
``core_cmd_valid_i``         in  1            command valid
``core_cmd_ready_o``         out 1      0     command ready
``core_cmd_req_i``           in  10           ``cmd_req_t``
``core_cmd_rsp_valid_o``     out 1      0     command response valid
``core_cmd_rsp_o``           out 6            ``cmd_rsp_t``
``core_restart_valid_o``     out 1      0     restart request after an abort
``core_restart_ready_i``     in  1            restart accepted by the core
``core_restart_o``           out 12           ``restart_t``
``apb_psel_i``               in  1            APB select
``apb_penable_i``            in  1            APB enable
``apb_pwrite_i``             in  1            APB write
``apb_paddr_i``              in  12           APB byte address
``apb_pwdata_i``             in  32           APB write data
``apb_pready_o``             out 1      0     APB ready
``apb_prdata_o``             out 32     0     APB read data
``apb_pslverr_o``            out 1      0     APB error
``fab_req_valid_o``          out 1      0     REQ flit valid
``fab_req_ready_i``          in  1            REQ flit ready
``fab_req_o``                out 319          REQ flit, ``fab_flit_t``
``fab_snp_valid_i``          in  1            SNP flit valid
``fab_snp_ready_o``          out 1      0     SNP flit ready
``fab_snp_i``                in  319          SNP flit, ``fab_flit_t``
``fab_rsp_valid_o``          out 1      0     RSP flit valid
``fab_rsp_ready_i``          in  1            RSP flit ready
``fab_rsp_o``                out 319          RSP flit, ``fab_flit_t``
``fab_dat_valid_i``          in  1            DAT flit valid
``fab_dat_ready_o``          out 1      0     DAT flit ready
``fab_dat_i``                in  319          DAT flit, ``fab_flit_t``
============================ === ====== ===== ===========================================

3.2 Handshakes
--------------

Every channel except the load responses, the command responses and APB is a
valid/ready channel. A transfer takes place in a cycle in which valid and
ready are both high. The source holds valid and the payload stable from the
cycle it raises valid until the transfer, and never withdraws valid. This
holds for the block and for its neighbours. The ready outputs of the block do
not depend combinationally on the valid input of the same channel.

The load responses and the command responses have no ready. A response is
delivered in the one cycle its valid is high, and the core must take it.

``core_id_i`` must be unique among the cores on one fabric and must not
change while ``rst_ni`` is high.

3.3 Port timing
---------------

The ports are timed for a 2.5 ns clock. The delays outside the block, the
drive of every input and the load of every output are listed below. The
delays are measured from the edge of ``clk_i`` as it reaches the registers of
the block, not at the ``clk_i`` pin, and the registers of the neighbours are
taken to see the same edge at the same time. An integrator who balances
``clk_i`` at the block pin instead misses these budgets by the insertion
delay of the block's clock tree, which the layout sets. The README gives it
for the layout size at the WC and BC corners (its Measured Results section).

===================== ============================ =======================
Item                  Ports                        Value
===================== ============================ =======================
Input delay, maximum  every input except ``clk_i`` 500 ps
Input delay, minimum  every input except ``clk_i`` 100 ps
Output delay, maximum every output                 500 ps
Output delay, minimum every output                 50 ps
Input drive           every input except ``clk_i`` ``BUFx2_ASAP7_75t_R``
Output load           every output                 4 fF
===================== ============================ =======================

4. Core Interface
=================

4.1 Load channel
----------------

Each of the two load ports takes one request per cycle. The request fields
are listed below, most significant first.

========= ====== ======= ==================================================
Field     Bits   Type    Meaning
========= ====== ======= ==================================================
``addr``  [49:5] 45 bits word address, physical address bits [47:3]
``id``    [4:1]  4 bits  load ID chosen by the core
``tx``    [0]    1 bit   transactional load
========= ====== ======= ==================================================

The response fields are listed below.

========== ======= ======= ================================================
Field      Bits    Type    Meaning
========== ======= ======= ================================================
``id``     [68:65] 4 bits  ID of the answered load
``data``   [64:1]  64 bits the whole aligned word
``status`` [0]     1 bit   ``LdOk`` (0) or ``LdAborted`` (1)
========== ======= ======= ================================================

Every accepted load is answered exactly once, on the response channel of the
port that accepted it. Responses of one port may come in any order. The core
must not reuse a load ID on a port until that ID has been answered on that
port. An ID may be reused from the cycle after its answer. The two ports use
their IDs independently.

A load that hits in the L1 is answered in the second cycle after its
acceptance (accepted in cycle ``t``, ``core_ld_rsp_valid_o`` high in cycle
``t+2``) when the port's load queue was empty, no load of the other port
needed another row of the same bank, and no miss answer was waiting for the
port. The load queue of each port holds four loads. After initialization,
``core_ld_ready_o`` of a port is low exactly while its queue is full.

A response with ``LdOk`` carries the value of the word as seen by this core
(Section 4.3). A response with ``LdAborted`` carries zero data. A load is
answered ``LdAborted`` in these cases only:

- a transactional load accepted while no transaction is active,
- a transactional load whose transaction ends (commit or abort) before it is
  answered.

A non-transactional load is never answered ``LdAborted``.

A transactional load answered ``LdOk`` adds its line to the read set. A load
answered ``LdAborted`` changes nothing.

4.2 Store channel
-----------------

The store port takes retired stores in program order, one per cycle. The
fields are listed below.

========= ======== ======= ==============================================
Field     Bits     Type    Meaning
========= ======== ======= ==============================================
``addr``  [117:73] 45 bits word address, physical address bits [47:3]
``mask``  [72:65]  8 bits  byte mask, bit ``i`` writes byte ``i``
``data``  [64:1]   64 bits store data, byte ``i`` in bits ``[8*i+7:8*i]``
``tx``    [0]      1 bit   transactional store
========= ======== ======= ==============================================

The mask must not be zero. The store buffer holds 16 stores. After
initialization, ``core_st_ready_o`` is low exactly while the buffer is full.
Stores are not answered.

A non-transactional store becomes visible to other cores after it is written
into the L1. A transactional store becomes visible at the commit point of its
transaction, and is discarded if the transaction aborts. A transactional store
accepted while no transaction is active, or inside the restart window of an
abort (Section 5.3), is dropped and counted in ``DROPPED_STORES``. A
non-transactional store that is written into a line whose W bit is set while
the transaction is active is treated as a transactional store. It keeps the
line in the write set and is discarded if the transaction aborts.

4.3 Load and store ordering
---------------------------

Stores of this core become visible to other cores in program order. A load
returns, for every byte, the value of the youngest store of this core that
was accepted on the store port in an earlier cycle than the load and that
writes that byte, if that store is still in the store buffer. Other bytes come
from the coherent copy of the line. A store accepted in the same cycle as a
load is younger than that load. A load inside a transaction sees the
transaction's own speculative stores. Loads of one port and of the two ports
are not ordered among themselves.

4.4 Command channel
-------------------

The command channel carries BEGIN, COMMIT and ABORT. The request fields are
listed below.

======== ====== ====== ===================================================
Field    Bits   Type   Meaning
======== ====== ====== ===================================================
``op``   [9:8]  2 bits ``CmdBegin`` (0), ``CmdCommit`` (1), ``CmdAbort`` (2)
``code`` [7:0]  8 bits software abort code, used by ABORT only
======== ====== ====== ===================================================

The value 3 of ``op`` is not a command. Outside the restart window it is
answered ERROR with the current depth and changes nothing. ``code`` should be
zero for BEGIN and COMMIT and is ignored for them.

The response fields are listed below.

========== ===== ====== ======================================================
Field      Bits  Type   Meaning
========== ===== ====== ======================================================
``status`` [5:4] 2 bits ``CmdOk`` (0), ``CmdAborted`` (1), ``CmdError`` (2)
``depth``  [3:0] 4 bits nesting depth after the command
========== ===== ====== ======================================================

Every accepted command is answered exactly once, and responses come in the
order of acceptance. After initialization, ``core_cmd_ready_o`` is low only
while an earlier command is unanswered. The action of each command depends on
the nesting depth ``d`` at its acceptance, as listed in the following table.
The restart window of the last row is defined in Section 5.3, and the other
rows apply outside it.

================= ================== ============================ ======== =====
Command           Condition          Action                       Status   Depth
================= ================== ============================ ======== =====
BEGIN             ``d = 0``          start a transaction          OK       1
BEGIN             ``1 <= d <= 14``   count                        OK       d+1
BEGIN             ``d = 15``         abort, ``CauseNesting``      ABORTED  0
COMMIT            ``d = 0``          none                         ERROR    0
COMMIT            ``d >= 2``         count                        OK       d-1
COMMIT            ``d = 1``          commit, Section 5.2          OK       0
COMMIT            ``d = 1``          aborted before commit point  ABORTED  0
ABORT             ``d = 0``          none                         ERROR    0
ABORT             ``d >= 1``         abort, ``CauseExplicit``     ABORTED  0
any               restart window     none                         ABORTED  0
================= ================== ============================ ======== =====

A command that arrives after its transaction has been aborted by another
cause falls in the restart window and is answered ABORTED with depth 0.

4.5 Restart handshake
---------------------

After every abort the block raises ``core_restart_valid_o`` with the payload
below and holds it until the transfer with ``core_restart_ready_i``.

========= ====== ======= =================================================
Field     Bits   Type    Meaning
========= ====== ======= =================================================
``cause`` [11:8] 4 bits  abort cause, Section 5.4
``code``  [7:0]  8 bits  software code of an explicit abort, otherwise 0
========= ====== ======= =================================================

``core_restart_valid_o`` is raised once every fabric request of the aborted
transaction has been answered, no later than 24 cycles after the later of the
abort point and the acceptance of the last DAT flit answering a request of the
aborted transaction. The requests waited for are its L1 misses and its
ownership requests, whether the answer is Data, Grant or Nack, and also when
the home serves an Upgrade as a GetX. An ownership request that has not left
REQ by the abort point is waited for as well, until its answer or until the
L2 drops it without a fabric request (Section 6.5), so no request of the
aborted transaction leaves REQ after the restart. Exactly one restart is
raised per abort, and no restart is raised for a commit.

The abort point is not visible at the ports, so the test measures from the
port event that caused the abort. These are the acceptance of the ABORT or
BEGIN command, of the SNP flit whose conflict was lost, or of the DAT flit
of the Nack that aborted the requester. With no other event pending and no
fill of the snooped line in flight, the abort point is at most 6 cycles after
that event, so the restart must be raised within 30 cycles of the later of
that event and the last DAT flit.

5. Transactions
===============

5.1 Beginning a transaction
---------------------------

A BEGIN at depth 0 starts a transaction. The policy (``CTRL.policy``), the
signature enable (``CTRL.sig_enable``) and the initial level (``INIT_LEVEL``)
are latched from the register values of the cycle in which the BEGIN is
applied, which is the cycle of its acceptance unless a snoop decision or a
received Nack is applied in it (Section 8.6), so a register write completed
in an earlier cycle applies. They hold for the whole transaction, and a
write made during it takes effect at the next transaction. The transaction
starts with no level. Nesting is flattened. Inner BEGIN and COMMIT commands
only change the depth, and an abort always aborts the outermost transaction.
Transactional loads and stores must be issued after the response to the
outermost BEGIN. One accepted earlier is outside the transaction. A
transactional load or store accepted in the cycle of the response is inside
the transaction.

5.2 Commit
----------

The outermost COMMIT is carried out once every transactional store of the
transaction has been written into the L1 and no request of the transaction is
outstanding in either cache. The cycle in which the commit is applied is the
commit point. At the commit point every R and W bit, every tracked L2 read-set
line and the read-set signature are cleared, the level is cleared, and the
transaction ends, all in one cycle. Its stores are visible to other cores from
then on.

The core issues the outermost COMMIT after every transactional load of the
transaction has been answered. A transactional load still unanswered at the
commit point is answered ``LdAborted``. Every transactional store of the
transaction must be accepted in an earlier cycle than the outermost COMMIT.
The commit can be applied in the cycle the COMMIT is accepted, so a store
accepted in that same cycle may miss it, and its outcome is then undefined.

With no store or request of the transaction pending, the COMMIT response is
given no later than 3 cycles after the COMMIT is accepted (accepted in cycle
``t``, response by cycle ``t+3``), for any write-set size up to the whole L1.
The response is given exactly 2 cycles after the commit point, so the order
of COMMIT responses with status OK across cores is the commit order. The
earliest commit point is the cycle in which the COMMIT is accepted.
A conflict that aborts the transaction before the commit point makes the
COMMIT response ABORTED (Section 8.6).

5.3 Abort
---------

An abort ends the transaction at the abort point. In that cycle every line
with W set is invalidated in the L1, every R and W bit, every tracked L2 read-
set line and the read-set signature are cleared, every transactional store
still in the store buffer is dropped, every miss waiting for a Nack retry is
cancelled, and the level is cleared. Fills already on their way are installed
without set bits, except those that a snoop has cancelled (Section 6.6), which
are not installed. A transactional miss that has no fabric request by the
abort point may be dropped, and it is then never sent on REQ. Its non-
transactional loads and drain are requested again. The abort point is not
visible at the ports.

The restart window lasts from the abort point to the transfer on the restart
handshake. For an abort requested by a command (ABORT, or BEGIN at depth 15)
the window opens earlier, in the cycle that command is accepted. The abort of
another cause can be applied before the requested one, which is then dropped,
and the commands that follow must still see the window. Inside the window the
depth stays 0, and every command is answered ABORTED with depth 0 and has no
effect. This includes a command accepted in the cycle of the abort point. A
transactional store accepted inside the window is dropped and counted. A BEGIN
after the handshake starts a new transaction.

5.4 Abort causes
----------------

The abort causes and their codes (``abort_cause_e``) are listed below. The code
is reported on the restart handshake and in ``LAST_ABORT``, and each cause
``c`` is counted in ``ABORTS_c``.

==== ===================== ===========================================================================================
Code Name                  Abort taken when
==== ===================== ===========================================================================================
0    ``CauseNone``         never reported, reset value of ``LAST_ABORT``
1    ``CauseConflictTx``   a snoop conflict with a transactional requester is lost
2    ``CauseConflictNtx``  a snoop conflict with a non-transactional requester
3    ``CauseL1Capacity``   an L1 fill finds every way of its set with W set
4    ``CauseL2Capacity``   the L2 must evict a tracked line, or an L1 line with R or W set (W only with the signature)
5    ``CauseUnderflow``    a received Nack would take the level below 0
6    ``CauseNackOrder``    a received Nack breaks the rank order (Section 8.4)
7    ``CauseNesting``      BEGIN at depth 15
8    ``CauseExplicit``     ABORT at depth 1 or more
==== ===================== ===========================================================================================

Under the requester-wins policy every lost conflict with a transactional
requester is reported as ``CauseConflictTx``.

When a command abort (cause 7 or 8) and capacity aborts arise in the same
cycle, the cause is chosen in the order command, L1 capacity, L2 capacity. A
snoop decision or a received Nack that aborts the transaction first takes
precedence (Section 8.6). Its cause is reported, and the waiting abort is
dropped.

5.5 Accesses outside a transaction
----------------------------------

Every unit of work (load, store, miss, ownership request, fill, victim)
carries the epoch under which it was accepted, and an ownership request
carries the epoch of its store. The epoch advances by one at every commit
point and every abort point. A request of an ended transaction is therefore
never taken for one of the next transaction, although it may leave REQ while
no transaction is active and its transactional flag stays set. An ownership
request of an aborted transaction that leaves REQ after the abort point does
so inside the restart window (Section 4.5). Only work whose epoch is the
current one, while a transaction is active, may set an R, W or tracked bit. The 8-bit epoch returns to a value after 256 advances, and work
still waiting from an earlier use of that value never counts as current. A
transactional load outside a transaction is answered ``LdAborted`` with zero
data and a transactional store outside a transaction is dropped and counted.
Non-transactional loads and stores are served normally at every time, also
inside a transaction, and they never set R or W.

6. Fabric Interface
===================

6.1 Channels and messages
-------------------------

The fabric is a directory MESI protocol with a blocking home. It has four
valid/ready channels of ``fab_flit_t`` flits, one flit per cycle each. The
messages of each channel are listed below with their ``msg_e`` codes.

======= ============= ==================================================================
Channel Direction     Messages (code)
======= ============= ==================================================================
REQ     block to home GetS (1), GetX (2), Upgrade (3), PutM (4), PutE (5)
SNP     home to block FwdGetS (6), FwdGetX (7), Inv (8)
RSP     block to home Ack (9), AckData (10), Nack (11), CompAck (12)
DAT     home to block Data (13), Grant (14), Nack (11), PutAck (15)
======= ============= ==================================================================

Code 0 (``MsgNone``) is never sent. Each channel is first-in first-out
between one core and the home. There is no order between different channels.

6.2 Flit format
---------------

A flit is a 63-bit header followed by a 256-bit data beat, 319 bits in all.
The field positions inside ``fab_flit_t`` are listed below.

=============== ========= ======== ===============================================
Field           Bits      Type     Meaning
=============== ========= ======== ===============================================
``msg``         [318:315] 4 bits   message code, ``msg_e``
``addr``        [314:273] 42 bits  line address, physical address bits [47:6]
``core_id``     [272:267] 6 bits   core ID, see Section 6.3
``level.valid`` [266]     1 bit    chain level valid
``level.value`` [265:260] 6 bits   chain level value
``tx``          [259]     1 bit    transactional requester, keep-sharer on a Put
``beat``        [258]     1 bit    data beat number
``state``       [257:256] 2 bits   line state, ``MesiS`` (1), ``MesiE`` (2), ``MesiM`` (3)
``data``        [255:0]   256 bits data beat
=============== ========= ======== ===============================================

A level without the valid bit is sent as all zeros.

6.3 Fields used by each message
-------------------------------

The table below gives the fields that each message uses. A field marked 0 is
unused and is sent as zero. Own ID is the sender's ``core_id_i``, own level is
the sender's level at the time the flit is sent, and requester means the
values carried by the request that the home is serving.

=========== ===== ======= ================= ================= ============ ==== ========= ========
Message     Flits addr    core_id           level             tx           beat state     data
=========== ===== ======= ================= ================= ============ ==== ========= ========
GetS        1     line    own ID            own level         request tx   0    0         0
GetX        1     line    own ID            own level         request tx   0    0         0
Upgrade     1     line    own ID            own level         request tx   0    0         0
PutM        2     line    own ID            0                 keep-sharer  0, 1 M         line
PutE        1     line    own ID            0                 keep-sharer  0    E         0
FwdGetS     1     line    requester ID      requester level   requester tx 0    0         0
FwdGetX     1     line    requester ID      requester level   requester tx 0    0         0
Inv         1     line    requester ID      requester level   requester tx 0    0         0
Ack         1     line    own ID            0                 0            0    0         0
AckData     2     line    own ID            0                 0            0, 1 M or E    line
Nack (RSP)  1     line    own ID            own level         0            0    0         0
CompAck     1     line    own ID            0                 0            0    0         0
Data        2     line    0                 0                 0            0, 1 S, E or M line
Grant       1     line    0                 0                 0            0    M         0
Nack (DAT)  1     line    Nacker ID         Nacker level      0            0    0         0
PutAck      1     line    0                 0                 0            0    0         0
=========== ===== ======= ================= ================= ============ ==== ========= ========

The level of a request is the requester's level in the cycle the flit is
first offered on REQ. It is held with the rest of the payload until the
transfer, so a change of level under backpressure is not seen. It is
all zeros when the requester has no level, under the requester-wins policy,
and outside a transaction. The level of a Nack sent on RSP is the Nacker's
level after its decision and always has the valid bit set. The ``tx`` bit of
PutM and PutE is the keep-sharer flag of Section 6.7, and both beats of a
PutM carry the same value. The state of
AckData is M when the block holds the line in M, also when it was received
with Data M or Grant and not written, and E when it holds it in E. The home
takes the data in both cases.

6.4 Data beats
--------------

A line travels as two flits of one message. Beat 0 (``beat`` = 0) holds line
bytes 0 to 31 and beat 1 holds bytes 32 to 63. Data bit 0 of a beat is bit 0
of its lowest byte. Beat 0 is sent first. No other flit of the same channel is
sent between the two beats of one message, although the source may leave idle
cycles between them. This applies to PutM and AckData sent by the block and
to Data sent by the home.

6.5 Rules the block follows
---------------------------

The block obeys the following rules on the fabric.

- It has at most one GetS, GetX or Upgrade outstanding per line, from the
  cycle the request is sent until it has received a Nack or has sent the
  CompAck for its Data or Grant.
- It sends CompAck after every Data and Grant, once the line has been
  installed, and never after a Nack. For a miss of the L1 this is the L1
  install, so the next SNP message of the line meets the installed line.
- It sends PutM for an evicted line held in M and PutE for one held in E. It
  evicts lines held in S without a message. A writeback keeps its data until
  PutAck, and a forward that meets it is answered from that data. A writeback
  of a line is sent on REQ before any later request for that line.
- No fill and no CompAck waits for a PutAck. A GetS or GetX leaves on REQ
  only once the L2 has set aside room for its fill. A free way of its L2 set
  is pinned for the fill when the set has another way that a fill can take
  and no fill of the set is waiting to enter the L2. Otherwise one of the 8
  writeback entries is reserved for the fill's victim, counted against the
  entries that are free and not already reserved, and held until the fill is
  done. A request that finds neither waits in the block before REQ, and an
  ownership request that finds neither is dropped. An Upgrade keeps its own
  line and needs neither. All 32 request entries can therefore be in use
  while the L2 sets of their lines have free ways, and at most 8 requests
  that hold a reservation are outstanding.
- It answers every SNP message exactly once on RSP, with Ack, AckData or Nack
  as given in Section 6.6.
- It accepts SNP and DAT flits without waiting for REQ. ``fab_dat_ready_o``
  is high in every cycle once initialization is done. It accepts one SNP
  flit per cycle, and holds SNP so that each accepted snoop can start its
  L2 lookup pass in the next cycle, or in the cycle after when its L2 set is
  then still in the pipeline. A snoop that changes a line later makes
  a second pass, its update pass, and once 8 lookup passes have gone while
  an update pass waited, the next pass is an update pass. After
  initialization, ``fab_snp_ready_o`` is low in exactly the cycles in which
  one of the following holds:

  - All 8 snoop entries are in use.
  - All 4 data answer slots are taken by forwards (an Inv takes no slot).
  - An L2 eviction takes the snoop path in this cycle.
  - In the previous cycle, two or more snoops were left waiting for their
    lookup pass. Counted are the snoops and L2 evictions that could have
    started it in that cycle and did not, and the SNP message or eviction
    accepted in that cycle unless a snoop of its line was in progress. A
    snoop could not start its lookup while an earlier snoop of its line was
    in progress or while it waited for an L1 fill of its line.
  - In the previous cycle, an SNP message was accepted while no snoop of its
    line was in progress, and its L2 set was granted an L2 pipeline pass in
    that cycle or held by an operation other than a snoop pass that was
    granted in the cycle before, or its line was held by a snoop pass that
    was granted in the cycle before.
  - In the previous cycle, an L1 fill waited for its tag read because a
    snoop look took the tag copy, or a snoop look of its L1 set was taken
    while its install was due.
  - A snoop or L2 eviction picked for its lookup pass did not start it,
    was passed in the next cycle by the lookup pass of one accepted later,
    and still waits to start it. The hold ends when the L1 refuses looks in
    two cycles running.
  - An update pass waits and 7 lookup passes have gone while an update pass
    waited since the last update pass, or the update pass forced by the
    eighth has not yet been issued.
  - At the end of the previous cycle, an L1 miss, L1 victim, clean-copy
    push, ownership request or fabric fill waiting to enter the L2 pipeline
    had been passed by 15 or more snoop passes.
- Snoops do not hold back the block's own misses and fills, L1 victims,
  clean-copy pushes and ownership requests for longer than a fixed number of
  L2 pipeline passes. Each of these that waits to enter the L2 pipeline is
  passed by at most 25 snoop passes, after which it enters. Once 16 passes
  have gone by, no snoop of the block starts its lookup until the waiting
  operation has entered, and SNP is held from the 15th pass, as listed in the
  previous rule. An L1 miss or ownership request does not wait while its line
  is in the writeback register, and its passes are counted from zero again
  once the line has left it.
- Answers without data (Ack and Nack) pass queued data answers of forwards
  without a conflict at message boundaries on RSP, so answers for different
  lines may leave in another order than their SNP messages arrived. CompAck
  may be sent between answers in any order.
- A load or drain miss whose request is Nacked is retried after a backoff
  delay (Section 10.3), and the retry carries the level held when it is
  offered. The retry
  leaves on REQ no earlier than ``BACKOFF_MIN`` cycles after the Nack is
  accepted on DAT. With REQ ready and no other traffic, it leaves no later
  than ``BACKOFF_MAX + 32`` cycles after the Nack. A Nacked ownership request
  (Section 9) is not retried.

6.6 Snoop answers
-----------------

The answer to each SNP message without a conflict is listed below. A conflict
(Section 8.1) is decided first, and a Nack leaves the line unchanged. When the
decision aborts this core, the line is answered after the abort as listed in
the last two rows.

================================== ====================== ==================================
Case                               Answer                 Line afterwards
================================== ====================== ==================================
Inv, line held S or not held       Ack                    invalid in both caches
Inv, Upgrade of the line pending   Ack                    kept without permission, Section 9
FwdGetS, line held E or M          AckData, current line  S in both caches
FwdGetX, line held E or M          AckData, current line  invalid in both caches
Forward, line in writeback buffer  AckData, buffered line writeback continues
Inv, line in writeback buffer      Ack                    writeback continues
Abort, W set in line or fill       as above, data from    as above
                                   the L2 copy
Abort, any other line              as above, L1 data if M as above
================================== ====================== ==================================

The current line is the L1 copy when the L1 holds it in M, otherwise the L2
copy. The L2 copy of a line with W set is the value before the transaction,
because such a line is pushed to the L2 before its first transactional write.

A forward or an Inv may find a line that the L1 holds while the L2 has
already granted it a permission fill that the L1 has not yet installed. Such
a fill answers an Upgrade with Grant, or answers a drain miss from the L2's
own copy. The snoop does not wait for the install. Its conflict check counts
the set bits that the fill will install (Section 8.1). A Nack leaves the
fill, which is installed afterwards as granted. Any other outcome cancels the
fill, which then installs neither its permission nor the store of its drain,
whether that store is transactional or not. The answer is taken from the L2
copy, and the line afterwards is as given in the table. The store of a
cancelled fill drains again and sends a new request. A snoop of a line that
the L1 does not hold waits until a fill of that line on its way has been
installed, and is then answered as given in the table.

A forward or an Inv may meet a line whose PutM or PutE waits for its PutAck,
whether the Put has left on REQ or not. The block answers it from the
writeback buffer and never waits for the PutAck. A forward is answered
AckData with the buffered line, in state M for a PutM and E for a PutE, and
an Inv is answered Ack. The Put is not withdrawn. The home serves the snoop's
transaction before it reaches the Put, so the Put then comes from a core that
is no longer the owner. The home answers it PutAck and drops its data
(Section 7.2). A core that answered a FwdGetS this way stays listed as a
sharer of a line it no longer holds, and a later Inv to it is answered Ack
unless it conflicts (Section 8.7).

6.7 Keep-sharer flag
--------------------

A PutM or PutE with the keep-sharer flag (``tx`` = 1) asks the home to keep
the sender listed as a sharer of the line it gives up, so that the sender
still receives the Invs of a line that its transaction has read (Section 13).
The block sets the flag when the line, in the L2 pass that chooses it as the
victim and removes it, is a tracked read-set line or hits the read-set
signature. The flag is decided in that pass and held with the rest of the
Put until PutAck, so a Put that leaves REQ after its transaction has ended
may still carry it. A pass made while no transaction with
``CTRL.sig_enable`` set is active never sets the flag, so with the enable
clear every Put is the same as without the feature. The home's action for
each Put is given in Section 7.2.

A Put with the flag meets snoops and Nacks in the same way as any other Put.

- A forward that meets the line in its writeback entry is answered from the
  entry's data (Section 6.6), after the conflict check. A FwdGetS does not
  conflict, so it is answered AckData and the home lists both cores as
  sharers. A FwdGetX or an Inv conflicts while the transaction is active,
  because the line hits the signature (Section 8.7).
- A conflict answered Nack leaves the writeback entry as it is, and the
  relayed Nack unblocks the line at the home without changing the owner or
  the sharers. The Put is then served from the owner and keeps the sender
  listed.
- A conflict that aborts the transaction is answered as Section 6.6 gives
  for an aborted transaction, AckData with the entry's data for a forward
  and Ack for an Inv.
- An Inv of a line that the home lists after a keep-sharer Put, while the
  PutAck is still on its way, meets the writeback entry and is decided in
  the same way.

7. Home Node Model
==================

7.1 Directory state
-------------------

The testbench home keeps, for every line, the memory data, a set of sharers,
an owner (a core or none), and a busy flag with a queue. A line has either
sharers or an owner, never both. An owner may hold the line in E or M without
telling the home. Memory starts with contents chosen by the test.

The home is blocking. It serves one transaction per line at a time, from the
first message it sends for it until the transaction ends. REQ messages for a
busy line wait in a queue per line and are served in arrival order. Lines are
independent. PutM and PutE join the same queue. The home accepts RSP flits
without waiting for anything else, and may delay REQ acceptance and its own
SNP and DAT flits by any number of cycles.

In the rules below, requester is the core that sent the request and others
are the sharers without the requester.

7.2 Requests
------------

The home serves each request as listed below. Every SNP message carries the
requester's ID, level and tx flag from the request.

================================= ==================================================================
Request and directory state       Home action
================================= ==================================================================
GetS, no owner, no others         Data E from memory. Owner becomes the requester, sharers cleared.
GetS, no owner, others            Data S from memory. Requester added to the sharers.
GetS, owner is another core       FwdGetS to the owner, then Section 7.3.
GetX, no owner, no others         Data M from memory. Owner becomes the requester, sharers cleared.
GetX, no owner, others            Inv to each of the others, then Section 7.3.
GetX, owner is another core       FwdGetX to the owner, then Section 7.3.
Upgrade, requester is a sharer    Inv to each of the others, then Section 7.3. With no others,
                                  Grant at once. Owner becomes the requester, sharers cleared.
Upgrade, requester not a sharer   Served exactly as GetX, with Data M.
PutM, sender is the owner         Memory takes the data, owner cleared, PutAck. With keep-sharer,
                                  the sender becomes the only sharer.
PutE, sender is the owner         Owner cleared, memory unchanged, PutAck. With keep-sharer, the
                                  sender becomes the only sharer.
PutM or PutE, sender not owner    PutAck, data dropped, directory unchanged, with or without
                                  keep-sharer.
================================= ==================================================================

A Put is served in one step and ends at its PutAck. Every other transaction
that sends Data or Grant ends when the requester's CompAck arrives. Until
then the line stays busy.

7.3 Answers and the Nack relay
------------------------------

The home waits for the answers of every SNP message it sent for the
transaction and then acts as listed below.

====================================== ==============================================================
Answers                                Home action
====================================== ==============================================================
FwdGetS answered AckData               Memory takes the data. Sharers become the old owner and the
                                       requester, owner cleared. Data S with that data.
FwdGetX answered AckData               Memory takes the data. Owner becomes the requester. Data M with
                                       that data.
Every Inv answered Ack, for GetX       Owner becomes the requester, sharers cleared. Data M from
                                       memory.
Every Inv answered Ack, for Upgrade    Owner becomes the requester, sharers cleared. Grant.
One or more Nack                       Relay one Nack on DAT, unblock the line, change nothing.
====================================== ==============================================================

When several Nacks answer one Inv round, the home relays the Nack of the
lowest-ranked Nacker (Section 8.2), which is the lowest level and, among equal
levels, the highest core ID. The relayed Nack carries that Nacker's ID and
level. Sharers
that answered Ack stay listed, and so do the Nackers. No CompAck follows a
relayed Nack.

7.4 Errors reported by the model
--------------------------------

The home model reports an error for every message that the state of its line
does not expect. The list is complete for a correct block.

- Any flit with an unused field not zero, a code of another channel or code
  0, a beat sent out of order, a second flit of another message between
  the two beats of one message, or a PutM whose beats differ in ``tx``.
- A GetS, GetX or Upgrade from a core that already has one for the same line
  queued or in service. A request in service that waits only for the
  CompAck of that core does not count, because REQ and RSP are not ordered
  and the block may send its next request once the CompAck has left. The
  new request waits in the queue of the line.
- A GetS, GetX or Upgrade from the current owner of the line.
- An Ack, AckData or Nack for a line on which the home awaits no answer from
  that core.
- Ack in answer to a forward, or AckData in answer to Inv.
- A Nack whose level has the valid bit clear, a Nack answering a SNP
  message of a non-transactional request, or a Nack from a core whose
  transaction runs under the requester-wins policy.
- A CompAck for a line that is not waiting for a CompAck from that core.
- A PutM or PutE from a core that is not the owner of the line and has not
  answered a forward of the line with AckData since it last obtained it.

7.5 Keep-sharer Puts
--------------------

A core listed after a keep-sharer Put holds no copy. A later GetX or Upgrade
of another core sends it an Inv, which it answers by Section 8.7. A later
GetS of another core is served from memory without a message to it, with
Data S, because the listed core counts as another sharer. A GetS of the
listed core itself finds no other sharer and is granted E.

A keep-sharer Put from a core that is not the owner is treated as any other
such Put and changes nothing. The home serves the Put after the forward that
took the line, so the sender is either listed already as a sharer (a FwdGetS
answered from its writeback entry) or has answered a FwdGetX with AckData,
which it does only after its transaction has ended, by commit or by losing
the conflict. Listing it as a sharer would be needless in the first
case and would give the line an owner and a sharer at once in the second.

8. Conflict Resolution
======================

8.1 Conflicts
-------------

A SNP message conflicts only while a transaction is active in the receiving
core, in these cases:

- Inv or FwdGetX meets a line with R or W set in the L1, or tracked in the L2,
- FwdGetS meets a line with W set.

A transactional load of the line that is inside the L1 pipeline counts as R
set, and loads of the line still in a load queue wait for the decision. For a
transactional load that is accepted but not yet answered when the SNP message
arrives, whether it counts is free. This holds also for a transactional load
of an ended transaction still in a load queue, which may count as R of the
next transaction before it is answered ``LdAborted``. The decision uses the
level, the transaction state and the set bits of the cycle in which it is
applied.

For a line that the L1 holds while a permission fill of it is granted but
not yet installed (Section 6.6), the set bits that the fill would install
count as set. A transactional drain store of the active transaction counts
as W, and transactional loads waiting for the fill count as R. These bits
count until the install is complete, so a snoop accepted in any cycle
between the grant and the install, including the cycles of the fill's DAT
beats, finds them either in the fill or in the installed line, and it is
answered within the limits of Section 12.

8.2 Levels and rank
-------------------

Each core holds a level register L with a valid bit and a 6-bit value. L is
cleared (no level) at reset, at every commit point and at every abort point.
Levels from ``INIT_LEVEL`` (L_init, default 32) to 63 are staller levels and
levels below L_init are stalled levels.

The rank of a transaction is the pair (L, -core ID), compared
lexicographically. No level ranks below every level, and between equal levels
the lower core ID ranks higher.

A transaction is stalled from the Nack of one of its load or drain misses
until that miss is granted. The level of a stalled transaction never rises.
Whether a transactional load that joins a miss Nacked before its transaction
began stalls the transaction is free.

8.3 Receiver decisions under the chain-level policy
---------------------------------------------------

When the receiver i detects a conflict with requester j, and j is
transactional, the decision follows the six cases of the reference, listed
below. c is the core ID. The receiver answers Nack with its level after the
decision, or aborts with ``CauseConflictTx``.

==== ============================= ============================================= =====================
Case Condition                     Receiver i                                    Requester j on Nack
==== ============================= ============================================= =====================
1    neither has a level           c_i < c_j: L_i = L_init, Nack. Else abort.    takes L_init - 1
2    L_i >= L_init, j no level     Nack                                          takes L_init - 1
3    L_i < L_init, j no level      Nack                                          takes L_i - 1, or
                                                                                 aborts if L_i is 0
3b   i no level, j has a level     abort                                         none
4    L_i = L_j >= L_init           c_i < c_j: L_i = L_i + 1 (saturates at 63),   keeps its level
                                   Nack. Else abort.
5    L_i = L_j < L_init            c_i < c_j: Nack. Else abort.                  aborts
6    both levels, L_i != L_j       L_i > L_j: Nack. Else abort.                  keeps its level
==== ============================= ============================================= =====================

In case 4 a stalled receiver Nacks without raising its level. A
non-transactional requester always wins, so the receiver aborts with
``CauseConflictNtx`` whatever the levels. This is how a write to a fallback
lock aborts every transaction that has read the lock.

8.4 Requester rules
-------------------

When a Nack is relayed for a transactional load or drain miss of the active
transaction, the requester applies the first matching row below. N is the
Nacker's level from the Nack, S is the level that the Nacked request carried,
and L is the requester's current level.

============================================ ===================================================
Condition                                    Action
============================================ ===================================================
L has no level, N >= L_init                  L = L_init - 1, abort with ``CauseUnderflow`` if
                                             L_init is 0
L has no level, N < L_init                   L = N - 1, abort with ``CauseUnderflow`` if N is 0
L = N = S and L < L_init                     abort with ``CauseNackOrder`` (equal-level loser)
rank of L not below rank of the Nacker       abort with ``CauseNackOrder`` (stale level)
otherwise                                    keep L
============================================ ===================================================

A relayed Nack whose level has the valid bit clear is taken as a Nack at
level 0. The home never relays one, because the level of a Nack sent on RSP
always has the valid bit set (Section 6.3).

The stale-level row catches a request that left with an older level, for
instance without a level, when the requester has since gained a level above
the Nacker's. Unless the requester aborts, the miss keeps its entry, waits for
the backoff delay and is sent again with the level held at that time. The
transaction is stalled from the Nack until the retried miss is granted.

A Nack that arrives when its transaction has ended changes no level. The miss
is retried only while it holds a non-transactional load or the drain of a
non-transactional store, and then goes without the transactional flag. Its
transactional loads are answered ``LdAborted``. A Nack of an ownership
request (Section 9) changes nothing and the request is dropped.

8.5 Requester-wins policy
-------------------------

With ``CTRL.policy`` at 0 at BEGIN, every conflict aborts the receiver (cause
1 or 2 by requester), no Nack is sent and the requests carry no level. A Nack
received under this policy, which can only come from a core running the
chain-level policy, changes no level. It stalls the transaction like any
other Nack and is counted in ``NACKS_RECEIVED``, and the miss is retried after
the backoff delay.

8.6 Order of same-cycle events
------------------------------

The conflict resolution unit applies at most one event per cycle. When
several are ready in one cycle they are applied in the fixed order below, and
each later event sees the state left by the earlier ones.

===== ================================================================
Order Event
===== ================================================================
1     snoop decision
2     received Nack
3     abort of another cause (capacity, nesting, explicit)
4     commit
5     begin
===== ================================================================

So a snoop decision applied in the cycle of a commit acts on the still active
transaction, and if it aborts it the COMMIT is answered ABORTED. A snoop
decision applied after the commit point finds no active transaction and no
conflict. A Nack applied after an abort of the same transaction changes
nothing. A snoop decision in the cycle of a BEGIN finds no active
transaction.

8.7 Signature conflicts
-----------------------

While a transaction with ``CTRL.sig_enable`` set is active, a line that hits
the read-set signature (Section 13) counts exactly as a line tracked in the
L2, under both policies. The rules of Section 8.1 then give the following.

- An Inv or a FwdGetX of a line that hits the signature conflicts, whether
  the block holds the line, holds it in a writeback entry, or does not hold
  it at all.
- A FwdGetS of such a line does not conflict, unless W is set in the line.
- A non-transactional requester wins, so the receiver aborts with
  ``CauseConflictNtx``. A write to a fallback lock that has left the block
  therefore still aborts every transaction that read it.
- A transactional requester is resolved by the six cases of Section 8.3, or
  aborts the receiver under the requester-wins policy.
- A hit of a line that the transaction has not read (a false positive of the
  filter) is a conflict like any other. It can cost a Nack or an abort, and
  never a wrong value.

A core listed as a sharer of a line it no longer holds answers an Inv of that
line with Ack once its transaction has ended, because the signature is then
empty (Sections 5.2 and 5.3). The Nacks that it sends while the transaction
is active leave it listed (Section 7.3), so the requester's retry reaches it
again.

9. Requests Meeting on One Line or Resource
===========================================

The outcome of every meeting of two requests on one line or resource is
listed below. Where the order is free, each order gives a valid result, and
the model must accept both.

================================== ==========================================================================
Meeting                            Outcome
================================== ==========================================================================
Load and fill of its line          A load that misses on a line with a fill in flight merges into the miss
                                   and is answered from the fill data merged with the store buffer bytes. A
                                   load issued after the install hits. Which of the two happens is free.
Probe and load                     A probe (snoop or L2 eviction) locks the line from the read of its set
                                   bits to its action. Loads of the line wait. A transactional load already
                                   in the pipeline counts as R set. The load is answered either before the
                                   probe, with its R counted, or after it.
Probe and store drain              A drain past its permission check writes before the probe reads the
                                   state, so the probe sees the store. A drain before its check waits and
                                   checks again after the probe. No store is lost.
Fill and store drain               A drain write has the L1 bank write ports ahead of a fill beat. A fill
                                   beat that a drain write refuses holds off new drains, so the beat waits
                                   at most three cycles for drain writes. New drains are held off for at
                                   most three cycles in a row.
Drain miss and its fill            The store of a missed drain is written into its line by the L1 install
                                   of the Data or Grant that answers the miss, or of the fill that the L2
                                   answers from its own copy. The CompAck of a Data or Grant follows that
                                   install, so a snoop that the home sends after it sees the store. A
                                   transactional store whose transaction has ended by the install is not
                                   written. A snoop that cancels a fill answered from the L2 copy (Section
                                   6.6) cancels the store with it, and the store drains again and is sent
                                   to the home.
Clean-copy push and snoop          The L2 accepts a push only if the line is still owned and in the L1 at
                                   its update stage. A probe that takes or downgrades the line cancels a
                                   pending push, and the store then checks permission again, so it never
                                   writes a line another core holds. A probe answered Nack, or one that
                                   leaves the line unchanged for another reason, keeps the push, which then
                                   marks the line clean.
Commit and snoop decision          The order of Section 8.6 applies. Before the commit point the decision
                                   may abort and the COMMIT is answered ABORTED. After it there is no
                                   conflict and the answer carries the committed data.
Ownership request and drain miss   A store entering the store buffer may send a write-permission prefetch
                                   (ownership request) for its line. At most one is sent per store. It may
                                   leave REQ after its store has been written or its transaction has
                                   ended, and it then still carries the store's transactional flag (Section
                                   5.5). At most one fabric request per line is outstanding. An ownership
                                   request that finds one may be dropped, and a drain miss that finds one
                                   waits for it to end and then looks up the L2 again. Correctness never
                                   depends on the prefetch.
Own request and forward            A forward or Inv that meets an outstanding request of this core for the
                                   same line is answered from the state the line has in this core (Section
                                   6.6). The request is served later by the home.
L1 victim and probe                An L1 victim stays visible to probes until the L2 accepts it. The answer
                                   carries the latest data whichever passes the L2 first.
Abort and arriving fill            The fill is installed without set bits. Its transactional loads are
                                   answered ``LdAborted``, its other loads ``LdOk``. Restart follows the
                                   last DAT flit answering every fabric request of the aborted transaction,
                                   ownership requests included, also one that leaves REQ after the abort
                                   point (Section 4.5). A fill answered from the L2 can be installed after
                                   the restart.
Received Nack and snoop decision   A Nack relayed on DAT is applied by the requester rules in a cycle from
                                   the one after its acceptance to 8 cycles after it. A snoop decision
                                   applied in between acts first, and the Nack then meets the level and
                                   transaction state that decision left. Either order is valid.
Abort and Nack retry pending       The retry is cancelled unless the entry holds a non-transactional load
                                   or drain. Transactional loads of the entry are answered ``LdAborted``.
Nack to Upgrade of a lost line     The Inv was answered Ack and the data was kept without permission. A
                                   Grant makes it M, Data replaces it, and a Nack invalidates it before the
                                   entry frees. Every retry then goes as GetX.
Snoop and fill of a line not held  A snoop of a line that the L1 does not hold waits until a fill of that
                                   line on its way has installed in the L1, outside the L2 pipeline, so the
                                   L1 eviction that the fill needs goes ahead. Snoops of other lines are
                                   not held by that fill.
Snoop and granted Upgrade          A forward or Inv that finds a line held in the L1 whose Upgrade has
                                   been answered by Grant, before the L1 install, is decided at once with
                                   the set bits of the fill (Section 8.1). A Nack leaves the fill. Any other
                                   outcome cancels it. A forward is then answered AckData M with the L2
                                   copy and an Inv Ack, and the line afterwards is as in Section 6.6. The
                                   drain store that asked for the Upgrade drains again and misses. A
                                   blocking home sends no SNP message of the line between the Grant and
                                   its CompAck, which follows the L1 install, so the ports never show this
                                   meeting.
Snoop and drain miss, plain store  A forward or Inv that finds a line held in the L1 whose missed drain of
                                   a non-transactional store the L2 has answered from its own copy, but
                                   not yet installed, is decided at once. The store adds no set bit.
                                   A Nack leaves the fill, which writes the store at its install. Any other
                                   outcome cancels the fill with its store. The answer carries the L2 copy
                                   without the store, and the store drains again, so it becomes visible
                                   after the answer.
Snoop and drain miss, tx store     As the row above, but a store of the active transaction counts as W, so
                                   a FwdGetS conflicts too. A Nack leaves the fill, which installs the store
                                   with W set. A decision that aborts the transaction is the next row.
Abort and fill with a tx store     A snoop decision that aborts the transaction cancels a granted fill that
                                   carries a transactional drain store. The store is dropped with the
                                   transaction, and the answer carries the L2 copy, which holds the value
                                   before the transaction.
Commit after a snoop decision      A Nack decided before the commit point leaves the fill, which installs
                                   after the commit without set bits of the ended transaction. A fill
                                   cancelled before the commit point stays cancelled. No transactional
                                   drain store is outstanding at the commit point (Section 5.2).
L2 eviction and a queued L1 fill   An L2 eviction of a line with an L1 fill on its way waits until the
                                   fill has installed, so it sees the set bits that the fill installed. A
                                   line with R or W set then causes an L2 capacity abort
                                   (``CauseL2Capacity``).
Conflict answer and data answers   The answer of a conflicting forward passes queued non-conflicting
                                   answers, with or without data, at the next message boundary on RSP, and
                                   its data read has the same priority, so the 8-cycle target of Section 12
                                   holds.
Nested BEGIN and abort             A BEGIN or COMMIT in the restart window is answered ABORTED with depth 0
                                   and never starts a new transaction (Section 5.3).
Load miss and drain miss of a line A drain that meets a GetS miss of its line either waits for it to end or
                                   is merged and upgraded after the fill. Either way one request per line is
                                   outstanding, and which of the two happens is free.
Drain miss and load misses         A drain miss that finds all 16 L1 miss entries taken keeps the next entry
                                   that frees. From that refusal on, load misses merge into the entries of
                                   their lines but allocate none, until a drain miss takes an entry or none
                                   has been offered for 16 cycles. A refused drain that is offered again
                                   within every 16 cycles takes the first entry that frees at most 16
                                   cycles after it frees.
Read-set victim and tx end         The L2 marks an L1 victim with R set as a tracked line only if its epoch
                                   is still the current one, so a victim that reaches the L2 after a commit
                                   or abort tracks nothing.
L1 capacity abort and its fill     The fill that found all eight ways with W set waits until the abort has
                                   invalidated them and is then installed without set bits. For a store this
                                   is the fill of its drain miss, which is made only once every older store
                                   of the core has been written into the L1 or dropped, so the abort point
                                   can follow the last DAT flit of the transaction by many cycles.
L2 fill and held PutAcks           A fill whose L2 victim is owned uses the writeback entry reserved by its
                                   request (Section 6.5), and a fill of a request that pinned a way takes
                                   that way. Neither waits while the PutAcks of all 8 writeback entries are
                                   held, so later Data, Grant and Nack are installed and their CompAcks
                                   sent. A new GetS or GetX that can neither pin a way nor reserve an
                                   entry waits before REQ.
Restart transfer and a command     A command accepted in the cycle of the restart transfer is still inside
                                   the restart window.
Two SNP messages for one line      Never sent, because the home is blocking.
Two loads of one row               Two loads of the same bank row in one cycle share the read.
Store and load in one cycle        The store is younger than the load (Section 4.3).
Signature insert and snoop         Every L2 pass sees the inserts of the passes ahead of it, so a snoop
                                   that finds a read-set line gone from the L2 finds it in the signature.
                                   A snoop that reaches the line before its removal pass finds it tracked.
Keep-sharer Put and FwdGetS        The forward is answered AckData from the writeback entry without a
                                   conflict, and the home lists both cores as sharers. The Put then comes
                                   from a core that is not the owner and is acknowledged, so the sender
                                   stays listed.
Keep-sharer Put and FwdGetX        The forward conflicts while the transaction is active. A Nack leaves the
                                   owner unchanged, and the Put that follows lists the sender as a sharer.
                                   An abort is answered AckData from the writeback entry, and the Put
                                   that follows is acknowledged and changes nothing.
Keep-sharer Put and Inv            An Inv sent after the home has served the Put, while its PutAck is on
                                   the way, meets the writeback entry and conflicts while the
                                   transaction is active. After the transaction it is answered Ack.
Signature clear and snoop          The signature is cleared at the commit point or abort point. A snoop
                                   decision applied after that point finds no conflict (Section 8.6).
Plain load of a signature line     A non-transactional load issued during a transaction may fetch a line
                                   that hits the signature. It is installed untracked, possibly in E, and
                                   its later Put carries keep-sharer because the line hits the signature.
================================== ==========================================================================

10. APB Registers
=================

10.1 Access
-----------

The register block is an APB slave with a 12-bit byte address and 32-bit
registers. Every transfer completes in its access phase, without wait states,
once initialization is done. ``apb_pready_o`` is low until then. A transfer to
an address not in the map, which includes every address with bits [1:0] not
zero, completes with ``apb_pslverr_o`` high and read data zero and has no
effect. A write to a read-only register completes without error and has no
effect. Reserved bits read as zero and ignore writes.

10.2 Register map
-----------------

The registers are listed below. RW0C counters are cleared by any write and
saturate at ``0xFFFFFFFF``. A counter shows an event from the second cycle
after it. A clearing write in cycle ``w`` removes the events of cycles up to
``w-2``, and the events of cycles ``w-1`` and ``w`` are counted after the
clear.

=============== ======================= ====== ========== ===================================================================
Offset          Name                    Access Reset      Fields
=============== ======================= ====== ========== ===================================================================
``0x000``       ``CTRL``                RW     ``0x1``    [0] ``policy``: 0 requester-wins, 1 chain-level, [1] ``sig_enable``
``0x004``       ``INIT_LEVEL``          RW     ``0x20``   [5:0] initial level L_init
``0x008``       ``BACKOFF_MIN``         RW     ``0x4``    [15:0] shortest retry delay in cycles
``0x00C``       ``BACKOFF_MAX``         RW     ``0x40``   [15:0] longest retry delay in cycles
``0x010``       ``STATUS``              RO     ``0x0``    transaction status, Section 10.3
``0x014``       ``LAST_ABORT``          RO     ``0x0``    [3:0] ``cause``, [15:8] ``code``
``0x100``       ``COMMITS``             RW0C   ``0x0``    commit points
``0x104``       ``ABORTS_1``            RW0C   ``0x0``    aborts with cause 1
...             ...                     ...    ...        ...
``0x120``       ``ABORTS_8``            RW0C   ``0x0``    aborts with cause 8 (``0x104 + 4*(c-1)``)
``0x130``       ``NACKS_SENT``          RW0C   ``0x0``    Nacks sent on RSP
``0x134``       ``NACKS_RECEIVED``      RW0C   ``0x0``    Nacks applied by the requester rules
``0x138``       ``RETRIES``             RW0C   ``0x0``    misses sent again after a Nack
``0x13C``       ``STALL_CYCLES``        RW0C   ``0x0``    cycles with a transaction active and stalled
``0x140``       ``FUTILE_STALL_CYCLES`` RW0C   ``0x0``    stall cycles of transactions that aborted
``0x144``       ``DROPPED_STORES``      RW0C   ``0x0``    transactional stores dropped at acceptance, Section 10.3
``0x148``       ``SIG_INSERTS``         RW0C   ``0x0``    lines inserted into the read-set signature
``0x14C``       ``SIG_CONFLICTS``       RW0C   ``0x0``    snoop conflicts that only the signature reported
=============== ======================= ====== ========== ===================================================================

Offsets ``0x124`` to ``0x12C`` and every offset not listed are not in the map.

10.3 Field notes
----------------

``BACKOFF_MAX`` below ``BACKOFF_MIN`` is taken as ``BACKOFF_MIN``, while a
read returns the value written. ``CTRL`` and ``INIT_LEVEL`` are latched at
BEGIN. A write to a backoff bound applies to every delay sampled from the
cycle after the write.

Each retry delay is sampled when the Nack reaches its L1 miss entry, 4
cycles after its acceptance on DAT when the L2 pipeline takes it at once, and
later while snoop passes hold it (Section 6.5). It is drawn uniformly from a
pseudo-random sequence over a range that grows with the Nacks of the same
miss. Every core draws from the same sequence, which starts at reset. The
Nacks of a miss are counted from the allocation of its L1 miss entry
until the entry frees, also across an abort for an entry that keeps
non-transactional work. With S the span ``BACKOFF_MAX`` minus ``BACKOFF_MIN``
(zero when ``BACKOFF_MAX`` is not above ``BACKOFF_MIN``), the ranges are
listed below. Division rounds down.

================= ============================================
Nack of the miss  Delay range in cycles
================= ============================================
first             ``BACKOFF_MIN`` to ``BACKOFF_MIN`` + S/8
second            ``BACKOFF_MIN`` to ``BACKOFF_MIN`` + S/4
third             ``BACKOFF_MIN`` to ``BACKOFF_MIN`` + S/2
fourth and later  ``BACKOFF_MIN`` to ``BACKOFF_MIN`` + S
================= ============================================

With the reset values the four ranges are 4 to 11, 4 to 19, 4 to 34 and 4 to
64 cycles.

The fields of ``STATUS`` are listed below.

======= =============== ==========================================
Bits    Field           Meaning
======= =============== ==========================================
[0]     ``active``      a transaction is active
[4:1]   ``depth``       nesting depth
[5]     ``level_valid`` the level is valid
[11:6]  ``level``       level value, zero when not valid
[12]    ``stalled``     the transaction is stalled
======= =============== ==========================================

``depth`` follows the command responses. After a commit point it keeps the
old depth until the COMMIT response and reads 0 from the cycle of the
response, while ``active`` reads 0 from the cycle after the commit point. At
an abort point both fall together, and for an abort requested by a command
``depth`` reads 0 from the cycle after the command is accepted.

``DROPPED_STORES`` counts every transactional store that is dropped when it
is accepted, exactly once. These are the stores accepted while no transaction
is active and those accepted inside the restart window (Section 5.3). For an
abort requested by a command the window includes the cycle in which the
command is accepted and the abort point. The event of the counter is the
acceptance of the store.

``LAST_ABORT`` holds the cause and software code of the latest abort, the code
being zero for every cause other than ``CauseExplicit``. ``COMMITS`` counts
commit points only, so inner COMMITs are not counted. The event of an
``ABORTS_c`` counter is the abort point, and that of ``COMMITS`` the commit
point, so a read in cycle ``r`` shows the aborts whose abort point is at or
before cycle ``r-2``. A test can bound an abort point this way. ``NACKS_RECEIVED``
counts the Nacks relayed for transactional load and drain misses of the active
transaction, under either policy. Nacks of ownership requests and of ended
transactions are not counted. A Nack is applied in a cycle from the one after
its acceptance on DAT to 8 cycles after it, and it is counted only if that
cycle comes before the abort point of its transaction. A Nack accepted up to 8
cycles before an abort point may therefore go uncounted.
``FUTILE_STALL_CYCLES`` grows at the abort point by the stall cycles of the
aborted transaction, including the abort cycle itself when the transaction was
stalled in it. That cycle is also counted in ``STALL_CYCLES``.

The stall of a Nacked miss is not visible at the ports, so its extent is
bounded from them. It begins in a cycle from the one after the Nack is
accepted on DAT to 8 cycles after it, and it lasts until a cycle from the
acceptance of the last DAT flit of the miss's Data or Grant to 32 cycles
after it, or until the end of the transaction if that comes first. When the
retried miss is answered by the L2 without a fabric request, the stall lasts
at most until its loads are answered.

10.4 Signature control and counters
-----------------------------------

``CTRL.sig_enable`` is latched at BEGIN with the policy and is 0 after reset.
A transaction that began with it clear inserts no line, sets no keep-sharer
flag and changes neither counter below, and the block then behaves exactly
as without the signature, including the L2 capacity aborts of Section 5.4.

The two counters follow the rules of Section 10.2. The event of
``SIG_INSERTS`` is an insert, which is the L2 pass that removes a tracked
line of the active transaction (Section 13.3). A line that is inserted,
fetched again by a transactional load and removed again counts twice. The
event of ``SIG_CONFLICTS`` is a snoop decision that conflicts (a Nack, or an
abort with ``CauseConflictTx`` or ``CauseConflictNtx``) on a line that hit
the signature while it had neither R nor W in the L1, no set bit of a granted
fill, and no counted tracked bit. The ranges in which a test checks them are
given in Section 13.4.

11. Reset and Initialization
============================

``rst_ni`` resets the whole block, which is one clock domain. Its assertion
acts at once. Its release is synchronized inside the block by two flops. A
reset clears every line state, R, W and tracked bit, the read-set signature,
the level, the depth, the store buffer, every miss and writeback entry, every register and counter, and
every pending response, handshake and restart. Dirty data held by the block
is lost. RAM contents are not cleared, and the line state makes them unused.

After the release the L2 clears its tags and state by a sweep of one L2 set
per cycle, which takes ``L2Sets`` cycles. During reset and the sweep every
ready output and ``apb_pready_o`` is low and every valid output is low. Cycle
0 begins with the first rising edge of ``clk_i`` at which ``rst_ni`` is high.
Every port first accepts a transfer in a cycle between ``L2Sets + 1`` and N =
``L2Sets + 16``, and with its valid held from cycle 0 every port (load, store,
command, SNP and an APB transfer) accepts by cycle N. ``fab_dat_ready_o`` is
high by cycle N as well, although no DAT flit is due then. The values are
listed below.

============ ======== ===================== =========
Build        L2Sets   First possible cycle  Latest N
============ ======== ===================== =========
Full         1024     1025                  1040
Layout       128      129                   144
Testbench    16       17                    32
============ ======== ===================== =========

The core, the home and the APB master are not reset by ``rst_ni``. A reset
drops every load, command and restart in flight without a response, every
store in the store buffer, and every fabric request, writeback and SNP answer
in progress, without a message. The neighbours must therefore be reset with
the block. A testbench that resets one block alone must discard the flits in
flight to and from that core and clear the home's record of that core: remove
it from every sharer set and owner field, drop its queued requests, and end
any transaction that waits on it as if it had answered Ack. Data of lines that
the core held in M is then lost, so such a test does not check data across
the reset.

12. Performance Targets
=======================

The targets are measured by the top-level testbench ``tb_top`` at the
testbench size, with the plusarg given in the following table.

=============================== ================================================================== =========================
Target                          Condition                                                          Test
=============================== ================================================================== =========================
Load throughput, 1.9 per cycle  4,096 loads on both ports to random words of lines resident in     ``+test=throughput``
                                the L1, half of them transactional, divided by the cycles from the
                                first acceptance to the last response
Commit, 3 cycles                COMMIT acceptance to response, no store or miss pending, write     ``+test=commit_latency``
                                sets from 0 lines to the whole L1 (32 lines at this size)
Abort to restart, 24 cycles     later of the abort point and the last DAT flit answering the       ``+test=abort_latency``
                                aborted transaction's requests, to ``core_restart_valid_o``,
                                measured as given in Section 4.5
Conflicting forward, 8 cycles   SNP accepted in cycle ``t``, first RSP flit of its answer valid by ``+test=snoop_latency``
                                cycle ``t+8``, for a forward that conflicts and hits in the L1,
                                with one SNP offered per cycle, other forwards needing data
                                answers, and ``fab_rsp_ready_i`` high. A line absent from the L1
                                when the SNP is accepted, with its fill not yet installed, does
                                not hit. A line held in the L1 while a fill of it is on its way
                                (an Upgrade or a drain miss answered by the L2) hits.
Progress under contention       16 cores on a hot counter with the chain-level policy, at least    ``+test=contention``
                                one commit in every 4,000-cycle window
=============================== ================================================================== =========================

Every target holds with ``CTRL.sig_enable`` set or clear. With it set, a
forward or Inv whose conflict only the signature reports is held to the
conflicting-forward target as well, unless a fill of its line is on its way
to the L1 when the SNP is accepted.

13. Read-Set Signature
======================

13.1 Operation
--------------

A transaction that began with ``CTRL.sig_enable`` set does not abort when
the L2 must evict a line of its read set. The line address is inserted into
the read-set signature, a Bloom filter held in flops, and the transaction
goes on. While it is active, every snoop of a line that hits the signature
is decided as a snoop of a tracked line (Section 8.7). An S line leaves the
block without a message and stays listed at the home, so its Invs still
arrive. An E or M line leaves with a keep-sharer Put (Section 6.7), so the
home lists the core as a sharer and sends it the Inv of the next write.

A line with W set never leaves this way. The L2 capacity abort stays for it,
because its speculative data exists only in the L1.

13.2 Structure and hash
-----------------------

The signature has four banks of 512 bits. Bank k (k = 0 to 3) is indexed by
a 9-bit hash h_k(a) of the 42-bit line address a (physical address bits
[47:6]). Bit i of h_k(a) (i = 0 to 8) is the parity of a AND M_k,i, where
M_k,i is a fixed 42-bit mask with about half of its bits set (an H3 hash).
An insert of a sets bit h_k(a) of every bank k. A line a hits when bit
h_k(a) is set in all four banks. A line that was never inserted can hit (a
false positive), and a line that was inserted always hits until the
signature is cleared.

The masks are listed in the table below, with M_k,i as a 42-bit hexadecimal
value. The table is generated from the same source as the constant in
``bft_pkg`` and is not edited by hand.

.. include:: sig_masks.rst

13.3 Inserts, clear and victim choice
-------------------------------------

A line is inserted by the L2 pass that removes it from the L2 while it is
tracked by the active transaction. There is at most one insert per cycle. A
line that the L1 holds with R set by the active transaction becomes tracked
in the pass of the probe that removes it from the L1, so its later removal
from the L2 always inserts it, and a snoop between the two passes finds it
tracked. Every L2 pass sees the inserts of the passes ahead of it. A read-set
line of the active transaction is therefore held with R, tracked, or in the
signature from its first read until the transaction ends.

The signature is cleared at every commit point and abort point (Sections 5.2
and 5.3) and by reset (Section 11). No single line is ever removed from it.

With the signature enabled, the L2 victim of a set is taken in the order:
free way, way neither present in the L1 nor tracked, tracked way, and only
then a way present in the L1. A tracked victim costs an insert, while a line
present in the L1 may have W set and cost an abort. ``CauseL2Capacity`` is
then taken only when the chosen victim is held in the L1 with W set.

13.4 Reference model
--------------------

Which lines are inserted depends on evictions of S lines, which the ports
never show, so a reference model cannot predict the hits of the signature.
It follows the rules below instead.

- It keeps a filter of the same structure and masks over every line that
  the transaction has read, from BEGIN to the end of the transaction. A line
  counts as read once a transactional load of it is accepted. The filter is
  a superset of the block's signature.
- It accepts a conflict on every Inv or FwdGetX of a line that hits its
  filter, besides the conflicts of Section 8.1.
- It requires a conflict on every Inv or FwdGetX of a line that a
  transactional load answered ``LdOk`` has read, when the transaction is
  still active at the decision (Section 8.6), wherever the line is held.
- It requires keep-sharer on a PutM or PutE that leaves REQ while the
  transaction is active, after a transactional load of the line was answered
  ``LdOk`` in that transaction. It accepts keep-sharer on any other Put, and
  rejects it when no transaction since reset began with ``CTRL.sig_enable``
  set.
- It checks the counters as ranges. Over any interval, the increase of
  ``SIG_CONFLICTS`` is at least the number of conflicts on lines that the
  transaction had neither read nor written, and at most the increase of
  ``NACKS_SENT`` plus those of ``ABORTS_1`` and ``ABORTS_2``. In each
  transaction the increase of ``SIG_INSERTS`` is at most the number of lines
  read plus the number of Data messages received for them during the
  transaction. Neither counter changes in a transaction that began with
  ``CTRL.sig_enable`` clear.
