Formal proofs
=============

The proofs run SymbiYosys on three harnesses in ``dv/formal``: a link pair,
a single router and a 2x2 mesh. Each harness instantiates the RTL at a
reduced size, drives its inputs only within the protocol that the block
relies on, and checks the properties with immediate assertions that Yosys
reads through ``read_slang``. Every property also exists as a concurrent
assertion in a checker in ``dv/bind``, which the link and router unit tests
bind and run in Verilator.

Every property of the link pair except its latency bound is proved for
every depth, the failure properties with ``abc pdr`` and the flit path by
k-induction with ``smtbmc`` and yices. The router properties are proved
for every depth by k-induction with ``smtbmc`` and bitwuzla, without NI
resets (router task ``kind``) and with them (router task ``ni_kind``).
The mesh run is a bounded model check with ``abc bmc3`` and states its
depth. The section on what is left out
says what is still bounded and why.

Running the proofs
------------------

You run every proof with::

    make formal

which calls ``dv/formal/run.sh``. The script runs the proof tasks two at a
time, writes each run to ``build/formal/<proof>_<task>`` with its log
``build/formal/<proof>_<task>.log`` next to it, prints ``PASS`` or ``FAIL``
per task as it ends, and finishes with ``N passed, N failed``. It exits
non-zero when a tool is missing (sby, Yosys, ABC, yosys-smtbmc or yices),
when a task reports anything other than PASS (a failed
assertion, an undecided proof or an error), when a task passes its time
limit, or when a task leaves no verdict.

Debian does not package bitwuzla. Where it is missing, the script runs the
router inductions as tasks ``kind_yices`` and ``ni_kind_yices``, the same
proofs with yices, which take about twice as long.

The 2x2 mesh task runs first, because it is the longest, and it runs in
``make formal`` and in CI. For a quick local run without it you set::

    FORMAL_MESH=0 make formal

which prints that the mesh task was skipped and counts it as skipped.

The router task ``kind`` takes the place of the router task ``bmc`` in
``make formal``, and ``ni_kind`` that of ``ni_reset``, because each proves
the same properties for every depth. The tasks ``bmc``, ``ni_reset``,
``inv`` and ``split`` stay in the proof file and are not run by ``make
formal``. You run them with ``sby -f ynk_formal_router.sby bmc ni_reset inv
split`` from ``dv/formal``.

===================== ============ =============================================
Variable              Default      Meaning
===================== ============ =============================================
``FORMAL_TIMEOUT``    1800         seconds allowed for each task
``FORMAL_JOBS``       2            tasks run at the same time
``FORMAL_BUILD``      build/formal output folder
``FORMAL_MESH``       1            0 leaves out the 2x2 mesh task
===================== ============ =============================================

Sizes
-----

=============== ======= ===================================================
Parameter       Proof   Note
=============== ======= ===================================================
``FLIT_WIDTH``  4, 2    payload bits, 4 in the link and router proofs and 2
                        in the mesh, and the control and route fields are
                        kept
``VC_DEPTH``    2       two-flit VC buffers and credit counts
``RETRY_DEPTH`` 4       retry buffer entries, with 4-bit sequence numbers
classes         5       all five VCs on every port
=============== ======= ===================================================

Link pair
---------

``ynk_formal_link`` connects one ``ynk_link_tx`` to one ``ynk_link_rx``
through a channel with three fault inputs, each free in every cycle. One
flips a CRC-16 bit of the flit on the wire, so the receiver's check fails,
one clears the flit's valid bit, so the flit vanishes, and one flips a CRC-8
bit of the sideband word. Any number of faults can happen, in any cycle.
``fail_in`` of each end is free too, and ``rst_n`` may return in any cycle.

The payload of every flit is its index in the sent stream, modulo 16, so the
receiver's next accepted payload must be the next index. The control and
route fields are free. One flit, chosen freely by the ``watch`` input, is
remembered with its fields and checked when it is accepted, which covers
every flit.

The ack timeout and the error threshold (0 to 3) are taken during reset.
The leak period and the heartbeat timeout are zero, because their periods
(16 accepted flits and 4 cycles per unit) are far beyond any depth here.

================================================= ======================================
Property                                          Checked as
================================================= ======================================
exactly once and in order across replay           every accepted flit carries the next
                                                  index, and the watched flit its own
                                                  fields
window                                            flits written and not yet accepted
                                                  never exceed ``RETRY_DEPTH``
credits never exceed buffer space                 while the link is up, per VC, sender
                                                  credits plus flits held at the
                                                  receiver never exceed ``VC_DEPTH``
failure only for a cause                          the receiver fails only after
                                                  ``fail_in`` or when the error
                                                  episodes (NACK_TGL toggles) reach
                                                  the threshold, and then in that
                                                  cycle. The transmitter fails only
                                                  after ``fail_in`` or a failed
                                                  receiver
failure reaches the transmitter                   two cycles after the receiver
                                                  fails, when the sideband word
                                                  between was clean
failure is final and quiet                        a failed transmitter stays failed,
                                                  reads ``tx_free`` as
                                                  ``RETRY_DEPTH``, sends nothing, returns
                                                  no credit and is idle. A failed
                                                  receiver stays failed, accepts
                                                  nothing and sets FAIL in every
                                                  sideband word
progress within a bound                           on a clean channel, the watched flit
                                                  is accepted two cycles after it is
                                                  written (task ``progress``)
================================================= ======================================

The task ``progress`` runs the same harness with no fault and no
``fail_in`` in any cycle, and with an ack timeout of zero or above five
cycles. A shorter timeout makes the transmitter resend flits whose acks are
still on their way, so no fixed latency bound holds there.

Recovery after damage is bounded too. Once the channel is clean, the oldest
flit must be accepted within the ack timeout plus 16 cycles of being
written. That bound is checked only in simulation (``a_recovery``), because
it needs more cycles than any proof depth here.

The task ``failure`` proves the failure properties above (cause, threshold,
final and quiet) for every depth with ``abc pdr``. It adds these invariants
as assertions, which the engine proves with the properties:

================================================= ======================================
Invariant                                         Statement
================================================= ======================================
pointers                                          the retry buffer holds at most
                                                  ``RETRY_DEPTH`` entries, the send
                                                  pointer lies between its oldest entry
                                                  and its tail, ``tx_free`` is
                                                  ``RETRY_DEPTH`` minus the entries, and
                                                  a failed transmitter is empty
streams                                           the tail equals the count of flits
                                                  written and the expected number the
                                                  count of flits accepted, modulo 16
sideband word                                     after the first cycle out of reset its
                                                  acknowledged number is the expected
                                                  number or the one before, its credit
                                                  counts are the receiver's, and FAIL
                                                  is the receiver's failure a cycle late
episodes                                          the receiver's error count plus a
                                                  counted episode equals the episodes
                                                  seen in the sideband plus the toggles
                                                  still on their way (at least seven
                                                  past saturation), and the leak never
                                                  runs
failure                                           a receiver fails exactly when
                                                  ``fail_in`` was seen or its error count
                                                  reaches the threshold, and a failed
                                                  transmitter saw ``fail_in`` or FAIL
================================================= ======================================

The task ``kind`` proves the remaining properties for every depth: exactly
once and in order, the watched flit's fields, the window, the credit bound
and the check that a failure reaches the transmitter. It runs k-induction
with ``smtbmc`` and yices at an induction length of 2, and adds these
invariants of the flit path to the ones above:

================================================= ======================================
Invariant                                         Statement
================================================= ======================================
retry entries                                     each live entry holds its own sequence
                                                  number, a good CRC and its index as
                                                  payload, and the watched entry its
                                                  fields
copies                                            the flit on the wire and the one in
                                                  the receive register are copies of
                                                  their live entry
credits                                           while both ends are up, sender
                                                  credits, held slots, entries not yet
                                                  accepted and credits on their way sum
                                                  to ``VC_DEPTH`` per class
================================================= ======================================

The task reads the CRC model of the router proof (see Link CRC model), which
fits this harness because its damage flips CRC bits only. The bounded task
``bmc`` keeps the real CRC and checks the same properties to depth 15, which
also shows that both ends cover the same message bits.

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

================================================= ======================================
Property                                          Checked as
================================================= ======================================
credits never exceed buffer space                 NI credits plus flits in the router's
                                                  L input, east sender credits, and
                                                  the flits held in the NI eject buffer
                                                  and the east receiver stay within
                                                  ``VC_DEPTH`` per VC
exclusive VC ownership, no interleaving           at the L and east outputs, a head
                                                  arrives only on a VC with no open
                                                  packet and a body flit only on one
                                                  with an open packet
error flag only on a tail                         no flit at an output has ``ERR`` set
                                                  without ``TAIL``
no flit to a port whose C bit is clear            no head is accepted by the east
                                                  receiver when ``cfg_route`` has the
                                                  east C bit of its network clear
granted head departs within one cycle             a head granted in SA is in ST, with
                                                  its head bit, in the next cycle
tracked flit at most once, at its own port        the first tracked flit leaves each
                                                  port at most once, and a unicast
                                                  one only at its ``LA_PORT``
tracked flits in order                            the second tracked flit leaves a
                                                  port only after the first has left
                                                  it, unless an NI reset came between
================================================= ======================================

The task ``ni_reset`` runs the same harness with ``l_ni_reset`` free in
every cycle. The NI model then follows the interface rules: it sends nothing
and frees nothing while in reset, its eject buffer and open packets are
cleared, and after the reset it ignores credit returns until
``l_ni_rx_empty`` is high and then loads ``VC_DEPTH`` credits per VC. Two
more checks apply. The router hands no flit to an NI that has been in reset
for a cycle, and the NI receives whole packets after its reset, because the
packet check at the L output restarts at every NI reset. The credit check
above then also shows that ``l_ni_rx_empty`` is never raised too early.
The task ``ni_kind`` proves the same for every depth (see the section on
router induction with NI resets).

The head departure check reads ``out_gnt``, ``req_head``, ``st_valid`` and
``xbar_flit`` inside the router through ``ynk_formal_router_grant``.

Router depth
~~~~~~~~~~~~

The task ``bmc`` runs to depth 9, which is eight cycles after reset. From the
pipeline timing of the router chapter and the two-cycle latency of a clean
link, a flit that the NI presents in cycle 1 is written into the east retry
buffer in cycle 2 and accepted by the east receiver in cycle 4, and a flit
that the east transmitter takes in cycle 1 is accepted by the router in
cycle 3 and is in the L output register in cycle 5. Within depth 9 the two
inputs therefore contend for the L output VCs from cycle 3 on, a packet of
the longest length (three flits) is injected whole at L in cycles 1 to 3
with the next head behind it in its VC, the two-cycle credit loop of the L
input turns several times and the five-cycle credit loop of the east output
turns once. The router harness has no damage, so no replay has to fit.

The depth is set by solver time. The tracked-flit checks take most of it,
because they pull the payload path and the unreset contents of every VC and
retry buffer into the problem, and frame 9 does not end within the 1,800 s
task limit.

The bounded router tasks let ABC simplify the model before ``bmc3``
(``dc2``, ``scorr``, ``dc2``), which removes about 60% of the AND gates and
more than halves the time of the last frame. The AIG has no register with an
undefined initial value, which ABC would otherwise take as zero, so
``scorr`` keeps every behaviour from reset. The mesh task runs ``bmc3``
alone, because the simplification does not shorten it.

Reads of the VC buffers at an index past their last entry, and variable
part-selects past the end of a vector, leave undefined bits, which the
AIGER writer of ``abc bmc3`` rejects. The router and mesh proof files
therefore map the memories and those part-selects (``$shiftx``) themselves
and turn every undefined bit into a free input. This can only add
behaviours, so a pass still holds. The rest of the design is lowered by
sby itself when it writes the AIGER model, because a full ``techmap``
followed by ``opt -fast`` in the proof script took most of the mesh
preparation time. The sby preparation step cannot be skipped
(``skip_prep``), because it lowers the assertion cells that the AIGER
writer reads.

Router induction
~~~~~~~~~~~~~~~~

The task ``kind`` proves the router harness by k-induction (``smtbmc`` with
bitwuzla, induction length 1). It checks every property of the router table,
with ``l_ni_reset`` held low. The task ``ni_kind`` below adds NI resets.
The task adds these invariants as assertions, and the proof covers them
too. The east link invariants come from ``ynk_formal_link_inv``, which states
the link pair invariants for a fault-free channel and is placed once per
direction.

Every invariant is written in a combinational block (``always @(*)``).
Yosys checks an assertion in a clocked block in the cycle after the state
it reads, so the first state of an induction step would not be held to a
clocked invariant at all. The router properties themselves stay clocked,
and the combinational invariants of the same state imply them.

================================================= ======================================
Invariant                                         Statement
================================================= ======================================
credits at the L input                            NI credits plus flits written and not
                                                  yet returned equal ``VC_DEPTH`` per VC,
                                                  neither exceeds ``VC_DEPTH``, and the
                                                  flits not yet returned are the
                                                  L input's occupancy plus the credit in
                                                  the router's return register
credits at the L output                           router credits, the flit in ST, the
                                                  flit in the L output register and the
                                                  flits held by the NI sum to
                                                  ``VC_DEPTH`` per VC
credits across the east link                      in each direction, sender credits, the
                                                  flit in ST, retry entries not yet
                                                  accepted, flits held by the receiver
                                                  and credits on their way sum to
                                                  ``VC_DEPTH`` per VC
buffer pointers                                   every VC's write pointer is its read
                                                  pointer plus its occupancy
buffer classes                                    every flit held in a VC buffer has the
                                                  class of its VC
flit in ST                                        it comes from the L or the east input,
                                                  whose ST select names a slot that
                                                  holds a flit of the class its output
                                                  counted. Without NI resets no input
                                                  synthesizes a tail, and a synthesized
                                                  tail has that class too. A flit in ST
                                                  at E has a free entry in the east
                                                  retry buffer
head departure                                    a head granted in the last cycle is in
                                                  ST with its head bit set
pick and pop                                      the registered VC pick and the register
                                                  of the VC popped in the last cycle each
                                                  name one VC at most
east arrival                                      the east input marks a flit in SA
                                                  exactly when its receive register
                                                  holds the expected flit
output VC owner                                   a unicast packet open at an input owns
                                                  the VC of its output port, which is L
                                                  or E, and an owned output VC names an
                                                  input port whose packet is open toward
                                                  it. Only the snoop VC takes the
                                                  broadcast mode. A packet at the east
                                                  input leaves only through L, and its
                                                  snoop set leaves out E, because route
                                                  compute drops a U-turn
snoop VC                                          an input in broadcast mode owns the
                                                  snoop VC of every port of its set
                                                  whose copy is still owed, and of every
                                                  port that has a copy of a flit that is
                                                  not a tail. The head copy is owed
                                                  exactly while no snoop packet is open
                                                  at that port. An owned snoop VC names
                                                  an input in broadcast mode whose set
                                                  holds the port. The flit meant here is
                                                  the one at the snoop read pointer
snoop branches to do                              only the L input keeps branches to do.
                                                  While it does, the branch mask is not
                                                  empty, lies within the packet's set
                                                  and outside the sending group, the
                                                  snoop VC is not closing and holds the
                                                  whole packet with its head first, and
                                                  the snoop read pointer stays inside the
                                                  packet, at its head between groups.
                                                  With no branch to do, the snoop read
                                                  pointer is the VC's read pointer
snoop tail count                                  the input's count of tails in the snoop
                                                  VC equals the tails in its buffer
acquisition order                                 the allocator's pairwise order bits form
                                                  one order of the five inputs, so no
                                                  three inputs are in a cycle
packet order in a VC                              the first flit is a head when the VC is
                                                  idle and a body when it sends or drops
                                                  a packet, a later flit is a head
                                                  exactly when the one before is a tail,
                                                  the last flit leaves the VC open unless
                                                  it is a tail, and no flit has ``ERR``
packet order into the router                      the flits in the east retry buffer not
                                                  yet accepted continue, per class, the
                                                  packets open at the router's east input
                                                  and end in the sender's packet state
packet order at an output                         per class, the flits delivered at an
                                                  output, the one in the L output
                                                  register or the east retry buffer and
                                                  the one in ST form whole packets in
                                                  order, and a unicast output VC is
                                                  owned exactly while a packet is open
                                                  after the flit in ST
east C bit                                        every head in ST at E or in the east
                                                  retry buffer, and every snoop set that
                                                  holds E, has the east C bit of its
                                                  network set
route fields at L                                 each body at the L input carries the
                                                  route fields of the flit before it,
                                                  and the packet that a VC sends or
                                                  drops (its first body, or the NI's
                                                  open packet when the VC is empty) has
                                                  a route that gives that mode: its
                                                  port for a unicast, a set that holds
                                                  the sending group and the branches to
                                                  do for a broadcast, and a drop or an
                                                  empty set for a dropped packet
tracked flits                                     both carry the route of the first,
                                                  which gives the ports they can leave
                                                  through: one, none for a dropped
                                                  packet, or the snoop set. A buffered
                                                  copy of the first holds its control
                                                  fields and one of the second its route
                                                  fields, and the second is sent only
                                                  after the first. At each port of the
                                                  route exactly one copy of each sent
                                                  flit exists among the delivered flits,
                                                  the L output register or the east retry
                                                  buffer, ST and the copies the L input
                                                  still owes, and a second copy not yet
                                                  delivered is never nearer the port than
                                                  the first. A started snoop packet owes
                                                  its flits to the branches to do and to
                                                  the sending group from its snoop read
                                                  pointer on. Flits from the east carry
                                                  payload 0
registered requests                               the ports, head bit, broadcast bit,
                                                  drop decision and snoop set registered
                                                  for every VC head are those of the head
                                                  in its buffer, or of the flit that was
                                                  behind it when the VC popped in the last
                                                  cycle. The snoop VC is read at its snoop
                                                  read pointer and is left out while
                                                  branches are to do, because a step of
                                                  that pointer is not a pop and leaves a
                                                  stale description that is not read. The bundle, drop decision and set
                                                  that the east input registers in LT are
                                                  those of the flit in SA
snoop broadcast bit                               every snoop flit in a VC buffer, in the
                                                  east retry buffer or in SA at E, and the
                                                  open snoop packet of each sender, has
                                                  the broadcast bit set
NI packet state                                   the NI and the L input agree on which
                                                  VCs hold an open packet
absent links                                      the N, S and W inputs stay empty and
                                                  idle with nothing in their receive
                                                  stage, the N, S and W outputs have
                                                  no owner and no flit in ST, and
                                                  their link ends have not failed
port bounds                                       the east sender credits, the flits held
                                                  at each output, the retry entries not
                                                  yet accepted and the credits on their
                                                  way each stay within ``VC_DEPTH`` per
                                                  VC, because the 4-bit sums above wrap
no sink                                           no link sinks, no output holds a VC in
                                                  its sink or sinks a flit in ST, and
                                                  the NI never
                                                  waits, because no link fails and the
                                                  task has no NI reset
east link                                         the link pair invariants above, and
                                                  no link end fails
================================================= ======================================

The task passes, base case and induction step, and ``make formal`` runs it.

The task ``inv`` checks the same harness and invariants as a bounded run
from reset (``abc bmc3`` after ``dc2``, ``scorr``, ``dc2``, depth 8), which
gives a trace from reset when an invariant is changed and fails. It is not
part of ``make formal`` and has not been run on the current invariants.

Split broadcast acquisition
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Once a snoop packet is held whole in its VC, the input unit lets its head
take each branch of the set that has room, as a group. The branches left
over are kept in ``todo_reg`` (valid with ``todo_valid_reg``), and the
packet stays in the VC while a group sends it. The group reads the VC at
``snoop_rd_reg``, which walks the packet ahead of the read pointer and
returns to the head when the group has sent its tail. ``tails_reg``
counts the tails in the snoop VC and tells the input whether the packet is
whole. The allocator grants one acquisition per cycle to the oldest snoop head,
and ties go to the input that acquired least recently, from the pairwise
order bits ``ahead_reg``. The proofs run at a flit width of 4, which has no
stamp, so every age is 0 there and only the tie order is exercised.

The task ``split`` checks that the harness reaches a split at all, by
covering ``todo_valid_reg`` of the L input (``smtbmc`` with bitwuzla, depth
10). Bitwuzla reaches it in step 5, but sby takes more than ten minutes to
write the trace, so the task has no recorded pass and is not part of ``make
formal``. The bounded tasks ``bmc`` and ``inv`` have not been run on the
RTL with split broadcast acquisition.

Router induction with NI resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The task ``ni_kind`` proves the router harness with ``l_ni_reset`` free in
every cycle by k-induction (``smtbmc`` with bitwuzla, induction length 1).
It reads the harness with both ``INDUCTION`` and ``NI_RESET``, so it checks
every property of the router table, the two NI reset checks included, and
every invariant of ``kind``. Where bitwuzla is missing, the same proof runs
as ``ni_kind_yices``.

An NI reset changes five things that the invariants of ``kind`` rule out.
The L output sinks the packets that owned its VCs when the reset came, the
L input closes each cut packet with an error tail, the NI waits for the L
input to drain before it sends again, a copy on its way to L can be lost,
and a snoop set computed while the NI is in reset leaves out L. These rows
therefore take the forms below when ``NI_RESET`` is defined, and ``kind``
checks them in their original forms.

================================================= ======================================
Invariant                                         Form with NI resets
================================================= ======================================
no sink                                           ST at L may sink. An L output VC in
                                                  the sink is owned and has no packet
                                                  open at the NI
packet order at an output and in ST               ``ERR`` is allowed on a tail, and a
                                                  flit sunk in ST is not counted as
                                                  delivered
snoop VC                                          the walk of a snoop VC at L is not
                                                  compared while that VC sinks. A
                                                  closing snoop packet with an empty VC
                                                  may have sent its error tail to part
                                                  of its set
snoop branches to do                              a packet with branches to do may be
                                                  closing while the NI waits
snoop sets                                        a stored set may lack L against the
                                                  route reference, which takes the tile
                                                  as a member, and never holds more.
                                                  It lacks L only when it was stored in
                                                  the cycle after a reset
drop mode at L                                    a snoop packet is dropped for an empty
                                                  set whose reference holds only L, and
                                                  then the NI waits
tracked flits                                     once a reset has come after the first
                                                  tracked flit was sent, each has at
                                                  most one copy at L and their order at
                                                  L is not compared
================================================= ======================================

The task adds these invariants of its own:

================================================= ======================================
Invariant                                         Statement
================================================= ======================================
after a reset                                     in the cycle after ``l_ni_reset`` the NI
                                                  waits and the L output register is
                                                  empty
waiting NI                                        while the NI waits, a first tracked
                                                  flit that was sent was sent before a
                                                  reset
sink at L                                         an L output VC in the sink is owned,
                                                  and while its owner is the L input the
                                                  NI waits. A flit from the L input sunk
                                                  in ST at L is sunk while the NI waits
error tail                                        every packet open at the L input keeps
                                                  a head of its own class, from which
                                                  the error tail is built
================================================= ======================================

The task passes, base case and induction step. It sets ``vcd_sim on``, so
that a failed step writes its trace through the Yosys simulator in seconds
instead of the ten minutes and more of the default writer.

Link CRC model
~~~~~~~~~~~~~~

The router and mesh proofs read ``dv/formal/ynk_formal_crc.v`` in place of
``rtl/link/ynk_link_crc.v``. The model gives every CRC its init value, so the
transmitter stores and sends a constant and the receiver compares it with
the same constant. The harnesses damage a flit or a sideband word only by
flipping one of its CRC bits, and the check then fails with the model exactly
as with the XOR network. A pass with the model therefore holds for the real
CRC as long as both ends cover the same message bits, which the link pair
tasks ``bmc`` and ``progress`` check with the real CRC. The model spares the
solver the XOR trees that tie each stored CRC to its flit through the
retry-buffer read.

2x2 mesh
--------

``ynk_formal_mesh`` builds the 2x2 mesh from four routers at their
coordinates. The routers at (0, 1) and (1, 1) have the M port, as in the
block. Each of the eight link directions runs through the routers' own link
transmitters and receivers, and two free inputs per direction flip a CRC-16
bit of the flit and a CRC-8 bit of the sideband word in any cycle. The
error threshold is zero, so damage causes replays and never a link failure.

Six NI drivers (L of every tile and M of the two controller tiles) inject
legal packets under the rules of the router harness, and each presents the
request bundle (``s_l_req``, ``s_mp_req``) that the NI registers beside its
flit, built from the flit's class, LA_PORT, HEAD, TAIL and BCAST. A head that
an NI addresses to its own tile goes to its own L or M port, and every other
head names a mesh port or no port, because the NI's route compute never
ejects a packet at its source router. Only an M_REQ head sets DST_M, as from
the tile NI, and only toward (0, 1) or (1, 1), where the controllers are.
The six sinks free slots freely. The
configuration of every router is free and sampled in reset, which covers
LBDR and tree routing, partition IDs and member bits. Only the spanning-tree
bits are held to what the configurator can produce: they name present links
only, agree at both ends of a link, and leave out at least one of the four
links, so every broadcast tree is a tree.

Two tracked flits come from one NI, the second later in the same VC with the
same route fields. Every other flit carries payload 0.

================================================= ======================================
Property                                          Checked as
================================================= ======================================
no flit lost or duplicated                        the first tracked flit leaves each NI
                                                  port and crosses each link at most
                                                  once, and the second never arrives
                                                  at a port or link before the first
in order across link replay                       the same check at every link receiver,
                                                  with damage on every link
credits never exceed buffer space                 at each NI port, NI credits plus flits
                                                  held by the router and flits held by
                                                  the NI stay within ``VC_DEPTH``. On each
                                                  link, flits written minus credits
                                                  returned and flits accepted minus
                                                  slots freed stay within ``VC_DEPTH``
                                                  per VC
exclusive VC ownership, no interleaving           at every link receiver and NI sink a
                                                  head arrives only on a VC with no open
                                                  packet and a body flit only on one with
                                                  an open packet, and no flit has ``ERR``
no flit to a port whose C bit is clear            a head accepted by a link receiver left
                                                  a router whose C bit for that port and
                                                  network is set
granted head departs within one cycle             as in the router harness, in every
                                                  router
tracked flit at its destination                   a unicast tracked flit leaves the mesh
                                                  only at the L or M port its destination
                                                  names, and a broadcast only at L ports
links stay up                                     no link end fails
================================================= ======================================

The link counts are read from the ports of ``ynk_link_tx`` and
``ynk_link_rx`` inside each router, and the grant check from ``out_gnt``,
``req_head``, ``st_valid`` and ``xbar_flit``, as in the router harness. The
proof file maps the memories the same way as the router proof.

Whole packets across the mesh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Six properties are wanted over whole packets that cross the mesh: order
within a VC, exclusive VC ownership, nothing lost, nothing duplicated,
progress within a bound, and the routing rules (no head through a port whose
C bit is clear, and delivery only at the port that the destination names).
These are not shown yet. The mesh task covers them only for the first six
cycles after reset, which reach one link receiver.

From the pipeline timing, a three-flit packet from L of (0, 0) to L of
(1, 1) with one go-back-N replay on its first link is whole at its
destination only after about 22 to 25 cycles. A plain bounded check of that
depth does not fit, because the solver time grows by three to five times
with every frame added and frame 7 is not decided within 19 minutes.

The route that fits is an assume-guarantee composition. The mesh is built
from two kinds of component, routers and link pairs, which meet only at the
link ports of the routers. Each component proof assumes rules of its inputs
and asserts rules of its outputs. When every rule that a component assumes
at an input is asserted by the component that drives that input, every rule
holds in the mesh in every cycle, and the mesh proof only has to check that
the rules on both sides of each interface are the same.

The assumptions are circular, because router A assumes what router B
asserts and B assumes what A asserts. The argument is still sound by
induction over time. Every rule is a safety rule over the cycles up to the
present one, and every output of a router or of a link end is taken from a
register, so an output in cycle t depends only on inputs before t. In the
reset cycle no rule is broken. If every rule holds up to cycle t - 1, every
component has seen inputs that meet its assumptions up to t - 1, so its own
proof gives its output rules up to cycle t, and these are the input rules
of its neighbours in cycle t.

The existing proofs discharge only part of this.

===================================== ==============================================
Interface rule                        State
===================================== ==============================================
credits, a flit only with a credit    asserted by the router (credit bound) and by
                                      the link pair (credit sums), assumed by both
exactly once and in order on a link   proved by the link pair for any flit stream and
                                      any damage, for every depth with the CRC model
whole packets per VC                  asserted at the router outputs (a head only on
                                      a free VC, a body only on an open one)
at most three flits, body fields      assumed at every router input, and not asserted
equal to the head's                   at any router output
``BCAST`` on every C_SNP flit         assumed at every router input, and held only
                                      as an induction invariant of the router proof
no ``ERR`` flag                       assumed at every router input, and the router
                                      asserts only that ``ERR`` comes with ``TAIL``
port kinds                            the router proof covers a router at (0, 0)
                                      with L and its east link. Routers with two
                                      links (N with E or W, S with E or W) and the
                                      M port are not proved
progress                              only the one-cycle departure of a granted head
                                      and the two-cycle latency of a clean link.
                                      No bound covers a wait for arbitration
routing to the destination            the router proves the C bit and that a
                                      unicast leaves at its LA_PORT. That LBDR and
                                      tree bits lead a packet to its destination
                                      holds only for configurations that the
                                      configurator has checked, and the proofs take
                                      any configuration
===================================== ==============================================

To close the composition, the router proof must run once for each port kind
of the 2x2 mesh, with every link present or absent, and must assert at its
outputs the packet length, the field repetition and the ``BCAST`` rule that it
assumes at its inputs. Its ``ERR`` assumption must allow the error tails that
it can produce itself, and the routing rules need the configuration to be
limited to what the configurator produces. The gap is listed under Not run
in the known issues chapter.

Assumptions
-----------

These hold in both harnesses:

* ``rst_n`` is low in the first cycle.
* The configuration is sampled while ``rst_n`` is low and held after it,
  with any value allowed. That covers the ack timeout in both, the error
  threshold in the link harness, and the routing bundles, the east
  neighbour's bundles, the age limit and the starvation bound in the router
  harness.
* A sender presents a flit only with a credit for its VC, and on a link only
  with ``tx_free`` above zero. The class is below five.
* A receiver frees a slot only when it holds a flit of that VC, counting one
  accepted in the same cycle.

These hold for the router harness only:

* Packets are legal per VC: a head first, at most three flits, a tail last,
  ``ERR`` low, and every flit with the class and route fields of its head.
* Every C_SNP flit has ``BCAST`` set. ``BCAST`` on another class is free,
  and the router must ignore it.
* The error threshold, leak period and heartbeat timeout are zero and
  ``fail_in`` is low, so no link can fail. ``cfg_drain_exclude`` is low and
  ``cfg_drain_prio`` is zero. ``l_ni_reset`` is low except in ``ni_reset``
  and ``ni_kind``.

Route fields, ``LA_PORT`` and the partition fields are free, so drops of
every kind are explored.

A C_SNP head without BCAST
~~~~~~~~~~~~~~~~~~~~~~~~~~

With a C_SNP head without ``BCAST`` allowed, the router proof fails within
eight cycles. The router routes such a head as a unicast on the snoop VC. In the
trace a unicast C_SNP head from L is granted the L output's snoop VC in the
same cycle in which a broadcast head from E acquires that VC for its set.
Both see the VC free, the output unit records both owners, and the two
packets then interleave on the L output. The allocator serializes broadcast
acquisitions among themselves but not against a unicast head on the same VC.
Because the tile NI sets ``BCAST`` on every C_SNP flit and no other source
of C_SNP exists, the constraint matches the flit format and the failure is
not reachable in the block. It is kept as an assumption.

Concurrent twins
----------------

Every property also exists as a concurrent assertion for Verilator.

================================= ==================================================
Property                          Concurrent assertion
================================= ==================================================
in order, exactly once (link)     ``ynk_formal_link_chk.a_accept_next``, ``a_window``
credits (link)                    ``ynk_formal_link_chk.a_credit_space``
progress (link)                   ``ynk_formal_link_chk.a_latency``, and
                                  ``a_recovery`` in simulation only
failure cause (link)              ``a_rx_fail_cause``, ``a_rx_fail_threshold``,
                                  ``a_tx_fail_cause``, ``a_fail_propagates``
failure final and quiet (link)    ``a_tx_fail_final``, ``a_tx_fail_idle``,
                                  ``a_rx_fail_final``, ``a_rx_fail_quiet``
credits (router)                  ``ynk_router_output_chk.a_credit_bound``,
                                  ``ynk_router_chk.a_l_in_credit``, ``a_l_out_credit``,
                                  ``ynk_formal_router_chk.a_ni_credit_space``
exclusive ownership               ``ynk_router_output_chk.a_unicast_head_free``,
                                  ``a_body_from_owner``
no interleaving                   ``ynk_formal_router_chk.a_head_when_free``,
                                  ``a_ni_head_when_free``
error flag on a tail              ``ynk_formal_router_chk.a_err_on_tail``
C bit                             ``ynk_router_chk.a_conn_set``
head departure                    ``ynk_router_chk.a_head_departs``
nothing to an NI in reset         ``ynk_router_chk.a_no_flit_in_reset``
link credits and slots (mesh)     ``ynk_router_output_chk.a_credit_bound``,
                                  ``ynk_router_input_chk.a_no_overflow``
================================= ==================================================

In simulation the link twins count a cycle as damaged when the flit or the
sideband word differs between the two ends of the channel, or when
``fail_in`` is high. The failure cause twins apply only while the leak
period and the heartbeat timeout are zero, like the proof.

``ynk_formal_link_chk`` is bound to the link unit testbench by
``dv/bind/ynk_formal_link_bind.sv``, and ``ynk_formal_router_chk`` to every
router by ``dv/bind/ynk_formal_bind.sv``. The unit test targets build them
in::

    make test-router test-router_small test-link

The mesh properties at NI ports, the packet check, the C bit and the head
departure have the router twins above. The router twins are bound in the
router unit tests, and ``make test-mesh`` binds only the link checkers, so
no mesh-level twin runs in the mesh testbench.

The tracked-flit properties have no concurrent twin, because simulation
payloads are not unique. The router testbench scoreboard checks every flit
instead.

Reading a failure
-----------------

``abc bmc3`` writes its counterexample as ``engine_0/trace.aiw`` in the run
folder, and the router run cannot replay it through ``smtbmc`` because of
the memory mapping. You get a waveform by converting the witness and
simulating it on the prepared model, from the run folder::

    yosys-witness aiw2yw engine_0/trace.aiw model/design_aiger.ywa trace.yw
    yosys -p "read_rtlil model/design_prep.il; hierarchy -simcheck; \
        formalff -assume; flatten; sim -r trace.yw -vcd trace.vcd -w"

Yosys then names the failed assertion by its line, and ``trace.vcd`` holds
every harness and router signal. The replay leaves the route fields of buffered flits undefined (``x``), but
the class, HEAD, TAIL, payload and every input are defined, and the route
compute signals of the input units show the port each head was given.

A failed induction step of ``kind`` leaves ``engine_0/trace_induct.vcd``,
and the log names the failed assertion. With an induction length of 1 the
trace has two steps: the start state, which meets every invariant and need
not be reachable, and the state after it. Before you treat it as a design
fault, check whether the start state breaks a rule that no invariant states
yet, and reproduce the failure from reset with ``bmc`` or ``inv``.

What is left out
----------------

* Unbounded proofs of the link flit path with the real CRC. ``abc pdr``
  proved only the pointer, sideband and failure assertions (37 of 62) within
  ten minutes, and k-induction with yices at length 4 was not decided within
  300 s, because clause learning does poorly on the CRC relations that tie
  each copy of a flit to its retry entry. The task ``kind`` therefore proves
  the flit path with the CRC model, and ``bmc`` checks it with the real CRC
  to depth 15, which covers a damaged flit, its nack over the five-cycle ack
  loop and the replay that follows.
* A deeper or unbounded proof of the 2x2 mesh. Depth 7 reaches one link
  receiver but not a second hop or a replay. The section on whole packets
  across the mesh gives the composition that would cover them and what it
  still lacks.
* Liveness beyond the link latency bound. No proof shows that a router
  grants every waiting flit.
* The heartbeat flit (sent after 63 idle cycles), the heartbeat timeout and
  the leak of the error counter, all past every depth here.
* Link failure in the router (sink, error tails, masked C bits) and drain
  exclusion.
* The M, N, S and W ports of the router beyond the six cycles that the
  mesh proof covers.

Results
-------

The last ``make formal`` run with its times recorded was made on e0ab931,
two tasks at a time and not pinned, under a load average of about 8. It
passed 7 of 7 in 607 s of wall time and 1,284 s of processor time, with the
router inductions on bitwuzla. The mesh task set the wall time. Frame 0 is
the reset cycle, so a depth of N covers the first N - 1 cycles after reset.

============================ ============== ======== ======= ============================
Task                         Engine         Depth    Time    Result
============================ ============== ======== ======= ============================
mesh bmc                     ``abc bmc3``   7        607 s   pass, no assertion fails in
                                                             frames 0 to 6
router kind                  ``smtbmc``     length 1 203 s   pass, base case and
                             bitwuzla                        induction step
router ni_kind               ``smtbmc``     length 1 194 s   pass, base case and
                             bitwuzla                        induction step
link bmc                     ``abc bmc3``   15       93 s    pass
link failure                 ``abc pdr``    any      9 s     pass
link progress                ``abc bmc3``   20       57 s    pass
link kind                    ``smtbmc``     length 2 12 s    pass
                             yices
============================ ============== ======== ======= ============================

Two tasks outside ``make formal`` were run on the same RTL. ``ni_kind_yices``,
the task that runs where bitwuzla is missing, passed in 560 s of wall time,
most of it in one solver call of the induction step. ``ni_reset`` passed to
depth 8 in 216 s.

The router and link RTL has changed since e0ab931. ``make formal`` passed
7 of 7 again in ``.ci/run`` on 660a48b on two cores, where the router ``kind``
task took 246 s, ``ni_kind`` 280 s, the link ``bmc`` 177 s and the mesh
``bmc`` 928 s.

The link tasks keep ``abc bmc3``, because ``smtbmc`` with yices takes more
than twice as long on the link ``bmc`` task.
