Link protocol models
====================

The link layer's go-back-N retry, the state-carrying sideband and the credit
return are checked by two Murphi models in ``dv/murphi``. The message model
(``ynk_link_msg.m``) checks the protocol with every interleaving of flits,
sideband words, timeouts and faults. The pipeline model (``ynk_link_pipe.m``)
checks the transmitter and receiver pipelines cycle by cycle against the same
rules. The rules that the models settled are listed under `Decisions`_, and
``ynk_link_tx`` and ``ynk_link_rx`` must follow them.

Running the models
------------------

You run both models with::

    dv/murphi/run.sh

The script generates each verifier with ``rumur`` into ``build/murphi``,
compiles it with ``cc -O2 -mcx16`` and runs it. A model passes only when the
verifier reports no error and every cover statement was hit. A violated
invariant or assertion, a deadlock, a failed liveness property, a compile
error or a run longer than five minutes (``MODEL_TIMEOUT``, in seconds) fails
it. The script ends with ``N passed, N failed`` and exits non-zero on any
failure. ``make model`` runs the same script. It is not part of CI.

Both models check these properties:

================================  ==========================================
Property                          Checked as
================================  ==========================================
Exactly-once, in-order delivery   every accepted flit carries the next payload
                                  tag of the stream (tags modulo 3, so a
                                  lost, repeated or reordered flit shows)
Credits within buffer space       the receiver never accepts a flit into a
                                  full VC, and the transmitter's credits never
                                  exceed the VC depth
One error count per episode       error episodes never outnumber the flits
                                  that were corrupted or lost
No spurious episode               no episode opens while no fault happened
No impossible ack or nack         every ack names an entry of the window,
                                  and every nack names an entry, the tail or
                                  an acknowledged flit
Progress                          from every state the retry buffer can
                                  drain (liveness), and no deadlock
================================  ==========================================

The message model also checks that every credit is held by exactly one party
(transmitter counter, unaccepted retry-buffer entry, receiver VC slot, or a
count not yet seen by the transmitter), and that the receiver's expected
sequence always lies inside the transmitter's window.

Message model
-------------

The transmitter, the receiver, the forward wire and the sideband wire are
separate processes, and every step of each is a separate rule, so every
order of events is explored. The wire is a FIFO of two flits. A flit can be
sent good, with a bad CRC, or with its valid bit lost (the flit vanishes, so
the receiver sees a sequence gap or nothing). The sideband wire holds the
newest word. The receiver may overwrite a word that has not been sampled, so
the transmitter sees any in-order subset of the receiver's states. A word can
be corrupted, and a corrupted word is ignored. The ack timeout may expire at
any time while an entry is unacknowledged, which covers every timeout
setting, including ones shorter than the loop.

============================  =======  ===========
Parameter                     Model    Product
============================  =======  ===========
Retry buffer entries          2        8
Sequence numbers              4        16
VCs                           1        5
VC depth                      2        5
Credit count modulus          8        8
Flits in flight on the wire   2        pipeline
Corrupted or lost flits       2        unbounded
Corrupted sideband words      2        unbounded
============================  =======  ===========

The model keeps the ratio of sequence space to window (two), so the split of
a received sequence into expected, gap and duplicate is the product's. It
explores about 3.7 million states.

Pipeline model
--------------

One rule is one clock cycle of both ends. Each cycle chooses whether the
allocator grants a flit, whether the flit on the wire is corrupted or loses
its valid bit, whether the sideband word on the wire is corrupted, and
whether the receiver's allocator frees a VC slot. The stages are these:

=====  ===============================================  ========================
Cycle  Transmitter                                      Receiver
=====  ===============================================  ========================
0      grant against registered ``tx_free`` and credit
1      ST: write at the tail, send from the send
       pointer or bypass the ST flit
2      wire                                             LT: register the flit
                                                        and both sequence
                                                        compares
3                                                       SA: CRC and sequence
                                                        decision, accept, load
                                                        the sideband register
4      sideband word on the wire, into ``sb_in``
5      decode ``sb_in``: release entries, add credits,
       rewind, restart or expire the ack timer
=====  ===============================================  ========================

The entry released in cycle 5 shows in ``tx_free`` from cycle 6, so the ack
loop is five cycles. The retry buffer table (eight entries,
4-bit sequence numbers) and the credit counter are modelled in full. The ack
timeout is 8 cycles. The model covers a replay while new flits join the tail
and the buffer wraps, and a CRC error on the last flit of such a replay (a
cover statement checks that the case is reached). It explores about 1.4
million states.

What the models leave out
-------------------------

The models are reduced. You should know what they do not show:

* One VC instead of five. Credits of different VCs share nothing but the
  sideband word, which both models carry whole.
* Faults are bounded (two flit faults, one or two sideband faults), so an
  error that recurs forever is not explored. A longer run of errors behaves
  like a sequence of the explored ones, because every recovery ends in the
  same quiescent state.
* The heartbeat flit, the heartbeat bit, the leaky error counter's decrement
  and threshold, link failure and the FAIL bit are not modelled. The models
  count episodes only.
* The CRC is a flag on the flit. A bad CRC that happens to check good is out
  of scope.
* The packet structure (head, tail) and the router behind the receiver are
  absent. The receiver's VC is drained at random.
* The message model's payload has no position in a cycle, so it says nothing
  about timing. The pipeline model uses a fixed ack timeout of 8 cycles and
  VC depth 2, so full-rate streaming with five credits is not explored.

Decisions
---------

The models settle the points below, and the RTL must make the same
choices.

#. A received good flit is classified by ``(seq - expected) mod 16``: zero is
   the expected flit, 1 to 7 is a gap, and 8 to 15 is a duplicate, which is
   dropped silently. A bad CRC or a gap opens an episode only when none is
   open.
#. The transmitter applies a sideband word in this order: the ack releases
   entries, the credit difference is added, and then a toggled nack is
   measured from the new oldest entry. A nack whose offset from the oldest
   entry is at most the entry count rewinds the send pointer to it. An
   offset equal to the count names the tail (see counterexample 1), and the
   send pointer is set to the tail. A larger offset is stale and ignored.
   With 16 sequences and 8 entries the offset 8 with a full buffer is read as
   the tail, and both models show that this is safe.
#. The transmitter decodes the registered sideband word in the cycle after it
   arrives. The flit sent in that cycle uses the old send pointer, and the
   rewind takes effect in the next cycle.
#. When the ack timer expires in the cycle that a nack is applied, the timer
   wins and the send pointer goes to the oldest entry. The timer restarts on
   every ack advance and whenever the buffer is empty.
#. A flit that reaches ST is written at the tail. It goes straight to the
   output register only when the send pointer is at the tail, otherwise it
   waits behind the replay.
#. The allocator may grant the output only when the registered ``tx_free``
   exceeds the number of flits already granted and not yet written (zero or
   one). An entry freed by an ack is never reused in the cycle it is freed.
#. A corrupted flit inside an open episode does not send a new nack. If the
   replayed flit itself is corrupted, the link recovers through the ack
   timeout, so that corner case costs one ack timeout. The same holds when
   every sideband word of two episodes is lost and the toggle returns to the
   value the transmitter last saw.
#. Credits are cumulative modulo 8 per VC. Because the VC depth (5) is below
   8, the difference the transmitter computes is never ambiguous.

Counterexamples
---------------

Each counterexample below was found by a model and is fixed as stated. Each
is a directed test in ``dv/unit/link`` (``nack_names_tail`` and
``back_to_back``).

**1. A nack can name a flit that was never sent** (message model).
Flits 0 and 1 are sent and accepted. Before their ack reaches the
transmitter, the ack timer expires and flit 0 is sent again. The resent copy
is corrupted. The receiver cannot tell a corrupted duplicate from a corrupted
new flit, so it opens an episode with ``NACK_SEQ`` = 2, which is the
transmitter's tail. A transmitter that treats this nack as an error, or that
rewinds to an entry it does not hold, breaks. Fix: the nack offset may equal
the entry count and then names the tail (decision 2).

Directed test: program the ack timeout to 2 cycles. Send flits 0 and 1
back to back and no more. Corrupt one payload bit of the second copy of flit
0 on the wire. Expected: the receiver accepts 0 and 1 once each, counts one
error episode with ``NACK_SEQ`` = 2, the transmitter resends nothing beyond
what its timer causes, a third flit sent later is accepted with sequence 2,
and no assertion fires.

**2. The sequence compare in LT is one flit stale** (pipeline model).
Two flits arrive on consecutive cycles with no fault. The second flit's
sequence is compared in LT while the first is still in SA, so it is compared
with the old expected sequence, seen as a gap, and opens an episode. The
link then replays after every pair of back-to-back flits and counts false
errors until it is declared failed. Fix: LT registers two compare results,
against the expected sequence and against the expected sequence plus one,
and SA selects the second when it accepted a flit in the previous cycle.

The constant ``LT_BYPASS`` in ``ynk_link_pipe.m`` selects the fix. Set to
false, it reproduces this counterexample.

Directed test: with no error injection, send 20 flits on consecutive cycles.
Expected: all 20 are accepted once and in order, the receiver's error
episode count stays 0, ``NACK_TGL`` never toggles, and no flit is sent twice.

Results
-------

============================  ===========  ===========  ======
Model                         States       Time         Result
============================  ===========  ===========  ======
``ynk_link_msg.m``            3,741,990    78 s         pass
``ynk_link_pipe.m``           1,390,951    47 s         pass
============================  ===========  ===========  ======

The figures come from ``make model`` (``dv/murphi/run.sh``) with rumur
2025.02.02 and two verifier threads. The times include the liveness
check.
