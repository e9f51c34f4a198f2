Protocol models
===============

Two Murphi models check the TCP rules of :doc:`tcp` before the RTL of
``yl_tcp_state`` is trusted: the message exchange between one engine session
and the exchange's TCP peer, and the event pipeline that applies those rules
cycle by cycle. ``make model`` runs both. It is not part of CI. Each model is
translated by rumur, compiled and run as follows (shown for the exchange
model)::

   rumur --output build/model/yl_tcp_exchange.c model/yl_tcp_exchange.m
   cc -O2 -mcx16 -o build/model/yl_tcp_exchange build/model/yl_tcp_exchange.c -lpthread
   timeout 300 build/model/yl_tcp_exchange

A model passes when the verifier reports no error and finishes inside the
five-minute limit. A counterexample is printed as a trace of rule firings.

Message exchange model
----------------------

``model/yl_tcp_exchange.m`` holds one engine session, the peer and a channel
each way. The engine follows :doc:`tcp` rule for rule: the SYN_SENT table,
the receive steps in their order, the ACK and duplicate ACK rules,
``ack_sent`` with its valid flag, the FIN conditions, kills, go-back and fast
retransmission, the window probe and TIME_WAIT. The peer is written
independently as a passive RFC 9293 endpoint with the RST and SYN checks of
RFC 5961. It answers every segment at once, accepts only in-order data,
retransmits its oldest unacknowledged segment on a timeout and resets the
connection at its retry limit.

A message that a state does not expect stops the run with an error. The only
silent drops are the ones :doc:`tcp` lists (for example a segment for a
CLOSED session, or an RST outside the window).

Sizes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - sequence space
     - 4 bits (modulo 16), wrapping compare over half the space
   * - initial sequence numbers
     - engine 13, peer 14, so both directions wrap through 0
   * - engine data
     - 1 one-byte order, sent either as an ordinary packet (first beat, last
       beat) or as a speculative frame (arm, commit, cancel, commit point),
       both of which the host may attempt at the same time
   * - peer data
     - 1 one-byte segment
   * - peer receive buffer
     - 1 byte, so the peer window closes after the engine's byte and reopens
       when the peer application reads it
   * - engine receive window
     - 2 bytes
   * - channel
     - at most 2 messages in flight in total, in any order, any of them
       may be lost, and one may be duplicated once per run
   * - retry limit
     - 1 on both sides (one timeout retransmission, the next timeout resets)
   * - host commands
     - CLOSE, ABORT

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Form
   * - data delivered once and in order, both ways
     - a byte is taken only at ``rcv_nxt``, and the taken count never
       exceeds what the other side committed or queued
   * - no ACK accepted beyond ``snd_nxt``
     - ``snd_una`` of each side never passes the other side's ``rcv_nxt``,
       which never passes the sender's ``snd_nxt``
   * - sequence variables ordered
     - ``snd_una`` <= ``snd_nxt`` <= commit tail (plus one after the FIN)
       within half the space, and a speculative frame always sits at
       ``snd_nxt`` = commit tail
   * - FIN never overtakes committed data
     - nothing can be committed once the FIN is sent, and the peer has taken
       every committed byte when it takes the FIN
   * - ACK owed is settled
     - after a pure ACK or a data frame carrying ``rcv_nxt``, no pure ACK is
       owed unless ``ack_now`` is set
   * - closed or quiescent
     - no state without a successor (deadlock). A finished state (engine
       CLOSED with nothing pending, nothing in flight, peer CLOSED or idle)
       has exactly one successor, the restart, so every other state that
       cannot move is reported

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 14 20

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``model/yl_tcp_exchange.m`` as shipped
     - 4,868,902
     - 26,806,974
     - 167 s
     - no error
   * - the same with 2 engine orders and 2 peer segments
     - over 5,650,000
     - over 7,897,000
     - stopped at 326 s
     - no error, 608,876 states still queued
   * - three design-review faults put back (see `Counterexamples`_)
     - 92 to 463
     -
     - under 1 s
     - each found

The shipped model was run with the verifier's default of one thread per core
on 8 cores and the larger one with 3 threads. Other builds shared the machine
at a load of 25 to 38, and the shipped model took between 167 s and 240 s
across two runs, so an idle machine runs faster. The verifier holds about
30 bytes a state.

Completion is not stated as a rumur liveness property (from every state a
finished state can be reached). Its proof pass ran at about a thousand states
a second after the search, which would take some 20 minutes even at a quarter
of the shipped size, so only deadlock freedom is checked. Because every state
can still reach an abort or a retry limit, that property would have said
little in a lossy model anyway. The checks on ``ack_sent`` and on the FIN
carry the progress rules that matter.

What it leaves out
~~~~~~~~~~~~~~~~~~

The model is cut to finish inside the limit, and it does not cover:

* More than one order and one peer segment. Two orders each way ran past the
  limit (see `Results`_). The ordering of two committed segments, and three
  duplicate ACKs from distinct segments, are left to the testbench.
* MSS and window scale options, and segments longer than one byte. There is
  no partial ACK, so free space counted from the start of the head record is
  left to the testbench.
* Timer expiries while a message is in flight. Every timer in the model
  expires only when both channels are empty, so a premature RTO with an ACK
  still on its way is not explored. The same-cycle meeting of an ACK and an
  expiry belongs to the event pipeline model.
* ABORT at an arbitrary moment. The host aborts only while an order is armed,
  committed or open at the ingress, while CLOSE is pending, or in SYN_SENT.
  Kills at other moments come from the retry limit and from the peer's RST.
* A second connection. After both sides finish, the run starts over from the
  OPEN, so the SYN_SENT answer to a peer that still holds the old
  connection, and the OPEN checks, are not reached.
* Corrupted segments and egress FIFO overflow. A bad verdict is handled like
  a loss, which the channel already covers.
* Binds, templates, the port reservation and its lapse.
* On the peer side, out-of-order queueing, delayed ACKs, fast retransmit and
  any answer from LISTEN other than to a SYN.

Decisions
~~~~~~~~~

Writing the model forced these rules, which are now in :doc:`tcp`:

* A pure ACK with ACK = ISS + 1 in SYN_SENT is dropped. A peer in
  SYN-RECEIVED answers a repeated SYN that way, and its own SYN-ACK
  retransmission opens the connection.
* A SYN-ACK that arrives in a synchronized state (a retransmission after the
  engine's ACK was lost) gets a challenge ACK, which is the ACK the peer is
  missing.
* A retransmitted FIN carries sequence commit tail, which is ``snd_nxt`` - 1
  once the FIN has been sent.
* ``ack_now`` is set by the event pipeline and cleared only by the send note
  of a pure ACK. A set and a clear in one cycle leave it set.
* An RST sent by the engine is never retransmitted, and a peer that misses it
  is left with an idle half-open connection. The model counts an idle peer as
  quiescent.
* The engine answers an unacceptable ACK in SYN_SENT with an RST at the ACK
  value (RFC 9293, section 3.10.7.3), so the next OPEN can clear a peer that
  kept the old connection.
* Payload or a FIN at ``rcv_nxt`` after the peer's FIN cannot occur, and the
  model treats either as an error rather than a drop.

Counterexamples
~~~~~~~~~~~~~~~

Each entry below is written as a directed test for the top-level testbench.
Sequence numbers are given relative to the ISS of the side that sends them.

**Peer left in FIN_WAIT_2.** The first run stopped in a state without a
successor: the engine was CLOSED after a kill, and the peer sat in
FIN_WAIT_2 because the engine's RST had been lost. Nothing in the
specification retransmits an RST, so the state is final and the model now
counts an idle peer as quiescent.

* Stimulus: open the session and let the peer send its FIN. Once the engine
  has acknowledged it (CLOSE_WAIT), write ABORT and drop the engine's RST in
  the peer model. Then send one segment from the peer on the same 4-tuple.
* Expected: exactly one RST frame (flags RST and ACK, sequence ``snd_nxt``,
  ACK ``rcv_nxt``), one EVT_RESET, ``SESS_STATE`` reads CLOSED, no further
  frame of the session, and the peer's segment is counted as unmatched and
  not answered.

The model was also run with three faults from the design review put back
into its rules. It found each within a few hundred states, and each trace is
a test:

**ack_sent without its valid flag.** ``ack_sent`` loaded with 0 at OPEN, peer
ISS 14 in a 4-bit space, so ``rcv_nxt`` = 15 is earlier than 0 and the first
pure ACK never updates ``ack_sent``. The session then owes a pure ACK after
every pure ACK it sends.

* Stimulus: peer ISS 0x90000000. Complete the handshake and keep the session
  idle for 1000 cycles.
* Expected: exactly one pure ACK after the SYN-ACK (ACK 0x90000001), then no
  frame of the session while idle.

**FIN while an order packet is open.** CLOSE arrives after the first beat of
an admitted order packet, and the FIN is sent at the commit tail before the
packet's last beat commits its segment there.

* Stimulus: ESTABLISHED with commit tail = ``snd_nxt`` = S. Start a 1000-byte
  order packet, stall it after its first beat, write CLOSE, hold the stall for
  500 cycles, then finish the packet.
* Expected: no FIN during the stall. The order leaves as a segment at S of
  length 1000, and the FIN follows at S + 1000. No ORDER_DROPPED event.

**FIN with a speculative frame armed.** CLOSE leaves an armed frame in place,
the FIN takes the commit tail, and the frame would later be committed at the
same sequence number.

* Stimulus: ESTABLISHED, ARM a template and let the reservation lapse. Write
  CLOSE, then COMMIT.
* Expected: EVT_ARM_REFUSED with reason ``REFUSE_CLOSE_PEND``, the COMMIT is
  refused with ``REFUSE_NOT_ARMED``, and the FIN carries sequence commit tail
  with no order frame before or after it.

Event pipeline model
--------------------

``model/yl_tcp_pipe.m`` checks the event pipeline of ``yl_tcp_state`` cycle
by cycle, as :doc:`tcp_state` describes it: the fetch stage reading the
session for the header in every cycle until its event, the stale mark, late
events, the write with the verdict bits, the usable window register with a
send note in the fetch cycle and in the write cycle, the injection picker with its
hold and retry, the pending bits and the OPEN. An atomic reference applies
every receive event at its write with the rule of :doc:`tcp_state` for send
notes (a note in the fetch cycle or the write cycle counts after the
event) and decides by that rule alone in which cycle an event must be
written.

The model's compare register stands for the RTL's fetch register, which is
loaded in the same cycle, so the model's cycle order is that of the RTL. The
model was not run again after the fetch stage replaced the compare stage.

In every cycle the environment presents one of: a header, the event of the
waiting header (alone, with a send note, or with the next header in the same
cycle), an event without a header, or a free cycle with a send note, a
grant, a commit, OPEN, CLOSE, ABORT, an RTO expiry or a TIME_WAIT expiry.

Pipeline sizes
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - sessions
     - 1
   * - sequence space
     - 2 bits (modulo 4), wrapping compare over half the space, ISS 3
   * - peer window
     - 0 or 1 byte
   * - receive window
     - 2
   * - engine data
     - one committed byte per connection
   * - receive shapes
     - ACK, data, RST (at ``rcv_nxt`` or one above), SYN-ACK in SYN_SENT,
       ACK value ``snd_una`` to ``snd_una + 2``, a bad verdict on data only
   * - commands and expiries
     - at most one of CLOSE, ABORT, RTO and TIME_WAIT pending at a time,
       beside the FIN note's own pending bit

Pipeline properties
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Form
   * - events written when the rules say
     - an event is written in its own cycle exactly when its header came
       earlier and neither a late event nor a write fell in the cycle before
   * - compare result current
     - at every write the fields the fetch stage read equal the session
       registers (an OPEN in the write cycle excepted)
   * - pipeline equals reference
     - session fields, owed requests, ``snd_nxt``, FIN sent and commit tail
       equal the reference after every cycle
   * - sequence variables ordered
     - ``snd_una <= snd_nxt <=`` commit tail (plus one after the FIN)
   * - usable window
     - the window register equals ``snd_una + snd_wnd - snd_nxt`` in
       ESTABLISHED and CLOSE_WAIT
   * - no event lost
     - an event follows its header, and a late event is never followed by an
       event of the same session in the next cycle
   * - injections
     - an injected event retires only while its pending bit is set
   * - no deadlock
     - every state has a successor

Pipeline results
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 14 20

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``model/yl_tcp_pipe.m`` as shipped
     - 1,516,467
     - 11,905,509
     - 185 s
     - no error
   * - the same with the peer's FIN
     - over 2,060,000
     -
     - stopped at 300 s
     - no error until then

The runs used the verifier's default threads on 8 cores shared with other
builds at a load of 20 to 27. The shipped model took 185 s under
``make model`` and 244 s in a standalone run, so an idle machine runs
faster.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model is cut to finish inside the limit, and the unit testbench covers
what it leaves out:

* A second session. The one session shares the pipeline with nothing, so the
  round-robin picker and a compare of one session beside a write of another
  are left to the testbench, which runs 2 to 32 sessions.
* The peer's FIN, and with it CLOSE_WAIT, CLOSING, LAST_ACK, TIME_WAIT and
  the TIME_WAIT restart.
* More than one committed byte, and a FIN granted while data is outstanding
  (the model holds the FIN until the byte is acknowledged, because a 2-bit
  space cannot hold two outstanding numbers).
* The ``snd_wl1``/``snd_wl2`` rule, duplicate ACKs, window scaling, MSS,
  ``ack_sent``, probes and the speculative path.
* Two commands or expiries pending at once, and their drain order.

Pipeline counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~

**Repeated SYN note beside the SYN-ACK write.** After an RTO the SYN was sent
again, and its note fell in the write cycle of the SYN-ACK. The apply stage
took the note's length off the usable window, but a repeated SYN does not
move ``snd_nxt``, so the window register stayed one byte short. The apply
stage now takes a SYN or FIN note off only when it moves ``snd_nxt``, which
is when the note's sequence number has the low bit of ``snd_nxt``.

* Stimulus: OPEN, send the SYN, RTO expiry, then the SYN-ACK (window 100)
  with the repeated SYN note in its cycle. Commit 100 bytes.
* Expected: ``data_req_o`` is set for the 100-byte segment. Directed test
  ``syn_note_beside_synack``.

The earlier two-session model of the pipeline found two faults, a SYN
requested for a CLOSED session after CLOSE in SYN_SENT and a repeated SYN
note lowering the window register by one more byte. Their tests are
``close_in_syn_sent`` and ``syn_retransmit``.
