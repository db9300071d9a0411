Top-level testbench
===================

The top-level testbench drives ``ynk_noc_top`` through bus-functional models
on every port and checks each response, data beat and delivered message
against one transaction-level reference model. The model is written from the
interface chapter alone and never looks inside the design. One build serves
every test, and you pick the test with ``+test=NAME``.

Structure
---------

The harness (``dv/tb/ynk_tb_top.sv``) instantiates the block with its
``MESH_X`` and ``MESH_Y`` parameters, so the same bench runs the full 8x8 mesh
and a 2x2 mesh for quick runs. It connects one set of bus interfaces per tile
and per controller and carries the concurrent assertions on the ports. A
single process steps every bus model once per clock edge. Each model samples
the handshakes of the cycle that just ended and drives its next values with
non-blocking assignments, so it behaves like registered logic.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - Role
   * - AXI4 master (one per tile)
     - Issues bursts of every type, size and length with random valid gaps
       and random BREADY and RREADY. Responses are matched per ID in issue
       order. A burst waits while a burst of the same tile that writes a byte
       it touches is outstanding, so the expected data is always defined.
   * - AXI4 memory (one per controller)
     - Stores bytes in a sparse array. It answers with random latency, random
       back-pressure and out-of-order responses across IDs, and it drops its
       state while ``ctrl_rst_n`` is low. It checks that every request
       belongs to its controller by the interleave, is one INCR burst inside
       one line, uses a free ID below XNI_ENTRIES and never touches a
       rejected burst. Lines can be set to answer SLVERR or DECERR, and
       lines can be held to delay their responses.
   * - AXI4-Stream master and slave (three of each per tile)
     - Send one- and two-beat and header-only messages with random valid
       gaps, and receive with random TREADY. The snoop slave acknowledges
       every snoop on the tile's C_RSP stream unless the test silences the
       tile.
   * - APB4 master
     - Reads and writes registers and compares PSLVERR and read data with
       the register model. It also loads configuration cases.
   * - Reference model (``dv/model``)
     - Holds a byte image of memory, the register map with its shadow and
       active copies, and the delivery rules of coherence messages. It
       predicts every AXI response code, every read byte, every delivered or
       rejected message and every register reset value.
   * - Scoreboard
     - Compares each finished burst and each delivered message with the
       model, checks order per source, destination and class, keeps the
       snoop tag equal across all copies of one snoop, and reports anything
       that is never delivered.

Running the tests
-----------------

``dv/tb/run.sh`` builds the bench once and runs the tests that you name, or
every test when you name none. It prints ``PASS`` or ``FAIL`` per test and
ends with ``N passed, N failed``. It exits non-zero on any failure.

.. code-block:: sh

   dv/tb/run.sh                              # every test, 8x8 mesh
   MESH_X=2 MESH_Y=2 dv/tb/run.sh smoke bursts

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Variable
     - Meaning
   * - ``MESH_X``, ``MESH_Y``
     - Mesh size, 8 by 8 unless set. The build goes to ``build/tb_XxY``.
   * - ``SEED``
     - Seed of the test stimulus and of the random initial state, 1 unless
       set.
   * - ``JOBS``
     - Parallel compile jobs, 2 unless set.
   * - ``TEST_TIMEOUT``
     - Wall-clock limit of one test in seconds.
   * - ``RTL_LIST``
     - File list of the design, ``rtl/ynk_noc_top.f`` unless set.
   * - ``BIND_FILES``
     - Bound checkers to compile, every ``dv/bind/*.sv`` unless set. An
       empty value leaves them out, so that you can see past a failing
       checker while you debug. A run without them is not a passing run.

Every test runs with assertions on, with the bound checkers of ``dv/bind``
compiled in, and from a random initial state (``+verilator+rand+reset+2``). A
test also fails when it runs past its cycle limit (``+max_cycles``).

A test that is known to fail can be listed in ``dv/known_failures.txt`` as
``top:`` and its name, followed by a one-line reason. It is then reported as known failing and
does not fail the run. A listed test that passes is reported as passing.

Before a test loads a configuration case from ``dv/tests/cases``, the script
runs the configuration checker ``dv/config/ynk_cfgcheck.py`` on it. The test
fails if the checker fails or cannot run. The cases are written for the 8x8
mesh, so a test that needs one fails on other mesh sizes.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - What it checks
   * - ``smoke``
     - One line written and read back by tile 0.
   * - ``regs``
     - Reset values of both copies of every node register of a sample of
       nodes, the target NI registers and the global block. PSLVERR on a
       partial PSTRB, on unmapped global and node addresses and on a missing
       node. A shadow write shows on the active copy only after a
       reconfiguration.
   * - ``bursts``
     - FIXED, INCR and WRAP bursts of every size from 1 to 32 bytes, several
       lengths, aligned and unaligned starts, a 256-beat INCR, random strobes
       and Device and Normal attributes, each written and read back.
   * - ``errors``
     - Every burst check in the order that the interface chapter gives,
       rejected reads with zero data, W beats of rejected writes consumed,
       exclusive access answered OKAY, controller SLVERR and DECERR passed
       back per packet, DECERR from the window and from a disabled
       controller, and an entry timeout that answers SLVERR with zero data
       and logs the late response as stale.
   * - ``coherence``
     - Loads the ``four_quadrants`` case, then sends requests and responses
       within each partition and to tiles outside it, snoops bounded to each
       partition, and messages that break the length and destination rules.
       Rejected messages must return as error messages.
   * - ``snoop``
     - Snoops from several tiles in the default partition, delivered to
       every other tile with one tag, then a short snoop timeout with one
       silent tile, which must set the timeout flag of the completion.
   * - ``backpressure``
     - Random bursts, messages and snoops with 40% valid gaps, 50% ready
       gaps and controller latency up to 30 cycles on every port.
   * - ``device_order``
     - Pairs of Device writes with one ID to one controller whose quota is
       cut to two entries. The second write of each pair must not reach the
       controller before the B of the first.
   * - ``two_writers``
     - Two tiles write the same lines at once with full strobes. Each line
       read back afterwards must hold one of the two writes whole.
   * - ``same_line``
     - One tile sends a write and a read of one line without waiting, in
       both orders, and for half of the pairs presents both addresses in one
       cycle. The read must return the new data when its address was
       accepted in the same cycle as the write's or later, and the old data
       otherwise.
   * - ``quota_two_part``
     - Loads the ``two_part`` case, gives controller 0 a quota of 4 entries
       for each partition and a reservation of 2 for partition 1, and loads
       it from four tiles of each partition. All bursts must complete
       exactly, and no partition may hold more requests at the controller
       than its quota.
   * - ``reconf_bcast``
     - Writes the shadow registers of the ``two_part`` case, sends snoops
       from tiles on both sides of the new boundary and commits while they
       are in flight. The snoops complete with the old membership, and the
       snoops and requests sent after the commit follow the new one.
   * - ``reset_top``
     - ``rst_n`` in mid-traffic. A read, a write, a message and an APB read
       wait at the ports when the reset ends. Nothing may be accepted before
       cycle 64 (``YNK_INIT_CYCLES``), and all four must then complete.
   * - ``reset_tile``
     - ``tile_rst_n`` of one tile in mid-traffic. The other tiles' traffic
       must finish exactly, the reset tile's ports accept nothing while it is
       asserted, and requests waiting in the first cycle after it complete.
   * - ``reset_ctrl``
     - ``ctrl_rst_n`` of one controller in mid-traffic with a short entry
       timeout. Bursts that touched the controller may end OKAY or SLVERR,
       every other burst must be exact, and reads sent after the reset must
       be served.
   * - ``stale_rsp``
     - A read whose response is held at the controller across a reset of
       its tile. A new read with the same ID is sent after the reset, the old
       response is then released, and the new read must still return its own
       data. The stale response must be logged.
   * - ``partial_pkt``
     - A tile reset while its write packets are stuck behind a controller
       that stalls almost every cycle. The network must drain and the
       controller must serve every tile afterwards.
   * - ``lat_hop``
     - Zero-load latency, fitted by least squares over hop counts, from the
       tile AR handshake to the controller AR handshake and from the first
       beat at one tile's stream to the first beat at another's. The slope
       must not exceed 3 cycles per hop.
   * - ``lat_corner``
     - Cycles from the AR handshake at tile (0,0) to the AR handshake of the
       controller at the far corner (controller 7 at (7,7) on the 8x8 mesh).
       The controller memory keeps ARREADY high, so this is the cycle at
       which ``m_axi_arvalid`` is first sampled high. The limit is the
       interface chapter's 52 cycles, which contains the target NI's own
       cycles after the header arrives. On smaller meshes the limit is
       lowered by 3 cycles for each hop fewer than 14. A write is measured
       and reported but not judged.
   * - ``uniform``
     - Every tile offers 0.3 flits per cycle, counted from the flits of the
       packets it generates (requests and coherence messages to uniformly
       random tiles, reads and writes of one line). At least 97% of the
       offered flits must be taken by the NIs within the window, and every
       message and burst must then be delivered once and in order.

Measured results
----------------

The figures below come from the 2x2 mesh. The 8x8 build did not finish
compiling within an hour with two compile jobs, because Verilator generates
about 500 MB of C++ for it, so the 8x8 column is still open.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measurement
     - Target
     - 2x2 mesh
     - 8x8 mesh
   * - memory network, cycles per hop
     - 3
     - 3.00
     - not run
   * - domain network, cycles per hop
     - 3
     - 3.00
     - not run
   * - memory network, cycles at zero hops (AR to AR)
     - none stated
     - 12
     - not run
   * - AR at (0,0) to AR at the far controller
     - 52 at 14 hops
     - 18 at 2 hops (limit 16)
     - not run
   * - uniform load accepted, flits per node per cycle
     - 0.3
     - 0.300
     - not run
