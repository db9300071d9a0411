Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it, and the fixed plan was reviewed
again. Each later change to the
architecture (tree routing, SA requests from registers and the snoop age
order) was reviewed in the same way. Findings 23 and 27 were found by tests
and changed the architecture, so they are kept here as well. Every fix is in
the specification, and each row names the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 34 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two-flit snoops from (0,0) and (7,0) meet at (3,0) on the default tree.
       N grants one and L the other in the same cycle, and each waits for the
       port the other holds.
     - serious
     - A broadcast head takes every output VC of its set in one cycle or none,
       and one broadcast acquires per router per cycle. Once the whole packet
       is in its VC, the head may take its ports in groups, each port with
       credits for the whole packet.
     - top ``bcast_cross``, mesh ``broadcast_cross``,
       allocator ``broadcast_all_or_none``
   * - 2
     - A Device descriptor write gets RETRY at the quota, and the doorbell
       write with the same AWID is accepted and issued first.
     - serious
     - A Device request waits while an earlier request with the same ID and
       direction to the same controller is outstanding.
     - top ``device_order``, tile NI AXI ``device order``
   * - 3
     - A header beat plus a 64-byte line is three stream beats, and with the
       NI's own fields the packet needs four flits.
     - serious
     - A message is one or two data beats, and the NI builds the header from
       TDEST, TID and TUSER. Longer messages are rejected with an error
       message.
     - tile NI ``t_reject``, top ``coherence``
   * - 4
     - Tile (2,0) resets after injecting two flits of a write. The packet owns
       the M_REQ VC on its whole path until the NI leaves reset, which may be
       never. ``ctrl_rst_n`` does the same to M_RSP.
     - serious
     - The router closes the partial packet with an error tail when the reset
       is asserted.
     - top ``partial_pkt``, ``partial_pkt_open``, ``reset_ctrl_rsp``,
       router ``ni_reset_partial_packet_l``, ``_m``
   * - 5
     - After a tile NI reset the first new read gets the tag and generation of
       a lost read, whose late data completes it with OKAY. Snoop acks have
       the same hazard.
     - serious
     - A reset epoch per NI, kept in the router's node and reset only by
       ``rst_n``, is carried in every tag. Responses and acks of another epoch
       are sunk and logged.
     - top ``stale_rsp``, tile NI ``t_stale_ack``
   * - 6
     - The NI leaves reset with 5 credits while the router's L VC still holds
       3 flits, and overflows it. In the other direction credits leak at each
       reset.
     - serious
     - At the reset the router reloads its credits toward the NI, clears the
       output VC owners and sinks to the packet's end. The NI ignores credit
       returns until the router reports its input empty, then loads full
       counts.
     - tile NI ``t_credit_reload``, top ``reset_tile``, ``reset_tile_held``
   * - 7
     - Router (3,3) dies with flits in its buffers, so its idle bits never rise
       and the bypass can never be committed. A tile that holds TREADY low does
       the same.
     - serious
     - A drain exclude bit per node, set on isolation and over APB, forces the
       node's idle bits true and makes its L port sink.
     - top ``reconf_exclude``, router ``drain_exclude_sink``, tile NI
       ``t_drain_exclude``
   * - 8
     - A legal AR in the first cycle after reset finds no configuration, and
       an early APB write is overwritten by the defaults.
     - serious
     - Nodes reset to the defaults directly. Only the member masks are
       broadcast, and every port and PREADY wait until that is done.
     - top ``reset_top`` and ``first_access``, configuration ``first_access``
   * - 9
     - The SA stage needs about 26 gate levels against 19.
     - serious
     - Input arbitration moves to LT against registered state. The CRC check
       runs in SA beside output arbitration and cancels the grant.
     - ``make synth-router-m1``, which does not meet 2.083 ns yet (see the
       known issues)
   * - 10
     - Building the sideband word and its CRC after the grant makes the credit
       loop six cycles, or its wire cycle too long.
     - serious
     - The sideband register loads at the grant edge from six precomputed
       words, and upstream applies the count alongside the CRC check.
     - router ``stream_one_vc_from_N``
   * - 11
     - Controllers 6 and 7 lie in the top-right 4x4. Round robin gives a hot
       spot at (7,5) a third of link (7,4) to (7,5), and the other
       partition's memory throughput drops by about a third.
     - serious
     - Memory VCs win both arbiters over domain VCs, with a starvation bound
       for domain requests. Token buckets bound memory traffic.
     - top ``isolation`` (passes at 2x2, not resolved at 8x8), allocator
       ``network_priority_starvation_bound``
   * - 12
     - Fixed-size tables and 5-flit VCs put the 2x2 mesh with its NIs near
       100,000 cells, too large for ``make pnr``.
     - serious
     - Buffer depths, entry counts and widths are parameters, and
       ``make pnr`` runs a reduced configuration under about 60,000 cells.
     - ``make pnr``, whose runs synthesize to under 60,000 cells each at
       ``FLIT_WIDTH`` 192. Only the N input unit has been laid out (see the
       known issues)
   * - 13
     - One bit error drops the bad flit and the ones behind it, each counted,
       so a healthy link at one error per 10,000 flits can be declared failed.
     - minor
     - Count once per error episode.
     - link ``noise``, ``leak``
   * - 14
     - After a lost episode and an ack timeout, the first good sideband word
       shows an old nack that rewinds to acknowledged flits.
     - minor
     - A nack whose sequence number is already acknowledged is ignored.
     - link ``stale_nack``
   * - 15
     - VC and retry buffers come to about 48,000 flops for a 5-port router,
       not 40,000.
     - minor
     - Budget corrected.
     - ``make synth-router-m0`` and ``make synth-router-m1`` flop counts
   * - 16
     - Two tiles write one line. The plan did not say which wins.
     - minor
     - The interface states that the order is free and that each packet is
       applied whole.
     - top ``two_writers``
   * - 17
     - Two opposing snoops at adjacent routers each take the other's L port
       with buffers nearly full, and neither can finish.
     - serious
     - A broadcast head acquires its ports only when every port of its set has
       credits for a whole packet.
     - top ``bcast_opposing``
   * - 18
     - A memory request held after RETRY, or waiting for tokens or a line,
       survives a repartition and reaches another tenant's memory.
     - serious
     - The window and controller enables are checked again at every
       injection and resend, and a request that fails completes with DECERR
       without being sent.
     - top ``retry_repartition``, tile NI AXI
       ``window resend``
   * - 19
     - A 13-tile path from (1,0) has (1,2) and (1,4) due north, reachable only
       through W and E, and one deroute port cannot serve both.
     - serious
     - Such a partition uses tree routing on the domain network. Routers are
       numbered depth first on the spanning tree, each holds its parent port
       and the number range behind each child port, and the head carries the
       destination's number.
     - router ``tree_ranges_parent_and_eject``, ``tree_root_no_range``,
       ``tree_corner_*``, ``tree_random_seed_*``, configurator
       ``path_shape_unroutable``, top ``tree_pairs``, ``tree_pairs_path``,
       ``tree_repart``
   * - 20
     - One corrupted heartbeat starts a replay, and each replayed copy behind
       the expected sequence starts a new episode, for ever.
     - serious
     - A good-CRC flit behind the expected sequence is discarded silently.
       Only a bad CRC or a gap starts an episode.
     - link ``heartbeat_then_stream``
   * - 21
     - After a tile reset clears the NI's same-line check, two requests to one
       line with different IDs reach the controller, which completes them out
       of order.
     - serious
     - The target NI holds a request until every earlier request to its line
       has its B or last R.
     - top ``same_line_reset``, target NI ``same_line``
   * - 22
     - Draining C_REQ behind memory traffic moves 630 flits at 0.3 flit per
       cycle through one L port, beyond 2,000 cycles.
     - serious
     - The classes being drained win every arbiter from the command to the
       commit. The drain budget of the reconfiguration chapter bounds every
       step and keeps the total within 2,000 cycles.
     - top ``reconf_load``, allocator ``drain_priority``
   * - 23
     - With eight target NI entries, a GRANT can leave before the RETRY it
       answers. The tile ignores the GRANT because it holds nothing yet, and
       the refused request waits for ever.
     - serious
     - RETRY and GRANT messages leave the target NI through one queue in the
       order they were decided.
     - target NI tests at 8 entries (``make test-xni_small``)
   * - 24
     - A partition switches from LBDR to tree routing, or is renumbered round a
       dead router. A C_REQ accepted before the commit carries the old number,
       climbs to the root after it and ejects at the root's tile.
     - serious
     - The tile NI looks the number up when it loads the head for injection.
       A router ejects a tree-routed head only where the destination
       coordinates are its own, and drops and logs DEST_DROP otherwise.
     - top ``tree_renumber``, tile NI ``numbers looked up after a
       renumbering``, router ``tree_dest_mismatch_dropped``,
       ``tree_mode_switch``
   * - 25
     - A tile NI reset would clear a number table held in the NI, and its
       messages would then eject at the tile numbered 0.
     - serious
     - The table lives in the tile's configuration node, which only ``rst_n``
       resets.
     - top ``tree_tile_reset``, configuration ``tree_regs`` (table kept until
       a commit changes it)
   * - 26
     - A response split by a replay has its tail held upstream when a short
       reset of the destination NI ends, so the NI could see a tail without a
       head.
     - minor
     - The sink finishes the packet that owned the output VC when the reset
       began, and the NI and its router port take the reset from one
       register, so they enter and leave it on the same edge.
     - top ``reset_split`` (noisy channel build), router ``ni_reset`` proof
   * - 27
     - Router (1,1) of the 2x2 mesh, which hosts controller 1, dies while its
       target NI holds the header and first data flit of a write.
       The fault manager excludes the router's node but not the target NI's,
       whose M_REQ idle bit stays low, so the bypass aborts at its drain
       timeout.
     - serious
     - An isolated router's target NI node is excluded with it, and a target
       NI closes a request cut by its exclusion, answers it with SLVERR
       without issuing it, and logs TRUNCATED.
     - top ``router_dead_edge``, configuration ``isolate_xni``, target NI
       ``drain_cut``
   * - 28
     - Single-flit C_RSP acks queued in one VC for a free port. A request
       formed a cycle early still shows the first ack when SA grants the
       second, so a mask kills it and the VC sends a flit every two cycles.
     - serious
     - Each VC registers a description of its head and of the flit behind
       the picked head, and a flop of the VC popped in the cycle before
       chooses between them in SA.
     - router ``stream_one_vc_from_4``, ``_3``,
       ``stream_1_flit_class_2_from_4``, ``_3``,
       ``stream_3_flit_class_3_from_4``, ``_3``, which pass at the product
       ``VC_DEPTH`` = 5 (``make test-router``, where the rate is checked) and
       at ``VC_DEPTH`` = 2 (``make test-router_small``)
   * - 29
     - A C_REQ head dropped at a partition boundary leaves a live request,
       so its body could be granted into the other partition. A lone flit
       whose CRC-16 fails leaves a request on an empty VC.
     - serious
     - Occupancy and mode come from the SA-time VC registers, which are
       written from the state after cancels, and a dropped head moves its VC
       to DROP, which requests nothing.
     - router ``partition_drop_then_head``, ``crc_error_lone_flit`` (credit
       and ownership checkers on)
   * - 30
     - A C_SNP body with pending set {N, E, L} sends on N and E while L
       loses, and a stale request would send it again on N and E. A mask
       that removes one port from an acquisition makes it partial.
     - serious
     - A body takes its ports from the registered pending set, and a head
       acquires from its registered set only. A set is taken whole unless the
       whole packet is in the VC.
     - router ``broadcast_stalled_copies``, ``opposing_broadcasts``
   * - 31
     - During a nack episode with two free retry entries and one flit in
       ST, a stale request is granted the entry that the ST flit takes.
     - serious
     - Each mesh output is masked in SA with its retry-buffer room from
       registers.
     - router ``nack_episode_sustained_load``, ``random_seed_3``, ``_4``,
       ``_6`` (bit errors)
   * - 32
     - The L and M inputs have no LT stage, so an arrival's request would
       be decoded in SA or wait a cycle, which moves the corner latency from
       48 to 49 of 50 cycles.
     - serious
     - The tile NI and the target NI register a one-hot class and output
       port and the head, tail and broadcast bits with their output flit.
     - router ``latency_l_to_output``, router checker ``a_l_bundle``,
       ``a_mp_bundle``, tile NI testbench bundle check, top ``lat_hop``,
       ``lat_corner``
   * - 33
     - A whole snoop (H, D1, D2) with set {E, L} and room only on E. With
       requests formed from the VC head and the flit behind it, E gets H
       twice, and a credit for every grant tells upstream that three slots
       are free while the snoop still fills them, so the next snoop
       overflows the VC.
     - serious
     - The snoop VC keeps a read pointer of its own for the group under way
       and forms its requests from it. Only the removal of a flit returns a
       credit.
     - router ``snoop_split_back_to_back``
   * - 34
     - Oldest first over all heads. At router A the old head P has sent E
       and waits for N, while at router B the old head R has sent L and waits
       for S. The younger heads Q and U could go at once but never win, and
       they hold the credits that P and R wait for.
     - serious
     - Ages are compared only among the heads that can take a port in this
       cycle.
     - router ``snoop_age_blocked``, the broadcast deadlock checks of the
       router proof
   * - 35
     - Whole-packet credits let a snoop VC pass at most 3 flits in 5 cycles,
       so a tree leaf's link carrying 504 three-flit snoops needs about
       2,520 cycles. Draining C_SNP at snoop saturation of a 64-member
       partition alone exceeds the 2,000-cycle reconfiguration bound.
     - serious
     - The budget names the link as the bottleneck, and the specification
       states the load under which the reconfiguration bound holds.
     - top ``snoop_fair`` at 8x8 (``make test-full-top``), which reports
       the longest snoop completion against the bound and fails at present
       (see the known issues)
   * - 36
     - A group {E, L} has sent H and D1 on E when link N, still to do,
       fails. Dropping the packet from its VC leaves the copy on E without
       D2 or a tail, and the snoop VC of E stays owned.
     - serious
     - A failed or sinking port is struck from the packet's set, a copy it
       had started is closed with an error tail, and the packet leaves its
       VC once its last remaining copy has gone.
     - router ``snoop_split_link_fail``, ``snoop_split_ni_reset``, top
       ``snoop_split_fault``
   * - 37
     - The stamp wraps after 256 ticks (32,768 cycles), so a snoop stalled
       that long grades as new and loses every acquisition under load.
     - minor
     - None. The wrap lies far past the snoop timeout and costs only order,
       never a flit.
     - router ``snoop_age_wrap``, where a wrapped head acquires once no
       older head asks
