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
     - In the last 8x8 run the uniform phase committed 1,930 cycles after
       the command by RECONF_CYCLES. About 30 snoops held by the C_SNP stop,
       and the snoops sent after them, then completed 4,096 cycles later with
       the timeout flag, while every other flit arrived. The tile model
       queued each snoop ack behind all the messages its tile had not yet
       offered. Those queues grow through the sequence and keep growing after
       the commit, because the routes of the 48-member partition then needed
       2.66 flits per cycle on the link east from (2,2) at this load
       (``ynk_cfgcheck.py --uniform 0.3``), and its turn-model routes now
       need 1.13 on the link east from (2,0). The model now sends an ack ahead
       of them. In this form the test passes on the 2x2 mesh (``make
       test-top``) and on the 4x4 mesh (``dv/tb/run.sh`` with
       ``MESH_X=4 MESH_Y=4``), also at ``+load_rate=1500``, where acks queued
       behind the backlog gave the 8x8 symptoms. It has not been run on the
       8x8 mesh.
   * - ``top8`` ``reconf_abort``
     - In the last 8x8 run the 12-cycle drain timeout aborted at step 1 and
       logged the abort as required. The next command, with the reset
       DRAIN_TIMEOUT, then aborted at step 2 after 1,759 cycles, because
       snoops stayed outstanding in the broadcast units, and snoops sent
       around both sequences completed only by the snoop timeout. Their acks
       waited in the tile model behind the messages its tile had not yet
       offered, as in ``reconf_load``. With acks sent ahead of them the test
       passes on the 2x2 and 4x4 meshes and has not been run on the 8x8 mesh.
   * - ``top8`` ``isolation``
     - Not run on the 8x8 mesh in its current form. One traffic kind with
       three seeds and 20,000-cycle windows needs about 100,000 cycles, over
       an hour at 8x8. It passes on the 4x4 mesh with both traffic kinds,
       with the figures of the README. An earlier form, whose tiles drew every
       destination independently from one shared stream, spread by 1.34%
       over seeds 1 to 3 on 8x8 with coherence only over 10,000 cycles
       (0.06237, 0.06237 and 0.06154 flits per tile per cycle) and reached
       no hot phase. That form, run on the 8x8 build of ``make test-full``
       with ``+iso_seeds=1 +iso_window=5000``, measured no change with
       coherence only for seeds 1 and 2 (0.06183 and 0.06413 with partition 1
       idle and hot alike), and +0.79% and +3.63% with memory traffic added
       (0.15994 to 0.16121, 0.16175 to 0.16762). In that form a memory-network
       delay changes the order of the shared draws, so the memory figures
       also carry the spread of the stimulus. A form whose phases did not
       start from reset measured -4.01% with coherence only over 3,000
       cycles.
   * - ``top8`` ``fuse_part``
     - The uniform load of the test cannot be accepted in ``two_part_fused``.
       At 0.3 flits per member per cycle to random other members, the
       turn-model routes of the 47-member partition need 1.12 flits per cycle
       on the link east from (2,0) (``ynk_cfgcheck.py --uniform 0.3``), and
       a link carries one. On the 8x8 top level (the ``make test-full``
       build run with the arguments of ``dv/tb/run.sh``) 0.2060 flits per
       node per cycle of the 0.3000 offered were accepted, with 3,143 flits
       left waiting at tile (0,7). Before the load phase the same run reported
       12 MSG_REJECT records and 4 lost events for the 6 rejected messages.
       The run was stopped in the drain after the load phase. It passes on
       the 2x2 mesh, which has no load
       phase, and on the 4x4 mesh (``MESH_X=4 MESH_Y=4 bash dv/tb/run.sh
       fuse_part``), where ``two_part_fused_4x4`` needs 0.54 at most and
       0.3000 flits per node per cycle were offered and accepted with a mean
       latency of 15.9 cycles.
   * - ``top8`` ``link_fail_mid``, ``link_silent``
     - On the 8x8 top level (the ``make test-full-top`` build of the RTL
       before the target NI drain exclusion was added) both tests fail on a
       bound assertion a few cycles after the interrupt. The link from (3,3)
       to (4,3) is damaged on body flits (``link_fail_mid``, interrupt 46
       cycles after the damage began, 3 body flits damaged) or loses its
       sideband (``link_silent``, interrupt after 271 cycles), and 5 and 4
       cycles after the interrupt the tile NI of (3,3) injects an M_REQ flit
       whose head bit does not match its open packet
       (``a_head_when_closed`` in ``ynk_tile_ni_chk.sv``). Its M_REQ packets
       to the east controllers use that link. On the 2x2 mesh both tests pass.
       The cause has not been traced.
   * - ``xni_small`` ``req_exclude``
     - With 8 entries the reads are held back by the full table, and each
       one is taken from the eject buffer in the cycle after it arrives, so
       no exclusion meets a request flit in the buffer. The test then fails
       its own check that the flush was exercised. With 8 entries and 2-flit
       buffers 0 of 79 exclusions flushed a read, and with the current
       stimulus, which starts an exclusion only while a credit is out, 0 of
       69 did in the same sizes at ``DATA_WIDTH`` 64. The stimulus has to
       release requests back to back just before each exclusion. At full
       size 25 reads were flushed in 32 exclusions (``make test-xni``, before
       the wait for a credit was added). The current form has not run at
       full size or with 8 entries at full width.
   * - ``top8`` ``mixed_load``
     - The uniform load with a fifth of its draws as line requests to the
       eight edge controllers accepted 0.202 of 0.301 flits per node per
       cycle. With XY routing every request travels along column 0 or column
       7 after its row, so the links from (0,4) to (0,5) and from (7,4) to
       (7,5) would have to carry 1.15 flits per cycle (0.60 M_REQ, 0.46
       coherence, 0.09 M_RSP). This mix saturates the edge columns from 0.26
       flits per node per cycle. It is a hot-spot pattern, not the uniform
       traffic of the requirement, which ``uniform`` offers.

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
     - ``make synth-router-m1`` on the current RTL misses the clock by
       0.21 ns on register-to-register paths (an M input's VC count to a link
       receiver's credit count) and by 0.51 ns from ports (``link_present``,
       which is tied at the top level). Before tree routing and the router event handshake it met it by
       +0.07 ns, short of the 0.15 ns wanted before placement, with -0.35 ns
       from ``s_l_valid`` through the L input's request, an output arbiter
       and another input's credit return. On the current RTL the router
       without the M port misses the clock (``make synth-router-m0``:
       -0.18 ns register to register, -0.59 ns from ``s_l_flit``) on a path
       through the L input's route compute and an output arbiter back into
       its own VC count. The tile misses it by more (``make synth-tile``:
       -0.45 ns register to register, and -0.96 ns from ``fuse`` before the
       strap was taken through the NI reset register, -0.42 ns after), because the
       tile NI gates its L port valid with its own reset, which reaches the
       gate through the NI's reset buffer tree and is then followed by the
       router path. The tile NI (``make synth-tile-ni``: +0.53 ns register
       to register, +0.25 ns from ports) and the target NI (``make
       synth-target-ni``: +0.58 ns and +0.10 ns) meet the clock, and so does
       the configuration fabric (``make synth-cfg-fabric``: +1.11 ns and
       +0.40 ns).

       Three reworks of the router's allocation stage were timed with
       ``make synth-router-m1`` and left out of the RTL, because none beat
       the figure above on register paths: the L and M bypass requested
       from registered state (-0.23 ns register to register, -0.63 ns from
       ports), the drop decision and the mesh bypass taken off the credit
       return (-0.05 ns and -0.24 ns), and a head register per VC with a
       registered drain priority (+0.03 ns and -0.33 ns, whose worst port
       paths start at the quasi-static ``link_present`` and ``cfg_route``).
       The router's best figure is the +0.07 ns register to register and
       -0.35 ns from ``s_l_valid`` of the RTL before tree routing.
   * - ``make pnr``
     - Not run. The reduced router is 59,349 cells. The 2x2 mesh with its
       NIs does not fit under 60,000 cells, even as a run per unit. The
       memory header is 192 bits and keeps its fields whole, so the mesh
       routers need ``FLIT_WIDTH`` of at least 192, and one router at
       ``FLIT_WIDTH`` 32 is already 74,234 cells. The tile NI takes only
       256-bit data and is 95,393 cells (18,547 flops) with 8 entries and
       2-flit buffers for the 2x2 mesh (``make synth-tile-ni-small``). The
       target NI at ``DATA_WIDTH`` 64 and ``FLIT_WIDTH`` 192 with the same
       sizes is 32,659 cells (5,566 flops, before placement +0.65 ns register
       to register and +0.28 ns from ports, ``make synth-target-ni-small``).
   * - Reconfiguration under load within 2,000 cycles
     - ``reconf_load`` commits in 86 cycles under the uniform load and in 82
       under the hot spot on the 2x2 mesh (``make test-top``). On the 8x8
       mesh it has not given a verdict yet (failing tests above). If every
       class is saturated toward one tile at once, no drain order fits in
       2,000 cycles, and the sequence aborts at its drain timeout.

Not built or not run
--------------------

* The tile NI is built for ``DATA_WIDTH`` 256 only. Its AXI side splits
  bursts at 64-byte lines and carries 256-bit line halves in its data flits
  and RAMs at every AXI width, while the target NI at a reduced width uses a
  line of two ``DATA_WIDTH`` flits. The reduced-width target NI is therefore
  run in its unit testbench only (``make test-xni_narrow``). ``make
  test-tni`` and ``make test-tni_axi`` have no reduced-width suite, and the
  2x2 top level has not been elaborated at reduced widths.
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
* The 8x8 run of ``fuse_part`` with the turn-model case counted 12
  MSG_REJECT records and 4 lost events for the 6 messages it sends to fused
  tiles and to the other partition, where 6 records and none lost were
  expected. The test's expectation and the tile NI's rejection path have not
  been traced for it yet.
* At 8x8, ``fuse_commit`` looks for its SINK records 400 cycles after it
  releases the held reads, and ``fault_log`` counts events 100 cycles after
  the 40th. Both waits were sized on the 2x2 mesh, and the larger
  configuration tree of the 8x8 mesh may need longer.
* The mesh testbench's ``random`` test now offers 0.3 flits per endpoint per
  cycle open loop. On the 8x8 mesh its busiest links (the edge columns
  between rows 3 and 4) would carry about 0.78 flits per cycle, against 0.47
  on the 4x4 mesh of ``make test-mesh``, and that form has not been run at
  8x8.
* Formal proofs are bounded: the link pair to depth 15, clean-link latency to
  depth 20, the single router to depth 10 and the router with NI resets to
  depth 8. Unbounded runs with abc pdr did not converge. They leave out
  liveness beyond the two-cycle latency of a clean link, the heartbeat flit,
  the heartbeat timeout and the error-counter leak, link failure inside the
  router, drain exclusion, the router's M, N, S and W ports, and the 2x2
  mesh, whose proof is not written. The recovery bound after link damage is
  checked in simulation only.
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
* The router treats a C_SNP head without BCAST as a unicast on the snoop VC,
  which can interleave with a broadcast that takes the VC in the same cycle.
  The tile NI sets BCAST on every C_SNP flit, so this cannot happen in the
  block, and the router proof assumes BCAST on C_SNP.
