Router
======

The router (``ynk_router``) moves flits between its four mesh ports (N, E, S,
W), the tile NI port (L) and, at routers that host a memory or I/O
controller, the target NI port (M). Each input port has one virtual channel
(VC) per message class, so a router has five VCs per port. A flit takes three
cycles per hop at zero load: link traversal (LT), allocation (SA) and switch
traversal (ST). The only payload field that the router reads is the
injection stamp (STAMP) of M_REQ, C_SNP and C_RSP heads.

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
grade (3 bits)                   age grade of an M_REQ or C_RSP request (output arbiters
                                 only), compared only between two requests of one class
aged                             the VC has waited for the age limit
================================ =======================================================

A VC waits while it holds a flit that has not been granted. Its wait counter
is cleared by a grant, so a starving domain request wins once and then falls
back below memory traffic. The age limit and the starvation bound come from
ARB_CFG through ``cfg_link``.

Age grades
~~~~~~~~~~

Round robin at every hop is not fair to traffic that merges on its way to
one port. Each merge halves the share of the traffic that arrives from
farther away. On the 8x8 mesh with XY routes, tile 56 would get 1/124,416 of
the M port of controller 4 at (7,1), and its requests would wait past the
tile NI's entry timeout while the controller serves others. Snoop acks meet
the same pattern (a parking lot) along a busy row. Under snoop saturation the
acks of the tiles at the ends of the spanning-tree trunk would arrive
thousands of cycles late. The router therefore grades M_REQ and C_RSP heads
by the time they have spent in the network, so that an old head goes ahead
of younger ones of its class at every hop.

The tile NI writes the network time into the STAMP field (payload bits 63:56)
of every M_REQ and coherence header when it loads the head for injection. A
tick is 128 cycles, and the stamp is the tick count modulo 256, so it wraps
after 32,768 cycles, twice the tile NI's entry timeout. Every router counts
cycles from the end of ``rst_n`` and passes the tick to its tile NI on
``net_tick``. The NI has no counter of its own, and a reset of the NI alone
does not touch the count, so all stamps and all routers agree without a wire
across the mesh. A resend under a GRANT is stamped 128 ticks back, which
gives it the top grade, because the entry that the target NI reserved for it
lapses after GRANT_TIMEOUT.

Each input registers, in every cycle, the grade of the head of its M_REQ VC
and of its C_RSP VC (or of the flit arriving into the empty VC). The age is
the current tick minus the stamp, modulo 256, and the grade rises by one for
each doubling of it.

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

A head therefore goes ahead of every head of its class that is less than
about half its age, and heads of one grade take turns. The doubling grades
need no setting, and with three bits they order waits from a few hundred
cycles up to the entry timeout on every mesh size. The output arbiters compare
grades only between two M_REQ requests or between two C_RSP requests. The
drain and non-speculative bits stay above the grade. A head that outranked
the body of the packet owning its output VC would win its arbiter in every
cycle without the grant counting, and the body would never leave.

The grade is registered from the head of the cycle before, so it is one
cycle late after a pop or after an arrival into an empty VC. It only orders
heads and never decides a credit, an owner or a retry entry, so a late grade
costs at most one cycle of order. A body flit can carry the grade of its head
for one cycle, which matters only against another request of its class. The
allocator ANDs the grade with the class, at the same depth as the memory bit.

The stamp is in the payload and not in the router's control fields. A
control field of 8 bits would widen every link flit, VC buffer slot,
retry-buffer entry and output register, about 1,300 flops per router, and
would change the CRC-16 matrix. Reading it from the payload costs one 8-bit
read of each graded VC head, a subtraction and the grade encoder per input. A
build whose ``FLIT_WIDTH`` is below 64 has no stamp (the router proofs run at
4), and every grade and every snoop age there is 0.

Ungraded heads beside graded ones
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a graded request meets a request of another class with the same rank
above the grade, only the aged bit decides, and requests with equal aged bits
take turns. An old M_REQ head never holds back an M_RSP head by its grade, and
an old C_RSP head never holds back a C_REQ or C_SNP head, so every class keeps
its turns beside a stream of graded heads.

Take an ungraded head (M_RSP beside M_REQ, or C_REQ beside C_RSP) that
requests an output in every cycle, with no other input sending its class to
that output, no drain priority and no starving domain request there. Until
its VC is aged, aged requests can go first, which is at most L grants, where L
is the age limit in ARB_CFG. From then on only body flits outrank it, and it
ties with the oldest graded heads. The round robin lets every other input send
at most one packet ahead of it, so the head is granted after at most
L + 3(N - 1) grants to other inputs, where N is the number of ports and
3 flits is the longest packet. At the reset age limit of 64 that is 79 grants
at a router with an M port and 76 at a router without one. Heads of one class
from several inputs share an output in round robin, aged ones first, as any
class does. The router test ``mrsp_behind_old_requests`` checks the bound for
M_RSP.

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
partition, are left out of the set, and the head logs one event as for a
unicast, with the snoop's ``LA_PORT`` in the detail. A port whose C bit is
clear counts as CONN_DROP (reason 3), and a port into another partition with
its C bit set as PART_DROP (reason 4). When ports are left out for both
reasons, the head logs PART_DROP. A port whose link fails while the head
waits is left out as CONN_DROP. The event is raised once per head, also when
the trim leaves the set empty. A snoop whose set is empty before any trim is
consumed without an event.

Each port of the set is a branch of the broadcast. A head takes the snoop VC
of a port for its branch only when that VC is free and has credits for a whole
packet (three flits, or ``VC_DEPTH`` if smaller). A head takes its ports in
one of two ways.

* When the whole packet is in its VC (its tail has been written), the head
  takes every remaining port of its set that has room, even if others have
  none. The ports taken in one cycle form a group, and the group sends the
  packet with one copy per port as the ports grant. While ports of the set are
  still left, the group reads the packet from the VC through the snoop VC's
  own read pointer, without removing it, and the head then waits for the rest.
  The last group removes each flit once all its copies have gone, and only a
  removal returns a credit upstream.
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

The set that a head acquires is the registered one. In SA it is masked with
the live C bits, so a link that fails in the cycle before is left out as
route compute would leave it out. A body takes its ports from the registered
pending set. A snoop head has no registered set in two cases, and then it
acquires one cycle later, from its VC:

* it arrives from the tile NI or the target NI into an empty snoop VC;
* it follows, in its VC, a flit that was popped in the cycle before.

A port that fails, or starts sinking, while it is in a group or still to do
is struck from the set. A copy that it had started is closed with an error
tail, so the packet still leaves its VC once its last remaining copy has
gone.

Acquisition order
~~~~~~~~~~~~~~~~~

One broadcast acquires per router per cycle. The heads that can take a port
in this cycle ask (a head whose packet is whole and has a group with room, or
a head with room on its whole set before its tail is in). Among them the
input whose snoop head is oldest acquires. The age is the current tick minus
the snoop's STAMP, modulo 256, in ticks and capped at 63. Ties go to the input
that acquired least recently, and the winner then goes behind every other
input.

The age is registered from the head of the cycle before, so it is one cycle
late after a pop or after an arrival into an empty VC. It only orders
acquisitions and never decides a credit or an owner. A head that cannot take
a port in this cycle never asks, so it never blocks a younger head that can
(review finding 34). Comparing all heads instead would deadlock two routers on
a tree edge, each with an old head waiting for credits that a younger head
at the other router holds.

Age order gives a far tile's snoops the same share of a shared tree port as
the local tile's. An order kept per router halves a tile's share at every hop
on the way through a busy tree, so under a snoop burst the far tiles' snoops
would run into their timeout.

A stamp wraps after 256 ticks (32,768 cycles, far past the reset snoop
timeout). A snoop stalled that long grades as young and loses to older heads,
but it still acquires once no older head asks (review finding 37). The wrap
costs order, never a flit.

Freedom from deadlock
~~~~~~~~~~~~~~~~~~~~~

Broadcasts stay free of deadlock for the reasons below.

* Every port is taken with a free snoop VC and credits for the whole packet
  (review finding 17), so a branch, or a set taken whole, never waits for
  another port once it holds its own. A group sends a packet that is already
  in its VC. A set taken whole sends flits that the upstream router sends in
  turn, and that router holds credits for the whole packet by the same rule. A
  snoop VC owned on an output is therefore freed by its tail after output
  arbitration alone.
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
that waits holds nothing and only heads that can take a port ask.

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

At ``VC_DEPTH`` = 2 a three-flit snoop cannot be held whole, so it is taken
with its whole set, and a head that waits for its whole set has no bound. At
the product size every snoop fits in its VC.

Wait bound
~~~~~~~~~~

A port passes at most one three-flit snoop every 5 cycles. A snoop takes the
port only with credits for its whole packet, and the credit loop is 5 cycles
long, so the snoop VC of a link passes at most 3 flits in 5 cycles.

Under age order a snoop head waits behind at most the snoops issued before it
that share its port. In a partition of *m* members each tile NI has at most
8 snoops in flight, so at most (*m* - 1) x 8 snoops are ahead of it at a tree
port. Each holds the port's snoop VC for at most 5 cycles, so the head waits
at most (*m* - 1) x 40 cycles, 2,520 cycles at 64 members. The figure is an
estimate, for three reasons:

* Ages are counted in ticks of 128 cycles, so snoops issued in the same tick
  tie and take turns in least-recently-acquired order.
* A younger head that can take a port acquires ahead of an older head that
  cannot, and it can take a port that the older head will need later.
* The VC pick of the input serves the memory VCs first until a domain VC
  starves, so a cycle with room is not always a cycle in which the snoop VC
  asks.

Take a 64-member partition in which every tile keeps its eight snoops in
flight, each snoop three flits long. The worst-case completion of a snoop,
also an estimate, is made up as follows.

=============================================== ============ ==========================================
Part                                            Cycles       Arithmetic
=============================================== ============ ==========================================
tree leaf link, the busiest snoop port          2,520        63 x 8 snoops x 5 cycles
path of the last copy at zero load              44           15 routers x 2 + 14 links x 1
ack by the tile                                 32           assumed, as in the reconfiguration budget
ack back to the snooper                         89           44 at zero load + 45 flits ahead
total                                           2,685
=============================================== ============ ==========================================

In a partition of *m* members the same parts give (*m* - 1) x 40 cycles, plus
the zero-load path out on the tree and back by XY (3 cycles a hop, 8 cycles
for the NIs each way and 2 for the data flits), plus 32 + 45 cycles for the
tile's ack and the flits queued ahead of it. ``snoop_fair`` checks the longest
completion against this figure at every mesh size. At 64 members it comes to
2,699 cycles, 14 more than the table, because the round trip of the formula
also counts the NIs and the data flits.

Every L output also ejects each snoop once, 63 x 8 x 3 = 1,512 flits, plus
the 8 x 63 = 504 acks of its own tile's snoops, about 2,020 cycles at one flit
per cycle. That work overlaps with the leaf link's and is smaller, so it does
not set the time. The reset snoop timeout of 4,096 cycles covers the 2,699 cycles of the
formula with a margin of 1,397 cycles, about a third of the timeout.
Without age order the far tiles' snoops would lose their share at every hop
and exceed the timeout.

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
YNK_EVT_CONN_DROP                route compute, broadcast set trimmed, or a head
                                 sunk on a failed link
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
  to L finishes into the sink, which releases its VC owner. The owners are
  not cleared at once, because a second packet could then interleave with
  one whose flits are still on the way. An output VC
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
port and the count of tails in the snoop VC. The acquisition compares only the
registered 6-bit snoop ages of the asking inputs, which adds one AND-OR level
to the least-recently-acquired pick.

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
the testbench's six-port allocator). The testbench drives every snoop age and
every C_RSP grade at 0, so it checks the least-recently-acquired tie rule but
not the age order or the C_RSP grade.

``dv/unit/router`` drives every port of an HAS_M router at (3, 3). Real link
transmitters and receivers stand in for the neighbours' ends of the links.
The testbench computes the expected port, lookahead port and copies with its
own LBDR model and checks each flit, the absence of interleaving, credits
and events.

You run the allocator tests with ``make test-alloc`` and the router tests with
``make test-router`` (product size) and ``make test-router_small``
(``VC_DEPTH`` = 2, the proof size).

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
snoop_age_oldest                    snoop heads from N, S, W and L of four ages wait behind full ports,
                                    then take E oldest first, in two orders of age
snoop_age_tie                       three rounds of snoop heads with equal stamps take E in the order
                                    of the inputs' last acquisitions (E is the only port of each set)
snoop_age_wrap                      a snoop head stalled for 259 ticks reads 3 ticks old and takes E
                                    after heads 20 and 10 ticks old and before one 0 ticks old
snoop_age_blocked                   young snoop heads that can take a port leave while an old head
                                    waits for a port without credits or for owned VCs, and the
                                    neighbour on N returns credits only after the young head from N
                                    has left (the two-router case of review finding 34)
snoop_split_back_to_back            a snoop from W sends E while L is full, with a second snoop right
                                    behind it, and W gets no credit back until the first leaves
snoop_split_link_fail               link N (still to do) and then link E (copy under way) fail during a
                                    split snoop, the other copies arrive whole and the snoop leaves
                                    its VC
snoop_trim_link_fail                the only port (E) of a snoop head waiting for credits fails, and
                                    the head is consumed and logs CONN_DROP with detail 3 x 8 + LA_PORT
snoop_split_ni_reset                the tile NI is reset while a split snoop has its copy on L under
                                    way and E still to do, the copy on E arrives whole, the snoop
                                    leaves its VC and L takes snoops right after the reset
crsp_grade                          C_RSP heads 40, 4 and 0 ticks old leave E oldest first, and old
                                    C_RSP heads from N take turns with young C_REQ heads from W
random_seed_1 to _6                 random traffic, seeds 3, 4 and 6 with bit errors on all links
=================================== ==================================================================

Every router test runs at both sizes. At ``VC_DEPTH`` = 2 the snoop age and
split tests send snoops of two flits, which fit their VC whole. There the
memory streams of ``snoop_split_link_fail`` fill only part of E, so the copy
on E can end before the router sees the link failure, and the test then says
so and checks a failure after the group instead. ``snoop_age_wrap`` stalls a
snoop head for about 33,000 cycles, which is most of the suite's simulated
time. The link failure test checks the end state (credits, idle, assertions)
and the traffic that follows, but it does not compare the truncated packets
flit by flit.

====================================================== =============== ============================
Result                                                 Figure          Measured by
====================================================== =============== ============================
``ack_behind_blocked_snoop``, 60 acks leave within     68 cycles       ``make test-router``
``ack_behind_blocked_snoop``, 60 acks leave within     181 cycles      ``make test-router_small``
``snoop_flood`` on the 4x4 mesh, every copy of 256     769 cycles      ``make test-mesh``
snoops delivered within
====================================================== =============== ============================

``make equiv`` checks with eqy that the split of the input unit into
``ynk_input_unit``, ``ynk_input_buffer`` and ``ynk_input_route`` kept its
logic. It compares each input unit with the unsplit version from the
repository history, registers paired by name, at ``FLIT_WIDTH`` = 8,
``VC_DEPTH`` = 2 and ``RETRY_DEPTH`` = 4, with and without the M port.
``make equiv-product`` runs it at the product size. Neither target is part of
CI, and neither has completed a run (see the known issues).
