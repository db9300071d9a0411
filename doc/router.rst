Router
======

The router (``ynk_router``) moves flits between its four mesh ports (N, E, S,
W), the tile NI port (L) and, at routers that host a memory or I/O
controller, the target NI port (M). Each input port has one virtual channel
(VC) per message class, so a router has five VCs per port. A flit takes three
cycles per hop at zero load: link traversal (LT), allocation (SA) and switch
traversal (ST). The only payload field that the router reads is the
injection stamp of an M_REQ head.

Parameters
----------

=============== ========= ============================================================
Parameter       Product   Meaning
=============== ========= ============================================================
``FLIT_WIDTH``  256       payload width of a flit
``VC_DEPTH``    5         flits per input VC, and credits per downstream VC
``RETRY_DEPTH`` 8         retry buffer entries per mesh output
``HAS_M``       0 or 1    adds the M port and makes the crossbar 6x6
=============== ========= ============================================================

The proofs use ``VC_DEPTH`` = 2. With fewer than five credits a single VC can
no longer stream at one flit per cycle, because the credit loop is five
cycles long.

Ports
-----

Bus port *j* of a flattened 4-port bus sits at ``[j*W +: W]`` in port-code
order N, E, S, W.

===================== ===== ==================== =====================================================
Port                  Dir   Width                Description
===================== ===== ==================== =====================================================
coord_x, coord_y      in    3 each               router coordinates, tied at the mesh
cfg_route             in    YNK_RX_W             own active routing bundle, unmasked
cfg_link              in    YNK_LC_W             link settings, age limit and starvation bound
cfg_drain_exclude     in    1                    idle forced true, L sinks
cfg_drain_prio        in    5                    classes that win every arbiter
rt_export             out   YNK_RX_W             bundle for the neighbours and own NIs
nbr_export            in    4 x YNK_RX_W         the neighbours' exported bundles
link_present          in    4                    a neighbour exists on that side
m_link_flit           out   4 x LF_W             outgoing link flits
s_link_sb             in    4 x YNK_SB_W         sideband words for the outgoing links
s_link_flit           in    4 x LF_W             incoming link flits
m_link_sb             out   4 x YNK_SB_W         sideband words for the incoming links
s_l_valid, s_l_flit   in    1, RF_W              flit from the tile NI output register
s_l_req               in    YNK_NQ_W             request bundle of that flit, from the same register
m_l_credit            out   5                    one pulse per freed L input slot, per VC
m_l_valid, m_l_flit   out   1, RF_W              flit to the tile NI, from the output register
s_l_credit            in    5                    one pulse per freed NI eject slot, per VC
l_ni_reset            in    1                    the tile NI is in reset or fused
l_ni_rx_empty         out   1                    no flit from the tile NI is held in the L input
net_tick              out   YNK_STAMP_W          network time in ticks, for the tile NI stamp
``*_mp_*``            ..    ..                   the same set for the M port
idle                  out   5                    no flit of the class in the router or unacknowledged
evt_valid             out   1                    one event record per cycle
evt_code, evt_data    out   4, 24                event code (YNK_EVT_*) and data (YNK_ED_*)
evt_lost              out   1                    one pulse per event that could not be kept
link_failed           out   4                    the link on that side is out
===================== ===== ==================== =====================================================

When ``HAS_M`` is 0 the M inputs are ignored, ``m_mp_valid`` and
``m_mp_credit`` are low and ``mp_ni_rx_empty`` is high.

Pipeline
--------

================ ================================================================================
Stage            Work and registers
================ ================================================================================
LT               The flit crosses the wire. The link receiver checks its sequence number and
                 shows it as ``lt_valid``. Each mesh input picks one VC for the next cycle,
                 either a VC head or the arriving flit, from the registered credit, ownership
                 and retry-buffer state. The flit, the pick, the arriving flit's request
                 bundle and broadcast set, and the request descriptions of every VC head are
                 registered.
SA               The link receiver checks the CRC-16 of the registered flit. In parallel each
                 input forms its request from registers, route compute runs on the picked
                 head, and the allocator arbitrates every output. A bad CRC or a dropped head cancels the
                 grant, the FIFO write and every credit and ownership update. The arriving
                 flit is written into its VC at the end of SA, and the grants are registered.
ST               The granted flit is read from the VC buffer, passes the crossbar and is
                 written into the retry buffer (mesh) or the output register (L and M).
================ ================================================================================

The L and M inputs have no LT stage, because the NI output register feeds SA
directly. Their VC pick is made a cycle early among the flits they already
hold and registered, as on the mesh inputs. When the picked VC is empty in SA,
the input takes the class of the flit arriving from the NI instead, from the
one-hot class of the NI request bundle (``s_l_req``, ``s_mp_req``, fields in
the interface chapter). From the NI output register to a router output
register takes two cycles (SA and ST). Both NI ports are built by one
generate loop (``g_ni``, position 0 for L and 1 for M), which also holds
their output registers.

An arriving flit whose VC is empty can be granted in its own SA cycle. It is
still written into the VC buffer at the end of SA, and ST reads it from
there.

Input unit
----------

``ynk_input_unit`` holds five VC buffers of ``VC_DEPTH`` flits in flops and,
per VC, a mode, the owned output port and the lookahead port of the packet in
progress. It is built from two submodules.

==================== ===============================================================
Module               Contents
==================== ===============================================================
``ynk_input_unit``   VC state (occupancy, pointers, mode, owned and lookahead
                     port, open and closing flags, broadcast set), the snoop
                     VC's branches to do, tail count and read pointer, the VC
                     pick, the pop, the credit return and the drop events
``ynk_input_buffer`` flit storage, the head of every VC, the flit behind the
                     picked head and the ST select registers
``ynk_input_route``  the masked own bundle, every route compute of the input,
                     the registered stay and behind descriptions, the pick
                     eligibility and the request of every VC
==================== ===============================================================

``ynk_input_route`` holds one array of ``ynk_route_compute`` instances: one
per VC head, one for the flit behind the pick, one for the picked head, and
one for the arrival on a mesh input or one per output port on the L and M
inputs. The head of the snoop VC also gives the registered broadcast set.

``make equiv`` checks with eqy that the split changed nothing. The gold side
reads the last unsplit ``ynk_input_unit`` from the repository history and
every other file from the working tree. Each input unit is compared as one
module with its registers paired by name, and the modules that both sides
read from the same files are left out as black boxes. The check runs at
``FLIT_WIDTH`` = 8, ``VC_DEPTH`` = 2 and ``RETRY_DEPTH`` = 4, with and
without the M port, and ``make equiv-product`` runs it at the product size.
Neither target is part of CI, and neither has yet completed a run (see the
known issues).

================ =====================================================================
Mode             Meaning
================ =====================================================================
IDLE             the next flit must be a head
UNI              a unicast packet owns an output VC, its flits follow to that port
BCAST            a broadcast owns the snoop VC of every port in its set
DROP             the head was dropped, the rest of the packet is consumed
================ =====================================================================

A flit leaves its VC (and its credit goes back upstream) in the SA cycle in
which it is granted. The link receiver loads its sideband word at that edge,
and the L and M inputs return a registered ``m_*_credit`` pulse. Each input
frees at most one slot per cycle.

Route compute
-------------

Routing is lookahead. A head arrives with the port that this router must use
(``LA_PORT``). In SA, ``ynk_route_compute`` evaluates ``ynk_lbdr`` (or
``ynk_tree_route`` for C_REQ and C_RSP when the next router exports TMODE) at
the next router, using that router's exported bundle of the flit's class (MEM
bits for M_REQ, MRSP bits for M_RSP, DOM bits otherwise). The class selects
between MEM and MRSP with one 2:1 multiplexer ahead of the network select, so
the path from LA_PORT to ``ynk_lbdr`` grows by one mux level. The result replaces
``LA_PORT`` in every flit of the packet as it leaves. When both ports are
permitted, the X port wins.

A unicast head is dropped with its whole packet when one of the checks below
fails. Its flits are consumed at one per cycle and their credits are returned.
The first failing check gives the event.

================================================ ====================== ========
Check                                            Event                  Reason
================================================ ====================== ========
``LA_PORT`` is 6, 7, or M without an M port      YNK_EVT_NOPORT_DROP    1
``LA_PORT`` is the input mesh port (U-turn)      YNK_EVT_NOPORT_DROP    2
C bit of ``LA_PORT`` clear (failed links masked) YNK_EVT_CONN_DROP      3
domain class and next router's PART differs      YNK_EVT_PART_DROP      4
no permitted port at the next router             YNK_EVT_NOPORT_DROP    5
next router would send it back (U-turn there)    YNK_EVT_NOPORT_DROP    6
a body flit arrives without a head               YNK_EVT_NOPORT_DROP    7
tree mode, ``LA_PORT`` is L, coordinates differ  YNK_EVT_DEST_DROP      0
================================================ ====================== ========

The event data holds the class, the input port, the source and destination as
``{y, x}``, and in ``DETAIL`` the reason (bits 5:3) and the ``LA_PORT``
(bits 2:0). A tile can address its own tile, and such a flit leaves through L
again.

Allocation
----------

``ynk_vc_sw_alloc`` is separable and input first. Each input presents one
request, for one output (unicast) or for a set of outputs (broadcast). Each
output then picks one input, so an output grants at most one flit per cycle.
Because every class has exactly one VC per port, VC allocation reduces to a
check that the output VC is not owned by another packet.

Both the input pick and the output arbiters rank requests, and a higher rank
always wins. Among requests of the best rank, the first one after the last
winner wins (round robin).

================================ =======================================================
Rank field, highest first        Value
================================ =======================================================
drain                            the class is set in ``cfg_drain_prio``
starving domain                  a domain-network VC has waited for the starvation bound
memory                           the class is M_REQ or M_RSP
non-speculative                  the flit is not a head (output arbiters only)
grade (3 bits)                   age grade of an M_REQ request (output arbiters only),
                                 compared only between two M_REQ requests
aged                             the VC has waited for the age limit
================================ =======================================================

A VC waits while it holds a flit that has not been granted. Its wait counter
is cleared by a grant, so a starving domain request wins once and then falls
back below memory traffic. The age limit and the starvation bound come from
ARB_CFG through ``cfg_link``.

Age of memory requests
~~~~~~~~~~~~~~~~~~~~~~

Round robin at every hop is not fair to memory requests that merge on their
way to one controller. Each merge halves the share of the traffic that
arrives from farther away, so with XY routes the share of a tile falls
with its distance from the controller. On the 8x8 mesh tile 56 would get
1/124,416 of the M port of controller 4 at (7,1), and its requests would
wait past the tile NI's entry timeout while the controller serves others.
The router therefore ranks M_REQ heads by the time they have spent in the
network, so that an old request goes ahead of younger ones at every hop.

The tile NI writes the network time into the STAMP field (bits 63:56) of
every M_REQ header when it loads the request for injection. A tick is 128
cycles, and the stamp is the tick count modulo 256, so it wraps after
32,768 cycles, twice the tile NI's entry timeout. Every router counts
cycles from the end of ``rst_n`` and passes the tick to its tile NI on
``net_tick``. The NI has no counter of its own, and a reset of the NI alone
does not touch the count, so all stamps and all routers agree without a wire
across the mesh. A resend under a GRANT is stamped 128 ticks back, which gives
it the top grade, because the entry that the target NI reserved for it
lapses after GRANT_TIMEOUT.

Each input registers, in every cycle, the grade of the head of its M_REQ
VC (or of the M_REQ flit arriving into the empty VC). The age is the
current tick minus the stamp, modulo 256, and the grade rises by one for
each doubling of it:

===== ===================== ==========================
Grade Age in ticks          Age in cycles (about)
===== ===================== ==========================
0     0                     under 128
1     1                     128 to 255
2     2 to 3                256 to 511
3     4 to 7                512 to 1,023
4     8 to 15               1,024 to 2,047
5     16 to 31              2,048 to 4,095
6     32 to 63              4,096 to 8,191
7     64 to 255             8,192 and over
===== ===================== ==========================

A request therefore goes ahead of every request less than about half its
age, and requests of one grade take turns. The doubling grades need no
setting, and with three bits they order waits from a few hundred cycles up
to the entry timeout on every mesh size. The drain and non-speculative bits
stay above the grade. A head that outranked the body of the packet owning
its output VC would win its arbiter in every cycle without the grant
counting, and the body would never leave.

The grade is registered from the head of the cycle before, so it is one
cycle late after a pop or after an arrival into an empty VC. It only
orders heads and never decides a credit, an owner or a retry entry, so a
late grade costs at most one cycle of order. A body flit of M_REQ can carry
the grade of its head for one cycle, which matters only against another
M_REQ request. The allocator ANDs the grade with the M_REQ class, at the
same depth as the memory bit.

Responses beside old requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output arbiters compare grades only between two M_REQ requests. When an
M_REQ request meets an M_RSP request of the same rank above the grade, only
the aged bit decides, and requests with equal aged bits take turns. An old
request never holds back a response by its grade, and requests keep their
turns beside a stream of responses.

Take an M_RSP head that requests an output in every cycle, with no other
input sending M_RSP to that output, no drain priority and no starving
domain request there. Until its VC is aged, aged requests can go first, which
is at most L grants, where L is the age limit in ARB_CFG. From then on only
body flits outrank it, and it ties with the oldest M_REQ heads. The round
robin lets every other input send at most one packet ahead of it, so the
response head is granted after at most L + 3(N - 1) grants to other inputs,
where N is the number of ports and 3 flits is the longest packet. At the
reset age limit of 64 that is 79 grants at a router
with an M port and 76 at a router without one. M_RSP heads of several
inputs share an output in round robin, aged ones first, as any class does.
The router test ``mrsp_behind_old_requests`` checks the bound.

The table compares the top-level memory tests on the 4x4 mesh before and
after this rule, from one run each of ``MESH_X=4 MESH_Y=4 dv/tb/run.sh
mem_hot mem_busy mem_far grant_late`` with seed 1. It gives the bursts
checked and the longest wait from address to response that the tests
print. The results of ``mem_hot``, ``mem_far`` and ``grant_late`` did not
change, which fits their XY routes, on which the requests and responses of
one controller never share an output.

======================== ============ ============ ============ ============
Test                     Bursts       Bursts       Longest      Longest
                         before       after        before       after
======================== ============ ============ ============ ============
mem_hot                  11,039       11,039       2,732        2,732
mem_busy                 11,111       11,100       2,430        1,931
mem_far, reset quotas    8,048        8,048        2,103        2,103
mem_far, quota of 16     3,575        3,575        4,982        4,982
grant_late               1,074        1,074        2,518        2,518
======================== ============ ============ ============ ============

The stamp is in the payload and not in the router's control fields. A
control field of 8 bits would widen every link flit, VC buffer slot,
retry-buffer entry and output register, about 1,300 flops per router, and
would change the CRC-16 matrix. Reading it from the payload costs one
8-bit read of the M_REQ VC head, a subtraction and the grade encoder per
input. A build whose ``FLIT_WIDTH`` is below 64 has no stamp (the router
proofs run at 4), and every grade there is 0.

The table gives the bursts that each tile of the 4x4 mesh completed in
``mem_hot`` (controller 2 at (3,1)) and ``mem_far`` (controller 0 at
(0,1), both phases) on the RTL before the age grades and with them, from
one run of ``MESH_X=4 MESH_Y=4 dv/tb/run.sh mem_hot mem_far grant_late``
with seed 1 each. The counts were taken by a probe on the tile NIs' AXI ports that is
not part of the repository.

======== ========== ========== ========== ==========
Tile     mem_hot    mem_hot    mem_far    mem_far
         before     after      before     after
======== ========== ========== ========== ==========
0 (0,0)  330        788        1,192      781
1 (1,0)  328        666        704        764
2 (2,0)  693        744        482        736
3 (3,0)  1,467      852        423        771
4 (0,1)  636        871        2,433      786
5 (1,1)  660        720        1,153      801
6 (2,1)  1,443      843        683        772
7 (3,1)  3,437      894        644        1,002
8 (0,2)  257        644        993        706
9 (1,2)  266        543        589        694
10 (2,2) 528        615        437        672
11 (3,2) 1,106      693        397        723
12 (0,3) 127        559        620        695
13 (1,3) 138        485        447        637
14 (2,3) 262        538        319        525
15 (3,3) 522        588        315        592
======== ========== ========== ========== ==========
All      12,200     11,043     11,831     11,657
======== ========== ========== ========== ==========

The next table gives the mean and the longest wait of each tile in
``mem_hot``, in cycles from the address handshake to the last R beat or the
B response, from the same probe and runs.

======== ========== ========== ========== ==========
Tile     Mean wait  Mean wait  Longest    Longest
         before     after      before     after
======== ========== ========== ========== ==========
0 (0,0)  1,961      822        3,545      2,024
1 (1,0)  1,974      974        3,079      2,002
2 (2,0)  931        874        1,763      1,894
3 (3,0)  436        761        846        2,003
4 (0,1)  1,015      744        1,677      1,840
5 (1,1)  976        902        1,859      1,736
6 (2,1)  443        770        1,027      1,897
7 (3,1)  184        724        370        1,797
8 (0,2)  2,522      1,001      5,121      2,244
9 (1,2)  2,439      1,195      4,445      2,400
10 (2,2) 1,220      1,049      2,368      2,152
11 (3,2) 580        935        1,277      2,056
12 (0,3) 5,122      1,159      7,981      2,356
13 (1,3) 4,718      1,334      8,829      2,427
14 (2,3) 2,475      1,199      4,631      2,211
15 (3,3) 1,240      1,100      2,409      2,352
======== ========== ========== ========== ==========

================================ ================= =================
Longest wait, cycles (tile)      Before            After
================================ ================= =================
``mem_hot``                      8,829 (13)        2,427 (13)
``mem_far``, reset quotas        4,377 (15)        2,365 (13)
``mem_far``, quota of 16         4,798 (13)        4,682 (7)
``grant_late``                   2,962 (10)        2,112 (8)
================================ ================= =================

In ``mem_hot`` the tiles completed between 0.70 and 1.30 times the mean
with the grades, against 0.17 to 4.51 times without. The total fell by 9.5%
(11,043 bursts in 41,098 cycles against 12,200 in 40,795), and writes made
33% of the bursts against 29%. The cause of the lower total has not been
traced. With the quota of 16 the target NI refuses without a break, and its
GRANTs set the order, so the grades change little there. The 8x8 mesh has
not been run with the grades.

Request registers
~~~~~~~~~~~~~~~~~

The request that an input presents to the output arbiters is built from
registers only, so the grant is the only late signal in SA. Each input
registers, at the end of every cycle, two descriptions of the head that each
VC will show in the next cycle (head bit, broadcast bit, one-hot output port
and the drop decision of route compute):

* the stay description, for the VC's present head (or, when the VC is empty,
  for the flit being written into it), which holds if the VC is not popped;
* the behind description, for the flit behind the picked VC's head (the
  second FIFO entry, else the arriving flit), which holds if it is popped.

A per-VC flop marks the VC that was popped in the cycle before, and SA takes
the behind description for that VC and the stay description for the others.
The snoop VC also registers the broadcast set of its head. A VC that is empty
in SA takes its description from the arriving flit's bundle, which a mesh
input registers in LT from the link flit and an NI registers beside its
output flit. Mode, owned port and pending broadcast set come from the SA-time
VC registers, so a request after a tail, a drop or a broadcast acquisition
follows the new mode at once.

A request is never granted against a credit, an output VC or a retry entry
that it no longer holds, for these reasons:

* Credits, the free output VC and the retry-buffer room are not part of the
  registered request. SA masks the request with the output's credit counter,
  owner and retry room registers of that same cycle, and the output unit
  updates those registers with the grants it issues.
* Occupancy is read from the VC's count register of the SA cycle. The count
  is written at the end of SA from the state after every cancel (a write that
  failed its CRC-16 is never counted, a dropped head is popped), so a VC
  emptied by a drop or by a cancelled write requests nothing.
* A popped VC uses the description of the flit that is now its head, and a
  head dropped by route compute moves its VC to DROP mode, which requests
  nothing, so a body behind it is never granted.
* The drop decision of a unicast head comes from the same registers, and a
  head whose output link failed after the decision was registered is dropped
  as well. The cancel of a dropped head removes its grant at the end of SA.

Heads request speculatively, in the same cycle as the VC check. A speculative
grant counts only if the output VC is free, or, for a broadcast, if the
broadcast acquired its set in that cycle. A request needs a credit for its
downstream VC and, on a mesh output, a free retry-buffer entry that is not
already taken by the flit in ST.

Broadcasts
----------

A snoop (class C_SNP with ``BCAST`` set) is copied to the router's own tree
ports minus the input port, plus L when the tile is a member and not the
source. Tree ports whose C bit is clear, or whose neighbour is in another
partition, are left out of the set, and the head logs one CONN_DROP or
PART_DROP event. A snoop with an empty set is consumed without an event.

Each port of the set is a branch of the broadcast. A head takes the snoop VC
of a port for its branch only when that VC is free and has credits for a whole
packet (three flits, or ``VC_DEPTH`` if smaller). One broadcast takes ports
per router per cycle, and the input that acquired least recently goes first.
A head takes its ports in one of two ways.

* When the whole packet is in its VC (its tail has been written), the head
  takes every remaining port of its set that has room, even if others have
  none. The ports taken in one cycle form a group, and the group sends the
  packet with one copy per port as the ports grant. While ports of the set are
  still left, the group reads the packet from the VC without removing it, and
  the head then waits for the rest. The last group removes each flit once all
  its copies have gone, and only then do the credits go upstream.
* Otherwise the head takes the snoop VC of every port in its set in one
  cycle, or none of them. This holds for a snoop head that arrives into an
  empty VC, for a head whose body is still on its way, and for every snoop
  longer than ``VC_DEPTH``. The flit leaves its VC when its last copy has
  gone.

The snoop VC takes part in the VC pick of its input only when its head can
take a port. A head whose packet is all in its VC needs room on one of its
remaining ports, and any other stored head needs room on its whole set. A head
whose set has become empty is picked so that it can be consumed. Acks (C_RSP)
and every other VC of the input therefore never wait behind a snoop head that
cannot move.

Freedom from deadlock
~~~~~~~~~~~~~~~~~~~~~

Broadcasts stay free of deadlock for the reasons below.

* Every port is taken with a free snoop VC and credits for the whole packet
  (review finding 17), so a branch, or a set taken whole, never waits for
  another port once it holds its own. A group sends a packet that is already in its VC. A set taken whole
  sends flits that the upstream router sends in turn, and that router holds
  credits for the whole packet by the same rule. A snoop VC owned on an output
  is therefore freed by its tail after output arbitration alone.
* A head that waits holds no output VC and no credit. It waits for the snoop
  VC and the credits of the ports that it still needs. The credits of a port
  come back when the head in the snoop VC at the next router moves on, and that
  head waits only for ports of its own set there.
* The set of a snoop at a router is its tree ports minus the port it came in
  on, plus L. A chain of waits therefore follows the partition's spanning tree
  away from where it started and never turns back. On a tree such a chain ends
  after at most the tree's diameter, at a leaf or at an L output, and the NI
  always drains its L output.

None of this depends on the order in which heads acquire, because a head
that waits holds nothing.

A branch starts on its own only when the whole packet is in its VC. Without
that rule a started branch would wait for body flits that cannot enter the VC
until the head has left it, and the head leaves only when every branch has
sent it. Two broadcasts crossing at one router could then each hold a port
that the other needs.

A waiting head never reserves a port. A reservation would make the heads at
the router's other inputs wait for ports outside their own sets, including the
port they came in on. Two neighbouring routers could then each hold a
reservation that waits for credits held by the head that the other router
blocks.

Wait bound
~~~~~~~~~~

The allocator keeps the inputs in the order of their last acquisition. When
several heads ask in one cycle, the one whose input acquired least recently
wins, and its input then goes behind every other input. The order of two
inputs changes only when one of them wins, so a head that loses to another
input stays ahead of that input until it has won itself. A head that asks to
acquire therefore loses at most one acquisition to each other input of its
router, and it wins at its fifth ask at the latest at a router without the M
port and at its sixth with it. A cancelled acquisition (a bad CRC-16 or a
drop at the winning input) leaves the order as it was, and such a loss is not
counted.

A head asks in every cycle in which one of the ports it still needs has room
and its input picked the snoop VC in the cycle before. A port has room once
its present snoop packet has left (three flits at most, already credited) and
the credits for a whole packet have come back. When a winner takes the port
that the head waits for, the head waits for room again, but the winner is
then behind it. The bound is in asks and not in cycles, for two reasons:

* credits come back only as fast as the snoop VC of the next router moves on;
* the VC pick of the input serves the memory VCs first until a domain VC
  starves, and among equal ranks it is a round robin, so a cycle with room
  is not always a cycle in which the snoop VC is picked.

A single round robin pointer, shared by all outputs, gave no bound. An input
that acquired in most cycles moved the pointer to the same place before each
rare cycle in which a port had room, and the head that needed that port lost
every such cycle to the same other input. In ``snoop_fair`` on the 4x4 mesh
this held the N input of router (3, 0) for 4,324 cycles.

At ``VC_DEPTH`` = 2 a three-flit snoop cannot be held whole, so it is taken
with its whole set, and a head that waits for its whole set has no bound. At
the product size every snoop fits in its VC.

The set that a head acquires is the registered one. In SA it is masked with
the live C bits, so a link that fails in the cycle before is left out as
route compute would leave it out. A body takes its ports from the registered
pending set. A snoop head has no registered set in two cases, and then it
acquires one cycle later, from its VC:

* it arrives from the tile NI or the target NI into an empty snoop VC;
* it follows, in its VC, a flit that was popped in the cycle before.

Output unit and crossbar
------------------------

``ynk_output_unit`` keeps a credit counter and an owner for each of the five
downstream VCs. A counter starts at ``VC_DEPTH``, drops at each grant and
rises with the credits returned by the link transmitter or the NI. A head
that is not also a tail takes ownership of its VC, and the tail releases it.
``ynk_crossbar`` is a one-hot AND-OR mux per output.

Events
------

Each input and output unit, and each mesh link (failure and dead neighbour),
has one pending event slot. A round-robin arbiter passes one pending event per
cycle to ``evt_valid``. An event that finds its slot still full is counted,
and ``evt_lost`` pulses once per lost event in the following cycles, so the
node's EVENT_LOST count is exact.

================================ ==========================================
Event                            Raised by
================================ ==========================================
YNK_EVT_PART_DROP                route compute, broadcast set trimmed
YNK_EVT_CONN_DROP                route compute, or a head sunk on a failed link
YNK_EVT_NOPORT_DROP              route compute
YNK_EVT_SINK                     a head sunk at L or M
YNK_EVT_LINK_FAIL                ``link_failed`` rising on a port
YNK_EVT_NBR_DEAD                 the neighbour heartbeat stopped
================================ ==========================================

Sink events carry the class and the output port.

Resets and faults
-----------------

``rst_n`` resets every control register, and no register relies on an
initial value. Flit storage is not reset.

When ``l_ni_reset`` rises, the router behaves as follows:

* A packet from the NI that is still open in an L input VC is closed with a
  synthesized tail. The tail has ``ERR`` set, the header fields of its
  packet and a zero payload, and it follows the packet's last flit. The
  closing goes on after the reset ends until the tail has left, so a new
  packet never joins the truncated one.
* The credit counters toward the NI are held at ``VC_DEPTH``.
* The L output becomes a sink. Every flit granted to it is dropped without
  using a credit, and each head logs YNK_EVT_SINK. A packet already under way
  to L finishes into the sink, which releases its VC owner. An output VC
  that was owned when the sink began keeps sinking after the sink ends,
  until the tail of that packet has gone. A head granted while the sink is
  off, including in the first cycle after the reset, is delivered whole.
* ``l_ni_rx_empty`` is high once no flit and no pending tail from the NI is
  left in the L input. The NI must wait for it before it loads its credits.

The M port behaves in the same way with ``mp_ni_reset``.
``cfg_drain_exclude`` makes L a sink too, and the sink ends on the same
packet boundaries. It keeps counting credits and forces ``idle`` high. Note
that the NI is not reset here, so a packet whose head reached the NI before
the bit was set reaches it without its remaining flits.

A link is failed when its transmitter or its receiver says so, and then both
directions of the port are failed. The C bits of the port are masked in
``rt_export`` at once. The output becomes a sink, so packets that own or wait
for it drain at full rate and their credits return upstream. Heads that reach
route compute later are dropped by the C bit check. Packets left open in the
input VCs of that port are closed with synthesized error tails. The output
unit starts sinking grants in the cycle after the failure, to keep the
failure off the allocation path, but a flit already in ST is sunk from the
cycle of the failure. A head granted in the last cycle before the failure is
therefore dropped without an event, and its packet finishes into the sink.

Timing
------

In SA the output arbiters see requests built from registers through a few
AND-OR levels: the stay or behind description, the VC mode, the occupancy,
the credit, owner and retry-room masks and the pick select. The drop decision
of the picked head is registered in the same way, so the cancel of a dropped
head reaches the grant beside the CRC-16 check. Route compute still runs in
SA on the picked head, for the lookahead port written in ST and for the drop
event, and neither is on the grant path.

The ports that a snoop head asks to take are chosen from registers in the
same way: the set still to do, the registered credit and owner state of each
port and the count of tails in the snoop VC.

The drop decision of an NI flit that arrives into an empty VC is the one
drop that cannot be registered, because the NI flit reaches the router only
in SA. The L and M inputs therefore check that flit for every output port at
once, with one route compute per port whose lookahead port is a constant,
and the one-hot port of the NI bundle selects the result. A port code that
has no one-hot bit (6, 7, or M at a router without M) is dropped as a bad
port. The selected drop enters the cancel in its last AND-OR, so neither
the port decode nor the VC head select lies between the NI flop and the
grant.

Every input unit masks its own copy of the C bits with the failed links,
rather than taking the masked bundle from the router. The masked bundle
feeds the route compute of every input, about 190 gate inputs per bit, and
a single driver for that load took 0.9 ns before placement. The router and
each input unit place their own ``ynk_own_export`` instance for this.

After the grant, the freed VC is the picked one, which is known a cycle
early. The link receiver builds, from registers, the sideband word without a
credit and the change that a credit for the picked VC makes to it (count
field and CRC-8). The credit valid then reaches the sideband register
through one AND and one XOR level. The ST sink of a mesh output is the
output unit's sink bit ORed with ``link_failed``, one gate before the valid
of the link transmitter. The ST select of an input (VC, slot, control word
and lookahead port) is loaded in every cycle, not only on a grant, which
keeps the grant off about 40 flop enables. The crossbar reads it only in the
cycle after a grant. The age and starvation bits of the allocator compare
the registered wait count and its increment with their limits, and the grant
only picks one of the results.

Differences from the plan
-------------------------

* The L and M inputs register their pick a cycle early like the mesh inputs,
  but they fall back to the arriving flit's class in SA, because they have no
  LT stage.
* A snoop head from an NI into an empty snoop VC, or behind a flit popped in
  the cycle before, acquires one cycle later than the plan allows, because
  its broadcast set is not registered yet.
* A broadcast head whose packet is all in its VC takes the ports of its set
  that have room and leaves the rest for later, where the plan takes the
  whole set in one cycle. The plan's rule holds
  the other VCs of the input and lets a large set wait without bound, as the
  Broadcasts section explains.
* The broadcast acquisition of a router goes to the input that acquired
  least recently, where the plan uses a round robin over the inputs. With
  one round robin pointer for every output, a head that could ask only in
  rare cycles lost each of them, as the Broadcasts section explains.
* On an NI reset the output VC owners are released by the sink as the owning
  packets finish, not cleared at once. Clearing an owner while its packet
  still has flits on the way would let a second packet interleave with it.

Verification
------------

Bound checkers in ``dv/bind`` (``ynk_router_chk``, ``ynk_router_input_chk``
and ``ynk_router_output_chk``, bound by ``ynk_router_bind.sv``) check with
concurrent assertions that:

* no VC buffer overflows or underflows, and packets are written whole;
* credit counters stay within ``VC_DEPTH``, no flit is granted without a
  credit, and no flit on a mesh output is granted without a retry entry;
* each output grants at most one flit per cycle and one broadcast per cycle;
* a broadcast takes a port only with credits for a whole packet;
* a head is granted only onto a free VC, and body flits come from the owner;
* no head leaves through a mesh port whose C bit is clear;
* a granted head is in ST, with its head bit, in the next cycle;
* the L port credit handshakes stay within ``VC_DEPTH`` both ways, and no
  flit is handed to an NI that has been in reset for a cycle.

``dv/unit/alloc`` drives the allocator alone and compares every grant, every
acquisition and every wait bit with a model in the testbench, with directed
tests for fairness, age escalation, M_REQ grades, an M_RSP head beside
graded heads, speculative cancel, network
priority and its starvation bound, drain priority and all-or-none
acquisition. In ``broadcast_rare_asker`` inputs 0 and 4 ask to acquire only
in every seventh cycle, beside input 1 that asks in every cycle, and no input
may lose more acquisitions in a row than the router has other inputs (five in
the testbench's six-port allocator). Run against the earlier round robin
acquisition, the test fails with one input losing 20 in a row.

``dv/unit/router`` drives every port of an HAS_M router at (3, 3). Real link
transmitters and receivers stand in for the neighbours' ends of the links.
The testbench computes the expected port, lookahead port and copies with its
own LBDR model and checks each flit, the absence of interleaving, credits
and events.

Run the tests from the repository root:

.. code-block:: sh

   verilator --binary --timing --assert -j 2 --top-module tb_alloc \
       -f dv/unit/alloc/tb_alloc.f -Mdir build/alloc -o tb_alloc
   build/alloc/tb_alloc
   verilator --binary --timing --assert -j 2 --top-module tb_router \
       -f dv/unit/router/tb_router.f -Mdir build/router -o tb_router
   build/router/tb_router

Add ``-GVC_DEPTH=2 -GFW=64`` to the router build to run the proof size.

=================================== ==================================================================
Router test                         What it shows
=================================== ==================================================================
latency_l_to_output                 two cycles from the L input register to the E and L output registers
stream_one_vc_from_4, _3            one VC streams a flit per cycle on five credits, from L and from W
stream_3_flit_class_3_from_4, _3    three-flit M_REQ packets stream at a flit per cycle, from L and from W
stream_1_flit_class_2_from_4, _3    single-flit C_RSP packets stream at a flit per cycle, from L and from W
routing_lbdr_both_networks          LBDR ports and lookahead for every input and class, XY and YX
broadcast_tree, broadcast_trimmed   tree replication, L copy, trimmed edges logged
drops_logged                        partition, connectivity, no-port and U-turn drops with events
drops_north_conn_clear              C[N] clear in every bundle, heads for N from every input dropped
backpressure_all_ports              random traffic with consumers at 15 percent
ni_reset_partial_packet_l, _m       error tail, sink with events, empty flag, traffic right after
drain_exclude_sink                  idle forced, L sinks
opposing_broadcasts                 three-flit snoops crossing under backpressure
ack_behind_blocked_snoop            60 acks from L pass a snoop head from L whose N port has no
                                    packet credits, within four cycles per ack
snoop_branches_pass_held_port       a whole snoop packet from L sends its E, S and W copies within
                                    200 cycles while N has no packet credits, then its N copy
link_failure_mid_packet             traffic keeps flowing around a link that fails mid-packet
reset_mid_traffic                   rst_n under traffic, clean state, traffic right after
partition_drop_then_head            a three-flit packet dropped at the partition boundary, followed at once
                                    by heads for the same and other ports, from W and from L
crc_error_lone_flit                 a lone flit into an empty VC fails its CRC-16 and is replayed
broadcast_stalled_copies            crossing snoops while copies wait for ports drained at 8 percent
nack_episode_sustained_load         sustained load on E while every ninth cycle damages a flit on it
mreq_older_heads_first              M_REQ heads from N, L and W, 40, 4 and 0 ticks old, meet at E
                                    and leave oldest first
mreq_equal_grades_in_turn           the same with every head 40 ticks old, each round serves N, L
                                    and W once
mrsp_behind_old_requests            single-flit M_REQ heads 40 ticks old from N, S, W and L and M_RSP
                                    heads from M share E, and no response head waits for more than
                                    the age limit (16) plus one grant for each of the other four inputs
random_seed_1 to _6                 random traffic, seeds 3, 4 and 6 with bit errors on all links
=================================== ==================================================================

The suite has 47 tests, run at ``VC_DEPTH`` = 2 (``make test-router_small``)
and at the product size (``make test-router``). Every test passes at both
sizes. In ``ack_behind_blocked_snoop`` the 60 acks left in 68 cycles at the
product size and in 181 cycles at ``VC_DEPTH`` = 2. On the 4x4 mesh of
``make test-mesh``, ``snoop_flood`` delivered every copy of 256 snoops within
770 cycles.
The link failure test checks the end state (credits, idle, assertions) and
the traffic that follows, but it does not yet compare the truncated packets
flit by flit.
