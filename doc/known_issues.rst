Known issues
============

This is the one list of failing tests, missed targets and features that are
not built yet. A failing test stays in its suite and is listed in
``dv/known_failures.txt`` as well, so it is reported as a known failure and
does not fail ``make test``. The list names the suite: ``top`` is the 2x2 top
level in ``make test``, ``top8`` the 8x8 top level in ``make test-full`` and
``formal`` the proofs of ``make formal``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top8`` ``reconf_load``
     - In the last 8x8 run, with acks sent ahead of the tile's backlog, the
       uniform phase committed 1,930 cycles after the command and the hot-spot phase
       536 cycles after it, both by RECONF_CYCLES. Snoops that the tiles had
       handed to their NIs before the command and that the C_SNP stop held
       through the commit reached the 47 other members of their new
       partition and none of the moved tiles, which is the rule of the
       reconfiguration chapter, but completed by the snoop timeout (41
       errors). The member count is taken at injection from the active mask
       (tile NI test ``snoop across a repartition``), and ``reconf_snoop``
       passes on the 2x2 mesh. The 30 completions that the log prints came
       in one cycle, 4,096 cycles after the stops were released, and the network
       drained only 9,300 cycles after the commit. After the commit the
       48-member partition gets the backlog that its tiles built up during
       the sequence, on routes that need 2.66 flits per cycle on the link
       east from (2,2) at this load (``ynk_cfgcheck.py --uniform 0.3``), and
       the acks travel on C_RSP behind that traffic. That the acks were
       delayed there, and not lost or miscounted, has not been shown on the
       8x8 mesh.
   * - ``top8`` ``reconf_abort``
     - In the last 8x8 run, with acks sent ahead of the tile's backlog, the
       12-cycle drain timeout aborted at step 1 and logged the abort as
       required. The next command, with the reset DRAIN_TIMEOUT, aborted at
       step 2 after 1,759 cycles, because snoops stayed outstanding in the
       broadcast units. Snoops then completed by the snoop timeout although
       every member had received them, among them one that tile 0 sent at
       the start of the load, 1,000 cycles before the first command. Late
       acks are therefore not limited to snoops held across a commit (see
       ``reconf_load``), and their cause has not been traced. The test
       passes on the 2x2 and 4x4 meshes.
   * - ``top8`` ``isolation``
     - The spread of the idle figure cannot be brought well below 1% within
       an hour of 8x8 simulation with this load. The figure varies like a
       count of delivered messages (3.48% per 1,000-cycle batch on the 4x4
       mesh, independent from batch to batch), and on the 8x8 mesh a spread
       of 0.5% over three seeds needs windows of about 120,000 cycles per
       phase, where an hour allows 19,000 to 32,000 (see the isolation window
       in the testbench chapter). On 8x8 with coherence only and
       20,000-cycle windows, the change was 0.00% and the idle figure spread
       1.65% over seeds 1 to 3 (0.08284 to 0.08422 flits per tile per
       cycle), above the test's limit of 0.5%. The 4x4 mesh is no better
       placed: with coherence only and 64,000-cycle windows the change was
       0.00% and the idle figure spread 0.90% (0.28310 to 0.28567), where
       the batches predicted 0.74%, so the 4x4 run fails the limit too. Its
       earlier spread of 0.17% at 32,000 cycles was a favourable draw. With
       memory traffic at 32,000 cycles the 4x4 change was +0.13%, with a
       standard error of 0.41% from the paired batches, and the spread 0.69%. The
       test passes on the 2x2 mesh, whose partition 0 has two tiles.
       The 8x8 run of the current form with seed 1 answered reads and writes
       of tiles 6, 7, 13, 14 and 15, next to controller 4 at (7,1), with
       SLVERR between cycles 109,130 and 109,194, in the memory phase of
       partition 0 with partition 1 idle and no fault injected. A network
       without faults must answer every request with OKAY. The cause has not
       been found. The errors came within one 64-cycle scan of the tile NI
       entry timeouts, which points to requests that waited 16,384 cycles
       (the reset TIMEOUTS) for a response or a GRANT, but that has not been
       checked. ``mem_hot``, which offers line requests from every tile to
       one east controller at saturation with the reset timeouts and fails
       on any SLVERR or logged timeout, passes on the 2x2 mesh and has not
       been run on the 4x4 or 8x8 mesh.
   * - ``top8`` ``fuse_part``
     - The last 8x8 run (the ``make test-full`` build with the arguments of
       ``dv/tb/run.sh``) offered 0.3 flits per member per cycle, which the
       turn-model routes of the 47-member partition of ``two_part_fused``
       cannot carry, because they put 1.12 flits per cycle on the link east
       from (2,0). 0.2060 was accepted, with 3,143 flits left waiting at tile
       (0,7). The test now offers 0.133, which puts 0.5 flits per cycle on
       that link (see the testbench chapter), and has not been run at 8x8
       since. The same run counted 12 ``MSG_REJECT`` records and 4 lost
       events where the test expected 6 rejections. The 16 events were 16
       rejected messages, because 10 of the snoops had a header-only first
       beat followed by a second beat, which the interface chapter rejects
       for its length. The snoops are now legal, and the test counts the
       rejections from the error messages that come back. It passes on the
       2x2 mesh, which has no load phase, and on the 4x4 mesh (``MESH_X=4
       MESH_Y=4 bash dv/tb/run.sh fuse_part``), where ``two_part_fused_4x4``
       needs 0.54 at 0.3 and the test offers 0.277.
   * - ``top8`` ``link_fail_mid``, ``link_silent``
     - In the last 8x8 run (``make test-full-top``) both tests failed on
       ``a_head_when_closed`` of class 0 (C_REQ) in ``ynk_tile_ni_chk.sv`` at
       the tile NI of (3,3), after the link from (3,3) to (4,3) failed (the
       interrupt came 46 and 271 cycles after the damage began). The tile NI
       checked a coherence message's destination in every cycle, so a
       message to (4,3) whose head had left when the link failed was
       rejected half injected, and the next message of the class started
       while its packet was open. The tile NI test ``link cut under a
       message`` gives the same assertion on the ingress before the fix. The
       check now decides at the head only, and both tests pass on the 2x2
       mesh. They have not been run on the 8x8 mesh since the fix.
   * - ``mesh8`` ``random``, ``noise``
     - In ``make test-full-mesh`` on b1cca5a the open-loop random test of
       the 8x8 mesh testbench (72 endpoints, tiles and controllers, 0.3
       flits per endpoint per cycle) accepted 0.2801 of 0.3000 over its
       3,000-cycle window, with 443 flits left in the source queue of
       endpoint 40, and 0.2785 with one word in 10,000 damaged over
       10,000 cycles (1,574 flits at endpoint 15). Every flit was delivered
       intact and in order, and the zero-load, stream and crossing-broadcast
       tests passed (44 cycles corner to corner). Endpoints 40 and 15 are
       the tiles at (0,5) and (7,1), whose routers also host a controller
       endpoint offering 0.3 of its own. With XY routing the busiest links
       of this mix, the edge columns between rows 3 and 4, carry 0.78 flits
       per cycle by calculation, and the queues grow at tiles on those
       columns. Where the router saturates in this mix has not been traced.
   * - ``top8`` ``mixed_load``
     - The last 8x8 run offered 0.3 flits per node per cycle with a fifth of
       its draws as line requests to the eight edge controllers, and 0.202
       of 0.301 was accepted. With XY routing every request travels along
       column 0 or column 7 after its row, so the link from (0,4) to (0,5)
       would have to carry 1.15 flits per cycle. The test now offers 0.130,
       which puts 0.5 flits per cycle on that link (see the testbench
       chapter), and has not been run at 8x8 since.
   * - ``formal`` ``ynk_formal_router_bmc``
     - On the router that builds every SA request from registers the task
       passed frames 0 to 8 and did not finish frame 9 of its depth of 10
       within the 1,800 s limit (frame 8 took 247 s under a load of about
       12), so it counts as failed. The registered requests add a route
       compute per VC head to every input, which enlarges the model.
       ``ynk_formal_router_ni_reset`` passed to its depth of 8 in the same
       run.

   * - ``xni`` ``grant_queue_full``
     - M_RSP credits are held until RETRY messages fill the target NI's
       message queue, and the quota of partition 1 is then raised so that a
       GRANT must wait for room. After the credits return, three GRANTs were
       reclaimed although the testbench resends a request on every GRANT it
       receives. Whether GRANTs are lost at the full queue or the test's
       bookkeeping of held requests is wrong has not been traced. The test
       was written against mutant M67, which drops the queue-room term of
       the GRANT handshake.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Uniform random traffic at 0.3 flits per node per cycle accepted in
       full, with one bit error per 10,000 flits
     - Without bit errors the target is met on the 8x8 top level (``make
       test-full``, ``uniform``: 0.3000 offered and accepted over a
       10,000-cycle window after 1,000 cycles of warm-up, 1 flit left
       waiting). The form with bit errors, ``uniform_noise``, has not been
       run on the 8x8 top level. On the 2x2 top level it passes at one error
       per 2,000 words (``make test-top_noise``), because a 2x2 link carries
       too few flits in the window for one error per 10,000. The random test
       of the mesh testbench offers 0.3 flits per endpoint per cycle open
       loop and accepts it in full on the 4x4 mesh (``make test-mesh``), and
       has not been run in that form on the 8x8 mesh.
   * - 480 MHz at the slow corner
     - On the router that builds every SA request from registers, ``make
       synth-router-m1`` meets the clock on register-to-register paths by
       +0.07 ns, short of the 0.15 ns wanted before placement, and misses
       it by 0.36 ns from ports. Its worst register path starts at an M
       input's VC count and runs through that input's request, an output
       arbiter and the N input's credit return into the credit count of the
       N link receiver. The worst port path is the same path started at
       ``s_mp_valid`` with the 625 ps port delay. These are the figures of
       the second attempt at this RTL (see the implementation chapter). The
       first attempt gave -0.62 ns and -0.54 ns (``make synth-router-m1``)
       and -0.48 ns and -0.61 ns (``make synth-router-m0``), both on the
       single gate that masked the own C bits for every input's route
       compute. The second attempt gave +0.10 ns register to register and
       -0.36 ns from ports without the M port (``make synth-router-m0``,
       worst port path from ``s_l_valid``). The tile (``make synth-tile``: -0.45 ns register to
       register, -0.42 ns from ports) has not been timed since the router
       built its SA requests from registers. The tile NI (``make
       synth-tile-ni``: +0.53 ns register to register, +0.25 ns from
       ports), the target NI (``make synth-target-ni``: +0.58 ns and
       +0.10 ns) and the configuration fabric (``make synth-cfg-fabric``:
       +1.11 ns and +0.40 ns) meet the clock.
   * - ``make pnr``
     - Not run. No run has reached detailed routing, so there is no layout
       figure of setup, hold or DRC. The reduced router synthesizes to
       72,433 cells (``make synth-pnr-router``), over the 60,000-cell guide
       of a layout run, and by the figure of about 18 GB for 60,000 cells it
       needs more memory than one run should take. Its cells are control
       logic that the reduced configuration keeps (see the implementation
       chapter). Before placement it misses the clock at the slow corner by
       0.08 ns register to register and 0.53 ns from ports. The tile NI,
       target NI and mesh runs have not been built, because the NIs accept
       only 256-bit flit and data widths and the runs use ``FLIT_WIDTH`` 8.
       The mesh places the router with the M port at all
       four tiles, because the router without it has no macro of its own.
       A synthesis of the mesh glue at the product's widths, with the blocks
       as black boxes, stopped in the flow's hierarchy pass for lack of a
       size for the black boxes. The mesh config now flattens the glue and
       strips every block parameter, and that synthesis has not run again.
   * - Reconfiguration under load within 2,000 cycles
     - ``reconf_load`` commits in 86 cycles under the uniform load and in 82
       under the hot spot on the 2x2 mesh (``make test-top``). On the 8x8
       mesh it has not given a verdict yet (failing tests above). If every
       class is saturated toward one tile at once, no drain order fits in
       2,000 cycles, and the sequence aborts at its drain timeout.

Not built or not run
--------------------

* In the ``bypass_router_3_3`` case the domain network is split into two
  partitions (rows 0 to 3 and 4 to 7), so that each partition meets the hole
  at its edge.
* The 48-tile partition of ``two_part`` cannot accept uniform traffic at 0.3
  flits per member per cycle. Its turn-model routes (X first, Y first to SE)
  would need 1.13 flits per cycle on the link east from (2,0), and 1.12 in
  ``two_part_fused`` (``ynk_cfgcheck.py --uniform 0.3``), so it can take at most
  about 0.26 flits per member per cycle. In ``isolation`` at 8x8 it took 0.08363
  flits per tile per cycle alone with seed 1 (the run was stopped after that
  phase). Up*/Down* routes (``ynk_cfggen.py --updown``) need 2.66 on the link
  east from its root (2,2), and with them the partition measured 0.062. No
  routing of that shape brings the four links between columns 3 and 4 below
  0.82.
* The 8x8 top-level testbench and the 8x8 mesh testbench take tens of minutes
  to build, so ``make test`` runs the top level on the 2x2 mesh and the mesh
  tests on 4x4. ``make test-full`` runs both at 8x8 and is not part of CI.
  The top-level test ``coherence`` loads an 8x8 configuration case and runs
  only there. The other tests that load a case use ``two_rows_2x2`` on the
  2x2 mesh.
* Of the fault tests of the fault chapter, ``router_dead`` and
  ``router_hb_stop`` pass on the 8x8 top level and ``link_fail_mid`` and ``link_silent`` fail there (above). The
  others have been run on the 2x2 top level only (``make test-top``), and
  their 8x8 cases exist (``bypass_router_7_5``, ``two_part`` and
  ``two_part_fused``).
* The controller models of the testbench pick among the responses that are
  ready with ``$urandom``, and the hot phase of ``isolation`` draws the data
  of its messages with ``$urandom`` too. Where the simulator keeps one
  generator for both, the idle and hot phases of one seed with memory traffic
  differ in the controllers' response order as well as in the hot neighbour,
  which adds to the noise of the change. This was found by reading the
  testbench, has not been checked in a run and is not fixed.
* A target NI loses M_RSP credits across a drain exclusion of its own node.
  While NODE_CTRL bit 0 is set, the router ignores the NI's M input and
  returns no credits, but the NI keeps sending. After the bit is cleared the
  NI can stall until its own reset and may send the rest of a packet that
  the router has already closed. This was found by reading the code and has
  no test yet. The fault tests set the bit only on a target NI whose router
  is dead.
* Only the failure properties of the link pair are proved for every depth
  (``abc pdr``). Its exactly-once, window and credit properties are bounded
  at depth 15, because k-induction with the flit-path invariants of
  ``doc/formal.rst`` was not decided by ``smtbmc`` with yices or bitwuzla
  within five minutes, and ``abc pdr`` did not prove them within ten.
  From the RTL timing, a go-back-N replay of the full four-entry retry
  buffer ends with its last flit accepted 8 cycles after the damaged flit
  was on the wire, so depth 15 holds such a replay of flits written from
  the first cycle after reset.
* The router proof is bounded at depth 10, and at depth 8 with NI resets. No
  induction has been tried on it, because its allocation stage is being
  redesigned. Depth 10 lets a flit that enters at L in cycle 1 reach the
  east receiver and a few packets pass each port.
* The 2x2 mesh proof is bounded at depth 7, six cycles after reset, and each
  further frame about triples its solver time (frame 6 alone took 84 s). That
  depth covers a flit from an NI into its own router and across one link
  receiver, not a second hop, a replay after damage, or a whole packet at
  its destination. The mesh leaves out NI resets, link failure and drain
  exclusion.
* The 2x2 mesh proof run at depth 8 or 10 fails in frame 7 on the check that
  the first tracked flit leaves each NI port at most once and only at its
  destination. The witness has not been read, because its replay in
  Yosys left most flit bits undefined, so it is not yet known whether the
  router or the free inputs that stand for undefined bits are at fault.
  ``make formal`` runs the mesh at depth 7, which passes.
* The proofs leave out liveness beyond the two-cycle latency of a clean link
  and the one-cycle departure of a granted head, the heartbeat flit, the
  heartbeat timeout, the error-counter leak, link failure inside the router
  and drain exclusion. The recovery bound after link damage is checked in
  simulation only.
* The 8x8 top-level build takes about 14 minutes with ``LIGHT_OPT`` and six
  jobs (see the testbench chapter), so ``make test-full`` stays outside CI.
  Verilator hierarchical blocks, which would cut it further, do not build
  with the timed tasks of the testbench package.
* ``make coverage`` measures the unit testbenches and the 2x2 top level, not
  the 8x8 mesh.
* ``make elab`` reads the router and the top level at 2x2, not at 8x8.
  Yosys elaborates every instance as its own module, and the 8x8 mesh alone
  ran for over ten minutes without finishing. The 2x2 top holds every module
  kind and the same generate loops. ``make lint`` checks the 8x8 top.
* The router's SA requests are built from registers. On that RTL ``make
  test-top`` (46 tests, ``lat_hop`` 3.00 cycles per hop on both networks,
  ``lat_corner`` 13 cycles against the scaled budget of 14), ``make
  test-tni``, ``make test-xni``, ``make test-xni_small`` and the router
  ``ni_reset`` proof passed. With the second timing attempt (own C-bit
  copies per input unit, per-port drop checks of NI arrivals, the sideband
  change word and the ST select loaded every cycle), ``make
  test-router_small`` and ``make test-router`` (43 tests each), ``make
  test-alloc`` (9 tests), ``make test-mesh`` (4x4, 3 cycles per hop, one VC
  streaming 400 flits in 406 cycles on five credits, random and noise) and
  ``make elab`` passed. ``make test-router`` and ``make test-alloc`` passed
  on the first attempt as well. ``make test-top``, ``make test-top_noise``, the
  other NI suites and the router proofs have not run on that RTL.
* ``ynk_input_unit`` holds about 900 lines of logic, past the 600 at which a
  module is split.
* The router treats a C_SNP head without BCAST as a unicast on the snoop VC,
  which can interleave with a broadcast that takes the VC in the same cycle.
  The tile NI sets BCAST on every C_SNP flit, so this cannot happen in the
  block, and the router proof assumes BCAST on C_SNP.
* Mutants M31 to M80 were drawn per unit. Three places stay pending and
  out of ``make mutants``: the broadcast unit, because M39 survives (it reads
  an index below its array, which Verilator masks back into the array, so no
  test can see it), the target NI quotas, because M67 survives and its test
  ``grant_queue_full`` fails on the product (above), and the fault manager,
  because the eqy proof of M50 does not finish within 600 s. The whole table
  has not been run in one ``make mutants``. See ``doc/mutants.rst``.
