Implementation
==============

The mesh is synthesized hierarchically, and each unique module is built
once at full size. Router coordinates are input pins, so the 64 routers
reduce to two variants (with and without the M port). The tile NI, the
target NI and the configuration fabric complete the set. Every unit is
synthesized with the stock OpenROAD flow on ASAP7 and timed with OpenSTA at
the slow corner (WC) against the 2.083 ns network clock.

Paths between modules at the top level are of two kinds:

* router-to-router links, which are registered at both ends (the
  transmitter's output register and the receiver's flit and sideband
  registers), so no logic path crosses a link;
* NI-to-router ports, where the NI's output register feeds the router's SA
  stage and the router's L or M output register is the NI's input register.

Timing each unit alone with its ports constrained therefore covers every
path of the assembled mesh, apart from wire delay on the links.

Running synthesis
-----------------

You run every unit, one after another, with::

    make synth

Each unit also has its own target (``synth-router-m0``, ``synth-router-m1``,
``synth-tile-ni``, ``synth-target-ni``, ``synth-cfg-fabric``). A run copies
``rtl/`` and ``syn/`` into ``$(BUILD)/synth/<unit>/src`` first, so edits made
during the run do not reach it. The flow log is ``flow.log`` and the timing
report is ``sta.log`` in the same folder. Set ``NUM_CORES`` to change the
core count (2 by default).

=================== =============================== ==================================
File                Used by                         Contents
=================== =============================== ==================================
syn/common.mk       every config                    platform, frontend and corners
syn/router/         ``synth-router-m0``, ``-m1``    full-size router, ``ROUTER_HAS_M``
syn/tile_ni/        ``synth-tile-ni``               full-size tile NI
syn/target_ni/      ``synth-target-ni``             full-size target NI, CTRL_INDEX 0
syn/cfg_fabric/     ``synth-cfg-fabric``            configuration fabric at 8x8
syn/pnr/            ``synth-pnr-router``, ``pnr``   reduced router and 2x2 mesh
syn/constraint.sdc  every run                       clock and port delays
syn/sta_synth.tcl   every synthesis run             slow-corner report
syn/synth_unit.sh   every target                    snapshot, flow and timing of a unit
=================== =============================== ==================================

Constraints
-----------

The clock period is 2,083 ps with 50 ps of uncertainty. Every input and
output other than the clock has a maximum delay of 30% of the period
(625 ps) and a minimum delay of 20 ps. Before placement the reset ports are
false paths, because reset is not yet buffered.

The router VC buffers are flop arrays by design, because the input unit
reads the head of every VC in the same cycle, which a 1R1W macro cannot do.
One input unit holds 7,075 bits, so the router configs raise
``SYNTH_MEMORY_MAX_BITS`` to 16,384. A link retry buffer stays under 4,096
bits. Every memory above 4,096 bits in the NIs goes through
``ynk_ram_1r1w``, and the NI configs define ``YNK_RAM_MACRO`` so that it maps
to ``fakeregfile_64x64`` macros.

Results
-------

The figures below are from ``make synth`` at the slow corner. Cells and
flops count leaf instances of the synthesized netlist. Register slack is the
worst register-to-register path, and port slack is the worst path that starts
or ends at a port.

============================ ========= ======= ========== ========== =====================
Unit                         Cells     Flops   Register   Port       Target
                                               slack (ns) slack (ns)
============================ ========= ======= ========== ========== =====================
ynk_router, HAS_M 1          350,952   58,454  -0.57      -1.16      ``synth-router-m1``
ynk_tile_ni                  134,454   23,019  +0.56      +0.33      ``synth-tile-ni``
ynk_target_ni, CTRL_INDEX 0  267,899   44,362  +0.19      +0.02      ``synth-target-ni``
============================ ========= ======= ========== ========== =====================

The router row is from the RTL with the L and M picks registered. Before
that change the same target gave -1.08 ns and -1.51 ns, on the path described
below, which still shows the remaining structure. The router without the M
port (``synth-router-m0``) and the configuration
fabric (``synth-cfg-fabric``) have not yet been run on this RTL, so their
rows are missing.

Critical paths
~~~~~~~~~~~~~~

Router
   The worst register path starts at a link transmitter's ``link_failed``
   flop (W port). The failure turns into the output's sink and ``tx_ok``
   terms without a register, reaches the M input unit at 0.40 ns, and goes
   through that unit's VC pick, eligibility and request logic (1.33 ns).
   The M output arbiter then takes 0.52 ns, the S input unit turns the grant
   into a pop and a credit return (0.41 ns), and the S receiver selects its
   sideband word (0.45 ns) before ``m_sb`` at 3.11 ns. The worst port path
   is the same path started at ``mp_ni_reset`` (625 ps input delay). Every
   one of the worst endpoints is a sideband register of a link receiver.
   The input units hold 42,600 cells each (six of them make 73% of the
   router), and each link transmitter holds 14,600.

Tile NI
   The worst register path runs from the splitter's packet address register
   through the transaction table's line match over 64 entries and back into
   the splitter's ready, and ends at the intake's ``last_write_reg``. The
   worst port path is combinational from ``fuse`` to ``s_crsp_tready``.
   The line RAMs map to 12 ``fakeregfile_64x64`` macros, each counted as
   one cell.

Target NI
   The worst register path starts at the packer's ``read_index``, looks up
   the entry in the request table, and returns to the packer as the read
   row of the read data RAM. It ends at a read register of one byte lane
   after the 128-entry read multiplexer. The worst port path is the same
   read, started at ``init_done``. The read data RAM is built as 32
   byte-lane arrays of 1,024 bits each, so it stays in flops (32,768 bits
   in all). The write data RAMs map to 10 ``fakeregfile_64x64`` macros.

Layout
------

``make pnr`` runs the full flow on a reduced router and on the 2x2 mesh with
its interfaces, both from ``syn/pnr/config.mk`` (``PNR_TOP`` selects
``router`` or ``mesh``). ``make synth-pnr-router`` stops after synthesis and
gives the cell count.

The layout runs use a reduced configuration, so that each run stays under
about 60,000 cells:

================ ============== ==================================================
Parameter        Reduced value  Reason
================ ============== ==================================================
``HAS_M``        1              the 6x6 router has every port kind
``FLIT_WIDTH``   8              routers never read the payload
``VC_DEPTH``     2              as in the proofs
``RETRY_DEPTH``  8              as in the product, set by the 4-bit sequence number
``TNI_ENTRIES``  8              mesh run only
``XNI_ENTRIES``  8              mesh run only
================ ============== ==================================================

Synthesis of the reduced router (``make synth-pnr-router``) gives 59,349
cells and 7,496 flops. Its worst register path is the router's full-size
path in short: the M input unit's VC count, the S output arbiter, the N
input unit's pop and the N receiver's sideband register, at -0.45 ns. The
worst port path, from ``mp_ni_reset`` to the same register, is at -1.05 ns.
A layout run will not close timing before the router paths are fixed.

The 2x2 mesh with its interfaces does not fit the cell budget today. The tile
NI and target NI build their header flit in the payload and need
``FLIT_WIDTH`` of at least 256 with ``DATA_WIDTH`` of 256, so the four
routers of the mesh keep 256-bit buffers, retry buffers and crossbars. A
full-size router alone is 350,636 cells, and even the router at
``FLIT_WIDTH`` 32 is 74,234 cells. The mesh run can be reduced only once the
NIs accept a narrower flit and data width.
