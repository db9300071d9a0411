Routing
=======

Both virtual networks use logic-based distributed routing (LBDR). Instead of a
table, each router holds a few configuration bits per network, and one
combinational function (``rtl/common/ynk_lbdr.v``, mirrored by the configurator
in ``dv/config/``) turns them and the destination into an output port. The
memory network carries M_REQ with the MEM_ROUTE bits and M_RSP with the
MRSP_ROUTE bits. The domain network carries C_REQ and C_RSP with the DOM_ROUTE
bits, and C_SNP along the partition's spanning tree.

Routing bits
------------

A routing bundle (``YNK_NR_*``, 15 bits) is held in every router node for
M_REQ (MEM_ROUTE), for M_RSP (MRSP_ROUTE) and for the domain network
(DOM_ROUTE).

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Field
     - Bits
     - Meaning
   * - C
     - 3:0
     - Connectivity, indexed N 0, E 1, S 2, W 3. A set bit means that the
       port may be used by this network. The router masks the bit of a failed
       link before it exports the bundle.
   * - R
     - 11:4
     - Turn bits in the order NE, NW, EN, ES, SE, SW, WN, WS
       (``YNK_TURN_*``). Rxy set means that a packet leaving this router
       through x may turn to y at the next router.
   * - DRT
     - 14:12
     - Deroute port, taken when no minimal port is permitted. 7
       (``YNK_PORT_NONE``) means none.

The domain network adds, from the PART register:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bit
     - Meaning
   * - partition ID
     - The partition (0 to 15) of the router and its tile. Every head flit of
       a domain class carries its source's ID in PART.
   * - member
     - The tile belongs to the partition and takes part in its coherence
       traffic. The exported member bit is also clear while the tile is
       transit only, fused, or has its NI in reset.
   * - tree N, E, S, W
     - Spanning-tree edges of the partition at this router.
   * - transit only
     - The tile is out of service and its router only forwards traffic. Its
       NI is held in reset and its L port sinks.

Every router exports its active bits (``YNK_RX_*``, 54 bits) to its four
neighbours and its own NIs as quasi-static wires. The C bits of all three
bundles are masked by failed links.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Source
   * - MEM
     - 14:0
     - MEM_ROUTE
   * - DOM
     - 29:15
     - DOM_ROUTE
   * - PART
     - 33:30
     - PART partition ID
   * - MEMBER
     - 34
     - PART member bit, cleared as described above
   * - TREE
     - 38:35
     - PART tree bits
   * - MRSP
     - 53:39
     - MRSP_ROUTE

Port selection
--------------

At router (x, y) with bundle {C, R, DRT}, for destination (dx, dy, dst_m):

* N' = dy > y, S' = dy < y, E' = dx > x, W' = dx < x.
* If dx = x and dy = y, the port is M when dst_m is set and L otherwise.
* N = C[N] and (N' and not E' and not W', or N' and E' and R[NE], or N' and W'
  and R[NW]).
* E = C[E] and (E' and not N' and not S', or E' and N' and R[EN], or E' and S'
  and R[ES]).
* S = C[S] and (S' and not E' and not W', or S' and E' and R[SE], or S' and W'
  and R[SW]).
* W = C[W] and (W' and not N' and not S', or W' and N' and R[WN], or W' and S'
  and R[WS]).
* The first permitted port of E, W, N, S is taken, so the X port wins
  whenever two are permitted.
* If none is permitted, DRT is taken when it names a mesh port whose C bit is
  set. Otherwise there is no port.

The choice depends only on the router and the destination, so routes are
deterministic and every stream of one class from one source to one destination
is delivered in order.

XY routing, the reset configuration of all three bundles, is C = the links
that exist, R = 0xCC (EN, ES, WN and WS set) and DRT = 7. With MRSP_ROUTE
equal to MEM_ROUTE, M_RSP is routed exactly as M_REQ.

Lookahead
---------

A head flit arrives with LA_PORT, the port it takes at the receiving router
B. In its SA stage B evaluates the function above for the next router
C = neighbour(B, LA_PORT), at C's coordinates and with the bundle of the
flit's class that C exports (MEM for M_REQ, MRSP for M_RSP, DOM for C_REQ and
C_RSP), and writes the result into LA_PORT of the departing flit. An NI
computes LA_PORT for its own router from that router's exported bundle of the
same class, so the tile NI uses MEM for its requests and the target NI uses
MRSP for its responses. When C is the destination, the result is L or M.

B drops the whole packet, returns its credits and logs the event in these
cases. The first that applies gives the reason, which the event data carries
with LA_PORT in its detail field (reason × 8 + LA_PORT).

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Reason
     - Case
     - Event
   * - 1
     - LA_PORT is not a port of B
     - ``YNK_EVT_NOPORT_DROP``
   * - 2
     - LA_PORT is the port the flit arrived by (a U-turn)
     - ``YNK_EVT_NOPORT_DROP``
   * - 3
     - LA_PORT is a mesh port whose C bit at B is clear in the bundle of the
       flit's class
     - ``YNK_EVT_CONN_DROP``
   * - 4
     - a domain-class head would enter a router C whose partition ID
       differs from the flit's PART
     - ``YNK_EVT_PART_DROP``
   * - 5
     - the function gives no port at C
     - ``YNK_EVT_NOPORT_DROP``
   * - 6
     - the port at C leads back to B (a U-turn at C)
     - ``YNK_EVT_NOPORT_DROP``
   * - 7
     - a body flit arrives for a VC that has no packet under way
     - ``YNK_EVT_NOPORT_DROP``

The partition check keeps a flit from ever leaving its partition, whatever the
bits say. Memory classes are not checked, because their routes cross other
partitions by design.

Broadcasts
----------

A snoop (C_SNP with BCAST set) ignores LA_PORT. At each router its replication
set is the router's own tree bits minus the port it arrived by, plus L when the
exported member bit is set and the router is not the snoop's source. A copy is
not made toward a router of another partition or through a port whose DOM C bit
is clear, and the drop is logged as for a unicast.

A broadcast head acquires the C_SNP output VC of every port in its set in one
cycle or none of them, and only when every port in the set has credits for a
whole packet (``YNK_MAX_PKT_FLITS``, or ``VC_DEPTH`` if smaller). One broadcast
per router acquires per cycle, round robin over the inputs. Each copy then
departs when its port grants, and the input slot is freed when the last copy
has left. Partial acquisition would let two broadcasts that cross at one
router each hold a port that the other needs, and acquiring without room for
the whole packet lets two opposing broadcasts at adjacent routers each fill
the other's buffer, so both rules are needed to avoid deadlock.

Configurations
--------------

Routing bits are computed off chip by the configurator in ``dv/config/``.
For each partition it builds an Up*/Down* graph from a BFS tree rooted inside
the partition, sets the domain C, R and DRT bits so that every unicast route is
a legal Up*/Down* path inside the partition, and takes the spanning-tree bits
from the same BFS tree, so broadcast paths are legal too. For the memory
network it starts from XY and, around a failed link or router, clears the C
bits that lead to it and sets deroute and turn bits as in the channel
dependency method for faults of *On the Potential of NoC Virtualization for
Multicore Chips* (section 2.3, Yield and Connectivity of Chips). Before any test loads a configuration, the
configurator builds the channel dependency graph of each VC and confirms that
every pair of tiles that must talk has a route and that the graph has no cycle.
It must cover every single failed link and every single failed router of the
8x8 mesh on the memory network.

The configurator first looks for one memory bundle that routes both classes
and writes it to MEM_ROUTE and MRSP_ROUTE. This covers every failed link and
42 of the 64 failed routers. For the other 22 routers it routes requests XY
and responses YX, each with its own detours round the dead router. Because
every controller sits in an edge column, both classes then meet the dead
router only in its own row, and each class has its own VC, so the two
bundles are checked as separate dependency graphs.

One deroute port per router cannot route every partition shape. Take the
13-tile path that starts at (1,0), runs west and north through (0,0), (0,1) and
(0,2) to (1,2), and east and north through (2,0), (3,0), (3,1) to (3,4),
(2,4) and (1,4). At (1,0) both (1,2) and (1,4) lie due north, and N is not in
the partition, so one of them needs DRT = W and the other DRT = E. The
configurator reports such a shape as unroutable and firmware must not load it.
This limit of the specification is listed as a known issue.
