Retransmit buffer
=================

``yl_rtx`` keeps every committed payload byte of a session until the peer has
acknowledged it, together with one record per segment that holds the
segment's sequence number, length and ones' complement payload sum. A
retransmitted frame therefore takes its length and checksum from the record
and its payload from the bank, and the payload is never read twice to
compute a sum. The unit is built from ``yl_rtx_banks`` (the 32 payload banks,
their arbitration and the two line writers in ``yl_rtx_writer``),
``yl_rtx_records`` (the record rings, the commit queue and reclaim) and
``yl_rtx_timers`` (one timer per session and the retransmit queue).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Use
   * - ``tick_i``
     - in
     - timer tick, one cycle wide
   * - ``cfg_i``
     - in
     - ``rto_init``, ``rto_max``, ``retry_limit`` and ``time_wait``
   * - ``cmd_i``
     - in
     - OPEN of a session, other commands are ignored
   * - ``rec_status_i``, ``tmr_status_i``
     - in
     - state, ``snd_una``, ``snd_nxt``, ``snd_wnd`` and commit tail of every
       session, from ``yl_tcp_state``
   * - ``ing_valid_i``, ``ing_i``, ``ing_ready_o``
     - in, out
     - order ingress beats
   * - ``ord_commit_i``, ``spec_commit_i``
     - in
     - commit of an ordinary packet and of a speculative frame
   * - ``cap_wr_i``
     - in
     - speculative capture beats
   * - ``tx_note_i``
     - in
     - send note of every frame
   * - ``ack_note_i``
     - in
     - an ACK that moved ``snd_una``, a third duplicate ACK or a repeated FIN
   * - ``wnd_refused_i``
     - in
     - an ARM of the session was refused for the window
   * - ``bank_rd_valid_i``, ``bank_rd_i``, ``bank_rd_ready_o``
     - in, out
     - transmit read of one payload line
   * - ``bank_rd_data_valid_o``, ``bank_rd_data_o``
     - out
     - the line read
   * - ``unsent_valid_o``, ``unsent_len_o``, ``unsent_sum_o``
     - out
     - the next record of each session not yet sent
   * - ``bank_free_o``, ``rec_free_o``
     - out
     - room in the bank and in the record ring of each session
   * - ``rtx_req_valid_o``, ``rtx_req_o``, ``rtx_req_pop_i``
     - out, in
     - resend offered by the walk, and its pop
   * - ``rtx_withdrawn_i``, ``rtx_withdrawn_session_i``
     - in
     - a popped resend withdrawn under an ACK instead of being sent
   * - ``rtx_busy_o``
     - out
     - a retransmission of the session waits, runs or is on the wire
   * - ``back_done_o``
     - out
     - pulse of one cycle when a go-back of the session has passed its last
       record (see Go-back end)
   * - ``tmr_evt_o``, ``evt_o``
     - out
     - timer expiries and RETRANSMIT events

Payload banks
-------------

Each session owns one bank of 4096 bytes, a ``yl_ram_sp`` of 256 lines by 128
bits (``fakeram_256x128`` on ASAP7). The bank is a ring addressed by sequence
number modulo 4096. The byte with sequence number ``n`` is in line
``n[11:4]`` at byte position ``n[3:0]``, and byte position ``b`` occupies bits
``8b+7:8b`` of the line. Banks of different sessions work in parallel.

Two streams write into the banks: speculative capture (``cap_wr_i``) and order
ingress (``ing_i``). A beat of either carries up to 8 bytes and the bank
offset of lane 0, so the byte in lane ``i`` goes to offset + ``i``. Ingress
beats have ``keep`` contiguous from lane 0, are bounded by ``first`` and
``last``, and follow each other at offset + 8 within a packet. Capture beats
of one frame arrive on consecutive cycles at offset + 8, and their ``keep``
may start at any lane on the first beat and end at any lane on the last. The
first cycle without ``cap_wr_i.valid`` ends the capture stream, so two frames
must be separated by at least one cycle without capture.

The banks have one port and no write mask, so each stream is written through
a line writer that collects bytes into whole lines:

* A stream that starts in the middle of a line first reads that line, and the
  bytes ahead of the start are written back unchanged with the first line.
* Every other line is written once it is complete.
* The last partial line of a stream is written whole. The bytes after the end
  of the stream in that line are undefined until the next stream writes them.

The ingress writer keeps a copy of the last partial line of each of the four
most recent packets that ended mid-line, exactly as it is written to the bank.
A packet that starts in the line where the previous packet of its session
ended takes the bytes ahead of its start from that copy and needs no read.
Back-to-back packets of one session therefore read the bank only for the
first packet. The copies are dropped while the capture writer is busy,
because a capture can rewrite such a line in the bank.

When the line that a packet starts from a copy is still waiting in the queue
as its last operation, and that operation is not the next to issue, the new
bytes are merged into the queued write instead of being queued behind it. A
run of short packets that share a line then costs one bank write for the line.

A writer queues its line operations (up to 3 a cycle) and issues at most one a
cycle, in queue order. The ingress queue holds 16 operations and the capture
queue 8. A write that needs the old line from the bank waits for its read
data, which costs one cycle per stream that starts mid-line without a copy.

Transmit reads see only the bank, never a queued line. They cannot meet a
line of a committed packet in the queue, because the record of a packet is
written only after its last line write has issued (see Segment records
below), and a transmit of the session starts from that record.

Bank priority
~~~~~~~~~~~~~

In each cycle every bank serves at most one client, in this order:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Client
     - Rule
   * - Capture writer
     - Never refused. Its operations issue in queue order, one a cycle.
   * - Transmit read
     - Accepted when ``bank_rd_ready_o`` is high, which it is unless the
       capture writer uses the same bank in that cycle.
   * - Ingress writer
     - Issues when neither of the above uses the bank, and not while the
       capture writer still holds bytes of the same session.

The last rule keeps an ingress read of a shared line behind the final line
write of the capture that preceded it. ``ing_ready_o`` is global and depends
only on the room in the ingress queue and in the commit queue. A transmit read
or a capture therefore stalls ingress only when it holds a bank long enough
for the ingress queue or the commit queue to fill behind it.

Port timing
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Timing
   * - ``bank_rd_ready_o``
     - Combinational from ``bank_rd_i.session`` and registered writer state.
       Low while ``rst_ni`` is low.
   * - ``bank_rd_data_o``
     - The line of a read accepted in cycle ``r``, valid in cycle ``r + 1``
       with ``bank_rd_data_valid_o``. It is driven from the bank outputs
       through a 32-way multiplexer, so register it before use.
   * - ``ing_ready_o``
     - From flops. Low while ``rst_ni`` is low.
   * - ``cap_wr_i``
     - Registered on entry. A capture line reaches its bank two or more cycles
       after its last byte.

Ingress runs at one beat a cycle when nothing else uses the bank being
written. A transmit of the same session takes one bank cycle in two while it
reads payload. Lines shared by short packets are then merged in the queue,
which keeps ingress at one beat a cycle in the second case below. The unit
tests measure:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Traffic
     - Beats a cycle
   * - back-to-back packets of 1460 bytes, and of 64 bytes, spread over the
       sessions
     - 1.000
   * - runs of 1 to 8 byte packets between packets of 9 to 120 bytes, one
       session, its bank read one line every other cycle throughout
     - 1.000

Segment records
---------------

Each session has a ring of 32 records of 64 bits:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 63:32
     - sequence number of the first payload byte
   * - 31:16
     - length in bytes
   * - 15:0
     - ones' complement sum of the payload

The rings are stored in eight ``yl_ram_1r1w`` of 128 by 64 bits
(``fakeregfile_128x64``). Session ``s`` uses RAM ``s[4:2]`` at address
``{s[1:0], index}``, so each RAM serves four sessions with one read and one
write a cycle. The ring indices of every session are held in flops:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Index
     - Meaning
   * - head
     - oldest record not yet reclaimed
   * - sent
     - next record not yet sent
   * - ready
     - next record not yet written to the RAM
   * - tail
     - next free slot, advanced in the cycle of the commit

An ordinary commit (``ord_commit_i``) must arrive in the cycle of its packet's
last beat or later. It takes its slot and its room at once, but
its record is written only after every bank write of the packet has issued,
so that no reader can see the record before its bytes. The commit waits in a
16-entry commit queue, and ``ing_ready_o`` drops while fewer than 3 entries
are free. A speculative commit (``spec_commit_i``) is written in the next
cycle with ``sent`` advanced at the same time, because its frame is already on
the wire. Both can arrive in one cycle for different sessions. When they meet
on one record RAM, the speculative record is written first and the queued one
a cycle later.

A ``tx_note_i`` of class ``CLS_DATA`` that is not aborted advances ``sent``.
The record at ``sent`` is fetched into flops and published as
``unsent_valid_o``, ``unsent_len_o`` and ``unsent_sum_o``. The record at
``head`` is fetched the same way and its end (sequence + length) is compared
with ``status_i[s].snd_una`` every cycle. Each record RAM serves one fetch a
cycle, rotating over its four sessions and the two kinds.

Reclaim
~~~~~~~

A head record is acknowledged when its end is at or before ``snd_una`` in
32-bit wrapping arithmetic. The reclaim engine pops at most one acknowledged
head a cycle over all sessions, chosen round robin. A session then fetches its
next head, so one session reclaims one record every 5 cycles and a full ring of
32 records empties in about 160 cycles. Nothing searches a RAM.

Reclaim goes on during a go-back, so the room follows the ACKs that arrive
while the go-back is on the wire. It holds a session's head in two cases only:

* The running walk of the session has not yet passed the head record.
* The head is the record of a retransmission that is granted or on the wire,
  until ``tx_note_i`` reports that frame or ``rtx_withdrawn_i`` its
  withdrawal. A frame that an earlier walk of the session handed out holds
  every record of the session until then, because the walk that knew its
  record has moved on.

The hold acts in the cycle of the pick, so its path runs from the walk
registers of ``yl_rtx_timers`` through the head multiplexer and the index
compare into the pick of ``yl_rtx_records``. Its timing is given in
Synthesis and layout, Reclaim hold path.

OPEN
~~~~

A ``CMD_OPEN`` on ``cmd_i`` clears the four indices and both cached records of
the session at the next edge, drops any queued commit of the session,
discards a fetch in flight, stops the timer and drops a queued or running
retransmit walk. In the cycle after the OPEN the unit reads
``status_i[s].commit_tail`` to restart its free-space count.

Free space
----------

``bank_free_o[s]`` counts from the start of the line that holds the first byte
of the oldest record not yet reclaimed. Once reclaim has caught up, that is the
oldest record not wholly acknowledged:

  ``bank_free = 4096 - (commit_tail - (oldest_seq & ~15))``

With no record outstanding, ``oldest_seq`` is the commit tail itself. When
``snd_una`` lies on a segment boundary, as it does after the peer acknowledges
whole segments, ``oldest_seq`` equals ``snd_una``.
``rec_free_o[s]`` is 32 minus the records between head and tail. Both are
computed 13 and 6 bits wide from the next-state values and registered.

The rule exists because a go-back retransmission resends the head segment
whole from its first byte. Suppose segments A (offsets 0 to 1459) and B (1460
to 2919) are outstanding and the peer acknowledges up to 1000. A stays at the
head, so ``bank_free`` is 4096 - 2920 = 1176 and a 1460-byte order is
refused. A count from ``snd_una`` would have given 2168, and the order would
have overwritten the first 284 bytes of A.

You must admit a packet or an arm only when ``bank_free`` covers its whole
length and ``rec_free`` is at least 1. The unit asserts that no commit arrives
with ``rec_free`` at zero.

Speculative frames
------------------

A speculative frame is captured into its session's bank while it is sent, and
becomes a segment only at its commit point. ``spec_commit_i`` then pushes its
record, which is written in the next cycle with ``sent`` advanced at the same
time because the frame is already on the wire. ``bank_free_o`` and
``rec_free_o`` show it from the next cycle, as they show an ordinary commit.

A frame that is withdrawn, aborted, or discarded with its killed session gets
no ``spec_commit_i``. Its captured bytes lie past the commit tail, in space
that ``bank_free_o`` already counts as free, and the next writer of the
session overwrites them. No record, ring index, tail offset or free-space
count changes. The unit ignores ``tx_note_i`` of class ``CLS_SPEC``, with or
without a ``spec_commit_i`` in its cycle, because the record comes from
``spec_commit_i`` alone.

The arm check refuses an ARM with ``REFUSE_ROOM`` unless, in its check cycle,
``bank_free_o[s]`` is at least the template payload length and
``rec_free_o[s]`` is at least 1. No margin for the capture writer is needed.
``bank_free_o`` counts up to a line boundary, so the last capture line, which
is written whole, stays clear of every unacknowledged byte.

Published outputs
-----------------

Cycle ``n`` is the cycle in which an input is presented. The figures are for
an idle unit. Fetches and pops that meet other sessions on the same RAM or in
the reclaim engine can take longer.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Output
     - Cause in cycle ``n``
     - Visible in cycle
   * - ``bank_free_o``, ``rec_free_o``
     - commit (ordinary or speculative)
     - ``n + 1``
   * - ``bank_free_o``, ``rec_free_o``
     - ``snd_una`` reaches the end of a fetched head record
     - ``n + 3``
   * - ``bank_free_o``, ``rec_free_o``
     - OPEN
     - ``n + 1`` shows 0 and 32, ``n + 2`` the exact room
   * - ``unsent_valid_o`` low
     - ``tx_note_i`` for the cached record
     - ``n + 1``
   * - ``unsent_valid_o`` high again
     - ``tx_note_i``, next record already written
     - ``n + 3``
   * - ``unsent_valid_o`` high
     - ``ord_commit_i`` with the last beat of a 40-byte packet
     - ``n + 5``
   * - ``tmr_evt_o``, ``evt_o``
     - expiry on ``tick_i``
     - ``n + 2``
   * - ``rtx_busy_o``
     - RTO expiry or third duplicate ACK
     - ``n + 1``
   * - ``rtx_req_valid_o``
     - RTO expiry or third duplicate ACK
     - ``n + 5``
   * - ``back_done_o``
     - pop of the last record of a go-back
     - ``n + 1``
   * - ``back_done_o``, ``rtx_busy_o`` low
     - RTO expiry of a session with no sent record
     - ``n + 2``

Timers and retransmission
-------------------------

Each session has one 16-bit down counter, decremented on every ``tick_i``.
A timer loaded with N expires on the N-th tick after it was loaded. The
counter serves in turn as the retransmission timer, the probe timer and the
TIME_WAIT timer, and the rules below follow the TCP page (:doc:`tcp`):

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Timer
     - Runs while
     - On expiry
   * - retransmission
     - ``snd_una`` != ``snd_nxt`` in any state but CLOSED and TIME_WAIT.
       It is loaded with ``min(rto_init << backoff, rto_max)`` from the
       register values of the cycle it starts, and with ``rto_init``
       (backoff count 0) when ``ack_note_i`` reports that ``snd_una``
       advanced.
     - At a backoff count equal to ``retry_limit``: ``TMR_RETRY_LIMIT``, and
       the timer stays stopped until OPEN. Otherwise the backoff count is
       incremented, the timeout doubles up to ``rto_max``, ``TMR_RTO`` and
       RETRANSMIT are raised and, in a synchronized state, a go-back walk of
       the session is queued.
   * - probe
     - Nothing is outstanding in ESTABLISHED or CLOSE_WAIT, and the cached
       next segment is longer than ``snd_wnd`` or ``wnd_refused_i`` of the
       session is set. It starts at ``rto_init``.
     - ``TMR_PROBE``, and the probe timeout doubles up to ``rto_max``.
       Probes raise no event and do not count towards the retry limit.
   * - TIME_WAIT
     - The session is in TIME_WAIT, loaded with ``time_wait`` on entry and
       again when ``ack_note_i`` reports a repeated FIN (``valid`` with
       ``advanced`` and ``dup3`` clear).
     - ``TMR_TIME_WAIT``.

The start value is computed once a cycle, from the backoff count of the
sessions whose timers start in that cycle. Timers of several sessions can start
together only with equal backoff counts, and an assertion checks it. In
``yl_toe`` a timer starts only when the send port moves ``snd_nxt``, which it
does for one session a cycle.

A walk reads one record at a time and skips a record that ``snd_una`` already
covers. A record that ``snd_una`` comes to cover while it is offered on
``rtx_req_o`` is withdrawn. The walk then goes on with the next record, or
ends if none of its records has been popped yet, because the ACK that
covered the record restarted the timer.

A third duplicate ACK (``ack_note_i.dup3``) queues a walk that resends only
the oldest segment not wholly acknowledged, raises RETRANSMIT and leaves the
timer alone. In SYN_SENT an expiry raises ``TMR_RTO`` and RETRANSMIT only,
because ``yl_tcp_state`` resends the SYN.

The FIN has no record. ``yl_tcp_state`` resends a FIN that is sent and not
yet acknowledged when ``back_done_o`` of its session reports the end of a
go-back, and holds it while ``rtx_busy_o`` of the session is high, so the FIN
follows the last segment of the go-back.

``tmr_evt_o`` carries one expiry a cycle, chosen round robin over the
sessions, retry limit first, then RTO, probe and TIME_WAIT. ``evt_o``
carries EVT_RETRANSMIT with reason bit 0 set for a timeout and bit 1 for a
fast retransmit. Repeats of one kind that wait for the same session merge.

A repeated FIN wins over a TIME_WAIT expiry. Its note reloads the counter
even in the expiry cycle, and it takes back an expiry of the previous cycle
that still waits for ``tmr_evt_o``. An expiry that has already left on
``tmr_evt_o`` is dropped by ``yl_tcp_state``, which drops a TIME_WAIT expiry
arriving in the cycle it applies the repeated FIN or in the next one.

OPEN drops the expiries and RETRANSMIT causes of its session that still wait.
One that was picked in the cycle of the OPEN still leaves on ``tmr_evt_o`` or
``evt_o`` in the next cycle.

Countdowns instead of a timer wheel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTO timers are not kept in a timer wheel. The unit keeps one countdown
per session, and all 32 countdowns move on the same ``tick_i``. A wheel
files every running timer in the slot of its deadline and serves one slot a
tick. It needs a list per slot in a RAM, an unlink and a relink whenever a
timer restarts, which an ACK can cause in every cycle, and a cycle per session
to drain a slot that many deadlines share. The countdowns give every expiry on
its own tick, whatever the other sessions do, and no logic walks a list.

The countdowns cost 24,647 of the 41,918 cells of ``yl_rtx_timers``, 1,536 of
them flip-flops. The figure counts the counters together with the timeout
registers that reload them (the current RTO and the probe timeout of every
session). It comes from a generic Yosys synthesis of the unit alone
(``synth -flatten``, cells of the Yosys gate library, not ASAP7 cells), run
once as shipped and once on a copy whose expiry follows ``tick_i`` alone, which
removes the counters and their registers. No make target runs this
comparison.

Retransmit queue
~~~~~~~~~~~~~~~~

A walk serves one session at a time. It takes the ring from ``head`` up to
``sent`` as they are when the walk starts, fetches each record through the
record RAM read port, skips records that ``snd_una`` already covers and
offers the others on ``rtx_req_o`` as a ``tx_desc_t`` with class
``CLS_RTX``, kind ``CTL_ACK`` and the record's sequence number, length and
sum. ``rtx_req_valid_o`` stays high until ``rtx_req_pop_i``. An offer is
withdrawn when the session is opened or leaves the synchronized states.
``rtx_req_pop_i`` must only be raised while ``rtx_req_valid_o`` is high, so a
withdrawn offer is never sent and its record can be reclaimed at once.

The walk takes one cycle for each of these steps:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Step
     - Action
   * - Pick
     - While no walk runs, the next session with a go-back or fast
       retransmit waiting is picked round robin, starting after the session
       of the previous pick. The walk takes ``head`` and ``sent`` of that
       cycle, and it ends here when they are equal.
   * - Fetch
     - The record at the walk index is read.
   * - Latch
     - The record is registered.
   * - Check
     - A record that ``snd_una`` covers is skipped, and the walk goes to
       Fetch for the next one or ends after the last. Any other record is
       offered.
   * - Offer
     - ``rtx_req_valid_o`` is high. A pop or a withdrawal under an ACK moves
       to the next record (Fetch) or ends the walk.

The first offer therefore follows 4 cycles after the pick, a skipped record
costs 3 cycles, and the next offer follows 4 cycles after a pop. An OPEN, or
the state CLOSED or SYN_SENT, stops the walk in every step after the pick.

A popped resend can still wait in the prep slot of the builder. When an ACK
covers it wholly there, ``yl_tx_sched`` withdraws it and raises
``rtx_withdrawn_i`` for one cycle with the session on
``rtx_withdrawn_session_i``, instead of a ``tx_note_i``. The unit treats the
withdrawal as the note of that resend: the session no longer has a resend
out, so ``rtx_busy_o`` can fall and the hold on reclaim ends, in the same
cycles as after a note. The walk has already passed the record. If no resend
of the walk has been noted yet, the walk ends in the cycle of the withdrawal,
as it does for a withdrawn offer, because the ACK that covered the resend
restarted the timer. Otherwise it goes on with the next record. Nothing is
resent for the withdrawn frame. ``rtx_req_pop_i`` must stay low in the cycle
of a withdrawal that ends the walk, and the unit asserts it.

A speculative frame is a record from the cycle after its commit point. An
expiry on the ``tick_i`` of cycle t takes the frame into its go-back when the
frame's commit point (its last payload word on the transmit lane) is in cycle
t - 1 or earlier. An RTO that fires while the frame is on the wire, or in the
cycle of its commit point, resends only the segments that were outstanding
before the frame. Its walk starts in the cycle after the expiry when no other walk is
running, so the record that the commit point pushes during the walk lies past
the walk's end and is not offered. The expiry reloaded the timer with the
doubled timeout, and the next expiry resends the frame, as it was captured, if
it is still unacknowledged. A walk that waits behind the walk of another
session takes the records as they stand when it starts, which can include a
frame committed after the expiry.

Each session has at most one go-back and one fast retransmit waiting for the
walk engine, and repeats merge into them. A go-back that starts while a fast
retransmit of its session waits takes its place. An expiry or a third
duplicate ACK while a walk of the session runs does not stop that walk. Its
own walk starts from the head record after it, so a third duplicate ACK that
reaches the walk engine after the go-back has started resends the head once
more after that go-back. A go-back still waiting behind the walk of another
session is not ended by an ACK that covers what it had outstanding. It starts
later and resends whatever is outstanding then, or ends without a walk once
reclaim has removed every sent record of the session (see Go-back end).

``rtx_busy_o[s]`` is high from the cycle after the expiry or duplicate ACK
until the walk has ended and ``tx_note_i`` of class ``CLS_RTX`` or
``rtx_withdrawn_i`` has reported the last frame it handed out. Reclaim does
not follow this bit. It pops the records that the walk has passed and that are
not on the wire (see Reclaim), so no record is reclaimed while its
retransmission is granted or on the wire, and an ACK during the go-back frees
room before the go-back ends.

Go-back end
~~~~~~~~~~~

``back_done_o[s]`` is a registered pulse of one cycle. It reports a go-back of
session ``s`` that has passed its last record, in the cycle after one of
these:

* the pop of the offer of its last record,
* the check of its last record, when ``snd_una`` already covers that record,
* the withdrawal of the offer of its last record under an ACK, when an earlier
  resend of the same walk was popped,
* a cycle in which the go-back waits, the ring of the session holds no sent
  record (``head`` = ``sent``) and no walk of the session runs.

In the last case the go-back ends without a walk, even while the walk of
another session runs or waits at an offer. The go-back of a lone FIN, or of a
session whose sent records have all been acknowledged and reclaimed,
therefore ends at once. With its expiry in cycle n, ``back_done_o`` pulses in
cycle n + 2, and ``rtx_busy_o`` is high in cycle n + 1 only unless a fast
retransmit of the session waits. That fast retransmit stays queued.

These end without a pulse:

* A go-back that an ACK ends early, because one of its offers is withdrawn
  before any resend of the walk was popped, or because ``rtx_withdrawn_i``
  takes back a resend of the running walk before any resend of the walk was
  noted. The ACK restarted the timer, so the next expiry queues a new
  go-back.
* A walk that OPEN, CLOSED or SYN_SENT stops, and a waiting go-back that OPEN
  or a state outside the synchronized ones drops.
* A fast retransmit walk.

An OPEN of the session in the cycle that would raise the pulse withholds it.
An expiry during the walk of its session queues a second go-back, which
waits for that walk to end and then reports on its own.

``wnd_refused_i`` comes from ``yl_tcp_state``, which records an ARM refused
with ``REFUSE_WINDOW`` until ``snd_wnd`` changes (see :doc:`tcp_state`).

Verification
------------

The unit testbench in ``dv/unit/rtx`` keeps its own byte array of every bank,
a list of the segments of every session and a reference timer per session. It
checks every line returned by a transmit read against the bytes of every
segment that is sent and not fully acknowledged, and of the segment being sent
or retransmitted. Each cycle, ``bank_free_o`` and ``rec_free_o`` must match
the model with some number of reclaimed records between none and all
acknowledged ones, with a bound of 1500 cycles per record after the last busy
cycle of the session. A record that is being retransmitted must not be
reclaimed from the cycle it is popped until two cycles after its note or
withdrawal. After traffic drains and everything is acknowledged, the room must
be exact. Every timer event and RETRANSMIT event must be predicted by the
reference timers, and every predicted one must appear within 80 cycles.
A reference walk follows the steps above, from the head index that
``rec_free_o`` and the commits imply. In every cycle ``rtx_req_valid_o``,
``rtx_req_o``, ``rtx_busy_o`` and ``back_done_o`` must equal its prediction.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Content
   * - ``random_*``
     - ingress at random offsets with bubbles, captures at lanes 2, 6 and
       others with aborts, transmit and retransmit-style reads that collide
       with both writers, partial and whole ACKs, OPEN behind a commit
   * - ``short_*``
     - the same with packets of 1 to 48 bytes back to back
   * - ``partial_ack``
     - the A and B example above, then a 1176-byte packet that fills the bank
       to its last byte, then a reread of A
   * - ``ring_full``
     - 32 records without ACK, a further packet held, reclaim time
   * - ``open``
     - OPEN one cycle after a commit, the dropped record, a new connection
       across the 2^32 wrap
   * - ``throughput``
     - back-to-back ingress at one beat a cycle
   * - ``read_load``
     - ingress to one session at one beat a cycle while its bank is read
       every other cycle, with every read line checked
   * - ``latency``
     - the figures of the table above
   * - ``reset``
     - reset in mid-traffic, ports closed during reset, a read and an OPEN in
       the first cycle after it
   * - ``timers``
     - go-back after a partial ACK with the bytes reread, reclaim held during
       a retransmission, backoff to the retry limit, fast retransmit,
       a timer start after ``rto_init`` changed with the session idle,
       probes until the window opens, probes with nothing waiting while
       ``wnd_refused_i`` is set and none after it clears, TIME_WAIT, a
       repeated FIN two ticks
       before the TIME_WAIT expiry, in its cycle and one cycle after it, each
       followed by a full ``time_wait`` of 5 ticks, an ACK of every record
       while the first resend is offered (nothing resent, the walk ends),
       SYN_SENT
   * - ``spec``
     - an aborted capture and a lone ``CLS_SPEC`` note that change nothing, an
       RTO while a 256-byte frame is captured with its record pushed during the
       go-back, the next RTO resending the frame, an RTO in the cycle of the
       commit point
   * - ``goback_room``
     - six segments, a go-back with one resend out and back, an ACK of three
       records while the second is offered (the room follows within 100
       cycles and a 1460-byte order is taken during the go-back), an ACK of
       the record on the wire (held until its note) and of the next one
   * - ``goback_withdrawn``
     - a go-back whose first resend is held out while an ACK covers every
       record, then withdrawn (``rtx_busy_o`` falls and both records are
       reclaimed within 100 cycles, nothing is resent), a go-back of four
       records whose first resend is withdrawn under an ACK of two (the
       go-back ends, and the next expiry resends the third and fourth), and
       one whose second resend is withdrawn after the first was sent (the
       third and fourth follow in the same go-back)
   * - ``goback_done``
     - go-backs that report their end: on an idle engine in the cycle after
       the last pop, two go-backs from an expiry during the walk, the last
       records acknowledged after the first pop, the last offer withdrawn
       after two pops, a go-back behind the held walk of another session, a
       waiting fast retransmit merged into a go-back, a go-back queued
       during the walk of its session while reclaim empties the ring (it
       reports after that walk)
   * - ``goback_none``
     - walks that report nothing: the first offer withdrawn under an ACK of
       every record and of the first one (the next go-back reports), the only
       popped resend withdrawn while a later record is offered, CLOSED,
       SYN_SENT and OPEN at an offer, the only offer of a one-record go-back
       withdrawn, the last offer withdrawn in the cycle of the withdrawal of
       the only resend, CLOSED in the cycle of the last pop, a fast
       retransmit of the only record and of the head record
   * - ``goback_fin``
     - the go-back of a lone FIN reporting 2 cycles after its expiry on an
       idle engine, beside the walk of another session held at an offer and
       beside a running one, and an OPEN in the cycle it ends withholding
       the report
   * - ``timers_random_*``
     - the random mix with ticks, windows that force probes, duplicate ACKs,
       resends withdrawn once an ACK covers them, a reference timer per
       session and a check of every retransmitted frame's bytes
