Implementation
==============

The mesh is synthesized hierarchically, and each unique module is built
once at full size. Router coordinates are input pins, so the 64 routers
reduce to two variants (with and without the M port). The tile NI, the
target NI and the configuration fabric complete the set, and one tile
(router, tile NI and configuration node) is built as well. Every unit is
synthesized with the stock OpenROAD flow on ASAP7 and timed with OpenSTA at
the slow corner (WC) against the 2.083 ns network clock.

Paths between modules at the top level are of two kinds:

* router-to-router links, which are registered at both ends (the
  transmitter's output register and the receiver's flit and sideband
  registers), so no logic path crosses a link;
* NI-to-router ports, where the NI's output register feeds the router's SA
  stage and the router's L or M output register is the NI's input register.

Timing each unit alone covers these paths only where the other end of the
port meets the 30% port budget. The tile run times the L port, the NI reset
and the node's configuration outputs as the internal paths they are, so it
is the figure that counts for them. Wire delay on the links is not timed.

Running synthesis
-----------------

You run every unit, one after another, with::

    make synth

Each unit also has its own target (``synth-router-m0``, ``synth-router-m1``,
``synth-tile-ni``, ``synth-target-ni``, ``synth-cfg-fabric``, ``synth-tile``).
``synth-tile-ni-small`` and ``synth-target-ni-small`` build both NIs at the
reduced width and sizes of the layout (see Layout).
A run copies ``rtl/`` and ``syn/`` into ``$(BUILD)/synth/<unit>/src`` first,
so edits made during the run do not reach it. The flow log is ``flow.log``
and the timing report is ``sta.log`` in the same folder. Set ``NUM_CORES`` to
change the core count (2 by default). The tile is the longest run (see
Results).

=================== =============================== ==================================
File                Used by                         Contents
=================== =============================== ==================================
syn/common.mk       every config                    platform, frontend and corners
syn/router/         ``synth-router-m0``, ``-m1``    full-size router, ``ROUTER_HAS_M``
syn/tile_ni/        ``synth-tile-ni``, ``-small``   tile NI, ``TILE_NI_PARAMS``
syn/target_ni/      ``synth-target-ni``, ``-small`` target NI, CTRL_INDEX 0, ``TARGET_NI_PARAMS``
syn/cfg_fabric/     ``synth-cfg-fabric``            configuration fabric at 8x8
syn/tile/           ``synth-tile``                  full-size tile, ``TILE_HAS_M``
syn/pnr/            ``synth-pnr-router``, ``pnr``   reduced blocks and 2x2 mesh
syn/constraint.sdc  every run                       clock and port delays
syn/sta_synth.tcl   every synthesis run             slow-corner report
syn/synth_unit.sh   every target                    snapshot, flow and timing of a unit
syn/pnr_report.py   ``pnr``                         layout summary of each run
dv/gate/            ``gate-pnr-router``             gate-level reset check
=================== =============================== ==================================

Constraints
-----------

The clock period is 2,083 ps with 50 ps of uncertainty. Every input and
output other than the clock has a maximum delay of 30% of the period
(625 ps) and a minimum delay of 20 ps. Before placement the reset ports are
false paths, because reset is not yet buffered.

Some inputs are driven straight from a flop in the tile, or are tied at
the top level, and carry a shorter maximum input delay in place of the port
budget:

=================================== ========== ==========================================
Inputs                              Delay (ps) Reason
=================================== ========== ==========================================
``l_ni_reset``, ``mp_ni_reset``     90         driven by the tile's NI reset register
``cfg_route*``, ``cfg_link*``       90         active registers of the tile's node
``link_present*``, ``coord_*``      90         tied at the top level
``nbr_export*``                     120        a neighbour's node register and one AND
=================================== ========== ==========================================

The 90 ps is about the clock-to-output delay of a flop at the slow corner.
The tile run times ``cfg_route`` and ``cfg_link`` as the internal paths they
are.

The router VC buffers are flop arrays by design, because the input unit
reads the head of every VC in the same cycle, which a 1R1W macro cannot do.
One input unit holds 7,075 bits, so the router configs raise
``SYNTH_MEMORY_MAX_BITS`` to 16,384. A link retry buffer stays under 4,096
bits. Every memory above 4,096 bits in the NIs goes through
``ynk_ram_1r1w``, and the NI configs define ``YNK_RAM_MACRO`` so that it maps
to ``fakeregfile_64x64`` macros.

Results
-------

Each row below is the slow-corner timing of one target, and every path is
placed in one of four groups by where it starts and ends: register to
register, input port to register, register to output port and input port to
output port. The requirement is positive slack in every group, with at least
0.15 ns on register-to-register paths before placement. Cells and flops
count leaf instances of the synthesized netlist, so each macro is also one
cell. Slack is in ns.

.. list-table::
   :header-rows: 1
   :widths: 22 9 7 6 7 7 7 7 18

   * - Unit
     - Cells
     - Flops
     - Macros
     - Reg to reg
     - In to reg
     - Reg to out
     - In to out
     - Target
   * - ynk_router, HAS_M 0
     - 376,655
     - 52,309
     - 0
     - +0.10
     - -0.36
     - +1.10
     - +1.25
     - ``synth-router-m0``
   * - ynk_router, HAS_M 1
     - 428,513
     - 60,478
     - 0
     - +0.01
     - -0.42
     - +1.12
     - +1.25
     - ``synth-router-m1``
   * - ynk_tile_ni
     - 135,862
     - 23,172
     - 12
     - +0.53
     - +0.31
     - +0.86
     - +0.25
     - ``synth-tile-ni``
   * - ynk_target_ni, CTRL_INDEX 0
     - 107,947
     - 14,269
     - 22
     - +0.47
     - +0.19
     - +1.15
     - none
     - ``synth-target-ni``
   * - ynk_cfg_fabric, 8x8
     - 817,635
     - 107,878
     - 0
     - +1.11
     - +0.55
     - +0.89
     - +0.40
     - ``synth-cfg-fabric``
   * - ynk_tile, HAS_M 1
     - 587,347
     - 85,196
     - 12
     - +0.03
     - -0.40
     - +0.72
     - +0.58
     - ``synth-tile``

Both router rows and the tile row were run on the current RTL. In the tile
the worst register path (+0.03 ns) starts at the VC count of the router's L
input and forms its request, and every negative
port path starts at ``s_mp_valid``, which comes from the target NI outside
the tile with the 625 ps port delay, and ends in the credit count and the
sideband register of a link receiver (-0.40 ns). The tile NI,
target NI and fabric rows were run before the fuse strap was taken to the
tile NI through the tile's NI reset register. That change is in the tile
wrapper only, so the RTL of those units is the same. Their runs also gave
``coord_x`` and ``coord_y`` the 625 ps port delay, which ``syn/constraint.sdc``
now replaces with the quasi-static 90 ps. The target NI has no path from an
input port to an output port. Only setup at the slow corner is reported,
because hold and the fast corner need the clock tree of a layout run.

On two cores of a machine shared with other builds, ``synth-router-m0`` ran
for 21 minutes with a peak of 1.1 GB, ``synth-tile-ni`` for 29 minutes with
0.6 GB, ``synth-target-ni`` for 7 minutes with 0.5 GB, ``synth-tile`` for
40 minutes with 1.7 GB and ``synth-cfg-fabric`` for 71 minutes with 2.7 GB.
The fabric holds the 64 configuration nodes, and each is synthesized as its
own module. The tile is about the router with the M port and the tile NI
added together.

The router that builds every SA request from registers was timed twice.
The first run is the RTL as that change left it. The second adds the four
changes listed under Critical paths, and its SDC gives the tied coordinate
inputs the quasi-static delay. Slack is in ns.

============================ ============ ========== ========== ========== ==========
Target                       RTL          Reg to reg In to reg  Reg to out In to out
============================ ============ ========== ========== ========== ==========
``synth-router-m1``          first        -0.62      -0.54      +0.35      +0.43
``synth-router-m1``          second       +0.07      -0.36      +0.99      +1.25
``synth-router-m1``          age grades   +0.01      -0.42      +1.12      +1.25
``synth-router-m0``          first        -0.48      -0.61      +0.51      +0.59
``synth-router-m0``          second       +0.10      -0.36      +1.10      +1.25     
============================ ============ ========== ========== ========== ==========

Total negative slack of ``synth-router-m1`` went from -485 ns to -156 ns,
and every path with negative slack in the second run starts at an input
port with the 625 ps port delay.

The age grades of M_REQ heads (see the router chapter) were timed once
more with ``synth-router-m1``. The rank key of the output arbiters grows
from 5 to 8 bits. The worst register path ends at the sideband register
and credit count of a link receiver, which the grant loads, with 6 ps of
slack where the second run had 70 ps. The worst input path ends there too.
Total negative slack came to -220 ns.
``synth-router-m0`` has not been run on that RTL, and its row above is from
the second run.

Critical paths
~~~~~~~~~~~~~~

Router
   The allocation stage is arranged so that each late signal meets the
   logic near its end:

   * Link failure reaches the output unit's sink through a register, and a
     closing input synthesizes its error tail from ``closing_reg``. Both
     start one cycle after the event.
   * Every input unit forms its request from registers (see the router
     chapter), and the grant is the only late signal into the pop, the
     credit return and the sideband register.
   * The allocator compares the request keys once and shares the result
     among the output arbiters.
   * The output unit forms each credit count with and without the grant
     from registers and the returned credits, and the grant picks one.
   * Each CRC-8 instance of the link receiver carries ``keep_hierarchy``,
     because otherwise synthesis shares one XOR tree behind the credit
     select and puts the CRC-8 back on the grant path.

   In the first run both router variants missed by about 0.5 ns for one
   reason. The router masked its own C bits with the failed links in one
   gate per bit and fed the result to the route compute of every input
   (188 gate inputs at the M router). That gate took 0.9 ns before
   placement, and the worst register path of ``synth-router-m1`` ran from a
   link-failure register through it, the L input's request, an output
   arbiter and another input's credit return into its sideband register
   (-0.62 ns). The worst register path of ``synth-router-m0`` crossed the
   same gate (-0.48 ns). With that gate left out of the timing graph
   (``set_disable_timing`` in OpenSTA on the ``synth-router-m1`` netlist),
   the worst register path started at the L input's VC read pointer, read
   the VC head and ran the head's route compute to decide the drop of an NI
   arrival, and ended in the L input's VC count through the cancel and the
   allocator (-0.14 ns). The worst port path was the same drop started at
   ``s_mp_flit`` (-0.48 ns). The worst port path of ``synth-router-m0`` is
   that drop started at ``s_l_flit`` (-0.61 ns).

   The second run has four changes. Every input unit masks its own copy of
   the C bits. The L and M inputs check the drop of an NI arrival for every
   output port at once from the NI flop and select it by the one-hot port,
   and that drop enters the cancel in its last AND-OR. The link receiver
   applies the credit as a change word through one AND and one XOR level.
   The ST select is loaded in every cycle, off the grant.

   In the second run of ``synth-router-m1`` the worst register path starts
   at an M input's VC count, forms that input's request (0.68 ns), crosses
   an output arbiter (0.64 ns),
   becomes the N input's credit return (0.38 ns) and ends in the credit
   count of the N link receiver (0.24 ns), with 0.07 ns to spare. The worst
   port path is the same path started at ``s_mp_valid`` with the 625 ps
   port delay (-0.36 ns). On this path the M input's choice between its
   held pick and the NI arrival drives about 70 gate inputs through a chain
   of four ``BUFx2`` cells, which costs about 0.3 ns before placement.

   In the second run of ``synth-router-m0`` the worst register path is the
   same kind of path from the L input's VC count into the sideband register
   of the E link receiver (+0.10 ns), and the worst port path starts at
   ``s_l_valid`` (-0.36 ns).

Tile NI
   The worst register path runs from the splitter's packet address register
   through the transaction table's line match over 64 entries and back into
   the splitter's ready, and ends at the intake's ``order_reg``. The worst
   port paths start at ``fuse``, which gates every ready through the NI
   reset, and end at ``s_axi_awready`` (+0.25 ns) and in the transaction
   table state (+0.31 ns). The line RAMs map to 12 ``fakeregfile_64x64``
   macros.

Tile
   The NI gates its L port valid with its own reset, ``rst_n && tile_rst_n
   && !fuse``, and that term reaches the gate through the reset buffer tree
   of the whole NI (about 0.35 ns). The worst register path therefore
   starts at the tile's NI reset register, passes this gate into the
   router's L input and continues through the router's allocation stage
   (-0.45 ns, on the RTL before the SA requests were built from registers).
   On the current RTL, where the router takes its L and M requests from the
   NI request bundle, that path is gone. The worst register path forms the
   L input's request from its VC count (+0.03 ns), and every negative port
   path starts at ``s_mp_valid`` (-0.40 ns).
   Every path that ends at an AXI or stream port meets the clock.

Configuration fabric
   Every group meets the clock. The worst port path is combinational in a
   node, from the NI's tile index (``tni_rsp_tile``) through the 64-entry
   tree-number table to ``tni_rsp_num`` (+0.40 ns). In the tile this lookup
   runs from an NI register to the NI's injection register, so
   ``synth-tile`` times it as an internal path.

Target NI
   The read data sits in three 64-row RAMs of 256 bits behind
   ``ynk_ram_1r1w`` (see the target NI chapter), so the unit holds 22
   ``fakeregfile_64x64`` macros, 12 for read data and 10 for write data.
   With the read data in flops (32,768 bits) it was 267,899 cells and
   44,362 flops. The worst register path and the worst port path both end
   in the grant unit's wait counts. The register path starts at a
   partition count, and the port path starts at ``cfg_quota`` with its
   625 ps input delay.

Layout
------

``make pnr`` lays out the 2x2 mesh with its interfaces hierarchically, in
three levels. Each of the six input units of the router is hardened as a
macro in a run of its own. The router is then hardened from them, and the
tile NI and the target NI are hardened alone. Last, the mesh
(``ynk_noc_top`` at ``MESH_X`` and ``MESH_Y`` of 2, with four tile NIs and
two target NIs) is placed and routed from the router and NI abstracts.
Every run reads ``syn/pnr/config.mk`` and ``syn/constraint.sdc``, and
``PNR_TOP`` selects the run:

=============== ==================== ================================================
``PNR_TOP``     Top module           Run
=============== ==================== ================================================
``input_n``     ynk_input_unit_n     input unit of the N port, to its abstract
``input_e``     ynk_input_unit_e     input unit of the E port, to its abstract
``input_s``     ynk_input_unit_s     input unit of the S port, to its abstract
``input_w``     ynk_input_unit_w     input unit of the W port, to its abstract
``input_l``     ynk_input_unit_l     input unit of the L port, to its abstract
``input_m``     ynk_input_unit_m     input unit of the M port, to its abstract
``router``      ynk_router           router with the M port from the six input
                                     unit macros, to its abstract
``tile_ni``     ynk_tile_ni          tile NI, to its abstract
``target_ni``   ynk_target_ni        target NI, to its abstract
``mesh``        ynk_noc_top          2x2 mesh from the three block macros, to the end
``all``                              the ten runs above in this order (default)
=============== ==================== ================================================

You run one part with, for example, ``make pnr PNR_TOP=input_n NUM_CORES=4``.
The router run reads the input unit abstracts and the mesh run reads the
router and NI abstracts from ``$(BUILD)/pnr/<run>/work``, so the runs that
they read must have finished first. Each run copies ``rtl/`` and ``syn/``
into ``$(BUILD)/pnr/<run>/src`` as synthesis does.

After each run ``syn/pnr_report.py`` prints its cells (every instance but
fillers, with macros and tap cells), area and utilization, the worst setup
slack and total negative slack at WC, the worst hold slack and total
negative slack at BC, the other two worst slacks (hold at WC, setup at BC),
the power at WC, and the DRC and antenna counts after detailed routing. A
run closes when all four worst slacks are zero or positive and both counts
are zero, and an input unit run also needs the clock check given under Port
clock. The script fails when a report or a figure is missing, a figure
is not a number, a line of the corner report cannot be parsed, the
violations listed in ``5_route_drc.rpt`` differ in number from the
detailed-route metric, or the final SDC does not give the latency of
``clk_nbr`` exactly once. The per-corner figures come from
``syn/pnr/corners.tcl``, which the flow runs after its final report and
which writes ``6_corners.rpt``, because the flow's own reports give the
worst slack over both corners only.

Hierarchy and power grid
~~~~~~~~~~~~~~~~~~~~~~~~

The flow finds a macro by module name, while the frontend elaborates the
six input units from one module with six parameter sets. Each input unit
run therefore synthesizes ``syn/pnr/ynk_pnr_input.v``, a wrapper that
instantiates ``ynk_input_unit`` with the port's parameters and takes its
module name from the ``YNK_PNR_INPUT`` define. In the router run,
``syn/pnr/inputs.tcl`` gives each elaborated input unit the same name and
makes it a black box, so every instance takes the macro of its own port.
The rest of the router is flattened, because the flow's pass that keeps
large modules needs a size for every black box.

The runs are chained by ``make pnr`` rather than by the flow's ``BLOCKS``
variable. With two corners the flow writes one abstract library per corner
(``ynk_router_WC.lib`` and ``ynk_router_BC.lib``), while ``BLOCKS`` expects a
single typical library. A parent run lists the WC libraries for setup and
the BC libraries for hold. In the mesh synthesis the router and the NIs are
black boxes, and ``syn/pnr/blocks.tcl`` removes the parameters of their
instances before the netlist is written. Yosys rejects a parameter on an
instance of a library cell and OpenROAD cannot read one, so every instance
takes the macro built with the values of ``syn/pnr/config.mk``.

Each level has its own power grid:

================ ============================== =====================================
Runs             Grid                           Top straps and pins
================ ============================== =====================================
input units, NIs platform's grid for a block    M5, with a ring on M4 and M5
router           platform's grid for blocks     M6, with straps on M5 and M6 over
                 with macros                    the input units
mesh             ``syn/pnr/pdn_mesh.tcl``       M7 over the router, M6 over the NIs
================ ============================== =====================================

The router grid ends on M6, so the mesh cannot strap it on M6 as the
platform's grid does for a block. ``syn/pnr/pdn_mesh.tcl`` adds M7 straps
and a ring on M6 and M7, and connects the router macro from M6 to M7 and
the NI macros from M5 to M6. The grids of the router and the mesh have not
been run.

Note that the input unit of the N port routes a few nets on M6 and M7
(global route demand of 210 and 131 against 108,674 on each), while the
router grid puts straps on M6 over the input units. No router run has yet
shown whether its grid and the input unit abstracts agree there.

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

Both NIs take the reduced data width with the same logic as at full size
(see the NI chapters). At 8 entries every line RAM is under 4,096 bits, so
both NIs stay in flops without macros.

The routers read only the stamp of M_REQ heads from the payload and would be
far smaller with a narrow flit. A router alone at ``FLIT_WIDTH`` 8 came to 72,433 cells on the RTL
before the per-VC head route computes were added. In a mesh the router must
carry the NI's flit, and at 192 bits the whole router is 225,625 cells. The
table splits it by unit:

=============================== ============== ======= ==================================
Part, at ``FLIT_WIDTH`` 192     Cells          Flops   Contents
=============================== ============== ======= ==================================
Input unit, each                about 27,600   2,621   VC buffers and eight or nine route
                                to 27,900      to      computes
                                               2,641
Link transmitter, each          about 8,400    1,298   retry buffer, CRC-16 of the flit
                                                       and of the heartbeat flit
Link receiver, each             about 2,600    339     CRC-16 of the flit, six CRC-8
                                                       words of the sideband
Crossbar                        6,300          0
Allocator                       4,727          342
Output units and the rest       3,936          947     events, L and M output registers
Whole router                    225,625        23,642  ``make synth-pnr-router``
=============================== ============== ======= ==================================

The parts are the per-module counts in ``synth_stat.txt`` of that
hierarchical synthesis, with each route compute and CRC module added to the
unit that holds it. An input unit holds 2,250 flops of VC buffer (five VCs
of two 225-bit router flits) with the muxes around them, and its route
computes come to about 11,000 cells. A mesh input has one route compute
for its LT bundle, one for the picked head, one for the snoop VC, one for
the flit behind the head and one for the head of each VC. An L or M input
has no LT bundle. The six input units are three quarters of the router, so
each is hardened on its own, and the rest of the router synthesizes flat
to 52,068 cells around them (see Results).

What the reduced runs do not show
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reduced runs show placement, clock tree, routing and hold repair of the
product's control logic with a 192-bit payload. They do not show:

* the full 256-bit datapath with five-flit VCs and an eight-entry retry
  buffer. A full-size router (376,655 and 440,621 cells, see the synthesis
  results above) is beyond the memory of a layout run on ASAP7, and its
  wiring congestion is timed only before placement, by ``make
  synth-router-m0`` and ``make synth-router-m1``;
* the router without the M port. The mesh places the router with the M
  port at all four tiles, because the flow maps every instance of a module
  to one macro by name and the two routers differ only in a parameter. At
  tiles (0,0) and (1,0) the M port of the macro is held in reset, as the
  mesh ties it, and the layout carries its unused area;
* the allocation stage as one placed block. Its path runs from an input
  unit's request through the allocator and back into an input unit's pop,
  credit return and sideband load, so it crosses the input unit macro twice
  in a cycle. Each input unit run meets the generic 30% port budget of
  ``syn/constraint.sdc`` rather than the budget of that path, and only the
  router run, through the abstracts, times the path as a whole;
* the 8x8 configuration fabric. Its 64 nodes, the depth of its broadcast and
  reduce trees and its wire lengths across the die appear only in ``make
  synth-cfg-fabric``;
* the full NI tables and the 256-bit AXI data. At 64 entries the line RAMs
  map to register-file macros, and at 8 entries they stay in flops.

Results
~~~~~~~

The input unit of the N port was laid out with ``make pnr PNR_TOP=input_n
NUM_CORES=4`` on the RTL and config of fc08a7d, with 80 ps of neighbour
latency. Slack is the worst over both corners where no corner is named, and
the flow reports it in ps:

=================================== ===========================================
Step                                Result
=================================== ===========================================
Synthesis                           26,760 cells, 2,640 flops, 3,170 um2
Floorplan                           die of 77.1 um by 77.1 um, 26,162
                                    instances at 55.3% utilization
Placement and repair                worst setup slack +55.5 ps
Clock tree                          2,640 sinks, 164 buffers, 3 or 4 buffers
                                    from the root to a flop
Hold repair after the clock tree    2,496 endpoints below zero, worst -141.6 ps,
                                    all fixed with 1,554 buffers (+3.6% area),
                                    worst setup slack +15.5 ps after it
Global route                        no overflow, 152,217 um of wire, worst
                                    setup slack +11.5 ps, worst hold slack
                                    +2.3 ps, 27,776 instances at 57.9%
Detailed route                      7,043 violations after the first
                                    iteration (3,375 of them end-of-line
                                    keep-out on M2), 0 at the end, 0
                                    antenna violations, 1 hour 57 minutes
                                    and 7.7 GB peak on a loaded machine
=================================== ===========================================

``syn/pnr_report.py`` gives these figures of the finished run, so the run
closes at 2.083 ns:

=================================== ===========================================
Figure                              Result
=================================== ===========================================
Cells, area, utilization            27,776 cells, 3,247.2 um2, 57.9%
Worst setup slack at WC             +44 ps, total negative slack 0
Worst hold slack at BC              +1 ps, total negative slack 0
Worst hold slack at WC              +43 ps
Worst setup slack at BC             +442 ps
Power at WC                         3.40 mW
DRC and antenna after routing       0 and 0
Clock insertion                     155.7 to 185.0 ps at WC, 89.2 to
                                    107.2 ps at BC
=================================== ===========================================

Up to global routing no flow step took more than 1.0 GB of memory, and
global routing took 18.5 minutes, most of it in pin access on a loaded
machine. The RTL laid out is that of fc08a7d. The input unit on main has
since gained the M_REQ age grade (a 3-bit output and an 8-bit time input
beside a small grade register), which this run does not show.

The endpoints named in the hold repair log are mostly the VC buffers
(``buf_mem``) and the LT request register (``arr_req``), which take their
data straight from input ports. That is expected from a neighbour latency
below the tree's own insertion delay (see Port clock). Timed in OpenROAD on the run's clock tree database
(``4_cts.odb``) with placement parasitics, the tree has an insertion delay
of 190 to 227 ps at WC and 120 to 148 ps at BC, so the 80 ps figure is
40 ps below the smallest at BC.

The other runs below are the first steps of ``make pnr`` on an earlier RTL,
one at a time: ``syn/synth_unit.sh pnr <run> PNR_TOP=<run>`` with
``FLOW_TARGET`` set to ``floorplan``, or to ``synth-report`` for a run that
reads abstracts. The flow makes those abstracts prerequisites of its
synthesized database, so the router and mesh runs wrote their netlist and
then stopped. Cells and flops are those of the synthesized netlist, where a
black box counts as one cell.

=================== ============== ======= ============================================
Run                 Cells          Flops   Flow result
=================== ============== ======= ============================================
``input_l``         27,515         2,621   floorplan with the block grid, 25,737
                                           instances at 55.2% utilization
``router``          52,068         7,817   synthesis with the six input unit macros as
                                           black boxes, stopped before the floorplan
``tile_ni``         48,391         8,809   floorplan with the block grid, 43,962
                                           instances at 55.4% utilization
``target_ni``       32,421         5,575   floorplan with the block grid, 32,546
                                           instances at 55.2% utilization
``mesh``            40,363         6,737   synthesis with the four routers, four tile
                                           NIs and two target NIs as black boxes and no
                                           parameter left on them, stopped before the
                                           floorplan
=================== ============== ======= ============================================

One layout of a flat router ran past placement, before the router was laid
out from input unit macros: ``make pnr PNR_TOP=router PNR_FLIT_WIDTH=8
PNR_INPUT_MACROS=0 NUM_CORES=4`` (the config of 1714e1a, whose input unit
was not yet split). It was stopped in clock tree synthesis after 2 hours,
because routing could not end within the time left for it.

=================================== ===========================================
Step                                Result
=================================== ===========================================
Synthesis                           130,120 cells, 14,642 um2
Floorplan and placement             55% utilization, 13,512 um2 of cells
Detailed placement, WC              worst setup slack -227 ps, TNS -120.4 ns,
                                    worst path from ``s_l_valid`` to
                                    ``m_mp_credit[3]``
Clock tree, hold repair             4,272 endpoints with hold violations, worst
                                    -439 ps, on link receiver flit registers
                                    fed from input ports, -336 ps and +7.2% of
                                    area after 70 minutes of repair
Peak memory of one flow step        about 1.6 GB up to the clock tree
=================================== ===========================================

The hold violations came from the port constraints of that run, not from
the logic. Its SDC gave every data input a minimum delay of 20 ps against
the ideal clock, while after clock tree synthesis the capturing flops saw
the propagated clock about 0.4 ns later. Between two routers of a mesh the
launching flop sits behind the same kind of clock tree, so that SDC hid
about 0.4 ns of the real hold margin of every input path. The SDC now
states that delay (see Port clock below).

The ``input_e``, ``input_s``, ``input_w`` and ``input_m`` runs differ from
these two only in their port parameters, and the hierarchical synthesis
above puts all six input units within 300 cells of one another. Those four
have not been run on their own. The mesh glue
holds the tile wrappers, the configuration nodes and the configuration tree
of the 2x2 mesh.

The whole router at the layout parameters misses the clock before placement
at the slow corner by 0.29 ns from ports (``make synth-pnr-router``). Its
register paths meet it by +0.15 ns, and its paths to outputs by +1.11 ns
from registers and +1.21 ns from ports. The worst register path and the
worst port path both end in the credit count of the E link receiver, and
the worst port path starts at ``s_l_valid`` with the 625 ps port delay.

``make gate-pnr-router`` reads the netlist of ``make synth-pnr-router`` with
the ASAP7 RVT cell models and ``empty.v`` in Icarus, with every flop unknown
at time 0. It drives every input to an idle value, holds ``rst_n`` low for
one clock edge and then checks that every control output is known: the valid
and heartbeat bits of each link flit, each sideband word, the L and M valid
and credit outputs, ``idle``, ``rt_export``, the event valid and lost bits,
``link_failed`` and the NI receive-empty flags. Every valid must be low in
reset, and the check runs for 200 cycles after reset. Flit fields other than
valid and heartbeat, and the event code and data, are not checked. The
testbench also fails if the outputs are known before the first edge, which
would mean that the cell models did not start from X.

The check passed on the router netlist at ``FLIT_WIDTH`` 8. At 192 it
failed on the netlist of an earlier RTL, where ``mp_ni_rx_empty`` and, after
reset, the idle bits, the M credits, the link valid bits and the event valid
bit stayed unknown for all 200 cycles, because bit 1 of the M input's VC 4
count never left X. On the current RTL, where the input buffer is a module
of its own, the netlist of ``make synth-pnr-router`` (218,911 cells, 23,642
flops) passes, and every control output is known in the reset cycle and in
all 200 cycles after it.

The unknown was simulation pessimism, not an unknown in the logic. The
VC counts were then declared as an array, which synthesis infers as a memory and
maps back to flops. Words 0 to 3 come out as flops with a synchronous
reset, but word 4 comes out in every input unit as a flop with enable whose
reset is folded into its D logic. In the failing netlist that logic reduces,
with ``rst_n`` low, to the flop's own output ANDed with its inverse:

=============== ============================ ================================
Cell            Inputs                       Output with ``rst_n`` low
=============== ============================ ================================
``AO32x1``      ``A1`` to ``A3`` low,        Q
                ``B1`` high, ``B2`` = Q
``AOI21x1``     ``A2`` low, ``B`` = AO32     not Q
``OA221x2``     ``A1`` = Q, ``B1`` = AOI21,  Q and not Q, to D
                ``A2`` and ``B2`` low,
                ``C`` high
=============== ============================ ================================

A SAT proof in Yosys over the liberty functions of the cells shows that D
is 0 with ``rst_n`` low for every value of the 601 flops and ports that it
depends on, so the silicon resets. Every cell model of the cone is exact
for its own inputs, and Icarus gives X only because one unknown reaches the
AND through two paths. In the passing netlist the same flop has other D
logic, which Icarus resolves to 0 with ``rst_n`` low even when every input
of the cone is unknown. The same holds for ``out_reg`` and ``la_reg``,
whose five words all come out as flops with enable and a folded reset.

The result depended on how the logic of those flops happened to be mapped,
so any change to the input unit could bring the failure back. The VC counts
(``vc_count_reg``) are therefore one flat vector now. The flow's synthesis
of the M input unit alone (``PNR_TOP=input_m``, on a copy of the RTL) gave
all ten bits a synchronous reset with that declaration, and the D input of
each stayed 0 in Icarus with ``rst_n`` low and every input of its cone
unknown. In the synthesis of ``make pnr PNR_TOP=input_n`` on the current
RTL all ten bits again come out as flops with a synchronous reset and an
enable. The synthesis still maps that reset into gates, so the change
removes the folded reset but is no proof against the pessimism in general.
``out_reg`` and ``la_reg`` are still arrays, and in the same netlist they
still come out as flops with enable and a folded reset. With the flat
vector ``make test-router``, ``make test-router_small`` and ``make
test-alloc`` pass every test but the listed ``ack_behind_blocked_snoop``,
which fails with the same counts as before (24 and 22 of 60 acks left).
``make gate-pnr-router`` has not been run on the RTL with the flat vector.

Port clock
~~~~~~~~~~

``syn/constraint.sdc`` now gives every input and output delay against a
virtual clock (``clk_nbr``) whose source latency is the clock insertion
delay of the neighbouring block. Before the clock tree exists, ``clk``
carries the same figure as ideal latency, so synthesis and placement see
the 625 ps maximum budget and the 20 ps minimum delay as before.
After clock tree synthesis the flow propagates ``clk``, which replaces its
ideal latency with the tree's own, while the source latency of ``clk_nbr``
stays. The minimum delays then leave only the real hold margin, and the
maximum budget still starts at the neighbour's flop. On the netlist of
``make synth-pnr-router`` every slack of the timing report and the total
negative slack (-101.68 ns) are the same under this SDC and the one before
it.

The default insertion delay is 400 ps, taken from the flat router run
above. You set another figure in ps with ``YNK_CLK_INSERTION`` in the
environment of a run. It must not exceed the smallest insertion delay of
the block on the other side of the ports, because every picosecond above
it makes the input hold checks optimistic and the output hold checks
pessimistic by the same amount. The figure is read when the SDC is first
sourced, and the flow carries it to later steps in the SDC that it writes.
The input unit runs face the router logic rather than a neighbour. With a
balanced tree in the router run, the router's flops are clocked about one
input unit tree later than the macro's clock pin, so the figure of an input
unit run is the insertion delay of its own tree. That tree serves about an
eighth of the router's cells, so ``syn/pnr/config.mk`` sets 80 ps for the
input unit runs instead of 400 ps. The figure is a single number for both
corners, while the tree is faster at BC, so it is chosen below the tree
expected at BC. At WC the input hold checks are then pessimistic, which can
only add hold buffers on short input paths. For the same reason the setup
checks at WC are optimistic at the inputs and pessimistic at the outputs,
by the difference between the tree at WC and 80 ps. Only the router run
times these paths against the router's own flops.

After every run ``syn/pnr_report.py`` prints the smallest and largest
insertion delay of the tree at each corner beside the neighbour latency
read from the run's final SDC. An input unit run does not close when that
latency exceeds the smallest insertion delay at BC.

``syn/pnr/port_hold.sh <folder>`` checks the mechanism on the platform's
``gcd``. It places ``gcd`` under ``syn/constraint.sdc`` in the given folder,
builds the clock tree without timing repair, measures the smallest
insertion delay at the slow (SS) and fast (FF) library corners, and times
the worst input-to-register hold path in OpenSTA twice: with a neighbour
that has no tree, as in the old SDC, and with a neighbour whose tree has
the measured delay. It fails unless the slack moves by exactly that delay.
Slack is in ps:

======== ============== ================= =================== ===============
Corner   Insertion      Hold, no tree     Hold, neighbour's   Hold endpoints
                                          tree                below zero
======== ============== ================= =================== ===============
SS       70.0           -104.0            -34.1               19
FF       35.3           -63.9             -28.6               27
======== ============== ================= =================== ===============

What remains at SS is the real margin of the path from ``reset`` through a
buffer and one AOI gate, which arrives 57.5 ps after the neighbour's edge
against 30.6 ps of library hold time, 50 ps of clock uncertainty and
10.9 ps of skew to the capturing flop. ``gcd`` is much smaller than the
router, whose insertion delay is about six times larger, so these figures
show the constraint and not the router's margin.
