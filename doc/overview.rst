Design overview
===============

Yankton-NoC connects the 64 tiles of a cloud processor with each other and
with eight memory and I/O controllers. It is an 8x8 mesh of routers, one per
tile, with 256-bit links. A tile network interface (tile NI) at every router
turns the tile's AXI4 and AXI4-Stream traffic into packets, and a target
network interface (target NI) at eight edge routers turns packets into AXI4
bursts for its controller. One clock (480 MHz) and one synchronous reset drive
the whole block, and you reach its configuration and fault log through an
APB4 port.

The mesh can be split into up to 16 partitions of any connected shape, one per
tenant. Coherence traffic never leaves its partition, snoops reach the members
of the snooper's partition and no other tile, and one tenant's congestion does
not slow another. Every partition shares the controllers, with per-partition
quotas and token buckets. Your firmware can repartition the mesh under load,
and the network keeps working around one dead link or router and around
fused-off tiles.

Topology
--------

Tile (x, y) has x growing east and y growing north, so (0,0) is the south-west
corner. Its tile number, which is also its router's node number, is
y × 8 + x. Each router has the mesh ports N, E, S and W and the tile port L,
and a router that hosts a controller has a sixth port M. Controllers sit on the
odd rows of the west and east edges, four on each side, and memory is
line-interleaved over them. Mesh ports that face the die edge are not
connected.

The RTL is generic in ``MESH_X`` and ``MESH_Y``, so the same code builds the
2x2 mesh of the proofs and of ``make pnr``. Router coordinates are input pins
tied at the mesh level, so synthesis sees two router variants, with and without
M.

Classes and networks
--------------------

Traffic travels in five classes, each with its own virtual channel (VC) on
every port and its own queues in every NI, on two virtual networks.

.. list-table::
   :header-rows: 1
   :widths: 12 12 44 32

   * - Class
     - Network
     - Carries
     - Routing
   * - C_REQ
     - domain
     - coherence requests between tiles
     - LBDR, domain bits
   * - C_SNP
     - domain
     - snoop broadcasts
     - partition spanning tree
   * - C_RSP
     - domain
     - coherence responses and snoop acks
     - LBDR, domain bits
   * - M_REQ
     - memory
     - read and write requests to a controller
     - LBDR, memory bits
   * - M_RSP
     - memory
     - read data, write acks, RETRY and GRANT
     - LBDR, memory bits

The domain network never leaves a partition. The memory network routes XY in a
healthy mesh and follows reprogrammed turn bits around a failed link or router.
Memory-network VCs win arbitration over domain-network VCs, so memory traffic
that crosses another partition is not slowed by that partition's coherence
congestion, and a domain request that has waited for the ARB_CFG starvation
bound wins once.

Packets
-------

A packet is a header flit and up to two 256-bit data flits, so a 64-byte line
travels as three flits. Routers read only the control and route fields below
the payload. The header payload holds what the NIs need end to end, such as
opcode, address, transaction tag with its reset epoch, AXI attributes, byte
enables, or the stream's TID, TUSER, TDEST and TKEEP. An NI starts a packet only when
every flit of it is in the NI, so a packet never waits in the network for data
from an agent or controller. The interface chapter gives every field.

Router pipeline
---------------

A hop takes three cycles at zero load.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - LT
     - The flit crosses the link from the upstream output register. Its
       sequence number is checked, its route fields are decoded, and each
       input port picks one VC against registered credit and ownership state.
   * - SA
     - The CRC-16 check runs alongside VC allocation, output arbitration and
       lookahead route compute for the next router. A bad CRC cancels the
       grant, the FIFO write and every credit and ownership update.
   * - ST
     - VC FIFO read, crossbar, CRC-16 generation, and write into the retry
       buffer, which is also the output queue.

Each input port has five VC FIFOs of five flits. The allocator is separable
and input first, with round-robin arbiters and age escalation (ARB_CFG),
speculative switch requests for heads, and one grant per output per cycle.
A snoop broadcast takes each port of its tree with credits for the whole
packet, and one broadcast acquires per router per cycle, the oldest snoop
head among those that can take a port in that cycle first.
Credits return at the downstream grant, so the credit loop is five cycles and
a VC streams at full rate. The L and M ports have no link stage and no CRC.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Chapter
   * - router (input unit, route compute, allocator, crossbar, output unit)
     - `router <router.rst>`__
   * - link layer (CRC, sequence, ack and nack, go-back-N retry, failure)
     - `link layer <link.rst>`__, `link models <link_model.rst>`__
   * - tile NI (AXI4 slave, streams, broadcast unit, token bucket)
     - `tile NI <tile_ni.rst>`__, `AXI side <tile_ni_axi.rst>`__
   * - target NI (AXI4 master, quotas, RETRY and GRANT)
     - `target NI <target_ni.rst>`__
   * - partition controller, configuration nodes and trees, fault log
     - `configuration <config.rst>`__, `configurator <configurator.rst>`__

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Item
     - Figure
   * - hop at zero load (LT, SA, ST)
     - 3 cycles
   * - tile NI, AR handshake to header flit in its output register
     - 4 cycles or fewer
   * - (0,0) to (7,7): 15 routers at 2 cycles, 14 links at 1, and the M
       port into the target NI at 1
     - 45 cycles
   * - AR handshake at (0,0) to header in the target NI at (7,7)
     - 49 of the 50 cycles allowed
   * - target NI, header in its input register to ARVALID
     - 4 cycles or fewer
   * - credit loop, grant to reuse of the credit
     - 5 cycles
   * - link ack loop
     - 5 cycles, 8-entry retry buffer
   * - clock
     - 2.083 ns at the ASAP7 slow corner, about 19 gate levels
   * - SA stage
     - about 17 levels
   * - LT stage
     - about 16 levels
   * - router flops, VC and retry buffers included
     - about 48,000 (5 ports) and 55,000 (6 ports)
   * - reconfiguration under load, worst case of the drain budget
     - 1,875 of the 2,000 cycles allowed
   * - snoops at saturation of a 64-member partition, busiest tree link
     - about 2,520 cycles, within the 4,096-cycle reset snoop timeout

The SA and LT stages and the upstream sideband path are the ones to watch in
``make synth``. The reconfiguration bound holds below snoop saturation of a
64-member partition, because draining C_SNP at saturation alone takes longer
than 2,000 cycles. VC depth, retry depth, NI entries, ``FLIT_WIDTH``,
``DATA_WIDTH`` and ``ADDR_WIDTH`` are parameters, so the proofs use two-flit
VCs and ``make pnr`` runs a reduced configuration.

Later work
----------

Clock-domain crossing in the NIs, adaptive routing with an escape VC,
end-to-end data protection, per-partition performance counters with a trace
port, and power gating of idle router regions are later work.
