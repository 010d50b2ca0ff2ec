Sfax-SCB interface specification
================================

Design
------

Sfax-SCB is the socket coherence bridge of a two-socket (duo) or four-socket
(quad) server. One bridge sits in every socket and keeps one coherent physical
address space across the sockets. On the socket's coherent fabric the bridge
has two roles:

* For lines homed on another socket it is the home. Local caching agents send
  it their requests, and it forwards them over a link to the home socket.
* For lines homed in its own socket it is one proxy caching agent that stands
  for every remote socket. The local home agents snoop it, and it issues
  reads and writebacks into them on behalf of remote requesters.

The home socket of a line orders every request for that line, because its home
agent processes one transaction per line at a time and the bridge's proxy
requests are ordinary requests to it. The bridge keeps a remote-sharer filter
(2048 sets by 16 ways) that records which remote sockets hold each exported
line, so a home-agent snoop of a line that no remote socket holds is answered
locally and never crosses a link.

The bridge is built from these units, named the same way in the RTL and in this
document:

================  ===========================================================
unit              job
================  ===========================================================
fabric port       fabric channels in both directions, per-class credits, per-requester request queues (2 deep), egress arbitration
outbound tracker  64 entries for local requests to remote-homed lines, line CAM, wake lists, allocation arbiter, data buffers
inbound tracker   64 entries for requests from remote sockets (proxy requests into the home agents), a 40-entry CompAck table, 32 remote snoop entries
export snoop      home-agent snoops of the bridge: 16 foreign snoop entries, self-snoops in the inbound entry's context, 32 eviction entries
sharer filter     2048 x 16 ways of ``filter_entry_t`` in 16 one-port SRAMs, pin table, not-recently-used replacement, retention
link switch       routes messages between the units and the links by socket
link              transmitter and receiver per link: VC queues, credits, header packing, CRC, 64-flit replay buffer
power manager     link power states, tracker group clock enables, filter way retention
configuration     APB registers, address map, error log, counters, interrupt
================  ===========================================================

Widths, opcodes, message structs and the flit format are defined in
``sfx_pkg``, and this document uses its names. The two builds differ only in the
number of links, the PHY lane width and the credit split:

=====  =======  =====  ========================  ==============  ==================  ==================
build  sockets  links  PHY lanes per link, each  beats per flit  link REQ credits    link SNP credits
=====  =======  =====  ========================  ==============  ==================  ==================
duo    2        1      304                       1               64                  32
quad   4        3      152                       2               21 per link         10 per link
=====  =======  =====  ========================  ==============  ==================  ==================

The quad build uses 63 of its 64 inbound entries and 30 of its 32 remote snoop
entries, because the credits are split evenly over the links
(``link_req_credits``, ``link_snp_credits``). Above the PHY adapter a flit is
always 304 bits in both builds.

Link ``l`` of socket ``s`` connects to socket ``(s + 1 + l) mod SOCKETS``, and
presence bit ``j`` of a filter entry stands for the same socket as link ``j``.
In quad, link 0 of socket ``s`` therefore meets link 2 of socket ``s + 1``, and
link 1 meets link 1 of socket ``s + 2``. The platform wires the PHYs this way.

The thesis The Microcode Level Timeslicing Processor Architecture is the source
of three ideas used here: its memory-bandwidth-efficiency measure (section 1.2),
applied to link slots, its execution-skew measure (section 7.3.4), and its
wait-and-signal scheme (sections 3.2.2 and 6.2.4), which the wake lists follow.
The allocation arbiter follows its rotation compensation rule (section 5.2).
Nothing else in it binds.

Ports
-----

The top modules are ``sfx_duo`` and ``sfx_quad``. Both have flat ports, and
every port is synchronous to ``clk``. The fabric and PHY buses carry the packed
structs of ``sfx_pkg`` as plain vectors of the struct's width. Their layouts
are given in the sections on the fabric and the link.

Clock, reset and strap
~~~~~~~~~~~~~~~~~~~~~~

================  ===  =====  =========================================================
port              dir  width  description
================  ===  =====  =========================================================
``clk``           in   1      bridge, APB and PHY parallel interface clock, 600 MHz target
``rst_n``         in   1      synchronous reset, active low
``rst_platform``  in   1      reset qualifier, sampled while ``rst_n`` is low: 1 platform reset, 0 reset of the bridge alone
``socket_id``     in   2      socket number strap, stable from the last cycle of reset on
================  ===  =====  =========================================================

The value of ``rst_platform`` in the last cycle with ``rst_n`` low decides the
kind of reset. The section on reset gives what every port does.

Fabric port
~~~~~~~~~~~

Transfers are credit based and have no ready signal. A sender drives
``*_valid`` for one cycle per message (per beat on DAT) and may do so only while
it holds a credit of that class. Every credit port is a one-cycle pulse that
returns one credit.

=======================  ===  =====  ===========================================================
port                     dir  width  description
=======================  ===  =====  ===========================================================
``fab_req_in_valid``     in   1      request from a local caching agent
``fab_req_in``           in   58     ``fab_req_t``
``fab_req_in_credit``    out  16     request credit for requester ``c`` on bit ``c`` (``REQUESTERS``, node ids 0 to 15)
``fab_snp_in_valid``     in   1      snoop from a local home agent
``fab_snp_in``           in   70     ``fab_snp_t``
``fab_snp_in_credit``    out  1      foreign snoop credit, a self-snoop needs none
``fab_rsp_in_valid``     in   1      response to the bridge
``fab_rsp_in``           in   63     ``fab_rsp_t``
``fab_rsp_in_credit``    out  1      RSP slot credit
``fab_dat_in_valid``     in   1      data beat to the bridge
``fab_dat_in``           in   330    ``fab_dat_t``
``fab_dat_in_credit``    out  1      DAT slot credit, one per beat
``fab_req_out_valid``    out  1      proxy read or writeback request from the bridge
``fab_req_out``          out  58     ``fab_req_t``
``fab_req_out_credit``   in   1      read request credit (RdShared, RdOwn)
``fab_wb_out_credit``    in   1      writeback request credit (WbReq), the home agents' own pool
``fab_snp_out_valid``    out  1      snoop of the local caching agents for a remote home
``fab_snp_out``          out  70     ``fab_snp_t``
``fab_snp_out_credit``   in   1      SNP credit
``fab_rsp_out_valid``    out  1      response from the bridge
``fab_rsp_out``          out  63     ``fab_rsp_t``
``fab_rsp_out_credit``   in   1      RSP credit
``fab_dat_out_valid``    out  1      data beat from the bridge
``fab_dat_out``          out  330    ``fab_dat_t``
``fab_dat_out_credit``   in   1      DAT credit, one per beat
=======================  ===  =====  ===========================================================

PHY parallel interface
~~~~~~~~~~~~~~~~~~~~~~

The duo build has one link with a whole flit per cycle:

==================  ===  =====  ================================================================
port                dir  width  description
==================  ===  =====  ================================================================
``phy_tx_valid``    out  1      flit on ``phy_tx_data`` this cycle
``phy_tx_data``     out  304    ``flit_t``
``phy_rx_valid``    in   1      flit on ``phy_rx_data`` this cycle
``phy_rx_data``     in   304    ``flit_t``, possibly with bit errors
``phy_link_up``     in   1      PHY trained and usable, stays high in standby and sleep
``phy_pm_req``      out  2      power state requested from the PHY (``pm_state_e``)
``phy_pm_ack``      in   1      PHY is in the state named by ``phy_pm_req``
``phy_wake``        in   1      the far end has asked the PHY to leave standby or sleep
==================  ===  =====  ================================================================

``phy_wake`` may be a one-cycle pulse or a level, and the bridge starts the exit
in its first cycle high. ``phy_pm_ack`` follows a change of ``phy_pm_req``
within one cycle.

The quad build has the same ports as arrays over its three links, with a
152-bit beat in place of the flit:

====================  ===  ===========  ===========================================================
port                  dir  width        description
====================  ===  ===========  ===========================================================
``phy_tx_valid``      out  3            beat on ``phy_tx_data[l]`` this cycle
``phy_tx_data``       out  3 x 152      beat of link ``l``
``phy_rx_valid``      in   3            beat on ``phy_rx_data[l]`` this cycle
``phy_rx_data``       in   3 x 152      beat of link ``l``, possibly with bit errors
``phy_link_up``       in   3            PHY of link ``l`` trained and usable
``phy_pm_req``        out  3 x 2        power state requested for link ``l``
``phy_pm_ack``        in   3            PHY of link ``l`` is in the requested state
``phy_wake``          in   3            far end of link ``l`` has asked to leave standby or sleep
====================  ===  ===========  ===========================================================

Link ``l`` occupies bits ``152 l + 151 : 152 l`` of ``phy_tx_data`` and
``phy_rx_data``, bits ``2 l + 1 : 2 l`` of ``phy_pm_req`` and bit ``l`` of the
one-bit ports.

A flit crosses a quad link in two beats on consecutive cycles, beat 0 carrying
flit bits 151:0 and beat 1 carrying bits 303:152, with the valid bit high for
each beat. The first valid beat after ``phy_link_up`` rises is beat 0, and both
ends count beats from there. Because the beats of a flit are consecutive, the
receiver also restarts its count in every cycle without a valid beat. A quad
flit slot is two cycles.

The bridge never sends a lone beat while the link stays up, but it may send a
beat 1 in the cycle in which ``phy_pm_ack`` reports standby or sleep, and the
PHY may drop that beat. A fall of ``phy_link_up`` stops the transmitter in that
cycle, also between the two beats of a flit, and the PHY drops the lone beat 0.
Beats sent before the entry can still arrive after ``phy_pm_ack`` has reported
it, also at an end that has already returned ``phy_pm_req`` to PM_ACTIVE for an
exit. The receiver drops every beat from that acknowledgement up to the first
cycle without a valid beat, also a beat 1 that arrives in the cycle of the
acknowledgement after its beat 0 came in the cycle before. Both transmitters stop at the entry and start again
only after the exit, so that cycle comes before the first beat after the exit,
which is again beat 0. The dropped beats carry only idle and link flits, because
no sequenced flit is sent while an entry is committed.

While a link is up, active and usable, the transmitter sends a flit in every
flit slot, an idle flit when it has nothing else. The valid outputs are low in
reset, while the link is down, fatal or isolated, and in standby and sleep.

The receiver takes beats only in cycles in which ``phy_link_up`` is high. While
``rst_n`` or ``phy_link_up`` is low, and while the bridge is isolated, it
ignores ``phy_rx_valid`` and ``phy_rx_data``, and the PHY may drive them with any
value (a PHY in training can show noise there). ``phy_link_up`` may stay high
through a reset or rise in any cycle after it, the first cycle included. A beat
that arrives with ``phy_link_up`` high in the first cycle after a platform reset
is received like any later one. After a bridge-only reset it is ignored, because
the bridge comes up isolated.

The platform must keep these rules, which the bridge does not check:

* A beat delivered while ``phy_link_up`` is high was sent by the far end after
  its own reset. A PHY that is not reset with the bridges discards the beats in
  flight at a reset, or keeps ``phy_link_up`` low until they have passed.
* ``phy_link_up`` is high at an end before the first beat that the far end sent
  after its own link-up arrives there, so no beat is lost at link-up and, in
  quad, the first beat received is beat 0. Raising ``phy_link_up`` at both ends
  in the same cycle meets this for any PHY latency.
* ``phy_link_up`` rises at the two ends of a link within 128 cycles of each
  other, and at the end of an exit ``phy_pm_ack`` reports PM_ACTIVE at the two
  ends within 128 cycles of each other. A link whose ``phy_link_up`` stays
  high through a platform reset starts at each end when that end leaves the
  reset (Reset). The receive time-out (Sequence numbers, acknowledgements and
  replay) counts from these points, and its shortest value (256 cycles, at
  ``REPLAY_LIMIT`` = 0) leaves room for this skew and a PHY latency of up to
  24 cycles.
* ``phy_pm_ack`` reports the entry into standby or sleep at the two ends
  within 128 cycles of each other, unless ``phy_wake`` reaches the later end
  first, and ``phy_wake`` rises only once the PHY has entered the state.
  Until its own acknowledgement an end still sends idle and link flits, and
  the PHY drops them.
* An exit ends within 4,096 cycles of the first request for PM_ACTIVE, with
  ``phy_pm_ack`` reporting PM_ACTIVE at both ends, or the PHY lowers
  ``phy_link_up`` at every end whose exit it cannot finish. The bridge waits
  for the exit with no time-out of its own and holds its receive time-out
  meanwhile, so a far end lost in standby or sleep is seen only through this
  rule.

APB, interrupt and retention
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ===  =====  ===========================================================
port                   dir  width  description
=====================  ===  =====  ===========================================================
``apb_psel``           in   1      APB select
``apb_penable``        in   1      APB access phase
``apb_pwrite``         in   1      write
``apb_paddr``          in   12     byte address
``apb_pwdata``         in   32     write data
``apb_prdata``         out  32     read data, valid in the access phase
``apb_pready``         out  1      asserted in the second cycle of the access phase, so every access has one wait state
``apb_pslverr``        out  1      error on an unmapped or unaligned address, in the access phase
``irq``                out  1      level interrupt, OR of ``IRQ_STATUS``
``filter_way_retain``  out  16     way ``w`` of the sharer filter is empty and may be held in retention
=====================  ===  =====  ===========================================================

The quad build has the same fabric, APB, ``irq`` and ``filter_way_retain``
ports as the duo build.

Fabric protocol
---------------

The fabric carries 64-byte lines in two 256-bit beats. Physical addresses have
48 bits, and every message carries the 42-bit line address (PA[47:6]).

Nodes and tags
~~~~~~~~~~~~~~

Fabric node ids have 5 bits. Caching agents are nodes 0 to 15, home agents are
nodes 16 to 23 (``NODE_HOME_BASE``) and the bridge is node 31 (``NODE_BRIDGE``).
The fabric routes REQ messages to the home agent of the address, and RSP and DAT
messages by their ``dst`` field.

A tag names the context that will receive an answer. A caching agent may use
any 8-bit value as its request tag, and a home agent uses its own 8-bit
``home_tag``. The bridge's tags are ``tag_t``, a 2-bit space above a 6-bit
entry index:

===========  =====  =================================================================================
space        value  context
===========  =====  =================================================================================
TAG_OUT      0      outbound entry 0 to 63
TAG_IN       1      inbound entry 0 to 63, also the context of that entry's self-snoop
TAG_SNP      2      remote snoop entry 0 to 31 of the inbound tracker (fabric) or foreign snoop entry 0 to 15 of the export snoop engine (link)
TAG_EVICT    3      eviction entry 0 to 31
===========  =====  =================================================================================

Message formats
~~~~~~~~~~~~~~~

Bit positions are those of the packed structs, most significant field first.

``fab_req_t`` (58 bits):

=======  ============  =========================================================
bits     field         meaning
=======  ============  =========================================================
57:56    op            ``fab_req_op_e``
55:14    addr          line address
13:9     src           requester node
8:1      txn           requester's tag, echoed in the ``tag`` of its responses
0        self_snoop    set on the bridge's proxy reads, clear on every other request
=======  ============  =========================================================

``fab_snp_t`` (70 bits):

=======  ============  =========================================================
bits     field         meaning
=======  ============  =========================================================
69       op            ``fab_snp_op_e``
68:27    addr          line address
26       self_snoop    snoop of the bridge for its own proxy request
25:21    req_node      requester, skipped by the broadcast
20:13    req_txn       requester's tag, the inbound entry ``{TAG_IN, i}`` on a self-snoop, zero on the bridge's own snoops
12:8     home_node     issuer of the snoop
7:0      home_tag      issuer's context, echoed as ``tag`` in the combined response
=======  ============  =========================================================

``fab_rsp_t`` (63 bits):

=======  ============  =========================================================
bits     field         meaning
=======  ============  =========================================================
62:60    op            ``fab_rsp_op_e``
59:55    dst           destination node
54:50    src           sender node
49:42    tag           destination's context (a ``tag_t`` toward the bridge)
41:0     addr          line address
=======  ============  =========================================================

``fab_dat_t`` (330 bits), one beat:

=======  ============  =========================================================
bits     field         meaning
=======  ============  =========================================================
329:328  op            ``fab_dat_op_e``
327:323  dst           destination node
322:318  src           sender node
317:310  tag           destination's context
309:302  home_tag      on Data, the home's context for the CompAck, otherwise zero
301:300  state         ``grant_e`` on Data, ``snoop_state_e`` on SnpData, zero otherwise
299      poison        data must not be installed or used
298      beat          0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
297:256  addr          line address
255:0    data          32 bytes, byte ``k`` of the beat in bits ``8k+7:8k``
=======  ============  =========================================================

Opcodes:

=====  ==================  =====  ======================================================
class  opcode              value  meaning
=====  ==================  =====  ======================================================
REQ    FREQ_RD_SHARED      0      read for a shared copy
REQ    FREQ_RD_OWN         1      read for an exclusive copy
REQ    FREQ_UPGRADE        2      exclusive copy of a line held in S or O
REQ    FREQ_WB             3      writeback request without data (WbReq)
SNP    FSNP_SHARED         0      SnpShared
SNP    FSNP_INV            1      SnpInv
RSP    FRSP_COMP_ACK       0      requester installed its grant
RSP    FRSP_WB_GO          1      home is ready for writeback data
RSP    FRSP_SNP_I          2      snoop response without data, line now invalid in the answering agents
RSP    FRSP_SNP_S          3      snoop response without data, a shared copy remains
RSP    FRSP_COMP           4      completion without data, only from a home agent for an Upgrade whose requester still holds the line
RSP    FRSP_ERR_COMP       5      error completion
RSP    FRSP_SNP_POISON     6      snoop response of an isolated or drained bridge
DAT    FDAT_DATA           0      read data with its granted state
DAT    FDAT_SNP_DATA       1      snoop response with dirty data
DAT    FDAT_WB_DATA        2      writeback data
DAT    FDAT_WB_CANCEL      3      writeback cancelled, one beat (beat 0), no data
=====  ==================  =====  ======================================================

``grant_e`` is GRANT_S 0, GRANT_E 1, GRANT_M 2 and GRANT_ERR 3 (error, data
poisoned). ``snoop_state_e`` is SNPST_I 0 and SNPST_S 1. The two beats of a line
are sent beat 0 first, not necessarily on consecutive cycles.

Credits
~~~~~~~

Every class has its own credits in each direction. A receiver pulses its
initial credits after reset, one per cycle on each credit port, and the sender's
counters start at zero. The bridge's ingress credits are:

=====  ========================  ===========================================================
class  initial credits           returned when
=====  ========================  ===========================================================
REQ    2 per requester (32)      the request leaves the requester's queue (``REQ_QUEUE_DEPTH``)
SNP    16                        a foreign snoop entry frees (``XSNP_ENTRIES``), self-snoops use none
RSP    16                        the message leaves the RSP ingress FIFO
DAT    16                        the beat leaves the DAT ingress FIFO
=====  ========================  ===========================================================

The bridge sends RdShared and RdOwn on ``fab_req_out_credit`` and WbReq on
``fab_wb_out_credit``, so a writeback never waits behind a read. A self-snoop
needs no SNP credit because the bridge has at most one per inbound entry and
always has room for it. The per-requester REQ credits let the allocation arbiter
see the head request of every requester at once.

Caching agents
~~~~~~~~~~~~~~

Caching agents keep MOESI states. A caching agent has at most one request
outstanding per line, its writeback included, and it must answer a snoop, send
its CompAck and send its writeback data within the fairness bound ``B`` of the
section on the completion bound. The transitions are:

==========  =================================  ==========  ==============================================
state       event                              next        message
==========  =================================  ==========  ==============================================
I           RdShared, Data GRANT_S or GRANT_E  S or E      CompAck with ``tag`` = Data's ``home_tag``
I           RdOwn, Data GRANT_M                M           CompAck
S, O        Upgrade, Data GRANT_M              M           CompAck, data replaces the line
S, O        Upgrade, Comp                      M           CompAck (from a home agent only, the bridge never sends Comp)
any         ErrComp                            unchanged   none
any         Data GRANT_ERR                     unchanged   CompAck, the data is never installed
E           store                              M           none
E, S        eviction                           I           none (silent)
M, O        eviction                           M, O        WbReq
M, O        WbGo                               I           WbData, 2 beats
I           WbGo after a snoop took the line   I           WbCancel
M           SnpShared                          O           SnpData, state SNPST_S
O           SnpShared                          O           SnpData, state SNPST_S
E           SnpShared                          S           SnpRspS
S           SnpShared                          S           SnpRspS
M, O        SnpInv                             I           SnpData, state SNPST_I
E, S        SnpInv                             I           SnpRspI
I           any snoop                          I           SnpRspI
==========  =================================  ==========  ==============================================

A snoop to an agent that has a request outstanding for the same line is answered
from the agent's current state. An agent in S with an Upgrade outstanding
invalidates on SnpInv and later installs the data of its grant. An agent with a
writeback not yet sent answers from M or O with data and goes to I, and it
answers the WbGo that follows with WbCancel.

Home agents and the combined response
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A home agent processes one transaction per line at a time, in the order the
requests arrive, and different lines independently. A line is locked from the
start of a read until its CompAck and from WbGo until the writeback data or
cancel. A WbReq is accepted on the home agents' own credits.

For a read the home agent sends one snoop, SnpShared for RdShared and SnpInv for
RdOwn and Upgrade. The fabric broadcasts it to every caching agent except
``req_node``, and to the bridge unless the requester is the bridge with
``self_snoop`` clear. The fabric combines the answers of all snooped agents, the
bridge's included, into one response to ``home_node`` with ``tag`` =
``home_tag``: FRSP_SNP_I, FRSP_SNP_S, or FDAT_SNP_DATA (2 beats) when a cache
supplied dirty data, with ``state`` the state left in the socket. The home agent
writes dirty snoop data to memory and grants:

=============  ===================================  ========================================
request        combined response                    grant
=============  ===================================  ========================================
RdShared       SNP_I                                GRANT_E
RdShared       SNP_S or SnpData                     GRANT_S
RdOwn          SNP_I or SnpData                     GRANT_M
Upgrade        SNP_I or SnpData                     GRANT_M with data, or FRSP_COMP if the requester still holds the line
any            SNP_POISON or poisoned SnpData       Data GRANT_ERR, poison set, no lock kept
=============  ===================================  ========================================

A home agent snoops the bridge for the bridge's own proxy request only when the
request has ``self_snoop`` set. That self-snoop carries ``self_snoop`` = 1 and
``req_txn`` = the proxy's ``txn``. The home agent treats the bridge's answer as
the answer of every remote socket, the requester's own socket included. A home
agent matches writeback data by line address and never makes a snoop response
wait for a writeback.

Writebacks
~~~~~~~~~~

A writeback is two-phase. The writer sends WbReq, the home answers WbGo, and the
writer sends WbData (2 beats) or one WbCancel beat. A writer matches WbGo by line
address and copies its ``tag`` into the ``tag`` of the data or cancel. Every
home, the bridge included, puts the writer's ``txn`` in the WbGo, and matches the
data or cancel by source node and ``tag``.

Errors and poison
~~~~~~~~~~~~~~~~~

An error completion is either FRSP_ERR_COMP or Data with GRANT_ERR and poison set
(both beats). The requester completes with no state change. It sends no CompAck
for FRSP_ERR_COMP, and a home keeps no lock for a request that it completes that
way. Data with GRANT_ERR is acknowledged with CompAck like any other Data, and the
home keeps the line locked until that CompAck. Poisoned data is never installed and is passed on with poison set, as
FDAT_SNP_DATA or FDAT_WB_DATA with ``poison`` = 1 or as link data with meta
DMETA_POISON or GRANT_ERR.

Link protocol
-------------

Messages between bridges travel on four virtual channels (VC_REQ 0, VC_SNP 1,
VC_RSP 2, VC_DAT 3), each with its own credits. REQ, SNP and RSP messages travel
as 84-bit headers, up to three in a control flit. DAT messages are data flits,
each carrying half a line and naming its destination context in its trailer, so
read data needs no header.

Flit format
~~~~~~~~~~~

A flit (``flit_t``) is 304 bits, a 256-bit payload in bits 255:0 and a 48-bit
trailer (``flit_trailer_t``) in bits 303:256:

=============  ==============  ============  ==============================================================
flit bits      trailer bits    field         meaning
=============  ==============  ============  ==============================================================
303:288        47:32           crc           CRC-16 of flit bits 287:0
287:277        31:21           kind_field    DATA: ``data_tag_t``, LINK: ``link_ctl_e`` in bits 2:0 (flit bits 279:277), CONTROL and IDLE: zero
276:274        20:18           credit_count  credits returned to the peer, 0 to 7, zero in IDLE and LINK flits
273:272        17:16           credit_vc     VC of the returned credits, zero in IDLE and LINK flits
271:265        15:9            ack           last sequence number received in order, 127 after reset
264:258        8:2             seq           sequence number of a CONTROL or DATA flit, zero in IDLE and LINK flits
257:256        1:0             kind          ``flit_kind_e``
255:0          (payload)       payload       headers, half a line, or link control
=============  ==============  ============  ==============================================================

=============  =====  ===========  ==========================================================
kind           value  sequenced    payload
=============  =====  ===========  ==========================================================
FLIT_IDLE      0      no           zero
FLIT_CONTROL   1      yes          three header slots, a control flit with no valid header is a credit flit
FLIT_DATA      2      yes          one half line
FLIT_LINK      3      no           link control (replay request or power handshake)
=============  =====  ===========  ==========================================================

Unused fields and bits are sent as zero. A receiver ignores the bits that are
zero by rule, apart from the CRC that covers them.

CRC
~~~

The CRC is CRC-16 with polynomial 0x1021 (x^16 + x^12 + x^5 + 1), initial value
0xFFFF, no reflection and no final XOR. It runs over the 288-bit message
``{trailer[31:0], payload[255:0]}``, which is flit bits 287:0, taken from bit 287
down to bit 0. In the bit-serial form, for every message bit ``d`` the register
shifts left by one, and 0x1021 is XORed into it when ``d`` XOR the bit shifted
out is 1. The result goes to flit bits 303:288 with its bit 15 in flit bit 303.

We give three worked values (flits written as 76 hex digits, flit bit 303
first):

* A flit whose bits 287:0 are all zero has CRC 0x8135, so a flit of 304 zero
  bits fails the check.
* The first idle flit after reset (kind 0, ack 127, everything else zero) has
  CRC 0x4BE0 and is
  ``4BE00000FE000000000000000000000000000000000000000000000000000000000000000000``.
* A data flit with payload bytes 0x00 to 0x1F (byte ``k`` in bits ``8k+7:8k``),
  seq 5, ack 3, 2 DAT credits returned, and kind field tag ``{TAG_OUT, 12}``,
  beat 0, meta GRANT_E, has CRC 0xBC4E and is
  ``BC4E418B06161F1E1D1C1B1A191817161514131211100F0E0D0C0B0A09080706050403020100``.

These values were computed with a bit-serial implementation and checked against
a table-driven byte-wise one that reproduces the standard check value 0x29B1 for
the ASCII string ``123456789``.

Control flits and headers
~~~~~~~~~~~~~~~~~~~~~~~~~

Header ``i`` (``flit_hdr_t``) sits in payload bits ``84*i+83 : 84*i``, so the
three slots are bits 83:0, 167:84 and 251:168, and payload bits 255:252 are zero.
A header with ``valid`` = 0 is empty and all zero. Headers of REQ, SNP and RSP
may share a flit, in any slots.

=======  ============  =========================================================
bits     field         meaning
=======  ============  =========================================================
83:68    reserved      zero
67       poison        1 on LRSP_SNP_POISON and LRSP_ERR_COMP, otherwise 0
66:65    state         ``snoop_state_e`` on LRSP_SNP_I and LRSP_SNP_S, otherwise 0
64:57    dst_tag       receiving context, zero where the receiver finds it itself
56:49    src_tag       sending context, where the answer will go
48:7     addr          line address
6:3      op            opcode of the VC
2:1      vc            VC_REQ, VC_SNP or VC_RSP
0        valid         slot holds a header
=======  ============  =========================================================

===  ===================  =====  =================================  ===============================  ==========================================
VC   opcode               value  src_tag                            dst_tag                          meaning
===  ===================  =====  =================================  ===============================  ==========================================
REQ  LREQ_RD_SHARED       0      ``{TAG_OUT, e}``                   zero                             read for a shared copy
REQ  LREQ_RD_OWN          1      ``{TAG_OUT, e}``                   zero                             read for an exclusive copy, also a local Upgrade, always returns data
REQ  LREQ_WB              2      ``{TAG_OUT, e}``                   zero                             writeback request, data follows LRSP_WB_PULL
SNP  LSNP_SHARED          0      issuing context at the home        zero                             SnpShared to a remote socket
SNP  LSNP_INV             1      issuing context at the home        zero                             SnpInv to a remote socket, a back-invalidation when src_tag is TAG_EVICT
RSP  LRSP_COMP_ACK        0      ``{TAG_OUT, e}``                   zero                             grant installed, matched by line address in the CompAck table
RSP  LRSP_SNP_I           1      ``{TAG_SNP, s}`` of the responder  snoop's src_tag                  snoop done, socket now invalid, no data
RSP  LRSP_SNP_S           2      ``{TAG_SNP, s}``                   snoop's src_tag                  snoop done, socket keeps a shared copy, no data
RSP  LRSP_SNP_POISON      3      ``{TAG_SNP, s}`` or zero           snoop's src_tag                  snoop failed (drained or isolated responder)
RSP  LRSP_WB_PULL         4      ``{TAG_IN, i}``                    request's src_tag                home asks for the writeback data
RSP  LRSP_WB_CANCEL       5      ``{TAG_OUT, e}``                   ``{TAG_IN, i}``                  a crossing snoop took the writeback data
RSP  LRSP_WB_COMP         6      ``{TAG_IN, i}``                    request's src_tag                writeback written or found stale, the requester frees its buffer
RSP  LRSP_ERR_COMP        7      zero                               request's src_tag                line not homed at the receiver, or the home drained or failed the request
===  ===================  =====  =================================  ===============================  ==========================================

The issuing context of a snoop is the inbound entry ``{TAG_IN, i}`` for the
fan-out of a self-snoop, the foreign snoop entry ``{TAG_SNP, x}`` (0 to 15) or
the eviction entry ``{TAG_EVICT, v}``.

Data flits
~~~~~~~~~~

The payload of a data flit is one half line, bytes 0 to 31 in beat 0. The kind
field holds ``data_tag_t``:

==============  =============  =====  ======================================================
trailer bits    flit bits      field  meaning
==============  =============  =====  ======================================================
31:30           287:286        meta   ``grant_e`` toward TAG_OUT, ``data_meta_e`` otherwise
29              285            beat   half of the line
28:21           284:277        tag    destination context at the receiver
==============  =============  =====  ======================================================

=====================  =====  ============================================================
data_meta_e            value  meaning
=====================  =====  ============================================================
DMETA_WB_DATA          0      writeback data, toward ``{TAG_IN, i}``
DMETA_SNP_I            1      snoop data, the responding socket is now invalid
DMETA_SNP_S            2      snoop data, the responding socket keeps a shared copy
DMETA_POISON           3      poisoned data, the responding socket is now invalid
=====================  =====  ============================================================

Read data toward ``{TAG_OUT, e}`` carries the grant, with GRANT_ERR for poisoned
data. The two flits of a line are first sent back to back, beat 0 first. A
replay keeps their order but may separate them in time, so a receiver relies on
order only. The receiver writes each data flit straight into the buffer that
the tag names, which was reserved when the request was issued. A data flit to
a foreign snoop or eviction entry that breaks this order (beat 1 before beat 0,
or a beat twice) finds the entry in a wrong state and is dropped as
ERR_NO_ENTRY.

Link flits and idle flits
~~~~~~~~~~~~~~~~~~~~~~~~~

Link flits and idle flits are unsequenced. They carry an ack, no credits, and
are never replayed.

================  =====  =======================================================
link_ctl_e        value  payload
================  =====  =======================================================
LCTL_REPLAY_REQ   0      bits 6:0, first sequence number to resend
LCTL_PM_REQ       1      bits 1:0, target ``pm_state_e``
LCTL_PM_ACK       2      bits 1:0, target state, the sender is committed to entry
LCTL_PM_NAK       3      bits 1:0, target state, the sender declines entry or confirms a withdrawal
LCTL_PM_WAKE      4      bits 1:0, PM_ACTIVE, the initiator withdraws its request
================  =====  =======================================================

Sequence numbers, acknowledgements and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Control and data flits carry a 7-bit sequence number, starting at 0 after reset
and counting modulo 128. Every sequenced flit enters the 64-flit replay buffer
(``REPLAY_DEPTH``) and stays there until the peer acknowledges it, so at most 64
sequenced flits are unacknowledged. The transmitter sends no sequenced flit while
the buffer is full.

The receiver keeps the expected sequence number, 0 after reset. A flit with a
good CRC is handled as follows:

* A sequenced flit whose ``seq`` equals the expected number is accepted. The
  expected number advances, the flit's credit return is counted, and its headers
  or data are delivered.
* A sequenced flit with any other ``seq`` is dropped.
* An idle or link flit is always processed, also while a replay is awaited, so
  that the two ends can recover from errors in both directions at once.
* The ``ack`` of every flit with a good CRC is used. An ack equal to the
  sequence number of a flit in the replay buffer frees that flit and every older
  one, and any other ack changes nothing.

A flit with a bad CRC is dropped whole. On the first dropped flit (bad CRC or
unexpected ``seq``) the receiver sends one LCTL_REPLAY_REQ with the expected
number, within 24 flit slots of the drop, and sends no other replay request
until the expected flit arrives or the
replay time-out of 128 cycles (2 x ``REPLAY_DEPTH``) expires. It then sends the
request again and restarts the time-out. Every ack it sends is the last number
accepted in order, 127 before the first.

On LCTL_REPLAY_REQ(n) the transmitter resends every unacknowledged flit from
``n`` on, in order (go-back-N), with the same ``seq``, payload and trailer
fields, except a fresh ``ack`` and a recomputed CRC. A request for the next
number to be sent, or for a number outside the unacknowledged window, needs no
resend and is ignored. A requested replay starts within 24 flit slots of the
request. A new request during a replay restarts the replay from its own
number, and a replay under way may go on over flits that an ack frees
meanwhile.

A single flit that is lost whole, with no sequenced flit behind it, leaves the
receiver nothing to detect. The transmitter therefore keeps an ack time-out of 112 cycles
(``ACK_TIMEOUT``, twice the round trip of 2 x ``PHY_LATENCY_MAX`` + 8 cycles).
It counts the cycles in which the link is enabled, no replay is being sent and
the oldest unacknowledged flit keeps its number, and it starts again from zero
when the replay buffer is empty, when an ack frees the oldest flit and when a
replay starts. When the count reaches 112, the transmitter resends from the
oldest unacknowledged flit exactly as if it had received a replay request for
it. The receiver drops the copies that it has already accepted, as it drops any
sequenced flit with an unexpected number, and does not request a replay for
them.

A replay request names the number one above the ack that the same flit
carries, so every replay, requested or timed out, starts at the oldest
unacknowledged flit. The
transmitter counts the replays that start at that flit, and the count returns
to zero when an ack frees it. Flits that are resent only because an older flit
was lost are not counted. When a replay would make the count exceed
``REPLAY_LIMIT`` (default 8), the transmitter raises a fatal link error instead
of sending it.

The receiver has two limits of its own, because a peer that has gone fatal
sends nothing, and a receiver with nothing unacknowledged would otherwise ask
forever or, if every flit is lost whole, wait forever. Both raise a fatal link
error:

* While it awaits a replay, the receiver counts the replay requests it sends
  and restarts the count at every flit with a good CRC. When the replay
  time-out expires after ``REPLAY_LIMIT`` + 1 requests, it raises the error
  instead of asking again.
* The receive time-out. When no flit with a good CRC has arrived for
  (``REPLAY_LIMIT`` + 2) x 128 cycles (1,280 at the default), the receiver
  raises the error. The count runs while the link is up, not fatal and not
  isolated. It stays at zero from the entry into standby or sleep, or from an
  exit begun before the entry's acknowledgement, to the end of the exit. The
  entry is the cycle in which ``phy_pm_ack`` reports it. An exit begins before
  the acknowledgement when a committed end sees ``phy_wake`` first, and the
  count stays at zero from that cycle. The exit ends in the cycle in which
  ``phy_pm_ack`` reports PM_ACTIVE.

The error is ERR_REPLAY_LIMIT, because ``phy_link_up`` has not fallen and
both limits scale with ``REPLAY_LIMIT``. A live peer sends a flit in every
slot, so either limit needs at least (``REPLAY_LIMIT`` + 1) x 128 cycles
without a single good flit, far more than bit errors at the testbenches' rate
of 2000 ppm of flits or a lost flit can cause. No request is sent in standby
or sleep, and none is awaited there.

Credit returns in a replayed flit are the original ones. The receiver counts a
credit only when it accepts the flit in order, so no credit is lost or counted
twice.

The replay buffer covers the link round trip for a PHY latency of up to 24
cycles each way (``PHY_LATENCY_MAX``).

Link credits
~~~~~~~~~~~~

Each VC has a credit counter in the transmitter. The counter starts at zero and
the receiver grants the initial credits as credit returns once the link is up:

===  =====================  ============================================  ==============================================
VC   initial credits        stands for                                    returned when
===  =====================  ============================================  ==============================================
REQ  64 duo, 21 quad        inbound entries (``link_req_credits``)        an inbound entry frees, and never before the filter's reset sweep ends
SNP  32 duo, 10 quad        remote snoop entries (``link_snp_credits``)   a remote snoop entry frees
RSP  64                     RSP receive queue slots                       the message reaches its unit
DAT  64                     data flits                                    the flit is written into its tracker buffer
===  =====================  ============================================  ==============================================

A header needs one credit of its VC and a data flit one DAT credit. The REQ and
SNP receive queues are as deep as their credits. RSP consumers and the tracker
buffer write ports never block, because link data has priority at the buffer
write port and every buffer was reserved by the request. So responses always
sink, and snoops never wait behind requests.

In quad, each unit takes one RSP and one DAT message a cycle from the three
links, served in rotating order. A message that must wait stays in a hold queue
of its link, one per class and as deep as the class's credits, and its credit
returns when it reaches the unit.

Credit returns ride only in sequenced flits, as one ``{credit_vc,
credit_count}`` per flit of up to 7 credits of one VC. When credits are owed and
nothing else is ready, the transmitter sends a credit flit, a control flit with
no valid header. Which VC a flit returns credits for is the transmitter's
choice. A message that the receiver drops because it matches no entry still
returns its credit.

Transmit order and packing
~~~~~~~~~~~~~~~~~~~~~~~~~~

One flit leaves per flit slot, chosen in this order:

#. a replay in progress;
#. a link flit (replay request or power handshake);
#. a data flit, with the two flits of a line back to back;
#. a control flit;
#. a credit flit;
#. an idle flit.

A ready control flit that has waited while one whole line was sent goes ahead of
the next line, so control flits are not starved by a stream of data. Each VC
keeps its messages in order. Across VCs the order is free, and a control flit
takes headers from the RSP, SNP and REQ queues, in that order of preference,
into its three slots.

A back-invalidation (LSNP_INV with src_tag space TAG_EVICT) does not by itself
start a control flit. It waits until the flit would carry three valid headers,
or until it has waited ``BI_PACK_TIMEOUT`` cycles (default 16). Any control flit
that leaves earlier takes waiting back-invalidations into its free slots. With
the filter full, every remote read costs one back-invalidation, and three of
them share a flit, so the data direction of a saturating read stream needs 2.33
slots per line.

Transactions
------------

This section follows one line, A, homed at socket H and read or written by a
caching agent C in socket R. Fabric messages from the bridge carry ``src`` =
31.

Remote read
~~~~~~~~~~~

#. C sends RdShared, RdOwn or Upgrade for A to R's bridge. The fabric port
   decodes A through the address map. An address that is unmapped or homed in R
   gets FRSP_ERR_COMP (``tag`` = C's ``txn``), is logged as ERR_UNMAPPED and
   causes no link traffic.
#. The allocation arbiter picks the request. If an outbound entry already holds
   A, the request takes an entry in the parked state and joins that line's wake
   list. Otherwise entry ``e`` becomes active, reserves its data buffer and sends
   LREQ_RD_SHARED, or LREQ_RD_OWN for RdOwn and Upgrade, with src_tag
   ``{TAG_OUT, e}``.
#. H's inbound tracker allocates entry ``i``. If A is active in the inbound
   tracker or the CompAck table, or has an export snoop or eviction in progress,
   ``i`` parks behind it. A line not homed at H gets LRSP_ERR_COMP, logged at H
   as ERR_NOT_HOME and at R as ERR_REMOTE_ERROR, and R completes C with
   FRSP_ERR_COMP. Otherwise ``i`` sends a proxy RdShared or RdOwn with
   ``self_snoop`` = 1, ``txn`` = ``{TAG_IN, i}`` and ``src`` = 31.
#. The home agent snoops its caching agents and, by a self-snoop, the bridge. The
   export snoop engine looks A up in the filter and snoops the remote holders as
   the socket-level table below says, with responses to ``{TAG_IN, i}``. Snoop
   data lands in inbound buffer ``i``. The engine answers the home agent with
   FRSP_SNP_I, FRSP_SNP_S, or FDAT_SNP_DATA from buffer ``i``, and the lookup
   pins A's way or reserves a way for A.
#. The home agent's Data reaches ``i``. Entry ``i`` takes a free CompAck table
   entry ``k`` before it sends anything (if the table is full it waits, keeping
   its REQ credit), then sends two data flits to R with tag ``{TAG_OUT, e}`` and
   meta = grant. The transaction and its pin move to ``k``, and once both flits
   are handed to the link ``i`` frees itself and returns its REQ credit. Taking
   ``k`` first means that R's CompAck always finds its entry.
#. Entry ``e`` delivers Data (2 beats, ``home_tag`` = ``{TAG_OUT, e}``) to C.
   C's CompAck makes ``e`` send LRSP_COMP_ACK (addr A) and retire, and the head
   of its wake list becomes the owner.
#. At H, entry ``k`` writes the filter entry (presence = holders left plus R,
   owner = R for a GRANT_E or GRANT_M, ``nru`` = 1), which releases the pin,
   sends CompAck (``tag`` = the home agent's ``home_tag``) and retires, waking
   the next request for A.

A read that the home agent completes with FRSP_ERR_COMP is forwarded to R as
LRSP_ERR_COMP. The inbound entry then frees without a CompAck table entry,
releases its pin and sends no CompAck. A read completed with GRANT_ERR data is
forwarded as GRANT_ERR data and goes through the CompAck table like any grant.
At R's CompAck the entry leaves the filter without a new holder (a reserved way
is written invalid) and sends CompAck to the home agent.

Remote writeback
~~~~~~~~~~~~~~~~

The writeback is two-phase on the fabric and on the link.

#. C sends WbReq for A to R's bridge. It takes an outbound entry ``e`` like any
   request, parking if A is active. Entry ``e`` sends WbGo (``tag`` = C's
   ``txn``) and C answers with WbData or WbCancel. On a cancel ``e``
   retires with no link traffic.
#. With the data in its buffer, ``e`` sends LREQ_WB (src_tag ``{TAG_OUT, e}``).
#. H allocates inbound entry ``i`` (parking as for a read) and checks the filter
   (FOP_CHECK, which pins a hit way). If A is under eviction, or the export
   search finds an export snoop or eviction of A, ``i`` parks behind it and
   checks again when it is released.
#. If R is not the recorded owner, the writeback is stale. ``i`` releases any
   pin without a write, sends LRSP_WB_COMP, frees and returns its REQ credit,
   and ``e`` frees on the completion.
#. If R is the owner, ``i`` sends WbReq (``txn`` = ``{TAG_IN, i}``,
   ``self_snoop`` = 0). On WbGo it sends LRSP_WB_PULL to ``{TAG_OUT, e}``, and R
   answers with two data flits to ``{TAG_IN, i}`` (meta DMETA_WB_DATA) or with
   LRSP_WB_CANCEL if a crossing snoop took the data.
#. ``i`` sends WbData (2 beats) or WbCancel to the home agent. After data it
   writes the filter entry with R's presence cleared (invalid when no holder is
   left). After a cancel it releases the pin without a write. It then sends
   LRSP_WB_COMP, frees and returns its REQ credit, and ``e`` frees on the
   completion.

Remote snoop
~~~~~~~~~~~~

An LSNP from H takes a remote snoop entry ``s`` at R (one SNP credit). Entry
``s`` searches the outbound tracker for A, broadcasts one fabric snoop to every
caching agent (``req_node`` = ``home_node`` = 31, ``home_tag`` = ``{TAG_SNP,
s}``) and collects the combined response. Unless its first search took
writeback data or the combined response carries data or poison, it then
searches the outbound tracker again, and keeps searching while a writeback of
A there still waits for its data, because a writeback that was still queued at
the first search can have taken the line's data meanwhile. It answers only
after the combined response and any second search, with LRSP_SNP_I or
LRSP_SNP_S, or with two data flits (meta DMETA_SNP_I or DMETA_SNP_S) to the
snoop's src_tag.
Writeback data taken by either search leaves the outbound buffer as these data
flits, with the state that the broadcast left in the socket. The entry then
frees and returns its SNP credit. The crossing rules with writebacks at R are
in the section on ordering.

Foreign snoop
~~~~~~~~~~~~~

A home-agent snoop of a local line for a local requester takes a foreign snoop
entry (one SNP credit) and checks the filter (FOP_CHECK):

* miss: FRSP_SNP_I at once;
* SnpShared with sharers only: FRSP_SNP_S at once, no link traffic;
* SnpShared with a remote owner: LSNP_SHARED to the owner;
* SnpInv with any holder: LSNP_INV to every holder.

The entry writes the new holders into the filter (invalid when none are left)
and, once the filter has accepted the write, answers the home agent, with dirty
data as FDAT_SNP_DATA, and frees. Answering first would let the requester's next
CompAck write reach the filter before the late snoop write clears it. During the
filter's reset sweep every home-agent snoop is answered FRSP_SNP_I at once.

Eviction
~~~~~~~~

When a lookup reserves a way whose line V is valid, V's address and presence go
to an eviction entry ``v``. The entry sends LSNP_INV (src_tag ``{TAG_EVICT,
v}``) to every holder of V. If a holder returns dirty data, ``v`` writes it back
with WbReq (``txn`` = ``{TAG_EVICT, v}``), WbGo and WbData, and otherwise it
finishes when all responses are in. The eviction makes no filter access.

A self-snoop looks the filter up (FOP_LOOKUP) only while the free eviction
entries outnumber the lookups in flight, so that every victim finds an entry.
Otherwise it checks the filter (FOP_CHECK). A hit, or an eviction of its own
line, needs no new entry and is handled as after a lookup, and a miss is tried
again later. An eviction can wait for WbGo of a line that a proxy read holds at
the home agent, and that read's self-snoop must not wait for an eviction entry.
An entry that owes a WbCancel for line A counts as free only for a lookup of A.
A victim of another line in that entry would keep its dirty data until the home
agent takes the cancel, and the cancel can wait behind the proxy read of A whose
lookup then finds no free entry.

Sharer filter
~~~~~~~~~~~~~

The filter has 2048 sets of 16 ways, set = line address bits 10:0 and tag = bits
41:11. ``filter_entry_t`` (39 bits):

=======  ============  =========================================================
bits     field         meaning
=======  ============  =========================================================
38:8     tag           line address bits 41:11
7        valid         entry holds a line
6:4      presence      bit ``j`` = remote socket ``(socket_id + 1 + j) mod SOCKETS`` holds the line
3        owner_valid   one remote socket holds the line in E or M
2:1      owner         index ``j`` of the owning socket
0        nru           set by every write
=======  ============  =========================================================

The filter does one array access per cycle, a lookup that reads all 16 ways of
a set or a write to one set. Its two clients (export snoop engine and inbound
tracker) are served round-robin, and a lookup answers 3 cycles after it is
accepted.

Every context that holds a line in flight at the home bridge pins the line's
way in a pin table of 120 slots (inbound entries 0 to 63, CompAck table 64 to
103, foreign snoops 104 to 119) until its filter write. A pin slot stores the set,
the way and the line's tag. A reserved way is pinned for the new line at once,
while the RAM still holds the old tag until the write. A lookup therefore
ignores a RAM tag match in a way reserved for another line and reports the line
as under eviction.

A lookup that misses reserves a victim among the unpinned ways: the lowest
invalid or retained way first, else the lowest unpinned valid way with ``nru`` =
0, else the lowest unpinned way. When no unpinned valid way had ``nru`` = 0, the
filter clears the ``nru`` bits of the set's unpinned ways in a later idle cycle,
unless a write to that set came first. A lookup that finds all 16 ways pinned
does not reserve. The waiting self-snoop looks up again after a pin of that set
is released, and waiting lookups go before new ones in the order in which they
failed.

At the socket level a remote socket holds a line as a sharer or as the owner
(E or M). A socket recorded as owner holds the line in exactly one cache,
because a second local request for the line reaches the home and snoops it. The
filter changes as follows (Q is a remote socket other than R, and H's own agents
are not recorded):

=================================  =====================  ==================================  ===================  =====================
event at H                         filter before          remote snoops                       answer to the home   filter after
=================================  =====================  ==================================  ===================  =====================
RdShared from R                    invalid                none                                SNP_I                R, owner R if E
RdShared from R                    sharers P              none                                SNP_S                P plus R
RdShared from R                    owner Q or R           LSNP_SHARED to the owner            SNP_S or data        owner and R as sharers
RdOwn from R                       invalid                none                                SNP_I                R, owner R
RdOwn from R                       any holder             LSNP_INV to every holder, R too     SNP_I or data        R, owner R
local SnpShared                    invalid or sharers     none                                SNP_I or SNP_S       unchanged
local SnpShared                    owner Q                LSNP_SHARED to Q                    SNP_S or data        Q as sharer
local SnpInv                       any holder             LSNP_INV to every holder            SNP_I or data        invalid
writeback from R                   owner R                none                                (WbReq)              invalid
writeback from R                   anything else          none                                none                 unchanged (stale)
eviction of V                      V valid                LSNP_INV to every holder            (WbReq if dirty)     way given to the new line
=================================  =====================  ==================================  ===================  =====================

The home agent grants E to a RdShared only on an SNP_I answer, so the "owner R if
E" write follows the grant in the Data. A DMETA_POISON answer to LSNP_SHARED
leaves the responder recorded as a sharer, and after LSNP_INV it is recorded
invalid. An owner socket that was snooped shared
keeps the line in O in one cache, and that cache's later writeback is stale at
the home bridge because the socket is no longer the recorded owner.

Ordering and crossing rules
---------------------------

Requests for different lines are independent. We keep no order between them,
not even between two requests of one requester, and the testbench must not
expect one. For one line the rules are these:

* At most one transaction per line is active in each tracker. The inbound CAM
  covers the CompAck table as well as the inbound entries.
* A request that finds its line active takes an entry in the parked state and
  joins the tail of the active entry's wake list. When the owner retires, the
  head of the list becomes the owner and issues, and the rest of the list
  follows it. Nothing is retried over a link.
* The CAM has an allocation search port and a snoop search port. The
  allocation stage also sees the allocations, retirements and hand-overs of the
  cycles that its CAM result does not yet reflect (the DR-1 bypass). A request
  whose owner retired with an empty list becomes the owner, and one whose owner
  handed over joins the new owner's tail. Every parked entry's owner is active.
* Outbound allocation takes one request per cycle, chosen by rotating priority
  with compensation: the priority pointer advances by one after every
  ``ROTATE_QUANTUM`` allocations, and by one more in every cycle in which the
  requester at the highest priority has no request. The grant goes to the
  first requester with a head request, counting from the pointer, and the
  lowest free entry is allocated.

The cases where two operations meet on one line or one resource, and their
outcomes, follow. The Murphi models described in the document Protocol models
check the message-level rules and the allocation pipeline with its bypass, and
their findings are recorded there. DR and SR numbers are the rows of the design
review.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - outcome
   * - two local requests for A in R
     - The later one parks and issues when the earlier one's outbound entry
       retires (on CompAck from its requester, or on LRSP_WB_COMP for a
       writeback). Order is allocation order.
   * - a request for A reaches allocation in the cycle its owner retires, or
       the cycle after (DR-1)
     - With an empty wake list the request becomes the owner. If the owner
       handed over, the request joins the new owner's tail. It is never parked
       behind a retired or reallocated entry.
   * - a remote snoop of A at R while R's read of A is outstanding
     - The snoop is serviced at once against the local caches. H cannot have a
       grant in flight for R's read, because it snoops A only after the CompAck
       of the previous grant, and back-invalidations never pick a line in
       flight.
   * - a remote snoop of A at R crossing a local Upgrade of A
     - Serviced at once. The upgrading agent answers from S, so it invalidates
       on SnpInv, and it later installs the data that LREQ_RD_OWN always
       returns.
   * - a remote snoop of A at R, the outbound writeback of A waits for the
       agent's data (SRCH_BUSY)
     - The snoop broadcast finds the agent's writeback not yet sent, so the
       agent answers with data and later sends WbCancel. Data that reaches the
       entry after the first search is taken by the second search, unless the
       home has completed the writeback by then. In that case the writeback
       frees and drops its data, and the snoop answers LRSP_SNP_I or LRSP_SNP_S
       from its combined response alone, which is safe for the reason in the
       next row.
   * - a remote snoop of A at R, the outbound writeback holds the data
       (SRCH_DATA)
     - The snoop takes the data and marks the writeback stale. The data flits
       leave after the snoop's combined response, with state I, or S when
       another cache of R kept a copy. The writeback answers LRSP_WB_PULL with
       LRSP_WB_CANCEL. After LRSP_WB_COMP it frees only once the data flits
       have left, so A stays active in R's outbound tracker until then. The home
       completes a writeback as stale only when it already holds the line's
       value.
   * - a remote snoop of A at R, the writeback data already pulled (SRCH_SENT)
     - Not expected, because the home agent locks A between WbGo and the data.
       The snoop is answered from the local caches.
   * - a remote writeback or request of A reaches H while an export snoop or an
       eviction of A is in progress (DR-8)
     - It parks behind that context, found by the export search at allocation
       or as ``rsp_evicting`` at the filter check, and checks the filter again
       when woken. A writeback is therefore judged only after R has answered
       the snoop from its writeback buffer.
   * - a home-agent snoop of A at H (self or foreign) while A is under eviction
     - It waits for the eviction's remote responses only, takes any dirty data
       from the eviction buffer and answers with it. The eviction's writeback
       becomes stale and sends WbCancel on WbGo. A self-snoop that holds no way
       for A answers first and then looks A up again, because the eviction
       entry that lends it the data frees only after the answer. An eviction
       whose WbReq already went to the home agent frees once its data is sent
       and keeps only the WbCancel it owes. Only a lookup of A starts a new
       eviction in that entry, and it sends no WbReq before the cancel, because
       both carry the same ``txn``. An eviction that waits for the proxy read's
       CompAck therefore holds no entry. Waiting for the whole eviction would
       deadlock, because the eviction's WbReq waits for the home agent's lock
       on A. An eviction whose data a snoop already took is not waited for
       again.
   * - a foreign snoop of A at H while an inbound writeback of A is checked but
       not yet pulled
     - The snoop goes to R and takes the data there, so the writeback is
       cancelled at LRSP_WB_PULL. The inbound entry then sends WbCancel and
       releases its pin without a write.
   * - a foreign snoop of A while an inbound read or CompAck table entry holds A
     - Cannot occur, because the home agent holds A locked until the bridge's
       CompAck.
   * - R's next request for A reaches H before H retires the CompAck table
       entry of R's previous request
     - The CAM covers the CompAck table, so the request parks behind it. The
       REQ and RSP VCs are not ordered with each other.
   * - the self-snoop of a new line picks the way of V while V's grant is in
       flight (DR-2)
     - Cannot occur. V's way is pinned from its lookup to its filter write,
       and victims come from unpinned ways only.
   * - a lookup of V after V's way was reserved for another line, while the RAM
       still holds V's tag (SR-1)
     - The lookup ignores the stale tag (``rsp_evicting``). With an eviction of
       V active it waits for that eviction, otherwise V is a miss and gets a
       new way.
   * - an eviction of V before the first filter check of R's writeback of V
       (SR-2)
     - The check reports V under eviction, or the export search finds the
       eviction, so the writeback parks. The back-invalidation takes the data
       at R from the writeback buffer, and the writeback is then stale.
   * - a new remote read of V while V's back-invalidation is in flight
     - If the eviction is active when the read is allocated, the read parks
       behind it. Otherwise the self-snoop finds V under eviction and waits for
       its responses, as above. At R the back-invalidation is serviced at once.
   * - two lookups in one set with all 16 ways pinned
     - Neither reserves. Waiting lookups retry in the order in which they failed,
       ahead of new lookups, each time a pin of the set is released.
   * - quad, requests for A from two remote sockets in the same cycle
     - The link switch takes REQ headers from the three links in rotating order,
       one per cycle, the link served last going to the lowest priority. The
       second request parks behind the first.
   * - a local request at H and a remote request for A
     - Ordered by the home agent in arrival order, because the proxy request
       is an ordinary request to it.
   * - two requests competing for a free tracker entry
     - The allocation arbiter decides, the lowest free entry is used, and a
       parked request holds its entry.
   * - one VC out of credits
     - The other VCs proceed. The transmitter picks among the VCs that have
       credits.
   * - a data flit and a control flit ready for the same slot
     - The data flit goes first, unless the control flit has already waited for
       one whole line.

Completion bound
----------------

Every request completes within a bound that follows from the entry counts,
the wake lists, the link round trip and the fairness of the agents around the
bridge. A request is offered at the fabric port in the cycle its
``fab_req_in_valid`` is high. It completes when its requester receives the
last Data beat or an error completion, or WbGo for a writeback.

The bound holds under these assumptions:

* the PHY latency ``L`` is at most 24 cycles each way, and no flit needs more
  than ``R`` resends (``R`` = 0 without bit errors, else ``REPLAY_LIMIT``);
* a home agent sends data or WbGo within ``A`` cycles of taking a request up,
  its local snoops included and its snoop of the bridge excluded, takes a
  request up as soon as the earlier requests for its line are done, and
  serves the requests for one line in arrival order;
* fair backpressure: whenever the bridge holds no egress credit of a class,
  the fabric returns one within ``B`` cycles, and the combined answer to a
  bridge snoop, a CompAck after Data and writeback data after WbGo reach the
  bridge's fabric port within ``B`` cycles, not counting cycles in which the
  fabric holds no ingress credit to send them;
* a link leaves standby or sleep within ``P`` cycles of a request for it.

Five terms describe the traffic:

=========  =================================================================
term       meaning
=========  =================================================================
``N_R``    requesters of one socket that use one line (at most 16)
``N_H``    local requesters of the home socket that use one line (at most 16)
``M_H``    local reads that the home agents of a socket run at once, at most the local lines in use
``X_H``    lines of one home in use by other sockets
``E``      1 if more than 16 lines of one home in use by other sockets share a filter set, else 0
=========  =================================================================

With ``E`` = 0 no lookup finds its set fully pinned and no eviction starts,
so the pin and eviction terms drop out.

Pool waits are counted in rounds. When ``u`` contexts in all compete for
``n`` entries, each has had its turn within ``ceil(u / n)`` entry lifetimes,
its own included. The
terms, in cycles, with ``F`` = 1 for duo and 2 for quad (cycles per flit
slot), ``c_REQ``, ``c_SNP`` and ``c_RSP`` the link credits and ``IN`` the
inbound entries of the bridge over all its links (64 duo, 3 x 21 = 63 quad):

.. list-table::
   :header-rows: 1
   :widths: 12 58 15 15

   * - term
     - formula and meaning
     - duo
     - quad
   * - ``Wq``
     - 64 + ceil((c_REQ + c_SNP + c_RSP) / 3), flits queued ahead of a message
       on one link
     - 118
     - 96
   * - ``h``
     - L + 8 + F Wq + R (128 + 64 F + 2L + 16), one link message, each resend
       costing a replay time-out, the replay buffer and a round trip
     - 138
     - 212
   * - ``s``
     - 3B + 9, a remote snoop entry at the peer
     - 57
     - 57
   * - ``Tsnp``
     - ceil((min(X_H, IN) + min(M_H, 16) + 32E) / c_SNP) (2h + s), plus P in
       quad, a remote snoop with its SNP credit wait
     - 1,332
     - 6,196
   * - ``Tloc``
     - A + ceil(M_H / 16) (Tsnp + 10) + 2B, one local transaction at the home
       agent, the foreign snoop entry wait included
     - 5,440
     - 24,896
   * - ``Tack``
     - 2h + 3B + 10, lifetime of a CompAck table entry, also the longest wait
       for one
     - 334
     - 482
   * - ``Trel``
     - max(A + 2 Tack, B + N_H Tloc + A + 2h + 2B + 10), the longest a pin is
       held after its lookup (a read, or a writeback waiting for WbGo)
     - 87,414
     - 398,858
   * - ``Wpin``
     - E ceil(IN / 16) Trel, a lookup that found its set fully pinned
     - 349,656
     - 1,595,432
   * - ``Tev``
     - E (BI_PACK_TIMEOUT + Tsnp + 3B + N_H Tloc + A + 2), an eviction with a
       dirty writeback
     - 88,478
     - 404,638
   * - ``Tself``
     - 6 + Wpin + ceil(IN / 32) Tev + E (BI_PACK_TIMEOUT + Tsnp) + Tsnp + B, a
       self-snoop, the waits for an eviction entry and for an eviction's
       responses included
     - 529,314
     - 2,417,138
   * - ``Tin``
     - max(Tack, Tsnp + 10, Tev) + B + N_H Tloc + A + Tself + Tack + 2F + 2B,
       an inbound entry from its allocation to the move into the CompAck
       table, parked behind the line's previous context
     - 705,256
     - 3,220,686
   * - ``Tout``
     - (max(ceil(min(X_H, 64) / c_REQ), 1) - 1) (Tin + 2h) + 2h + (S - 1) Tin
       + 2B, an active outbound transaction, its REQ credit wait and the
       other sockets' requests for the line at the home included
     - 705,564
     - 19,325,844
   * - ``Talloc``
     - ceil(32 / floor(64 / N_R)) Tout, allocation with the outbound tracker
       full, 32 allocations of the rotating arbiter at one per ``floor(64 /
       N_R)`` retirements in every ``Tout``
     - 5,644,512
     - 154,606,752
   * - ``Treq``
     - P + Talloc + N_R Tout, the bound
     - 16,933,960
     - 463,820,680

The values in the table are those of full load (``N_R`` = ``N_H`` = 16,
``M_H`` = ``X_H`` = 64, ``E`` = 1) with ``L`` = 12, ``R`` = 0, ``A`` = 40,
``B`` = 16, ``BI_PACK_TIMEOUT`` = 16 and ``P`` = 424 (the handshake resend
interval, entry and exit of the testbench PHY's sleep, and 8). ``Treq`` for
other loads:

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - load
     - duo, B = 16
     - quad, B = 16
     - duo, B = 32 (testbench)
     - quad, B = 32 (testbench)
   * - full load
     - 16,933,960
     - 463,820,680
     - 19,426,120
     - 507,357,832
   * - ``M_H`` = ``X_H`` = 16, ``E`` = 0, ``N_R`` = ``N_H`` = 16
     - 194,104
     - 3,192,472
     - 230,584
     - 3,487,000
   * - one requester per line, no local reads (``N_H`` = ``M_H`` = 0)
     - 4,616
     - 102,136
     - 5,288
     - 111,608

A 24-cycle PHY gives 18,128,584 cycles at full load in duo, and ``R`` = 8
gives 201,702,472. The pool waits nest inside the same-line waits, so the full
load value is far above any run we make. It is a worst case for the
assumptions above, derived by hand from the rules of this document and not
checked by a proof or a model.

A few cases fall outside these assumptions and have their own rule:

* A request that is open at its bridge when the link to the line's home
  becomes fatal there completes, with the error of the section on the fatal
  link error, within ``Tdrain`` cycles of the error, given below.
* When a link fails at one end while ``phy_link_up`` stays high at the other,
  the other end sees the error by its own replay limit or by one of the
  receiver's limits, within ``Tdetect`` = 9 (112 + 64 F + 2L + 16) cycles for
  ``REPLAY_LIMIT`` = 8, and its requests then drain within ``Tdrain``. The
  receive time-out alone meets this, within (``REPLAY_LIMIT`` + 2) x 128 + L +
  16 cycles of the error. If the link is in standby or sleep at the error, both
  bounds run from the end of the next exit. The PHY ends that exit within 4,096
  cycles or lowers ``phy_link_up`` (PHY parallel interface).
* A request open at a reset of its bridge is ended by the reset. Its
  requester's socket completes it as described in the section on isolation.
* A request that was open while an agent held its answers, or the fabric its
  credits, beyond ``B`` has no bound.

``Tdrain`` follows from the drain in the outbound tracker. An entry that waits
for data from the lost socket gets poisoned Data from the rotating data pick,
and any other entry of that socket gets its ErrComp from the rotating response
pick. A parked request becomes the owner only when the one ahead of it has
retired through the retire port, whose pick rotates as well, so every step of
a wake list can wait a whole round of the response pick. ``D`` is the number
of requests for the line ahead of the request in the outbound tracker, the
owner included, counted at the error or, for a request still queued at the
fabric port, when it takes its entry (at most 63). The fabric port serves the
tracker in rotation with the other sources of a class, so ``G_R`` response
sources and ``G_D`` data sources that send during the drain (at most 4 and 3)
share the credits. With one credit a send follows the one before it within
B + 3 cycles, the port's credit count and output registers included, so the
tracker sends a response within ``t_R`` = G_R (B + 3) cycles and a data beat
within ``t_D`` = G_D (B + 3) cycles.

.. list-table::
   :header-rows: 1
   :widths: 12 58 15 15

   * - term
     - formula and meaning
     - G_R = G_D = 1
     - G_R = 4, G_D = 3
   * - ``Tfirst``
     - max((2 x 64 + 3) t_D + B + 8, 66 t_R), the owner of every line is done,
       after its poisoned Data (a round of the data pick over 64 entries, two
       beats each, and the output queue) and its requester's CompAck, or after
       its ErrComp
     - 4,625
     - 13,795
   * - ``Tport``
     - 32 (t_R + B + 74), a request queued at the port is allocated, 32
       allocations of the rotating arbiter (``ROTATE_QUANTUM`` = 1) with one
       retirement in every t_R + B + 74 cycles once the owners are done
     - 4,512
     - 7,872
   * - ``Tstep``
     - 64 t_R + 66, a parked request becomes the owner, gets its ErrComp after
       a round of the response pick over 64 entries and retires after a round
       of the retire port
     - 2,306
     - 9,026
   * - ``Tdrain``
     - Tfirst + Tport + 66 t_R + D Tstep, the bound
     - 11,447 + 2,306 D
     - 30,907 + 9,026 D

The values are those of ``B`` = 32, and ``D`` = 63 gives 599,545 cycles with
every source busy. In quad the entries of the other links retire at their own
pace, so a request still queued at the port waits up to ``Talloc`` instead of
``Tport``. Like ``Treq``, ``Tdrain`` is derived by hand and not checked by a
proof or a model.

The testbenches check every request against ``Treq`` with ``L``, ``R`` and
``B`` of the run (``B`` = 32 for their agents and fabric) and with ``N_R``,
``N_H``, ``M_H``, ``X_H`` and ``E`` taken from the lines that the agents have
used so far. A request open at a lost link is checked against ``Tdrain`` with
``G_R`` = 4 and ``G_D`` = 3, counting in ``D`` every other request of its line
that was open at the error or offered after it. Every test also checks at its
end that every request has completed and every credit has returned.

Power
-----

Link power states
~~~~~~~~~~~~~~~~~

Each link is in active, standby or sleep (``pm_state_e`` PM_ACTIVE 0,
PM_STANDBY 1, PM_SLEEP 2). The power manager of each link counts idle cycles, in
which the link neither sends nor accepts a sequenced flit, and restarts the
count at every such flit. Entry is considered when the count reaches
``STANDBY_IDLE`` (default 64) or ``SLEEP_IDLE`` (default 1024) and all of these
hold:

* ``CTRL.pm_enable`` is set;
* no tracker, snoop or eviction entry holds a credit of the link or waits on
  it;
* all credits of the link are back in both directions;
* the replay buffer is empty and no replay is being sent.

An entry waits on a link until it has nothing left to exchange over it, which
can outlast its credits. For the link to socket ``s`` these are:

* an outbound tracker entry with its home on ``s``, from allocation to
  retirement, also while it only expects the requester's CompAck;
* a snoop or eviction entry that owes an answer from ``s``, because the holder
  can return the SNP credit before its answer arrives;
* an inbound tracker entry that holds a request or snoop from ``s``, and a
  CompAck table entry that expects a CompAck from ``s``.

A threshold of zero disables its state. If ``SLEEP_IDLE`` is not above
``STANDBY_IDLE`` the link goes to sleep directly. A link in standby that
reaches ``SLEEP_IDLE`` returns to active and runs the sleep handshake, because
handshake flits need an active link.

The two ends agree on entry with link flits. These are unsequenced, resent every
128 cycles until answered and never replayed:

#. The initiator stops sending sequenced flits and sends LCTL_PM_REQ(target).
#. The responder, if its own entry conditions hold, sends LCTL_PM_ACK(target),
   sets ``phy_pm_req`` to the target and is committed. Otherwise it sends
   LCTL_PM_NAK and the initiator returns to normal operation.
#. The initiator, on LCTL_PM_ACK, sets ``phy_pm_req`` to the target. This is
   its acknowledgement, and it is then committed.
#. The PHY enters the state only when both ends request it. This two-sided
   entry is the commit point. It raises ``phy_pm_ack`` at both ends, and both
   transmitters stop.

From its commit to ``phy_pm_ack`` the transmitter sends idle and link flits in
every flit slot, except in the three cycles after it changes ``phy_pm_req``,
in which it may send nothing.

Before it is committed, a side may abort. A responder aborts by answering
LCTL_PM_NAK. The initiator withdraws with LCTL_PM_WAKE and returns to normal
operation at once, resending LCTL_PM_WAKE until it sees LCTL_PM_NAK or a
sequenced flit from the responder, and it ignores a late LCTL_PM_ACK. A
committed responder that receives LCTL_PM_WAKE or a sequenced flit returns
``phy_pm_req`` to PM_ACTIVE and confirms the withdrawal with LCTL_PM_NAK
carrying PM_ACTIVE. This is safe, because the PHY does not enter while one end
still requests PM_ACTIVE. A committed side
never aborts on its own. New work that reaches it waits for the entry and then
starts an exit. A
handshake flit with a bad CRC is dropped and the sender resends it, and the
receiver's replay request that the drop causes finds nothing to resend. When
both ends send LCTL_PM_REQ, the request of the lower socket number wins and the
other end answers it as responder.

A few rules settle races in the handshake:

* A withdrawal ends on an LCTL_PM_NAK that carries PM_ACTIVE, or on a sequenced
  flit from the responder. An initiator that withdraws before its LCTL_PM_REQ
  has left may still send LCTL_PM_WAKE, and an end with no entry in progress
  answers it with LCTL_PM_NAK(PM_ACTIVE).
* A request is declined only by an LCTL_PM_NAK that carries its own target.
* A committed responder backs out when it receives a request or an
  acknowledgement for another state.
* A committed initiator that receives LCTL_PM_REQ backs out and answers
  LCTL_PM_NAK, because the peer has left its committed state (on a late
  LCTL_PM_NAK that confirmed an earlier withdrawal, for example) and the PHY
  cannot enter.
* Only local work restarts the idle count. A wake from the peer does not, so a
  link in standby can still reach ``SLEEP_IDLE`` and move on to sleep.
* The link ignores ``phy_pm_ack`` in the cycle after it changes ``phy_pm_req``.
* An answer to the peer and the end's own request or withdrawal wait apart, and
  the answer is sent first, so a handshake flit that falls due is never lost
  to another.

Because both replay buffers are empty at the commit point, a replay that a
receiver still awaits then can only follow a dropped idle or link flit, and it
is cleared on entry. A flit that fails its check after the entry, up to the end
of the exit, was sent before the entry and requests no replay. A committed end
that sees ``phy_wake`` before its own ``phy_pm_ack`` has reported the entry
starts the exit at once and counts that cycle as its entry, because
``phy_wake`` comes only once the PHY has entered.

A new request or snoop that needs the link, or ``phy_wake``, starts an exit. The
bridge sets ``phy_pm_req`` to PM_ACTIVE, the PHY raises ``phy_wake`` at the far
end, whose bridge does the same, and the PHY reports the active state on
``phy_pm_ack``. The exit starts at the fabric port's address decode, and the
bridge adds at most 8 cycles to the PHY's exit time, from the request at the
fabric port to its first flit at the PHY.

The testbench PHY model uses these times:

=======  ==========  =========
state    entry       exit
=======  ==========  =========
standby  8 cycles    32 cycles
sleep    32 cycles   256 cycles
=======  ==========  =========

Tracker clock gating
~~~~~~~~~~~~~~~~~~~~

The 64 entries of each tracker form 8 groups of 8. The state flops of a group
run on a clock gated by the group's enable, through ``sfx_clock_gate``, which
maps to the library's integrated clock-gate cell. A group's clock runs only in
the cycles in which one of its entries is allocated, changes state or frees,
and while its bit of ``CTRL.group_force_on`` is set. Allocation takes the
lowest free entry, so a
light load keeps the upper groups gated.

Filter retention
~~~~~~~~~~~~~~~~

The filter fills the lowest invalid way of a set and counts the valid entries
of every way. A way whose count is zero is flagged on ``filter_way_retain`` and
may be held in retention. A flagged way is not read, and its entries count as
invalid. Before the first write to a flagged way the flag drops
``FILTER_WAKE_DELAY`` cycles (default 8) ahead of the write, which waits if
needed. During the reset sweep no way is flagged.

Reset
-----

The bridge has one clock domain and one synchronous active-low reset,
``rst_n``, held low for at least one cycle. ``rst_platform`` tells the two kinds
apart:

* A platform reset (``rst_platform`` = 1) resets every socket together and
  clears isolation. The sockets leave it within 128 cycles of each other, the
  same cycle in the testbenches, because a link whose ``phy_link_up`` stays
  high through the reset starts its receive time-out as each end leaves it.
* A bridge-only reset (``rst_platform`` = 0) resets the bridge while the rest of
  its socket keeps running. The bridge comes up isolated and stays so until a
  platform reset.

Ports in reset and after it
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``rst_n`` is low no port accepts a transfer. The bridge ignores its
fabric, PHY and APB inputs, and the platform must not pulse credits to it.

========================  ======================  ================================================================
port                      while ``rst_n`` is low  first cycle after reset
========================  ======================  ================================================================
``fab_*_in_credit``       0                       initial credits may start (2 per requester, 16 SNP, 16 RSP, 16 DAT), one pulse per cycle per port bit
``fab_*_out_valid``       0                       0, the bridge has no egress credits yet
``fab_*_out_credit``      ignored                 counted, the fabric pulses its initial credits from this cycle on
``phy_tx_valid``          0                       0 until ``phy_link_up`` is seen high, then a flit in every slot (never when isolated)
``phy_rx_valid``          ignored                 a beat is received if ``phy_link_up`` is high and the bridge is not isolated
``phy_link_up``           ignored                 may be high, the link comes up in the first cycle it is seen high
``phy_pm_req``            PM_ACTIVE               PM_ACTIVE
``apb_pready``            0                       0, an access phase in this cycle completes in the next, after its wait state
``apb_pslverr``           0                       as decoded
``irq``                   0                       0, an isolated bridge logs ERR_ISOLATED in this cycle and raises ``irq`` in the next
``filter_way_retain``     0                       0 until the reset sweep ends
========================  ======================  ================================================================

Data outputs are don't-care while their valid is low. Counters, tracker state,
credit counters, sequence numbers (0) and acks (127) restart, and registers take
their reset values. A fabric request that arrives after reset with an initial
credit is accepted normally.

The filter RAMs are not reset. After either reset the filter writes every row of
every way invalid, one row per cycle for 2048 cycles, and then sets
``STATUS.filter_ready``. Until then:

* it accepts no lookup;
* the bridge returns no link REQ credits to its peers, so no remote request can
  arrive;
* every home-agent snoop is answered FRSP_SNP_I at once, which is exact after a
  platform reset because nothing has been exported.

Link-up
~~~~~~~

After reset a link waits for ``phy_link_up``. From the first cycle it sees the
link up the transmitter sends idle flits and credit flits with the initial SNP,
RSP and DAT credits, and the REQ credits once the sweep has ended. Sequence
numbers start at 0 and acks at 127. In quad the beat framing starts at the first
valid beat. A fall of ``phy_link_up`` after the link was up, outside reset, is a
fatal link error.

Isolation after a bridge-only reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a bridge-only reset the bridge cannot know what its socket exported, so it
comes up isolated (``STATUS.isolated`` = 1) and logs ERR_ISOLATED with an
interrupt. While isolated:

* the links are held down, with ``phy_tx_valid`` low, and received flits are
  ignored;
* every home-agent snoop is answered FRSP_SNP_POISON;
* home-agent data or responses that match no entry are sunk, and Data is
  acknowledged with CompAck to its sender (``tag`` = its ``home_tag``);
* every local request to a remote line, and every unmapped or local one, gets
  FRSP_ERR_COMP;
* the registers work normally.

The rest of the socket sees the bridge's reset as well. The platform signals it
to the socket's agents, which end every open transaction with the bridge before
the bridge leaves reset: home agents release the lines locked by bridge proxy
requests and treat snoops outstanding to the bridge as poisoned responses,
caching agents complete their requests outstanding at the bridge with an error,
and every agent resets its credit counts toward the bridge and pulses its
initial credits again after the reset. The testbench models do this.

The bridge's side of the PHY is reset with the bridge, so the link goes down at
both ends. The peer sees ``phy_link_up`` fall and treats it as a fatal link
error, draining every entry that waits on that link. It stays drained until its
own next reset.

Fatal link error and drain
~~~~~~~~~~~~~~~~~~~~~~~~~~

A replay that would exceed ``REPLAY_LIMIT``, one of the receiver's limits
(Sequence numbers, acknowledgements and replay), or a fall of ``phy_link_up``
outside reset, sets
``STATUS.link_fatal`` for that link, logs the error and raises the interrupt.
The link stops sending, and everything that waits on it is drained:

* outbound reads already issued to the link (their request was offered to
  the link, taken or not) complete with Data GRANT_ERR and poison (2 beats),
  other outbound reads and writebacks with FRSP_ERR_COMP;
* inbound entries and CompAck table entries of that socket send CompAck to the
  home agent for any grant they hold, release their pins and free;
* export snoops and evictions waiting on that socket count it as answered, and
  the home agent gets FRSP_SNP_POISON;
* new requests for lines homed on that socket complete with FRSP_ERR_COMP.

Every request open at the error completes within ``Tdrain`` of the section on
the completion bound. A message of that link that the receiver took before the
error but that reaches its unit after the drain is dropped and logged as
ERR_NO_ENTRY. Only a reset clears the state.

A fatal link error ends coherence across that link, with the socket at its far
end (the lost socket). From the error on, the copies that the lost socket holds
of lines homed here, and the copies held here of lines homed on the lost socket,
are stale, and the bridge makes no promise about their values or states. The
home bridge treats the lost socket as holding nothing. An export snoop or an
eviction that starts after the error leaves the lost socket out, so a local
request completes normally and can be granted E or M while the lost socket still
holds the line in S. Software must treat ERR_LINK_DOWN and ERR_REPLAY_LIMIT as
fatal to those lines.

Everything else stays coherent:

* every request completes, with an error only where the list above gives one;
* a line that was never shared with the lost socket keeps its last written
  value;
* a line homed here that the lost socket held is coherent again from its next
  write by a local agent. Until that write, a local read can return the value in
  memory, which misses a store the lost socket made.

Errors
------

Every error sets its sticky bit in ``ERR_STATUS``, and the first one since the
log was last cleared is captured with its source and line address.

.. list-table::
   :header-rows: 1
   :widths: 18 6 30 34 12

   * - code
     - value
     - error
     - action
     - irq after reset
   * - ERR_UNMAPPED
     - 1
     - fabric request to a local or unmapped address
     - FRSP_ERR_COMP to the requester, no link traffic
     - no
   * - ERR_NOT_HOME
     - 2
     - link request for a line not homed here
     - LRSP_ERR_COMP to the requesting bridge
     - no
   * - ERR_CRC
     - 3
     - flit with a bad CRC
     - flit dropped, replay requested, counted in ``CRC_COUNT``
     - no
   * - ERR_REPLAY_LIMIT
     - 4
     - a flit would be resent more than ``REPLAY_LIMIT`` times, or a receiver's replay requests went unanswered past the limit, or its receive time-out passed
     - fatal link error, drain
     - yes
   * - ERR_LINK_DOWN
     - 5
     - ``phy_link_up`` fell outside reset
     - fatal link error, drain
     - yes
   * - ERR_NO_ENTRY
     - 6
     - message with no matching entry or in a wrong state, or a fabric request from a node above 15
     - message dropped, its credit still returned
     - yes
   * - ERR_ISOLATED
     - 7
     - bridge came out of a bridge-only reset
     - isolation
     - yes
   * - ERR_REMOTE_ERROR
     - 8
     - LRSP_ERR_COMP from the peer, or a read already issued to the link and
       drained at a fatal link error
     - FRSP_ERR_COMP, or GRANT_ERR data for a drained read, to the requester.
       GRANT_ERR data from the peer is passed on without this error
     - no

An APB access to an unmapped or unaligned address completes with
``apb_pslverr`` and changes nothing. The source field uses ``err_source_e``:
fabric port 0, outbound tracker 1, inbound tracker 2, export snoop engine 3,
filter 4, links 0 to 2 as 5 to 7, power manager 8.

Registers
---------

The configuration block is an APB slave with a 12-bit byte address and 32-bit
registers. Every access has one wait state: ``apb_pready`` is asserted in the
second cycle of the access phase. A write to a RW field takes effect at the end
of the first access cycle. Unlisted bits read as zero and ignore writes,
and a write to a RO register is ignored without an error. An access to an
unlisted offset, or with ``apb_paddr[1:0]`` not zero, completes with
``apb_pslverr``.

=====================  ======  ==========================  ====  =============  ===================================================================
register               offset  field                       type  reset          meaning
=====================  ======  ==========================  ====  =============  ===================================================================
ID                     0x000   31:0                        RO    0x53465842     block identification
VERSION                0x004   31:16 major, 15:0 minor     RO    0x00010000     register map version 1.0
BUILD                  0x008   3:0 sockets                 RO    2 or 4         build constants, 0x10404012 duo and 0x10404034 quad
BUILD                          7:4 links                   RO    1 or 3
BUILD                          15:8 outbound entries       RO    64
BUILD                          23:16 inbound entries       RO    64
BUILD                          31:24 filter ways           RO    16
SOCKET                 0x00C   1:0 socket                  RO    strap          ``socket_id``
STATUS                 0x010   0 filter_ready              RO    0              filter reset sweep finished
STATUS                         1 isolated                  RO    see text       set by a bridge-only reset, cleared only by a platform reset
STATUS                         6:4 link_up                 RO    port           ``phy_link_up`` per link
STATUS                         10:8 link_fatal             RO    0              fatal link error per link
STATUS                         21:16 link_pm               RO    0              ``pm_state_e`` of link ``l`` in bits 17+2l:16+2l 
CTRL                   0x014   0 pm_enable                 RW    1              allow standby and sleep, clearing it wakes every link in standby or sleep
CTRL                           15:8 group_force_on         RW    0              keep tracker group ``g`` clocked in both trackers
ROTATE_QUANTUM         0x020   15:0                        RW    1              allocations between pointer advances, 0 acts as 1
REPLAY_LIMIT           0x024   7:0                         RW    8              resends of one flit, and unanswered replay requests, before a fatal link error, and the receive time-out
BI_PACK_TIMEOUT        0x028   7:0                         RW    16             cycles a back-invalidation header may wait for packing
FILTER_WAKE_DELAY      0x02C   7:0                         RW    8              cycles from retention exit of a way to its first write
STANDBY_IDLE           0x030   15:0                        RW    64             idle cycles before standby, 0 disables
SLEEP_IDLE             0x034   15:0                        RW    1024           idle cycles before sleep, 0 disables
ERR_STATUS             0x040   8:1                         RW1C  0              sticky bit per ``err_code_e`` value
ERR_FIRST              0x044   31 valid                    RO    0              first error captured
ERR_FIRST                      11:8 source                 RO    0              ``err_source_e`` of the first error
ERR_FIRST                      3:0 code                    RO    0              ``err_code_e`` of the first error
ERR_ADDR_LO            0x048   31:0                        RO    0              line address bits 31:0 of the first error
ERR_ADDR_HI            0x04C   9:0                         RO    0              line address bits 41:32 of the first error
ERR_COUNT              0x050   31:0                        RO    0              errors logged except ERR_CRC, saturating
CRC_COUNT              0x054   31:0                        RO    0              CRC errors on all links, saturating
IRQ_ENABLE             0x060   8:1                         RW    0x0F0          interrupt enable per ``err_code_e`` value
IRQ_STATUS             0x064   8:1                         RO    0              ERR_STATUS AND IRQ_ENABLE, ``irq`` is their OR
ADDR_BASE r            0x100   27:0                        RW    0              first 1 MiB block (PA[47:20]) of range ``r``, at 0x100 + 16r
ADDR_LIMIT r           0x104   27:0                        RW    0              last 1 MiB block of range ``r``, inclusive, at 0x104 + 16r
ADDR_ATTR r            0x108   0 valid, 5:4 home           RW    0              range ``r`` valid and its home socket, at 0x108 + 16r
LINK_DATA_FIRST l      0x200   31:0                        RO    0              data flits sent for the first time on link ``l``, at 0x200 + 32l
LINK_SLOTS l           0x204   31:0                        RO    0              flit slots of link ``l`` while up and active
LINK_REPLAYED l        0x208   31:0                        RO    0              flits resent on link ``l``
LINK_SLEEP l           0x20C   31:0                        RO    0              cycles link ``l`` spent in sleep
LINK_STANDBY l         0x210   31:0                        RO    0              cycles link ``l`` spent in standby
GROUP_ON               0x280   31:0                        RO    0              enabled group-cycles, summed over the 16 groups of both trackers
CYCLES                 0x284   31:0                        RO    0              cycles since reset
=====================  ======  ==========================  ====  =============  ===================================================================

Notes on the fields:

* ``STATUS.isolated`` reads 1 after a bridge-only reset and 0 after a platform
  reset.
* The counters count from reset and wrap at 2^32. LINK_DATA_FIRST counts
  sequenced data flits that carry the next unused sequence number, and
  LINK_REPLAYED counts sequenced flits of any kind sent again. A slot counts in
  LINK_SLOTS when the link hands a flit to the PHY, which it does in every slot
  while the link is up, not fatal, not isolated and the PHY is in PM_ACTIVE.
  The exit cycles before ``phy_pm_ack`` do not count. A data flit whose slot
  starts in the cycle in which ``phy_link_up`` falls may be counted in
  LINK_DATA_FIRST.
  The duo build has only link 0, so its link 1 and link 2 blocks (0x220 to
  0x250) are unmapped.
* ERR_CRC sets its sticky bit and counts in ``CRC_COUNT`` only. It is neither
  captured as the first error nor counted in ``ERR_COUNT``.
* When a write to ``ERR_STATUS`` leaves it all zero, ``ERR_FIRST.valid`` clears
  and the next error is captured. Errors in one cycle all set their sticky bits
  and all count, whether they come from several sources or from one. The
  lowest source number is captured, and between two errors of one source in
  one cycle the choice is free. Errors without a line address capture an
  address of zero.
* ``irq`` follows ``IRQ_STATUS`` one cycle later.
* A bridge-only reset logs ERR_ISOLATED while ``rst_n`` is low, so in the first
  cycle after it ``ERR_STATUS`` holds bit 7, ``ERR_FIRST`` holds ERR_ISOLATED
  with source 8 and ``ERR_COUNT`` is 1. The reset values of the table are
  those after a platform reset.
* The address map compares PA[47:20] of a request. The lowest valid range with
  BASE <= PA[47:20] <= LIMIT gives the home socket. A request that matches no
  valid range, or whose home is the bridge's own socket, is an ERR_UNMAPPED
  request. A change of the map applies to requests decoded after the write, and
  software must not move a range that has requests in flight.

A C header for software, ``include/sfx_scb_regs.h``, describes the same map.

Measuring the targets
---------------------

The targets are those of the requirements. ``make test`` measures them with
testbench monitors on the top-level ports and the PHY model, independent of the
bridge's own counters, and the test reports the figure with the name of the
test. The link testbench also measures sleep residency and the wake overhead at
link level (``link/pm_residency_bursty``, ``link/pm_wake_fabric``).

.. list-table::
   :header-rows: 1
   :widths: 22 10 50 18

   * - target
     - figure
     - measure
     - test (``make test``)
   * - link slot efficiency, duo
     - at least 85 %
     - Data flits sent for the first time over all flit slots, in the data
       direction of one-way saturating 64-byte reads, over a 20,000-cycle
       window. Measured twice, before the filter fills and in the evicting
       steady state.
     - ``sys/eff_fresh``, ``sys/eff_evicting``, ``sys/eff_max_latency``
   * - execution skew
     - at most 0.02
     - (Tmax - Tmin) / Tmax of the completion times of 16 requesters with equal
       work, outbound pool saturated, at least 100 reads each
     - ``sys/skew_16``
   * - sleep residency at 10 % bursty load
     - at least 50 %
     - cycles in sleep over all cycles, with the PHY times of the section on
       power
     - ``sys/pm_residency``
   * - tracker clock enables at that load
     - at most 15 %
     - enabled group-cycles over all group-cycles
     - ``sys/pm_residency``
   * - wake overhead
     - at most 8 cycles
     - request at the fabric port to its first flit at the PHY, minus the PHY's
       exit time
     - ``sys/pm_wake``

Link slot efficiency follows the memory-bandwidth-efficiency measure of the
thesis The Microcode Level Timeslicing Processor Architecture (section 1.2),
applied to link slots. In the test, the 16 caching agents of socket R keep their
request queues full of RdShared requests for distinct lines homed at H, and H's
own agents are idle. A monitor decodes every flit that H's bridge hands to the
PHY. A useful slot is a data flit whose sequence number has not been sent
before, and all slots are all flit slots while the link is up. The first window
starts after the first 64 data flits. The evicting window starts once every read
causes a back-invalidation, which the monitor sees as LSNP_INV headers with a
TAG_EVICT src_tag. The test may confine its lines to a subset of at least 64
filter sets so that it reaches that state sooner. ``sys/eff_max_latency``
repeats the fresh measurement with a 24-cycle PHY.

Execution skew is the measure of section 7.3.4 of the same thesis. The 16
requesters of R start together, each issues 100 RdShared requests for distinct
remote lines, and their queues stay full, so the 64 outbound entries are all in
use. The fabric's one REQ port delivers the waiting requests oldest first, so
the queues fill in requester order at the start. ``T_r`` is the cycle of the
last completion of requester ``r``, counted
from the start, and the skew is ``(max T_r - min T_r) / max T_r`` with the
register defaults.

The 10 % bursty load is a burst of 512 RdShared requests from R to lines homed
at H (32 per requester, issued as fast as the credits allow) every 10,240
cycles, so the reads use
10 % of the data slots. Sleep residency and clock enables are measured over ten
periods after the first, with the register defaults. Sleep cycles are those in
which the PHY model reports sleep at R's end. Group enables are sampled at the
enable inputs of the 16 tracker clock gates of each bridge, and the larger of
the two bridges' figures is reported. The wake overhead is
taken for every request offered at the fabric port while its link is in
standby or sleep, and its largest value is reported.

