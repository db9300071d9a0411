Routing configurator
====================

The routing configurator computes the routing registers of every router for
both networks, writes them as APB write sequences for the testbench, and
checks any such sequence before a test loads it. It lives in ``dv/config``
and needs Python 3.11 with NumPy and networkx.

==========================  ===================================================
File                        Contents
==========================  ===================================================
``ynk_config.py``           register model, mesh geometry, macros read from
                            ``rtl/include/ynk_defs.vh``
``ynk_configurator.py``     bit computation for the domain and memory networks
``ynk_cfgcheck.py``         checker (connectivity and channel dependency graphs)
``ynk_cfggen.py``           writes the test configurations to
                            ``dv/tests/cases``
``ynk_shapes.py``           named and random partitionings
``ynk_sweep.py``            partition-shape and single-fault sweep
``test_config.py``          self-tests
==========================  ===================================================

Using it
--------

You run every command from the repository root:

=================================================  ==================================
Command                                            Effect
=================================================  ==================================
``python3 dv/config/ynk_cfggen.py [NAME ...]``     writes and checks the test cases
``python3 dv/config/ynk_cfgcheck.py FILE ...``     checks APB sequences, exits
                                                   non-zero on any error
``ynk_cfgcheck.py --uniform R FILE ...``           also prints the heaviest domain
                                                   link of each partition under
                                                   uniform traffic of R flits per
                                                   member per cycle
``ynk_cfgcheck.py --uniform R --memory P FILE``    also prints the busiest channel
                                                   when P percent of those flits
                                                   are line requests
``make sweep``                                     runs the full sweep below
``python3 dv/config/test_config.py``               runs the self-tests
=================================================  ==================================

The test flow must run ``ynk_cfgcheck.py`` on a case file before any test
loads it, and must not start the test when the check fails or cannot run.
Every command prints its progress and ends with ``N passed, N failed``.

Test cases
----------

The generator writes these sequences to ``dv/tests/cases``:

===========================  ====================================================
Case                         Configuration
===========================  ====================================================
``default``                  one partition, XY on both networks (the reset state)
``two_part``                 the top-right 4x4 and the rest
``four_quadrants``           four 4x4 partitions
``lshape``                   columns 0-1 with rows 0-1, and the 6x6 rest
``sixteen``                  sixteen partitions of 2x2
``bypass_router_3_3``        router (3,3) failed, memory bypass; the domain
                             network is split into rows 0-3 and rows 4-7
``bypass_link_3_3_4_3``      link (3,3)-(4,3) failed, memory bypass, one partition
``bypass_link_3_3_3_4``      link (3,3)-(3,4) of the reset spanning tree failed,
                             bypass, one partition
``bypass_link_1_1_1_2_4x4``  4x4 mesh, link (1,1)-(1,2) of the reset spanning
                             tree failed, bypass, one partition
``snake``                    the snake on tree routing, and the four row pieces
                             between its rows on LBDR
``path13``                   the 13-tile path from (1,0) and the 19 tiles round it
                             on tree routing, and the right half on LBDR
``path13_renum``             as ``path13`` with the path's tree rooted at (1,4),
                             so every router of the path gets a new number
``two_rows_2x2``             2x2 mesh, one partition per row, LBDR
``tree_rows_2x2``            2x2 mesh, one partition per row, tree routing forced
``tree_2x2``                 2x2 mesh, one partition, tree routing forced
``two_part_fused``           as ``two_part`` with tiles (2,2) and (6,5) fused
``two_part_fused_2x2``       2x2 mesh, tile (1,1) alone and the other three, with
                             (0,0) fused
``two_part_fused_4x4``       4x4 mesh, the top-right 2x2 and the rest, with (1,1)
                             and (2,3) fused
===========================  ====================================================

In ``two_part_fused`` the fused tile (2,2) is the root of the larger
partition, so every snoop of that partition passes through it, and (6,5) is
the neighbour of the router of controller 6. In ``two_part_fused_2x2`` the
fused router (0,0) is the only link between the other two tiles of its
partition. ``two_part_fused_4x4`` fuses the root (1,1) of its larger
partition and (2,3), the neighbour of the router of controller 3. The fused
tiles of a case are listed in the ``FUSED`` table of
``ynk_cfggen.py``.

The pairs ``two_part`` and ``path13``, and ``two_rows_2x2`` and
``tree_rows_2x2``, switch partitions between LBDR and tree routing. In each
pair some tiles share a partition in both cases, so traffic between them can
run across the commits.

A sequence is a text file with one APB write per line, ``W <address>
<data>`` in hexadecimal. Lines that begin with ``#`` are comments. The first
line names the generator. Three kinds of comment carry information the test
needs: ``# fault router <tile>`` and ``# fault link <tile> <tile>`` name the
router or link that the test must fail before it loads the sequence, and the
checker reads them too. ``# fused <tile>`` names a tile whose fuse strap the
test must set at reset, and the checker starts from the reset state with
that strap. A sequence for a mesh other than 8x8 declares its
size with ``# mesh <x> <y>``, which the checker uses unless it is given a
size. For every working router, the sequence writes these
node registers, at ``YNK_NODE_BASE + tile * YNK_NODE_STRIDE + 4 * index``:
MEM_ROUTE, MRSP_ROUTE, DOM_ROUTE, PART, WIN_BASE_LO/HI, WIN_LIMIT_LO/HI,
CTRL_EN, MEMBER_LO/HI, TREE_CTRL, TREE_RANGE_NE, TREE_RANGE_SW and
TREE_NUM0 to TREE_NUM15. The tree registers are written as zeros in a
partition on LBDR. It ends with a write of 1 to RECONF_CMD. The register offsets
are read from the ``define`` lines of ``ynk_defs.vh``. The PART field
positions (ID [3:0], member [4], tree [8:5], transit-only [9]) have no macro
there and are typed into ``ynk_config.py``.

With more than one partition, partition *p* owns the address window
``[p * 2^36, (p + 1) * 2^36 - 1]`` of the 40-bit space, so the windows are
disjoint and each one spans every controller. A single partition keeps the
reset window, the whole space. Every tile of a partition gets the member mask
of its partition. A controller whose router has failed is cleared from
CTRL_EN of every tile.

Domain network
--------------

Each partition is routed on its own, with the links inside it only. The
configurator tries turn models first and falls back to Up*/Down*, and a
partition that neither routes takes tree routing.

Turn models
~~~~~~~~~~~

A turn model gives each diagonal quadrant (NE, NW, SE, SW) the dimension that
a packet bound there moves in first, and so the one turn that the packet
takes (E to N for NE under XY). Sixteen
orders exist. The two that alternate X and Y round the quadrants are left out,
because their four turns close a ring round every 2x2 block. The other 14 are
tried with XY first and YX last, and each is named in the case file's partition
comment (for example ``turn model X first, Y first to SE``).

For one model the configurator computes the shortest paths between the routers
of the partition, then sets each router's bits:

* C: the links to neighbours of the same partition.
* Rxy: for each quadrant, the bit of the model's first port when that port
  lies on a shortest path to as many of the quadrant's members as the other
  port does. Otherwise the other port's bit is set. A quadrant whose two ports
  both serve fewer members than the deroute is left to the deroute.
* DRT: the port that lies on a shortest path to the most members that the
  straight ports and turn bits cannot reach, or none.

Every pair of members is then walked with the LBDR function of the contract,
and the channel dependency graph of the domain classes is built. A model
passes when every pair arrives and the graph is acyclic. Where the shape of the
partition makes a router deviate from the model, its turns may break the
model's freedom from cycles, and the graph check then rejects the model. Among the models that pass, the
configurator takes the one whose heaviest link carries the fewest routes when
every member sends to every other member, and the earlier model wins a tie.
When no model passes, the model with the fewest failures gets the local search
below for up to 4 changes (``TURN_ROUNDS``), setting only its own turns.

Up*/Down*
~~~~~~~~~

The configurator takes a BFS tree of the partition from a root, and a channel
is up when it goes to a router nearer the root. Because the mesh is bipartite,
two neighbours never share a level, so no tie rule is needed. The Up*/Down*
rule forbids a down channel followed by an up channel.

The root is the router of least eccentricity inside the partition, and the
lower tile number breaks ties. The initial bits are:

* C: the links to neighbours of the same partition.
* Rxy: set when the turn from x to y at the next router is allowed by
  Up*/Down* and the link it turns into exists.
* DRT: the port towards the BFS parent (none at the root).

The configurator then walks every ordered pair of members with the LBDR
function of the contract. If a pair fails or a dependency graph has a cycle,
a local search repairs the bits. It tries each single change near the
failures (one turn bit, the deroute port, or a deroute together with steering
the next routers off the way back) and keeps the change that most lowers the
number of failing pairs plus eight for every router on a cycle. Ties go to the
change that carries the failing packets further, so the search can cross a
run of equal scores. It stops after 12 changes (``MAX_ROUNDS``), and a
partition that is not routed by then takes tree routing. A turn bit that
Up*/Down* forbids is never set. A failing search costs about a second per 10
routers and change, so a longer search would slow every configuration that
ends on the tree anyway.

Spanning tree and members
~~~~~~~~~~~~~~~~~~~~~~~~~

The spanning-tree bits are the edges of the BFS tree from the root, whichever
way the unicasts are routed, so a broadcast follows legal Up*/Down* paths. The member bit is set for every tile that is
neither fused nor on a failed router, and transit-only is set for a fused
tile. The ``default`` case keeps XY on the domain network and the reset tree
(row 0 and every column), exactly as after reset.

Tree routing
------------

A partition that the LBDR search leaves unrouted uses tree routing on the
domain network. You can also force it with ``build(..., tree="all")`` or a
list of partition IDs, which the ``tree_*`` cases use on the 2x2 mesh, where
LBDR routes every shape. The memory network is not affected.

The tree is the BFS tree of the partition from its root, the same tree that
sets the spanning-tree bits of PART, so broadcasts are unchanged. Every
router of the partition, transit-only ones included, is numbered in preorder
from the root (0), visiting children in port order N, E, S, W. Each subtree
then holds one contiguous range of numbers.

=================  ============================================================
Register           Contents
=================  ============================================================
TREE_CTRL          mode 1, the port towards the parent (7 at the root), and the
                   router's own number
TREE_RANGE_NE/SW   per mesh port, the lowest and highest number of the subtree
                   behind it. A port without a child holds low 63 and high 0.
TREE_NUM0-15       in every router of the partition, the number of every router
                   of the partition, one byte per tile. Other tiles read 0.
DOM_ROUTE          the connectivity bits of the links inside the partition,
                   with no turn bits and no deroute
=================  ============================================================

For example, the whole 2x2 mesh from root (0,0) numbers (0,0) 0, (0,1) 1,
(1,1) 2 and (1,0) 3, because (0,1) is the north child of the root and (1,1)
the east child of (0,1). The root's N range is 1 to 2 and its E range 3 to 3.

Memory network
--------------

A healthy mesh routes XY. For a failed router or link, every working router
that faces the fault has a blocked port. For each blocked port the
configurator can leave it alone or add a detour, which does three things:

#. The diagonal quadrants of the blocked port leave through their other port.
#. DRT is set to one of the two perpendicular ports.
#. Optionally, the router reached by the deroute is steered so that the
   detoured packets do not turn back, and so is the next one along the
   blocked direction if it also faces the fault.

The configurator searches these options by coordinate descent (three passes
over the blocked ports), first on XY and then on YX turn bits, and keeps the
first set whose routes all arrive and whose M_REQ and M_RSP dependency graphs
are acyclic.

Checker
-------

The checker is a separate implementation. It applies the writes to the reset
state of the registers and then walks every route of the contract's routing
function one hop at a time: lookahead at the next router with that router's
bits, the X port first, the deroute only when no minimal port is permitted,
never a U-turn, never a port whose connectivity bit is clear, and for domain
classes never a router of another partition.

=========  ================================================================
Class      Routes walked
=========  ================================================================
C_REQ      every ordered pair of members of each partition
C_RSP      the same pairs
C_SNP      a broadcast from every member along the tree bits, which must
           reach every member of its partition exactly once and stay inside
           it, with each tree edge set at both ends
M_REQ      every working, non-fused tile to every controller its CTRL_EN
           enables (the M port of the controller's router)
M_RSP      every such controller back to the tile
=========  ================================================================

At a router whose TREE_CTRL mode bit is set, a domain unicast follows the
tree-routing rule instead of LBDR. Its number is read from the TREE_NUM table
of the source node, as the NI stamps it. It ejects when the number is the
router's own, and it is reported as a DEST_DROP when that router is not the
destination. Otherwise it leaves by the one port whose range holds the
number, or by the parent port when none does. A number in two ranges, or in
no range at the root, is an error. The connectivity bits, the U-turn rule and
the partition check apply as for LBDR. This model is written from the
register table and shares no code with the configurator's tree builder.

A transit-only router must have its member bit clear, a fused tile must be
transit only, and no member mask may hold a fused or transit-only tile, so the
snoop member count of every partition leaves them out.

For each class it builds the channel dependency graph from the routes (an
edge from each channel to the next one that the same packet needs) and
reports any cycle with its channels. It also checks that each member's
MEMBER mask equals its partition, that all routers of a partition share one
window, and that windows of different partitions do not overlap. An unknown
register, a malformed line or a missing RECONF_CMD is an error. Any error
makes it exit non-zero.

Sweep results
-------------

``make sweep`` runs ``dv/config/ynk_sweep.py`` with seed 2026. It builds and
checks every configuration below. A partition that a fault splits in two is
counted as disconnected, because no routing can join it. For a random
partitioning with a fault, only the partition that holds the failed router
or link is built again and checked, with the LBDR searches off
(``--fault-rounds 0``), so that partition is on LBDR only when a turn model
or its initial Up*/Down* bits route it. A failed link between two partitions leaves the
domain network as it is. The memory network of each fault is checked once,
in the first row.

=================================================  =====  ======  ====  ============  ==========  ========
Sweep                                              Cases  Routed  Tree  Disconnected  Not routed  Time (s)
=================================================  =====  ======  ====  ============  ==========  ========
Single failed link or router, memory network       176    176     0     0             0           32
Named partition shapes                             9      9       5     0             0           50
Random partitionings, 2 to 16 partitions           1000   1000    55    0             0           582
First 100 random partitionings with each fault     17600  14893   2464  2707          0           1105
=================================================  =====  ======  ====  ============  ==========  ========

The figures come from ``make sweep VJOBS=2``, which runs ``python3
dv/config/ynk_sweep.py --jobs 2``. The run takes about half an hour on a
shared 8-core machine, and the Time column gives each part's share. The Tree
column counts partitions on tree routing. In the named shapes these are the
snake, the 13-tile path with its 51-tile complement, and the path again
beside the 19 tiles round it (``path13_split``). In the last row it counts the
cases whose rebuilt partition is on tree routing. No configuration is left
unrouted, and every partition of the named shapes that is not on tree
routing takes a turn model.

The full sweep is too long for CI, so ``make test-config`` runs a reduced
sweep with the same seed: the first 20 random partitionings, and the first of
them with every single fault (176 cases, 166 routed with 45 on tree routing,
10 disconnected). It takes about 30 seconds. The named shapes and the memory
faults are covered there by their own tests.

Link load
---------

The table gives the heaviest domain link of each partition when every member
offers 0.3 flits per cycle to uniformly random other members. You get the
figures with ``python3 dv/config/ynk_cfgcheck.py --uniform 0.3
dv/tests/cases/NAME.apb``. The Up*/Down* column was measured on the same cases
written with ``ynk_cfggen.py --updown --out DIR``, which skips the turn models.
Where a case has several partitions of one size with equal figures, one row
stands for them.

======================  ==========  =========  ===============================  =============
Case                    Members     Up*/Down*  Routing chosen                   Heaviest link
======================  ==========  =========  ===============================  =============
``two_part``            48          2.66       X first, Y first to SE           1.13
``two_part``            16          0.88       XY                               0.32
``two_part_fused``      47          2.61       X first, Y first to SE           1.12
``two_part_fused``      15          0.86       XY                               0.34
``four_quadrants``      16 (each)   0.88       XY                               0.32
``lshape``              36          1.77       XY                               0.46
``lshape``              28          2.00       X first, Y first to SE           1.20
``sixteen``             4 (each)    0.30       XY                               0.20
``bypass_router_3_3``   31          1.68       X first, Y first to SE and SW    1.08
``bypass_router_3_3``   32          1.70       XY                               0.62
======================  ==========  =========  ===============================  =============

Up*/Down* routes meet near the root, while the turn models spread them over
the rows and columns. A link carries one flit per cycle, so three partitions
still cannot take the full 0.3. In the 48-tile partition of ``two_part`` the
heaviest link is (2,0) to (3,0). It carries the row 0 sources west of it to
every member from column 3 on, and the sources above them that turn east in
row 0. The partition can take about 0.26 flits per member per cycle. Note that
no routing brings it below 0.82, because the 32 members west of column 4 send
512 of its routes to the 16 members east of it over four links. The 28-tile
partition of ``lshape`` cannot go below 1.07, because its 12 members above row
1 reach the other 16 over two links. Under XY on the whole mesh the heaviest
link carries 0.61.

Limits
------

The LBDR routing function has one deroute port per router, and it never looks
at the input port. Some shapes are therefore out of its reach, and these take
tree routing:

* A partition where two destinations in one quadrant need different first
  moves. For example, in the 13-tile path partition from (1,0) with the west
  arm (0,0), (0,1), (0,2), (1,2) and the east arm (2,0), (3,0), (3,1), (3,2),
  (3,3), (3,4), (2,4), (1,4), the tiles (1,2) and (1,4) are both due north of
  (1,0) but can be reached only through W and E.
* A partition that needs a deroute in two directions at one router, as in
  the snake of single rows joined at alternate ends.

The search is a heuristic, so a partition it hands to tree routing may still
have LBDR bits. Tree routing sends every packet through the lowest common
ancestor of its source and destination, so its paths can be longer than
minimal.

On the memory network, one bundle shared by M_REQ and M_RSP does not bypass
22 single router faults. For the cases examined in full, the detours that
avoid every U-turn all go round the failed router in one rotation and close a
ring of dependencies in M_RSP, while a detour in the other rotation sends
some responses back the way they came, because a router cannot tell a
detoured packet from one that passes by. These faults are bypassed with one
bundle per memory class, as described below. One domain partition of 63 tiles
around a failed interior router was not routed by LBDR, so the
``bypass_router_3_3`` case splits the domain network at row 4.

Bypass of a failed router
-------------------------

When the detour search finds no bits for a failed router away from the mesh
edges, ``route_memory`` tries the fixed ring detours of ``ynk_bypass.py``.
The memory network keeps XY everywhere except in the eight routers round the
failed one. Packets that meet the failed router in its row step one row up
or down at the router before it. Packets that meet it in its column are
derouted into a side column, one side below the failed row and the other
side above it. A single side column cannot serve both rows, because the far
side of the failed row is then reached from above and from below and would
need two deroute ports. The first ring whose walk routes every pair with no
dependency cycle is returned, and the checker confirms it as before.

The rings bypass the routers (1,1) and (6,1), which the search leaves. For
the other 22 faults both rings close a ring of dependencies in M_RSP round
the failed router.

One bundle per memory class
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every remaining fault is bypassed when M_REQ and M_RSP have their own
routing bundles, in MEM_ROUTE and MRSP_ROUTE. Requests then run XY and responses YX. Because every
controller sits in an edge column, both classes then cross the failed router
only in its own row, and the detour round it uses the rows above and below.
Next to an edge column, the responses for the edge router in the failed row
leave that row two columns early and pass two rows below the climb that the
west or east controllers use. The bundles are computed by ``class_routes`` in ``ynk_bypass.py``.

``route_memory_classes`` in ``ynk_configurator.py`` returns both bundles. It
tries the shared bundle first and writes it to both registers when it routes
every pair. Otherwise it takes the class bundles, scores each class on its own
bundle and raises ``Unroutable`` if either fails. The checker walks M_REQ on
MEM_ROUTE and M_RSP on MRSP_ROUTE and keeps a dependency graph per class.
The case ``bypass_router_1_3`` in ``dv/tests/cases`` uses two different
bundles.

Results
~~~~~~~

You run the single-fault sweep from the repository root with ``python3
dv/config/ynk_bypass.py``. It tries the class bundles for each fault that the
shared bundle leaves, and ``--shared-bundle`` turns that off. Each run takes
about a minute and a half.

==================================  ==============  ===========
Bit set                             Router faults   Link faults
==================================  ==============  ===========
shared memory bundle                42 of 64        112 of 112
one bundle per memory class         64 of 64        112 of 112
==================================  ==============  ===========

The shared bundle was not searched exhaustively, so the 22 router faults
(x from 1 to 6 in rows 2, 4 and 6, and x of 1 or 6 in rows 3 and 5) are not
proved to be out of its reach.
