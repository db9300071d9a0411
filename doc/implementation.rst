Implementation
==============

The mesh is synthesized hierarchically, and each unique module is built
once at full size. Router coordinates are input pins tied at the mesh
level, so the 64 routers reduce to two variants (with and without the M
port). Inside the router the port identity of each input unit is a pin tied
by the router in the same way, so one input unit serves the four mesh ports
and one serves L and M. The tile NI, the target NI and the configuration
fabric complete the set, and one tile (router, tile NI and configuration
node) is built as well. Every unit is synthesized with the stock OpenROAD
flow on ASAP7 and timed with OpenSTA at the slow corner (WC) against the
2.083 ns network clock.

Paths between modules at the top level are of two kinds:

* router-to-router links, which are registered at both ends (the
  transmitter's output register and the receiver's flit and sideband
  registers), so no logic path crosses a link;
* NI-to-router ports, where the NI's output register feeds the router's SA
  stage and the router's L or M output register is the NI's input register.

Timing each unit alone covers these paths only where the other end of the
port meets its budget (see Constraints). The tile run times the L port, the
NI reset and the node's configuration outputs as the internal paths they
are. Wire delay on the links is not timed.

Constraints
-----------

Every run reads ``syn/constraint.sdc``. The clock period is 2,083 ps with
50 ps of uncertainty. Every input and output other than the clock has a
maximum delay of 30% of the period (625 ps) and a minimum delay of 20 ps,
given against the neighbour clock described under Port clock. The
synthesis timing script (``syn/sta_synth.tcl``) makes the reset ports false
paths, because reset is not yet buffered before placement.

A port whose far end is a flop with no logic between carries that flop's
clock-to-output delay plus wire instead of the 30% budget, and a few inputs
are quasi-static. These inputs have a shorter maximum delay:

======================================== ========== =======================================
Inputs                                   Delay (ps) Far end
======================================== ========== =======================================
``l_ni_reset``, ``mp_ni_reset``          90         the tile's NI reset register, or
                                                    ``mp_ni_reset_reg`` (see below)
``cfg_route*``, ``cfg_link*``            90         active registers of the tile's node,
                                                    which change only at a commit
``link_present*``, ``coord_*``           90         tied at the top level
``nbr_export*``                          120        a neighbour's node register and one
                                                    AND with its failure and reset flops
``s_l_valid``, ``s_l_flit``, ``s_l_req`` 120        output registers of ``ynk_tni_inject``
``s_l_credit``                           120        ``credit_reg`` of ``ynk_tni_eject``
``s_mp_valid``, ``s_mp_flit``,           120        ``m_valid``, ``m_flit`` and ``m_req`` of
``s_mp_req``                                        ``ynk_xni_pack``
``s_mp_credit``                          120        ``m_rtr_credit`` of ``ynk_target_ni``
``cfg_drain_exclude``, ``drain_exclude`` 120        ``drain_exclude_reg`` of the tile's
                                                    node, or ``ni_exclude_reg``
``s_rtr_valid``, ``s_rtr_flit``,         120        the router's L or M output and credit
``s_rtr_credit``                                    registers
``link_failed`` of an input unit         120        ``failed_reg`` of the link transmitter
                                                    and receiver, through one OR
``s_flit``, ``s_req``, ``s_valid`` of    120        the NI output registers, the valid
the L and M input unit                              through one AND with the NI reset flop
``close`` of the L and M input unit      90         the NI reset flop
======================================== ========== =======================================

The 90 ps is about the clock-to-output delay of a flop at the slow corner,
and 120 ps is the limit for any port of this kind. Outputs keep the 30%
budget. No other exception is made, and a failing path is fixed in the RTL.

The target NI nodes sit in the configuration fabric, far from their tiles at
8x8. ``ynk_noc_top`` therefore loads two flops beside each target NI and its
router. ``mp_ni_reset_reg`` takes the controller reset ORed with drain exclude
and drives the router's M port, and ``ni_exclude_reg`` takes drain exclude
alone and drives the NI. Both load in the same cycle as the controller reset
register, so the NI and the M port enter a reset on the same edge and see an
exclusion together, one cycle after the node's register.

The router VC buffers are flop arrays by design, because the input unit
reads the head of every VC in the same cycle, which a 1R1W macro cannot do.
One input unit holds 7,075 bits, so the router configs raise
``SYNTH_MEMORY_MAX_BITS`` to 16,384. A link retry buffer stays under 4,096
bits. Every memory above 4,096 bits in the NIs goes through
``ynk_ram_1r1w``, and the NI configs define ``YNK_RAM_MACRO`` so that it maps
to ``fakeregfile_64x64`` macros.

Port clock
~~~~~~~~~~

Every port is launched or captured by a flop of the neighbouring block,
which sits behind a clock tree of its own. ``syn/constraint.sdc`` therefore
gives every input and output delay against a virtual clock (``clk_nbr``)
whose source latency is the clock insertion delay of that block. Before the
clock tree exists, ``clk`` carries the same figure as ideal latency, so
synthesis and placement see the full maximum budget and the 20 ps minimum
delay. After clock tree synthesis the flow propagates ``clk``, which
replaces its ideal latency with the tree's own, while the source latency of
``clk_nbr`` stays. The minimum delays then leave only the real hold margin.

You set the figure in ps with ``YNK_CLK_INSERTION`` in the environment of a
run, and without it the figure is 0. It must not exceed the smallest
insertion delay of the block on the other side of the ports, because every
picosecond above it makes the input hold checks optimistic. A block macro of
the router faces router flops that are clocked one tree of the macro later
than its clock pin, and a router faces other routers through its links.
``syn/pnr/config.mk`` gives each layout run its figure:

================ ============ ============================== ======================
Run              Latency (ps) Other side of the ports        Smallest at BC (ps)
================ ============ ============================== ======================
``input_mesh``,  80           router flops, one input unit   86.7
``input_lm``                  tree later
``link_tx``      50           router flops, one transmitter  65.0
                              tree later
``router``       50           routers, tile NI, target NI    65.0 (a neighbour's
                                                             link transmitter)
``tile_ni``      0            router, the tile's agent       none (the agent is not
                                                             laid out)
``target_ni``    0            router, the controller         none (the controller
                                                             is not laid out)
``mesh``         0            agents, controllers and the    none
                              APB host
================ ============ ============================== ======================

The NIs have not been laid out, so the router's 50 ps rests on their trees
being no smaller than a link transmitter's. ``syn/pnr_report.py`` prints the
smallest and largest insertion delay of each run beside its latency and
checks the latency against every block on the other side: the run's own
tree for the block runs of the router and for the router, the router's tree
for the NIs, and the trees of both NIs for the router. A block outside the
mesh counts as 0 ps. Each pair is checked in the report of the later
of its two runs in the order of ``make pnr``, which reads the figures of the
earlier run, and a missing or unreadable figure fails the report. A run
does not close when its latency exceeds an insertion delay that it is
checked against.

``syn/pnr/port_hold.sh <folder>`` checks the mechanism on the platform's
``gcd``. It builds the clock tree without timing repair and times the worst
input-to-register hold path twice, with a neighbour that has no tree and
with one whose tree has the measured insertion delay. It fails unless the
slack moves by exactly that delay:

======== ============== ================= =================== ===============
Corner   Insertion (ps) Hold, no tree     Hold, neighbour's   Hold endpoints
                        (ps)              tree (ps)           below zero
======== ============== ================= =================== ===============
SS       70.0           -104.0            -34.1               19
FF       35.3           -63.9             -28.6               27
======== ============== ================= =================== ===============

Synthesis
---------

You synthesize every unit, one after another, with::

    make synth

Each unit also has its own target:

=========================== ================================================
Target                      Unit
=========================== ================================================
``synth-router-m0``         full-size router without the M port
``synth-router-m1``         full-size router with the M port
``synth-tile-ni``           tile NI
``synth-target-ni``         target NI, CTRL_INDEX 0
``synth-cfg-fabric``        configuration fabric at 8x8
``synth-tile``              tile with the M port (router, tile NI and node)
``synth-tile-ni-small``     tile NI at the layout parameters
``synth-target-ni-small``   target NI at the layout parameters
``synth-pnr-router``        router at the layout parameters, without macros
``synth-pnr-mesh``          2x2 mesh at the layout parameters, without macros
=========================== ================================================

A run copies ``rtl/`` and ``syn/`` into ``$(BUILD)/synth/<unit>/src``
first, so edits made during the run do not reach it. The flow log is
``flow.log`` and the timing report is ``sta.log`` in the same folder. Set
``NUM_CORES`` to change the core count (2 by default).

=================== ============================================================
File                Contents
=================== ============================================================
syn/common.mk       platform, frontend and corners of every config
syn/router/         full-size router, ``ROUTER_HAS_M``
syn/tile_ni/        full-size tile NI, ``TILE_NI_PARAMS``
syn/target_ni/      full-size target NI, ``TARGET_NI_PARAMS``
syn/cfg_fabric/     configuration fabric at 8x8
syn/tile/           full-size tile, ``TILE_HAS_M``
syn/pnr/            layout parameters, block macros and the 2x2 mesh
syn/constraint.sdc  clock and port delays
syn/sta_synth.tcl   slow-corner report of a synthesized netlist
syn/synth_unit.sh   snapshot, flow and timing of one unit
syn/pnr_report.py   summary of each layout run
dv/gate/            gate-level tests
=================== ============================================================

Results
~~~~~~~

Each row below is the slow-corner timing of one target. Every path is
placed in one of four groups by where it starts and ends, and the worst
slack of each group is given in ns. The requirement is positive slack in
every group, with at least 0.15 ns on register-to-register paths before
placement. Cells and flops count leaf instances of the synthesized netlist,
so each macro is also one cell.

.. list-table::
   :header-rows: 1
   :widths: 24 10 8 7 7 7 7 30

   * - Target
     - Cells
     - Flops
     - Reg to reg
     - In to reg
     - Reg to out
     - In to out
     - RTL
   * - ``synth-router-m1``
     - 434,230
     - 60,578
     - +0.11
     - +0.17
     - +1.15
     - +1.25
     - 84a5fca
   * - ``synth-router-m0``
     - 372,435
     - 52,460
     - +0.10
     - +0.19
     - +1.09
     - +1.25
     - 85d1c41
   * - ``synth-tile-ni``
     - 135,638
     - 23,194
     - +0.25
     - +0.32
     - +0.86
     - +0.27
     - 85d1c41
   * - ``synth-target-ni``
     - 129,196
     - 14,658
     - +0.15
     - +0.10
     - +1.15
     - none
     - 85d1c41
   * - ``synth-pnr-mesh``
     - 1,139,593
     - 142,303
     - -0.50
     - +0.60
     - +0.67
     - none
     - 84a5fca

Both routers have no negative slack, and their total negative slack is 0,
but both fall short of the 0.15 ns margin wanted before placement.

=================== ============================== ================================
Target              Worst register path            Worst input path
=================== ============================== ================================
``synth-router-m1`` link-failure flop of the S     ``l_ni_reset`` (90 ps) into the
                    link receiver into its credit  same credit count, +0.169 ns
                    count, +0.107 ns
``synth-router-m0`` flit register of the W link    ``s_l_flit`` into the L input's
                    receiver into its sideband     lookahead ports, +0.193 ns
                    register, +0.095 ns
=================== ============================== ================================

The port paths from ``s_l_valid`` and ``cfg_drain_exclude`` are timed with
the 120 ps delay of their NI and node flops (see Constraints), because the
30% budget does not apply to them.

The whole 2x2 mesh at the layout parameters misses by 0.50 ns register to
register, with -401.5 ns of total negative slack. Its worst path starts at
the link-failure flop of a link receiver in router (0,1), passes the AND
that masks the exported connectivity bits (535 ps for a fanout of 102
before placement), and runs through the route compute of the neighbour's L
input, its drop and the allocator into the L input's VC mode. The budget of
``nbr_export`` in the router runs (120 ps) does not cover that fanout
before buffering.

The target NI meets the clock by +0.154 ns register to register, from the
grant unit's reclaim slot into an entry count, and by +0.105 ns from
``cfg_quota`` into the grant unit's wait counts. It has no path from an
input port to an output port.

The tile NI meets the clock by +0.253 ns register to register, inside the
transaction table's state, and its worst port paths start at ``fuse``,
which gates every ready through the NI reset (+0.266 ns to
``s_axi_awready``, +0.324 ns into the table state).

``make synth-cfg-fabric`` and ``synth-tile`` have not been run on the RTL
of this table, and the README gives their last figures. On two cores of a machine
shared with other builds, ``synth-router-m1`` ran for 13 minutes with a
peak of 1.5 GB, ``synth-router-m0`` for 10 minutes with 1.3 GB,
``synth-tile-ni`` for 5 minutes with 0.6 GB, ``synth-target-ni`` for
6 minutes with 0.6 GB, and ``synth-pnr-mesh`` for
1 hour 36 minutes with 3.6 GB.

Layout
------

``make pnr`` lays out the 2x2 mesh with its interfaces hierarchically, in
three levels. The router's input units and link transmitters are hardened
as macros first, the router is hardened from them, and the tile NI and the
target NI are hardened alone. Last, the mesh (``ynk_noc_top`` at
``MESH_X`` and ``MESH_Y`` of 2, with four tile NIs and two target NIs) is
placed and routed from the router and NI abstracts. Every run reads
``syn/pnr/config.mk`` and ``syn/constraint.sdc``, and ``PNR_TOP`` selects
the run:

=============== ===================== ==============================================
``PNR_TOP``     Top module            Run
=============== ===================== ==============================================
``input_mesh``  ynk_input_unit_mesh   input unit of the N, E, S and W ports
``input_lm``    ynk_input_unit_lm     input unit of the L and M ports
``link_tx``     ynk_link_tx_macro     link transmitter of every link
``router``      ynk_router            router with the M port from the three block
                                      macros, to its abstract
``tile_ni``     ynk_tile_ni           tile NI, to its abstract
``target_ni``   ynk_target_ni         target NI, to its abstract
``mesh``        ynk_noc_top           2x2 mesh from the router and NI macros, to
                                      the end
``all``                               the seven runs above in this order (default)
=============== ===================== ==============================================

The runs go one after another, because a layout can take 8 GB or more.
Each run uses ``PNR_CORES`` cores, which defaults to every core of the
machine (``nproc``), while ``NUM_CORES`` sets the synthesis targets only.
You run one part with, for example, ``make pnr PNR_TOP=input_mesh
PNR_CORES=4``. The router run reads the block abstracts and the mesh run
reads the router and NI abstracts from ``$(BUILD)/pnr/<run>/work``, so the
runs that they read must have finished first. When one of those abstracts
is missing, the run does not start the flow. It prints a ``FAILED without
starting`` line that names the runs to make first, and ``make pnr`` goes on
with the next run and fails at the end. The router and mesh runs must run
alone on the machine.

After each run ``syn/pnr_report.py`` prints its cells (every instance but
fillers, with macros and tap cells), area and utilization, the worst setup
slack and total negative slack at WC, the worst hold slack and total
negative slack at BC, the other two worst slacks, the power at WC, the DRC
and antenna counts after detailed routing, the signal nets and how many of
them are unrouted, and the clock insertion delays. A run closes when all
four worst slacks are zero or positive, the DRC, antenna and unrouted counts
are zero and its neighbour latency passes the check of Port clock. The script
fails when a report or a figure is missing or cannot be parsed, or when the
violations listed in ``5_route_drc.rpt`` differ in number from the
detailed-route metric.

The per-corner figures and the net counts come from
``syn/pnr/corners.tcl``, which the flow runs after its final report,
because the flow's own reports give the worst slack over both corners only
and count no unrouted net. A signal net with two or more pins is unrouted
when it has no wire in the final layout. ``6_nets.rpt`` in the run's
reports gives both counts and lists each unrouted net. An open in a routed
net is not counted there, because the detailed router checks the
connections of every net after each pass and stops the run on an open.

Block macros
~~~~~~~~~~~~

The flow finds a macro by module name. The input unit takes its port
identity (``in_port``) as a pin, and only ``LT_PICK`` (a link stage or
none) tells the mesh inputs from L and M. Each input unit run therefore
synthesizes ``syn/pnr/ynk_pnr_input.v``, a wrapper that takes its module
name from the ``YNK_PNR_INPUT`` define and its ``LT_PICK`` from the run.
The link transmitter run synthesizes ``syn/pnr/ynk_pnr_link_tx.v`` in the
same way. In the router run, ``syn/pnr/router_macros.tcl`` gives each
elaborated input unit and transmitter the name of its macro and makes it a
black box, and the tied ``in_port`` of each input unit stays on the macro
pin. The rest of the router is flattened, because the flow's pass that
keeps large modules needs a size for every black box.

The runs are chained by ``make pnr`` rather than by the flow's ``BLOCKS``
variable, because with two corners the flow writes one abstract library per
corner (``ynk_router_WC.lib`` and ``ynk_router_BC.lib``), while ``BLOCKS``
expects a single typical library. A parent run lists the WC libraries for
setup and the BC libraries for hold. In the mesh synthesis the router and
the NIs are black boxes, and ``syn/pnr/blocks.tcl`` removes the parameters
of their instances before the netlist is written, because OpenROAD reads no
parameter on a macro instance. Every instance takes the macro built with
the values of ``syn/pnr/config.mk``.

Each level has its own power grid:

================ ============================== =====================================
Runs             Grid                           Top straps and pins
================ ============================== =====================================
router blocks,   platform's grid for a block    M5, with a ring on M4 and M5
NIs
router           platform's grid for blocks     M6, with straps on M5 and M6 over
                 with macros                    the block macros
mesh             ``syn/pnr/pdn_mesh.tcl``       M7 over the router, M6 over the NIs
================ ============================== =====================================

The router grid ends on M6, so ``syn/pnr/pdn_mesh.tcl`` adds M7 straps and
a ring on M6 and M7, and connects the router macro from M6 to M7 and the NI
macros from M5 to M6.

An abstract obstructs every layer on which its block routes, so each block
routes only below the straps of its parent. The input units, the link
transmitter and both NIs route on M2 to M5, and the router on M2 to M6
(``MAX_ROUTING_LAYER`` in ``syn/pnr/config.mk``). The router and mesh runs
keep 2 um between core and die (``CORE_MARGIN``), because their core ring
needs about 1.7 um.

Floorplan and repair
~~~~~~~~~~~~~~~~~~~~

Every run repairs hold after clock tree synthesis and again after global
routing. The inputs that face a block outside the mesh are credited no clock
tree, so each needs about 300 ps of added delay at WC. The tile NI has about
5,400 such endpoints and takes about 7,000 hold buffers, more than the
resizer's default cap of 20% of the instances, so
``syn/pnr/hold_repair.tcl`` lifts that cap in both repairs of every run.

The router and mesh runs keep 10 um around every macro
(``MACRO_PLACE_HALO``). With the platform's 2 um the macro placer sets the
macros on the die edge, and the buffers of the ports beside them cannot be
legalized. The router runs at 45% utilization to leave room for the halos.
The tile NI runs at 40% utilization with a placement density of 0.50 and
three tracks between pins, because at 55% its hold buffers leave M2 to M5
congested after global routing.

Reduced configuration
~~~~~~~~~~~~~~~~~~~~~

The reduced parameters are set once, at the top of ``syn/pnr/config.mk``,
and every run takes them from there. Header fields keep their full width, so
route compute, the partition check, the CRC-16 and the sideband are the
product's logic.

================ ============== ==================================================
Parameter        Reduced value  Reason
================ ============== ==================================================
``HAS_M``        1              the 6x6 router has every port kind
``FLIT_WIDTH``   192            the narrowest width that holds the memory header
                                (``YNK_HM_W``), and one width serves a whole mesh
``VC_DEPTH``     2              as in the router proof
``RETRY_DEPTH``  4              as in the router and link proofs
``DATA_WIDTH``   64             a line is still two data flits, and the header
                                keeps every field whole
``ADDR_WIDTH``   40             the product's
``TNI_ENTRIES``  8              NI runs and mesh run
``XNI_ENTRIES``  8              NI runs and mesh run
================ ============== ==================================================

At 8 entries every NI line RAM is under 4,096 bits, so both NIs stay in
flops without macros.

Each run must finish within about four hours, so each stays under about
40,000 cells besides its macros. The blocks come to these sizes at the
layout parameters, as standard cells of the netlist at the floorplan and
flops of the synthesized netlist:

=================== ============== ======= ==========================================
Run                 Cells          Flops   Source of the figure
=================== ============== ======= ==========================================
``input_mesh``      26,671         2,670   floorplan of ``make pnr PNR_TOP=input_mesh``
``input_lm``        27,103         2,648   floorplan of ``make pnr PNR_TOP=input_lm``
``link_tx``         9,083          1,298   floorplan of ``make pnr PNR_TOP=link_tx``
``router``          22,109                 floorplan of ``make pnr PNR_TOP=router``,
                                           besides its 10 macros
``tile_ni``         44,352         8,817   floorplan of ``make pnr PNR_TOP=tile_ni``
``target_ni``       36,383         5,730   floorplan of ``make pnr PNR_TOP=target_ni``
``mesh``            40,363         6,737   synthesis of the mesh run with the blocks
                                           as black boxes, earlier RTL
=================== ============== ======= ==========================================

The tile NI is above the guide by about a tenth, and it is laid out whole.

The reduced runs do not show:

* the full 256-bit datapath with five-flit VCs and an eight-entry retry
  buffer, which is timed only before placement, by ``make synth``;
* the router without the M port. The mesh places the router with the M
  port at all four tiles, because the flow maps every instance of a module
  to one macro by name. At tiles (0,0) and (1,0) the M port of the macro is
  held in reset, as the mesh ties it;
* the allocation stage as one placed block. Its path runs from an input
  unit's request through the allocator and back into an input unit's pop,
  credit return and sideband load, so it crosses the input unit macro twice
  in a cycle. Only the router run times that path as a whole;
* the 8x8 configuration fabric and its wire lengths across the die.

Results
~~~~~~~

The three block runs of the router and the target NI close, each laid out
with ``make pnr PNR_TOP=NAME`` on 7d3dd87 and routed on M2 to M5. Wall time
and peak memory are those of ``/usr/bin/time -v`` around the make target on a
machine shared with other runs. Slack is in ps:

=============================== ============ ============== ============ =============
Figure                          ``link_tx``  ``input_mesh`` ``input_lm`` ``target_ni``
=============================== ============ ============== ============ =============
Cores                           2            3              3            2
Neighbour latency               50 ps        80 ps          80 ps        0 ps
Cells                           10,814       28,583         28,875       41,586
Utilization                     62.7%        58.2%          57.9%        60.7%
Worst setup slack at WC         +162         +16            +39          +52
Worst hold slack at BC          +1.5         +1.5           +1.5         +1.0
Worst hold slack at WC          +43          +48            +51          +54
Worst setup slack at BC         +508         +433           +446         +574
Power at WC                     2.83 mW      3.43 mW        5.52 mW      6.51 mW
DRC, antenna, unrouted nets     0, 0, 0      0, 0, 0        0, 0, 0      0, 0, 0
Clock insertion at BC (ps)      65.0 to 80.6 86.7 to 108.2  86.7 to      103.7 to
                                                            108.2        131.7
Wall time                       34 minutes   83 minutes     90 minutes   177 minutes
Peak memory                     3.3 GB       7.7 GB         8.4 GB       10.9 GB
=============================== ============ ============== ============ =============

The ``router`` and ``tile_ni`` runs do not close and the ``mesh`` run has not
been made, as the known issues list. The target NI report also checks the
router's latency against the target NI tree, which needs the router's final
report, so ``make pnr`` still counts the target NI run as failed.

The L and M input unit takes ``s_flit`` and ``s_req`` with the flop-driven
delay of the router's L and M ports, and ``s_valid`` with one AND more,
because the router wires them straight from those ports
(``YNK_NI_FED_INPUTS`` in ``syn/pnr/config.mk``).

Gate-level tests
----------------

``make gate-pnr-mesh`` reads the netlist of ``make synth-pnr-mesh`` (the
whole 2x2 mesh at the layout parameters, with the routers and NIs
synthesized in it) with the ASAP7 RVT cell models and ``empty.v`` in
Icarus, with every flop unknown at time 0. The testbench
(``dv/gate/tb_gate_mesh.sv``) holds ``rst_n`` low for one clock edge, with
the tile and controller resets released and every fuse clear, and checks:

* that the control outputs are unknown before the first edge, which shows
  that the cell models start from X;
* that no valid output is high in reset;
* that every control output is known in every cycle after reset (the AXI
  valid and ready bits of every tile and controller port, the stream valid
  and ready bits, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq``);
* the top-level smoke test at the layout data width. Tile 0 writes one
  64-byte line of controller 0 as an INCR burst of eight 8-byte beats and
  reads it back. The controller ports are served by a memory in the
  testbench, and every read beat must return the written data with OKAY
  and the right ID, with RLAST on the eighth beat only.

``make gate-pnr-router`` does the reset check alone on the router netlist of
``make synth-pnr-router``. Each of its four links is looped back into its own
port, so every receiver sees what a neighbour's transmitter drives after
reset, a low valid and a payload that stays unknown until the first
heartbeat. The testbench also checks that no looped link fails.

``make gate-cfg-fabric``, ``make gate-target-ni`` and ``make gate-tile-ni``
make the same check on three units, whose netlists Icarus compiles in
seconds. They read the netlists of ``make synth-cfg-fabric-small`` (the
configuration fabric of the 2x2 mesh), ``make synth-target-ni-small`` and
``make synth-tile-ni-small`` (both NIs at the layout parameters).
The fabric test holds the event code and data inputs unknown while their
valid is low, writes and reads back one global and one node register over
APB, and logs one router event, which must raise ``irq``. The target NI test
takes one line write and one line read from the router side, serves them
from a memory and checks the response packets and the read data. The tile
NI test drives every idle input with an unknown payload, acts as the router
and the controller on the L port, writes and reads one line, resets the NI
alone in the middle of a second write, and writes and reads again.

=================== ======================== ========= ======================
Test                Netlist                  Cells     Result
=================== ======================== ========= ======================
gate-cfg-fabric     synth-cfg-fabric-small   40,161    pass, 833 cycles known
gate-target-ni      synth-target-ni-small    36,079    pass, 631 cycles known
gate-tile-ni        synth-tile-ni-small      48,792    pass, 399 cycles known
gate-pnr-router     synth-pnr-router         226,840   pass, 200 cycles known
=================== ======================== ========= ======================

Note that reset state is written as flat vectors, not arrays. The synthesis
front end maps an array as a memory, whose reset becomes one more write port,
and such a netlist can stay X through a one-cycle reset.

Icarus compiles the mesh netlist of 84a5fca (1,139,593 cells) in about two
minutes, and the simulation holds 4.1 GB. The run fails. Tile 0 takes the AW
beat but never raises ``s_axi_wready``, so the write waits out five
3,000-cycle time-outs, and the run was stopped at cycle 15,800 after 61
minutes. The unknown ``irq`` of that run came from the target NI, which
``make gate-target-ni`` reproduces on that RTL and passes on the current
one. The mesh netlist has not been run on the current RTL (see the known
issues). With ``RESET_CYCLES`` and ``WAIT_CYCLES`` (``-P`` parameters of the
testbench) you can lengthen the reset and the wait for each handshake.
