Link layer and mesh
===================

Every inter-router link direction has a transmitter (``ynk_link_tx``) in the
upstream router and a receiver (``ynk_link_rx``) in the downstream one. The
transmitter sends one link flit per cycle on the forward wires, and the
receiver returns one sideband word per cycle on the reverse wires. The
transmitter's retry buffer is also the output queue of its router port. Each
flit carries a 4-bit sequence number and a CRC-16. The receiver accepts only
a good flit with the expected sequence number, and the sideband word reports
the last accepted flit, the current error episode and the credits freed for
each VC. The sideband carries state, never events, so a lost word loses
nothing that the next good word does not repeat.

Link flit
---------

``LF_W`` is ``YNK_LF_W(FLIT_WIDTH)`` and ``RF_W`` is ``YNK_RF_W(FLIT_WIDTH)``.

============ ============= ===============================================
Bits         Field         Meaning
============ ============= ===============================================
0            VALID         data flit, held in the retry buffer
1            HB            heartbeat flit (no sequence, no credit, no entry)
5:2          SEQ           sequence number of a data flit, 0 on a heartbeat
21:6         CRC           CRC-16 of every other bit of the flit
LF_W-1:22    router flit   class, route fields and payload (``YNK_RF_*``)
============ ============= ===============================================

An idle cycle has VALID and HB low, and the receiver ignores the rest of the
word. A heartbeat flit has a zero router flit.

Sideband word
-------------

============ ========== ======================================================
Bits         Field      Meaning
============ ========== ======================================================
3:0          ACK_SEQ    sequence number of the last accepted flit (15 after reset)
4            NACK_TGL   toggles once at the start of every error episode
8:5          NACK_SEQ   expected sequence number when the episode started
23:9         CREDIT     per VC, a count modulo 8 of the slots freed, VC v at ``[9+3v +: 3]``
24           HBEAT      router heartbeat, toggles every 32 cycles while the router runs
25           FAIL       the receiver has declared the link failed
33:26        CRC        CRC-8 of bits 25:0
============ ========== ======================================================

The word is all zero during reset and in the first cycle after it. That
word has a bad CRC-8 and is ignored.

CRCs
----

Both CRCs are computed MSB first, without reflection and without a final
XOR.

* The CRC-16 uses the polynomial 0x1021 and the initial value 0xFFFF. The
  message is the link flit with the CRC field removed,
  ``{LF[LF_W-1:22], LF[5:0]}``, and its most significant bit (the top payload
  bit) is processed first and VALID last. Bit 15 of the result is placed in
  ``LF[21]``.
* The CRC-8 uses the polynomial 0x07 and the initial value 0xFF over
  ``SB[25:0]``, with bit 25 first. Bit 7 of the result is placed in
  ``SB[33]``.

You can check an implementation against these values. The heartbeat flit of
a 256-bit payload (``LF`` = 2 outside the CRC field) has CRC-16 0x3209, and
a data flit with sequence 0 and a zero router flit has 0x026A. The sideband
word of a receiver fresh out of reset (body 0x000000F) has CRC-8 0x81.

The hardware computes both as XOR networks. Column k of each matrix is the
CRC, with a zero initial value, of a message whose only set bit has k bits
after it, so a column depends only on k and one table serves every
``FLIT_WIDTH`` up to 479. The initial value enters as if it were XORed into
the first 16 (or 8) message bits, so its term folds into a constant. The
table ``rtl/link/ynk_link_crc_table.vh`` is written by
``dv/gen/ynk_crc_gen.py``, which also checks the matrix form against a
bit-serial CRC before it writes the file. Rerun the script after changing the
polynomial, the initial value or the table depth.

Normal operation
----------------

A flit from the ST stage (``s_valid``) is written at the tail of the retry
buffer with the next sequence number and its CRC-16 is computed on the way
in. When no older flit is waiting to be sent, it is also loaded into the
link output register at the same edge and crosses the wire in the next
cycle. The receiver registers the wire at the LT/SA boundary.
In LT it shows the flit on the wire with a predicted sequence check
(``lt_valid``), and in SA it checks the CRC-16 and the sequence number of
the registered flit and raises ``sa_accept``.

The receiver's sideband register is loaded every cycle at the grant edge.
Six words are precomputed from registers (no credit, or one credit for one
of the five VCs) with their CRC-8, and ``credit_valid`` with ``credit_vc``
selects one, so at most one credit per port can be returned per cycle. The
transmitter decodes the word in the cycle it arrives. The CRC-8 check runs
in parallel with the ack, nack and credit arithmetic and only enables the
updates, so the credit loop is five cycles and one VC streams at one flit
per cycle with five credits. Note that the pipeline model of the link
protocol (see the link protocol models chapter) registers the word first and
decodes it a cycle later. The RTL decodes it in its arrival cycle because a
sixth cycle in the credit loop would cut one VC to five flits in six cycles.
The message model allows any delay of a sideband word, so it covers both.

An acknowledgement frees every entry up to and including ``ACK_SEQ``. The
ack is applied first, then the credit difference, then a nack. An
acknowledgement that names a flit outside the buffer is ignored.

When the transmitter has been idle for 63 cycles it sends a heartbeat flit,
so an idle link carries one every 64 cycles.

The retry buffer has ``RETRY_DEPTH`` entries (2, 4 or 8). With 16 sequence
numbers and 8 entries the receiver's classification below is unambiguous.
An entry is held for six cycles from its write to its reuse, so fewer than
six entries cannot carry one flit per cycle.
``tx_free`` is registered and counts free entries before the write of the
flit in ST, so the allocator may grant the output only when ``tx_free``
exceeds the number of flits already granted and not yet written. An entry
freed by an ack is never reused in the cycle it is freed.

Error episodes
--------------

The receiver classifies every good data flit by ``(SEQ - expected) mod 16``:

========== ============= =============================================
Offset     Class         Action
========== ============= =============================================
0          expected      accepted, and any open episode ends
1 to 7     gap           dropped, opens an episode unless one is open
8 to 15    duplicate     dropped silently, no episode and no error count
========== ============= =============================================

A flit with a bad CRC-16 (VALID or HB set) is dropped and opens an episode
unless one is open. A good heartbeat only proves that the link is alive.
When an episode opens, the receiver toggles NACK_TGL, sets NACK_SEQ to the
expected sequence number and adds one to its error counter. It then drops
every flit until the expected one arrives with a good CRC. A damaged
flit inside an open episode sends no new nack.

The transmitter sees a new nack when NACK_TGL differs from the value in the
last good word. It measures NACK_SEQ from its oldest entry after the ack in
the same word. An offset up to the entry count rewinds the send pointer to
that flit, and the flits from there are sent again (go-back-N). An offset
equal to the count names the tail, which a damaged duplicate of an
acknowledged flit can cause. A larger offset is a stale nack for a flit that
is already acknowledged, and it is ignored. The rewind takes effect in the
cycle after the word arrives, because the flit of that cycle was already
chosen. New flits keep joining the tail during a replay.

The ack timer counts while the buffer holds a flit and restarts on every ack
advance, on an expiry and whenever the buffer is empty. When it reaches the
ack timeout the send pointer goes back to the oldest entry. It wins over a
nack in the same cycle. The timeout recovers the cases that a nack cannot:
a lost last flit, a damaged replayed flit, and an episode whose sideband
words were all lost.

Because duplicates never open an episode, a damaged heartbeat followed by a
busy stream costs one episode and at most one rewind.

Timers and thresholds
---------------------

The fields come from the LINK_CFG register of the router's node. A field of
zero disables its function.

=================== =========== ========= ========================================================
Field               Bits        Reset     Meaning
=================== =========== ========= ========================================================
error threshold     7:0         8         the episode that brings the count to this value fails the link
leak period         15:8        64        one is taken off the count after 16 times this many accepted flits
heartbeat timeout   23:16       64        the link fails after 4 times this many cycles without a good word
ack timeout         31:24       32        cycles without an ack advance before a resend from the oldest entry
=================== =========== ========= ========================================================

The heartbeat timeout must exceed the 64-cycle heartbeat period (a field of
at least 17). The ack timeout should exceed the ack loop of five cycles, or
the transmitter resends flits that are still on their way to being acked.

Failure
-------

The receiver declares the link failed when an episode brings its error count
to the threshold, or when no good flit or heartbeat arrives within the
heartbeat timeout. The transmitter declares it failed when no good sideband
word arrives within the heartbeat timeout, when a good word has FAIL set, or
when the neighbour's HBEAT bit stops toggling for the heartbeat timeout
(counted in good words only, so a cut sideband shows as a link timeout and
sets ``link_failed`` without ``nbr_dead``). The transmitter keeps watching
HBEAT in words with a good CRC after the link has failed, so a dead router
whose sideband word freezes is reported as ``nbr_dead`` even when the
receiver's timeout failed the link first. ``fail_in`` fails either end at
once. The router drives it from the other direction of the same port, so the
whole port goes out.

The error count and its threshold check follow an episode by one cycle, so
a receiver fails two cycles after the damaged flit reaches SA.

Failure is final until ``rst_n``. A failed receiver accepts nothing, keeps
FAIL set in every sideband word and reports ``link_failed``. A failed
transmitter empties its retry buffer, sends nothing (not even heartbeats),
reads ``tx_free`` as ``RETRY_DEPTH``, drops every flit offered on
``s_valid``, returns no more credits and reports all classes idle, so the
router returns credits and drops the packets that own or wait for the
output. Because the failed transmitter falls silent, the far receiver also
fails within the heartbeat timeout if the FAIL bit cannot reach it.

Drain
-----

A flit is counted busy by its transmitter until it is acknowledged, so a
flit on the wire is never missed by the drain. ``idle`` of the transmitter
is combinational from its registers. ``idle`` of the receiver covers the
receive register. A ``link_present`` input of zero holds either module in
reset, idle and not failed.

Ports
-----

Both modules take ``clk``, ``rst_n``, ``link_present``, ``cfg_link`` (the
``YNK_LC_*`` fields) and ``fail_in``.

``ynk_link_tx`` (parameters ``FLIT_WIDTH``, ``RETRY_DEPTH``):

============== ===== ======================= ==========================================================
Port           Dir   Width                   Description
============== ===== ======================= ==========================================================
s_valid        in    1                       ST-stage flit is written into the retry buffer
s_flit         in    RF_W                    ST-stage router flit
tx_free        out   YNK_SEQ_W               free retry entries, registered, before this cycle's write
m_link         out   LF_W                    link flit, from the output register
s_sb           in    YNK_SB_W                sideband word from the receiver, on the wire
credit_ret     out   5 x YNK_SB_CREDIT_CW    credits returned this cycle, VC v at ``[3v +: 3]``, a count
idle           out   YNK_NUM_VC              no flit of the class is waiting for an acknowledgement
link_failed    out   1                       the link is out and the retry buffer is empty
nbr_dead       out   1                       the neighbour's router heartbeat stopped (also fails the link)
============== ===== ======================= ==========================================================

``credit_ret`` is combinational from ``s_sb`` and already gated by the CRC-8
check. It can hold more than one credit for a VC when sideband words were
lost.

``ynk_link_rx`` (parameter ``FLIT_WIDTH``):

============== ===== ================ ===================================================================
Port           Dir   Width            Description
============== ===== ================ ===================================================================
hbeat          in    1                router heartbeat bit, registered in the router
s_link         in    LF_W             link flit on the wire
m_sb           out   YNK_SB_W         sideband word, from its register
lt_valid       out   1                LT: the wire carries a data flit with the predicted sequence number
lt_flit        out   RF_W             LT: router flit on the wire
sa_flit        out   RF_W             SA: router flit in the receive register
sa_accept      out   1                SA: good CRC-16, expected sequence number, not a heartbeat
credit_valid   in    1                SA: a flit leaves an input VC of this port (grant edge)
credit_vc      in    YNK_CLS_WIDTH    SA: its VC
idle           out   YNK_NUM_VC       the receive register holds no flit of the class
link_failed    out   1                the receiver has declared the link failed
============== ===== ================ ===================================================================

``lt_valid`` assumes that the flit in SA, if it is the expected one, passes
its CRC check. The router must treat ``sa_accept`` as final and cancel a
grant or FIFO write when it is low.

Mesh
----

``ynk_mesh`` places ``MESH_X`` by ``MESH_Y`` routers. Router (x, y) is tile
``y*MESH_X + x``, and its coordinates are tied input pins, so synthesis sees
two router variants. A router that hosts a controller (odd y on the west and
east edges) is built with ``HAS_M = 1`` and connects the M port of
controller k. Every other router has its M inputs tied off (``mp_ni_reset``
high) and its M outputs open.

Port N of router (x, y) faces port S of router (x, y+1), and port E faces
port W of router (x+1, y). Each link direction consists of the flit from the
transmitter's ``m_link_flit`` to the receiver's ``s_link_flit`` and the
sideband word from the receiver's ``m_link_sb`` back to the transmitter's
``s_link_sb``. Both pass through a ``ynk_channel`` instance. Ports that face
the die edge have ``link_present`` low, zero inputs and open outputs. Each
router's exported bundle is wired to the matching ``nbr_export`` port of its
neighbours. This wiring is placed in ``ynk_mesh_links``, which ``ynk_mesh``
and ``ynk_noc_top`` both instantiate as ``u_links``.

``rtl/mesh/ynk_channel.v`` is a plain wire. A testbench replaces it through
its file list with ``dv/mesh/ynk_channel.sv``, a noisy model that flips one
random bit in a word with a programmable probability. Flit channels count
only words with VALID or HB set. The plusargs are ``+ynk_flit_err=N`` and
``+ynk_sb_err=N`` (one damaged word in N on average, 0 or absent for none)
and ``+ynk_noise_seed=S``. Each instance draws from its own generator,
seeded from the seed and its instance name.

All mesh buses are flattened, tile i at ``[i*W +: W]`` and controller k at
``[k*W +: W]``.

==================== ===== ============================ ============================================
Port                 Dir   Width                        Description
==================== ===== ============================ ============================================
cfg_route            in    T x YNK_RX_W                 active routing bundle of each router
cfg_link             in    T x YNK_LC_W                 link and arbitration fields of each router
cfg_drain_exclude    in    T                            idle terms forced true, L port sinks
cfg_drain_prio       in    T x YNK_NUM_VC               classes being drained win every arbiter
rt_export            out   T x YNK_RX_W                 bundle with C masked by failed links
s_l_valid, s_l_flit  in    T, T x RF_W                  tile NI to router
m_l_credit           out   T x YNK_NUM_VC               credit pulses to the tile NI
m_l_valid, m_l_flit  out   T, T x RF_W                  router to tile NI
s_l_credit           in    T x YNK_NUM_VC               credit pulses from the tile NI
l_ni_reset           in    T                            tile NI in reset or fused
l_ni_rx_empty        out   T                            no flit from the tile NI in the L input VCs
s_mp_* ... mp_*      both  K per signal                 the same set for each controller's M port
idle                 out   T x YNK_NUM_VC               per router and class, nothing held
evt_valid            out   T                            event of the router
evt_code, evt_data   out   T x 4, T x 24                event record
evt_lost             out   T                            an event was lost while one was pending
link_failed          out   T x 4                        failed links by port code
==================== ===== ============================ ============================================

T is ``MESH_X*MESH_Y`` and K is ``MESH_Y``. The parameters are ``MESH_X``,
``MESH_Y``, ``FLIT_WIDTH``, ``VC_DEPTH`` and ``RETRY_DEPTH``.

Verification
------------

``dv/unit/link`` connects a transmitter and a receiver back to back through
two noisy channels, with models of the upstream allocator (credits and
``tx_free``) and of the downstream input VCs. Every flit sent is checked
against a bit-serial CRC-16 and every sideband word against a bit-serial
CRC-8. Every accepted flit must be the next one sent. The bound checkers in
``dv/bind/ynk_link_tx_chk.sv`` and ``dv/bind/ynk_link_rx_chk.sv`` hold the
retry buffer bounds, in-order replay of the flit written with each sequence
number, acks inside the window, sequence and episode invariants, and credits
within the VC depth.

``dv/unit/mesh`` drives every L and M port of the mesh with a flit-level
endpoint model (credits, whole packets, random credit stalls) and checks
every delivered flit against one ordered queue per destination, source and
class, filled from an independent XY and spanning-tree model of the default
configuration.

=========================== ===================================================================
Test                        What it checks
=========================== ===================================================================
link clean_stream           4,000 flits, random drain, no episode, one VC at one flit per cycle
link noise                  20,000 flits, one flit in 300 and one word in 200 damaged
link replay_wrap            CRC error on the last flit of a replay while the buffer wraps
link heartbeat_then_stream  damaged heartbeat then a busy stream, one episode, no replay loop
link stale_nack             every sideband word of an episode lost, recovery by ack timeout
link ack_timeout            the last flit of a burst vanishes, recovery by ack timeout
link error_threshold        four episodes with a threshold of four fail both ends
link leak                   15 episodes 200 flits apart with a threshold of three never fail
link heartbeat_timeout      cut forward wires, cut sideband, stuck router heartbeat
link dead_from_reset        HBEAT low from reset, nbr_dead after exactly 4H good words
link nack_names_tail        damaged duplicate of flit 0 gives a nack that names the tail
link back_to_back           20 back-to-back flits, no episode and no flit sent twice
link reset_mid_traffic      reset of both ends in a noisy stream, a flit in the first cycle after
link timeout_symmetry       both ends, dead from reset or cut later, time out after the same count
link reset_after_fail       one-cycle rst_n with both ends failed and with the receiver alone
                            failed, then 200 clean flits from sequence 0
mesh zero_load              latency at every distance from tile 0, 3 cycles per hop
mesh stream                 one VC over one hop at one flit per cycle with five credits
mesh broadcast_cross        two-flit snoops from both ends of row 0 crossing on the default tree
mesh snoop_flood            16 snoops of one or two flits from every tile at once, all delivered
mesh random                 open-loop random traffic with snoops, capped by the busiest channel
mesh noise                  the same with one damaged word in 10,000 on every link (plusargs)
mesh snoop_trim             snoops of every member of two partitions whose tree bits cross the
                            boundary on purpose, each trim event matched with its reason
=========================== ===================================================================

You run the link tests with ``make test-link`` and the mesh tests on the 4x4
mesh with ``make test-mesh``, which also runs the noisy mesh
(``+test=noise +ynk_flit_err=10000 +ynk_sb_err=10000``) and ``snoop_trim``.
The tree bits of ``snoop_trim`` are the one configuration that does not pass
the configurator's check, because the test exercises the partition check
that a rejected configuration would need. ``make
test-full-mesh`` runs both on the 8x8 mesh. The mesh binary takes
``+test=NAME`` to run one test. Each run prints ``PASS`` or ``FAIL`` per test
and ends with ``N passed, N failed``.

Results
-------

All runs used Verilator 5.052. The README gives the 8x8 mesh results of
``make test-full-mesh``.

.. list-table::
   :header-rows: 1
   :widths: 24 48 28

   * - Run
     - Result
     - Measured by
   * - link, 15 tests
     - 15 passed, 0 failed
     - ``make test-link`` (seed 1)
   * - mesh 4x4 noise, 1 in 1,000
     - 145 flits and 502 sideband words damaged (seed 1), every flit delivered
     - the 4x4 ``tb_mesh`` with ``+test=noise +ynk_flit_err=1000 +ynk_sb_err=1000``

The latency is counted from the cycle in which a flit sits in the source
NI's output register to the cycle in which it sits in the destination NI's
input register, so the 14 hops from (0,0) to (7,7) take 44 cycles.

Verilator emits separate code for each router instance, so the 8x8 model is
about 240 MB of C++ and takes tens of minutes to compile. The 4x4 model of
``make test-mesh`` compiles in about six minutes and runs the same tests.
