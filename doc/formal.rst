Formal proofs
=============

The proofs run SymbiYosys on two harnesses in ``dv/formal``. Each harness
instantiates the RTL at a reduced size, drives its inputs only within the
protocol that the block relies on, and checks the properties with immediate
assertions that Yosys reads through ``read_slang``. Every proof is a bounded
model check, and its depth is stated below. Nothing here is an unbounded
proof.

You run every proof with::

    dv/formal/run.sh

The script writes each run to ``build/formal/<proof>_<task>`` with its log
next to it, prints ``PASS`` or ``FAIL`` per run, and ends with
``N passed, N failed``. A run that reports anything other than PASS, or that
passes its time limit (``FORMAL_TIMEOUT``, 420 seconds by default), fails,
and the script then exits non-zero.

Sizes
-----

=============== ======= ===================================================
Parameter       Proof   Note
=============== ======= ===================================================
``FLIT_WIDTH``  4       payload bits, the control and route fields are kept
``VC_DEPTH``    2       two-flit VC buffers and credit counts
``RETRY_DEPTH`` 4       retry buffer entries, with 4-bit sequence numbers
classes         5       all five VCs on every port
=============== ======= ===================================================

Link pair
---------

``ynk_formal_link`` connects one ``ynk_link_tx`` to one ``ynk_link_rx``
through a channel with three fault inputs, each free in every cycle: one
flips a CRC-16 bit of the flit on the wire (the receiver's check then fails),
one clears the flit's valid bit (the flit vanishes), and one flips a CRC-8
bit of the sideband word. Any number of faults can happen, in any cycle.

The payload of every flit is its index in the sent stream, modulo 16, so the
receiver's next accepted payload must be the next index. The control and
route fields are free, and a shadow table of the last eight sent flits checks
them too. Because the link never reads the payload, this catches every lost,
repeated or reordered flit within the retry window.

================================================= =================================
Property                                          Checked as
================================================= =================================
exactly once and in order across replay           every accepted flit carries the
                                                  next index and its own fields
window                                            flits sent and not yet accepted
                                                  never exceed ``RETRY_DEPTH``
credits never exceed buffer space                 per VC, sender credits plus flits
                                                  held at the receiver never exceed
                                                  ``VC_DEPTH``
no false failure                                  neither end declares the link
                                                  failed
================================================= =================================

Single router
-------------

``ynk_formal_router`` places a router at (0, 0) with its east link only
(``link_present`` = 0010). The tile NI side is driven directly at the L port.
A ``ynk_link_tx`` stands in for the east neighbour's transmitter and a
``ynk_link_rx`` for its receiver, so every flit that enters or leaves on the
east port crosses a real link. The channel is fault free, because the link
pair proof covers faults. The M port is held in reset.

Two tracked flits are injected at L. The first carries payload 1 and the
second payload 2, the second is sent later in the same VC with the same route
fields, and every other flit carries payload 0. The east input always carries
payload 0.

================================================= =================================
Property                                          Checked as
================================================= =================================
credits never exceed buffer space                 NI and east sender credits, and the
                                                  flits held in the NI eject buffer
                                                  and the east receiver, stay within
                                                  ``VC_DEPTH`` per VC
exclusive VC ownership, no interleaving           at the L and east outputs, a head
                                                  arrives only on a VC with no open
                                                  packet and a body flit only on one
                                                  with an open packet
no flit to a port whose C bit is clear            no head is accepted by the east
                                                  receiver when ``cfg_route`` has the
                                                  east C bit of its network clear
granted head departs within one cycle             a head granted in SA is in ST, with
                                                  its head bit, in the next cycle
                                                  (the bound given in the router
                                                  chapter)
tracked flit at most once, at its own port        the first tracked flit leaves each
                                                  port at most once, and a unicast
                                                  one only at its ``LA_PORT``
tracked flits in order                            the second tracked flit leaves a
                                                  port only after the first has left
                                                  it
================================================= =================================

The head departure check reads ``out_gnt``, ``req_head``, ``st_valid`` and
``xbar_flit`` inside the router through ``ynk_formal_router_grant``.

Reads of the VC buffers at an index past their last entry leave undefined
bits, which the AIGER writer of ``abc bmc3`` rejects. The router proof file
therefore maps the memories itself and turns every undefined bit into a free
input. This can only add behaviours, so a pass still holds, but a failure
then has no trace. To get one, you run the same proof with
``smtbmc bitwuzla`` and without those script lines, which reaches the same
depth more slowly.

Assumptions
-----------

These hold in both harnesses:

* ``rst_n`` is low in the first cycle.
* The configuration is sampled while ``rst_n`` is low and held after it. Any
  value is allowed for the routing bundle, the east neighbour's bundle, the
  ack timeout, the age limit and the starvation bound.
* The error threshold, the leak period and the heartbeat timeout are zero, so
  no link can fail. ``fail_in`` is low.
* A sender presents a flit only with a credit for its VC, and on a link only
  with ``tx_free`` above zero. The class is below five.
* A receiver frees a slot only when it holds a flit of that VC, counting one
  accepted in the same cycle.

These hold for the router harness only:

* Packets are legal per VC: a head first, at most three flits, a tail last,
  ``ERR`` low, and every flit with the class and route fields of its head.
  ``BCAST`` is set on every C_SNP flit and on no other.
* ``l_ni_reset`` and ``cfg_drain_exclude`` are low and ``cfg_drain_prio`` is
  zero.

Route fields, ``LA_PORT`` and the partition fields are free, so drops of
every kind are explored.

Concurrent twins
----------------

Every property also exists as a concurrent assertion for Verilator.

================================= ==================================================
Property                          Concurrent assertion
================================= ==================================================
in order, exactly once (link)     ``ynk_formal_link_chk.a_accept_next``, ``a_window``
credits (link)                    ``ynk_formal_link_chk.a_credit_space``
credits (router)                  ``ynk_router_output_chk.a_credit_bound``,
                                  ``ynk_router_chk.a_l_in_credit``, ``a_l_out_credit``
exclusive ownership               ``ynk_router_output_chk.a_unicast_head_free``,
                                  ``a_body_from_owner``
no interleaving                   ``ynk_formal_router_chk.a_head_when_free``
C bit                             ``ynk_router_chk.a_conn_set``
head departure                    ``ynk_router_chk.a_head_departs``
================================= ==================================================

``ynk_formal_link_chk`` is bound to the link unit testbench by
``dv/bind/ynk_formal_link_bind.sv``, and ``ynk_formal_router_chk`` to every
router by ``dv/bind/ynk_formal_bind.sv``. You run them by adding the checker
and its bind file to a unit build, for example::

    verilator --binary --timing --assert -Wno-fatal -j 1 --top-module tb_router \
        -GVC_DEPTH=2 -GFW=64 -f dv/unit/router/tb_router.f \
        dv/bind/ynk_formal_router_chk.sv dv/bind/ynk_formal_bind.sv \
        -Mdir build/formal/tb_router -o tb_router
    build/formal/tb_router/tb_router

The link testbench is built the same way from ``dv/unit/link/tb_link.f``
with ``ynk_formal_link_chk.sv`` and ``ynk_formal_link_bind.sv``. The tracked-flit properties have no
concurrent twin, because simulation payloads are not unique. The router
testbench scoreboard checks every flit instead.

What is left out
----------------

* Liveness. The proofs show that nothing is duplicated, reordered or sent
  without space, but not that every flit is eventually delivered.
* Link failure, the heartbeat flit (sent after 63 idle cycles, past every
  depth here), NI resets and drain exclusion.
* The M port, and the N, S and W ports of the router.
* A C_SNP flit without ``BCAST``. The contract rules it out, and with it
  allowed the router proof failed in cycle 7 on the packet check at an
  output. That trace was not read, so the cause is not known.
* The 2x2 mesh. Its proof has not been written.

Results
-------

These runs were made with ``dv/formal/run.sh``, Yosys 0.69 and the
``abc bmc3`` engine, one proof at a time on one core. Cycle 0 is the reset
cycle, so a depth of N covers the first N - 1 cycles after reset.

============ ======== ======= =====================================================
Proof        Depth    Time    Result
============ ======== ======= =====================================================
link pair    15       71 s    pass, no assertion fails in cycles 0 to 14
router       10       111 s   pass, no assertion fails in cycles 0 to 9
============ ======== ======= =====================================================

The link depth covers a damaged flit, its nack over the five-cycle ack loop
and the replay that follows. The router depth is short. A flit that enters at L
in cycle 1 is accepted by the east receiver about five cycles later, so only
the first few packets through each port are explored. Both depths are set by the
solver time, which roughly doubles with every cycle added.

With both twin checkers bound, the link testbench passed its 12 tests on
seeds 1 and 2, and the router testbench (``VC_DEPTH`` = 2, ``FW`` = 64)
passed its 20 tests.
