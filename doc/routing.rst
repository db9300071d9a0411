Routing
=======

Both virtual networks use logic-based distributed routing (LBDR). Instead of a
table, each router holds a few configuration bits per network, and one
combinational function (``rtl/common/ynk_lbdr.v``, mirrored by the configurator
in ``dv/config/``) turns them and the destination into an output port. The
memory network carries M_REQ with the MEM_ROUTE bits and M_RSP with the
MRSP_ROUTE bits. The domain network carries C_REQ and C_RSP with the DOM_ROUTE
bits, and C_SNP along the partition's spanning tree. A partition whose shape
LBDR cannot route uses tree routing on the domain network instead
(``rtl/common/ynk_tree_route.v``), as described at the end of this chapter.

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

Every router exports its active bits (``YNK_RX_*``, 112 bits) to its four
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
   * - TMODE
     - 54
     - TREE_CTRL mode bit
   * - TPARENT
     - 57:55
     - TREE_CTRL parent port
   * - TNUM
     - 63:58
     - TREE_CTRL number of the router
   * - TRANGE
     - 111:64
     - TREE_RANGE_NE and TREE_RANGE_SW, the 12-bit range of port d at bit
       64 + 12d, low bound in its low 6 bits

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
     - LA_PORT is the mesh port the flit arrived by (a U-turn)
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
   * - 0
     - a head arrives for L at a router in tree mode, and its destination
       coordinates are not the router's own (detail 0)
     - ``YNK_EVT_DEST_DROP``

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

A broadcast head takes the C_SNP output VC of a port only when that VC is
free and has credits for a whole packet (``YNK_MAX_PKT_FLITS``, or
``VC_DEPTH`` if smaller). Once the whole packet is in its input VC, the head
takes the ports of its set that have room and takes the others later. Before
that it takes every port of its set in one cycle or none of them. One
broadcast acquires per router per cycle, the one with the oldest snoop first.
The input slot is freed when the last copy has left. The router chapter gives
the acquisition rules in full and the reasons they avoid deadlock.

Configurations
--------------

Routing bits are computed off chip by the configurator in ``dv/config/``.
For each partition it first tries turn models. A model fixes, for each of the
four diagonal quadrants, whether a packet moves in X or in Y first. The
configurator sets the domain C, R and DRT bits of every router in that order,
except where the partition's shape needs the other order or a deroute to keep
a shortest path inside the partition. Of the models whose routes reach every pair with an acyclic channel
dependency graph, the one with the lowest load on its heaviest link under
uniform traffic is taken. When no model routes the partition, the configurator
builds an Up*/Down* graph from a BFS tree rooted inside the partition and sets
the bits so that every unicast route is a legal Up*/Down* path. Either way the
spanning-tree bits come from the BFS tree, so broadcast paths are legal Up*/Down*
paths on their own VC. For the memory
network it starts from XY and, around a failed link or router, clears the C
bits that lead to it and sets deroute and turn bits as in the channel
dependency method for faults of *On the Potential of NoC Virtualization for
Multicore Chips* (section 2.3, Yield and Connectivity of Chips). Before any test loads a configuration, the
configurator builds the channel dependency graph of each VC and confirms that
every pair of tiles that must talk has a route and that the graph has no cycle.
It must cover every single failed link and every single failed router of the
8x8 mesh on the memory network. Only configurations that pass this check may be
loaded. Tree fields other than the preorder numbering of the partition's
spanning tree described under Tree routing are not supported.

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
the partition, so one of them needs DRT = W and the other DRT = E. Such a
partition is given tree routing.

Tree routing
------------

Some connected partition shapes, such as the 13-tile path above or a snake,
defeat LBDR with one deroute port. The configurator gives such a partition
tree routing on the domain network, and every router of the partition,
transit-only routers included, sets MODE in its TREE_CTRL register. The memory
network and C_SNP broadcasts are routed as before.

The routers of the partition are numbered depth first in preorder on the
partition's spanning tree (the tree of the PART register's tree bits), with
the root as 0 and children visited in the port order N, E, S, W. Every subtree
then holds a contiguous range of numbers. Each router holds its own number,
the port toward its parent, and for each mesh port the range of the child
subtree behind it. A unicast climbs toward the root until it reaches the
lowest common ancestor of its source and destination and then descends, so
the channel dependency graph of each domain class is acyclic.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Register
     - r
     - Fields
   * - TREE_CTRL
     - 19
     - [0] MODE, [3:1] PARENT port (``YNK_PORT_N`` to ``YNK_PORT_W``, 7 at the
       root), [9:4] NUM
   * - TREE_RANGE_NE
     - 20
     - N range low [5:0], high [11:6], E range low [21:16], high [27:22]
   * - TREE_RANGE_SW
     - 21
     - S range in [11:0] and W range in [27:16], same layout
   * - TREE_NUM0 to TREE_NUM15
     - 24 to 39
     - number of tile 4i + j of the mesh in byte j of TREE_NUMi, bits [5:0]

All of them are shadowed and committed like the other routing registers and
reset to zero, so a router leaves reset under LBDR. A range whose low bound is
above its high bound is empty, and the configurator writes a port without a
child as low 63, high 0. The number table lives in the tile's configuration
node, which only ``rst_n`` resets, so a tile NI reset does not lose it.
Entries of tiles outside the partition are 0 and never used, because the
tile NI rejects those destinations by the member mask first.

A router R in tree mode routes a C_REQ or C_RSP head with destination number
n (``YNK_RF_DST_NUM``) as follows:

* If n is R's own number, the head ejects to L. It ejects only if its
  destination coordinates are R's own, and otherwise the packet is dropped,
  its credits are returned and DEST_DROP is logged with detail 0.
* Otherwise, if n lies in the range of a mesh port d, the head leaves by d.
  Ranges are tested in the order N, E, S, W.
* Otherwise it leaves by the parent port. At the root there is no parent, the
  function gives no port, and the head is dropped as NOPORT_DROP (reason 5).

The C bits of DOM_ROUTE still gate every port, so the configurator must set
them for the tree edges of the partition. A range or parent port whose C bit
is clear gives no port rather than a detour, and a failed link on the tree
therefore drops the heads that need it until firmware reconfigures.

The lookahead is unchanged in form. B evaluates the tree function for C from
C's exported TMODE, TPARENT, TNUM and TRANGE when C's TMODE is set and the
class is C_REQ or C_RSP, and the LBDR function otherwise. The partition check,
the U-turn checks and the drop reasons above all apply.

The tile NI looks the destination's number up in its node's active table when
it loads the head into its output register for injection, never earlier, and
computes the port at its own router from that router's export. A number taken
when the message was accepted could predate a commit that renumbers the
partition or switches it from LBDR, and the head would then eject at the
wrong member. Under LBDR the field is 0 and unused. A member that the tree
cannot reach is not rejected by the NI, because its port is known only at
injection, and the router drops it instead. Switching a partition between
LBDR and tree routing is an ordinary reconfiguration (shadow writes, then the
commit).

As an example, the 13-tile path from (1,0) is numbered with (1,0) as root.

.. list-table::
   :header-rows: 1
   :widths: 14 10 14 62

   * - Router
     - NUM
     - PARENT
     - Ranges
   * - (1,0)
     - 0
     - none
     - E 1 to 8, W 9 to 12
   * - (2,0), (3,0)
     - 1, 2
     - W
     - E 2 to 8 at (2,0), N 3 to 8 at (3,0)
   * - (3,1) to (3,3)
     - 3 to 5
     - S
     - N from the next number to 8
   * - (3,4)
     - 6
     - S
     - W 7 to 8
   * - (2,4), (1,4)
     - 7, 8
     - E
     - W 8 to 8 at (2,4), none at (1,4)
   * - (0,0)
     - 9
     - E
     - N 10 to 12
   * - (0,1), (0,2)
     - 10, 11
     - S
     - N 11 to 12 at (0,1), E 12 to 12 at (0,2)
   * - (1,2)
     - 12
     - W
     - none

A message from (1,2) to (1,4) carries number 8. It climbs through (0,2),
(0,1) and (0,0) to the root, where 8 lies in the E range, and descends
through (2,0), the column x = 3 and (2,4) to (1,4).

The top-level tests of tree routing are described in the testbench chapter.
The table gives their results for seed 1 on the 2x2 mesh (``make test-top``)
and the 8x8 mesh (``make test-full-top``). In every test each message is
delivered once at its own destination, and no drop is logged. The commit
times are read from RECONF_CYCLES.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - 2x2 mesh
     - 8x8 mesh
   * - ``tree_pairs``
     - pass, 40 messages
     - pass, 4,348 messages
   * - ``tree_pairs_path``
     - pass, 16 messages
     - pass, 4,534 messages
   * - ``tree_repart``
     - pass, 240 messages
     - pass, 1,920 messages
   * - ``tree_renumber``
     - pass, 24 messages
     - pass, 1,944 messages
   * - ``tree_tile_reset``
     - pass, 13 messages
     - pass, 28 messages
   * - ``tree_repart``, cycles per commit
     - 74 each
     - 74, 85 and 94
   * - ``tree_renumber``, cycles per commit
     - 74 each
     - 74, 277 and 315, the last two with 711 and 1,233 C_REQ messages
       waiting in the NIs
