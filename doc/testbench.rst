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
       tile. The ack is sent after the message already on the stream and
       earlier acks, ahead of the messages the tile has not yet offered, as
       the drain budget of the reconfiguration chapter assumes.
   * - APB4 master
     - Reads and writes registers and compares PSLVERR and read data with
       the register model. It also loads configuration cases. A register
       that a case sets on every router and tile NI node is written once to
       node 127 with its most common value and then to the nodes that
       differ, so ``two_part`` takes 262 writes instead of 1,921.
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
ends with ``N passed, N failed``. It exits non-zero on any failure. A name of
the form ``NAME_seedN`` runs test ``NAME`` with seed N, so that several seeds
of one test can run side by side with ``TEST_JOBS``. The full list runs
``isolation`` this way as ``isolation_seed1`` to ``isolation_seed3``, except
on the 2x2 mesh, where only ``isolation_seed1`` runs unless you name the
others.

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
       set. An entry ``NAME_seedN`` uses its own seed N.
   * - ``JOBS``
     - Parallel compile jobs, 2 unless set.
   * - ``TEST_TIMEOUT``
     - Wall-clock limit of one test in seconds.
   * - ``RTL_LIST``
     - File list of the design, ``rtl/ynk_noc_top.f`` unless set.
   * - ``NOISE``
     - With 1, the link channel of the file list (``rtl/mesh/ynk_channel.v``)
       is replaced by the noisy channel model of the mesh testbench
       (``dv/mesh/ynk_channel.sv``), and every test runs with bit errors.
       Use a separate ``BUILD`` folder for it.
   * - ``NOISE_PERIOD``
     - Words per bit error on every link and sideband with ``NOISE=1``,
       10,000 unless set.
   * - ``BIND_FILES``
     - Bound checkers to compile, every ``dv/bind/*.sv`` unless set. An
       empty value leaves them out, so that you can see past a failing
       checker while you debug. A run without them is not a passing run.
   * - ``LIGHT_OPT``
     - With 1, the C++ model is compiled with ``-O1`` (``OPT_FAST`` and
       ``OPT_GLOBAL``) instead of the Verilator default ``-Os``. It is 1
       unless set for meshes of more than 16 tiles and 0 for smaller ones.
       The construction code (``OPT_SLOW``) is compiled with ``-O0`` at
       every size, because it runs once.
   * - ``VFLAGS``
     - Extra Verilator options, for example the coverage options.
   * - ``MAKE_VARS``
     - Extra variables for the C++ compile, for example ``OPT_FAST=-O0``.
   * - ``COVER_DIR``
     - Folder into which each test of a coverage build writes its data file,
       ``top_NAME.dat``.

``make test`` builds the 2x2 bench once, with the coverage options and the
C++ at ``-O1``, and each test writes its data for ``make coverage``. The
noisy-channel build of ``make test-top_noise`` is a second build without
coverage.

Building the 8x8 bench
~~~~~~~~~~~~~~~~~~~~~~

The design is a grid of ``ynk_tile`` instances, each holding a router, its
tile NI and its configuration node. Almost all of the 8x8 build time goes to
compiling the C++ model, so the 8x8 build uses ``LIGHT_OPT``. Run it alone,
because it needs most of the machine:

.. code-block:: sh

   MESH_X=8 MESH_Y=8 JOBS=6 dv/tb/run.sh smoke

The 8x8 build takes about half an hour with three or four jobs. Verilator
converts on one thread for most of that time, with a peak of about 6.3 GB,
and writes about 800 MB of C++ in some 1,500 files. ``run.sh`` starts the
compile only after Verilator has exited, so the two peaks do not add up, but
each compile job takes up to about 4 GB for the largest files at ``-O1``, so
four jobs already pass 12 GB. The 4x4 bench builds in about 8 minutes with
three jobs and a peak of 2.2 GB.

Verilator hierarchical blocks are not used. Verilator 5.052 verilates every
block with the whole file list, the timed tasks of the testbench package
stop a block library from being built with ``--timing``, and blocks on
``ynk_router``, ``ynk_tile_ni`` and ``ynk_cfg_node`` give combinational
cycles through the block wrappers, because the three pass configuration and
status to one another without a register. The forced link inputs of the
fault injection are also not supported across a block boundary.

Every test runs with assertions on, with the bound checkers of ``dv/bind``
compiled in, and from a random initial state (``+verilator+rand+reset+2``). A
test also fails when it runs past its cycle limit (``+max_cycles``). The
power-up reset holds ``rst_n`` low for several edges, and for exactly one in
``reset_one_cycle``. A checker property that reads block state
through ``$past``, ``$rose`` or ``$stable`` also requires that edge to be out
of reset, because ``disable iff`` covers only the edge being checked. The
checkers therefore hold after a reset of one cycle.

A test that is known to fail can be listed in ``dv/known_failures.txt`` as
``top:`` and its name, followed by a one-line reason. It is then reported as known failing and
does not fail the run. A listed test that passes is reported as passing.

Before a test loads a configuration case from ``dv/tests/cases``, the script
runs the configuration checker ``dv/config/ynk_cfgcheck.py`` on it at the
mesh size of the build. The test fails if the checker fails or cannot run. The
two-partition tests load ``two_part`` on the 8x8 mesh, where partition 1 is
the top-right 4x4, and ``two_rows_2x2`` on the 2x2 mesh, where partition 1 is
row 1. ``coherence`` has a case for the 8x8 mesh only. A test that switches
between cases names them in ``+case``, separated by commas, and each is
checked. A test without a case
for the mesh size fails when you name it, and is listed as not run when you
name none.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 70 12

   * - Test
     - What it checks
     - Meshes
   * - ``smoke``
     - One line written and read back by tile 0.
     - 2x2, 8x8
   * - ``regs``
     - Reset values of both copies of every node register of a sample of
       nodes, the target NI registers and the global block. PSLVERR on a
       partial PSTRB, on unmapped global and node addresses and on a missing
       node. A shadow write shows on the active copy only after a
       reconfiguration.
     - 2x2, 8x8
   * - ``bursts``
     - FIXED, INCR and WRAP bursts of every size from 1 to 32 bytes, several
       lengths, aligned and unaligned starts, a 256-beat INCR, random strobes
       and Device and Normal attributes, each written and read back.
     - 2x2, 8x8
   * - ``errors``
     - Every burst check in the order that the interface chapter gives,
       rejected reads with zero data, W beats of rejected writes consumed,
       exclusive access answered OKAY, controller SLVERR and DECERR passed
       back per packet, DECERR from the window and from a disabled
       controller, and an entry timeout that answers SLVERR with zero data
       and logs the late response as stale.
     - 2x2, 8x8
   * - ``coherence``
     - Loads the ``four_quadrants`` case, then sends requests and responses
       within each partition and to tiles outside it, snoops bounded to each
       partition, and messages that break the length and destination rules.
       Rejected messages must return as error messages.
     - 8x8
   * - ``snoop``
     - Snoops from several tiles in the default partition, delivered to
       every other tile with one tag, then a short snoop timeout with one
       silent tile, which must set the timeout flag of the completion.
     - 2x2, 8x8
   * - ``backpressure``
     - Random bursts, messages and snoops with 40% valid gaps, 50% ready
       gaps and controller latency up to 30 cycles on every port.
     - 2x2, 8x8
   * - ``device_order``
     - Pairs of Device writes with one ID to one controller whose quota is
       cut to two entries. The second write of each pair must not reach the
       controller before the B of the first.
     - 2x2, 8x8
   * - ``same_line_reset``
     - Tile (0,0) writes a line whose response the far controller holds. The
       tile NI is reset, and a second write of the line with another ID is
       offered in the first cycle after the reset. It must not reach the
       controller until the first write has its B, and the line must end
       with the second write's data, both at the controller and read back.
     - 2x2, 8x8
   * - ``two_writers``
     - Two tiles write the same lines at once with full strobes. Each line
       read back afterwards must hold one of the two writes whole.
     - 2x2, 8x8
   * - ``same_line``
     - One tile sends a write and a read of one line without waiting, in
       both orders, and for half of the pairs presents both addresses in one
       cycle. The read must return the new data when its address was
       accepted in the same cycle as the write's or later, and the old data
       otherwise.
     - 2x2, 8x8
   * - ``quota_two_part``
     - Loads the ``two_part`` case, gives controller 0 a quota of 2 entries
       for partition 0 and 4 for partition 1 with a reservation of 2, and loads
       it from four tiles of each partition. All bursts must complete
       exactly, and no partition may hold more requests at the controller
       than its quota.
     - 2x2, 8x8
   * - ``reconf_bcast``
     - Writes the shadow registers of the ``two_part`` case, sends snoops
       from tiles on both sides of the new boundary and commits while they
       are in flight. The snoops complete with the old membership, and the
       snoops and requests sent after the commit follow the new one.
     - 2x2, 8x8
   * - ``reconf_snoop``
     - Writes the shadow registers of the ``two_part`` case (``two_part_4x4``
       on 4x4, ``two_rows_2x2`` on 2x2), fills every tile's snoop slots and
       ingress with snoops, and commands the repartition while they are in
       flight and held in the NIs, with snoops and unicasts offered through
       the sequence. Every snoop must reach exactly its old or its new
       members and complete without the timeout flag, and snoops after the
       commit must reach exactly the new members.
     - 2x2, 4x4 (manual), 8x8
   * - ``snoop_fair``
     - Sets the snoop timeout to 1,024 cycles on meshes up to 4x4 and keeps
       the reset value of 4,096 cycles on larger ones, then keeps the snoop
       stream of every tile full for 8,000 cycles, with one- and two-beat
       snoops. Every snoop must reach every other member once and complete
       without the timeout flag. The longest completion must stay within the
       bound below, and the tile that completes the fewest snoops in the
       window must complete at least half the mean. The test prints the
       count of every tile, with the minimum, mean and maximum.
     - 2x2, 4x4 (manual), 8x8
   * - ``snoop_split_fault``
     - Keeps the snoop stream of every tile full on the reset configuration
       with a 1,024-cycle snoop timeout, then fails a column link of the
       spanning tree by damaged body flits with an error threshold of 3:
       (3,3) to (3,4) on 8x8, (1,1) to (1,2) on 4x4 and (0,0) to (0,1) on
       2x2. At the failure at least one snoop must have left one end of the
       link on some ports of its set and not yet on others. Both ends must
       log ``LINK_FAIL`` and show the link in STATUS. The bypass is then
       committed under the same load, and every tile must reach every other
       tile and every controller.
     - 2x2, 4x4 (manual), 8x8
   * - ``mem_hot``
     - Every tile keeps up to 16 line requests open to the first east
       controller, reads and writes for half of the window and reads alone
       for the rest, with the reset timeouts. Every burst must end OKAY with
       its data, and the fault log must hold nothing but grant reclaims.
     - 2x2, 8x8
   * - ``mem_busy``
     - Every tile keeps its C_REQ stream full toward random partners and up
       to 32 line requests open, every other one to the first east controller
       and the rest spread over all controllers, with the reset timeouts.
       The tiles go on sending to the hot controller while their earlier
       requests there wait for a GRANT, so refused requests reach it without
       a break. Every burst must end OKAY with its data, and the fault log
       must hold nothing but grant reclaims.
     - 2x2, 8x8
   * - ``grant_late``
     - Every tile keeps 4 line requests open to the first east controller,
       whose quota is set to 4, its grant timeout to 16 cycles (below every
       GRANT round trip) and its latency to 20 to 40 cycles, for 20,000
       cycles. Every burst must end OKAY with its data, the fault log must
       hold nothing but grant reclaims, and no request may wait longer from
       its address handshake to its response than the limit below.
     - 2x2, 4x4 (manual)
   * - ``reconf_snoop_cross``
     - Commands six repartitions in turn between a split case and the
       whole mesh (``two_part_4x4`` and ``default_4x4`` on 4x4,
       ``two_rows_2x2`` and ``default_2x2`` on 2x2, ``two_part`` and
       ``default`` on 8x8, ``+cross_rounds`` changes the count). Before each
       command every tile fills its snoop slots, keeps its snoop stream
       full, and sends C_REQ and C_RSP messages, mostly to tiles of its own
       column, so that they share the spanning-tree links with the snoops
       and their acks. The command comes 20 to 419 cycles after the snoops
       start, drawn from the seed (``+cross_warmup`` fixes it). Until the sequence ends, tiles also send C_REQ
       messages to the tiles that the commit takes out of or brings into
       their partition. Each commit must come within 2,000 cycles by
       RECONF_CYCLES. Every snoop must complete without the timeout flag and
       pass the reconfiguration checks below. A request to a tile that the
       commit takes out of the partition must be rejected or delivered
       before the stops are released, and a request to a tile that it brings
       in must be rejected or delivered after the command. The log may hold
       only rejected requests and grant reclaims.
     - 2x2, 4x4 (manual), 8x8
   * - ``mem_far``
     - Every tile keeps the same number of line requests open at controller
       0, set from its quota and the entry timeout (see Load of mem_far).
       The farthest tiles (4 hops or more on 4x4, the one 2 hops away on
       2x2) send half writes and the others three reads in four. The
       controller takes 20 to 60 cycles for each request, so its entries
       stay full, and read data, refusals and GRANTs share its response
       port. A burst takes an AXI ID that no open burst of its tile holds.
       The load runs once at the reset quotas and once with the quota of
       partition 0 cut to 16 entries, so that the controller refuses without
       a break, each for 20,000 cycles (8,000 on 2x2, ``+far_window``).
       After each, every burst must end OKAY with its data, the mean wait
       from an address handshake to its response must stay within half the
       entry timeout, the far tiles must have completed at least half as
       many bursts per tile in the window as the nearest tiles, and the log
       must hold nothing but grant reclaims. The test reports the longest
       wait of the near and the far tiles and the count of reclaims, each
       of which is a GRANT whose resend came later than GRANT_TIMEOUT.
     - 2x2, 4x4 (manual), 8x8
   * - ``mrsp_behind_mreq``
     - The first east controller is made a hot spot. Its entries are kept
       full by a latency of 20 to 60 cycles, every tile keeps 16 line
       requests open there, and the tiles whose XY routes to it pass the
       output of another controller's router toward it keep 32 (tiles 12 to
       15 through the S output of (3,3) on 4x4, tile 2 through the E output
       of (0,1) on 2x2). The tiles that get their responses from that other
       controller through the same output (controller 3 and tiles 3, 7 and
       11 on 4x4, controller 0 and tiles 1 and 3 on 2x2) read from it one
       read at a time, in turn. The load runs three times for 20,000 cycles
       each (8,000 on 2x2, ``+rsp_window``). The first runs at the reset
       quotas. In the second only the tiles through the shared output send,
       each with every tile NI entry in use, to a controller that answers
       within 4 cycles, so that their requests reach the hot port through
       that output alone. In the third the quota of partition 0 at the hot
       controller is cut to 4 entries and those tiles keep 16 requests open,
       so that nearly every request is refused once and resent with the top
       grade.
       A probe times each response head from the M input of its
       controller's router to the L output of its tile. On the empty network
       a response must take exactly 2 cycles plus 3 per hop, and under the
       load no response may exceed the response limit below. Every burst
       must end OKAY with its data, and the log must hold nothing but grant
       reclaims.
     - 2x2, 4x4 (manual), 8x8
   * - ``reset_top``
     - ``rst_n`` in mid-traffic. A read, a write, a message and an APB read
       wait at the ports when the reset ends. Nothing may be accepted before
       cycle 64 (``YNK_INIT_CYCLES``), and all four must then complete.
     - 2x2, 8x8
   * - ``reset_tile``
     - ``tile_rst_n`` of one tile in mid-traffic. The other tiles' traffic
       must finish exactly, the reset tile's ports accept nothing while it is
       asserted, and requests waiting in the first cycle after it complete.
     - 2x2, 8x8
   * - ``reset_ctrl``
     - ``ctrl_rst_n`` of one controller in mid-traffic with a short entry
       timeout. Bursts that touched the controller may end OKAY or SLVERR,
       every other burst must be exact, and reads sent after the reset must
       be served.
     - 2x2, 8x8
   * - ``reset_status``
     - STATUS of a tile node and of a target NI node, read before, during
       and after ``tile_rst_n`` and ``ctrl_rst_n`` of that tile and
       controller. Bit 4 must read 1 only while the reset is held, and a
       line read through both NIs must complete after it.
     - 2x2, 8x8
   * - ``reset_last``
     - RLAST, every TLAST of the ``m_<c>`` streams and the controllers' WLAST
       must read 0 after each edge of a reset. The test covers ``rst_n`` of 5
       cycles from power-up, and after one-beat reads and a write it holds
       ``tile_rst_n`` and ``ctrl_rst_n`` low together, then each alone and
       then ``rst_n``, with accesses waiting as each ends. The harness
       asserts the same in every test.
     - 2x2, 8x8
   * - ``reset_one_cycle``
     - ``rst_n`` of exactly one edge from power-up, with the failed register
       of the east link receiver of router (0,0) set before that edge. Reads
       and writes from the four corner tiles and tile 1 to every controller,
       and messages across that link, must then complete.
     - 2x2, 8x8
   * - ``epoch_short_reset``
     - The reset epoch of one tile (STATUS bits 14:11) is advanced to 1 by
       its ``tile_rst_n``, and ``rst_n`` is then held low for one cycle, and
       in a second round for two. Afterwards every tile must read epoch 0,
       and reads through that tile and the next must complete.
     - 2x2, 8x8
   * - ``event_clear``
     - EVENT is read back to back while a tile rejects messages sent to
       itself and while a target NI reclaims grants with a GRANT_TIMEOUT of
       one cycle. Each record read must be valid with the fields of the
       event table, and every read with bit 0 clear, including the one right
       after a record, must be exactly 0. When the fault manager has moved
       the records into the log, EVENT of both nodes must read 0.
     - 2x2, 8x8
   * - ``reset_split``
     - 120 resets of tile 0 lasting one, two and three cycles while line
       reads from both controllers return to it, with flit errors on every
       link one word in 150 so that replays split the three-flit responses.
       The link error threshold is turned off for it (LINK_CFG), because
       errors this dense would fail the links. The bound tile checker
       asserts that the first flit of each class into an NI after its reset
       is a head. At least one reset must cut a packet open at the NI, a
       read after the last reset must complete, and no link may be reported
       failed. It needs the noisy channel build (``NOISE=1``). In ``make
       test-top_noise`` 50 resets cut an open packet, and each was followed
       by a head.
     - 2x2 (``make test-top_noise``)
   * - ``stale_rsp``
     - A read whose response is held at the controller across a reset of
       its tile. A new read with the same ID is sent after the reset, the old
       response is then released, and the new read must still return its own
       data. The stale response must be logged.
     - 2x2, 8x8
   * - ``partial_pkt``
     - A tile reset while its write packets are stuck behind a controller
       that stalls almost every cycle. The network must drain and the
       controller must serve every tile afterwards.
     - 2x2, 8x8
   * - ``partial_pkt_open``
     - In each of 8 rounds every tile writes 8 lines to controller 0, and
       the last tile is reset when it has taken 8 of its 16 W beats, one
       beat more in each later round. A write is injected whole after its
       last beat and takes three flits, so the resets meet the packets at
       different flits. At least one reset must cut a write packet open,
       which the target NI shows by logging a truncated request
       (TRUNCATED). Every tile must then write and read the controller.
     - 2x2
   * - ``reset_tile_held``
     - Tile 0 sends 40 C_REQ messages to a tile that holds TREADY low. It
       is reset only after its own TREADY has stayed low under TVALID for
       200 cycles, when the path back to its L input is full. Requests
       waiting in the first cycle after the reset must complete, and
       messages sent through the same input afterwards must be delivered.
     - 2x2
   * - ``reset_ctrl_rsp``
     - Every tile reads 8 lines from the last controller, which is reset
       once a quarter of the reads have left its port. The controller answers
       each read 400 cycles after its AR, so no request is left in the
       network at the reset. A request sunk at the reset would log a SINK
       event at the controller's node, and a TRUNCATED event of the
       controller's own tile that meets it is only counted in EVENT_LOST. The round is repeated,
       up to 8 times, until a tile NI logs a truncated response (TRUNCATED)
       within 2,000 cycles of the reset and a read ends with SLVERR within
       that time, well inside the entry timeout. Reads of the controller may
       end OKAY or SLVERR, and every tile must then read it again.
     - 2x2
   * - ``lat_hop``
     - Zero-load latency, fitted by least squares over hop counts, from the
       tile AR handshake to the controller AR handshake and from the first
       beat at one tile's stream to the first beat at another's. The slope
       must not exceed 3 cycles per hop.
     - 2x2, 8x8
   * - ``lat_corner``
     - Cycles from the AR handshake at tile (0,0) to the cycle at which the
       header flit of that read enters the input register of the target NI
       at the far corner (controller 7 at (7,7) on the 8x8 mesh). The limit
       is 50 cycles at 14 hops and is lowered by 3 cycles for each hop fewer.
       The AR handshake at the controller and a write are reported but not
       judged.
     - 2x2, 8x8
   * - ``uniform``
     - Every tile offers 0.3 flits per cycle of coherence requests and
       responses (header only, one or two data beats, each class half the
       time) to uniformly random other tiles, over 1,000 cycles of warm-up
       and a measured window of 10,000 cycles (``+load_window`` changes the
       window). At the end of the window no tile may hold more than 16
       offered flits that its NI has not started to take. The limit does not
       depend on the window, so a tile whose NI takes 1% less than it is
       offered fails it. Every message must then be delivered once and in
       order per source, destination and class. The test reports the mean
       and 99th percentile of the latency from the first beat taken at the
       source to the last beat delivered.
     - 2x2, 8x8
   * - ``mixed_load``
     - The load, windows and checks of ``uniform`` with a fifth of the draws
       as line reads and writes to the controllers, at the load that the
       rule below allows.
     - 2x2, 8x8
   * - ``isolation``
     - Loads the two-partition case and saturates partition 0 from every
       member, with coherence requests alone and then with line reads and
       writes added. Each member keeps four two-beat C_REQ messages queued
       and sends to the other members in rounds, each member once per round
       in an order shuffled afresh. With memory traffic each member also
       keeps two line requests waiting (16 outstanding at most), a read and
       a write in each pair in drawn order. Partition 1 is first idle and
       then hot, with every other member keeping four C_REQ and four C_RSP
       messages queued to one hot spot, (7,5) on 8x8 and the top-right tile
       on smaller meshes. A partition is saturated when every one of its
       streams holds a message and asserts TVALID in every cycle of the
       window, and the test fails if one runs empty. The figure is the flits
       that partition 0 delivers per tile and cycle over 20,000 cycles after
       500 cycles of warm-up (``+iso_window``, ``+iso_warmup``). Both phases
       start from ``rst_n`` with the case loaded again, and each tile and
       each controller model draws from its own stream, seeded from the
       run's seed, so the idle and hot phases differ only in the load of
       partition 1. For each load the change with the neighbour hot must
       stay within 3%, and no burst may end with an error response. One run
       covers one seed (see Isolation seeds). ``+iso_traffic=coherence`` or
       ``+iso_traffic=memory`` runs one of the two loads alone. The reload
       after ``rst_n`` leaves out the writes of values that the register
       model shows the registers already hold, which on 8x8 are 1,638 of
       the case's 1,921 writes.
     - 2x2, 4x4, 8x8
   * - ``reconf_load``
     - Writes the shadow copies of the two-partition case and commits them
       under load twice, from reset each time. The first load is 0.3 flits
       per tile per cycle of coherence messages between tiles that share a
       partition in both configurations (``+load_rate`` gives another rate
       in thousandths of a flit), a line request from every tile every 100
       cycles and a snoop from every tile every 100, 500 or 2,000 cycles on
       the 2x2, 4x4 and 8x8 meshes. The coherence messages and line
       requests are capped together by the busiest channel (see Offered
       load). The second is the isolation test's hot spot in the tiles that
       move, with every other tile saturated.
       Each commit must come within 2,000 cycles of the command by
       RECONF_CYCLES, with DRAIN_TIMEOUT at the firmware minimum of 1,536.
       Traffic runs for 400 more cycles in the new partitions, every message
       and burst must then arrive once, and a snoop accepted around a commit
       must reach exactly the old or exactly the new membership.
     - 2x2, 8x8
   * - ``reconf_abort``
     - Under the first load of ``reconf_load``, a command with a
       DRAIN_TIMEOUT of 12 cycles must abort at step 1, log
       ``YNK_EVT_RECONF_ABORT`` from node 127 with detail 0 and keep the old
       active copies and epoch. A second command with the reset value must then commit
       within 2,000 cycles and read back as committed in STATUS.
     - 2x2, 8x8
   * - ``reconf_exclude``
     - One tile holds TREADY of its C_REQ stream low while other tiles send
       to it. A reconfiguration with the reset DRAIN_TIMEOUT must abort at
       step 1, log ``YNK_EVT_RECONF_ABORT`` and commit nothing. With the
       tile's drain exclude bit set, the next one must commit, read STATUS
       bit 2 as 0, and a SINK event must be logged. After the bit is cleared
       the tile takes new requests again.
     - 2x2, 8x8
   * - ``xni_exclude``
     - A line read from the last tile waits at controller 0 while the
       target NI's drain exclude bit is set, and the controller then
       answers it. With an entry timeout of 4,096 cycles, a second read sent
       during the exclusion must not reach the controller, must end with
       SLVERR and must leave a SINK event in the log. The first read must not
       complete before the bit is cleared and must then complete with OKAY
       and its data, and a third read after the exclusion must be served.
     - 2x2, 8x8
   * - ``first_access``
     - A read and a C_REQ message wait at the ports of the last tile through
       ``rst_n`` and then through its ``tile_rst_n``. Both must be taken at
       cycle 64 after ``rst_n`` and at the edge after the first one with
       ``tile_rst_n`` high (edge R + 1 of the NI reset table in the interface
       chapter).
     - 2x2, 8x8
   * - ``retry_repartition``
     - Controller 0 gets a quota of one entry for partition 0, which a held
       write fills. A write and a read of another tile are then refused with
       RETRY and held in its NI, and the two-partition case moves that tile
       to a window without their lines. When the entry frees, both must
       complete with DECERR, and neither may reach the controller.
     - 2x2, 8x8
   * - ``reset_during_repartition``
     - Writes the shadow registers of the two-partition case (``two_part``,
       ``two_part_4x4`` or ``two_rows_2x2``) and commands the repartition
       under coherence messages between tiles that share a partition in both
       configurations and line requests from every tile. A tile that the
       case moves sends and receives messages, and its ``tile_rst_n`` is held
       low for 12 cycles from 8 to 31 cycles after the command, drawn from
       the seed (``+reset_delay`` fixes it), while the sequence drains. The
       sequence must commit within 2,000 cycles by RECONF_CYCLES, and the
       reset must fall before its stops are released. A probe at every L
       output notes each domain head that a tile NI takes, and the head must
       carry the partition ID of its tile and of its source, in the old
       configuration before the release and in the new one after it.
       Messages to and from the reset tile may be lost or arrive truncated.
       Every other message and burst must arrive once. Afterwards every
       member sends a message to every other member of its new partition
       and a snoop, and the reset tile writes and reads back a line.
     - 2x2, 4x4 (manual), 8x8
   * - ``bcast_opposing``
     - Neighbouring tiles on one spanning-tree edge, (3,0) with (4,0) and
       (6,3) with (6,4) on 8x8, send 24 snoops each at once, with 30% valid
       gaps and 50% ready gaps. Every member must get every snoop exactly
       once, and every snoop must complete.
     - 2x2, 8x8
   * - ``bcast_cross``
     - As ``bcast_opposing`` from the two ends of row 0, so that the snoops
       cross in the middle of the row.
     - 2x2, 8x8
   * - ``uniform_noise``
     - The load and checks of ``uniform`` with one bit error per 10,000
       flits and per 10,000 sideband words on every link. It needs the noisy
       channel build (``NOISE=1``). Bit errors must have been injected and
       replayed, and no link may be reported failed. The test reports the
       damaged words and the go-back-N replays, counted from the sequence
       numbers that the transmitters send.
     - 2x2, 8x8
   * - ``tree_pairs``, ``tree_pairs_path``
     - Loads a case with tree-routed partitions (``snake`` and ``path13`` on
       8x8, ``tree_2x2`` and ``tree_rows_2x2`` on 2x2). Every member sends a
       C_REQ and a C_RSP message to every other member of its partition and
       one snoop, which must complete against the member count. No
       PART_DROP, CONN_DROP, NOPORT_DROP or DEST_DROP event may be logged.
     - 2x2, 8x8
   * - ``tree_repart``
     - Commits a case with tree routing and then the LBDR case again, each
       under coherence load between tiles that share a partition in both
       cases (``two_part`` and ``path13`` on 8x8, ``two_rows_2x2`` and
       ``tree_rows_2x2`` on 2x2). Every message must arrive once at its own
       destination, RECONF_CYCLES must stay at 2,000 or below, and no drop
       may be logged.
     - 2x2, 8x8
   * - ``tree_renumber``
     - C_REQ messages are held in the NIs by slow receivers while an LBDR
       case is switched to tree routing and the tree is then renumbered
       (``two_part``, ``path13``, ``path13_renum`` on 8x8, ``two_rows_2x2``,
       ``tree_rows_2x2``, ``tree_2x2`` on 2x2). Each message must reach its
       own destination, and no DEST_DROP may be logged.
     - 2x2, 8x8
   * - ``tree_tile_reset``
     - A tile of a tree-routed partition is reset with ``tile_rst_n``, and
       messages to and from it are queued so that they leave in the first
       cycles after the reset. Each must reach its own destination.
     - 2x2, 8x8

Offered load
------------

``uniform`` offers the 0.3 flits per node per cycle of the requirements to
the whole mesh. ``fuse_part`` keeps its messages inside each partition of its
case, ``mixed_load`` sends a fifth of its draws as line requests to the
edge controllers, and the first load of ``reconf_load`` and ``reconf_abort``
keeps its messages between tiles that share a partition in both
configurations, so their routes put more on some channels than a channel
can carry at that rate. Their load is therefore set from the busiest channel.

Before either test runs, ``dv/tb/run.sh`` asks the configuration checker
(``mix_load`` in ``dv/config/ynk_cfgcheck.py``) for the flits per cycle on the
busiest channel for each flit per node per cycle offered. The checker walks
the routes of the loaded registers with the test's mix, independently of the
RTL. Channels are the mesh links and the L and M ports in both directions,
and each carries one flit per cycle. A line request is a read or a write with
equal odds, so it carries two flits on average each way, as a coherence
message does, and its responses follow the M_RSP routes back.

The test offers 0.3 flits per node per cycle, or less where 0.3 would ask more
than 0.5 of a link of the busiest channel. It prints the channel, its figure
and the load it chose, and then applies the acceptance rule of ``uniform`` at
that load. ``+load_rate`` replaces the 0.3 before the cap.

For the reconfiguration tests the checker walks the routes of the case that
the test commits, with line requests as a sixteenth of the flits (one line
request per tile every 100 cycles beside 0.3 flits of coherence messages,
and proportionally fewer at a lower rate). The tests print the capped total,
and 15/16 of it is coherence traffic. Before the commit the same partners
use the reset routes, which load their busiest link less: at 0.3 flits of
coherence messages per tile, a count over the XY routes gives 0.44 flits per cycle on the
4x4 mesh and 0.82 on the 8x8 mesh, where ``ynk_cfgcheck.py --uniform 0.3``
gives 0.55 and 1.13 for the routes of the case. Without the cap, the 8x8
network takes thousands of cycles to drain after the commit of
``reconf_load``, and snoops whose acks travel on C_RSP behind that traffic
time out.

The margin is wide because the mesh saturates well before its busiest link
is full. With a margin of 0.9 on the 4x4 mesh, ``mixed_load`` and
``fuse_part`` left thousands of flits waiting at 0.60 and 0.83 of a link on
their busiest channels. With the margin of 0.5 both are accepted in full,
and ``uniform`` is accepted in full on the 8x8 mesh with 0.61 of a link on
its busiest channel.

.. list-table::
   :header-rows: 1
   :widths: 20 12 22 22 24

   * - Test
     - Mesh
     - Busiest channel
     - Flits per cycle per flit offered
     - Load offered
   * - ``fuse_part``
     - 8x8
     - (2,0) E
     - 3.739
     - 0.133
   * - ``fuse_part``
     - 4x4
     - (1,0) E
     - 1.800
     - 0.277
   * - ``mixed_load``
     - 8x8
     - (0,4) N
     - 3.824
     - 0.130
   * - ``mixed_load``
     - 4x4
     - (1,1) E
     - 1.453
     - 0.300
   * - ``mixed_load``
     - 2x2
     - (0,0) L
     - 1.000
     - 0.300
   * - ``reconf_load``, ``reconf_abort``
     - 8x8
     - (0,4) S
     - 4.136
     - 0.120 (checker only, not run)
   * - ``reconf_load``, ``reconf_abort``
     - 4x4
     - (0,2) S
     - 1.892
     - 0.264
   * - ``reconf_load``, ``reconf_abort``
     - 2x2
     - (0,1) E
     - 1.031
     - 0.320, not capped

Isolation seeds
---------------

The requirement bounds the change of partition 0's throughput when its
neighbour is hot, so ``isolation`` judges the change within one seed. The
idle and hot phases of a seed offer partition 0 the same messages in the same
order from the same state, and what differs between them is the interference
and the timing that it moves. The idle figure of different seeds differs by
the window-to-window variation of a count of delivered messages, which on
the 8x8 mesh was 1.65% over three seeds at 20,000 cycles. That spread says
how well one window measures the saturation throughput, not how much the
neighbour takes, so it is reported and not judged.

Each seed runs as a separate invocation of the bench, and ``run.sh`` lists
them as ``isolation_seed1``, ``isolation_seed2`` and ``isolation_seed3``. On
the 8x8 mesh ``make test-full-top`` runs them in parallel with its other
tests. After the verdicts ``run.sh`` prints, for each load, the idle figures
of the seeds that ran and their spread (the largest less the smallest over
their mean). ``make test-top`` runs seed 1 alone, which keeps the 2x2 suite
within its time, and you can add the others by name:

.. code-block:: sh

   MESH_X=2 MESH_Y=2 dv/tb/run.sh isolation_seed1 isolation_seed2 isolation_seed3

The test also prints the standard error of the change, from 1,000-cycle
batches of both phases (``+iso_batch``), beside the change itself.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 12 14

   * - Mesh and load
     - Alone, seeds 1, 2 and 3
     - Neighbour hot, seeds 1, 2 and 3
     - Change, largest
     - Idle spread
   * - 2x2, coherence only
     - 0.99995, 0.99995, 0.99995
     - 0.99995, 0.99995, 0.99995
     - 0.00%
     - 0.00%
   * - 2x2, with memory
     - 1.33170, 1.33242, 1.32828
     - 1.33258, 1.33320, 1.32915
     - +0.07%
     - 0.31%
   * - 4x4, coherence only
     - 0.28536, 0.28640, 0.28610
     - 0.28536, 0.28640, 0.28610
     - 0.00%
     - 0.36%
   * - 4x4, with memory
     - 0.51010, 0.51011, 0.51010
     - 0.50738, 0.50910, 0.50949
     - −0.53%
     - 0.00%

Figures are flits per tile per cycle over 20,000-cycle windows, and every
run passed with no error response. Seed 1 of the 2x2 mesh ran in ``make
test-top``, and seeds 2 and 3 from the same binary with ``+test=isolation
+seed=N +verilator+seed+N +case=dv/tests/cases/two_rows_2x2.apb``. The 4x4
figures come from ``MESH_X=4 MESH_Y=4 TEST_JOBS=2 dv/tb/run.sh
isolation_seed1 isolation_seed2 isolation_seed3``, which also printed the
spreads. Partition 0 of the 4x4 case shares no router or link with partition
1 under coherence traffic alone, so its batches were the same in both
phases. With memory traffic the 4x4 seeds gave the same idle figure to
within 0.002%, although their 1,000-cycle batches deviated by about 1.4%.
The cause has not been traced. The README gives the 8x8 figures.

Reconfiguration checks
----------------------

In ``reconf_load``, ``reconf_abort``, ``reconf_snoop``, ``reconf_exclude``,
``reconf_bcast`` and ``reconf_snoop_cross`` a watcher beside the
scoreboard follows every sequence on the APB port and every snoop from its
acceptance to its completion. It takes the command from the write to
RECONF_CMD, the outcome from the first STATUS read with bit 1 clear, and the
release of the stops from RECONF_CYCLES. The scoreboard already finds a lost
message or burst (an expectation still open after the drain), a duplicate
(a message or snoop copy that no expectation takes) and a snoop that reaches
neither exactly its old nor exactly its new members. The watcher adds the
checks below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Check
   * - A commit under load comes within 2,000 cycles
     - RECONF_CYCLES of every sequence that commits is 2,000 or less.
   * - A snoop is counted against the membership it was sent to
     - Every tile that the snoop reached has handed its ack to its NI before
       the completion arrives.
   * - A snoop injected before the stop completes on the old configuration
     - A snoop that reached exactly its old members, where the two differ,
       completes before the stops of a commit during its life are released.
   * - A snoop held through the commit uses the new configuration
     - A snoop that reached exactly its new members, where the two differ,
       was first delivered after a committed sequence released its stops. An
       aborted sequence allows only the old members.
   * - Traffic goes on in the new partitions
     - Every member tile whose member mask a commit changed receives a
       message after the release.

Only ``reconf_snoop``, ``reconf_load`` and ``reconf_snoop_cross`` move tiles
while snoops are out, and only ``reconf_snoop_cross`` also sends messages
across the boundary that the commit moves. A snoop accepted in
the few cycles between the STATUS read that shows a commit and the test's
update of the register model can reach its old members without an error,
because the watcher then cannot tell it from one accepted before the
command. For the same reason an ack accepted while a commit may be under way
is allowed to be forwarded or rejected when the old and the new membership
disagree about its snooper, because the NI checks it against the membership
that is active when it is injected.

Snoop completion bound
----------------------

``snoop_fair`` times each snoop from its acceptance by the NI, or from the
completion that freed its slot when that is later. The ninth snoop of a tile
can take a slot only at the first completion of that tile, so the time it
waits behind its own tile's eight slots does not count. The bound is the
worst-case completion of the router chapter (see Wait bound there), taken
for the largest partition of the mesh and the longest zero-load round trip
from a source to a member on the spanning tree and back by XY. It is 227
cycles on the 2x2 mesh, 731 cycles on the 4x4 mesh and 2,699 cycles on the
8x8 mesh.

Snoops cut by a failed link
---------------------------

In ``snoop_split_fault`` the snoops that are open when the link is damaged,
and those accepted before the bypass commit, may lose copies or acks to the
failure. The scoreboard lets each of them complete with the timeout flag,
and then only its copies that arrive later are taken as late. Such a snoop
must have lost a copy or an ack, so at least one member got no whole copy
or had no ack handed to the snooper's NI 16 cycles or more before the
completion. A copy may
arrive cut, as the beats that crossed and one zero beat with TUSER[14] set,
and the tile does not ack it. A snoop that completes without the flag must
have reached every member whole, and no member may get two copies of one
snoop. An ack that the NI rejects for want of a first hop is taken as
lost. Every snoop accepted after the commit must complete without the flag.

The probes on the links and L ports note when each snoop head first leaves
each router. A snoop is split across groups at the failure when its head
has left one end of the link on some ports of its set before the cycle of
the first ``LINK_FAIL`` record and not yet on the others. The set is the
router's spanning-tree ports, less the port toward the source, plus L
unless the router is the source.

Ack tracing
-----------

In ``snoop_fair``, ``reconf_snoop`` and ``reconf_snoop_cross`` the
scoreboard traces the acks of the first 20 snoops that complete with the
timeout flag, and of up to 8 snoops still open after a drain. For each
member whose ack has not reached the snooper's NI it prints where the snoop
or the ack waits:

* the copy has not been delivered to the member,
* the ack is queued in the tile's stream master behind other messages,
* the ack is offered with TREADY low, with the cycle it was first offered,
* the ack was accepted by the member's NI and has not yet been handed to
  the snooper's NI, with the cycle it was accepted.

The L-port probe notes each ack handed to a tile NI by its snooper, member
and tag, which tells the last case from an ack already counted.

Fault log checks
----------------

The fault log keeps 32 records, and an event that arrives while it is full
is only counted in LOG_OVERFLOW. ``mem_hot``, ``mem_busy``, ``grant_late``,
each phase of ``mem_far`` and each round of ``reconf_snoop_cross`` must find
no entry timeout in the log, so they read it while their load runs. A
background reader pops every record through LOG_INFO, LOG_DATA and LOG_POP,
and looks again 16 cycles after it finds the log empty. The APB model lets
the reader and the test take turns, one access at a time. At the end the
test takes what is left in the log and in the EVENT registers of the nodes,
and it fails if LOG_OVERFLOW rose while the log was read, because an
overflowed record cannot be read back.

A node that is still waiting for its record to be read counts its next event
in EVENT_LOST, so events raised at one node less than about 35 cycles apart
never become records. The test prints their count for the tile nodes and the
target NI nodes and does not fail on it. An entry timeout among them still
fails the test, because its burst ends with SLVERR, which the scoreboard does
not expect.

Wait limit of grant_late
------------------------

``grant_late`` refuses nearly every first send, so each request holds an
entry of the target NI for a GRANT round trip, the controller's latency and
its two data beats. A crossing takes 3 cycles per hop and 8 cycles in the
NIs, as in the latency target of the requirements (50 cycles at 14 hops).
With N requests open, Q entries and a mean busy time B per request, the
entries serve every open request once in N × B / Q cycles, which by Little's
law is the mean wait. A request can wait one such pass plus the round trip to
the farthest tile, and one more for each of the four grants that its tile can
lose to the miss levels of the target NI, so the limit is five passes. The
test prints the figures. On the 8x8 mesh the limit lies above the entry
timeout of 16,384 cycles, so a request that waits that long fails by its
SLVERR first. The 8x8 run on d8872f4 served 0.0392 requests per cycle, a
mean wait of 6,531 cycles against the 5,472 of one pass less the round trip,
and has not been repeated.

.. list-table::
   :header-rows: 1
   :widths: 16 14 20 16 16 18

   * - Mesh
     - Open requests
     - Busy per request (mean round trip)
     - One pass
     - Limit
     - Longest wait seen
   * - 2x2
     - 16
     - 54.0 (22.0)
     - 244
     - 1,220
     - 416
   * - 4x4
     - 64
     - 63.0 (31.0)
     - 1,054
     - 5,270
     - 2,962
   * - 8x8
     - 256
     - 85.5 (53.5)
     - 5,566
     - 27,830
     - 13,392 (d8872f4)

Load of mem_far
---------------

``mem_far`` sets the requests that every tile keeps open from the quota of
partition 0 at controller 0 and the entry timeout of the tile NIs, so that
the mean wait expected by Little's law is at most half the entry timeout.
With N requests open and one request served every C cycles, the mean wait is
N × C. Once the controller refuses, the interface chapter allows it about 9
cycles per request, and its Q entries admit Q requests per mean time B that
an entry is held. B is the mean round trip of a GRANT and its resend (3
cycles per hop and 8 in the NIs each way, averaged over the tiles), the mean
latency of 40 cycles and two data beats. The test takes C = max(9, B / Q) and
N = T / (2C) for an entry timeout of T cycles, shares N equally among the
tiles, and keeps at most 32 open per tile. At the reset entry timeout of
16,384 cycles and both quotas of the test, C is 9 on every mesh.

.. list-table::
   :header-rows: 1
   :widths: 12 16 14 22 14 22

   * - Mesh
     - Round trip, B
     - C (Q = 64, 16)
     - N at most, per tile
     - Open
     - Expected mean wait
   * - 2x2
     - 22.0, 64.0
     - 9, 9
     - 910, 32 (227 before the cap)
     - 128
     - 1,152
   * - 4x4
     - 31.0, 73.0
     - 9, 9
     - 910, 32 (56 before the cap)
     - 512
     - 4,608
   * - 8x8
     - 53.5, 95.5
     - 9, 9
     - 910, 14
     - 896
     - 8,064

The test fails when the measured mean wait exceeds half the entry timeout,
which shows that the controller served requests more slowly than the 9
cycles that the interface chapter allows. The longest wait is reported and
not judged, beyond the entry timeout that every burst must meet to end OKAY.

Because every tile keeps the same number of requests open, a controller that
serves requests in arrival order and grants round robin over tiles gives
every tile the same number of completed bursts. A far tile only adds its
longer round trip to each wait, which on the 8x8 mesh is at most 78 cycles
more than a near tile's, under 1% of the expected wait. Each grant that a
tile loses costs that request one more pass, and the interface chapter allows
four such losses between resets, which is about a tenth of the 35 bursts
that an 8x8 tile completes in the window. The test therefore requires the
far tiles to complete at least half as many bursts per tile in the window as
the nearest tiles (the controller's own tile and those one hop from it). A
lower ratio means that the far tiles lost a share of the controller, not
only a round trip. The 8x8 run fails this check, as the known issues
record.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - Mesh and phase
     - Bursts
     - Mean wait (expected)
     - Longest wait
     - Far to nearest
     - Grant reclaims
   * - 2x2, reset quotas
     - 3,149
     - 330 (1,152)
     - 558
     - 0.82
     - 0
   * - 2x2, quota of 16
     - 1,478
     - 718 (1,152)
     - 1,126
     - 0.98
     - 0
   * - 4x4, reset quotas
     - 8,123
     - 1,299 (4,608)
     - 2,648
     - 0.89
     - 0
   * - 4x4, quota of 16
     - 3,623
     - 3,023 (4,608)
     - 5,137
     - 0.96
     - 13

Waits are in cycles from the address handshake to the response. The 2x2 run
is from ``make test-top`` and the 4x4 run from ``MESH_X=4 MESH_Y=4
dv/tb/run.sh mem_far`` (seed 1), and both passed with every burst OKAY. The
quota of 16 served 0.17 and 0.16 bursts per cycle, about 6 cycles per
request.

Response limit of mrsp_behind_mreq
----------------------------------

The router chapter bounds the wait of an M_RSP head at an output in grants
(L + 3(N - 1), with the age limit L), under conditions the test cannot hold
at every router of a route. The test therefore starts from the
requirements' zero-load figure of 3 cycles per hop and adds what round
robin allows when every request at an output has the same rank. A response head crosses the first
router in 2 cycles and every hop in 3. At the output of each router on its
route, round robin lets one packet of 3 flits from every other input of that
router go first, and the packets that already own the other 4 VCs of the
output send at most 2 more flits each. At each input after the first, the
VC pick serves the other 4 VCs of the input once. For a route of h hops the
limit is 2 + 7h cycles plus 3 × (P − 1) + 8 cycles for each router of the
route, where P is its port count (6 with an M port, 5 without).

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Mesh and route
     - Hops
     - Zero load
     - Limit (cycles)
   * - 2x2, (0,1) to tile 3
     - 1
     - 5
     - 55
   * - 2x2, (0,1) to tile 1
     - 2
     - 8
     - 82
   * - 4x4, (3,3) to tile 11
     - 1
     - 5
     - 52
   * - 4x4, (3,3) to tile 7
     - 2
     - 8
     - 82
   * - 4x4, (3,3) to tile 3
     - 3
     - 11
     - 109

Tile reset during a repartition
-------------------------------

``reset_during_repartition`` committed every sequence and found no head
outside its partition in the runs below, each with the 12-cycle reset of the
moving tile (tile 3 on 2x2, tile 15 on 4x4). The reset delay counts from the
APB write of RECONF_CMD.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - Reset delay (cycles)
     - RECONF_CYCLES
     - Heads before and after the commit
   * - 2x2, seeds 1 to 8
     - 9 to 31
     - 76 to 83
     - 224 to 234, 325 to 332
   * - 2x2, seed 1, ``+reset_delay`` 40 to 78
     - 40 to 78
     - 79 to 83
     - not recorded
   * - 4x4, seed 1
     - 27
     - 169
     - 810, 1,008

Seed 1 of the 2x2 mesh ran under ``MESH_X=2 MESH_Y=2 dv/tb/run.sh``, and the
other 2x2 runs started the same binary by hand with ``+seed`` and
``+case=dv/tests/cases/two_rows_2x2.apb``. The 4x4 run came from ``MESH_X=4
MESH_Y=4 dv/tb/run.sh reset_during_repartition``. With ``+reset_delay``
120 the reset falls after the release, and the test fails, as it must.

Mesh testbench
--------------

The mesh testbench (``dv/unit/mesh``) drives every L and M port of
``ynk_mesh`` with a flit-level endpoint, one per tile and one per controller,
and checks every delivered flit against one ordered queue per destination,
source and class. A flit is compared whole apart from its lookahead port, so
a flit that is lost, duplicated, damaged or reordered within its VC fails the
test. ``make test-mesh`` runs it on the 4x4 mesh, and ``make test-full-mesh``
on the 8x8 mesh.

Its ``random`` test offers uniform random load open loop. Each endpoint adds
its rate to its offer every cycle and queues the packets in a source queue
of unbounded depth, whatever that queue already holds. Tiles send packets of
one to three flits to uniformly random other tiles on C_REQ and C_RSP, one
packet in 32 to a random controller on M_REQ, and one in 8T (T tiles) as a
snoop broadcast. Controllers send M_RSP packets to random tiles. Every
endpoint holds back each credit return on one cycle in ten.

The rate is set as the top-level loads are (see Offered load). Before the
bench runs, the make target asks the configuration checker
(``ynk_cfgcheck.py --mesh-bench XxY``, function ``endpoint_load``) for the
busiest channel of this mix on the reset routes and spanning tree, in flits
per cycle for each flit offered per endpoint, and passes it as
``+peak_link`` and ``+peak_at``. The test offers 0.3 flits per endpoint per
cycle, or less where 0.3 would load that channel with more than half a link.
``+load_rate`` replaces the 0.3 before the cap, and without ``+peak_link``
the test fails.

.. list-table::
   :header-rows: 1
   :widths: 16 20 32 32

   * - Mesh
     - Busiest channel
     - Flits per cycle per flit offered
     - Load offered
   * - 4x4
     - (1,1) E
     - 1.556
     - 0.300 (cap 0.321)
   * - 8x8
     - (0,3) N
     - 2.581
     - 0.193

The test warms up for 1,000 cycles and then measures 3,000, or 10,000 in
``noise``. Offered load counts the flits generated in the window, accepted
load the flits that left the source queues into the mesh, and delivered load
the flits ejected, snoop copies included. The load is accepted in full when
no source queue holds more than 16 flits at the end of the window. Latency is
taken over the flits offered in the window, from the source NI's output
register to the destination NI's input register, and from the offer with the
time in the source queue included. ``+load_rate=N`` (flits per 1,000 cycles)
and ``+load_window=N`` change the rate and the window.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Run (4x4, seed 1)
     - Offered
     - Accepted
     - Largest queue at the end
     - Latency from injection, mean and 99th percentile
   * - ``make test-mesh``, ``random``
     - 0.2999
     - 0.2999
     - 0 flits (2 sampled)
     - 13.1 and 34 cycles
   * - ``make test-mesh``, ``noise`` (one word in 10,000 damaged)
     - 0.3000
     - 0.3000
     - 0 flits (2 sampled)
     - 12.9 and 31 cycles
   * - ``random`` with ``+load_rate=400``, capped
     - 0.3209
     - 0.3210
     - 2 flits (2 sampled)
     - not recorded

Loads are in flits per endpoint per cycle. Every flit was delivered intact
and in order, 32,766 in ``random`` and 71,527 in ``noise``, where 15 flits and
43 sideband words were damaged. Counted from the offer, the mean latency was
14.8 and 14.6 cycles. The two runs took 14 s and 29 s of simulation. The
README gives the 8x8 results.

CI run time
-----------

``.ci/run`` runs ``make -O -j "$(nproc)" formal lint elab test mutants
coverage``. Make starts the goals in the order given. The 2x2 mesh proof,
the longest single job, therefore starts at once with the other proofs
beside it, and the 8x8 lint follows. The mutants come after the test
suites, because their script keeps two builds or tests going and so fills
both cores to the end. On a two-core machine the jobs share both cores for
nearly the whole run, and the run takes about half of the processor time of
all six targets. The README gives the time of the last two-core run.

Each figure below is the user and system time of one target run alone under
``/usr/bin/time`` on 8133ab8 with the 2x2 top level at ``-O1``, on a shared
8-core machine under a load average of about 10, so the figures can be
compared with each other but not with a dedicated runner. ``make coverage``
ran as ``dv/coverage/run.sh`` over the data of ``make test``, because the
target itself runs its suites again.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Processor time
     - Main share
   * - ``make test``
     - 2,565 s
     - the 2x2 top level (881 s), the 4x4 mesh (440 s) and the noisy 2x2
       top level (277 s)
   * - ``make formal``
     - 1,284 s
     - the 2x2 mesh task, measured on e0ab931 (see the formal chapter)
   * - ``make mutants``
     - 1,312 s
     - the builds and baselines of the mutant copies
   * - ``make lint``
     - 276 s
     - Verilator on ``ynk_noc_top`` at 8x8 (258 s)
   * - ``make elab``
     - 197 s
     - ``check`` on the 2x2 top level (104 s of 142 s)
   * - ``make coverage``
     - 26 s
     -

Lint
~~~~

Verilator lints the mesh build at 2x2 (``LINT_PARAMS_ynk_mesh`` in the
Makefile), and slang still elaborates it at 8x8. The routers of the mesh
take only ``HAS_M`` from their position, and their coordinates are ports,
so the 2x2 mesh holds both router variants of the 8x8 mesh with the same
parameters. ``ynk_mesh.v`` and ``ynk_mesh_links.v`` reach each of their
generate branches there (``g_link`` and ``g_edge`` on every side,
``g_ctrl`` and ``g_no_ctrl``). Odd sizes are not used, because the 3x3 mesh
gives five warnings. The top level is linted at 8x8, because its tiles take
the mesh size as a parameter and give width and unused-bit warnings at 4x4.

Verilator 5.052 runs its whole pipeline under ``--lint-only``, through
scheduling and C++ generation, and then writes no file. ``make lint``
therefore turns off the optimizations that only shape that C++
(``-fno-dfg -fno-life -fno-life-post -fno-localize -fno-combine -fno-subst
-fno-subst-const -fno-expand -fno-merge-cond -fno-reloop -fno-func-opt``).
The width, unused, latch and blocking-assignment checks come before these
stages, and a combinational loop is still found by the scheduler. DFG only
removes dependences, so without it the scheduler can see more loops, never
fewer. A small design with a latch, a blocking assignment in clocked logic
and a loop through two instances gives the same warnings with and without
these options.

Builds and suites
~~~~~~~~~~~~~~~~~

The suites that ``make coverage`` measures are already built with coverage
counters in ``make test`` itself, and ``make coverage`` only merges their
data, so no testbench is built twice for the two targets. No two suites of
``make test`` build the same RTL with the same parameters and defines
(``router`` and ``router_small``, ``xni``, ``xni_small`` and
``xni_narrow``, and ``tni`` and ``tni_narrow`` differ in their parameters).
The unit suites compile their C++ at ``-O0``, and ccache serves the
Verilator runtime to every build. Verilator joins the C++ of a build into as
many files as its ``-j`` value, and a finer split compiles more slowly.

The 2x2 top level is built three times in CI (``test-top`` with coverage,
``test-top_noise`` with the noisy channel and the mutant copy). ``top_noise``
could share the ``test-top`` build only if every top-level test ran on the
noisy channel model at a zero error rate.

The mesh proof (4.2 GB at its peak) and the lint of the 8x8 top level
(5.6 GB) start together, so the first minutes of the run need about
10 GB of memory.
